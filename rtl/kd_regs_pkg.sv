// Register addresses, field positions and reset values of the APB register map.
package kd_regs_pkg;

  import kd_pkg::*;

  // IDENTITY
  localparam logic [31:0] ID_VALUE = 32'h4B44_0001;

  // CONTROL AND STATUS
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_PARAM = 16'h0004;
  localparam logic [15:0] ADDR_CMD = 16'h0008;
  localparam logic [15:0] ADDR_STATUS = 16'h000C;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] ADDR_IRQ_MASK = 16'h0014;

  // STAGING
  localparam logic [15:0] ADDR_MODE = 16'h0100;
  localparam logic [15:0] ADDR_CD = 16'h0104;
  localparam logic [15:0] ADDR_DESKEW = 16'h0108;
  localparam logic [15:0] ADDR_IQSKEW = 16'h010C;
  localparam logic [15:0] ADDR_AGC = 16'h0110;
  localparam logic [15:0] ADDR_LOS = 16'h0114;
  localparam logic [15:0] ADDR_TIMING = 16'h0118;
  localparam logic [15:0] ADDR_ADAPT = 16'h011C;
  localparam logic [15:0] ADDR_FOE = 16'h0120;
  localparam logic [15:0] ADDR_FOE_LOOP = 16'h0124;
  localparam logic [15:0] ADDR_LLR = 16'h0128;
  localparam logic [15:0] ADDR_ADAPT_RATE = 16'h012C;

  // MONITORS
  localparam logic [15:0] ADDR_CD_IN_USE = 16'h0200;
  localparam logic [15:0] ADDR_CD_SCAN_RESULT = 16'h0204;
  localparam logic [15:0] ADDR_FOE_INC_MON = 16'h0208;
  localparam logic [15:0] ADDR_SNR_X = 16'h020C;
  localparam logic [15:0] ADDR_SNR_Y = 16'h0210;
  localparam logic [15:0] ADDR_DGD = 16'h0214;
  localparam logic [15:0] ADDR_CLKCTL = 16'h0218;
  localparam logic [15:0] ADDR_SF_POS = 16'h021C;

  // ACQUISITION TIMES
  localparam logic [15:0] ADDR_ACQ_CD_SCAN = 16'h0240;
  localparam logic [15:0] ADDR_ACQ_TIMING = 16'h0244;
  localparam logic [15:0] ADDR_ACQ_CMA = 16'h0248;
  localparam logic [15:0] ADDR_ACQ_FOE = 16'h024C;
  localparam logic [15:0] ADDR_ACQ_FRAME = 16'h0250;
  localparam logic [15:0] ADDR_ACQ_DD = 16'h0254;
  localparam logic [15:0] ADDR_ACQ_TOTAL = 16'h0258;
  localparam int NUM_ACQ_STATES = 6;  // CD_SCAN to DD, in address order
  localparam int ACQ_TIME_W = 16;

  // COUNTERS
  localparam logic [15:0] ADDR_SLIPS = 16'h0300;
  localparam logic [15:0] ADDR_REINITS = 16'h0304;
  localparam logic [15:0] ADDR_REACQS = 16'h0308;
  localparam logic [15:0] ADDR_CLIPS = 16'h030C;
  localparam logic [15:0] ADDR_LOCK_LOSSES = 16'h0310;
  localparam logic [15:0] ADDR_SAT_INGEST = 16'h0320;
  localparam logic [15:0] ADDR_SAT_CDCOMP = 16'h0324;
  localparam logic [15:0] ADDR_SAT_TIMING = 16'h0328;
  localparam logic [15:0] ADDR_SAT_MIMO = 16'h032C;
  localparam logic [15:0] ADDR_SAT_ADAPT = 16'h0330;
  localparam logic [15:0] ADDR_SAT_FOE = 16'h0334;
  localparam logic [15:0] ADDR_SAT_CPR = 16'h0338;
  // The demapper has no saturation to count, so this address is reserved. It is still decoded
  // as read-only and reads zero.
  localparam logic [15:0] ADDR_SAT_DEMAP = 16'h033C;

  // WINDOWS
  localparam logic [15:0] ADDR_TAP_BASE = 16'h1000;
  localparam int NUM_TAP_REGS = NPOL * NPOL * NTAP;
  localparam logic [15:0] ADDR_CAPTURE_BASE = 16'h8000;
  localparam int CAPTURE_SYMBOLS = 4096;
  localparam int CAPTURE_WORDS = CAPTURE_SYMBOLS / P;

  // COUNTER INDEX
  typedef enum logic [3:0] {
    CNT_SLIPS = 4'd0,
    CNT_REINITS = 4'd1,
    CNT_REACQS = 4'd2,
    CNT_CLIPS = 4'd3,
    CNT_LOCK_LOSSES = 4'd4,
    CNT_SAT_INGEST = 4'd5,
    CNT_SAT_CDCOMP = 4'd6,
    CNT_SAT_TIMING = 4'd7,
    CNT_SAT_MIMO = 4'd8,
    CNT_SAT_ADAPT = 4'd9,
    CNT_SAT_FOE = 4'd10,
    CNT_SAT_CPR = 4'd11
  } kd_counter_e;

  localparam int NUM_COUNTERS = 12;

  // ACCESS TYPE OF AN ADDRESS
  typedef enum logic [2:0] {
    KIND_NONE,
    KIND_RO,
    KIND_WO,
    KIND_RW,
    KIND_RW1C,
    KIND_STAGED,
    KIND_TAP,
    KIND_CAPTURE
  } kd_reg_kind_e;

  // CMD BITS
  typedef struct packed {
    logic tap_load;
    logic capture_rearm;
    logic counter_clear;
    logic capture_start;
    logic reacquire;
    logic commit;
  } kd_cmd_t;

  // STATUS BITS
  localparam int STATUS_COMMIT_PENDING = 0;
  localparam int STATUS_STAGING_LOCKED = 1;
  localparam int STATUS_LOS = 2;
  localparam int STATUS_LOCKED = 3;
  localparam int STATUS_TIMING_LOCKED = 4;
  localparam int STATUS_CAPTURE_BUSY = 5;
  localparam int STATUS_CAPTURE_DONE = 6;
  localparam int STATUS_CAPTURE_ARMED = 7;
  localparam int STATUS_SCAN_BUSY = 8;
  localparam int STATUS_SCAN_FORCED = 9;
  localparam int STATUS_ACQUIRED = 10;
  localparam int STATUS_SEQ_STATE_LSB = 12;

  // IRQ BITS
  localparam int IRQ_W = 8;

  typedef struct packed {
    logic commit_done;
    logic sat;
    logic slip;
    logic capture_done;
    logic reacq;
    logic lock_gained;
    logic lock_lost;
    logic los;
  } kd_irq_t;

  // STAGING RESET VALUES
  // Every unit loads these into its active copy at reset, so they live in one place.
  localparam logic [15:0] AGC_TARGET_RESET = 16'd4096;
  localparam logic [3:0] AGC_SHIFT_RESET = 4'd10;
  localparam logic [15:0] LOS_THRESHOLD_RESET = 16'd64;
  localparam logic [15:0] LOS_COUNT_RESET = 16'd256;
  // The reduced build has fewer bin pairs per block and a noisier detector, so it resets to half
  // the integral gain. It keeps the proportional gain, because after the CD scan the loop starts
  // from any sampling phase, and with a lower one the phase stays above the lock threshold past
  // the TIMING bound.
  localparam logic [3:0] TIMING_KP_SHIFT_RESET = 4'd6;
  localparam logic [3:0] TIMING_KI_SHIFT_RESET = (kd_pkg::P <= 16) ? 4'd9 : 4'd8;
  localparam logic [3:0] ADAPT_MU_CMA_RESET = 4'd4;
  localparam logic [3:0] ADAPT_MU_CMA_TRACK_RESET = 4'd8;
  localparam logic [3:0] ADAPT_MU_RDE_RESET = 4'd4;
  localparam logic [3:0] ADAPT_MU_PILOT_RESET = 4'd2;
  localparam logic [3:0] ADAPT_MU_DD_RESET = 4'd3;
  localparam logic [3:0] ADAPT_LEAK_SHIFT_RESET = 4'd15;
  localparam logic [3:0] ADAPT_COG_SHIFT_RESET = 4'd8;
  localparam logic [3:0] ADAPT_RATE_SHIFT_RESET = 4'd13;
  localparam logic [3:0] ADAPT_RATE_LEAK_RESET = 4'd11;
  // Whole-register reset word, for the testbenches.
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [31:0] ADAPT_RESET = {
    ADAPT_MU_CMA_TRACK_RESET,
    1'b0,
    1'b0,
    2'(ADAPT_CMA),
    ADAPT_COG_SHIFT_RESET,
    ADAPT_LEAK_SHIFT_RESET,
    ADAPT_MU_DD_RESET,
    ADAPT_MU_PILOT_RESET,
    ADAPT_MU_RDE_RESET,
    ADAPT_MU_CMA_RESET
  };
  /* verilator lint_on UNUSEDPARAM */
  localparam logic [3:0] FOE_KP_SHIFT_RESET = 4'd14;
  localparam logic [3:0] FOE_KI_SHIFT_RESET = 4'd14;
  localparam logic [15:0] LLR_SCALE_RESET = 16'h0100;

  localparam kd_cfg_t CFG_RESET = '{
      mode_16qam: 1'b0,
      seq_enable: 1'b0,
      cd_scan_enable: 1'b0,
      timing_enable: 1'b1,
      adapt_enable: 1'b0,
      foe_track_enable: 1'b0,
      cpr_enable: 1'b1,
      llr_scale_auto: 1'b0,
      capture_at_cpr: 1'b0,
      dc_enable: 1'b1,
      agc_enable: 1'b1,
      iq_enable: 1'b1,
      cd_value: '0,
      deskew: '0,
      iq_skew: '0,
      agc_target: AGC_TARGET_RESET,
      agc_shift: AGC_SHIFT_RESET,
      los_threshold: LOS_THRESHOLD_RESET,
      los_count: LOS_COUNT_RESET,
      timing_kp_shift: TIMING_KP_SHIFT_RESET,
      timing_ki_shift: TIMING_KI_SHIFT_RESET,
      adapt_mu_cma: ADAPT_MU_CMA_RESET,
      adapt_mu_cma_track: ADAPT_MU_CMA_TRACK_RESET,
      adapt_mu_rde: ADAPT_MU_RDE_RESET,
      adapt_mu_pilot: ADAPT_MU_PILOT_RESET,
      adapt_mu_dd: ADAPT_MU_DD_RESET,
      adapt_leak_shift: ADAPT_LEAK_SHIFT_RESET,
      adapt_cog_shift: ADAPT_COG_SHIFT_RESET,
      adapt_force_mode: ADAPT_CMA,
      adapt_force: 1'b0,
      adapt_rate_shift: ADAPT_RATE_SHIFT_RESET,
      adapt_rate_leak: ADAPT_RATE_LEAK_RESET,
      foe_inc: '0,
      foe_kp_shift: FOE_KP_SHIFT_RESET,
      foe_ki_shift: FOE_KI_SHIFT_RESET,
      llr_scale: LLR_SCALE_RESET
  };

endpackage
