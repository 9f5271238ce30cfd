// cov_wr_err: error responses at the positions the directed error tests leave out. S2MM
// (channel 0): a buffer of one write burst answered EXOKAY, SLVERR and DECERR. MM2MM
// (channel 1): a copy of one destination burst answered EXOKAY, SLVERR and DECERR; a copy
// inside one source word whose read is answered EXOKAY, SLVERR and DECERR; a keyhole source
// word answered each of them; a copy of four bursts with a read error on its first source
// word and a write error on its last destination burst (the read decides) and one with a
// write error on its first destination burst and a read error on its last source word (the
// write decides; the two are four bursts apart). CONT_ON_ERR is set. Expected: the record
// of each case carries every byte and the code of its first failing event as the test
// reads the case (EXOKAY and SLVERR: RD_SLAVE or WR_SLAVE, DECERR: RD_DECODE or WR_DECODE),
// checked against the model and then by the completion scoreboard; every burst against the
// model's plan (memory scoreboard; a failed write leaves its bytes unchanged); the copies
// without a write error are compared byte by byte with their sources.
class ut_test_cov_wr_err extends ut_test_mm2mm_base;
  function new(ut_env env);
    super.new(env, "cov_wr_err");
    watchdog_cycles = 400000;
  endfunction

  static function err_e wr_code(logic [1:0] r);
    return (r == AXI_RESP_DECERR) ? ERR_WR_DECODE : ERR_WR_SLAVE;
  endfunction

  static function err_e rd_code(logic [1:0] r);
    return (r == AXI_RESP_DECERR) ? ERR_RD_DECODE : ERR_RD_SLAVE;
  endfunction

  virtual task body();
    ut_rng                 rng;
    ut_exp_desc            e;
    ut_desc                d;
    ut_desc                ok_ds[$];
    logic            [1:0] resps[3];
    longint unsigned       w;
    longint unsigned       bb;
    longint unsigned       a;
    longint unsigned       s;
    longint unsigned       len;
    int                    k;
    rng   = new(env.seed, 5150);
    w     = 64'(DATA_BYTES);
    bb    = 64'(BURST_BYTES);
    resps = '{AXI_RESP_EXOKAY, AXI_RESP_SLVERR, AXI_RESP_DECERR};
    open_s2mm(0, 5);
    open_copy(1, 5);
    k = 0;
    foreach (resps[r]) begin
      // S2MM: one write burst (a word-offset buffer shorter than a burst)
      a   = dst_base(0) + 64'(k + 1) * 64'h1_0000 + 64'd3;
      len = bb - 64'd7;
      env.mcfg.add_range(a + 64'd4, a + 64'd4, resps[r], 1'b0, 1'b1);
      post_rx(0, a, len, e);
      void'(send_bytes(0, int'(len), rng));
      expect_wdesc(e, len, 1'b1, wr_code(resps[r]), $sformatf("S2MM single burst resp %0d", resps[r]
                   ));
      // MM2MM: one destination burst fails
      a = cp_dst(1) + 64'(k + 1) * 64'h1_0000 + 64'd2;
      s = cp_src(1) + 64'(k + 1) * 64'h1_0000 + 64'd5;
      env.mcfg.add_range(a + 64'd1, a + 64'd1, resps[r], 1'b0, 1'b1);
      post_copy1(1, s, a, len, e);
      void'(expect_copy(
          e, len, wr_code(resps[r]), $sformatf("copy single burst resp %0d", resps[r])
      ));
      // MM2MM: the copy's one source word fails on read (its data is still written)
      a   = cp_dst(1) + 64'(k + 1) * 64'h1_0000 + 64'h4000 + 64'd1;
      s   = cp_src(1) + 64'(k + 1) * 64'h1_0000 + 64'h4000 + 64'd2;
      len = (w > 4) ? w / 2 - 64'd1 : 64'd1;
      env.mcfg.add_range(s & ~(w - 1), (s & ~(w - 1)) + w - 1, resps[r], 1'b1, 1'b0);
      post_copy1(1, s, a, len, e);
      void'(expect_copy(
          e, len, rd_code(resps[r]), $sformatf("copy single word resp %0d", resps[r])
      ));
      ok_ds.push_back(e.d);
      // MM2MM: a keyhole source word fails on read
      a = cp_dst(1) + 64'(k + 1) * 64'h1_0000 + 64'h8000 + 64'd4;
      s = cp_src(1) + 64'(k + 1) * 64'h1_0000 + 64'h8000;
      env.mcfg.add_range(s, s + w - 1, resps[r], 1'b1, 1'b0);
      d             = ut_desc::make_copy(s, a, 3 * w + 5);
      d.src_keyhole = 1'b1;
      post_copy(1, d, e);
      void'(expect_copy(
          e, 3 * w + 5, rd_code(resps[r]), $sformatf("keyhole source resp %0d", resps[r])
      ));
      ok_ds.push_back(e.d);
      k++;
    end
    // both sides fail, four bursts apart: the read on the first source word decides
    len = 4 * bb;
    a   = cp_dst(1) + 64'h10_0000;
    s   = cp_src(1) + 64'h10_0000;
    env.mcfg.add_range(s, s + w - 1, AXI_RESP_SLVERR, 1'b1, 1'b0);
    env.mcfg.add_range(a + len - 64'd1, a + len - 64'd1, AXI_RESP_DECERR, 1'b0, 1'b1);
    post_copy1(1, s, a, len, e);
    void'(expect_copy(e, len, ERR_RD_SLAVE, "read error first, write error last"));
    // the write on the first destination burst decides over a read on the last word
    a = cp_dst(1) + 64'h11_0000;
    s = cp_src(1) + 64'h11_0000;
    env.mcfg.add_range(a, a, AXI_RESP_SLVERR, 1'b0, 1'b1);
    env.mcfg.add_range(s + len - w, s + len - 64'd1, AXI_RESP_DECERR, 1'b1, 1'b0);
    post_copy1(1, s, a, len, e);
    void'(expect_copy(e, len, ERR_WR_SLAVE, "write error first, read error last"));
    env.sw.ring(0);
    env.sw.ring(1);
    finish_and_check(300000);
    foreach (ok_ds[i]) void'(check_copied(ok_ds[i], $sformatf("copy with a read error %0d", i)));
  endtask
endclass
