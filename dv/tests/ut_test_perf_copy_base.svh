// ut_test_perf_copy_base: common frame of the copy performance, mixed three-direction and
// required-case-with-copy tests. Helpers:
// - MM2MM channels and copy descriptors (1-D or 3-D with the same X_LEN, Y_COUNT and
//   Z_COUNT on both sides and separate strides), in fresh source and destination areas of
//   the channel. The reference model predicts each descriptor (software's post: bursts,
//   bytes, record, code), and the bench checks the copy on its own as well: when a
//   descriptor is posted, the bytes its destination must hold are the source bytes as they
//   are in memory then (the test writes random bytes there first, or leaves the memory's
//   address pattern), and 8 bytes on each side of every destination row are kept as
//   guards; check_copies() compares them with the memory. With +UT_COPY_BENCH the model is
//   not asked: the bench writes the descriptor into the ring itself, expects its record
//   (BYTES = the descriptor's bytes, its EOP, code OK) and gives every destination byte to
//   the memory scoreboard as an expected write (so no other byte of the port may be
//   written).
// - check_copies(): every destination byte and guard byte in memory; forget_copies(c)
//   after an abort or a drain of copy channel c: bytes written must be right, the others
//   are no longer expected.
// - Background traffic kept up from the test's own thread (the APB master serves one
//   access at a time): MM2S one-burst packets, S2MM receive buffers with their ingress
//   packets (model), copy descriptors (bench check); wait_topup() waits and tops up.
// - A per-cycle history of the landing-buffer pool counts and the read-engine room,
//   read hierarchically from the top-level nets lbuf_sched_slots, rd_sched_room and
//   rd_sched_held of the engine (status at the cycle of a port event; RTL build only: the
//   gate-level build, define UT_GATE_NETLIST, has no such nets), and a data-port monitor
//   (ut_test_perf_copy_mon); reads_in_flight() counts from the data port alone.
virtual class ut_test_perf_copy_base extends ut_test_base;
  ut_test_perf_copy_mon cmon;
  bit copy_model;  // the reference model predicts MM2MM descriptors
  ut_rng brng;  // background traffic
  // copy descriptors posted, and the bench's expectations of their destinations
  ut_exp_desc cp_descs[$];
  byte unsigned cp_dst_exp[longint unsigned];
  byte unsigned cp_guard[longint unsigned];
  bit cp_dropped[longint];  // aborted or drained (by desc_key): bytes optional
  longint unsigned cp_src_next[NUM_CH];
  longint unsigned cp_dst_next[NUM_CH];
  longint unsigned rx_next[NUM_CH];
  // background channels
  int bg_mm2s[$];
  int bg_s2mm[$];
  int bg_copy[$];
  int bg_mm2s_depth = 40;
  int bg_mm2s_bytes = BURST_BYTES;
  int bg_s2mm_depth = 6;
  int bg_s2mm_bytes = 2 * BURST_BYTES;
  int bg_copy_depth = 3;
  int bg_copy_max = 4 * BURST_BYTES;
  bit bg_copy_rand_src;  // write random source bytes (else the pattern)
  // status history, indexed by cycle modulo HIST
  localparam int HIST = 65536;
  slot_status_t                   st_slots   [HIST];
  logic            [CREDIT_W-1:0] st_room    [HIST];
  logic            [  NUM_CH-1:0] st_held    [HIST];
  longint unsigned                st_cycle   [HIST];
  local bit                       st_started;

  localparam int PidxMod = 1 << PIDX_W;
  localparam int Guard = 8;  // guard bytes on each side of a destination row

  function new(ut_env env, string name);
    super.new(env, name);
    cmon = new();
    env.mport.add_observer(cmon);
    copy_model = !$test$plusargs("UT_COPY_BENCH");
    brng       = new(env.seed, 4242);
  endfunction

  // ------------------------------------------------------------ status history
  // The registered pool counts and read-engine room of the engine, read every cycle at the
  // falling clock edge under the cycle number the port monitors give the same cycle.
  local task sample_status();
    int i;
    forever begin
      @(negedge env.sys.clk);
      i           = int'(env.sys.cycle % HIST);
      st_cycle[i] = env.sys.cycle;
`ifndef UT_GATE_NETLIST
      st_slots[i] = $root.tb_top.u_dut.lbuf_sched_slots;
      st_room[i]  = $root.tb_top.u_dut.rd_sched_room;
      st_held[i]  = $root.tb_top.u_dut.rd_sched_held;
`endif
    end
  endtask

  // The engine's status nets can be read by name: in the RTL build. The gate-level build
  // (define UT_GATE_NETLIST) has no nets of those names; there the history is not kept and
  // status_at() reports every cycle as not read.
  static function bit rtl_status_readable();
`ifdef UT_GATE_NETLIST
    return 1'b0;
`else
    return 1'b1;
`endif
  endfunction

  function void start_status();
    if (st_started || !rtl_status_readable()) return;
    st_started = 1'b1;
    fork
      sample_status();
    join_none
  endfunction

  // Status of cycle t; ok = 0 when it is no longer (or not yet) in the history.
  function void status_at(longint unsigned t, output slot_status_t s, output int room,
                          output logic [NUM_CH-1:0] held, output bit ok);
    int i;
    i    = int'(t % HIST);
    ok   = st_started && st_cycle[i] == t;
    s    = st_slots[i];
    room = int'(st_room[i]);
    held = st_held[i];
  endfunction

  // Data-port read bursts of the channels in mask with AR handshake at or before t and the
  // last R beat after t (or not yet): each holds a landing slot and a read-engine entry.
  function int reads_in_flight(longint unsigned t, bit [NUM_CH-1:0] mask);
    ut_axi_burst b;
    int          n;
    n = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (!mask[c]) continue;
      foreach (env.mon.data_ar[c][i]) begin
        b = env.mon.data_ar[c][i];
        if (b.accept_cycle <= t && (b.done_cycle == 0 || b.done_cycle > t)) n++;
      end
    end
    return n;
  endfunction

  // ------------------------------------------------------------ channels

  // Source and destination areas of copy channel c: 4 MiB from data_base(c) + 4 MiB and
  // 2 MiB from dst_base(c) + 6 MiB (below them the S2MM receive buffers), allocated
  // upwards, never used twice.
  function longint unsigned alloc_src(int c, longint unsigned nbytes);
    longint unsigned a;
    a = data_base(c) + 64'h40_0000 + cp_src_next[c];
    cp_src_next[c] += (nbytes + 64'h1FF) & ~64'hFF;
    return a;
  endfunction

  function longint unsigned alloc_dst(int c, longint unsigned nbytes);
    longint unsigned a;
    a = dst_base(c) + 64'h60_0000 + cp_dst_next[c];
    cp_dst_next[c] += (nbytes + 64'h1FF) & ~64'hFF;
    return a;
  endfunction


  // Byte k of a side (address walk of the specification: rows in order, planes in order).
  static function longint unsigned side_addr(ut_desc d, bit dst, longint unsigned k);
    longint unsigned row;
    longint unsigned p;
    longint unsigned r;
    row = k / longint'(d.x_len);
    p   = row / longint'(d.y_count);
    r   = row % longint'(d.y_count);
    if (dst) begin
      return 64'(ut_addr_gen::row_addr(d.dst_addr, int'(p), int'(r), d.dst_y_stride,
                                       d.dst_z_stride)) + k % longint'(d.x_len);
    end
    return 64'(ut_addr_gen::row_addr(
        d.src_addr, int'(p), int'(r), d.src_y_stride, d.src_z_stride
    )) + k % longint'(d.x_len);
  endfunction

  // Random bytes at every source byte of d.
  function void fill_src(ut_desc d, ut_rng rng);
    for (longint unsigned k = 0; k < d.nbytes(); k++) begin
      env.mem.write_byte(side_addr(d, 1'b0, k), byte'(rng.next()));
    end
  endfunction

  // Post copy descriptor d on channel c (SOP and EOP set, a running user tag).
  task post_copy(input int c, input ut_desc d, output ut_exp_desc e);
    byte unsigned    v         [$];
    longint unsigned a;
    longint unsigned row_start;
    d.sop      = 1'b1;
    d.eop      = 1'b1;
    d.user_tag = 32'hC000_0000 | (32'(c) << 20) | (32'(env.sw.posted[c]) & 32'hF_FFFF);
    for (longint unsigned k = 0; k < d.nbytes(); k++) begin
      v.push_back(env.mem.read_byte(side_addr(d, 1'b0, k)));
    end
    // guards around every destination row, as they are before the copy
    for (longint unsigned k = 0; k < d.nbytes(); k += longint'(d.x_len)) begin
      row_start = side_addr(d, 1'b1, k);
      for (int g = 1; g <= Guard; g++) begin
        a = row_start - 64'(g);
        if (!cp_guard.exists(a)) cp_guard[a] = env.mem.read_byte(a);
        a = row_start + longint'(d.x_len) - 1 + 64'(g);
        if (!cp_guard.exists(a)) cp_guard[a] = env.mem.read_byte(a);
      end
    end
    if (copy_model) env.sw.post(c, d, e);
    else post_copy_bench(c, d, e);
    for (longint unsigned k = 0; k < d.nbytes(); k++) begin
      a             = side_addr(d, 1'b1, k);
      cp_dst_exp[a] = v[k];
      if (cp_guard.exists(a)) cp_guard.delete(a);
      if (!copy_model) env.mem_sb.expect_byte(a, v[k]);
    end
    cp_descs.push_back(e);
  endtask

  // The bench's own prediction of a copy descriptor without an early code: the record
  // carries its bytes, its EOP flag and OK. The descriptor is written into the ring as
  // software's post does (next ring position, lap phase).
  local task post_copy_bench(input int c, input ut_desc d, output ut_exp_desc e);
    desc_raw_t       raw;
    longint unsigned a;
    int              idx;
    ut_model_chan    m;
    env.sw.wait_space(c);
    idx     = env.sw.prod[c] & (env.sw.ring_entries(c) - 1);
    d.phase = env.sw.lap_phase(c, env.sw.prod[c]);
    raw     = d.to_raw();
    a       = env.sw.ring_base[c] + 64 * longint'(idx);
    for (int i = 0; i < 64; i++) env.mem.write_byte(a + 64'(i), raw[8*i+:8]);
    m       = env.model.ch[c];
    e       = new();
    e.chan  = c;
    e.seq   = m.desc_seq++;
    e.index = idx;
    e.phase = d.phase;
    e.d     = new();
    e.d.from_raw(raw);
    e.optional  = m.relaxed();
    e.err       = ERR_OK;
    e.rec_bytes = d.nbytes();
    m.exp_q.push_back(e);
    m.descs_predicted++;
    env.sw.prod[c] = (env.sw.prod[c] + 1) % PidxMod;
    env.sw.posted[c]++;
  endtask

  // Post a 1-D copy of nbytes from source lane offset so to destination lane offset do,
  // in fresh areas of channel c, with random source bytes when rand_src is set.
  task post_copy1(input int c, input longint unsigned nbytes, input int so, input int do_,
                  input bit rand_src, output ut_exp_desc e);
    ut_desc d;
    d = ut_desc::make_copy(alloc_src(c, nbytes + 64) + 64'(so),
                           alloc_dst(c, nbytes + 64) + 64'(do_), nbytes);
    if (rand_src) fill_src(d, brng);
    post_copy(c, d, e);
  endtask

  static function longint desc_key(ut_exp_desc e);
    return (longint'(e.chan) << 32) | longint'(e.seq);
  endfunction

  // Channel c was aborted or drained and is STOPPED: its copy descriptors without a record
  // may have written part of their bytes (right ones, checked by the memory scoreboard as
  // they came) or none; the bytes not written are no longer expected.
  function void forget_copies(int c);
    longint unsigned a;
    foreach (cp_descs[i]) begin
      if (cp_descs[i].chan != c || cp_descs[i].recorded || cp_dropped.exists(desc_key(cp_descs[i])))
        continue;
      cp_dropped[desc_key(cp_descs[i])] = 1'b1;
      for (longint unsigned k = 0; k < cp_descs[i].d.nbytes(); k++) begin
        a = side_addr(cp_descs[i].d, 1'b1, k);
        if (!env.mem_sb.got.exists(a) && env.mem_sb.exp_byte.exists(a)) begin
          env.mem_sb.exp_byte.delete(a);
        end
        if (!env.mem.written(a)) cp_dst_exp.delete(a);
      end
    end
  endfunction

  // Every destination byte holds its source byte, every guard byte its earlier value, every
  // copy descriptor not dropped has its record.
  function void check_copies();
    int              bad;
    int              n;
    byte unsigned    v;
    longint unsigned a;
    bad = 0;
    n   = 0;
    foreach (cp_dst_exp[a]) begin
      v = env.mem.read_byte(a);
      n++;
      if (v != cp_dst_exp[a]) begin
        if (bad < 4) begin
          ut_dv_report::error($sformatf(
                              "%s: copy destination byte 0x%0h holds 0x%02h, expected 0x%02h",
                              name,
                              a,
                              v,
                              cp_dst_exp[a]
                              ));
        end
        bad++;
      end
    end
    foreach (cp_guard[a]) begin
      v = env.mem.read_byte(a);
      if (v != cp_guard[a]) begin
        if (bad < 4) begin
          ut_dv_report::error($sformatf(
                              {
                                "%s: byte 0x%0h beside a copy destination ",
                                "changed to 0x%02h (was 0x%02h)"
                              },
                              name,
                              a,
                              v,
                              cp_guard[a]
                              ));
        end
        bad++;
      end
    end
    foreach (cp_descs[i]) begin
      if (!cp_descs[i].recorded && !cp_dropped.exists(
              desc_key(cp_descs[i])
          ) && !cp_descs[i].optional) begin
        ut_dv_report::error($sformatf("%s: copy without its record: %s", name, cp_descs[i].sprint()
                            ));
        bad++;
        break;
      end
    end
    ut_dv_report::info($sformatf(
                       {
                         "%s: %0d copy descriptors, %0d destination bytes and ",
                         "%0d guard bytes checked, %0d wrong"
                       },
                       name,
                       cp_descs.size(),
                       n,
                       cp_guard.size(),
                       bad
                       ));
  endfunction

  // Words of the side of d that a copy reads or writes (1-D, not keyhole).
  static function longint unsigned words_of(longint unsigned addr, longint unsigned nbytes);
    longint unsigned w;
    w = 64'(DATA_BYTES);
    return ((addr % w) + nbytes + w - 1) / w;
  endfunction

  // ------------------------------------------------------------ background traffic
  // Keep every background channel busy: called between the test's own steps.
  virtual task topup();
    ut_exp_desc e;
    int         c;
    int         n;
    foreach (bg_mm2s[i]) begin
      c = bg_mm2s[i];
      void'(env.sw.poll(c));
      if (env.sw.outstanding(c) >= bg_mm2s_depth) continue;
      n = bg_mm2s_depth - env.sw.outstanding(c);
      if (n > env.sw.ring_entries(c) - env.sw.outstanding(c)) begin
        n = env.sw.ring_entries(c) - env.sw.outstanding(c);
      end
      for (int k = 0; k < n; k++) begin
        post1e(c, data_base(c) + 64'((env.sw.posted[c] % 256)) * 64'(BURST_BYTES),
               64'(bg_mm2s_bytes), 1'b1, 1'b1, 1'b0, e);
      end
      env.sw.ring(c);
    end
    foreach (bg_s2mm[i]) begin
      c = bg_s2mm[i];
      void'(env.sw.poll(c));
      if (env.model.ch[c].wq.size() >= bg_s2mm_depth) continue;
      n = bg_s2mm_depth - env.model.ch[c].wq.size();
      if (n > env.sw.ring_entries(c) - env.sw.outstanding(c)) begin
        n = env.sw.ring_entries(c) - env.sw.outstanding(c);
      end
      for (int k = 0; k < n; k++) begin
        post_rx(c, dst_base(c) + rx_next[c], 64'(bg_s2mm_bytes), e);
        rx_next[c] += (64'(bg_s2mm_bytes) + 64'h100) & ~64'hFF;
      end
      if (n > 0) env.sw.ring(c);
      fill_posted(c, brng, bg_s2mm_bytes);
    end
    foreach (bg_copy[i]) begin
      c = bg_copy[i];
      void'(env.sw.poll(c));
      if (env.sw.outstanding(c) >= bg_copy_depth) continue;
      n = bg_copy_depth - env.sw.outstanding(c);
      for (int k = 0; k < n; k++) begin
        post_copy1(c, brng.range(1, 64'(bg_copy_max)), int'(brng.range(0, DATA_BYTES - 1)),
                   int'(brng.range(0, DATA_BYTES - 1)), bg_copy_rand_src, e);
      end
      env.sw.ring(c);
    end
  endtask

  // Wait the given cycles (a deadline: the top-ups' register writes count), topping the
  // background channels up every `every` cycles.
  task wait_topup(int cycles, int every = 100);
    longint unsigned t_end;
    longint unsigned left;
    t_end = env.now() + 64'(cycles);
    while (env.now() < t_end) begin
      left = t_end - env.now();
      env.wait_cycles((left < 64'(every)) ? int'(left) : every);
      if (env.now() < t_end) topup();
    end
  endtask

  // Wait for channel c to report STOPPED while topping up; a timeout fails the test.
  task expect_stopped_topup(int c, int timeout = 40000);
    chan_state_e     st;
    bit              stopped;
    bit              busy;
    longint unsigned t0;
    t0 = env.now();
    forever begin
      env.sw.status(c, st, stopped, busy);
      if (stopped) return;
      if (env.now() - t0 >= longint'(timeout)) break;
      wait_topup(32, 32);
    end
    void'(ut_dv_report::check(
        1'b0, $sformatf("%s: ch%0d did not report STOPPED within %0d cycles", name, c, timeout)
    ));
  endtask

  // Wait for n records of channel c since its setup while topping up.
  task expect_records_topup(int c, int n, int timeout = 50000);
    longint unsigned t0;
    t0 = env.now();
    while (env.sw.cpl_cnt[c] < n && env.now() - t0 < longint'(timeout)) begin
      void'(env.sw.poll(c));
      if (env.sw.cpl_cnt[c] < n) wait_topup(16, 16);
    end
    void'(ut_dv_report::check(
        env.sw.cpl_cnt[c] >= n,
        $sformatf(
            "%s: ch%0d has %0d records after %0d cycles, expected %0d",
            name,
            c,
            env.sw.cpl_cnt[c],
            timeout,
            n)
    ));
  endtask

  // Stop topping up, wait for every expectation, run the end checks and the copy check.
  task finish_copies(int timeout = 200000);
    bg_mm2s.delete();
    bg_s2mm.delete();
    bg_copy.delete();
    finish_and_check(timeout);
    check_copies();
  endtask

  // The usual background of the required cases with copy traffic: copies on channels 1
  // and 2 (link-bringup: channel 1) and S2MM packets on channel 3 (chiplet-io), started
  // now and kept up by topup().
  task start_background();
    for (int c = 1; c <= 2 && c < NUM_CH; c++) begin
      open_copy(c, 4);
      bg_copy.push_back(c);
    end
    if (NUM_CH > 3) begin
      open_s2mm(3, 4);
      bg_s2mm.push_back(3);
    end
    topup();
  endtask

  // Abort channel c, wait for STOPPED (topping up the others), check that no packet of it
  // is left open, drop its unfinished copies' byte expectations, check its ring counts
  // and start it again on an empty ring.
  task abort_restart_topup(int c);
    env.sw.abort(c);
    expect_stopped_topup(c);
    expect_no_open_packet(c);
    forget_copies(c);
    restart_after_abort(c);
  endtask

  // The end-of-test checks of channel c alone (the other channels may still be busy).
  function void chan_end_check(int c);
    env.eg_sb.end_check(c);
    env.cpl_sb.end_check(c);
    env.irq_sb.end_check(c);
  endfunction

  // Wait until channel c has met every expectation and has no burst outstanding, topping
  // up the others; ok = 0 on timeout.
  task wait_chan_quiet(input int c, input int timeout, output bit ok);
    longint unsigned t0;
    t0 = env.now();
    ok = 1'b0;
    while (env.now() - t0 < longint'(timeout)) begin
      if (env.chan_quiet(c) && chan_bus_idle(c)) begin
        ok = 1'b1;
        return;
      end
      wait_topup(8, 8);
    end
  endtask

  // Channel c has no read burst in flight and every write burst of it has its B.
  function bit chan_bus_idle(int c);
    return env.mon.inflight[c] == 0 && env.mem_sb.b_count[c] == env.mport.stats.wr_bursts_per_id[c];
  endfunction
endclass
