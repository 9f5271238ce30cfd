// ecc_cpl_poison: uncorrectable errors in the completion writer's queues that must not move
// what the channel pairs with later records or where it writes them (Completion writer,
// "SEC-DED ECC", poisoned entries; "Inline CRC32C"; Registers, "SEC-DED ECC"). Channel 0,
// ring of 16, CONT_ON_ERR = 1, BATCH.SIZE = 4 (timeout 6,000 cycles in A, 600 in B), so
// that the first records of a batch wait and the injected word is read from its queue.
// Stored-word positions as the unit page gives them (response: code [3:0], write-side flag
// [4], zero-byte flag [5], BYTES from bit 6; transfer entry: DESC_INDEX above early code,
// CRC_EXPECT, CRC_CMP, CRC_EN, IRQ, EOP, BYTES, USER_TAG and PHASE, from the package widths).
// Cases A: S2MM, every buffer with CRC_EN; two buffers take their packets and are written,
// then ECC_INJ of CPL_RESP is armed (ARM, DOUBLE) for the next response:
// - A1: BYTES bits 0 and 1 of the third buffer's response, a packet of 3 bytes: BYTES reads
//   0, which must not be taken for a 0-byte end (the record takes its CRC32C result);
// - A2: the third buffer takes exactly two whole beats of a packet whose empty TLAST beat is
//   held back, so the fourth buffer ends with 0 bytes (EOP = 1) when it is let go; ECC_INJ
//   is armed between the two ends: BYTES bits 0 and 1 of that 0-byte response read 3, which
//   must not make the record wait for a result that never comes (CRC32C of no bytes, 0);
// - A3: code bit 0 and the zero-byte flag of the third buffer's response (40 bytes): the
//   first codeword is the poisoned one, the decision rests on BYTES.
// Checked in each: the poisoned record has ERR = ECC_UNCORR, CRC_VALID = 1 with the CRC32C
// of its own bytes, BYTES as read (A1 0, A2 3) and its EOP; every other record is OK with
// CRC_VALID and the CRC32C of its own bytes (in A1 and A3 the fourth with CRC_CMP and
// CRC_EXPECT = that value); CRC32C values computed here (ut_crc32c_ref) from the test's own
// split of the packets over the buffers, and the model must agree; the channel enters ERROR
// and reads STOPPED, ERR_LOG = ECC_UNCORR with the poisoned buffer's index, IRQ_STATUS.ERR,
// ARM cleared, ECC_UE_CNT(CPL_RESP) = 1 and every other count 0, ECC_ERR_ADDR = {channel,
// its response slot} with UE, ECC_STATUS, GERR 0. Software clears the logs and writes
// RUN = 1: four more CRC_EN buffers (the first with CRC_CMP) complete OK with their own
// CRC32C, no ECC error; RUN = 0 then gives STOPPED and not BUSY; abort.
// Case B: MM2S, the completion ring at completion base 0x...F00, so that its 16 records end
// at a 4 KB boundary; BATCH.SIZE = 4, eight one-beat packets; ECC_INJ of CPL_XFER (ARM,
// DOUBLE, DESC_INDEX bits 1 and 3) armed once the first four entries are written, for the
// fifth entry (index 4, read as 14), kept in the queue RAM: egress TREADY is low, and with a
// queue of fewer than eight entries the records leave in two timed-out bursts of two first,
// so that the two head entries are full when the fifth entry is written (its read then
// halts the channel before the last two descriptors are accepted). Checked: the poisoned
// record goes alone, at completion base + 16 x 14 (its index as read) with ERR = ECC_UNCORR
// and DESC_INDEX 14, its other fields the model's; the others are the model's at their own
// slots, at least the one after the poisoned one before the halt; ERR_LOG names index 14;
// ECC_UE_CNT(CPL_XFER) = 1, ECC_ERR_ADDR = {channel, RAM slot of the fifth entry}. Software
// clears the logs and writes RUN = 1: the descriptors not accepted before the halt complete
// at their own slots. Every descriptor-port write burst of the case lies inside the
// completion ring and in one 4 KB page. The scoreboards compare every record, byte and
// burst with the model throughout; the design's checkers must not fire. +UT_POISON_CASE=A1,
// A2, A3 or B runs one case only.
class ut_test_ecc_cpl_poison extends ut_test_ecc_base;
  localparam int Ch = 0;
  localparam int RingLog2 = 4;
  localparam longint unsigned Len = 200;  // bytes of an S2MM buffer
  localparam int WaitCycles = 60000;
  localparam int TimeoutA = 6000;  // batch timeout of the S2MM cases
  localparam int TimeoutB = 600;  // ... of case B
  localparam int StallB = 6000;  // egress stall of case B (cycles)
  // response queue entry: zero-byte flag and BYTES bit 0 of the stored word
  localparam int RqZeroPos = 4 + 1;
  localparam int RqBytesLsb = 4 + 1 + 1;
  // transfer entry: DESC_INDEX bit 0 of the stored word
  localparam int XfIdxLsb = 4 + 32 + 1 + 1 + 1 + 1 + BYTES_W + 32 + 1;
  localparam int PoisonIdx = 4;  // case B: the fifth entry
  localparam int IdxFlip = 'b1010;  // ... read with DESC_INDEX bits 1 and 3 inverted
  localparam longint unsigned CplOff = 64'hF00;  // case B: completion base in its 4 KB page

  ut_rng                  rng;
  longint unsigned        area_next;
  string                  only;
  int                     cases;
  // the case's descriptors in ring order: expectation, and the record the test expects
  // (code, BYTES, EOP, CRC_VALID, CRC32C or DESC_INDEX, ring slot)
  ut_exp_desc             ex        [$];
  err_e                   x_err     [$];
  longint unsigned        x_bytes   [$];
  bit                     x_eop     [$];
  bit                     x_crcv    [$];
  bit              [31:0] x_val     [$];
  int                     x_slot    [$];

  function new(ut_env env);
    super.new(env, "ecc_cpl_poison");
    watchdog_cycles = 900000;
    only            = "";
    void'($value$plusargs("UT_POISON_CASE=%s", only));
  endfunction

  // A fresh 4 KB area (never reused in the test).
  local function longint unsigned area();
    longint unsigned a;
    a = data_base(Ch) + 64'h0030_0000 + area_next;
    area_next += 64'h1000;
    return a;
  endfunction

  local function void clear_case();
    ex.delete();
    x_err.delete();
    x_bytes.delete();
    x_eop.delete();
    x_crcv.delete();
    x_val.delete();
    x_slot.delete();
  endfunction

  local function void note(ut_exp_desc e, err_e err, longint unsigned n, bit eop, bit crcv,
                           bit [31:0] val);
    ex.push_back(e);
    x_err.push_back(err);
    x_bytes.push_back(n);
    x_eop.push_back(eop);
    x_crcv.push_back(crcv);
    x_val.push_back(val);
    x_slot.push_back(e.index);
  endfunction

  // An S2MM buffer of len bytes with CRC_EN (with cmp: CRC_CMP, CRC_EXPECT = expect_v) at a
  // fresh area, lane offset off; the packet of its bytes (if any) is made by the caller.
  local task post_buf(input longint unsigned len, input int off, input bit cmp,
                      input bit [31:0] expect_v, output ut_exp_desc e);
    ut_desc d;
    d            = s2mm_desc(area() + 64'(off), len);
    d.crc_en     = 1'b1;
    d.crc_cmp    = cmp;
    d.crc_expect = cmp ? expect_v : 32'h0;
    d.user_tag   = 32'hEC90_0000 | 32'(cases << 8) | 32'(env.sw.posted[Ch] & 8'hFF);
    env.sw.post(Ch, d, e);
  endtask

  // The model's prediction of descriptor k agrees with the test's own (code, CRC_VALID,
  // CRC32C, bytes and EOP as the model counts them: n, eop).
  local function void check_model(int k, err_e err, longint unsigned n, bit eop, string what);
    ut_exp_desc e;
    bit         ok;
    e = ex[k];
    ok = e.err == err && e.crc_valid == x_crcv[k] && e.rec_bytes == n &&
        (e.wr ? (e.wr_ended && e.rec_eop == eop) : 1'b1) &&
        (x_crcv[k] ? (e.crc == x_val[k]) : 1'b1);
    void'(ut_dv_report::check(
        ok,
        $sformatf(
            {
              "%s: %s: descriptor %0d: the model predicts %s; the test: code %s, %0d bytes, ",
              "EOP %0d, CRC_VALID %0d, CRC32C 0x%08h"
            },
            name,
            what,
            k,
            e.sprint(),
            err.name(),
            n,
            eop,
            x_crcv[k],
            x_val[k])
    ));
  endfunction

  // The record of descriptor k read from its slot, field by field against the test's values.
  local function void check_record(int k, string what);
    ut_exp_desc e;
    ut_cpl_rec  r;
    bit         ok;
    e = ex[k];
    r = cpl_rec_at(Ch, x_slot[k]);
    ok = e.recorded && r.phase == e.phase && r.eop == x_eop[k] && r.bytes == x_bytes[k] &&
        r.user_tag == e.d.user_tag && r.rsvd == '0 && r.err == 4'(x_err[k]) &&
        r.crc_valid == x_crcv[k] && (x_crcv[k] ? (r.crc == x_val[k]) :
                                                 (32'(r.desc_index) == x_val[k]));
    ut_dv_report::info($sformatf(
                       "%s: %s: descriptor %0d at slot %0d: %s (code %s)",
                       name,
                       what,
                       k,
                       x_slot[k],
                       r.sprint(),
                       code_name(
                           r.err
                       )
                       ));
    void'(ut_dv_report::check(
        ok,
        $sformatf(
            {
              "%s: %s: descriptor %0d, slot %0d: recorded %0d, %s (code %s); expected ",
              "phase %0d, EOP %0d, %0d bytes, tag 0x%08h, code %s, CRC_VALID %0d, %s 0x%08h"
            },
            name,
            what,
            k,
            x_slot[k],
            e.recorded,
            r.sprint(),
            code_name(
                r.err
            ),
            e.phase,
            x_eop[k],
            x_bytes[k],
            e.d.user_tag,
            x_err[k].name(),
            x_crcv[k],
            x_crcv[k] ? "CRC32C" : "DESC_INDEX",
            x_val[k])
    ));
  endfunction

  // Wait until channel Ch has issued n data-port read bursts (descriptors accepted).
  local task wait_reads(int n, int timeout, string what);
    longint unsigned t0;
    t0 = env.now();
    while (env.mon.data_ar[Ch].size() < n && env.now() - t0 < longint'(timeout)) begin
      env.wait_cycles(1);
    end
    void'(ut_dv_report::check(
        env.mon.data_ar[Ch].size() >= n,
        $sformatf(
            "%s: %s: %0d data reads of the channel, expected %0d",
            name,
            what,
            env.mon.data_ar[Ch].size(),
            n)
    ));
    env.wait_cycles(50);
  endtask

  local task arm(int m, int b0, int b1, string what);
    logic [31:0] v;
    env.sw.wr(ecc_reg(m, ECC_INJ), inj_value(1'b1, 1'b0, 1'b1, b0, b1));
    env.sw.rd(ecc_reg(m, ECC_INJ), v);
    void'(ut_dv_report::check(
        v[ECC_INJ_ARM],
        $sformatf(
            "%s: %s: ECC_INJ.ARM reads 0 before the poisoned write", name, what)
    ));
    env.wait_cycles(10);
  endtask

  // The ECC halt of the case: ERROR, STOPPED, the records of the first n descriptors in
  // (at least need; none after an unrecorded one), the logs and ECC registers.
  local task check_halt(input int m, input int slot, input int log_idx, input int need,
                        input string what, output int n);
    bit ok;
    wait_chan_state(Ch, ST_ERROR, WaitCycles, ok);
    void'(ut_dv_report::check(
        ok, $sformatf("%s: %s: the channel did not enter ERROR", name, what)
    ));
    expect_stopped(Ch);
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
    ut_dv_report::info($sformatf("%s: %s: %0d records at the ECC halt", name, what, n));
    void'(ut_dv_report::check(
        n >= need,
        $sformatf(
            "%s: %s: %0d records at the ECC halt, expected at least %0d", name, what, n, need)
    ));
    wait_arm_clear(m, 1000, ok);
    void'(ut_dv_report::check(ok, $sformatf("%s: %s: ECC_INJ.ARM not cleared", name, what)));
    expect_reg(env.sw.ch_reg(Ch, CH_STATUS), 32'(ST_ERROR), $sformatf("%s: STATE", what), 32'h7);
    expect_reg(env.sw.ch_reg(Ch, CH_ERR_LOG),
               (32'(log_idx) << 16) | (32'h1 << ERR_LOG_VALID) | 32'(ERR_ECC_UNCORR), $sformatf(
               "%s: ERR_LOG", what));
    expect_reg(env.sw.ch_reg(Ch, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_ERR, $sformatf(
               "%s: IRQ_STATUS", what));
    expect_counts(-1, 0, m, 1, what);
    expect_reg(ecc_reg(m, ECC_ERR_ADDR), cpl_err_addr(Ch, slot, 1'b1), $sformatf(
               "%s: ECC_ERR_ADDR", what));
    expect_reg(REG_ECC_STATUS, (32'h1 << ECC_STATUS_UE) | (32'h1 << (ECC_STATUS_MEM_LSB + m)),
               $sformatf("%s: ECC_STATUS", what));
    expect_reg(REG_GERR, 32'h0, $sformatf("%s: GERR (the channel is known: no fatal)", what));
    for (int k = 0; k < n; k++) check_record(k, {what, ", at the ECC halt"});
    env.end_check();
  endtask

  // A packet of n random bytes for the channel; b returns its bytes.
  local function ut_axis_pkt rx_pkt(int n, ref byte unsigned b[$]);
    ut_axis_pkt p;
    p = make_pkt(Ch, n, rng);
    b.delete();
    foreach (p.data[i]) b.push_back(p.data[i]);
    return p;
  endfunction

  // One S2MM case (kind 1: A1, 2: A2, 3: A3).
  local task case_a(int kind);
    string                  what;
    ut_exp_desc             e;
    ut_axis_pkt             p;
    ut_axis_pkt             pk      [$];
    byte unsigned           b       [$];
    bit              [31:0] crc;
    bit              [31:0] crc0;
    int                     pois;
    int                     n;
    longint unsigned        as_read;
    int                     nrec;
    bit                     ok;
    logic            [31:0] v;
    what = $sformatf("A%0d", kind);
    ut_dv_report::info($sformatf("%s: case %s (S2MM)", name, what));
    clear_case();
    env.sw.setup_chan(Ch, RingLog2, 1'b1, 0, 1, 1'b0, -1, -1, DIR_S2MM);
    ecc_clear_all();
    env.sw.wr(REG_BATCH, {16'(TimeoutA), 12'h0, 4'd4});
    env.sw.start(Ch);
    // ---------------------------------------------------------------- two waiting records
    for (int k = 0; k < 2; k++) begin
      p   = rx_pkt(150 + 7 * k, b);
      crc = ut_crc32c_ref::crc(b);
      post_buf(Len, 3 * k + 1, 1'b0, 0, e);
      note(e, ERR_OK, 64'(b.size()), 1'b1, 1'b1, crc);
      pk.push_back(p);
    end
    env.sw.ring(Ch);
    foreach (pk[i]) send_pkt(pk[i]);
    pk.delete();
    wait_written(ex, 0, 1, what);
    env.wait_cycles(20);
    void'(ut_dv_report::check(
        !ex[0].recorded && !ex[1].recorded,
        $sformatf(
            "%s: %s: a record of the first two buffers before the injection", name, what)
    ));
    b.delete();
    crc0 = ut_crc32c_ref::crc(b);  // CRC32C of no bytes
    if (kind != 2) begin
      // ---------------------------------------------------------------- A1, A3
      pois = 2;
      n    = (kind == 1) ? 3 : 40;
      if (kind == 1) arm(ECC_M_CPL_RESP, RqBytesLsb, RqBytesLsb + 1, what);
      else arm(ECC_M_CPL_RESP, 0, RqZeroPos, what);
      env.model.ecc_ue_next[Ch] = 1'b1;
      p                         = rx_pkt(n, b);
      crc                       = ut_crc32c_ref::crc(b);
      post_buf(Len, 5, 1'b0, 0, e);
      e.ecc_flip_left = 0;  // the model's ECC_UNCORR only: no data is poisoned, bytes exact
      as_read         = (kind == 1) ? (64'(n) ^ 64'h3) : 64'(n);
      note(e, ERR_ECC_UNCORR, as_read, 1'b1, 1'b1, crc);
      pk.push_back(p);
      p   = rx_pkt(170, b);
      crc = ut_crc32c_ref::crc(b);
      post_buf(Len, 9, 1'b1, crc, e);
      note(e, ERR_OK, 64'(b.size()), 1'b1, 1'b1, crc);
      pk.push_back(p);
      env.sw.ring(Ch);
      foreach (pk[i]) send_pkt(pk[i]);
      pk.delete();
      check_model(0, ERR_OK, x_bytes[0], 1'b1, what);
      check_model(1, ERR_OK, x_bytes[1], 1'b1, what);
      check_model(2, ERR_ECC_UNCORR, 64'(n), 1'b1, what);
      check_model(3, ERR_OK, x_bytes[3], 1'b1, what);
      ex[2].rec_bytes = as_read;  // the response as read (Completion writer, poisoned entries)
    end else begin
      // ---------------------------------------------------------------- A2
      pois = 3;
      n    = 2 * (STREAM_W / 8);
      p    = rx_pkt(n, b);
      crc  = ut_crc32c_ref::crc(b);
      post_buf(64'(n), 0, 1'b0, 0, e);
      note(e, ERR_OK, 64'(n), 1'b0, 1'b1, crc);
      env.model.ecc_ue_next[Ch] = 1'b1;
      post_buf(Len, 0, 1'b0, 0, e);
      e.ecc_flip_left = 0;  // the model's ECC_UNCORR only: no data is poisoned, bytes exact
      note(e, ERR_ECC_UNCORR, 64'h3, 1'b1, 1'b1, crc0);
      p.empty_last = 1'b1;
      p.pause_beat = 2;
      env.sw.ring(Ch);
      send_pkt(p);
      check_model(0, ERR_OK, x_bytes[0], 1'b1, what);
      check_model(1, ERR_OK, x_bytes[1], 1'b1, what);
      check_model(2, ERR_OK, 64'(n), 1'b0, what);
      check_model(3, ERR_ECC_UNCORR, 0, 1'b1, what);
      wait_written(ex, 2, 2, what);
      env.wait_cycles(50);
      void'(ut_dv_report::check(
          !ex[0].recorded && !ex[3].recorded && env.src.current() == p,
          $sformatf(
              "%s: %s: a record before the 0-byte end, or its beat not held back", name, what)
      ));
      arm(ECC_M_CPL_RESP, RqBytesLsb, RqBytesLsb + 1, what);
      p.released      = 1'b1;
      ex[3].rec_bytes = 64'h3;  // the response as read
    end
    ut_dv_report::info($sformatf(
                       "%s: %s: the poisoned buffer %0d: CRC32C of its bytes 0x%08h, BYTES %0d",
                       name,
                       what,
                       pois,
                       x_val[pois],
                       x_bytes[pois]
                       ));
    check_halt(ECC_M_CPL_RESP, pois, ex[pois].index, 4, what, nrec);
    // ---------------------------------------------------------------- recovery
    env.sw.wr(env.sw.ch_reg(Ch, CH_ERR_LOG), 32'h1 << ERR_LOG_VALID);
    env.sw.wr(env.sw.ch_reg(Ch, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_ERR);
    ecc_clear_all();
    env.flush_chan(Ch);
    clear_case();
    env.sw.start(Ch);
    for (int k = 0; k < 4; k++) begin
      p   = rx_pkt(60 + 31 * k, b);
      crc = ut_crc32c_ref::crc(b);
      post_buf(Len, 7 * k, k == 0, crc, e);
      note(e, ERR_OK, 64'(b.size()), 1'b1, 1'b1, crc);
      pk.push_back(p);
    end
    env.sw.ring(Ch);
    foreach (pk[i]) send_pkt(pk[i]);
    pk.delete();
    foreach (ex[k]) check_model(k, ERR_OK, x_bytes[k], 1'b1, {what, ", after the recovery"});
    env.wait_quiet(WaitCycles, ok);
    void'(ut_dv_report::check(
        ok, $sformatf("%s: %s: not finished after the recovery", name, what)
    ));
    env.wait_cycles(20);
    foreach (ex[k]) check_record(k, {what, ", after the recovery"});
    expect_reg(env.sw.ch_reg(Ch, CH_STATUS), 32'(ST_RUNNING), $sformatf(
               "%s: STATE after the recovery", what), 32'h7);
    expect_reg(env.sw.ch_reg(Ch, CH_ERR_LOG), 32'h0, $sformatf(
               "%s: ERR_LOG after the recovery", what), 32'h1 << ERR_LOG_VALID);
    expect_counts(-1, 0, -1, 0, {what, ", after the recovery"});
    env.end_check();
    // ---------------------------------------------------------------- stop
    env.sw.halt(Ch);
    expect_stopped(Ch);
    env.sw.rd(env.sw.ch_reg(Ch, CH_STATUS), v);
    void'(ut_dv_report::check(
        !v[STATUS_BUSY], $sformatf("%s: %s: BUSY after RUN = 0 (STATUS 0x%08h)", name, what, v)
    ));
    env.sw.abort(Ch);
    expect_stopped(Ch);
    env.flush_chan(Ch);
    cases++;
  endtask

  // Case B: a poisoned DESC_INDEX at the start of a batch (MM2S).
  local task case_b();
    string           what;
    ut_exp_desc      e;
    ut_exp_desc      rest   [$];
    ut_exp_desc      resumed[$];
    ut_desc          d;
    longint unsigned cb;
    longint unsigned src;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned len;
    int              pslot;
    int              n;
    int              nrec;
    bit              ok;
    bit              alone;
    what = "B";
    ut_dv_report::info($sformatf(
                       "%s: case B (MM2S, DESC_INDEX bit 0 at stored bit %0d)", name, XfIdxLsb));
    clear_case();
    env.sw.setup_chan(Ch, RingLog2, 1'b1);
    cb = ut_sw_driver::default_cpl_base(Ch) + CplOff;
    env.sw.wr(env.sw.ch_reg(Ch, CH_CPL_BASE_LO), cb[31:0]);
    env.sw.wr(env.sw.ch_reg(Ch, CH_CPL_BASE_HI), cb[63:32]);
    env.sw.cpl_base[Ch]       = cb;
    env.model.ch[Ch].cpl_base = cb;
    env.mem.fill(cb, 16 << RingLog2, 8'h00);
    ecc_clear_all();
    env.sw.wr(REG_BATCH, {16'(TimeoutB), 12'h0, 4'd4});
    env.mon.clear();
    env.sink.hold_low(0);
    env.sw.start(Ch);
    pslot = (PoisonIdx ^ IdxFlip) & ((1 << RingLog2) - 1);
    for (int k = 0; k < 8; k++) begin
      if (k == PoisonIdx) begin
        wait_reads(4, 5000, what);
        void'(ut_dv_report::check(
            env.cpl_sb.records[Ch] == 0,
            $sformatf(
                "%s: %s: a record before the injection", name, what)
        ));
        arm(ECC_M_CPL_XFER, XfIdxLsb + 1, XfIdxLsb + 3, what);
        env.model.ecc_ue_next[Ch] = 1'b1;
      end
      len = 64'(DATA_BYTES / 2 + k % (DATA_BYTES / 2));  // one beat
      src = area();
      for (longint unsigned i = 0; i < len; i++) env.mem.write_byte(src + i, byte'(rng.next()));
      d          = ut_desc::make(src, len);
      d.user_tag = 32'hEC9B_0000 | 32'(k);
      env.sw.post(Ch, d, e);
      if (k == PoisonIdx) begin
        // the specification's record of the poisoned entry: its index as read is its slot
        e.index         = pslot;
        e.ecc_flip_left = 0;  // its bytes are not touched
        note(e, ERR_ECC_UNCORR, len, 1'b1, 1'b0, 32'(pslot));
      end else begin
        note(e, ERR_OK, len, 1'b1, 1'b0, 32'(e.index));
      end
      check_model(k, x_err[k], len, 1'b1, what);
      if (k == 3 || k == 7) env.sw.ring(Ch);
    end
    if (CPL_DEPTH >= 8) begin
      // the queue takes all eight: the first two in the head entries, the others in the RAM
      wait_reads(8, 5000, what);
    end else begin
      // records 0 and 1 leave at the batch timeout; entries 4 and 5 are written while 2 and
      // 3 fill the head entries; then records 2 and 3 leave likewise and the fifth entry is
      // read from the RAM (the ECC halt: entries 6 and 7 wait for RUN)
      env.sink.stall_before_beat(2, StallB);
      wait_reads(6, StallB - 1000, what);
      env.sink.stall_before_beat(2, StallB);
      wait_chan_state(Ch, ST_ERROR, StallB - 1000, ok);
      void'(ut_dv_report::check(
          ok, $sformatf("%s: %s: no ECC halt at the read of the fifth entry", name, what)
      ));
      env.wait_cycles(50);
    end
    void'(ut_dv_report::check(
        !ex[PoisonIdx].recorded,
        $sformatf(
            "%s: %s: the poisoned entry recorded before its egress", name, what)
    ));
    env.sink.set_always();
    check_halt(ECC_M_CPL_XFER, PoisonIdx, pslot, PoisonIdx + 2, what, n);
    // ---------------------------------------------------------------- recovery
    env.sw.wr(env.sw.ch_reg(Ch, CH_ERR_LOG), 32'h1 << ERR_LOG_VALID);
    env.sw.wr(env.sw.ch_reg(Ch, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_ERR);
    ecc_clear_all();
    for (int k = n; k < ex.size(); k++) rest.push_back(ex[k]);
    expect_resume(Ch, rest, resumed);
    foreach (resumed[i]) ex[n+i] = resumed[i];
    env.sw.start(Ch);
    env.wait_quiet(WaitCycles, ok);
    void'(ut_dv_report::check(
        ok, $sformatf("%s: %s: not finished after the recovery", name, what)
    ));
    env.wait_cycles(20);
    for (int k = n; k < ex.size(); k++) check_record(k, {what, ", after the recovery"});
    expect_reg(env.sw.ch_reg(Ch, CH_STATUS), 32'(ST_RUNNING), $sformatf(
               "%s: STATE after the recovery", what), 32'h7);
    expect_counts(-1, 0, -1, 0, {what, ", after the recovery"});
    // every descriptor-port write inside the completion ring, in one 4 KB page; the
    // poisoned record alone
    nrec  = 0;
    alone = 1'b0;
    foreach (env.mon.desc_aw[i]) begin
      lo = env.mon.desc_aw[i].addr;
      hi = lo + 64'(env.mon.desc_aw[i].len * DESC_STRB_W);
      nrec += int'((hi - lo) / 16);
      if (lo == cb + 64'(16 * pslot) && hi == lo + 16) alone = 1'b1;
      ut_dv_report::info(
          $sformatf(
          "%s: %s: descriptor-port write 0x%0h, %0d records", name, what, lo, (hi - lo) / 16));
      void'(ut_dv_report::check(
          lo >= cb && hi <= cb + 64'(16 << RingLog2) && (lo >> 12) == ((hi - 1) >> 12),
          $sformatf(
              {
                "%s: %s: descriptor-port write 0x%0h to 0x%0h: outside the completion ring ",
                "0x%0h to 0x%0h or across 4 KB"
              },
              name,
              what,
              lo,
              hi,
              cb,
              cb + 64'(16 << RingLog2))
      ));
    end
    void'(ut_dv_report::check(
        alone && nrec == ex.size(),
        $sformatf(
            "%s: %s: %0d records written (expected %0d), the poisoned one alone at slot %0d: %0d",
            name,
            what,
            nrec,
            ex.size(),
            pslot,
            alone)
    ));
    env.end_check();
    env.sw.abort(Ch);
    expect_stopped(Ch);
    env.flush_chan(Ch);
    cases++;
  endtask

  virtual task body();
    bit [31:0] v;
    rng = new(env.seed, 64'hECC9_0150);
    v   = ut_crc32c_ref::check_value();
    void'(ut_dv_report::check(
        v == 32'hE306_9283, $sformatf("%s: CRC32C of \"123456789\" is 0x%08h", name, v)
    ));
    if (only == "" || only == "A1") case_a(1);
    if (only == "" || only == "A2") case_a(2);
    if (only == "" || only == "A3") case_a(3);
    if (only == "" || only == "B") case_b();
    void'(ut_dv_report::check(cases > 0, $sformatf("%s: no case ran (%s)", name, only)));
    finish_and_check(20000);
  endtask
endclass
