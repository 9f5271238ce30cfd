// batch_cuts: where completion-record bursts are cut (Completion writer, "Pipeline and
// latency", batching paragraph). Channel 0, a ring of 32 entries, the completion base placed
// 11 records below a 4 KB boundary, so the completion ring crosses that boundary between
// indexes 10 and 11 (11 is no multiple of any batch size 2 to 7) and ends at index 31.
// First 23 short one-descriptor packets with batching off (one record per burst), which
// moves the ring index to 23. Then BATCH.SIZE 2 to 7 in turn, BATCH.TIMEOUT 1,500 cycles;
// per size 31, 31, 29, 31, 29 and 31 such packets are posted and rung at once: with those
// counts every size, in both configurations, has a burst cut at the 4 KB boundary, one cut
// at the ring end and a last burst sent by the timeout. The expected bursts are computed
// here from the specification: from the first record not yet written, a burst takes
// min(SIZE, CPL_MAX_BATCH) records, cut to the records left before the ring end and before
// the next 4 KB boundary of the completion ring; the last burst of a size is the rest, sent
// by the timeout when it is shorter than that limit. Checked per size: the record bursts on
// the descriptor port are exactly those (address = base + 16 x first index, AWLEN + 1 =
// records x CPL_REC_BEATS), in that order; a burst sent by a size or a cut leaves at most
// 30 cycles after its last record was complete (the sink accepted its last byte: well
// below the timeout, so a cut is not served by the timeout); a burst sent by the timeout
// leaves no earlier than TIMEOUT cycles after its head record was complete and at most 40
// cycles after TIMEOUT from the later of that and the previous burst's AWVALID (the timer
// restarts with each burst). Every record is checked by the completion scoreboard.
class ut_test_batch_cuts extends ut_test_base;
  localparam int TIMEOUT = 1500;
  localparam int LOG2 = 5;
  localparam int RING = 1 << LOG2;
  localparam int NPRE = 23;
  localparam int BOUND_IDX = 11;  // first ring index at or above the 4 KB boundary
  localparam int CUT_SLACK = 30;
  localparam int TO_SLACK = 40;

  function new(ut_env env);
    super.new(env, "batch_cuts");
    watchdog_cycles = 600000;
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
    ut_exp_desc      ex       [$];
    ut_exp_desc      e;
    ut_axi_burst     q        [$];
    bit              ok;
    longint unsigned cb;
    int              p;
    int              rem;
    int              lim;
    int              maxb;
    int              to_end;
    int              to_4k;
    int              k;
    // expected bursts of one size: first record (in ex), records, address, timeout flag
    int              exp_first[$];
    int              exp_n    [$];
    longint unsigned exp_addr [$];
    bit              exp_to   [$];
    longint unsigned t_last;
    longint unsigned t_ref;
    longint signed   gap;
    int              n_cut;
    int              n_to;
    int              n_bound;
    int              n_wrap;
    int              nrec;
    env.sw.setup_chan(0, LOG2);
    // completion ring 11 records below a 4 KB boundary
    cb                       = 64'h0030_1000 - 64'(16 * BOUND_IDX);
    env.sw.cpl_base[0]       = cb;
    env.model.ch[0].cpl_base = cb;
    env.mem.fill(cb, 16 << LOG2, 8'h00);
    env.sw.wr(env.sw.ch_reg(0, CH_CPL_BASE_LO), cb[31:0]);
    env.sw.wr(env.sw.ch_reg(0, CH_CPL_BASE_HI), cb[63:32]);
    env.sw.start(0);
    // batching off: one record per burst, at base + 16 x index
    env.mon.clear();
    for (int i = 0; i < NPRE; i++) begin
      post1e(0, data_base(0) + 64'(i) * 64'h400, 64'(DATA_BYTES + i), 1'b1, 1'b1, 1'b0, e);
    end
    env.sw.ring(0);
    env.wait_quiet(40000, ok);
    void'(ut_dv_report::check(ok, $sformatf("%s: batching off: records not all written", name)));
    void'(env.sw.poll(0));
    rec_bursts(q);
    void'(ut_dv_report::check(
        q.size() == NPRE,
        $sformatf(
            "%s: batching off: %0d record bursts, expected %0d", name, q.size(), NPRE)
    ));
    foreach (q[i]) begin
      void'(ut_dv_report::check(
          q[i].addr == cb + 64'(16 * i) && q[i].len == CPL_REC_BEATS,
          $sformatf(
              "%s: batching off: burst %0d at 0x%0h with %0d beats", name, i, q[i].addr, q[i].len)
      ));
    end
    p       = NPRE;
    n_cut   = 0;
    n_to    = 0;
    n_bound = 0;
    n_wrap  = 0;
    for (int size = 2; size <= 7; size++) begin
      maxb = (size < CPL_DEPTH) ? size : CPL_DEPTH;
      if (maxb > 8) maxb = 8;
      env.sw.wr(REG_BATCH, {16'(TIMEOUT), 12'h0, 4'(size)});
      expect_reg(REG_BATCH, {16'(TIMEOUT), 12'h0, 4'(size)}, "BATCH");
      // the independent computation of the bursts
      exp_first.delete();
      exp_n.delete();
      exp_addr.delete();
      exp_to.delete();
      case (size)
        2, 3, 5, 7: nrec = 31;
        default:    nrec = 29;
      endcase
      rem = nrec;
      k   = 0;
      while (rem > 0) begin
        to_end = RING - p;
        to_4k  = int'((64'h1000 - ((cb + 64'(16 * p)) & 64'hFFF)) / 16);
        lim    = maxb;
        if (to_end < lim) lim = to_end;
        if (to_4k < lim) lim = to_4k;
        exp_first.push_back(k);
        exp_addr.push_back(cb + 64'(16 * p));
        if (rem < lim) begin
          exp_n.push_back(rem);
          exp_to.push_back(1'b1);
        end else begin
          exp_n.push_back(lim);
          exp_to.push_back(1'b0);
          if (lim < maxb && lim == to_4k && to_4k < to_end) n_bound++;
          if (lim < maxb && lim == to_end) n_wrap++;
        end
        k += exp_n[$];
        rem -= exp_n[$];
        p = (p + exp_n[$]) % RING;
      end
      // the traffic
      env.mon.clear();
      ex.delete();
      for (int i = 0; i < nrec; i++) begin
        post1e(0, data_base(0) + 64'(size) * 64'h10000 + 64'(i) * 64'h400 + 64'(i % 5),
               64'(DATA_BYTES + 1 + (i * 7) % 40), 1'b1, 1'b1, 1'b0, e);
        ex.push_back(e);
      end
      env.sw.ring(0);
      env.wait_quiet(40000 + 4 * TIMEOUT, ok);
      void'(ut_dv_report::check(
          ok, $sformatf("%s: size %0d: the records were not all written", name, size)
      ));
      void'(env.sw.poll(0));
      rec_bursts(q);
      void'(ut_dv_report::check(
          q.size() == exp_n.size(),
          $sformatf(
              "%s: size %0d: %0d record bursts, expected %0d", name, size, q.size(), exp_n.size())
      ));
      foreach (exp_n[i]) begin
        if (i >= q.size()) break;
        if (!ut_dv_report::check(
                q[i].addr == exp_addr[i] && q[i].len == exp_n[i] * CPL_REC_BEATS,
                $sformatf(
                    "%s: size %0d: burst %0d at 0x%0h with %0d beats, expected 0x%0h with %0d",
                    name,
                    size,
                    i,
                    q[i].addr,
                    q[i].len,
                    exp_addr[i],
                    exp_n[i] * CPL_REC_BEATS)
            )) begin
          continue;
        end
        t_last = 0;
        for (int j = exp_first[i]; j < exp_first[i] + exp_n[i]; j++) begin
          if (ex[j].egress_cycle > t_last) t_last = ex[j].egress_cycle;
        end
        if (!exp_to[i]) begin
          n_cut++;
          gap = longint'(q[i].valid_cycle) - longint'(t_last);
          void'(ut_dv_report::check(
              gap >= 0 && gap <= CUT_SLACK,
              $sformatf(
                  "%s: size %0d: burst %0d (%0d records) AWVALID %0d cycles after its last %s",
                  name,
                  size,
                  i,
                  exp_n[i],
                  gap,
                  "record was complete, expected at most 30")
          ));
        end else begin
          n_to++;
          t_ref = ex[exp_first[i]].egress_cycle;
          gap   = longint'(q[i].valid_cycle) - longint'(t_ref);
          if (i > 0 && q[i-1].valid_cycle > t_ref) t_ref = q[i-1].valid_cycle;
          ut_dv_report::info($sformatf(
                             "%s: size %0d: partial burst of %0d records %0d cycles after its head",
                             name,
                             size,
                             exp_n[i],
                             gap
                             ));
          void'(ut_dv_report::check(
              gap >= TIMEOUT && q[i].valid_cycle <= t_ref + TIMEOUT + TO_SLACK &&
                  q[i].valid_cycle > t_last,
              $sformatf(
                  "%s: size %0d: partial burst %0d written %0d cycles after its head record, %s",
                  name,
                  size,
                  i,
                  gap,
                  $sformatf(
                      "timeout %0d", TIMEOUT
                  ))
          ));
        end
      end
    end
    ut_dv_report::info($sformatf(
                       "%s: %0d bursts by size or cut (%0d cut at 4 KB, %0d at the ring end), %s",
                       name,
                       n_cut,
                       n_bound,
                       n_wrap,
                       $sformatf(
                           "%0d by the timeout", n_to
                       )
                       ));
    void'(ut_dv_report::check(
        n_bound >= 6 && n_wrap >= 6 && n_to >= 6,
        $sformatf(
            "%s: the case has %0d 4 KB cuts, %0d ring-end cuts, %0d timeouts, expected 6 each",
            name,
            n_bound,
            n_wrap,
            n_to)
    ));
    finish_and_check(20000);
  endtask
endclass
