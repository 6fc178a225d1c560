// Carrier phase recovery by two-stage blind phase search with quadrant unwrap.
module kd_cpr
  import kd_pkg::*;
  import kd_cpr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kd_sym_t [NPOL-1:0][P-1:0] foe_cpr_data,
    input kd_sb_t                    foe_cpr_sb,

    // Only MODE_16QAM, CPR_ENABLE and the freeze are used here. The reference map is for pilot
    // slip correction, which is not built yet.
    /* verilator lint_off UNUSEDSIGNAL */
    input kd_cfg_t                            ctrl_all_cfg,
    input kd_seq_t                            ctrl_all_seq,
    input logic    [     1:0]                 frame_cpr_ref_map,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [NPOL-1:0][QUADRANT_W-1:0] frame_cpr_quadrant,
    input logic                               frame_cpr_quadrant_valid,

    output kd_sym_t [NPOL-1:0][P-1:0] cpr_demap_data,
    output kd_sb_t                    cpr_demap_sb,

    output kd_phase_t [  NPOL-1:0][NBLOCK-1:0] cpr_adapt_phase,
    output logic      [NBLOCK-1:0]             cpr_adapt_phase_valid,

    output logic [7:0] cpr_ctrl_slips,
    output logic       cpr_ctrl_sat
);

  localparam int WORD_W = NPOL * P * 2 * SYM_W;
  localparam int POINTER_W = 4;
  localparam int EARLY_DEPTH = 8;  // first delay, to the fine search
  localparam int LATE_DEPTH = 16;  // second delay, to the output rotation

  typedef struct packed {
    logic mode_16qam;
    logic enable;
  } cpr_cfg_t;

  localparam cpr_cfg_t CFG_RESET = '{mode_16qam: 1'b0, enable: 1'b1};

  // ACTIVE CONFIGURATION
  // The word that carries the commit marker is the first one under the new set.
  cpr_cfg_t cfg_active;
  cpr_cfg_t cfg_input;

  always_comb begin
    cfg_input = cfg_active;
    if (foe_cpr_sb.commit) begin
      cfg_input.mode_16qam = ctrl_all_cfg.mode_16qam;
      cfg_input.enable     = ctrl_all_cfg.cpr_enable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_active <= CFG_RESET;
    end else begin
      cfg_active <= cfg_input;
    end
  end

  // SIDEBAND AND CONFIGURATION PIPELINE
  // Stage k holds the word that was on the input ports k clocks ago.
  kd_sb_t   [CPR_DEPTH:1] sb_stage;
  cpr_cfg_t [CPR_DEPTH:1] cfg_stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_stage  <= '0;
      cfg_stage <= {CPR_DEPTH{CFG_RESET}};
    end else begin
      sb_stage[1]  <= foe_cpr_sb;
      cfg_stage[1] <= cfg_input;
      for (int stage = 2; stage <= CPR_DEPTH; stage++) begin
        sb_stage[stage]  <= sb_stage[stage-1];
        cfg_stage[stage] <= cfg_stage[stage-1];
      end
    end
  end

  // DATA DELAY
  logic [POINTER_W-1:0] write_pointer;
  logic [WORD_W-1:0] early_read;
  logic [WORD_W-1:0] late_read;
  kd_sym_t [NPOL-1:0][P-1:0] symbol_s7;
  kd_sym_t [NPOL-1:0][HISTORY-1:0] history_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
    end else begin
      write_pointer <= write_pointer + 1'b1;
    end
  end

  kd_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(EARLY_DEPTH)
  ) u_early_ram (
      .clk      (clk),
      .ram_write(1'b1),
      .ram_waddr(write_pointer[2:0]),
      .ram_wdata(foe_cpr_data),
      .ram_read (1'b1),
      .ram_raddr(write_pointer[2:0] - 3'd5),
      .ram_rdata(early_read)
  );

  always_ff @(posedge clk) begin
    symbol_s7 <= early_read;
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int index = 0; index < HISTORY; index++) begin
        history_s7[pol][index] <= (index + P < HISTORY) ? history_s7[pol][index+P] :
            symbol_s7[pol][index+P-HISTORY];
      end
    end
  end

  kd_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(LATE_DEPTH)
  ) u_late_ram (
      .clk      (clk),
      .ram_write(1'b1),
      .ram_waddr(write_pointer),
      .ram_wdata(symbol_s7),
      .ram_read (1'b1),
      .ram_raddr(write_pointer - 4'd15),
      .ram_rdata(late_read)
  );

  kd_sym_t [NPOL-1:0][P-1:0] symbol_s23;
  assign symbol_s23 = late_read;

  // UNWRAP HOLD
  // One decision per batch, taken when its estimates leave the search, so the held last phase
  // and the held quadrant always belong to the same batch.
  logic batch_clean_s15;
  logic hold_s15;

  assign batch_clean_s15 = sb_stage[15].clean && sb_stage[16].clean &&
      ((P > BLOCK) || sb_stage[17].clean);
  assign hold_s15 = ctrl_all_seq.freeze || !batch_clean_s15;

  // SEARCH, UNWRAP AND ROTATION PER POLARIZATION
  kd_cpr_raw_t [NPOL-1:0][NBLOCK-1:0] raw_s15;
  logic [NPOL-1:0] sat_s26;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
    logic [NBLOCK-1:0][ANGLE_W-1:0] coarse_angle_s7;
    kd_phase_t [NBLOCK-1:0] phase_s18;

    kd_cpr_coarse u_coarse (
        .clk                 (clk),
        .coarse_symbol_s0    (foe_cpr_data[pol]),
        .coarse_mode_16qam_s1(cfg_stage[1].mode_16qam),
        .coarse_angle_s7     (coarse_angle_s7)
    );

    kd_cpr_fine u_fine (
        .clk                 (clk),
        .fine_symbol_s7      (symbol_s7[pol]),
        .fine_history_s7     (history_s7[pol]),
        .fine_coarse_angle_s7(coarse_angle_s7),
        .fine_mode_16qam_s9  (cfg_stage[9].mode_16qam),
        .fine_raw_s15        (raw_s15[pol])
    );

    kd_cpr_unwrap u_unwrap (
        .clk                  (clk),
        .rst_n                (rst_n),
        .unwrap_raw_s15       (raw_s15[pol]),
        .unwrap_hold_s15      (hold_s15),
        .unwrap_quadrant      (frame_cpr_quadrant[pol]),
        .unwrap_quadrant_valid(frame_cpr_quadrant_valid),
        .unwrap_phase_s18     (phase_s18)
    );

    kd_cpr_rotate u_rotate (
        .clk              (clk),
        .rotate_phase_s18 (phase_s18),
        .rotate_symbol_s23(symbol_s23[pol]),
        .rotate_enable_s23(cfg_stage[23].enable),
        .rotate_symbol_s26(cpr_demap_data[pol]),
        .rotate_sat_s26   (sat_s26[pol])
    );
  end

  // EARLY ESTIMATES
  // Batch block b+1 is block b of the word that entered 15 clocks ago. The last block of that
  // word needs the next word and only reaches the unwrap.
  logic [NBLOCK-1:0] early_valid_s15;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_valid_s15 <= '0;
    end else begin
      for (int block = 0; block < NBLOCK; block++) begin
        early_valid_s15[block] <= (block < NBLOCK - 1) && sb_stage[14].clean && sb_stage[15].clean;
      end
    end
  end

  always_comb begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int block = 0; block < NBLOCK; block++) begin
        cpr_adapt_phase[pol][block] = '0;
        if (block < NBLOCK - 1 && cfg_stage[15].enable) begin
          cpr_adapt_phase[pol][block] = PHASE_W'(raw_s15[pol][(block+1)%NBLOCK]);
        end
      end
    end
  end

  assign cpr_adapt_phase_valid = early_valid_s15;

  // OUTPUT SIDEBAND
  // Windows reach one word back and one word ahead, so clean needs all three.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpr_demap_sb <= SB_IDLE;
    end else begin
      cpr_demap_sb <= sb_stage[CPR_DEPTH-1];
      cpr_demap_sb.clean <= sb_stage[CPR_DEPTH-2].clean && sb_stage[CPR_DEPTH-1].clean &&
          sb_stage[CPR_DEPTH].clean;
    end
  end

  // MONITORS
  // Pilot slip correction is not built, so no slip is ever counted.
  assign cpr_ctrl_slips = '0;
  assign cpr_ctrl_sat   = |sat_s26 && cpr_demap_sb.valid;

endmodule
