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

  localparam int SQUARE_W = 2 * TAP_W - 1;  // |tap|^2 per component, at most 2047^2
  localparam int ROW_W = ENERGY_W - 2;  // one row, four squares
  localparam int WEIGHT_W = ENERGY_W + 4;  // energy times -7 .. 7
  localparam int TOTAL_W = 28;
  localparam int XMOMENT_W = 32;
  localparam int PARTS = 4;
  localparam int MEASURE_DEPTH = 5;

  // STAGE 1: SQUARES
  logic [NPOL-1:0][NPOL-1:0][NTAP-1:0][1:0][SQUARE_W-1:0] square_c1;

  always_ff @(posedge clk) begin
    for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
      for (int in_pol = 0; in_pol < NPOL; in_pol++) begin
        for (int tap = 0; tap < NTAP; tap++) begin
          square_c1[out_pol][in_pol][tap][0] <= SQUARE_W'(
              taps[out_pol][in_pol][tap].re * taps[out_pol][in_pol][tap].re);
          square_c1[out_pol][in_pol][tap][1] <= SQUARE_W'(
              taps[out_pol][in_pol][tap].im * taps[out_pol][in_pol][tap].im);
        end
      end
    end
  end

  // STAGE 2: ROW ENERGY PER TAP
  logic [NPOL-1:0][NTAP-1:0][ROW_W-1:0] row_energy_c2;

  always_ff @(posedge clk) begin
    for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
      for (int tap = 0; tap < NTAP; tap++) begin
        row_energy_c2[out_pol][tap] <= ROW_W'(square_c1[out_pol][0][tap][0])
            + ROW_W'(square_c1[out_pol][0][tap][1]) + ROW_W'(square_c1[out_pol][1][tap][0])
            + ROW_W'(square_c1[out_pol][1][tap][1]);
      end
    end
  end

  // STAGE 3: WEIGHTS
  // The weights -7 .. 7 are constants, so each product is one shift-add.
  logic signed [NTAP-1:0][WEIGHT_W-1:0] weight_all_c3;
  logic signed [NTAP-1:0][WEIGHT_W-1:0] weight_x_c3;
  logic [NTAP-1:0][ROW_W-1:0] energy_x_c3;

  always_ff @(posedge clk) begin
    for (int tap = 0; tap < NTAP; tap++) begin
      weight_all_c3[tap] <= $signed(WEIGHT_W'(tap - CENTRE))
          * $signed(WEIGHT_W'(ENERGY_W'(row_energy_c2[0][tap]) + ENERGY_W'(row_energy_c2[1][tap])));
      weight_x_c3[tap] <= $signed(WEIGHT_W'(tap - CENTRE))
          * $signed(WEIGHT_W'(row_energy_c2[0][tap]));
      energy_x_c3[tap] <= row_energy_c2[0][tap];
    end
  end

  // STAGES 4 AND 5: SUMS OVER THE TAPS
  // An element of a signed packed array is unsigned, so each weight is sign-extended by hand.
  logic signed [PARTS-1:0][MOMENT_W-1:0] moment_part_c4;
  logic signed [PARTS-1:0][XMOMENT_W-1:0] moment_x_part_c4;
  logic [PARTS-1:0][TOTAL_W-1:0] energy_x_part_c4;
  logic signed [MOMENT_W-1:0] moment_c5;
  logic signed [XMOMENT_W-1:0] moment_x_c5;
  logic [TOTAL_W-1:0] energy_x_c5;

  always_ff @(posedge clk) begin
    for (int part = 0; part < PARTS; part++) begin
      moment_part_c4[part] <= MOMENT_W'($signed(weight_all_c3[PARTS*part]))
          + MOMENT_W'($signed(weight_all_c3[PARTS*part+1]))
          + MOMENT_W'($signed(weight_all_c3[PARTS*part+2]))
          + ((PARTS * part + 3 < NTAP) ? MOMENT_W'($signed(weight_all_c3[(PARTS*part+3)%NTAP]))
                                       : '0);
      moment_x_part_c4[part] <= XMOMENT_W'($signed(weight_x_c3[PARTS*part]))
          + XMOMENT_W'($signed(weight_x_c3[PARTS*part+1]))
          + XMOMENT_W'($signed(weight_x_c3[PARTS*part+2]))
          + ((PARTS * part + 3 < NTAP) ? XMOMENT_W'($signed(weight_x_c3[(PARTS*part+3)%NTAP]))
                                       : '0);
      energy_x_part_c4[part] <= TOTAL_W'(energy_x_c3[PARTS*part])
          + TOTAL_W'(energy_x_c3[PARTS*part+1]) + TOTAL_W'(energy_x_c3[PARTS*part+2])
          + ((PARTS * part + 3 < NTAP) ? TOTAL_W'(energy_x_c3[(PARTS*part+3)%NTAP]) : '0);
    end
    moment_c5 <= moment_part_c4[0] + moment_part_c4[1] + moment_part_c4[2] + moment_part_c4[3];
    moment_x_c5 <= moment_x_part_c4[0] + moment_x_part_c4[1] + moment_x_part_c4[2]
        + moment_x_part_c4[3];
    energy_x_c5 <= energy_x_part_c4[0] + energy_x_part_c4[1] + energy_x_part_c4[2]
        + energy_x_part_c4[3];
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
  // The set of cycle c is measured in c + 5 and integrated at the end of that cycle.
  localparam logic signed [COG_ACC_W:0] COG_ACC_MAX = (COG_ACC_W + 1)'((1 << (COG_ACC_W - 1)) - 1);
  localparam logic signed [COG_ACC_W:0] COG_ACC_MIN = (COG_ACC_W + 1)'(-(1 << (COG_ACC_W - 1)));
  localparam int COG_SUM_W = MOMENT_W + 1;

  logic signed [COG_ACC_W-1:0] cog_q;
  logic signed [COG_SUM_W-1:0] cog_sum;

  assign cog_sum = COG_SUM_W'(cog_q) + COG_SUM_W'(moment_c5 >>> cog_shift);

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

  assign energy_one    = CMP_W'(energy_x_c5);
  assign energy_three  = CMP_W'(energy_x_c5) + CMP_W'({energy_x_c5, 1'b0});
  assign energy_five   = CMP_W'(energy_x_c5) + CMP_W'({energy_x_c5, 2'b0});
  assign moment_x_wide = CMP_W'(moment_x_c5);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mirror_offset <= '0;
    end else if (energy_x_c5 == '0) begin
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
