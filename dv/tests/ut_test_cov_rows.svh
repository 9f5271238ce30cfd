// cov_rows: 2-D and 3-D transfers whose rows are exactly one burst (aligned, so one read burst
// per row, and unaligned), rows longer than 4 KB, negative and zero row and plane strides,
// directed shapes first and then random ones of the same classes, with sink backpressure and
// memory stalls. Bytes and records are checked by the scoreboards against the model. The
// test also checks the read bursts of the channel, in order, against an independent split of
// every row at the burst-limit boundary, at 4 KB and at the row end (specification:
// sequencer, stage 1); it fails unless rows of one burst came as one full burst each and
// rows over 4 KB were cut at a 4 KB boundary. The split helper is shared by the keyhole test
// (a keyhole side: FIXED bursts of at most the burst length at its word address).
class ut_test_cov_rows extends ut_test_base;
  typedef struct {
    longint unsigned addr;   // word address
    int              beats;
    bit              fixed;
  } burst_t;

  function new(ut_env env);
    super.new(env, "cov_rows");
    watchdog_cycles = 900000;
  endfunction

  // The read bursts descriptor d needs, in order, appended to q.
  static function void split(ut_desc d, ref burst_t q[$]);
    burst_t          b;
    longint unsigned wb;
    longint unsigned words;
    longint          start;
    longint unsigned a;
    longint unsigned row_end;
    longint unsigned n;
    wb = 64'(DATA_BYTES);
    if (d.src_keyhole) begin
      words = (d.nbytes() + wb - 1) / wb;
      while (words > 0) begin
        b.addr  = d.src_addr & ~(wb - 1);
        b.beats = (words > 64'(BURST_BEATS)) ? BURST_BEATS : int'(words);
        b.fixed = 1'b1;
        q.push_back(b);
        words -= 64'(b.beats);
      end
      return;
    end
    for (int p = 0; p < int'(d.z_count); p++) begin
      for (int r = 0; r < int'(d.y_count); r++) begin
        start   = ut_addr_gen::row_addr(d.src_addr, p, r, d.src_y_stride, d.src_z_stride);
        a       = 64'(start);
        row_end = a + 64'(d.x_len);
        while (a < row_end) begin
          n = 64'(BURST_BYTES) - (a % 64'(BURST_BYTES));
          if (64'h1000 - (a % 64'h1000) < n) n = 64'h1000 - (a % 64'h1000);
          if (row_end - a < n) n = row_end - a;
          b.addr  = a & ~(wb - 1);
          b.beats = int'((a + n - 1) / wb - a / wb + 1);
          b.fixed = 1'b0;
          q.push_back(b);
          a += n;
        end
      end
    end
  endfunction

  // The data-port read bursts of channel c since the monitor was cleared are exactly exp[].
  static function bit check_bursts(ut_env env, int c, burst_t exp[$], string what);
    ut_axi_burst got;
    if (!ut_dv_report::check(
            env.mon.data_ar[c].size() == exp.size(),
            $sformatf(
                "%s: ch%0d issued %0d read bursts, expected %0d",
                what,
                c,
                env.mon.data_ar[c].size(),
                exp.size())
        ))
      return 1'b0;
    foreach (exp[i]) begin
      got = env.mon.data_ar[c][i];
      if ((got.addr & ~(64'(DATA_BYTES) - 1)) != exp[i].addr || got.len != exp[i].beats ||
          got.is_fixed() != exp[i].fixed) begin
        return ut_dv_report::check(
            1'b0,
            $sformatf(
                "%s: ch%0d read burst %0d is %s, expected word 0x%0h, %0d beats, %s",
                what,
                c,
                i,
                got.sprint(),
                exp[i].addr,
                exp[i].beats,
                exp[i].fixed ? "FIXED" : "INCR")
        );
      end
    end
    return 1'b1;
  endfunction

  // A descriptor of rows of x bytes: y rows and z planes with the given strides.
  static function ut_desc shape(longint unsigned src, longint unsigned x, int y, int z, int ys,
                                int zs, bit [31:0] tag);
    ut_desc d;
    d              = ut_desc::make(src, x, 1'b1, 1'b1, tag);
    d.y_count      = 16'(y);
    d.z_count      = 16'(z);
    d.src_y_stride = ys;
    d.src_z_stride = zs;
    return d;
  endfunction

  virtual task body();
    ut_rng           rng;
    ut_desc          ds                                                                  [$];
    ut_desc          d;
    ut_exp_desc      e;
    burst_t          exp                                                                 [$];
    longint unsigned base;
    longint unsigned bb;
    longint unsigned x;
    int              one_burst_rows;  // rows of one aligned burst in 2-D/3-D descriptors
    int              cut_4k_rows;  // rows over 4 KB cut at a 4 KB boundary
    int              neg;
    int              ys;
    int              zs;
    rng  = new(env.seed, 57);
    bb   = 64'(BURST_BYTES);
    base = data_base(0) + 64'h80_0000;
    stress(rng, 70, 20, 16);
    open_chan(0, 5);
    env.mon.clear();
    // directed: rows of exactly one burst (aligned and not), then rows over 4 KB
    ds.push_back(shape(base, bb, 3, 1, 2 * int'(bb), 0, 32'h5200_0000));
    ds.push_back(shape(base + 64'h1_0000, bb, 4, 2, -3 * int'(bb), -20000, 32'h5200_0001));
    ds.push_back(shape(base + 64'h2_0000 + 64'd5, bb, 2, 3, 0, 8192, 32'h5200_0002));
    ds.push_back(shape(base + 64'h3_0000 + 64'h800, bb, 3, 2, int'(bb), -int'(bb) * 5, 32'h5200_0003
                 ));
    ds.push_back(shape(base + 64'h4_0000 + 64'd3, 64'd5000, 2, 1, 8000, 0, 32'h5200_0004));
    ds.push_back(shape(base + 64'h6_0000, 64'(2 * 4096 + 100), 3, 2, -10000, 40000, 32'h5200_0005));
    ds.push_back(shape(base + 64'h9_0000 + 64'h123, 64'd4097, 2, 2, -4097, -9000, 32'h5200_0006));
    ds.push_back(shape(base + 64'hA_0000 + 64'hFC0, 64'd4500, 3, 1, 0, 0, 32'h5200_0007));
    // random shapes of the same classes
    for (int i = 0; i < 12; i++) begin
      case (rng.range(
          0, 2
      ))
        0:       x = bb;
        1:       x = bb + 64'(rng.range(0, 1)) * bb;
        default: x = rng.range(4097, 12000);
      endcase
      ys = int'(rng.range(0, 2 * x + 3000));
      if (rng.chance(50)) ys = -ys;
      zs = int'(rng.range(0, 50000));
      if (rng.chance(50)) zs = -zs;
      d = shape(
          base + 64'h10_0000 + 64'(i) * 64'h4_0000 + (rng.chance(
              60
          ) ? 64'd0 : rng.range(
              1, 64'h1FF
          )),
          x,
          int'(rng.range(
              2, 4
          )),
          int'(rng.range(
              1, 3
          )),
          ys,
          zs,
          32'h5201_0000 | 32'(i)
      );
      ds.push_back(d);
    end
    one_burst_rows = 0;
    cut_4k_rows    = 0;
    neg            = 0;
    foreach (ds[i]) begin
      env.sw.post(0, ds[i], e);
      void'(ut_dv_report::check(
          e.err == ERR_OK, $sformatf("%s: shape %0d predicted with code %0d", name, i, e.err)
      ));
      split(ds[i], exp);
      if (ds[i].x_len == 32'(bb) && ds[i].src_addr % bb == 0 && ds[i].y_count > 1)
        one_burst_rows += int'(ds[i].y_count) * int'(ds[i].z_count);
      if (ds[i].x_len > 4096 && ds[i].y_count > 1) cut_4k_rows++;
      if (ds[i].src_y_stride < 0 || ds[i].src_z_stride < 0) neg++;
      if (i % 4 == 3) env.sw.ring(0);
    end
    env.sw.ring(0);
    finish_and_check(800000);
    void'(check_bursts(env, 0, exp, name));
    void'(ut_dv_report::check(
        one_burst_rows >= 6 && cut_4k_rows >= 4 && neg >= 4,
        $sformatf(
            "%s: too few targeted rows (%0d one-burst rows, %0d descriptors of rows %s %0d %s",
            name,
            one_burst_rows,
            cut_4k_rows,
            "over 4 KB,",
            neg,
            "with negative strides)")
    ));
  endtask
endclass
