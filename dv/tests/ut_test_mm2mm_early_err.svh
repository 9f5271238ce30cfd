// mm2mm_early_err: copies that fail an early check get a record with 0 bytes, the early
// code and the descriptor's EOP flag, with no data-port access of the channel: X_LEN,
// Y_COUNT or Z_COUNT zero (INTERNAL); a source beyond the top of the address space, below 0
// through a negative plane stride, or (link-bringup, where the address field can hold it)
// a keyhole source word above the top (RD_DECODE);
// the same for the destination (WR_DECODE); both sides beyond (RD_DECODE first); a zero
// length with both sides beyond (INTERNAL first); a reserved OPCODE (DESC_FORMAT); an
// early code on a descriptor with EOP = 0 of a chain (record EOP 0). A good copy between
// and after them completes, and no data-port burst of the channel belongs to a failing
// one (write bursts counted against the good copies' plans, read bursts against the split
// of each good copy's source at the burst-limit boundary, computed here).
class ut_test_mm2mm_early_err extends ut_test_mm2mm_base;
  function new(ut_env env);
    super.new(env, "mm2mm_early_err");
    watchdog_cycles = 200000;
  endfunction

  virtual task body();
    ut_desc          ds     [$];
    err_e            codes  [$];
    ut_desc          d;
    ut_exp_desc      e;
    ut_exp_desc      good   [$];
    longint unsigned top;
    longint unsigned s;
    longint unsigned t;
    longint unsigned rd_exp;
    longint unsigned wr_exp;
    longint unsigned sb;
    int              r0;
    int              w0;
    top = (64'h1 << ADDR_W);
    s   = cp_src(0) + 64'h1000;
    t   = cp_dst(0) + 64'h1000;
    d   = ut_desc::make_copy(s, t, 0);
    ds.push_back(d);
    codes.push_back(ERR_INTERNAL);
    d         = ut_desc::make_copy(s, t, 100, 1, 1);
    d.y_count = 0;
    ds.push_back(d);
    codes.push_back(ERR_INTERNAL);
    d         = ut_desc::make_copy(s, t, 100, 2, 1, 200);
    d.z_count = 0;
    ds.push_back(d);
    codes.push_back(ERR_INTERNAL);
    ds.push_back(ut_desc::make_copy(top - 64'd50, t, 100));
    codes.push_back(ERR_RD_DECODE);
    ds.push_back(ut_desc::make_copy(64'h1000, t, 64, 2, 3, 64, -32'sh1000));
    codes.push_back(ERR_RD_DECODE);
    // a keyhole word above the space (the 48-bit field holds it in link-bringup only)
    if (ADDR_W < 48) begin
      ds.push_back(ut_desc::make_copy(top, t, 64, 1, 1, 0, 0, 0, 0, 1'b1, 1'b0));
      codes.push_back(ERR_RD_DECODE);
    end
    ds.push_back(ut_desc::make_copy(s, top - 64'd50, 100));
    codes.push_back(ERR_WR_DECODE);
    ds.push_back(ut_desc::make_copy(s, 64'h1000, 64, 2, 3, 0, 0, 64, -32'sh1000));
    codes.push_back(ERR_WR_DECODE);
    if (ADDR_W < 48) begin
      ds.push_back(ut_desc::make_copy(s, top + 64'd8, 64, 1, 1, 0, 0, 0, 0, 1'b0, 1'b1));
      codes.push_back(ERR_WR_DECODE);
    end
    ds.push_back(ut_desc::make_copy(top - 64'd50, top - 64'd50, 100));
    codes.push_back(ERR_RD_DECODE);
    ds.push_back(ut_desc::make_copy(top - 64'd50, top - 64'd50, 0));
    codes.push_back(ERR_INTERNAL);
    d        = ut_desc::make_copy(s, t, 100);
    d.opcode = 4'h3;
    ds.push_back(d);
    codes.push_back(ERR_DESC_FORMAT);
    open_copy(0, 5);
    r0     = rd_bursts(0);
    w0     = wr_bursts(0);
    rd_exp = 0;
    wr_exp = 0;
    foreach (ds[i]) begin
      post_copy(0, ds[i], e);
      void'(expect_copy(e, 0, codes[i], $sformatf("case %0d", i)));
      if (i % 4 == 3) begin
        // a good copy between the failing ones
        post_copy1(0, cp_src(0) + 64'h10_0000 + 64'h1000 * 64'(i) + 64'd3, cp_dst(0
                   ) + 64'h10_0000 + 64'h1000 * 64'(i) + 64'd5, 64'(BURST_BYTES + 7), e);
        good.push_back(e);
      end
    end
    // a chain whose EOP = 0 descriptor has an early code: record EOP 0, then EOP 1
    d     = ut_desc::make_copy(s, t, 0);
    d.eop = 1'b0;
    post_copy(0, d, e);
    void'(expect_copy(e, 0, ERR_INTERNAL, "chain head"));
    void'(ut_dv_report::check(e.rec().eop == 1'b0, "mm2mm_early_err: record EOP of the head"));
    d     = ut_desc::make_copy(cp_src(0) + 64'h30_0000, cp_dst(0) + 64'h30_0000, 64'd77);
    d.sop = 1'b0;
    post_copy(0, d, e);
    good.push_back(e);
    env.sw.ring(0);
    finish_and_check(100000);
    // Every good copy is one row of an incrementing source within one 4 KB page; bursts are
    // split at the read burst limit (BURST_BYTES as the driver set it), which divides 4 KB.
    sb = 64'(BURST_BYTES);
    foreach (good[i]) begin
      rd_exp += (good[i].d.src_addr % sb + good[i].d.nbytes() + sb - 1) / sb;
      wr_exp += 64'(good[i].bursts.size());
      void'(check_copied(good[i].d, $sformatf("good copy %0d", i)));
    end
    void'(ut_dv_report::check(
        64'(wr_bursts(
            0
        ) - w0) == wr_exp,
        $sformatf(
            "mm2mm_early_err: %0d write bursts, the good copies' plans have %0d",
            wr_bursts(
                0
            ) - w0,
            wr_exp)
    ));
    void'(ut_dv_report::check(
        64'(rd_bursts(
            0
        ) - r0) == rd_exp,
        $sformatf(
            "mm2mm_early_err: %0d read bursts, the good copies' sources split into %0d",
            rd_bursts(
                0
            ) - r0,
            rd_exp)
    ));
  endtask
endclass
