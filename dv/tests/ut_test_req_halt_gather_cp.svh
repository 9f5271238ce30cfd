// req_halt_gather_cp (requirement test case with copy and S2MM traffic): a halt arrives
// between the acceptance of a gather descriptor and its arrival at the packer, while copies
// (chiplet-io: channels 1 and 2; link-bringup: channel 1) and S2MM packets (chiplet-io:
// channel 3) run on the other channels, kept topped up. As req_halt_gather: read latency
// 400 cycles and one read credit on channel 0, so the sequencer holds one descriptor of at
// least two bursts for a read round trip per burst; in round r a chain of PREFETCH
// descriptors is posted and RUN = 0 is written as soon as the data-port AR of descriptor
// k = r mod (PREFETCH - 1) is seen. It fails unless the halt hit the window: when the write
// has completed, that burst has returned no data and no descriptor after k has a read.
// Then: descriptors 0..k finish, one packet with exactly their bytes ends with TLAST on the
// last byte, their records are written and none of the others, nothing of the others is
// read, channel 0 is STOPPED with no read burst of it outstanding (the other channels'
// bursts go on). RUN resumes it at descriptor k + 1: the rest of the chain leaves as a new
// packet with its records. The round before the last ends with an abort and a restart.
// The checks between rounds are those of channel 0 (the other channels are still busy);
// everything is checked at the end (model, scoreboards, the bench's copy check).
class ut_test_req_halt_gather_cp extends ut_test_perf_copy_base;
  function new(ut_env env);
    super.new(env, "req_halt_gather_cp");
    watchdog_cycles = 600000;
  endfunction

  virtual task body();
    ut_axis_collect  col;
    ut_exp_desc      ex      [$];
    ut_exp_desc      rest    [$];
    ut_exp_desc      resumed [$];
    ut_axi_burst     ar;
    byte unsigned    b       [$];
    longint unsigned t0;
    int              k;
    int              npk;
    bit              ok;
    chan_state_e     st;
    bit              stopped;
    bit              busy;
    ut_exp_desc      e;
    col = new();
    env.sink.add_observer(col);
    env.mcfg.rd_latency = 400;
    env.sw.setup_chan(0, 4, 1'b1, 0, 1, 1'b0, 1);
    env.sw.start(0);
    start_background();
    for (int r = 0; r < 3; r++) begin
      k = r % (PREFETCH - 1);
      ex.delete();
      for (int i = 0; i < PREFETCH; i++) begin
        post1e(0, data_base(0) + 64'(r * 16 + i) * 64'h1000 + 64'(5 * i + r),
               64'(2 * BURST_BYTES - 3 * i), i == 0, i == PREFETCH - 1, 1'b0, e);
        ex.push_back(e);
      end
      env.mon.clear();
      npk = col.got[0].size();
      env.sw.ring(0);
      t0 = env.now();
      ar = null;
      while (ar == null && env.now() - t0 < 30000) begin
        foreach (env.mon.data_ar[0][j]) begin
          if (env.mon.data_ar[0][j].addr == ex[k].d.src_addr) ar = env.mon.data_ar[0][j];
        end
        if (ar == null) env.wait_cycles(1);
      end
      if (!ut_dv_report::check(
              ar != null, $sformatf("%s: round %0d: no data AR of descriptor %0d", name, r, k)
          )) begin
        return;
      end
      env.sw.halt(0);
      ut_dv_report::info($sformatf(
                         "%s: round %0d: AR of descriptor %0d in cycle %0d, halt written by %0d",
                         name,
                         r,
                         k,
                         ar.accept_cycle,
                         env.now()
                         ));
      // the window: descriptor k accepted (its burst issued), its data not yet returned
      void'(ut_dv_report::check(
          ar.beats_done == 0,
          $sformatf(
              "%s: round %0d: halt missed the window, %0d beats of descriptor %0d back",
              name,
              r,
              ar.beats_done,
              k)
      ));
      for (int i = k + 1; i < PREFETCH; i++) begin
        void'(ut_dv_report::check(
            ars_of(
                0, ex[i]
            ) == 0,
            $sformatf(
                "%s: round %0d: descriptor %0d read before the halt", name, r, i)
        ));
      end
      expect_stopped_topup(0);
      env.sw.status(0, st, stopped, busy);
      void'(ut_dv_report::check(
          st == ST_STOPPED && !busy,
          $sformatf(
              "%s: round %0d: state %s busy %0d after the halt", name, r, st.name(), busy)
      ));
      void'(ut_dv_report::check(
          env.mon.inflight[0] == 0,
          $sformatf(
              "%s: round %0d: STOPPED with read bursts of ch0 outstanding", name, r)
      ));
      // accepted work finished, nothing of the unaccepted descriptors happened
      for (int i = 0; i < PREFETCH; i++) begin
        void'(ut_dv_report::check(
            ex[i].recorded == (i <= k),
            $sformatf(
                "%s: round %0d: descriptor %0d record %0s",
                name,
                r,
                i,
                (i <= k) ? "missing" : "written, it was not accepted")
        ));
        if (i > k) begin
          void'(ut_dv_report::check(
              ars_of(
                  0, ex[i]
              ) == 0,
              $sformatf(
                  "%s: round %0d: unaccepted descriptor %0d was read", name, r, i)
          ));
        end
      end
      void'(ut_dv_report::check(
          col.got[0].size() == npk + 1 && !env.sink.pkt_open(
              0
          ),
          $sformatf(
              "%s: round %0d: %0d packets ended after the halt, expected 1 (open %0d)",
              name,
              r,
              col.got[0].size() - npk,
              env.sink.pkt_open(
                  0
              ))
      ));
      if (col.got[0].size() == npk + 1) begin
        exp_bytes(ex, 0, k, b);
        void'(check_pkt(
            col.got[0][npk], b, $sformatf("%s: round %0d: packet closed by the halt", name, r)
        ));
      end
      wait_topup(50);
      chan_end_check(0);
      // resume by RUN: the channel continues at descriptor k + 1
      rest.delete();
      for (int i = k + 1; i < PREFETCH; i++) rest.push_back(ex[i]);
      expect_resume(0, rest, resumed);
      env.sw.start(0);
      wait_chan_quiet(0, 60000, ok);
      void'(ut_dv_report::check(
          ok, $sformatf("%s: round %0d: resumed work did not finish", name, r)
      ));
      foreach (resumed[i]) begin
        void'(ut_dv_report::check(
            resumed[i].recorded,
            $sformatf(
                "%s: round %0d: no record of descriptor %0d after the resume", name, r, k + 1 + i)
        ));
      end
      void'(ut_dv_report::check(
          col.got[0].size() == npk + 2,
          $sformatf(
              "%s: round %0d: %0d packets after the resume, expected 2",
              name,
              r,
              col.got[0].size() - npk)
      ));
      if (col.got[0].size() == npk + 2) begin
        exp_bytes(ex, k + 1, PREFETCH - 1, b);
        void'(check_pkt(
            col.got[0][npk+1], b, $sformatf("%s: round %0d: packet after the resume", name, r)
        ));
      end
      wait_topup(50);
      chan_end_check(0);
      if (r == 1) begin
        env.sw.abort(0);
        expect_stopped_topup(0);
        expect_no_open_packet(0);
        restart_after_abort(0);
      end
    end
    // the channel works again
    post1(0, data_base(0) + 64'h80_0000, 64'(3 * BURST_BYTES + 1));
    env.sw.ring(0);
    finish_copies(200000);
  endtask
endclass
