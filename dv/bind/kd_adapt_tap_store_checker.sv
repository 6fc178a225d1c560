// Cover points of the tap accumulators.
module kd_adapt_tap_store_checker
  import kd_pkg::*;
  import kd_adapt_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           update_s43,
    input kd_acc_t  [NPOL-1:0][NPOL-1:0][NTAP-1:0]        acc_q,
    // The cover point reads the real part of the step only.
    /* verilator lint_off UNUSEDSIGNAL */
    input kd_grad_t [NPOL-1:0][NPOL-1:0][NTAP-1:0]        update_gradient_s42,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [ SHIFT_W-1:0]                        update_mu_s42,
    input logic     [ SHIFT_W-1:0]                        update_leak_s42
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // STEP AND LEAK OF THE UPDATE CYCLE
  // The real part of the step is enough for the cover point below.
  logic signed [GRAD_W-1:0] delta_re_s43[NPOL][NPOL][NTAP];
  logic        [SHIFT_W-1:0] update_leak_s43;

  always_ff @(posedge clk) begin
    for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
      for (int in_pol = 0; in_pol < NPOL; in_pol++) begin
        for (int tap = 0; tap < NTAP; tap++) begin
          delta_re_s43[out_pol][in_pol][tap] <=
              update_gradient_s42[out_pol][in_pol][tap].re >>> update_mu_s42;
        end
      end
    end
    update_leak_s43 <= update_leak_s42;
  end

  // LEAK ALONE
  // A tap with no step that still moves shows the leak path on its own.
  logic leak_only;

  always_comb begin
    leak_only = 1'b0;
    for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
      for (int in_pol = 0; in_pol < NPOL; in_pol++) begin
        for (int tap = 0; tap < NTAP; tap++) begin
          if (delta_re_s43[out_pol][in_pol][tap] == '0
              && (acc_q[out_pol][in_pol][tap].re >>> update_leak_s43) != '0) begin
            leak_only = 1'b1;
          end
        end
      end
    end
  end

  c_adapt_leak_only :
  cover property (update_s43 && leak_only);

endmodule

bind kd_adapt_tap_store kd_adapt_tap_store_checker u_kd_adapt_tap_store_checker (.*);
