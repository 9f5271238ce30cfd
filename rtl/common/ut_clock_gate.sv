// ut_clock_gate: clock-gate wrapper (latch-based integrated clock gate).
// gclk runs while en or test_en is high; the enable is sampled while clk is low.
module ut_clock_gate (
  input  logic clk,
  input  logic en,
  input  logic test_en,
  output logic gclk
);
endmodule
