// ut_byte_rotator: pipelined rotator of LANES byte lanes with a sideband.
// out lane (i + rot) mod LANES = in lane i. STAGES pipeline registers (latency STAGES
// cycles), each stage a few 4:1 mux levels for 500 MHz. All stages advance when en is
// high (en low holds the pipeline); valid travels with the data.
module ut_byte_rotator #(
  parameter int LANES   = 64,
  parameter int SIDE_W  = 1,
  parameter int STAGES  = 2,
  localparam int ROT_W  = $clog2(LANES)
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 en,
  input  logic                 in_valid,
  input  logic [LANES*8-1:0]   in_data,
  input  logic [ROT_W-1:0]     in_rot,
  input  logic [SIDE_W-1:0]    in_side,
  output logic                 out_valid,
  output logic [LANES*8-1:0]   out_data,
  output logic [SIDE_W-1:0]    out_side
);
endmodule
