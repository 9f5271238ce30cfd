// long_backpressure: one 64 KiB descriptor (unaligned source) under random sink
// backpressure (TREADY in 50 % of the cycles, and held low now and then for up to 300
// cycles) and a stalling data port (30 % ARREADY stalls, latency 30 to 60, R gaps, reordered
// and interleaved return across channels with a second channel's traffic): every byte
// against the model, exactly 65536 / DATA_BYTES egress beats (the packet is packed from
// lane 0), one record.
class ut_test_long_backpressure extends ut_test_base;
  function new(ut_env env);
    super.new(env, "long_backpressure");
    watchdog_cycles = 600000;
  endfunction

  virtual task body();
    ut_rng      rng;
    ut_exp_desc e;
    int         beats0;
    rng = new(env.seed, 88);
    stress(rng, 50, 30, 40);
    open_chan(0, 4);
    if (NUM_CH > 1) open_chan(1, 5);
    beats0 = env.sink.beats;
    post1e(0, data_base(0) + 64'h10_0000 + 64'd13, 64'd65536, 1'b1, 1'b1, 1'b0, e);
    env.sw.ring(0);
    for (int k = 0; k < 6; k++) begin
      if (NUM_CH > 1) begin
        post1(1, rand_addr(rng, 1), rand_len(rng, 3));
        env.sw.ring(1);
      end
      env.wait_cycles(int'(rng.range(500, 3000)));
      env.sink.hold_low(int'(rng.range(20, 300)));
    end
    finish_and_check(500000);
    void'(ut_dv_report::check(
        e.recorded && env.eg_sb.beats[0] == 65536 / DATA_BYTES,
        $sformatf(
            "%s: %0d beats of ch0, expected %0d, record %0d",
            name,
            env.eg_sb.beats[0],
            65536 / DATA_BYTES,
            e.recorded)
    ));
  endtask
endclass
