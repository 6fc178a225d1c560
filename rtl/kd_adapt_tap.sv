// One equalizer tap: its accumulator, its shadow copy and the leak, step and clamp of an update.
module kd_adapt_tap
  import kd_pkg::*;
  import kd_adapt_pkg::*;
#(
    parameter int ADDRESS = 0,
    parameter bit SPIKE   = 1'b0  // reset to 1.0 rather than 0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   tap_write,
    input  logic     [        5:0] tap_addr,
    input  kd_tap_t                tap_wdata,
    input  logic                   load,
    input  logic                   reinit,
    input  kd_acc_t                reinit_value,
    input  logic                   update,
    input  kd_grad_t               delta,
    input  logic     [SHIFT_W-1:0] leak,
    output kd_acc_t                acc_q,
    output kd_tap_t                tap,
    output logic                   clamped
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

  // LEAK, STEP AND CLAMP
  function automatic logic signed [ACC_W-1:0] step(logic signed [ACC_W-1:0] acc,
                                                   logic signed [GRAD_W-1:0] change,
                                                   logic [SHIFT_W-1:0] shift, output logic limited);
    logic signed [SUM_W-1:0] sum;
    sum = SUM_W'(acc) - SUM_W'(acc >>> shift) + SUM_W'(change);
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
    stepped.re = step(acc_q.re, delta.re, leak, clamped_re);
    stepped.im = step(acc_q.im, delta.im, leak, clamped_im);
  end

  assign clamped = clamped_re || clamped_im;

  // ACCUMULATOR AND SHADOW
  // A write to the shadow in a load cycle is not part of that load.
  kd_tap_t shadow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= RESET_TAP;
      acc_q    <= widen(RESET_TAP);
    end else begin
      if (tap_write && tap_addr == 6'(ADDRESS)) begin
        shadow_q <= tap_wdata;
      end

      if (load) begin
        acc_q <= widen(shadow_q);
      end else if (reinit) begin
        acc_q <= reinit_value;
      end else if (update) begin
        acc_q <= stepped;
      end
    end
  end

  assign tap.re = acc_q.re[ACC_W-1:ACC_FRAC];
  assign tap.im = acc_q.im[ACC_W-1:ACC_FRAC];

endmodule
