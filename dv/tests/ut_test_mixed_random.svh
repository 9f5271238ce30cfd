// mixed_random: random MM2S and S2MM traffic on every channel at once (directions drawn
// from the seed, both present), with AW, W and B stalls, long and jittered latencies,
// out-of-order B and R across IDs, sink backpressure and ingress gaps. MM2S: random gather
// chains (1-D, unaligned, 4 KB crossings); S2MM: random 1-D, 3-D and keyhole receive
// buffers, random packet lengths (packets ending inside buffers, spanning buffers, empty
// last beats). Every egress byte, every destination byte, every record is checked against
// the model; with two or more S2MM channels (chiplet-io) B responses return out of order
// across IDs at least once (link-bringup has one S2MM channel beside its MM2S one).
class ut_test_mixed_random extends ut_test_base;
  function new(ut_env env);
    super.new(env, "mixed_random");
    watchdog_cycles = 800000;
  endfunction

  int alloc[NUM_CH];

  // A random S2MM buffer of channel c in its own 256 KiB area.
  local function ut_desc rand_rx(int c, ut_rng rng);
    ut_desc          d;
    longint unsigned a;
    int              x;
    int              y;
    int              ys;
    a = dst_base(c) + 64'(alloc[c]++) * 64'h4_0000 + 64'h2_0000 + rng.range(0, 64'h1FFF);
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

  virtual task body();
    ut_rng           rng;
    ut_exp_desc      e;
    longint unsigned addrs[     $];
    longint unsigned lens [     $];
    dir_e            dir  [NUM_CH];
    int              n;
    rng = new(env.seed, 1919);
    stress(rng, 60, 25, 30);
    env.mcfg.aw_stall_pct = 30;
    env.mcfg.w_stall_pct  = 25;
    env.mcfg.b_gap_pct    = 20;
    env.mcfg.wr_latency   = 40;
    env.mcfg.reorder      = 1'b1;
    env.src.gap_pct       = 15;
    for (int c = 0; c < NUM_CH; c++) begin
      dir[c] = (c == 0) ? DIR_MM2S : (c <= 2) ? DIR_S2MM : (rng.chance(50) ? DIR_S2MM : DIR_MM2S);
      if (dir[c] == DIR_S2MM) open_s2mm(c, 4);
      else open_chan(c, 4);
    end
    for (int round = 0; round < 3; round++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (dir[c] == DIR_MM2S) begin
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
        end else begin
          for (int i = 0; i < 3; i++) post_s2mm_d(c, rand_rx(c, rng), e);
          fill_posted(c, rng, 4 * BURST_BYTES, 15);
        end
        env.sw.ring(c);
      end
      env.wait_cycles(int'(rng.range(500, 3000)));
    end
    finish_and_check(600000);
    ut_dv_report::info($sformatf(
                       "mixed_random: %0d B handshakes out of AW order", env.mem_sb.b_reorders));
    n = 0;
    foreach (dir[c]) if (dir[c] == DIR_S2MM) n++;
    if (n > 1) begin
      void'(ut_dv_report::check(env.mem_sb.b_reorders > 0,
                                "mixed_random: no B response returned out of AW order"));
    end
  endtask
endclass
