// mm2mm_err_order_random: the record code of a copy descriptor with a read error and a write
// error is the first failing event in transfer order (Descriptor and record formats, error
// codes: MM2MM), random. Seeds 1 to 3, both configurations; copy channels 0 to 3 (link-
// bringup 0 and 1), 6 descriptors each (link-bringup 12), posted before one doorbell per
// channel, each in fresh source and destination areas of its own. Per descriptor, at
// random: X_LEN of 1 byte to 3 bursts, Y_COUNT 1 to 3 and Z_COUNT 1 to 2 with strides of
// either sign and gaps between rows, any lane offset on each side, the first row across a
// 4 KB boundary on either side (or both), a keyhole source or destination (or both); and
// the error ranges of the data port: a failing source beat (SLVERR, DECERR or EXOKAY) at
// the word of a random source byte and a failing write burst (SLVERR, DECERR or EXOKAY) at
// a random destination byte, both (most descriptors), one of them, or none. For two thirds
// of the descriptors with both errors the read error is on the first bytes after the
// destination burst that holds the write error (its end from the burst-length boundary,
// the row end and 4 KB), which often share a source burst or packed beat with that
// burst's last bytes (the write comes first unless the failing source word also holds
// bytes of that burst); for the others later in that burst or up to two bursts before it
// (the read comes first). Expected codes come only from the reference model
// (ut_model::copy_code); the records, the written bytes (memory scoreboard; the data of a
// failing read is written) and, after the run, every destination byte against its source
// byte (the bench's own check; bytes of a write burst answered SLVERR or DECERR are not
// committed by the memory model and not compared) are checked. The test counts, among the
// descriptors with both errors, those whose code is the read's (read first) and those
// whose code is the write's (write first), logs both counts and the number with both
// events in the same or adjacent destination bursts, and fails unless both orders
// occurred.
class ut_test_mm2mm_err_order_random extends ut_test_mm2mm_base;
  localparam longint unsigned Area = 64'h2_0000;  // bytes of a descriptor's area per side
  localparam longint unsigned Mid = 64'h1_0000;  // first row's start in the area (4 KB aligned)

  int n_rd_first;
  int n_wr_first;
  int n_rd_only;
  int n_wr_only;
  int n_none;
  int n_adjacent;

  function new(ut_env env);
    super.new(env, "mm2mm_err_order_random");
    watchdog_cycles = 600000;
  endfunction

  static function logic [1:0] rand_resp(ut_rng rng);
    case (rng.range(
        0, 2
    ))
      0:       return AXI_RESP_SLVERR;
      1:       return AXI_RESP_DECERR;
      default: return AXI_RESP_EXOKAY;
    endcase
  endfunction

  // Start of a side's first row in the area at a: across a 4 KB boundary (4k set) or at a
  // random offset in the page (any lane offset either way).
  static function longint unsigned rand_start(ut_rng rng, longint unsigned a, longint unsigned x,
                                              bit cross4k);
    longint unsigned back;
    if (cross4k && x > 1) begin
      back = rng.range(1, (x - 1 < 64'(2 * BURST_BYTES)) ? x - 1 : 64'(2 * BURST_BYTES));
      return a + Mid - back;
    end
    return a + Mid + rng.range(0, 64'hFFF);
  endfunction

  // Signed row and plane strides of a side: rows of x bytes with a gap of 0 to 2 words, in
  // either direction; planes past all rows of the previous one, in either direction.
  static function void rand_strides(ut_rng rng, longint unsigned x, int y, output int ys,
                                    output int zs);
    longint unsigned g;
    longint unsigned yspan;
    g     = rng.range(0, 64'(2 * DATA_BYTES));
    ys    = int'(x + g);
    yspan = 64'(y) * (x + g);
    zs    = int'(yspan + rng.range(0, 64'(DATA_BYTES)));
    if (rng.chance(25)) ys = -ys;
    if (rng.chance(25)) zs = -zs;
  endfunction

  // Destination burst (index into e.bursts) that holds transfer byte k, or -1.
  static function int burst_of(ut_exp_desc e, longint k);
    longint pos;
    pos = 0;
    foreach (e.bursts[j]) begin
      pos += e.bursts[j].fill;
      if (k < pos) return j;
    end
    return -1;
  endfunction

  static function bit resp_fails(logic [1:0] r);
    return r == AXI_RESP_SLVERR || r == AXI_RESP_DECERR || r == AXI_RESP_EXOKAY;
  endfunction

  // One random copy on channel c, area index i; its error ranges are added before it is
  // posted (the model reads them at prediction). Returns the expectation.
  task one(input int c, input int i, input ut_rng rng, input bit read_after, output ut_exp_desc e);
    ut_desc          d;
    longint unsigned x;
    longint unsigned n;
    longint unsigned sa;
    longint unsigned da;
    longint unsigned kw;
    longint unsigned kr;
    longint unsigned kend;
    longint unsigned a;
    longint          t;
    int              y;
    int              z;
    int              sys;
    int              szs;
    int              dys;
    int              dzs;
    bit              skh;
    bit              dkh;
    int              mode;
    x = rng.range(1, 64'(3 * BURST_BYTES));
    y = int'(rng.range(1, 3));
    z = int'(rng.range(1, 2));
    // keep each copy within 8 bursts
    while (x * 64'(y) * 64'(z) > 64'(8 * BURST_BYTES)) begin
      if (z > 1) z--;
      else if (y > 1) y--;
      else x = x / 2;
    end
    skh = rng.chance(15);
    dkh = rng.chance(15);
    sa  = rand_start(rng, cp_src(c) + 64'(i) * Area, x, rng.chance(40));
    da  = rand_start(rng, cp_dst(c) + 64'(i) * Area, x, rng.chance(40));
    rand_strides(rng, x, y, sys, szs);
    rand_strides(rng, x, y, dys, dzs);
    d    = ut_desc::make_copy(sa, da, x, y, z, sys, szs, dys, dzs, skh, dkh);
    n    = d.nbytes();
    // 0: both errors, 1: read only, 2: write only, 3: none
    mode = (rng.range(0, 99) < 70) ? 0 : int'(rng.range(1, 3));
    kw   = rng.range(0, n - 1);
    // first transfer byte after the destination burst that holds byte kw (the burst ends at
    // the burst-length boundary, the row end or 4 KB; a keyhole destination's bursts are
    // BURST_BYTES of the transfer and its word fails in all of them)
    if (dkh) begin
      kend = 64'(BURST_BYTES);
    end else begin
      a    = side_addr(da, x, y, dys, dzs, dkh, kw);
      kend = 64'(BURST_BYTES) - (a % 64'(BURST_BYTES));
      if (x - (kw % x) < kend) kend = x - (kw % x);
      if (64'h1000 - (a % 64'h1000) < kend) kend = 64'h1000 - (a % 64'h1000);
      kend = kw + kend;
    end
    if (mode == 0 && read_after) begin
      // the next bytes after the failing burst: the same source burst or packed beat
      kr = kend + rng.range(0, 64'(2 * DATA_BYTES));
    end else if (mode == 0 && rng.chance(50)) begin
      // later in the failing burst itself
      kr = (kend > kw + 1) ? kw + rng.range(0, kend - kw - 1) : kw;
    end else if (mode == 0) begin
      t  = longint'(kw) - longint'(rng.range(0, 64'(2 * BURST_BYTES)));
      kr = (t < 0) ? 0 : 64'(t);
    end else begin
      kr = rng.range(0, n - 1);
    end
    if (kr >= n) kr = n - 1;
    if (mode == 0 || mode == 1) begin
      a = side_addr(sa, x, y, sys, szs, skh, kr) & ~(64'(DATA_BYTES) - 1);
      env.mcfg.add_range(a, a, rand_resp(rng), 1'b1, 1'b0);
    end
    if (mode == 0 || mode == 2) begin
      a = side_addr(da, x, y, dys, dzs, dkh, kw);
      env.mcfg.add_range(a, a, rand_resp(rng), 1'b0, 1'b1);
    end
    post_copy(c, d, e);
    classify(e, i);
  endtask

  // Count the order the model predicts for expectation e.
  function void classify(ut_exp_desc e, int i);
    bit    has_rd;
    bit    has_wr;
    int    jw;
    int    jr;
    string order;
    has_rd = e.cp_rd_first >= 0;
    jw     = -1;
    foreach (e.bursts[j]) begin
      if (jw < 0 && resp_fails(e.bursts[j].resp)) jw = j;
    end
    has_wr = jw >= 0;
    jr     = has_rd ? burst_of(e, e.cp_rd_first) : -1;
    order  = "no error";
    if (has_rd && has_wr) begin
      if (e.err == ERR_RD_SLAVE || e.err == ERR_RD_DECODE) begin
        n_rd_first++;
        order = "read first";
      end else begin
        n_wr_first++;
        order = "write first";
      end
      if (jr - jw <= 1 && jw - jr <= 1) n_adjacent++;
    end else if (has_rd) begin
      n_rd_only++;
      order = "read only";
    end else if (has_wr) begin
      n_wr_only++;
      order = "write only";
    end else begin
      n_none++;
    end
    ut_dv_report::info($sformatf(
                       {
                         "%s: ch%0d copy %0d: %s; %0d bursts, read error at byte %0d ",
                         "(burst %0d), first failing write burst %0d; expected code %0d"
                       },
                       name,
                       e.chan,
                       i,
                       order,
                       e.bursts.size(),
                       e.cp_rd_first,
                       jr,
                       jw,
                       e.err
                       ));
  endfunction

  // Every destination byte of e that a committed write burst (OKAY or EXOKAY; the memory
  // model drops the data of a burst answered SLVERR or DECERR) carries holds its source
  // byte; a keyhole destination keeps in each lane the last committed byte written there.
  function void check_bytes(ut_exp_desc e, string what);
    ut_desc          d;
    bit              skip  [$];
    longint unsigned n;
    longint unsigned w;
    longint unsigned sa;
    longint unsigned da;
    bit              later;
    d = e.d;
    n = d.nbytes();
    w = 64'(DATA_BYTES);
    foreach (e.bursts[j]) begin
      for (int i = 0; i < e.bursts[j].fill; i++) begin
        skip.push_back(e.bursts[j].resp == AXI_RESP_SLVERR || e.bursts[j].resp == AXI_RESP_DECERR);
      end
    end
    if (!ut_dv_report::check(
            64'(skip.size()) == n,
            $sformatf(
                "%s: %s: model plan of %0d bytes for %0d", name, what, skip.size(), n)
        )) begin
      return;
    end
    for (longint unsigned k = 0; k < n; k++) begin
      if (skip[k]) continue;
      if (d.dst_keyhole) begin
        later = 1'b0;
        for (longint unsigned k2 = k + w; k2 < n; k2 += w) if (!skip[k2]) later = 1'b1;
        if (later) continue;
      end
      sa = side_addr(
          d.src_addr,
          64'(d.x_len),
          int'(d.y_count),
          d.src_y_stride,
          d.src_z_stride,
          d.src_keyhole,
          k
      );
      da = side_addr(
          d.dst_addr,
          64'(d.x_len),
          int'(d.y_count),
          d.dst_y_stride,
          d.dst_z_stride,
          d.dst_keyhole,
          k
      );
      if (env.mem.read_byte(sa) != env.mem.read_byte(da)) begin
        void'(ut_dv_report::check(
            1'b0,
            $sformatf(
                "%s: %s: destination byte %0d at 0x%0h holds 0x%02h, source 0x%0h holds 0x%02h",
                name,
                what,
                k,
                da,
                env.mem.read_byte(
                    da
                ),
                sa,
                env.mem.read_byte(
                    sa
                ))
        ));
        return;
      end
    end
  endfunction

  virtual task body();
    ut_rng      rng;
    ut_exp_desc es  [$];
    ut_exp_desc e;
    int         nch;
    int         per;
    rng                        = new(env.seed, 5151);
    nch                        = (NUM_CH >= 4) ? 4 : NUM_CH;
    per                        = (NUM_CH >= 4) ? 6 : 12;
    env.mcfg.rd_latency        = int'(rng.range(10, 60));
    env.mcfg.rd_latency_jitter = 10;
    env.mcfg.wr_latency        = int'(rng.range(10, 40));
    env.mcfg.interleave_pct    = 20;
    env.mcfg.ar_stall_pct      = 10;
    env.mcfg.aw_stall_pct      = 20;
    env.mcfg.w_stall_pct       = 10;
    for (int c = 0; c < nch; c++) open_copy(c, 5);
    for (int c = 0; c < nch; c++) begin
      for (int i = 0; i < per; i++) begin
        one(c, i, rng, (i % 3) != 0, e);
        es.push_back(e);
      end
    end
    for (int c = 0; c < nch; c++) env.sw.ring(c);
    finish_and_check(400000);
    foreach (es[i]) check_bytes(es[i], $sformatf("ch%0d copy %0d", es[i].chan, i % per));
    ut_dv_report::info($sformatf(
                       {
                         "%s: %0d copies: with both errors %0d read first and %0d write first ",
                         "(%0d with both in the same or adjacent destination bursts); %0d read ",
                         "error only, %0d write error only, %0d without error"
                       },
                       name,
                       es.size(),
                       n_rd_first,
                       n_wr_first,
                       n_adjacent,
                       n_rd_only,
                       n_wr_only,
                       n_none
                       ));
    void'(ut_dv_report::check(
        n_rd_first > 0 && n_wr_first > 0,
        $sformatf(
            "%s: both orders wanted: %0d read first, %0d write first", name, n_rd_first, n_wr_first)
    ));
  endtask
endclass
