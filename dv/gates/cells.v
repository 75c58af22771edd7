// Flip-flop of the ASAP7 netlist for the pair test, with a random power-up value.
module DFFHQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);
  // The RTL instance and the Verilator tests also start from random values.
  initial Q = $random;

  always @(posedge CLK) begin
    Q <= D;
  end
endmodule
