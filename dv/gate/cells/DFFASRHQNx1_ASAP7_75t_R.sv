// DFFASRHQNx1_ASAP7_75t_R: Verilator model of the asap7 cell of that name (rising-edge D
// flop, inverted output QN, asynchronous active-low reset RESETN and set SETN), for the
// gate-level build only. Function of the flow's model (asap7sc7p5t_SEQ_RVT_TT_220101.v) for
// 0 and 1: SETN low gives QN 0 and wins over RESETN; RESETN low gives QN 1; otherwise QN
// takes the inverse of D at each rising CLK edge. One difference: the flow's model is level
// sensitive, so a SETN released while RESETN is low gives QN 1 at once, here at the next
// edge; the netlist ties SETN high. In zero-delay simulation, Verilator orders the flow's
// UDP flops wrongly (see DFFHQx4_ASAP7_75t_R.sv), hence this model.
module DFFASRHQNx1_ASAP7_75t_R (
    output logic QN,      // inverted data out
    input  logic D,       // data in
    input  logic RESETN,  // asynchronous reset, active low (QN = 1)
    input  logic SETN,    // asynchronous set, active low (QN = 0)
    input  logic CLK      // clock, rising edge
);
  always_ff @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= !D;
  end
endmodule
