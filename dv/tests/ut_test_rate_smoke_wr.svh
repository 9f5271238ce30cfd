// rate_smoke_wr: wiring of the write side's rate regulator at the top level (a directed
// check). Channel 0 S2MM, regulated at DATA_BYTES / 8 bytes per cycle with a depth of two
// bursts, one receive buffer filled by one ingress packet of 24 bursts. Expected from the
// specification (Registers, rate regulator registers: bounds): the bytes paid over the
// packet, 24 x BURST_BYTES, are at most depth + rate x (cycles + NUM_CH), so the time from
// the doorbell to the end of the traffic is at least (bytes - depth) / rate - NUM_CH; and
// the regulator being the limit, at most 1.2 x bytes / rate + 2,000 cycles (latencies);
// CNT_RATE_BYTES counts the packet's bytes and CNT_RATE_HELD is not zero. Data and the
// record are checked against the model.
class ut_test_rate_smoke_wr extends ut_test_base;
  localparam int NB = 24;
  localparam int RATE_DIV = 8;

  function new(ut_env env);
    super.new(env, "rate_smoke_wr");
    watchdog_cycles = 400000;
  endfunction

  virtual task body();
    ut_rng                  rng;
    ut_exp_desc             e;
    longint unsigned        rate_fx;
    longint unsigned        depth;
    longint unsigned        len;
    longint unsigned        t0;
    longint unsigned        t1;
    longint unsigned        lo;
    longint unsigned        hi;
    logic            [31:0] held;
    rng     = new(env.seed, 31);
    rate_fx = (64'(DATA_BYTES) << 20) / RATE_DIV;
    depth   = 2 * BURST_BYTES;
    len     = 64'(NB) * 64'(BURST_BYTES);
    env.sw.setup_chan(0, 4, 1'b1, 0, 1, 1'b0, -1, -1, DIR_S2MM);
    env.sw.wr(env.sw.ch_reg(0, CH_RATE), 32'(rate_fx));
    env.sw.wr(env.sw.ch_reg(0, CH_RATE_DEPTH), 32'(depth));
    env.sw.wr(env.sw.ch_reg(0, CH_RATE_CTRL), 32'h1);
    env.sw.start(0);
    post_rx(0, dst_base(0), len, e);
    void'(send_bytes(0, int'(len), rng));
    expect_wdesc(e, len, 1'b1, ERR_OK, "ch0 buffer");
    t0 = env.now();
    env.sw.ring(0);
    finish_and_check(300000);
    t1 = env.now();
    lo = (((len - depth) << 20) / rate_fx) - 64'(NUM_CH);
    hi = (((len << 20) / rate_fx) * 12) / 10 + 2000;
    ut_dv_report::info(
        $sformatf("%s: %0d bytes in %0d cycles (bounds %0d to %0d)", name, len, t1 - t0, lo, hi));
    void'(ut_dv_report::check(
        t1 - t0 >= lo && t1 - t0 <= hi,
        $sformatf(
            "%s: %0d cycles, expected %0d to %0d", name, t1 - t0, lo, hi)
    ));
    expect_reg(env.sw.ch_reg(0, CH_CNT_RATE_BYTES_LO), 32'(len), "CNT_RATE_BYTES_LO");
    env.sw.rd(env.sw.ch_reg(0, CH_CNT_RATE_HELD), held);
    ut_dv_report::info($sformatf("%s: CNT_RATE_HELD %0d", name, held));
    void'(ut_dv_report::check(held != 0, $sformatf("%s: CNT_RATE_HELD is 0", name)));
  endtask
endclass
