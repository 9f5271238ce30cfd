// mixed3_random: random MM2S, S2MM and MM2MM traffic on every channel at once, in three
// rounds; the directions are drawn again at each round (an abort of every channel between
// rounds resets its ring; chiplet-io: channels 0, 1, 2 take the three directions in
// rotation, the others are drawn from the seed; link-bringup: the two channels take the
// pairs MM2S/S2MM, S2MM/MM2MM, MM2MM/MM2S). Stress: AR, AW and W stalls, RVALID and BVALID
// gaps, read latency 30 with jitter, write latency drawn again every cycle (2 to 120),
// out-of-order R and B across IDs with read interleaving, sink backpressure and ingress
// gaps. MM2S: random gather chains (1-D, unaligned, 4 KB crossings); S2MM: random 1-D,
// 3-D and keyhole receive buffers and packet lengths; MM2MM: 1-D copies of random length at
// random lane offsets on both sides, some crossing 4 KB on either side, and 3-D copies with
// different signed strides on the two sides. Every egress byte, destination byte and record
// is checked against the model; the copies against the bench's independent computation
// (destination bytes, guard bytes around each row, record). Not covered here: keyhole and
// error cases of copies (the directed MM2MM tests have them).
class ut_test_mixed3_random extends ut_test_perf_copy_base;
  function new(ut_env env);
    super.new(env, "mixed3_random");
    watchdog_cycles = 1500000;
  endfunction

  dir_e dir[NUM_CH];
  int rx_alloc[NUM_CH];
  bit jitter_on;

  localparam int WrLatMin = 2;
  localparam int WrLatMax = 120;

  local task wr_jitter();
    ut_rng jr;
    jr = new(env.seed, 1930);
    while (jitter_on) begin
      env.mcfg.wr_latency = int'(jr.range(64'(WrLatMin), 64'(WrLatMax)));
      env.wait_cycles(1);
    end
  endtask

  // A random S2MM buffer of channel c in its own 256 KiB area.
  local function ut_desc rand_rx(int c, ut_rng rng);
    ut_desc          d;
    longint unsigned a;
    int              x;
    int              y;
    int              ys;
    a = dst_base(c) + 64'(rx_alloc[c]++) * 64'h4_0000 + 64'h2_0000 + rng.range(0, 64'h1FFF);
    case (rng.range(
        0, 5
    ))
      0: begin
        x = int'(rng.range(1, 64'(BURST_BYTES)));
        y = int'(rng.range(2, 3));
        ys = int'(rng.range(64'(x), 64'(x + 200)));
        d = s2mm_desc(
            a,
            64'(x),
            y,
            int'(rng.range(
                1, 2
            )),
            rng.chance(
                50
            ) ? -ys : ys,
            rng.chance(
                50) ? -(y * ys + 64) : (y * ys + 64)
        );
      end
      1: begin
        d = s2mm_desc(a & ~64'(DATA_BYTES - 1), rand_len(rng, 3), 1, 1, 0, 0, 1'b1);
        void'(env.mem.add_window(
            d.dst_addr, d.dst_addr + 64'(DATA_BYTES) - 1, a + 64'h1_0000, 64'h1_0000
        ));
      end
      default: d = s2mm_desc(a, rand_len(rng, 4));
    endcase
    return d;
  endfunction

  // An address of n bytes at lane offset or just before a 4 KB boundary, in a fresh area.
  local function longint unsigned rand_side(int c, bit dst, longint unsigned n, ut_rng rng);
    longint unsigned a;
    a = dst ? alloc_dst(c, n + 64'h2100) : alloc_src(c, n + 64'h2100);
    if (rng.chance(25))
      return ((a + 64'hFFF) & ~64'hFFF) + 64'h1000 - rng.range(1, 64'(2 * DATA_BYTES));
    return a + rng.range(0, 64'(DATA_BYTES - 1));
  endfunction

  // A random copy descriptor of channel c (1-D or 3-D), its source filled with random bytes.
  local function ut_desc rand_copy(int c, ut_rng rng);
    ut_desc          d;
    longint unsigned n;
    longint unsigned sa;
    longint unsigned da;
    int              x;
    int              y;
    int              z;
    int              sys;
    int              szs;
    int              dys;
    int              dzs;
    if (rng.chance(70)) begin
      n = rand_len(rng, 4);
      d = ut_desc::make_copy(rand_side(c, 1'b0, n, rng), rand_side(c, 1'b1, n, rng), n);
    end else begin
      x = int'(rng.range(1, 64'(BURST_BYTES)));
      y = int'(rng.range(1, 3));
      z = int'(rng.range(1, 2));
      sys = x + int'(rng.range(16, 200));
      dys = x + int'(rng.range(16, 200));
      szs = y * sys + 64;
      dzs = y * dys + 64;
      // the base in the middle of an area that holds the extent either way
      sa = alloc_src(c, 64'(2 * (z * szs + 256))) + 64'(z * szs + 128) +
          rng.range(0, 64'(DATA_BYTES - 1));
      da = alloc_dst(c, 64'(2 * (z * dzs + 256))) + 64'(z * dzs + 128) +
          rng.range(0, 64'(DATA_BYTES - 1));
      d = ut_desc::make_copy(
          sa,
          da,
          64'(x),
          y,
          z,
          rng.chance(
              50
          ) ? -sys : sys,
          rng.chance(
              50
          ) ? -szs : szs,
          rng.chance(
              50
          ) ? -dys : dys,
          rng.chance(
              50) ? -dzs : dzs
      );
    end
    fill_src(d, rng);
    return d;
  endfunction

  local task open_dir(int c);
    case (dir[c])
      DIR_MM2S: open_chan(c, 4);
      DIR_S2MM: open_s2mm(c, 4);
      default:  open_copy(c, 4);
    endcase
  endtask

  local function void draw_dirs(int round, ut_rng rng);
    dir_e all[3];
    all = '{DIR_MM2S, DIR_S2MM, DIR_MM2MM};
    for (int c = 0; c < NUM_CH; c++) begin
      if (NUM_CH == 2 || c < 3) dir[c] = all[(c+round)%3];
      else dir[c] = all[rng.range(0, 2)];
    end
  endfunction

  virtual task body();
    ut_rng           rng;
    ut_exp_desc      e;
    longint unsigned addrs[$];
    longint unsigned lens [$];
    int              n;
    string           s;
    rng = new(env.seed, 1929);
    stress(rng, 60, 25, 30);
    env.mcfg.aw_stall_pct = 30;
    env.mcfg.w_stall_pct  = 25;
    env.mcfg.b_gap_pct    = 20;
    env.mcfg.reorder      = 1'b1;
    env.src.gap_pct       = 15;
    jitter_on             = 1'b1;
    fork
      wr_jitter();
    join_none
    for (int round = 0; round < 3; round++) begin
      draw_dirs(round, rng);
      s = "";
      for (int c = 0; c < NUM_CH; c++) begin
        open_dir(c);
        s = {s, $sformatf(" %0d:%s", c, dir[c].name())};
      end
      ut_dv_report::info($sformatf("%s: round %0d, directions%s", name, round, s));
      for (int batch = 0; batch < 2; batch++) begin
        for (int c = 0; c < NUM_CH; c++) begin
          case (dir[c])
            DIR_MM2S: begin
              for (int k = 0; k < 2; k++) begin
                n = int'(rng.range(1, 64'(PREFETCH)));
                addrs.delete();
                lens.delete();
                for (int i = 0; i < n; i++) begin
                  addrs.push_back(rand_addr(rng, c));
                  lens.push_back(rand_len(rng, 3));
                end
                post_chain(c, addrs, lens);
              end
            end
            DIR_S2MM: begin
              for (int i = 0; i < 3; i++) post_s2mm_d(c, rand_rx(c, rng), e);
              fill_posted(c, rng, 4 * BURST_BYTES, 15);
            end
            default: begin
              for (int i = 0; i < 4; i++) post_copy(c, rand_copy(c, rng), e);
            end
          endcase
          env.sw.ring(c);
        end
        env.wait_cycles(int'(rng.range(500, 3000)));
      end
      finish_and_check(600000);
      // every channel back to STOPPED with its ring reset, for the next round's directions
      for (int c = 0; c < NUM_CH; c++) begin
        env.sw.abort(c);
        expect_stopped(c);
        env.flush_chan(c);
      end
    end
    jitter_on = 1'b0;
    check_copies();
  endtask
endclass
