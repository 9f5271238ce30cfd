// mm2mm_unaligned: unaligned lengths (1 byte, 2 bytes, a word less one, a word, a word
// plus one, a burst less and plus one, 3.5 bursts and a few bytes, 4 KB plus 17, five
// bursts less one) at five source/destination lane pairs, on two channels, with AR, AW and
// W stalls and read latency jitter. Head and tail strobes of every write burst, bytes,
// guard bands and records.
class ut_test_mm2mm_unaligned extends ut_test_mm2mm_base;
  function new(ut_env env);
    super.new(env, "mm2mm_unaligned");
    watchdog_cycles = 600000;
  endfunction

  virtual task body();
    ut_rng           rng;
    ut_exp_desc      es  [$];
    ut_exp_desc      e;
    longint unsigned lens[$];
    int              so  [5];
    int              dof [5];
    longint unsigned w;
    longint unsigned bb;
    int              nch;
    int              c;
    int              k;
    rng = new(env.seed, 2202);
    w = 64'(DATA_BYTES);
    bb = 64'(BURST_BYTES);
    nch = (NUM_CH < 2) ? NUM_CH : 2;
    lens = '{64'd1, 64'd2, w - 1, w, w + 1, bb - 1, bb + 1, 7 * bb / 2 + 3, 64'd4113, 5 * bb - 1};
    so = '{1, DATA_BYTES / 2, DATA_BYTES - 1, 0, int'(rng.range(1, w - 1))};
    dof = '{DATA_BYTES - 1, 3, 0, DATA_BYTES / 2 + 1, int'(rng.range(1, w - 1))};
    env.mcfg.ar_stall_pct = 20;
    env.mcfg.aw_stall_pct = 20;
    env.mcfg.w_stall_pct = 10;
    env.mcfg.rd_latency = 20;
    env.mcfg.rd_latency_jitter = 10;
    env.mcfg.wr_latency = 12;
    for (int i = 0; i < nch; i++) open_copy(i, 5);
    k = 0;
    foreach (so[p]) begin
      foreach (lens[i]) begin
        c = k % nch;
        post_copy1(c, cp_src(c) + 64'(k) * 64'h4000 + 64'(so[p]), cp_dst(c
                   ) + 64'(k) * 64'h4000 + 64'(dof[p]), lens[i], e);
        void'(expect_copy(e, lens[i], ERR_OK, $sformatf("pair %0d length %0d", p, lens[i])));
        es.push_back(e);
        k++;
      end
      for (int i = 0; i < nch; i++) env.sw.ring(i);
    end
    finish_and_check(400000);
    foreach (es[i]) void'(check_copied(es[i].d, $sformatf("copy %0d", i)));
  endtask
endclass
