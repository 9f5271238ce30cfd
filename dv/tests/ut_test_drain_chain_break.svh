// drain_chain_break: a drain ends a chain break whose EOP descriptor it consumed, and keeps
// one whose EOP descriptor it did not (specification: fetcher, "Prefetch store and offers",
// chain breaks: "Every descriptor of the broken chain, up to and including its EOP
// descriptor, also when fetched later, is offered with that code in place of its own; the
// break ends when that EOP descriptor is accepted. A drain keeps the break (the descriptors
// it drops are fetched again after the next start and still belong to the broken chain)";
// fetcher, "Drain, halt, abort": "the channel's store is emptied (its descriptors count as
// consumed, no records), the fetch count is set to the consume count"; registers, CTRL,
// CHAIN_TIMEOUT, FETCH_IDX, CPL_IDX, ERR_LOG; channel controller, DRAINING from any state
// but ABORTING). A stored descriptor that a drain consumes is never fetched again, so once
// the broken chain's EOP descriptor is in the store the drain ends that chain: the next
// packet posted after the restart is an unrelated chain and is sent with its own code.
// Channel 0 MM2S, ring of 16, CONT_ON_ERR = 0, data-port read latency 20. Four cases, each
// on a fresh ring (the channel is aborted between cases, which ends any break):
// - keep: CHAIN_TIMEOUT = 1 tick. TREADY low; A (SOP = EOP = 1, 64 KiB) and B0 (SOP = 1,
//   EOP = 0), DOORBELL 2. A holds the read context (its reads stop at the landing credits),
//   B0 waits in the store, the chain is broken (CNT_CHAIN_STALL + 1), FETCH_IDX 2. DRAIN,
//   TREADY high, STOPPED, FETCH_IDX 2, CPL_IDX 0. Then B1 (SOP = 0, EOP = 1), DOORBELL 3,
//   RUN: B1 belongs to the broken chain and completes with CHAIN_TIMEOUT, 0 bytes, no data
//   read and no egress beat; the channel error-halts (ERROR, ERR_LOG CHAIN_TIMEOUT at B1's
//   slot). After the clears and RUN, C (SOP = EOP = 1) is sent and completes OK.
// - timeout: as keep up to the break, then B1 (SOP = 0, EOP = 1), DOORBELL 3, FETCH_IDX 3
//   (B1 in the store), A still in the read context; DRAIN, STOPPED, FETCH_IDX 3, CPL_IDX 0.
//   Then C (SOP = EOP = 1), DOORBELL 4, RUN.
// - length: CHAIN_TIMEOUT off. TREADY low; k = CPL_DEPTH - PREFETCH + 1 packets of one
//   descriptor each, then one chain of PREFETCH + 1 descriptors, one DOORBELL. The k packets
//   are read and their records wait for their egress (records leave in queue order), so
//   the sequencer's completion room (CPL_DEPTH entries) lets it accept only PREFETCH - 1
//   descriptors of the chain: the store was full of the open chain (CHAIN_LENGTH), and its
//   last stored descriptor and its EOP descriptor stay in the store (FETCH_IDX
//   k + PREFETCH + 1, no record). DRAIN, STOPPED; then C, DOORBELL, RUN.
// - error: CHAIN_TIMEOUT = 1 tick. As timeout up to the break; then the descriptor port
//   holds ARREADY low, B1 (SOP = 0, EOP = 1) is posted and DOORBELL 3 rung (its fetch waits
//   on the port); TREADY high: A completes OK and B0 with CHAIN_TIMEOUT, 0 bytes, and the
//   channel error-halts; ARREADY is released, B1's fetch completes into the store of the
//   channel in ERROR (STOPPED, FETCH_IDX 3, no record of B1). DRAIN from ERROR, STOPPED;
//   ERR_LOG and IRQ_STATUS cleared; then C, DOORBELL 4, RUN.
// In timeout, length and error, C must transfer its bytes (egress scoreboard against the
// model), complete with an OK record of all its bytes at its ring slot, and leave the
// channel RUNNING with ERR_LOG.VALID 0. The records the completion ring holds are printed
// at the end of each case. Expected records are the model's; for the chain broken by the
// timeout the code and byte count are the specification's (CHAIN_TIMEOUT, 0 bytes, no
// data), the model predicting CHAIN_LENGTH itself.
class ut_test_drain_chain_break extends ut_test_base;
  localparam int Ch = 0;
  localparam int RingLog2 = 4;
  localparam longint unsigned BigLen = 64'h1_0000;  // A: 64 KiB
  localparam int WaitCycles = 40000;

  function new(ut_env env);
    super.new(env, "drain_chain_break");
    watchdog_cycles = 400000;
  endfunction

  // The specification's result for a descriptor of a chain broken with code.
  local function void broken(ut_exp_desc e, err_e code);
    e.err       = code;
    e.rec_bytes = 0;
    e.crc_valid = 1'b0;
    e.crc       = '0;
    e.data.delete();
  endfunction

  // The packet of the broken chain closed by e is not sent: forget it.
  local function void forget_pkt(ut_exp_desc e);
    int idx;
    idx = -1;
    foreach (env.model.ch[Ch].pkt_q[i]) if (env.model.ch[Ch].pkt_q[i] == e.pkt) idx = i;
    if (idx >= 0) env.model.ch[Ch].pkt_q.delete(idx);
    if (e.pkt != null) e.pkt.data.delete();
  endfunction

  // A fresh ring on the stopped channel, CONT_ON_ERR = 0, and RUN.
  local task fresh_chan(int chain_timeout);
    env.sw.wr(REG_CHAIN_TIMEOUT, 32'(chain_timeout));
    env.sw.wr(env.sw.ch_reg(Ch, CH_ERR_LOG), 32'h1 << ERR_LOG_VALID);
    env.sw.wr(env.sw.ch_reg(Ch, CH_IRQ_STATUS), 32'h3);
    env.flush_chan(Ch);
    env.sw.setup_chan(Ch, RingLog2, 1'b0);
    env.mon.clear();
    env.sink.set_always();
    env.dcfg.ar_stall_pct = 0;
    env.sw.start(Ch);
  endtask

  // End of a case: abort (ring reset, break state cleared), forget the expectations.
  local task end_case();
    env.sink.set_always();
    env.dcfg.ar_stall_pct = 0;
    env.sw.abort(Ch);
    expect_stopped(Ch);
    expect_no_open_packet(Ch);
    env.flush_chan(Ch);
  endtask

  local task rd_reg(input logic [7:0] off, output int v);
    logic [31:0] r;
    env.sw.rd(env.sw.ch_reg(Ch, off), r);
    v = int'(r);
  endtask

  // Poll a channel register until it reads v; returns the last value read.
  local task wait_reg(input logic [7:0] off, input int v, input int timeout, output int got);
    longint unsigned t0;
    t0 = env.now();
    forever begin
      rd_reg(off, got);
      if (got == v || env.now() - t0 >= longint'(timeout)) return;
      env.wait_cycles(8);
    end
  endtask

  static function string code_name(bit [3:0] v);
    err_e e;
    e = err_e'(v);
    return e.name();
  endfunction

  // The record at ring slot s of the completion ring, as the memory holds it.
  local function ut_cpl_rec rec_at(int s);
    ut_cpl_rec       r;
    byte unsigned    b [16];
    longint unsigned a;
    a = env.sw.cpl_base[Ch] + 64'(16 * s);
    for (int i = 0; i < 16; i++) b[i] = env.mem.read_byte(a + 64'(i));
    r = new();
    r.from_bytes(b);
    return r;
  endfunction

  // Print every record written in the completion ring (first lap: PHASE 1).
  local function void dump_records(string what);
    ut_cpl_rec r;
    int        n;
    n = 0;
    for (int s = 0; s < (1 << RingLog2); s++) begin
      r = rec_at(s);
      if (!r.phase) continue;
      n++;
      ut_dv_report::info(
          $sformatf("%s: %s: slot %0d %s (code %s)", name, what, s, r.sprint(), code_name(r.err)));
    end
    if (n == 0) ut_dv_report::info($sformatf("%s: %s: no record in the ring", name, what));
  endfunction

  // Wait until expectation e has its record; 0 on timeout.
  local task wait_rec(input ut_exp_desc e, input int timeout, output bit ok);
    longint unsigned t0;
    t0 = env.now();
    while (!e.recorded && env.now() - t0 < longint'(timeout)) env.wait_cycles(1);
    ok = e.recorded;
  endtask

  // TREADY low; A (64 KiB, SOP = EOP = 1) and B0 (SOP = 1, EOP = 0) posted and rung; wait
  // for the timeout break of B's chain while A holds the read context.
  local task a_b0_broken(string what, output ut_exp_desc ea, output ut_exp_desc eb0);
    int v;
    int stall0;
    rd_reg(CH_CNT_CHAIN_STALL, stall0);
    env.sink.hold_low(0);
    post1e(Ch, data_base(Ch) + 64'h10_0005, BigLen, 1'b1, 1'b1, 1'b0, ea);
    post1e(Ch, data_base(Ch) + 64'h20_0003, 64'(BURST_BYTES + 3), 1'b1, 1'b0, 1'b0, eb0);
    broken(eb0, ERR_CHAIN_TIMEOUT);
    env.model.ch[Ch].open_pkt.data.delete();
    env.sw.ring(Ch);
    wait_reg(CH_CNT_CHAIN_STALL, stall0 + 1, 2000, v);
    void'(ut_dv_report::check(
        v == stall0 + 1,
        $sformatf(
            "%s: %s: CNT_CHAIN_STALL counted %0d stalls, expected 1 (B's chain broken)",
            name,
            what,
            v - stall0)
    ));
    ut_dv_report::info(
        $sformatf("%s: %s: B's chain broken (CNT_CHAIN_STALL) by cycle %0d", name, what, env.now()
        ));
    wait_reg(CH_FETCH_IDX, 2, 2000, v);
    void'(ut_dv_report::check(
        v == 2, $sformatf("%s: %s: FETCH_IDX %0d before the drain, expected 2", name, what, v)
    ));
  endtask

  // B1 (SOP = 0, EOP = 1) of the broken chain posted; returns its expectation.
  local task post_b1(output ut_exp_desc eb1);
    post1e(Ch, data_base(Ch) + 64'h21_0001, 64'(2 * DATA_BYTES + 7), 1'b0, 1'b1, 1'b0, eb1);
    broken(eb1, ERR_CHAIN_TIMEOUT);
    forget_pkt(eb1);
  endtask

  // A is still in the read context: not all its bursts read, no record.
  local function void a_in_context(string what, ut_exp_desc ea);
    void'(ut_dv_report::check(
        !ea.recorded && env.mon.data_ar[Ch].size() < int'(BigLen / BURST_BYTES),
        $sformatf(
            "%s: %s: A no longer in the read context at the drain (%0d bursts read, recorded %0d)",
            name,
            what,
            env.mon.data_ar[Ch].size(),
            ea.recorded)
    ));
  endfunction

  // DRAIN, TREADY high, STOPPED; the drained descriptors have no record; FETCH_IDX and
  // CPL_IDX as expected; the expectations forgotten; software counts the drained
  // descriptors as done.
  local task drain_to_stopped(string what, int fetch_idx, int cpl_idx);
    int              recs0;
    int              v;
    longint unsigned t0;
    recs0 = env.cpl_sb.records[Ch];
    t0    = env.now();
    env.sw.drain(Ch);
    env.sink.set_always();
    expect_stopped(Ch);
    ut_dv_report::info(
        $sformatf(
        "%s: %s: DRAIN written at cycle %0d, STOPPED read at cycle %0d", name, what, t0, env.now()
        ));
    env.wait_cycles(50);
    expect_no_open_packet(Ch);
    void'(ut_dv_report::check(
        env.cpl_sb.records[Ch] == recs0,
        $sformatf(
            "%s: %s: %0d records written by the drain", name, what, env.cpl_sb.records[Ch] - recs0)
    ));
    rd_reg(CH_FETCH_IDX, v);
    void'(ut_dv_report::check(
        v == fetch_idx,
        $sformatf(
            "%s: %s: FETCH_IDX %0d after the drain, expected %0d", name, what, v, fetch_idx)
    ));
    rd_reg(CH_CPL_IDX, v);
    void'(ut_dv_report::check(
        v == cpl_idx,
        $sformatf(
            "%s: %s: CPL_IDX %0d after the drain, expected %0d", name, what, v, cpl_idx)
    ));
    env.flush_chan(Ch);
    env.sw.cpl_cnt[Ch] = env.sw.prod[Ch];
  endtask

  // C (SOP = EOP = 1) posted, DOORBELL, RUN: its bytes on egress, an OK record of all its
  // bytes at its slot, the channel RUNNING, ERR_LOG.VALID 0.
  local task run_c(string what);
    ut_exp_desc             ec;
    ut_cpl_rec              r;
    chan_state_e            st;
    bit                     stopped;
    bit                     busy;
    bit                     ok;
    int                     pkts0;
    int                     beats0;
    longint unsigned        len;
    longint unsigned        t0;
    longint unsigned        t_rec;
    logic            [31:0] log_v;
    string                  got;
    string                  written;
    len = 64'(3 * BURST_BYTES + 11);
    post1e(Ch, data_base(Ch) + 64'h30_0003, len, 1'b1, 1'b1, 1'b0, ec);
    pkts0  = env.eg_sb.pkts_ok[Ch];
    beats0 = env.sink.beats;
    env.sw.ring(Ch);
    t0 = env.now();
    env.sw.start(Ch);
    wait_rec(ec, WaitCycles, ok);
    t_rec = env.now();
    env.wait_cycles(50);
    r = rec_at(ec.index);
    if (ok) got = "recorded";
    else got = "not recorded";
    if (r.phase) written = "written";
    else written = "not written";
    env.sw.status(Ch, st, stopped, busy);
    env.sw.rd(env.sw.ch_reg(Ch, CH_ERR_LOG), log_v);
    ut_dv_report::info($sformatf(
                       {
                         "%s: %s: C (slot %0d, %0d bytes) %s %0d cycles after the RUN write ",
                         "began (cycle %0d): code %s, %0d bytes, EOP %0d; %0d egress packets, ",
                         "%0d beats; state %s; ERR_LOG 0x%08h"
                       },
                       name,
                       what,
                       ec.index,
                       len,
                       got,
                       t_rec - t0,
                       t0,
                       code_name(
                           r.err
                       ),
                       r.bytes,
                       r.eop,
                       env.eg_sb.pkts_ok[Ch] - pkts0,
                       env.sink.beats - beats0,
                       st.name(),
                       log_v
                       ));
    dump_records(what);
    ok = ut_dv_report::check(
        ok && r.phase && r.err == 4'(ERR_OK) && r.bytes == len &&
            env.eg_sb.pkts_ok[Ch] == pkts0 + 1 && st == ST_RUNNING && !log_v[ERR_LOG_VALID],
        $sformatf(
            {
              "%s: %s: C after the drain and restart: record %s, code %s, %0d bytes ",
              "(expected OK, %0d), %0d packets sent (expected 1), state %s (expected RUNNING), ",
              "ERR_LOG 0x%08h (expected VALID 0)"
            },
            name,
            what,
            written,
            code_name(
                r.err
            ),
            r.bytes,
            len,
            env.eg_sb.pkts_ok[Ch] - pkts0,
            st.name(),
            log_v)
    );
    if (ok) begin
      env.wait_quiet(WaitCycles, ok);
      void'(ut_dv_report::check(ok, $sformatf("%s: %s: expectations not met", name, what)));
    end
  endtask

  // keep: the EOP descriptor is posted after the drain and the restart.
  local task case_keep();
    string             what;
    ut_exp_desc        ea;
    ut_exp_desc        eb0;
    ut_exp_desc        eb1;
    ut_cpl_rec         r;
    bit                ok;
    int                beats0;
    int                idx1;
    logic       [31:0] log_v;
    what = "keep";
    fresh_chan(1);
    a_b0_broken(what, ea, eb0);
    a_in_context(what, ea);
    drain_to_stopped(what, 2, 0);
    // B0 was consumed with EOP = 0: the chain is open
    env.model.ch[Ch].chain_open = 1'b1;
    post_b1(eb1);
    idx1   = eb1.index;
    beats0 = env.sink.beats;
    env.mon.clear();
    env.sw.ring(Ch);
    env.sw.start(Ch);
    wait_rec(eb1, WaitCycles, ok);
    wait_chan_state(Ch, ST_ERROR, 4000, ok);
    env.wait_cycles(20);
    r = rec_at(idx1);
    env.sw.rd(env.sw.ch_reg(Ch, CH_ERR_LOG), log_v);
    dump_records({what, ", B1"});
    void'(ut_dv_report::check(
        eb1.recorded && r.phase && r.err == 4'(ERR_CHAIN_TIMEOUT) && r.bytes == 0 && ars_of(
            Ch, eb1
        ) == 0 && env.sink.beats == beats0 && ok &&
            log_v == ((32'(idx1) << 16) | (32'h1 << ERR_LOG_VALID) | 32'(ERR_CHAIN_TIMEOUT)),
        $sformatf(
            {
              "%s: %s: B1 fetched after the drain: record %0d code %s %0d bytes (expected ",
              "CHAIN_TIMEOUT, 0), %0d data reads, %0d egress beats, ERROR %0d, ERR_LOG 0x%08h"
            },
            name,
            what,
            eb1.recorded,
            code_name(
                r.err
            ),
            r.bytes,
            ars_of(
                Ch, eb1
            ),
            env.sink.beats - beats0,
            ok,
            log_v)
    ));
    // the break ended with B1: resume from ERROR
    expect_stopped(Ch);
    env.sw.wr(env.sw.ch_reg(Ch, CH_ERR_LOG), 32'h1 << ERR_LOG_VALID);
    env.sw.wr(env.sw.ch_reg(Ch, CH_IRQ_STATUS), 32'h3);
    run_c({what, ", after B1"});
    end_case();
  endtask

  // timeout: the EOP descriptor of the chain broken by the timeout is in the store.
  local task case_timeout();
    string      what;
    ut_exp_desc ea;
    ut_exp_desc eb0;
    ut_exp_desc eb1;
    int         v;
    what = "timeout";
    fresh_chan(1);
    a_b0_broken(what, ea, eb0);
    post_b1(eb1);
    env.sw.ring(Ch);
    wait_reg(CH_FETCH_IDX, 3, 2000, v);
    void'(ut_dv_report::check(
        v == 3, $sformatf("%s: %s: FETCH_IDX %0d before the drain, expected 3", name, what, v)
    ));
    a_in_context(what, ea);
    drain_to_stopped(what, 3, 0);
    run_c(what);
    end_case();
  endtask

  // length: the store was full of one open chain; its EOP descriptor is in the store.
  local task case_length();
    string           what;
    ut_exp_desc      e;
    int              k;
    int              n;
    int              v;
    int              stall;
    longint unsigned addrs [$];
    longint unsigned lens  [$];
    what = "length";
    fresh_chan(0);
    env.sink.hold_low(0);
    k = CPL_DEPTH - PREFETCH + 1;
    for (int i = 0; i < k; i++) begin
      post1e(Ch, data_base(Ch) + 64'h40_0000 + 64'h1000 * 64'(i) + 64'(i), 64'(2 * DATA_BYTES + 5),
             1'b1, 1'b1, 1'b0, e);
    end
    for (int i = 0; i <= PREFETCH; i++) begin
      addrs.push_back(data_base(Ch) + 64'h50_0000 + 64'h1000 * 64'(i) + 64'(3 * i));
      lens.push_back(64'(BURST_BYTES + i));
    end
    post_chain(Ch, addrs, lens);
    n = k + PREFETCH + 1;
    env.sw.ring(Ch);
    wait_reg(CH_FETCH_IDX, n, 4000, v);
    env.wait_cycles(200);
    rd_reg(CH_FETCH_IDX, v);
    rd_reg(CH_CNT_CHAIN_STALL, stall);
    ut_dv_report::info($sformatf(
                       {
                         "%s: %s: before the drain FETCH_IDX %0d, %0d data bursts, ",
                         "%0d records, CNT_CHAIN_STALL %0d"
                       },
                       name,
                       what,
                       v,
                       env.mon.data_ar[Ch].size(),
                       env.cpl_sb.records[Ch],
                       stall
                       ));
    void'(ut_dv_report::check(
        v == n && env.mon.data_ar[Ch].size() == k && env.cpl_sb.records[Ch] == 0,
        $sformatf(
            {
              "%s: %s: before the drain FETCH_IDX %0d (expected %0d), %0d data bursts ",
              "(expected %0d), %0d records (expected 0)"
            },
            name,
            what,
            v,
            n,
            env.mon.data_ar[Ch].size(),
            k,
            env.cpl_sb.records[Ch])
    ));
    drain_to_stopped(what, n, 0);
    run_c(what);
    end_case();
  endtask

  // error: DRAIN from ERROR, the chain's EOP descriptor stored while the channel was in ERROR.
  local task case_error();
    string                  what;
    ut_exp_desc             ea;
    ut_exp_desc             eb0;
    ut_exp_desc             eb1;
    chan_state_e            st;
    bit                     stopped;
    bit                     busy;
    bit                     ok;
    bit                     ok_a;
    bit                     ok_b;
    int                     v;
    longint unsigned        t0;
    logic            [31:0] log_v;
    what = "error";
    fresh_chan(1);
    a_b0_broken(what, ea, eb0);
    // B0's record error-halts the channel: nothing after it need be accepted
    env.model.ch[Ch].relax_after(eb0.seq);
    env.dcfg.ar_stall_pct = 100;
    post_b1(eb1);
    env.sw.ring(Ch);
    t0 = env.now();
    while (!(env.d_vif.arvalid === 1'b1 && int'(env.d_vif.arid) == Ch) &&
           env.now() - t0 < 2000) begin
      env.wait_cycles(1);
    end
    void'(ut_dv_report::check(
        env.d_vif.arvalid === 1'b1 && int'(env.d_vif.arid) == Ch,
        $sformatf(
            "%s: %s: no descriptor fetch of B1 waiting on the port", name, what)
    ));
    env.sink.set_always();
    wait_rec(ea, WaitCycles, ok_a);
    wait_rec(eb0, WaitCycles, ok_b);
    wait_chan_state(Ch, ST_ERROR, 4000, ok);
    void'(ut_dv_report::check(
        ok_a && ok_b && ok,
        $sformatf(
            "%s: %s: A recorded %0d, B0 recorded %0d, ERROR %0d (expected all)",
            name,
            what,
            ok_a,
            ok_b,
            ok)
    ));
    env.dcfg.ar_stall_pct = 0;
    expect_stopped(Ch);
    rd_reg(CH_FETCH_IDX, v);
    env.sw.status(Ch, st, stopped, busy);
    env.sw.rd(env.sw.ch_reg(Ch, CH_ERR_LOG), log_v);
    dump_records({what, ", at the error-halt"});
    void'(ut_dv_report::check(
        v == 3 && st == ST_ERROR && !eb1.recorded &&
            log_v == ((32'(eb0.index) << 16) | (32'h1 << ERR_LOG_VALID) | 32'(ERR_CHAIN_TIMEOUT)),
        $sformatf(
            {
              "%s: %s: in ERROR with B1 fetched: FETCH_IDX %0d (expected 3), state %s, ",
              "B1 recorded %0d (expected 0), ERR_LOG 0x%08h (expected CHAIN_TIMEOUT at slot %0d)"
            },
            name,
            what,
            v,
            st.name(),
            eb1.recorded,
            log_v,
            eb0.index)
    ));
    drain_to_stopped(what, 3, 2);
    env.sw.wr(env.sw.ch_reg(Ch, CH_ERR_LOG), 32'h1 << ERR_LOG_VALID);
    env.sw.wr(env.sw.ch_reg(Ch, CH_IRQ_STATUS), 32'h3);
    run_c(what);
    end_case();
  endtask

  virtual task body();
    env.mcfg.rd_latency = 20;
    case_keep();
    case_timeout();
    case_length();
    case_error();
    env.wait_cycles(50);
    env.end_check();
  endtask
endclass
