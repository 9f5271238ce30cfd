// s2mm_qos: S2MM with the channel's write settings. AXI_ATTR of channels 0 and 1 set to
// distinct values (AWCACHE, AWPROT, AWQOS); BURST.MAX_WR_LOG2 of 1 (2-beat write bursts),
// then of 2 (4 beats), with the data port checking the burst length; QOS.WR_CREDITS of 1 on
// channel 0 and 2 on channel 1; AW and W stalls and a 30-cycle write latency; unaligned
// buffers of several bursts, each filled by one packet. Checked by the memory scoreboard:
// every burst's AWADDR, AWLEN (the model plans with the write burst limit), AWCACHE,
// AWPROT, AWQOS, WSTRB and data, and the records. Checked here from the data port: a
// channel never has more bursts whose AW was taken and whose last W beat was not than its
// write credit plus the beats of the W output stage (a write-buffer slot is held from its
// first write until its last beat is read for W, and the W output register and queue hold
// at most 3 read beats: Write engine, AW and W issue), so a channel that ignored its
// credit and let its AWs run ahead of stalled W beats would show more.
class ut_test_s2mm_qos extends ut_test_base;
  localparam int W_OUT_BEATS = 3;  // W output register and queue of the write engine

  function new(ut_env env);
    super.new(env, "s2mm_qos");
    watchdog_cycles = 400000;
  endfunction

  local int credit[2];
  local int open_q[2];  // bursts of the channel between AW and its last W beat
  local int open_max[2];
  local int aw_q[$];  // AWID of bursts taken, whose W beats are not all taken
  local int w_first;  // last W beats taken before their AW
  local bit watching;

  // W carries no ID: W beats follow the AW order (AXI4), so the oldest AW without its last
  // W beat owns the next WLAST. A burst whose W beats come before its AW owns a WLAST
  // before its AW is taken.
  local task watch();
    int id;
    forever begin
      @(negedge env.m_vif.clk);
      if (!watching) continue;
      if (env.m_vif.awvalid === 1'b1 && env.m_vif.awready === 1'b1) begin
        id = int'(env.m_vif.awid);
        if (w_first > 0) begin
          w_first--;
        end else begin
          aw_q.push_back(id);
          if (id < 2) begin
            open_q[id]++;
            if (open_q[id] > open_max[id]) open_max[id] = open_q[id];
          end
        end
      end
      if (env.m_vif.wvalid === 1'b1 && env.m_vif.wready === 1'b1 && env.m_vif.wlast === 1'b1) begin
        if (aw_q.size() == 0) begin
          w_first++;
        end else begin
          id = aw_q.pop_front();
          if (id < 2) open_q[id]--;
        end
      end
    end
  endtask

  local task phase(int wr_log2, ut_rng rng);
    ut_exp_desc      e;
    longint unsigned a;
    longint unsigned len;
    env.sw.set_burst(3, wr_log2);
    env.mcfg.max_wr_beats = 1 << wr_log2;
    for (int i = 0; i < 4; i++) begin
      for (int c = 0; c < 2; c++) begin
        a = dst_base(c) + 64'(wr_log2) * 64'h10_0000 + 64'(i) * 64'h4000 +
            rng.range(1, 64'(DATA_BYTES - 1));
        len = rng.range(3 * 64'(BURST_BYTES), 6 * 64'(BURST_BYTES));
        post_rx(c, a, len, e);
        void'(send_bytes(c, int'(len), rng));
        expect_wdesc(e, len, 1'b1, ERR_OK, $sformatf("limit %0d buffer %0d ch%0d", wr_log2, i, c));
      end
    end
    for (int c = 0; c < 2; c++) env.sw.ring(c);
    finish_and_check(200000);
  endtask

  virtual task body();
    ut_rng rng;
    rng                   = new(env.seed, 909);
    credit[0]             = 1;
    credit[1]             = 2;
    env.mcfg.aw_stall_pct = 20;
    env.mcfg.w_stall_pct  = 40;
    env.mcfg.wr_latency   = 30;
    for (int c = 0; c < 2; c++) begin
      env.sw.setup_chan(c, 5, 1'b1, 0, 1, 1'b0, -1, credit[c], DIR_S2MM);
      env.sw.set_attr(c, 4'(4'hF - c), 3'(5 - c), 4'(4'hA + c));
      env.sw.start(c);
    end
    fork
      watch();
    join_none
    watching = 1'b1;
    phase(1, rng);
    phase(2, rng);
    watching = 1'b0;
    for (int c = 0; c < 2; c++) begin
      ut_dv_report::info($sformatf(
                         "%s: ch%0d: at most %0d bursts between AW and the last W beat, credit %0d",
                         name,
                         c,
                         open_max[c],
                         credit[c]
                         ));
      void'(ut_dv_report::check(
          open_max[c] <= credit[c] + W_OUT_BEATS,
          $sformatf(
              "%s: ch%0d had %0d bursts between AW and the last W beat, over its credit %0d",
              name,
              c,
              open_max[c],
              credit[c])
      ));
    end
  endtask
endclass
