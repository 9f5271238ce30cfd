// mm2s_keyhole: keyhole sources of 1 byte, one word, 16 and 17 words and 3.5 bursts at
// aligned and unaligned addresses of a FIFO window, also a window next to a 4 KB boundary
// and one at the top of the address space: every read burst is FIXED at the word address,
// at most the burst length (memory model and bound checker); the window returns the next
// word of its backing range per beat, so the stream carries those words in order, packed
// from lane 0 (an incrementing read would give other bytes). Incrementing transfers before
// and after keyhole ones, and gather chains mixing both.
class ut_test_mm2s_keyhole extends ut_test_base;
  function new(ut_env env);
    super.new(env, "mm2s_keyhole");
    watchdog_cycles = 300000;
  endfunction

  virtual task body();
    ut_desc          d;
    ut_exp_desc      e;
    longint unsigned win            [3];
    longint unsigned lens           [$];
    longint unsigned top;
    longint unsigned wb;
    int              fixed_expected;
    wb     = 64'(DATA_BYTES);
    top    = (64'h1 << ADDR_W) - 1;
    win[0] = data_base(0) + 64'h20_0000;
    win[1] = data_base(0) + 64'h30_0000 - wb;  // last word before a 4 KB boundary
    win[2] = top + 1 - wb;  // the top word of the address space
    for (int w = 0; w < 3; w++) begin
      void'(env.mem.add_window(win[w], win[w] + wb - 1,
                               data_base(0) + 64'h40_0000 + 64'(w) * 64'h10_0000, 64'h8_0000));
    end
    lens = '{64'd1, wb, 16 * wb, 17 * wb, 64'(7 * BURST_BYTES / 2), 64'd3};
    open_chan(0, 6);
    fixed_expected = 0;
    foreach (lens[i]) begin
      for (int w = 0; w < 3; w++) begin
        for (int off = 0; off < 2; off++) begin
          d = ut_desc::make(win[w] + ((off == 0) ? 64'd0 : 64'(DATA_BYTES / 2 + 1)), lens[i]);
          d.src_keyhole = 1'b1;
          d.user_tag = 32'h4B00_0000 | 32'(i * 16 + w * 2 + off);
          env.sw.post(0, d, e);
        end
      end
      // an incrementing transfer between keyhole ones
      post1(0, data_base(0) + 64'h1000 + 64'(i) * 64'h100 + 64'd3, lens[i]);
    end
    // gather chains mixing keyhole and incrementing buffers
    for (int p = 0; p < 4; p++) begin
      for (int i = 0; i < PREFETCH; i++) begin
        d = ut_desc::make(
            (i % 2 == 0) ? win[p%3] : data_base(
                0
            ) + 64'h5000 + 64'(p * 64),
            64'(13 + 7 * i),
            i == 0,
            i == PREFETCH - 1
        );
        d.src_keyhole = (i % 2 == 0);
        env.sw.post(0, d, e);
      end
    end
    env.sw.ring(0);
    finish_and_check(250000);
    void'(ut_dv_report::check(
        env.mport.stats.fixed_rd_bursts > 0, "mm2s_keyhole: no FIXED read burst"
    ));
  endtask
endclass
