// cpl_batching: completion records in batches. BATCH.SIZE 8 with a timeout of 600 cycles;
// at most min(8, CPL_DEPTH) records fit in one burst (the records wait in the transfer queue
// until their burst goes). Phase 1: 16 short one-descriptor packets: every record correct
// and in ring order (completion scoreboard), every record burst carries exactly that many
// records, so there are fewer AW bursts on the descriptor port than records. Phase 2: 3
// packets, a partial batch: the timeout flushes it as one burst of 3 records, no earlier
// than the timeout after its first record was complete (the sink accepted its last byte)
// and at most 40 cycles later.
class ut_test_cpl_batching extends ut_test_base;
  localparam int TIMEOUT = 600;
  localparam int MAXB = (CPL_DEPTH < 8) ? CPL_DEPTH : 8;

  function new(ut_env env);
    super.new(env, "cpl_batching");
  endfunction

  // Record bursts on the descriptor port since the monitor was cleared (no MSI here).
  local function void rec_bursts(ref ut_axi_burst q[$]);
    q.delete();
    foreach (env.mon.desc_aw[i])
    if (env.model.ch[0].in_cpl_ring(env.mon.desc_aw[i].addr)) begin
      q.push_back(env.mon.desc_aw[i]);
    end
  endfunction

  virtual task body();
    ut_exp_desc      ex     [$];
    ut_exp_desc      e;
    ut_axi_burst     q      [$];
    bit              ok;
    int              recs;
    longint unsigned t_done;
    longint signed   gap;
    env.sw.wr(REG_BATCH, {16'(TIMEOUT), 12'h0, 4'd8});
    expect_reg(REG_BATCH, {16'(TIMEOUT), 12'h0, 4'd8}, "BATCH");
    env.sw.setup_chan(0, 5);
    env.sw.start(0);
    env.mon.clear();
    // phase 1: full batches
    for (int i = 0; i < 16; i++) begin
      post1e(0, data_base(0) + 64'(i) * 64'h400 + 64'(i), 64'(1 + 3 * i), 1'b1, 1'b1, 1'b0, e);
      ex.push_back(e);
    end
    env.sw.ring(0);
    env.wait_quiet(40000, ok);
    void'(ut_dv_report::check(ok, $sformatf("%s: phase 1 did not finish", name)));
    rec_bursts(q);
    recs = 0;
    foreach (q[i]) begin
      recs += q[i].len / CPL_REC_BEATS;
      void'(ut_dv_report::check(
          q[i].len == MAXB * CPL_REC_BEATS,
          $sformatf(
              "%s: phase 1: record burst %0d has %0d beats, expected %0d (%0d records)",
              name,
              i,
              q[i].len,
              MAXB * CPL_REC_BEATS,
              MAXB)
      ));
    end
    void'(ut_dv_report::check(
        recs == 16 && q.size() == 16 / MAXB && q.size() < recs,
        $sformatf(
            "%s: phase 1: %0d records in %0d bursts, expected 16 in %0d",
            name,
            recs,
            q.size(),
            16 / MAXB)
    ));
    // phase 2: a partial batch flushed by the timeout
    env.mon.clear();
    ex.delete();
    for (int i = 0; i < 3; i++) begin
      post1e(0, data_base(0) + 64'h8000 + 64'(i) * 64'h400, 64'(DATA_BYTES + i), 1'b1, 1'b1, 1'b0,
             e);
      ex.push_back(e);
    end
    env.sw.ring(0);
    env.wait_quiet(40000, ok);
    void'(ut_dv_report::check(ok, $sformatf("%s: phase 2 did not finish", name)));
    rec_bursts(q);
    void'(ut_dv_report::check(
        q.size() == 1 && q[0].len == 3 * CPL_REC_BEATS,
        $sformatf(
            "%s: phase 2: %0d record bursts (first %0d beats), expected one of 3 records",
            name,
            q.size(),
            (q.size() > 0) ? q[0].len : 0)
    ));
    if (q.size() > 0) begin
      t_done = ex[0].egress_cycle;
      foreach (ex[i]) if (ex[i].egress_cycle > t_done) t_done = ex[i].egress_cycle;
      gap = longint'(q[0].valid_cycle) - longint'(ex[0].egress_cycle);
      ut_dv_report::info(
          $sformatf(
          "%s: partial batch AWVALID %0d cycles after its first record's last byte", name, gap));
      void'(ut_dv_report::check(
          gap >= TIMEOUT && gap <= TIMEOUT + 40 && q[0].valid_cycle > t_done,
          $sformatf(
              "%s: partial batch written %0d cycles after its head record, timeout %0d",
              name,
              gap,
              TIMEOUT)
      ));
    end
    finish_and_check(20000);
  endtask
endclass
