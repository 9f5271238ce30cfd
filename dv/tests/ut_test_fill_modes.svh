// fill_modes: directed fills of every FILL_MODE (constant byte, 64-bit pattern, incrementing
// 32-bit pattern from a seed, the seed near 2**32 so the words wrap) on an MM2MM channel:
// 1-D lengths from one byte to several bursts at head offsets over the whole word (tails
// ending on every lane group), one over a 4 KB boundary and one over three pages, a 2-D
// block with gaps between rows, a 3-D block with negative row and plane strides, and
// keyhole destinations (a plain word, a FIFO window). The 1-D fills go through the
// driver's fill builder. Checks beyond the scoreboards (every write burst against the model's plan,
// records, guard bands): the channel makes no read burst (a fill reads nothing), the write
// bursts equal the model's plans, and the bench's own walk of every destination.
class ut_test_fill_modes extends ut_test_fill_base;
  function new(ut_env env);
    super.new(env, "fill_modes");
    watchdog_cycles = 600000;
  endfunction

  virtual task body();
    ut_desc                 d;
    ut_exp_desc             e;
    longint unsigned        lens   [$];
    longint unsigned        offs   [$];
    longint unsigned        a;
    longint unsigned        bb;
    bit              [63:0] pats   [3];
    int                     r0;
    int                     w0;
    int                     wr_exp;
    int                     k;
    bb   = 64'(BURST_BYTES);
    pats = '{64'h0000_0000_0000_005A, 64'h0123_4567_89AB_CDEF, 64'h0000_0000_FFFF_FFFD};
    lens = '{1, 2, FW - 1, FW, FW + 1, bb - 3, bb, bb + 5, 3 * bb + 7, 8 * bb};
    offs = '{0, 1, FW / 4, FW / 2 - 1, FW / 2, 3 * FW / 4 + 1, FW - 2, FW - 1};
    open_copy(0, 5);
    r0     = rd_bursts_of(0);
    w0     = wr_bursts(0);
    wr_exp = 0;
    k      = 0;
    for (int m = 0; m < 3; m++) begin
      foreach (lens[i]) begin
        a = alloc_dst(0, lens[i] + 64'h100) + offs[k%offs.size()];
        k++;
        // through the driver's fill builder
        env.sw.post_fill(0, a, lens[i], 1, 1, 0, 0, 1'b0, 2'(m), pats[m],
                         32'hF000_0000 | 32'(env.sw.posted[0]), e);
        fl_descs.push_back(e);
        void'(expect_fill(e, lens[i], ERR_OK, $sformatf("mode %0d length %0d", m, lens[i])));
        wr_exp += e.bursts.size();
      end
      env.sw.ring(0);
      // over a 4 KB boundary, and over three pages
      a = ((alloc_dst(0, 64'h3000) + 64'hFFF) & ~64'hFFF) + 64'h1000 - 64'd37;
      post_fill(0, ut_desc::make_fill(a, 64'd200, 1, 1, 0, 0, 1'b0, 2'(m), ~pats[m]), e);
      wr_exp += e.bursts.size();
      a = ((alloc_dst(0, 64'h5000) + 64'hFFF) & ~64'hFFF) + 64'h7;
      post_fill(0, ut_desc::make_fill(a, 64'h2400, 1, 1, 0, 0, 1'b0, 2'(m), pats[m] + 64'd3), e);
      wr_exp += e.bursts.size();
      // 2-D: 3 rows of bb / 2 + 1 bytes, a gap of a word between them
      a = alloc_dst(0, 64'h1000) + 64'd11;
      d = ut_desc::make_fill(a, bb / 2 + 1, 3, 1, int'(bb / 2 + 1 + FW), 0, 1'b0, 2'(m), ~pats[m]);
      post_fill(0, d, e);
      void'(expect_fill(e, 3 * (bb / 2 + 1), ERR_OK, $sformatf("mode %0d 2-D", m)));
      wr_exp += e.bursts.size();
      // 3-D, negative row and plane strides: 3 rows of bb + 9 bytes, 2 planes
      a = alloc_dst(0, 64'h4000) + 64'h2000 + 64'd5;
      d = ut_desc::make_fill(
          a,
          bb + 9,
          3,
          2,
          -int'(bb + 9 + FW),
          -4 * int'(bb + 9 + FW) - 3,
          1'b0,
          2'(m),
          pats[m] ^ 64'h5555_0000_AAAA_0000
      );
      post_fill(0, d, e);
      void'(expect_fill(e, 6 * (bb + 9), ERR_OK, $sformatf("mode %0d 3-D", m)));
      wr_exp += e.bursts.size();
      // keyhole destination: a plain word (lane 3), then a FIFO window
      a = alloc_dst(0, 64'h200) + 64'h100 + 64'd3;
      post_fill(0, ut_desc::make_fill(a, 2 * bb + 5, 1, 1, 0, 0, 1'b1, 2'(m), pats[m]), e);
      void'(expect_fill(e, 2 * bb + 5, ERR_OK, $sformatf("mode %0d keyhole word", m)));
      wr_exp += e.bursts.size();
      a = alloc_dst(0, 64'h200) + 64'h100;
      void'(env.mem.add_window(a, a + FW - 1, alloc_dst(0, 64'h1000), 64'h1000));
      post_fill(0, ut_desc::make_fill(a, 3 * bb + 1, 1, 1, 0, 0, 1'b1, 2'(m), pats[m] + 64'd1), e);
      wr_exp += e.bursts.size();
      env.sw.ring(0);
    end
    finish_and_check(400000);
    check_fills();
    void'(ut_dv_report::check(
        rd_bursts_of(
            0
        ) == r0,
        $sformatf(
            "%s: the fill channel made %0d data-port read bursts", name, rd_bursts_of(0) - r0)
    ));
    void'(ut_dv_report::check(
        wr_bursts(
            0
        ) - w0 == wr_exp,
        $sformatf(
            "%s: %0d write bursts, the model's plans have %0d", name, wr_bursts(0) - w0, wr_exp)
    ));
  endtask
endclass
