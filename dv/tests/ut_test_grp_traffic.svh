// grp_traffic: two or more groups driven through their own pages at once, with traffic in
// all three directions (Registers, "Channel groups": a sub-page access is the access of the
// same offset at its channel's page, so ring setup, QoS, control, doorbells and status work
// through it). Chiplet-io: group 0 = channels 1 (MM2S), 4 (S2MM), 9 (MM2MM), local 0 to 2;
// group 1 = channels 2 (MM2MM), 3 (MM2S), 5 (S2MM); group 3 = channel 8 (MM2S); channel 0
// (MM2S) in no group, driven at its own page at the same time. Every group channel is set up,
// started, rung and polled through its group's sub-page only. Link-bringup (two channels):
// group 0 = channel 1, group 1 = channel 0; phase 1 channel 1 MM2S and channel 0 S2MM, then
// both aborted through their sub-pages and phase 2 channel 1 MM2MM and channel 0 MM2S. Random
// lengths and offsets (seeded). Checks: every packet, written byte, copy and record by the
// scoreboards; each group channel's STATUS, CNT_DESC and CNT_BYTES read through its sub-page
// equal its own page and the model's counts; the channels of no group and of other groups
// keep DOORBELL 0 where the test never rang them.
class ut_test_grp_traffic extends ut_test_grp_base;
  ut_rng rng;
  int    ndesc[NUM_CH];  // descriptors posted per channel since the test began

  function new(ut_env env);
    super.new(env, "grp_traffic");
    watchdog_cycles = 900000;
  endfunction

  // Set up channel c in direction dir through vreg and start it; post its work and ring.
  local task work(int c, dir_e dir, int k);
    ut_exp_desc      e;
    ut_desc          d;
    longint unsigned len;
    env.sw.vf_setup_chan(c, 5, 1'b1, 0, 1, 1'b0, dir);
    env.sw.vf_start(c);
    for (int i = 0; i < k; i++) begin
      len = rand_len(rng, 6);
      case (dir)
        DIR_MM2S: begin
          d = ut_desc::make(
              rand_addr(
                  rng, c
              ),
              len,
              1'b1,
              1'b1,
              32'hA000_0000 | (32'(c) << 20) | 32'(env.sw.posted[c])
          );
          env.sw.vf_post(c, d, e);
        end
        DIR_S2MM: begin
          d = s2mm_desc(dst_base(c) + 64'(i) * 64'h2000 + rng.range(0, 64'(DATA_BYTES - 1)), len);
          d.user_tag = 32'hB000_0000 | (32'(c) << 20) | 32'(env.sw.posted[c]);
          env.sw.vf_post(c, d, e);
        end
        default: begin
          d = ut_desc::make_copy(
              data_base(
                  c
              ) + 64'(i) * 64'h2000 + rng.range(
                  0, 63
              ),
              dst_base(
                  c
              ) + 64'(i) * 64'h2000 + rng.range(
                  0, 63
              ),
              len
          );
          d.user_tag = 32'hC000_0000 | (32'(c) << 20) | 32'(env.sw.posted[c]);
          env.sw.vf_post(c, d, e);
        end
      endcase
    end
    ndesc[c] += k;
    env.sw.vf_ring(c);
    env.cov.sample_grp(4, 0);
  endtask

  // The counts of channel c read through vreg equal those of its own page and the
  // records software has seen.
  local task counts(int c);
    logic [31:0] a;
    logic [31:0] b;
    logic [ 7:0] offs[$];
    offs = '{
        CH_STATUS,
        CH_CNT_DESC,
        CH_CNT_BYTES_LO,
        CH_FETCH_IDX,
        CH_CPL_IDX,
        CH_CNT_RATE_BYTES_LO
    };
    foreach (offs[i]) begin
      env.sw.rd(env.sw.vreg(c, offs[i]), a);
      env.sw.rd(env.sw.ch_reg(c, offs[i]), b);
      void'(ut_dv_report::check(
          a == b,
          $sformatf(
              "%s: ch%0d offset 0x%02h reads 0x%08h through its group page, 0x%08h at its page",
              name,
              c,
              offs[i],
              a,
              b)
      ));
    end
    env.sw.rd(env.sw.vreg(c, CH_CNT_DESC), a);
    void'(ut_dv_report::check(
        a == 32'(ndesc[c]), $sformatf("%s: ch%0d CNT_DESC %0d, posted %0d", name, c, a, ndesc[c])
    ));
  endtask

  virtual task body();
    int   chs [     $];
    int   grps[     $];
    int   en_g[     $];
    dir_e dirs[     $];
    bit   ok;
    bit   used[NUM_CH];
    rng = new(env.seed, 4242);
    if (main_cfg) begin
      chs  = '{1, 4, 9, 2, 3, 5, 8};
      grps = '{0, 0, 0, 1, 1, 1, 3};
      dirs = '{DIR_MM2S, DIR_S2MM, DIR_MM2MM, DIR_MM2MM, DIR_MM2S, DIR_S2MM, DIR_MM2S};
      en_g = '{0, 1, 3};
    end else begin
      chs  = '{1, 0};
      grps = '{0, 1};
      dirs = '{DIR_MM2S, DIR_S2MM};
      en_g = '{0, 1};
    end
    grp_setup(chs, grps, en_g);
    foreach (chs[i]) begin
      env.sw.vf_route[chs[i]] = 1'b1;
      used[chs[i]]            = 1'b1;
    end
    foreach (chs[i]) work(chs[i], dirs[i], 8);
    if (main_cfg) begin
      open_chan(0, 5);
      for (int i = 0; i < 8; i++) post1(0, rand_addr(rng, 0), rand_len(rng, 6));
      env.sw.ring(0);
      used[0] = 1'b1;
    end
    foreach (chs[i]) if (dirs[i] == DIR_S2MM) fill_posted(chs[i], rng, 3 * BURST_BYTES);
    finish_and_check(400000);
    foreach (chs[i]) counts(chs[i]);
    if (!main_cfg) begin
      // phase 2: other directions through the same pages, after an abort (which returns the
      // ring counts to 0, so software's ring starts over)
      foreach (chs[i]) begin
        env.sw.vf_abort(chs[i]);
        env.sw.vf_wait_stopped(chs[i], 40000, ok);
        void'(ut_dv_report::check(ok, $sformatf("%s: ch%0d did not stop", name, chs[i])));
        env.flush_chan(chs[i]);
      end
      env.wait_cycles(20);
      work(1, DIR_MM2MM, 6);
      work(0, DIR_MM2S, 6);
      finish_and_check(400000);
      foreach (chs[i]) counts(chs[i]);
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (!used[c])
        expect_reg(env.sw.ch_reg(c, CH_DOORBELL), 32'h0, $sformatf("ch%0d DOORBELL", c));
    end
  endtask
endclass
