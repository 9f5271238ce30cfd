// halt_held_bytes: a halt of a gather packet whose first descriptor leaves 1, B - 1 and B
// bytes held for the packet's next beat (B = DATA_BYTES, the beat width), with a late
// closing beat. One read credit and a read latency of 300 cycles: the sequencer holds
// descriptor 0 (three read bursts, one in flight at a time) for several round trips, so
// descriptor 1 is not accepted before RUN = 0 is written in the cycle after descriptor 0's
// first data AR. Descriptor 0's length is 2 x BURST_BYTES - B + h, h = 1, B - 1, B.
// Checked: descriptor 0's first burst had returned no data when the halt was written;
// nothing of the later descriptors is read; the closing beat carries TLAST with exactly h
// bytes (TKEEP lanes 0 to h - 1); the sink holds it off for 600 cycles and the channel
// does not report STOPPED while it waits (state HALTING); the packet is exactly descriptor
// 0's bytes; descriptor 0 has its record and the others none; STOPPED with nothing
// outstanding; then RUN resumes the channel and the rest of the chain leaves as a new
// packet with its records.
class ut_test_halt_held_bytes extends ut_test_base;
  function new(ut_env env);
    super.new(env, "halt_held_bytes");
    watchdog_cycles = 400000;
  endfunction

  virtual task body();
    ut_axis_collect  col;
    ut_exp_desc      ex        [$];
    ut_exp_desc      rest      [$];
    ut_exp_desc      resumed   [$];
    ut_exp_desc      e;
    ut_axi_burst     ar;
    byte unsigned    b         [$];
    longint unsigned t0;
    longint unsigned l0;
    int              h;
    int              k;
    int              n;
    int              npk;
    int              beats0;
    int              keep_n;
    bit              ok;
    bit              seen_last;
    chan_state_e     st;
    bit              stopped;
    bit              busy;
    col = new();
    env.sink.add_observer(col);
    env.mcfg.rd_latency = 300;
    n                   = (PREFETCH < 3) ? PREFETCH : 3;
    env.sw.setup_chan(0, 5, 1'b1, 0, 1, 1'b0, 1);
    env.sw.start(0);
    for (int r = 0; r < 3; r++) begin
      h  = (r == 0) ? 1 : (r == 1) ? DATA_BYTES - 1 : DATA_BYTES;
      l0 = 64'(2 * BURST_BYTES - DATA_BYTES + h);
      ex.delete();
      for (int i = 0; i < n; i++) begin
        post1e(0, data_base(0) + 64'(r * 16 + i) * 64'h1000 + 64'(3 + 7 * i),
               (i == 0) ? l0 : 64'(BURST_BYTES / 2 + 5 * i), i == 0, i == n - 1, 1'b0, e);
        ex.push_back(e);
      end
      env.mon.clear();
      npk    = col.got[0].size();
      beats0 = env.sink.beats;
      // the closing beat is the packet's beat k (from 0)
      k      = int'((l0 + 64'(DATA_BYTES) - 1) / 64'(DATA_BYTES)) - 1;
      env.sink.stall_before_beat(k, 600);
      env.sw.ring(0);
      t0 = env.now();
      ar = null;
      while (ar == null && env.now() - t0 < 30000) begin
        foreach (env.mon.data_ar[0][j]) begin
          if (env.mon.data_ar[0][j].addr == ex[0].d.src_addr) ar = env.mon.data_ar[0][j];
        end
        if (ar == null) env.wait_cycles(1);
      end
      if (!ut_dv_report::check(
              ar != null, $sformatf("%s: h=%0d: no data AR of descriptor 0", name, h)
          )) begin
        return;
      end
      env.sw.halt(0);
      void'(ut_dv_report::check(
          ar.beats_done == 0,
          $sformatf(
              "%s: h=%0d: the halt missed its window, %0d beats of descriptor 0 back",
              name,
              h,
              ar.beats_done)
      ));
      // the closing beat waits at the sink: TLAST with h bytes, and no STOPPED meanwhile
      t0 = env.now();
      while (!(env.sink.beats == beats0 + k && env.sink.beat_waiting()) && env.now() - t0 < 30000)
      env.wait_cycles(1);
      seen_last = (env.eg_vif.tvalid === 1'b1 && env.eg_vif.tlast === 1'b1);
      keep_n    = 0;
      for (int l = 0; l < DATA_BYTES; l++) if (env.eg_vif.tkeep[l] === 1'b1) keep_n++;
      void'(ut_dv_report::check(
          env.sink.beats == beats0 + k && seen_last && keep_n == h,
          $sformatf(
              "%s: h=%0d: closing beat: %0d beats before it (expected %0d), TLAST %0d, %0d bytes",
              name,
              h,
              env.sink.beats - beats0,
              k,
              seen_last,
              keep_n)
      ));
      for (int p = 0; p < 3 && env.sink.beat_waiting(); p++) begin
        env.sw.status(0, st, stopped, busy);
        void'(ut_dv_report::check(
            !stopped && st == ST_HALTING,
            $sformatf(
                "%s: h=%0d: state %s stopped %0d while the closing beat waits at the sink",
                name,
                h,
                st.name(),
                stopped)
        ));
      end
      expect_stopped(0);
      void'(ut_dv_report::check(
          env.mport.outstanding() == 0 && !env.sink.pkt_open(
              0
          ),
          $sformatf(
              "%s: h=%0d: STOPPED with reads outstanding or the packet open", name, h)
      ));
      for (int i = 0; i < n; i++) begin
        void'(ut_dv_report::check(
            ex[i].recorded == (i == 0),
            $sformatf(
                "%s: h=%0d: descriptor %0d record %0s",
                name,
                h,
                i,
                (i == 0) ? "missing" : "written, it was not accepted")
        ));
        if (i > 0) begin
          void'(ut_dv_report::check(
              ars_of(
                  0, ex[i]
              ) == 0,
              $sformatf(
                  "%s: h=%0d: unaccepted descriptor %0d was read", name, h, i)
          ));
        end
      end
      void'(ut_dv_report::check(
          col.got[0].size() == npk + 1,
          $sformatf(
              "%s: h=%0d: %0d packets ended after the halt, expected 1",
              name,
              h,
              col.got[0].size() - npk)
      ));
      if (col.got[0].size() == npk + 1) begin
        exp_bytes(ex, 0, 0, b);
        void'(check_pkt(
            col.got[0][npk], b, $sformatf("%s: h=%0d: packet closed by the halt", name, h)
        ));
      end
      env.wait_cycles(50);
      env.end_check();
      // RUN resumes at descriptor 1: the rest of the chain is a new packet
      rest.delete();
      for (int i = 1; i < n; i++) rest.push_back(ex[i]);
      expect_resume(0, rest, resumed);
      env.sink.set_always();
      env.sw.start(0);
      env.wait_quiet(60000, ok);
      void'(ut_dv_report::check(ok, $sformatf("%s: h=%0d: resumed work did not finish", name, h)));
      if (col.got[0].size() == npk + 2) begin
        exp_bytes(ex, 1, n - 1, b);
        void'(check_pkt(
            col.got[0][npk+1], b, $sformatf("%s: h=%0d: packet after the resume", name, h)
        ));
      end else begin
        void'(ut_dv_report::check(
            1'b0,
            $sformatf(
                "%s: h=%0d: %0d packets after the resume, expected 2",
                name,
                h,
                col.got[0].size() - npk)
        ));
      end
      env.wait_cycles(50);
      env.end_check();
    end
    post1(0, data_base(0) + 64'h80_0000 + 64'd1, 64'(BURST_BYTES + 3));
    env.sw.ring(0);
    finish_and_check(40000);
  endtask
endclass
