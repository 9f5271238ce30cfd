// mm2s_random: random MM2S traffic on every channel for a fixed seed: gather chains up to
// the prefetch depth, 1-D, 3-D and keyhole sources, early-error and read-error descriptors
// (CONT_ON_ERR set), rings of different sizes that wrap, doorbells in random batches, and
// the sink and memory behaviour changing during the run (always ready, a percentage, held
// low, stalls, latency, reordering).
class ut_test_mm2s_random extends ut_test_base;
  function new(ut_env env);
    super.new(env, "mm2s_random");
    watchdog_cycles = 600000;
  endfunction

  local function ut_desc rand_desc(ut_rng rng, int c, bit sop, bit eop, longint unsigned win);
    ut_desc d;
    d = ut_desc::make(rand_addr(rng, c), rand_len(rng, 3), sop, eop, 32'(rng.next()));
    case (rng.range(
        0, 19
    ))
      0:       d.x_len = 0;
      1:       d.src_addr = (64'h1 << ADDR_W) - rng.range(1, 64'(DATA_BYTES));
      2, 3: begin
        d.src_keyhole = 1'b1;
        d.src_addr    = win + rng.range(0, 64'(DATA_BYTES - 1));
      end
      4, 5, 6: begin
        d.x_len        = 32'(rng.range(1, 300));
        d.y_count      = 16'(rng.range(1, 3));
        d.z_count      = 16'(rng.range(1, 2));
        d.src_y_stride = int'(rng.range(0, 2000)) - 1000;
        d.src_z_stride = int'(rng.range(0, 20000)) - 10000;
        d.src_addr     = data_base(c) + 64'h80_0000 + rng.range(0, 64'hFFFF);
      end
      default: ;
    endcase
    d.irq = rng.chance(20);
    return d;
  endfunction

  virtual task body();
    ut_rng           rng;
    ut_desc          d;
    ut_exp_desc      e;
    longint unsigned win [ut_cfg_pkg::NUM_CH];
    int              n;
    rng = new(env.seed, 23);
    for (int c = 0; c < NUM_CH; c++) begin
      win[c] = data_base(c) + 64'h60_0000;
      void'(env.mem.add_window(
          win[c], win[c] + 64'(DATA_BYTES) - 1, data_base(c) + 64'h70_0000, 64'h10_0000
      ));
      env.mcfg.add_range(data_base(c) + 64'h3F_0000, data_base(c) + 64'h3F_00FF, AXI_RESP_SLVERR);
      env.mcfg.add_range(data_base(c) + 64'h3E_0000, data_base(c) + 64'h3E_00FF, AXI_RESP_DECERR);
      open_chan(c, int'(rng.range(2, 6)), 1'b1);
    end
    for (int phase = 0; phase < 4; phase++) begin
      case (phase)
        0:       stress(rng, 100, 0, 8);
        1:       stress(rng, 40, 40, 40);
        2:       stress(rng, 90, 10, 120);
        default: stress(rng, 60, 60, 20);
      endcase
      for (int k = 0; k < 8 * NUM_CH / 2 + 8; k++) begin
        int c;
        c = int'(rng.range(0, NUM_CH - 1));
        n = int'(rng.range(1, 64'(PREFETCH)));
        for (int i = 0; i < n; i++) begin
          d = rand_desc(rng, c, i == 0, i == n - 1, win[c]);
          env.sw.post(c, d, e);
        end
        if (rng.chance(50)) env.sw.ring(c);
        if (rng.chance(10)) env.sink.hold_low(int'(rng.range(10, 400)));
      end
      for (int c = 0; c < NUM_CH; c++) env.sw.ring(c);
    end
    finish_and_check(500000);
  endtask
endclass
