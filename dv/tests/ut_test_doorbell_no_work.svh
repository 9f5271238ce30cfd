// doorbell_no_work: doorbells that announce no new descriptor. (1) An idle channel whose
// every descriptor is complete is rung three times with the same producer count: no
// descriptor AR, no data AR, no record, no egress beat, FETCH_IDX unchanged. (2) A
// descriptor written with the wrong phase (not published) and counted in the doorbell is
// fetched and not consumed (ownership miss, CNT_OWN_MISS counts it, no record); it is then
// published and the doorbell is written again with the same count: that doorbell re-arms
// the retry (Descriptor fetcher, "Interfaces"), the descriptor is fetched again and
// completes. (3) A doorbell of a smaller count than the fetcher's (a count behind the
// fetcher is no work): nothing happens, and the next correct doorbell completes new work.
class ut_test_doorbell_no_work extends ut_test_base;
  function new(ut_env env);
    super.new(env, "doorbell_no_work");
    watchdog_cycles = 100000;
  endfunction

  local task expect_nothing(string what, int recs0, int beats0, logic [31:0] fidx0);
    void'(ut_dv_report::check(
        env.mon.desc_ar_cycle[0].size() == 0 && env.mon.data_ar[0].size() == 0 &&
            env.cpl_sb.records[0] == recs0 && env.sink.beats == beats0,
        $sformatf(
            "%s: %s: %0d descriptor ARs, %0d data ARs, %0d records, %0d beats",
            name,
            what,
            env.mon.desc_ar_cycle[0].size(),
            env.mon.data_ar[0].size(),
            env.cpl_sb.records[0] - recs0,
            env.sink.beats - beats0)
    ));
    expect_reg(env.sw.ch_reg(0, CH_FETCH_IDX), fidx0, $sformatf("%s: FETCH_IDX", what));
  endtask

  virtual task body();
    ut_exp_desc        e;
    ut_desc            d;
    int                idx;
    int                recs0;
    int                beats0;
    logic       [31:0] fidx0;
    bit                ok;
    open_chan(0, 4);
    for (int i = 0; i < 3; i++)
      post1(0, data_base(0) + 64'(i) * 64'h1000 + 64'd3, 64'(BURST_BYTES));
    env.sw.ring(0);
    env.wait_quiet(20000, ok);
    void'(ut_dv_report::check(ok, $sformatf("%s: first packets", name)));
    // (1) the same count again, three times
    env.wait_cycles(50);
    env.mon.clear();
    recs0  = env.cpl_sb.records[0];
    beats0 = env.sink.beats;
    env.sw.rd(env.sw.ch_reg(0, CH_FETCH_IDX), fidx0);
    for (int k = 0; k < 3; k++) begin
      env.sw.ring(0);
      env.wait_cycles(200);
    end
    expect_nothing("unchanged doorbell", recs0, beats0, fidx0);
    // (2) not yet published: fetched, not consumed; the same doorbell again after publishing
    d = ut_desc::make(data_base(0) + 64'h8000 + 64'd5, 64'(2 * BURST_BYTES), 1'b1, 1'b1,
                      32'hD00B_0001);
    env.sw.reserve(0, d, idx);
    env.mon.clear();
    env.sw.ring(0);
    env.wait_cycles(300);
    void'(ut_dv_report::check(
        env.mon.desc_ar_cycle[0].size() >= 1 && env.mon.data_ar[0].size() == 0 &&
            env.cpl_sb.records[0] == recs0,
        $sformatf(
            "%s: unpublished descriptor: %0d fetches, %0d data ARs, %0d records",
            name,
            env.mon.desc_ar_cycle[0].size(),
            env.mon.data_ar[0].size(),
            env.cpl_sb.records[0] - recs0)
    ));
    expect_reg(env.sw.ch_reg(0, CH_CNT_OWN_MISS), 32'(env.mon.desc_ar_cycle[0].size()),
               "CNT_OWN_MISS after the fetch of the unpublished descriptor");
    e = env.sw.publish(0, idx, d, env.sw.lap_phase(0, idx));
    env.sw.ring(0);
    env.wait_quiet(20000, ok);
    void'(ut_dv_report::check(
        ok && e.recorded, $sformatf("%s: the published descriptor did not complete", name)
    ));
    // (3) a count behind the fetcher's is no work
    env.wait_cycles(50);
    env.mon.clear();
    recs0  = env.cpl_sb.records[0];
    beats0 = env.sink.beats;
    env.sw.rd(env.sw.ch_reg(0, CH_FETCH_IDX), fidx0);
    env.sw.wr(env.sw.ch_reg(0, CH_DOORBELL), 32'(env.sw.prod[0] - 2));
    env.wait_cycles(300);
    expect_nothing("doorbell behind the fetch count", recs0, beats0, fidx0);
    post1(0, data_base(0) + 64'h9000, 64'(BURST_BYTES + 9));
    env.sw.ring(0);
    finish_and_check(20000);
  endtask
endclass
