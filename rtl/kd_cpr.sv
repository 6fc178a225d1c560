// Carrier phase recovery by two-stage blind phase search with quadrant unwrap.
module kd_cpr
  import kd_pkg::*;
  import kd_seq_pkg::*;
  import kd_cpr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kd_sym_t [NPOL-1:0][P-1:0] foe_cpr_data,
    input kd_sb_t                    foe_cpr_sb,

    // Only MODE_16QAM, CPR_ENABLE, the freeze and the reacquire pulse are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input kd_cfg_t                            ctrl_all_cfg,
    input kd_seq_t                            ctrl_all_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [     1:0]                 frame_cpr_ref_map,
    input logic    [NPOL-1:0][QUADRANT_W-1:0] frame_cpr_quadrant,
    input logic                               frame_cpr_quadrant_valid,

    output kd_sym_t [NPOL-1:0][P-1:0] cpr_demap_data,
    output kd_sb_t                    cpr_demap_sb,

    output kd_phase_t [  NPOL-1:0][NBLOCK-1:0] cpr_adapt_phase,
    output logic      [NBLOCK-1:0]             cpr_adapt_phase_valid,

    output logic [NPOL-1:0][NENTRY-1:0] cpr_lock_checked,
    output logic [NPOL-1:0][NENTRY-1:0] cpr_lock_wrong,
    output logic [NPOL-1:0]             cpr_lock_corrected,

    output logic [7:0] cpr_ctrl_slips,
    output logic       cpr_ctrl_sat
);

  localparam int WORD_W = NPOL * P * 2 * SYM_W;
  localparam int POINTER_W = 4;
  localparam int EARLY_DEPTH = 8;  // first delay, to the fine search
  localparam int LATE_DEPTH = 16;  // second delay, to the output rotation
  localparam int SLOT_LAST = 16;  // the previous word's pilots are needed one clock longer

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
  kd_sym_t [NPOL-1:0][P-1:0] symbol_s6;
  kd_sym_t [NPOL-1:0][P-1:0] symbol_s7;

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

  assign symbol_s6 = early_read;

  always_ff @(posedge clk) begin
    symbol_s7 <= symbol_s6;
  end

  // HISTORY OF THE FINE SEARCH
  // The fine search registers the extended word itself, so the 24 symbols before the word are
  // handed over one clock early. At P = 16 they reach two words back, and the older ones wait
  // here for a clock.
  kd_sym_t [NPOL-1:0][HISTORY-1:0] history_s6;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_history
    if (HISTORY > P) begin : g_older
      kd_sym_t [HISTORY-P-1:0] older_s7;

      always_ff @(posedge clk) begin
        older_s7 <= history_s6[pol][HISTORY-1:P];
      end

      assign history_s6[pol] = {symbol_s7[pol], older_s7};
    end else begin : g_recent
      assign history_s6[pol] = symbol_s7[pol][P-1:P-HISTORY];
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

  logic hold_s16;
  logic hold_s17;
  logic hold_s18;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_s16 <= 1'b1;
      hold_s17 <= 1'b1;
      hold_s18 <= 1'b1;
    end else begin
      hold_s16 <= hold_s15;
      hold_s17 <= hold_s16;
      hold_s18 <= hold_s17;
    end
  end

  // PILOT SLOTS
  // Pilots sit every 64 symbols, so a word holds at most one per 64 lanes, all at one offset.
  function automatic logic [1:0] pilot_bits(input logic [503:0] sequence_bits,
                                            input logic [7:0] index);
    if (int'(index) >= NPILOT) begin
      return '0;
    end
    return sequence_bits[2*index+:2];
  endfunction

  typedef struct packed {
    logic present;
    logic [BLOCK_INDEX_W-1:0] block;
    logic [7:0] index;
  } slot_t;

  slot_t [NSLOT-1:0] slot_s1;
  kd_cpr_entry_t [SLOT_LAST:2][NSLOT-1:0] slot_stage;
  kd_sym_t [SLOT_LAST:1][NSLOT-1:0][NPOL-1:0] slot_symbol;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s1    <= '0;
      slot_stage <= '0;
    end else begin
      for (int slot = 0; slot < NSLOT; slot++) begin
        automatic int lane = int'(6'(-foe_cpr_sb.pos[5:0])) + PILOT_SPACING * slot;
        automatic logic [SF_POS_W-1:0] symbol = foe_cpr_sb.pos + SF_POS_W'(lane);
        slot_s1[slot].present <= foe_cpr_sb.pos_valid && lane < P && int'(symbol) >= TRAIN_LEN;
        slot_s1[slot].block <= BLOCK_INDEX_W'((lane % P) / BLOCK);
        slot_s1[slot].index <= 8'(symbol[SF_POS_W-1:6] - 8'(TRAIN_LEN / PILOT_SPACING));

        slot_stage[2][slot].present <= slot_s1[slot].present;
        slot_stage[2][slot].position <= slot_s1[slot].block;
        slot_stage[2][slot].ref_x <= pilot_bits(PILOT_X, slot_s1[slot].index);
        slot_stage[2][slot].ref_y <= pilot_bits(PILOT_Y, slot_s1[slot].index);
      end
      for (int stage = 3; stage <= SLOT_LAST; stage++) begin
        slot_stage[stage] <= slot_stage[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NSLOT; slot++) begin
      automatic int lane = int'(6'(-foe_cpr_sb.pos[5:0])) + PILOT_SPACING * slot;
      for (int pol = 0; pol < NPOL; pol++) begin
        slot_symbol[1][slot][pol] <= foe_cpr_data[pol][lane%P];
      end
    end
    for (int stage = 2; stage <= SLOT_LAST; stage++) begin
      slot_symbol[stage] <= slot_symbol[stage-1];
    end
  end

  // PILOTS OF THE BATCH
  // The last block of the previous word comes first, at batch position 0.
  kd_cpr_entry_t [NENTRY-1:0] entry_s15;
  kd_sym_t [NPOL-1:0][NENTRY-1:0] entry_symbol_s15;

  always_comb begin
    entry_s15[0] = slot_stage[SLOT_LAST][NSLOT-1];
    entry_s15[0].present = slot_stage[SLOT_LAST][NSLOT-1].present &&
        int'(slot_stage[SLOT_LAST][NSLOT-1].position) == NBLOCK - 1;
    entry_s15[0].position = '0;
    for (int slot = 0; slot < NSLOT; slot++) begin
      entry_s15[slot+1] = slot_stage[SLOT_LAST-1][slot];
      entry_s15[slot+1].present = slot_stage[SLOT_LAST-1][slot].present &&
          int'(slot_stage[SLOT_LAST-1][slot].position) < NBLOCK - 1;
      entry_s15[slot+1].position = slot_stage[SLOT_LAST-1][slot].position + 1'b1;
    end
    for (int pol = 0; pol < NPOL; pol++) begin
      entry_symbol_s15[pol][0] = slot_symbol[SLOT_LAST][NSLOT-1][pol];
      for (int slot = 0; slot < NSLOT; slot++) begin
        entry_symbol_s15[pol][slot+1] = slot_symbol[SLOT_LAST-1][slot][pol];
      end
    end
  end

  // SLIP CORRECTION CONTROL
  // Armed by the initial quadrant, and blind for two clocks around it, because the pulse
  // reaches the unwrap state of batches that are one clock behind this stage.
  logic slip_armed;
  logic quadrant_valid_q;
  logic slip_measure_s18;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_armed       <= 1'b0;
      quadrant_valid_q <= 1'b0;
    end else begin
      quadrant_valid_q <= frame_cpr_quadrant_valid;
      if (ctrl_all_seq.reacquire) begin
        slip_armed <= 1'b0;
      end else if (frame_cpr_quadrant_valid) begin
        slip_armed <= 1'b1;
      end
    end
  end

  assign slip_measure_s18 = slip_armed && !frame_cpr_quadrant_valid && !quadrant_valid_q &&
      !hold_s18 && !ctrl_all_seq.reacquire;

  // SEARCH, UNWRAP AND ROTATION PER POLARIZATION
  kd_cpr_raw_t [NPOL-1:0][NBLOCK-1:0] raw_s15;
  logic [NPOL-1:0] sat_s27;
  logic [NPOL-1:0] slip_s20;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
    logic [NBLOCK-1:0][ANGLE_W-1:0] coarse_angle_s7;
    kd_phase_t [NBLOCK-1:0] phase_s18;
    kd_phase_t [NBLOCK-1:0] corrected_s20;

    kd_cpr_coarse u_coarse (
        .clk                 (clk),
        .rst_n               (rst_n),
        .coarse_symbol_s0    (foe_cpr_data[pol]),
        .coarse_mode_16qam_s1(cfg_stage[1].mode_16qam),
        .coarse_angle_s7     (coarse_angle_s7)
    );

    kd_cpr_fine u_fine (
        .clk                 (clk),
        .rst_n               (rst_n),
        .fine_symbol_s6      (symbol_s6[pol]),
        .fine_history_s6     (history_s6[pol]),
        .fine_coarse_angle_s7(coarse_angle_s7),
        .fine_mode_16qam_s8  (cfg_stage[8].mode_16qam),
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

    kd_cpr_slip #(
        .POL(pol)
    ) u_slip (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .slip_entry_s15          (entry_s15),
        .slip_symbol_s15         (entry_symbol_s15[pol]),
        .slip_raw_s15            (raw_s15[pol]),
        .slip_ref_map            (frame_cpr_ref_map),
        .slip_measure_s18        (slip_measure_s18),
        .slip_phase_s18          (phase_s18),
        .slip_phase_corrected_s20(corrected_s20),
        .slip_applied_s20        (slip_s20[pol]),
        .slip_checked_s20        (cpr_lock_checked[pol]),
        .slip_wrong_s20          (cpr_lock_wrong[pol])
    );

    kd_cpr_rotate u_rotate (
        .clk              (clk),
        .rotate_phase_s20 (corrected_s20),
        .rotate_symbol_s23(symbol_s23[pol]),
        .rotate_enable_s23(cfg_stage[23].enable),
        .rotate_symbol_s26(cpr_demap_data[pol]),
        .rotate_sat_s27   (sat_s27[pol])
    );
  end

  // EARLY ESTIMATES
  // Blocks before the last are held one clock, so every block of a word leaves 16 clocks after
  // it entered. The last block is position 0 of the next batch.
  kd_cpr_raw_t [NPOL-1:0][NBLOCK-1:0] raw_s16;
  logic [NBLOCK-1:0] early_valid_s16;

  always_ff @(posedge clk) begin
    raw_s16 <= raw_s15;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_valid_s16 <= '0;
    end else begin
      for (int block = 0; block < NBLOCK; block++) begin
        early_valid_s16[block] <= sb_stage[15].clean && (block != 0 || sb_stage[16].clean) &&
            (block != NBLOCK - 1 || sb_stage[14].clean);
      end
    end
  end

  always_comb begin
    for (int pol = 0; pol < NPOL; pol++) begin
      for (int block = 0; block < NBLOCK; block++) begin
        cpr_adapt_phase[pol][block] = '0;
        if (cfg_stage[16].enable) begin
          cpr_adapt_phase[pol][block] = (block == NBLOCK - 1) ? PHASE_W'(raw_s15[pol][0]) :
              PHASE_W'(raw_s16[pol][block+1]);
        end
      end
    end
  end

  assign cpr_adapt_phase_valid = early_valid_s16;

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
  assign cpr_lock_corrected = slip_s20;

  always_comb begin
    cpr_ctrl_slips = '0;
    for (int pol = 0; pol < NPOL; pol++) begin
      cpr_ctrl_slips = cpr_ctrl_slips + 8'(slip_s20[pol]);
    end
  end

  // The saturation flag comes one clock after its word.
  logic valid_s27;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s27 <= 1'b0;
    end else begin
      valid_s27 <= cpr_demap_sb.valid;
    end
  end

  assign cpr_ctrl_sat = |sat_s27 && valid_s27;

endmodule
