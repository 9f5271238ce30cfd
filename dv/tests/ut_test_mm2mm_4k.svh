// mm2mm_4k: copies across 4 KB boundaries: the source starting 1 byte, half a word, a
// word, a word and 3 bytes, a burst less one and a burst before a boundary with an aligned
// or unaligned destination; the same with the destination crossing and the source
// aligned; both crossing at different distances; one copy over three pages on each side.
// No burst crosses 4 KB (memory model, bound checker); the write bursts split there
// (memory scoreboard against the plan).
class ut_test_mm2mm_4k extends ut_test_mm2mm_base;
  function new(ut_env env);
    super.new(env, "mm2mm_4k");
    watchdog_cycles = 400000;
  endfunction

  virtual task body();
    ut_exp_desc      es  [$];
    ut_exp_desc      e;
    longint unsigned ks  [$];
    longint unsigned sa;
    longint unsigned da;
    longint unsigned len;
    int              k;
    ks = '{
        64'd1,
        64'(DATA_BYTES / 2),
        64'(DATA_BYTES),
        64'(DATA_BYTES + 3),
        64'(BURST_BYTES - 1),
        64'(BURST_BYTES)
    };
    open_copy(0, 5);
    k = 0;
    for (int side = 0; side < 3; side++) begin
      foreach (ks[i]) begin
        sa  = cp_src(0) + 64'(k + 1) * 64'h1_0000;
        da  = cp_dst(0) + 64'(k + 1) * 64'h1_0000;
        len = ks[i] + 64'(BURST_BYTES) + 5;
        // side 0: the source crosses; 1: the destination crosses; 2: both, different
        if (side != 1) sa = sa - ks[i];
        else sa = sa + 64'(i % 2) * 64'd5;
        if (side == 1) da = da - ks[i];
        else if (side == 2) da = da - ks[ks.size()-1-i];
        else da = da + 64'(i % 2) * 64'd7;
        post_copy1(0, sa, da, len, e);
        void'(expect_copy(e, len, ERR_OK, $sformatf("side %0d distance %0d", side, ks[i])));
        es.push_back(e);
        k++;
      end
      env.sw.ring(0);
    end
    post_copy1(0, cp_src(0) + 64'h20_0000 - 64'd100, cp_dst(0) + 64'h20_0000 - 64'd33, 64'd8292, e);
    es.push_back(e);
    env.sw.ring(0);
    finish_and_check(300000);
    foreach (es[i]) void'(check_copied(es[i].d, $sformatf("copy %0d", i)));
  endtask
endclass
