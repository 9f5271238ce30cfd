// ut_byte_rotator_chk: assertions of ut_byte_rotator, bound to every instance.
// A reference pipeline of STAGES entries, advanced with en, holds each input beat rotated
// lane by lane (out lane (i + rot) mod LANES = in lane i); the output must show exactly
// that beat, its valid and its sideband STAGES enabled cycles after it entered. The rotate
// amount of a valid input is known. Simulation only.
module ut_byte_rotator_chk #(
    parameter  int LANES  = 64,
    parameter  int SIDE_W = 1,
    parameter  int STAGES = 2,
    localparam int ROT_W  = $clog2(LANES)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               en,
    // input beat
    input logic               in_valid,
    input logic [LANES*8-1:0] in_data,
    input logic [  ROT_W-1:0] in_rot,
    input logic [ SIDE_W-1:0] in_side,
    // output beat
    input logic               out_valid,
    input logic [LANES*8-1:0] out_data,
    input logic [ SIDE_W-1:0] out_side
);

  localparam int BYTE_W = 8;
  localparam int DATA_W = LANES * BYTE_W;
  localparam int LANE_MASK = LANES - 1;

  function automatic logic [DATA_W-1:0] ref_rotate(logic [DATA_W-1:0] data, logic [ROT_W-1:0] rot);
    logic [DATA_W-1:0] rotated;
    rotated = '0;
    for (int i = 0; i < LANES; i++) begin
      rotated[BYTE_W*((i+int'(rot))&LANE_MASK)+:BYTE_W] = data[BYTE_W*i+:BYTE_W];
    end
    return rotated;
  endfunction

  // ---------------------------------------------------------------- reference pipeline
  logic [STAGES-1:0]             ref_valid_q;
  logic [STAGES-1:0][DATA_W-1:0] ref_data_q;
  logic [STAGES-1:0][SIDE_W-1:0] ref_side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_q <= '0;
    end else if (en) begin
      ref_valid_q[0] <= in_valid;
      for (int s = 1; s < STAGES; s++) ref_valid_q[s] <= ref_valid_q[s-1];
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      ref_data_q[0] <= ref_rotate(in_data, in_rot);
      ref_side_q[0] <= in_side;
      for (int s = 1; s < STAGES; s++) begin
        ref_data_q[s] <= ref_data_q[s-1];
        ref_side_q[s] <= ref_side_q[s-1];
      end
    end
  end

  // ---------------------------------------------------------------- properties
  a_rot_known :
  assert property (@(posedge clk) disable iff (!rst_n) en && in_valid |-> !$isunknown(in_rot))
  else $error("ut_byte_rotator_chk: unknown rotate amount");

  a_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == ref_valid_q[STAGES-1])
  else $error("ut_byte_rotator_chk: out_valid not the input valid of STAGES cycles ago");

  a_out_data :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    out_valid |-> (out_data == ref_data_q[STAGES-1]) && (out_side == ref_side_q[STAGES-1])
  )
  else $error("ut_byte_rotator_chk: output beat differs from the rotated input");

endmodule

bind ut_byte_rotator ut_byte_rotator_chk #(
    .LANES (LANES),
    .SIDE_W(SIDE_W),
    .STAGES(STAGES)
) u_ut_byte_rotator_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .en       (en),
    .in_valid (in_valid),
    .in_data  (in_data),
    .in_rot   (in_rot),
    .in_side  (in_side),
    .out_valid(out_valid),
    .out_data (out_data),
    .out_side (out_side)
);
