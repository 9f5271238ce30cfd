// fill_halt: RUN = 0 while a channel works on eight fills of sixteen bursts each (every mode
// in turn, unaligned heads, write latency 100), as soon as the first write burst is on the
// bus. The run fails unless the halt hit the middle of the work: at least one record and
// fewer than eight. Checks at STOPPED: no burst of the channel outstanding; the records are
// the first descriptors in order; every fill with a record had all its bursts answered before
// it (completion scoreboard), every fill without one wrote no byte (accepted fills finish,
// the others are not started: the completion scoreboard's halt rule). Then RUN resumes at
// the first fill without a record and every remaining fill completes (the bench's walk of
// every destination).
class ut_test_fill_halt extends ut_test_fill_base;
  function new(ut_env env);
    super.new(env, "fill_halt");
    watchdog_cycles = 400000;
  endfunction

  virtual task body();
    ut_exp_desc      es     [$];
    ut_exp_desc      rest   [$];
    ut_exp_desc      now_exp[$];
    ut_exp_desc      e;
    longint unsigned len;
    int              n;
    len                 = 64'(16 * BURST_BYTES);
    env.mcfg.wr_latency = 100;
    open_copy(0, 5);
    for (int i = 0; i < 8; i++) begin
      post_fill(0, ut_desc::make_fill(
                alloc_dst(
                    0, len + 64'h100
                ) + 64'(i + 1),
                len,
                1,
                1,
                0,
                0,
                1'b0,
                2'(i % 3),
                64'h0706_0504_0302_0100 + 64'(i)
                ), e);
      es.push_back(e);
    end
    env.sw.ring(0);
    wait_wr_bursts(0, 1, 20000);
    env.sw.halt(0);
    expect_stopped(0, 60000);
    void'(ut_dv_report::check(
        env.mport.outstanding() == 0,
        $sformatf(
            "%s: STOPPED with data-port bursts outstanding", name)
    ));
    n = env.cpl_sb.records[0];
    void'(ut_dv_report::check(
        n >= 1 && n < 8, $sformatf("%s: %0d records after the halt, expected 1 to 7", name, n)
    ));
    foreach (es[i]) begin
      if (es[i].recorded) begin
        void'(ut_dv_report::check(
            i < n, $sformatf("%s: record of fill %0d out of order", name, i)
        ));
        void'(ut_dv_report::check(
            es[i].wr_done, $sformatf("%s: fill %0d recorded with bursts unanswered", name, i)
        ));
      end else begin
        void'(ut_dv_report::check(
            !ut_cpl_sb::copy_started(
                es[i]
            ),
            $sformatf(
                "%s: fill %0d wrote bytes but has no record", name, i)
        ));
        rest.push_back(es[i]);
      end
    end
    env.wait_cycles(50);
    env.end_check();
    foreach (es[i]) if (es[i].recorded) void'(check_filled(es[i].d, $sformatf("fill %0d", i)));
    // resume at the first fill without a record
    expect_resume(0, rest, now_exp);
    env.sw.start(0);
    finish_and_check(200000);
    foreach (now_exp[i]) begin
      void'(ut_dv_report::check(
          now_exp[i].recorded, $sformatf("%s: no record of resumed fill %0d", name, i)
      ));
      void'(check_filled(now_exp[i].d, $sformatf("resumed fill %0d", i)));
    end
  endtask
endclass
