// Cover points of the tap accumulators.
module kd_adapt_tap_store_checker
  import kd_pkg::*;
  import kd_adapt_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           update_s43,
    input kd_acc_t  [NPOL-1:0][NPOL-1:0][NTAP-1:0]        acc_q,
    input kd_grad_t [NPOL-1:0][NPOL-1:0][NTAP-1:0]        update_delta_s43,
    input logic     [ SHIFT_W-1:0]                        update_leak_s43
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // LEAK ALONE
  // A tap with no step that still moves shows the leak path on its own.
  logic leak_only;

  always_comb begin
    leak_only = 1'b0;
    for (int out_pol = 0; out_pol < NPOL; out_pol++) begin
      for (int in_pol = 0; in_pol < NPOL; in_pol++) begin
        for (int tap = 0; tap < NTAP; tap++) begin
          if (update_delta_s43[out_pol][in_pol][tap].re == '0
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
