// fill_early_err: fill descriptors that fail an early check get a record with 0 bytes, the
// early code and the descriptor's EOP flag, with no data-port access: X_LEN, Y_COUNT or
// Z_COUNT zero (INTERNAL); a destination beyond the top of the address space, below 0
// through a negative row or plane stride, or (link-bringup, where the address field can
// hold it) a keyhole word above the top (WR_DECODE); a zero length with the destination
// beyond (INTERNAL first); the reserved FILL_MODE 3 (DESC_FORMAT, before a zero length).
// A fill's source fields are not used: a fill whose SRC_ADDR lies beyond the address space
// completes. Good fills between and after them complete, and the channel's write bursts are
// exactly the good fills' plans, with no read burst. The directions other than MM2MM: a
// fill on an MM2S channel (and an S2MM channel in chiplet-io) gets the model's code for it
// with no data-port access.
class ut_test_fill_early_err extends ut_test_fill_base;
  function new(ut_env env);
    super.new(env, "fill_early_err");
    watchdog_cycles = 200000;
  endfunction

  virtual task body();
    ut_desc          ds     [$];
    err_e            codes  [$];
    ut_desc          d;
    ut_exp_desc      e;
    ut_exp_desc      good   [$];
    longint unsigned top;
    longint unsigned t;
    longint unsigned bb;
    int              wr_exp;
    int              r0;
    int              w0;
    int              oc;
    top = (64'h1 << ADDR_W);
    bb  = 64'(BURST_BYTES);
    t   = alloc_dst(0, 64'h1000) + 64'h100;
    ds.push_back(ut_desc::make_fill(t, 0, 1, 1, 0, 0, 1'b0, 2'd0, 64'h11));
    codes.push_back(ERR_INTERNAL);
    ds.push_back(ut_desc::make_fill(t, 100, 0, 1, 0, 0, 1'b0, 2'd1, 64'h22));
    codes.push_back(ERR_INTERNAL);
    ds.push_back(ut_desc::make_fill(t, 100, 2, 0, 200, 0, 1'b0, 2'd2, 64'h33));
    codes.push_back(ERR_INTERNAL);
    ds.push_back(ut_desc::make_fill(top - 64'd50, 100, 1, 1, 0, 0, 1'b0, 2'd0, 64'h44));
    codes.push_back(ERR_WR_DECODE);
    ds.push_back(ut_desc::make_fill(top - 64'd100, 100, 1, 1, 0, 0, 1'b0, 2'd1, 64'h45));
    codes.push_back(ERR_OK);  // ends at the top byte: in range
    ds.push_back(ut_desc::make_fill(64'h1000, 64, 2, 3, 64, -32'sh1000, 1'b0, 2'd1, 64'h55));
    codes.push_back(ERR_WR_DECODE);
    ds.push_back(ut_desc::make_fill(64'h100, 64, 3, 1, -32'sh100, 0, 1'b0, 2'd2, 64'h56));
    codes.push_back(ERR_WR_DECODE);
    ds.push_back(ut_desc::make_fill(64'h200, 64, 3, 1, -32'sh100, 0, 1'b0, 2'd2, 64'h57));
    codes.push_back(ERR_OK);  // lowest row at address 0: in range
    if (ADDR_W < 48) begin
      ds.push_back(ut_desc::make_fill(top + 64'd8, 64, 1, 1, 0, 0, 1'b1, 2'd0, 64'h66));
      codes.push_back(ERR_WR_DECODE);
    end
    ds.push_back(ut_desc::make_fill(top - 64'd50, 0, 1, 1, 0, 0, 1'b0, 2'd0, 64'h77));
    codes.push_back(ERR_INTERNAL);
    ds.push_back(ut_desc::make_fill(t, 0, 1, 1, 0, 0, 1'b0, 2'd3, 64'h88));
    codes.push_back(ERR_DESC_FORMAT);
    ds.push_back(ut_desc::make_fill(t, 100, 1, 1, 0, 0, 1'b0, 2'd3, 64'h99));
    codes.push_back(ERR_DESC_FORMAT);
    // the source fields are not used by a fill
    d          = ut_desc::make_fill(t + 64'h200, 100, 1, 1, 0, 0, 1'b0, 2'd0, 64'hAA);
    d.src_addr = top - 64'd10;
    ds.push_back(d);
    codes.push_back(ERR_OK);
    open_copy(0, 5);
    r0     = rd_bursts_of(0);
    w0     = wr_bursts(0);
    wr_exp = 0;
    foreach (ds[i]) begin
      post_fill(0, ds[i], e);
      void'(expect_fill(
          e, (codes[i] == ERR_OK) ? ds[i].nbytes() : 0, codes[i], $sformatf("case %0d", i)
      ));
      wr_exp += e.bursts.size();
      if (i % 4 == 3) begin
        // a good fill between the failing ones
        post_fill(0, ut_desc::make_fill(
                  alloc_dst(
                      0, 2 * bb
                  ) + 64'(i),
                  bb + 7,
                  1,
                  1,
                  0,
                  0,
                  1'b0,
                  2'(i % 3),
                  64'hDEAD_BEEF_0000_0000 | 64'(i)
                  ), e);
        void'(expect_fill(e, bb + 7, ERR_OK, $sformatf("good fill after case %0d", i)));
        wr_exp += e.bursts.size();
      end
    end
    // a chain whose EOP = 0 descriptor has an early code: record EOP 0, then EOP 1
    d     = ut_desc::make_fill(t, 0, 1, 1, 0, 0, 1'b0, 2'd0, 64'h0);
    d.eop = 1'b0;
    post_fill(0, d, e, 1'b1);
    void'(expect_fill(e, 0, ERR_INTERNAL, "chain head"));
    void'(ut_dv_report::check(e.rec().eop == 1'b0, $sformatf("%s: record EOP of the head", name)));
    d = ut_desc::make_fill(alloc_dst(0, 64'h100) + 64'd1, 64'd77, 1, 1, 0, 0, 1'b0, 2'd2, 64'h5);
    d.sop = 1'b0;
    post_fill(0, d, e, 1'b1);
    wr_exp += e.bursts.size();
    env.sw.ring(0);
    // a fill on channels of the other directions
    oc = (NUM_CH > 1) ? 1 : 0;
    if (oc != 0) begin
      open_chan(oc, 4);
      post_fill(oc, ut_desc::make_fill(
                alloc_dst(oc, 64'h400) + 64'd3, 200, 1, 1, 0, 0, 1'b0, 2'd1, 64'h0102_0304_0506_0708
                ), e);
      void'(ut_dv_report::check(
          e.err != ERR_OK || env.model.fill_accepted(
              DIR_MM2S
          ),
          $sformatf(
              "%s: the model accepts a fill on an MM2S channel", name)
      ));
      env.sw.ring(oc);
    end
    if (NUM_CH > 2) begin
      open_s2mm(2, 4);
      post_fill(2, ut_desc::make_fill(
                alloc_dst(2, 64'h400) + 64'd3, 200, 1, 1, 0, 0, 1'b0, 2'd0, 64'h77), e);
      env.sw.ring(2);
    end
    finish_and_check(100000);
    check_fills();
    void'(ut_dv_report::check(
        wr_bursts(
            0
        ) - w0 == wr_exp,
        $sformatf(
            "%s: %0d write bursts, the good fills' plans have %0d", name, wr_bursts(0) - w0, wr_exp)
    ));
    void'(ut_dv_report::check(
        rd_bursts_of(
            0
        ) == r0,
        $sformatf(
            "%s: the fill channel made %0d read bursts", name, rd_bursts_of(0) - r0)
    ));
    for (int c = 1; c < NUM_CH && c <= 2; c++) begin
      void'(ut_dv_report::check(
          wr_bursts(
              c
          ) == 0 && rd_bursts_of(
              c
          ) == 0,
          $sformatf(
              "%s: channel %0d (another direction) made %0d write and %0d read bursts for a fill",
              name,
              c,
              wr_bursts(
                  c
              ),
              rd_bursts_of(
                  c
              ))
      ));
    end
  endtask
endclass
