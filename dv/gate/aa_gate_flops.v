// ASAP7 flop models for Verilator

// The sequential UDP of the flow's flop models runs as blocking logic in a
// build of the netlist by Verilator, so in a large netlist a flop can take the
// new value of the flop ahead of it at the same edge. These models load with a
// nonblocking assignment and stand in for the flow's models in that build only.

`celldefine
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(posedge CLK) Q <= D;
endmodule
`endcelldefine

`celldefine
module DFFLQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(negedge CLK) Q <= D;
endmodule
`endcelldefine

`define AA_GATE_DFF_QN(NAME, EDGE) \
`celldefine \
module NAME ( \
    output reg QN, \
    input      D, \
    input      CLK \
); \
  always @(EDGE CLK) QN <= ~D; \
endmodule \
`endcelldefine

`AA_GATE_DFF_QN(DFFHQNx1_ASAP7_75t_R, posedge)
`AA_GATE_DFF_QN(DFFHQNx2_ASAP7_75t_R, posedge)
`AA_GATE_DFF_QN(DFFHQNx3_ASAP7_75t_R, posedge)
`AA_GATE_DFF_QN(DFFLQNx1_ASAP7_75t_R, negedge)
`AA_GATE_DFF_QN(DFFLQNx2_ASAP7_75t_R, negedge)
`AA_GATE_DFF_QN(DFFLQNx3_ASAP7_75t_R, negedge)
