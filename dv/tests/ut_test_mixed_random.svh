// mixed_random: random MM2S and S2MM traffic on every channel at once (directions drawn
// from the seed, both present), with AW, W and B stalls, long and jittered latencies (the
// write latency drawn again every cycle, so each burst's B is ready after its own random
// time), out-of-order B and R across IDs, sink backpressure and ingress gaps. MM2S: random
// gather chains (1-D, unaligned, 4 KB crossings); S2MM: random 1-D, 3-D and keyhole receive
// buffers, random packet lengths (packets ending inside buffers, spanning buffers, empty
// last beats). Every egress byte, every destination byte, every record is checked against
// the model. With two or more S2MM channels (chiplet-io; link-bringup has one S2MM channel
// beside its MM2S one) B responses return out of AW order across IDs: first made certain
// by a directed opening (a burst of one channel with a long write latency, then one of a
// second channel with a short one once the first's data is in: the second's B returns
// first), then at least once more in the random traffic.
class ut_test_mixed_random extends ut_test_base;
  function new(ut_env env);
    super.new(env, "mixed_random");
    watchdog_cycles = 800000;
  endfunction

  int alloc[NUM_CH];
  bit jitter_on;

  localparam int WrLatMin = 2;  // write latency drawn every cycle from this range
  localparam int WrLatMax = 120;

  // The data port's write latency drawn again every cycle while jitter_on is set.
  local task wr_jitter();
    ut_rng jr;
    jr = new(env.seed, 1920);
    while (jitter_on) begin
      env.mcfg.wr_latency = int'(jr.range(64'(WrLatMin), 64'(WrLatMax)));
      env.wait_cycles(1);
    end
  endtask

  // Channel b's B overtakes channel a's: a's burst is written with a write latency far
  // longer than b's path from packet to write; once a's data is in, the latency is short
  // and b's packet is sent. Checks that b's B came back while a's was still waiting.
  local task b_overtake(int a, int b, ut_rng rng);
    ut_exp_desc      ea;
    ut_exp_desc      eb;
    int              w0;
    longint unsigned t0;
    post_rx(a, dst_base(a) + 64'h1000, 64'(BURST_BYTES), ea);
    post_rx(b, dst_base(b) + 64'h1000, 64'(BURST_BYTES), eb);
    env.sw.ring(a);
    env.sw.ring(b);
    env.wait_cycles(400);
    env.mcfg.wr_latency = 3000;
    w0                  = env.mem_sb.writes;
    void'(send_bytes(a, BURST_BYTES, rng));
    t0 = env.now();
    while (env.mem_sb.writes == w0 && env.now() - t0 < 5000) env.wait_cycles(1);
    env.mcfg.wr_latency = WrLatMin;
    void'(send_bytes(b, BURST_BYTES, rng));
    expect_records(b, 1, 2500);
    void'(ut_dv_report::check(
        env.mem_sb.writes == w0 + 2 && env.mem_sb.b_count[b] == 1 && env.mem_sb.b_count[a] == 0,
        $sformatf(
            {
              "mixed_random: the directed B overtake did not happen: %0d writes, ",
              "B of ch%0d %0d, of ch%0d %0d"
            },
            env.mem_sb.writes - w0,
            b,
            env.mem_sb.b_count[b],
            a,
            env.mem_sb.b_count[a])
    ));
    // the overtaken B, when it returns, is counted out of AW order
    expect_records(a, 1, 5000);
    void'(ut_dv_report::check(
        env.mem_sb.b_reorders == 1,
        $sformatf(
            "mixed_random: %0d B handshakes out of AW order counted after the directed overtake",
            env.mem_sb.b_reorders)
    ));
    expect_wdesc(ea, 64'(BURST_BYTES), 1'b1, ERR_OK, "the overtaken packet");
    expect_wdesc(eb, 64'(BURST_BYTES), 1'b1, ERR_OK, "the overtaking packet");
  endtask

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
    longint unsigned addrs     [     $];
    longint unsigned lens      [     $];
    dir_e            dir       [NUM_CH];
    int              n;
    int              s2mm_chans[     $];
    int              r0;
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
      if (dir[c] == DIR_S2MM) s2mm_chans.push_back(c);
    end
    if (s2mm_chans.size() > 1) b_overtake(s2mm_chans[0], s2mm_chans[1], rng);
    r0        = env.mem_sb.b_reorders;
    jitter_on = 1'b1;
    fork
      wr_jitter();
    join_none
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
    jitter_on = 1'b0;
    ut_dv_report::info($sformatf(
                       "mixed_random: %0d B handshakes out of AW order (%0d in the random traffic)",
                       env.mem_sb.b_reorders,
                       env.mem_sb.b_reorders - r0
                       ));
    if (s2mm_chans.size() > 1) begin
      void'(ut_dv_report::check(
          env.mem_sb.b_reorders > r0,
          "mixed_random: no B response returned out of AW order in the random traffic"
      ));
    end
  endtask
endclass
