// mm2s_all_channels: every channel at once, each with its own ring and several packets of
// random gather chains, shapes and addresses; packets of different channels interleave at
// packet boundaries only; per-channel scoreboards. Moderate sink backpressure and memory
// stalls.
class ut_test_mm2s_all_channels extends ut_test_base;
  function new(ut_env env);
    super.new(env, "mm2s_all_channels");
    watchdog_cycles = 400000;
  endfunction

  virtual task body();
    ut_rng           rng;
    longint unsigned addrs[$];
    longint unsigned lens [$];
    int              n;
    rng = new(env.seed, 17);
    stress(rng, 70, 20, 30);
    for (int c = 0; c < NUM_CH; c++) open_chan(c, 4);
    for (int p = 0; p < 6; p++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        n = int'(rng.range(1, 64'(PREFETCH)));
        addrs.delete();
        lens.delete();
        for (int i = 0; i < n; i++) begin
          addrs.push_back(rand_addr(rng, c));
          lens.push_back(rand_len(rng, 2));
        end
        post_chain(c, addrs, lens);
      end
    end
    for (int c = 0; c < NUM_CH; c++) env.sw.ring(c);
    finish_and_check(350000);
    for (int c = 0; c < NUM_CH; c++) begin
      void'(ut_dv_report::check(
          env.eg_sb.pkts_ok[c] == 6,
          $sformatf(
              "mm2s_all_channels: ch%0d sent %0d packets, expected 6", c, env.eg_sb.pkts_ok[c])
      ));
    end
  endtask
endclass
