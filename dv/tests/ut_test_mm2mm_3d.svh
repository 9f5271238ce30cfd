// mm2mm_3d: 3-D copies whose destination shape differs from the source shape with the same
// X_LEN, Y_COUNT and Z_COUNT: directed cases (a contiguous source into spread rows, spread
// rows into a contiguous destination, negative row and plane strides on one side only,
// rows of one byte and of one word, source rows that overlap) and random shapes on two
// channels (positive and negative strides, row gaps on both sides, unaligned starts).
// Every byte k lands at the destination's plane/row/offset of k (memory scoreboard against
// the plan, and the test's own byte walk), guard bands around every destination row.
class ut_test_mm2mm_3d extends ut_test_mm2mm_base;
  function new(ut_env env);
    super.new(env, "mm2mm_3d");
    watchdog_cycles = 600000;
  endfunction

  // Random strides of one side for rows of x bytes, y rows, z planes: rows and planes
  // apart by a random gap, each sign at random.
  static function void rand_strides(ut_rng rng, longint unsigned x, int y, output int ys,
                                    output int zs);
    int gap;
    gap = int'(rng.range(0, 64'(2 * DATA_BYTES)));
    ys  = int'(x) + gap;
    if (rng.chance(40)) ys = -ys;
    zs = y * ((ys < 0) ? -ys : ys) + int'(rng.range(0, 64'(3 * DATA_BYTES)));
    if (rng.chance(40)) zs = -zs;
  endfunction

  virtual task body();
    ut_rng           rng;
    ut_desc          d;
    ut_desc          ds  [$];
    ut_exp_desc      es  [$];
    ut_exp_desc      e;
    longint unsigned x;
    longint unsigned w;
    int              y;
    int              z;
    int              sys;
    int              szs;
    int              dys;
    int              dzs;
    int              nch;
    int              c;
    rng = new(env.seed, 3303);
    w   = 64'(DATA_BYTES);
    nch = (NUM_CH < 2) ? NUM_CH : 2;
    for (int i = 0; i < nch; i++) open_copy(i, 5);
    // directed: the bases sit 2 MiB into each area, so negative strides stay inside
    x = 64'(BURST_BYTES / 2 + 3);
    ds.push_back(ut_desc::make_copy(
                 cp_src(
                     0
                 ) + 64'h20_0001,
                 cp_dst(
                     0
                 ) + 64'h20_0005,
                 x,
                 3,
                 2,
                 int'(x),
                 3 * int'(x),
                 int'(x) + 77,
                 4 * (int'(x) + 77) + 9
                 ));
    ds.push_back(ut_desc::make_copy(
                 cp_src(
                     0
                 ) + 64'h30_0007,
                 cp_dst(
                     0
                 ) + 64'h30_0002,
                 x,
                 3,
                 2,
                 int'(x) + 100,
                 4 * (int'(x) + 100),
                 int'(x),
                 3 * int'(x)
                 ));
    ds.push_back(ut_desc::make_copy(
                 cp_src(
                     0
                 ) + 64'h40_0000,
                 cp_dst(
                     0
                 ) + 64'h40_0003,
                 x,
                 4,
                 3,
                 -int'(x) - 5,
                 -5 * (int'(x) + 5),
                 int'(x) + 2 * int'(w),
                 5 * (int'(x) + 2 * int'(w))
                 ));
    ds.push_back(ut_desc::make_copy(
                 cp_src(
                     0
                 ) + 64'h50_0000 + 64'd9,
                 cp_dst(
                     0
                 ) + 64'h50_0000,
                 1,
                 5,
                 3,
                 3,
                 40,
                 -int'(w) - 1,
                 -8 * (int'(w) + 1)
                 ));
    ds.push_back(ut_desc::make_copy(
                 cp_src(
                     0
                 ) + 64'h60_0000,
                 cp_dst(
                     0
                 ) + 64'h60_0000 + 64'd1,
                 w,
                 4,
                 2,
                 int'(w) / 2,
                 3 * int'(w),
                 2 * int'(w),
                 9 * int'(w)
                 ));
    foreach (ds[i]) begin
      post_copy(0, ds[i], e);
      void'(expect_copy(e, ds[i].nbytes(), ERR_OK, $sformatf("directed shape %0d", i)));
      es.push_back(e);
    end
    env.sw.ring(0);
    // random shapes
    for (int i = 0; i < 24; i++) begin
      c = i % nch;
      case (rng.range(
          0, 3
      ))
        0:       x = rng.range(1, w);
        1:       x = rng.range(w, 64'(BURST_BYTES));
        default: x = rng.range(1, 64'(3 * BURST_BYTES));
      endcase
      y = int'(rng.range(1, 4));
      z = int'(rng.range(1, 3));
      rand_strides(rng, x, y, sys, szs);
      rand_strides(rng, x, y, dys, dzs);
      d = ut_desc::make_copy(
          cp_src(
              c
          ) + 64'h70_8000 + 64'h1_0000 * 64'(i / nch) + rng.range(
              0, w - 1
          ),
          cp_dst(
              c
          ) + 64'h70_8000 + 64'h1_0000 * 64'(i / nch) + rng.range(
              0, w - 1
          ),
          x,
          y,
          z,
          sys,
          szs,
          dys,
          dzs
      );
      ds.push_back(d);
      post_copy(c, d, e);
      es.push_back(e);
      if (i % 4 == 3) for (int k = 0; k < nch; k++) env.sw.ring(k);
    end
    for (int k = 0; k < nch; k++) env.sw.ring(k);
    finish_and_check(500000);
    foreach (es[i]) void'(check_copied(es[i].d, $sformatf("shape %0d", i)));
  endtask
endclass
