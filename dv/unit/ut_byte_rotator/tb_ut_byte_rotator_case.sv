// tb_ut_byte_rotator_case: one parameter set of the ut_byte_rotator unit test.
// Drives beats with random data, rotate amounts and sideband, random in_valid and a random
// en (runs of en high, single low cycles, long holds) on a fixed seed. The expected output
// beat is computed in the bench lane by lane (output lane j takes input lane
// (j - rot) mod LANES) and moves through a model pipeline of STAGES entries that advances
// only with en; out_valid, out_data and out_side must equal its last entry in every cycle:
// latency exactly STAGES enabled cycles, inputs taken only with en, every stage held while
// en is low. It measures one beat per cycle with en high, checks that no output follows an
// input within a cycle, and resets the rotator in the middle of traffic. Inputs change on
// the falling edge, checks run on the rising edge.
module tb_ut_byte_rotator_case #(
    parameter int LANES   = 64,
    parameter int SIDE_W  = 1,
    parameter int STAGES  = 2,
    parameter int CASE_ID = 0
) (
    output logic        done,   // the case has run to its end
    output int unsigned errors  // number of mismatches seen
);

  localparam int ROT_W = $clog2(LANES);
  localparam int DATA_W = LANES * 8;
  localparam int SIDE_RW = ((SIDE_W + 31) / 32) * 32;
  localparam time HALF = 1ns;
  localparam int MAX_PRINT = 8;
  localparam int SUSTAIN = 100;  // cycles of the full-throughput window

  // ---------------------------------------------------------------- DUT
  logic              clk = 1'b0;
  logic              rst_n;
  logic              en;
  logic              in_valid;
  logic [DATA_W-1:0] in_data;
  logic [ ROT_W-1:0] in_rot;
  logic [SIDE_W-1:0] in_side;
  logic              out_valid;
  logic [DATA_W-1:0] out_data;
  logic [SIDE_W-1:0] out_side;

  always #(HALF) clk = ~clk;

  ut_byte_rotator #(
      .LANES (LANES),
      .SIDE_W(SIDE_W),
      .STAGES(STAGES)
  ) u_dut (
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

  // ---------------------------------------------------------------- reporting
  string name;
  string first_err;

  initial begin
    name   = $sformatf("L%0d_S%0d_SIDE%0d", LANES, STAGES, SIDE_W);
    errors = 0;
    done   = 1'b0;
  end

  task automatic fail(input string msg);
    errors++;
    if (errors == 1) first_err = $sformatf("%s at %0t: %s", name, $time, msg);
    if (errors <= MAX_PRINT) begin
      $display("ERROR ut_byte_rotator %s at %0t: %s", name, $time, msg);
    end
  endtask

  // ---------------------------------------------------------------- random numbers
  int unsigned rng_q;

  function automatic int unsigned rnd();
    rng_q = rng_q ^ (rng_q << 13);
    rng_q = rng_q ^ (rng_q >> 17);
    rng_q = rng_q ^ (rng_q << 5);
    return rng_q;
  endfunction

  function automatic logic chance(input int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction

  function automatic logic [DATA_W-1:0] rnd_data();
    logic [DATA_W-1:0] v;
    for (int j = 0; j < LANES; j++) v[8*j+:8] = 8'(rnd());
    return v;
  endfunction

  function automatic logic [SIDE_W-1:0] rnd_side();
    logic [SIDE_RW-1:0] v;
    for (int i = 0; i < SIDE_RW / 32; i++) v[32*i+:32] = rnd();
    return v[SIDE_W-1:0];
  endfunction

  // Output lane j takes input lane (j - rot) mod LANES.
  function automatic logic [DATA_W-1:0] rotated(input logic [DATA_W-1:0] d,
                                                input logic [ROT_W-1:0] rot);
    logic [DATA_W-1:0] r;
    for (int j = 0; j < LANES; j++) r[8*j+:8] = d[8*((j-int'(rot)+LANES)%LANES)+:8];
    return r;
  endfunction

  // ---------------------------------------------------------------- reference model
  logic                     m_valid                                               [STAGES];
  logic        [DATA_W-1:0] m_data                                                [STAGES];
  logic        [SIDE_W-1:0] m_side                                                [STAGES];
  bit                       measure;
  int unsigned              meas_in;
  int unsigned              meas_out;
  int unsigned              n_out;
  int unsigned              n_hold;  // cycles with en low and a valid output held
  int unsigned              rot_seen                                              [ LANES];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (m_valid[s]) m_valid[s] = 1'b0;
    end else begin
      if (out_valid !== m_valid[STAGES-1]) begin
        fail($sformatf("out_valid %b, expected %b", out_valid, m_valid[STAGES-1]));
      end
      if (m_valid[STAGES-1]) begin
        if (out_data !== m_data[STAGES-1]) begin
          fail($sformatf("out_data %h, expected %h", out_data, m_data[STAGES-1]));
        end
        if (out_side !== m_side[STAGES-1]) begin
          fail($sformatf("out_side %h, expected %h", out_side, m_side[STAGES-1]));
        end
      end
      if (m_valid[STAGES-1] && !en) n_hold++;
      if (measure) begin
        meas_in += (en && in_valid);
        meas_out += (en && out_valid);
      end
      if (en) begin
        n_out += out_valid;
        for (int s = STAGES - 1; s > 0; s--) begin
          m_valid[s] = m_valid[s-1];
          m_data[s]  = m_data[s-1];
          m_side[s]  = m_side[s-1];
        end
        m_valid[0] = in_valid;
        if (in_valid) begin
          m_data[0] = rotated(in_data, in_rot);
          m_side[0] = in_side;
          rot_seen[in_rot]++;
        end
      end
    end
  end

  // ---------------------------------------------------------------- stimulus
  // All outputs come from flops: none may change when the inputs change inside a cycle.
  task automatic check_comb();
    logic              v0;
    logic [DATA_W-1:0] d0;
    logic [SIDE_W-1:0] s0;
    logic              e;
    logic              iv;
    logic [DATA_W-1:0] id;
    logic [ ROT_W-1:0] ir;
    logic [SIDE_W-1:0] is;
    #(HALF / 4);
    v0       = out_valid;
    d0       = out_data;
    s0       = out_side;
    e        = en;
    iv       = in_valid;
    id       = in_data;
    ir       = in_rot;
    is       = in_side;
    en       = !e;
    in_valid = !iv;
    in_data  = ~id;
    in_rot   = ~ir;
    in_side  = ~is;
    #(HALF / 4);
    if (out_valid !== v0 || out_data !== d0 || out_side !== s0) begin
      fail("an output changed with an input inside the cycle");
    end
    en       = e;
    in_valid = iv;
    in_data  = id;
    in_rot   = ir;
    in_side  = is;
  endtask

  task automatic drive(input logic e, input logic v);
    @(negedge clk);
    en       = e;
    in_valid = v;
    in_data  = rnd_data();
    in_rot   = ROT_W'(rnd());
    in_side  = rnd_side();
    check_comb();
  endtask

  task automatic traffic(input int cycles, input int unsigned p_en, input int unsigned p_valid);
    repeat (cycles) drive(chance(p_en), chance(p_valid));
  endtask

  // en and in_valid high in every cycle: one beat in and, after STAGES cycles, one out.
  task automatic sustain();
    traffic(STAGES + 2, 100, 0);
    @(negedge clk);
    meas_in  = 0;
    meas_out = 0;
    measure  = 1'b1;
    repeat (SUSTAIN) drive(1'b1, 1'b1);
    @(negedge clk);
    measure = 1'b0;
    if (meas_in != SUSTAIN || meas_out != SUSTAIN - STAGES) begin
      fail($sformatf(
           "%0d beats in and %0d out in %0d cycles, expected %0d and %0d",
           meas_in,
           meas_out,
           SUSTAIN,
           SUSTAIN,
           SUSTAIN - STAGES
           ));
    end
  endtask

  // Reset at a random point inside a cycle, in the middle of traffic.
  task automatic mid_reset();
    traffic(20 + int'(rnd() % 40), 80, 70);
    // at a random time in the low or in the high clock phase, never on an edge
    #((rnd() % 2) * 1000ps + (rnd() % 400) * 1ps + 20ps);
    rst_n = 1'b0;
    #(1ps);
    if (out_valid !== 1'b0) fail("reset did not clear out_valid at once");
    repeat (2) @(negedge clk);
    #((rnd() % 500) * 1ps + 50ps);
    rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("UT_SEED=%d", seed)) seed = 1;
    rng_q = (seed * 32'h9E37_79B9) ^ ((CASE_ID + 1) * 32'h85EB_CA6B);
    if (rng_q == 0) rng_q = 1;
    foreach (rot_seen[i]) rot_seen[i] = 0;
    measure  = 1'b0;
    n_out    = 0;
    n_hold   = 0;
    en       = 1'b0;
    in_valid = 1'b0;
    in_data  = '0;
    in_rot   = '0;
    in_side  = '0;
    rst_n    = 1'b1;
    #(HALF / 2);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    traffic(600, 100, 60);
    traffic(600, 70, 80);
    traffic(300, 30, 90);
    // en low for long stretches with valid beats inside
    repeat (20) begin
      traffic(int'(rnd() % 8), 100, 100);
      traffic(int'(rnd() % 12), 0, 100);
    end
    sustain();
    repeat (3) begin
      mid_reset();
      traffic(200, 80, 70);
    end
    traffic(STAGES + 2, 100, 0);
    foreach (rot_seen[i]) begin
      if (rot_seen[i] == 0) fail($sformatf("rotate amount %0d never used", i));
    end
    if (n_hold < 50) fail($sformatf("a valid output was held in only %0d cycles", n_hold));
    $display("INFO ut_byte_rotator %s: %0d beats out, %0d held cycles", name, n_out, n_hold);
    done = 1'b1;
  end

endmodule
