// mm2mm_err_order, mm2mm_err_order_tight: a read error and a write error in one copy;
// the first failing event in transfer order decides, a read before the write of the same
// bytes. mm2mm_err_order keeps the two events at least two bursts apart on both sides:
// read DECERR in the second burst's bytes and write SLVERR in the sixth (RD_DECODE);
// write DECERR in the second and read SLVERR in the sixth (WR_DECODE); both in the same
// burst's bytes (RD_SLAVE); unaligned sides, write EXOKAY before read DECERR (WR_SLAVE);
// a keyhole source whose word fails into a destination whose first burst fails (RD_SLAVE).
// mm2mm_err_order_tight puts them next to each other: the write error in the first
// destination burst and the read error in the next source beat, whose bytes belong to the
// second burst, once inside the same source burst as the first burst's bytes and once
// inside the same lane-0 packed beat (WR_SLAVE both, as the bytes of the failing burst were
// read without error); and the read error on the word of the failing burst's last bytes
// (RD_DECODE). Every byte is written in all cases.
class ut_test_mm2mm_err_order extends ut_test_mm2mm_base;
  local bit tight;

  static function string test_name(bit tight);
    if (tight) return "mm2mm_err_order_tight";
    return "mm2mm_err_order";
  endfunction

  function new(ut_env env, bit tight);
    super.new(env, test_name(tight));
    this.tight      = tight;
    watchdog_cycles = 400000;
  endfunction

  // One copy of len bytes from sa to da with a read error on source byte rb and a write
  // error on destination byte wb (offsets from sa, da); the model must predict want.
  task one(longint unsigned sa, longint unsigned da, longint unsigned len, longint unsigned rb,
           logic [1:0] rresp, longint unsigned wb, logic [1:0] wresp, err_e want, string what,
           bit skh = 1'b0);
    ut_exp_desc e;
    ut_desc     d;
    env.mcfg.add_range(sa + rb, sa + rb, rresp, 1'b1, 1'b0);
    env.mcfg.add_range(da + wb, da + wb, wresp, 1'b0, 1'b1);
    d = ut_desc::make_copy(sa, da, len, 1, 1, 0, 0, 0, 0, skh, 1'b0);
    post_copy(0, d, e);
    void'(expect_copy(e, len, want, what));
    env.sw.ring(0);
  endtask

  virtual task body();
    longint unsigned bb;
    longint unsigned w;
    longint unsigned s;
    longint unsigned dd;
    int              k;
    bb = 64'(BURST_BYTES);
    w  = 64'(DATA_BYTES);
    open_copy(0, 5);
    k = 1;
    if (!tight) begin
      one(cp_src(0) + 64'h1_0000, cp_dst(0) + 64'h1_0000, 8 * bb, bb + w, AXI_RESP_DECERR,
          5 * bb + 3, AXI_RESP_SLVERR, ERR_RD_DECODE, "read in burst 1, write in burst 5");
      one(cp_src(0) + 64'h2_0000, cp_dst(0) + 64'h2_0000, 8 * bb, 5 * bb + w, AXI_RESP_SLVERR,
          bb + 3, AXI_RESP_DECERR, ERR_WR_DECODE, "write in burst 1, read in burst 5");
      one(cp_src(0) + 64'h3_0000, cp_dst(0) + 64'h3_0000, 8 * bb, 3 * bb + 2 * w, AXI_RESP_SLVERR,
          3 * bb + 1, AXI_RESP_DECERR, ERR_RD_SLAVE, "both in burst 3");
      one(cp_src(0) + 64'h4_0000 + 64'd17, cp_dst(0) + 64'h4_0000 + 64'd40, 8 * bb, 6 * bb,
          AXI_RESP_DECERR, 2 * bb, AXI_RESP_EXOKAY, ERR_WR_SLAVE,
          "unaligned, write in burst 2, read three bursts later");
      one(cp_src(0) + 64'h5_0000 + 64'd2, cp_dst(0) + 64'h5_0000, 2 * bb, 64'd0, AXI_RESP_SLVERR,
          64'd0, AXI_RESP_SLVERR, ERR_RD_SLAVE, "keyhole source fails, first burst fails", 1'b1);
    end else begin
      // the destination starts half a burst into a burst: its first burst holds source bytes
      // 0 to bb/2 - 1 (aligned source: first source burst); the read error is on the source
      // word of bytes bb - w .. bb - 1 (same source burst, second destination burst)
      one(cp_src(0) + 64'h1_0000, cp_dst(0) + 64'h1_0000 + bb / 2, 4 * bb, bb - w, AXI_RESP_SLVERR,
          64'd0, AXI_RESP_SLVERR, ERR_WR_SLAVE,
          "write error in burst 0, read error later in the same source burst");
      // packed beat over the end of the first destination burst: destination at lane 10,
      // the first burst holds bytes 0 .. bb - 11; the source starts so that byte bb - 10
      // begins a source word; the read error is on that word only
      dd = 64'd10;
      s  = (w - ((bb - dd) % w)) % w;
      one(cp_src(0) + 64'h2_0000 + s, cp_dst(0) + 64'h2_0000 + dd, 4 * bb, bb - dd, AXI_RESP_DECERR,
          64'd0, AXI_RESP_SLVERR, ERR_WR_SLAVE,
          "write error in burst 0, read error on the next bytes of its last packed beat");
      // the failing burst's last bytes are read with an error: the read comes first
      one(cp_src(0) + 64'h3_0000 + s, cp_dst(0) + 64'h3_0000 + dd, 4 * bb, bb - dd - 1,
          AXI_RESP_DECERR, 64'd0, AXI_RESP_SLVERR, ERR_RD_DECODE,
          "write error in burst 0, read error on its last byte");
    end
    finish_and_check(300000);
  endtask
endclass
