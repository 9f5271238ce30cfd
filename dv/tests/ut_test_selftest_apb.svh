// selftest_apb: the APB master against the bench's APB subordinate on the loopback bus
// (the engine stays in reset). Writes with byte strobes and reads them back through random
// wait states; an access to the error range returns PSLVERR, which the master reports
// unless it was expected; the report of an unexpected PSLVERR is shown to fire.
class ut_test_selftest_apb extends ut_test_base;
  function new(ut_env env);
    super.new(env, "selftest_apb");
    watchdog_cycles = 40000;
  endfunction

  virtual function bit uses_engine();
    return 1'b0;
  endfunction

  virtual task body();
    ut_apb_master        m;
    ut_apb_slave         s;
    ut_rng               rng;
    logic         [31:0] exp_val[16];
    logic         [31:0] v;
    logic         [31:0] d;
    logic         [ 3:0] strb;
    bit                  err;
    bit                  ok;
    m   = new(env.lb_apb_vif);
    s   = new(env.lb_apb_vif, env.seed);
    rng = new(env.seed, 99);
    m.init();
    fork
      s.run();
    join_none
    foreach (exp_val[i]) exp_val[i] = 32'h0;
    for (int n = 0; n < 60; n++) begin
      int r;
      r    = int'(rng.range(0, 15));
      d    = 32'(rng.next());
      strb = 4'(rng.range(1, 15));
      m.write(16'(4 * r), d, 1'b0, strb);
      for (int b = 0; b < 4; b++) if (strb[b]) exp_val[r][8*b+:8] = d[8*b+:8];
      r = int'(rng.range(0, 15));
      m.read(16'(4 * r), v);
      void'(ut_dv_report::check(
          v == exp_val[r],
          $sformatf(
              "selftest_apb: register %0d reads 0x%08h, expected 0x%08h", r, v, exp_val[r])
      ));
    end
    // error range: expected PSLVERR passes, the flag is returned
    m.write(16'h8004, 32'h1234, 1'b1);
    m.access(1'b0, 16'h8008, 32'h0, 4'h0, v, err, ok);
    void'(ut_dv_report::check(ok && err, "selftest_apb: PSLVERR not returned for the error range"));
    // an unexpected PSLVERR is reported
    ut_dv_report::capture = 1'b1;
    m.read(16'h9000, v);
    ut_dv_report::capture = 1'b0;
    void'(ut_dv_report::check(
        ut_dv_report::captured == 1, "selftest_apb: an unexpected PSLVERR was not reported"
    ));
    void'(ut_dv_report::check(
        m.slverr_seen == 3,
        $sformatf(
            "selftest_apb: %0d PSLVERR counted, expected 3", m.slverr_seen)
    ));
    void'(ut_dv_report::check(
        m.wait_cycles_max >= 1, "selftest_apb: the subordinate never inserted a wait state"
    ));
  endtask
endclass
