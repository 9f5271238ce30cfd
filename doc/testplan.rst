Test plan
=========

This plan lists what the block must do and what checks it: the invariants, features, error
cases, figures and registers of the requirements and of the specification (:doc:`architecture`,
:doc:`formats`, :doc:`registers`), the five test cases that the requirements name, the cases of
the reference read channel's verification plan that apply to this engine, and the scenarios of
the reference transmit-path material for ring walking, doorbells and completion timing. Each
item has an identifier, the tests that check it (test name, configurations, seeds), the bound
assertions (checker module and label), the cover points, and a status.

A status follows what the test bodies check, not what their names promise: an item is "top
level" only where a check of a test, a scoreboard or a bound checker fails the run when the
engine breaks the item under the stimulus that test applies.

Status key
----------

================  ==========================================================================
Status            Meaning
================  ==========================================================================
top level         a run of ``tb_top`` on ``ut_dma_top`` checks it (a test check, a
                  scoreboard, or a bound checker that fails the run), with stimulus that
                  reaches the case
unit only         only a unit bench of ``dv/unit`` checks it
assertion only    only a concurrent assertion of a bound checker covers it; the assertion
                  runs in every test, but no test is written to reach the case
not built         the function is not in this release (write engine, ingress, S2MM, MM2MM,
                  the features of the next release)
not tested        built, and no test or assertion checks it
================  ==========================================================================

Notation in the tables below: a test is written ``name`` (seeds). Every top-level test of
``dv/tests/tests.list`` runs in both configurations, chiplet-io and link-bringup; directed tests
run on seed 1, random tests on seeds 1 to 3. A performance target is enforced in chiplet-io
only; link-bringup logs the figure. Assertions are written ``checker.label``; a label of
``ut_dv_axi_chk`` applies to both the data port and the descriptor port instance unless a port
is named. Cover points are written ``covergroup.coverpoint`` of ``ut_cov``.

Bench structure
---------------

Top-level bench
~~~~~~~~~~~~~~~

``dv/tb/tb_top.sv`` instantiates ``ut_dma_top`` of the configuration of the build (file list
``rtl/chiplet_io.f`` or ``rtl/link_bringup.f``, with ``rtl/ut_dma_chk.f`` and ``dv/dv.f``). The
core clock has a 2 ns period, the APB clock 10 ns with a phase offset drawn from the seed. Plain
classes, no UVM. ``ut_env`` builds and connects:

=======================  =====================================================================
Part                     Function
=======================  =====================================================================
``ut_mem``               one sparse memory behind both AXI ports; a byte never written reads
                         a pattern that mixes every address bit, so a read shifted by a beat,
                         a burst, 256 bytes or 4 KB returns other bytes; keyhole FIFO windows
                         map FIXED reads of one word to the successive words of a backing
                         range
``ut_axi_mem_port`` x 2  AXI4 memory model on the descriptor port (reads of at most PREFETCH
                         descriptors, no FIXED, latency 4) and on the data port (at most
                         BURST_BEATS beats, latency 8): latency with jitter, AR, AW and W
                         stall percentages, RVALID and BVALID gaps, out-of-order return
                         across IDs and beat interleaving, SLVERR, DECERR and EXOKAY address
                         ranges; every burst checked (type, size, 4 KB, length, FIXED rules,
                         ID, WLAST, WSTRB, WVALID inside a burst, RVALID waiting for RREADY),
                         a violation fails the test; statistics per port
``ut_axis_sink``         egress sink: TREADY always high, high in a percentage of cycles,
                         held low for N cycles or until released, low for N cycles before
                         beat K; stream rule checks (TKEEP form, TID constant inside a
                         packet, a waiting beat held unchanged, a TKEEP-zero beat only as
                         the TLAST that closes the open packet of a channel the software
                         layer drains or aborts, counted per channel)
``ut_axis_source``       ingress source; started, but no test sends (ingress not built)
``ut_apb_master``        APB4 manager, one access at a time; an unexpected PSLVERR fails the
                         test, and so does PREADY low for more than 4,000 cycles
``ut_sw_driver``         the software layer: global and channel registers, descriptors
                         posted into the ring with the lap phase bit, the cumulative
                         doorbell, completion polling by phase, status, halt, drain, abort
``ut_model``             the transaction-level reference model, written from the
                         specification: for each posted descriptor the early code, the read
                         code of the first failing word (from the memory model's error
                         ranges), the bytes sent (1-D, 3-D with signed strides, keyhole from
                         the window's backing range), its packet, its record and the MSI
                         count; a halt, a drain or an error-halt makes the outstanding
                         expectations optional, an abort or a core reset forgets them
``ut_egress_sb``         per channel: every accepted beat byte for byte against the oldest
                         expected packet of its TID; TLAST exactly on the packet's last byte,
                         or, after a halt, on a descriptor boundary when every later
                         descriptor may be left out, and nothing of the channel after it;
                         a drained channel's open packet ends with one null beat after a
                         prefix of its bytes, and nothing of the channel follows until its
                         expectations are flushed; no packet open at the end
``ut_cpl_sb``            records decoded from the descriptor-port writes, in descriptor order
                         against the model (address = completion base + 16 x index, every
                         field); a record of a descriptor with bytes must have its AWVALID
                         in a cycle after the sink accepted its last byte (the gap is kept
                         for the latency figures); MSI writes go to ``ut_irq_sb``; any other
                         write is an error
``ut_irq_sb``            MSI only when enabled, to the channel's address with its data word,
                         after the B of the records it covers; at the end the MSI count of
                         the model (coalescing by count, strict expectations)
``ut_mem_sb``            data-port writes against expected bytes; with no write-side channel
                         in this release every data-port write is an error
``ut_axi_mon``           cycles of descriptor AR handshakes, last descriptor R beats and
                         data AR handshakes per channel (latency figures), data bursts in
                         flight per channel, response counts; samples coverage
``ut_cov``               covergroups (section Cover points)
=======================  =====================================================================

Bound checkers. ``dv/assertions/ut_dv_top_bind.sv`` binds the bench's port checkers to
``ut_dma_top``: ``ut_dv_axi_chk`` on the data port and on the descriptor port,
``ut_dv_axis_chk`` on egress (where the null close of a drained packet is allowed) and on
ingress, ``ut_dv_apb_chk`` on the register port and ``ut_dv_cpl_chk`` (records after egress).
Their failures go through the bench's report. Every build also binds the unit checkers of
``rtl/*/*_chk.sv`` (``rtl/ut_dma_chk.f``), whose failures are ``$error`` and stop the run with
an error exit.

Seeds and random state. A run takes ``+UT_SEED=N``, ``+verilator+seed+N`` and
``+verilator+rand+reset+2``, and the design is built with ``--x-assign unique --x-initial unique``
and ``--assert``, so every run starts from random initial state with assertions on. Each agent
draws from its own generator, seeded from the seed and a salt, so the choices of one agent do not
depend on the others.

Watchdog and end of test. ``tb_top`` fails a test that has not ended after its watchdog limit
in core cycles (per test, 20,000 to 600,000; ``+UT_TIMEOUT`` overrides it) and prints what is
still expected. ``finish_and_check`` waits until every expectation is met and both AXI ports are
idle (a time-out is a failure), then runs the end checks: no expected record missing unless it
was made optional, no packet left open, after a halt no descriptor whose bytes left without its
record, the MSI count. The test runner ends a run after 900 s of wall-clock time.

How results are decided. Every check reports through ``ut_dv_report``; the test prints exactly
one line ``RESULT: PASS <name>`` or ``RESULT: FAIL <name>: <first error>`` and a failed test ends
with ``$fatal``. ``scripts/run_tests.py`` (``make test``) builds each bench once per configuration
and counts a run as passed only when it exits with 0, prints exactly one PASS line and no FAIL
line; it prints ``test: N passed, N failed`` last. Runs listed in ``dv/known_issues.list`` would be
reported as known failures; the file does not exist in this release, so every failure counts.

Self-tests of the bench. ``selftest_apb``, ``selftest_mem``, ``selftest_stream``,
``selftest_model`` and ``selftest_sb`` run the agents, the model and the scoreboards on loopback
buses with the engine held in reset, against values computed in the test, and show each check
of the bench to fire once (errors captured, not counted).

Unit benches
~~~~~~~~~~~~

``dv/unit/<name>/tb_<name>.sv``, listed in ``dv/unit/unit.list``, each ending with one result
line:

- The ten common cells (``ut_fifo``, ``ut_reg_slice``, ``ut_rr_arb``, ``ut_sync_bit``,
  ``ut_reset_sync``, ``ut_cdc_handshake``, ``ut_ram_1p``, ``ut_ram_1r1w``, ``ut_clock_gate``,
  ``ut_byte_rotator``): cycle models of each cell, seeds 1 and 2, built in chiplet-io only (the
  cells do not depend on the configuration). What each checks is in :doc:`units/common_tests`.
- ``lbuf``: the read engine ``ut_rd_eng`` with the landing buffer ``ut_lbuf``, seeds 1 to 3 in
  both configurations. A command source in place of the sequencer and scheduler (scheduler
  rules, random shorter burst limits, keyhole and null bursts, latency-class bursts, per-channel
  credits), an AXI read subordinate (random ARREADY, latency, gaps, out-of-order and interleaved
  IDs, random SLVERR, DECERR and EXOKAY beats), a consumer in place of the egress packer
  (packet orders, head look-up, every data beat against the memory pattern, first failing code)
  and a monitor (allocation, AR fields, 4 KB, RD_BURSTS, RREADY, landing, slot status, busy).
  Phases: random traffic with single-channel drains, a consumer stall of 4,000 cycles with reads
  outstanding and one drain, more traffic to the end (every slot back, busy low, status at its
  reset value), and one bulk packet longer than the buffer that must get the last bulk slot
  through the head reserve.

Test catalogue
--------------

Top-level tests (``tb_top``, both configurations). The watchdog limit is in core cycles.

=========================  =====  =========  ==================================================
Test                       Seeds  Watchdog   Stimulus and checks beyond the scoreboards
=========================  =====  =========  ==================================================
``selftest_apb``           1      40,000     bench self-test (APB master and subordinate)
``selftest_mem``           1      200,000    bench self-test (AXI memory model)
``selftest_stream``        1      100,000    bench self-test (stream source and sink)
``selftest_model``         1      20,000     bench self-test (model against hand-made cases)
``selftest_sb``            1      20,000     bench self-test (scoreboards fire)
``mm2s_smoke``             1      60,000     one channel, three aligned single packets
``mm2s_aligned``           1      80,000     1 B, a beat, a burst, 3.5 bursts; read beats
                                             equal the words of the buffers
``mm2s_unaligned``         1      400,000    every start lane x 8 lengths; read beats equal
                                             the words that hold the buffers
``mm2s_4k``                1      200,000    starts 1 B to a burst before 4 KB, spanning one
                                             to three boundaries
``mm2s_gather``            1-3    400,000    40 packets of 1 to PREFETCH random buffers; 50 %
                                             sink backpressure, 30 % stalls, latency 20
``mm2s_all_channels``      1-3    400,000    every channel, 6 random chains each; checks 6
                                             packets per channel
``mm2s_backpressure``      1-3    300,000    20 random transfers on two channels, 50 % sink
                                             backpressure, 50 % AR stalls, latency 30,
                                             reordering; checks that backpressure occurred
``mm2s_ring_wrap``         1      300,000    8-entry ring, 44 descriptors (five wraps),
                                             software waits for ring space
``mm2s_early_errors``      1      100,000    zero X_LEN, zero Y_COUNT, beyond the top,
                                             reserved opcode between good ones; read beats
                                             equal the good buffers' words; ERR_LOG
``mm2s_3d``                1-3    400,000    30 3-D descriptors, positive, zero and negative
                                             row and plane strides
``mm2s_keyhole``           1      300,000    keyhole sources (1 B to 3.5 bursts, two start
                                             offsets, window before 4 KB and at the top),
                                             incrementing ones between, mixed chains; a FIXED
                                             burst seen
``mm2s_read_errors``       1      150,000    SLVERR middle, DECERR last, EXOKAY only, both
                                             orders, first beat of a multi-burst transfer;
                                             ERR_LOG; every response type seen
``mm2s_doorbell_early``    1      200,000    doorbell before the phase bit is written, single
                                             descriptor and last of a chain; poll timer on;
                                             no beat or record while unowned; CNT_OWN_MISS
``mm2s_drain``             1      200,000    DRAIN during a long transfer, sink stalled; DRAIN
                                             of a stopped channel; abort and restart
``mm2s_drain_open``        1      300,000    DRAIN, then ABORT, of a channel whose packet is
                                             open on egress with another channel's packets
                                             queued: one null close, no beat of another
                                             channel before it, no byte after it, no record
``mm2s_reset_traffic``     1-3    400,000    both resets under traffic on every channel, twice;
                                             new traffic afterwards
``mm2s_random``            1-3    600,000    random chains, 1-D, 3-D, keyhole, zero length,
                                             beyond the top, error ranges, IRQ flags, ring
                                             sizes 4 to 64, four phases of sink and memory
                                             behaviour
``mm2s_irq``               1      200,000    coalescing count 3 with MSI on channel 0; IRQ and
                                             MSI off on the last channel; IRQ_STATUS,
                                             IRQ_SUMMARY, level line set and cleared
``perf_egress``            1      200,000    64 KiB (8 KiB in link-bringup) at read latency
                                             100, span of the egress beats
``perf_doorbell``          1      100,000    ten doorbells on an idle channel, strobe to
                                             descriptor AR
``perf_fetch_to_data``     1      100,000    ten descriptors, last descriptor R beat to data AR
``perf_cpl``               1      100,000    ten single descriptors and two chains, last egress
                                             beat to record AWVALID
``req_halt_gather``        1      300,000    requirement test case TC-01
``req_drain_early_err``    1      300,000    requirement test case TC-02
``req_rderr_halt``         1      300,000    requirement test case TC-03
``req_abort_lat``          1      300,000    requirement test case TC-04
``req_sink_stall``         1      200,000    requirement test case TC-05
=========================  =====  =========  ==================================================

Unit benches: the ten common cells on seeds 1 and 2 (chiplet-io build), ``lbuf`` on seeds 1 to 3
(both configurations).

Requirement test cases
----------------------

The five cases that the requirements name.

``TC-01``
   :Item: A halt arrives between the acceptance of a gather descriptor and its arrival at the packer
   :Tests: ``req_halt_gather`` (1). Read latency 300; a chain of PREFETCH descriptors of about
      two bursts each; RUN falls 0, 20 and 40 cycles after the chain's last descriptor beat
      (three rounds). Checks: no egress beat before the halt write; STOPPED; no read burst
      outstanding; egress scoreboard (TLAST on the packet's last byte or on an earlier
      descriptor boundary, nothing after it); completion scoreboard (records in order, none for
      a descriptor whose bytes were not sent, every descriptor whose bytes were sent has one);
      abort and restart after each round, then a complete packet.
   :Assertions: ``ut_pack_chk.a_one_packet``, ``ut_pack_issue_chk.a_start_boundary``,
      ``ut_dv_axis_chk.a_keep_full`` and ``a_keep_last`` (egress), ``ut_chan_ctl_chk`` (all).
   :Cover: none that tells whether the halt cut the chain (the egress scoreboard logs it).
   :Status: top level. The test accepts either outcome (whole chain or closing beat after an
      earlier descriptor): the bench cannot see which descriptors were accepted, so it checks
      consistency of bytes and records, not that the accepted set finished. Which outcome each
      round produced is only logged: in the run recorded below, round 0 in chiplet-io closed
      the packet after the first descriptor; every other round, and every round in
      link-bringup, sent the whole chain, so link-bringup does not reach the closing beat.

``TC-02``
   :Item: A drain arrives while error entries with no bus access wait behind a held result
   :Tests: ``req_drain_early_err`` (1). Entries: a good transfer, a zero length, a buffer
      beyond the top, a transfer that waits for its read data. Case 1: the sink holds TREADY low
      so the first packet is offered and its record held; after DRAIN at most the offered beat
      is taken, no record, at most the bursts of the two good transfers, no burst outstanding
      at STOPPED. Case 2: the packet was sent and its record is held by a stalled
      descriptor-port AW; after DRAIN only an in-order prefix of records may appear and both
      ports are idle at STOPPED. Each case ends with an abort and a clean transfer.
   :Assertions: ``ut_cpl_chan_chk.a_rsp_has_entry``, ``ut_cpl_chan_chk.a_pop_complete``,
      ``ut_egress_chk.a_tvalid_hold``, ``ut_dv_axis_chk.a_hold`` (egress).
   :Cover: ``cg_shape.cp_early`` bins ``internal`` and ``rd_decode``.
   :Status: top level.

``TC-03``
   :Item: A read error hits the first descriptor of an open packet and is followed by a halt
   :Tests: ``req_rderr_halt`` (1). SLVERR on the second word of the chain's first descriptor.
      Case 1 (CONT_ON_ERR clear): the record carries RD_SLAVE, the packet ends with TLAST on
      the last byte of the last accepted descriptor, state ERROR, STATUS.STOPPED, ERR_LOG =
      RD_SLAVE at index 0, IRQ_STATUS.ERR, level line high, no burst outstanding. Case 2
      (CONT_ON_ERR set): RUN falls once the failing beat has returned; the packet ends the same
      way; state STOPPED. Each case ends with an abort and a clean packet.
   :Assertions: ``ut_chan_ctl_chk.a_err_entry``, ``ut_chan_ctl_chk.a_stopped_state``,
      ``ut_pack_chk.a_beat_full``.
   :Cover: ``cg_resp.x_resp_pos`` (SLVERR on a middle beat), ``cg_chain.x_len_err``.
   :Status: top level. In the run recorded below every descriptor of the chain had been
      accepted before the error returned, in both cases and both configurations, so the packet
      ended on its own last byte: the closing beat after an error-halt is not reached.

``TC-04``
   :Item: One channel aborts while its bursts share the read return with the latency class
   :Tests: ``req_abort_lat`` (1). Channel 0 (bulk) moves 48 and 8 bursts; the last channel is
      latency class with LAT_SLOTS + 2 read credits and 24 short packets; read latency 40 with
      jitter, 50 % beat interleaving, reordering. Channel 0 is aborted once 8 bursts of its
      bytes have left, with its packet open on egress (checked). Checks: STOPPED; exactly one
      null close of channel 0's packet, seen by the sink and by the scoreboard, and no packet
      of it left open; FETCH_IDX and CPL_IDX 0; no channel-0 burst in flight; all 24
      latency-class packets and records intact and in order; then a complete channel-0
      packet. ``mm2s_drain_open`` (1) repeats the open-packet abort (and a drain) with the
      other channel's packets queued behind the open one.
   :Assertions: ``ut_dv_axis_chk.a_tid_in_pkt`` and the null-close check (egress),
      ``ut_egress_chk.a_one_packet``, ``a_tkeep_null_close``,
      ``ut_lbuf_slots_chk.a_drain_onehot``, ``ut_chan_ctl_chk.a_abort_end_resets``.
   :Cover: ``cg_inflight.cp_chans``.
   :Status: top level. The latency class is checked for data and order only: its latency
      during the abort is not measured.

``TC-05``
   :Item: The stream sink stalls for thousands of cycles while reads are outstanding
   :Tests: ``req_sink_stall`` (1). A 64-burst transfer (more than the landing buffer) at read
      latency 30 with reordering; the sink stops after 10 beats for 6,000 cycles. Checks: 10
      beats during the stall, no read burst issued in the last 900 cycles of it, no cycle with
      RVALID waiting for RREADY, read bursts in flight at most RD_BURSTS, fewer than 64 bursts
      issued during the stall; the transfer completes intact.
   :Assertions: ``ut_dv_axi_chk.a_rready`` (data), ``ut_rd_eng_chk.a_rready``,
      ``ut_rd_eng_chk.a_outstanding``, ``ut_lbuf_free_chk.a_alloc_free_slot``.
   :Cover: ``cg_sink.x_mode_wait`` (``before_beat`` x ``thousands``).
   :Status: top level.

Invariants
----------

``INV-01``
   :Item: No read burst without landing room for all its beats; RREADY never low while RVALID is
      high, however long the sink stalls
   :Tests: ``req_sink_stall`` (1); in every top-level test the data-port memory model counts
      RVALID waiting for RREADY as a violation that fails the run; ``lbuf`` unit bench.
   :Assertions: ``ut_dv_axi_chk.a_rready`` (both ports), ``ut_rd_eng_chk.a_rready``,
      ``ut_desc_fetch_chk.a_rready``, ``ut_lbuf_free_chk.a_alloc_free_slot``,
      ``ut_lbuf_banks_chk.a_queue_room``.
   :Cover: ``cg_sink.cp_wait``, ``cg_inflight.cp_bursts``.
   :Status: top level.

``INV-02``
   :Item: No write burst starts until all its data is buffered; WVALID never drops inside a burst
   :Tests: none on the data port. On the descriptor port (completion records) every test.
   :Assertions: ``ut_dv_axi_chk.a_wvalid_in_burst`` (both ports),
      ``ut_cpl_writer_chk.a_w_no_gap``.
   :Cover: none.
   :Status: not built for data-port writes (write engine). Descriptor-port record writes: top
      level (assertion and memory model check in every test with records).

``INV-03``
   :Item: No burst crosses 4 KB or exceeds the configured length
   :Tests: ``mm2s_4k`` (1), ``mm2s_unaligned`` (1), ``mm2s_3d`` (1-3), ``mm2s_random`` (1-3);
      the memory model checks every burst against 4 KB and its configured maximum.
   :Assertions: ``ut_dv_axi_chk.a_ar_4k``, ``a_ar_len``, ``a_aw_4k``, ``a_aw_len``;
      ``ut_rd_eng_chk.a_ar_4k``, ``a_ar_len``; ``ut_xfer_seq_chk.a_no_4k_cross``,
      ``a_bytes_limit``, ``a_beats_limit``; ``ut_desc_fetch_chk.a_ar_4k``.
   :Cover: ``cg_shape.cp_x`` bin ``over_4k``.
   :Status: top level at the full burst length. A configured length below BURST_BEATS
      (BURST.MAX_RD_LOG2) is not tested at top level: every test writes the maximum, and the
      bench checkers are parameterized with BURST_BEATS; the ``lbuf`` unit bench issues shorter
      burst limits to the read engine only (unit only).

``INV-04``
   :Item: A keyhole burst is FIXED at the word address and packs from lane 0
   :Tests: ``mm2s_keyhole`` (1), ``mm2s_random`` (1-3). The window returns the next word of its
      backing range per beat, so an incrementing read or a shifted lane gives other bytes.
   :Assertions: ``ut_dv_axi_chk.a_ar_fixed`` (data), ``ut_rd_eng_chk.a_ar_fixed_aligned``,
      ``ut_xfer_seq_chk.a_fixed_keyhole``, ``a_fixed_word``.
   :Cover: ``cg_shape.cp_keyhole``, ``cg_shape.x_len_keyhole``.
   :Status: top level.

``INV-05``
   :Item: Zero length gives INTERNAL, a buffer beyond the top gives RD_DECODE, both without bus
      access
   :Tests: ``mm2s_early_errors`` (1): records with the code and 0 bytes, data-port read beats
      equal the good buffers' words; ``req_drain_early_err`` (1); ``mm2s_random`` (1-3).
   :Assertions: ``ut_xfer_seq_chk.a_xfer_bytes`` (0 bytes for an early code),
      ``ut_xfer_seq_chk.a_bytes_nonzero`` (a burst without bytes only as a null burst).
   :Cover: ``cg_shape.cp_early``.
   :Status: top level for X_LEN = 0, Y_COUNT = 0 and a 1-D source beyond the top. Not tested:
      Z_COUNT = 0, a 3-D extent beyond the top or below zero through its strides (reference
      model self-test only), a keyhole source beyond the top.

``INV-06``
   :Item: Within a transfer the first failing beat decides the code: DECERR is RD_DECODE, SLVERR and
      EXOKAY are RD_SLAVE
   :Tests: ``mm2s_read_errors`` (1): SLVERR on a middle beat, DECERR on the last beat, EXOKAY
      only, SLVERR before DECERR, DECERR before SLVERR, an error on the first beat of a
      multi-burst transfer; data delivered as read with TLAST; clean transfers after.
      ``mm2s_random`` (1-3) with error ranges. ``lbuf`` unit bench (first code per burst).
   :Assertions: none on the code itself.
   :Cover: ``cg_resp.cp_resp``, ``cg_resp.x_resp_pos``.
   :Status: top level.

``INV-07``
   :Item: Completions leave in descriptor order per channel
   :Tests: every top-level test (``ut_cpl_sb`` pops the model's records in order and checks the
      ring index); ``mm2s_all_channels`` (1-3) and ``mm2s_random`` (1-3) with all channels.
   :Assertions: ``ut_cpl_chk.a_index_order``.
   :Cover: none.
   :Status: top level.

``INV-08``
   :Item: A record is written only after the last write response or after the sink accepted the last
      egress beat, never at fetch
   :Tests: every top-level test: ``ut_cpl_sb`` requires the AWVALID of each record in a cycle
      after the acceptance of its descriptor's last byte, with random sink backpressure in
      ``mm2s_gather``, ``mm2s_backpressure`` and ``mm2s_random`` (1-3).
      ``perf_cpl`` (1) measures the gap.
   :Assertions: ``ut_dv_cpl_chk`` (record bytes never above the egress bytes accepted before
      the record's AWVALID), ``ut_egress_chk.a_rsp_after_beat``.
   :Cover: none.
   :Status: top level for egress. The write-response case: not built.

``INV-09``
   :Item: Gather descriptors of one packet leave with no gaps: TKEEP all ones except on the last
      beat, TLAST only there
   :Tests: ``mm2s_gather`` (1-3), ``mm2s_all_channels`` (1-3), ``mm2s_keyhole`` (1) (mixed
      chains), ``mm2s_random`` (1-3); ``ut_egress_sb`` compares the packet as the concatenation
      of its buffers.
   :Assertions: ``ut_dv_axis_chk.a_keep_full``, ``a_keep_last`` (egress);
      ``ut_egress_chk.a_tkeep_full``, ``a_tkeep_lane0``; ``ut_pack_chk.a_beat_full``,
      ``a_beat_count``.
   :Cover: ``cg_chain.cp_len``, ``cg_offsets.x_start_end``, ``cg_sink.cp_beat_bytes``.
   :Status: top level.

``INV-10``
   :Item: An egress chain does not start until its last descriptor has been fetched
   :Tests: ``mm2s_doorbell_early`` (1): a chain whose EOP descriptor is in the ring but not
      owned; no beat and no record for 400 cycles, then the chain completes once published.
   :Assertions: none. No checker asserts that a released descriptor's chain has its EOP
      descriptor in the prefetch store (the property the reference transmit material lists for
      the ring walker).
   :Cover: none.
   :Status: top level (one directed case).

``INV-11``
   :Item: Halt lets in-flight work finish and closes an open packet with TLAST on its last byte
   :Tests: ``req_halt_gather`` (1), ``req_rderr_halt`` (1), ``mm2s_drain`` (1) (halt of an idle
      channel).
   :Assertions: ``ut_pack_chk.a_one_packet``, ``ut_chan_ctl_chk.a_cmd_state``.
   :Cover: none.
   :Status: top level (see TC-01 for what the check can and cannot tell, and TC-01 and
      TC-03 for how rarely the closing beat after a halt is reached).

``INV-12``
   :Item: Drain stops beats, lets outstanding bursts complete, discards their data and
      returns no results; a packet left open on egress is closed with one null beat (TKEEP
      zero, TLAST, its TID)
   :Tests: ``mm2s_drain`` (1): at most the offered beat after DRAIN, no record, no read burst
      outstanding at STOPPED, no packet left open; ``mm2s_drain_open`` (1): DRAIN and ABORT
      with the packet open and another channel's packets queued, one null close, no byte of
      the channel after it, the bytes before it a prefix of the packet;
      ``req_drain_early_err`` (1); ``req_abort_lat`` (1); ``lbuf`` unit bench (slots of a
      draining channel freed as their last beat lands).
   :Assertions: ``ut_lbuf_slots_chk.a_drain_onehot``, ``a_drain_pop_differ``,
      ``ut_pack_chk.a_rd_no_drain``, ``ut_egress_chk.a_tkeep_null_close``,
      ``ut_dv_axis_chk`` null-close check (egress).
   :Cover: none.
   :Status: top level.

``INV-13``
   :Item: Abort is drain plus a ring reset of one channel, leaving the others untouched
   :Tests: ``req_abort_lat`` (1) and ``mm2s_drain_open`` (1) (another channel's packets and
      records complete across the abort); every test that calls ``abort_and_restart`` checks
      FETCH_IDX and CPL_IDX 0 after the abort and a complete transfer on the reset ring
      (``mm2s_drain``, ``req_halt_gather``, ``req_drain_early_err``, ``req_rderr_halt``).
   :Assertions: ``ut_chan_ctl_chk.a_ring_reset_one_cycle``, ``a_ring_reset_from_abort``,
      ``a_abort_end_resets``.
   :Cover: none.
   :Status: top level. The other channels' ring state (indexes, prefetch, coalescing) is
      checked only through their traffic; their registers are not read.

``INV-14``
   :Item: STOPPED rises only when nothing is outstanding
   :Tests: ``mm2s_drain``, ``mm2s_drain_open``, ``req_halt_gather``, ``req_drain_early_err``,
      ``req_rderr_halt``, ``req_abort_lat`` (1): no burst outstanding on the data port (and
      on the descriptor port in ``req_drain_early_err``) when STATUS.STOPPED is read.
   :Assertions: ``ut_chan_ctl_chk.a_stop_after_idle``, ``a_stopped_state``; the busy terms of
      ``ut_egress_chk.a_tvalid_busy``, ``a_open_busy`` and ``ut_pack_chk.a_beat_busy``.
   :Cover: none.
   :Status: top level for bursts on the ports. Work held inside the engine between units is
      covered by the busy assertions only (assertion only).

Features
--------

Register port and crossing
~~~~~~~~~~~~~~~~~~~~~~~~~~

``FEA-01``
   :Item: APB4 32-bit register port on its own clock; PREADY low while an access crosses
   :Tests: every top-level test (all register accesses; an unexpected PSLVERR or a PREADY wait
      over 4,000 cycles fails); ``selftest_apb`` (1) tests the bench's master only.
   :Assertions: ``ut_dv_apb_chk.a_setup_access``, ``a_access_hold``, ``a_wait_bound``;
      ``ut_apb_front_chk`` (all); ``ut_reg_bank_chk.a_req_one_at_a_time``, ``a_ack_latency``.
   :Cover: none.
   :Status: top level.

``FEA-02``
   :Item: Doorbells and all accesses cross through the pulse-and-acknowledge synchronizer
   :Tests: ``ut_cdc_handshake`` unit bench (1, 2): five clock pairs, one request per start, one
      done per acknowledge, latency exact; every top-level test uses the crossing with an APB
      clock phase drawn from the seed.
   :Assertions: ``ut_cdc_handshake_chk`` (all fourteen), ``ut_reg_bank_chk.a_db_registered``,
      ``a_db_one_cycle``, ``a_db_chan``.
   :Cover: none.
   :Status: top level (through every access) and unit.

``FEA-03``
   :Item: QoS settings and the direction are shadowed while the channel is stopped
   :Tests: none. No test writes QOS or CTRL.DIR of a running channel.
   :Assertions: none.
   :Status: not tested.

Descriptor fetcher
~~~~~~~~~~~~~~~~~~

``FEA-04``
   :Item: Per-channel ring walker: ring base, size, fetch index, cumulative producer index
   :Tests: ``mm2s_ring_wrap`` (1) (8-entry ring, five wraps, doorbells in batches);
      ``mm2s_random`` (1-3) (ring sizes 4 to 64, random batches); all tests.
   :Assertions: ``ut_desc_fetch_chk.a_ar_ring_end``, ``a_ar_shape``, ``a_offer_order``;
      ``ut_desc_fetch_walk_chk`` (all).
   :Cover: none.
   :Status: top level. Producer counts stay far below ``2**17``: the wrap of PROD_COUNT is not
      tested.

``FEA-05``
   :Item: Prefetch of up to PREFETCH descriptors per channel and up to FETCH_INFLIGHT fetches, one
      reserved for the latency class
   :Tests: ``mm2s_all_channels``, ``mm2s_random``, ``mm2s_reset_traffic`` (1-3) (all channels
      fetching); the descriptor-port memory model limits reads to PREFETCH descriptors.
   :Assertions: ``ut_dv_axi_chk.a_rd_inflight`` (descriptor port),
      ``ut_desc_fetch_chk.a_inflight_max``, ``a_lat_reserve``, ``a_occupancy``;
      ``ut_desc_fetch_store_chk`` (all).
   :Cover: none (fetches in flight are not sampled).
   :Status: top level for the limits; the latency-class fetch reserve: assertion only.

``FEA-06``
   :Item: Ownership check: a descriptor whose PHASE does not match is not consumed and is fetched
      again
   :Tests: ``mm2s_doorbell_early`` (1): no beat and no record while unowned, CNT_OWN_MISS at
      least 2, the descriptor sent once published; ``mm2s_ring_wrap`` (1) (phase flips).
   :Assertions: none specific.
   :Status: top level.

``FEA-07``
   :Item: Hold until last-of-chain (MM2S)
   :Tests: ``mm2s_doorbell_early`` (1) (see INV-10).
   :Assertions: none.
   :Status: top level (one directed case).

``FEA-08``
   :Item: Partial-chain timeout: a chain without its EOP past CHAIN_TIMEOUT completes with
      CHAIN_TIMEOUT
   :Tests: none. Every test writes CHAIN_TIMEOUT = 0 (timeout off) at setup.
   :Status: not tested.

``FEA-09``
   :Item: Chain longer than the prefetch depth completes with CHAIN_LENGTH
   :Tests: none at top level (chains are at most PREFETCH long); ``selftest_model`` checks the
      model only.
   :Status: not tested.

``FEA-10``
   :Item: Poll timer as backstop for a lost or early doorbell
   :Tests: ``mm2s_doorbell_early`` (1): POLL_INTERVAL 16 and CTRL.POLL_EN; the descriptor is
      sent after its phase is written without a second doorbell.
   :Status: top level. Polling of an empty ring, POLL_EN = 0 with the timer running, and the
      cost of polling are not tested.

Scheduler and sequencer
~~~~~~~~~~~~~~~~~~~~~~~

``FEA-11``
   :Item: Four priority levels with weighted round-robin inside each
   :Tests: none at top level: every channel runs at priority 0 with weight 1.
   :Assertions: ``ut_sched_chk.a_grant_eligible``, ``a_grant_not_masked``, ``a_win_onehot``,
      ``a_fair``; formal harness ``dv/formal/ut_sched``.
   :Status: assertion only.

``FEA-12``
   :Item: Per-channel read credits (landing slots a channel may hold)
   :Tests: ``req_abort_lat`` (1) gives the latency-class channel LAT_SLOTS + 2 credits; all other
      tests use the default. No test checks that a channel holds at most its credits.
   :Assertions: ``ut_sched_chk.a_credit_nonneg``, ``a_grant_eligible``.
   :Status: assertion only.

``FEA-13``
   :Item: Latency class wins at the next burst boundary and owns reserved landing slots
   :Tests: ``req_abort_lat`` (1): data and records of the latency-class channel only (no
      latency measured); ``lbuf`` unit bench (latency-class bursts on the reserve, packet order).
   :Assertions: ``ut_sched_chk.a_grant_eligible``, ``ut_pack_issue_chk.a_lat_first``,
      ``ut_lbuf_pkt_chk.a_pop_lat``, ``ut_desc_fetch_chk.a_lat_reserve``.
   :Status: assertion only for the grant priority; slot reservation unit only.

``FEA-14``
   :Item: Deadlock freedom of the landing-slot reservation (head reserve)
   :Tests: ``lbuf`` unit bench (one bulk packet longer than the buffer with the consumer
      stalled must get the last bulk slot); ``req_sink_stall`` (1) (64 bursts with the sink
      stalled) and ``req_abort_lat`` (1) (48 bursts beside the latency class) at top level.
   :Assertions: ``ut_lbuf_pkt_chk.a_head_onehot``, ``a_head_is_bulk_head``,
      ``ut_sched_chk.a_slots_bulk_nonneg``.
   :Status: top level for one channel; several competing bulk packets with a stalled sink:
      unit only.

``FEA-15``
   :Item: Two-stage 3-D address generator: signed row and plane strides, unaligned heads and tails
   :Tests: ``mm2s_3d`` (1-3), ``mm2s_unaligned`` (1), ``mm2s_random`` (1-3).
   :Assertions: ``ut_xfer_seq_chk`` (all).
   :Cover: ``cg_shape.x_strides``, ``cg_shape.x_len_rows``, ``cg_offsets.cp_start``,
      ``cg_offsets.cp_end``.
   :Status: top level.

Read engine, landing buffer, packer, egress
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``FEA-16``
   :Item: RD_BURSTS outstanding read bursts; ARID = channel, channels return out of order, each in
      order
   :Tests: ``mm2s_backpressure``, ``mm2s_all_channels``, ``mm2s_random`` (1-3) (reordering and
      interleaving); ``perf_egress`` (1) (its rate needs about 17 bursts in flight); ``lbuf``
      unit bench.
   :Assertions: ``ut_dv_axi_chk.a_rd_inflight``, ``a_ar_id``; ``ut_rd_eng_chk.a_outstanding``,
      ``a_rid_range``, ``a_rlast_beat``.
   :Cover: ``cg_inflight.cp_chans``, ``cg_inflight.cp_bursts``.
   :Status: top level.

``FEA-17``
   :Item: Landing buffer: banked SRAM, slot allocator, per-burst ready tracking, drain frees slots
      as data arrives
   :Tests: ``lbuf`` unit bench; every top-level MM2S test; ``mm2s_drain`` (1).
   :Assertions: ``ut_lbuf_banks_chk``, ``ut_lbuf_free_chk``, ``ut_lbuf_slots_chk``,
      ``ut_lbuf_pkt_chk`` (all); ``ut_ram_1p_chk`` (all).
   :Status: top level (through the egress data) and unit.

``FEA-18``
   :Item: Realigner and packer: pipelined byte rotator joining rows, bursts and gather buffers;
      closing beat after a halt
   :Tests: ``mm2s_gather``, ``mm2s_3d`` (1-3), ``mm2s_unaligned`` (1), ``req_halt_gather``,
      ``req_rderr_halt`` (1); ``ut_byte_rotator`` unit bench (1, 2).
   :Assertions: ``ut_pack_chk``, ``ut_pack_issue_chk``, ``ut_pack_merge_chk``,
      ``ut_pack_outq_chk``, ``ut_byte_rotator_chk`` (all).
   :Status: top level. The closing beat after a halt is accepted by the scoreboard but not
      required by any test; in the recorded run only one round of ``req_halt_gather`` in
      chiplet-io reached it (TC-01).

``FEA-19``
   :Item: Egress stream port: TVALID, TDATA, TKEEP, TLAST, TID from flops; a beat offered is held
      until accepted, also during a drain
   :Tests: every MM2S test (sink checks); ``mm2s_drain``, ``mm2s_drain_open`` (1) (a beat
      offered while TREADY is held low stays offered through the drain).
   :Assertions: ``ut_dv_axis_chk.a_hold``, ``a_tid_range``; ``ut_egress_chk.a_tvalid_hold``.
   :Status: top level for the handshake. "From flops" is a design property that no test can
      observe: not tested (review of ``ut_egress``).

Completion writer and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``FEA-20``
   :Item: Transfer and response queues of equal depth; the response queue cannot overflow
   :Tests: all tests with records; ``mm2s_backpressure`` (1-3) (records held by backpressure).
   :Assertions: ``ut_cpl_chan_chk.a_room``, ``a_rsp_no_overflow``, ``a_rsp_has_entry``.
   :Status: assertion only (an overflow is not visible at the ports).

``FEA-21``
   :Item: Batching of up to 8 records under a timeout
   :Tests: none: every test writes BATCH.SIZE = 1 (batching off).
   :Assertions: ``ut_cpl_chan_chk.a_batch_complete``, ``ut_cpl_writer_chk.a_w_count``.
   :Status: not tested.

``FEA-22``
   :Item: Interrupt coalescing by count, MSI write after the B of the records it covers, level line
   :Tests: ``mm2s_irq`` (1): count 3, 9 IRQ-flagged records give 3 MSI writes of the data word
      each after the B of its third record; IRQ_STATUS.CPL, IRQ_SUMMARY, the level line set
      and cleared; a channel with IRQ_EN and MSI off sends none. ``req_rderr_halt`` (1) (line
      high in ERROR). ``mm2s_random`` (1-3) (IRQ flags with interrupts off: any MSI write fails).
   :Assertions: ``ut_cpl_coal_chk`` (all).
   :Status: top level.

``FEA-23``
   :Item: Interrupt coalescing by timer
   :Tests: none (COAL_TIMER = 0 everywhere).
   :Status: not tested.

Channel control
~~~~~~~~~~~~~~~

``FEA-24``
   :Item: RUN, halt, drain, abort, error-halt per channel; failing descriptor logged
   :Tests: see INV-11 to INV-14 and TC-01 to TC-04; ERR_LOG in ``mm2s_early_errors``,
      ``mm2s_read_errors``, ``req_rderr_halt`` (1).
   :Assertions: ``ut_chan_ctl_chk`` (all).
   :Status: top level.

``FEA-25``
   :Item: Recovery without a core reset: RUN resumes an ERROR channel at the next descriptor
   :Tests: none: every test leaves ERROR by abort (``req_rderr_halt``).
   :Status: recovery by abort top level; resume by RUN from ERROR not tested.

``FEA-26``
   :Item: CTRL precedence (ABORT over DRAIN over RUN), DRAIN ignored while ABORTING, start request
      ignored while HALTING
   :Tests: none.
   :Status: not tested.

Formats, ports and configurations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``FEA-27``
   :Item: Descriptor format: fields, USER_TAG echoed, 48-bit addresses
   :Tests: all MM2S tests; USER_TAG, DESC_INDEX, BYTES, EOP, ERR and PHASE of every record are
      compared (``ut_cpl_sb``). Source addresses have bits above 32 set in chiplet-io; the top
      of the address space is read in ``mm2s_early_errors`` and ``mm2s_keyhole``.
   :Status: top level. Reserved fields and word 3 are not checked by the engine (by design) and
      not tested.

``FEA-28``
   :Item: Completion record with the lap PHASE; software polls the ring
   :Tests: ``mm2s_ring_wrap`` (1) (software waits for ring space by polling), ``perf_*`` (1).
   :Status: top level.

``FEA-29``
   :Item: AXI_ATTR sets ARCACHE, ARPROT and ARQOS of data bursts
   :Tests: ``lbuf`` unit bench (AR fields computed from the command). At top level no test
      writes AXI_ATTR and no check reads ARCACHE, ARPROT or ARQOS.
   :Status: unit only.

``FEA-30``
   :Item: Both configurations from one design
   :Tests: every test in chiplet-io and link-bringup (both file lists of the same sources).
   :Status: top level.

``FEA-31``
   :Item: Active-low asynchronous resets, synchronized inside; reset under traffic; random initial
      state
   :Tests: ``mm2s_reset_traffic`` (1-3) (both resets between two clock edges at random
      moments, twice, then clean traffic); ``ut_reset_sync`` and ``ut_sync_bit`` unit benches;
      every run from random initial state.
   :Assertions: ``ut_dv_axi_chk`` (no VALID while the core reset is low, from its second edge).
   :Status: top level.

``FEA-32``
   :Item: Ingress stream port (TDEST routing, drop mode, backpressure per channel)
   :Status: not built (the top level holds ingress TREADY low; no test drives ingress).

``FEA-33``
   :Item: Write engine (16 outstanding bursts, WSTRB, write-response tracking), S2MM, MM2MM
   :Status: not built. The model reports an error for a write-side direction; ``ut_mem_sb``
      fails any data-port write.

``FEA-34``
   :Item: Next release: SEC-DED ECC with error injection, inline CRC32C, token-bucket regulators,
      channel groups, fill and pattern-write descriptors
   :Status: not built.

Error codes
-----------

``ERR-00``
   :Item: OK
   :Tests: every MM2S test.
   :Status: top level.

``ERR-01``
   :Item: RD_SLAVE: the first failing read beat was SLVERR or EXOKAY; data delivered as read
   :Tests: ``mm2s_read_errors`` (1), ``req_rderr_halt`` (1), ``mm2s_random`` (1-3).
   :Cover: ``cg_resp.x_resp_pos``.
   :Status: top level.

``ERR-02``
   :Item: RD_DECODE: the first failing beat was DECERR, or the source extent is beyond the
      address space
   :Tests: DECERR: ``mm2s_read_errors`` (1), ``mm2s_random`` (1-3). Range:
      ``mm2s_early_errors`` (1), ``req_drain_early_err`` (1), ``mm2s_random`` (1-3) (1-D
      sources ending past the top).
   :Cover: ``cg_shape.cp_early`` bin ``rd_decode``, ``cg_resp.cp_resp`` bin ``decerr``.
   :Status: top level for DECERR and 1-D ranges; 3-D extents beyond the top or below zero not
      tested.

``ERR-03``
   :Item: INTERNAL: X_LEN, Y_COUNT or Z_COUNT is 0
   :Tests: ``mm2s_early_errors`` (1) (X_LEN, Y_COUNT), ``req_drain_early_err`` (1),
      ``mm2s_random`` (1-3) (X_LEN).
   :Cover: ``cg_shape.cp_early`` bin ``internal``.
   :Status: top level for X_LEN and Y_COUNT; Z_COUNT = 0 not tested.

``ERR-04``
   :Item: WR_SLAVE: the first failing write response was SLVERR or EXOKAY
   :Status: not built (write side).

``ERR-05``
   :Item: WR_DECODE: write DECERR, or the destination extent is beyond the address space
   :Status: not built (write side; an MM2S channel ignores its destination).

``ERR-06``
   :Item: DESC_FORMAT: reserved OPCODE, SOP/EOP out of sequence, or a byte count over
      ``2**48 - 1``
   :Tests: ``mm2s_early_errors`` (1) (OPCODE 3).
   :Cover: ``cg_shape.cp_early`` bin ``format``.
   :Status: top level for the opcode; SOP/EOP out of sequence and an oversized byte count not
      tested (``selftest_model`` checks the model only).

``ERR-07``
   :Item: CHAIN_TIMEOUT: an egress chain's EOP descriptor did not arrive within the timeout
   :Status: not tested (FEA-08).

``ERR-08``
   :Item: CHAIN_LENGTH: an egress chain longer than the prefetch depth
   :Status: not tested (FEA-09).

``ERR-09``
   :Item: When several early checks fail, the first in the order DESC_FORMAT, INTERNAL,
      RD_DECODE, WR_DECODE gives the code
   :Tests: no top-level test combines two failing checks; ``selftest_model`` checks the model.
   :Status: not tested.

``ERR-10``
   :Item: A descriptor read error on the descriptor port writes no record and sets the
      channel's error log (RD_SLAVE or RD_DECODE and the ring slot)
   :Tests: none: no test sets an error range on the descriptor port.
   :Assertions: ``ut_desc_fetch_chk.a_err_code`` (the code only).
   :Status: not tested.

``ERR-11``
   :Item: A completion or MSI write error writes no record and sets GERR.CPL_WRITE or
      GERR.MSI_WRITE
   :Tests: none.
   :Status: not tested.

``ERR-12``
   :Item: Any error puts the channel into ERROR unless CONT_ON_ERR is set; the failing
      descriptor still gets its record; the first failure is kept in ERR_LOG
   :Tests: ``req_rderr_halt`` (1) (error-halt, ERR_LOG, IRQ_STATUS.ERR); ``mm2s_early_errors``
      and ``mm2s_read_errors`` (1) (CONT_ON_ERR, first failure kept); the model makes the
      descriptors after an error-halt optional.
   :Assertions: ``ut_chan_ctl_chk.a_err_entry``.
   :Status: top level. Error-halt on an early code (no bus access) is not tested: the early-code
      tests run with CONT_ON_ERR set.

Performance figures
-------------------

``PERF-01``
   :Item: Egress of 64 KiB transfers sustains one beat per cycle at 100-cycle read latency:
      the cycles from the first to the last egress beat exceed the beats by at most 2
   :Tests: ``perf_egress`` (1): ready sink, read latency 100, span checked in chiplet-io;
      link-bringup moves 8 KiB and logs the span.
   :Status: top level.

``PERF-02``
   :Item: Unaligned memory-to-memory copy sustains 0.9 read and 0.9 write beats per cycle at
      40-cycle latency
   :Status: not built (MM2MM).

``PERF-03``
   :Item: A doorbell, from its core-domain write strobe, reaches its descriptor AR handshake
      in 4 cycles or fewer
   :Tests: ``perf_doorbell`` (1): ten doorbells on an idle channel, each checked in chiplet-io.
      The bench watches one internal signal for this, the register bank's doorbell strobe.
   :Status: top level (idle channel, ready descriptor port).

``PERF-04``
   :Item: The last descriptor beat reaches its first data AR handshake in 4 cycles or fewer
   :Tests: ``perf_fetch_to_data`` (1): ten single descriptors on an idle channel.
   :Status: top level for single descriptors on an idle channel; a descriptor behind others
      and the EOP descriptor of a chain are not measured.

``PERF-05``
   :Item: A single-beat latency-class descriptor reaches its first data read within 8 cycles
      while the 15 other channels saturate both directions
   :Status: not built as specified (the write direction). No test measures the latency class
      under read-only saturation either: not tested.

``PERF-06``
   :Item: With batching off, the last egress beat or the last write response leads to the
      completion write within 3 cycles
   :Tests: ``perf_cpl`` (1): ten single descriptors and two chains; the gap of every record
      checked in chiplet-io, and the number of records measured.
   :Status: top level for egress; the write-response case not built.

Registers
---------

``REG-01``
   :Item: ID and VERSION read their values
   :Tests: every top-level test (``init_global``).
   :Status: top level.

``REG-02``
   :Item: CAP0, CAP1 and CAP2 read the configuration
   :Status: not tested.

``REG-03``
   :Item: PSLVERR for an unmapped offset, the page of an absent channel or PADDR[1:0] != 0; the
      write has no effect, the read returns 0
   :Tests: none: every access of the tests is to a mapped register and expects no PSLVERR.
   :Assertions: ``ut_apb_front_chk.a_pslverr_with_pready`` (protocol only).
   :Status: not tested.

``REG-04``
   :Item: RW fields are written byte by byte (PSTRB); unlisted bits read 0; RO ignores writes
   :Status: not tested (all writes use full strobes; nothing is read back).

``REG-05``
   :Item: RW1C bits (IRQ_STATUS, ERR_LOG.VALID, GERR); a bit set by hardware in the clearing
      cycle stays set
   :Tests: ``mm2s_irq`` (1) (IRQ_STATUS.CPL cleared, the line falls). ``req_rderr_halt`` writes
      ERR_LOG.VALID and IRQ_STATUS.ERR to clear them but does not read them back.
   :Status: top level for IRQ_STATUS.CPL; the rest not tested.

``REG-06``
   :Item: W1P bits: CTRL.DRAIN, CTRL.ABORT, GCTRL.CNT_CLEAR
   :Tests: DRAIN and ABORT in ``mm2s_drain`` (1) and the requirement test cases.
   :Status: top level for DRAIN and ABORT; CNT_CLEAR not tested.

``REG-07``
   :Item: DOORBELL: the cumulative PROD_COUNT modulo ``2**17``; every write is a doorbell
   :Tests: all tests (cumulative counts); ``mm2s_ring_wrap`` (1) (doorbells in batches).
   :Status: top level; the modulo wrap and a repeated value (no new work) not tested.

``REG-08``
   :Item: FETCH_IDX and CPL_IDX; both return to 0 at the end of an abort
   :Tests: ``abort_and_restart`` in ``mm2s_drain`` and the ``req_*`` tests (1).
   :Status: top level for the value after an abort; the running counts are never read.

``REG-09``
   :Item: ERR_LOG keeps the first event until VALID is cleared; the completion writer wins a
      same-cycle tie; the log is kept across halts, drains and aborts
   :Tests: ``mm2s_early_errors``, ``mm2s_read_errors`` (1) (first event kept while later errors
      occur).
   :Status: top level for the first event; the tie and the keeping across an abort not tested.

``REG-10``
   :Item: IRQ_CTRL, MSI_ADDR, MSI_DATA, IRQ_STATUS, IRQ_SUMMARY and GCTRL.LEVEL_IRQ_EN; the
      level line two core cycles after its cause
   :Tests: ``mm2s_irq`` (1).
   :Status: top level; the line timing is not measured and LEVEL_IRQ_EN = 0 not tested.

``REG-11``
   :Item: Counters CNT_DESC, CNT_BYTES, CNT_DROPS, CNT_OWN_MISS, CNT_CHAIN_STALL
   :Tests: ``mm2s_doorbell_early`` (1) reads CNT_OWN_MISS (at least 2).
   :Status: CNT_OWN_MISS top level (a lower bound only); the others not tested (CNT_DROPS not
      built).

``REG-12``
   :Item: BURST (MAX_RD_LOG2, MAX_WR_LOG2), a larger value stores log2(BURST_BEATS)
   :Status: not tested at top level (INV-03).

``REG-13``
   :Item: RING_SIZE stores at most 16; a CTRL.DIR write of 3 is ignored; BATCH.SIZE above 8
      stores 8
   :Status: not tested.

``REG-14``
   :Item: POLL_INTERVAL and CHAIN_TIMEOUT in units of 16 core cycles, 0 turns them off
   :Tests: ``mm2s_doorbell_early`` (1) (POLL_INTERVAL).
   :Status: POLL_INTERVAL top level (functional, the interval is not measured); CHAIN_TIMEOUT
      not tested.

Reference read-channel verification plan
----------------------------------------

The cases of "odma_mm2s: Verification Plan", Section 3 (Test cases), by their test names, with
the requirement groups of its Section 4 (Requirement coverage) and the negative tests of its
Section 5. The reference channel takes one command per buffer; here a descriptor plays the
command's part and the egress port the stream output. Where the reference returns the result of
a join member before the packet's last beat ("odma_mm2s: Architecture and Design Description",
Section 5.1), this engine writes a record only after the beat that holds the descriptor's last
byte is accepted, and the mapped check follows this engine's rule.

``MM-01``
   :Item: test_aligned (TC-MM-01)
   :Tests: ``mm2s_aligned`` (1): the same lengths; bytes, TKEEP and TLAST; one record per
      descriptor; read beats equal the buffers' words.
   :Status: top level.

``MM-02``
   :Item: test_unaligned (TC-MM-02)
   :Tests: ``mm2s_unaligned`` (1): every start lane with eight lengths up to three words and a
      burst; read beats equal the words that hold the buffers.
   :Status: top level.

``MM-03``
   :Item: test_bursts (TC-MM-03)
   :Tests: ``mm2s_4k`` (1).
   :Status: top level.

``MM-04``
   :Item: test_backpressure (TC-MM-04)
   :Tests: ``mm2s_backpressure`` (1-3): 20 random transfers, 50 % sink backpressure, 50 % AR
      stalls, latency 30.
   :Status: top level.

``MM-05``
   :Item: test_throughput (TC-MM-05)
   :Tests: ``perf_egress`` (1), at read latency 100 only.
   :Status: top level at latency 100; the same transfer at latencies 20 and 50 and with a
      memory without wait states is not run.

``MM-06``
   :Item: test_bus_not_held (TC-MM-06)
   :Tests: ``req_sink_stall`` (1) (TC-05).
   :Status: top level.

``MM-07``
   :Item: test_queue (TC-MM-07)
   :Tests: ``mm2s_early_errors`` (1): good, rejected (beyond the top, zero length) and good
      descriptors back to back; records in order.
   :Status: top level.

``MM-08``
   :Item: test_result_timing (TC-MM-08)
   :Tests: no directed case with the last beat taken late; the rule (record after the
      acceptance of the last beat) is checked for every record under random backpressure
      (INV-08).
   :Status: top level through the scoreboard rule.

``MM-09``
   :Item: test_read_errors (TC-MM-09)
   :Tests: ``mm2s_read_errors`` (1) (INV-06).
   :Status: top level.

``MM-10``
   :Item: test_beyond_top (TC-MM-10)
   :Tests: ``mm2s_early_errors`` (1): a buffer ending at the top is read, one byte more gives
      RD_DECODE with 0 bytes and no burst, zero length gives INTERNAL; ``req_drain_early_err``
      (1) for the drain part (TC-02). The reference's core reset after the drain is an abort
      here.
   :Status: top level.

``MM-11``
   :Item: test_halt (TC-MM-11)
   :Tests: ``req_halt_gather``, ``req_rderr_halt`` (1): RUN falls during a transfer, accepted
      work completes, STOPPED after the last record. A descriptor posted while the channel is
      stopped is only tested after a drain (``mm2s_drain``).
   :Status: top level, except that no acceptance after a plain halt is not tested.

``MM-12``
   :Item: test_drain (TC-MM-12)
   :Tests: ``mm2s_drain`` (1) (drain with the sink stalled, drain before any descriptor);
      ``mm2s_reset_traffic`` (1-3) for the reset during a packet.
   :Status: top level.

``MM-13``
   :Item: test_ecc (TC-MM-13)
   :Status: not built (ECC is a next-release feature).

``MM-14``
   :Item: test_long_transfer (TC-MM-14)
   :Tests: none as specified: ``perf_egress`` moves 64 KiB without backpressure,
      ``req_sink_stall`` 64 bursts (32 KiB in chiplet-io) with one long stall.
   :Status: not tested (64 KiB under random sink backpressure and memory stalls).

``MM-15``
   :Item: test_error_codes (TC-MM-15)
   :Tests: ``mm2s_read_errors`` (1): SLVERR only, DECERR only, EXOKAY only, SLVERR before
      DECERR, DECERR before SLVERR.
   :Status: top level.

``MM-16``
   :Item: test_join (TC-MM-16)
   :Tests: ``mm2s_gather`` (1-3): 40 packets, random addresses and lengths (one byte, a beat,
      every end lane), 50 % backpressure, 30 % stalls, latency 20. Chains are at most PREFETCH
      long (4 in chiplet-io, 2 in link-bringup) instead of 5.
   :Status: top level.

``MM-17``
   :Item: test_join_results (TC-MM-17)
   :Tests: no directed case; this engine's rule for the records of gather members is checked
      for every record in ``mm2s_gather`` (1-3) (INV-08).
   :Status: top level through the scoreboard rule.

``MM-18``
   :Item: test_join_halt (TC-MM-18)
   :Tests: halt with a packet open: ``req_halt_gather`` (1); a read error on the first
      descriptor, then a halt: ``req_rderr_halt`` (1); drain with a packet open:
      ``mm2s_drain``, ``mm2s_drain_open`` (1), where this engine closes the packet with a
      null beat instead of sending no further beat.
   :Status: top level for these three cases. Not tested: lengths chosen to leave 1, B - 1 and B
      bytes in the packer at the halt; a sink that takes the closing beat late, with STOPPED
      after it; RUN rising again to continue (the tests abort instead); a drain while a closing
      beat waits; RUN and DRAIN changing in the same cycle.

``MM-19``
   :Item: test_keyhole (TC-MM-19)
   :Tests: ``mm2s_keyhole`` (1) (INV-04).
   :Status: top level.

``MM-20``
   :Item: test_join_halt_sweep (TC-MM-20)
   :Tests: ``req_halt_gather`` (1) puts the halt 0, 20 and 40 cycles after the chain's last
      descriptor beat: three points, not every cycle from 0 to 8 after the acceptance of the
      second descriptor; a last descriptor without EOP is not run.
   :Status: top level, coarse.

Negative tests of its Section 5: read error responses (MM-09), each response code and the
first error (MM-15), a packet left open by a halt, an error or a drain (MM-18), a halt between
acceptance and the stream (TC-01, MM-20), beyond the top and zero length (MM-10), a drain
while entries without a read wait (TC-02), descriptors while halted or draining (MM-11,
MM-12), reset during a packet (MM-12), ECC errors (not built).

Reference transmit-path scenarios
---------------------------------

"The Transmit DMA Path" (Ethernet, Module 18) governs ring walking (Section 3, the ring walker
that assembles a chain before it starts), doorbells and the polling backstop (Sections 10 and
11), completion timing (Sections 12 and 13: a completion reports a buffer only once the engine
no longer needs it) and the fetch pipeline depth (Section 16). Its Section 20 (Verification
Scenarios) lists scenarios; those that apply to this engine, by their numbers there:

=========  ====================================================  ===========================
Scenarios  Case in this engine                                   Tests, status
=========  ====================================================  ===========================
1, 2, 10   single and multi-descriptor chains, back to back      ``mm2s_smoke``,
                                                                 ``mm2s_gather``; top level
3, 4       EOP descriptor withheld, published later              ``mm2s_doorbell_early``;
                                                                 top level (CNT_CHAIN_STALL
                                                                 not read)
5          descriptor not owned is not consumed                  ``mm2s_doorbell_early``;
                                                                 top level
6          chain over the prefetch depth                         not tested (CHAIN_LENGTH)
7          fetch at the ring end is shortened                    ``mm2s_ring_wrap``,
                                                                 ``a_ar_ring_end``; top level
8, 39      doorbell during a fetch is not lost (cumulative)      ``mm2s_ring_wrap``,
                                                                 ``mm2s_random``; top level
                                                                 (not timed on purpose)
9          descriptor fetch with a bus error                     not tested (ERR-10)
14, 15     read data out of order across channels                ``mm2s_backpressure``,
                                                                 ``mm2s_random``; top level
16         read error inside a chain                             ``mm2s_random``,
                                                                 ``req_rderr_halt``; top
                                                                 level
17         buffer full during a gather                           ``req_sink_stall``; top level
18         zero-length buffer                                    ``mm2s_early_errors``; top
                                                                 level (INTERNAL record)
19         chain total over the limit                            not tested (byte count over
                                                                 ``2**48 - 1``)
32, 33     doorbell for one and for many descriptors             ``perf_doorbell``,
                                                                 ``mm2s_unaligned``; top level
34         doorbell without new work                             not tested
35 to 38   polling: empty ring, backstop for a missing doorbell  backstop: top level
                                                                 (``mm2s_doorbell_early``);
                                                                 empty polls not tested
40         doorbell count wrapping                               not tested (REG-07)
41, 48     completion only after the data has left               every test (INV-08); top
                                                                 level
43 to 46   batched write-back, flush at ring end and by timeout  not tested (FEA-21)
47         a chain's descriptors completed together              differs by design: one
                                                                 record per descriptor, each
                                                                 after its last byte left
                                                                 (INV-08); top level
=========  ====================================================  ===========================

Scenarios 20 to 31 and 42 (cut-through start and transmit underrun) and 49 to 57 (telemetry
verdicts) have no counterpart in this engine. Its Section 19 (Properties Worth Asserting) has a
ring-walker property that a chain is released only with its last descriptor; no checker of this
release asserts it (INV-10).

Cover points
------------

``ut_cov`` (``dv/coverage/ut_cov.svh``), sampled by the model when a descriptor is posted
(stimulus), by the egress scoreboard per accepted beat and by the AXI monitor:

=================  ===============================================================  ===========
Covergroup         Cover points and crosses                                         Sampled by
=================  ===============================================================  ===========
``cg_shape``       ``cp_x`` (1 byte to over 4 KB), ``cp_y``, ``cp_z``, ``cp_ys``,   model
                   ``cp_zs`` (stride signs), ``cp_keyhole``, ``cp_early`` (OK,
                   INTERNAL, RD_DECODE, DESC_FORMAT); ``x_len_rows``,
                   ``x_strides``, ``x_len_keyhole``
``cg_offsets``     ``cp_start``, ``cp_end`` (every lane), ``cp_start_grp``,         model
                   ``cp_end_grp``; ``x_start_end``
``cg_chain``       ``cp_len`` (1 to PREFETCH, over), ``cp_err``; ``x_len_err``      model
``cg_resp``        ``cp_resp`` (OKAY, EXOKAY, SLVERR, DECERR), ``cp_pos`` (first,   monitor
                   middle, last, single); ``x_resp_pos``
``cg_sink``        ``cp_mode`` (TREADY mode), ``cp_wait`` (none to thousands of     egress
                   cycles), ``cp_beat_bytes``; ``x_mode_wait``                      scoreboard
``cg_inflight``    ``cp_chans`` (channels with reads in flight), ``cp_bursts``      monitor
                   (1 to RD_BURSTS, over)
=================  ===============================================================  ===========

The test runner builds without ``--coverage-user``, so the suite does not measure these cover
points; ``scripts/coverage.py`` does (see Sign-off flows), and no result of it is part of this
plan. ``cp_early`` has no bins for CHAIN_TIMEOUT or CHAIN_LENGTH, bin ``over`` of
``cg_chain.cp_len`` cannot be hit by any test (chains are at most PREFETCH long), and no
covergroup samples the channel states, the control commands, the priorities, the latency class
or the interrupt paths. The unit checkers have no cover properties.

Sign-off flows
--------------

=============================  ===============================================================
Flow                           Status in this release
=============================  ===============================================================
lint, test, elab               make targets, run by CI
coverage (90 % of lines and    ``scripts/coverage.py`` (``--coverage-line --coverage-user``
branches, the cover points)    builds, every run of ``tests.list``, exclusions with reasons in
                               ``dv/coverage/exclusions.list``); no make target; no result is
                               part of this plan
formal                         harnesses in ``dv/formal`` for ``ut_cdc_handshake``,
                               ``ut_fifo``, ``ut_reg_slice``, ``ut_rr_arb`` and ``ut_sched``,
                               run by ``scripts/formal.py``; no make target; no result is part
                               of this plan
mutants (30 one-line faults)   no table; ``scripts/plant_fault.py`` applies one fault to a
                               copy and runs one test; the common cells have one planted fault
                               each (:doc:`units/common_tests`)
gate-level test from X         not built (part of the layout flow)
=============================  ===============================================================

Gaps
----

Items with no test, or a weaker one than the requirement asks, one line each:

- No top-level test of priorities, weighted round-robin or read credits (assertion only).
- No measurement of the latency class (PERF-05), not even under read-only saturation.
- Partial-chain timeout (CHAIN_TIMEOUT) and over-long chains (CHAIN_LENGTH): not tested.
- Descriptor-port read errors and completion or MSI write errors (ERR_LOG, GERR): not tested.
- Batching of records (BATCH.SIZE above 1) and coalescing by timer: not tested.
- Resume of an ERROR channel by RUN (recovery without abort): not tested.
- Error-halt on an early code: not tested (early-code tests run with CONT_ON_ERR).
- DESC_FORMAT for SOP/EOP out of sequence and for a byte count over ``2**48 - 1``: not tested.
- INTERNAL for Z_COUNT = 0; RD_DECODE for a 3-D extent beyond the top or below zero: not tested.
- Combined early failures (order of the early checks): not tested at top level.
- A configured burst length below BURST_BEATS (BURST register): not tested at top level.
- QOS and DIR shadowing while running: not tested.
- Register access rules (PSLVERR cases, byte strobes, RO, clamps, CTRL precedence), CAP0 to
  CAP2, counters other than CNT_OWN_MISS, GCTRL.CNT_CLEAR: not tested.
- PROD_COUNT wrap at ``2**17`` and a doorbell without new work: not tested.
- AXI_ATTR on the data port: unit only; no top-level check of ARCACHE, ARPROT, ARQOS.
- Long transfer (64 KiB) under random backpressure (reference TC-MM-14): not tested.
- Throughput at read latencies other than 100 (reference TC-MM-05): not run.
- Halt corner cases of the reference TC-MM-18 and TC-MM-20 (bytes left in the packer, late
  closing beat, RUN rising after a halt, RUN and DRAIN in one cycle): not tested.
- TC-01 cannot tell which descriptors were accepted; it accepts both outcomes.
- No assertion that a chain is released only with its EOP descriptor in the store.
- Cover points are defined but not measured by the suite; no coverage, mutation or formal
  result is part of this plan.

What was read and what was run
------------------------------

This plan was written from the test bodies of ``dv/tests``, the lists ``dv/tests/tests.list``
(88 top-level runs) and ``dv/unit/unit.list`` (26 unit runs), the bench (``dv/tb``,
``dv/agents``, ``dv/model``, ``dv/sb``, ``dv/coverage``), the bench checkers of
``dv/assertions``, the unit checkers ``rtl/*/*_chk.sv`` and the unit benches of ``dv/unit``.

Run for this plan, with ``scripts/run_tests.py`` and the suite's options, in both
configurations on seed 1: the five requirement test cases (``--only req_``: 10 passed, 0
failed) and ``mm2s_drain`` and ``mm2s_drain_open`` (4 passed, 0 failed). The other tests of the
suite were not run for this plan; their statuses rest on what their bodies check. Coverage,
formal and fault runs were not made.
