// ut_byte_rotator: pipelined rotator of LANES byte lanes with a sideband.
// out lane (i + rot) mod LANES = in lane i. STAGES pipeline registers (latency STAGES
// cycles), each stage a few 4:1 mux levels for 500 MHz. All stages advance when en is
// high (en low holds the pipeline); valid travels with the data.
// Stage s rotates by one slice of the rotate amount, most significant slice first (for 64
// lanes: one stage rot[5:0]; two stages rot[5:3] then rot[2:0]; three stages rot[5:4],
// rot[3:2], rot[1:0]); the rotate bits not yet used and the sideband travel with the data.
// Inputs are taken only in a cycle with en high. Valid flops are reset; data, rotate and
// sideband flops load with en and valid and are not reset. LANES is a power of two from 2
// to 64; STAGES is 1 to 3 and at most log2(LANES).
module ut_byte_rotator #(
    parameter  int LANES  = 64,
    parameter  int SIDE_W = 1,
    parameter  int STAGES = 2,
    localparam int ROT_W  = $clog2(LANES)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               en,         // advance the pipeline
    // input beat
    input  logic               in_valid,
    input  logic [LANES*8-1:0] in_data,
    input  logic [  ROT_W-1:0] in_rot,     // rotate amount, lanes towards higher indexes
    input  logic [ SIDE_W-1:0] in_side,
    // output beat, STAGES cycles later
    output logic               out_valid,
    output logic [LANES*8-1:0] out_data,
    output logic [ SIDE_W-1:0] out_side
);

  // ---------------------------------------------------------------- parameter checks
  localparam int LANES_MAX = 64;
  localparam int STAGES_MAX = 3;
  localparam int BYTE_W = 8;
  localparam int DATA_W = LANES * BYTE_W;

  if (LANES < 2 || LANES > LANES_MAX || (LANES & (LANES - 1)) != 0) begin : g_chk_lanes
    $fatal(1, "ut_byte_rotator: LANES must be a power of two from 2 to 64");
  end
  if (STAGES < 1 || STAGES > STAGES_MAX || STAGES > ROT_W) begin : g_chk_stages
    $fatal(1, "ut_byte_rotator: STAGES must be 1 to 3 and at most log2(LANES)");
  end
  if (SIDE_W < 1) begin : g_chk_side
    $fatal(1, "ut_byte_rotator: SIDE_W must be at least 1");
  end

  // Stage s applies the rotate bits [rot_lo(s)-1 : rot_lo(s+1)], so rot_lo(0) = ROT_W and
  // rot_lo(STAGES) = 0; with STAGES <= ROT_W every stage has at least one bit.
  function automatic int rot_lo(int s);
    return (ROT_W * (STAGES - s)) / STAGES;
  endfunction

  // ---------------------------------------------------------------- pipeline
  // Index 0 is the input; index s+1 is the register after stage s. The rotate bits that
  // later stages still need are kept inside each stage (g_stage[s].g_rot.rot_q).
  logic [STAGES:0]             valid_s;
  logic [STAGES:0][DATA_W-1:0] data_s;
  logic [STAGES:0][SIDE_W-1:0] side_s;

  assign valid_s[0] = in_valid;
  assign data_s[0]  = in_data;
  assign side_s[0]  = in_side;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int HI = rot_lo(s);  // first bit above this stage's slice
    localparam int LO = rot_lo(s + 1);  // lowest bit of this stage's slice
    localparam int NB = HI - LO;  // rotate bits of this stage

    // This stage's rotate bits [HI-1:0]: the input's, or those kept by the last stage.
    logic [    HI-1:0]             rot_in;
    logic [      NB:0][DATA_W-1:0] level_data;  // after each 2:1 rotate level
    logic                          valid_q;
    logic [DATA_W-1:0]             data_q;
    logic [SIDE_W-1:0]             side_q;
    logic                          load_en;

    if (s == 0) begin : g_rot_in
      assign rot_in = in_rot;
    end else begin : g_rot_in
      assign rot_in = g_stage[s-1].g_rot.rot_q;
    end

    // One 2:1 level per rotate bit: rotate by 2**(LO+k) lanes towards higher lanes.
    assign level_data[0] = data_s[s];
    for (genvar k = 0; k < NB; k++) begin : g_level
      localparam int SH = (1 << (LO + k)) * BYTE_W;
      assign level_data[k+1] = rot_in[LO+k] ?
                               {level_data[k][DATA_W-SH-1:0], level_data[k][DATA_W-1 -: SH]} :
                               level_data[k];
    end

    assign load_en = en && valid_s[s];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else if (en) begin
        valid_q <= valid_s[s];
      end
    end

    always_ff @(posedge clk) begin
      if (load_en) begin
        data_q <= level_data[NB];
        side_q <= side_s[s];
      end
    end

    // The rotate bits below this stage's slice travel on to the later stages.
    if (LO > 0) begin : g_rot
      logic [LO-1:0] rot_q;
      always_ff @(posedge clk) begin
        if (load_en) rot_q <= rot_in[LO-1:0];
      end
    end

    assign valid_s[s+1] = valid_q;
    assign data_s[s+1]  = data_q;
    assign side_s[s+1]  = side_q;
  end

  assign out_valid = valid_s[STAGES];
  assign out_data  = data_s[STAGES];
  assign out_side  = side_s[STAGES];

endmodule
