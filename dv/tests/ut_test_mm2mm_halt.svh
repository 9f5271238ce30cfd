// mm2mm_halt: RUN = 0 while a channel copies eight descriptors of four bursts (read
// latency 200, write latency 100), as soon as the first destination burst is on the bus.
// The run fails unless the halt hit the middle of the work: at least one record and fewer
// than eight. Checks at STOPPED: no burst of the channel outstanding; the records are the
// first descriptors in order; every descriptor with a record had all its bursts answered
// before it (completion scoreboard), every descriptor without one wrote no byte and read no
// byte of its source (accepted copies finish, the others are not started). Then RUN
// resumes at the first descriptor without a record and every remaining copy completes.
class ut_test_mm2mm_halt extends ut_test_mm2mm_base;
  function new(ut_env env);
    super.new(env, "mm2mm_halt");
    watchdog_cycles = 400000;
  endfunction

  // Data-port read bursts of channel c whose address falls in the source of d (1-D).
  function int src_reads(int c, ut_desc d);
    int n;
    n = 0;
    foreach (env.mon.data_ar[c][i]) begin
      if (env.mon.data_ar[c][i].addr >= (d.src_addr & ~64'(DATA_BYTES - 1)) &&
          env.mon.data_ar[c][i].addr < d.src_addr + d.nbytes())
        n++;
    end
    return n;
  endfunction

  virtual task body();
    ut_exp_desc      es     [$];
    ut_exp_desc      rest   [$];
    ut_exp_desc      now_exp[$];
    ut_exp_desc      e;
    longint unsigned len;
    int              n;
    len                 = 64'(4 * BURST_BYTES);
    env.mcfg.rd_latency = 200;
    env.mcfg.wr_latency = 100;
    open_copy(0, 5);
    env.mon.clear();
    for (int i = 0; i < 8; i++) begin
      post_copy1(0, cp_src(0) + 64'(i) * 64'h1_0000 + 64'd3, cp_dst(0
                 ) + 64'(i) * 64'h1_0000 + 64'd5, len, e);
      es.push_back(e);
    end
    env.sw.ring(0);
    wait_wr_bursts(0, 1, 20000);
    env.sw.halt(0);
    expect_stopped(0, 60000);
    void'(ut_dv_report::check(
        env.mport.outstanding() == 0, "mm2mm_halt: STOPPED with data-port bursts outstanding"
    ));
    n = env.cpl_sb.records[0];
    void'(ut_dv_report::check(
        n >= 1 && n < 8, $sformatf("mm2mm_halt: %0d records after the halt, expected 1 to 7", n)
    ));
    foreach (es[i]) begin
      if (es[i].recorded) begin
        void'(ut_dv_report::check(
            i < n, $sformatf("mm2mm_halt: record of descriptor %0d out of order", i)
        ));
        void'(ut_dv_report::check(
            es[i].wr_done,
            $sformatf(
                "mm2mm_halt: descriptor %0d recorded with bursts unanswered", i)
        ));
      end else begin
        void'(ut_dv_report::check(
            !ut_cpl_sb::copy_started(
                es[i]
            ) && src_reads(
                0, es[i].d
            ) == 0,
            $sformatf(
                "mm2mm_halt: descriptor %0d started (%0d reads) but has no record",
                i,
                src_reads(
                    0, es[i].d
                ))
        ));
        rest.push_back(es[i]);
      end
    end
    env.wait_cycles(50);
    env.end_check();
    foreach (es[i]) if (es[i].recorded) void'(check_copied(es[i].d, $sformatf("copy %0d", i)));
    // resume at the first descriptor without a record
    expect_resume(0, rest, now_exp);
    env.sw.start(0);
    finish_and_check(200000);
    foreach (now_exp[i]) begin
      void'(ut_dv_report::check(
          now_exp[i].recorded, $sformatf("mm2mm_halt: no record of resumed descriptor %0d", i)
      ));
      void'(check_copied(now_exp[i].d, $sformatf("resumed copy %0d", i)));
    end
  endtask
endclass
