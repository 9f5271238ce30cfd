// tb_ut_reset_sync_case: one parameter set of the ut_reset_sync unit test.
// Asserts rst_n_in at random times (in both clock phases, never on an edge) for random
// lengths, from a fraction of a cycle to several cycles, on a fixed seed. Checks that
// rst_n_out falls at once with rst_n_in (also between clock edges), stays low while
// rst_n_in is low, rises exactly at the STAGES-th rising clock edge after rst_n_in rises
// (an edge counter in the bench), and changes at no other time.
module tb_ut_reset_sync_case #(
    parameter int STAGES  = 2,
    parameter int HALF    = 1000,  // clock half period, ps
    parameter int CASE_ID = 0
) (
    output logic        done,   // the case has run to its end
    output int unsigned errors  // number of mismatches seen
);

  localparam int MAX_PRINT = 8;
  localparam int PULSES = 300;  // reset pulses of the random test

  // ---------------------------------------------------------------- clock and DUT
  logic clk = 1'b0;
  logic rst_n_in;
  logic rst_n_out;

  always #(HALF * 1ps) clk = ~clk;

  ut_reset_sync #(
      .STAGES(STAGES)
  ) u_dut (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  // ---------------------------------------------------------------- reporting
  string name;
  string first_err;

  initial begin
    name   = $sformatf("S%0d_clk%0dps", STAGES, 2 * HALF);
    errors = 0;
    done   = 1'b0;
  end

  task automatic fail(input string msg);
    errors++;
    if (errors == 1) first_err = $sformatf("%s at %0t: %s", name, $time, msg);
    if (errors <= MAX_PRINT) $display("ERROR ut_reset_sync %s at %0t: %s", name, $time, msg);
  endtask

  // ---------------------------------------------------------------- random numbers
  int unsigned rng_q;

  function automatic int unsigned rnd();
    rng_q = rng_q ^ (rng_q << 13);
    rng_q = rng_q ^ (rng_q >> 17);
    rng_q = rng_q ^ (rng_q << 5);
    return rng_q;
  endfunction

  // ---------------------------------------------------------------- reference model
  int          edges_high;  // rising clock edges since rst_n_in rose, saturating
  logic        exp_out;  // expected rst_n_out after the last event
  time         t_edge;  // time of the last rising clock edge
  time         t_fall;  // time of the last fall of rst_n_in
  bit          model_on;
  int unsigned n_rise;
  int unsigned n_short;  // pulses shorter than a clock cycle

  always @(negedge rst_n_in) begin
    t_fall     = $time;
    edges_high = 0;
    exp_out    = 1'b0;
    #(1ps);
    if (model_on && rst_n_out !== 1'b0) fail("rst_n_out did not fall at once with rst_n_in");
  end

  always @(posedge clk) begin
    t_edge = $time;
    if (model_on) begin
      if (rst_n_out !== exp_out) begin
        fail($sformatf(
             "rst_n_out %b before the edge, expected %b (%0d edges since release)",
             rst_n_out,
             exp_out,
             edges_high
             ));
      end
      if (rst_n_in) begin
        if (edges_high < STAGES) edges_high++;
        exp_out = (edges_high >= STAGES);
      end
    end
  end

  // rst_n_out rises only at a rising clock edge and falls only with rst_n_in.
  always @(rst_n_out) begin
    if (model_on) begin
      if (rst_n_out === 1'b1) begin
        n_rise++;
        if ($time != t_edge) fail("rst_n_out rose between clock edges");
        else if (!exp_out) begin
          fail($sformatf("rst_n_out rose %0d edges after the release", edges_high));
        end
      end else if ($time != t_fall) begin
        fail("rst_n_out fell without rst_n_in");
      end
    end
  end

  // ---------------------------------------------------------------- stimulus
  // A delay to a random time of the next low or high clock phase, never on an edge.
  task automatic off_edge();
    @(negedge clk);
    #((rnd() % 2) * HALF * 1ps + (rnd() % (HALF - 40)) * 1ps + 20ps);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("UT_SEED=%d", seed)) seed = 1;
    rng_q = (seed * 32'h9E37_79B9) ^ ((CASE_ID + 1) * 32'h85EB_CA6B);
    if (rng_q == 0) rng_q = 1;
    model_on   = 1'b0;
    n_rise     = 0;
    n_short    = 0;
    t_edge     = 0;
    t_fall     = 0;
    edges_high = 0;
    exp_out    = 1'b0;
    rst_n_in   = 1'b1;
    #(HALF * 1ps / 2);
    rst_n_in = 1'b0;
    model_on = 1'b1;
    repeat (PULSES) begin
      int len;
      // release, then hold high for 0 to 9 cycles after the output rose
      off_edge();
      rst_n_in = 1'b1;
      repeat (STAGES + int'(rnd() % 10)) @(negedge clk);
      // assert for a fraction of a cycle up to four cycles
      off_edge();
      rst_n_in = 1'b0;
      len      = int'(rnd() % (8 * HALF - 100)) + 50;
      if (len < 2 * HALF) n_short++;
      #(len * 1ps);
    end
    off_edge();
    rst_n_in = 1'b1;
    repeat (STAGES + 4) @(negedge clk);
    if (rst_n_out !== 1'b1) fail("rst_n_out low at the end");
    if (n_rise < PULSES / 2) fail($sformatf("rst_n_out rose only %0d times", n_rise));
    if (n_short == 0) fail("no reset pulse shorter than a clock cycle");
    $display("INFO ut_reset_sync %s: %0d releases, %0d pulses shorter than a cycle", name, n_rise,
             n_short);
    done = 1'b1;
  end

endmodule
