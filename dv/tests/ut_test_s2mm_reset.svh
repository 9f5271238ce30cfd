// s2mm_reset: core reset under write traffic. Every channel is S2MM with random buffers and
// packets and a slowed write port; both resets fall between two clock edges at a random
// moment (the source, the memory model, the model and the scoreboards forget what was in
// flight); no VALID while the reset is low (bound checker); after it the registers are set
// up again and new traffic on every channel completes intact. Done twice.
class ut_test_s2mm_reset extends ut_test_base;
  function new(ut_env env);
    super.new(env, "s2mm_reset");
    watchdog_cycles = 500000;
  endfunction

  int alloc;  // buffers placed so far (each in its own 64 KiB)

  local task traffic(ut_rng rng, int n);
    ut_exp_desc e;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int i = 0; i < n; i++) begin
        post_rx(c, dst_base(c) + 64'(alloc++) * 64'h1_0000 + rng.range(0, 64'hFFF), rand_len(rng, 3
                ), e);
      end
      env.sw.ring(c);
      fill_posted(c, rng, 3 * BURST_BYTES, 10);
    end
  endtask

  virtual task body();
    ut_rng rng;
    rng                   = new(env.seed, 1818);
    env.mcfg.aw_stall_pct = 20;
    env.mcfg.w_stall_pct  = 20;
    env.mcfg.wr_latency   = 30;
    env.src.gap_pct       = 10;
    for (int round = 0; round < 2; round++) begin
      for (int c = 0; c < NUM_CH; c++) open_s2mm(c, 4);
      traffic(rng, 3);
      env.wait_cycles(int'(rng.range(200, 1500)));
      env.reset_under_traffic(int'(rng.range(4, 40)));
      env.sw.init_global();
    end
    for (int c = 0; c < NUM_CH; c++) open_s2mm(c, 4);
    traffic(rng, 3);
    finish_and_check(300000);
  endtask
endclass
