// rate_s2mm: a regulated S2MM channel (Registers, rate regulator registers: the write bursts
// of an S2MM channel pay, in the AW arbiter of the write engine). Channel 0 S2MM at 8 bytes
// per cycle (2 in link-bringup), depth 4,096 (512), sixteen 4 KiB receive buffers (aligned)
// posted ahead and sixteen 4 KiB packets sent at once, the data port never stalling AW or W;
// channel 1 MM2S unregulated with 64 KiB in 4 KiB packets beside it (the read side). Checks:
// every window of channel 0's write bursts (AW handshakes, strobed bytes) within depth +
// refills (both configurations); the steady-state rate within 1 % of RATE (chiplet-io,
// logged in link-bringup); CNT_RATE_BYTES of channel 0 equal to its strobed write bytes (its
// regulated side), of channel 1 equal to its read-burst bytes; CNT_RATE_HELD 0 for channel
// 1; every written byte and record by the scoreboards.
class ut_test_rate_s2mm extends ut_test_rate_base;
  localparam int NBUF = 16;

  function new(ut_env env);
    super.new(env, "rate_s2mm");
    watchdog_cycles = 900000;
  endfunction

  virtual task body();
    ut_rng                rng;
    ut_exp_desc           e;
    real                  r;
    logic          [31:0] rv;
    int                   depth;
    ut_rate_bucket        bk;
    rng = new(env.seed, 7151);
    rate_attach();
    r                   = main_cfg ? 8.0 : 2.0;
    depth               = main_cfg ? 4096 : 512;
    rv                  = ut_sw_driver::rate_val(r);
    env.mcfg.wr_latency = 8;
    env.sw.setup_chan(0, 6, 1'b1, 0, 1, 1'b0, -1, -1, DIR_S2MM);
    env.sw.rate_setup(0, rv, depth, 1'b1);
    env.sw.setup_chan(1, 6);
    for (int i = 0; i < NBUF; i++) post_rx(0, dst_base(0) + 64'(i) * 64'h1000, 64'h1000, e);
    post_stream(1, data_base(1), 64'h1_0000, 64'h1000);
    env.sw.start(0);
    env.sw.start(1);
    env.sw.ring(0);
    env.sw.ring(1);
    env.wait_cycles(200);
    for (int i = 0; i < NBUF; i++) void'(send_bytes(0, 4096, rng));
    finish_and_check(800000);
    bk = new(rv, 64'(depth));
    void'(check_bound(0, 1'b1, bk, "S2MM write bursts"));
    void'(check_rate(
        0, 1'b1, depth / BURST_BYTES + 4, -1, ut_rate_bucket::bpc(rv), "S2MM write bursts"
    ));
    check_counters(0, 1'b1, 1'b1, "S2MM regulated");
    check_counters(1, 1'b0, 1'b0, "MM2S unregulated");
  endtask
endclass
