// desc_interleave: the descriptor port returns the R beats of different IDs interleaved beat
// by beat, at random (memory model: interleave_pct with interleave_other, each ID's beats in
// order, out-of-order return across IDs, latency jitter, R gaps), as AXI4 allows.
// Phase 1 (random): every channel fetches random gather chains (1-D, 3-D with signed
// strides, reserved OPCODE, a source beyond the top, zero X_LEN; CONT_ON_ERR set, so the
// early codes of the model are checked while the descriptors' beats interleave) under
// data-port stalls, reordering and sink backpressure; every packet and record against the
// model; the last channel is in the latency class (a bulk channel may hold at most
// FETCH_INFLIGHT - 2 fetches); the port must have interleaved at least 20 beats.
// Phase 2 (budgets): the other channels (up to three) each hold PREFETCH reserved, not yet
// published, descriptors and are rung, so their fetches (ownership misses, nothing reaches
// the sequencer) are in flight; the port's R channel is held until channel 0's descriptor
// AR has been taken, then every burst returns interleaved beat by beat. Ten samples of one
// descriptor on channel 0: doorbell strobe to its descriptor AR and its last descriptor R
// beat to its first data AR, each at most 4 cycles in chiplet-io (logged in link-bringup,
// where channel 0 is in the latency class, as a bulk channel may not take the second of
// the two fetches in flight); in chiplet-io every sample's fetch must have been interleaved
// with another ID's beats (logged in link-bringup).

// The R beats of one port of the memory model: ID and cycle of each, in order.
class ut_desc_interleave_log extends ut_axi_observer;
  string           port           = "desc";
  int              beat_id   [$];
  longint unsigned beat_cycle[$];

  virtual function void r_beat(string port, ut_axi_burst b, int beat, logic [1:0] resp,
                               logic [ut_cfg_pkg::DATA_W-1:0] data, longint unsigned cycle);
    if (port != this.port) return;
    beat_id.push_back(int'(b.id));
    beat_cycle.push_back(cycle);
  endfunction

  function void clear();
    beat_id.delete();
    beat_cycle.delete();
  endfunction
endclass

class ut_test_desc_interleave extends ut_test_base;
  local ut_desc_interleave_log log;

  function new(ut_env env);
    super.new(env, "desc_interleave");
    watchdog_cycles = 500000;
  endfunction

  local function ut_desc rand_desc(ut_rng rng, int c, bit sop, bit eop);
    ut_desc d;
    d = ut_desc::make(rand_addr(rng, c), rand_len(rng, 2), sop, eop, 32'(rng.next()));
    case (rng.range(
        0, 29
    ))
      0:       d.x_len = 0;
      1:       d.src_addr = (64'h1 << ADDR_W) - rng.range(1, 64'(DATA_BYTES));
      2:       d.opcode = 4'(rng.range(1, 15));
      3, 4, 5: begin
        d.x_len        = 32'(rng.range(1, 200));
        d.y_count      = 16'(rng.range(1, 3));
        d.z_count      = 16'(rng.range(1, 2));
        d.src_y_stride = int'(rng.range(0, 2000)) - 1000;
        d.src_z_stride = int'(rng.range(0, 20000)) - 10000;
        d.src_addr     = data_base(c) + 64'h80_0000 + rng.range(0, 64'hFFFF);
      end
      default: ;
    endcase
    d.irq = rng.chance(10);
    return d;
  endfunction

  // Channel 0's fetch burst whose last beat came in cycle t_last interleaved with a beat of
  // another ID: a beat of another ID lies between its first and its last beat.
  local function bit fetch_interleaved(longint unsigned t_last, int beats);
    int seen;
    int first_i;
    int last_i;
    last_i = -1;
    foreach (log.beat_cycle[i]) begin
      if (log.beat_id[i] == 0 && log.beat_cycle[i] == t_last) last_i = i;
    end
    if (last_i < 0) return 1'b0;
    seen    = 0;
    first_i = last_i;
    for (int i = last_i; i >= 0 && seen < beats; i--) begin
      if (log.beat_id[i] == 0) begin
        seen++;
        first_i = i;
      end
    end
    for (int i = first_i; i <= last_i; i++) if (log.beat_id[i] != 0) return 1'b1;
    return 1'b0;
  endfunction

  local task random_phase(ut_rng rng);
    ut_desc     d;
    ut_exp_desc e;
    int         n;
    int         c;
    stress(rng, 70, 20, 30);
    env.dcfg.interleave_pct    = int'(rng.range(50, 100));
    env.dcfg.interleave_other  = 1'b1;
    env.dcfg.rd_latency        = int'(rng.range(4, 30));
    env.dcfg.rd_latency_jitter = 20;
    env.dcfg.r_gap_pct         = 10;
    ut_dv_report::info($sformatf(
                       "%s: descriptor port interleave %0d %%, latency %0d",
                       name,
                       env.dcfg.interleave_pct,
                       env.dcfg.rd_latency
                       ));
    // the last channel is in the latency class: a bulk channel may hold at most
    // FETCH_INFLIGHT - 2 fetches (one in link-bringup), so this gives overlapping fetches
    for (int ch = 0; ch < NUM_CH; ch++) begin
      env.sw.setup_chan(ch, int'(rng.range(3, 5)), 1'b1, 0, 1, ch == NUM_CH - 1);
      env.sw.start(ch);
    end
    // more rounds with few channels, where fewer fetches overlap
    for (int round = 0; round < ((NUM_CH < 4) ? 10 : 3); round++) begin
      for (int k = 0; k < 3 * NUM_CH + 4; k++) begin
        c = int'(rng.range(0, NUM_CH - 1));
        n = int'(rng.range(1, 64'(PREFETCH)));
        for (int i = 0; i < n; i++) begin
          d = rand_desc(rng, c, i == 0, i == n - 1);
          env.sw.post(c, d, e);
        end
        if (rng.chance(40)) env.sw.ring(c);
      end
      for (int ch = 0; ch < NUM_CH; ch++) env.sw.ring(ch);
      env.wait_cycles(int'(rng.range(100, 2000)));
    end
    finish_and_check(300000);
    ut_dv_report::info($sformatf(
                       "%s: random phase: %0d interleaved descriptor-port beats",
                       name,
                       env.dport.rd_interleaved_beats
                       ));
    void'(ut_dv_report::check(
        env.dport.rd_interleaved_beats >= 20,
        $sformatf(
            "%s: only %0d interleaved descriptor beats: the stimulus did not interleave",
            name,
            env.dport.rd_interleaved_beats)
    ));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      env.sw.abort(ch);
      expect_stopped(ch);
      env.flush_chan(ch);
    end
  endtask

  local task budget_phase();
    ut_rng           rng;
    ut_desc          d;
    int              idx;
    int              nbg;
    int              lat_db;
    int              lat_fd;
    int              worst_db;
    int              worst_fd;
    int              n_il;
    int              nar      [ut_cfg_pkg::NUM_CH];
    longint          ar;
    longint unsigned t_db;
    longint unsigned t_r;
    longint unsigned t0;
    bit              ok;
    bit              lat0;
    string           ils;
    bit              il;
    bit              main_cfg;
    main_cfg = (CFG_NAME == "chiplet-io");
    rng      = new(env.seed, 91);
    // quiet ports apart from the descriptor port's interleaving
    env.sink.set_always();
    env.mcfg.ar_stall_pct      = 0;
    env.mcfg.rd_latency        = 8;
    env.mcfg.rd_latency_jitter = 0;
    env.mcfg.r_gap_pct         = 0;
    env.dcfg.ar_stall_pct      = 0;
    env.dcfg.aw_stall_pct      = 0;
    env.dcfg.w_stall_pct       = 0;
    env.dcfg.rd_latency        = 6;
    env.dcfg.rd_latency_jitter = 0;
    env.dcfg.r_gap_pct         = 0;
    env.dcfg.interleave_pct    = 100;
    env.dcfg.interleave_other  = 1'b1;
    nbg                        = (NUM_CH - 1 < 3) ? NUM_CH - 1 : 3;
    // channel 0 is a bulk channel unless the others' fetches fill the bulk fetch limit
    // (FETCH_INFLIGHT - 2 fetches of bulk channels; link-bringup): then it is in the
    // latency class, which may use the last fetch
    lat0                       = (nbg >= FETCH_INFLIGHT - 1);
    env.sw.setup_chan(0, 5, 1'b1, 0, 1, lat0);
    env.sw.start(0);
    for (int b = 1; b <= nbg; b++) begin
      open_chan(b, 4);
      for (int i = 0; i < PREFETCH; i++) begin
        d = ut_desc::make(data_base(b), 64'(DATA_BYTES), 1'b1, 1'b1);
        env.sw.reserve(b, d, idx);
      end
    end
    worst_db = 0;
    worst_fd = 0;
    n_il     = 0;
    for (int s = 0; s < 10; s++) begin
      log.clear();
      foreach (nar[c]) nar[c] = env.mon.desc_ar_cycle[c].size();
      env.dcfg.r_gap_pct = 100;
      for (int b = 1; b <= nbg; b++) env.sw.ring(b);
      // the others' fetches are on the bus before channel 0's doorbell
      t0 = env.now();
      for (int b = 1; b <= nbg; b++) begin
        while (env.mon.desc_ar_cycle[b].size() == nar[b] && env.now() - t0 < 2000) begin
          env.wait_cycles(1);
        end
      end
      post1(0, data_base(0) + 64'(s) * 64'h1000 + 64'(rng.range(0, 63)), 64'(BURST_BYTES));
      env.db_cycles.delete();
      env.sw.ring(0);
      t0 = env.now();
      while (env.mon.desc_ar_cycle[0].size() == nar[0] && env.now() - t0 < 2000) begin
        env.wait_cycles(1);
      end
      env.dcfg.r_gap_pct = 0;
      env.sw.wait_records(0, s + 1, 20000, ok);
      if (!ut_dv_report::check(
              ok && env.db_cycles.size() == 1 && env.mon.desc_rlast_cycle[0].size() > 0,
              $sformatf(
                  "%s: sample %0d: no record or no fetch of channel 0 (%0d doorbells)",
                  name,
                  s,
                  env.db_cycles.size())
          )) begin
        continue;
      end
      t_db   = env.db_cycles[0];
      ar     = env.mon.first_desc_ar_after(0, t_db);
      lat_db = (ar < 0) ? 9999 : int'(ar - longint'(t_db));
      t_r    = env.mon.desc_rlast_cycle[0][env.mon.desc_rlast_cycle[0].size()-1];
      ar     = env.mon.first_data_ar_after(0, t_r);
      lat_fd = (ar < 0) ? 9999 : int'(ar - longint'(t_r));
      il     = fetch_interleaved(t_r, DESC_BEATS);
      ils    = "";
      if (il) begin
        n_il++;
        ils = " (fetch interleaved)";
      end
      if (lat_db > worst_db) worst_db = lat_db;
      if (lat_fd > worst_fd) worst_fd = lat_fd;
      ut_dv_report::info($sformatf(
                         {
                           "%s: sample %0d: doorbell to descriptor AR %0d, ",
                           "last descriptor beat %s %0d%s"
                         },
                         name,
                         s,
                         lat_db,
                         "to data AR",
                         lat_fd,
                         ils
                         ));
      if (main_cfg) begin
        void'(ut_dv_report::check(
            lat_db <= 4,
            $sformatf(
                "%s: sample %0d: doorbell to descriptor AR %0d cycles (target 4)", name, s, lat_db)
        ));
        void'(ut_dv_report::check(
            lat_fd <= 4,
            $sformatf(
                "%s: sample %0d: last descriptor beat to data AR %0d cycles (target 4)",
                name,
                s,
                lat_fd)
        ));
        void'(ut_dv_report::check(
            il,
            $sformatf(
                "%s: sample %0d: channel 0's fetch was not interleaved with another ID", name, s)
        ));
      end
      env.wait_ports_idle(20000, ok);
    end
    ut_dv_report::info($sformatf(
                       {
                         "%s: budgets with interleaving: worst doorbell %0d, ",
                         "worst fetch %s %0d, %0d %s"
                       },
                       name,
                       worst_db,
                       "to data",
                       worst_fd,
                       n_il,
                       "of 10 fetches interleaved"
                       ));
    for (int b = 1; b <= nbg; b++) begin
      env.sw.abort(b);
      expect_stopped(b);
      env.flush_chan(b);
    end
    finish_and_check(40000);
  endtask

  virtual task body();
    ut_rng rng;
    rng = new(env.seed, 90);
    random_phase(rng);
    log = new();
    env.dport.add_observer(log);
    budget_phase();
  endtask
endclass
