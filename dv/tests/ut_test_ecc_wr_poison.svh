// ecc_wr_poison: an uncorrectable error in the write engine's B-tracking table (ECC memory
// WR, instance 4) on an entry of an S2MM CRC_EN descriptor must not shift or stall the
// channel's later records (Registers, "SEC-DED ECC": a poisoned control entry of a known
// channel gives an ECC halt of that channel, accepted work finishes, software recovers
// without a core reset; Formats, "Inline CRC32C": the record of a CRC_EN descriptor that
// moved its bytes carries the CRC32C of those bytes; one completion record per descriptor).
// Stored word of an entry (Write engine, "SEC-DED ECC"; a packed word, first field on top):
// pre_err [3:0], BYTES [51:4], EOP [52], end [53], null [54], check bits from 55. A one-shot
// injection lands on the lowest writing instance of the cycle: a data pop writes the W queue
// (instance 2) in its B-tracking push's cycle, so only a null slot's push is reachable by a
// one-shot; a data entry is reached with EVERY = 1 at positions past the W queue's word.
// Channel 0, S2MM, CONT_ON_ERR set, every descriptor CRC_EN; each CRC32C is computed here
// (ut_crc32c_ref, bit-serial, checked on "123456789") and the model must agree.
// 1. A zero-byte null end poisoned so BYTES reads 3 (bits 4 and 5): behind an intact
//    one-burst descriptor, two 64-byte buffers; ECC_INJ armed with WR idle; a packet of one
//    TKEEP-zero TLAST beat (its null slot is the only WR write of its cycle), then
//    "123456789"; doorbell.
// 2. A descriptor with bytes whose null end is poisoned so BYTES reads 0: one data burst of
//    3 beats up to a burst boundary, its burst issued, ECC_INJ armed, then the empty TLAST
//    beat released (the two set bits of the byte count inverted); then "123456789".
// 3. The end flag of a data entry set: a one-burst buffer whose B waits, then a buffer
//    whose one burst is popped with EVERY = 1 on the end flag and check bit 0 (ARM must
//    still read 1 before the test writes ECC_INJ = 0, ahead of its empty TLAST beat), then
//    "123456789".
// The data port answers writes 400 cycles late and the poisoned entry waits behind a data
// entry of the channel, so it retires (the ECC halt) after the next packet's first beat was
// taken: that descriptor is accepted work (a halt ends a descriptor without bytes by a null
// slot, and a null end at the head of an empty order retires at once).
// The poisoned descriptor's record, as the Write engine page fixes it (the end and zero-byte
// flags are flops, the code ECC_UNCORR merged into the descriptor's first failing code, a
// poisoned end entry's EOP and BYTES as read with BYTES keeping the zero-ness of the pushed
// count), each field computed here from the pushed values and the injected flip:
//   case 1: ECC_UNCORR, BYTES 0, EOP 1, CRC_VALID 1 with the CRC32C of no bytes (0);
//   case 2: ECC_UNCORR, BYTES 1 (the count reads 0: bit 0 set), EOP 1, CRC_VALID 1 with
//           the CRC32C of its own bytes;
//   case 3: ECC_UNCORR, BYTES its own count and EOP 1 (from its intact null end), CRC_VALID
//           1 with the CRC32C of its own bytes.
// Checked per case: every record written at its own slot and equal to that expectation (the
// completion scoreboard compares every field of every record with it; the test reads the
// records back and compares them again); the next record has OK, 9 bytes, EOP, CRC_VALID
// and 0xE3069283; the channel enters ERROR (CONT_ON_ERR set) and reads STOPPED, ERR_LOG =
// ECC_UNCORR with the poisoned descriptor's slot (the record replaces the halt's NO_INDEX),
// IRQ_STATUS.ERR, ECC_INJ(WR).ARM cleared by the hardware (cases 1 and 2, one-shot),
// UE_CNT(WR) = 1 and every other count 0, ERR_ADDR(WR) of instance 4 with UE, GERR 0;
// recovery by clears and RUN = 1, then a CRC_EN buffer completes with its own CRC32C.
// +UT_WR_POISON_CASE=1, 2 or 3 runs one case only (0 or none: every case; any other value
// fails).

class ut_test_ecc_wr_poison extends ut_test_ecc_base;
  // B-tracking entry (Write engine, "SEC-DED ECC"): pre_err, BYTES, EOP, end, null
  localparam int BtBytesLsb = 4;
  localparam int BtEop = BtBytesLsb + 48;
  localparam int BtEnd = BtBytesLsb + 48 + 1;
  localparam int BtDw = BtBytesLsb + 48 + 3;
  localparam int BtInst = 4;  // the table's instance of memory WR
  localparam int Chan = 0;
  localparam int WaitCycles = 20000;
  // Data-port B latency while a poisoned entry waits for its B: the ECC halt (at the
  // entry's retire) comes after the next packet's first beat is taken, so that packet is
  // work the channel accepted (a halt ends a descriptor without bytes by a null slot)
  localparam int BLatency = 400;
  localparam bit [31:0] CheckCrc = 32'hE306_9283;  // "123456789" (Formats)

  ut_rng           rng;
  longint unsigned area_next;
  int              wr_lat0;
  int              cases;

  function new(ut_env env);
    super.new(env, "ecc_wr_poison");
    watchdog_cycles = 400000;
  endfunction

  // A fresh burst-aligned area of the channel (never reused).
  local function longint unsigned area();
    longint unsigned a;
    a = dst_base(Chan) + 64'h10_0000 + area_next;
    area_next += 64'h1000;
    return a;
  endfunction

  // A CRC_EN receive buffer of len bytes at dst.
  local task post_crc(input longint unsigned dst, input longint unsigned len, output ut_exp_desc e);
    ut_desc d;
    d        = s2mm_desc(dst, len);
    d.crc_en = 1'b1;
    post_s2mm_d(Chan, d, e);
  endtask

  local function ut_axis_pkt check_pkt9();
    ut_axis_pkt p;
    p = new(Chan);
    for (int i = 0; i < 9; i++) p.data.push_back(8'h31 + 8'(i));
    return p;
  endfunction

  static function bit [31:0] crc_of(ut_axis_pkt p);
    byte unsigned b[$];
    foreach (p.data[i]) b.push_back(p.data[i]);
    return ut_crc32c_ref::crc(b);
  endfunction

  // The model's expectation of an intact descriptor agrees with the test's own reading.
  local function void check_model(ut_exp_desc e, longint unsigned n, bit [31:0] crc, string what);
    void'(ut_dv_report::check(
        e.wr_ended && e.rec_bytes == n && e.rec_eop && e.err == ERR_OK && e.crc_valid &&
        e.crc == crc,
        $sformatf(
            {
              "%s: %s: the model predicts %0d bytes EOP %0d %s CRC_VALID %0d 0x%08h; ",
              "the test %0d 1 OK 1 0x%08h"
            },
            name,
            what,
            e.rec_bytes,
            e.rec_eop,
            e.err.name(),
            e.crc_valid,
            e.crc,
            n,
            crc)
    ));
  endfunction

  // The record of an intact descriptor: OK, n bytes, EOP, CRC_VALID and its own CRC32C.
  local function void check_good(ut_exp_desc e, longint unsigned n, bit [31:0] crc, string what);
    ut_cpl_rec r;
    r = cpl_rec_at(Chan, e.index);
    ut_dv_report::info($sformatf("%s: %s: slot %0d %s", name, what, e.index, r.sprint()));
    void'(ut_dv_report::check(
        e.recorded && r.phase == e.phase && r.bytes == n && r.eop && r.err == 4'(ERR_OK) &&
        r.crc_valid && r.crc == crc && r.user_tag == e.d.user_tag && r.rsvd == '0,
        $sformatf(
            {
              "%s: %s: slot %0d recorded %0d: %s code %s CRC_VALID %0d 0x%08h; ",
              "expected %0d bytes EOP 1 OK CRC32C 0x%08h"
            },
            name,
            what,
            e.index,
            e.recorded,
            r.sprint(),
            code_name(
                r.err
            ),
            r.crc_valid,
            r.crc,
            n,
            crc)
    ));
  endfunction

  // The stored-word bits that ECC_INJ with DOUBLE, BIT0 = b0 and BIT1 = b1 inverts.
  static function bit [63:0] flip_of(int b0, int b1);
    bit [63:0] m;
    m     = '0;
    m[b0] = 1'b1;
    m[b1] = 1'b1;
    return m;
  endfunction

  // BYTES of the response of a poisoned end entry whose descriptor pushed the count n
  // (Write engine, "SEC-DED ECC"): as read, n with the flipped bits inverted, except that it
  // keeps the zero-ness of n: 0 for a 0-byte descriptor, bit 0 set when a non-zero n reads 0.
  static function longint unsigned poisoned_bytes(longint unsigned n, bit [63:0] flip);
    bit [47:0] rd;
    rd = 48'(n) ^ flip[BtBytesLsb+:48];
    if (n == 0) return 0;
    if (rd == '0) return 64'h1;
    return 64'(rd);
  endfunction

  // EOP of the response of a poisoned end entry that pushed eop: as read.
  static function bit poisoned_eop(bit eop, bit [63:0] flip);
    return eop ^ flip[BtEop];
  endfunction

  // The expectation of the poisoned descriptor's record, for the scoreboards: ECC_UNCORR,
  // n bytes, EOP eop, CRC_VALID with crc (values of the test, set before any record).
  static function void expect_poisoned(ut_exp_desc e, longint unsigned n, bit eop, bit [31:0] crc);
    e.err         = ERR_ECC_UNCORR;
    e.rec_bytes   = n;
    e.rec_eop_set = 1'b1;
    e.rec_eop     = eop;
    e.crc_valid   = 1'b1;
    e.crc         = crc;
  endfunction

  // The record of the poisoned descriptor, in its own slot: ECC_UNCORR, n bytes, EOP eop,
  // CRC_VALID and crc, its phase and tag.
  local function void check_poisoned(ut_exp_desc e, longint unsigned n, bit eop, bit [31:0] crc,
                                     string what);
    ut_cpl_rec r;
    r = cpl_rec_at(Chan, e.index);
    ut_dv_report::info($sformatf(
                       "%s: %s: poisoned slot %0d %s code %s CRC_VALID %0d 0x%08h",
                       name,
                       what,
                       e.index,
                       r.sprint(),
                       code_name(
                           r.err
                       ),
                       r.crc_valid,
                       r.crc
                       ));
    void'(ut_dv_report::check(
        e.recorded && r.phase == e.phase && r.bytes == n && r.eop == eop &&
        r.err == 4'(ERR_ECC_UNCORR) && r.crc_valid && r.crc == crc &&
        r.user_tag == e.d.user_tag && r.rsvd == '0,
        $sformatf(
            {
              "%s: %s: poisoned slot %0d recorded %0d: %s code %s CRC_VALID %0d 0x%08h; ",
              "expected phase %0d, %0d bytes, EOP %0d, ECC_UNCORR, CRC32C 0x%08h, tag 0x%0h"
            },
            name,
            what,
            e.index,
            e.recorded,
            r.sprint(),
            code_name(
                r.err
            ),
            r.crc_valid,
            r.crc,
            e.phase,
            n,
            eop,
            crc,
            e.d.user_tag)
    ));
  endfunction

  // Wait for the records of the case; then the ECC halt, its logs, and the recovery.
  // one_shot: ECC_INJ(WR) was armed with EVERY = 0, so the hardware clears ARM.
  local task halt_and_recover(ut_exp_desc ep, ut_exp_desc en, bit one_shot, string what);
    bit          ok;
    logic [31:0] v;
    wait_chan_state(Chan, ST_ERROR, WaitCycles, ok);
    void'(ut_dv_report::check(
        ok,
        $sformatf(
            "%s: %s: channel %0d not in ERROR after %0d cycles", name, what, Chan, WaitCycles)
    ));
    expect_stopped(Chan, WaitCycles);
    env.wait_quiet(WaitCycles, ok);
    void'(ut_dv_report::check(
        ok, $sformatf("%s: %s: not quiet after the halt: %s", name, what, env.pending())
    ));
    env.wait_cycles(20);
    void'(ut_dv_report::check(
        ep.recorded && en.recorded,
        $sformatf(
            "%s: %s: records written: poisoned slot %0d %0d, next slot %0d %0d",
            name,
            what,
            ep.index,
            ep.recorded,
            en.index,
            en.recorded)
    ));
    if (one_shot) begin
      wait_arm_clear(ECC_M_WR, 1000, ok);
      void'(ut_dv_report::check(ok, $sformatf("%s: %s: ECC_INJ(WR).ARM not cleared", name, what)));
    end
    // the halt logs NO_INDEX; the descriptor's ECC_UNCORR record then replaces it
    expect_reg(env.sw.ch_reg(Chan, CH_ERR_LOG),
               (32'(ep.index) << 16) | (32'h1 << ERR_LOG_VALID) | 32'(ERR_ECC_UNCORR), $sformatf(
               "%s: ERR_LOG", what));
    expect_reg(env.sw.ch_reg(Chan, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_ERR, $sformatf(
               "%s: IRQ_STATUS", what), 32'h1 << IRQ_STATUS_ERR);
    expect_counts(-1, 0, ECC_M_WR, 1, what);
    env.sw.rd(ecc_reg(ECC_M_WR, ECC_ERR_ADDR), v);
    void'(ut_dv_report::check(
        v[ECC_ERR_ADDR_VALID] && v[ECC_ERR_ADDR_UE] && int'(v[15:12]) == BtInst,
        $sformatf(
            "%s: %s: ECC_ERR_ADDR(WR) 0x%08h, expected VALID, UE, instance %0d",
            name,
            what,
            v,
            BtInst)
    ));
    expect_reg(REG_GERR, 32'h0, $sformatf("%s: GERR (the channel is known: no fatal)", what));
    env.end_check();
    // recovery by software, without a core reset
    env.sw.wr(env.sw.ch_reg(Chan, CH_ERR_LOG), 32'h1 << ERR_LOG_VALID);
    env.sw.wr(env.sw.ch_reg(Chan, CH_IRQ_STATUS), '1);
    ecc_clear_all();
    env.flush_chan(Chan);
    env.sw.start(Chan);
  endtask

  // After a recovery: a CRC_EN buffer completes with its own CRC32C; RUNNING, no error.
  local task after_recovery(string what);
    ut_exp_desc e;
    ut_axis_pkt p;
    bit         ok;
    int         n0;
    n0 = env.sw.cpl_cnt[Chan];
    post_crc(area(), 64, e);
    p = make_pkt(Chan, 41, rng);
    send_pkt(p);
    env.sw.ring(Chan);
    expect_records(Chan, n0 + 1, WaitCycles);
    env.wait_quiet(WaitCycles, ok);
    env.wait_cycles(20);
    check_model(e, 41, crc_of(p), {what, ", after the recovery"});
    check_good(e, 41, crc_of(p), {what, ", after the recovery"});
    expect_reg(env.sw.ch_reg(Chan, CH_STATUS), 32'(ST_RUNNING), $sformatf(
               "%s: STATE after the recovery", what), 32'h7);
    expect_reg(env.sw.ch_reg(Chan, CH_ERR_LOG), 32'h0, $sformatf(
               "%s: ERR_LOG after the recovery", what), 32'h1 << ERR_LOG_VALID);
    expect_counts(-1, 0, -1, 0, {what, ", after the recovery"});
    env.end_check();
  endtask

  // Arm ECC_INJ(WR) and read ARM back (nothing may take the injection yet).
  local task arm_wr(logic [31:0] inj, string what);
    logic [31:0] v;
    env.sw.wr(ecc_reg(ECC_M_WR, ECC_INJ), inj);
    env.sw.rd(ecc_reg(ECC_M_WR, ECC_INJ), v);
    void'(ut_dv_report::check(
        v[ECC_INJ_ARM], $sformatf("%s: %s: ECC_INJ(WR).ARM reads 0 before the entry", name, what)
    ));
  endtask

  // Wait until the channel's data-port AW count reaches n.
  local task wait_aws(input int n, input string what, output bit ok);
    longint unsigned t0;
    t0 = env.now();
    while (wr_bursts(Chan) < n && env.now() - t0 < 4000) env.wait_cycles(1);
    ok = wr_bursts(Chan) >= n;
    void'(ut_dv_report::check(
        ok,
        $sformatf(
            "%s: %s: %0d data bursts of the channel, expected %0d before the paused beat",
            name,
            what,
            wr_bursts(
                Chan
            ),
            n)
    ));
    env.wait_cycles(30);
  endtask

  // ---------------------------------------------------------------- case 1
  local task case_zero_end();
    ut_exp_desc        ep;
    ut_exp_desc        e0;
    ut_exp_desc        e1;
    ut_axis_pkt        pp;
    ut_axis_pkt        p0;
    ut_axis_pkt        p1;
    bit                ok;
    int                aw0;
    bit         [63:0] flip;
    string             what;
    what = "case 1 (zero-byte end, BYTES reads 3)";
    ut_dv_report::info($sformatf("%s: %s", name, what));
    // an intact one-burst descriptor whose B waits: the null end retires after it
    post_crc(area(), 64'(BURST_BYTES), ep);
    pp                  = make_pkt(Chan, BURST_BYTES, rng);
    aw0                 = wr_bursts(Chan);
    env.mcfg.wr_latency = BLatency;
    send_pkt(pp);
    env.sw.ring(Chan);
    wait_aws(aw0 + 1, what, ok);
    // the case: two buffers, ECC_INJ armed with WR idle, the two packets, the doorbell
    post_crc(area(), 64, e0);
    post_crc(area(), 64, e1);
    flip = flip_of(BtBytesLsb + 0, BtBytesLsb + 1);
    arm_wr(inj_value(1'b1, 1'b0, 1'b1, BtBytesLsb + 0, BtBytesLsb + 1), what);
    p0 = new(Chan);  // no byte: one TKEEP-zero TLAST beat
    p1 = check_pkt9();
    send_pkt(p0);
    send_pkt(p1);
    check_model(ep, 64'(BURST_BYTES), crc_of(pp), {what, ", the descriptor before"});
    check_model(e0, 0, 32'h0, {what, ", descriptor 0"});
    check_model(e1, 9, CheckCrc, {what, ", descriptor 1"});
    // its null end is poisoned: 0 bytes pushed, so BYTES 0 (the CRC32C of no bytes)
    expect_poisoned(e0, poisoned_bytes(0, flip), poisoned_eop(1'b1, flip), 32'h0);
    env.sw.ring(Chan);
    halt_and_recover(e0, e1, 1'b1, what);
    env.mcfg.wr_latency = wr_lat0;
    check_good(ep, 64'(BURST_BYTES), crc_of(pp), {what, ", the descriptor before"});
    check_poisoned(e0, poisoned_bytes(0, flip), poisoned_eop(1'b1, flip), 32'h0, what);
    check_good(e1, 9, CheckCrc, {what, ", descriptor 1"});
    after_recovery(what);
    cases++;
  endtask

  // ---------------------------------------------------------------- case 2
  local task case_bytes_end();
    ut_exp_desc             e0;
    ut_exp_desc             e1;
    ut_axis_pkt             p0;
    ut_axis_pkt             p1;
    longint unsigned        n;
    longint unsigned        a;
    int                     lo;
    bit                     ok;
    int                     aw0;
    bit              [63:0] flip;
    string                  what;
    what = "case 2 (an end with bytes, BYTES reads 0)";
    ut_dv_report::info($sformatf("%s: %s", name, what));
    n  = 64'(3 * DATA_BYTES);  // two set bits: 0b11 << log2(DATA_BYTES)
    lo = $clog2(DATA_BYTES);
    a  = area() + 64'(BURST_BYTES) - n;  // the first plan ends at the burst boundary
    post_crc(a, n + 64'(BURST_BYTES), e0);
    post_crc(area(), 64, e1);
    p0            = make_pkt(Chan, int'(n), rng);
    p0.empty_last = 1'b1;
    p0.pause_beat = 3;  // the empty TLAST beat
    p1            = check_pkt9();
    send_pkt(p0);
    send_pkt(p1);
    check_model(e0, n, crc_of(p0), {what, ", descriptor 0"});
    check_model(e1, 9, CheckCrc, {what, ", descriptor 1"});
    // its null end is poisoned: n pushed, read as 0, so BYTES 1; its bytes' CRC32C is taken
    flip = flip_of(BtBytesLsb + lo, BtBytesLsb + lo + 1);
    expect_poisoned(e0, poisoned_bytes(n, flip), poisoned_eop(1'b1, flip), crc_of(p0));
    aw0                 = wr_bursts(Chan);
    env.mcfg.wr_latency = BLatency;  // the halt after the next packet's first beat
    env.sw.ring(Chan);
    wait_aws(aw0 + 1, what, ok);
    arm_wr(inj_value(1'b1, 1'b0, 1'b1, BtBytesLsb + lo, BtBytesLsb + lo + 1), what);
    p0.released = 1'b1;
    halt_and_recover(e0, e1, 1'b1, what);
    env.mcfg.wr_latency = wr_lat0;
    check_poisoned(e0, poisoned_bytes(n, flip), poisoned_eop(1'b1, flip), crc_of(p0), what);
    check_good(e1, 9, CheckCrc, {what, ", descriptor 1"});
    after_recovery(what);
    cases++;
  endtask

  // ---------------------------------------------------------------- case 3
  // The poisoned data entry is pushed behind an entry that waits for its B, so it becomes
  // the retire head only when that older entry retires; its stored end flag reads 1, but
  // whether it ends its descriptor is a flop of the push (Write engine, "SEC-DED ECC").
  local task case_data_end();
    ut_exp_desc        e0;
    ut_exp_desc        e1;
    ut_exp_desc        e2;
    ut_axis_pkt        p0;
    ut_axis_pkt        p1;
    ut_axis_pkt        p2;
    bit                ok;
    int                aw0;
    logic       [31:0] v;
    string             what;
    what = "case 3 (end flag set on a data entry, EVERY)";
    ut_dv_report::info($sformatf("%s: %s", name, what));
    post_crc(area(), 64'(BURST_BYTES), e0);  // one burst, intact: its B waits
    post_crc(area(), 64'(2 * BURST_BYTES), e1);  // one burst (poisoned), then a null end
    post_crc(area(), 64, e2);
    p0                  = make_pkt(Chan, BURST_BYTES, rng);
    p1                  = make_pkt(Chan, BURST_BYTES, rng);
    p1.empty_last       = 1'b1;
    p1.pause_beat       = BURST_BEATS;  // the empty TLAST beat
    p2                  = check_pkt9();
    aw0                 = wr_bursts(Chan);
    env.mcfg.wr_latency = BLatency;  // the halt after the next packet's first beat
    send_pkt(p0);
    env.sw.ring(Chan);
    wait_aws(aw0 + 1, what, ok);
    // the end flag and check bit 0: past every word but the table's and the AW queues'
    // (not written while the AW register is free)
    arm_wr(inj_value(1'b1, 1'b1, 1'b1, BtEnd, BtDw), what);
    send_pkt(p1);
    send_pkt(p2);
    check_model(e0, 64'(BURST_BYTES), crc_of(p0), {what, ", descriptor 0"});
    check_model(e1, 64'(BURST_BYTES), crc_of(p1), {what, ", descriptor 1"});
    check_model(e2, 9, CheckCrc, {what, ", descriptor 2"});
    // its data entry is poisoned, its null end intact: that end gives the response (its
    // own count, EOP 1) and the code is ECC_UNCORR, the descriptor's first failing code
    expect_poisoned(e1, 64'(BURST_BYTES), 1'b1, crc_of(p1));
    wait_aws(aw0 + 2, what, ok);
    // EVERY = 1: ARM stays 1 until software writes it 0
    env.sw.rd(ecc_reg(ECC_M_WR, ECC_INJ), v);
    void'(ut_dv_report::check(
        v[ECC_INJ_ARM] && v[ECC_INJ_EVERY],
        $sformatf(
            "%s: %s: ECC_INJ(WR) 0x%08h with EVERY after the data entry: ARM must read 1",
            name,
            what,
            v)
    ));
    env.sw.wr(ecc_reg(ECC_M_WR, ECC_INJ), 32'h0);
    p1.released = 1'b1;
    halt_and_recover(e1, e2, 1'b0, what);
    env.mcfg.wr_latency = wr_lat0;
    check_good(e0, 64'(BURST_BYTES), crc_of(p0), {what, ", descriptor 0"});
    check_poisoned(e1, 64'(BURST_BYTES), 1'b1, crc_of(p1), what);
    check_good(e2, 9, CheckCrc, {what, ", descriptor 2"});
    after_recovery(what);
    cases++;
  endtask

  virtual task body();
    bit [31:0] v;
    int        which;
    rng = new(env.seed, 64'hECC7_B7A0);
    v   = ut_crc32c_ref::check_value();
    void'(ut_dv_report::check(
        v == 32'hE306_9283, $sformatf("%s: CRC32C of \"123456789\" is 0x%08h", name, v)
    ));
    which = 0;  // 0: every case
    void'($value$plusargs("UT_WR_POISON_CASE=%d", which));
    void'(ut_dv_report::check(
        which >= 0 && which <= 3,
        $sformatf(
            "%s: +UT_WR_POISON_CASE=%0d: no such case (1 to 3, or 0 for all)", name, which)
    ));
    wr_lat0 = env.mcfg.wr_latency;
    cases   = 0;
    open_s2mm(Chan, 5);
    ecc_clear_all();
    if (which == 0 || which == 1) case_zero_end();
    if (which == 0 || which == 2) case_bytes_end();
    if (which == 0 || which == 3) case_data_end();
    void'(ut_dv_report::check(
        cases == ((which == 0) ? 3 : 1),
        $sformatf(
            "%s: %0d cases ran (+UT_WR_POISON_CASE=%0d)", name, cases, which)
    ));
    finish_and_check(WaitCycles);
  endtask
endclass
