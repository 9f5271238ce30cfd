// mm2s_3d: three-dimensional transfers with positive, zero and negative row and plane
// strides (rows that overlap, rows below the start address, planes going down), random row
// lengths and offsets; rows are read in order, each row split at 4 KB and the burst
// length, and the bytes leave packed, row after row, as the model's byte map says.
class ut_test_mm2s_3d extends ut_test_base;
  function new(ut_env env);
    super.new(env, "mm2s_3d");
    watchdog_cycles = 400000;
  endfunction

  virtual task body();
    ut_rng      rng;
    ut_desc     d;
    ut_exp_desc e;
    rng = new(env.seed, 20);
    stress(rng, 80, 20, 16);
    open_chan(0, 5);
    for (int i = 0; i < 30; i++) begin
      d = ut_desc::make(
          data_base(
              0
          ) + 64'h80_0000 + rng.range(
              0, 64'hF_FFFF
          ),
          rng.range(
              1, 64'(2 * BURST_BYTES + 7))
      );
      d.y_count = 16'(rng.range(1, 4));
      d.z_count = 16'(rng.range(1, 3));
      case (rng.range(
          0, 3
      ))
        0:       d.src_y_stride = int'(d.x_len) + int'(rng.range(0, 300));
        1:       d.src_y_stride = -int'(rng.range(1, 5000));
        2:       d.src_y_stride = 0;
        default: d.src_y_stride = int'(rng.range(1, 64'(DATA_BYTES)));
      endcase
      d.src_z_stride = rng.chance(50) ? int'(rng.range(1, 20000)) : -int'(rng.range(1, 20000));
      d.user_tag     = 32'h3D00_0000 | 32'(i);
      env.sw.post(0, d, e);
      if (i % 5 == 4) env.sw.ring(0);
    end
    env.sw.ring(0);
    finish_and_check(350000);
  endtask
endclass
