// s2mm_3d: S2MM into 3-D receive buffers (rows of x bytes, y rows, z planes) with negative,
// zero-crossing and positive row and plane strides, unaligned rows, rows longer than a
// burst and crossing 4 KB; random shapes from the seed. Packets fill some buffers exactly,
// end others inside a row (the row's burst trimmed, EOP = 1) and run over into the next
// buffer (EOP = 0). Every byte lands at plane base + row base + offset (model), rows are
// written in order, no byte between the rows is touched (memory scoreboard).
class ut_test_s2mm_3d extends ut_test_base;
  function new(ut_env env);
    super.new(env, "s2mm_3d");
    watchdog_cycles = 400000;
  endfunction

  virtual task body();
    ut_rng           rng;
    ut_desc          d;
    ut_exp_desc      e;
    longint unsigned a;
    int              x;
    int              y;
    int              z;
    int              ys;
    int              zs;
    rng = new(env.seed, 303);
    open_s2mm(0, 5);
    // directed shapes: negative row and plane strides, rows apart by their length downwards
    d = s2mm_desc(dst_base(0) + 64'h4_0000 + 64'd5, 64'(DATA_BYTES + 3), 3, 2, -256, -4096);
    post_s2mm_d(0, d, e);
    d = s2mm_desc(dst_base(0) + 64'h8_0000 + 64'd1, 64'(BURST_BYTES + 5), 2, 2, -(BURST_BYTES + 5),
                  64'h2000);
    post_s2mm_d(0, d, e);
    d = s2mm_desc(dst_base(0) + 64'hC_0000 + 64'hFF0, 64'd40, 4, 3, 64'h1000, -64'h8000);
    post_s2mm_d(0, d, e);
    fill_posted(0, rng, 4 * BURST_BYTES);
    env.sw.ring(0);
    // random shapes, each in its own 1 MiB area (strides keep inside it)
    for (int i = 0; i < 10; i++) begin
      x  = int'(rng.range(1, 64'(2 * BURST_BYTES)));
      y  = int'(rng.range(1, 4));
      z  = int'(rng.range(1, 3));
      ys = int'(rng.range(64'(x), 64'(x + 300)));
      zs = int'(rng.range(64'(y * ys), 64'(y * ys + 5000)));
      if (rng.chance(50)) ys = -ys;
      if (rng.chance(50)) zs = -zs;
      a = dst_base(0) + 64'(i + 1) * 64'h10_0000 + 64'h8_0000 + rng.range(0, 64'h1FFF);
      d = s2mm_desc(a, 64'(x), y, z, ys, zs);
      post_s2mm_d(0, d, e);
      if (i % 3 == 2) begin
        fill_posted(0, rng, 3 * BURST_BYTES);
        env.sw.ring(0);
      end
    end
    fill_posted(0, rng, 3 * BURST_BYTES);
    env.sw.ring(0);
    finish_and_check(200000);
  endtask
endclass
