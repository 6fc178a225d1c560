// Input power, clip count and loss-of-signal qualification.
module kd_ingest_monitor
  import kd_pkg::*;
  import kd_ingest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kd_adc_t [NLANE-1:0][S-1:0] ingest_word_s1,
    input logic                       ingest_valid_s7,
    input logic                       ingest_valid_s11,
    input logic    [     15:0]        cfg_los_threshold,  // word in stage 7
    input logic    [     15:0]        cfg_los_count,      // word in stage 11

    output logic        ingest_low_power_s8,
    output logic        ingest_low_power_s9,
    output logic        ingest_low_power_s12,
    output logic        ingest_los,
    output logic [15:0] ingest_clips_s12
);

  localparam int TERMS = NLANE * S;
  localparam int SQUARE_W = 2 * ADC_W;
  localparam int POWER_W = SQUARE_W + $clog2(TERMS) + 1;
  localparam int CLIP_W = 2;
  localparam int CLIPS_W = CLIP_W + $clog2(TERMS);
  localparam int COUNT_W = 16;

  typedef logic signed [POWER_W-1:0] power_t;

  // STAGE 2: SQUARES AND CLIPS
  // Invalid words arrive as zeros, so they count no clips.
  logic [TERMS-1:0][SQUARE_W-1:0] ingest_square_s2;
  logic [TERMS-1:0][  CLIP_W-1:0] ingest_clip_s2;

  for (genvar lane = 0; lane < NLANE; lane++) begin : g_lane
    for (genvar n = 0; n < S; n++) begin : g_sample
      kd_ingest_monitor_sample u_sample (
          .clk              (clk),
          .monitor_sample_s1(ingest_word_s1[lane][n]),
          .monitor_square_s2(ingest_square_s2[lane*S+n]),
          .monitor_clip_s2  (ingest_clip_s2[lane*S+n])
      );
    end
  end

  // WORD SUMS
  power_t                    ingest_power_s7;
  logic signed [CLIPS_W-1:0] ingest_clips_s7;

  kd_ingest_sum #(
      .COUNT (TERMS),
      .IN_W  (SQUARE_W),
      .OUT_W (POWER_W),
      .STAGES(SUM_STAGES)
  ) u_power_sum (
      .clk  (clk),
      .terms(ingest_square_s2),
      .total(ingest_power_s7)
  );

  kd_ingest_sum #(
      .COUNT (TERMS),
      .IN_W  (CLIP_W),
      .OUT_W (CLIPS_W),
      .STAGES(SUM_STAGES)
  ) u_clip_sum (
      .clk  (clk),
      .terms(ingest_clip_s2),
      .total(ingest_clips_s7)
  );

  // STAGE 8: LOW POWER
  // Mean power below THRESHOLD is a word sum below 4 * S * THRESHOLD = 5 * P * THRESHOLD.
  power_t threshold_power;

  assign threshold_power = (power_t'(cfg_los_threshold) << ($clog2(
      P
  ) + 2)) + (power_t'(cfg_los_threshold) << $clog2(
      P
  ));

  logic [12:8] ingest_low_power_q;
  logic [15:0] ingest_clips_q[12:8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_low_power_q <= '0;
    end else begin
      ingest_low_power_q <= {
        ingest_low_power_q[11:8], ingest_valid_s7 && (ingest_power_s7 < threshold_power)
      };
    end
  end

  always_ff @(posedge clk) begin
    ingest_clips_q[8] <= 16'(unsigned'(ingest_clips_s7));
    for (int stage = 9; stage <= 12; stage++) begin
      ingest_clips_q[stage] <= ingest_clips_q[stage-1];
    end
  end

  assign ingest_low_power_s8  = ingest_low_power_q[8];
  assign ingest_low_power_s9  = ingest_low_power_q[9];
  assign ingest_low_power_s12 = ingest_low_power_q[12];
  assign ingest_clips_s12     = ingest_clips_q[12];

  // LOSS OF SIGNAL
  // LOS toggles after COUNT valid words in a row disagree with it, COUNT = 0 acts as 1.
  logic [COUNT_W-1:0] los_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      los_run    <= '0;
      ingest_los <= 1'b0;
    end else if (ingest_valid_s11) begin
      if (ingest_low_power_q[11] == ingest_los) begin
        los_run <= '0;
      end else if (32'(los_run) + 1 >= 32'(cfg_los_count)) begin
        los_run    <= '0;
        ingest_los <= !ingest_los;
      end else begin
        los_run <= los_run + 1'b1;
      end
    end
  end

endmodule
