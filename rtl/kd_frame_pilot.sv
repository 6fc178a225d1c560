// Pilot correlation and energy at the phase-search output, for the noise estimate.
module kd_frame_pilot
  import kd_pkg::*;
  import kd_seq_pkg::*;
  import kd_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kd_sym_t [P-1:0] cpr_pilot_data,
    /* verilator lint_off UNUSEDSIGNAL */
    input kd_sb_t          cpr_pilot_sb,      // tag and commit are not used
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            frame_pilot_hold,  // loss of signal
    input logic            frame_pilot_pol,   // reference polarization, 1 = Y
    input logic            frame_pilot_conj,

    output logic                 pilot_frame_done,       // one clock
    output logic                 pilot_frame_clean,      // every word clean, no sum saturated
    output logic [NOISE_R_W-1:0] pilot_frame_corner,
    output logic [NOISE_S_W-1:0] pilot_frame_magnitude,
    output logic [NOISE_E_W-1:0] pilot_frame_energy,

    output logic [PILOT_SLOTS-1:0]      pilot_frame_present_s3,
    output logic [PILOT_SLOTS-1:0][1:0] pilot_frame_turn_s3,     // quarter turns off the reference
    output logic                        pilot_frame_clean_s3
);

  localparam int OFFSET_W = $clog2(PILOT_SPACING);
  localparam int SLOT_W = $clog2(PILOT_SLOTS) + 1;
  localparam logic [SF_POS_W-1:0] LAST_PILOT = SF_POS_W'(SF_SYMBOLS - PILOT_SPACING);

  // SLOT SELECT
  // Pilots sit on every 64th lane, starting at the lane that brings the position to a multiple
  // of 64. Slot k takes lane offset + 64 k, which below P = 64 exists only in some words.
  logic [OFFSET_W-1:0] offset;

  assign offset = OFFSET_W'(-cpr_pilot_sb.pos[OFFSET_W-1:0]);

  kd_sym_t [PILOT_SLOTS-1:0]      slot_data_s1;
  logic    [PILOT_SLOTS-1:0][1:0] slot_bits_s1;
  logic    [PILOT_SLOTS-1:0]      slot_pilot_s1;

  // The slot data share the position decode of the pilot flags, so they take the reset with them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_data_s1  <= '0;
      slot_bits_s1  <= '0;
      slot_pilot_s1 <= '0;
    end else begin
      for (int slot = 0; slot < PILOT_SLOTS; slot++) begin
        int                       lane;
        logic [     SF_POS_W-1:0] symbol;
        logic [PILOT_INDEX_W-1:0] index;
        lane = slot * PILOT_SPACING + int'(offset);
        symbol = cpr_pilot_sb.pos + SF_POS_W'(lane);
        index = PILOT_INDEX_W'(symbol[SF_POS_W-1:OFFSET_W] - TRAIN_LEN / PILOT_SPACING);
        slot_data_s1[slot] <= cpr_pilot_data[LANE_W'(lane)];
        slot_bits_s1[slot] <= 2'((frame_pilot_pol ? PILOT_Y : PILOT_X) >> (2 * index));
        slot_pilot_s1[slot] <= 1'b0;
        if (cpr_pilot_sb.pos_valid && lane < P && symbol >= SF_POS_W'(TRAIN_LEN)) begin
          slot_pilot_s1[slot] <= 1'b1;
        end
      end
    end
  end

  // CONTROL
  logic has_pilot;
  logic has_first;
  logic has_last;

  always_comb begin
    has_pilot = 1'b0;
    has_first = 1'b0;
    has_last  = 1'b0;
    for (int slot = 0; slot < PILOT_SLOTS; slot++) begin
      int                   lane;
      logic [SF_POS_W-1:0] symbol;
      lane   = slot * PILOT_SPACING + int'(offset);
      symbol = cpr_pilot_sb.pos + SF_POS_W'(lane);
      if (cpr_pilot_sb.pos_valid && lane < P) begin
        has_pilot = has_pilot || symbol >= SF_POS_W'(TRAIN_LEN);
        has_first = has_first || symbol == SF_POS_W'(TRAIN_LEN);
        has_last  = has_last || symbol == LAST_PILOT;
      end
    end
  end

  // TERMS
  // The difference of the quadrants is the quarter turn of the pilot against its reference. The
  // corner term takes each pilot on the corner of its own quadrant, so a pilot that a slip turned
  // before its correction is not counted as noise.

  logic signed [NOISE_TERM_W-1:0] slot_corner_s2[PILOT_SLOTS];
  logic [ENERGY_TERM_W-1:0] slot_energy_s2[PILOT_SLOTS];
  logic [PILOT_SLOTS-1:0] slot_pilot_s2;
  logic [PILOT_SLOTS-1:0][1:0] slot_turn_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_pilot_s2 <= '0;
    end else begin
      slot_pilot_s2 <= slot_pilot_s1;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < PILOT_SLOTS; slot++) begin
      slot_turn_s2[slot] <=
          sign_quadrant(slot_data_s1[slot].re[SYM_W-1], slot_data_s1[slot].im[SYM_W-1]) -
          sign_quadrant(slot_bits_s1[slot][0], slot_bits_s1[slot][1] ^ frame_pilot_conj);
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < PILOT_SLOTS; slot++) begin
      if (slot_pilot_s1[slot]) begin
        slot_corner_s2[slot]     <= corner_term(slot_data_s1[slot]);
        slot_energy_s2[slot] <= ENERGY_TERM_W'(symbol_energy(slot_data_s1[slot]));
      end else begin
        slot_corner_s2[slot]     <= '0;
        slot_energy_s2[slot] <= '0;
      end
    end
  end

  // WORD SUM
  logic signed [NOISE_TERM_W+SLOT_W-1:0] word_corner_s3;
  logic        [            NOISE_E_W-1:0] word_energy_s3;

  always_ff @(posedge clk) begin
    logic signed [NOISE_TERM_W+SLOT_W-1:0] re;
    logic        [            NOISE_E_W-1:0] energy;
    re     = '0;
    energy = '0;
    for (int slot = 0; slot < PILOT_SLOTS; slot++) begin
      re     = re + (NOISE_TERM_W + SLOT_W)'(slot_corner_s2[slot]);
      energy = energy + NOISE_E_W'(slot_energy_s2[slot]);
    end
    word_corner_s3     <= re;
    word_energy_s3 <= energy;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_frame_present_s3 <= '0;
    end else begin
      pilot_frame_present_s3 <= slot_pilot_s2;
    end
  end

  always_ff @(posedge clk) begin
    pilot_frame_turn_s3 <= slot_turn_s2;
  end

  // WORD CLEAN
  logic [2:0] clean_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_pipe <= '0;
    end else begin
      clean_pipe <= {clean_pipe[1:0], cpr_pilot_sb.valid && cpr_pilot_sb.clean && !frame_pilot_hold};
    end
  end

  assign pilot_frame_clean_s3 = clean_pipe[2];

  // MAGNITUDES
  // The energy of a clamped symbol stays below 2^24, so its top bits are dropped.
  localparam int MAGNITUDE_DELAY = PILOT_ROOT_W / 2 + 1;  // clocks from the word sums at s3

  logic [PILOT_ROOT_W:0] slot_magnitude[PILOT_SLOTS];

  for (genvar slot = 0; slot < PILOT_SLOTS; slot++) begin : g_magnitude
    kd_frame_magnitude #(
        .ROOT_W(PILOT_ROOT_W)
    ) u_magnitude (
        .clk             (clk),
        .magnitude_energy((2 * PILOT_ROOT_W)'(slot_energy_s2[slot])),
        .magnitude_root  (slot_magnitude[slot])
    );
  end

  logic [NOISE_S_W-1:0] word_magnitude;

  always_ff @(posedge clk) begin
    logic [NOISE_S_W-1:0] magnitude;
    magnitude = '0;
    for (int slot = 0; slot < PILOT_SLOTS; slot++) begin
      magnitude = magnitude + NOISE_S_W'(slot_magnitude[slot]);
    end
    word_magnitude <= magnitude;
  end

  // ACCUMULATION
  // The window opens on the word with pilot 0 and closes on the word with pilot 251. The sums
  // follow MAGNITUDE_DELAY clocks behind the window, and so does the result.
  logic sum_add;
  logic sum_restart;
  logic window_done;
  logic window_clean;

  // WINDOW FLAGS
  // The first clock of the window's flag delay is taken here, so the position compares end at a
  // register of this module and not at a port of the window.
  logic flag_active_q;
  logic flag_first_q;
  logic flag_last_q;
  logic flag_clean_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_active_q <= 1'b0;
      flag_first_q  <= 1'b0;
      flag_last_q   <= 1'b0;
      flag_clean_q  <= 1'b0;
    end else begin
      flag_active_q <= has_pilot;
      flag_first_q  <= has_first;
      flag_last_q   <= has_last;
      flag_clean_q  <= cpr_pilot_sb.valid && cpr_pilot_sb.clean && !frame_pilot_hold;
    end
  end

  kd_frame_window #(
      .DELAY(2)
  ) u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .window_active   (flag_active_q),
      .window_first    (flag_first_q),
      .window_last     (flag_last_q),
      .window_clean    (flag_clean_q),
      .window_add      (sum_add),
      .window_restart  (sum_restart),
      .window_done     (window_done),
      .window_all_clean(window_clean)
  );

  // The corner and energy word sums wait for the magnitudes, so the three sums close together
  // and all of them still hold the window when its done is seen. At P = 64 and above the next
  // window opens fewer than MAGNITUDE_DELAY words after the last pilot.
  logic [MAGNITUDE_DELAY-1:0]                             add_pipe;
  logic [MAGNITUDE_DELAY-1:0]                             restart_pipe;
  logic [MAGNITUDE_DELAY-1:0]                             done_pipe;
  logic [MAGNITUDE_DELAY-1:0][NOISE_TERM_W+SLOT_W-1:0] corner_pipe;
  logic [MAGNITUDE_DELAY-1:0][           NOISE_E_W-1:0] energy_pipe;
  logic                                                   add;
  logic                                                   restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_pipe     <= '0;
      restart_pipe <= '0;
      done_pipe    <= '0;
    end else begin
      add_pipe     <= {add_pipe[MAGNITUDE_DELAY-2:0], sum_add};
      restart_pipe <= {restart_pipe[MAGNITUDE_DELAY-2:0], sum_restart};
      done_pipe    <= {done_pipe[MAGNITUDE_DELAY-2:0], window_done};
    end
  end

  always_ff @(posedge clk) begin
    corner_pipe <= {corner_pipe[MAGNITUDE_DELAY-2:0], word_corner_s3};
    energy_pipe <= {energy_pipe[MAGNITUDE_DELAY-2:0], word_energy_s3};
  end

  assign add     = add_pipe[MAGNITUDE_DELAY-1];
  assign restart = restart_pipe[MAGNITUDE_DELAY-1];

  // SATURATING SUMS
  logic [NOISE_R_W:0] corner_next;
  logic [NOISE_E_W:0] energy_next;
  logic [NOISE_S_W:0] magnitude_next;

  assign corner_next = (NOISE_R_W + 1)'(restart ? '0 : pilot_frame_corner)
      + (NOISE_R_W + 1)'(corner_pipe[MAGNITUDE_DELAY-1]);
  assign energy_next = (NOISE_E_W + 1)'(restart ? '0 : pilot_frame_energy)
      + (NOISE_E_W + 1)'(energy_pipe[MAGNITUDE_DELAY-1]);
  assign magnitude_next = (NOISE_S_W + 1)'(restart ? '0 : pilot_frame_magnitude)
      + (NOISE_S_W + 1)'(word_magnitude);

  always_ff @(posedge clk) begin
    if (add) begin
      pilot_frame_corner    <= corner_next[NOISE_R_W] ? '1 : corner_next[NOISE_R_W-1:0];
      pilot_frame_energy    <= energy_next[NOISE_E_W] ? '1 : energy_next[NOISE_E_W-1:0];
      pilot_frame_magnitude <= magnitude_next[NOISE_S_W] ? '1 : magnitude_next[NOISE_S_W-1:0];
    end
  end

  logic sums_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums_full <= 1'b0;
    end else if (add) begin
      sums_full <= (sums_full && !restart) || corner_next[NOISE_R_W] || energy_next[NOISE_E_W]
          || magnitude_next[NOISE_S_W];
    end
  end

  assign pilot_frame_done  = done_pipe[MAGNITUDE_DELAY-1];
  assign pilot_frame_clean = window_clean && !sums_full;

endmodule
