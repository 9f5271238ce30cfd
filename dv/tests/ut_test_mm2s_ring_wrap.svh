// mm2s_ring_wrap: an 8-entry ring and 44 descriptors: the ring wraps five times, the
// phase bit of the descriptors and of the records flips at each wrap, software waits for
// ring space by polling the completion ring, and the cumulative doorbell is rung in
// batches of different sizes.
class ut_test_mm2s_ring_wrap extends ut_test_base;
  function new(ut_env env);
    super.new(env, "mm2s_ring_wrap");
    watchdog_cycles = 300000;
  endfunction

  virtual task body();
    ut_rng rng;
    bit    ok;
    rng = new(env.seed, 19);
    open_chan(0, 3);
    for (int i = 0; i < 44; i++) begin
      post1(0, rand_addr(rng, 0), rand_len(rng, 1));
      if (rng.chance(35) || env.sw.outstanding(0) == env.sw.ring_entries(0)) env.sw.ring(0);
    end
    env.sw.ring(0);
    env.sw.wait_records(0, 44, 200000, ok);
    void'(ut_dv_report::check(
        ok, $sformatf("mm2s_ring_wrap: software saw %0d of 44 records", env.sw.cpl_cnt[0])
    ));
    finish_and_check(50000);
  endtask
endclass
