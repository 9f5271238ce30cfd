// mm2s_gather: 40 packets of 1 to PREFETCH descriptors (the prefetch depth bounds a chain:
// 4 in chiplet-io, 2 in link-bringup), every buffer at a random address (any offset in a
// word) with a random length (1 byte, a beat, lengths ending on every lane, bursts); 50 %
// random sink backpressure, 30 % memory stalls, read latency 20 with jitter: each packet
// is the concatenation of its buffers with no gap, TKEEP all ones but on the last beat,
// TLAST only there; one record per descriptor.
class ut_test_mm2s_gather extends ut_test_base;
  function new(ut_env env);
    super.new(env, "mm2s_gather");
    watchdog_cycles = 400000;
  endfunction

  virtual task body();
    ut_rng           rng;
    longint unsigned addrs[$];
    longint unsigned lens [$];
    int              n;
    rng = new(env.seed, 16);
    stress(rng, 50, 30, 20);
    open_chan(0, 6);
    for (int p = 0; p < 40; p++) begin
      n = int'(rng.range(1, 64'(PREFETCH)));
      addrs.delete();
      lens.delete();
      for (int i = 0; i < n; i++) begin
        addrs.push_back(rand_addr(rng, 0));
        lens.push_back(rand_len(rng, 3));
      end
      post_chain(0, addrs, lens);
      if (rng.chance(40)) env.sw.ring(0);
    end
    env.sw.ring(0);
    finish_and_check(350000);
  endtask
endclass
