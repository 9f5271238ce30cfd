// tb_ut_clock_gate_case: one clock period of the ut_clock_gate unit test.
// Changes en and test_en at random times inside both clock phases (none, one or two changes
// per phase, never on a clock edge) on a fixed seed. The model latches en | test_en at each
// rising clock edge (the value of the low phase before it). Checks: gclk rises in the same
// time step as clk when the latched enable is set and not otherwise; gclk falls with clk;
// gclk is low through the low phase; a change of the enables inside the high phase neither
// cuts nor extends the pulse; gclk changes at no other time; a counter on gclk counts
// exactly the enabled cycles.
module tb_ut_clock_gate_case #(
    parameter int HALF    = 1000,  // clock half period, ps
    parameter int CASE_ID = 0
) (
    output logic        done,   // the case has run to its end
    output int unsigned errors  // number of mismatches seen
);

  localparam int MAX_PRINT = 8;
  localparam int PHASES = 3000;  // clock phases of each part of the random test
  localparam int MARGIN = 20;  // ps kept free around each clock edge

  // ---------------------------------------------------------------- clock and DUT
  logic clk = 1'b0;
  logic en;
  logic test_en;
  logic gclk;

  always #(HALF * 1ps) clk = ~clk;

  ut_clock_gate u_dut (
      .clk    (clk),
      .en     (en),
      .test_en(test_en),
      .gclk   (gclk)
  );

  // ---------------------------------------------------------------- reporting
  string name;
  string first_err;

  initial begin
    name   = $sformatf("clk%0dps", 2 * HALF);
    errors = 0;
    done   = 1'b0;
  end

  task automatic fail(input string msg);
    errors++;
    if (errors == 1) first_err = $sformatf("%s at %0t: %s", name, $time, msg);
    if (errors <= MAX_PRINT) $display("ERROR ut_clock_gate %s at %0t: %s", name, $time, msg);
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

  // ---------------------------------------------------------------- reference model
  logic        en_lat;  // enable latched at the last rising edge
  time         t_rise;  // time of the last rising clock edge
  time         t_fall;  // time of the last falling clock edge
  bit          model_on;
  int unsigned n_exp_pulses;  // enabled rising edges
  int unsigned n_gclk_pulses;  // rising edges of gclk
  int unsigned n_high_change;  // enable changes inside a high phase that would change gclk

  always @(posedge clk) begin
    t_rise = $time;
    en_lat = en | test_en;
    if (model_on && en_lat) n_exp_pulses++;
    #(1ps);
    if (model_on && gclk !== en_lat) begin
      fail($sformatf("gclk %b after the rising edge, latched enable %b", gclk, en_lat));
    end
  end

  always @(negedge clk) begin
    t_fall = $time;
    #(1ps);
    if (model_on && gclk !== 1'b0) fail("gclk high in the low clock phase");
  end

  always @(posedge gclk) begin
    if (model_on) begin
      n_gclk_pulses++;
      if ($time != t_rise || clk !== 1'b1) fail("gclk rose away from a rising clock edge");
      else if (!(en | test_en) && !en_lat) fail("gclk rose with the enable low");
    end
  end

  always @(negedge gclk) begin
    if (model_on && ($time != t_fall || clk !== 1'b0)) begin
      fail("gclk fell away from a falling clock edge");
    end
  end

  // ---------------------------------------------------------------- stimulus
  // Up to two enable changes at random times inside the current clock phase.
  task automatic phase_changes(input int unsigned p_test);
    int n;
    int t_prev;
    int t;
    n      = int'(rnd() % 3);
    t_prev = MARGIN;
    for (int i = 0; i < n && t_prev < HALF - MARGIN - 1; i++) begin
      t = t_prev + int'(rnd() % (HALF - MARGIN - t_prev));
      #((t - t_prev) * 1ps);
      t_prev = t;
      if (chance(70)) en = !en;
      if (chance(p_test)) test_en = !test_en;
      if (clk && ((en | test_en) != en_lat)) n_high_change++;
      #(1ps);
      t_prev = t_prev + 1;
      if (clk === 1'b1 && gclk !== en_lat) fail("an enable change in the high phase changed gclk");
      if (clk === 1'b0 && gclk !== 1'b0) fail("an enable change in the low phase raised gclk");
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("UT_SEED=%d", seed)) seed = 1;
    rng_q = (seed * 32'h9E37_79B9) ^ ((CASE_ID + 1) * 32'h85EB_CA6B);
    if (rng_q == 0) rng_q = 1;
    model_on      = 1'b0;
    n_exp_pulses  = 0;
    n_gclk_pulses = 0;
    n_high_change = 0;
    en            = 1'b0;
    test_en       = 1'b0;
    @(negedge clk);
    #(MARGIN * 1ps);
    model_on = 1'b1;
    // en only, then en and test_en
    repeat (PHASES) begin
      @(clk);
      #(MARGIN * 1ps);
      phase_changes(0);
    end
    repeat (PHASES) begin
      @(clk);
      #(MARGIN * 1ps);
      phase_changes(15);
    end
    @(negedge clk);
    #(MARGIN * 1ps);
    model_on = 1'b0;
    if (n_gclk_pulses != n_exp_pulses) begin
      fail($sformatf("%0d gclk pulses, %0d enabled cycles", n_gclk_pulses, n_exp_pulses));
    end
    if (n_high_change < 100)
      fail($sformatf("only %0d enable changes in a high phase", n_high_change));
    if (n_exp_pulses < PHASES / 4) fail($sformatf("only %0d enabled cycles", n_exp_pulses));
    $display("INFO ut_clock_gate %s: %0d enabled of %0d cycles, %0d enable changes in a high phase",
             name, n_exp_pulses, PHASES, n_high_change);
    done = 1'b1;
  end

endmodule
