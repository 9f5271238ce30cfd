// s2mm_unaligned: S2MM into receive buffers that start on every kind of lane (1, half a
// word, the last lane, and random ones) with lengths ending on every kind of lane (one
// byte, a word less one, a word, a word plus one, to the next burst boundary, a burst
// plus three, several bursts plus a tail), each filled exactly by one packet: the first
// burst runs from the buffer's lane to the burst-limit boundary, the last one ends on the
// buffer's last lane (memory scoreboard: AWADDR, AWLEN, WSTRB of head and tail beats,
// data; the bound checker's strobe rules); records with the bytes and EOP = 1.
class ut_test_s2mm_unaligned extends ut_test_base;
  function new(ut_env env);
    super.new(env, "s2mm_unaligned");
    watchdog_cycles = 300000;
  endfunction

  virtual task body();
    ut_rng           rng;
    ut_exp_desc      e;
    longint unsigned offs[$];
    longint unsigned lens[$];
    longint unsigned a;
    int              k;
    rng  = new(env.seed, 202);
    offs = '{64'd1, 64'(DATA_BYTES / 2), 64'(DATA_BYTES - 1), rng.range(1, 64'(DATA_BYTES - 1))};
    open_s2mm(0, 5);
    k = 0;
    foreach (offs[o]) begin
      lens = '{
          64'd1,
          64'(DATA_BYTES - 1),
          64'(DATA_BYTES),
          64'(DATA_BYTES + 1),
          64'(BURST_BYTES) - offs[o],
          64'(BURST_BYTES + 3),
          64'(3 * BURST_BYTES + 5),
          rng.range(2, 64'(4 * BURST_BYTES))
      };
      foreach (lens[i]) begin
        a = dst_base(0) + 64'(k) * 64'h4000 + offs[o];
        post_rx(0, a, lens[i], e);
        void'(send_bytes(0, int'(lens[i]), rng));
        expect_wdesc(e, lens[i], 1'b1, ERR_OK, $sformatf("offset %0d length %0d", offs[o], lens[i]
                     ));
        k++;
      end
      env.sw.ring(0);
      expect_records(0, k, 60000);
    end
    finish_and_check(100000);
  endtask
endclass
