// s2mm_keyhole: S2MM into keyhole destinations (FIFO windows of the memory model): buffers
// of 1 byte, one word, a burst, a burst plus one, 3.5 bursts and 17 words at the window's
// word address and at an unaligned address in it, also a window that is the last word
// before a 4 KB boundary. Every write burst is FIXED at the word address, at most the
// burst length, with the bytes from lane 0 (WSTRB lanes 0..n-1, full but the last beat:
// memory scoreboard and bound checker); the window appends the strobed bytes, so its
// backing range holds the packets in order. Incrementing buffers between keyhole ones,
// and a packet that runs from a keyhole buffer into an incrementing one.
class ut_test_s2mm_keyhole extends ut_test_base;
  function new(ut_env env);
    super.new(env, "s2mm_keyhole");
    watchdog_cycles = 300000;
  endfunction

  virtual task body();
    ut_rng           rng;
    ut_desc          d;
    ut_exp_desc      e;
    longint unsigned win    [2];
    longint unsigned lens   [$];
    longint unsigned wb;
    int              fixed0;
    rng    = new(env.seed, 505);
    wb     = 64'(DATA_BYTES);
    win[0] = dst_base(0) + 64'h20_0000;
    win[1] = dst_base(0) + 64'h30_0000 - wb;  // last word before a 4 KB boundary
    for (int w = 0; w < 2; w++) begin
      void'(env.mem.add_window(win[w], win[w] + wb - 1,
                               dst_base(0) + 64'h40_0000 + 64'(w) * 64'h10_0000, 64'h8_0000));
    end
    lens = '{64'd1, wb, 64'(BURST_BYTES), 64'(BURST_BYTES + 1), 64'(7 * BURST_BYTES / 2), 17 * wb};
    open_s2mm(0, 6);
    fixed0 = env.mport.stats.fixed_wr_bursts;
    foreach (lens[i]) begin
      for (int w = 0; w < 2; w++) begin
        for (int off = 0; off < 2; off++) begin
          d = s2mm_desc(win[w] + ((off == 0) ? 64'd0 : 64'(DATA_BYTES / 2 + 1)), lens[i], 1, 1, 0,
                        0, 1'b1);
          post_s2mm_d(0, d, e);
          void'(send_bytes(0, int'(lens[i]), rng));
        end
      end
      post_rx(0, dst_base(0) + 64'h1000 + 64'(i) * 64'h1000 + 64'd3, lens[i], e);
      void'(send_bytes(0, int'(lens[i]), rng));
      env.sw.ring(0);
    end
    // one packet over a keyhole buffer and an incrementing one
    d = s2mm_desc(win[0], 64'(BURST_BYTES + 5), 1, 1, 0, 0, 1'b1);
    post_s2mm_d(0, d, e);
    post_rx(0, dst_base(0) + 64'h9000 + 64'd1, 64'(BURST_BYTES), e);
    void'(send_bytes(0, 2 * BURST_BYTES, rng));
    env.sw.ring(0);
    finish_and_check(250000);
    void'(ut_dv_report::check(
        env.mport.stats.fixed_wr_bursts > fixed0, "s2mm_keyhole: no FIXED write burst"
    ));
  endtask
endclass
