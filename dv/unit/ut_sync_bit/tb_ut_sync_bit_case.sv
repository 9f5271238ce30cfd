// tb_ut_sync_bit_case: one parameter set of the ut_sync_bit unit test.
// The input d is a flop of a source clock unrelated to the destination clock (periods and
// phase offset chosen so that no source edge meets a destination edge), toggling slowly
// and in every source cycle on a fixed seed. A delay line of STAGES samples of d taken at
// the destination edges gives q after every edge: latency exactly STAGES destination
// cycles. q may change only at a destination edge or at reset; an asynchronous reset in the
// middle of traffic sets q to RESET_VAL at once and refills the model with RESET_VAL.
module tb_ut_sync_bit_case #(
    parameter int   STAGES    = 2,
    parameter logic RESET_VAL = 1'b0,
    parameter int   DST_HALF  = 1000,  // destination half period, ps
    parameter int   SRC_HALF  = 5000,  // source half period, ps
    parameter int   SRC_PHASE = 300,   // source clock start offset, ps
    parameter int   CASE_ID   = 0
) (
    output logic        done,   // the case has run to its end
    output int unsigned errors  // number of mismatches seen
);

  localparam int MAX_PRINT = 8;

  // ---------------------------------------------------------------- clocks and DUT
  logic dst_clk = 1'b0;
  logic src_clk = 1'b0;
  logic rst_n;
  logic d;
  logic q;

  always #(DST_HALF * 1ps) dst_clk = ~dst_clk;

  initial begin
    #(SRC_PHASE * 1ps);
    forever #(SRC_HALF * 1ps) src_clk = ~src_clk;
  end

  ut_sync_bit #(
      .STAGES   (STAGES),
      .RESET_VAL(RESET_VAL)
  ) u_dut (
      .clk  (dst_clk),
      .rst_n(rst_n),
      .d    (d),
      .q    (q)
  );

  // ---------------------------------------------------------------- reporting
  string name;
  string first_err;

  initial begin
    name = $sformatf("S%0d_R%0d_dst%0dps_src%0dps", STAGES, RESET_VAL, 2 * DST_HALF, 2 * SRC_HALF);
    errors = 0;
    done = 1'b0;
  end

  task automatic fail(input string msg);
    errors++;
    if (errors == 1) first_err = $sformatf("%s at %0t: %s", name, $time, msg);
    if (errors <= MAX_PRINT) $display("ERROR ut_sync_bit %s at %0t: %s", name, $time, msg);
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

  // ---------------------------------------------------------------- source side
  int unsigned p_toggle;  // percent of source cycles in which d toggles

  always @(posedge src_clk) begin
    if (chance(p_toggle)) d <= !d;
  end

  // ---------------------------------------------------------------- reference model
  logic        line_q      [1:STAGES];  // expected synchronizer flops after the last edge
  time         t_dst_edge;
  int unsigned n_q_changes;

  always @(posedge dst_clk) begin
    t_dst_edge = $time;
    if (!rst_n) begin
      for (int j = 1; j <= STAGES; j++) line_q[j] = RESET_VAL;
    end else begin
      if (q !== line_q[STAGES]) begin
        fail($sformatf("q %b, expected %b (d %0d edges earlier)", q, line_q[STAGES], STAGES));
      end
      for (int j = STAGES; j > 1; j--) line_q[j] = line_q[j-1];
      line_q[1] = d;
    end
  end

  // q changes only with a destination edge or with the reset.
  always @(q) begin
    n_q_changes++;
    if (rst_n && $time != t_dst_edge && $time != 0) begin
      fail("q changed between destination clock edges");
    end
  end

  // ---------------------------------------------------------------- stimulus
  task automatic dst_cycles(input int n);
    repeat (n) @(negedge dst_clk);
  endtask

  // Reset at a random time of a low destination clock phase; q is RESET_VAL at once.
  task automatic mid_reset();
    @(negedge dst_clk);
    #((rnd() % (DST_HALF - 100)) * 1ps + 50ps);
    rst_n = 1'b0;
    #(1ps);
    if (q !== RESET_VAL) fail($sformatf("q %b in reset, expected %b", q, RESET_VAL));
    dst_cycles(1 + int'(rnd() % 3));
    #((rnd() % (DST_HALF - 100)) * 1ps + 50ps);
    rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("UT_SEED=%d", seed)) seed = 1;
    rng_q = (seed * 32'h9E37_79B9) ^ ((CASE_ID + 1) * 32'h85EB_CA6B);
    if (rng_q == 0) rng_q = 1;
    n_q_changes = 0;
    t_dst_edge  = 0;
    p_toggle    = 0;
    d           = !RESET_VAL;
    rst_n       = 1'b1;
    #(100ps);
    rst_n = 1'b0;
    #(1ps);
    if (q !== RESET_VAL) fail($sformatf("q %b in reset, expected %b", q, RESET_VAL));
    dst_cycles(3);
    #(DST_HALF * 1ps / 2);
    rst_n    = 1'b1;
    // slow changes (each one seen), then fast ones, then every source cycle
    p_toggle = 10;
    dst_cycles(600);
    p_toggle = 50;
    dst_cycles(600);
    p_toggle = 100;
    dst_cycles(300);
    repeat (4) begin
      p_toggle = 30;
      dst_cycles(50 + int'(rnd() % 100));
      mid_reset();
    end
    p_toggle = 20;
    dst_cycles(600);
    if (n_q_changes < 20) fail($sformatf("q changed only %0d times", n_q_changes));
    $display("INFO ut_sync_bit %s: q changed %0d times", name, n_q_changes);
    done = 1'b1;
  end

endmodule
