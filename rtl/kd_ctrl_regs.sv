// Staging registers, commands, interrupt registers and the register read mux.
module kd_ctrl_regs
  import kd_pkg::*;
  import kd_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB front end
    input  logic        apb_regs_write,
    input  logic [15:0] apb_regs_addr,
    input  logic [31:0] apb_regs_wdata,
    output logic [31:0] regs_apb_rdata,

    // Staging and commands
    output kd_cfg_t regs_staging,
    output kd_cmd_t regs_cmd,

    // Status sources
    input logic          commit_pending,
    input logic          staging_locked,
    input logic          ingest_ctrl_los,
    input logic          frame_ctrl_locked,
    input logic          timing_ctrl_locked,
    input logic          capture_busy,
    input logic          capture_done,
    input logic          capture_armed,
    input logic          cdcomp_ctrl_scan_busy,
    input kd_seq_state_e seq_state,
    input logic          seq_scan_forced,
    input logic          seq_acquired,

    // Monitors
    input logic signed [          CD_W-1:0]                 cdcomp_ctrl_cd_in_use,
    input logic signed [          CD_W-1:0]                 cdcomp_ctrl_scan_result,
    input logic signed [         NCO_W-1:0]                 foe_ctrl_inc,
    input logic        [          NPOL-1:0][     SNR_W-1:0] frame_ctrl_snr,
    input logic        [         DGD_W-1:0]                 dgd_ctrl_value,
    input logic signed [      CLKCTL_W-1:0]                 timing_ctrl_clkctl,
    input logic                                             sf_pos_valid,
    input logic        [      SF_POS_W-1:0]                 sf_pos,
    input logic        [  NUM_COUNTERS-1:0][     CNT_W-1:0] counters,
    input logic        [NUM_ACQ_STATES-1:0][ACQ_TIME_W-1:0] acq_state_times,
    input logic        [         CNT_W-1:0]                 acq_total,

    // Interrupts
    input  kd_irq_t irq_set,
    output kd_irq_t irq_status,
    output kd_irq_t irq_mask,
    output logic    irq
);

  kd_cfg_t staging_q;
  kd_irq_t irq_status_q;
  kd_irq_t irq_mask_q;
  logic [31:0] status;

  // STAGING REGISTERS
  // Writes while the staging set is locked are refused by the front end.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_q <= CFG_RESET;
    end else if (apb_regs_write) begin
      case (apb_regs_addr)
        ADDR_MODE: begin
          staging_q.mode_16qam       <= apb_regs_wdata[0];
          staging_q.seq_enable       <= apb_regs_wdata[1];
          staging_q.cd_scan_enable   <= apb_regs_wdata[2];
          staging_q.timing_enable    <= apb_regs_wdata[3];
          staging_q.adapt_enable     <= apb_regs_wdata[4];
          staging_q.foe_track_enable <= apb_regs_wdata[5];
          staging_q.cpr_enable       <= apb_regs_wdata[6];
          staging_q.llr_scale_auto   <= apb_regs_wdata[7];
          staging_q.capture_at_cpr   <= apb_regs_wdata[8];
          staging_q.dc_enable        <= apb_regs_wdata[9];
          staging_q.agc_enable       <= apb_regs_wdata[10];
          staging_q.iq_enable        <= apb_regs_wdata[11];
        end
        ADDR_CD:  staging_q.cd_value <= apb_regs_wdata[15:0];
        ADDR_DESKEW: begin
          for (int lane = 0; lane < NLANE; lane++) begin
            staging_q.deskew[lane] <= apb_regs_wdata[8*lane+:5];
          end
        end
        ADDR_IQSKEW: begin
          for (int lane = 0; lane < NLANE; lane++) begin
            staging_q.iq_skew[lane] <= apb_regs_wdata[8*lane+:7];
          end
        end
        ADDR_AGC: begin
          staging_q.agc_target <= apb_regs_wdata[15:0];
          staging_q.agc_shift  <= apb_regs_wdata[19:16];
        end
        ADDR_LOS: begin
          staging_q.los_threshold <= apb_regs_wdata[15:0];
          staging_q.los_count     <= apb_regs_wdata[31:16];
        end
        ADDR_TIMING: begin
          staging_q.timing_kp_shift <= apb_regs_wdata[3:0];
          staging_q.timing_ki_shift <= apb_regs_wdata[7:4];
        end
        ADDR_ADAPT: begin
          staging_q.adapt_mu_cma     <= apb_regs_wdata[3:0];
          staging_q.adapt_mu_rde     <= apb_regs_wdata[7:4];
          staging_q.adapt_mu_pilot   <= apb_regs_wdata[11:8];
          staging_q.adapt_mu_dd      <= apb_regs_wdata[15:12];
          staging_q.adapt_leak_shift <= apb_regs_wdata[19:16];
          staging_q.adapt_cog_shift  <= apb_regs_wdata[23:20];
          staging_q.adapt_force_mode <= kd_adapt_mode_e'(apb_regs_wdata[25:24]);
          staging_q.adapt_force      <= apb_regs_wdata[26];
        end
        ADDR_FOE: staging_q.foe_inc <= apb_regs_wdata[23:0];
        ADDR_FOE_LOOP: begin
          staging_q.foe_kp_shift <= apb_regs_wdata[3:0];
          staging_q.foe_ki_shift <= apb_regs_wdata[7:4];
        end
        ADDR_LLR: staging_q.llr_scale <= apb_regs_wdata[15:0];
        default:  ;
      endcase
    end
  end

  assign regs_staging = staging_q;

  // COMMAND PULSES
  assign regs_cmd = (apb_regs_write && apb_regs_addr == ADDR_CMD) ? apb_regs_wdata[5:0] : '0;

  // INTERRUPTS
  // A hardware set in the cycle of a write-one-to-clear survives.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_mask_q   <= '0;
    end else begin
      if (apb_regs_write && apb_regs_addr == ADDR_IRQ_STATUS) begin
        irq_status_q <= (irq_status_q & ~apb_regs_wdata[IRQ_W-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end

      if (apb_regs_write && apb_regs_addr == ADDR_IRQ_MASK) begin
        irq_mask_q <= apb_regs_wdata[IRQ_W-1:0];
      end
    end
  end

  assign irq_status = irq_status_q;
  assign irq_mask   = irq_mask_q;
  assign irq        = |(irq_status_q & irq_mask_q);

  // STATUS
  always_comb begin
    status = '0;
    status[STATUS_COMMIT_PENDING] = commit_pending;
    status[STATUS_STAGING_LOCKED] = staging_locked;
    status[STATUS_LOS] = ingest_ctrl_los;
    status[STATUS_LOCKED] = frame_ctrl_locked;
    status[STATUS_TIMING_LOCKED] = timing_ctrl_locked;
    status[STATUS_CAPTURE_BUSY] = capture_busy;
    status[STATUS_CAPTURE_DONE] = capture_done;
    status[STATUS_CAPTURE_ARMED] = capture_armed;
    status[STATUS_SCAN_BUSY] = cdcomp_ctrl_scan_busy;
    status[STATUS_SCAN_FORCED] = seq_scan_forced;
    status[STATUS_ACQUIRED] = seq_acquired;
    status[STATUS_SEQ_STATE_LSB+:3] = seq_state;
  end

  // READ MUX
  always_comb begin
    regs_apb_rdata = '0;
    case (apb_regs_addr)
      ADDR_ID: regs_apb_rdata = ID_VALUE;
      ADDR_PARAM: regs_apb_rdata = {8'd0, 8'(LATENCY), 8'(NTAP), 8'(P)};
      ADDR_STATUS: regs_apb_rdata = status;
      ADDR_IRQ_STATUS: regs_apb_rdata[IRQ_W-1:0] = irq_status_q;
      ADDR_IRQ_MASK: regs_apb_rdata[IRQ_W-1:0] = irq_mask_q;
      ADDR_MODE: begin
        regs_apb_rdata[11:0] = {
          staging_q.iq_enable,
          staging_q.agc_enable,
          staging_q.dc_enable,
          staging_q.capture_at_cpr,
          staging_q.llr_scale_auto,
          staging_q.cpr_enable,
          staging_q.foe_track_enable,
          staging_q.adapt_enable,
          staging_q.timing_enable,
          staging_q.cd_scan_enable,
          staging_q.seq_enable,
          staging_q.mode_16qam
        };
      end
      ADDR_CD: regs_apb_rdata[15:0] = staging_q.cd_value;
      ADDR_DESKEW: begin
        for (int lane = 0; lane < NLANE; lane++) begin
          regs_apb_rdata[8*lane+:5] = staging_q.deskew[lane];
        end
      end
      ADDR_IQSKEW: begin
        for (int lane = 0; lane < NLANE; lane++) begin
          regs_apb_rdata[8*lane+:7] = staging_q.iq_skew[lane];
        end
      end
      ADDR_AGC: regs_apb_rdata[19:0] = {staging_q.agc_shift, staging_q.agc_target};
      ADDR_LOS: regs_apb_rdata = {staging_q.los_count, staging_q.los_threshold};
      ADDR_TIMING: regs_apb_rdata[7:0] = {staging_q.timing_ki_shift, staging_q.timing_kp_shift};
      ADDR_ADAPT: begin
        regs_apb_rdata[26:0] = {
          staging_q.adapt_force,
          staging_q.adapt_force_mode,
          staging_q.adapt_cog_shift,
          staging_q.adapt_leak_shift,
          staging_q.adapt_mu_dd,
          staging_q.adapt_mu_pilot,
          staging_q.adapt_mu_rde,
          staging_q.adapt_mu_cma
        };
      end
      ADDR_FOE: regs_apb_rdata[23:0] = staging_q.foe_inc;
      ADDR_FOE_LOOP: regs_apb_rdata[7:0] = {staging_q.foe_ki_shift, staging_q.foe_kp_shift};
      ADDR_LLR: regs_apb_rdata[15:0] = staging_q.llr_scale;
      ADDR_CD_IN_USE: regs_apb_rdata[15:0] = cdcomp_ctrl_cd_in_use;
      ADDR_CD_SCAN_RESULT: regs_apb_rdata[15:0] = cdcomp_ctrl_scan_result;
      ADDR_FOE_INC_MON: regs_apb_rdata[23:0] = foe_ctrl_inc;
      ADDR_SNR_X: regs_apb_rdata[15:0] = frame_ctrl_snr[0];
      ADDR_SNR_Y: regs_apb_rdata[15:0] = frame_ctrl_snr[1];
      ADDR_DGD: regs_apb_rdata[DGD_W-1:0] = dgd_ctrl_value;
      ADDR_CLKCTL: regs_apb_rdata[15:0] = timing_ctrl_clkctl;
      ADDR_SF_POS: regs_apb_rdata[16:0] = {sf_pos_valid, 2'b00, sf_pos};
      ADDR_ACQ_CD_SCAN: regs_apb_rdata[ACQ_TIME_W-1:0] = acq_state_times[0];
      ADDR_ACQ_TIMING: regs_apb_rdata[ACQ_TIME_W-1:0] = acq_state_times[1];
      ADDR_ACQ_CMA: regs_apb_rdata[ACQ_TIME_W-1:0] = acq_state_times[2];
      ADDR_ACQ_FOE: regs_apb_rdata[ACQ_TIME_W-1:0] = acq_state_times[3];
      ADDR_ACQ_FRAME: regs_apb_rdata[ACQ_TIME_W-1:0] = acq_state_times[4];
      ADDR_ACQ_DD: regs_apb_rdata[ACQ_TIME_W-1:0] = acq_state_times[5];
      ADDR_ACQ_TOTAL: regs_apb_rdata = acq_total;
      ADDR_SLIPS: regs_apb_rdata = counters[CNT_SLIPS];
      ADDR_REINITS: regs_apb_rdata = counters[CNT_REINITS];
      ADDR_REACQS: regs_apb_rdata = counters[CNT_REACQS];
      ADDR_CLIPS: regs_apb_rdata = counters[CNT_CLIPS];
      ADDR_LOCK_LOSSES: regs_apb_rdata = counters[CNT_LOCK_LOSSES];
      ADDR_SAT_INGEST: regs_apb_rdata = counters[CNT_SAT_INGEST];
      ADDR_SAT_CDCOMP: regs_apb_rdata = counters[CNT_SAT_CDCOMP];
      ADDR_SAT_TIMING: regs_apb_rdata = counters[CNT_SAT_TIMING];
      ADDR_SAT_MIMO: regs_apb_rdata = counters[CNT_SAT_MIMO];
      ADDR_SAT_ADAPT: regs_apb_rdata = counters[CNT_SAT_ADAPT];
      ADDR_SAT_FOE: regs_apb_rdata = counters[CNT_SAT_FOE];
      ADDR_SAT_CPR: regs_apb_rdata = counters[CNT_SAT_CPR];
      ADDR_SAT_DEMAP: regs_apb_rdata = counters[CNT_SAT_DEMAP];
      default: ;
    endcase
  end

endmodule
