// fill_random: random fills on two MM2MM channels (the two channels of link-bringup):
// every FILL_MODE with random patterns and seeds, 1-D at any head offset and
// length (some just before a 4 KB boundary), 3-D blocks with row and plane strides of
// either sign and gaps between rows, and keyhole destinations (a plain word or a FIFO
// window), under AW and W stalls, BVALID gaps and a write latency drawn per fill window
// (2 to 120). Per seed 48 fills in rounds of four per channel. Checks: the scoreboards
// (every write burst against the model's plan, WSTRB, bytes, the guard bands of two words
// around every destination row, records in order), no data-port read burst of the fill
// channels, and the bench's own walk of every destination.
class ut_test_fill_random extends ut_test_fill_base;
  function new(ut_env env);
    super.new(env, "fill_random");
    watchdog_cycles = 1200000;
  endfunction

  virtual task body();
    ut_rng      rng;
    ut_exp_desc e;
    int         nch;
    int         c;
    int         r0  [NUM_CH];
    rng                   = new(env.seed, 6161);
    nch                   = (NUM_CH < 2) ? NUM_CH : 2;
    env.mcfg.aw_stall_pct = 25;
    env.mcfg.w_stall_pct  = 20;
    env.mcfg.b_gap_pct    = 20;
    env.mcfg.reorder      = 1'b1;
    for (int i = 0; i < nch; i++) begin
      open_copy(i, 4);
      r0[i] = rd_bursts_of(i);
    end
    for (int round = 0; round < 6; round++) begin
      env.mcfg.wr_latency = int'(rng.range(2, 120));
      for (int i = 0; i < 4 * nch; i++) begin
        c = i % nch;
        post_fill(c, rand_fill(c, rng), e);
      end
      for (int i = 0; i < nch; i++) env.sw.ring(i);
      env.wait_cycles(int'(rng.range(200, 2000)));
    end
    finish_and_check(800000);
    check_fills();
    for (int i = 0; i < nch; i++) begin
      void'(ut_dv_report::check(
          rd_bursts_of(
              i
          ) == r0[i],
          $sformatf(
              "%s: fill channel %0d made %0d read bursts", name, i, rd_bursts_of(i) - r0[i])
      ));
    end
  endtask
endclass
