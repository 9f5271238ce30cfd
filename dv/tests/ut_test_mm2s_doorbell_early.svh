// mm2s_doorbell_early: the doorbell is rung before the descriptor's phase is written (the
// descriptor is in the ring but not yet owned): the engine must not consume it, counts an
// ownership miss, fetches it again later and sends it once the phase is written, without a
// second doorbell (the channel's poll timer, the backstop for an early doorbell, is on).
// Repeated for a single descriptor and for the last descriptor of a chain.
class ut_test_mm2s_doorbell_early extends ut_test_base;
  function new(ut_env env);
    super.new(env, "mm2s_doorbell_early");
    watchdog_cycles = 200000;
  endfunction

  virtual task body();
    ut_desc            d;
    ut_exp_desc        e;
    int                idx;
    bit                ph;
    logic       [31:0] v;
    int                fetches0;
    int                beats0;
    int                recs0;
    env.sw.wr(REG_POLL_INTERVAL, 32'd16);
    env.sw.setup_chan(0, 3, 1'b1, 0, 1, 1'b0, -1, -1, DIR_MM2S, 1'b1);
    env.sw.start(0);
    for (int k = 0; k < 2; k++) begin
      if (k == 1) post1(0, data_base(0) + 64'h5000, 64'(DATA_BYTES + 7), 1'b1, 1'b0);
      d = ut_desc::make(
          data_base(
              0
          ) + 64'h1000 * 64'(k + 1) + 64'd3,
          64'(BURST_BYTES + 2),
          k == 0,
          1'b1,
          32'hEA00_0000 | 32'(k)
      );
      ph = env.sw.lap_phase(0, env.sw.prod[0]);
      env.sw.reserve(0, d, idx);
      fetches0 = env.dport.stats.rd_bursts;
      beats0   = env.sink.beats;
      recs0    = env.cpl_sb.records[0];
      env.sw.ring(0);
      env.wait_cycles(400);
      void'(ut_dv_report::check(
          env.dport.stats.rd_bursts > fetches0,
          "mm2s_doorbell_early: the descriptor was not fetched"
      ));
      void'(ut_dv_report::check(
          env.sink.beats == beats0 && env.cpl_sb.records[0] == recs0,
          "mm2s_doorbell_early: an unowned descriptor was sent"
      ));
      e = env.sw.publish(0, idx, d, ph);
      finish_and_check(40000);
    end
    env.sw.rd(env.sw.ch_reg(0, CH_CNT_OWN_MISS), v);
    void'(ut_dv_report::check(v >= 2, $sformatf("mm2s_doorbell_early: CNT_OWN_MISS %0d", v)));
  endtask
endclass
