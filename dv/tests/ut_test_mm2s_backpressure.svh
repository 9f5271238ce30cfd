// mm2s_backpressure: 20 transfers of random address and length with 50 % random sink
// backpressure, 50 % AR stalls and RVALID gaps, read latency 30 with jitter, out-of-order
// and interleaved return; bytes identical, records in order.
class ut_test_mm2s_backpressure extends ut_test_base;
  function new(ut_env env);
    super.new(env, "mm2s_backpressure");
    watchdog_cycles = 300000;
  endfunction

  virtual task body();
    ut_rng rng;
    rng = new(env.seed, 18);
    stress(rng, 50, 50, 30);
    open_chan(0, 5);
    open_chan(NUM_CH - 1, 5);
    for (int i = 0; i < 20; i++) begin
      post1((i % 2 == 0) ? 0 : NUM_CH - 1, rand_addr(rng, 0), rand_len(rng, 6));
    end
    env.sw.ring(0);
    env.sw.ring(NUM_CH - 1);
    finish_and_check(250000);
    void'(ut_dv_report::check(
        env.sink.wait_cycles > 0 && env.mport.stats.ar_stall_cycles > 0,
        "mm2s_backpressure: no backpressure was applied"
    ));
  endtask
endclass
