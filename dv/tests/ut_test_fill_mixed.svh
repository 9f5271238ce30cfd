// fill_mixed: fills beside the other directions and interleaved with copies. Channel 0
// (MM2MM) gets fill and copy descriptors interleaved at random (random fill shapes, modes and
// patterns; 1-D copies of random length and lane offsets), so its records must come in
// descriptor order across the two kinds (the completion scoreboard matches every record to
// the oldest expectation of the channel, index and fields). Beside it (chiplet-io): copies
// on channels 1 and 2, S2MM packets into receive buffers on channel 3, MM2S one-burst
// packets on channel 4, and fills alone on channel 5 in the latency class (its copy lane),
// all kept topped up; link-bringup: S2MM on channel 1, and channel 0 in the latency class
// on even seeds. Stress: AR, AW and W stalls, RVALID and BVALID gaps, read latency 30
// with jitter, write latency 2 to 120, out-of-order returns, sink backpressure. Checks:
// every scoreboard (egress bytes, write bursts, records in order, guard bands), the bench's
// walk of every fill destination and of every copy destination.
class ut_test_fill_mixed extends ut_test_fill_base;
  function new(ut_env env);
    super.new(env, "fill_mixed");
    watchdog_cycles = 1500000;
  endfunction

  virtual task body();
    ut_rng      rng;
    ut_exp_desc e;
    int         n0;
    int         nfill;
    int         ncopy;
    rng = new(env.seed, 7171);
    stress(rng, 60, 20, 30);
    env.mcfg.aw_stall_pct = 25;
    env.mcfg.w_stall_pct  = 20;
    env.mcfg.b_gap_pct    = 15;
    env.mcfg.wr_latency   = int'(rng.range(2, 120));
    env.mcfg.reorder      = 1'b1;
    bg_copy_rand_src      = 1'b1;
    // link-bringup, even seeds: channel 0 in the latency class (its copy lane)
    open_copy(0, 4, 1'b1, 0, 1, (NUM_CH <= 5) && (env.seed % 2 == 0));
    if (NUM_CH > 5) begin
      for (int c = 1; c <= 2; c++) begin
        open_copy(c, 4);
        bg_copy.push_back(c);
      end
      open_s2mm(3, 4);
      bg_s2mm.push_back(3);
      open_chan(4, 5);
      bg_mm2s.push_back(4);
      bg_mm2s_depth = 12;
      open_copy(5, 4, 1'b1, 0, 1, 1'b1);  // the latency class
      bg_fill.push_back(5);
    end else begin
      open_s2mm(1, 4);
      bg_s2mm.push_back(1);
    end
    topup();
    n0    = env.sw.cpl_cnt[0];
    nfill = 0;
    ncopy = 0;
    for (int round = 0; round < 4; round++) begin
      env.mcfg.wr_latency = int'(rng.range(2, 120));
      for (int i = 0; i < 6; i++) begin
        if (rng.chance(50)) begin
          post_fill(0, rand_fill(0, rng), e);
          nfill++;
        end else begin
          post_copy1(0, rand_len(rng, 4), int'(rng.range(0, DATA_BYTES - 1)), int'(rng.range(
                     0, DATA_BYTES - 1)), 1'b1, e);
          ncopy++;
        end
      end
      env.sw.ring(0);
      wait_topup(int'(rng.range(300, 2000)));
    end
    expect_records_topup(0, n0 + nfill + ncopy, 400000);
    ut_dv_report::info(
        $sformatf("%s: channel 0 had %0d fills and %0d copies interleaved", name, nfill, ncopy));
    finish_fills(600000);
  endtask
endclass
