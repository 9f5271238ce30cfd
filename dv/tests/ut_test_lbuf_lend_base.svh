// ut_test_lbuf_lend_base: common frame of the tests of the copy pool lent to egress while no
// channel is MM2MM (Landing buffer, landing-slot pools, lending). The specified limits:
// egress borrows at most LBUF_CP_SLOTS - (HEAD_RESERVE + 1) copy-pool slots (chiplet-io 8
// of 10, link-bringup 2 of 4), so while lending the copy pool's free count (the engine's
// top-level status net lbuf_sched_slots, read every cycle by ut_test_perf_copy_base) never
// falls below HEAD_RESERVE + 1, and every grant is capped by the room of the packet order
// it enters. Helpers: the stalled egress head (channel 0's packet of four bursts, its first
// beat taken by the sink, then TREADY low until released), one-burst egress packets, the
// lowest copy-pool free count over a span of cycles, and the entries behind the head, counted
// from the data port (every packet whose first read burst is issued while the head is
// stalled pushed one entry, which waits in the egress order until the head leaves; a burst
// granted and dropped by a drain before its AR is not counted).
virtual class ut_test_lbuf_lend_base extends ut_test_perf_copy_base;
  localparam int MinFreeCopy = HEAD_RESERVE + 1;  // copy-pool slots never lent
  localparam int HeadBursts = 4;
  localparam int StallCycles = 10_000_000;  // the sink's stall, ended by release_head()

  longint unsigned t_stall;  // cycle at which the head's first beat was taken
  bit pkt_word[longint unsigned];  // first words of the packets of post_packets
  int head_beats0;

  function new(ut_env env, string name);
    super.new(env, name);
  endfunction

  // Channel 0 (an MM2S channel, started) sends a packet of four bursts; the sink takes its
  // first beat and then holds TREADY low. A timeout fails the test.
  task stall_head();
    longint unsigned t0;
    head_beats0 = env.sink.beats;
    env.sink.stall_before_beat(1, StallCycles);
    post1(0, data_base(0) + 64'h10_0000 + 64'd5, 64'(HeadBursts * BURST_BYTES));
    env.sw.ring(0);
    t0 = env.now();
    while (env.sink.beats == head_beats0 && env.now() - t0 < 20000) env.wait_cycles(1);
    void'(ut_dv_report::check(
        env.sink.beats == head_beats0 + 1,
        $sformatf(
            "%s: the head packet's first beat was not taken (%0d beats)",
            name,
            env.sink.beats - head_beats0)
    ));
    env.wait_cycles(20);
    t_stall = env.now();
    void'(ut_dv_report::check(
        env.sink.pkt_open(
            0
        ) && env.sink.beats == head_beats0 + 1,
        $sformatf(
            "%s: ch0's packet is not held open at the stalled sink", name)
    ));
  endtask

  // The sink takes beats again.
  function void release_head();
    env.sink.set_always();
  endfunction

  // The sink has taken no beat since the head's first one.
  function bit head_stalled();
    return env.sink.beats == head_beats0 + 1;
  endfunction

  // Post n packets of `bursts` bursts each on MM2S channel c (a lane offset of 0 to 3 and a
  // shorter tail, inside the bursts) and ring its doorbell. Each packet's first word is
  // kept, so that its first read burst can be told from the data port.
  task post_packets(int c, int n, int bursts = 1);
    longint unsigned o;
    longint unsigned a;
    for (int k = 0; k < n; k++) begin
      o = 64'(env.sw.posted[c] % 4);
      a = data_base(c) + 64'h20_0000 + 64'(env.sw.posted[c] % 512) * 64'h1000 + o;
      pkt_word[a&~(64'(DATA_BYTES)-1)] = 1'b1;
      post1(c, a, 64'(bursts * BURST_BYTES) - o - 64'(env.sw.posted[c] % 3));
    end
    env.sw.ring(c);
  endtask

  // Packets posted by post_packets whose first read burst was accepted at or after cycle t:
  // each pushed one entry into the egress order.
  function int entries_since(longint unsigned t);
    int n;
    n = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      foreach (env.mon.data_ar[c][i]) begin
        if (env.mon.data_ar[c][i].accept_cycle >= t && pkt_word.exists(
                env.mon.data_ar[c][i].addr & ~(64'(DATA_BYTES) - 1)
            ))
          n++;
      end
    end
    return n;
  endfunction

  // Lowest free_copy and free_bulk in the cycles [t0, t1] of the status history; ok = 0 if
  // a cycle of it is no longer in the history.
  function void pool_low(longint unsigned t0, longint unsigned t1, output int min_copy,
                         output int min_bulk, output bit ok);
    slot_status_t              st;
    int                        room;
    logic         [NUM_CH-1:0] held;
    bit                        s_ok;
    min_copy = LBUF_CP_SLOTS + 1;
    min_bulk = LBUF_SLOTS + 1;
    ok       = 1'b1;
    for (longint unsigned t = t0; t <= t1; t++) begin
      status_at(t, st, room, held, s_ok);
      if (!s_ok) begin
        ok = 1'b0;
        continue;
      end
      if (int'(st.free_copy) < min_copy) min_copy = int'(st.free_copy);
      if (int'(st.free_bulk) < min_bulk) min_bulk = int'(st.free_bulk);
    end
  endfunction

  // Status of the last sampled cycle.
  function void status_now(output slot_status_t st);
    int                room;
    logic [NUM_CH-1:0] held;
    bit                ok;
    status_at(env.now() - 1, st, room, held, ok);
    if (!ok) status_at(env.now() - 2, st, room, held, ok);
  endfunction

  // Check that the copy pool kept MinFreeCopy slots in the cycles [t0, t1] (lending on).
  function void check_lend_cap(longint unsigned t0, longint unsigned t1, string what);
    int min_copy;
    int min_bulk;
    bit ok;
    pool_low(t0, t1, min_copy, min_bulk, ok);
    ut_dv_report::info($sformatf(
                       "%s: %s: cycles %0d to %0d: lowest free_copy %0d, lowest free_bulk %0d",
                       name,
                       what,
                       t0,
                       t1,
                       min_copy,
                       min_bulk
                       ));
    void'(ut_dv_report::check(
        ok, $sformatf("%s: %s: status history incomplete for cycles %0d to %0d", name, what, t0, t1)
    ));
    void'(ut_dv_report::check(
        min_copy >= MinFreeCopy,
        $sformatf(
            {
              "%s: %s: free_copy fell to %0d while lending: ",
              "egress borrowed %0d of %0d copy slots (at most %0d)"
            },
            name,
            what,
            min_copy,
            LBUF_CP_SLOTS - min_copy,
            LBUF_CP_SLOTS,
            LBUF_CP_SLOTS - MinFreeCopy)
    ));
  endfunction
endclass
