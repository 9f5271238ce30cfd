// mm2s_reset_traffic: reset under traffic. Every channel moves random gather packets with
// backpressure; both resets fall between two clock edges at a random moment (the memory
// model, the sink, the model and the scoreboards forget what was in flight); no VALID
// while the reset is low (bound checker); after the reset the registers are set up again
// and new traffic on every channel completes intact. Done twice.
class ut_test_mm2s_reset_traffic extends ut_test_base;
  function new(ut_env env);
    super.new(env, "mm2s_reset_traffic");
    watchdog_cycles = 400000;
  endfunction

  local task traffic(ut_rng rng, int pkts);
    longint unsigned addrs[$];
    longint unsigned lens [$];
    int              n;
    for (int p = 0; p < pkts; p++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        n = int'(rng.range(1, 64'(PREFETCH)));
        addrs.delete();
        lens.delete();
        for (int i = 0; i < n; i++) begin
          addrs.push_back(rand_addr(rng, c));
          lens.push_back(rand_len(rng, 3));
        end
        post_chain(c, addrs, lens);
      end
    end
    for (int c = 0; c < NUM_CH; c++) env.sw.ring(c);
  endtask

  virtual task body();
    ut_rng rng;
    rng = new(env.seed, 22);
    stress(rng, 60, 20, 24);
    for (int round = 0; round < 2; round++) begin
      for (int c = 0; c < NUM_CH; c++) open_chan(c, 4);
      traffic(rng, 4);
      env.wait_cycles(int'(rng.range(200, 1500)));
      env.reset_under_traffic(int'(rng.range(4, 40)));
      env.sw.init_global();
    end
    for (int c = 0; c < NUM_CH; c++) open_chan(c, 4);
    traffic(rng, 3);
    finish_and_check(300000);
  endtask
endclass
