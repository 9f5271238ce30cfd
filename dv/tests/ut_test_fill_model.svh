// fill_model: the fill parts of the bench against cases worked out by hand from the
// specification (the engine stays in reset; a model, memory and memory scoreboard of its
// own). Model: the bytes of each FILL_MODE (a constant byte with the other pattern bits
// set; the 64-bit pattern from byte 0 again after 8 bytes; the 32-bit words seed, seed + 1,
// ... wrapping from 0xFFFF_FFFF to 0, little-endian), counted along the block, not the
// addresses, at an unaligned head; a 1-D plan split at the burst limit; a 3-D block with
// negative strides (byte k at the destination address of k); a keyhole destination (FIXED
// bursts at the word, bytes from lane 0); no read of a fill; the codes: the first failing
// burst in address-walk order (WR_SLAVE, WR_DECODE), early INTERNAL, WR_DECODE for the
// destination range, DESC_FORMAT for FILL_MODE 3 and for a fill on a channel of a direction
// that does not take it, the source fields unused. The memory scoreboard passes the model's
// bursts written as predicted (guard bands included) and reports a byte of a guard band
// written.
class ut_test_fill_model extends ut_test_fill_base;
  ut_model        m;
  ut_axi_port_cfg cfg;
  ut_mem          mem;
  ut_mem_sb       msb;
  int             idx;

  localparam longint unsigned W = 64'(DATA_BYTES);
  localparam longint unsigned B = 64'(BURST_BYTES);

  function new(ut_env env);
    super.new(env, "fill_model");
    watchdog_cycles = 20000;
  endfunction

  virtual function bit uses_engine();
    return 1'b0;
  endfunction

  local function void verify(bit cond, string what);
    void'(ut_dv_report::verify(cond, $sformatf("fill_model: %s", what)));
  endfunction

  local function ut_exp_desc pred(int c, ut_desc d);
    d.user_tag = 32'hF11E_0000 | 32'(idx);
    return m.predict(c, idx++ % 16, 1'b1, d);
  endfunction

  // Byte k of e's bursts, in transfer order.
  local function byte unsigned burst_byte(ut_exp_desc e, int k);
    foreach (e.bursts[i]) begin
      if (k < e.bursts[i].fill) return e.bursts[i].data[k];
      k -= e.bursts[i].fill;
    end
    return 8'hXX;
  endfunction

  // The bytes of e against a list worked out by hand (from byte 0).
  local function void expect_list(ut_exp_desc e, byte unsigned want[$], string what);
    foreach (want[i]) begin
      if (burst_byte(e, i) != want[i]) begin
        verify(1'b0, $sformatf(
               "%s: byte %0d is 0x%02h, expected 0x%02h", what, i, burst_byte(e, i), want[i]));
        return;
      end
    end
  endfunction

  // The memory port writes e's bursts (committed ones) and answers them.
  local function void play(ut_exp_desc e, longint unsigned t);
    ut_axi_burst              b;
    logic        [DATA_W-1:0] d;
    int                       bt;
    int                       ln;
    foreach (e.bursts[i]) begin
      b             = new();
      b.is_write    = 1'b1;
      b.id          = AXI_ID_W'(e.bursts[i].chan);
      b.addr        = e.bursts[i].addr;
      b.len         = e.bursts[i].beats();
      b.size        = 3'($clog2(DATA_BYTES));
      b.burst       = e.bursts[i].fixed ? AXI_BURST_FIXED : AXI_BURST_INCR;
      b.cache       = e.bursts[i].cache;
      b.prot        = e.bursts[i].prot;
      b.qos         = e.bursts[i].qos;
      b.resp        = e.bursts[i].resp;
      b.valid_cycle = t;
      b.seq         = e.bursts[i].seq;
      for (int k = 0; k < b.len; k++) begin
        b.wstrb.push_back(e.bursts[i].strb(k));
        b.wdata.push_back('0);
      end
      for (int k = 0; k < e.bursts[i].fill; k++) begin
        e.bursts[i].place(k, bt, ln);
        d           = b.wdata[bt];
        d[8*ln+:8]  = e.bursts[i].data[k];
        b.wdata[bt] = d;
        if (e.bursts[i].committed()) begin
          mem.write_byte(e.bursts[i].byte_addr(mem, k), e.bursts[i].data[k]);
        end
      end
      msb.write_done("data", b, t);
      msb.b_done("data", b, t + 1);
    end
  endfunction

  virtual task body();
    ut_exp_desc      e;
    ut_desc          d;
    byte unsigned    want[$];
    longint unsigned t;
    longint unsigned top;
    longint unsigned a;
    int              n0;
    mem = new();
    cfg = new("data", DATA_BYTES);
    m   = new(mem, cfg);
    msb = new(m, mem);
    for (int c = 0; c < NUM_CH; c++) begin
      m.ch[c].ring_log2   = 4;
      m.ch[c].cont_on_err = 1'b1;
      m.ch[c].dir         = DIR_MM2MM;
    end
    if (NUM_CH > 1) m.ch[1].dir = DIR_MM2S;
    t = dst_base(0);
    top = 64'h1 << ADDR_W;
    // FILL_MODE 0: the byte of bits 7:0 only
    e = pred(0,
             ut_desc::make_fill(t + 64'd5, 64'd3, 1, 1, 0, 0, 1'b0, 2'd0, 64'hFFFF_FFFF_FFFF_FFA5));
    want = '{8'hA5, 8'hA5, 8'hA5};
    verify(e.fill && e.wr && e.err == ERR_OK && e.bursts.size() == 1 && e.bursts[0].addr == t + 5,
           "mode 0: one burst at the head");
    expect_list(e, want, "mode 0");
    play(e, 100);
    // FILL_MODE 1: bytes 0 to 7 of the pattern, little-endian, again from byte 0
    e = pred(
        0,
        ut_desc::make_fill(
            t + 64'h1000 + 64'd3, 64'd11, 1, 1, 0, 0, 1'b0, 2'd1, 64'h0807_0605_0403_0201)
    );
    want = '{8'h01, 8'h02, 8'h03, 8'h04, 8'h05, 8'h06, 8'h07, 8'h08, 8'h01, 8'h02, 8'h03};
    expect_list(e, want, "mode 1");
    play(e, 200);
    // FILL_MODE 2: words seed, seed + 1, ... little-endian, wrapping at 2**32; bits 63:32
    // are not part of the seed
    e = pred(
        0,
        ut_desc::make_fill(
            t + 64'h2000 + 64'd1, 64'd14, 1, 1, 0, 0, 1'b0, 2'd2, 64'h1234_5678_FFFF_FFFE)
    );
    want = '{
        8'hFE,
        8'hFF,
        8'hFF,
        8'hFF,
        8'hFF,
        8'hFF,
        8'hFF,
        8'hFF,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h01,
        8'h00
    };
    expect_list(e, want, "mode 2");
    play(e, 300);
    // a plan split at the burst limit, with the words of mode 2 counted along the block
    e = pred(
        0,
        ut_desc::make_fill(
            t + 64'h3000 + 64'd9, 2 * B + 3, 1, 1, 0, 0, 1'b0, 2'd2, 64'h0000_0000_0000_0100)
    );
    verify(
        e.bursts.size() == 3 && e.bursts[0].fill == int'(B - 9) && e.bursts[2].fill == 12 &&
           e.bursts[1].addr == t + 64'h3000 + B,
        $sformatf("1-D plan: %0d bursts", e.bursts.size()));
    // byte B - 9 (the first of burst 1) is byte (B - 9) mod 4 of word 0x100 + (B - 9) div 4
    a = 64'h100 + (B - 9) / 4;
    verify(e.bursts[1].data[0] == byte'(a >> (8 * ((B - 9) % 4))),
           "1-D plan: first byte of burst 1");
    play(e, 400);
    // 3-D, negative strides: 2 rows of W + 3 bytes, 2 planes
    d = ut_desc::make_fill(t + 64'h8000 + 64'd2, W + 3, 2, 2, -int'(2 * W), -int'(8 * W), 1'b0,
                           2'd2, 64'h10);
    e = pred(0, d);
    // byte W + 3 (row 1, offset 0) at t + 0x8002 - 2W; byte 2(W + 3) (plane 1) at - 8W
    foreach (e.bursts[i]) begin
      if (e.bursts[i].addr == t + 64'h8000 + 64'd2 - 2 * W) begin
        verify(e.bursts[i].data[0] == pat_byte(2'd2, 64'h10, W + 3), "3-D: first byte of row 1");
      end
      if (e.bursts[i].addr == t + 64'h8000 + 64'd2 - 8 * W) begin
        verify(e.bursts[i].data[0] == pat_byte(2'd2, 64'h10, 2 * (W + 3)),
               "3-D: first byte of plane 1");
      end
    end
    verify(e.bursts.size() >= 4 && e.rec_bytes == 4 * (W + 3), "3-D plan");
    play(e, 500);
    // keyhole destination: FIXED bursts at the word, bytes from lane 0
    e = pred(
        0,
        ut_desc::make_fill(
            t + 64'h9000 + 64'd7, B + 5, 1, 1, 0, 0, 1'b1, 2'd1, 64'h0807_0605_0403_0201)
    );
    verify(
        e.bursts.size() == 2 && e.bursts[0].fixed && e.bursts[0].addr == t + 64'h9000 &&
           e.bursts[1].fill == 5 && e.bursts[1].data[0] == 8'h01,
        "keyhole: two FIXED bursts at the word");
    play(e, 600);
    // codes: first failing burst in address-walk order
    cfg.add_range(t + 64'hA000 + B + 64'd1, t + 64'hA000 + B + 64'd1, AXI_RESP_DECERR, 1'b0, 1'b1);
    cfg.add_range(t + 64'hA000 + 3 * B, t + 64'hA000 + 3 * B, AXI_RESP_SLVERR, 1'b0, 1'b1);
    e = pred(0, ut_desc::make_fill(t + 64'hA000, 4 * B, 1, 1, 0, 0, 1'b0, 2'd0, 64'h1));
    verify(e.err == ERR_WR_DECODE && e.cp_fail_burst == 1 && e.rec_bytes == 4 * B,
           "DECERR in burst 1 before SLVERR in burst 3");
    play(e, 700);
    cfg.add_range(t + 64'hB000, t + 64'hB000, AXI_RESP_EXOKAY, 1'b0, 1'b1);
    e = pred(0, ut_desc::make_fill(t + 64'hB000, 2 * B, 1, 1, 0, 0, 1'b0, 2'd0, 64'h2));
    verify(e.err == ERR_WR_SLAVE && e.cp_fail_burst == 0, "EXOKAY: WR_SLAVE");
    play(e, 800);
    // a fill reads nothing: an error range on reads of its destination does not matter
    cfg.add_range(t + 64'hC000, t + 64'hC0FF, AXI_RESP_SLVERR, 1'b1, 1'b0);
    e = pred(0, ut_desc::make_fill(t + 64'hC000, 64'd100, 1, 1, 0, 0, 1'b0, 2'd1, 64'h3));
    verify(e.err == ERR_OK, "read error range on the destination");
    play(e, 900);
    // early codes: 0 bytes, no burst, EOP = the descriptor's flag
    d     = ut_desc::make_fill(t, 0, 1, 1, 0, 0, 1'b0, 2'd0, 64'h0);
    d.eop = 1'b0;
    e     = pred(0, d);
    verify(
        e.err == ERR_INTERNAL && e.rec_bytes == 0 && e.bursts.size() == 0 && !e.wr &&
           e.rec().eop == 1'b0,
        "zero length");
    d     = ut_desc::make_fill(top - 64'd4, 16, 1, 1, 0, 0, 1'b0, 2'd0, 64'h0);
    d.sop = 1'b0;
    e     = pred(0, d);
    verify(e.err == ERR_WR_DECODE && e.bursts.size() == 0 && e.rec().eop, "destination beyond");
    e = pred(0, ut_desc::make_fill(top - 64'd4, 0, 1, 1, 0, 0, 1'b0, 2'd0, 64'h0));
    verify(e.err == ERR_INTERNAL, "zero length before the range");
    e = pred(0, ut_desc::make_fill(top - 64'd4, 0, 1, 1, 0, 0, 1'b0, 2'd3, 64'h0));
    verify(e.err == ERR_DESC_FORMAT, "FILL_MODE 3 before zero length");
    d          = ut_desc::make_fill(t + 64'hD000, 64'd20, 1, 1, 0, 0, 1'b0, 2'd0, 64'h4);
    d.src_addr = top - 64'd1;
    e          = pred(0, d);
    verify(e.err == ERR_OK && e.bursts.size() == 1, "source fields unused");
    play(e, 1000);
    if (NUM_CH > 1) begin
      e = pred(1, ut_desc::make_fill(t + 64'hE000, 64'd40, 1, 1, 0, 0, 1'b0, 2'd0, 64'h5));
      verify(e.err == ERR_DESC_FORMAT && !e.fill && e.data.size() == 0,
             "a fill on an MM2S channel");
    end
    // the scoreboard passes what was played, then reports a guard byte changed once
    msb.end_check();
    verify(msb.guard_checked > 0 && msb.bursts_ok > 0 && msb.mismatches == 0, $sformatf(
           "scoreboard: %0d guarded bytes, %0d bursts matched, %0d mismatched",
           msb.guard_checked,
           msb.bursts_ok,
           msb.mismatches
           ));
    ut_dv_report::capture = 1'b1;
    n0                    = ut_dv_report::captured;
    mem.write_byte(t + 64'd8 + 64'd1, 8'h5A ^ mem.read_byte(t + 64'd9));  // next to the first fill
    msb.guard_check();
    verify(ut_dv_report::captured == n0 + 1, "guard band write not reported");
    ut_dv_report::capture = 1'b0;
  endtask
endclass
