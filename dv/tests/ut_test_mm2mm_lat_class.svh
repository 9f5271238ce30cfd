// mm2mm_lat_class: copies on a latency-class channel (QOS.LAT_CLASS = 1, channel 0): 24
// small copies (1 byte to a burst, unaligned) while a bulk copy channel moves copies of 16
// bursts and (chiplet-io) an MM2S channel sends packets of four bursts, at read latency 40
// with jitter, beat interleaving across IDs and reordering. Every copy, packet and record
// of every channel as the model predicts, in order, guard bands; LAT_CLASS reads back set.
class ut_test_mm2mm_lat_class extends ut_test_mm2mm_base;
  function new(ut_env env);
    super.new(env, "mm2mm_lat_class");
    watchdog_cycles = 600000;
  endfunction

  virtual task body();
    ut_rng           rng;
    ut_exp_desc      e;
    ut_exp_desc      es  [$];
    longint unsigned len;
    int              b;
    int              m;
    rng                        = new(env.seed, 8808);
    b                          = (NUM_CH > 1) ? 1 : -1;
    m                          = (NUM_CH > 2) ? 2 : -1;
    env.mcfg.rd_latency        = 40;
    env.mcfg.rd_latency_jitter = 20;
    env.mcfg.interleave_pct    = 50;
    env.mcfg.wr_latency        = 20;
    open_copy(0, 5, 1'b1, 0, 1, 1'b1);
    expect_reg(env.sw.ch_reg(0, CH_QOS), 32'h100, "QOS.LAT_CLASS", 32'h100);
    if (b >= 0) open_copy(b, 4);
    if (m >= 0) open_chan(m, 5);
    if (b >= 0) begin
      for (int i = 0; i < 6; i++) begin
        post_copy1(b, cp_src(b) + 64'(i) * 64'h2_0000 + 64'd1, cp_dst(b
                   ) + 64'(i) * 64'h2_0000 + 64'd4, 64'(16 * BURST_BYTES), e);
        es.push_back(e);
      end
      env.sw.ring(b);
    end
    if (m >= 0) begin
      for (int i = 0; i < 10; i++) post1(m, data_base(m) + 64'(i) * 64'h1000, 64'(4 * BURST_BYTES));
      env.sw.ring(m);
    end
    for (int i = 0; i < 24; i++) begin
      len = rng.range(1, 64'(BURST_BYTES));
      post_copy1(0, cp_src(0) + 64'(i) * 64'h1000 + rng.range(0, 64'(DATA_BYTES - 1)), cp_dst(0
                 ) + 64'(i) * 64'h1000 + rng.range(0, 64'(DATA_BYTES - 1)), len, e);
      es.push_back(e);
      if (i % 3 == 2) begin
        env.sw.ring(0);
        env.wait_cycles(int'(rng.range(20, 200)));
      end
    end
    env.sw.ring(0);
    finish_and_check(400000);
    foreach (es[i]) void'(check_copied(es[i].d, $sformatf("copy %0d", i)));
  endtask
endclass
