// mm2mm_keyhole_src, mm2mm_keyhole_dst, mm2mm_keyhole_both: keyhole sides of a copy, for
// lengths of 1 byte, a word, a burst, a burst plus one, 3.5 bursts and 17 words.
// A keyhole source reads its word in FIXED bursts and packs from lane 0: from a FIFO
// window of the memory model (the window's successive words: at the word address, at an
// unaligned address in it, at the last word before 4 KB) or from a plain word (the same
// word's bytes over and over). A keyhole destination is written in FIXED bursts at its
// word address with the bytes from lane 0: into a FIFO window (its backing range holds the
// bytes in order) or into a plain word (each lane keeps the last byte written there).
// Incrementing copies between the keyhole ones. FIXED bursts counted on the side(s) under
// test; every write burst, the backing ranges, guard bands and records checked.
class ut_test_mm2mm_keyhole extends ut_test_mm2mm_base;
  local int mode;  // 0: keyhole source, 1: keyhole destination, 2: both

  static function string test_name(int mode);
    case (mode)
      0:       return "mm2mm_keyhole_src";
      1:       return "mm2mm_keyhole_dst";
      default: return "mm2mm_keyhole_both";
    endcase
  endfunction

  function new(ut_env env, int mode);
    super.new(env, test_name(mode));
    this.mode       = mode;
    watchdog_cycles = 500000;
  endfunction

  virtual task body();
    ut_desc          d;
    ut_exp_desc      e;
    ut_exp_desc      es  [$];
    longint unsigned swin[2];
    longint unsigned dwin[2];
    longint unsigned lens[$];
    longint unsigned w;
    longint unsigned sa;
    longint unsigned da;
    int              fr0;
    int              fw0;
    int              k;
    bit              skh;
    bit              dkh;
    w       = 64'(DATA_BYTES);
    swin[0] = cp_src(0) + 64'h20_0000;
    swin[1] = cp_src(0) + 64'h30_0000 - w;  // last word before a 4 KB boundary
    dwin[0] = cp_dst(0) + 64'h20_0000;
    dwin[1] = cp_dst(0) + 64'h30_0000 - w;
    for (int i = 0; i < 2; i++) begin
      void'(env.mem.add_window(
          swin[i], swin[i] + w - 1, cp_src(0) + 64'h40_0000 + 64'(i) * 64'h10_0000, 64'h8_0000
      ));
      void'(env.mem.add_window(
          dwin[i], dwin[i] + w - 1, cp_dst(0) + 64'h40_0000 + 64'(i) * 64'h10_0000, 64'h8_0000
      ));
    end
    lens = '{64'd1, w, 64'(BURST_BYTES), 64'(BURST_BYTES + 1), 64'(7 * BURST_BYTES / 2), 17 * w};
    skh  = (mode != 1);
    dkh  = (mode != 0);
    open_copy(0, 6);
    fr0 = env.mport.stats.fixed_rd_bursts;
    fw0 = env.mport.stats.fixed_wr_bursts;
    k   = 0;
    foreach (lens[i]) begin
      // variant 0, 1: FIFO windows (word address, unaligned); 2: a plain word, above the
      // windows' backing ranges (+0x40_0000 and +0x50_0000, 0x8_0000 bytes each), which the
      // window writes fill in order and must not overwrite
      for (int v = 0; v < 3; v++) begin
        sa = cp_src(0) + 64'h1000 * 64'(k + 1) + 64'(k % DATA_BYTES);
        da = cp_dst(0) + 64'h1000 * 64'(k + 1) + 64'((3 * k) % DATA_BYTES);
        if (skh) begin
          if (v < 2) sa = swin[v] + ((v == 1) ? (w / 2 + 1) : 64'd0);
          else sa = cp_src(0) + 64'h58_0000 + 64'h100 * 64'(k) + 64'd3;
        end
        if (dkh) begin
          // mode 2 crosses the variants: a window source into a plain word and back
          if ((mode == 2) ? (v != 1) : (v < 2)) da = dwin[v%2] + ((v == 1) ? 64'd5 : 64'd0);
          else da = cp_dst(0) + 64'h58_0000 + 64'h100 * 64'(k) + 64'd1;
        end
        d = ut_desc::make_copy(sa, da, lens[i], 1, 1, 0, 0, 0, 0, skh, dkh);
        post_copy(0, d, e);
        void'(expect_copy(e, lens[i], ERR_OK, $sformatf("length %0d variant %0d", lens[i], v)));
        es.push_back(e);
        k++;
      end
      // an incrementing copy between the keyhole ones
      post_copy1(0, cp_src(0) + 64'h60_0000 + 64'h1000 * 64'(i) + 64'd7, cp_dst(0
                 ) + 64'h60_0000 + 64'h1000 * 64'(i) + 64'd2, lens[i], e);
      es.push_back(e);
      env.sw.ring(0);
    end
    finish_and_check(400000);
    foreach (es[i]) void'(check_copied(es[i].d, $sformatf("copy %0d", i)));
    if (skh) begin
      void'(ut_dv_report::check(env.mport.stats.fixed_rd_bursts > fr0,
                                $sformatf("%s: no FIXED read burst", name)));
    end
    if (dkh) begin
      void'(ut_dv_report::check(env.mport.stats.fixed_wr_bursts > fw0,
                                $sformatf("%s: no FIXED write burst", name)));
    end
  endtask
endclass
