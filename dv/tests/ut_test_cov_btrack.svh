// cov_btrack: write responses that answer a burst behind an answered, not yet retired
// entry of its channel (a null slot of an empty packet), so that entries retire in a
// later cycle than their B. On up to four S2MM channels, ten rounds of three buffers per
// channel: a one-burst buffer filled by its packet, a buffer ended by an empty packet (one
// TKEEP-zero TLAST beat: 0 bytes, EOP = 1, a null slot), and a buffer of two bursts filled
// by its packet. In each round the data port holds every B back (BVALID gaps of 100 %)
// until the round's write data is in, then answers with no gap, so the Bs of the round
// come in consecutive cycles, BIDs of the channels interleaved. Expected: every record
// (bytes, EOP, OK) as the test reads each case, checked against the model and by the
// completion scoreboard in descriptor order; every burst and its bytes by the memory
// scoreboard. (Thirty descriptors per channel fit its 32-entry ring: posting never waits
// for a record while the Bs are held.)
class ut_test_cov_btrack extends ut_test_base;
  function new(ut_env env);
    super.new(env, "cov_btrack");
    watchdog_cycles = 400000;
  endfunction

  virtual task body();
    ut_rng           rng;
    ut_exp_desc      e;
    ut_axis_pkt      p;
    longint unsigned a;
    longint unsigned bb;
    int              nch;
    rng                 = new(env.seed, 2929);
    bb                  = 64'(BURST_BYTES);
    nch                 = (NUM_CH < 4) ? NUM_CH : 4;
    env.mcfg.wr_latency = 1;
    for (int c = 0; c < nch; c++) open_s2mm(c, 5);
    for (int r = 0; r < 10; r++) begin
      env.mcfg.b_gap_pct = 100;
      for (int c = 0; c < nch; c++) begin
        a = dst_base(c) + 64'(r) * 64'h4000;
        post_rx(c, a, bb, e);
        void'(send_bytes(c, int'(bb), rng));
        expect_wdesc(e, bb, 1'b1, ERR_OK, $sformatf("round %0d ch%0d one burst", r, c));
        post_rx(c, a + 64'h1000, bb, e);
        p = make_pkt(c, 0, rng);
        send_pkt(p);
        expect_wdesc(e, 64'd0, 1'b1, ERR_OK, $sformatf("round %0d ch%0d empty packet", r, c));
        post_rx(c, a + 64'h2000, 2 * bb, e);
        void'(send_bytes(c, int'(2 * bb), rng));
        expect_wdesc(e, 2 * bb, 1'b1, ERR_OK, $sformatf("round %0d ch%0d two bursts", r, c));
      end
      for (int c = 0; c < nch; c++) env.sw.ring(c);
      env.wait_cycles(1500);
      env.mcfg.b_gap_pct = 0;
      env.wait_cycles(300);
    end
    finish_and_check(300000);
  endtask
endclass
