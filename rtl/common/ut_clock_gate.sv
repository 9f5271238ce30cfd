// ut_clock_gate: clock-gate wrapper (latch-based integrated clock gate).
// gclk runs while en or test_en is high; the enable is sampled while clk is low.
// The latch is transparent while clk is low and holds while clk is high, so a change of
// en or test_en in the high phase cannot cut or extend a gclk pulse (no glitch). gclk
// follows clk with the enable of the preceding low phase (no added cycle of latency).
// In synthesis the asap7 integrated clock gate cell ICGx1_ASAP7_75t_R replaces the
// behavioral latch and gate (test_en drives its scan enable SE).
module ut_clock_gate (
    input  logic clk,      // free-running clock
    input  logic en,       // functional enable
    input  logic test_en,  // scan or test enable, forces the clock on
    output logic gclk      // gated clock
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  logic en_latch;

  always_latch begin
    if (!clk) en_latch = en || test_en;
  end

  assign gclk = clk && en_latch;
`endif

endmodule
