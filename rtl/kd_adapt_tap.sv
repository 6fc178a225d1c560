// One equalizer tap: its accumulator, its shadow copy and the leak, step and clamp of an update.
module kd_adapt_tap
  import kd_pkg::*;
  import kd_adapt_pkg::*;
#(
    parameter bit SPIKE  = 1'b0,  // reset to 1.0 rather than 0
    parameter bit MIRROR = 1'b0   // Y-row tap, rewritten by a reinit
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic        [                5:0] tap_address,       // constant, the tap's own address
    input  logic                              tap_write,
    input  logic        [                5:0] tap_addr,
    input  kd_tap_t                           tap_wdata,
    input  logic                              tap_load,
    input  logic                              reload,
    input  logic                              move_load,
    input  logic                              move_shift,
    input  logic        [                1:0] move_axis,
    input  logic                              move_shift_next,   // verdict for the next cycle
    input  kd_tap_t                           move_source,       // shadow of the next tap
    input  kd_tap_t                           move_other,        // shadow of this tap in the other row
    input  kd_tap_t                           move_other_source, // and of the next tap there
    // An X-row tap has no reinit, so it leaves the reinit inputs unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                              reinit,
    input  kd_tap_t     [(1 << OFFSET_W)-1:0] reinit_source,     // X-row tap for each offset
    input  logic signed [       OFFSET_W-1:0] reinit_offset,
    input  logic                              reinit_negate_re,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              update,
    input  kd_grad_t                          gradient_s42,
    input  logic        [        SHIFT_W-1:0] mu_s42,
    input  logic        [        SHIFT_W-1:0] leak_s42,
    input  logic        [        SHIFT_W-1:0] rate_shift_s42,
    input  logic        [        SHIFT_W-1:0] rate_leak_s42,
    input  logic                              rate_update_s43,
    input  logic                              rate_clear,
    output kd_acc_t                           acc_q,
    output kd_rate_t                          rate_q,
    output kd_tap_t                           shadow,
    output kd_tap_t                           tap,
    output logic                              clamped
);

  localparam logic signed [ACC_W:0] ACC_MAX = (ACC_W + 1)'((2048 << ACC_FRAC) - 1);
  localparam logic signed [ACC_W:0] ACC_MIN = (ACC_W + 1)'(-(2047 << ACC_FRAC));
  localparam int SUM_W = GRAD_W + 2;
  localparam int RATE_PART_W = RATE_W - RATE_FRAC;
  localparam int RATE_WIDE_W = GRAD_W + RATE_FRAC;
  localparam int RATE_STEP_W = RATE_W + 1;
  localparam int RATE_SUM_W = RATE_STEP_W + 1;
  localparam logic signed [RATE_W-1:0] RATE_MAX = RATE_W'((1 << (RATE_W - 1)) - 1);
  localparam logic signed [RATE_W-1:0] RATE_MIN = -RATE_MAX;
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

  // A rate step beyond twice the rate range is limited to it. The rate and its leak part stay
  // below the range, so the clamp of the sum below gives the same result as without the limit.
  function automatic logic signed [RATE_STEP_W-1:0] rate_step(logic signed [GRAD_W-1:0] gradient,
                                                              logic [SHIFT_W-1:0] shift);
    logic signed [RATE_WIDE_W-1:0] scaled;
    logic                          in_range;
    scaled   = $signed({gradient, RATE_FRAC'(0)}) >>> shift;
    in_range = &scaled[RATE_WIDE_W-1:RATE_STEP_W-1] || ~|scaled[RATE_WIDE_W-1:RATE_STEP_W-1];
    if (in_range) begin
      return scaled[RATE_STEP_W-1:0];
    end
    return scaled[RATE_WIDE_W-1] ? {1'b1, (RATE_STEP_W - 1)'(0)} : {1'b0, {(RATE_STEP_W - 1){1'b1}}};
  endfunction

  // STAGE 42: STEP SHIFT AND RATE
  // The step, the rate step, the rate part and the leak parts of the next update are registered
  // here, so the update and its clamp flag start from registers of the tap. The rate part is the
  // rate as it stands in this cycle, so an update adds the rate from before the update ahead of
  // it. A clear in this cycle leaves no rate part.
  typedef struct packed {
    logic signed [RATE_STEP_W-1:0] re;
    logic signed [RATE_STEP_W-1:0] im;
  } rate_step_t;

  typedef struct packed {
    logic signed [RATE_PART_W-1:0] re;
    logic signed [RATE_PART_W-1:0] im;
  } rate_part_t;

  kd_grad_t   delta_s43;
  rate_step_t rate_step_s43;
  rate_part_t rate_part_s43;
  kd_acc_t    leak_part_q;
  kd_rate_t   rate_leak_q;
  logic       rate_add;

  assign rate_add = rate_shift_s42 != '0 && !rate_clear;

  always_ff @(posedge clk) begin
    delta_s43.re     <= gradient_s42.re >>> mu_s42;
    delta_s43.im     <= gradient_s42.im >>> mu_s42;
    rate_step_s43.re <= rate_step(gradient_s42.re, rate_shift_s42);
    rate_step_s43.im <= rate_step(gradient_s42.im, rate_shift_s42);
    rate_part_s43.re <= rate_add ? RATE_PART_W'(rate_q.re >>> RATE_FRAC) : '0;
    rate_part_s43.im <= rate_add ? RATE_PART_W'(rate_q.im >>> RATE_FRAC) : '0;
  end

  // LEAK, STEP AND CLAMP
  function automatic logic signed [ACC_W-1:0] step(
      logic signed [ACC_W-1:0] acc, logic signed [ACC_W-1:0] leaked,
      logic signed [GRAD_W-1:0] change, logic signed [RATE_PART_W-1:0] rate, output logic limited);
    logic signed [SUM_W-1:0] sum;
    sum = SUM_W'(acc) - SUM_W'(leaked) + SUM_W'(change) + SUM_W'(rate);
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

  // The rate saturates symmetrically and its clamp is not a saturation event.
  function automatic logic signed [RATE_W-1:0] rate_next_value(
      logic signed [RATE_W-1:0] rate, logic signed [RATE_W-1:0] leaked,
      logic signed [RATE_STEP_W-1:0] change);
    logic signed [RATE_SUM_W-1:0] sum;
    sum = RATE_SUM_W'(rate) - RATE_SUM_W'(leaked) + RATE_SUM_W'(change);
    if (sum > RATE_SUM_W'(RATE_MAX)) begin
      return RATE_MAX;
    end
    if (sum < RATE_SUM_W'(RATE_MIN)) begin
      return RATE_MIN;
    end
    return sum[RATE_W-1:0];
  endfunction

  kd_acc_t  stepped;
  kd_rate_t rate_stepped;
  logic     clamped_re;
  logic     clamped_im;

  always_comb begin
    stepped.re = step(acc_q.re, leak_part_q.re, delta_s43.re, rate_part_s43.re, clamped_re);
    stepped.im = step(acc_q.im, leak_part_q.im, delta_s43.im, rate_part_s43.im, clamped_im);
    rate_stepped.re = rate_next_value(rate_q.re, rate_leak_q.re, rate_step_s43.re);
    rate_stepped.im = rate_next_value(rate_q.im, rate_leak_q.im, rate_step_s43.im);
  end

  assign clamped = clamped_re || clamped_im;

  // START SET
  // The verdict comes one cycle ahead, so the shadows it picks are registered here and the sums
  // are formed in the load cycle, which keeps the late verdict off the adders. The rotation onto
  // the S2 or S3 axis weighs each row by 1/sqrt(2). For the X row it is (a + b) or (a - jb), for
  // the Y row (a - b) or (a - jb), with a this row and b the other.
  function automatic logic signed [ACC_W-1:0] scaled(logic signed [TAP_W:0] value);
    logic signed [TAP_W+15:0] product;
    product = value * (TAP_W + 16)'(START_SCALE);
    if (product > (TAP_W + 16)'(ACC_MAX)) return ACC_W'(ACC_MAX);
    if (product < (TAP_W + 16)'(ACC_MIN)) return ACC_W'(ACC_MIN);
    return ACC_W'(product);
  endfunction

  kd_tap_t    shadow_q;
  kd_tap_t    start_own_q;
  kd_tap_t    start_other_q;
  kd_acc_t    start_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_own_q   <= '0;
      start_other_q <= '0;
    end else begin
      start_own_q   <= move_shift_next ? move_source : shadow_q;
      start_other_q <= move_shift_next ? move_other_source : move_other;
    end
  end

  always_comb begin
    unique case (move_axis)
      2'd1: begin
        start_value.re = scaled(MIRROR ? (TAP_W + 1)'(start_own_q.re) - (TAP_W + 1)'(start_other_q.re)
                                       : (TAP_W + 1)'(start_own_q.re) + (TAP_W + 1)'(start_other_q.re));
        start_value.im = scaled(MIRROR ? (TAP_W + 1)'(start_own_q.im) - (TAP_W + 1)'(start_other_q.im)
                                       : (TAP_W + 1)'(start_own_q.im) + (TAP_W + 1)'(start_other_q.im));
      end
      2'd2: begin
        start_value.re = scaled((TAP_W + 1)'(start_own_q.re) + (TAP_W + 1)'(start_other_q.im));
        start_value.im = scaled((TAP_W + 1)'(start_own_q.im) - (TAP_W + 1)'(start_other_q.re));
      end
      default: start_value = widen(start_own_q);
    endcase
  end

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
  logic    load;
  logic    move;
  logic    reinit_apply;

  assign load         = tap_load || reload;
  assign move         = move_load && (move_shift || move_axis != 2'd0);
  assign reinit_apply = MIRROR && reinit;

  kd_acc_t acc_next;

  always_comb begin
    acc_next = acc_q;
    if (load) begin
      acc_next = widen(shadow_q);
    end else if (move) begin
      acc_next = start_value;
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

  // RATE
  // Cleared by a load, reacquire, start move, reinit or the end of CMA, and moved only by the
  // updates of words that carry a rate shift.
  kd_rate_t rate_next;

  always_comb begin
    rate_next = rate_q;
    if (rate_clear) begin
      rate_next = '0;
    end else if (update && rate_update_s43) begin
      rate_next = rate_stepped;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_q <= '0;
    end else if (rate_clear || (update && rate_update_s43)) begin
      rate_q <= rate_next;
    end
  end

  // The leak of an update is taken from the accumulator and the rate as they will stand in the
  // update cycle.
  always_ff @(posedge clk) begin
    leak_part_q <= leak_part(acc_next, leak_s42);
    rate_leak_q.re <= rate_next.re >>> rate_leak_s42;
    rate_leak_q.im <= rate_next.im >>> rate_leak_s42;
  end

  assign shadow = shadow_q;

  assign tap.re = acc_q.re[ACC_W-1:ACC_FRAC];
  assign tap.im = acc_q.im[ACC_W-1:ACC_FRAC];

endmodule
