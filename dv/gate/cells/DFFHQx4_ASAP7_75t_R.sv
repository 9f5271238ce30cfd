// DFFHQx4_ASAP7_75t_R: Verilator model of the asap7 cell of that name (rising-edge D flop,
// Q output, no reset), for the gate-level build only. Its function is the flow's model's
// (asap7sc7p5t_SEQ_RVT_TT_220101.v) for 0 and 1: Q takes D at each rising CLK edge.
// In zero-delay simulation, Verilator orders the flow's UDP flops wrongly (a flop can take
// the new output of the flop before it at the same edge), so the gate build replaces the
// two sequential cells of the netlist with always blocks; every other cell is the flow's.
module DFFHQx4_ASAP7_75t_R (
    output logic Q,   // data out
    input  logic D,   // data in
    input  logic CLK  // clock, rising edge
);
  always_ff @(posedge CLK) Q <= D;
endmodule
