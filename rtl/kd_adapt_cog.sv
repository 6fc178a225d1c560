// Tap energy centre: timing steer and the mirror centre of the X row.
module kd_adapt_cog
  import kd_pkg::*;
  import kd_adapt_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  kd_tap_t     [    NPOL-1:0][NPOL-1:0][NTAP-1:0] taps,
    input  logic                                           taps_updated,
    input  logic        [ SHIFT_W-1:0]                     cog_shift,
    input  logic                                           seq_reload,
    output logic signed [   COG_W-1:0]                     adapt_timing_cog,
    output logic signed [OFFSET_W-1:0]                     mirror_offset
);

  localparam int ROW_W = ENERGY_W - 2;  // one row, four squares
  localparam int DISTANCE_W = 5;  // tap distance from a row centre, -14 .. 14
  localparam int WEIGHT_W = ROW_W + DISTANCE_W + 1;
  localparam int TOTAL_W = 28;
  localparam int XMOMENT_W = 32;
  localparam int ROW_MOMENT_W = MOMENT_W;
  localparam int RESIDUAL_W = MOMENT_W + 1;
  localparam int PARTS = 4;
  localparam int MEASURE_DEPTH = 5;
  localparam int CENTRE_MAX = NTAP / 2;

  function automatic int part_end(int part);
    return (PARTS * part + PARTS < NTAP) ? PARTS * part + PARTS : NTAP;
  endfunction

  // ROW CENTRES
  // One integer centre per row, moved by one tap whenever the residual centre of a measured set
  // passes half a tap. The steer then trims only the fraction of a tap, because a whole-tap
  // offset of a row is a valid equalizer and the timing detector cannot be held more than half a
  // T/2 sample away from its root.
  logic signed [DISTANCE_W-1:0] row_centre_q[NPOL];
  logic signed [DISTANCE_W-1:0] row_centre_next[NPOL];
  logic signed [DISTANCE_W-1:0] centre_used_q[3:MEASURE_DEPTH][NPOL];

  // STAGES 1 TO 3: ONE SLICE PER TAP POSITION
  logic signed [WEIGHT_W-1:0] weight_row_c3[NTAP][NPOL];
  logic signed [WEIGHT_W-1:0] weight_all_c3[NTAP];
  logic signed [WEIGHT_W-1:0] weight_x_c3[NTAP];
  logic [ROW_W-1:0] energy_c3[NTAP][NPOL];

  for (genvar tap = 0; tap < NTAP; tap++) begin : g_tap
    kd_adapt_cog_tap u_tap (
        .clk            (clk),
        .tap_offset     (DISTANCE_W'(tap - CENTRE)),
        .taps           ({taps[1][1][tap], taps[1][0][tap], taps[0][1][tap], taps[0][0][tap]}),
        .row_centre_next(row_centre_next),
        .weight_row_c3(weight_row_c3[tap]),
        .weight_all_c3(weight_all_c3[tap]),
        .weight_x_c3  (weight_x_c3[tap]),
        .energy_c3    (energy_c3[tap])
    );
  end

  // STAGES 4 AND 5: SUMS OVER THE TAPS
  logic signed [RESIDUAL_W-1:0] residual_part_c4[PARTS];
  logic signed [ROW_MOMENT_W-1:0] row_part_c4[NPOL][PARTS];
  logic signed [XMOMENT_W-1:0] moment_x_part_c4[PARTS];
  logic [TOTAL_W-1:0] energy_part_c4[NPOL][PARTS];
  logic signed [RESIDUAL_W-1:0] residual_c5;
  logic signed [ROW_MOMENT_W-1:0] row_moment_c5[NPOL];
  logic signed [XMOMENT_W-1:0] moment_x_c5;
  logic [TOTAL_W-1:0] energy_c5[NPOL];

  always_ff @(posedge clk) begin
    centre_used_q[3] <= row_centre_q;
    for (int part = 0; part < PARTS; part++) begin
      logic signed [RESIDUAL_W-1:0] residual_sum;
      logic signed [XMOMENT_W-1:0] moment_x_sum;
      logic signed [ROW_MOMENT_W-1:0] row_sum[NPOL];
      logic [TOTAL_W-1:0] energy_sum[NPOL];
      residual_sum = '0;
      moment_x_sum = '0;
      row_sum = '{default: '0};
      energy_sum = '{default: '0};
      for (int tap = PARTS * part; tap < part_end(part); tap++) begin
        residual_sum += RESIDUAL_W'(weight_all_c3[tap]);
        moment_x_sum += XMOMENT_W'(weight_x_c3[tap]);
        for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
          row_sum[out_pol] += ROW_MOMENT_W'(weight_row_c3[tap][out_pol]);
          energy_sum[out_pol] += TOTAL_W'(energy_c3[tap][out_pol]);
        end
      end
      residual_part_c4[part] <= residual_sum;
      moment_x_part_c4[part] <= moment_x_sum;
      for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
        row_part_c4[out_pol][part] <= row_sum[out_pol];
        energy_part_c4[out_pol][part] <= energy_sum[out_pol];
      end
    end
    centre_used_q[4] <= centre_used_q[3];

    residual_c5 <= residual_part_c4[0] + residual_part_c4[1] + residual_part_c4[2]
        + residual_part_c4[3];
    moment_x_c5 <= moment_x_part_c4[0] + moment_x_part_c4[1] + moment_x_part_c4[2]
        + moment_x_part_c4[3];
    for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
      row_moment_c5[out_pol] <= row_part_c4[out_pol][0] + row_part_c4[out_pol][1]
          + row_part_c4[out_pol][2] + row_part_c4[out_pol][3];
      energy_c5[out_pol] <= energy_part_c4[out_pol][0] + energy_part_c4[out_pol][1]
          + energy_part_c4[out_pol][2] + energy_part_c4[out_pol][3];
    end
    centre_used_q[5] <= centre_used_q[4];
  end

  // CENTRE TRACKING
  // Strict comparisons keep an empty row at its centre. The measure pipeline holds no set of
  // its own for five clocks after reset, so the tracker waits for it.
  localparam int TRACK_W = ROW_MOMENT_W + 1;

  logic [MEASURE_DEPTH-1:0] measured_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      measured_q <= '0;
    end else begin
      measured_q <= {measured_q[MEASURE_DEPTH-2:0], 1'b1};
    end
  end

  // The next centres also go to the tap slices, which take their distances a clock ahead.
  always_comb begin
    for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
      logic signed [TRACK_W-1:0] twice;
      logic signed [TRACK_W-1:0] energy;
      logic signed [DISTANCE_W-1:0] centre;
      twice = TRACK_W'(row_moment_c5[out_pol]) <<< 1;
      energy = TRACK_W'(energy_c5[out_pol]);
      centre = centre_used_q[MEASURE_DEPTH][out_pol];
      if (twice > energy && centre < DISTANCE_W'(CENTRE_MAX)) begin
        centre = centre + 1'b1;
      end else if (twice < -energy && centre > DISTANCE_W'(-CENTRE_MAX)) begin
        centre = centre - 1'b1;
      end
      row_centre_next[out_pol] = measured_q[MEASURE_DEPTH-1] ? centre : row_centre_q[out_pol];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_centre_q <= '{default: '0};
    end else if (measured_q[MEASURE_DEPTH-1]) begin
      row_centre_q <= row_centre_next;
    end
  end

  // UPDATE FLAG
  logic [MEASURE_DEPTH-1:0] updated_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      updated_q <= '0;
    end else begin
      updated_q <= {updated_q[MEASURE_DEPTH-2:0], taps_updated};
    end
  end

  // COG ACCUMULATOR
  // The set of cycle c is measured in c + 5 and integrated at the end of that cycle. The clamp
  // keeps the steer within a quarter of a T/2 sample, well inside the detector's half sample.
  localparam int COG_LIMIT = 1 << (COG_ACC_W - 2);
  localparam logic signed [COG_ACC_W:0] COG_ACC_MAX = (COG_ACC_W + 1)'(COG_LIMIT - 1);
  localparam logic signed [COG_ACC_W:0] COG_ACC_MIN = (COG_ACC_W + 1)'(-COG_LIMIT);
  localparam int COG_SUM_W = RESIDUAL_W + 1;

  logic signed [COG_ACC_W-1:0] cog_q;
  logic signed [COG_SUM_W-1:0] cog_sum;

  assign cog_sum = COG_SUM_W'(cog_q) + COG_SUM_W'(residual_c5 >>> cog_shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cog_q <= '0;
    end else if (seq_reload) begin
      cog_q <= '0;
    end else if (updated_q[MEASURE_DEPTH-1]) begin
      if (cog_sum > COG_SUM_W'(COG_ACC_MAX)) begin
        cog_q <= COG_ACC_MAX[COG_ACC_W-1:0];
      end else if (cog_sum < COG_SUM_W'(COG_ACC_MIN)) begin
        cog_q <= COG_ACC_MIN[COG_ACC_W-1:0];
      end else begin
        cog_q <= cog_sum[COG_ACC_W-1:0];
      end
    end
  end

  assign adapt_timing_cog = cog_q[COG_ACC_W-1-:COG_W];

  // MIRROR CENTRE
  // Nearest even offset of Dx / Ex, found by comparing Dx with odd multiples of Ex.
  localparam int CMP_W = XMOMENT_W + 1;

  logic signed [CMP_W-1:0] energy_one;
  logic signed [CMP_W-1:0] energy_three;
  logic signed [CMP_W-1:0] energy_five;
  logic signed [CMP_W-1:0] moment_x_wide;

  assign energy_one    = CMP_W'(energy_c5[0]);
  assign energy_three  = CMP_W'(energy_c5[0]) + CMP_W'({energy_c5[0], 1'b0});
  assign energy_five   = CMP_W'(energy_c5[0]) + CMP_W'({energy_c5[0], 2'b0});
  assign moment_x_wide = CMP_W'(moment_x_c5);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mirror_offset <= '0;
    end else if (energy_c5[0] == '0) begin
      mirror_offset <= '0;
    end else if (moment_x_wide < -energy_five) begin
      mirror_offset <= OFFSET_W'(-6);
    end else if (moment_x_wide < -energy_three) begin
      mirror_offset <= OFFSET_W'(-4);
    end else if (moment_x_wide < -energy_one) begin
      mirror_offset <= OFFSET_W'(-2);
    end else if (moment_x_wide < energy_one) begin
      mirror_offset <= OFFSET_W'(0);
    end else if (moment_x_wide < energy_three) begin
      mirror_offset <= OFFSET_W'(2);
    end else if (moment_x_wide < energy_five) begin
      mirror_offset <= OFFSET_W'(4);
    end else begin
      mirror_offset <= OFFSET_W'(6);
    end
  end

endmodule
