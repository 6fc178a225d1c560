// Staging registers, interrupt registers and the registered read mux.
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
    input  logic        apb_regs_read_load,  // PSEL, the read word is taken in every such clock
    input  logic [15:0] apb_regs_read_addr,
    output logic [31:0] regs_apb_rdata,

    // Staging
    output kd_cfg_t regs_staging,

    // Status sources, each from a flop of its own module
    input logic          commit_pending,
    input logic          staging_locked,
    input logic          ingest_ctrl_los,
    input logic          lock_ctrl_locked,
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
  kd_irq_t irq_status_next;
  kd_irq_t irq_mask_q;
  logic [31:0] status_word;
  logic [31:0] read_word;
  logic [31:0] rdata_q;

  // STAGING REGISTERS
  // The front end answers a write while the staging set is locked with PSLVERR from the same lock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_q <= CFG_RESET;
    end else if (apb_regs_write && !staging_locked) begin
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
          staging_q.adapt_mu_cma       <= apb_regs_wdata[3:0];
          staging_q.adapt_mu_rde       <= apb_regs_wdata[7:4];
          staging_q.adapt_mu_pilot     <= apb_regs_wdata[11:8];
          staging_q.adapt_mu_dd        <= apb_regs_wdata[15:12];
          staging_q.adapt_leak_shift   <= apb_regs_wdata[19:16];
          staging_q.adapt_cog_shift    <= apb_regs_wdata[23:20];
          staging_q.adapt_force_mode   <= kd_adapt_mode_e'(apb_regs_wdata[25:24]);
          staging_q.adapt_force        <= apb_regs_wdata[26];
          staging_q.adapt_mu_cma_track <= apb_regs_wdata[31:28];
        end
        ADDR_ADAPT_RATE: begin
          staging_q.adapt_rate_shift <= apb_regs_wdata[3:0];
          staging_q.adapt_rate_leak  <= apb_regs_wdata[7:4];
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

  // INTERRUPTS
  // A hardware set in the cycle of a write-one-to-clear survives.
  always_comb begin
    if (apb_regs_write && apb_regs_addr == ADDR_IRQ_STATUS) begin
      irq_status_next = (irq_status_q & ~apb_regs_wdata[IRQ_W-1:0]) | irq_set;
    end else begin
      irq_status_next = irq_status_q | irq_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_mask_q   <= '0;
    end else begin
      irq_status_q <= irq_status_next;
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
    status_word = '0;
    status_word[STATUS_COMMIT_PENDING] = commit_pending;
    status_word[STATUS_STAGING_LOCKED] = staging_locked;
    status_word[STATUS_LOS] = ingest_ctrl_los;
    status_word[STATUS_LOCKED] = lock_ctrl_locked;
    status_word[STATUS_TIMING_LOCKED] = timing_ctrl_locked;
    status_word[STATUS_CAPTURE_BUSY] = capture_busy;
    status_word[STATUS_CAPTURE_DONE] = capture_done;
    status_word[STATUS_CAPTURE_ARMED] = capture_armed;
    status_word[STATUS_SCAN_BUSY] = cdcomp_ctrl_scan_busy;
    status_word[STATUS_SCAN_FORCED] = seq_scan_forced;
    status_word[STATUS_ACQUIRED] = seq_acquired;
    status_word[STATUS_SEQ_STATE_LSB+:3] = seq_state;
  end

  // READ MUX
  // The word is selected in the setup phase and registered, so the access phase returns it from
  // a flop, and every source of the mux is a flop too. Hardware state is therefore shown as it was
  // in the setup clock. No write can share a clock with a setup phase, so the registers that only
  // software writes read as they are in the access clock.
  always_comb begin
    read_word = '0;
    case (apb_regs_read_addr)
      ADDR_ID: read_word = ID_VALUE;
      ADDR_PARAM: read_word = {8'd0, 8'(LATENCY), 8'(NTAP), 8'(P)};
      ADDR_STATUS: read_word = status_word;
      ADDR_IRQ_STATUS: read_word[IRQ_W-1:0] = irq_status_q;
      ADDR_IRQ_MASK: read_word[IRQ_W-1:0] = irq_mask_q;
      ADDR_MODE: begin
        read_word[11:0] = {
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
      ADDR_CD: read_word[15:0] = staging_q.cd_value;
      ADDR_DESKEW: begin
        for (int lane = 0; lane < NLANE; lane++) begin
          read_word[8*lane+:5] = staging_q.deskew[lane];
        end
      end
      ADDR_IQSKEW: begin
        for (int lane = 0; lane < NLANE; lane++) begin
          read_word[8*lane+:7] = staging_q.iq_skew[lane];
        end
      end
      ADDR_AGC: read_word[19:0] = {staging_q.agc_shift, staging_q.agc_target};
      ADDR_LOS: read_word = {staging_q.los_count, staging_q.los_threshold};
      ADDR_TIMING: read_word[7:0] = {staging_q.timing_ki_shift, staging_q.timing_kp_shift};
      ADDR_ADAPT: begin
        read_word[31:28] = staging_q.adapt_mu_cma_track;
        read_word[26:0] = {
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
      ADDR_ADAPT_RATE: read_word[7:0] = {staging_q.adapt_rate_leak, staging_q.adapt_rate_shift};
      ADDR_FOE: read_word[23:0] = staging_q.foe_inc;
      ADDR_FOE_LOOP: read_word[7:0] = {staging_q.foe_ki_shift, staging_q.foe_kp_shift};
      ADDR_LLR: read_word[15:0] = staging_q.llr_scale;
      ADDR_CD_IN_USE: read_word[15:0] = cdcomp_ctrl_cd_in_use;
      ADDR_CD_SCAN_RESULT: read_word[15:0] = cdcomp_ctrl_scan_result;
      ADDR_FOE_INC_MON: read_word[23:0] = foe_ctrl_inc;
      ADDR_SNR_X: read_word[15:0] = frame_ctrl_snr[0];
      ADDR_SNR_Y: read_word[15:0] = frame_ctrl_snr[1];
      ADDR_DGD: read_word[DGD_W-1:0] = dgd_ctrl_value;
      ADDR_CLKCTL: read_word[15:0] = timing_ctrl_clkctl;
      ADDR_SF_POS: read_word[16:0] = {sf_pos_valid, 2'b00, sf_pos};
      ADDR_ACQ_CD_SCAN: read_word[ACQ_TIME_W-1:0] = acq_state_times[0];
      ADDR_ACQ_TIMING: read_word[ACQ_TIME_W-1:0] = acq_state_times[1];
      ADDR_ACQ_CMA: read_word[ACQ_TIME_W-1:0] = acq_state_times[2];
      ADDR_ACQ_FOE: read_word[ACQ_TIME_W-1:0] = acq_state_times[3];
      ADDR_ACQ_FRAME: read_word[ACQ_TIME_W-1:0] = acq_state_times[4];
      ADDR_ACQ_DD: read_word[ACQ_TIME_W-1:0] = acq_state_times[5];
      ADDR_ACQ_TOTAL: read_word = acq_total;
      ADDR_SLIPS: read_word = counters[CNT_SLIPS];
      ADDR_REINITS: read_word = counters[CNT_REINITS];
      ADDR_REACQS: read_word = counters[CNT_REACQS];
      ADDR_CLIPS: read_word = counters[CNT_CLIPS];
      ADDR_LOCK_LOSSES: read_word = counters[CNT_LOCK_LOSSES];
      ADDR_SAT_INGEST: read_word = counters[CNT_SAT_INGEST];
      ADDR_SAT_CDCOMP: read_word = counters[CNT_SAT_CDCOMP];
      ADDR_SAT_TIMING: read_word = counters[CNT_SAT_TIMING];
      ADDR_SAT_MIMO: read_word = counters[CNT_SAT_MIMO];
      ADDR_SAT_ADAPT: read_word = counters[CNT_SAT_ADAPT];
      ADDR_SAT_FOE: read_word = counters[CNT_SAT_FOE];
      ADDR_SAT_CPR: read_word = counters[CNT_SAT_CPR];
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else if (apb_regs_read_load) begin
      rdata_q <= read_word;
    end
  end

  assign regs_apb_rdata = rdata_q;

endmodule
