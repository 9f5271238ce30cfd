// ut_test_mm2mm_base: common frame of the memory-to-memory copy (MM2MM) tests. Channel
// setup as an MM2MM channel, copy descriptors (1-D, 3-D with their own strides per side,
// keyhole per side), posting with a running user tag, the model's expectation checked
// against the test's own reading of a case (bytes and code), and an independent check of
// a destination after the test: every byte k at the address of the specification's
// formula (plane, row, offset) holds the source byte k (a keyhole side: its word, lane
// k mod DATA_BYTES), computed here without the model's plan.
virtual class ut_test_mm2mm_base extends ut_test_base;
  function new(ut_env env, string name);
    super.new(env, name);
  endfunction

  // Source and destination areas of channel c (8 MiB apart).
  static function longint unsigned cp_src(int c);
    return data_base(c);
  endfunction

  static function longint unsigned cp_dst(int c);
    return dst_base(c);
  endfunction

  // Post copy descriptor d on channel c with a running user tag.
  task post_copy(input int c, input ut_desc d, output ut_exp_desc e);
    d.user_tag = 32'hC000_0000 | (32'(c) << 20) | 32'(env.sw.posted[c]);
    env.sw.post(c, d, e);
  endtask

  // Post a one-dimensional copy of len bytes from src to dst.
  task post_copy1(input int c, input longint unsigned src, input longint unsigned dst,
                  input longint unsigned len, output ut_exp_desc e);
    post_copy(c, ut_desc::make_copy(src, dst, len), e);
  endtask

  // The model's expectation e is a copy with the record the case has (bytes and code).
  function bit expect_copy(ut_exp_desc e, longint unsigned nbytes, err_e err, string what);
    return ut_dv_report::check(
        e.copy && e.rec_bytes == nbytes && e.err == err,
        $sformatf(
            "%s: %s: model predicts copy %0d, %0d bytes, code %0d; the case: %0d bytes, code %0d",
            name,
            what,
            e.copy,
            e.rec_bytes,
            e.err,
            nbytes,
            err)
    );
  endfunction

  // Address of byte k of one side (specification formula; a keyhole: lane k mod width of
  // its word).
  static function longint unsigned side_addr(longint unsigned base, longint unsigned x, int y,
                                             int ys, int zs, bit kh, longint unsigned k);
    longint unsigned w;
    longint          p;
    longint          r;
    w = 64'(DATA_BYTES);
    if (kh) return (base & ~(w - 1)) + (k % w);
    r = longint'((k / x) % 64'(y));
    p = longint'(k / (x * 64'(y)));
    return 64'(longint'(base) + p * longint'(zs) + r * longint'(ys) + longint'(k % x));
  endfunction

  // After the copy of d completed with every destination write committed and nothing
  // written over it since: the destination holds the source bytes. A keyhole source into
  // a FIFO window is not handled (its bytes are the window's); a keyhole destination
  // without a window keeps, in each lane, the last byte written there.
  function bit check_copied(ut_desc d, string what);
    longint unsigned n;
    longint unsigned w;
    longint unsigned sa;
    longint unsigned da;
    byte unsigned    sv;
    byte unsigned    dv;
    n = d.nbytes();
    w = 64'(DATA_BYTES);
    if (d.src_keyhole && env.mem.find_window(d.src_addr & ~(w - 1)) >= 0) return 1'b1;
    if (d.dst_keyhole && env.mem.find_window(d.dst_addr & ~(w - 1)) >= 0) return 1'b1;
    for (longint unsigned k = 0; k < n; k++) begin
      // a keyhole destination: only the last byte of each lane stays
      if (d.dst_keyhole && k + w < n) continue;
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
      sv = env.mem.read_byte(sa);
      dv = env.mem.read_byte(da);
      if (sv != dv) begin
        return ut_dv_report::check(
            1'b0,
            $sformatf(
                "%s: %s: destination byte %0d at 0x%0h holds 0x%02h, source 0x%0h holds 0x%02h",
                name,
                what,
                k,
                da,
                dv,
                sa,
                sv)
        );
      end
    end
    return 1'b1;
  endfunction

  // Data-port read and write bursts of channel c so far.
  function int rd_bursts(int c);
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

  // Post the copies ds[] on channel c (running tags), ring once; returns the expectations.
  task post_all(input int c, input ut_desc ds[$], ref ut_exp_desc es[$]);
    ut_exp_desc e;
    foreach (ds[i]) begin
      post_copy(c, ds[i], e);
      es.push_back(e);
    end
    env.sw.ring(c);
  endtask
endclass
