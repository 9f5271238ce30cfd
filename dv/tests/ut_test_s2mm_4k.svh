// s2mm_4k: S2MM receive buffers across 4 KB boundaries: starting 1 byte, a word less one, a
// word plus 3, a burst less one and a burst plus a word plus one before a boundary, and
// one of three pages and a bit from an unaligned start; every packet fills its buffer. No
// write burst crosses 4 KB (memory model, bound checker), each is split at the boundary
// as the plan says (memory scoreboard).
class ut_test_s2mm_4k extends ut_test_base;
  function new(ut_env env);
    super.new(env, "s2mm_4k");
    watchdog_cycles = 300000;
  endfunction

  virtual task body();
    ut_rng           rng;
    ut_exp_desc      e;
    longint unsigned back[$];
    longint unsigned a;
    longint unsigned len;
    rng = new(env.seed, 404);
    back = '{
        64'd1,
        64'(DATA_BYTES - 1),
        64'(DATA_BYTES + 3),
        64'(BURST_BYTES - 1),
        64'(BURST_BYTES + DATA_BYTES + 1)
    };
    open_s2mm(0, 4);
    foreach (back[i]) begin
      a   = dst_base(0) + 64'(i + 1) * 64'h1_0000 - back[i];
      len = 64'(2 * BURST_BYTES + 7);
      post_rx(0, a, len, e);
      void'(send_bytes(0, int'(len), rng));
      expect_wdesc(e, len, 1'b1, ERR_OK, $sformatf("%0d bytes before 4 KB", back[i]));
    end
    post_rx(0, dst_base(0) + 64'h10_0000 + 64'd77, 64'(3 * 4096 + 100), e);
    void'(send_bytes(0, 3 * 4096 + 100, rng));
    env.sw.ring(0);
    finish_and_check(150000);
    void'(ut_dv_report::check(
        env.cpl_sb.records[0] == back.size() + 1,
        $sformatf(
            "s2mm_4k: %0d records", env.cpl_sb.records[0])
    ));
  endtask
endclass
