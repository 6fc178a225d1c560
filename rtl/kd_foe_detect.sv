// Fourth-power differential-phase estimate of the residual frequency offset.
module kd_foe_detect
  import kd_pkg::*;
  import kd_foe_table_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  kd_sym_t     [ NPOL-1:0][P-1:0] detect_symbol_e0,
    input  logic                           detect_clean_e0,
    output logic signed [NCO_W-3:0]        detect_error_e17,  // NCO steps per symbol
    output logic                           detect_valid_e17
);

  localparam int ERROR_W = NCO_W - 2;
  localparam int NTERM = NPOL * BLOCK;
  localparam int TERM_W = 17;
  localparam int SUM_W = TERM_W + $clog2(NTERM);
  localparam int COORD_W = 25;
  localparam int LAST = 17;  // estimator stages

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic [NCO_W-1:0] angle_t;
  typedef logic [FOE_CORDIC_STEPS-1:0][NCO_W-1:0] atan_t;

  // The generated table is an unpacked array, the CORDIC takes a packed one.
  function automatic atan_t atan_table();
    atan_t table_packed;
    for (int step = 0; step < FOE_CORDIC_STEPS; step++) begin
      table_packed[step] = FOE_ATAN[step];
    end
    return table_packed;
  endfunction

  // ELIGIBLE WORDS
  // Lane 0 is differenced against the last lane of the word before, so both must be clean.
  logic [LAST:1] valid_e;
  logic clean_previous;
  kd_sym_t [NPOL-1:0] symbol_previous;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_previous <= 1'b0;
      valid_e        <= '0;
    end else begin
      clean_previous <= detect_clean_e0;
      valid_e        <= {valid_e[LAST-1:1], detect_clean_e0 && clean_previous};
    end
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      symbol_previous[pol] <= detect_symbol_e0[pol][P-1];
    end
  end

  // STAGES 1 TO 5: TERM SLICES
  term_t [NTERM-1:0] term_re_e5;
  term_t [NTERM-1:0] term_im_e5;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
    for (genvar lane = 0; lane < BLOCK; lane++) begin : g_lane
      kd_sym_t earlier_e0;

      if (lane == 0) begin : g_first
        assign earlier_e0 = symbol_previous[pol];
      end else begin : g_next
        assign earlier_e0 = detect_symbol_e0[pol][lane-1];
      end

      kd_foe_detect_term u_term (
          .clk            (clk),
          .term_current_e0(detect_symbol_e0[pol][lane]),
          .term_earlier_e0(earlier_e0),
          .term_re_e5     (term_re_e5[BLOCK*pol+lane]),
          .term_im_e5     (term_im_e5[BLOCK*pol+lane])
      );
    end
  end

  // STAGES 6 TO 8: SUM OF ALL TERMS
  logic signed [SUM_W-1:0] sum_re_e8;
  logic signed [SUM_W-1:0] sum_im_e8;

  kd_foe_detect_sum #(
      .TERM_W(TERM_W)
  ) u_sum_re (
      .clk         (clk),
      .sum_terms_e5(term_re_e5),
      .sum_total_e8(sum_re_e8)
  );

  kd_foe_detect_sum #(
      .TERM_W(TERM_W)
  ) u_sum_im (
      .clk         (clk),
      .sum_terms_e5(term_im_e5),
      .sum_total_e8(sum_im_e8)
  );

  // STAGES 9 TO 17: HALF-PLANE TURN, THEN CORDIC, TWO STEPS EACH
  angle_t angle_e17;

  kd_frame_cordic_pipe #(
      .IN_W   (SUM_W),
      .COORD_W(COORD_W),
      .STEPS  (FOE_CORDIC_STEPS),
      .ATAN   (atan_table())
  ) u_cordic (
      .clk           (clk),
      .pipe_re_in    (sum_re_e8),
      .pipe_im_in    (sum_im_e8),
      .pipe_angle_out(angle_e17)
  );

  // ESTIMATE
  // The angle is four times the phase step per symbol.
  assign detect_error_e17 = ERROR_W'($signed(angle_e17) >>> 2);
  assign detect_valid_e17 = valid_e[LAST];

endmodule
