// Tap accumulators, shadow set and register port of the equalizer taps.
module kd_adapt_tap_store
  import kd_pkg::*;
  import kd_adapt_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             ctrl_adapt_tap_write,
    input  logic        [         5:0]                       ctrl_adapt_tap_addr,
    input  kd_tap_t                                          ctrl_adapt_tap_wdata,
    input  logic                                             ctrl_adapt_tap_load,
    input  logic                                             seq_reload,
    input  logic                                             update_s43,
    input  kd_grad_t    [    NPOL-1:0][NPOL-1:0][NTAP-1:0]   update_delta_s43,
    input  logic        [ SHIFT_W-1:0]                       update_leak_s43,
    input  logic                                             reinit_take,
    input  logic signed [OFFSET_W-1:0]                       reinit_offset,
    output kd_tap_t                                          adapt_ctrl_tap_rdata,
    output kd_tap_t     [    NPOL-1:0][NPOL-1:0][NTAP-1:0]   adapt_mimo_taps,
    output logic                                             adapt_mimo_taps_load,
    output logic                                             adapt_ctrl_reinit,
    output logic                                             adapt_ctrl_sat,
    output logic                                             taps_updated
);

  localparam logic signed [ACC_W:0] ACC_MAX = (ACC_W + 1)'((2048 << ACC_FRAC) - 1);
  localparam logic signed [ACC_W:0] ACC_MIN = (ACC_W + 1)'(-(2047 << ACC_FRAC));
  localparam int SUM_W = GRAD_W + 2;

  kd_tap_t shadow_q[TAP_COUNT];
  kd_acc_t [NPOL-1:0][NPOL-1:0][NTAP-1:0] acc_q;
  kd_tap_t [NPOL-1:0][NPOL-1:0][NTAP-1:0] taps;
  logic addr_in_range;
  logic load_any;

  assign addr_in_range = ctrl_adapt_tap_addr < 6'(TAP_COUNT);
  assign load_any = ctrl_adapt_tap_load || seq_reload;

  function automatic kd_tap_t spike_tap(int out_pol, int in_pol, int tap);
    kd_tap_t value;
    value = '0;
    if (out_pol == in_pol && tap == CENTRE) begin
      value.re = TAP_W'(TAP_ONE);
    end
    return value;
  endfunction

  function automatic kd_acc_t widen(kd_tap_t tap);
    kd_acc_t value;
    value.re = {tap.re, ACC_FRAC'(0)};
    value.im = {tap.im, ACC_FRAC'(0)};
    return value;
  endfunction

  // LEAK, STEP AND CLAMP
  function automatic logic signed [ACC_W-1:0] step(logic signed [ACC_W-1:0] acc,
                                                   logic signed [GRAD_W-1:0] delta,
                                                   logic [SHIFT_W-1:0] leak, output logic clamped);
    logic signed [SUM_W-1:0] sum;
    sum = SUM_W'(acc) - SUM_W'(acc >>> leak) + SUM_W'(delta);
    clamped = 1'b0;
    if (sum > SUM_W'(ACC_MAX)) begin
      clamped = 1'b1;
      return ACC_MAX[ACC_W-1:0];
    end
    if (sum < SUM_W'(ACC_MIN)) begin
      clamped = 1'b1;
      return ACC_MIN[ACC_W-1:0];
    end
    return sum[ACC_W-1:0];
  endfunction

  // TAPS IN USE
  always_comb begin
    for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
      for (int in_pol = 0; in_pol < NPOL; in_pol++) begin
        for (int tap = 0; tap < NTAP; tap++) begin
          taps[out_pol][in_pol][tap].re = acc_q[out_pol][in_pol][tap].re[ACC_W-1:ACC_FRAC];
          taps[out_pol][in_pol][tap].im = acc_q[out_pol][in_pol][tap].im[ACC_W-1:ACC_FRAC];
        end
      end
    end
  end

  assign adapt_mimo_taps = taps;

  // NEXT ACCUMULATORS
  // A load or reacquire takes the whole shadow and drops the update and reinit of its cycle.
  // A reinit rewrites the Y row from the X row as it stands, and the X row still takes its update.
  kd_acc_t [NPOL-1:0][NPOL-1:0][NTAP-1:0] acc_next;
  logic [NPOL-1:0][NPOL-1:0][NTAP-1:0][1:0] clamp_flags;
  logic reinit_apply;

  assign reinit_apply = reinit_take && !load_any;

  always_comb begin
    acc_next    = acc_q;
    clamp_flags = '0;
    for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
      for (int in_pol = 0; in_pol < NPOL; in_pol++) begin
        for (int tap = 0; tap < NTAP; tap++) begin
          if (update_s43) begin
            acc_next[out_pol][in_pol][tap].re = step(
                acc_q[out_pol][in_pol][tap].re,
                update_delta_s43[out_pol][in_pol][tap].re,
                update_leak_s43,
                clamp_flags[out_pol][in_pol][tap][0]
            );
            acc_next[out_pol][in_pol][tap].im = step(
                acc_q[out_pol][in_pol][tap].im,
                update_delta_s43[out_pol][in_pol][tap].im,
                update_leak_s43,
                clamp_flags[out_pol][in_pol][tap][1]
            );
          end
        end
      end
    end
  end

  // MIRROR
  // w_yy(t) = conj(w_xx(m)) and w_yx(t) = -conj(w_xy(m)) with m = 14 + 2n - t.
  kd_acc_t [NPOL-1:0][NTAP-1:0] mirror_row;

  always_comb begin
    for (int tap = 0; tap < NTAP; tap++) begin
      mirror_row[0][tap] = '0;
      mirror_row[1][tap] = '0;
      for (int source = 0; source < NTAP; source++) begin
        if (32'(source) == 32'(2 * CENTRE + 2 * int'(reinit_offset) - tap)) begin
          mirror_row[0][tap].re = -{taps[0][1][source].re, ACC_FRAC'(0)};
          mirror_row[0][tap].im = {taps[0][1][source].im, ACC_FRAC'(0)};
          mirror_row[1][tap].re = {taps[0][0][source].re, ACC_FRAC'(0)};
          mirror_row[1][tap].im = -{taps[0][0][source].im, ACC_FRAC'(0)};
        end
      end
    end
  end

  // ACCUMULATORS AND SHADOW
  logic clamp_any;

  assign clamp_any = update_s43 && !load_any
      && ((|clamp_flags[0]) || (!reinit_apply && (|clamp_flags[1])));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
        for (int in_pol = 0; in_pol < NPOL; in_pol++) begin
          for (int tap = 0; tap < NTAP; tap++) begin
            shadow_q[(out_pol*NPOL+in_pol)*NTAP+tap] <= spike_tap(out_pol, in_pol, tap);
            acc_q[out_pol][in_pol][tap] <= widen(spike_tap(out_pol, in_pol, tap));
          end
        end
      end
      adapt_mimo_taps_load <= 1'b0;
      adapt_ctrl_reinit    <= 1'b0;
      adapt_ctrl_sat       <= 1'b0;
      taps_updated         <= 1'b0;
    end else begin
      if (ctrl_adapt_tap_write && addr_in_range) begin
        shadow_q[ctrl_adapt_tap_addr] <= ctrl_adapt_tap_wdata;
      end

      if (load_any) begin
        for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
          for (int in_pol = 0; in_pol < NPOL; in_pol++) begin
            for (int tap = 0; tap < NTAP; tap++) begin
              acc_q[out_pol][in_pol][tap] <= widen(shadow_q[(out_pol*NPOL+in_pol)*NTAP+tap]);
            end
          end
        end
      end else if (reinit_apply) begin
        acc_q[0] <= acc_next[0];
        acc_q[1][0] <= mirror_row[0];
        acc_q[1][1] <= mirror_row[1];
      end else if (update_s43) begin
        acc_q <= acc_next;
      end

      adapt_mimo_taps_load <= load_any || reinit_apply || update_s43;
      adapt_ctrl_reinit    <= reinit_apply;
      adapt_ctrl_sat       <= clamp_any;
      taps_updated         <= update_s43 && !load_any;
    end
  end

  // READ BACK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_ctrl_tap_rdata <= '0;
    end else begin
      adapt_ctrl_tap_rdata <= '0;
      for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
        for (int in_pol = 0; in_pol < NPOL; in_pol++) begin
          for (int tap = 0; tap < NTAP; tap++) begin
            if (ctrl_adapt_tap_addr == 6'((out_pol * NPOL + in_pol) * NTAP + tap)) begin
              adapt_ctrl_tap_rdata <= taps[out_pol][in_pol][tap];
            end
          end
        end
      end
    end
  end

endmodule
