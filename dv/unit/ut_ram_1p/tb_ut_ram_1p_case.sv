// tb_ut_ram_1p_case: one parameter set of the ut_ram_1p unit test.
// Drives random accesses (idle, write, read; one per cycle) on a fixed seed, plus address
// sweeps, reads in every cycle and reads next to writes of the same address. An array model
// in the bench, with a written flag per word, gives the data of every read of a written
// word: rdata must show it in the cycle after the read and hold it until the next read
// (also across idle cycles and writes, including writes to the same address). rdata must
// not follow the inputs within a cycle. The wrapper has no reset: words are checked only
// after the bench has written them. Inputs change on the falling edge, checks run on the
// rising edge.
module tb_ut_ram_1p_case #(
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
  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  always #(HALF) clk = ~clk;

  ut_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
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
    if (errors <= MAX_PRINT) $display("ERROR ut_ram_1p %s at %0t: %s", name, $time, msg);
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
  logic        [ WIDTH-1:0] mem                                                          [DEPTH];
  bit                       written                                                      [DEPTH];
  logic        [ WIDTH-1:0] exp_rd;  // data of the last read
  logic        [ADDR_W-1:0] last_rd_addr;  // address of the last read
  bit                       exp_known;  // the last read was of a written word
  int unsigned              n_checked;  // cycles in which rdata was compared
  int unsigned              n_reads;
  int unsigned              n_hold_write;  // writes to the address of the held read data

  always @(posedge clk) begin
    if (exp_known) begin
      n_checked++;
      if (rdata !== exp_rd) fail($sformatf("rdata %h, expected %h", rdata, exp_rd));
    end
    if (en) begin
      if (we) begin
        if (exp_known && addr == last_rd_addr) n_hold_write++;
        mem[addr]     = wdata;
        written[addr] = 1'b1;
      end else begin
        n_reads++;
        exp_known    = written[addr];
        exp_rd       = mem[addr];
        last_rd_addr = addr;
      end
    end
  end

  // ---------------------------------------------------------------- stimulus
  // rdata is a register: it must not change when the inputs change inside a cycle.
  task automatic check_comb();
    logic [ WIDTH-1:0] r0;
    logic              e0;
    logic              w0;
    logic [ADDR_W-1:0] a0;
    logic [ WIDTH-1:0] d0;
    #(HALF / 4);
    r0    = rdata;
    e0    = en;
    w0    = we;
    a0    = addr;
    d0    = wdata;
    en    = !e0;
    we    = !w0;
    addr  = rnd_addr();
    wdata = ~d0;
    #(HALF / 4);
    if (rdata !== r0) fail("rdata changed with the inputs inside the cycle");
    en    = e0;
    we    = w0;
    addr  = a0;
    wdata = d0;
  endtask

  task automatic access (input logic e, input logic w, input logic [ADDR_W-1:0] a);
    @(negedge clk);
    en    = e;
    we    = w;
    addr  = a;
    wdata = rnd_data();
    check_comb();
  endtask

  task automatic traffic(input int cycles, input int unsigned p_en, input int unsigned p_we);
    repeat (cycles) access (chance(p_en), chance(p_we), rnd_addr());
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
    n_hold_write = 0;
    en           = 1'b0;
    we           = 1'b0;
    addr         = '0;
    wdata        = '0;
    // random accesses on a partly written array
    traffic(200, 70, 60);
    // write every word, then read every word back to back (one read per cycle)
    for (int a = 0; a < DEPTH; a++) access (1'b1, 1'b1, ADDR_W'(a));
    for (int a = 0; a < DEPTH; a++) access (1'b1, 1'b0, ADDR_W'(DEPTH - 1 - a));
    // read, then write the same word: the read data holds across the write and idle cycles
    repeat (100) begin
      logic [ADDR_W-1:0] a;
      a = rnd_addr();
      access (1'b1, 1'b0, a);
      access (1'b1, 1'b1, a);
      repeat (int'(rnd() % 3)) access (1'b0, chance(50), rnd_addr());
      access (1'b1, 1'b0, a);
    end
    traffic(1000, 80, 40);
    traffic(500, 100, 10);
    traffic(500, 30, 50);
    access (1'b0, 1'b0, '0);
    access (1'b0, 1'b0, '0);
    if (n_checked < 1000) fail($sformatf("rdata compared in only %0d cycles", n_checked));
    if (n_hold_write < 50) fail($sformatf("only %0d writes met held read data", n_hold_write));
    $display("INFO ut_ram_1p %s: %0d reads, rdata compared in %0d cycles", name, n_reads,
             n_checked);
    done = 1'b1;
  end

endmodule
