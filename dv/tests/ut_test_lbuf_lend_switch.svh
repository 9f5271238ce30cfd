// lbuf_lend_switch: a channel switched to MM2MM while egress holds lent copy-pool slots
// behind a stalled sink. Both configurations; the switched channel S is the last channel
// (chiplet-io 15, link-bringup 1). S first runs as MM2S (one packet, completed) and is
// aborted to STOPPED (ring reset). Then channel 0's packet of four bursts becomes the
// stalled head (the sink takes its first beat, then holds TREADY low) and packets behind
// it take every landing slot egress may have (chiplet-io: channels 1 to 14, four one-burst
// packets each; link-bringup: channel 0, three packets of four bursts, as a channel accepts
// at most CPL_DEPTH = 4 descriptors); the sink stays stalled for 3,000 cycles. Checked: in
// those cycles the copy pool keeps HEAD_RESERVE + 1 free slots (egress borrows at most
// LBUF_CP_SLOTS - (HEAD_RESERVE + 1)), and at the switch free_copy is at most HEAD_RESERVE
// + 1 (egress holds every slot it may borrow). Then CTRL of S is written with DIR = 2
// (MM2MM) and RUN from STOPPED, and one copy of two bursts (aligned, random source bytes)
// is posted: its first data AR must come within 16 cycles of the last R beat of its
// descriptor on the descriptor port (enforced in both configurations), and its record
// must arrive while the sink is still stalled (no beat taken since the head's first). Then
// the sink resumes: every egress packet leaves with the model's data, the records are the
// model's, and the copy's destination bytes and guards are checked by the bench.
class ut_test_lbuf_lend_switch extends ut_test_lbuf_lend_base;
  localparam int Budget = 16;  // last descriptor R beat to first copy AR, cycles

  function new(ut_env env);
    super.new(env, "lbuf_lend_switch");
    watchdog_cycles = 600000;
  endfunction

  virtual task body();
    ut_exp_desc      e;
    ut_desc          d;
    slot_status_t    st;
    longint unsigned t0;
    longint unsigned t_r;
    longint unsigned sa;
    longint unsigned da;
    longint          ar;
    int              s;
    int              lat;
    int              fill_per;
    s                   = NUM_CH - 1;
    // link-bringup: channel 0 accepts at most CPL_DEPTH = 4 descriptors, its head and three
    // packets of four bursts
    fill_per            = (NUM_CH > 2) ? 4 : CPL_DEPTH - 1;
    env.mcfg.rd_latency = 40;
    start_status();
    // S runs as MM2S once, then stops with its ring reset
    for (int c = 0; c < NUM_CH; c++) open_chan(c, 5);
    post_packets(s, 1);
    finish_and_check(20000);
    env.sw.abort(s);
    expect_stopped(s);
    env.flush_chan(s);
    // the stalled head and the egress packets behind it
    stall_head();
    if (NUM_CH > 2) begin
      for (int c = 1; c < s; c++) post_packets(c, fill_per);
    end else begin
      post_packets(0, fill_per, 4);
    end
    env.wait_cycles(3000);
    check_lend_cap(t_stall, env.now() - 1, "egress packets behind the stalled head");
    status_now(st);
    ut_dv_report::info($sformatf(
                       {
                         "%s: after %0d stalled cycles: free_bulk %0d free_copy %0d free_lat %0d ",
                         "(copy pool of %0d slots, at most %0d lent)"
                       },
                       name,
                       env.now() - t_stall,
                       st.free_bulk,
                       st.free_copy,
                       st.free_lat,
                       LBUF_CP_SLOTS,
                       LBUF_CP_SLOTS - MinFreeCopy
                       ));
    void'(ut_dv_report::check(
        int'(st.free_copy) <= MinFreeCopy && head_stalled(),
        $sformatf(
            {
              "%s: egress does not hold the lent slots at ",
              "the switch (free_copy %0d, sink stalled %0d)"
            },
            name,
            st.free_copy,
            head_stalled())
    ));
    // S becomes an MM2MM channel from STOPPED and copies two bursts
    env.mon.desc_rlast_cycle[s].delete();
    open_copy(s, 4);
    sa = alloc_src(s, 64'(4 * BURST_BYTES));
    da = alloc_dst(s, 64'(4 * BURST_BYTES));
    sa = (sa + 64'(BURST_BYTES - 1)) & ~64'(BURST_BYTES - 1);
    da = (da + 64'(BURST_BYTES - 1)) & ~64'(BURST_BYTES - 1);
    d  = ut_desc::make_copy(sa, da, 64'(2 * BURST_BYTES));
    fill_src(d, brng);
    post_copy(s, d, e);
    env.sw.ring(s);
    t0 = env.now();
    while (env.sw.cpl_cnt[s] < 1 && env.now() - t0 < 20000) begin
      void'(env.sw.poll(s));
      env.wait_cycles(16);
    end
    void'(ut_dv_report::check(
        env.sw.cpl_cnt[s] >= 1 && head_stalled(),
        $sformatf(
            {
              "%s: the copy of ch%0d has %0d records after ",
              "%0d cycles with the sink stalled (stalled %0d)"
            },
            name,
            s,
            env.sw.cpl_cnt[s],
            env.now() - t0,
            head_stalled())
    ));
    if (ut_dv_report::check(
            env.mon.desc_rlast_cycle[s].size() > 0,
            $sformatf(
                "%s: no descriptor fetch of ch%0d", name, s)
        )) begin
      t_r = env.mon.desc_rlast_cycle[s][env.mon.desc_rlast_cycle[s].size()-1];
      ar  = env.mon.first_data_ar_after(s, t_r);
      lat = (ar < 0) ? 99999 : int'(ar - longint'(t_r));
      ut_dv_report::info($sformatf(
                         {
                           "%s: ch%0d switched to MM2MM: last descriptor ",
                           "R beat to first copy AR %0d cycles (target %0d)"
                         },
                         name,
                         s,
                         lat,
                         Budget
                         ));
      void'(ut_dv_report::check(
          lat <= Budget,
          $sformatf(
              "%s: first copy AR %0d cycles after the descriptor (target %0d)", name, lat, Budget)
      ));
    end
    release_head();
    finish_copies(200000);
  endtask
endclass
