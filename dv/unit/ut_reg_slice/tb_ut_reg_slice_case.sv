// tb_ut_reg_slice_case: one parameter set of the ut_reg_slice unit test.
// Drives random in_valid and out_ready on a fixed seed. A cycle model of the two entries
// (output register, skid register) written from the cell's contract gives out_valid,
// out_data and in_ready for every cycle (in_ready = skid register empty, a beat that meets a
// held output goes to the skid register, the skid register refills the output first);
// a scoreboard queue checks order, loss and duplication. It measures one transfer per cycle
// sustained, checks that no output follows an input within a cycle, and resets the slice
// in the middle of traffic. Inputs change on the falling edge, checks run on the rising edge.
module tb_ut_reg_slice_case #(
    parameter int WIDTH   = 8,
    parameter int CASE_ID = 0
) (
    output logic        done,   // the case has run to its end
    output int unsigned errors  // number of mismatches seen
);

  localparam int RND_W = ((WIDTH + 31) / 32) * 32;
  localparam time HALF = 1ns;
  localparam int MAX_PRINT = 8;
  localparam int SUSTAIN = 64;  // cycles of the full-throughput window

  // ---------------------------------------------------------------- DUT
  logic             clk = 1'b0;
  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;

  always #(HALF) clk = ~clk;

  ut_reg_slice #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  // ---------------------------------------------------------------- reporting
  string name;
  string first_err;

  initial begin
    name   = $sformatf("W%0d", WIDTH);
    errors = 0;
    done   = 1'b0;
  end

  task automatic fail(input string msg);
    errors++;
    if (errors == 1) first_err = $sformatf("%s at %0t: %s", name, $time, msg);
    if (errors <= MAX_PRINT) $display("ERROR ut_reg_slice %s at %0t: %s", name, $time, msg);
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

  function automatic logic [WIDTH-1:0] rnd_data();
    logic [RND_W-1:0] v;
    for (int i = 0; i < RND_W / 32; i++) v[32*i+:32] = rnd();
    return v[WIDTH-1:0];
  endfunction

  // ---------------------------------------------------------------- reference model
  logic m_out_v;  // output register holds a beat
  logic [WIDTH-1:0] m_out_d;
  logic m_skid_v;  // skid register holds a beat
  logic [WIDTH-1:0] m_skid_d;
  logic [WIDTH-1:0] sb_q[$];  // accepted beats not yet delivered
  bit measure;
  int unsigned meas_in;
  int unsigned meas_out;
  int unsigned n_in;
  int unsigned n_out;
  int unsigned n_skid;  // beats that went to the skid register

  always @(posedge clk) begin
    logic in_fire;
    logic out_fire;
    if (!rst_n) begin
      m_out_v  = 1'b0;
      m_skid_v = 1'b0;
      sb_q.delete();
    end else begin
      in_fire  = in_valid && in_ready;
      out_fire = out_valid && out_ready;
      if (out_valid !== m_out_v) fail($sformatf("out_valid %b, expected %b", out_valid, m_out_v));
      if (m_out_v && out_data !== m_out_d) begin
        fail($sformatf("out_data %h, expected %h", out_data, m_out_d));
      end
      if (in_ready !== !m_skid_v) begin
        fail($sformatf("in_ready %b, skid register %s", in_ready, m_skid_v ? "full" : "empty"));
      end
      // scoreboard: order, no loss, no duplicate, at most two beats inside
      if (out_fire) begin
        if (sb_q.size() == 0) fail("output beat without an accepted input beat");
        else if (out_data !== sb_q[0]) begin
          fail($sformatf("output beat %h, oldest accepted beat %h", out_data, sb_q[0]));
        end
        if (sb_q.size() != 0) void'(sb_q.pop_front());
      end
      if (in_fire) sb_q.push_back(in_data);
      if (sb_q.size() > 2) fail($sformatf("%0d beats inside the slice", sb_q.size()));
      if (measure) begin
        meas_in += in_fire;
        meas_out += out_fire;
      end
      n_in += in_fire;
      n_out += out_fire;
      // next state of the two entries
      if (m_out_v && !out_ready) begin
        if (in_valid && !m_skid_v) begin
          m_skid_v = 1'b1;
          m_skid_d = in_data;
          n_skid++;
        end
      end else if (m_skid_v) begin
        m_out_v  = 1'b1;
        m_out_d  = m_skid_d;
        m_skid_v = 1'b0;
      end else begin
        m_out_v = in_valid;
        if (in_valid) m_out_d = in_data;
      end
    end
  end

  // ---------------------------------------------------------------- stimulus
  // All outputs come from flops: none may change when the inputs change inside a cycle.
  task automatic check_comb();
    logic             v0;
    logic [WIDTH-1:0] d0;
    logic             r0;
    logic             iv;
    logic [WIDTH-1:0] id;
    logic             ordy;
    #(HALF / 4);
    v0        = out_valid;
    d0        = out_data;
    r0        = in_ready;
    iv        = in_valid;
    id        = in_data;
    ordy      = out_ready;
    in_valid  = !iv;
    in_data   = ~id;
    out_ready = !ordy;
    #(HALF / 4);
    if (out_valid !== v0 || out_data !== d0 || in_ready !== r0) begin
      fail("an output changed with an input inside the cycle");
    end
    in_valid  = iv;
    in_data   = id;
    out_ready = ordy;
  endtask

  task automatic traffic(input int cycles, input int unsigned p_in, input int unsigned p_out);
    repeat (cycles) begin
      @(negedge clk);
      in_valid  = chance(p_in);
      in_data   = rnd_data();
      out_ready = chance(p_out);
      check_comb();
    end
  endtask

  // Empty the slice, then offer a beat and take a beat in every cycle for SUSTAIN cycles.
  task automatic sustain();
    @(negedge clk);
    in_valid  = 1'b0;
    out_ready = 1'b1;
    repeat (3) @(negedge clk);
    meas_in  = 0;
    meas_out = 0;
    measure  = 1'b1;
    in_valid = 1'b1;
    in_data  = rnd_data();
    repeat (SUSTAIN - 1) begin
      @(negedge clk);
      in_data = rnd_data();
    end
    @(negedge clk);
    measure  = 1'b0;
    in_valid = 1'b0;
    // the first cycle only fills the output register
    if (meas_in != SUSTAIN || meas_out != SUSTAIN - 1) begin
      fail($sformatf(
           "%0d beats in and %0d out in %0d cycles, expected %0d and %0d",
           meas_in,
           meas_out,
           SUSTAIN,
           SUSTAIN,
           SUSTAIN - 1
           ));
    end
  endtask

  // Reset at a random point inside a cycle, in the middle of traffic.
  task automatic mid_reset();
    traffic(20 + int'(rnd() % 40), 70, 40);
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
    measure   = 1'b0;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    rst_n     = 1'b1;
    #(HALF / 2);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    traffic(500, 50, 50);
    traffic(300, 90, 30);
    traffic(300, 30, 90);
    traffic(300, 100, 50);
    sustain();
    repeat (3) begin
      mid_reset();
      traffic(200, 60, 60);
    end
    traffic(100, 0, 100);
    if (sb_q.size() != 0) fail($sformatf("%0d beats left in the slice", sb_q.size()));
    if (n_skid < 20) fail($sformatf("only %0d beats went to the skid register", n_skid));
    if (n_out < 600) fail($sformatf("only %0d beats delivered", n_out));
    $display("INFO ut_reg_slice %s: %0d beats in, %0d out, %0d through the skid register", name,
             n_in, n_out, n_skid);
    done = 1'b1;
  end

endmodule
