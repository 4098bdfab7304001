// The UDP tables of the PDK's flip-flops become clocked blocks with blocking
// assignments in Verilator 5.052, so a flip-flop whose D pin is the Q pin of
// another can take that flip-flop's new value at the same edge. The Verilator
// builds of dv/netlist read these flip-flops instead, whose outputs change
// through nonblocking assignments.
`timescale 1ns / 10ps

module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @(posedge CLK) Q <= D;
endmodule

module DFFLQNx1_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx2_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx3_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @(negedge CLK) Q <= D;
endmodule
