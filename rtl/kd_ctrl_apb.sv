// APB4 slave front end: decode, error response, commands and read return.
module kd_ctrl_apb
  import kd_pkg::*;
  import kd_regs_pkg::*;
(
    // APB4
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [15:0] paddr,    // byte lanes [1:0] are ignored
    // verilator lint_on UNUSEDSIGNAL
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,

    // Decode and writes of the clock before the access clock, registered by kd_ctrl
    output kd_reg_kind_e apb_kind,
    input  kd_reg_kind_e apb_kind_q,
    input  logic         apb_decode_valid_q,
    output logic         apb_write_due,
    output kd_cmd_t      apb_cmd_due,

    // Conditions that reject an access
    input logic commit_apb_staging_locked,
    input logic capture_apb_busy,
    input logic commit_apb_tap_write_blocked,

    // Register file
    output logic [15:0] apb_regs_addr,
    output logic [31:0] apb_regs_wdata,
    output logic        apb_regs_read_load,
    input  logic [31:0] regs_apb_rdata,

    // Tap window
    output logic          ctrl_adapt_tap_write,
    output logic    [5:0] ctrl_adapt_tap_addr,
    output kd_tap_t       ctrl_adapt_tap_wdata,
    input  kd_tap_t       adapt_ctrl_tap_rdata,

    // Capture window
    output logic                                 apb_capture_read,
    output logic [$clog2(2*CAPTURE_SYMBOLS)-1:0] apb_capture_index,
    input  logic [                         31:0] capture_apb_rdata,
    input  logic                                 capture_apb_rdata_valid
);

  kd_reg_kind_e        kind;  // decoded from PADDR in the current clock
  kd_reg_kind_e        kind_q;  // the same, from the clock before
  logic         [15:0] word_addr;
  logic                setup;
  logic                access;
  logic                read_error;
  logic                write_error;
  logic                error;
  logic                ready;
  logic                complete;

  // DECODE
  assign word_addr = {paddr[15:2], 2'b00};

  always_comb begin
    case (word_addr)
      ADDR_ID, ADDR_PARAM, ADDR_STATUS: kind = KIND_RO;
      ADDR_CMD: kind = KIND_WO;
      ADDR_IRQ_STATUS: kind = KIND_RW1C;
      ADDR_IRQ_MASK: kind = KIND_RW;
      ADDR_MODE, ADDR_CD, ADDR_DESKEW, ADDR_IQSKEW, ADDR_AGC, ADDR_LOS, ADDR_TIMING,
      ADDR_ADAPT, ADDR_FOE, ADDR_FOE_LOOP, ADDR_LLR, ADDR_ADAPT_RATE:
      kind = KIND_STAGED;
      ADDR_CD_IN_USE, ADDR_CD_SCAN_RESULT, ADDR_FOE_INC_MON, ADDR_SNR_X, ADDR_SNR_Y,
      ADDR_DGD, ADDR_CLKCTL, ADDR_SF_POS:
      kind = KIND_RO;
      ADDR_ACQ_CD_SCAN, ADDR_ACQ_TIMING, ADDR_ACQ_CMA, ADDR_ACQ_FOE, ADDR_ACQ_FRAME, ADDR_ACQ_DD,
      ADDR_ACQ_TOTAL:
      kind = KIND_RO;
      ADDR_SLIPS, ADDR_REINITS, ADDR_REACQS, ADDR_CLIPS, ADDR_LOCK_LOSSES,
      ADDR_SAT_INGEST, ADDR_SAT_CDCOMP, ADDR_SAT_TIMING, ADDR_SAT_MIMO,
      ADDR_SAT_ADAPT, ADDR_SAT_FOE, ADDR_SAT_CPR, ADDR_SAT_DEMAP:
      kind = KIND_RO;
      default: kind = KIND_NONE;
    endcase

    if (word_addr >= ADDR_CAPTURE_BASE) begin
      kind = KIND_CAPTURE;
    end else if (paddr[15:8] == ADDR_TAP_BASE[15:8] && 32'(paddr[7:2]) < NUM_TAP_REGS) begin
      kind = KIND_TAP;
    end
  end

  assign apb_kind = kind;
  assign kind_q   = apb_kind_q;

  // PHASES AND ERRORS
  assign setup = psel && !penable;
  assign access = psel && penable;

  assign read_error = (kind_q == KIND_NONE) || (kind_q == KIND_CAPTURE && capture_apb_busy);

  assign write_error = (pstrb != 4'hF)
                    || (kind_q == KIND_NONE)
                    || (kind_q == KIND_RO)
                    || (kind_q == KIND_CAPTURE)
                    || (kind_q == KIND_STAGED && commit_apb_staging_locked)
                    || (kind_q == KIND_TAP && commit_apb_tap_write_blocked);

  assign error = pwrite ? write_error : read_error;

  // WAIT STATES
  // An access phase whose setup phase fell in reset finds no decode, read word or tap data of its
  // own, so it waits one clock while they are taken from the access phase. The capture RAM adds
  // one more when the capture held its port in the clock before.
  always_comb begin
    ready = apb_decode_valid_q;
    if (!pwrite && !error && kind_q == KIND_CAPTURE) begin
      ready = apb_decode_valid_q && capture_apb_rdata_valid;
    end
  end

  assign complete = access && ready;
  assign pready   = complete;
  assign pslverr  = complete && error;

  // READ RETURN
  // Every source is a flop: the register word from the clock before, the tap store and the
  // capture RAM from their read ports.
  always_comb begin
    prdata = '0;
    if (complete && !pwrite && !error) begin
      case (kind_q)
        KIND_TAP: begin
          prdata[11:0]  = adapt_ctrl_tap_rdata.re;
          prdata[27:16] = adapt_ctrl_tap_rdata.im;
        end
        KIND_CAPTURE: prdata = capture_apb_rdata;
        default: prdata = regs_apb_rdata;
      endcase
    end
  end

  // REGISTER FILE
  assign apb_regs_addr = word_addr;
  assign apb_regs_wdata = pwdata;
  assign apb_regs_read_load = psel;

  // WRITES AND COMMAND PULSES
  // A write is decoded in the clock before the clock that completes it, which is the setup phase
  // or the wait state, and kd_ctrl registers it. The register file and the commands are then
  // driven from flops in the completing clock, because a path from a unit flop through this
  // decode to another unit would have no timing budget. A write to a staging register while the
  // staging set is locked is refused in kd_ctrl_regs, which sees the lock of the access clock.
  assign apb_write_due = psel && !(penable && apb_decode_valid_q) && pwrite && pstrb == 4'hF
                      && (kind == KIND_WO || kind == KIND_RW || kind == KIND_RW1C
                          || kind == KIND_STAGED);
  assign apb_cmd_due = (apb_write_due && word_addr == ADDR_CMD) ? pwdata[5:0] : '0;

  // TAP WINDOW
  assign ctrl_adapt_tap_write = complete && pwrite && !write_error && kind_q == KIND_TAP;
  assign ctrl_adapt_tap_addr = psel ? paddr[7:2] : '0;
  assign ctrl_adapt_tap_wdata.re = pwdata[11:0];
  assign ctrl_adapt_tap_wdata.im = pwdata[27:16];

  // CAPTURE WINDOW
  assign apb_capture_read = (setup || access) && !pwrite && kind == KIND_CAPTURE;
  assign apb_capture_index = paddr[14:2];

endmodule
