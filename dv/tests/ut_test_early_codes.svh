// early_codes: the early checks of Formats, "Error codes", at the top level, CONT_ON_ERR
// set, between good descriptors: DESC_FORMAT for SOP without an open chain missing (SOP = 0
// after a closed chain), SOP inside an open chain, a byte count of exactly 2**48 and one far
// above 2**48 - 1; a byte count of exactly 2**48 - 1 whose extent is beyond the top gives
// RD_DECODE (not DESC_FORMAT); RD_DECODE for 3-D extents beyond the top (through Z_STRIDE
// and through Y_STRIDE) and below zero (negative Y_STRIDE, negative Z_STRIDE); the
// boundaries that are legal and read (lowest byte exactly 0, highest byte exactly the top
// of the address space, both through strides); combined failures, whose code is the first
// in the order DESC_FORMAT, INTERNAL, RD_DECODE (reserved OPCODE with zero X_LEN; SOP
// missing with a source beyond the top; zero X_LEN with an extent beyond the top; zero
// Y_COUNT with an extent below zero; a byte count above 2**48 - 1 with a source beyond the
// top; reserved OPCODE, SOP missing and a byte count above the limit together). Every
// record's code and byte count against the model; no data read for an early-coded
// descriptor (the data port's read beats equal the good buffers' words, counted here);
// ERR_LOG holds the first failing descriptor (DESC_FORMAT, index 1).
class ut_test_early_codes extends ut_test_base;
  function new(ut_env env);
    super.new(env, "early_codes");
    watchdog_cycles = 100000;
  endfunction

  // Data-port words that hold len bytes from a (one row).
  static function int words_of(longint unsigned a, longint unsigned len);
    return int'((a % 64'(DATA_BYTES) + len + 64'(DATA_BYTES) - 1) / 64'(DATA_BYTES));
  endfunction

  local task post_d(ut_desc d, err_e exp, ref int n_bad);
    ut_exp_desc e;
    env.sw.post(0, d, e);
    void'(ut_dv_report::check(
        e.err == exp,
        $sformatf(
            "%s: the model predicts %s for %s, the test expects %s",
            name,
            e.err.name(),
            d.sprint(),
            exp.name())
    ));
    if (exp != ERR_OK) n_bad++;
  endtask

  virtual task body();
    ut_desc                 d;
    longint unsigned        a;
    longint unsigned        top;
    logic            [31:0] v;
    int                     words;
    int                     n_bad;
    open_chan(0, 6, 1'b1);
    a     = data_base(0) + 64'h11;
    top   = (64'h1 << ADDR_W) - 1;
    words = 0;
    n_bad = 0;
    // 0: good
    post_d(ut_desc::make(a, 100), ERR_OK, n_bad);
    words += words_of(a, 100);
    // 1: SOP = 0 with no chain open
    post_d(ut_desc::make(a, 16, 1'b0, 1'b1), ERR_DESC_FORMAT, n_bad);
    // 2, 3: SOP inside an open chain (the chain's first descriptor is sent alone)
    post_d(ut_desc::make(a + 64'h2000, 50, 1'b1, 1'b0), ERR_OK, n_bad);
    words += words_of(a + 64'h2000, 50);
    post_d(ut_desc::make(a + 64'h3000, 16, 1'b1, 1'b1), ERR_DESC_FORMAT, n_bad);
    // 4: byte count 2**48
    d         = ut_desc::make(a, 64'h8000_0000);
    d.y_count = 16'h8000;
    d.z_count = 16'd4;
    post_d(d, ERR_DESC_FORMAT, n_bad);
    // 5: byte count 2**48 - 1 = (2**24 + 1) x 4095 x 4097, beyond the top: RD_DECODE
    d         = ut_desc::make(top - 64'd1000, 64'd16777217);
    d.y_count = 16'd4095;
    d.z_count = 16'd4097;
    post_d(d, ERR_RD_DECODE, n_bad);
    // 6: byte count far above the limit
    d         = ut_desc::make(a, 64'hFFFF_FFFF);
    d.y_count = 16'hFFFF;
    d.z_count = 16'hFFFF;
    post_d(d, ERR_DESC_FORMAT, n_bad);
    // 7: beyond the top through Z_STRIDE
    d              = ut_desc::make(top - 64'h3FFF, 64);
    d.y_count      = 16'd2;
    d.src_y_stride = 32'h100;
    d.z_count      = 16'd3;
    d.src_z_stride = 32'h2000;
    post_d(d, ERR_RD_DECODE, n_bad);
    // 8: beyond the top through Y_STRIDE
    d              = ut_desc::make(top - 64'h1FFF, 16);
    d.y_count      = 16'd3;
    d.src_y_stride = 32'h1000;
    post_d(d, ERR_RD_DECODE, n_bad);
    // 9: below zero through a negative Y_STRIDE
    d              = ut_desc::make(64'h1000, 16);
    d.y_count      = 16'd3;
    d.src_y_stride = -32'sh1000;
    post_d(d, ERR_RD_DECODE, n_bad);
    // 10: below zero through a negative Z_STRIDE
    d              = ut_desc::make(64'h8000, 16);
    d.z_count      = 16'd2;
    d.src_z_stride = -32'sh9000;
    post_d(d, ERR_RD_DECODE, n_bad);
    // 11: lowest byte exactly 0: read
    d              = ut_desc::make(64'h1000, 64'(DATA_BYTES));
    d.y_count      = 16'd2;
    d.src_y_stride = -32'sh1000;
    post_d(d, ERR_OK, n_bad);
    words += 2;
    // 12: highest byte exactly the top: read
    d              = ut_desc::make(top - 64'h1000 - 64'(DATA_BYTES) + 1, 64'(DATA_BYTES));
    d.y_count      = 16'd2;
    d.src_y_stride = 32'h1000;
    post_d(d, ERR_OK, n_bad);
    words += 2;
    // 13: reserved OPCODE and zero X_LEN
    d        = ut_desc::make(a, 0);
    d.opcode = 4'd5;
    post_d(d, ERR_DESC_FORMAT, n_bad);
    // 14: SOP missing and a source beyond the top
    post_d(ut_desc::make(top - 64'd3, 16, 1'b0, 1'b1), ERR_DESC_FORMAT, n_bad);
    // 15: zero X_LEN and an extent beyond the top
    d              = ut_desc::make(top - 64'd5, 0);
    d.y_count      = 16'd2;
    d.src_y_stride = 32'h1000;
    post_d(d, ERR_INTERNAL, n_bad);
    // 16: zero Y_COUNT and an extent below zero
    d              = ut_desc::make(64'h10, 16);
    d.y_count      = 16'd0;
    d.z_count      = 16'd2;
    d.src_z_stride = -32'sh100;
    post_d(d, ERR_INTERNAL, n_bad);
    // 17: byte count above the limit and a source beyond the top
    d         = ut_desc::make(top - 64'd7, 64'h8000_0000);
    d.y_count = 16'h8000;
    d.z_count = 16'd5;
    post_d(d, ERR_DESC_FORMAT, n_bad);
    // 18: reserved OPCODE, SOP missing and a byte count above the limit
    d         = ut_desc::make(a, 64'hFFFF_FFFF, 1'b0, 1'b1);
    d.opcode  = 4'd15;
    d.y_count = 16'hFFFF;
    d.z_count = 16'd2;
    post_d(d, ERR_DESC_FORMAT, n_bad);
    // 19: good
    post_d(ut_desc::make(a + 64'h5000, 1), ERR_OK, n_bad);
    words += 1;
    env.sw.ring(0);
    finish_and_check(80000);
    void'(ut_dv_report::check(
        env.mport.stats.rd_beats == words,
        $sformatf(
            "%s: %0d read beats, the good buffers hold %0d words (%0d early-coded descriptors)",
            name,
            env.mport.stats.rd_beats,
            words,
            n_bad)
    ));
    env.sw.rd(env.sw.ch_reg(0, CH_ERR_LOG), v);
    void'(ut_dv_report::check(
        v[ERR_LOG_VALID] && v[3:0] == 4'(ERR_DESC_FORMAT) && v[31:16] == 1,
        $sformatf(
            "%s: ERR_LOG 0x%08h, expected DESC_FORMAT at index 1", name, v)
    ));
  endtask
endclass
