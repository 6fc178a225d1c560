// One equalizer tap: its accumulator, its shadow copy and the leak, step and clamp of an update.
module kd_adapt_tap
  import kd_pkg::*;
  import kd_adapt_pkg::*;
#(
    parameter bit SPIKE  = 1'b0,  // reset to 1.0 rather than 0
    parameter bit MIRROR = 1'b0   // Y-row tap, rewritten by a reinit
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic        [                 5:0]   tap_address,  // constant, the tap's own address
    input  logic                                 tap_write,
    input  logic        [                 5:0]   tap_addr,
    input  kd_tap_t                              tap_wdata,
    input  logic                                 tap_load,
    input  logic                                 reload,
    input  logic                                 move_load,
    input  logic                                 move_shift,
    input  kd_tap_t                              move_source,  // shadow of the next tap
    // An X-row tap has no reinit, so it leaves the reinit inputs unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                 reinit,
    input  kd_tap_t     [(1 << OFFSET_W)-1:0]    reinit_source,  // X-row tap for each offset
    input  logic signed [        OFFSET_W-1:0]   reinit_offset,
    input  logic                                 reinit_negate_re,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 update,
    input  kd_grad_t                             gradient_s42,
    input  logic        [         SHIFT_W-1:0]   mu_s42,
    input  logic        [         SHIFT_W-1:0]   leak_s42,
    output kd_acc_t                              acc_q,
    output kd_tap_t                              shadow,
    output kd_tap_t                              tap,
    output logic                                 clamped
);

  localparam logic signed [ACC_W:0] ACC_MAX = (ACC_W + 1)'((2048 << ACC_FRAC) - 1);
  localparam logic signed [ACC_W:0] ACC_MIN = (ACC_W + 1)'(-(2047 << ACC_FRAC));
  localparam int SUM_W = GRAD_W + 2;
  localparam kd_tap_t RESET_TAP = '{re: SPIKE ? TAP_W'(TAP_ONE) : '0, im: '0};

  function automatic kd_acc_t widen(kd_tap_t value);
    kd_acc_t wide;
    wide.re = {value.re, ACC_FRAC'(0)};
    wide.im = {value.im, ACC_FRAC'(0)};
    return wide;
  endfunction

  function automatic kd_acc_t leak_part(kd_acc_t value, logic [SHIFT_W-1:0] shift);
    kd_acc_t part;
    part.re = value.re >>> shift;
    part.im = value.im >>> shift;
    return part;
  endfunction

  // STAGE 42: STEP SHIFT
  // The step and the leak part of the next update are registered here, so the clamp flag leaves
  // the tap from its own registers.
  kd_grad_t delta_s43;
  kd_acc_t  leak_part_q;

  always_ff @(posedge clk) begin
    delta_s43.re <= gradient_s42.re >>> mu_s42;
    delta_s43.im <= gradient_s42.im >>> mu_s42;
  end

  // LEAK, STEP AND CLAMP
  function automatic logic signed [ACC_W-1:0] step(logic signed [ACC_W-1:0] acc,
                                                   logic signed [ACC_W-1:0] leaked,
                                                   logic signed [GRAD_W-1:0] change,
                                                   output logic limited);
    logic signed [SUM_W-1:0] sum;
    sum = SUM_W'(acc) - SUM_W'(leaked) + SUM_W'(change);
    limited = 1'b0;
    if (sum > SUM_W'(ACC_MAX)) begin
      limited = 1'b1;
      return ACC_MAX[ACC_W-1:0];
    end
    if (sum < SUM_W'(ACC_MIN)) begin
      limited = 1'b1;
      return ACC_MIN[ACC_W-1:0];
    end
    return sum[ACC_W-1:0];
  endfunction

  kd_acc_t stepped;
  logic    clamped_re;
  logic    clamped_im;

  always_comb begin
    stepped.re = step(acc_q.re, leak_part_q.re, delta_s43.re, clamped_re);
    stepped.im = step(acc_q.im, leak_part_q.im, delta_s43.im, clamped_im);
  end

  assign clamped = clamped_re || clamped_im;

  // MIRROR
  kd_acc_t reinit_value;

  if (MIRROR) begin : g_mirror
    kd_adapt_mirror u_mirror (
        .source   (reinit_source),
        .offset   (reinit_offset),
        .negate_re(reinit_negate_re),
        .mirrored (reinit_value)
    );
  end else begin : g_no_mirror
    assign reinit_value = '0;
  end

  // ACCUMULATOR AND SHADOW
  // A write to the shadow in a load cycle is not part of that load.
  // A load, reacquire or start move drops the reinit and the update of its cycle.
  kd_tap_t shadow_q;
  logic    load;
  logic    move;
  logic    reinit_apply;

  assign load         = tap_load || reload;
  assign move         = move_load && move_shift;
  assign reinit_apply = MIRROR && reinit;

  kd_acc_t acc_next;

  always_comb begin
    acc_next = acc_q;
    if (load) begin
      acc_next = widen(shadow_q);
    end else if (move) begin
      acc_next = widen(move_source);
    end else if (reinit_apply) begin
      acc_next = reinit_value;
    end else if (update) begin
      acc_next = stepped;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= RESET_TAP;
      acc_q    <= widen(RESET_TAP);
    end else begin
      if (tap_write && tap_addr == tap_address) begin
        shadow_q <= tap_wdata;
      end

      if (load || move || reinit_apply || update) begin
        acc_q <= acc_next;
      end
    end
  end

  // The leak of an update is taken from the accumulator as it will stand in the update cycle.
  always_ff @(posedge clk) begin
    leak_part_q <= leak_part(acc_next, leak_s42);
  end

  assign shadow = shadow_q;

  assign tap.re = acc_q.re[ACC_W-1:ACC_FRAC];
  assign tap.im = acc_q.im[ACC_W-1:ACC_FRAC];

endmodule
