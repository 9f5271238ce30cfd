// tb_ut_ram_1r1w_case: one parameter set of the ut_ram_1r1w unit test.
// Drives the write port and the read port independently on a fixed seed (random enables
// and addresses, sweeps, a write and a read in every cycle, reads of the address written in
// the same cycle). An array model in the bench, with a written flag per word, gives the
// data of every read of a written word: rd_data must show it in the cycle after rd_en and
// hold it until the next rd_en; a read of the address written in the same cycle returns the
// old word. rd_data must not follow the inputs within a cycle. The wrapper has no reset:
// words are checked only after the bench has written them. Inputs change on the falling
// edge, checks run on the rising edge.
module tb_ut_ram_1r1w_case #(
    parameter int WIDTH   = 64,
    parameter int DEPTH   = 64,
    parameter int CASE_ID = 0
) (
    output logic        done,   // the case has run to its end
    output int unsigned errors  // number of mismatches seen
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int RND_W = ((WIDTH + 31) / 32) * 32;
  localparam time HALF = 1ns;
  localparam int MAX_PRINT = 8;

  // ---------------------------------------------------------------- DUT
  logic              clk = 1'b0;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  always #(HALF) clk = ~clk;

  ut_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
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
    if (errors <= MAX_PRINT) $display("ERROR ut_ram_1r1w %s at %0t: %s", name, $time, msg);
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

  function automatic logic [ADDR_W-1:0] rnd_addr();
    return ADDR_W'(rnd() % DEPTH);
  endfunction

  // ---------------------------------------------------------------- reference model
  logic [WIDTH-1:0] mem[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] exp_rd;  // data of the last read
  bit exp_known;  // the last read was of a written word
  logic [ADDR_W-1:0] last_rd_addr;  // address of the last read
  int unsigned n_checked;  // cycles in which rd_data was compared
  int unsigned n_reads;
  int unsigned n_same;  // reads of a word written in the same cycle, new != old
  int unsigned n_hold_write;  // writes to the address of the held read data

  always @(posedge clk) begin
    if (exp_known) begin
      n_checked++;
      if (rd_data !== exp_rd) fail($sformatf("rd_data %h, expected %h", rd_data, exp_rd));
    end
    if (rd_en) begin
      n_reads++;
      exp_known    = written[rd_addr];
      exp_rd       = mem[rd_addr];
      last_rd_addr = rd_addr;
      if (wr_en && wr_addr == rd_addr && written[rd_addr] && wr_data != mem[rd_addr]) n_same++;
    end else if (wr_en && exp_known && wr_addr == last_rd_addr) begin
      n_hold_write++;
    end
    if (wr_en) begin
      mem[wr_addr]     = wr_data;
      written[wr_addr] = 1'b1;
    end
  end

  // ---------------------------------------------------------------- stimulus
  // rd_data is a register: it must not change when the inputs change inside a cycle.
  task automatic check_comb();
    logic [ WIDTH-1:0] r0;
    logic              we0;
    logic [ADDR_W-1:0] wa0;
    logic [ WIDTH-1:0] wd0;
    logic              re0;
    logic [ADDR_W-1:0] ra0;
    #(HALF / 4);
    r0      = rd_data;
    we0     = wr_en;
    wa0     = wr_addr;
    wd0     = wr_data;
    re0     = rd_en;
    ra0     = rd_addr;
    wr_en   = !we0;
    wr_addr = rnd_addr();
    wr_data = ~wd0;
    rd_en   = !re0;
    rd_addr = rnd_addr();
    #(HALF / 4);
    if (rd_data !== r0) fail("rd_data changed with the inputs inside the cycle");
    wr_en   = we0;
    wr_addr = wa0;
    wr_data = wd0;
    rd_en   = re0;
    rd_addr = ra0;
  endtask

  task automatic cycle(input logic we, input logic [ADDR_W-1:0] wa, input logic re,
                       input logic [ADDR_W-1:0] ra);
    @(negedge clk);
    wr_en   = we;
    wr_addr = wa;
    wr_data = rnd_data();
    rd_en   = re;
    rd_addr = ra;
    check_comb();
  endtask

  task automatic traffic(input int cycles, input int unsigned p_wr, input int unsigned p_rd,
                         input int unsigned p_same);
    repeat (cycles) begin
      logic [ADDR_W-1:0] wa;
      wa = rnd_addr();
      cycle(chance(p_wr), wa, chance(p_rd), chance(p_same) ? wa : rnd_addr());
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("UT_SEED=%d", seed)) seed = 1;
    rng_q = (seed * 32'h9E37_79B9) ^ ((CASE_ID + 1) * 32'h85EB_CA6B);
    if (rng_q == 0) rng_q = 1;
    foreach (written[i]) written[i] = 1'b0;
    exp_known    = 1'b0;
    n_checked    = 0;
    n_reads      = 0;
    n_same       = 0;
    n_hold_write = 0;
    wr_en        = 1'b0;
    wr_addr      = '0;
    wr_data      = '0;
    rd_en        = 1'b0;
    rd_addr      = '0;
    // random traffic on a partly written array
    traffic(200, 60, 60, 20);
    // write every word while reading the word written the cycle before (one write and one
    // read per cycle), then read every word back to back
    for (int a = 0; a < DEPTH; a++)
    cycle(1'b1, ADDR_W'(a), a > 0, ADDR_W'((a + DEPTH - 1) % DEPTH));
    for (int a = 0; a < DEPTH; a++) cycle(1'b0, '0, 1'b1, ADDR_W'(DEPTH - 1 - a));
    // read, then write the same word without a read: the read data holds
    repeat (100) begin
      logic [ADDR_W-1:0] a;
      a = rnd_addr();
      cycle(1'b0, '0, 1'b1, a);
      cycle(1'b1, a, 1'b0, '0);
      repeat (int'(rnd() % 3)) cycle(chance(50), rnd_addr(), 1'b0, '0);
      cycle(1'b0, '0, 1'b1, a);
    end
    // a write and a read of the same word in every cycle: the read returns the old word
    traffic(400, 100, 100, 100);
    traffic(1000, 70, 60, 25);
    traffic(500, 100, 100, 10);
    traffic(500, 20, 40, 30);
    cycle(1'b0, '0, 1'b0, '0);
    cycle(1'b0, '0, 1'b0, '0);
    if (n_checked < 1000) fail($sformatf("rd_data compared in only %0d cycles", n_checked));
    if (n_same < 100) fail($sformatf("only %0d reads of a word written in the same cycle", n_same));
    if (n_hold_write < 50) fail($sformatf("only %0d writes met held read data", n_hold_write));
    $display("INFO ut_ram_1r1w %s: %0d reads, %0d of a word written in the same cycle", name,
             n_reads, n_same);
    done = 1'b1;
  end

endmodule
