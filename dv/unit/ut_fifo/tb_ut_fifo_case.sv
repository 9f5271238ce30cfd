// tb_ut_fifo_case: one parameter set of the ut_fifo unit test.
// Drives random writes, reads and flushes with random valid/ready on a fixed seed, and
// compares every cycle against a queue model kept from the handshakes: rd_valid, level,
// wr_ready (= not full or rd_ready), the head entry on every read, no fall-through, flush
// (a read in the flush cycle takes the head, the write of that cycle is discarded). It
// measures one write and one read per cycle from empty and at full, checks that rd_valid,
// rd_data and level do not depend on the inputs within a cycle, and resets the FIFO in the
// middle of traffic. Inputs change on the falling clock edge, checks run on the rising edge.
module tb_ut_fifo_case #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 4,
    parameter int CASE_ID = 0
) (
    output logic        done,   // the case has run to its end
    output int unsigned errors  // number of mismatches seen
);

  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam int RND_W = ((WIDTH + 31) / 32) * 32;
  localparam time HALF = 1ns;
  localparam int MAX_PRINT = 8;
  localparam int SUSTAIN = 64;  // cycles of the full-throughput windows
  localparam int WAIT_LIMIT = 1000;  // cycles allowed to reach empty or full

  // ---------------------------------------------------------------- DUT
  logic               clk = 1'b0;
  logic               rst_n;
  logic               flush;
  logic               wr_valid;
  logic               wr_ready;
  logic [  WIDTH-1:0] wr_data;
  logic               rd_valid;
  logic               rd_ready;
  logic [  WIDTH-1:0] rd_data;
  logic [LEVEL_W-1:0] level;

  always #(HALF) clk = ~clk;

  ut_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data),
      .level   (level)
  );

  // ---------------------------------------------------------------- reporting
  string name;
  string first_err;

  initial begin
    name   = $sformatf("W%0d_D%0d", WIDTH, DEPTH);
    errors = 0;
    done   = 1'b0;
  end

  task automatic fail(input string msg);
    errors++;
    if (errors == 1) first_err = $sformatf("%s at %0t: %s", name, $time, msg);
    if (errors <= MAX_PRINT) $display("ERROR ut_fifo %s at %0t: %s", name, $time, msg);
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
  // entries written and not yet read, oldest first; handshake counts (meas_* inside a
  // throughput window); scenario counts: a write offered at full without a read, a write
  // and a read at full, a flush that discarded entries, a flush together with a read
  logic        [WIDTH-1:0] model_q       [$];
  bit                      measure;
  int unsigned             meas_wr;
  int unsigned             meas_rd;
  int unsigned             n_wr;
  int unsigned             n_rd;
  int unsigned             n_full_cycles;
  int unsigned             n_full_rdwr;
  int unsigned             n_flush_data;
  int unsigned             n_flush_rd;

  always @(posedge clk) begin
    logic wr_fire;
    logic rd_fire;
    logic exp_wr_ready;
    if (!rst_n) begin
      model_q.delete();
    end else begin
      wr_fire      = wr_valid && wr_ready;
      rd_fire      = rd_valid && rd_ready;
      exp_wr_ready = (model_q.size() < DEPTH) || rd_ready;
      if (rd_valid !== (model_q.size() != 0)) begin
        fail($sformatf("rd_valid %b with %0d entries in the model", rd_valid, model_q.size()));
      end
      if (int'(level) != model_q.size() || $isunknown(level)) begin
        fail($sformatf("level %0d, model holds %0d entries", level, model_q.size()));
      end
      if (wr_ready !== exp_wr_ready) begin
        fail($sformatf(
             "wr_ready %b, expected %b (%0d entries, rd_ready %b)",
             wr_ready,
             exp_wr_ready,
             model_q.size(),
             rd_ready
             ));
      end
      if (rd_fire && model_q.size() != 0 && rd_data !== model_q[0]) begin
        fail($sformatf("rd_data %h, expected head %h", rd_data, model_q[0]));
      end
      if (model_q.size() == DEPTH && wr_valid && !rd_ready) n_full_cycles++;
      if (model_q.size() == DEPTH && wr_fire && rd_fire) n_full_rdwr++;
      if (flush && model_q.size() > 1) n_flush_data++;
      if (flush && rd_fire) n_flush_rd++;
      if (measure) begin
        meas_wr += wr_fire;
        meas_rd += rd_fire;
      end
      n_wr += wr_fire;
      n_rd += rd_fire;
      if (rd_fire && model_q.size() != 0) void'(model_q.pop_front());
      if (flush) model_q.delete();
      else if (wr_fire) model_q.push_back(wr_data);
    end
  end

  // ---------------------------------------------------------------- stimulus
  // Outputs that must not follow the inputs within a cycle: rd_valid, rd_data and level
  // follow no input, wr_ready follows rd_ready only.
  task automatic check_comb();
    logic               v0;
    logic [  WIDTH-1:0] d0;
    logic [LEVEL_W-1:0] l0;
    logic               r0;
    logic               wv;
    logic [  WIDTH-1:0] wd;
    logic               fl;
    logic               rr;
    #(HALF / 4);
    v0       = rd_valid;
    d0       = rd_data;
    l0       = level;
    r0       = wr_ready;
    wv       = wr_valid;
    wd       = wr_data;
    fl       = flush;
    rr       = rd_ready;
    wr_valid = !wv;
    wr_data  = ~wd;
    flush    = !fl;
    #(HALF / 8);
    if (rd_valid !== v0 || rd_data !== d0 || level !== l0 || wr_ready !== r0) begin
      fail("an output changed with wr_valid, wr_data or flush inside the cycle");
    end
    wr_valid = wv;
    wr_data  = wd;
    flush    = fl;
    rd_ready = !rr;
    #(HALF / 8);
    if (rd_valid !== v0 || rd_data !== d0 || level !== l0) begin
      fail("rd_valid, rd_data or level changed with rd_ready inside the cycle");
    end
    if (wr_ready !== ((int'(level) != DEPTH) || rd_ready)) begin
      fail("wr_ready does not follow rd_ready when full");
    end
    rd_ready = rr;
  endtask

  task automatic drive(input int unsigned p_wr, input int unsigned p_rd,
                       input int unsigned p_flush);
    @(negedge clk);
    wr_valid = chance(p_wr);
    wr_data  = rnd_data();
    rd_ready = chance(p_rd);
    flush    = (p_flush != 0) && chance(p_flush);
    check_comb();
  endtask

  task automatic traffic(input int cycles, input int unsigned p_wr, input int unsigned p_rd,
                         input int unsigned p_flush);
    repeat (cycles) drive(p_wr, p_rd, p_flush);
  endtask

  // Drive until the model reaches the wanted level (0 or DEPTH); the inputs of the last
  // cycle (only reads, or only writes) stay until the next falling edge.
  task automatic reach(input int want);
    int n;
    n = 0;
    do begin
      drive((want == 0) ? 0 : 100, (want == 0) ? 100 : 0, 0);
      @(posedge clk);
      #(1ps);
      n++;
    end while (model_q.size() != want && n < WAIT_LIMIT);
    if (model_q.size() != want) fail($sformatf("level %0d not reached", want));
  endtask

  // One write and one read offered in every cycle for SUSTAIN cycles.
  task automatic sustain(input int unsigned exp_wr, input int unsigned exp_rd, input string what);
    @(negedge clk);
    meas_wr  = 0;
    meas_rd  = 0;
    measure  = 1'b1;
    wr_valid = 1'b1;
    rd_ready = 1'b1;
    flush    = 1'b0;
    wr_data  = rnd_data();
    repeat (SUSTAIN - 1) begin
      @(negedge clk);
      wr_data = rnd_data();
    end
    @(negedge clk);
    measure  = 1'b0;
    wr_valid = 1'b0;
    rd_ready = 1'b0;
    if (meas_wr != exp_wr || meas_rd != exp_rd) begin
      fail($sformatf(
           "%s: %0d writes and %0d reads in %0d cycles, expected %0d and %0d",
           what,
           meas_wr,
           meas_rd,
           SUSTAIN,
           exp_wr,
           exp_rd
           ));
    end
  endtask

  // Reset at a random point inside a cycle, in the middle of traffic.
  task automatic mid_reset();
    traffic(20 + int'(rnd() % 40), 60, 50, 0);
    // at a random time in the low or in the high clock phase, never on an edge
    #((rnd() % 2) * 1000ps + (rnd() % 400) * 1ps + 20ps);
    rst_n = 1'b0;
    #(1ps);
    if (rd_valid !== 1'b0 || level !== '0) begin
      fail($sformatf("reset did not empty the FIFO at once: rd_valid %b level %0d", rd_valid, level
           ));
    end
    repeat (2) @(negedge clk);
    #((rnd() % 500) * 1ps + 50ps);
    rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("UT_SEED=%d", seed)) seed = 1;
    rng_q = (seed * 32'h9E37_79B9) ^ ((CASE_ID + 1) * 32'h85EB_CA6B);
    if (rng_q == 0) rng_q = 1;
    measure  = 1'b0;
    flush    = 1'b0;
    wr_valid = 1'b0;
    wr_data  = '0;
    rd_ready = 1'b0;
    rst_n    = 1'b1;
    #(HALF / 2);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // random traffic, balanced, writer heavy, reader heavy
    traffic(400, 50, 50, 0);
    traffic(300, 90, 20, 0);
    traffic(300, 20, 90, 0);
    // full throughput from empty (the first cycle only writes) and at full
    reach(0);
    sustain(SUSTAIN, SUSTAIN - 1, "from empty");
    reach(DEPTH);
    sustain(SUSTAIN, SUSTAIN, "at full");
    // flushes in random traffic
    traffic(600, 70, 40, 4);
    // resets in the middle of traffic
    repeat (3) begin
      mid_reset();
      traffic(200, 60, 60, 0);
    end
    traffic(200, 80, 80, 2);
    reach(0);
    traffic(4, 0, 0, 0);
    // the scenarios above must have happened
    if (n_full_cycles == 0) fail("a write was never offered to a full FIFO");
    if (n_full_rdwr == 0) fail("a write and a read never met at full");
    if (n_flush_data == 0 && DEPTH > 1) fail("no flush discarded entries");
    if (n_flush_rd == 0) fail("no flush together with a read");
    if (n_rd < 800) fail($sformatf("only %0d reads", n_rd));
    $display("INFO ut_fifo %s: %0d writes, %0d reads, %0d errors", name, n_wr, n_rd, errors);
    done = 1'b1;
  end

endmodule
