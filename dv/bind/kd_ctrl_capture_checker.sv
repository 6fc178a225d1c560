// Cover points and the read handshake of the capture buffer control.
module kd_ctrl_capture_checker (
    input logic clk,
    input logic rst_n,
    input logic apb_capture_read,
    input logic capture_apb_rdata_valid,
    input logic regs_capture_start,
    input logic regs_capture_rearm,
    input logic auto_start,
    input logic armed_q,
    input logic busy_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // READ HANDSHAKE
  // Read data is valid exactly one clock after a read that the capture did not block, and never
  // in the first clock after reset, whatever the bus held through it.
  a_capture_read_valid :
  assert property (capture_apb_rdata_valid == ($past(rst_n) && $past(apb_capture_read && !busy_q)));

  // TRIGGERS
  c_capture_lock_loss_start :
  cover property (auto_start);
  c_capture_rearm_spent :
  cover property (regs_capture_rearm && !armed_q);
  c_capture_start_while_busy :
  cover property (regs_capture_start && busy_q);

endmodule

bind kd_ctrl_capture kd_ctrl_capture_checker u_kd_ctrl_capture_checker (.*);
