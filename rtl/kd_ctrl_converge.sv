// Modulus-spread test that tells the sequencer when CMA has separated the two outputs.
module kd_ctrl_converge
  import kd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      cfg_mode_16qam,
    input kd_seq_state_e             seq_state,
    input kd_sym_t [NPOL-1:0][P-1:0] mimo_ctrl_data,
    input logic                      mimo_ctrl_clean,
    input logic                      adapt_ctrl_reinit,

    output logic converge_seq_done  // both outputs passed, held until the run ends
);

  localparam int LANES = 8;  // symbols per polarization per clock
  localparam int GROUP = LANES / 2;  // lanes per partial sum
  localparam int WINDOW = 64;  // clean words per window
  localparam int WINDOW_W = $clog2(WINDOW);
  localparam int MAG_DROP = 4;  // LSBs dropped before squaring
  localparam int MAG_W = 8;
  localparam int POWER_W = 2 * MAG_W + 1;
  localparam int GROUP_SUM_W = POWER_W + $clog2(GROUP);
  localparam int ACC_W = GROUP_SUM_W + 1 + WINDOW_W;
  localparam int MEAN_SHIFT = $clog2(LANES * WINDOW);
  localparam int RATIO_SHIFT = 5;

  // Spread limits in 1/32 of the mean modulus. Clean 16QAM gives 0.40 and 16QAM at 14.4 dB 0.50,
  // against 0.55 with a tenth of the other polarization mixed in. The QPSK limit sits between
  // QPSK at 7.3 dB Es/N0 (0.42) and QPSK mixed at equal power (0.50), because detection opens
  // only on a pass and QPSK must acquire down to that Es/N0.
  localparam int LIMIT_16QAM = 17;
  localparam int LIMIT_QPSK = 14;

  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic [GROUP_SUM_W-1:0] group_sum_t;

  // The MIMO output is clamped at SYM_CLAMP, which needs MAG_W bits after the drop. Only the
  // most negative code goes past it.
  function automatic mag_t magnitude(input logic signed [SYM_W-1:0] value);
    logic [SYM_W-1:0] folded;
    logic [SYM_W-MAG_DROP-1:0] dropped;
    folded  = value[SYM_W-1] ? SYM_W'(-value) : SYM_W'(value);
    dropped = (SYM_W - MAG_DROP)'(folded >> MAG_DROP);
    return dropped > (SYM_W - MAG_DROP)'(2 ** MAG_W - 1) ? '1 : dropped[MAG_W-1:0];
  endfunction

  // STAGE 1: LANE PICK AND MAGNITUDES
  mag_t [NPOL-1:0][LANES-1:0] re_s1;
  mag_t [NPOL-1:0][LANES-1:0] im_s1;
  logic [              4:1] clean_q;
  logic                     converge_clear;

  // A reinitialized row starts the test again
  assign converge_clear = seq_state != SEQ_CMA || adapt_ctrl_reinit;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        re_s1[pol][lane] <= magnitude(mimo_ctrl_data[pol][lane*(P/LANES)].re);
        im_s1[pol][lane] <= magnitude(mimo_ctrl_data[pol][lane*(P/LANES)].im);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_q <= '0;
    end else if (converge_clear) begin
      clean_q <= '0;
    end else begin
      clean_q <= {clean_q[3:1], mimo_ctrl_clean};
    end
  end

  // STAGE 2: MODULUS
  power_t [NPOL-1:0][LANES-1:0] power_s2;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        power_s2[pol][lane] <= POWER_W'(re_s1[pol][lane] * re_s1[pol][lane])
                             + POWER_W'(im_s1[pol][lane] * im_s1[pol][lane]);
      end
    end
  end

  // STAGE 3: SPREAD ABOUT THE LAST WINDOW'S MEAN
  power_t [NPOL-1:0]            mean_q;
  power_t [NPOL-1:0][LANES-1:0] spread_s3;
  power_t [NPOL-1:0][LANES-1:0] power_s3;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        spread_s3[pol][lane] <= power_s2[pol][lane] > mean_q[pol]
                              ? power_s2[pol][lane] - mean_q[pol]
                              : mean_q[pol] - power_s2[pol][lane];
        power_s3[pol][lane]  <= power_s2[pol][lane];
      end
    end
  end

  // STAGE 4: PARTIAL SUMS OF FOUR LANES
  group_sum_t [NPOL-1:0][1:0] spread_sum_s4;
  group_sum_t [NPOL-1:0][1:0] power_sum_s4;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int half = 0; half < 2; half++) begin
        group_sum_t spread_sum;
        group_sum_t power_sum;
        spread_sum = '0;
        power_sum  = '0;
        for (int lane = 0; lane < GROUP; lane++) begin
          spread_sum += GROUP_SUM_W'(spread_s3[pol][half*GROUP+lane]);
          power_sum  += GROUP_SUM_W'(power_s3[pol][half*GROUP+lane]);
        end
        spread_sum_s4[pol][half] <= spread_sum;
        power_sum_s4[pol][half]  <= power_sum;
      end
    end
  end

  // WINDOW SUMS
  // The first window of a run only sets the mean, so its spread is not judged.
  logic [    NPOL-1:0][ACC_W-1:0] spread_acc_q;
  logic [    NPOL-1:0][ACC_W-1:0] power_acc_q;
  logic [WINDOW_W-1:0]            count_q;
  logic                           mean_valid_q;
  logic                           judge_q;
  logic [    NPOL-1:0]            pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spread_acc_q <= '0;
      power_acc_q  <= '0;
      count_q      <= '0;
      mean_valid_q <= 1'b0;
      judge_q      <= 1'b0;
      mean_q       <= '0;
    end else if (converge_clear) begin
      spread_acc_q <= '0;
      power_acc_q  <= '0;
      count_q      <= '0;
      mean_valid_q <= 1'b0;
      judge_q      <= 1'b0;
      mean_q       <= '0;
    end else begin
      judge_q <= 1'b0;
      if (clean_q[4]) begin
        count_q <= count_q + 1'b1;
        if (count_q == WINDOW_W'(WINDOW - 1)) begin
          spread_acc_q <= '0;
          power_acc_q  <= '0;
          mean_valid_q <= 1'b1;
          judge_q      <= mean_valid_q;
          for (int pol = 0; pol < NPOL; pol++) begin
            mean_q[pol] <= power_t'((power_acc_q[pol] + ACC_W'(power_sum_s4[pol][0])
                                     + ACC_W'(power_sum_s4[pol][1])) >> MEAN_SHIFT);
          end
        end else begin
          for (int pol = 0; pol < NPOL; pol++) begin
            spread_acc_q[pol] <= spread_acc_q[pol] + ACC_W'(spread_sum_s4[pol][0])
                               + ACC_W'(spread_sum_s4[pol][1]);
            power_acc_q[pol] <= power_acc_q[pol] + ACC_W'(power_sum_s4[pol][0])
                              + ACC_W'(power_sum_s4[pol][1]);
          end
        end
      end
    end
  end

  // JUDGEMENT
  // The closing word of a window sets the mean but is left out of both window sums, so the
  // test compares sums over the same words.
  logic [NPOL-1:0][ACC_W+RATIO_SHIFT-1:0] spread_last_q;
  logic [NPOL-1:0][ACC_W+RATIO_SHIFT-1:0] limit_q;

  always_ff @(posedge clk) begin
    if (clean_q[4] && count_q == WINDOW_W'(WINDOW - 1)) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        spread_last_q[pol] <= (ACC_W + RATIO_SHIFT)'(spread_acc_q[pol]) << RATIO_SHIFT;
        limit_q[pol] <= cfg_mode_16qam
                      ? (ACC_W + RATIO_SHIFT)'(power_acc_q[pol]) * (ACC_W + RATIO_SHIFT)'(LIMIT_16QAM)
                      : (ACC_W + RATIO_SHIFT)'(power_acc_q[pol]) * (ACC_W + RATIO_SHIFT)'(LIMIT_QPSK);
      end
    end
  end

  always_comb begin
    for (int pol = 0; pol < NPOL; pol++) begin
      pass[pol] = spread_last_q[pol] < limit_q[pol];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      converge_seq_done <= 1'b0;
    end else if (converge_clear) begin
      converge_seq_done <= 1'b0;
    end else if (judge_q && (&pass)) begin
      converge_seq_done <= 1'b1;
    end
  end

endmodule
