// Tap accumulators, shadow set and register port of the equalizer taps.
module kd_adapt_tap_store
  import kd_pkg::*;
  import kd_adapt_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           ctrl_adapt_tap_write,
    input  logic        [         5:0]                     ctrl_adapt_tap_addr,
    input  kd_tap_t                                        ctrl_adapt_tap_wdata,
    input  logic                                           ctrl_adapt_tap_load,
    input  logic                                           seq_reload,
    input  logic                                           start_load,
    input  logic                                           start_shift,
    input  logic        [         1:0]                     start_axis,
    input  logic                                           start_shift_next,
    input  logic                                           update_s43,
    input  kd_grad_t    [    NPOL-1:0][NPOL-1:0][NTAP-1:0] update_gradient_s42,
    input  logic        [ SHIFT_W-1:0]                     update_mu_s42,
    input  logic        [ SHIFT_W-1:0]                     update_leak_s42,
    input  logic        [ SHIFT_W-1:0]                     update_rate_shift_s42,
    input  logic        [ SHIFT_W-1:0]                     update_rate_leak_s42,
    input  logic                                           update_rate_s43,
    input  logic                                           rate_restart,
    input  logic                                           reinit_take,
    input  logic signed [OFFSET_W-1:0]                     reinit_offset,
    output kd_tap_t                                        adapt_ctrl_tap_rdata,
    output kd_tap_t     [    NPOL-1:0][NPOL-1:0][NTAP-1:0] adapt_mimo_taps,
    output logic                                           adapt_mimo_taps_load,
    output logic                                           adapt_ctrl_reinit,
    output logic                                           adapt_ctrl_sat,
    output logic                                           taps_updated
);

  // The accumulators are gathered here for the bound cover point of the leak.
  /* verilator lint_off UNUSEDSIGNAL */
  kd_acc_t  [NPOL-1:0][NPOL-1:0][NTAP-1:0] acc_q;
  kd_rate_t [NPOL-1:0][NPOL-1:0][NTAP-1:0] rate_q;
  /* verilator lint_on UNUSEDSIGNAL */
  kd_tap_t  [NPOL-1:0][NPOL-1:0][NTAP-1:0] taps;
  kd_tap_t  [NPOL-1:0][NPOL-1:0][NTAP-1:0] shadows;
  logic     [NPOL-1:0][NPOL-1:0][NTAP-1:0] clamp_flags;
  logic                                    load_any;
  logic                                    start_move;
  logic                                    reinit_apply;
  logic                                    rate_clear;

  // A load, reacquire or start move takes the whole shadow and drops the update and reinit of its
  // cycle. A reinit rewrites the Y row from the X row as it stands, and the X row still takes its
  // update. Each of them clears every tap rate, and so does the end of CMA.
  assign start_move   = start_load && (start_shift || start_axis != 2'd0);
  assign load_any     = ctrl_adapt_tap_load || seq_reload || start_move;
  assign reinit_apply = reinit_take && !load_any;
  assign rate_clear   = load_any || reinit_apply || rate_restart;

  // MIRROR SOURCES
  // The mirror conjugates, so it reads a copy of the X row whose common phase curvature has been
  // reversed, and the new row starts without the doubled CD that the scan left.
  // w_yy(t) = conj(w_xx(m)) and w_yx(t) = -conj(w_xy(m)) with m = 14 + 2n - t, so each Y-row
  // tap reads the source tap of the other input pol. Entry k holds the source for n = k as a
  // signed offset, or zero where m falls outside the row.
  kd_tap_t [NPOL-1:0][NTAP-1:0]                      mirror_row;
  kd_tap_t [NPOL-1:0][NTAP-1:0][(1 << OFFSET_W)-1:0] mirror_source;

  kd_adapt_mirror_source u_mirror_source (
      .clk   (clk),
      .rst_n (rst_n),
      .row   (taps[0]),
      .source(mirror_row)
  );

  for (genvar in_pol = 0; in_pol < NPOL; in_pol++) begin : g_mirror
    for (genvar tap = 0; tap < NTAP; tap++) begin : g_tap
      for (genvar entry = 0; entry < (1 << OFFSET_W); entry++) begin : g_entry
        localparam int OFFSET = (entry < (1 << (OFFSET_W - 1))) ? entry : entry - (1 << OFFSET_W);
        localparam int SOURCE = 2 * CENTRE + 2 * OFFSET - tap;
        if (SOURCE >= 0 && SOURCE < NTAP) begin : g_inside
          assign mirror_source[in_pol][tap][entry] = mirror_row[NPOL-1-in_pol][SOURCE];
        end else begin : g_outside
          assign mirror_source[in_pol][tap][entry] = '0;
        end
      end
    end
  end

  // MOVE SOURCES
  // A start move with the shift takes every tap from the shadow of the next one, so the set
  // moves one tap towards tap 0 and the last tap is cleared.
  kd_tap_t [NPOL-1:0][NPOL-1:0][NTAP-1:0] move_source;

  for (genvar out_pol = 0; out_pol < NPOL; out_pol++) begin : g_move_out
    for (genvar in_pol = 0; in_pol < NPOL; in_pol++) begin : g_move_in
      assign move_source[out_pol][in_pol][NTAP-1] = '0;
      for (genvar tap = 0; tap < NTAP - 1; tap++) begin : g_move_tap
        assign move_source[out_pol][in_pol][tap] = shadows[out_pol][in_pol][tap+1];
      end
    end
  end

  // TAPS
  for (genvar out_pol = 0; out_pol < NPOL; out_pol++) begin : g_out
    for (genvar in_pol = 0; in_pol < NPOL; in_pol++) begin : g_in
      for (genvar tap = 0; tap < NTAP; tap++) begin : g_tap
        kd_adapt_tap #(
            .SPIKE (out_pol == in_pol && tap == CENTRE),
            .MIRROR(out_pol != 0)
        ) u_tap (
            .clk             (clk),
            .rst_n           (rst_n),
            .tap_address     (6'((out_pol * NPOL + in_pol) * NTAP + tap)),
            .tap_write       (ctrl_adapt_tap_write),
            .tap_addr        (ctrl_adapt_tap_addr),
            .tap_wdata       (ctrl_adapt_tap_wdata),
            .tap_load        (ctrl_adapt_tap_load),
            .reload          (seq_reload),
            .move_load       (start_load),
            .move_shift      (start_shift),
            .move_axis       (start_axis),
            .move_shift_next (start_shift_next),
            .move_source     (move_source[out_pol][in_pol][tap]),
            .move_other      (shadows[NPOL-1-out_pol][in_pol][tap]),
            .move_other_source(move_source[NPOL-1-out_pol][in_pol][tap]),
            .reinit          (reinit_take),
            .reinit_source   (mirror_source[in_pol][tap]),
            .reinit_offset   (reinit_offset),
            .reinit_negate_re(in_pol == 0),
            .update          (update_s43),
            .gradient_s42    (update_gradient_s42[out_pol][in_pol][tap]),
            .mu_s42          (update_mu_s42),
            .leak_s42        (update_leak_s42),
            .rate_shift_s42  (update_rate_shift_s42),
            .rate_leak_s42   (update_rate_leak_s42),
            .rate_update_s43 (update_rate_s43),
            .rate_clear      (rate_clear),
            .acc_q           (acc_q[out_pol][in_pol][tap]),
            .rate_q          (rate_q[out_pol][in_pol][tap]),
            .shadow          (shadows[out_pol][in_pol][tap]),
            .tap             (taps[out_pol][in_pol][tap]),
            .clamped         (clamp_flags[out_pol][in_pol][tap])
        );
      end
    end
  end

  assign adapt_mimo_taps = taps;

  // EVENTS
  logic clamp_any;

  assign clamp_any = update_s43 && !load_any
      && ((|clamp_flags[0]) || (!reinit_apply && (|clamp_flags[1])));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_mimo_taps_load <= 1'b0;
      adapt_ctrl_reinit    <= 1'b0;
      adapt_ctrl_sat       <= 1'b0;
      taps_updated         <= 1'b0;
    end else begin
      adapt_mimo_taps_load <= load_any || reinit_apply || update_s43;
      adapt_ctrl_reinit    <= reinit_apply;
      adapt_ctrl_sat       <= clamp_any;
      taps_updated         <= update_s43 && !load_any;
    end
  end

  // READ BACK
  kd_adapt_tap_read u_read (
      .clk      (clk),
      .rst_n    (rst_n),
      .tap_addr (ctrl_adapt_tap_addr),
      .taps     (taps),
      .tap_rdata(adapt_ctrl_tap_rdata)
  );

endmodule
