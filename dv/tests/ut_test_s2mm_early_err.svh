// s2mm_early_err: S2MM descriptors with early codes make no bus access and take no
// ingress byte: X_LEN, Y_COUNT or Z_COUNT zero (INTERNAL), a destination that runs past
// the top of the address space, one that a negative row stride takes below address 0, a
// keyhole destination above the address space (WR_DECODE); each record has 0 bytes and its
// code, in ring order with the good buffers around them, and the packets land in the good
// buffers only (no write burst but theirs).
class ut_test_s2mm_early_err extends ut_test_base;
  function new(ut_env env);
    super.new(env, "s2mm_early_err");
    watchdog_cycles = 200000;
  endfunction

  virtual task body();
    ut_rng           rng;
    ut_desc          d;
    ut_exp_desc      e;
    ut_exp_desc      good[$];
    ut_desc          bad [$];
    longint unsigned top;
    int              n;
    rng = new(env.seed, 1313);
    top = (64'h1 << ADDR_W) - 1;
    bad.push_back(s2mm_desc(dst_base(0), 0));
    bad.push_back(s2mm_desc(dst_base(0), 64, 0));
    bad.push_back(s2mm_desc(dst_base(0), 64, 1, 0));
    bad.push_back(s2mm_desc(top - 10, 16));
    bad.push_back(s2mm_desc(64'h100, 64'(DATA_BYTES), 3, 1, -256, 0));
    bad.push_back(s2mm_desc(top + 1 - 64'(DATA_BYTES), 64'h10, 1, 1, 0, 0, 1'b1));
    bad[5].dst_addr = top + 1;  // 48 bits hold it in link-bringup only
    open_s2mm(0, 5);
    foreach (bad[i]) begin
      post_rx(0, dst_base(0) + 64'(i) * 64'h1000 + 64'd9, 64'(BURST_BYTES + 1), e);
      good.push_back(e);
      if (i == 5 && ADDR_W >= 48) continue;
      post_s2mm_d(0, bad[i], e);
      void'(ut_dv_report::check(
          e.err != ERR_OK && e.rec_bytes == 0,
          $sformatf(
              "s2mm_early_err: case %0d predicted code %0d", i, e.err)
      ));
    end
    env.sw.ring(0);
    env.wait_cycles(500);
    void'(ut_dv_report::check(
        env.mport.stats.wr_bursts == 0, "s2mm_early_err: a write burst before any packet"
    ));
    foreach (good[i]) void'(send_bytes(0, BURST_BYTES + 1, rng));
    finish_and_check(60000);
    n = 0;
    foreach (good[i]) n += good[i].bursts.size();
    void'(ut_dv_report::check(
        env.mport.stats.wr_bursts == n,
        $sformatf(
            "s2mm_early_err: %0d write bursts, the good buffers have %0d",
            env.mport.stats.wr_bursts,
            n)
    ));
  endtask
endclass
