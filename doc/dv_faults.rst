Planted faults in the top-level tests
=====================================

Purpose
-------

This page shows that the top-level tests of ``dv/`` fail when the behavior they check is
broken. Each entry below is a **deliberate test bug**, applied to a **copy** of the repository
and never to ``rtl/`` or ``dv/`` themselves: it is not a switch, parameter or define of the
product, and nothing of it ships. The faults are realistic one-line edits: about half in
control logic (conditions, counters, state transitions, handshakes), the others in datapath
(addresses, byte counts, lanes, codes), across the units of the egress path, plus four
faults in the bench's own expectations (reference model and scoreboard), to show that the
scoreboards compare against the model rather than accept what the design sends.

How the faults were run
-----------------------

``scripts/plant_fault.py`` does one fault: it copies ``rtl/`` and ``dv/`` to
``build/faults/<id>/``, replaces the one line that holds the old text (the text must occur
once, or on the named line), builds ``tb_top`` in the copy with the Verilator options of
``scripts/run_tests.py`` (``-j 2``, ``-CFLAGS -O1``, the configuration's file list, the
checkers bound to the units and ``dv/dv.f``) and runs the named test on its seed with the
plusargs of ``scripts/run_tests.py`` (``+verilator+seed+N +verilator+rand+reset+2
+UT_SEED=N +UT_TEST=<name>``). A fault is **killed** when the run prints a ``RESULT: FAIL``
line (a scoreboard, a test check or the cycle watchdog), or when an assertion fails. A build
error or a wall-clock time-out would not count as a kill; neither happened. A fault whose
test prints ``RESULT: PASS`` **survived**.

Every copy of the table was taken from one revision of ``rtl/`` and ``dv/`` (the RTL of
commit ea35e9f, before the null close of a drained packet); the few runs on a later revision
are named where they are used. The same revision, built
unmodified in the same way, passes every test and seed used below (link-bringup: mm2s_4k,
mm2s_3d, mm2s_doorbell_early, mm2s_early_errors, mm2s_read_errors, mm2s_gather seeds 1 and 2,
mm2s_keyhole, mm2s_backpressure, mm2s_all_channels, mm2s_unaligned, mm2s_ring_wrap,
mm2s_drain, mm2s_smoke, req_halt_gather; chiplet-io: perf_egress, perf_doorbell,
perf_fetch_to_data, perf_cpl). Faults were built in link-bringup, the smaller and faster
build, except those aimed at the performance tests, which enforce their targets only in
chiplet-io. The reference figures of the unmodified build in chiplet-io are: egress of
64 KiB, 1,024 beats in 1,025 cycles (target: beats + 2); doorbell strobe to descriptor AR,
worst 3 cycles (target 4); last descriptor beat to data AR, worst 4 cycles (target 4); last
egress beat to completion AWVALID, worst 3 cycles (target 3).

Each fault was run on the one test and seed named in the table, not on the whole suite.

Faults and outcomes
-------------------

Kind: C control, D datapath, B bench expectation. Configurations: LB link-bringup,
CIO chiplet-io.

.. list-table::
   :header-rows: 1
   :widths: 10 16 34 12 28

   * - Id, kind
     - File (unit)
     - Old text -> new text (deliberate test bug, on a copy)
     - Test, cfg, seed
     - Outcome
   * - seq-burst-split, D
     - ``rtl/seq/ut_seq_rd_agen.sv`` (seq)
     - ``s1_to_burst = lim_bytes_q - BBYTES_W'(s1_off_burst);`` ->
       ``s1_to_burst = lim_bytes_q;``
     - mm2s_4k, LB, 1
     - killed: assertion ``a_alloc_beats`` of the landing-buffer checker (allocated burst
       longer than a slot); without unit checkers: ``RESULT: FAIL`` data port: read burst of
       5 beats over 4
   * - seq-page-first, C
     - ``rtl/seq/ut_seq_rd_agen.sv`` (seq)
     - ``s1_page_first = (s1_to_page < PAGE_CNT_W'(s1_to_burst));`` ->
       ``s1_page_first = 1'b0;``
     - mm2s_4k, LB, 1
     - **survived** (equivalent, see below)
   * - seq-row-addr, D
     - ``rtl/seq/ut_seq_rd_agen.sv`` (seq)
     - ``s2_row_next = s1_q.walk.row_base + ...y_stride`` -> ``s1_q.walk.addr + ...y_stride``
     - mm2s_3d, LB, 1
     - killed: ``RESULT: FAIL`` egress: packet 0 byte 34 is 0xe9, expected 0xf9
   * - fetch-phase, C
     - ``rtl/fetch/ut_desc_fetch_asm.sv`` (fetch)
     - ``owned = (raw_q.phase == exp_phase(cons, ...));`` -> ``owned = 1'b1;``
     - mm2s_doorbell_early, LB, 1
     - killed: ``RESULT: FAIL`` egress: unexpected beat (no packet expected)
   * - fetch-zero-z, D
     - ``rtl/fetch/ut_desc_fetch_asm.sv`` (fetch)
     - ``zero_len = (x_len == '0) || (y_count == '0) || (raw_q.z_count == '0);`` -> the
       ``z_count`` term removed
     - mm2s_early_errors, LB, 1
     - **survived** (missing stimulus, see below); against mm2s_early_errors with its
       Z_COUNT = 0 descriptor (recorded with revision 4b9801d): killed, ``RESULT: FAIL``
       egress: ch0 packet 7 byte 0 is 0xf6, expected 0x31
   * - lbuf-first-beat, C
     - ``rtl/lbuf/ut_lbuf_slots.sv`` (lbuf)
     - ``else if (land_s && (err_q[s] == ERR_OK))`` -> ``else if (land_s && (l_err !=
       ERR_OK))`` (last failing beat wins)
     - mm2s_read_errors, LB, 1
     - killed: ``RESULT: FAIL`` cpl: index 4 record differs: err 2/1
   * - lbuf-decerr-code, D
     - ``rtl/lbuf/ut_lbuf_pkg.sv`` (lbuf)
     - ``AXI_RESP_DECERR: return ERR_RD_DECODE;`` -> ``... return ERR_RD_SLAVE;``
     - mm2s_read_errors, LB, 1
     - killed: ``RESULT: FAIL`` cpl: index 2 record differs: err 1/2
   * - rd-keyhole-lane, D
     - ``rtl/rd/ut_rd_eng.sv`` (rd)
     - ``cmd_first_lane = seq_rd_cmd.fixed ? '0 : seq_rd_cmd.addr[LANE_W-1:0];`` ->
       ``cmd_first_lane = seq_rd_cmd.addr[LANE_W-1:0];``
     - mm2s_keyhole, LB, 1
     - **survived** (equivalent, see below)
   * - rd-arlen, D
     - ``rtl/rd/ut_rd_eng.sv`` (rd)
     - ``cmd_ar.len = 8'(cmd_span_m1 >> LANE_W);`` ->
       ``cmd_ar.len = 8'((SPAN_W'(seq_rd_cmd.bytes) - SPAN_W'(1)) >> LANE_W);``
     - mm2s_unaligned, LB, 1
     - killed: ``RESULT: FAIL`` egress: packet 11 byte 7 is 0x93, expected 0xaf
   * - rd-room, C
     - ``rtl/rd/ut_rd_eng.sv`` (rd)
     - ``room_q <= (room_queue_d < room_burst_d) ? room_queue_d : room_burst_d;`` ->
       ``room_q <= room_queue_d;``
     - mm2s_backpressure, LB, 1
     - killed: assertion ``a_outstanding`` of the read-engine checker; without unit
       checkers: ``RESULT: FAIL`` data port: 5 read bursts in flight, at most 4
   * - sched-room, C
     - ``rtl/sched/ut_sched.sv`` (sched)
     - ``room_ok = (... rd_sched_room) > ... n_flight);`` -> ``>=``
     - mm2s_backpressure, LB, 1
     - killed: assertion ``a_room_nonneg`` of the scheduler checker; without unit checkers:
       ``RESULT: FAIL`` data port: 5 read bursts in flight, at most 4
   * - sched-prio, C
     - ``rtl/sched/ut_sched.sv`` (sched)
     - ``for (int l = NUM_PRIO - 1; l >= 0; l--)`` -> ``for (int l = 0; l < NUM_PRIO; l++)``
       (lowest priority level wins)
     - mm2s_all_channels, LB, 1
     - **survived** (missing stimulus and check, see below); against qos_share (recorded
       with revision 4b9801d): killed in LB and CIO, ``RESULT: FAIL`` priority 2 over 0 gave 0 and 64 ARs
       (CIO: 5 and 80), expected at most a quarter low
   * - pack-gather-tlast, C
     - ``rtl/pack/ut_pack_issue.sv`` (pack)
     - ``pkt_end = last_beat && head_meta.pkt_last;`` ->
       ``pkt_end = last_beat && head_meta.desc_last;``
     - mm2s_gather, LB, 1
     - killed: assertion ``a_pkt_first`` of the packer checker; without unit checkers:
       ``RESULT: FAIL`` egress: packet 0: TLAST after 8 bytes, expected 93
   * - pack-acc-lanes, D
     - ``rtl/pack/ut_pack_merge.sv`` (pack)
     - ``~({DATA_BYTES{1'b1}} << rot_op.acc_lanes)`` -> ``... << (rot_op.acc_lanes + 1'b1))``
     - mm2s_gather, LB, 2
     - killed: ``RESULT: FAIL`` egress: packet 0 byte 0 is 0x7f, expected 0xd1
   * - stream-handshake, C
     - ``rtl/stream/ut_egress.sv`` (stream)
     - ``assign out_load = !out_valid_q || m_axis_tready;`` -> ``assign out_load = 1'b1;``
     - mm2s_backpressure, LB, 1
     - killed: assertion ``a_tvalid_hold`` of the egress checker; without unit checkers:
       ``RESULT: FAIL`` egress: beat withdrawn or changed before TREADY
   * - stream-tkeep, D
     - ``rtl/stream/ut_egress.sv`` (stream)
     - ``keep[i] = (CNT_W'(i) < pack_egr_beat.count);`` -> ``<=``
     - mm2s_unaligned, LB, 1
     - killed: ``RESULT: FAIL`` egress: packet 0 longer than its 1 bytes
   * - cpl-rec-phase, D
     - ``rtl/cpl/ut_cpl_chan.sv`` (cpl)
     - ``chan_wrt_rec.phase = h0_q.phase;`` -> ``chan_wrt_rec.phase = 1'b1;``
     - mm2s_ring_wrap, LB, 1
     - killed: ``RESULT: FAIL`` cpl: index 0 record differs: phase 1/0
   * - ctl-halt-stop, C
     - ``rtl/ctl/ut_chan_ctl.sv`` (ctl), line 111 (HALTING)
     - ``if (chan_idle[c]) state_d[c] = ST_STOPPED;`` -> ``state_d[c] = ST_STOPPED;``
     - req_halt_gather, LB, 1
     - killed: assertion ``a_stop_after_idle`` of the channel-controller checker; without
       unit checkers: ``RESULT: FAIL`` STOPPED with read bursts outstanding
   * - ctl-abort-drain, C
     - ``rtl/ctl/ut_chan_ctl.sv`` (ctl)
     - ``cmd_d[c].drain = (state_d[c] == ST_DRAINING) || (state_d[c] == ST_ABORTING);`` ->
       ``cmd_d[c].drain = (state_d[c] == ST_DRAINING);``
     - mm2s_drain, LB, 1
     - killed: assertion ``a_cmd_state`` of the channel-controller checker; without unit
       checkers: **survived** (see below)
   * - regs-err-log, C
     - ``rtl/regs/ut_reg_chan.sv`` (regs)
     - ``err_take = (err_fetch_hit || err_cpl_hit) && (!err_valid_q || err_clear);`` ->
       ``err_take = (err_fetch_hit || err_cpl_hit);`` (log keeps the last error)
     - mm2s_read_errors, LB, 1
     - killed: ``RESULT: FAIL`` ERR_LOG 0x00060101, expected RD_SLAVE at index 0
   * - perf-egress-stall, C
     - ``rtl/stream/ut_egress.sv`` (stream)
     - ``assign egr_pack_ready = !skid_valid_q;`` ->
       ``assign egr_pack_ready = !skid_valid_q && !out_valid_q;``
     - perf_egress, CIO, 1
     - killed: ``RESULT: FAIL`` egress: packet 0 byte 128 is 0x97, expected 0xb7 (meant as a
       stall, it breaks the handshake: the port's input enable does not use this ready)
   * - perf-credit-bypass, C
     - ``rtl/pack/ut_pack_issue.sv`` (pack)
     - ``credit_ok = (credit_q != CREDIT_MAX) || outq_issue_pop;`` ->
       ``credit_ok = (credit_q != CREDIT_MAX);`` (one-cycle stall in the credit return)
     - perf_egress, CIO, 1
     - killed: ``RESULT: FAIL`` 1228 cycles from the first to the last beat for 1024 beats
       (target beats + 2)
   * - perf-cpl-stall, C
     - ``rtl/cpl/ut_cpl_chan.sv`` (cpl)
     - ``head_cmpl = h0_valid && (!h0_need || rq_any || (in_cnt != '0));`` -> the
       ``in_cnt`` bypass removed (one-cycle stall)
     - perf_cpl, CIO, 1
     - killed: ``RESULT: FAIL`` record 0 AWVALID 4 cycles after its last egress beat
       (target 3)
   * - perf-bypass-off, C
     - ``rtl/fetch/ut_desc_fetch_store.sv`` (fetch)
     - ``byp_d = asm_store_cmp_d.valid && ...`` -> ``byp_d = 1'b0 && asm_store_cmp_d.valid
       && ...`` (prefetch-store bypass off)
     - perf_fetch_to_data, CIO, 1
     - killed: ``RESULT: FAIL`` descriptor 0: 7 cycles to its data AR (target 4)
   * - perf-db-stall, C
     - ``rtl/fetch/ut_desc_fetch_walk.sv`` (fetch)
     - ``prod_v = db_hit ? db_prod : prod_q;`` -> ``prod_v = prod_q;``
     - perf_doorbell, CIO, 1
     - killed: ``RESULT: FAIL`` doorbell 0: record missing (the doorbell is lost, not
       delayed: the walker never stores it)
   * - perf-db-pend, C
     - ``rtl/fetch/ut_desc_fetch_walk.sv`` (fetch)
     - ``pend = prod_v - fetch_q[c];`` -> ``pend = prod_q - fetch_q[c];`` (one-cycle stall)
     - perf_doorbell, CIO, 1
     - **survived** (within the target, see below)
   * - tb-model-byte, B
     - ``dv/model/ut_model.svh`` (model)
     - ``data.push_back(mem.read_byte(longint'(start) + o));`` -> ``... + o + 1));``
     - mm2s_smoke, LB, 1
     - killed: ``RESULT: FAIL`` egress: packet 0 byte 0 is 0xff, expected 0xbb
   * - tb-model-decerr, B
     - ``dv/model/ut_model.svh`` (model)
     - ``if (resp == AXI_RESP_DECERR) return ERR_RD_DECODE;`` -> ``... return
       ERR_RD_SLAVE;``
     - mm2s_read_errors, LB, 1
     - killed: ``RESULT: FAIL`` cpl: index 2 record differs: err 2/1
   * - tb-model-zero-len, B
     - ``dv/model/ut_model.svh`` (model)
     - ``... d.z_count == 0) return ERR_INTERNAL;`` -> ``... return ERR_DESC_FORMAT;``
     - mm2s_early_errors, LB, 1
     - killed: ``RESULT: FAIL`` cpl: index 1 record differs: err 3/6
   * - tb-sb-tlast, B
     - ``dv/sb/ut_egress_sb.svh`` (scoreboard)
     - ``if (off[c] == p.data.size()) begin`` -> ``if (off[c] == p.data.size() - 1) begin``
     - mm2s_gather, LB, 1
     - killed: ``RESULT: FAIL`` egress: packet 0: TLAST after 93 bytes (the faulty
       scoreboard expects TLAST one byte early)

Summary: 30 faults (26 in the RTL: 17 control, 9 datapath; 4 in the bench), 25 killed,
5 survived (two of them equivalent) against the tests named first. Two survivors were
killed by tests written for them (recorded with revision 4b9801d) (fetch-zero-z by mm2s_early_errors with a Z_COUNT = 0
descriptor, sched-prio by qos_share), which leaves the two equivalent faults and
perf-db-pend (within its target). Seven RTL faults were stopped by an assertion of a
checker bound to a unit; each of them was also run with those checkers left out of the build
(``--no-rtl-chk``), to see whether the bench's own checks (scoreboards, port checkers, test
checks) find the fault as well. Six did, as the outcome column says; ctl-abort-drain did not.
The unmodified revision built without the unit checkers passes the same tests (mm2s_4k,
mm2s_gather, mm2s_backpressure, req_halt_gather, mm2s_drain).

Faults that survived
--------------------

* **seq-page-first** (equivalent). The burst limit is a power of two of at most 4 KB (checked
  at elaboration) and the run-time limit is clamped to it, so a 4 KB boundary is always also
  a burst-limit boundary: the distance to the page is never smaller than the distance to the
  burst boundary, and ``s1_page_first`` is constant 0. The 4 KB split of the read address
  generator is implied by its burst split; the page terms are redundant logic. Not a test
  gap; a formal equivalence check of the design with and without the fault was not run on
  this page (the coverage page excludes the line for the same reason).
* **rd-keyhole-lane** (equivalent). The sequencer already word-aligns a keyhole source
  address (the context's address is ``src_addr & WORD_MASK`` and stays fixed), so the low
  address bits reaching the read engine are 0 for every FIXED burst and the ``fixed ? '0``
  select (and the FIXED masking of the AR address) never changes a value. mm2s_keyhole does
  post keyhole sources at an unaligned offset. Not a test gap; not proved formally.
* **fetch-zero-z** (missing stimulus, a finding). No engine test posts a descriptor with
  Z_COUNT = 0: mm2s_early_errors covers X_LEN = 0 and Y_COUNT = 0 only, and the model's
  self-test checks the model's own code for Z_COUNT = 0 with the engine in reset. A design
  that ignores a zero plane count is not caught. Proposed fix (test owner): add a Z_COUNT = 0
  descriptor to mm2s_early_errors, expecting INTERNAL with 0 bytes and no bus access.
  mm2s_early_errors posts one (revision 4b9801d), and the fault is killed there (table
  above).
* **sched-prio** (missing stimulus and check, a finding; qos_share closes it). Every test of
  the list of that revision opened its channels at priority 0 with weight 1, and no check looked
  at the grant order, so reversing the priority order passed. An early draft of qos_share
  (counting ARs per channel under different priorities, weights and credits) expected shares
  that only hold while the scheduler is the limit and failed on the unmodified design. The
  listed qos_share measures while the scheduler is the limit (one-beat bursts, latency 1,
  the first 24 ARs after both channels start) and passes on the unmodified design in both
  configurations; run against sched-prio it fails in both (table above).
* **ctl-abort-drain without the unit checkers** (missing stimulus in the named test). An
  abort that does not drain lets the channel's in-flight work finish instead of discarding
  it. Every abort in mm2s_drain, req_drain_early_err, req_rderr_halt and req_halt_gather is
  issued to a channel that has already stopped, so there is nothing to discard. The test that
  aborts a busy channel is req_abort_lat, which fails on the unmodified revision of the table
  (see below). On a later revision of ``rtl/`` and ``dv/`` (recorded with fee2126), where
  req_abort_lat passes in link-bringup with and without the unit checkers, the same fault
  run against req_abort_lat without the unit checkers is killed: ``RESULT: FAIL`` ch0
  packet open at the abort, 0 null closes seen (expected 1). req_abort_lat closes the gap.
* **perf-db-pend** (within the target). The unmodified design reaches the descriptor AR 3
  cycles after the doorbell strobe; with the one-cycle stall it takes 4, which is the
  specification's target, so perf_doorbell passes as it should. This is slack in the design,
  not a missing check; the target is not tightened from a measured result.

req_abort_lat in the revision of the table
------------------------------------------

In the revision the table was built from (commit ea35e9f), req_abort_lat failed in both
configurations (seed 1): ``RESULT: FAIL req_abort_lat: egress: TID changed inside a
packet``. Channel 0 was aborted in the middle of a packet, its open packet got no further
beat, and the latency-class channel's next packet started with another TID. The
specification closes such a packet with one null beat (TKEEP zero, TLAST; see the stream
port page), the egress port does so, and req_abort_lat (``dv/tests/tests.list``, both
configurations) is among the runs of ``make test`` that passed on revision 0fd8341
(README). The test was not used for the table.

A fault against the completion writer's CRC32C pairing
------------------------------------------------------

A deliberate test bug on a copy of revision ``b95fa3d`` (RTL of ``fde955d``), built and run
with ``scripts/run_tests.py --jobs 1 --only ecc_cpl_crc`` (both configurations, seed 1, unit
checkers bound), not with ``scripts/plant_fault.py``:

* **cpl-crc-ram-flag** (C), ``rtl/cpl/ut_cpl_chan.sv``: ``assign h0_ctake  = cneed_q[0];``
  -> ``assign h0_ctake  = h0_need && h0_q.crc_en;`` (the head's need of a CRC32C result read
  from the queue RAM's CRC_EN, as read). Killed in both configurations: the five cases whose
  double errors leave CRC_EN intact passed, and in the case that reads CRC_EN as 0 (MM2S
  batched) assertion ``a_crc_no_overflow`` of ``ut_cpl_chan_chk`` failed.

On revision ``c3de77c``, before the mend of that pairing, ``ecc_cpl_crc`` (its five cases
then) failed in both configurations: the record after the poisoned one carried the poisoned
descriptor's CRC32C (``cpl: ch0 index 3 record differs``), then ``a_crc_has_entry`` failed.

What was not run
----------------

Each fault was run on one test and one seed, not on the rest of the suite, and in one
configuration (sched-prio against qos_share, recorded with revision 4b9801d, in both). The
equivalence of the two equivalent survivors rests on the reasoning above, not on a formal
proof.
