// Models of the ASAP7 flops that synthesis uses, for netlist runs in Verilator.
//
// In Verilator 5.052 the PDK's table models of these flops compile but do not behave as registers.
// In a chain of two reset flops the second one takes the first one's new value in the same edge,
// and a kd_dgd netlist built on them reads wrong estimates where Icarus, with the same PDK files,
// matches the RTL. These modules are placed ahead of the PDK files, so Verilator keeps them and
// drops the PDK ones with a MODDUP warning. Each follows the cell's liberty function.

// CLEAR WHILE SETN IS LOW, PRESET WHILE RESETN IS LOW
module DFFASRHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic RESETN,
    input  logic SETN,
    input  logic CLK
);

  always_ff @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= !D;
    end
  end

endmodule

// NO RESET
module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_ff @(posedge CLK) begin
    Q <= D;
  end

endmodule
