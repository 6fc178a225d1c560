// Saturating event counter with a clear that beats the increment.
module kd_ctrl_counter
  import kd_pkg::*;
#(
    parameter int INC_W = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             counter_clear,
    input  logic [INC_W-1:0] counter_inc,
    output logic [CNT_W-1:0] counter_value
);

  logic [  CNT_W:0] sum;
  logic [CNT_W-1:0] counter_next;

  assign sum = {1'b0, counter_value} + (CNT_W + 1)'(counter_inc);

  always_comb begin
    if (counter_clear) begin
      counter_next = '0;
    end else if (counter_inc != '0) begin
      counter_next = sum[CNT_W] ? '1 : sum[CNT_W-1:0];
    end else begin
      counter_next = counter_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_value <= '0;
    end else if (counter_clear || counter_inc != '0) begin
      counter_value <= counter_next;
    end
  end

endmodule
