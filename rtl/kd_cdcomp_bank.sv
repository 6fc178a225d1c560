// Both coefficient banks of one bin.
module kd_cdcomp_bank
  import kd_cdcomp_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            coef_bank_write,       // this bin is written in this clock
    input  logic            coef_bank_write_bank,
    input  kd_cdcomp_coef_t coef_bank_value,
    output kd_cdcomp_coef_t bank_mult_coef0,
    output kd_cdcomp_coef_t bank_mult_coef1
);

  localparam kd_cdcomp_coef_t COEF_ONE = '{re: COEF_W'(1 << COEF_FRAC), im: '0};

  kd_cdcomp_coef_t bank0_q;
  kd_cdcomp_coef_t bank1_q;

  // Bank 0 resets to the CD = 0 set, and bank 1 is always written before its first use.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank0_q <= COEF_ONE;
    end else if (coef_bank_write && !coef_bank_write_bank) begin
      bank0_q <= coef_bank_value;
    end
  end

  always_ff @(posedge clk) begin
    if (coef_bank_write && coef_bank_write_bank) begin
      bank1_q <= coef_bank_value;
    end
  end

  // The read select sits in the bin slice, ahead of its first register.
  assign bank_mult_coef0 = bank0_q;
  assign bank_mult_coef1 = bank1_q;

endmodule
