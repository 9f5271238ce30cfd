// lat_copy_random: repeated preemptions of bulk copies by latency-class copies, with read
// and write errors in both copy lanes and a drain and an abort of a channel of each lane
// while the other lane goes on. Channels: chiplet-io: 0 and 1 MM2MM with QOS.LAT_CLASS = 1
// (latency-class lane), 2, 3 and 4 MM2MM with LAT_CLASS = 0 (bulk lane); link-bringup: 0
// latency class, 1 bulk. Four rounds; in each, every bulk channel is given three copies of
// random shape (1-D of 1 byte to 64 bursts at random lane offsets on both sides, some just
// before a 4 KB boundary; 3-D with different signed strides on the two sides), then 12
// latency-class copies are posted at random times (20 to 300 cycles apart) on the
// latency-class channels (one aligned burst, or 1 byte to two bursts at random offsets).
// About one copy in eight has a read error (SLVERR, DECERR or EXOKAY on one source byte)
// and one in eight a write error (the same on one destination byte), from the data port's
// error ranges, in both lanes. In each round one action, their order drawn from the seed:
// drain of a bulk channel, abort of a bulk channel, drain of a latency-class channel, abort
// of a latency-class channel, each on a channel given work just before (four latency-class
// copies of up to 4 bursts, or two bulk copies of 16 to 64 bursts, posted on it), taken
// while the posting goes on on the other channels; then the other lane is given one more
// copy per channel and must complete every copy posted on it (records) before the target,
// stopped, is restarted on an empty ring (a drained channel is aborted first). Data port:
// read latency 30 with jitter 20, beat interleaving across IDs and reordering, write
// latency 40, AR, AW and W stalls (10 %), BVALID gaps (10 %). Expected: every record (code,
// bytes) and every write burst as the reference model predicts (memory scoreboard, strict
// but for drained or aborted descriptors), the model's guard bytes; the bench's byte walk
// of every destination (the bytes of a burst answered SLVERR or DECERR keep their earlier
// value) and its guard bytes; a drained or aborted copy's bytes not yet written are no
// longer expected. Logged: the copies each action cut (no record) and the copies with a
// code per lane (at least one in each lane required).
class ut_test_lat_copy_random extends ut_test_perf_copy_base;
  function new(ut_env env);
    super.new(env, "lat_copy_random");
    watchdog_cycles = 2000000;
  endfunction

  localparam int Rounds = 4;
  localparam int LatPosts = 12;  // latency-class copies posted per round
  localparam int BulkPerRound = 3;  // copies per bulk channel per round
  localparam int ErrPct = 12;  // chance of a read error, and of a write error, per copy
  localparam longint unsigned Bb = 64'(BURST_BYTES);

  int lat_ch[$];
  int bulk_ch[$];
  bit stopped_ch[NUM_CH];  // target of an action, not yet restarted
  int n_rd_err;
  int n_wr_err;
  int n_posted;
  int n_err_rec[2];  // copies with a read or write code predicted, per lane (0 bulk, 1 latency)
  int n_cut_total;  // copies cut by a drain or abort (no record)

  // ------------------------------------------------------------ copies
  // An address of n bytes at a random lane offset, or just before a 4 KB boundary, in a
  // fresh area of channel c.
  local function longint unsigned rand_side(int c, bit dst, longint unsigned n, ut_rng rng);
    longint unsigned a;
    a = dst ? alloc_dst(c, n + 64'h2100) : alloc_src(c, n + 64'h2100);
    if (rng.chance(25))
      return ((a + 64'hFFF) & ~64'hFFF) + 64'h1000 - rng.range(1, 64'(2 * DATA_BYTES));
    return a + rng.range(0, 64'(DATA_BYTES - 1));
  endfunction

  // A bulk copy of random shape on channel c.
  local function ut_desc rand_bulk(int c, ut_rng rng);
    ut_desc          d;
    longint unsigned n;
    longint unsigned sa;
    longint unsigned da;
    int              x;
    int              y;
    int              z;
    int              sys;
    int              szs;
    int              dys;
    int              dzs;
    if (rng.chance(70)) begin
      n = rng.chance(50) ? rng.range(1, 4 * Bb) : rng.range(4 * Bb, 64 * Bb);
      return ut_desc::make_copy(rand_side(c, 1'b0, n, rng), rand_side(c, 1'b1, n, rng), n);
    end
    x = int'(rng.range(1, 2 * Bb));
    y = int'(rng.range(1, 4));
    z = int'(rng.range(1, 2));
    sys = x + int'(rng.range(16, 200));
    dys = x + int'(rng.range(16, 200));
    szs = y * sys + 64;
    dzs = y * dys + 64;
    // the base in the middle of an area that holds the extent either way
    sa = alloc_src(c, 64'(2 * (z * szs + 256))) + 64'(z * szs + 128) +
        rng.range(0, 64'(DATA_BYTES - 1));
    da = alloc_dst(c, 64'(2 * (z * dzs + 256))) + 64'(z * dzs + 128) +
        rng.range(0, 64'(DATA_BYTES - 1));
    d = ut_desc::make_copy(
        sa,
        da,
        64'(x),
        y,
        z,
        rng.chance(
            50
        ) ? -sys : sys,
        rng.chance(
            50
        ) ? -szs : szs,
        rng.chance(
            50
        ) ? -dys : dys,
        rng.chance(
            50) ? -dzs : dzs
    );
    return d;
  endfunction

  // A latency-class copy on channel c: one aligned burst, or 1 byte to max_bursts bursts
  // at random offsets.
  local function ut_desc rand_lat(int c, int max_bursts, ut_rng rng);
    longint unsigned n;
    longint unsigned sa;
    longint unsigned da;
    if (max_bursts == 1 && rng.chance(60)) begin
      sa = (alloc_src(c, 2 * Bb) + Bb - 1) & ~(Bb - 1);
      da = (alloc_dst(c, 2 * Bb) + Bb - 1) & ~(Bb - 1);
      return ut_desc::make_copy(sa, da, Bb);
    end
    n = rng.range(1, 64'(max_bursts) * Bb);
    return ut_desc::make_copy(rand_side(c, 1'b0, n, rng), rand_side(c, 1'b1, n, rng), n);
  endfunction

  local function logic [1:0] rand_resp(ut_rng rng);
    case (rng.range(
        0, 2
    ))
      0:       return AXI_RESP_SLVERR;
      1:       return AXI_RESP_DECERR;
      default: return AXI_RESP_EXOKAY;
    endcase
  endfunction

  // Post copy d on channel c with random source bytes and, by chance, an error range on
  // one source byte (read) and one destination byte (write). The bench's expected image
  // keeps the earlier bytes of a write burst that the port does not commit.
  local task post_rand(input int c, input ut_desc d, input ut_rng rng);
    ut_exp_desc      e;
    ut_exp_wburst    x;
    longint unsigned a;
    fill_src(d, rng);
    if (rng.chance(ErrPct)) begin
      a = side_addr(d, 1'b0, rng.range(0, d.nbytes() - 1));
      env.mcfg.add_range(a, a, rand_resp(rng), 1'b1, 1'b0);
      n_rd_err++;
    end
    if (rng.chance(ErrPct)) begin
      a = side_addr(d, 1'b1, rng.range(0, d.nbytes() - 1));
      env.mcfg.add_range(a, a, rand_resp(rng), 1'b0, 1'b1);
      n_wr_err++;
    end
    post_copy(c, d, e);
    n_posted++;
    if (e.err != ERR_OK) n_err_rec[is_lat(c)]++;
    foreach (e.bursts[i]) begin
      x = e.bursts[i];
      if (x.committed()) continue;
      for (int k = 0; k < x.fill; k++) cp_dst_exp[x.byte_addr(env.mem, k)] = x.pre[k];
    end
  endtask

  local function int is_lat(int c);
    foreach (lat_ch[i]) if (lat_ch[i] == c) return 1;
    return 0;
  endfunction

  // ------------------------------------------------------------ actions
  // Records of the channels in list l so far.
  local function int records_of(int l[$]);
    int n;
    n = 0;
    foreach (l[i]) n += env.sw.cpl_cnt[l[i]];
    return n;
  endfunction

  // Wait until every channel of list l has the records of all its posted copies; ok = 0 on
  // timeout.
  local task wait_lane(input int l[$], input int timeout, output bit ok);
    longint unsigned t0;
    t0 = env.now();
    forever begin
      ok = 1'b1;
      foreach (l[i]) begin
        void'(env.sw.poll(l[i]));
        if (env.sw.cpl_cnt[l[i]] < env.sw.posted[l[i]]) ok = 1'b0;
      end
      if (ok || env.now() - t0 >= longint'(timeout)) return;
      env.wait_cycles(16);
    end
  endtask

  // A random running channel of list l other than skip, or -1.
  local function int pick(int l[$], int skip, ut_rng rng);
    int cands[$];
    foreach (l[i]) if (l[i] != skip && !stopped_ch[l[i]]) cands.push_back(l[i]);
    if (cands.size() == 0) return -1;
    return cands[rng.range(0, 64'(cands.size()-1))];
  endfunction

  // After the action on channel c has stopped it: drop what it no longer writes, reset its
  // ring (an abort; a drained channel is aborted from STOPPED) and start it again.
  local task restart(int c, bit was_drain);
    int n_cut;
    expect_stopped(c, 100000);
    // copies of the channel without a record: cut by the action
    n_cut = 0;
    foreach (cp_descs[i]) begin
      if (cp_descs[i].chan == c && !cp_descs[i].recorded && !cp_dropped.exists(
              desc_key(cp_descs[i])
          ))
        n_cut++;
    end
    n_cut_total += n_cut;
    ut_dv_report::info(
        $sformatf(
        "%s: ch%0d stopped (cycle %0d) with %0d copies without a record", name, c, env.now(), n_cut
        ));
    forget_copies(c);
    if (was_drain) begin
      env.flush_chan(c);
      env.sw.abort(c);
      expect_stopped(c, 40000);
    end
    restart_after_abort(c);
    stopped_ch[c] = 1'b0;
  endtask

  // One round: bulk copies, latency-class copies posted at random times, one action.
  local task round(int r, int act, ut_rng rng);
    ut_desc          d;
    int              target;
    int              c;
    bit              lat_lane;
    bit              is_drain;
    int              other_rec0;
    int              other_rec1;
    int              other      [$];
    int              k_act;
    longint unsigned n;
    bit              ok;
    string           what;
    string           lane;
    lat_lane = (act >= 2);
    is_drain = (act % 2 == 0);
    if (lat_lane) other = bulk_ch;
    else other = lat_ch;
    foreach (bulk_ch[i]) begin
      for (int k = 0; k < BulkPerRound; k++) post_rand(bulk_ch[i], rand_bulk(bulk_ch[i], rng), rng);
      env.sw.ring(bulk_ch[i]);
    end
    k_act  = int'(rng.range(2, LatPosts - 4));
    target = -1;
    for (int s = 0; s < LatPosts; s++) begin
      env.wait_cycles(int'(rng.range(20, 300)));
      if (s == k_act) begin
        if (lat_lane) target = pick(lat_ch, -1, rng);
        else target = pick(bulk_ch, -1, rng);
        // work in flight on the target: four latency-class copies of up to 4 bursts, or two
        // bulk copies of 16 to 64 bursts
        if (lat_lane) begin
          for (int k = 0; k < 4; k++) post_rand(target, rand_lat(target, 4, rng), rng);
        end else begin
          for (int k = 0; k < 2; k++) begin
            n = rng.range(16 * Bb, 64 * Bb);
            d = ut_desc::make_copy(rand_side(target, 1'b0, n, rng), rand_side(target, 1'b1, n, rng),
                                   n);
            post_rand(target, d, rng);
          end
        end
        env.sw.ring(target);
        env.wait_cycles(int'(rng.range(0, 100)));
        what = is_drain ? "drain" : "abort";
        lane = lat_lane ? "latency-class" : "bulk";
        ut_dv_report::info($sformatf(
                           "%s: round %0d: %s of ch%0d (%s lane) at cycle %0d",
                           name,
                           r,
                           what,
                           target,
                           lane,
                           env.now()
                           ));
        if (is_drain) env.sw.drain(target);
        else env.sw.abort(target);
        stopped_ch[target] = 1'b1;
      end
      c = pick(lat_ch, target, rng);
      if (c >= 0) begin
        post_rand(c, rand_lat(c, 1, rng), rng);
        env.sw.ring(c);
      end
    end
    // the other lane goes on while the target stops: more work for it, and all of its
    // records before the target is restarted
    foreach (other[i]) begin
      if (!lat_lane) begin
        post_rand(other[i], rand_lat(other[i], 2, rng), rng);
      end else begin
        post_rand(other[i], rand_bulk(other[i], rng), rng);
      end
      env.sw.ring(other[i]);
    end
    other_rec0 = records_of(other);
    wait_lane(other, 200000, ok);
    other_rec1 = records_of(other);
    ut_dv_report::info($sformatf(
                       {
                         "%s: round %0d: %0d records of the other lane while ch%0d was stopping ",
                         "or stopped (cycle %0d)"
                       },
                       name,
                       r,
                       other_rec1 - other_rec0,
                       target,
                       env.now()
                       ));
    void'(ut_dv_report::check(
        ok && other_rec1 > other_rec0,
        $sformatf(
            "%s: round %0d: the other lane did not complete its copies while ch%0d was stopped",
            name,
            r,
            target)
    ));
    restart(target, is_drain);
  endtask

  virtual task body();
    ut_rng rng;
    int    acts[4];
    int    j;
    int    t;
    bit    ok;
    rng                        = new(env.seed, 7373);
    env.mcfg.rd_latency        = 30;
    env.mcfg.rd_latency_jitter = 20;
    env.mcfg.reorder           = 1'b1;
    env.mcfg.interleave_pct    = 30;
    env.mcfg.interleave_other  = 1'b1;
    env.mcfg.wr_latency        = 40;
    env.mcfg.ar_stall_pct      = 10;
    env.mcfg.aw_stall_pct      = 10;
    env.mcfg.w_stall_pct       = 10;
    env.mcfg.b_gap_pct         = 10;
    if (NUM_CH == 2) begin
      lat_ch  = '{0};
      bulk_ch = '{1};
    end else begin
      lat_ch  = '{0, 1};
      bulk_ch = '{2, 3, 4};
    end
    foreach (lat_ch[i]) open_copy(lat_ch[i], 5, 1'b1, 0, 1, 1'b1);
    foreach (bulk_ch[i]) open_copy(bulk_ch[i], 5);
    // the order of the four actions, drawn from the seed
    acts = '{0, 1, 2, 3};
    for (int i = 3; i > 0; i--) begin
      j       = int'(rng.range(0, 64'(i)));
      t       = acts[i];
      acts[i] = acts[j];
      acts[j] = t;
    end
    for (int r = 0; r < Rounds; r++) begin
      round(r, acts[r], rng);
      env.wait_quiet(400000, ok);
      void'(ut_dv_report::check(
          ok, $sformatf("%s: round %0d: the expectations were not met", name, r)
      ));
    end
    ut_dv_report::info($sformatf(
                       {
                         "%s: %0d copies posted, %0d with a read error range, %0d with a write ",
                         "error range; a code predicted for %0d of the bulk lane and %0d of the ",
                         "latency-class lane; %0d copies cut by the drains and aborts"
                       },
                       name,
                       n_posted,
                       n_rd_err,
                       n_wr_err,
                       n_err_rec[0],
                       n_err_rec[1],
                       n_cut_total
                       ));
    void'(ut_dv_report::check(
        n_err_rec[0] > 0 && n_err_rec[1] > 0,
        $sformatf(
            "%s: no copy with a code in one of the lanes (%0d bulk, %0d latency class)",
            name,
            n_err_rec[0],
            n_err_rec[1])
    ));
    finish_copies(400000);
  endtask
endclass
