// lbuf_lend_drains: repeated drains and restarts of egress channels behind a stalled egress
// head while the copy pool is lent (every channel MM2S), so that the dead entries of the
// drained channels fill the egress packet order. Both configurations. Channel 0's packet of
// four bursts is the head: the sink takes its first beat and then holds TREADY low. In
// each of four rounds the other channels (chiplet-io 1 to 15, four one-burst packets each;
// link-bringup channel 1, four packets of two bursts, as a channel accepts at most
// CPL_DEPTH = 4 descriptors) post packets, their grants settle (no new packet for 500
// cycles), then every one of them is drained to STOPPED (no packet of it left open) and
// aborted (ring reset, FETCH_IDX and CPL_IDX 0) and started again; their packets' entries
// stay dead in the egress order behind the head. A fifth round posts live packets behind
// all of them. Checked while the head is stalled: the copy pool keeps HEAD_RESERVE + 1
// free slots in every cycle of each round (lending cap), the entries pushed behind the
// head (one per packet whose first read burst is issued, from the data port) never exceed
// LBUF_SLOTS (every grant is capped by the room of its packet order) and reach at least
// LBUF_SLOTS - LAT_SLOTS - 4 (more than one round's grants: the order filled with dead
// entries). Then the sink takes beats again: the head packet and every live packet leave
// egress with the model's data, the records are the model's, nothing hangs (the cycle
// watchdog), and every channel then completes two more packets (recovery).
class ut_test_lbuf_lend_drains extends ut_test_lbuf_lend_base;
  localparam int Rounds = 4;

  function new(ut_env env);
    super.new(env, "lbuf_lend_drains");
    watchdog_cycles = 1500000;
  endfunction

  // Wait until no read burst of another channel is accepted for 500 cycles (at most 8,000).
  local task settle();
    int              n0;
    longint unsigned t0;
    t0 = env.now();
    forever begin
      n0 = entries_since(t_stall);
      env.wait_cycles(500);
      if (entries_since(t_stall) == n0 || env.now() - t0 > 8000) break;
    end
  endtask

  local task fill_round(int per_chan, int bursts, int r);
    slot_status_t    st;
    longint unsigned t0;
    int              n;
    t0 = env.now();
    for (int c = 1; c < NUM_CH; c++) post_packets(c, per_chan, bursts);
    settle();
    status_now(st);
    n = entries_since(t_stall);
    ut_dv_report::info($sformatf(
                       {
                         "%s: round %0d: %0d entries pushed behind the stalled head so far; ",
                         "free_bulk %0d free_copy %0d free_lat %0d"
                       },
                       name,
                       r,
                       n,
                       st.free_bulk,
                       st.free_copy,
                       st.free_lat
                       ));
    check_lend_cap(t0, env.now() - 1, $sformatf("round %0d", r));
    void'(ut_dv_report::check(
        n <= LBUF_SLOTS,
        $sformatf(
            "%s: round %0d: %0d entries behind the head in the egress order (room %0d)",
            name,
            r,
            n,
            LBUF_SLOTS)
    ));
    void'(ut_dv_report::check(
        head_stalled(), $sformatf("%s: round %0d: the sink took a beat", name, r)
    ));
  endtask

  virtual task body();
    int per_chan;
    int bursts;
    int n;
    // link-bringup: a channel accepts at most CPL_DEPTH = 4 descriptors, so its packets are
    // of two bursts, enough to reach the lent copy pool
    per_chan            = (NUM_CH > 2) ? 4 : CPL_DEPTH;
    bursts              = (NUM_CH > 2) ? 1 : 2;
    env.mcfg.rd_latency = 40;
    start_status();
    for (int c = 0; c < NUM_CH; c++) open_chan(c, 5);
    stall_head();
    for (int r = 0; r < Rounds; r++) begin
      fill_round(per_chan, bursts, r);
      for (int c = 1; c < NUM_CH; c++) env.sw.drain(c);
      for (int c = 1; c < NUM_CH; c++) begin
        expect_stopped(c);
        expect_no_open_packet(c);
      end
      for (int c = 1; c < NUM_CH; c++) abort_and_restart(c);
    end
    fill_round(per_chan, bursts, Rounds);
    n = entries_since(t_stall);
    void'(ut_dv_report::check(
        n >= LBUF_SLOTS - LAT_SLOTS - HeadBursts,
        $sformatf(
            {
              "%s: only %0d entries were pushed behind ",
              "the head (the order was not filled, %0d wanted)"
            },
            name,
            n,
            LBUF_SLOTS - LAT_SLOTS - HeadBursts)
    ));
    ut_dv_report::info(
        $sformatf("%s: releasing the sink after %0d stalled cycles", name, env.now() - t_stall));
    release_head();
    finish_and_check(200000);
    // recovery: every channel completes new packets
    for (int c = 0; c < NUM_CH; c++) post_packets(c, 2);
    finish_and_check(100000);
  endtask
endclass
