// ut_test_fill_base: common frame of the fill tests (OPCODE FILL). Builds on the copy
// frame (MM2MM channels, fresh source and destination areas per channel, background copy,
// S2MM and MM2S traffic, the data-port monitor). Helpers:
// - post_fill(): a fill descriptor posted through the software layer (SOP = EOP = 1, a
//   running user tag); the reference model predicts it (destination plan, pattern bytes,
//   record, code, guard bands of two words around every destination row, checked by the
//   memory scoreboard at the end).
// - rand_fill(): a random fill of a channel in a fresh destination area: mode, pattern or
//   seed, 1-D at any head offset and length, 3-D with signed row and plane strides, or a
//   keyhole destination (a plain word, or a FIFO window of its own).
// - The bench's own reading of the specification, without the model: pat_byte() (the
//   byte k of the block for each FILL_MODE) and the destination address of byte k from the
//   specification's formula; check_filled() walks the destination of a completed fill
//   against them (a keyhole word without a window: the last byte written into each lane;
//   a FIFO window of one fill: its backing range from its start); check_fills() does it for
//   every fill posted with code OK and a record, not drained or aborted.
// - Background fills: channels in bg_fill get random fills kept topped up by topup().
virtual class ut_test_fill_base extends ut_test_perf_copy_base;
  ut_exp_desc fl_descs[$];
  bit fl_dropped[longint];  // drained or aborted (by desc_key): not checked
  int fl_win_next[NUM_CH];  // FIFO windows made for keyhole fills of each channel
  int bg_fill[$];
  int bg_fill_depth = 3;
  int bg_fill_max = 4 * BURST_BYTES;
  int fills_checked;

  localparam longint unsigned FW = 64'(DATA_BYTES);

  function new(ut_env env, string name);
    super.new(env, name);
  endfunction

  // ------------------------------------------------------------ the bench's reading
  // Byte k of a fill block: FILL_MODE 0 the constant byte (pattern bits 7:0); 1 byte k mod 8
  // of the 64-bit pattern, little-endian; 2 byte k mod 4, little-endian, of the 32-bit
  // word number k div 4, which is the seed (pattern bits 31:0) plus k div 4 modulo 2**32.
  static function byte unsigned pat_byte(bit [1:0] mode, bit [63:0] p, longint unsigned k);
    int unsigned word;
    case (mode)
      2'd0: return p[7:0];
      2'd1: return byte'(p >> (8 * (k & 64'h7)));
      default: begin
        word = int'(p[31:0]) + int'(k >> 2);
        return byte'(word >> (8 * (k & 64'h3)));
      end
    endcase
  endfunction

  // Address of byte k of the destination (plane, row, offset of the specification).
  static function longint unsigned fill_addr(ut_desc d, longint unsigned k);
    longint r;
    longint p;
    if (d.dst_keyhole) return (d.dst_addr & ~(FW - 1)) + (k % FW);
    r = longint'((k / 64'(d.x_len)) % 64'(d.y_count));
    p = longint'(k / (64'(d.x_len) * 64'(d.y_count)));
    return 64'(longint'(d.dst_addr) + p * longint'(d.dst_z_stride) + r * longint'(d.dst_y_stride) +
               longint'(k % 64'(d.x_len)));
  endfunction

  // The destination of fill d, completed and not written over since, holds its bytes.
  function bit check_filled(ut_desc d, string what);
    longint unsigned n;
    longint unsigned a;
    byte unsigned    v;
    byte unsigned    want;
    int              win;
    n   = d.nbytes();
    win = d.dst_keyhole ? env.mem.find_window(d.dst_addr & ~(FW - 1)) : -1;
    for (longint unsigned k = 0; k < n; k++) begin
      if (win >= 0) begin
        a = env.mem.windows[win].base + k;
      end else begin
        // a keyhole word: only the last byte of each lane stays
        if (d.dst_keyhole && k + FW < n) continue;
        a = fill_addr(d, k);
      end
      v    = env.mem.read_byte(a);
      want = pat_byte(d.fill_mode, d.fill_pattern, k);
      if (v != want) begin
        return ut_dv_report::check(
            1'b0,
            $sformatf(
                "%s: %s: destination byte %0d at 0x%0h holds 0x%02h, the fill gives 0x%02h (%s)",
                name,
                what,
                k,
                a,
                v,
                want,
                d.sprint())
        );
      end
    end
    fills_checked++;
    return 1'b1;
  endfunction

  // Every fill posted with code OK and a record, not drained or aborted, against the
  // bench's reading.
  function void check_fills();
    int n;
    n = 0;
    foreach (fl_descs[i]) begin
      if (!fl_descs[i].recorded || fl_descs[i].err != ERR_OK) continue;
      if (fl_dropped.exists(desc_key(fl_descs[i]))) continue;
      void'(check_filled(
          fl_descs[i].d, $sformatf("fill %0d of ch%0d", fl_descs[i].seq, fl_descs[i].chan)
      ));
      n++;
    end
    ut_dv_report::info($sformatf(
                       "%s: %0d fill descriptors posted, %0d destinations walked by the bench",
                       name,
                       fl_descs.size(),
                       n
                       ));
  endfunction

  // Channel c was drained or aborted: its fills without a record are not walked.
  function void forget_fills(int c);
    foreach (fl_descs[i]) begin
      if (fl_descs[i].chan == c && !fl_descs[i].recorded) fl_dropped[desc_key(fl_descs[i])] = 1'b1;
    end
  endfunction

  // Data-port read bursts of channel c so far.
  function int rd_bursts_of(int c);
    return env.mport.stats.rd_bursts_per_id[c];
  endfunction

  // Wait until channel c has had n data-port write bursts; a timeout fails the test.
  task wait_wr_bursts(int c, int n, int timeout = 50000);
    longint unsigned t0;
    t0 = env.now();
    while (wr_bursts(c) < n && env.now() - t0 < longint'(timeout)) env.wait_cycles(1);
    void'(ut_dv_report::check(
        wr_bursts(
            c
        ) >= n,
        $sformatf(
            "%s: ch%0d has %0d write bursts after %0d cycles, expected %0d",
            name,
            c,
            wr_bursts(
                c
            ),
            timeout,
            n)
    ));
  endtask

  // ------------------------------------------------------------ posting
  // Post fill descriptor d on channel c (SOP = EOP = 1 unless keep_flags, a running tag).
  task post_fill(input int c, input ut_desc d, output ut_exp_desc e, input bit keep_flags = 1'b0);
    if (!keep_flags) begin
      d.sop = 1'b1;
      d.eop = 1'b1;
    end
    d.user_tag = 32'hF000_0000 | (32'(c) << 20) | (32'(env.sw.posted[c]) & 32'hF_FFFF);
    env.sw.post(c, d, e);
    fl_descs.push_back(e);
  endtask

  // The model's expectation e is a fill with the record the case has.
  function bit expect_fill(ut_exp_desc e, longint unsigned nbytes, err_e err, string what);
    return ut_dv_report::check(
        e.fill && e.rec_bytes == nbytes && e.err == err,
        $sformatf(
            "%s: %s: model predicts fill %0d, %0d bytes, code %0d; the case: %0d bytes, code %0d",
            name,
            what,
            e.fill,
            e.rec_bytes,
            e.err,
            nbytes,
            err)
    );
  endfunction

  // A random pattern for mode m (mode 0: the byte in bits 7:0, the other bits random too,
  // as the specification ignores them).
  static function bit [63:0] rand_pattern(ut_rng rng);
    return {32'(rng.next()), 32'(rng.next())};
  endfunction

  // A random fill descriptor of channel c in a fresh destination area: kind 0 1-D, 1 3-D,
  // 2 keyhole (plain word or FIFO window); kind < 0 draws it (60 % 1-D, 30 % 3-D, 10 %
  // keyhole). Mode < 0: drawn.
  function ut_desc rand_fill(int c, ut_rng rng, int kind = -1, int mode = -1,
                             longint unsigned max_len = 4 * BURST_BYTES);
    ut_desc                d;
    longint unsigned       n;
    longint unsigned       a;
    int                    x;
    int                    y;
    int                    z;
    int                    ys;
    int                    zs;
    bit              [1:0] md;
    if (kind < 0) kind = rng.chance(60) ? 0 : rng.chance(75) ? 1 : 2;
    md = (mode < 0) ? 2'(rng.range(0, 2)) : 2'(mode);
    case (kind)
      0: begin
        case (rng.range(
            0, 4
        ))
          0:       n = rng.range(1, FW);
          1:       n = rng.range(1, 64'(BURST_BYTES));
          default: n = rng.range(1, max_len);
        endcase
        a = alloc_dst(c, n + 64'h2100);
        // a fresh area: any head offset, or just before a 4 KB boundary
        if (rng.chance(20)) a = ((a + 64'hFFF) & ~64'hFFF) + 64'h1000 - rng.range(1, 2 * FW);
        else a = a + rng.range(0, FW - 1);
        d = ut_desc::make_fill(a, n, 1, 1, 0, 0, 1'b0, md, rand_pattern(rng));
      end
      1: begin
        x = int'(rng.range(1, 64'(2 * BURST_BYTES)));
        y = int'(rng.range(1, 4));
        z = int'(rng.range(1, 3));
        ys = x + int'(rng.range(0, 2 * FW));
        zs = y * ys + int'(rng.range(0, 3 * FW));
        // the base in the middle of an area that holds the extent with either sign
        a = alloc_dst(c, 64'(2 * (z * zs + 512))) + 64'(z * zs + 256) + rng.range(0, FW - 1);
        d = ut_desc::make_fill(
            a,
            64'(x),
            y,
            z,
            rng.chance(
                50
            ) ? -ys : ys,
            rng.chance(
                50
            ) ? -zs : zs,
            1'b0,
            md,
            rand_pattern(
                rng)
        );
      end
      default: begin
        // rows of a keyhole side are not separated: x bytes, one or two rows
        x = int'(rng.range(1, 64'(3 * BURST_BYTES / 2)));
        y = int'(rng.range(1, 2));
        n = 64'(x * y);
        a = alloc_dst(c, 64'h400) + 64'h100 + rng.range(0, FW - 1);
        d = ut_desc::make_fill(a, 64'(x), y, 1, 0, 0, 1'b1, md, rand_pattern(rng));
        if (rng.chance(50)) begin
          // a FIFO window of its own behind the keyhole word
          void'(env.mem.add_window(
              a & ~(FW - 1), (a & ~(FW - 1)) + FW - 1, alloc_dst(c, n + 64'h200), n + 64'h100
          ));
        end
      end
    endcase
    return d;
  endfunction

  // ------------------------------------------------------------ background fills
  // Keep the background channels busy, the fill channels of bg_fill too.
  virtual task topup();
    ut_exp_desc e;
    int         c;
    int         n;
    super.topup();
    foreach (bg_fill[i]) begin
      c = bg_fill[i];
      void'(env.sw.poll(c));
      if (env.sw.outstanding(c) >= bg_fill_depth) continue;
      n = bg_fill_depth - env.sw.outstanding(c);
      for (int k = 0; k < n; k++) begin
        post_fill(c, rand_fill(c, brng, -1, -1, 64'(bg_fill_max)), e);
      end
      env.sw.ring(c);
    end
  endtask

  // Stop topping up, wait for every expectation, run the end checks and the bench's walks.
  task finish_fills(int timeout = 200000);
    bg_fill.delete();
    finish_copies(timeout);
    check_fills();
  endtask
endclass
