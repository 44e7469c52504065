// ASAP7 flip-flops for Verilator

// The SEQ library describes its flops with UDP tables, which cannot be compiled for the unit
// tests, so the flops that the netlists use are modelled here at zero delay. The inverting
// flops come with the flow (dff.v).
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;

  always @(posedge CLK) Q <= D;
endmodule
