// ut_desc_fetch_walk: ring walkers and fetch issue of the descriptor fetcher.
// Per channel (flops): producer count (doorbell), fetch count, consume count, descriptors
// reserved by fetches in flight, descriptors still to discard, retry wait after an
// ownership miss or a read error, poll timer (also the read-error retry timer). Pipeline:
// request stage (cycle R: from the state and the doorbell of the same cycle, the channel's
// request and descriptor count n are registered), arbitration (cycle R+1: latency class
// first, round-robin; the grant reserves n prefetch entries and one fetch in flight and
// advances the fetch count), grant register (R+2: ARADDR = ring base + 64 x slot) and the
// AR register (visible in R+3). A doorbell visible in cycle 0 gives ARVALID in cycle 3. n is
// 1 to PREFETCH, limited by free prefetch entries, pending descriptors (or PREFETCH for a
// poll), the ring end and the 4 KB page. The last fetch in flight is kept for latency-class
// channels. A request is masked for a cycle after the channel's state changed under it.
// Completion events (cycle 1 of a descriptor) update the counts and start a rollback. A
// read-error wait ends at a doorbell, at the ERR_RETRY_TICKS-th timer tick, or when the
// channel does not accept (so that a resume from ERROR fetches again).
module ut_desc_fetch_walk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_fetch_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // configuration and control: ring_base, ring_size_log2, poll_en, lat_class and attr
    // verilator lint_off UNUSEDSIGNAL
    input  chan_cfg_t  [ NUM_CH-1:0]             regs_all_cfg,
    input  chan_cmd_t  [ NUM_CH-1:0]             ctl_all_cmd,
    // verilator lint_on UNUSEDSIGNAL
    // poll timer: interval not 0, interval - 1 in ticks, tick one cycle in 16
    input  logic                                 poll_on,
    input  logic       [TIMER_W-1:0]             poll_last,
    input  logic                                 tick,
    input  logic                                 regs_fetch_db_valid,
    input  doorbell_t                            regs_fetch_db,
    // prefetch store (descriptors stored per channel) and assembly (completion in
    // cycle 1, whose EOP bit is not read here; RLAST handshake)
    input  logic       [ NUM_CH-1:0][ OCC_W-1:0] store_walk_cnt,
    // verilator lint_off UNUSEDSIGNAL
    input  cmp_t                                 asm_walk_cmp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                 r_last_hs,
    // descriptor port read address
    output logic                                 fetch_dar_valid,
    input  logic                                 dar_ready,
    output axi_ax_t                              fetch_dar,
    // state: consume count, descriptors to discard, reserved by fetches in flight,
    // fetches in flight of all channels
    output logic       [ NUM_CH-1:0][PIDX_W-1:0] walk_cons,
    output logic       [ NUM_CH-1:0]             walk_discard,
    output logic       [ NUM_CH-1:0][ OCC_W-1:0] walk_res,
    output logic       [ INFL_W-1:0]             walk_inflight,
    // fetch grant of this cycle (counted in flight from now) and its channel
    output logic                                 walk_gnt_valid,
    output logic       [   CH_W-1:0]             walk_gnt_chan,
    // events
    output logic       [ NUM_CH-1:0]             walk_own_miss,
    output logic                                 walk_err_valid,
    output err_event_t                           walk_err
);

  // ---------------------------------------------------------------- constants
  localparam logic [OCC_W-1:0] PF_MAX = OCC_W'(PREFETCH);
  localparam logic [INFL_W-1:0] BULK_MAX = INFL_W'(FETCH_INFLIGHT - 1);
  localparam logic [INFL_W-1:0] LAT_MAX = INFL_W'(FETCH_INFLIGHT);
  localparam int LEN_SHIFT = $clog2(DESC_BEATS);
  localparam logic [TIMER_W-1:0] RETRY_LAST = TIMER_W'(ERR_RETRY_TICKS - 1);

  if ((1 << LEN_SHIFT) != DESC_BEATS || PREFETCH * DESC_BEATS > 256) begin : g_chk_len
    $fatal(1, "ut_desc_fetch_walk: a fetch must fit one AXI burst of whole descriptors");
  end
  if (FETCH_INFLIGHT < 2) begin : g_chk_inflight
    $fatal(1, "ut_desc_fetch_walk: one fetch in flight is reserved for the latency class");
  end
  if (ERR_RETRY_TICKS < 1 || ERR_RETRY_TICKS > (1 << TIMER_W)) begin : g_chk_retry
    $fatal(1, "ut_desc_fetch_walk: the read-error retry interval must fit the poll timer");
  end

  // Smaller of two entry counts.
  function automatic logic [OCC_W-1:0] occ_min(logic [OCC_W-1:0] a, logic [OCC_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // Remaining entries (0 means 1 left) clamped to PREFETCH.
  function automatic logic [OCC_W-1:0] left_clamp(logic [PIDX_W-1:0] rem);
    return (rem >= PIDX_W'(PREFETCH - 1)) ? PF_MAX : OCC_W'(rem + PIDX_W'(1));
  endfunction

  // ---------------------------------------------------------------- shared decode
  logic                   db_valid;
  logic      [  CH_W-1:0] db_chan;
  logic      [PIDX_W-1:0] db_prod;
  logic                   cmp_valid;
  logic      [  CH_W-1:0] cmp_chan;
  cmp_kind_e              cmp_kind;

  assign db_valid  = regs_fetch_db_valid;
  assign db_chan   = regs_fetch_db.chan;
  assign db_prod   = regs_fetch_db.prod_idx;
  assign cmp_valid = asm_walk_cmp.valid;
  assign cmp_chan  = asm_walk_cmp.chan;
  assign cmp_kind  = asm_walk_cmp.kind;

  // ---------------------------------------------------------------- arbitration signals
  logic [NUM_CH-1:0]             req_q;  // registered request of channel c
  logic [NUM_CH-1:0][ OCC_W-1:0] n_q;  // its descriptor count
  logic [NUM_CH-1:0]             stale_q;  // request computed before a state change
  logic [NUM_CH-1:0]             elig;
  logic [NUM_CH-1:0]             lat_member;
  logic [NUM_CH-1:0]             grant;  // one-hot
  logic [  CH_W-1:0]             grant_idx;
  logic                          grant_valid;
  logic                          fire;  // a grant is taken this cycle
  logic [NUM_CH-1:0][PIDX_W-1:0] fetch_q;
  logic [NUM_CH-1:0][PIDX_W-1:0] cons_q;
  logic [NUM_CH-1:0][ OCC_W-1:0] res_q;
  logic [NUM_CH-1:0]             rollback;  // completion event MISS or RERR of c
  logic [NUM_CH-1:0]             wait_err;  // c waits after a read error
  logic [INFL_W-1:0]             infl_q;
  logic                          gnt_valid_q;

  // ---------------------------------------------------------------- per channel
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    // ------------------------------------------------ state
    logic [ PIDX_W-1:0] prod_q;
    logic [ PIDX_W-1:0] fetch_cq;
    logic [ PIDX_W-1:0] cons_cq;
    logic [  OCC_W-1:0] res_cq;
    logic               req_cq;
    logic [  OCC_W-1:0] n_cq;
    logic               stale_cq;
    logic               rollback_c;
    logic [  OCC_W-1:0] disc_q;
    logic               wait_own_q;  // ownership miss: wait for a doorbell or a poll
    logic               wait_err_q;  // read error: wait for a doorbell or the retry timer
    logic               db_seen_q;  // doorbell since the oldest fetch in flight
    logic               poll_due_q;
    logic [TIMER_W-1:0] poll_cnt_q;

    logic [ PIDX_W-1:0] prod_d;
    logic [ PIDX_W-1:0] fetch_d;
    logic [ PIDX_W-1:0] cons_d;
    logic [  OCC_W-1:0] res_d;
    logic [  OCC_W-1:0] disc_d;
    logic               wait_own_d;
    logic               wait_err_d;
    logic               db_seen_d;
    logic               poll_due_d;
    logic [TIMER_W-1:0] poll_cnt_d;
    logic               req_d;
    logic [  OCC_W-1:0] n_d;
    logic               stale_d;

    // ------------------------------------------------ events of this cycle
    logic               db_hit;
    logic               cmp_hit;
    logic               keep;
    logic               miss;
    logic               rerr;
    logic               discard;
    logic               gnt;
    logic               reset_ring;
    logic               drain;
    logic               poll_run;
    logic               poll_expire;
    logic               err_run;  // read-error wait of a channel that accepts: timer runs
    logic               err_expire;  // the wait's ERR_RETRY_TICKS-th tick: retry

    always_comb begin
      db_hit = db_valid && (db_chan == CH_W'(c));
      cmp_hit = cmp_valid && (cmp_chan == CH_W'(c));
      keep = cmp_hit && (cmp_kind == CMP_KEEP);
      miss = cmp_hit && (cmp_kind == CMP_MISS);
      rerr = cmp_hit && (cmp_kind == CMP_RERR);
      discard = cmp_hit && (cmp_kind == CMP_DISCARD);
      gnt = fire && grant[c];
      reset_ring = ctl_all_cmd[c].ring_reset;
      drain = ctl_all_cmd[c].drain;
      rollback_c = miss || rerr;
      poll_run    = poll_on && regs_all_cfg[c].poll_en && ctl_all_cmd[c].accept
                 && !poll_due_q && !wait_err_q;
      poll_expire = poll_run && tick && (poll_cnt_q == poll_last);
      err_run = wait_err_q && ctl_all_cmd[c].accept;
      err_expire = err_run && tick && (poll_cnt_q == RETRY_LAST);
    end

    // ------------------------------------------------ request stage
    logic [     PIDX_W-1:0] prod_v;  // producer count including this cycle's doorbell
    logic [     PIDX_W-1:0] pend;
    logic [     PIDX_W-1:0] mask;
    logic [PAGE_DESC_W-1:0] slot_low;  // ring slot of the fetch count, low bits
    logic                   pend_ok;  // 1 to ring-size descriptors pending
    logic [      OCC_W-1:0] pend_n;
    logic [      OCC_W-1:0] end_n;  // descriptors to the ring end
    logic [PAGE_DESC_W-1:0] page_pos;
    logic [PAGE_DESC_W-1:0] page_rem;  // descriptors after this one in its 4 KB page
    logic [      OCC_W-1:0] page_n;  // descriptors to the 4 KB boundary
    logic [      OCC_W-1:0] free_n;  // prefetch entries neither stored nor reserved
    logic [      OCC_W-1:0] lim_n;
    logic                   want;

    always_comb begin
      prod_v   = db_hit ? db_prod : prod_q;
      mask     = ring_mask(regs_all_cfg[c].ring_size_log2);
      pend     = prod_v - fetch_q[c];
      pend_ok  = (pend != '0) && (((pend & ~mask) == '0) || (pend == mask + PIDX_W'(1)));
      pend_n   = left_clamp(pend - PIDX_W'(1));
      end_n    = left_clamp(~fetch_q[c] & mask);
      slot_low = PAGE_DESC_W'(fetch_q[c] & mask);
      page_pos = regs_all_cfg[c].ring_base[PAGE_SHIFT-1:DESC_SHIFT] + slot_low;
      page_rem = ~page_pos;
      page_n   = left_clamp(PIDX_W'(page_rem));
      free_n   = PF_MAX - store_walk_cnt[c] - res_q[c];
    end

    always_comb begin
      want = (!(wait_own_q && !db_hit) && pend_ok) || poll_due_q;
      lim_n = pend_ok ? pend_n : PF_MAX;
      n_d = occ_min(occ_min(free_n, lim_n), occ_min(end_n, page_n));
      req_d = want && (n_d != '0) && ctl_all_cmd[c].accept && !drain && !reset_ring
           && !(wait_err_q && !db_hit);
      // A grant or a rollback changes the fetch count and the reservations after req_d
      // was computed from them: the registered request is not used in the next cycle.
      stale_d = gnt || rollback_c || drain || reset_ring;
    end

    // ------------------------------------------------ counts
    always_comb begin
      prod_d = reset_ring ? '0 : prod_v;
      cons_d = reset_ring ? '0 : (cons_q[c] + PIDX_W'(keep));
      if (reset_ring) begin
        fetch_d = '0;
      end else if (drain) begin
        fetch_d = cons_d;
      end else if (rollback_c) begin
        fetch_d = cons_q[c];
      end else if (gnt) begin
        fetch_d = fetch_q[c] + PIDX_W'(n_q[c]);
      end else begin
        fetch_d = fetch_q[c];
      end
    end

    // Reservations are returned one per descriptor as it arrives, kept or not; after a
    // rollback or during a drain every descriptor still in flight is to be discarded.
    always_comb begin
      res_d = res_q[c] + (gnt ? n_q[c] : '0) - OCC_W'(cmp_hit);
      if (reset_ring || drain) begin
        disc_d = res_q[c] - OCC_W'(cmp_hit);
      end else if (rollback_c) begin
        disc_d = res_q[c] - OCC_W'(1);
      end else if (discard && (disc_q != '0)) begin
        disc_d = disc_q - OCC_W'(1);
      end else begin
        disc_d = disc_q;
      end
    end

    // ------------------------------------------------ retry state
    // A miss re-arms at once when a doorbell came after the oldest fetch in flight was
    // issued, so that a doorbell racing the fetch it announces is not lost. A read error
    // waits for a doorbell or the retry timer; a channel that does not accept (error-halt,
    // halt, drain) ends the wait, so that its next start fetches the failing slot again.
    always_comb begin
      if (reset_ring) begin
        wait_own_d = 1'b0;
        wait_err_d = 1'b0;
        db_seen_d  = 1'b0;
      end else begin
        if (miss) begin
          wait_own_d = !(db_seen_q || db_hit);
        end else if (db_hit || gnt) begin
          wait_own_d = 1'b0;
        end else begin
          wait_own_d = wait_own_q;
        end
        if (rerr) begin
          wait_err_d = 1'b1;
        end else if (db_hit || err_expire || !ctl_all_cmd[c].accept) begin
          wait_err_d = 1'b0;
        end else begin
          wait_err_d = wait_err_q;
        end
        if (miss || (gnt && (res_q[c] == '0))) begin
          db_seen_d = 1'b0;
        end else if (db_hit) begin
          db_seen_d = 1'b1;
        end else begin
          db_seen_d = db_seen_q;
        end
      end
    end

    // ------------------------------------------------ poll timer
    // Counts ticks from the channel's last fetch; a due poll fetches once and trusts the
    // PHASE bit. During a read-error wait it counts ticks from the error instead (the poll
    // is held), whatever the poll settings.
    always_comb begin
      if (reset_ring || gnt) begin
        poll_due_d = 1'b0;
      end else if (poll_expire) begin
        poll_due_d = 1'b1;
      end else begin
        poll_due_d = poll_due_q;
      end
      if (reset_ring || gnt || rerr || !(poll_run || err_run) || poll_expire || err_expire) begin
        poll_cnt_d = '0;
      end else if (tick) begin
        poll_cnt_d = poll_cnt_q + TIMER_W'(1);
      end else begin
        poll_cnt_d = poll_cnt_q;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prod_q     <= '0;
        fetch_cq   <= '0;
        cons_cq    <= '0;
        res_cq     <= '0;
        disc_q     <= '0;
        wait_own_q <= 1'b0;
        wait_err_q <= 1'b0;
        db_seen_q  <= 1'b0;
        poll_due_q <= 1'b0;
        poll_cnt_q <= '0;
        req_cq     <= 1'b0;
        n_cq       <= '0;
        stale_cq   <= 1'b0;
      end else begin
        prod_q     <= prod_d;
        fetch_cq   <= fetch_d;
        cons_cq    <= cons_d;
        res_cq     <= res_d;
        disc_q     <= disc_d;
        wait_own_q <= wait_own_d;
        wait_err_q <= wait_err_d;
        db_seen_q  <= db_seen_d;
        poll_due_q <= poll_due_d;
        poll_cnt_q <= poll_cnt_d;
        req_cq     <= req_d;
        n_cq       <= n_d;
        stale_cq   <= stale_d;
      end
    end

    assign fetch_q[c]      = fetch_cq;
    assign cons_q[c]       = cons_cq;
    assign res_q[c]        = res_cq;
    assign req_q[c]        = req_cq;
    assign n_q[c]          = n_cq;
    assign stale_q[c]      = stale_cq;
    assign rollback[c]     = rollback_c;
    assign wait_err[c]     = wait_err_q;
    assign walk_discard[c] = (disc_q != '0);
  end

  assign walk_cons = cons_q;
  assign walk_res  = res_q;

  // ---------------------------------------------------------------- arbitration
  logic bulk_ok;
  logic lat_ok;

  always_comb begin
    bulk_ok = (infl_q < BULK_MAX);
    lat_ok  = (infl_q < LAT_MAX);
    for (int c = 0; c < NUM_CH; c++) begin
      lat_member[c] = regs_all_cfg[c].lat_class;
      elig[c]       = req_q[c] && !stale_q[c] && !rollback[c] && !gnt_valid_q
                   && ctl_all_cmd[c].accept && !ctl_all_cmd[c].drain
                   && (lat_member[c] ? lat_ok : bulk_ok);
    end
  end

  ut_desc_fetch_arb #(
      .N(NUM_CH)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (elig),
      .lat        (lat_member),
      .advance    (grant_valid),
      .grant_valid(grant_valid),
      .grant      (grant),
      .grant_idx  (grant_idx)
  );

  assign fire = grant_valid;

  // ---------------------------------------------------------------- fetches in flight
  // Counted from the grant to the RLAST handshake of the fetch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      infl_q <= '0;
    end else begin
      infl_q <= infl_q + INFL_W'(fire) - INFL_W'(r_last_hs);
    end
  end

  assign walk_inflight  = infl_q;
  assign walk_gnt_valid = fire;
  assign walk_gnt_chan  = grant_idx;

  // ---------------------------------------------------------------- grant register
  logic              ar_free;
  logic [  CH_W-1:0] gnt_chan_q;
  logic [ OCC_W-1:0] gnt_n_q;
  logic [ IDX_W-1:0] gnt_slot_q;
  logic [ADDR_W-1:0] gnt_base_q;

  assign ar_free = !fetch_dar_valid || dar_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_valid_q <= 1'b0;
    end else if (fire) begin
      gnt_valid_q <= 1'b1;
    end else if (ar_free) begin
      gnt_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      gnt_chan_q <= grant_idx;
      gnt_n_q    <= n_q[grant_idx];
      gnt_slot_q <= IDX_W'(fetch_q[grant_idx] & ring_mask(regs_all_cfg[grant_idx].ring_size_log2));
      gnt_base_q <= regs_all_cfg[grant_idx].ring_base;
    end
  end

  // ---------------------------------------------------------------- AR register
  logic    ar_valid_q;
  axi_ax_t ar_d;
  axi_ax_t ar_q;
  logic    ar_load;

  assign ar_load = gnt_valid_q && ar_free;

  always_comb begin
    ar_d       = '0;
    ar_d.id    = AXI_ID_W'(gnt_chan_q);
    ar_d.addr  = gnt_base_q + (ADDR_W'(gnt_slot_q) << DESC_SHIFT);
    ar_d.len   = 8'((9'(gnt_n_q) << LEN_SHIFT) - 9'd1);
    ar_d.size  = AXI_SIZE_DESC;
    ar_d.burst = AXI_BURST_INCR;
    ar_d.lock  = 1'b0;
    ar_d.cache = regs_all_cfg[gnt_chan_q].attr.cache;
    ar_d.prot  = regs_all_cfg[gnt_chan_q].attr.prot;
    ar_d.qos   = regs_all_cfg[gnt_chan_q].attr.qos;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (dar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) ar_q <= ar_d;
  end

  assign fetch_dar_valid = ar_valid_q;
  assign fetch_dar       = ar_q;

  // ---------------------------------------------------------------- events
  logic       [NUM_CH-1:0] own_miss_q;
  logic                    err_valid_q;
  err_event_t              err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_miss_q  <= '0;
      err_valid_q <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        own_miss_q[c] <= cmp_valid && (cmp_chan == CH_W'(c)) && (cmp_kind == CMP_MISS);
      end
      err_valid_q <= cmp_valid && (cmp_kind == CMP_RERR);
    end
  end

  always_ff @(posedge clk) begin
    if (cmp_valid && (cmp_kind == CMP_RERR)) begin
      err_q.chan  <= cmp_chan;
      err_q.code  <= asm_walk_cmp.rerr;
      err_q.index <= asm_walk_cmp.index;
    end
  end

  assign walk_own_miss  = own_miss_q;
  assign walk_err_valid = err_valid_q;
  assign walk_err       = err_q;

endmodule
