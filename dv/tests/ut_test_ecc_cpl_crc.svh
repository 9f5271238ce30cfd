// ecc_cpl_crc: an uncorrectable error in the completion transfer entry of a CRC_EN descriptor
// (Registers, "SEC-DED ECC": a poisoned control entry of a known channel gives an ECC halt of
// that channel, accepted work finishes, software recovers without a core reset; Formats,
// "Inline CRC32C": the record of a CRC_EN descriptor that moved its bytes has CRC_VALID = 1
// and the CRC32C of those bytes in bits 95:64). The poisoned entry's CRC_EN is not trusted
// (its record has CRC_VALID = 0), while the CRC32C engine still delivers a result for its
// bytes: every later CRC_EN record of the channel must still carry the CRC32C of its own
// bytes. ECC_INJ of CPL_XFER: ARM, DOUBLE, BIT0 = 0, BIT1 = 1 (bits 0 and 1 of the stored
// entry, its early code, both in the first codeword), armed when the channel's first two
// entries hold its two head entries, so the third entry is written poisoned into the queue
// RAM and read from it. Every descriptor has SOP = EOP = 1 and CRC_EN and moves bytes that
// the test writes (S2MM: sends) itself; their CRC32C is computed here (ut_crc32c_ref,
// bit-serial, checked on "123456789") and the model must agree. Each case uses a ring of
// 16, CONT_ON_ERR = 1:
// - MM2S (channel 0), BATCH at its reset value: egress TREADY low; two descriptors of 200
//   bytes, DOORBELL, 300 cycles; ECC_INJ armed; four more, DOORBELL, 300 cycles; TREADY high.
//   Which descriptors after the poisoned one are accepted before the ECC halt is not
//   specified: those that are complete before the recovery, the others after it.
// - Batched: MM2S (channel 0 again), S2MM (ingress CRC32C engine), bulk MM2MM and
//   latency-class MM2MM (copy lanes): channels 3, 1, 2 for these three in chiplet-io; in
//   link-bringup 1, 0, 1 (each case ends with an abort of its channel). BATCH.SIZE = 4 with a
//   long timeout keeps the records in the queues: two descriptors (200 bytes; S2MM buffers
//   of 200 bytes, each taking a packet of 150 to 200 bytes), DOORBELL, their bytes moved;
//   ECC_INJ armed; two more, DOORBELL. No record leaves before the fourth is complete, so
//   the fourth descriptor is accepted before the halt and must have its record by then.
// Checked per case: the third descriptor's record has ERR = ECC_UNCORR, CRC_VALID = 0 and
// its DESC_INDEX (the model's record otherwise); the channel enters ERROR although
// CONT_ON_ERR is set and reads STOPPED; the records by then are those of the first
// descriptors in ring order, the first two and each after the poisoned one with CRC_VALID
// = 1 and the CRC32C of its own bytes, the fourth with CRC_CMP and CRC_EXPECT = that value
// (a result of another descriptor gives CRC_MISMATCH); ARM cleared, ECC_UE_CNT(CPL_XFER) = 1
// and every other count 0, ECC_ERR_ADDR = {channel, queue slot 2} with UE, ECC_STATUS.UE and
// its MEM bit, GERR 0, ERR_LOG = ECC_UNCORR with the third descriptor's index,
// IRQ_STATUS.ERR. Software clears the logs and writes RUN = 1: the descriptors not accepted
// before the halt and further CRC_EN descriptors (the first with CRC_CMP) complete with the
// CRC32C of their own bytes; the channel RUNNING, ERR_LOG empty, no further ECC error.
// A sixth case, MM2S batched on channel 0 as above, injects into the stored CRC_EN bit
// instead (BIT0 = 0, BIT1 = 37: early code bit 0 and CRC_EN, both in the first codeword), so
// the poisoned entry reads CRC_EN = 0: whether it takes a CRC32C result is the queue's own
// needs-CRC32C flag, never the RAM's CRC_EN (Completion writer, "Inline CRC32C"), so it
// still pops the result of its own bytes and the fourth record (CRC_CMP) must carry its own
// CRC32C and OK; checked as the other batched cases. Each record read from the completion
// ring is compared field by field with the test's own values and with the expectation the
// scoreboard holds for it, besides the scoreboards' comparison of every record, egress byte
// and destination byte with the model; the design's checkers must not fire.
// +UT_ECC_CRC_CASE=mm2s, mm2s_batched, s2mm, mm2mm, mm2mm_lat or mm2s_crc_en runs one case
// only.
class ut_test_ecc_cpl_crc extends ut_test_ecc_base;
  localparam int RingLog2 = 4;
  localparam longint unsigned Len = 200;  // bytes of a descriptor (S2MM: of its buffer)
  localparam int PktBase = 150;  // S2MM: the k-th packet of a case has PktBase + 7 k bytes
  localparam int InjBit0 = 0;  // early code [3:0] of the stored entry: first codeword
  localparam int InjBit1 = 1;
  // CRC_EN of the stored entry (above early code [3:0], CRC_EXPECT [35:4], CRC_CMP [36];
  // IRQ and EOP lie between it and BYTES): also in the first codeword
  localparam int XferCrcEn = 4 + 32 + 1;
  localparam int Poison = 2;  // the third descriptor of a case
  localparam int WaitCycles = 60000;
  localparam int BatchTimeout = 20000;

  ut_rng                  rng;
  longint unsigned        area_next[NUM_CH];
  string                  only;
  int                     cases;
  // the case's descriptors in ring order: expectation, the test's CRC32C of its bytes, the
  // bytes its record counts
  ut_exp_desc             ex       [     $];
  bit              [31:0] own      [     $];
  longint unsigned        nb       [     $];

  function new(ut_env env);
    super.new(env, "ecc_cpl_crc");
    watchdog_cycles = 600000;
    only            = "";
    void'($value$plusargs("UT_ECC_CRC_CASE=%s", only));
  endfunction

  // A fresh 4 KB area of channel c (never reused in the test).
  local function longint unsigned area(int c);
    longint unsigned a;
    a = data_base(c) + 64'h0020_0000 + area_next[c];
    area_next[c] += 64'h1000;
    return a;
  endfunction

  // Post one CRC_EN descriptor on channel c of direction dir: the test writes its source
  // bytes (MM2S, MM2MM) or makes its packet (S2MM: returned in p, sent by the caller) and
  // computes their CRC32C; with cmp, CRC_CMP and CRC_EXPECT = that CRC32C.
  local task post_one(input int c, input dir_e dir, input bit cmp, output ut_axis_pkt p);
    ut_desc                 d;
    ut_exp_desc             e;
    byte unsigned           b   [$];
    longint unsigned        src;
    longint unsigned        n;
    bit              [31:0] crc;
    int                     k;
    k = ex.size();
    p = null;
    if (dir == DIR_S2MM) begin
      n = 64'(PktBase + 7 * k);
      if (n > Len) n = Len;
      p = make_pkt(c, int'(n), rng);
      foreach (p.data[i]) b.push_back(p.data[i]);
      d = s2mm_desc(area(c) + 64'((3 * k + 1) % DATA_BYTES), Len);
    end else begin
      n   = Len;
      src = area(c) + 64'((5 * k) % DATA_BYTES);
      for (longint unsigned i = 0; i < n; i++) begin
        b.push_back(byte'(rng.next()));
        env.mem.write_byte(src + i, b[i]);
      end
      if (dir == DIR_MM2S) d = ut_desc::make(src, n);
      else d = ut_desc::make_copy(src, area(c) + 64'((3 * k + 1) % DATA_BYTES), n);
    end
    crc          = ut_crc32c_ref::crc(b);
    d.crc_en     = 1'b1;
    d.crc_cmp    = cmp;
    d.crc_expect = cmp ? crc : 32'h0;
    d.user_tag   = 32'hEC00_0000 | (32'(c) << 16) | 32'(cases << 8) | 32'(k);
    env.sw.post(c, d, e);
    ex.push_back(e);
    own.push_back(crc);
    nb.push_back(n);
  endtask

  // The model's expectation of descriptor k agrees with the test's own reading.
  local function void check_model(int k, string what);
    ut_exp_desc e;
    e = ex[k];
    if (k == Poison) begin
      // its code and CRC_VALID are the page's, set by the test: check_record compares the
      // record the design writes with them; the model's byte count is checked here
      void'(ut_dv_report::check(
          e.rec_bytes == nb[k],
          $sformatf(
              "%s: %s: descriptor %0d: the model predicts %0d bytes; the test computes %0d",
              name,
              what,
              k,
              e.rec_bytes,
              nb[k])
      ));
      return;
    end
    void'(ut_dv_report::check(
        e.err == ERR_OK && e.crc_valid && e.crc == own[k] && e.rec_bytes == nb[k],
        $sformatf(
            {
              "%s: %s: descriptor %0d: the model predicts %s, CRC_VALID %0d, CRC32C 0x%08h, ",
              "%0d bytes; the test computes OK, 1, 0x%08h, %0d"
            },
            name,
            what,
            k,
            e.err.name(),
            e.crc_valid,
            e.crc,
            e.rec_bytes,
            own[k],
            nb[k])
    ));
  endfunction

  // The record of descriptor k, read from the completion ring, field by field against the
  // test's values: OK with CRC_VALID and its own CRC32C, or (the poisoned one) ECC_UNCORR
  // with CRC_VALID 0 and its DESC_INDEX; and against the expectation of the scoreboards.
  local function void check_record(int c, int k, string what);
    ut_exp_desc e;
    ut_cpl_rec  r;
    bit         pois;
    bit         ok;
    string      d;
    e = ex[k];
    pois = (k == Poison);
    r = cpl_rec_at(c, e.index);
    d = r.diff(e.rec());
    ok = e.recorded && r.phase == e.phase && r.eop && r.bytes == nb[k] &&
        r.user_tag == e.d.user_tag && r.rsvd == '0 &&
        r.err == 4'(pois ? ERR_ECC_UNCORR : ERR_OK) && r.crc_valid == !pois &&
        (pois ? (r.desc_index == 16'(e.index)) : (r.crc == own[k])) && d == "";
    ut_dv_report::info($sformatf(
                       "%s: %s: slot %0d %s (code %s); CRC32C of its bytes 0x%08h",
                       name,
                       what,
                       e.index,
                       r.sprint(),
                       code_name(
                           r.err
                       ),
                       own[k]
                       ));
    void'(ut_dv_report::check(
        ok,
        $sformatf(
            {
              "%s: %s: slot %0d: recorded %0d, %s (code %s); expected phase %0d, EOP 1, ",
              "%0d bytes, tag 0x%0h, %s; differences from the expectation (got/expected):%s"
            },
            name,
            what,
            e.index,
            e.recorded,
            r.sprint(),
            code_name(
                r.err
            ),
            e.phase,
            nb[k],
            e.d.user_tag,
            pois ? $sformatf(
                "ECC_UNCORR, CRC_VALID 0, DESC_INDEX %0d", e.index
            ) : $sformatf(
                "OK, CRC_VALID 1, CRC32C 0x%08h", own[k]
            ),
            d)
    ));
  endfunction

  // Wait until the egress sink has taken every byte of the MM2S descriptors k0..k1.
  local task wait_sent(int k0, int k1, string what);
    longint unsigned t0;
    bit              ok;
    t0 = env.now();
    forever begin
      ok = 1'b1;
      for (int k = k0; k <= k1; k++) if (!ex[k].egress_done) ok = 1'b0;
      if (ok || env.now() - t0 > 20000) break;
      env.wait_cycles(1);
    end
    void'(ut_dv_report::check(
        ok, $sformatf("%s: %s: descriptors %0d to %0d not sent", name, what, k0, k1)
    ));
  endtask

  // One case on channel c (direction dir, latency class lat), batched or (MM2S only) with
  // egress TREADY low; key names it for +UT_ECC_CRC_CASE; b0 and b1 are the stored-entry
  // bits the double error inverts.
  local task run_case(int c, dir_e dir, bit lat, bit batched, string key, string what,
                      int b0 = InjBit0, int b1 = InjBit1);
    ut_axis_pkt        p;
    ut_axis_pkt        pk      [$];
    ut_exp_desc        rest    [$];
    ut_exp_desc        resumed [$];
    logic       [31:0] v;
    bit                ok;
    int                n;
    int                n_first;
    int                n_more;
    if (only != "" && only != key) return;
    ex.delete();
    own.delete();
    nb.delete();
    ut_dv_report::info($sformatf("%s: case %s on channel %0d", name, what, c));
    // a fresh ring: a channel used before was aborted (its queues flushed) after its case
    env.sw.setup_chan(c, RingLog2, 1'b1, 0, 1, lat, -1, -1, dir);
    env.sw.wr(env.sw.ch_reg(c, CH_ERR_LOG), 32'h1 << ERR_LOG_VALID);
    env.sw.wr(env.sw.ch_reg(c, CH_IRQ_STATUS), 32'h3);
    ecc_clear_all();
    if (batched) env.sw.wr(REG_BATCH, {16'(BatchTimeout), 12'h0, 4'd4});
    else env.sw.wr(REG_BATCH, {16'd64, 12'h0, 4'd1});  // the reset value
    env.sw.start(c);
    if (!batched) env.sink.hold_low(0);
    n_first = batched ? 2 : 4;  // descriptors after the injection
    // ---------------------------------------------------------------- the two head entries
    for (int k = 0; k < 2; k++) begin
      post_one(c, dir, 1'b0, p);
      if (p != null) pk.push_back(p);
    end
    env.sw.ring(c);
    foreach (pk[i]) send_pkt(pk[i]);
    pk.delete();
    env.wait_cycles(300);
    if (dir != DIR_MM2S) wait_written(ex, 0, 1, what);
    else if (batched) wait_sent(0, 1, what);
    void'(ut_dv_report::check(
        !ex[0].recorded && !ex[1].recorded,
        $sformatf(
            "%s: %s: a record of the first two descriptors before the injection", name, what)
    ));
    // ---------------------------------------------------------------- injection
    env.sw.wr(ecc_reg(ECC_M_CPL_XFER, ECC_INJ), inj_value(1'b1, 1'b0, 1'b1, b0, b1));
    env.sw.rd(ecc_reg(ECC_M_CPL_XFER, ECC_INJ), v);
    void'(ut_dv_report::check(
        v[ECC_INJ_ARM], $sformatf("%s: %s: ECC_INJ.ARM reads 0 before the next entry", name, what)
    ));
    for (int k = 0; k < n_first; k++) begin
      post_one(c, dir, ex.size() == Poison + 1, p);
      if (p != null) pk.push_back(p);
    end
    env.sw.ring(c);
    foreach (pk[i]) send_pkt(pk[i]);
    pk.delete();
    // the specification's record of the poisoned entry (the model places S2MM bytes when a
    // packet is sent, so this follows the send)
    ex[Poison].err       = ERR_ECC_UNCORR;
    ex[Poison].crc_valid = 1'b0;
    ex[Poison].crc       = '0;
    env.model.ch[c].relax_after(ex[Poison].seq);
    if (!batched) begin
      env.wait_cycles(300);
      env.sink.set_always();
    end
    foreach (ex[k]) check_model(k, what);
    ut_dv_report::info($sformatf(
                       {
                         "%s: %s: CRC32C of the poisoned descriptor's bytes 0x%08h, ",
                         "of the next descriptor's 0x%08h"
                       },
                       name,
                       what,
                       own[Poison],
                       own[Poison+1]
                       ));
    // ---------------------------------------------------------------- ECC halt
    wait_chan_state(c, ST_ERROR, WaitCycles, ok);
    void'(ut_dv_report::check(
        ok, $sformatf("%s: %s: the channel did not enter ERROR", name, what)
    ));
    expect_stopped(c);
    env.wait_cycles(20);
    n = 0;
    while (n < ex.size() && ex[n].recorded) n++;
    for (int k = n; k < ex.size(); k++) begin
      void'(ut_dv_report::check(
          !ex[k].recorded,
          $sformatf(
              "%s: %s: descriptor %0d recorded after an unrecorded one", name, what, k)
      ));
    end
    ut_dv_report::info($sformatf(
                       "%s: %s: %0d records at the ECC halt (the one after the poisoned one %s)",
                       name,
                       what,
                       n,
                       (n > Poison + 1) ? "accepted before the halt" : "not accepted before it"
                       ));
    // batched, the batch of four goes only when the fourth is complete
    void'(ut_dv_report::check(
        n >= (batched ? Poison + 2 : Poison + 1),
        $sformatf(
            "%s: %s: %0d records at the ECC halt, expected at least %0d",
            name,
            what,
            n,
            batched ? Poison + 2 : Poison + 1)
    ));
    wait_arm_clear(ECC_M_CPL_XFER, 1000, ok);
    void'(ut_dv_report::check(ok, $sformatf("%s: %s: ECC_INJ.ARM not cleared", name, what)));
    expect_reg(env.sw.ch_reg(c, CH_STATUS), 32'(ST_ERROR), $sformatf("%s: STATE", what), 32'h7);
    expect_reg(env.sw.ch_reg(c, CH_ERR_LOG),
               (32'(ex[Poison].index) << 16) | (32'h1 << ERR_LOG_VALID) | 32'(ERR_ECC_UNCORR),
               $sformatf("%s: ERR_LOG", what));
    expect_reg(env.sw.ch_reg(c, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_ERR, $sformatf(
               "%s: IRQ_STATUS", what));
    expect_counts(-1, 0, ECC_M_CPL_XFER, 1, what);
    expect_reg(ecc_reg(ECC_M_CPL_XFER, ECC_ERR_ADDR), cpl_err_addr(c, Poison, 1'b1), $sformatf(
               "%s: ECC_ERR_ADDR", what));
    expect_reg(REG_ECC_STATUS,
               (32'h1 << ECC_STATUS_UE) | (32'h1 << (ECC_STATUS_MEM_LSB + ECC_M_CPL_XFER)),
               $sformatf("%s: ECC_STATUS", what));
    expect_reg(REG_GERR, 32'h0, $sformatf("%s: GERR (the channel is known: no fatal)", what));
    for (int k = 0; k < n; k++) check_record(c, k, {what, ", at the halt"});
    env.end_check();
    // ---------------------------------------------------------------- recovery
    env.sw.wr(env.sw.ch_reg(c, CH_ERR_LOG), 32'h1 << ERR_LOG_VALID);
    env.sw.wr(env.sw.ch_reg(c, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_ERR);
    ecc_clear_all();
    for (int k = n; k < ex.size(); k++) rest.push_back(ex[k]);
    expect_resume(c, rest, resumed);
    foreach (resumed[i]) ex[n+i] = resumed[i];
    env.sw.start(c);
    n_more = batched ? 4 : 3;  // batched: one whole batch
    for (int k = 0; k < n_more; k++) begin
      post_one(c, dir, k == 0, p);
      if (p != null) pk.push_back(p);
    end
    env.sw.ring(c);
    foreach (pk[i]) send_pkt(pk[i]);
    pk.delete();
    env.wait_quiet(WaitCycles, ok);
    void'(ut_dv_report::check(
        ok, $sformatf("%s: %s: not finished after the recovery", name, what)
    ));
    env.wait_cycles(20);
    for (int k = n; k < ex.size(); k++) check_model(k, {what, ", after the recovery"});
    for (int k = n; k < ex.size(); k++) check_record(c, k, {what, ", after the recovery"});
    expect_reg(env.sw.ch_reg(c, CH_STATUS), 32'(ST_RUNNING), $sformatf(
               "%s: STATE after the recovery", what), 32'h7);
    expect_reg(env.sw.ch_reg(c, CH_ERR_LOG), 32'h0, $sformatf("%s: ERR_LOG after the recovery", what
               ), 32'h1 << ERR_LOG_VALID);
    expect_counts(-1, 0, -1, 0, {what, ", after the recovery"});
    expect_reg(REG_ECC_STATUS, 32'h0, $sformatf("%s: ECC_STATUS after the recovery", what));
    env.end_check();
    // ---------------------------------------------------------------- end: abort
    env.sw.abort(c);
    expect_stopped(c);
    expect_no_open_packet(c);
    env.flush_chan(c);
    cases++;
  endtask

  virtual task body();
    bit [31:0] v;
    int        ch_s2mm;
    int        ch_cp;
    int        ch_cl;
    rng = new(env.seed, 64'hECC0_C2C0);
    v   = ut_crc32c_ref::check_value();
    void'(ut_dv_report::check(
        v == 32'hE306_9283, $sformatf("%s: CRC32C of \"123456789\" is 0x%08h", name, v)
    ));
    if (NUM_CH >= 4) begin
      ch_cp   = 1;
      ch_cl   = 2;
      ch_s2mm = 3;
    end else begin
      ch_s2mm = 1;
      ch_cp   = 0;
      ch_cl   = 1;
    end
    run_case(0, DIR_MM2S, 1'b0, 1'b0, "mm2s", "MM2S");
    run_case(0, DIR_MM2S, 1'b0, 1'b1, "mm2s_batched", "MM2S batched");
    run_case(ch_s2mm, DIR_S2MM, 1'b0, 1'b1, "s2mm", "S2MM");
    run_case(ch_cp, DIR_MM2MM, 1'b0, 1'b1, "mm2mm", "MM2MM");
    run_case(ch_cl, DIR_MM2MM, 1'b1, 1'b1, "mm2mm_lat", "MM2MM latency class");
    // the stored CRC_EN bit and early code bit 0: the entry reads poisoned with CRC_EN = 0
    void'(ut_dv_report::check(
        XferCrcEn + 3 == XFER_BYTES_LSB && XferCrcEn < 64,
        $sformatf(
            "%s: CRC_EN at stored bit %0d, BYTES from %0d: not the transfer-entry layout",
            name,
            XferCrcEn,
            XFER_BYTES_LSB)
    ));
    run_case(0, DIR_MM2S, 1'b0, 1'b1, "mm2s_crc_en", "MM2S batched, CRC_EN read as 0", InjBit0,
             XferCrcEn);
    void'(ut_dv_report::check(
        cases == ((only == "") ? 6 : 1),
        $sformatf(
            "%s: %0d cases ran (+UT_ECC_CRC_CASE=%s)", name, cases, only)
    ));
    env.wait_cycles(50);
    env.end_check();
  endtask
endclass
