// tb_ut_rr_arb_case: one parameter set of the ut_rr_arb unit test.
// Drives random request vectors (fresh each cycle, and requests held until granted) and a
// random advance on a fixed seed. A pointer model written from the contract (last advanced
// grant, N-1 after reset; the grant is the first request after it in cyclic order, found by
// a walk over the positions) gives grant, grant_idx and grant_valid for every cycle. It
// checks fairness (a held request is granted within N advanced grants), one grant per cycle
// in strict rotation when all request, that advance does not reach the grant within a
// cycle, and resets the arbiter in the middle of traffic. Inputs change on the falling
// edge, checks run on the rising edge.
module tb_ut_rr_arb_case #(
    parameter int N       = 4,
    parameter int CASE_ID = 0
) (
    output logic        done,   // the case has run to its end
    output int unsigned errors  // number of mismatches seen
);

  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam time HALF = 1ns;
  localparam int MAX_PRINT = 8;
  localparam int ROTATIONS = 4;  // rounds of the all-request rotation test

  // ---------------------------------------------------------------- DUT
  logic             clk = 1'b0;
  logic             rst_n;
  logic [    N-1:0] req;
  logic             advance;
  logic             grant_valid;
  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;

  always #(HALF) clk = ~clk;

  ut_rr_arb #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant_valid(grant_valid),
      .grant      (grant),
      .grant_idx  (grant_idx)
  );

  // ---------------------------------------------------------------- reporting
  string name;
  string first_err;

  initial begin
    name   = $sformatf("N%0d", N);
    errors = 0;
    done   = 1'b0;
  end

  task automatic fail(input string msg);
    errors++;
    if (errors == 1) first_err = $sformatf("%s at %0t: %s", name, $time, msg);
    if (errors <= MAX_PRINT) $display("ERROR ut_rr_arb %s at %0t: %s", name, $time, msg);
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
  int m_last;  // index of the last advanced grant
  int wait_cnt[N];  // advanced grants to others while req[i] was held
  int max_wait;
  int unsigned n_adv;
  int unsigned grants_q[$];  // advanced grants of the rotation window
  bit record;

  // First request after the last advanced grant, in cyclic order; -1 when none.
  function automatic int exp_grant(input logic [N-1:0] r);
    for (int k = 1; k <= N; k++) begin
      int idx;
      idx = (m_last + k) % N;
      if (r[idx]) return idx;
    end
    return -1;
  endfunction

  task automatic check_grant(input string when);
    int e;
    e = exp_grant(req);
    if (grant_valid !== (e >= 0)) begin
      fail($sformatf("%s: grant_valid %b for req %b", when, grant_valid, req));
    end
    if (e < 0) begin
      if (grant !== '0) fail($sformatf("%s: grant %b without request", when, grant));
    end else begin
      if (grant !== (N'(1) << e)) begin
        fail(
            $sformatf(
            "%s: grant %b for req %b after %0d, expected requester %0d", when, grant, req, m_last, e
            ));
      end
      if (int'(grant_idx) != e || $isunknown(grant_idx)) begin
        fail($sformatf("%s: grant_idx %0d, expected %0d", when, grant_idx, e));
      end
    end
  endtask

  always @(posedge clk) begin
    int e;
    if (!rst_n) begin
      m_last = N - 1;
      foreach (wait_cnt[i]) wait_cnt[i] = 0;
    end else begin
      check_grant("at the clock edge");
      e = exp_grant(req);
      if (advance && e >= 0) begin
        n_adv++;
        if (record) grants_q.push_back(e);
        for (int i = 0; i < N; i++) begin
          if (i == e || !req[i]) wait_cnt[i] = 0;
          else begin
            wait_cnt[i]++;
            if (wait_cnt[i] > max_wait) max_wait = wait_cnt[i];
            if (wait_cnt[i] >= N) begin
              fail($sformatf("requester %0d waited %0d advanced grants", i, wait_cnt[i]));
            end
          end
        end
        m_last = e;
      end else begin
        for (int i = 0; i < N; i++) if (!req[i]) wait_cnt[i] = 0;
      end
    end
  end

  // ---------------------------------------------------------------- stimulus
  // The grant follows req only: flipping advance inside the cycle must not change it.
  task automatic check_comb();
    logic             gv0;
    logic [    N-1:0] g0;
    logic [IDX_W-1:0] gi0;
    #(HALF / 4);
    check_grant("inside the cycle");
    gv0     = grant_valid;
    g0      = grant;
    gi0     = grant_idx;
    advance = !advance;
    #(HALF / 4);
    if (grant_valid !== gv0 || grant !== g0 || (gv0 && grant_idx !== gi0)) begin
      fail("the grant changed with advance inside the cycle");
    end
    advance = !advance;
  endtask

  // Fresh random requests every cycle.
  task automatic traffic(input int cycles, input int unsigned p_req, input int unsigned p_adv);
    repeat (cycles) begin
      @(negedge clk);
      for (int i = 0; i < N; i++) req[i] = chance(p_req);
      advance = chance(p_adv);
      check_comb();
    end
  endtask

  // Requests held until granted with advance, new ones raised at random.
  task automatic held(input int cycles, input int unsigned p_new, input int unsigned p_adv);
    logic [N-1:0] pend;
    pend = '0;
    repeat (cycles) begin
      @(negedge clk);
      for (int i = 0; i < N; i++) if (chance(p_new)) pend[i] = 1'b1;
      req     = pend;
      advance = chance(p_adv);
      check_comb();
      @(posedge clk);
      if (advance && grant_valid) pend[grant_idx] = 1'b0;
    end
  endtask

  // All requesting, advance every cycle: one grant per cycle, in index order.
  task automatic rotation();
    int first;
    @(negedge clk);
    grants_q.delete();
    record  = 1'b1;
    req     = '1;
    advance = 1'b1;
    repeat (ROTATIONS * N) @(negedge clk);
    record  = 1'b0;
    advance = 1'b0;
    if (grants_q.size() != ROTATIONS * N) begin
      fail($sformatf("%0d grants in %0d cycles", grants_q.size(), ROTATIONS * N));
    end else begin
      first = grants_q[0];
      for (int i = 0; i < ROTATIONS * N; i++) begin
        if (grants_q[i] != (first + i) % N) begin
          fail($sformatf(
               "rotation: grant %0d was %0d, expected %0d", i, grants_q[i], (first + i) % N));
          break;
        end
      end
    end
  endtask

  // Reset at a random point inside a cycle, in the middle of traffic; afterwards requester
  // 0 has the highest priority.
  task automatic mid_reset();
    traffic(10 + int'(rnd() % 30), 50, 60);
    // at a random time in the low or in the high clock phase, never on an edge
    #((rnd() % 2) * 1000ps + (rnd() % 400) * 1ps + 20ps);
    rst_n   = 1'b0;
    advance = 1'b0;
    repeat (2) @(negedge clk);
    #((rnd() % 500) * 1ps + 50ps);
    rst_n = 1'b1;
    @(negedge clk);
    req     = '1;
    advance = 1'b0;
    #(HALF / 4);
    if (grant !== N'(1)) fail($sformatf("after reset all request, grant %b", grant));
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("UT_SEED=%d", seed)) seed = 1;
    rng_q = (seed * 32'h9E37_79B9) ^ ((CASE_ID + 1) * 32'h85EB_CA6B);
    if (rng_q == 0) rng_q = 1;
    record   = 1'b0;
    max_wait = 0;
    req      = '0;
    advance  = 1'b0;
    rst_n    = 1'b1;
    #(HALF / 2);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    req = '1;
    #(HALF / 4);
    if (grant !== N'(1)) fail($sformatf("after reset all request, grant %b", grant));
    traffic(400, 50, 70);
    traffic(300, 15, 90);
    traffic(200, 90, 30);
    held(600, 20, 70);
    held(400, 60, 100);
    rotation();
    repeat (3) begin
      mid_reset();
      held(200, 40, 70);
    end
    rotation();
    traffic(300, 50, 50);
    @(negedge clk);
    req     = '0;
    advance = 1'b0;
    @(negedge clk);
    if (n_adv < 500) fail($sformatf("only %0d advanced grants", n_adv));
    if (N > 1 && max_wait < N - 1) begin
      fail($sformatf("no requester waited %0d grants (at most %0d)", N - 1, max_wait));
    end
    $display("INFO ut_rr_arb %s: %0d advanced grants, longest wait %0d grants", name, n_adv,
             max_wait);
    done = 1'b1;
  end

endmodule
