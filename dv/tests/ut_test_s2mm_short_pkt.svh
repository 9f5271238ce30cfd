// s2mm_short_pkt: packets shorter than their receive buffer: 1 byte, a word less one, a
// word, a burst less one, a burst, a burst plus one and several bursts plus a tail into
// buffers of 4 bursts (aligned and unaligned): each record has the bytes received and
// EOP = 1, the burst holding the packet's last byte is trimmed to it and nothing of the
// buffer after it is written (WSTRB, memory scoreboard); the next packet starts in the next
// buffer, not in the rest of this one.
class ut_test_s2mm_short_pkt extends ut_test_base;
  function new(ut_env env);
    super.new(env, "s2mm_short_pkt");
    watchdog_cycles = 300000;
  endfunction

  virtual task body();
    ut_rng      rng;
    ut_exp_desc e;
    int         lens[$];
    int         k;
    rng = new(env.seed, 707);
    lens = '{
        1,
        DATA_BYTES - 1,
        DATA_BYTES,
        BURST_BYTES - 1,
        BURST_BYTES,
        BURST_BYTES + 1,
        3 * BURST_BYTES + DATA_BYTES / 2 + 1
    };
    open_s2mm(0, 5);
    k = 0;
    for (int off = 0; off < 2; off++) begin
      foreach (lens[i]) begin
        post_rx(0, dst_base(0) + 64'(k) * 64'h2000 + 64'(off * 5), 64'(4 * BURST_BYTES), e);
        void'(send_bytes(0, lens[i], rng));
        expect_wdesc(e, 64'(lens[i]), 1'b1, ERR_OK, $sformatf("packet of %0d", lens[i]));
        k++;
      end
      env.sw.ring(0);
    end
    finish_and_check(150000);
  endtask
endclass
