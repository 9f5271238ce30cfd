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
not built         the function is not in this release (the features of the next release)
not tested        built, and no test or assertion checks it
================  ==========================================================================

Notation in the tables below: a test is written ``name`` (seeds). Every top-level test of
``dv/tests/tests.list`` and of the ``dv/tests/tests_*.list`` files runs in both
configurations, chiplet-io and link-bringup, except ``stop_cpl_writes`` (link-bringup
only); directed tests run on seed 1, random tests on the seeds of their list, mostly 1 to 3
(``mixed3_random``: 1 to 4 in chiplet-io). A performance target is enforced in chiplet-io
only and link-bringup logs the figure, unless the item says otherwise (``lat_class_lb``,
``lat_copy_preempt`` and ``lat_copy_stages`` enforce theirs in both). Assertions are written ``checker.label``; a label of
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
``ut_axis_source``       ingress source: per-packet TDEST, empty last beats, TKEEP holes and
                         short beats, pauses and gaps (section Write side (S2MM))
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
                         count; per S2MM descriptor the write burst plan, the bytes of its
                         ingress packets, its record and code (section Write side (S2MM));
                         a halt, a drain or an error-halt makes the outstanding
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
                         field); a record of an MM2S descriptor with bytes must have its
                         AWVALID in a cycle after the sink accepted its last byte, a record
                         of an S2MM descriptor in a cycle after the B of its last burst (the
                         gaps are kept for the latency figures); MSI writes go to
                         ``ut_irq_sb``; any other write is an error
``ut_irq_sb``            MSI only when enabled, to the channel's address with its data word,
                         after the B of the records it covers; at the end the MSI count of
                         the model (coalescing by count, strict expectations)
``ut_mem_sb``            every data-port write burst against the model's next expected
                         burst of its AWID (address, length, type, AWSIZE, AWCACHE, AWPROT,
                         AWQOS, WSTRB, bytes), retired by its B; the memory image at the
                         end (section Write side (S2MM)); a write with no expected burst is
                         an error
``ut_axi_mon``           cycles of descriptor AR handshakes, last descriptor R beats and
                         data AR handshakes per channel (latency figures), data bursts in
                         flight per channel, response counts, the descriptor-port AW
                         handshakes in order (record bursts and MSI writes); samples
                         coverage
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
in core cycles (per test, 20,000 to 900,000; ``+UT_TIMEOUT`` overrides it) and prints what is
still expected. ``finish_and_check`` waits until every expectation is met and both AXI ports are
idle (a time-out is a failure), then runs the end checks: no expected record missing unless it
was made optional, no packet left open, after a halt no descriptor whose bytes left without its
record, the MSI count, and on the write side no required write burst missing and the memory
image of the written bursts. The test runner ends a run after 900 s of wall-clock time.

How results are decided. Every check reports through ``ut_dv_report``; the test prints exactly
one line ``RESULT: PASS <name>`` or ``RESULT: FAIL <name>: <first error>`` and a failed test ends
with ``$fatal``. ``scripts/run_tests.py`` (``make test``) builds each bench once per configuration
and counts a run as passed only when it exits with 0, prints exactly one PASS line and no FAIL
line; it prints ``test: N passed, N failed`` last. A failing run listed in
``dv/known_issues.list`` (name, configuration, seed, reason) is reported as a known failure and
not counted as failed; every other failure counts, and a listed run that passes is reported as
such.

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
- ``ut_ecc``: the SEC-DED cells (the two RAM wrappers with DEC_REG 0 and 1, the FIFO, the
  encoder's known answers, ``ut_ecc_inj``, ``ut_ecc_evt``), seeds 1 and 2 in chiplet-io,
  against models written from the code definition (:doc:`units/common`, SEC-DED ECC;
  :doc:`units/common_tests`).
- ``lbuf``: the read engine ``ut_rd_eng`` with the landing buffer ``ut_lbuf``, seeds 1 to 7 in
  chiplet-io and 1 to 5 in link-bringup, with an egress and a copy consumer (each reading in its
  bank phase), MM2S and MM2MM channels (:doc:`units/lbuf`), the copy consumer following both
  copy orders (bulk and latency class, the latency copy head first at a descriptor boundary)
  with the one copy head mark modelled by the bench (its holder, the latency copy head first
  when the mark is free, and the latency copy head hidden while the bulk copy head holds it),
  compared with ``lbuf_sched_cp_head`` and with the latency copy head shown. A command source
  in place of the
  sequencer and scheduler (scheduler rules, random shorter burst limits, keyhole and null
  bursts, latency-class bursts, per-channel credits), an AXI read subordinate (random ARREADY,
  latency, gaps, out-of-order and interleaved IDs, random SLVERR, DECERR and EXOKAY beats), two
  consumers in place of the egress and copy packers (packet orders, head look-up, every data
  beat against the memory pattern, first failing code) and a monitor (allocation, AR fields, 4
  KB, RD_BURSTS, RREADY, landing, slot status, busy). Phases: random traffic of MM2S and MM2MM
  channels with single-channel drains of both kinds; an egress and then a copy consumer stall of
  4,000 cycles each with reads outstanding and one drain, while the other consumer must go on;
  drains while ARREADY is held low (the drained channel's commands behind the AR register are
  cancelled, none reaches the bus); drains of a channel whose packets wait in its order (dead
  entries); more traffic to the end (every slot back, busy low, status at its reset value); one
  bulk packet longer than the buffer with the egress consumer stalled that must get the last
  egress-pool slot through the head vector, and the same for one copy descriptor; a bank stress
  read by both consumers; in chiplet-io the two consumers coupled through the latency reserve;
  with every channel MM2S, egress bursts granted on ``free_lend`` with the egress consumer
  stalled until ``free_lend`` is 0: exactly LBUF_CP_SLOTS - (HEAD_RESERVE + 1) copy-pool
  slots lent (chiplet-io 8, link-bringup 2) and HEAD_RESERVE + 1 left free. In every phase
  the monitor checks that the lent slots never exceed that bound (at each allocation and
  every cycle, with ``free_lend`` at most the bound less the lent slots held), compares
  ``free_lend`` with its own count when the status is quiet, and compares the buffer's
  charge of each allocation (reserve, egress pool, copy pool, lent) with the
  specification's wherever no drained slot makes its free counts uncertain.
- ``wr_align``: the write aligner ``ut_wr_align``, seeds 1 to 3 in both configurations,
  written from its specification; what it checks is in :doc:`units/wr_align_tests`.
- ``crc``: the inline CRC32C engine ``ut_crc32c``, seeds 1 and 2 in both configurations, six
  parameter sets each (DW 512 and 64, PARTS 1, 2 and 4), the check value "123456789" and
  4,000 random transfers per set against a bit-serial model in the bench; what it checks is
  in :doc:`units/crc`.
- ``pack``: the packer ``ut_pack``, egress instance on seeds 1 to 4, copy instance of the
  bulk copy lane (``+UT_PACK_COPY``) on seeds 11 to 14 and of the latency copy lane
  (``+UT_PACK_COPY +UT_PACK_CL``) on seeds 22, 23, 25 and 26, in both configurations, written
  from the packer's specification (:doc:`units/pack`). Slots land beat by beat; the egress
  instance's slots and the latency copy lane's may be read below their ``wbeats`` before they
  are ready (cut-through; a bulk egress slot only in a read stream, the cycle after a read of
  the same channel), the bulk copy lane's only once ready; the bulk copy
  lane's read enable is low in random runs of cycles (LCP-04). A model of the landing buffer and the sequencer side
  (packet orders, head look-up, read data, pops, drain frees, the sequencer's idle signal) and
  an egress sink with random and long TREADY stalls; an independent byte-queue model per channel
  predicts every packed beat (data, byte count, last, channel, descriptor ends and their codes),
  compared beat by beat. Phases: every first lane with lengths of 1 byte to several beats;
  gather packets of 1 to PREFETCH descriptors at every lane, with 1 to 3-byte descriptors;
  random traffic on several channels with a latency-class channel, multi-row and FIXED slots,
  read error codes and null slots (early codes); 10 halts that cut a packet between descriptor
  acceptances (the closing beat must wait for the sequencer's idle signal) and 8 drains, some of
  them of the packet in progress; throughput with TREADY high and the data ready, against a
  cycle count the bench predicts from the per-beat rules (chiplet-io: 64 KiB in 1,024 cycles);
  the end (nothing missing, busy clear, orders empty). A run fails when one of these cases,
  among them a closing beat after a halt, never occurred. The copy instance runs the copy phases
  of :doc:`units/pack` (Unit bench). Not covered by the bench: reset during traffic.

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
``mm2s_drain_offered``     1      300,000    DRAIN while the sink holds the first beat (round
                                             1) or the TLAST beat (round 2) of a channel's
                                             packet with another channel's packet queued in
                                             the port: the offered beat is sent, then one
                                             null close (round 1) or none (round 2); the
                                             other channel's packets whole; no record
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
``perf_egress_phases``     1      400,000    perf_egress eight times, each on an idle
                                             engine, the doorbell one APB period (5 core
                                             cycles) later from run to run: every bank
                                             phase hit twice (checked), span of each run
``perf_doorbell``          1      100,000    ten doorbells on an idle channel, strobe to
                                             descriptor AR
``perf_fetch_to_data``     1      100,000    ten descriptors, last descriptor R beat to data AR
``perf_cpl``               1      100,000    ten single descriptors and two chains, last egress
                                             beat to record AWVALID
``perf_lat_class``         1      600,000    latency-class channel, one-byte descriptor, ten
                                             samples while the other channels keep the read
                                             side saturated (checked per sample): last
                                             descriptor R beat to data AR
``req_halt_gather``        1      400,000    requirement test case TC-01
``req_drain_early_err``    1      300,000    requirement test case TC-02
``req_rderr_halt``         1      400,000    requirement test case TC-03
``req_abort_lat``          1      300,000    requirement test case TC-04
``req_sink_stall``         1      200,000    requirement test case TC-05
``cpl_batching``           1      200,000    BATCH.SIZE 8, timeout 600: 16 records in full
                                             bursts of min(8, CPL_DEPTH) records, then a
                                             partial batch of 3 flushed by the timeout
                                             (600 to 640 cycles after its head record)
``irq_coalesce``           1      200,000    coalescing by count (3 MSI writes for 9 flagged
                                             records, 4 bytes, after the B of their records)
                                             and by timer (one MSI 400 to 460 cycles after
                                             the first record's B); IRQ_STATUS.CPL W1C and
                                             a write of 0, IRQ_SUMMARY, the level line
``error_resume``           1      200,000    error-halt on an early code (X_LEN = 0,
                                             CONT_ON_ERR clear): ERROR, STOPPED, ERR_LOG,
                                             IRQ_STATUS.ERR, the line; exactly two records;
                                             RUN resumes at the next descriptor
``desc_read_error``        1      200,000    SLVERR on a descriptor fetch (error-halt): no
                                             record, ERR_LOG RD_SLAVE and ring slot, CPL_IDX,
                                             no data read; RUN and a doorbell complete the
                                             rest; DECERR with CONT_ON_ERR: RD_DECODE logged,
                                             channel RUNNING, no record until fetched again
``chain_timeout``          1      200,000    CHAIN_TIMEOUT 8 ticks; a chain's EOP descriptor
                                             not owned: the SOP descriptor completes with
                                             CHAIN_TIMEOUT and 0 bytes after the timeout, no
                                             read or beat; CNT_CHAIN_STALL 1, ERR_LOG; the
                                             late EOP descriptor also CHAIN_TIMEOUT; a
                                             complete chain after it
``chain_length``           1      100,000    chains of PREFETCH + 1 and PREFETCH + 2
                                             descriptors (one of zero length): all
                                             CHAIN_LENGTH, 0 bytes, no read or beat; ERR_LOG;
                                             a complete chain after them
``qos_share``              1      600,000    data-port ARs of two channels counted: weights 3
                                             and 1 in one level (18 and 6 within 2 of 24);
                                             priority 2 over 0 (the lower at most a quarter);
                                             read credit 2 (at most 2 bursts in flight, ARs
                                             per round trip bounded)
``regs_access``            1      200,000    ID, VERSION, CAP0 to CAP2 against the register
                                             tables; writes to RO registers and fields
                                             ignored; W1P reads 0; PSLVERR, read 0 and no
                                             effect for unmapped offsets, absent channel
                                             pages and PADDR[1:0] != 0; CNT_DESC, CNT_BYTES
                                             after traffic, GCTRL.CNT_CLEAR
``regs_strobe``            1      100,000    APB byte strobes one at a time on BATCH and
                                             RING_BASE_LO; BURST.MAX_RD_LOG2 clamp;
                                             CNT_DESC and CNT_BYTES with MSI writes on the
                                             descriptor port (records only)
``cov_resp_pos``           1      300,000    SLVERR, DECERR and EXOKAY on the first, a
                                             middle and the last beat of a burst and on
                                             single-beat bursts (inside a word, one-beat
                                             head and tail), clean copies between; fails
                                             unless every response type came at every
                                             position
``cov_keyhole``            1      400,000    keyhole sources of one burst and over 4 KB, two
                                             windows (one before a 4 KB boundary), two
                                             offsets, a 2-D keyhole; every read burst
                                             against an independent split
``cov_sink_modes``         1      300,000    beats that waited short, mid, long and
                                             thousands of cycles under each sink mode;
                                             fails unless each targeted pair occurred
``cov_rows``               1-3    900,000    2-D and 3-D transfers with rows of one burst
                                             and over 4 KB, negative and zero strides, sink
                                             and memory stalls; every read burst against an
                                             independent split (burst limit, 4 KB, row end)
``cov_inflight``           1-3    400,000    every channel, long read latency, read credits
                                             of 2 in chiplet-io, the last channel latency
                                             class; the head packet's channel first; two
                                             rounds with every channel MM2S, then two with
                                             copy channels (chiplet-io 10 to 14,
                                             link-bringup 0) MM2MM, the copy head 80 cycles
                                             after the egress head and the latency-class
                                             channel posted last, once the bulk bursts in
                                             flight reach their bound (a bulk burst never
                                             takes the read engine's last entry while a
                                             channel is in the latency class, so the 32nd
                                             burst is a latency-class one): fails unless,
                                             in each round, all channels had reads in
                                             flight at once and exactly min(RD_BURSTS, LBUF_EG_SLOTS +
                                             LBUF_CP_SLOTS - (HEAD_RESERVE + 1) + LAT_SLOTS)
                                             (chiplet-io 30) bursts were the most in flight
                                             with MM2S alone, RD_BURSTS with the copy
                                             channels
``desc_interleave``        1-3    500,000    descriptor-port R beats of different IDs
                                             interleaved beat by beat at random: random chains
                                             on every channel (early codes among them), at
                                             least 20 interleaved beats; then ten fetches of
                                             channel 0 interleaved with other channels' fetches
                                             (ownership misses): doorbell to descriptor AR and
                                             last descriptor beat to data AR at most 4 cycles
                                             each (chiplet-io; logged in link-bringup)
``drain_queued_ar``        1      300,000    DRAIN and ABORT of a channel whose read commands
                                             wait behind a stalled ARREADY, with and without
                                             its AR on the bus (ARVALID high): no queued
                                             command reaches the bus, STOPPED while ARREADY is
                                             low when nothing of it is on the bus, the other
                                             channel's commands in order and complete; a round
                                             without a drain shows the queue order
``reset_apb_alone``        1-3    400,000    presetn alone, twice, while every channel moves
                                             polled traffic (the last APB write before it a
                                             CNT_CLEAR; once with a read in its access phase):
                                             traffic exactly as the model predicts, the next
                                             access works, registers keep their values, the
                                             counters count every record since the clear
``reset_core_alone``       1-3    400,000    rst_n alone under traffic while an APB access
                                             waits (read and write in the setup phase, a read 0
                                             to 30 ns into the access phase): PSLVERR and
                                             PRDATA 0 (or, for the last, a normal completion)
                                             within 64 APB cycles while the core is in reset;
                                             the next access works, BATCH at its reset value,
                                             new traffic completes
``reset_idle_random``      1-24   100,000    clean reset of both domains from the seed's
                                             random initial state (chiplet-io also seeds 36
                                             and 56), 400 idle cycles: no burst, no beat,
                                             irq low, every STATUS at its reset value; then
                                             one small transfer
``lat_class_lb``           1      600,000    perf_lat_class with the 8-cycle target enforced in
                                             both configurations
``halt_held_bytes``        1      400,000    RUN = 0 after the first AR of a gather packet's
                                             first descriptor that leaves 1, B - 1 and B bytes
                                             for the next beat: closing beat with TLAST and
                                             exactly those bytes, held off 600 cycles by the
                                             sink without STOPPED; records of the first
                                             descriptor only; RUN resumes with the rest as a
                                             new packet
``halt_drain``             1      300,000    DRAIN while a halt's closing beat is offered and
                                             held off: the beat is sent and closes the packet,
                                             no null beat, no record; RUN = 0 and DRAIN in one
                                             write while a packet is open between its
                                             descriptors with one byte held: no closing beat,
                                             one null beat, no record
``early_codes``            1      100,000    DESC_FORMAT for SOP/EOP out of sequence and byte
                                             counts of 2**48 and above; 2**48 - 1 beyond the
                                             top gives RD_DECODE; RD_DECODE for 3-D extents
                                             beyond the top and below zero; the legal
                                             boundaries (lowest byte 0, highest byte the top)
                                             read; combined early failures in the order of the
                                             specification; no read for an early code; ERR_LOG
``err_halt_codes``         1      400,000    error-halt (CONT_ON_ERR clear) on RD_DECODE,
                                             DESC_FORMAT, CHAIN_TIMEOUT and CHAIN_LENGTH:
                                             ERROR, STOPPED, ERR_LOG code and index,
                                             IRQ_STATUS.ERR, the line, a prefix of records,
                                             nothing read after it; RUN resumes, the broken
                                             chain's rest with its code
``ar_attrs``               1      200,000    distinct AXI_ATTR per channel, changed while
                                             stopped: ARCACHE, ARPROT, ARQOS (and ARLOCK 0) of
                                             every data-port AR and descriptor-port AR of the
                                             channel, and AxCACHE, AxPROT, AxQOS of its record
                                             AWs
``doorbell_no_work``       1      100,000    a doorbell with an unchanged count (three times)
                                             and one behind the fetch count: no fetch, read,
                                             record or beat, FETCH_IDX unchanged; an
                                             unpublished descriptor (ownership miss,
                                             CNT_OWN_MISS) completed by a doorbell of the same
                                             count after it is published
``burst_limits``           1-3    300,000    BURST.MAX_RD_LOG2 of 1 and 2: every data AR at
                                             most 2 or 4 beats and inside its aligned limit
                                             boundary, the limit reached, the memory model's
                                             maximum set to the limit; 1-D and 3-D packets
                                             against the model
``long_backpressure``      1-3    600,000    one 64 KiB unaligned descriptor under random sink
                                             backpressure and memory stalls with another
                                             channel's traffic: every byte, 65536 / DATA_BYTES
                                             beats, its record (reference TC-MM-14)
``perf_lat_sweep``         1      600,000    64 KiB at read latencies of 40, 200 and 400
                                             cycles: egress beats per cycle logged, no target
                                             (reference TC-MM-05)
``crc_smoke``              1, 2   400,000    inline CRC32C (``tests_crc.list``; chiplet-io:
                                             MM2S ch0, bulk MM2MM ch1, latency-class MM2MM
                                             ch2, S2MM ch3; link-bringup seed 1: MM2S and
                                             S2MM, seed 2 with +UT_CRC_PART=2: both copy
                                             lanes). CRC_EN, CRC_CMP, CRC_EXPECT set in the
                                             ring; expected CRC32C from the test's bit-serial
                                             function over the model's bytes in transfer
                                             order (S2MM: the packets split over the buffers
                                             by the test): "123456789" as a 9-byte
                                             descriptor of each direction (0xE3069283, also
                                             checked on the function), unaligned heads and
                                             tails, 3-D, keyhole source, 4 KB crossing,
                                             CRC_CMP right (OK) and wrong (CRC_MISMATCH),
                                             CRC_CMP without CRC_EN (ignored), an early code
                                             with CRC_EN (no CRC_VALID), descriptors without
                                             CRC_EN between, gather chains with several
                                             descriptors ending in one beat and CRC_EN on
                                             some, S2MM buffer ends inside beats and a packet
                                             whose last beat has no bytes
``drain_first_beat``       1      1,500,000  (``tests_fix.list``) DRAIN, then ABORT, of
                                             channel B while B's first beat is offered and
                                             held, the previous packet (channel A's) whole:
                                             TREADY rises 0 to 63 cycles after the CTRL
                                             write's setup phase (before, on the accepting
                                             edge of and after the command's arrival, seen
                                             from B's data beats); B's data beats, then one
                                             null beat with TID B, no beat of A; STOPPED, no
                                             record, no read outstanding
``drain_chain_break``      1      400,000    (``tests_fix.list``) a chain broken by
                                             CHAIN_TIMEOUT (and one by CHAIN_LENGTH, and one
                                             drained from ERROR) whose EOP descriptor is in
                                             the prefetch store when the channel is drained:
                                             after RUN the next packet completes OK with all
                                             its bytes on the egress stream; the control
                                             case drains before the EOP descriptor is
                                             fetched, and that one completes with
                                             CHAIN_TIMEOUT
``ecc_cpl_crc``            1      600,000    (``tests_fix.list``) a double error in the
                                             completion transfer entry of a CRC_EN
                                             descriptor (CPL_XFER, early code bits; once the
                                             stored CRC_EN with an early code bit), in MM2S,
                                             S2MM, bulk and latency-class MM2MM: the poisoned
                                             record ECC_UNCORR with CRC_VALID 0, the ECC
                                             halt, every other record with the CRC32C of its
                                             own bytes (the test's bit-serial CRC32C; the
                                             next with CRC_CMP), recovery by RUN
``ecc_cpl_poison``         1      900,000    (``tests_fix.list``) double errors in the
                                             completion queues that must not move later
                                             records: a CPL_RESP BYTES read as 0 for 3 bytes,
                                             read as 3 for a 0-byte S2MM end, and a poisoned
                                             first codeword (each record with its own
                                             CRC32C, no hang, STOPPED after RUN = 0); a
                                             CPL_XFER DESC_INDEX at the start of a batch on a
                                             completion ring that ends at 4 KB: the poisoned
                                             record alone, every write inside the ring and
                                             its 4 KB page, the others at their own slots
``ecc_wr_poison``          1      400,000    (``tests_fix.list``) double errors in the
                                             write engine's B-tracking entry of an S2MM
                                             CRC_EN descriptor: a zero-byte null end whose
                                             BYTES reads 3, a null end with bytes whose
                                             BYTES reads 0, a data entry's end flag set
                                             (EVERY = 1): each record at its own slot, the
                                             poisoned one ECC_UNCORR with BYTES, EOP and
                                             CRC32C as the Write engine page gives them
                                             (from the pushed values and the flip), the next
                                             with its own CRC32C, ERROR, ERR_LOG with the
                                             index, UE_CNT(WR) 1, recovery by RUN
``desc_rd_err_resume``     1      400,000    (``tests_fix.list``) SLVERR, then DECERR, on
                                             slot 1 of four posted descriptors with one
                                             doorbell: CONT_ON_ERR 0: ERROR, STOPPED, ERR_LOG
                                             code and INDEX 1, IRQ_STATUS.ERR, slot 0's
                                             record; after the clears, RUN = 1 alone reads
                                             slot 1 again and slots 1 to 3 complete within
                                             2,000 cycles; CONT_ON_ERR 1 (the read fails
                                             once): RUNNING, logged, IRQ_STATUS.ERR 0, slot
                                             1 read again 3,968 to 4,224 cycles after the
                                             error beat (the retry interval of 4,096), slots
                                             1 to 3 complete; no second doorbell
``wr_lat_ahead_s2mm``      1-3    800,000    (``tests_fix.list``) eight S2MM channels (two in
                                             link-bringup), the even ones in the latency
                                             class, one packet per posted buffer; AWREADY
                                             low in windows of 60 to 120 cycles (two in
                                             three): no assertion fires, every burst and
                                             record against the model; an AW wait of at
                                             least 60 cycles required
``desc_read_error_late``   1      200,000    (``tests_rd.list``) SLVERR on a later descriptor
                                             of a fetch of PREFETCH (CONT_ON_ERR clear): the
                                             descriptors before it complete once, no record for
                                             it, FETCH_IDX at the failing slot, ERR_LOG code
                                             and slot, ERROR then STOPPED; RUN alone fetches
                                             again from the failing slot within a bound and the
                                             rest completes without a doorbell; DECERR on the
                                             last descriptor of the next fetch, recovery by
                                             abort
``batch_cuts``             1      600,000    (``tests_rd.list``) BATCH.SIZE 2 to 7 on a ring of
                                             32 whose completion ring crosses a 4 KB boundary:
                                             every record burst against a list computed from
                                             the specification (cuts at the ring end and the 4
                                             KB boundary, the last burst by the timeout), each
                                             burst's timing bounded
``cpl_write_errors``       1      200,000    (``tests_rd.list``) SLVERR and DECERR on record
                                             and MSI writes (single records, a batch of four,
                                             MSI per flagged descriptor): GERR.CPL_WRITE or
                                             MSI_WRITE, no repeat, CPL_IDX counts them, channel
                                             RUNNING with nothing in ERR_LOG, the level line
``qos_levels``             1      600,000    (``tests_rd.list``) one-beat bursts at read
                                             latency 1: data-port ARs per channel in a window
                                             for four priority levels, weights 4, 2 and 1 in a
                                             level, and QOS and CTRL.DIR written while running,
                                             used only after a stop and a restart
``stop_cpl_writes``        1      100,000    (``tests.list``, link-bringup only)
                                             descriptor-port write responses 400 cycles after
                                             the last W beat, one flagged descriptor with MSI:
                                             STATUS reads STOPPED 0 while a record or MSI write
                                             waits for its B, then STOPPED, one MSI, the
                                             model's record
``regs_counters_apart``    1      200,000    (``tests_signoff.list``) a partial-chain stall
                                             without an ownership miss (CNT_CHAIN_STALL 1,
                                             CNT_OWN_MISS 0), then ownership misses without a
                                             stall (CNT_OWN_MISS the descriptor reads of the
                                             channel, CNT_CHAIN_STALL still 1)
``regs_page_alias``        1      200,000    (``tests_signoff.list``) for every register of the
                                             global page and of each channel page, the offset
                                             0x80 above it read and written: PSLVERR, 0, the
                                             register keeps its value
``drain_fetch_race``       1      2,000,000  (``tests_signoff.list``) DRAIN 0 to 95 cycles
                                             after the doorbell of four one-burst descriptors,
                                             the descriptor port answering after 40 cycles:
                                             fetches completing in drain cycles (at least one
                                             round required), each round STOPPED with nothing
                                             outstanding and no packet open, then an abort and
                                             the next round
=========================  =====  =========  ==================================================

The tests from ``desc_interleave`` on are listed in ``dv/tests/tests_rd.list`` (both
configurations; the random ones, marked 1-3, on seeds 1 to 3), except those whose row names
another list: ``reset_idle_random`` and the rows marked ``tests_fix.list`` are in
``dv/tests/tests_fix.list``, ``crc_smoke`` in ``dv/tests/tests_crc.list``,
``stop_cpl_writes`` in ``dv/tests/tests.list`` and the rows marked ``tests_signoff.list``
in ``dv/tests/tests_signoff.list``.

``drain_first_beat``, ``drain_chain_break``, ``desc_rd_err_resume``, ``wr_lat_ahead_s2mm``
(seeds 1 to 3), ``perf_egress_phases``, ``reset_idle_random`` (seeds 1 to 24; chiplet-io
also 36 and 56), ``ecc_cpl_crc``, ``ecc_cpl_poison`` and ``ecc_wr_poison`` are listed in
``dv/tests/tests_fix.list`` (both configurations).

Unit benches (``dv/unit/unit.list``): the ten common cells and ``ut_ecc`` on seeds 1 and 2
(chiplet-io build), ``lbuf`` on seeds 1 to 7 (chiplet-io) and 1 to 5 (link-bringup),
``wr_align`` on seeds 1 to 3, ``crc`` on seeds 1 and 2, and ``pack`` on seeds 1 to 4 (egress
instance), 11 to 14 (bulk copy lane) and 22, 23, 25, 26 (latency copy lane) in both
configurations.

The tests of the copy direction (``tests_cp.list``) and of copy performance, three-direction
traffic and the required cases with copy and S2MM traffic (``tests_cpperf.list``) are listed
in section Memory-to-memory copy (MM2MM).

Requirement test cases
----------------------

The five cases that the requirements name.

``TC-01``
   :Item: A halt arrives between the acceptance of a gather descriptor and its arrival at the packer
   :Tests: ``req_halt_gather`` (1). Read latency 400 and one read credit, so the sequencer holds
      a descriptor of about two bursts for a read round trip per burst and does not accept the
      next one before it. Three rounds, each a chain of PREFETCH descriptors; in round r the
      test writes RUN = 0 as soon as the data-port AR of descriptor k = r mod (PREFETCH - 1)
      is seen (chiplet-io: k = 0, 1, 2; link-bringup: k = 0 in every round). The run fails
      unless the halt hit the window: when the halt write has completed, that burst has
      returned no data and no descriptor after k has been read. Checks: STOPPED, not busy, no
      read burst outstanding; records of descriptors 0 to k and of no other; nothing of the
      others read; exactly one packet since the round began, ended by TLAST, with exactly the
      bytes of descriptors 0 to k (so a packet cut short must be closed by the packer's
      closing beat); then RUN resumes the channel at descriptor k + 1 and the rest of the
      chain leaves as one new packet with its records. The second round ends with an abort
      and a restart; a complete packet ends the test.
      With copy and S2MM traffic on the other channels: ``req_halt_gather_cp`` (1) (section
      Memory-to-memory copy (MM2MM)).
   :Assertions: ``ut_pack_chk.a_one_packet``, ``ut_pack_issue_chk.a_start_boundary``,
      ``ut_dv_axis_chk.a_keep_full`` and ``a_keep_last`` (egress), ``ut_chan_ctl_chk`` (all).
   :Cover: none (the test checks that the window was hit).
   :Status: top level. Which descriptor the halt follows is a position in the chain, not a
      cycle offset: the cycles from the acceptance to the packer are not swept (MM-20).

``TC-02``
   :Item: A drain arrives while error entries with no bus access wait behind a held result
   :Tests: ``req_drain_early_err`` (1). Entries: a good transfer, a zero length, a buffer
      beyond the top, a transfer that waits for its read data. Case 1: the sink holds TREADY low
      so the first packet is offered and its record held; after DRAIN at most the offered beat
      is taken, no record, at most the bursts of the two good transfers, no burst outstanding
      at STOPPED. Case 2: the packet was sent and its record is held by a stalled
      descriptor-port AW; after DRAIN only an in-order prefix of records may appear and both
      ports are idle at STOPPED. Each case ends with an abort and a clean transfer.
      With copy and S2MM traffic on the other channels: ``req_drain_early_err_cp`` (1) (section
      Memory-to-memory copy (MM2MM)).
   :Assertions: ``ut_cpl_chan_chk.a_rsp_has_entry``, ``ut_cpl_chan_chk.a_pop_complete``,
      ``ut_egress_chk.a_tvalid_hold``, ``ut_dv_axis_chk.a_hold`` (egress).
   :Cover: ``cg_shape.cp_early`` bins ``internal`` and ``rd_decode``.
   :Status: top level.

``TC-03``
   :Item: A read error hits the first descriptor of an open packet and is followed by a halt
   :Tests: ``req_rderr_halt`` (1). Read latency 400 and one read credit; SLVERR on the second
      word of the chain's first descriptor; a chain of PREFETCH descriptors (the second of
      four bursts) and a one-descriptor packet after it. Case 1 (CONT_ON_ERR clear): the run
      fails unless ERROR was entered while the second descriptor still had bursts to issue
      and nothing after it had been read. Checks: the model predicts RD_SLAVE for the first
      record; state ERROR with STATUS.STOPPED; ERR_LOG = RD_SLAVE at the first descriptor's
      index; IRQ_STATUS.ERR and the level line; no read burst outstanding; records of the
      first two descriptors only; one packet with exactly their bytes, ended by TLAST; the
      line falls after ERR_LOG.VALID and IRQ_STATUS.ERR are cleared; RUN resumes at the next
      descriptor (rest of the chain as a new packet, then the other packet, all records);
      abort. Case 2 (CONT_ON_ERR set): RUN falls as soon as the failing beat has returned;
      the run fails unless the first descriptor still had bursts to issue and the second had
      not been read. Checks: STOPPED; ERR_LOG; only the first record (RD_SLAVE); one packet
      with exactly the first descriptor's bytes; RUN resumes at the second descriptor. Each
      case ends with an abort; a clean packet ends the test.
      With copy and S2MM traffic on the other channels: ``req_rderr_halt_cp`` (1) (section
      Memory-to-memory copy (MM2MM)).
   :Assertions: ``ut_chan_ctl_chk.a_err_entry``, ``ut_chan_ctl_chk.a_stopped_state``,
      ``ut_pack_chk.a_beat_full``.
   :Cover: ``cg_resp.x_resp_pos`` (SLVERR on a middle beat), ``cg_chain.x_len_err``.
   :Status: top level. Both cases cut the packet before the end of its chain, so the closing
      beat after an error-halt (case 1) and after a halt (case 2) is required, except case 1
      in link-bringup: with a PREFETCH of 2 the second descriptor ends the chain, and the
      packet ends on its own last byte there.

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
      With copy traffic, a latency-class copy channel and the abort of a copy channel:
      ``req_abort_lat_cp`` (1) (section Memory-to-memory copy (MM2MM)).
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
      With copy and S2MM traffic on the other channels: ``req_sink_stall_cp`` (1) (section
      Memory-to-memory copy (MM2MM)).
   :Assertions: ``ut_dv_axi_chk.a_rready`` (data), ``ut_rd_eng_chk.a_rready``,
      ``ut_rd_eng_chk.a_outstanding``, ``ut_lbuf_free_chk.a_alloc_free_slot``.
   :Cover: ``cg_sink.x_mode_wait`` (``before_beat`` x ``thousands``).
   :Status: top level.

Invariants
----------

``INV-01``
   :Item: No read burst without landing room for all its beats; RREADY never low while RVALID is
      high, however long the sink stalls
   :Tests: ``req_sink_stall`` (1); ``cov_inflight`` (1-3) (every landing slot of chiplet-io
      holding a read in flight, 32, in the rounds with MM2S, MM2MM and latency-class traffic,
      with the latency-class channel posted last, FEA-16; 30 with MM2S alone, the lending
      bound); in every top-level test
      the data-port memory model counts RVALID waiting for RREADY as a violation that fails
      the run; ``lbuf`` unit bench.
   :Assertions: ``ut_dv_axi_chk.a_rready`` (both ports), ``ut_rd_eng_chk.a_rready``,
      ``ut_desc_fetch_chk.a_rready``, ``ut_lbuf_free_chk.a_alloc_free_slot``,
      ``ut_lbuf_banks_chk.a_queue_room``.
   :Cover: ``cg_sink.cp_wait``, ``cg_inflight.cp_bursts``.
   :Status: top level.

``INV-02``
   :Item: No write burst starts until all its data is buffered; WVALID never drops inside a burst
   :Tests: data port: every S2MM test (section Write side (S2MM)), with AW and W stalls and
      slow B in ``s2mm_wbuf_full`` (1-3) and ``mixed_random`` (1-3); the memory model fails a
      WVALID gap inside a burst. Descriptor port (completion records): every test; bursts of
      several records in ``cpl_batching`` (1).
   :Assertions: ``ut_dv_axi_chk.a_wvalid_in_burst`` (both ports),
      ``ut_wr_issue_chk.a_w_no_gap``, ``ut_wr_issue_chk.a_pop_complete``,
      ``ut_cpl_writer_chk.a_w_no_gap``.
   :Cover: none.
   :Status: top level for data-port writes and for descriptor-port record writes (assertion
      and memory model check in every test with write bursts or records).

``INV-03``
   :Item: No burst crosses 4 KB or exceeds the configured length
   :Tests: ``mm2s_4k`` (1), ``mm2s_unaligned`` (1), ``mm2s_3d`` (1-3), ``mm2s_random`` (1-3);
      the memory model checks every burst against 4 KB and BURST_BEATS. ``cov_rows`` (1-3)
      and ``cov_keyhole`` (1) compare every read burst of the channel, in order, with an
      independent split at the burst-limit boundary, at 4 KB and at the row end (keyhole:
      FIXED bursts of at most the burst length), with rows of one burst and over 4 KB.
      ``qos_share`` (1) runs its first phase with BURST.MAX_RD_LOG2 = 0 (one-beat bursts) on
      descriptors of several bursts; there ``ut_xfer_seq_chk.a_beats_limit`` and
      ``a_bytes_limit`` check every burst against the written limit. ``s2mm_qos`` (1) writes
      BURST.MAX_WR_LOG2 = 1 and then 2: the model plans the write bursts with the limit
      (``ut_mem_sb`` compares AWADDR and AWLEN of every burst with the plan) and the memory
      model's maximum write burst length is set to the limit.
   :Assertions: ``ut_dv_axi_chk.a_ar_4k``, ``a_ar_len``, ``a_aw_4k``, ``a_aw_len``;
      ``ut_rd_eng_chk.a_ar_4k``, ``a_ar_len``; ``ut_xfer_seq_chk.a_no_4k_cross``,
      ``a_bytes_limit``, ``a_beats_limit``; ``ut_desc_fetch_chk.a_ar_4k``.
   :Cover: ``cg_shape.cp_x`` bin ``over_4k``.
   :Status: top level for reads at the full burst length, at a limit of one beat (``qos_share``,
      through the sequencer's bound checker) and at limits of 2 and 4 beats
      (``burst_limits`` (1-3): every data AR at most the limit and inside its aligned limit
      boundary, the memory model's maximum set to the limit). Write bursts: top level at
      4 KB, the full burst length and limits of 2 and 4 beats (``s2mm_qos``; in link-bringup
      4 beats is the full length), section Write side (S2MM), WR-01; a write limit of one
      beat (MAX_WR_LOG2 = 0, the memory model's maximum write burst set to 1, at most one
      beat in every write burst checked) and MAX_WR_LOG2 = 3 (clamped in link-bringup) in
      ``cov_wr_limits`` (1), S2MM and MM2MM channels.

``INV-04``
   :Item: A keyhole burst is FIXED at the word address and packs from lane 0
   :Tests: ``mm2s_keyhole`` (1), ``cov_keyhole`` (1) (one-burst and over-4 KB keyhole
      sources, a 2-D keyhole whose strides are ignored, every burst checked FIXED at the word
      address), ``mm2s_random`` (1-3). The window returns the next word of its backing range
      per beat, so an incrementing read or a shifted lane gives other bytes.
   :Assertions: ``ut_dv_axi_chk.a_ar_fixed`` (data), ``ut_rd_eng_chk.a_ar_fixed_aligned``,
      ``ut_xfer_seq_chk.a_fixed_keyhole``, ``a_fixed_word``.
   :Cover: ``cg_shape.cp_keyhole``, ``cg_shape.x_len_keyhole``.
   :Status: top level.

``INV-05``
   :Item: Zero length gives INTERNAL, a buffer beyond the top gives RD_DECODE, both without bus
      access
   :Tests: ``mm2s_early_errors`` (1): records with the code and 0 bytes, data-port read beats
      equal the good buffers' words; ``req_drain_early_err`` (1); ``error_resume`` (1) (X_LEN
      = 0 with error-halt, nothing read after it); ``regs_access`` (1) (a zero length counted
      with 0 bytes); ``mm2s_random`` (1-3).
   :Assertions: ``ut_xfer_seq_chk.a_xfer_bytes`` (0 bytes for an early code),
      ``ut_xfer_seq_chk.a_bytes_nonzero`` (a burst without bytes only as a null burst).
   :Cover: ``cg_shape.cp_early``.
   :Status: top level for X_LEN = 0, Y_COUNT = 0, Z_COUNT = 0, a 1-D source beyond the top,
      and 3-D extents beyond the top and below zero through their strides (``early_codes``
      (1)); for destinations, ``s2mm_early_err`` (1) (WR-04). Not tested: a keyhole source
      beyond the top.

``INV-06``
   :Item: Within a transfer the first failing beat decides the code: DECERR is RD_DECODE, SLVERR and
      EXOKAY are RD_SLAVE
   :Tests: ``mm2s_read_errors`` (1): SLVERR on a middle beat, DECERR on the last beat, EXOKAY
      only, SLVERR before DECERR, DECERR before SLVERR, an error on the first beat of a
      multi-burst transfer; data delivered as read with TLAST; clean transfers after.
      ``mm2s_random`` (1-3) with error ranges. ``cov_resp_pos`` (1): each of SLVERR, DECERR and
      EXOKAY on a first, middle and last beat and on single-beat bursts, each record's code
      against the model. ``lbuf`` unit bench (first code per burst).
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
   :Tests: every top-level test: ``ut_cpl_sb`` requires the AWVALID of each MM2S record in a
      cycle after the acceptance of its descriptor's last byte, with random sink backpressure
      in ``mm2s_gather``, ``mm2s_backpressure`` and ``mm2s_random`` (1-3), and the AWVALID of
      each S2MM record in a cycle after the B of its descriptor's last burst, with slow and
      reordered B in ``s2mm_wbuf_full`` (1-3) and ``mixed_random`` (1-3).
      ``perf_cpl`` (1) and ``perf_s2mm`` (1) measure the gaps.
   :Assertions: ``ut_dv_cpl_chk`` (record bytes never above the egress bytes accepted before
      the record's AWVALID), ``ut_egress_chk.a_rsp_after_beat``.
   :Cover: none.
   :Status: top level for egress and for write responses.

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
      ``chain_timeout`` (1): a held chain is never read and sends no beat until the timeout
      breaks it.
   :Assertions: none. No checker asserts that a released descriptor's chain has its EOP
      descriptor in the prefetch store (the property the reference transmit material lists for
      the ring walker).
   :Cover: none.
   :Status: top level (two directed cases).

``INV-11``
   :Item: Halt lets in-flight work finish and closes an open packet with TLAST on its last byte
   :Tests: ``req_halt_gather`` (1) and ``req_rderr_halt`` (1) (case 2; case 1 for an
      error-halt): the halt falls inside a chain, the accepted descriptors finish with their
      records, and exactly their bytes leave as one packet ended by TLAST, which needs the
      packer's closing beat; nothing unaccepted is read. ``mm2s_drain`` (1) (halt of an idle
      channel); ``pack`` unit bench (10 halts, a closing beat required).
   :Assertions: ``ut_pack_chk.a_one_packet``, ``ut_chan_ctl_chk.a_cmd_state``.
   :Cover: none.
   :Status: top level. The closing beat is reached in every round of ``req_halt_gather`` and in
      case 2 of ``req_rderr_halt`` in both configurations (TC-01, TC-03).

``INV-12``
   :Item: Drain stops beats, lets outstanding bursts complete, discards their data and
      returns no results; a packet left open on egress is closed with one null beat (TKEEP
      zero, TLAST, its TID)
   :Tests: ``mm2s_drain`` (1): at most the offered beat after DRAIN, no record, no read burst
      outstanding at STOPPED, no packet left open; ``mm2s_drain_open`` (1): DRAIN and ABORT
      with the packet open and another channel's packets queued, one null close, no byte of
      the channel after it, the bytes before it a prefix of the packet;
      ``mm2s_drain_offered`` (1): DRAIN while the sink holds the first beat of the packet (the
      beat is sent, then the null close, before the other channel's first beat) or its TLAST
      beat (no null close; the other channel's packets whole, no beat lost);
      ``drain_first_beat`` (1): DRAIN, then ABORT, while a packet's first beat is offered and
      held, TREADY rising 0 to 63 cycles after the CTRL write: the beat, then one null beat
      with that packet's TID, no beat of the previous packet's channel;
      ``req_drain_early_err`` (1); ``req_abort_lat`` (1); ``drain_queued_ar`` (1): DRAIN and
      ABORT of a channel whose read commands wait behind a stalled ARREADY, with and without
      its AR on the bus: no queued command reaches the bus, STOPPED while ARREADY is low when
      nothing of it is on the bus, the other channel's commands in order and complete;
      ``lbuf`` unit bench (slots of a draining channel freed as their last beat lands);
      ``pack`` unit bench (drains of the packet in progress). Write side: ``s2mm_drain``,
      ``s2mm_abort`` (1) (WR-06).
   :Assertions: ``ut_lbuf_slots_chk.a_drain_onehot``, ``a_drain_pop_differ``,
      ``ut_pack_chk.a_rd_no_drain``, ``ut_egress_chk.a_tkeep_null_close``,
      ``ut_egress_chk.a_drain_close`` (the null beat in the next cycle, with the TID of the
      packet left open), ``ut_dv_axis_chk`` null-close check (egress).
   :Cover: none.
   :Status: top level.

``INV-13``
   :Item: Abort is drain plus a ring reset of one channel, leaving the others untouched
   :Tests: ``req_abort_lat`` (1) and ``mm2s_drain_open`` (1) (another channel's packets and
      records complete across the abort); every test that calls ``abort_and_restart`` checks
      FETCH_IDX and CPL_IDX 0 after the abort and a complete transfer on the reset ring
      (``mm2s_drain``, ``mm2s_drain_offered``, ``req_halt_gather``, ``req_drain_early_err``,
      ``req_rderr_halt``, ``desc_read_error``).
   :Assertions: ``ut_chan_ctl_chk.a_ring_reset_one_cycle``, ``a_ring_reset_from_abort``,
      ``a_abort_end_resets``.
   :Cover: none.
   :Status: top level. The other channels' ring state (indexes, prefetch, coalescing) is
      checked only through their traffic; their registers are not read.

``INV-14``
   :Item: STOPPED rises only when nothing is outstanding
   :Tests: ``mm2s_drain``, ``mm2s_drain_open``, ``mm2s_drain_offered``, ``req_halt_gather``,
      ``req_drain_early_err``, ``req_rderr_halt``, ``req_abort_lat`` (1): no burst outstanding
      on the data port (and on the descriptor port in ``req_drain_early_err``) when
      STATUS.STOPPED is read; ``error_resume`` and ``desc_read_error`` (1) read ERROR with
      STOPPED and nothing of the channel read afterwards.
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
      ``desc_interleave`` (1-3): descriptor-port R beats of different IDs interleaved beat by
      beat (at least 20 interleaved beats), then fetches of channel 0 interleaved with other
      channels' fetches, doorbell to descriptor AR and last descriptor beat to data AR at
      most 4 cycles each (chiplet-io).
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
   :Tests: ``mm2s_doorbell_early``, ``chain_timeout`` (1) (see INV-10).
   :Assertions: none.
   :Status: top level (two directed cases).

``FEA-08``
   :Item: Partial-chain timeout: a chain without its EOP past CHAIN_TIMEOUT completes with
      CHAIN_TIMEOUT
   :Tests: ``chain_timeout`` (1): CHAIN_TIMEOUT = 8 ticks, CONT_ON_ERR set; the SOP descriptor
      is published and the EOP descriptor written unowned; the SOP descriptor's record carries
      CHAIN_TIMEOUT and 0 bytes between 7 ticks and 9 ticks plus 200 cycles after the
      doorbell; no data read and no egress beat; CNT_CHAIN_STALL = 1 and ERR_LOG =
      CHAIN_TIMEOUT at its index; the EOP descriptor, published later, completes with
      CHAIN_TIMEOUT too; a complete chain after it is sent and the counter stays at 1. Every
      other test writes CHAIN_TIMEOUT = 0 (timeout off). The expected records are the
      model's with the code and the byte count replaced by the test.
   :Status: top level for one held chain of two descriptors with CONT_ON_ERR set, and for
      error-halt on CHAIN_TIMEOUT (``err_halt_codes`` (1)). A drain that consumes a broken
      chain's EOP descriptor ends the break, one that drops none keeps it:
      ``drain_chain_break`` (1), CHAIN_TIMEOUT, CHAIN_LENGTH and a drain from ERROR, with
      the checker assertions ``a_flush_eop_ends_break`` and ``a_drain_keeps_break`` of
      ``ut_desc_fetch_store_chk``. Not tested: a timeout while other channels fetch.

``FEA-09``
   :Item: Chain longer than the prefetch depth completes with CHAIN_LENGTH
   :Tests: ``chain_length`` (1): a clean chain of PREFETCH + 1 descriptors and one of PREFETCH
      + 2 with a zero-length descriptor inside; every descriptor completes with CHAIN_LENGTH
      and 0 bytes (model prediction), no data read, no egress beat, ERR_LOG CHAIN_LENGTH at
      the first SOP index; a complete chain after them is sent. Fails when the break gives
      another code (shown once on a copy).
   :Cover: ``cg_chain.cp_len`` bin ``over``, ``cg_chain.x_len_err``.
   :Status: top level.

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
   :Tests: ``qos_share`` (1), channels 0 and 1, data-port ARs counted in a window of the
      steady state. Weights 3 and 1 at one level, with the scheduler as the limit (one-beat
      bursts, read latency 1): 16 to 20 of the 24 ARs after both channels have started go to
      the weight-3 channel (18 expected). Priority 2 over priority 0 at read latency 100, with
      the landing slots and reads in flight as the limit: the lower channel gets at most a
      quarter of the higher one's ARs (round-robin would give equal shares). Every other test
      runs all channels at priority 0 with weight 1.
   :Assertions: ``ut_sched_chk.a_grant_eligible``, ``a_grant_not_masked``, ``a_win_onehot``,
      ``a_fair``; ``ut_sched_wrr_chk`` (all: one candidate per level, a turn's grants
      consecutive); formal harness ``dv/formal/ut_sched``.
   :Status: top level for two channels, two weights and two of the four levels. Not tested:
      three or four levels at once, several channels in one level with different weights,
      the weights under a resource limit.

``FEA-12``
   :Item: Per-channel read credits (landing slots a channel may hold)
   :Tests: ``qos_share`` (1), third phase: channel 0 with a read credit of 2 and one-burst
      packets at read latency 100 has at most 2 read bursts in flight (sampled every cycle)
      and at most 2 ARs per read round trip plus 2 in the window, and channel 1 gets more ARs.
      ``req_halt_gather`` and ``req_rderr_halt`` (1) run with a credit of 1 and rely on it to
      hold the next descriptor back; ``req_abort_lat`` (1) gives the latency-class channel
      LAT_SLOTS + 2 credits.
   :Assertions: ``ut_sched_chk.a_credit_nonneg``, ``a_grant_eligible``; formal harness
      ``dv/formal/ut_sched`` (``a_alloc_credit``, ``a_held_credit``).
   :Status: top level.

``FEA-13``
   :Item: Latency class wins at the next burst boundary and owns reserved landing slots
   :Tests: ``perf_lat_class`` (1): the latency-class channel's single-byte descriptor reaches
      its data AR within 8 cycles of its last descriptor beat while the other channels keep
      the read side saturated (PERF-05); ``req_abort_lat`` (1): data and records of the
      latency-class channel beside an aborted bulk channel; ``lbuf`` and ``pack`` unit benches
      (latency-class bursts on the reserve, packet order, a latency-class packet overtaking a
      bulk one).
   :Assertions: ``ut_sched_chk.a_grant_eligible``, ``a_lat_first``,
      ``ut_pack_issue_chk.a_lat_first``, ``ut_lbuf_pkt_chk.a_pop_lat``,
      ``ut_desc_fetch_chk.a_lat_reserve``, ``ut_desc_fetch_arb_chk.a_lat_first``; formal
      harness ``dv/formal/ut_sched`` (``a_lat_first``, ``a_alloc_lat``).
   :Status: top level for the grant, through its latency in chiplet-io (link-bringup logs
      it). That the latency-class burst took a reserved slot is not observed at top level:
      unit only.

``FEA-14``
   :Item: Deadlock freedom of the landing-slot reservation (head reserve)
   :Tests: ``lbuf`` unit bench (one bulk packet longer than the buffer with the consumer
      stalled must get the last bulk slot); ``req_sink_stall`` (1) (64 bursts with the sink
      stalled) and ``req_abort_lat`` (1) (48 bursts beside the latency class) at top level;
      ``cov_inflight`` (1-3) (chiplet-io, rounds with copy channels: the bulk channels fill
      the egress and copy pools, and only the head packets' channels may take a pool's head
      reserve; every slot in use, 32 reads in flight, is reached (FEA-16); the reservation
      rule is the checkers');
      ``perf_copy_stall`` (1) (the MM2S channels, all but channel 0, post more one-packet
      transfers than the landing buffer holds with TREADY low; the egress pool is checked
      full, and once TREADY rises every packet and record must arrive).
   :Assertions: ``ut_lbuf_pkt_chk.a_head_onehot``, ``a_head_is_bulk_head``,
      ``ut_sched_chk.a_slots_bulk_nonneg``.
   :Status: top level for one channel, and for several competing bulk packets with a stalled
      sink in ``perf_copy_stall``; that the head packet took the head reserve there is the
      checkers', not the test's.

``FEA-15``
   :Item: Two-stage 3-D address generator: signed row and plane strides, unaligned heads and tails
   :Tests: ``mm2s_3d`` (1-3), ``cov_rows`` (1-3) (rows of one burst, rows over 4 KB,
      negative and zero strides, the burst sequence checked), ``mm2s_unaligned`` (1),
      ``mm2s_random`` (1-3); write side: ``s2mm_3d`` (1-3), ``s2mm_unaligned`` (1) (WR-01).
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
      interleaving); ``perf_egress`` (1) (its rate needs about 17 bursts in flight);
      ``cov_inflight`` (1-3): every channel with reads in flight at once and RD_BURSTS bursts
      in flight, never more (sampled every cycle), with MM2S, MM2MM and latency-class traffic
      together; with MM2S traffic alone exactly the landing slots egress may hold (chiplet-io
      30: 20 of the egress pool, 8 lent, 2 of the reserve; link-bringup the 4 read-engine
      entries), never more; ``lbuf`` unit bench.
   :Assertions: ``ut_dv_axi_chk.a_rd_inflight``, ``a_ar_id``; ``ut_rd_eng_chk.a_outstanding``,
      ``a_rid_range``, ``a_rlast_beat``.
   :Cover: ``cg_inflight.cp_chans``, ``cg_inflight.cp_bursts``.
   :Status: top level: ``cov_inflight`` in chiplet-io (seeds 1 to 3) reaches 30 read bursts
      in flight with MM2S traffic alone (the bound, never more) and RD_BURSTS = 32 with MM2S,
      MM2MM and latency-class traffic together (the egress pool, the copy pool and the
      latency reserve all held by bursts in flight, no read-engine entry left);
      link-bringup reaches its 4 in every round.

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
      ``req_rderr_halt`` (1); ``pack`` unit bench (1-4); ``ut_byte_rotator`` unit bench (1,
      2).
   :Assertions: ``ut_pack_chk``, ``ut_pack_issue_chk``, ``ut_pack_merge_chk``,
      ``ut_pack_outq_chk``, ``ut_byte_rotator_chk`` (all).
   :Status: top level, and unit (``pack`` unit bench, every packed beat against a byte-queue
      model). The closing beat after a halt is required by ``req_halt_gather`` and
      ``req_rderr_halt`` (TC-01, TC-03) and by the ``pack`` unit bench.

``FEA-19``
   :Item: Egress stream port: TVALID, TDATA, TKEEP, TLAST, TID from flops; a beat offered is held
      until accepted, also during a drain
   :Tests: every MM2S test (sink checks); ``mm2s_drain``, ``mm2s_drain_open`` (1) (a beat
      offered while TREADY is held low stays offered through the drain);
      ``mm2s_drain_offered`` (1) (the offered beat is the packet's first or its TLAST beat,
      with the next channel's beat waiting in the port behind it).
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
   :Tests: ``cpl_batching`` (1): BATCH.SIZE 8 and a timeout of 600 cycles (read back). 16
      one-descriptor packets: every record burst on the descriptor port carries exactly
      min(8, CPL_DEPTH) records (8 in chiplet-io, 4 in link-bringup), 16 records in all,
      each checked by ``ut_cpl_sb``. Then 3 packets: one burst of 3 records, its AWVALID 600
      to 640 cycles after the sink accepted the head record's last byte and after all three.
      Every other test writes BATCH.SIZE = 1.
   :Assertions: ``ut_cpl_chan_chk.a_batch_complete``, ``ut_cpl_writer_chk.a_w_count``.
   :Status: top level for full batches and the timeout flush on one channel. Not tested: a
      batch cut at the completion ring's end or at a 4 KB boundary, BATCH.SIZE 2 to 7,
      batches of several channels at once, an MSI between record bursts, a drain or abort
      while records wait in a batch.

``FEA-22``
   :Item: Interrupt coalescing by count, MSI write after the B of the records it covers, level line
   :Tests: ``mm2s_irq`` (1) and ``irq_coalesce`` (1): count 3, 9 IRQ-flagged and 2 unflagged
      records give 3 MSI writes of the data word (one 4-byte beat each), each after the B of
      the records it covers (``ut_irq_sb``), and the model's count; IRQ_STATUS.CPL,
      IRQ_SUMMARY, the level line set, a write of 0 leaves them, a W1C write clears them and
      the line falls; a channel with IRQ_EN and MSI off sends none (``mm2s_irq``).
      ``req_rderr_halt``, ``error_resume``, ``desc_read_error`` (1) (line high in ERROR).
      ``mm2s_random`` (1-3) (IRQ flags with interrupts off: any MSI write fails).
   :Assertions: ``ut_cpl_coal_chk`` (all).
   :Status: top level.

``FEA-23``
   :Item: Interrupt coalescing by timer
   :Tests: ``irq_coalesce`` (1): COAL_COUNT 16, COAL_TIMER 400, 3 flagged records: one MSI
      with the new data word, 400 to 460 cycles after the B of the first record and after the
      B of all three; IRQ_STATUS.CPL set.
   :Status: top level for one timer value. Not tested: COAL_COUNT 0 (taken as 1), the timer
      at its maximum, count and timer racing.

Channel control
~~~~~~~~~~~~~~~

``FEA-24``
   :Item: RUN, halt, drain, abort, error-halt per channel; failing descriptor logged
   :Tests: see INV-11 to INV-14 and TC-01 to TC-04; ERR_LOG in ``mm2s_early_errors``,
      ``mm2s_read_errors``, ``req_rderr_halt``, ``error_resume``, ``desc_read_error``,
      ``chain_timeout`` (1).
   :Assertions: ``ut_chan_ctl_chk`` (all).
   :Status: top level.

``FEA-25``
   :Item: Recovery without a core reset: RUN resumes an ERROR channel at the next descriptor
   :Tests: ``error_resume`` (1) (after an early code), ``req_rderr_halt`` (1) (case 1, after a
      read error inside a chain; the rest of the chain leaves as a new packet),
      ``desc_read_error`` (1) (after a descriptor read error, with a new doorbell) and
      ``desc_read_error_late`` (1) (after a descriptor read error, RUN alone): after
      ERR_LOG.VALID and IRQ_STATUS.ERR are cleared, RUN resumes at the next descriptor, every
      later descriptor completes with its record and bytes (``error_resume`` also reads the
      state RUNNING and ERR_LOG.VALID clear afterwards). RUN also resumes a channel stopped by
      a halt (``req_halt_gather``, ``req_rderr_halt`` case 2). Recovery by abort:
      ``req_rderr_halt``, ``desc_read_error``.
   :Status: top level.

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
   :Tests: ``ar_attrs`` (1): distinct AXI_ATTR per channel, changed while stopped; ARCACHE,
      ARPROT, ARQOS (and ARLOCK 0) of every data-port and descriptor-port AR of the channel,
      and the attributes of its record AWs. Data-port AW: ``ut_mem_sb`` compares AWCACHE,
      AWPROT and AWQOS of every write burst with the model's AXI_ATTR of the channel, in every
      S2MM test (the reset value of AXI_ATTR); ``s2mm_qos`` (1) sets AXI_ATTR of two S2MM
      channels to distinct values, written while they are stopped, so each burst's attributes
      are compared with its own channel's values. ``lbuf`` unit bench (AR fields computed
      from the command).
   :Status: top level for ARCACHE, ARPROT, ARQOS, the descriptor-port AWs and the data-port
      AWCACHE, AWPROT, AWQOS (reset value and two set values). Not tested: AXI_ATTR of an S2MM
      channel changed between its transfers.

``FEA-30``
   :Item: Both configurations from one design
   :Tests: every test in chiplet-io and link-bringup (both file lists of the same sources).
   :Status: top level.

``FEA-31``
   :Item: Active-low asynchronous resets, synchronized inside; reset under traffic; random initial
      state
   :Tests: ``mm2s_reset_traffic`` (1-3) (both resets between two clock edges at random
      moments, twice, then clean traffic); ``s2mm_reset`` (1-3) (the same under S2MM traffic
      on every channel); ``reset_apb_alone`` (1-3) (presetn alone under traffic: traffic as
      the model predicts, registers and counters kept); ``reset_core_alone`` (1-3) (rst_n
      alone while an APB access waits: PSLVERR and PRDATA 0 within 64 APB cycles, or a normal
      completion); ``reset_idle_random`` (1-24; chiplet-io also 36 and 56) (a clean reset,
      idle, one small transfer: every assertion silent from each seed's random initial
      state); ``ut_reset_sync`` and ``ut_sync_bit`` unit benches; every run from random
      initial state.
   :Assertions: ``ut_dv_axi_chk`` (no VALID while the core reset is low, from its second edge).
   :Status: top level.

``FEA-32``
   :Item: Ingress stream port (TDEST routing, drop mode, backpressure per channel)
   :Tests: ``s2mm_tdest_range`` (1) (routing, GERR.IN_ROUTE), ``s2mm_no_desc_stall`` (1) (a
      channel without a buffer stalls only while its beat waits), ``s2mm_wbuf_full`` (1-3)
      (TREADY falls with the write buffer full), ``s2mm_keep`` (1) (TKEEP decoding),
      ``s2mm_drop`` (1) (drop mode); every S2MM test through the ingress source (WR-01 to
      WR-07).
   :Assertions: ``ut_dv_axis_chk`` (ingress); ``ut_ingress_chk`` (all).
   :Status: top level for routing, backpressure, TKEEP decoding and drop mode (WR-03).

``FEA-33``
   :Item: Write engine (16 outstanding bursts, WSTRB, write-response tracking), S2MM, MM2MM
   :Tests: the tests of section Write side (S2MM) (WR-01 to WR-07); ``wr_align`` unit bench.
   :Assertions: ``ut_dv_axi_chk`` (data port: ``a_wr_inflight``, ``a_wvalid_in_burst``, the
      WSTRB rules); ``ut_wr_align_chk``, ``ut_wr_buf_chk``, ``ut_wr_issue_chk``,
      ``ut_wr_btrack_chk``, ``ut_wr_eng_chk`` (all).
   :Status: top level for the write engine, S2MM (WR-01 to WR-07, with the limits stated
      there) and MM2MM (CP-01 to CP-07).

``FEA-34``
   :Item: Next release: SEC-DED ECC with error injection (:doc:`registers`, section "SEC-DED
      ECC"; :doc:`units/common`): the ten protected memories, correction and counting of
      single errors, poison of double errors (ECC_UNCORR, error-halt, ERR_LOG), ECC halts
      of control entries, GERR.ECC_FATAL, the injection control.
   :Tests: ``ut_ecc`` unit bench (1, 2: every single-bit position and random double pairs of
      the RAM wrappers and the FIFO at five widths, the injection and event cells);
      ``ecc_regs`` (1) (reset values, access rules, ARM, no reach from group pages);
      ``ecc_cpl_xfer``, ``ecc_cpl_resp`` (1) (completion queues); ``ecc_cpl_crc``,
      ``ecc_cpl_poison`` (1) (poisoned completion entries of CRC_EN descriptors and of
      batches: each other record with its own CRC32C and slot); ``ecc_wr_poison`` (1)
      (poisoned B-tracking entries: the records after them not shifted); ``ecc_rd`` (1) (landing
      buffer, descriptor store, AR FIFO, egress stage under MM2S and MM2MM traffic); ``ecc_wr``
      (1) (write buffer shares, write-engine queues, B tracking, ingress registers under S2MM,
      MM2MM and fill traffic); ``ecc_random`` (1-3) (single errors under traffic in every
      direction, then one injection per direction and memory with the model predicting the
      codes; the prefetch store is written by MM2S chains and, for MM2MM, by four long copies
      posted at once, the AR FIFO under ARREADY stalls); ``ecc_fatal`` (1) (double errors in check bits of the W queue entry and of
      the ingress control word: GERR.ECC_FATAL, ECC_STATUS.FATAL read-only, the level
      interrupt and its LEVEL_IRQ_EN gate, the channel left RUNNING, recovery by the GERR
      clear and by a core reset with every ECC register at its reset value); ``ecc_every``
      (1) (EVERY = 1 on LBUF, EGR, INGR and WBUF_IN under MM2S and S2MM traffic: CE_CNT
      equal to the words the test computes from its traffic, nothing counted after the
      disarm); ``ecc_saturate`` (1) (after more than 65,535 corrected reads the CE_CNT of
      LBUF and EGR is 0xFFFF and stays there, a write without PSTRB[0] leaves it, the clear
      counts from 0). Formal: ``ut_ecc`` (codec, every single and double error, :doc:`formal`).
   :Status: top level in both configurations (statuses of the runs: README, known issues).
      Not reached: the CE_CNT of CPL_XFER and CPL_RESP in ``ecc_random`` (its injected
      entries go straight into the head and are never read back, so the test bounds them
      from above only; ``ecc_cpl_xfer`` and ``ecc_cpl_resp`` count them exactly with
      batched records); double errors in data bits of a fatal control word (the engine's
      state may then be inconsistent); the W FIFO and AW queues (written only under a
      stalled data port); EVERY = 1 on DESC, RD, WBUF_CP and the completion queues;
      the saturation of UE_CNT.

``FEA-36``
   :Item: Next release: inline CRC32C per descriptor (:doc:`formats`, section "Inline
      CRC32C"; :doc:`units/crc`)
   :Tests: ``crc`` unit bench (engine at DW 512 and 64 against a bit-serial model, the check
      value); ``crc_smoke`` (1, 2); ``crc_random`` (1-3) (all directions, lane offsets, 3-D
      shapes, keyholes, gather chains, mismatches, FILL with CRC bits, error codes over
      CRC_MISMATCH, the check value per direction); ``perf_egress_crc``, ``perf_copy_crc``,
      ``perf_s2mm_crc`` (1) (the figures with CRC on); eight random tests rerun with the
      CRC option at seed 11 (``tests_crcdv.list``). Formal: ``ut_crc32c`` (bounded, first
      beat after reset).
   :Status: top level in both configurations.

``FEA-35``
   :Item: Channel groups with register pages for virtual functions (:doc:`registers`, section
      "Channel groups"): the map and enables, the group pages' address translation, access
      rules, reassignment only while STOPPED, group interrupts and error logs.
   :Tests: ``grp_smoke`` (1), a directed check of the wiring in both configurations (list
      ``dv/tests/tests_groups.list``): two groups, every local channel reached both ways
      through one RW register each, a number past the group's channels, a disabled group,
      unmapped group offsets, one map write refused for a RUNNING channel, one packet on a
      channel of each of two groups rung through the group pages' DOORBELL (scoreboards
      against the model), one error event into GERR_LOG with GIRQ_CAUSE and the group line
      read through GRP_IRQ_STATUS. The tests of ``dv/tests/tests_featdv.list`` go further
      (section Rate regulators and channel groups, GRP-01 to GRP-07): ``grp_isolation``
      (group registers, access rules, isolation on the RW and RO classes and the global
      registers), ``grp_traffic`` (1-3; rings set up, started, rung and polled through the
      group pages, several groups with MM2S, S2MM and MM2MM traffic at once), ``grp_irq``
      (GIRQ_CAUSE, GIRQ_CTRL, MSI per channel, the ``irq_grp`` lines compared with
      GRP_IRQ_STATUS where the bench has them), ``grp_errlog`` (GERR_LOG) and
      ``grp_reassign`` (map writes refused for a RUNNING and an ERROR channel, taken once
      STOPPED; ABORT through a sub-page beside another group's traffic).
   :Assertions: ``ut_reg_bank_chk`` (``a_grp_chan_onehot0``, ``a_grp_chan_in_group``,
      ``a_grp_chan_found``, ``a_grp_no_global``, ``a_grp_hdr_onehot0``), ``ut_reg_grp_chk``
      (all).
   :Status: top level (GRP-01 to GRP-07). Not tested: reassignment while a channel is
      HALTING, DRAINING or ABORTING (GRP-07), a descriptor-read error into GERR_LOG and a
      same-cycle tie of the two event sources (GRP-06).

Error codes
-----------

``ERR-00``
   :Item: OK
   :Tests: every MM2S and S2MM test.
   :Status: top level.

``ERR-01``
   :Item: RD_SLAVE: the first failing read beat was SLVERR or EXOKAY; data delivered as read
   :Tests: ``mm2s_read_errors`` (1), ``req_rderr_halt`` (1), ``cov_resp_pos`` (1),
      ``mm2s_random`` (1-3).
   :Cover: ``cg_resp.x_resp_pos``.
   :Status: top level.

``ERR-02``
   :Item: RD_DECODE: the first failing beat was DECERR, or the source extent is beyond the
      address space
   :Tests: DECERR: ``mm2s_read_errors``, ``cov_resp_pos`` (1), ``mm2s_random`` (1-3). Range:
      ``mm2s_early_errors`` (1), ``req_drain_early_err`` (1), ``mm2s_random`` (1-3) (1-D
      sources ending past the top).
   :Cover: ``cg_shape.cp_early`` bin ``rd_decode``, ``cg_resp.cp_resp`` bin ``decerr``.
   :Status: top level for DECERR, 1-D ranges and 3-D extents beyond the top or below zero
      (``early_codes`` (1)).

``ERR-03``
   :Item: INTERNAL: X_LEN, Y_COUNT or Z_COUNT is 0
   :Tests: ``mm2s_early_errors`` (1) (X_LEN, Y_COUNT, Z_COUNT), ``req_drain_early_err`` (1),
      ``mm2s_random`` (1-3) (X_LEN).
   :Cover: ``cg_shape.cp_early`` bin ``internal``.
   :Status: top level.

``ERR-04``
   :Item: WR_SLAVE: the first failing write response was SLVERR or EXOKAY
   :Tests: ``s2mm_berr`` (1): SLVERR and EXOKAY at the first, a middle and the last burst,
      two failing bursts (the first in address-walk order decides), a trimmed and a keyhole
      failing burst.
   :Status: top level.

``ERR-05``
   :Item: WR_DECODE: write DECERR, or the destination extent is beyond the address space
   :Tests: DECERR: ``s2mm_berr`` (1). Range: ``s2mm_early_err`` (1) (a destination past the
      top, one below 0 through a negative row stride, a keyhole destination above the address
      space: 0 bytes, no write burst). An MM2S channel ignores its destination.
   :Status: top level.

``ERR-06``
   :Item: DESC_FORMAT: reserved OPCODE, SOP/EOP out of sequence, or a byte count over
      ``2**48 - 1``
   :Tests: ``mm2s_early_errors`` (1) (OPCODE 3); ``early_codes`` (1): SOP missing after a
      closed chain, SOP inside an open chain, byte counts of ``2**48`` and far above, and
      ``2**48 - 1`` beyond the top (RD_DECODE, not DESC_FORMAT); ``err_halt_codes`` (1)
      (error-halt on DESC_FORMAT).
   :Cover: ``cg_shape.cp_early`` bin ``format``.
   :Status: top level.

``ERR-07``
   :Item: CHAIN_TIMEOUT: an egress chain's EOP descriptor did not arrive within the timeout
   :Tests: ``chain_timeout`` (1) (FEA-08): both descriptors of the broken chain, 0 bytes, no
      bus access.
   :Status: top level.

``ERR-08``
   :Item: CHAIN_LENGTH: an egress chain longer than the prefetch depth
   :Tests: ``chain_length`` (1) (FEA-09).
   :Status: top level.

``ERR-09``
   :Item: When several early checks fail, the first in the order DESC_FORMAT, INTERNAL,
      RD_DECODE, WR_DECODE gives the code
   :Tests: ``early_codes`` (1): reserved OPCODE with zero X_LEN, SOP missing with a source
      beyond the top, zero X_LEN with an extent beyond the top, zero Y_COUNT with an extent
      below zero, a byte count above ``2**48 - 1`` with a source beyond the top, and reserved
      OPCODE, SOP missing and an oversized byte count together; ``selftest_model`` checks the
      model.
   :Status: top level for DESC_FORMAT, INTERNAL and RD_DECODE. WR_DECODE combined with
      another failing check is not tested.

``ERR-10``
   :Item: A descriptor read error on the descriptor port writes no record and sets the
      channel's error log (RD_SLAVE or RD_DECODE and the ring slot)
   :Tests: ``desc_read_error`` (1). SLVERR on the first beat of ring slot 1 with CONT_ON_ERR
      clear: no record for it or the descriptor after it, ERR_LOG = RD_SLAVE at slot 1,
      ERROR then STOPPED, IRQ_STATUS.ERR and the level line, CPL_IDX = 1, no data-port read;
      after the range is removed and the clears, RUN and a doorbell complete both. DECERR on
      slot 0 with CONT_ON_ERR set: ERR_LOG = RD_DECODE at slot 0, the channel stays RUNNING,
      no data read and no record 200 cycles after the error (before the retry interval);
      after the range is removed a doorbell fetches the descriptors again and they complete.
   :Assertions: ``ut_desc_fetch_chk.a_err_code`` (the code only).
   :Status: top level. ``desc_read_error_late`` (1): SLVERR on a later beat of the 2nd
      descriptor of a fetch of PREFETCH descriptors, then DECERR on the last descriptor of
      the next fetch: ERROR then STOPPED, ERR_LOG code and failing slot, IRQ_STATUS.ERR and
      the level line, FETCH_IDX back at the failing slot, no record and no data read for it
      and the descriptors after it; after the first case, RUN alone (no doorbell): the
      channel's first descriptor read is the failing slot, within 64 cycles of the end of the
      CTRL write, no slot before it is read again, and the failing slot and the ones after
      it complete with their records and bytes (model), FETCH_IDX and CPL_IDX at the end of
      the fetch, ERR_LOG.VALID clear; after the second case an abort and a new ring. Whether
      the descriptors before the failing one are recorded before STOPPED is logged, not
      required (the specification leaves the timing open). ``desc_rd_err_resume`` (1, both
      configurations): SLVERR and DECERR on slot 1, RUN alone after the error-halt, and with
      CONT_ON_ERR the retry at the interval, each completing slots 1 to 3 with no second
      doorbell (see its entry above); the retry's timing to the cycle is asserted by
      ``ut_desc_fetch_walk_chk``.

``ERR-11``
   :Item: A completion or MSI write error writes no record and sets GERR.CPL_WRITE or
      GERR.MSI_WRITE
   :Tests: ``cpl_write_errors`` (1): SLVERR and DECERR on record writes (single records and
      a whole batch) and on MSI writes of channel 0: one write burst per failing address (not
      repeated), GERR.CPL_WRITE or GERR.MSI_WRITE exactly, the level line follows GERR, the
      channel stays RUNNING with ERR_LOG empty, CPL_IDX counts the failed record as retired,
      a failing MSI leaves its record and IRQ_STATUS.CPL, the other records in order, and the
      channel's later descriptors complete (the failed record's memory content is not
      checked: the specification leaves it undefined). Not tested: write errors during a
      drain or an abort, EXOKAY on writes, a completion-ring wrap after a failed record.
   :Status: top level.

``ERR-12``
   :Item: Any error puts the channel into ERROR unless CONT_ON_ERR is set; the failing
      descriptor still gets its record; the first failure is kept in ERR_LOG
   :Tests: ``req_rderr_halt`` (1) (error-halt on a read error, ERR_LOG, IRQ_STATUS.ERR);
      ``error_resume`` (1) (error-halt on INTERNAL: the failing record, ERR_LOG, nothing
      after it accepted); ``desc_read_error`` (1) (error-halt on a descriptor read error,
      which has no record); ``mm2s_early_errors``, ``mm2s_read_errors``, ``chain_timeout``
      and ``desc_read_error`` case 2 (1) (CONT_ON_ERR, first failure kept, the channel goes
      on); the model makes the descriptors after an error-halt optional.
   :Assertions: ``ut_chan_ctl_chk.a_err_entry``.
   :Status: top level. Error-halt on RD_DECODE, DESC_FORMAT, CHAIN_TIMEOUT and CHAIN_LENGTH:
      ``err_halt_codes`` (1) (ERROR, STOPPED, ERR_LOG code and index, IRQ_STATUS.ERR, the line,
      nothing read after the prefix of records, resume). Write-side codes: error-halt and
      resume on a write response error in ``s2mm_berr`` (1) (WR-04).

Performance figures
-------------------

``PERF-01``
   :Item: Egress of 64 KiB transfers sustains one beat per cycle at 100-cycle read latency:
      the cycles from the first to the last egress beat exceed the beats by at most 2
   :Tests: ``perf_egress`` (1): ready sink, read latency 100, span checked in chiplet-io;
      link-bringup moves 8 KiB and logs the span. ``perf_egress_phases`` (1): the same at
      eight doorbell phases (every bank phase twice), span checked in each run.
   :Status: top level. README, measured results: ``perf_egress`` 1,024 beats in 1,024
      cycles (``make test``, revision 544ab7e); ``perf_egress_phases`` 1,024 beats in 1,024
      cycles at each of the eight phases (revision 0fd8341). Suite run of revision 8f5d8d1:
      chiplet-io 1,024 beats in 1,024 cycles; link-bringup, logged, 1,024 beats in 6,820
      cycles.

``PERF-02``
   :Item: Unaligned memory-to-memory copy sustains 0.9 read and 0.9 write beats per cycle at
      40-cycle latency
   :Tests: ``perf_copy`` (1): 40-cycle read and write latency, memory never stalling; read
      and write beats of the channel over the cycles from its first data-port AR to its last
      B, checked against 0.9 each in chiplet-io on two single copies (128 KiB + 29 bytes from
      lane 5 to lane 43; 96 KiB + 3 bytes from lane 61 to lane 2, the other rotation
      direction); sixteen back-to-back copies at random offsets are logged; each measurement
      also checks that exactly the source and destination words were read and written, the
      record's AWVALID after the last B and every destination byte and its guard bytes.
      ``perf_copy_stall`` (1): the same copies while the egress sink holds TREADY low and MM2S
      channels hold the egress pool (checked full when each copy starts and ends), no egress
      beat taken during the copies, the same 0.9 targets. link-bringup logs the figures.
   :Status: top level in chiplet-io. Figures of the suite run of revision 8f5d8d1 (the
      README's measured results, revision 544ab7e, give the same for ``perf_copy`` and
      ``perf_copy_stall``):
      ``perf_copy`` 0.946 read and 0.947 write beats per cycle (131,101 bytes, lane 5 to 43)
      and 0.932 and 0.932 (98,307 bytes, lane 61 to 2), sixteen descriptors back to back
      0.936 and 0.937; ``perf_copy_stall`` 0.946 and 0.946, 0.931 and 0.931. link-bringup,
      logged: ``perf_copy`` 0.162 and 0.162 (2 write bursts in flight and a 4-slot copy
      pool). Not measured: a copy at other latencies than 40 cycles, and with data-port
      stalls.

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
   :Tests: ``perf_lat_class`` (1): channel 0 in the latency class, every other channel keeps
      up to 60 one-burst packets posted at read latency 100; ten one-byte descriptors on
      channel 0, each measured from the last R beat of its fetch to its first data AR and
      checked against 8 in chiplet-io (logged in link-bringup). Each sample also fails unless
      the read side was saturated: half of the reads in flight (or of the bulk slots, if
      fewer) held by the other channels, or R beats in at least 75 % of the cycles.
      ``lat_class_lb`` (1): the same stimulus with the 8-cycle target enforced in both
      configurations (one read-engine entry is reserved for the latency class).
      ``lat_class_both`` (1): channel 0 in the latency class while the other channels
      saturate both directions of the data port (chiplet-io: five MM2S, five S2MM and five
      MM2MM channels; read latency 100, write latency 60; the test posts more background
      work before each sample and once in the 200-cycle gap after it, not while it waits
      for a sample's record: its top-up helper, called there with a period equal to its
      wait, returns without a top-up); a one-byte
      descriptor per sample, from the last R beat of its fetch to its first data AR, checked
      against 8 in every sample in chiplet-io; a sample counts as saturated when R beats and
      W beats each fill at least 75 % of its cycles (data port) and, in the RTL build, every
      bulk landing slot a bulk burst may take is taken (the egress and copy pools down to
      their head reserve, read from the engine's top-level status net; the gate-level build
      has no such net and decides on the port figures alone), and at least 10 saturated
      samples are required in chiplet-io. Every cycle the test measures is taken at the
      top-level ports. Write side: with AWREADY held low while bulk copy
      channels fill their share, a latency-class S2MM channel's one-burst slot completes;
      once AWREADY rises its AW must come after at most 1 other AW, the one already in the
      AW register (the latency-class AW queue is served ahead of the bulk AW queue:
      :doc:`units/wr`, AW queues and overtaking), and a bulk AW must follow it (chiplet-io).
      link-bringup logs both (one other
      channel cannot saturate both directions). Channel 0 joins the latency class during the
      run (QOS.LAT_CLASS written while it is stopped, then RUN): sample 0 is the first after
      the join and is checked against 8 like the others; the other channels' reads in flight
      at its descriptor's last beat are logged against RD_BURSTS - 1. Write-side latency of
      the class, under the same saturation with AWREADY always high (the cycles in which an
      earlier AW was presented and not accepted are logged, not subtracted; with AWREADY high
      they are 0): one-burst latency-class copies (one read burst and one write burst of
      BURST_BEATS beats each, checked at the port), last R beat of the read burst to AWVALID
      at most 16 cycles in every sample, taken until 8 of them are saturated (the criterion
      of the read side, status read at the last R beat; at most 24 samples; 8 saturated
      required), and 8 one-burst latency-class S2MM packets, TLAST handshake on the ingress
      port to AWVALID at most 8 cycles; worst and count logged, enforced in chiplet-io.
   :Status: top level in chiplet-io with both directions saturated (``lat_class_both``) and
      with the read direction saturated (``perf_lat_class``, ``lat_class_lb``). ``make test``
      on revision ``0fd8341`` (in ``.ci/run``; the README's measured results), chiplet-io
      ``lat_class_both`` passes: read side worst 4 cycles (10 saturated samples), the first
      sample after the join 4 cycles, latency-class copies worst 15 cycles (10 samples, 8
      saturated); S2MM packets worst 6 cycles (8 samples, the README's row of revision
      544ab7e); ``perf_lat_class`` worst 6 cycles (README, 544ab7e). The records below are of earlier revisions. On
      revision 8f5d8d1 (the suite run of the integrated copy path), chiplet-io:
      ``lat_class_both`` worst 5 cycles, 10 saturated samples of 16; at each arrival each pool's head-reserve slot and 3 to 4
      read-engine entries were still free (bulk bursts never take a pool's last slot, and 30
      bulk landing slots cannot fill 31 bulk read-engine entries), so that every read-engine
      entry is taken is not checked; the latency-class AW was granted at the next AW
      boundary after its slot completed (the fifth handshake after AWREADY rose, the four
      before it queued before its slot was complete). ``perf_lat_class`` worst 6 cycles. The
      saturation check of ``perf_lat_class`` accepts half of the reads in flight or R beats
      in 75 % of the cycles. On revision c33a001, before the read engine reserved an entry
      for the latency class: the saturation check passed in chiplet-io
      through the R beats (85 to 89 % of the cycles) with 12 of the 32 read bursts in flight
      held by the other channels; worst latency 4 cycles. In link-bringup (one other channel,
      RD_BURSTS 4, figure logged only) the samples where the other channel held all 4 reads
      took 31 to 44 cycles, a read round trip; ``lat_class_lb``, which fails above 8 cycles in
      link-bringup, was not run for this plan then (it passes in the suite run on the
      committed design).

      The write-side samples and the join sample, recorded with revision d33fdbc, on a
      design without the write-side latency class: chiplet-io ``lat_class_both`` failed: the one-burst copies took 158 to
      369 cycles from the last R beat to AWVALID (target 16); the S2MM packets took 6 cycles
      each (target 8, met on that design too, so this check does not separate the two
      designs); the read side passed (worst 4
      cycles, 10 saturated samples) and the join sample took 4 cycles with 24 reads of the
      other channels in flight. In chiplet-io the bulk bursts cannot hold all 31 read-engine
      entries outside the reserve (30 bulk landing slots), so the join sample is never
      taken there with every other entry held; link-bringup passes and logged the join
      sample with all 3 held (4 cycles), copies of 15 to 233 cycles and S2MM packets of 6.

      Recorded with revision 5beb1dc, on the design with the write-side latency class
      (latency-class AW queue served first) and bounded lending, with the AW order check at 1 AW before the latency-class
      AW, before the latency copy lane (``tb_top`` built with the suite's options, seed 1):
      chiplet-io ``lat_class_both`` failed on the latency-class copy samples only (116 to 479
      cycles from the last R beat to AWVALID, target 16); the read side passed (worst 6 cycles, 10 saturated samples,
      the join sample 6 cycles with 16 reads of the other channels in flight), the S2MM
      samples took at most 6 cycles, and the latency-class AW was handshake 2 after AWREADY
      rose (1 before it, the AW in the AW register), with 38 bulk AWs after it.
      link-bringup passes (handshake 2, logged).

``PERF-06``
   :Item: With batching off, the last egress beat or the last write response leads to the
      completion write within 3 cycles
   :Tests: ``perf_cpl`` (1): ten single descriptors and two chains; the gap of every record
      checked in chiplet-io, and the number of records measured. ``perf_s2mm`` (1): the last B
      of a descriptor to the AWVALID of its record with batching off, over two 64 KiB buffers
      and ten small ones, each checked against 3 in chiplet-io (worst 3 cycles measured).
   :Status: top level for egress and for the write response.

Registers
---------

``REG-01``
   :Item: ID and VERSION read their values
   :Tests: every top-level test (``init_global``).
   :Status: top level.

``REG-02``
   :Item: CAP0, CAP1 and CAP2 read the configuration
   :Tests: ``regs_access`` (1): the values of the register tables for each configuration; a
      write to them is ignored.
   :Status: top level.

``REG-03``
   :Item: PSLVERR for an unmapped offset, the page of an absent channel or PADDR[1:0] != 0; the
      write has no effect, the read returns 0
   :Tests: ``regs_access`` (1): unmapped global offsets, unmapped offsets of channel pages,
      the range above the channel pages, and (link-bringup) the pages of channels 2 and 15:
      each write and read completes with PSLVERR and the read returns 0; a write to BATCH
      with PADDR[1:0] = 2 leaves BATCH.SIZE unchanged, a read of ID + 1 returns 0. The bench's
      APB master fails any other access that gets PSLVERR.
   :Assertions: ``ut_apb_front_chk.a_pslverr_with_pready`` (protocol only).
   :Status: top level. That a write to an unmapped offset changes no register is checked for
      the misaligned BATCH write only.

``REG-04``
   :Item: RW fields are written byte by byte (PSTRB); unlisted bits read 0; RO ignores writes
   :Tests: ``regs_access`` (1): writes to ID, VERSION, CAP0 to CAP2, IRQ_SUMMARY, STATUS,
      FETCH_IDX, CPL_IDX, the counters and the RO fields of ERR_LOG leave them unchanged;
      ERR_LOG reads 0 after a write of ones to its other bits. ``regs_strobe`` (1): one PSTRB
      bit at a time on BATCH and RING_BASE_LO, only the strobed byte changes, bytes without
      a field read 0; BURST.MAX_RD_LOG2 clamp.
   :Status: top level for RO registers and fields and for PSTRB on BATCH and RING_BASE_LO.
      Not tested: PSTRB on the other RW registers, unlisted bits of the other RW registers.

``REG-05``
   :Item: RW1C bits (IRQ_STATUS, ERR_LOG.VALID, GERR); a bit set by hardware in the clearing
      cycle stays set
   :Tests: ``irq_coalesce`` (1): IRQ_STATUS.CPL and IRQ_SUMMARY read back after a write of 0
      (unchanged) and after a W1C write (cleared), the line falls; ``mm2s_irq`` (1).
      ``error_resume`` (1): ERR_LOG.VALID reads 0 after its W1C write and the resume; the
      line falls after IRQ_STATUS.ERR is cleared (also ``req_rderr_halt``).
      ``s2mm_tdest_range`` (1): GERR.IN_ROUTE set by a misrouted packet, cleared by a write
      of 1, set again by the next one.
   :Status: top level for IRQ_STATUS.CPL, IRQ_STATUS.ERR (through the line), ERR_LOG.VALID and
      GERR.IN_ROUTE. Not tested: GERR.CPL_WRITE and GERR.MSI_WRITE (no completion or MSI write
      error is injected), a bit set by hardware in the clearing cycle.

``REG-06``
   :Item: W1P bits: CTRL.DRAIN, CTRL.ABORT, GCTRL.CNT_CLEAR
   :Tests: DRAIN and ABORT in ``mm2s_drain`` (1) and the requirement test cases;
      ``regs_access`` (1): GCTRL.CNT_CLEAR reads 0 and clears CNT_DESC, CNT_BYTES and
      CNT_CHAIN_STALL, counting goes on after it.
   :Status: top level. CNT_CLEAR under traffic and on channels other than 0 is not tested.

``REG-07``
   :Item: DOORBELL: the cumulative PROD_COUNT modulo ``2**17``; every write is a doorbell
   :Tests: all tests (cumulative counts); ``mm2s_ring_wrap`` (1) (doorbells in batches);
      ``doorbell_no_work`` (1): a repeated count (three times) and a count behind the
      fetcher's give no fetch, read, record or beat, FETCH_IDX unchanged; a repeated count
      after an ownership miss re-arms the retry.
   :Status: top level; the modulo wrap is not tested.

``REG-08``
   :Item: FETCH_IDX and CPL_IDX; both return to 0 at the end of an abort
   :Tests: ``abort_and_restart`` in ``mm2s_drain``, ``mm2s_drain_offered``,
      ``desc_read_error`` and the ``req_*`` tests (1); ``desc_read_error`` (1) reads CPL_IDX
      = 1 after a descriptor read error; ``regs_access`` (1) (writes ignored).
   :Status: top level for the value after an abort and one running CPL_IDX; running values
      of FETCH_IDX are not read.

``REG-09``
   :Item: ERR_LOG keeps the first event until VALID is cleared; the completion writer wins a
      same-cycle tie; the log is kept across halts, drains and aborts
   :Tests: ``mm2s_early_errors``, ``mm2s_read_errors`` (1) (first event kept while later errors
      occur); the code and ring index of each error kind in ``req_rderr_halt``,
      ``error_resume``, ``desc_read_error`` and ``chain_timeout`` (1).
   :Status: top level for the first event; the tie and the keeping across an abort not tested.

``REG-10``
   :Item: IRQ_CTRL, MSI_ADDR, MSI_DATA, IRQ_STATUS, IRQ_SUMMARY and GCTRL.LEVEL_IRQ_EN; the
      level line two core cycles after its cause
   :Tests: ``mm2s_irq``, ``irq_coalesce`` (1).
   :Status: top level; the line timing is not measured and LEVEL_IRQ_EN = 0 not tested.

``REG-11``
   :Item: Counters CNT_DESC, CNT_BYTES, CNT_DROPS, CNT_OWN_MISS, CNT_CHAIN_STALL
   :Tests: ``regs_access`` (1): CNT_DESC and CNT_BYTES_LO/HI of channel 0 equal the records and
      the sum of their BYTES (the model's), channel 1 counts nothing, and they count again
      after CNT_CLEAR; ``chain_timeout`` (1): CNT_CHAIN_STALL counts one stall and stays at 1;
      ``mm2s_doorbell_early`` (1) reads CNT_OWN_MISS (at least 2).
      ``s2mm_drop`` (1) and ``s2mm_drain`` (1) compare CNT_DROPS with the model's count of
      dropped beats.
   :Status: top level for CNT_DESC, CNT_BYTES, CNT_CHAIN_STALL; CNT_OWN_MISS a lower bound
      only; CNT_DROPS: every beat of a dropped packet counted, nothing counted for a packet
      that began in a buffer or with drop mode off (``s2mm_drop``, WR-03); ``s2mm_drain``
      checks that the beats the drain discards are not counted.

``REG-12``
   :Item: BURST (MAX_RD_LOG2, MAX_WR_LOG2), a larger value stores log2(BURST_BEATS)
   :Tests: ``qos_share`` (1) writes MAX_RD_LOG2 = 0 and then the maximum (INV-03);
      ``burst_limits`` (1-3) MAX_RD_LOG2 = 1 and 2; ``regs_strobe`` (1) writes MAX_RD_LOG2 = 3,
      which stores log2(BURST_BEATS) in link-bringup. ``s2mm_qos`` (1) writes MAX_WR_LOG2 =
      1 and then 2, with the model planning the write bursts with the limit and the memory
      model checking every write burst's length against it (INV-03).
   :Status: top level for MAX_RD_LOG2 (limits of 1, 2 and 4 beats; the clamp in link-bringup
      only, where it can be exceeded) and for MAX_WR_LOG2 = 1 and 2 (limits of 2 and 4 beats;
      4 beats is the full length in link-bringup). Not tested: MAX_WR_LOG2 = 0 and the clamp
      of MAX_WR_LOG2.

``REG-13``
   :Item: RING_SIZE stores at most 16; a CTRL.DIR write of 3 is ignored; BATCH.SIZE above 8
      stores 8
   :Tests: none (``cpl_batching`` writes BATCH.SIZE 8 and reads it back).
   :Status: not tested.

``REG-14``
   :Item: POLL_INTERVAL and CHAIN_TIMEOUT in units of 16 core cycles, 0 turns them off
   :Tests: ``mm2s_doorbell_early`` (1) (POLL_INTERVAL); ``chain_timeout`` (1) (CHAIN_TIMEOUT 8:
      the chain is broken between 7 ticks and 9 ticks plus 200 cycles after the doorbell).
   :Status: top level; the poll interval is not measured, and the CHAIN_TIMEOUT bound is
      loose at its upper end.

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
      work completes, STOPPED after the last record; the descriptors left in the prefetch
      store are not read and get no record while the channel is stopped, and RUN resumes at
      the next of them. ``mm2s_drain`` (1): a descriptor posted while the channel is
      stopped after a drain.
   :Status: top level.

``MM-12``
   :Item: test_drain (TC-MM-12)
   :Tests: ``mm2s_drain`` (1) (drain with the sink stalled, drain before any descriptor);
      ``mm2s_reset_traffic`` (1-3) for the reset during a packet.
   :Status: top level.

``MM-13``
   :Item: test_ecc (TC-MM-13)
   :Tests: ``ecc_rd`` (1), ``ecc_wr`` (1), ``ecc_random`` (1-3), ``ecc_fatal``,
      ``ecc_every``, ``ecc_saturate``, ``ecc_cpl_crc``, ``ecc_cpl_poison``,
      ``ecc_wr_poison`` (1) (FEA-34).
   :Status: top level (statuses of the runs: README, known issues).

``MM-14``
   :Item: test_long_transfer (TC-MM-14)
   :Tests: ``long_backpressure`` (1-3): one 64 KiB unaligned descriptor under random sink
      backpressure (TREADY in 50 % of the cycles, held low for up to 300 cycles) and a
      stalling data port with a second channel's traffic: every byte, 65536 / DATA_BYTES
      beats, one record. ``perf_egress`` moves 64 KiB without backpressure.
   :Status: top level.

``MM-15``
   :Item: test_error_codes (TC-MM-15)
   :Tests: ``mm2s_read_errors`` (1): SLVERR only, DECERR only, EXOKAY only, SLVERR before
      DECERR, DECERR before SLVERR; ``cov_resp_pos`` (1): each code at every beat position.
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
      ``mm2s_drain``, ``mm2s_drain_open``, ``mm2s_drain_offered`` (1), where this engine
      closes the packet with a null beat instead of sending no further beat. RUN rising again
      continues at the next descriptor with a new packet (``req_halt_gather``,
      ``req_rderr_halt``).
      ``halt_held_bytes`` (1): lengths that leave 1, B - 1 and B bytes for the next beat at
      the halt, the closing beat held off 600 cycles by the sink without STOPPED.
      ``halt_drain`` (1): DRAIN while a halt's closing beat is offered (the beat closes the
      packet, no null beat); RUN = 0 and DRAIN in one CTRL write (one null beat, no closing
      beat).
   :Status: top level for these cases.

``MM-19``
   :Item: test_keyhole (TC-MM-19)
   :Tests: ``mm2s_keyhole`` (1) (INV-04).
   :Status: top level.

``MM-20``
   :Item: test_join_halt_sweep (TC-MM-20)
   :Tests: ``req_halt_gather`` (1) puts the halt at the data AR of descriptor 0, 1 and 2 of a
      chain (chiplet-io; descriptor 0 only in link-bringup) and fails unless each halt fell
      between that descriptor's acceptance and its first data: three positions, not every
      cycle from 0 to 8 after the acceptance of the second descriptor; a last descriptor
      without EOP is not run.
   :Status: top level, coarse.

Negative tests of its Section 5: read error responses (MM-09), each response code and the
first error (MM-15), a packet left open by a halt, an error or a drain (MM-18), a halt between
acceptance and the stream (TC-01, MM-20), beyond the top and zero length (MM-10), a drain
while entries without a read wait (TC-02), descriptors while halted or draining (MM-11,
MM-12), reset during a packet (MM-12), ECC errors (FEA-34).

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
3, 4       EOP descriptor withheld, published later              ``mm2s_doorbell_early``
                                                                 (within the timeout),
                                                                 ``chain_timeout`` (past it,
                                                                 CNT_CHAIN_STALL read); top
                                                                 level
5          descriptor not owned is not consumed                  ``mm2s_doorbell_early``;
                                                                 top level
6          chain over the prefetch depth                         ``chain_length``; top level
7          fetch at the ring end is shortened                    ``mm2s_ring_wrap``,
                                                                 ``a_ar_ring_end``; top level
8, 39      doorbell during a fetch is not lost (cumulative)      ``mm2s_ring_wrap``,
                                                                 ``mm2s_random``; top level
                                                                 (not timed on purpose)
9          descriptor fetch with a bus error                     ``desc_read_error``; top
                                                                 level (ERR-10)
14, 15     read data out of order across channels                ``mm2s_backpressure``,
                                                                 ``mm2s_random``; top level
16         read error inside a chain                             ``mm2s_random``,
                                                                 ``req_rderr_halt``; top
                                                                 level
17         buffer full during a gather                           ``req_sink_stall``; top level
18         zero-length buffer                                    ``mm2s_early_errors``; top
                                                                 level (INTERNAL record)
19         chain total over the limit                            ``early_codes`` (byte count
                                                                 over ``2**48 - 1``:
                                                                 DESC_FORMAT); top level
32, 33     doorbell for one and for many descriptors             ``perf_doorbell``,
                                                                 ``mm2s_unaligned``; top level
34         doorbell without new work                             ``doorbell_no_work``; top
                                                                 level
35 to 38   polling: empty ring, backstop for a missing doorbell  backstop: top level
                                                                 (``mm2s_doorbell_early``);
                                                                 empty polls not tested
40         doorbell count wrapping                               not tested (REG-07)
41, 48     completion only after the data has left               every test (INV-08); top
                                                                 level
43 to 46   batched write-back, flush at ring end and by timeout  ``cpl_batching``; top level
                                                                 for full batches and the
                                                                 timeout; ring end not
                                                                 tested (FEA-21)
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

The test runner builds without ``--coverage-user``, so ``make test`` does not measure these
cover points; ``make coverage`` does (:doc:`coverage`), over every run of ``tests.list`` and
of every ``tests_*.list`` in both configurations, with the covergroups of the write side, the
copy path, the fill descriptors, the rate regulators, the channel groups and the copy lanes
(their sections here and :doc:`coverage`). ``make coverage`` in ``.ci/run`` on revision
0fd8341: covergroup bins hit, chiplet-io 870 of 870, link-bringup 650 of 650 (the bins
excluded in ``dv/coverage/exclusions.list`` left out, each with its reason), RTL lines 99.9 %
and 99.9 %, branches 96.9 % and 98.7 %: every target met. The first recorded run (revision
c930095, ``tests.list`` only, before the write side) gave 388 of 388 and 228 of 228.
``cp_early`` has no bins for CHAIN_TIMEOUT or CHAIN_LENGTH, and no covergroup samples the
channel states, the control commands, the priorities, the read side's latency class or the
interrupt paths. The unit checkers have no cover properties.

Sign-off flows
--------------

=============================  ===============================================================
Flow                           Status in this release
=============================  ===============================================================
lint, test, elab               make targets, run by CI
coverage (90 % of lines and    ``make coverage`` (``scripts/coverage.py``: builds with
branches, the cover points)    ``--coverage-line --coverage-user``, every run of
                               ``tests.list`` and ``tests_*.list``, exclusions with reasons
                               in ``dv/coverage/exclusions.list``), run by CI. ``make
                               coverage`` in ``.ci/run`` on revision 0fd8341
                               (:doc:`coverage`): lines 99.9 % (chiplet-io) and 99.9 %
                               (link-bringup), branches 96.9 % and 98.7 %, bins 870 of 870
                               and 650 of 650: target met.
formal                         ``make formal`` (``scripts/formal.py``), run by CI: the
                               harnesses of ``dv/formal`` (``ut_fifo``, ``ut_reg_slice``,
                               ``ut_rr_arb``, ``ut_cdc_handshake``, ``ut_sched``,
                               ``ut_sched_wr``, ``ut_sched_rate``, ``ut_lbuf_pool``,
                               ``ut_ingress``, ``ut_wr_issue``, ``ut_wr_btrack``,
                               ``ut_wr_buf``, ``ut_ecc``, ``ut_crc32c``; proofs, bounded
                               checks and covers, :doc:`formal` says which), each block also
                               run on deliberately broken copies. ``make formal`` in
                               ``.ci/run`` on revision 0fd8341: 238 passed, 0 failed (77
                               tasks and 161 bug runs by the script's table). The bound
                               checkers, which run in every top-level test, hold the
                               properties as concurrent SVA where that page names one.
mutants (30 one-line faults)   ``make mutants`` (``scripts/mutants.py``, list
                               ``dv/mutants/mutants.list``, :doc:`mutants`): 30 lines drawn
                               once with shuf across every unit of revision 7a36fd9 (15
                               control, 15 datapath), run in link-bringup: 27 killed (three
                               by tests written for them: ``stop_cpl_writes``,
                               ``regs_counters_apart``, ``regs_page_alias``), 2 proved
                               equivalent by miters (``make mutants-eqv``), 1 waived (one
                               bench build per fault, 8 to 80 minutes each on the shared
                               machine). Not in CI. The
                               hand-picked faults of :doc:`dv_faults` are a separate table.
gate-level test (synthesized   ``make gate`` (``scripts/gate.py sim``, :doc:`synthesis`, section
link-bringup netlist)          Gate-level and X-start): ``tb_top`` with its bound port checkers
                               and test ``mixed3_random`` (seed 1) on the netlist in
                               Verilator, the flow's combinational cell models and
                               ``dv/gate/cells`` for the two flop cells. Recorded run (netlist of
                               ``96754e5``): PASS, the same traffic to the cycle as the RTL
                               run; build 25 minutes, run 13 s. A copy of the netlist with a
                               planted fault (``m_wdata[5]`` takes bit 6's D) fails at the
                               memory scoreboard. Netlist of ``10eeed5``: ``mixed3_random``
                               and ``lat_class_both`` seed 1 PASS (copy worst 15 cycles over
                               24 samples, logged); build 26 minutes. Not in CI.
start from X (synthesized      ``make xstart`` (``dv/gate/tb_xstart.sv`` in Icarus Verilog,
link-bringup netlist)          every cell model of the flow): fails on any X or Z of the 17
                               valid, ready, irq, irq_grp and PSLVERR output bits at every
                               falling edge of either clock from the reset assertion on, on a
                               wrong APB read after reset, and when no checked output is X
                               before reset. Recorded run (netlist of ``10eeed5``): PASS, 425
                               samples of the 17, no X (on ``96754e5``, before ``irq_grp``: 425
                               of 15, no X; a copy of the bench without the reset assertion
                               failed, 16,357 X samples). Not in CI.
=============================  ===============================================================

Gaps
----

Items with no test, or a weaker one than the requirement asks, one line each:

- Priorities and weighted round-robin: ``qos_levels`` (1) uses all four levels (shares
  6/6/6/0 of 18 ARs in chiplet-io, level 0 starved under three saturating levels) and
  weights 4/2/1 inside a level (16/8/4 of 28), within a tolerance of 2 ARs per channel; in
  link-bringup only two channels exist (levels 3 and 0 give equal shares there, as the
  scheduler's pipeline mask decides; weights 4 and 1 only). In the level phase the second
  granted channel (chiplet-io channel 1, link-bringup channel 1) is MM2MM, so that no
  channel waits in the window behind the egress order's head packet for landing slots (the
  slots of a packet behind the head stay held until the head packet ends; MM2S channels
  behind it may hold at most 27 slots in chiplet-io and 12 in link-bringup with lending
  bounded): the shares are measured where the scheduler, not the slots, is the limit, and
  the priority order of MM2S and MM2MM channels is the same rule. Strict priority where
  resources bind is shown by ``qos_share`` only.
- PERF-05: ``lat_class_both`` measures the latency class with both directions saturated
  (chiplet-io worst 4 cycles, ``make test`` on revision 0fd8341); a sample counts as
  saturated on the landing slots and the R and W beats, not on the read-engine entries:
  that every read-engine entry is taken is not checked, and cannot be in chiplet-io (30
  bulk landing slots cannot fill 31 bulk read-engine entries; 3 to 4 were free at each
  arrival on revision 8f5d8d1). The background is not topped up while a sample's record
  is awaited (PERF-05, Tests). link-bringup logs it with one other channel.
- Latency-class reserved landing slots: unit only. The head reserve under several bulk
  packets: at top level only in ``perf_copy_stall``, where the test checks that everything
  completes and the checkers check the reservation rule.
- Batch cuts: ``batch_cuts`` (1) runs BATCH.SIZE 2 to 7 with cuts at the completion ring's
  end and at a 4 KB boundary and timeout bursts, against a burst list computed in the test;
  channel 0 only, the sink always ready, no descriptor-port stalls.
- QOS and DIR shadowing while running: ``qos_levels`` (1) writes WEIGHT and DIR while the
  channel is RUNNING but has no traffic (channel 0 MM2MM, channel 1 MM2S, whose DIR is
  written), and shows the old weights in use until a halt to
  STOPPED and a restart, and DIR without effect; a design that loaded the copies whenever a
  channel is idle, not only when STOPPED, would pass; a PRIO change and the DIR copy loading
  at STOPPED are not shown.
- Register rules: PSTRB beyond BATCH and RING_BASE_LO, clamps of RING_SIZE, DIR, BATCH.SIZE,
  CTRL precedence: not tested.
- LEVEL_IRQ_EN = 0, RW1C set in its clearing cycle, ERR_LOG tie and across abort: not tested.
- PROD_COUNT wrap at ``2**17``: not tested (``2**17`` descriptors would have to complete,
  beyond the run time the suite allows); a doorbell without new work is tested
  (``doorbell_no_work``).
- QOS.WR_CREDITS: ``s2mm_qos`` runs credits of 1 and 2 (the other S2MM tests run the
  driver's default, WBUF_SLOTS - 1) and checks them from the data port only to within the
  W output stage: it allows a channel its credit plus 3 bursts between AW and the last W
  beat, so a channel that exceeds its credit by up to 3 bursts passes that check (the unit
  checker ``ut_wr_buf_chk.a_credit``, bound in every run, compares the slots a channel
  holds with its credit inside the design). A credit field written 0 (stored as 1):
  ``s2mm_credit_zero`` (read-back, RD_CREDITS 0 on MM2S and WR_CREDITS 0 on S2MM beside a
  default channel; passes in both configurations on revision ``44d7fef``). Not tested: credits changed
  between transfers. BURST.MAX_WR_LOG2 = 0 (one-beat write bursts) and its clamp run in
  ``cov_wr_limits`` (INV-03).
- Out-of-order B across IDs in link-bringup: not checked (its ``mixed_random`` has one
  S2MM channel beside the MM2S one).
- The latency class beside saturated write traffic: ``lat_class_both`` checks the
  latency-class AW order (next AW boundary after its slot completed) in chiplet-io only;
  whether the write engine's latency reserve held a bulk burst back is not measured.
  WR_DECODE combined with other early failures: not tested.
- MM2MM error order within one read burst: ``mm2mm_err_order_tight`` and
  ``mm2mm_err_order_random`` (1-3) pass in both configurations with the read code carried
  per read beat to its first byte (CP-03).
- Lending of the copy pool (no channel MM2MM): ``lbuf_lend_drains`` and
  ``lbuf_lend_switch`` (CP-07) pass in both configurations on the design with bounded
  lending; the order caps at their limit are not reached by a test (CP-07).
- MM2MM throughput (PERF-02) is measured at 40-cycle latency without data-port stalls only;
  copies under random stalls (``mixed3_random``) are checked for data and records, not
  throughput. Keyhole and error cases of copies are in the directed tests only, not in
  ``mixed3_random``.
- Halt with a packet's closing beat cut at every cycle after an acceptance (TC-MM-20 sweep):
  three positions in ``req_halt_gather``, not a cycle sweep.
- No assertion that a chain is released only with its EOP descriptor in the store.
- Mutants: one of the 30 faults of the table is waived as equivalent by argument, not
  proved (:doc:`mutants`, Survivors).
- Channel groups (FEA-35, GRP-01 to GRP-07): ``grp_smoke`` and the five group tests of
  ``dv/tests/tests_featdv.list`` (``grp_isolation``, ``grp_traffic``, ``grp_irq``,
  ``grp_errlog``, ``grp_reassign``). Not tested: reassignment while HALTING, DRAINING or
  ABORTING, a descriptor-read error into a group error log, a same-cycle tie of the two
  event sources of a group error log.
- Channel groups: the physical function's ``irq`` and the group's line both follow a
  channel's IRQ_STATUS and IRQ_EN; no register keeps a group channel's interrupt off the
  physical function's line other than GCTRL.LEVEL_IRQ_EN for every channel.
- Latency-class copy, read side: ``lat_copy_preempt`` enforces 8 cycles from a
  latency-class copy descriptor's last R beat to its data AR in both configurations beside
  one 64 KiB bulk copy channel (LCP-02); a copy pool held by several bulk copy channels is
  not tried.
- The preemption cover points (``cg_lane_pre``, LCP-05): hit in ``make coverage`` on
  revision 0fd8341 (no count per bin recorded); the packer, writer and write-buffer points
  show both lanes' beats at the sibling units of the two lanes in
  one cycle (separate by construction), not a shared resource. No assertion counts end to
  end the bulk bursts a latency-class copy beat waits behind across the stages (LCP-06:
  per-stage properties). The AW-arbiter point is hit once per chiplet-io run of
  ``lat_copy_stages``: no stimulus holds AWREADY low while the bulk lane's slots complete.

Write side (S2MM)
-----------------

Tests of the write side, listed in ``dv/tests/tests_wr.list`` (both configurations; the
random ones, marked 1-3, on seeds 1 to 3). They are written from the specification (:doc:`units/wr`,
the write side of :doc:`interfaces`, the ingress port of :doc:`units/stream`, :doc:`formats`,
:doc:`registers`). The ingress port, the write-side address generator and the write engine are
in ``ut_dma_top``, so every test below runs on the engine. ``dv/known_issues.list`` lists
none of these tests.

The statuses below follow the test bodies. The MM2MM direction has its own section
(Memory-to-memory copy (MM2MM)) below.

Bench parts of the write side:

- Reference model (``ut_model``): per S2MM descriptor the write burst plan (rows of the 3-D
  destination with signed strides split at 4 KB and burst-limit boundaries and at row ends; a
  keyhole destination as FIXED bursts at its word address); the ingress packets of the channel
  turned into the beats the ingress port hands on (count = leading TKEEP ones, keep_err); the
  bytes placed in ring order (a packet that ends first ends its buffer with the bytes received
  and EOP = 1, trimming the burst; a buffer that fills first ends with EOP = 0; an empty last
  beat ends the buffer in progress); the code of the first failing burst in address-walk order
  (keep_err: STREAM_FORMAT; the data port's error ranges: DECERR WR_DECODE, SLVERR or EXOKAY
  WR_SLAVE); early codes with no bytes and no bus access; drop mode (whole packets whose
  first beat finds no buffer, CNT_DROPS; a packet begun in a buffer is never cut, its rest
  waits for the next buffer); misrouted packets (GERR.IN_ROUTE); halt (buffers without bytes
  may end with 0 bytes and EOP = 0); the write burst limit and AXI_ATTR as the driver writes
  them.
- Memory scoreboard (``ut_mem_sb``): every data-port write burst against the oldest expected
  burst of its AWID: AWADDR, AWLEN, FIXED or INCR, AWSIZE, AWCACHE/AWPROT/AWQOS, each beat's
  WSTRB exactly the burst's bytes (so no byte outside a destination is written) and each
  strobed byte; its B retires it in order per ID and marks its descriptor answered; at the end
  no required burst is missing and the memory holds the bytes of committed bursts while failed
  ones (SLVERR, DECERR) left theirs unchanged.
- Completion scoreboard: an S2MM record only after the B of its descriptor's last burst, AWVALID
  in a later cycle (the cycles are kept for ``perf_s2mm``).
- Ingress source (``ut_axis_source``, ``ut_axis_pkt``): per-packet TDEST, empty last beat, one
  beat with another TKEEP (holes, short beats), a pause before a chosen beat, gaps; beats off the
  packed form are announced to the bound ingress checker (``ut_dv_axis_chk`` with
  ``SRC_TOKENS``), which holds every other beat to the stream rules.
- Bound data-port checker (``ut_dv_axi_chk`` with ``WSTRB_RULES``): WSTRB of each beat against
  its AW (a strobe on every beat; INCR contiguous from AWADDR, middle beats full; FIXED from lane
  0, full but the last), besides the existing AW/W hold, WVALID inside a burst, WLAST, 4 KB,
  FIXED at a word address, burst length and write bursts in flight (WR_BURSTS).
- Cover points: ``cg_wburst`` (FIXED, trimmed, first lane, beats, response), ``cg_wdesc`` (EOP,
  no byte, code by failing-burst position), ``cg_in_beat`` (beat kinds), ``cg_in_drop``,
  ``cg_in_route``.

=========================  =====  =========  ==================================================
Test                       Seeds  Watchdog   Stimulus and checks beyond the scoreboards
=========================  =====  =========  ==================================================
``selftest_s2mm``          1      20,000     engine in reset: ingress beat decoding, the burst
                                             plan, packet ends, codes, drops and routing of
                                             the model against cases worked out by hand; each
                                             memory and completion scoreboard check fires once
``s2mm_aligned``           1      200,000    aligned buffers of a beat, a burst, three bursts
                                             and 4 KB on two channels, exact packets
``s2mm_unaligned``         1      300,000    buffers starting on lanes 1, W/2, W-1 and a random
                                             one, lengths ending on every kind of lane
``s2mm_4k``                1      300,000    buffers across 4 KB boundaries; three pages
``s2mm_3d``                1-3    400,000    3-D buffers, negative and positive strides, random
                                             shapes; packets ending inside rows and spanning
                                             buffers
``s2mm_keyhole``           1      300,000    keyhole destinations into FIFO windows (word and
                                             unaligned addresses, next to 4 KB), FIXED bursts
``s2mm_multi_desc``        1      300,000    a packet over four buffers (EOP 0, 0, 0, 1); beat-
                                             aligned buffer ends; a chain of small buffers
``s2mm_short_pkt``         1      300,000    packets of 1 byte to 3.5 bursts into 4-burst
                                             buffers: bytes received, EOP 1, trimmed burst
``s2mm_drop``              1      200,000    drop mode: a packet with no buffer dropped whole,
                                             also when a buffer is posted mid-packet (that
                                             buffer takes the next packet); a packet longer
                                             than its buffer not cut: its rest waits (TREADY
                                             low, at most 2 beats past the buffer taken),
                                             also from inside its first beat, and ends the
                                             next buffer (EOP 1); CNT_DROPS; drop mode
                                             off: the packet waits
``s2mm_tdest_range``       1      200,000    TDEST beyond the channels (link-bringup), MM2S,
                                             stopped and MM2MM channels: discarded, GERR.IN_ROUTE
                                             set and cleared; the S2MM packets around them land
``s2mm_no_desc_stall``     1      200,000    a channel with no buffer: at most two beats taken,
                                             TREADY low; a buffer posted: the packet lands
``s2mm_wbuf_full``         1-3    600,000    AW/W stalls, long B latency with gaps: TREADY falls,
                                             data intact, at most WR_BURSTS in flight
``s2mm_berr``              1      400,000    SLVERR, DECERR, EXOKAY at the first, a middle and
                                             the last burst; two failing bursts; a trimmed and a
                                             keyhole failing burst; ERR_LOG; error-halt and
                                             resume without CONT_ON_ERR
``s2mm_early_err``         1      200,000    zero X/Y/Z, destination beyond the top, below 0 by
                                             a negative stride, keyhole beyond the space: no
                                             bytes, no bursts
``s2mm_keep``              1      200,000    TKEEP holes (middle, last), short beat, zero beat
                                             before TLAST: STREAM_FORMAT; empty last beats
``s2mm_halt``              1      300,000    halt in mid-packet: the buffer completes at TLAST;
                                             empty buffers 0 bytes EOP 0 or unaccepted; a packet
                                             to the stopped channel waits; resume
``s2mm_drain``             1      300,000    drain in mid-packet: rest discarded to TLAST, no
                                             record, bursts on the bus finish; abort, next
                                             transfer complete
``s2mm_abort``             1      300,000    abort in mid-packet beside an MM2S channel; ring
                                             indexes 0; abort of an idle channel with buffers
``s2mm_reset``             1-3    500,000    core reset under S2MM traffic on every channel,
                                             twice; new traffic complete
``mixed_random``           1-3    800,000    random MM2S and S2MM on all channels, AW/W/B
                                             stalls, write latency drawn again every cycle;
                                             out-of-order B across IDs checked to occur where
                                             two channels are S2MM (chiplet-io): a directed B
                                             overtake between two channels, then at least one
                                             more in the random traffic
``perf_s2mm``              1      400,000    64 KiB at write latency 100, aligned and unaligned:
                                             first to last ingress beat at most beats + 2; last
                                             B to record AWVALID at most 3 cycles
``s2mm_qos``               1      400,000    AXI_ATTR of two channels set to distinct values
                                             (AWCACHE, AWPROT, AWQOS of every burst);
                                             BURST.MAX_WR_LOG2 1, then 2 (burst length checked
                                             by the memory model); QOS.WR_CREDITS 1 and 2 with
                                             AW, W stalls: per channel at most its credit + 3
                                             bursts between AW and the last W beat
``s2mm_credit_zero``       1      400,000    QOS credit fields written 0 read back 1 (model's
                                             read-back); MM2S with RD_CREDITS 0 beside a
                                             default channel (at most one read in flight);
                                             S2MM with WR_CREDITS 0 beside a default channel,
                                             packets interleaved; all complete
=========================  =====  =========  ==================================================

``WR-01``
   :Item: S2MM bytes land at their destination (1-D, unaligned heads and tails, 4 KB, 3-D with
      signed strides, keyhole FIXED from lane 0), nothing else is written
   :Tests: ``s2mm_aligned``, ``s2mm_unaligned``, ``s2mm_4k``, ``s2mm_3d`` (1-3),
      ``s2mm_keyhole``, ``mixed_random`` (1-3); ``s2mm_qos`` (unaligned buffers of several
      bursts at write burst limits of 2 and 4 beats, BURST.MAX_WR_LOG2 = 1 and 2, the memory
      model's maximum write burst length set to the limit).
   :Assertions: ``ut_dv_axi_chk`` (data) WSTRB rules, ``a_aw_4k``, ``a_aw_fixed``, ``a_aw_len``;
      ``ut_wr_issue_chk.a_aw_4k``, ``a_aw_fixed_aligned``, ``a_aw_fields``.
   :Status: top level (every write burst against the model's plan, WSTRB and bytes by
      ``ut_mem_sb``, the memory image at the end), at the full burst length and at limits of
      2 and 4 beats (``s2mm_qos``; 4 beats is the full length in link-bringup). Not run: a
      write limit of one beat (MAX_WR_LOG2 = 0).

``WR-02``
   :Item: Packet ends: EOP = 1 with the bytes received when the packet ends in the buffer (burst
      trimmed), EOP = 0 when the buffer fills first and the packet continues; empty last beat
   :Tests: ``s2mm_short_pkt``, ``s2mm_multi_desc``, ``s2mm_keep``.
   :Status: top level.

``WR-03``
   :Item: Ingress routing: TDEST beyond the channels or a channel that is not S2MM discarded
      whole, GERR.IN_ROUTE; a channel without a buffer stalls only while its beat waits; drop
      mode drops and counts (CNT_DROPS)
   :Tests: ``s2mm_tdest_range``, ``s2mm_no_desc_stall``, ``s2mm_drop``.
   :Assertions: ``ut_ingress_chk.a_route_discard``, ``a_route_pulse``, ``a_drop_onehot``,
      ``a_drop_not_bad``, ``a_no_loss``.
   :Status: top level for routing (GERR.IN_ROUTE), the stall of a channel without a buffer,
      and drop mode with CNT_DROPS (``s2mm_drop``): a packet whose first beat finds no
      buffer is dropped whole (the model's count checked against the packet's beats, no
      write burst, no record, CNT_DROPS equal to the model's count), also when a buffer is
      posted while its rest is held back (that buffer takes the next packet); a packet that
      began in a buffer is never cut: when the buffer fills (also inside the packet's first
      beat) the rest waits with TREADY low, at most the port's two registers taken beyond the
      buffer, nothing dropped, and lands in the next buffer posted with EOP = 1; with drop
      mode off a packet without a buffer waits.

``WR-04``
   :Item: Write-side error codes: first failing burst (WR_DECODE, WR_SLAVE), STREAM_FORMAT,
      early INTERNAL and WR_DECODE with no bus access
   :Tests: ``s2mm_berr``, ``s2mm_keep``, ``s2mm_early_err``.
   :Status: top level.

``WR-05``
   :Item: Write buffer backpressure, at most WR_BURSTS bursts between AW and B, WVALID never
      dropping inside a burst, out-of-order B across IDs
   :Tests: ``s2mm_wbuf_full`` (1-3), ``mixed_random`` (1-3); ``s2mm_qos`` (per-channel
      write credits, QOS.WR_CREDITS).
   :Assertions: ``ut_dv_axi_chk.a_wr_inflight``, ``a_wvalid_in_burst``;
      ``ut_wr_issue_chk.a_w_no_gap``; ``ut_wr_eng_chk.a_bursts_on_bus``;
      ``ut_wr_buf_chk.a_credit``.
   :Status: top level for backpressure, WR_BURSTS and W without gaps. Out-of-order B across
      IDs: ``mixed_random`` checks it in chiplet-io, where two or more channels are S2MM: a
      directed opening (a burst of one channel under a long write latency, then, once its
      data is in, one of a second channel under a short one) must have the second's B back
      while the first's waits, counted once out of AW order by ``ut_mem_sb``; then, with the
      write latency drawn again every cycle, at least one more B out of AW order in the
      random traffic. In link-bringup (one S2MM channel) it is not checked;
      ``s2mm_wbuf_full`` returns B out of order across IDs without checking that it
      happened. Write credits: ``s2mm_qos`` runs credits of 1 and 2 on two channels with AW
      and W stalls and checks from the data port that a channel never has more bursts
      between AW and its last W beat than its credit plus 3 (a slot is held until its last
      beat is read for W, and the W output register and queue hold at most 3 read beats:
      :doc:`units/wr`, section "AW and W issue"). The check allows that margin, so an excess
      of up to 3 bursts over the credit is not seen there (``ut_wr_buf_chk.a_credit``
      compares the slots held with the credit inside the design). A credit of 0:
      ``s2mm_credit_zero`` (1): a credit field written 0 reads back 1, the MM2S channel with
      RD_CREDITS 0 and the S2MM channel with WR_CREDITS 0 complete beside a default channel;
      passes in both configurations on revision ``44d7fef``.

``WR-06``
   :Item: Halt, drain, abort and reset on the write side
   :Tests: ``s2mm_halt``, ``s2mm_drain``, ``s2mm_abort``, ``s2mm_reset`` (1-3).
   :Status: top level. Halt (``s2mm_halt``): halted in mid-packet, the buffer in progress
      completes at the packet's TLAST (all bytes, EOP = 1, written before STOPPED); a buffer
      accepted without bytes ends with 0 bytes and EOP = 0 or stays unaccepted; a packet
      sent to the stopped channel waits at the port (at most two beats taken, TREADY low)
      and lands in the next buffer after RUN = 1; a halt with no packet in progress ends the
      accepted buffer at once with 0 bytes and EOP = 0 or leaves it unaccepted.

``WR-07``
   :Item: S2MM throughput (one ingress beat per cycle) and last B to record AWVALID (3 cycles)
   :Tests: ``perf_s2mm`` (target enforced in chiplet-io, logged in link-bringup).
   :Status: top level in chiplet-io. Recorded figures (project overview, "Measured
      results"): 1,024 beats in 1,024 cycles from the first to the last ingress beat, worst
      last B to record AWVALID 3 cycles. In link-bringup, with 2 write bursts in flight, the
      figures are logged only.

Memory-to-memory copy (MM2MM)
-----------------------------

Tests of the copy direction, listed in ``dv/tests/tests_cp.list`` (both configurations;
``mm2mm_3d`` and ``mm2mm_err_order_random`` on seeds 1 to 3, the others on seed 1). They are written from the specification
(:doc:`formats`, :doc:`registers`, the section "Copy path (MM2MM)" of :doc:`interfaces`), with
expected values from the reference model and, for the destinations, from a byte walk of the
specification's address formula in the test itself. The copy path (copy packer, copy writer)
is in ``ut_dma_top``, so every test below but the bench self-test ``mm2mm_model`` runs on the
engine. Every run of ``dv/tests/tests_cp.list`` is among the runs of ``make test`` that
passed on revision 0fd8341 (README), ``mm2mm_err_order_tight`` and
``mm2mm_err_order_random`` (CP-03) included; ``dv/known_issues.list`` lists none of these
tests. (In the suite run of revision 8f5d8d1, before the per-byte read codes,
``mm2mm_err_order_tight`` failed in both configurations.)

Bench parts of the copy direction:

- Reference model (``ut_model``, methods listed in its header): per MM2MM descriptor the early
  code (DESC_FORMAT, INTERNAL, RD_DECODE for the source extent, WR_DECODE for the destination
  extent, in that order; record of 0 bytes, the descriptor's EOP flag, no bus access);
  otherwise the source bytes as the memory holds them at prediction (3-D walk with signed
  strides; a keyhole source reads its word in every beat, bytes from lane 0: the same word
  over and over, or the successive words of a FIFO window), the destination burst plan as for
  S2MM filled with those bytes in transfer order, and the code of the first failing event in
  transfer order: destination bursts in address-walk order, for each first the read code of
  its bytes (the first byte of a source beat answered DECERR: RD_DECODE; SLVERR or EXOKAY:
  RD_SLAVE; the failing beat's data still written), then its own write response (WR_DECODE,
  WR_SLAVE). The record has every byte, the descriptor's EOP flag and that code. The model
  reports a copy whose source overlaps its own destination or a destination burst still
  expected (the engine orders neither).
- Memory scoreboard (``ut_mem_sb``): every destination burst against the plan as for S2MM
  (AWADDR, AWLEN, FIXED or INCR, attributes, WSTRB exactly the burst's bytes, each byte, the
  response); in addition every destination row of every copy (a keyhole destination: its
  word) with a guard band of two words on each side is checked at the end of each test: each
  guarded byte must hold its value from before the copy with only the committed writes that
  matched the model applied, in the order the port committed them (a FIXED write without a
  window keeps the last byte of each lane).
- Completion scoreboard: a copy record only after the B of its last burst, AWVALID in a later
  cycle; after a halt, a copy that wrote a byte must have its record.

===========================  =====  =========  ==================================================
Test                         Seeds  Watchdog   Stimulus and checks beyond the scoreboards
===========================  =====  =========  ==================================================
``mm2mm_model``              1      20,000     engine in reset: the copy model against cases
                                               worked out by hand (1-D plan and bytes, 3-D with
                                               negative strides, keyhole word and FIFO window,
                                               four read/write error orders, early codes, the
                                               overlap report); the guard and missing-burst
                                               checks fire once each
``mm2mm_aligned``            1      200,000    aligned copies of a beat, a burst, three bursts
                                               and 4 KB on two channels, a two-descriptor chain
                                               (record EOP 0 then 1)
``mm2mm_offsets``            1      900,000    every source x destination lane offset pair, one
                                               copy each over every channel, lengths 1 byte to
                                               two words and 5 bytes
``mm2mm_unaligned``          1      600,000    ten unaligned lengths at five lane pairs, AR, AW
                                               and W stalls, read latency jitter
``mm2mm_4k``                 1      400,000    source, destination or both crossing 4 KB at six
                                               distances; one copy over three pages
``mm2mm_3d``                 1-3    600,000    3-D source and another 3-D destination shape of
                                               the same X_LEN, Y_COUNT, Z_COUNT: five directed
                                               shapes, 24 random ones
``mm2mm_keyhole_src``        1      500,000    keyhole sources (FIFO windows, a plain word),
                                               six lengths; FIXED reads counted
``mm2mm_keyhole_dst``        1      500,000    keyhole destinations (FIFO windows, a plain
                                               word); FIXED writes counted
``mm2mm_keyhole_both``       1      500,000    both sides keyhole, windows and plain words
                                               crossed
``mm2mm_rd_err``             1      500,000    SLVERR, DECERR, EXOKAY on the first, a middle and
                                               the last source word; two failing words; keyhole
                                               source word; every byte written; ERR_LOG;
                                               error-halt and resume
``mm2mm_wr_err``             1      500,000    SLVERR, DECERR, EXOKAY in the first, a middle and
                                               the last destination burst; two failing bursts;
                                               keyhole destination word; ERR_LOG; error-halt
                                               and resume
``mm2mm_err_order``          1      400,000    a read and a write error two or more bursts
                                               apart, both orders, in the same burst, unaligned
                                               sides, a keyhole source with a failing first
                                               burst
``mm2mm_err_order_tight``    1      400,000    the write error in the first destination burst,
                                               the read error on the next bytes (same source
                                               burst; same packed beat): WR_SLAVE; on its last
                                               byte: RD_DECODE
``mm2mm_err_order_random``   1-3    600,000    random copies on 4 channels (link-bringup 2), 6
                                               each (12): lane offsets, 4 KB crossings, 3-D with
                                               signed strides, keyhole on either side; a failing
                                               source word and a failing destination byte at
                                               random (two thirds with the read error on the
                                               bytes just after the failing write burst); codes
                                               from the model; both orders counted and required
``mm2mm_early_err``          1      200,000    zero X/Y/Z, source or destination beyond the top
                                               or below 0, both beyond, zero with both beyond,
                                               reserved OPCODE, an early code with EOP 0; no
                                               data-port burst of a failing copy
``mm2mm_halt``               1      400,000    RUN = 0 at the first destination burst of eight
                                               copies: 1 to 7 records, recorded ones answered,
                                               the others neither read nor written; resume
``mm2mm_drain``              1      400,000    DRAIN mid-copy: no record, a prefix of the plan
                                               written and fewer bursts than the plan, nothing
                                               after STOPPED; another channel's copy completes;
                                               abort, next copy
``mm2mm_abort``              1      500,000    ABORT mid-copy while MM2S and S2MM channels run
                                               (link-bringup: channel 1 as MM2S, then S2MM):
                                               their work strict; ring indexes 0; next copy
``mm2mm_lat_class``          1      600,000    24 small copies on a latency-class channel beside
                                               a bulk copy channel and (chiplet-io) an MM2S
                                               channel, read latency 40, interleaving
===========================  =====  =========  ==================================================

Copy performance, three-direction traffic and the required cases with copy and S2MM traffic
on the other channels, listed in ``dv/tests/tests_cpperf.list`` (both configurations; seed 1,
``mixed3_random`` on seeds 1 to 4 in chiplet-io and 1 to 3 in link-bringup; performance
targets enforced in chiplet-io and logged in link-bringup):

==========================  =====  =========  =================================================
Test                        Seeds  Watchdog   Stimulus and checks beyond the scoreboards
==========================  =====  =========  =================================================
``perf_copy``               1      400,000    PERF-02: two unaligned single copies and sixteen
                                              back to back at 40-cycle read and write latency
``perf_copy_stall``         1      400,000    PERF-02 with the egress sink stalled and the
                                              egress pool held by MM2S channels
``perf_copy_egress``        1      400,000    egress of 64 KiB (8 KiB in link-bringup) at read
                                              latency 100 beside copies on other channels;
                                              figure logged, beat count and bytes checked
``lat_class_both``          1      900,000    PERF-05 with both directions saturated; the
                                              first sample after channel 0 joins the latency
                                              class (QOS.LAT_CLASS written while stopped);
                                              write side with AWREADY high: one-burst
                                              latency-class copy, last R beat to AWVALID at
                                              most 16 in every sample (8 saturated samples
                                              required, at most 24 taken), one-burst S2MM
                                              packet, TLAST handshake to AWVALID at most 8
                                              (8 samples); the latency-class AW after at most
                                              the AW in the AW register; every cycle from the
                                              ports (runs on the netlist, ``make gate``)
``mixed3_random``           1-4    1,500,000  random MM2S, S2MM and MM2MM traffic on every
                                              channel in three rounds, directions drawn again
                                              each round; AR, AW, W stalls, read and write
                                              latency jitter, out-of-order R and B, sink and
                                              ingress gaps; 1-D and 3-D copies, 4 KB crossings
``req_halt_gather_cp``      1      600,000    TC-01 beside copies and S2MM packets
``req_drain_early_err_cp``  1      300,000    TC-02 beside copies and S2MM packets
``req_rderr_halt_cp``       1      700,000    TC-03 beside copies and S2MM packets (the
                                              copies carry no error)
``req_abort_lat_cp``        1      400,000    TC-04 with copy bursts sharing the read return,
                                              a latency-class copy channel, and a second round
                                              that aborts a copy channel mid-copy: no record,
                                              every written byte the source's
``req_sink_stall_cp``       1      300,000    TC-05 beside copies and S2MM packets: the copies
                                              go on while the sink stalls
``lbuf_lend_drains``        1      1,500,000  copy pool lent (all channels MM2S), egress head
                                              stalled: four rounds of drains, aborts and
                                              restarts of the other channels; free_copy at
                                              least HEAD_RESERVE + 1, entries behind the head
                                              at most LBUF_SLOTS and filled; then all data,
                                              records and two more packets per channel
``lbuf_lend_switch``        1      600,000    lent slots held behind a stalled sink for 3,000
                                              cycles (free_copy at least HEAD_RESERVE + 1 and
                                              at most that at the switch); a stopped channel
                                              switched to MM2MM: first copy AR within 16
                                              cycles of its descriptor's last R beat (both
                                              configurations), record with the sink stalled
==========================  =====  =========  =================================================

``CP-01``
   :Item: MM2MM bytes land at their destination (1-D, every lane offset pair, unaligned lengths,
      4 KB on either side, 3-D with a different destination shape, keyhole source, keyhole
      destination, both), nothing else is written
   :Tests: ``mm2mm_aligned``, ``mm2mm_offsets``, ``mm2mm_unaligned``, ``mm2mm_4k``,
      ``mm2mm_3d`` (1-3), ``mm2mm_keyhole_src``, ``mm2mm_keyhole_dst``, ``mm2mm_keyhole_both``.
   :Assertions: ``ut_dv_axi_chk`` (data port) as for S2MM.
   :Status: top level: all pass in both configurations in the suite run on the committed
      design. Random copies beside the other directions: ``mixed3_random`` (1-4).

``CP-02``
   :Item: Copy record: bytes of the descriptor, EOP = the descriptor's flag, written after the
      last B
   :Tests: ``mm2mm_aligned`` (chain), ``mm2mm_early_err`` (EOP 0 on an early code), every copy
      test through the completion scoreboard.
   :Status: top level (as CP-01).

``CP-03``
   :Item: Copy error codes: first failing event in transfer order (read before the write of the
      same bytes; the data of a failing read is written); early INTERNAL, RD_DECODE, WR_DECODE
      and DESC_FORMAT with no bus access; error-halt
   :Tests: ``mm2mm_rd_err``, ``mm2mm_wr_err``, ``mm2mm_err_order``, ``mm2mm_err_order_tight``,
      ``mm2mm_err_order_random`` (1-3), ``mm2mm_early_err``; the model's orders in
      ``mm2mm_model``.
   :Status: top level: every test of the item passes in both configurations,
      ``mm2mm_err_order_tight`` and ``mm2mm_err_order_random`` (1-3) included. The model's
      code rule is checked by ``mm2mm_model``, which passes in both configurations.
      ``mm2mm_err_order_random`` (1-3), run on an earlier revision that carried read codes
      per read burst, not per byte (recorded with d33fdbc), failed on every seed in both configurations with the same
      cause (records RD_SLAVE or RD_DECODE where the model expects WR_SLAVE or WR_DECODE); it
      hit both
      orders on every seed (chiplet-io: 11/5, 10/5, 10/5 read first/write first;
      link-bringup: 9/7, 12/4, 10/5), and its byte check of every committed destination byte
      passed. A probe of seeds 1 to 30 in both configurations on the same build found no
      other error (only code differences of that cause, never more than the write-first
      copies of the run) and both orders on every seed (at least 2 write-first copies).

``CP-04``
   :Item: Halt, drain and abort of a copy channel (halt finishes accepted copies with records;
      drain writes no record and only bytes of the range; abort leaves MM2S and S2MM channels
      untouched); copy on a latency-class channel
   :Tests: ``mm2mm_halt``, ``mm2mm_drain``, ``mm2mm_abort``, ``mm2mm_lat_class``; with copy
      and S2MM traffic beside the required cases: ``req_halt_gather_cp``,
      ``req_drain_early_err_cp``, ``req_rderr_halt_cp``, ``req_abort_lat_cp`` (abort of a copy
      channel mid-copy), ``req_sink_stall_cp``.
   :Status: top level (as CP-01).

``CP-05``
   :Item: The bench's copy model and guard check
   :Tests: ``mm2mm_model`` (engine in reset).
   :Status: top level (bench self-test): passes in both configurations.

``CP-06``
   :Item: Copy throughput (PERF-02) and the copy path beside the other directions: copies go
      on while the egress sink stalls and the egress pool is full; egress beside copies
   :Tests: ``perf_copy``, ``perf_copy_stall``, ``perf_copy_egress``, ``req_sink_stall_cp``,
      ``mixed3_random`` (1-4).
   :Status: top level; the figures are under PERF-02. ``perf_copy_egress`` logs its figure
      (chiplet-io: 1,024 egress beats in 1,228 cycles beside copies on 3 channels); the
      requirements' egress figure is PERF-01, measured without other traffic.

``CP-07``
   :Item: Lending of the copy pool while no channel is MM2MM: egress borrows at most
      LBUF_CP_SLOTS - (HEAD_RESERVE + 1) copy-pool slots (chiplet-io 8 of 10, link-bringup
      2 of 4) and every grant is capped by the room of the packet order it enters; a
      channel switched to MM2MM behind a stalled sink issues its first copy read within 16
      cycles of its descriptor's last R beat and completes while the sink stalls
   :Tests: ``lbuf_lend_drains`` (1), ``lbuf_lend_switch`` (1), both configurations.
   :Assertions: ``ut_lbuf_pkt_chk.a_fifo_room`` (packet order overflow).
   :Status: top level, both configurations; recorded with revision 5beb1dc, on the design
      with lending bounded to LBUF_CP_SLOTS - (HEAD_RESERVE + 1) and the order-room caps:
      ``lbuf_lend_drains`` and
      ``lbuf_lend_switch`` pass (``scripts/run_tests.py --only lbuf``, seed 1 each);
      ``lbuf_lend_switch``: lowest free_copy 2 while egress packets waited behind the
      stalled head (chiplet-io 3,555 stalled cycles, link-bringup 3,035), the switched
      channel's first copy AR 4 cycles after its descriptor's last R beat in both
      configurations (target 16). The unit bench ``lbuf`` checks the bound at the unit
      (section Unit benches). On an earlier revision without the lending bound and the
      order-room caps (recorded with d33fdbc) both tests failed in both configurations: ``lbuf_lend_switch``:
      egress held all copy-pool slots (free_copy 0), the switched
      channel made no copy read and had no record in 20,000 cycles with the sink stalled;
      after the release its copy completed and all data checked. ``lbuf_lend_drains``:
      chiplet-io free_copy fell to 0 in the first round (25 entries behind the head) and
      the egress packet order overflowed (``a_fifo_room``) while that round's channels were
      drained; link-bringup reached 16 entries behind the head in four rounds in which the
      copy pool was not borrowed (free_copy stayed 4, so its lending-cap check was not
      exercised there; the cause was not determined) and overflowed the order in the fifth.

Fill descriptors (FILL)
-----------------------

Tests of the fill descriptor (OPCODE 1, :doc:`formats`, section "Fill descriptors"), listed
in ``dv/tests/tests_filldv.list`` (both configurations; ``fill_random`` on seeds 1 to 4
and ``fill_mixed`` on seeds 1 to 5, the others on seed 1; performance targets enforced in chiplet-io and logged
in link-bringup). They are written from the specification, with expected values from the
reference model and, for every destination, from a byte walk in the test itself (the
specification's address formula and its byte table, computed without the model).

Bench parts of the fill descriptor:

- Reference model (``ut_model``, ``predict_fill``): a fill on an MM2MM channel gets the early
  code (DESC_FORMAT for FILL_MODE 3, INTERNAL, WR_DECODE for the destination extent; no
  source check; record of 0 bytes, the descriptor's EOP flag, no bus access), otherwise the
  destination burst plan of a copy (3-D rows with signed strides, 4 KB and burst-limit
  splits, a keyhole as FIXED bursts at its word with the bytes from lane 0) filled with the
  bytes of ``fill_byte(d, k)`` in transfer order, no read, and the code of the first burst in
  address-walk order whose response fails; every destination row is guarded with two words
  on each side (memory scoreboard at the end). A fill on an MM2S or S2MM channel is
  DESC_FORMAT through those directions' handlers. FILL_MODE and FILL_PATTERN are placed in
  the descriptor by bit position (``ut_desc``).
- Drivers: the bench's ``ut_sw_driver.post_fill`` and the C driver's ``ut_dma_post_fill``
  (SOP = EOP = 1, source fields zero, MM2MM channels only).
- Test frame (``ut_test_fill_base``): random fills in fresh areas (modes, patterns and seeds,
  1-D at any head offset and length, some just before 4 KB, 3-D with signed strides, keyhole
  on a plain word or a FIFO window of its own), the bench's byte walk of every completed
  fill with code OK (``check_filled``: a keyhole word keeps the last byte of each lane, a
  window's backing range holds the block from its start), background fills kept topped up.
- Cover points (``ut_cov``): ``cg_fill`` (``cf_mode``, ``cf_kh``, ``cf_dims``, ``cf_len``,
  ``cf_head``, ``cf_tail`` lane quarters of an INCR destination; ``x_mode_kh``,
  ``x_mode_dims``, ``x_mode_len``, ``x_head_tail``) and ``cg_fill_err`` (``cf_err``: OK,
  INTERNAL, WR_DECODE range, DESC_FORMAT, WR_SLAVE, WR_DECODE response; ``x_resp_pos``: the
  deciding burst first, middle, last or single), sampled by the model at prediction.

=====================  =====  =========  ======================================================
Test                   Seeds  Watchdog   Stimulus and checks beyond the scoreboards
=====================  =====  =========  ======================================================
``fill_model``         1      20,000     engine in reset: the fill model against cases worked
                                         out by hand (the bytes of each mode, mode 2 wrapping
                                         at 2**32, the pattern counted from the descriptor's
                                         first byte, a plan split at the burst limit, 3-D
                                         with negative strides, a keyhole, the first failing
                                         burst, EXOKAY, no read, the early codes and their
                                         order, the source fields unused, DESC_FORMAT on an
                                         MM2S channel); the guard check fires once
``fill_modes``         1      600,000    every mode: 1-D lengths 1 byte to 8 bursts at head
                                         offsets over the word (through the driver's fill
                                         builder), 4 KB and three pages, 2-D with row gaps,
                                         3-D with negative strides, keyhole word and FIFO
                                         window; no read burst, write bursts equal the plans
``fill_random``        1-4    1,200,000  48 random fills on two channels, every mode and
                                         shape, AW and W stalls, BVALID gaps, write latency
                                         2 to 120; no read burst of the fill channels
``fill_mixed``         1-5    1,500,000  fills and copies interleaved on channel 0 (records in
                                         descriptor order); copies, S2MM, MM2S and
                                         latency-class fills on other channels
                                         (link-bringup: S2MM, channel 0 in the latency class
                                         on seed 2); stalls, gaps, latency jitter,
                                         out-of-order returns
``fill_drain``         1      400,000    DRAIN mid-fill (32 bursts, write latency 300): no
                                         record, a prefix of the plan written and fewer bursts
                                         than the plan, nothing after STOPPED, other bytes
                                         kept; another channel's fill completes; abort, next
                                         fill
``fill_abort``         1      500,000    ABORT mid-fill while MM2S and S2MM channels run
                                         (link-bringup: S2MM): their work strict; ring
                                         indexes 0; a fill of each mode after it
``fill_halt``          1      400,000    RUN = 0 at the first write burst of eight fills of
                                         sixteen bursts: 1 to 7 records, recorded ones
                                         answered, the others wrote nothing; resume
``fill_early_err``     1      200,000    zero X/Y/Z (INTERNAL), destination beyond the top
                                         or below 0 by a row or plane stride, ending at the top
                                         or at 0 (in range), keyhole word above the top
                                         (link-bringup), zero with the destination beyond,
                                         FILL_MODE 3 (DESC_FORMAT), a source beyond the top
                                         (unused), an early code with EOP 0; fills on MM2S and
                                         S2MM channels (DESC_FORMAT); write bursts equal the
                                         good fills' plans, no read
``fill_wr_err``        1      500,000    SLVERR, DECERR, EXOKAY in the first, a middle and the
                                         last burst and in a single burst; two failing
                                         bursts; a 3-D fill failing in its second plane; a
                                         keyhole word; ERR_LOG; error-halt and resume
``perf_fill``          1      400,000    FL-05: 64 KiB aligned fill at write latency 40;
                                         logged: 64 KiB + 29 bytes at lane 37 and eight fills
                                         back to back; no read, exact beats, record after
                                         the last B
``perf_fill_egress``   1      400,000    FL-06: perf_egress's 64 KiB egress at read latency
                                         100 beside fills on channel 1 (write latency 40)
=====================  =====  =========  ======================================================

``FL-01``
   :Item: Fill bytes: every FILL_MODE gives the bytes of the specification's table, counted
      by the byte's index in the descriptor, at the destination addresses of a copy's
      destination (1-D at every head and tail lane group, 4 KB crossings, 2-D and 3-D with
      signed strides, keyhole word and FIFO window); nothing else is written; no read
   :Tests: ``fill_model``, ``fill_modes``, ``fill_random`` (1-3), ``fill_mixed`` (1-3).
   :Status: top level: every listed run passes in both configurations (the run of this
      section, below); the bench walked every completed fill's destination (fill_random 48
      of 48 per seed, fill_mixed 44 to 49 per seed in chiplet-io).

``FL-02``
   :Item: Fill records in descriptor order with copies on the same channel; fills beside
      copies, S2MM and MM2S on other channels
   :Tests: ``fill_mixed`` (1-3), ``perf_fill_egress``.
   :Status: top level: ``fill_mixed`` (1-3) passes in both configurations with 7 to 12
      fills and 12 to 17 copies interleaved on channel 0 per seed; ``perf_fill_egress``
      passes in both configurations.

``FL-03``
   :Item: Fill early codes with no bus access: INTERNAL, WR_DECODE (destination range only),
      DESC_FORMAT (FILL_MODE 3, a fill on an MM2S or S2MM channel), their order
   :Tests: ``fill_early_err``, ``fill_model``.
   :Status: top level: ``fill_early_err`` and ``fill_model`` pass in both
      configurations (write bursts of channel 0 equal the good fills' plans, no read burst,
      no data-port burst of the MM2S and S2MM channels).

``FL-04``
   :Item: Fill write errors: the first failing burst in address-walk order decides (WR_SLAVE
      for SLVERR and EXOKAY, WR_DECODE for DECERR), later bursts still written, failed
      bursts leave memory unchanged; error-halt and resume; halt, drain and abort of a fill
   :Tests: ``fill_wr_err``, ``fill_halt``, ``fill_drain``, ``fill_abort``.
   :Status: top level: ``fill_wr_err``, ``fill_halt``, ``fill_drain`` and
      ``fill_abort`` pass in both configurations.

``FL-05``
   :Item: A 64 KiB fill at 40-cycle write latency sustains at least 0.9 write beats per cycle
      (write beats of the channel over the cycles from its first AW handshake to its last B)
   :Tests: ``perf_fill`` (1), enforced in chiplet-io, logged in link-bringup.
   :Status: top level in chiplet-io: 1,024 write beats in 1,067 cycles, 0.959 write
      beats per cycle (target 0.9); logged: 64 KiB + 29 bytes from lane 37 0.959, eight
      fills back to back 0.955; link-bringup, logged: 0.163, 0.163 and 0.161 (2 write
      bursts in flight) (recorded with revision bbf719d). Logged beside it: a one-burst
      copy on channel 1 posted while a 64 KiB fill of channel 0 writes gets its AW 26 cycles
      after its last R beat (``perf_fill`` on revision 3a0cdc7, README): the lane's merge
      interleaves fills and copies of different channels by write burst (:doc:`units/wr`,
      fill generator and merge). On revision bbf719d, whose merge took the fill's descriptor
      whole before the copy's, the same wait was 945 cycles (link-bringup, 16 KiB fill:
      12,416).

``FL-06``
   :Item: Egress beside a fill: PERF-01's 64 KiB egress at 100-cycle read latency keeps its
      figure (first to last egress beat within beats + 2 cycles) while a fill runs on another
      channel
   :Tests: ``perf_fill_egress`` (1), enforced in chiplet-io, logged in link-bringup.
   :Status: top level in chiplet-io: 1,024 egress beats in 1,024 cycles (target
      1,026) with 118 write bursts of the fill channel between the first and the last
      egress beat (the longest stretch without one 63 cycles); link-bringup, logged: 1,024
      beats in 6,820 cycles, as ``perf_egress`` alone, with 277 fill write bursts in the
      window.

Run for this section, on the design of branch ``fill`` at a347752 (RTL of 98def6f) merged
into the bench: ``scripts/run_tests.py --jobs 2 --only fill`` (both configurations, every
run of ``dv/tests/tests_filldv.list`` and of the design's ``dv/tests/tests_fill.list``): 38
passed, 0 failed; again after merging ``fill`` at 2a44fb7 (a smoke test more, no RTL
change): 40 passed, 0 failed, with the same figures. The same builds with ``--only mm2mm``, ``_cp``, ``early``,
``selftest_model``, ``desc_interleave`` and ``perf_copy`` were run for the bench's model
and frame changes (results in the section "What was read and what was run"). The rest of
the suite, ``make coverage`` and ``make lint`` were not run for this section.

A weakness of the copy frame found here: ``expect_records_topup``, ``expect_stopped_topup``
and ``wait_chan_quiet`` of ``ut_test_perf_copy_base`` call ``wait_topup`` with the same
cycles as its top-up period, so ``wait_topup`` waits out its period and never tops up: the
background channels are not topped up while those helpers wait (used by
``perf_copy_egress``, ``lat_class_both``, ``req_abort_lat_cp``, ``req_drain_early_err_cp``,
``req_halt_gather_cp``, ``req_rderr_halt_cp`` and ``fill_mixed``); ``perf_fill_egress``
tops up on its own for that reason. The helper is unchanged; ``lat_class_both`` also calls
it so (``wait_topup(4, 4)``) while its background warms up before the join (PERF-05).

Not tested for fill: a fill's latency-class figure (latency-class fills run in ``fill_mixed``
for data and order only), a fill under
BURST.MAX_WR_LOG2 below the burst length, fills in ``mixed3_random``, fill throughput at other
write latencies or with data-port stalls. The fill bins (``cg_fill``, ``cg_fill_err``) are
among the bins hit by ``make coverage`` on revision 0fd8341 (:doc:`coverage`).

Rate regulators and channel groups
----------------------------------

Tests of the two next-release features, listed in ``dv/tests/tests_featdv.list`` (both
configurations, seed 1; ``grp_traffic`` on seeds 1 to 3). They are written from the
specification (:doc:`registers`, sections "Rate regulator registers" and "Channel groups";
:doc:`units/sched`, section "Rate regulators"; :doc:`units/regs`, section "Channel
groups"), not from the RTL. The 1 % rate targets of the requirements are enforced in
chiplet-io and logged in link-bringup; the specification's bounds of the regulator (the
depth bound over every window, the long-run lower bound after a rate change) are enforced in
both configurations.

Bench parts:

- ``ut_rate_obs`` (model): the bench's own count of each channel's regulated bursts at the
  data port: read bursts at their AR handshake with the bytes of the channel's registered
  one-dimensional sources that they carry, write bursts at their AW handshake with their
  strobed bytes.
- ``ut_rate_bucket`` (model): the specification's bounds in units of 2**-20 byte: over every
  window of T cycles between two bursts the bytes are at most D + NUM_CH x r x ceil(T /
  NUM_CH), each refill at its own rate across a RATE change (the larger of the two where the
  bench does not know the change point: the write strobe lies within the APB access, the
  handshakes lag the pays by up to 8 cycles); after a change, the least refill of a window
  less the depth as a lower bound; the rate of a run of bursts.
- ``ut_test_rate_base``: the rate of a channel measured between the first and the last burst
  its regulator held (gap to the previous burst at least 80 % of its bytes over r), so that
  stretches where another resource delayed the channel (and the bucket filled) are left out
  at the ends; CNT_RATE_BYTES against the bench's count; CNT_RATE_HELD at most the cycles
  from the first to the last burst and at least those less a slack per burst.
- ``ut_grp_map`` (model): the group map as software wrote it, the reassignment rule (a
  field of a channel that is not STOPPED keeps its value), local numbers, NCH, GINFO, the
  map read-back, and the channel a sub-page reaches.
- ``ut_sw_driver`` (additions): RATE, RATE_DEPTH, RATE_CTRL and the rate counters; the
  group registers; ``vreg`` (a channel's register at its group's sub-page when the test
  drives it through its group) and the channel tasks through it (``vf_setup_chan``,
  ``vf_setup_irq``, ``vf_start``, ``vf_halt``, ``vf_abort``, ``vf_ring``, ``vf_post``,
  ``vf_wait_stopped``).
- ``ut_sys_if.irq_grp``: the group level lines of ``ut_dma_top`` (absent groups low).
- Cover points: ``cg_rate`` (bucket full at a burst, bucket empty, held cycles counted, a
  RATE change while running; read or write side), ``cg_grp`` (group page accesses by
  register class: RW, RO, RW1C, W1P, doorbell, group header; by result: reached its
  channel, read zero or write ignored, PSLVERR), ``cg_grp_map`` (map writes taken or
  refused). They are sampled by the tests of this section from what the bench saw.

=========================  =====  =========  ==================================================
Test                       Seeds  Watchdog   Stimulus and checks beyond the scoreboards
=========================  =====  =========  ==================================================
``rate_regs``              1      400,000    reset values of the rate registers of every
                                             channel, read-back, byte strobes, DEPTH below
                                             BURST_BYTES stored as BURST_BYTES, RO counters;
                                             RATE = 0 with a depth of four bursts: four bursts
                                             and then none, CNT_RATE_HELD counting, an abort
                                             completes; CNT_CLEAR; EN shadowed (written while
                                             running it does not regulate until STOPPED and a
                                             new start)
``rate_share``             1      900,000    chiplet-io: MM2S at 12.5, MM2MM at 6.25, MM2S at
                                             3.3 bytes per cycle (64 KiB each) beside an
                                             unregulated MM2S channel; link-bringup: MM2S at 2
                                             beside an unregulated one. Depth bound, rate
                                             within 1 %, the unregulated channel's share of
                                             the rest of the port (at least 90 %), counters
``rate_change``            1      600,000    RATE written while running: 4, 16, 1 bytes per
                                             cycle (link-bringup 1, 3, 0.5); depth bound with
                                             each refill's rate, lower bound after each change,
                                             each phase's rate within 1 %
``rate_s2mm``              1      900,000    S2MM at 8 bytes per cycle (2), sixteen 4 KiB
                                             packets; the write bursts: depth bound, rate,
                                             CNT_RATE_BYTES of the strobed bytes
``rate_range``             1      900,000    1 MB/s (RATE 0x831) with single-beat bursts: the
                                             rate within 1 % in both configurations; the full
                                             rate (RATE = DATA_BYTES, EN = 1): at least 99 % of
                                             the port
``rate_lat_class``         1      900,000    a regulated latency-class channel beside
                                             saturating regulated and unregulated bulk
                                             channels: last descriptor R beat to data AR at
                                             most 8 cycles with a full bucket; backlogged, it
                                             pays and is held (depth bound, rate, counters)
``grp_isolation``          1      900,000    group registers at reset, GRP_CAP, read-back,
                                             GINFO; the access rules of the group pages
                                             (PSLVERR by address, read zero for a disabled
                                             group or a local number past NCH); every RW
                                             register of the channel page written through
                                             every group sub-page: only its channel changes;
                                             RO writes ignored; global registers unchanged;
                                             GIRQ_CTRL per group, reset while disabled
``grp_traffic``            1-3    900,000    three groups (chiplet-io) with MM2S, S2MM and
                                             MM2MM channels and a channel in no group, all at
                                             once, every group channel driven only through
                                             its sub-page (link-bringup: two groups, two
                                             phases of directions); counters through the
                                             sub-pages; DOORBELL of the other channels 0
``grp_irq``                1      400,000    GIRQ_CAUSE per local channel, the group lines and
                                             GRP_IRQ_STATUS, MSI per channel through its
                                             sub-page, RW1C through one group leaves the
                                             other's cause, IRQ_EN, LEVEL_IRQ_EN gates irq
                                             only, GRP_EN off and on, a channel in no group
``grp_errlog``             1      400,000    GERR_LOG: first event with CODE, LCHAN, INDEX;
                                             kept until VALID is cleared; per group; not for a
                                             channel in no group or a disabled group; ERR_EN
                                             drives the line
``grp_reassign``           1      400,000    map writes refused for a RUNNING and an ERROR
                                             channel, taken for a STOPPED one in the same
                                             write; ABORT through a sub-page; local numbers
                                             follow the map; an abort through one group's page
                                             beside another group's traffic
``rate_block``             1      900,000    a regulated MM2S channel with 16-burst packets
                                             beside an unregulated one: the unregulated
                                             channel's share of the rest of the port (at least
                                             90 %, both configurations)
=========================  =====  =========  ==================================================

``RATE-01``
   :Item: Rate registers: RATE_CTRL, RATE, RATE_DEPTH, CNT_RATE_BYTES, CNT_RATE_HELD (reset
      values, access, DEPTH at least BURST_BYTES, EN and DEPTH shadowed, RATE live, counters
      cleared by CNT_CLEAR); RATE = 0 stops the regulated bursts once the bucket is empty and
      an abort still completes
   :Tests: ``rate_regs`` (1); the read-back of RATE and RATE_CTRL through group sub-pages in
      ``grp_isolation`` (1).
   :Status: top level.

``RATE-02``
   :Item: Depth bound: over every window of T cycles the bytes paid are at most D + NUM_CH x r
      x ceil(T / NUM_CH)
   :Tests: every ``rate_*`` test, on every window between two bursts of each regulated
      channel (read side at the AR handshakes, write side at the AW handshakes), both
      configurations. Worst windows reach 1.0000 of the bound (the regulator lets exactly the
      depth and the refills through) and never exceed it.
   :Status: top level, on address handshakes with a data port that never stalls them (a
      constant lag after the pays); not checked with AR or AW stalls, where a queue between
      the pay and the handshake could compress bursts in time.

``RATE-03``
   :Item: 1 % accuracy from 1 MB/s to the full rate at 500 MHz
   :Tests: ``rate_share`` (12.5, 6.25 and 3.3 bytes per cycle, MM2S, MM2MM, MM2S; 64 KiB
      each beside an unregulated channel), ``rate_change`` (4, 16, 1), ``rate_s2mm`` (8,
      write side), ``rate_lat_class`` (2, latency class), ``rate_range`` (1 MB/s, RATE 0x831,
      both configurations; full rate at least 99 % of the port); enforced in chiplet-io,
      logged in link-bringup, where the regulator's five-cycle grant spacing gives a regulated
      channel at most 6.4 of 8 bytes per cycle (``rate_range``: 6.400 at full rate, as the
      specification states).
   :Status: top level in chiplet-io. The rate is measured between the first and the last
      burst that the regulator held (see the bench parts above); over a whole run the error
      is bounded only by (D + NUM_CH x r) / (r x T), which exceeds 1 % for 64 KiB at 12.5
      bytes per cycle with any depth.

``RATE-04``
   :Item: Rate change point: refills from W + 2 on use the new RATE, the level is kept
   :Tests: ``rate_change`` (1): upper bound with each refill's rate and lower bound after each
      change, both configurations; each phase's rate within 1 % (chiplet-io).
   :Status: top level within the bench's knowledge of W (the APB access, about 40 core
      cycles) and of the pay-to-handshake lag (up to 8 cycles): a change applied a few tens
      of cycles late would not be seen.

``RATE-05``
   :Item: A regulated channel never blocks an unregulated one (requirements)
   :Tests: ``rate_share`` (1): one-burst packets, the unregulated channel takes at least 90 %
      of the rest of the port (chiplet-io); ``rate_block`` (1): a regulated channel's
      16-burst packets beside an unregulated channel, both configurations.
   :Status: top level. With admission by packet (:doc:`units/sched`, rate regulators)
      ``rate_block`` passes in both configurations: the unregulated channel took 58.5 bytes
      per cycle, 97.6 % of the 60 left, beside the regulated channel's 16-burst packets
      (chiplet-io; link-bringup 91.5 %; :doc:`units/sched`, What was run). On an earlier
      design that admitted bursts one by one it failed (7.5 % in chiplet-io, 14.4 % in
      link-bringup). Met for one-burst packets (``rate_share``: 42.657 bytes per cycle, 101.7 % of the 41.950
      left, chiplet-io; link-bringup 91.4 %, logged). The specification states the limits
      (a regulated packet longer than the debt still holds its packet order for its bursts
      beyond it; the ingress stream is held by a regulated S2MM channel whose packet filled
      its credits); the S2MM case is not tested.

``RATE-06``
   :Item: The latency class still wins at the next burst boundary; a regulated latency-class
      channel also pays and is held
   :Tests: ``rate_lat_class`` (1): last descriptor R beat to data AR at most 8 cycles with a
      full bucket while regulated and unregulated bulk channels saturate the read side
      (chiplet-io enforced); backlogged, its bursts within the depth bound and its rate.
   :Status: top level (read side saturated, the write direction idle).

``RATE-07``
   :Item: CNT_RATE_BYTES (bytes of the regulated side, EN 1 or 0) and CNT_RATE_HELD
   :Tests: every ``rate_*`` test: CNT_RATE_BYTES equal to the bench's count of the channel's
      regulated bursts (an MM2MM channel: its reads only), CNT_RATE_HELD 0 with EN = 0 and
      between the span of the bursts less a slack per burst and the span with EN = 1.
   :Status: top level; CNT_RATE_HELD is checked within bounds only (the bench does not see
      the sequencer's pending vector).

``RATE-08``
   :Item: S2MM: write bursts regulated in the AW arbiter
   :Tests: ``rate_s2mm`` (1).
   :Status: top level (one S2MM channel; another S2MM channel beside it is not tested).

``GRP-01``
   :Item: Group registers of the physical function: GRP_CAP, GRP_EN, GRP_MAP0/1 (fields of
      absent channels, GRP_W bits), GRP_IRQ_STATUS; GINFO; local numbers by physical order
   :Tests: ``grp_isolation`` (1), ``grp_reassign`` (1).
   :Status: top level.

``GRP-02``
   :Item: Access rules of the group pages (PSLVERR by address and configuration only; read
      zero and write ignored for a disabled group and a local number past NCH)
   :Tests: ``grp_isolation`` (1), ``grp_irq`` and ``grp_errlog`` (disabled groups).
   :Status: top level.

``GRP-03``
   :Item: Isolation: a write through one group's page never changes another group's or the
      physical function's registers; reads outside return what the specification says
   :Tests: RW and RO classes of every channel register, group registers and the global
      registers: ``grp_isolation``; RW1C: ``grp_irq`` (IRQ_STATUS), ``grp_errlog``
      (GERR_LOG); W1P: ``grp_reassign`` (ABORT through a sub-page beside another group's
      traffic); doorbells: ``grp_traffic`` (the channels never rung read DOORBELL 0).
   :Status: top level.

``GRP-04``
   :Item: Groups driven through their own pages at once with MM2S, S2MM and MM2MM traffic
   :Tests: ``grp_traffic`` (1-3): chiplet-io three groups and a channel in no group at once;
      link-bringup two groups, two phases of directions.
   :Status: top level.

``GRP-05``
   :Item: Group interrupts: irq_grp per group, GIRQ_CAUSE, GIRQ_CTRL, MSI of a group's channel
   :Tests: ``grp_irq`` (1): the lines compared with GRP_IRQ_STATUS and the expectation at
      every step; MSI address and data of each channel checked by the interrupt scoreboard.
   :Status: top level.

``GRP-06``
   :Item: Group error log GERR_LOG (first event, LCHAN, INDEX, RW1C, per group, none for a
      channel in no group or a disabled group, ERR_EN)
   :Tests: ``grp_errlog`` (1).
   :Status: top level for completion-writer events (zero-length descriptors); a
      descriptor-read error and a same-cycle tie of the two sources are not tested.

``GRP-07``
   :Item: Reassignment only while STOPPED
   :Tests: ``grp_reassign`` (1): refused while RUNNING and in ERROR, taken when STOPPED in the
      same write, taken after an abort.
   :Status: top level for RUNNING and ERROR; HALTING, DRAINING and ABORTING are not tested.

Run for this section (``scripts/run_tests.py --jobs 2 --only rate_`` and ``--only grp_``, both
configurations): on the rate branch at 7959687 and the groups branch at 0f7eac3 merged
(revision c995330 of these tests), ``grp_`` 16 of 16 passed (with the groups branch's own
``grp_smoke``); on the same RTL with the cover-point sampling added (revision c5569b2; the
groups branch's commits up to 5b6e5ee change documentation only), ``rate_`` 12 of 14 passed,
``rate_block`` failing in both configurations (on that RTL, before admission by packet), and ``grp_`` 16 of 16
passed. Figures (chiplet-io): ``rate_share`` 12.493, 6.248 and 3.300 bytes per cycle against
12.5, 6.25 and 3.3 (-0.055 %, -0.034 %, +0.014 %), worst windows 1.0000, 0.9983 and 0.9991 of
the depth bound; ``rate_change`` 4.000, 16.000, 1.000 in its three phases; ``rate_s2mm`` 8.000;
``rate_lat_class`` 2.000 and at most 6 cycles from the last descriptor R beat to the data AR
(link-bringup 4); ``rate_range`` 1 MB/s -0.043 % (link-bringup -0.143 %), full rate 66.3 bytes
per cycle at the address handshakes (link-bringup 6.400, 80 % of the port). After the posting
On revision dc0e919 (at a full ring the bench waits for records without a doorbell per
descriptor), ``rate_share`` passed in both
configurations; in link-bringup the unregulated channel ran from cycle 2,430 and took 6.401
bytes per cycle, 91.4 % of the 7 left, logged; the regulated channel 1.000 at RATE 1.0.

Not run for this section on those revisions: ``make coverage`` (the bins of ``cg_rate``,
``cg_grp`` and ``cg_grp_map``; they are among the bins hit by ``make coverage`` on
revisions 124255f and 0fd8341, :doc:`coverage`), ``make lint`` of the whole tree (the bench was verilated in lint mode in
both configurations and the files of this section checked with Verible), seeds other than
those listed.

Latency-class copy lane
-----------------------

Tests of the two copy lanes and of cut-through reads of latency-class slots, written from the
specification (:doc:`interfaces`, copy path: copy lanes, cut-through, the latency of a
one-burst latency-class copy; :doc:`units/lbuf`, copy lanes and cut-through;
:doc:`units/pack`, read enable and cut-through; :doc:`units/wr`, copy writers), listed in
``dv/tests/tests_lcpdv.list`` (both configurations; ``lat_copy_preempt`` and
``lat_copy_stages`` on seed 1, ``lat_copy_random`` on seeds 1 to 3; ``lat_copy_stages`` also on
seed 2 in ``dv/tests/tests_cov.list``). Expected records, write bursts, memory images and guard
bytes come from the reference model; the copies are also checked by the bench's byte walk.
The latency-class copy bound (16 cycles from the last R beat of a one-burst copy to its
AWVALID) is enforced in chiplet-io and logged in link-bringup by ``lat_class_both``, as for
every performance target; ``lat_copy_preempt`` and ``lat_copy_stages`` enforce it in both
configurations, and ``lat_copy_preempt`` also the 8 cycles from the copy descriptor's last
R beat to its data AR.

The figures below are of the merge of the design at da05e8d. On the merge of 9f75ddc (the
packers' registered output-queue pop) the runs were repeated (``scripts/run_tests.py
--only lat_c``, ``--only perf_copy_stall``, ``--only pack``: 18, 2 and 24 runs, all pass)
with the same figures: ``lat_class_both`` copy samples 12 to 15 cycles (11 samples, 8
saturated), ``lat_copy_preempt`` worst 15 in both configurations, link-bringup descriptor
to data AR worst 80,425 cycles.

=========================  =====  =========  ==================================================
Test                       Seeds  Watchdog   Stimulus and checks beyond the scoreboards
=========================  =====  =========  ==================================================
``lat_copy_preempt``       1      1,500,000  per sample a fresh 64 KiB bulk copy (lanes 5 to
                                             43 and 61 to 2 in turn) and, once it has issued
                                             k / (n + 1) of its reads, a one-burst
                                             latency-class copy; the bulk copy issuing when it
                                             arrives (port), one read and one write burst of
                                             BURST_BEATS beats, last R beat to AWVALID at most
                                             16 and the descriptor's last R beat to the data
                                             AR at most 8, both enforced in both
                                             configurations (8 samples in chiplet-io, 4 in
                                             link-bringup)
``lat_copy_random``        1-3    2,000,000  four rounds: random bulk copies (1-D, 4 KB
                                             crossings, 3-D) and latency-class copies posted at
                                             random times, read and write error ranges in both
                                             lanes, one drain or abort per round (bulk and
                                             latency lane, each once); the other lane
                                             completes its copies while the target is stopped
``lat_copy_stages``        1, 2   1,500,000  per sample a fresh unaligned bulk copy of 64
                                             bursts (lanes 5 to 43 and 61 to 2 in turn); after
                                             a quarter of its reads WREADY is held low so the
                                             bulk lane backs up at every stage, then a
                                             one-burst latency-class copy; WREADY released d
                                             cycles after its AR plus the read latency (13
                                             samples, d = -4 to 20), or 4 cycles before it
                                             with AWREADY low for d cycles from there (8
                                             samples, d = 4 to 32); the bulk copy issuing when
                                             it arrives, one read and one write burst, last R
                                             beat to AWVALID at most 16 plus the cycles of the
                                             window with an AW presented and AWREADY low
                                             (every sample, both configurations)
=========================  =====  =========  ==================================================

``LCP-01``
   :Item: A one-burst (BURST_BEATS) latency-class copy reaches its AWVALID within 16 cycles
      of its last R beat while the 15 other channels saturate both directions (specification:
      interfaces, copy path, latency of a one-burst latency-class copy)
   :Tests: ``lat_class_both`` (1), write side (PERF-05): every sample enforced in chiplet-io,
      8 saturated samples required; every cycle from the ports.
   :Status: top level in chiplet-io. ``make test`` on revision 0fd8341 (in ``.ci/run``;
      README, measured results): ``lat_class_both`` passes; latency-class copies worst 15
      cycles (10 samples, 8 saturated), read side worst 4 cycles (10 saturated samples), the
      first sample after the join 4 cycles. Earlier records: on the merge of the
      latency-class copy lane (revision da05e8d of the design): ``lat_class_both`` passes;
      the one-burst latency-class copy
      took 12 to 15 cycles in 11 samples (8 saturated), worst 15 (target 16); read side worst
      6 cycles (10 saturated samples of 17), join sample 6, S2MM packets worst 6, the
      latency-class AW at handshake 2 after AWREADY rose with 37 bulk AWs after it.
      link-bringup passes (logged: copy worst 15 over 24 samples, none saturated with one
      other channel). On the design before the lane (4498bdb) the same test failed in
      chiplet-io: 19 to 30 cycles in 11 of 13 samples, 92 and 193 in two. On the
      link-bringup netlist of ``10eeed5`` (``make gate``) it passes with the same logged
      figures: copy worst 15 over 24 samples, none saturated.

``LCP-02``
   :Item: A latency-class copy arriving while a bulk copy issues on the copy path wins at
      the next burst boundary: it waits at each stage for at most one bulk burst (landing
      buffer copy read, packer, aligner, write buffer, AW arbiter), so the bound of LCP-01
      holds beside a 64 KiB unaligned bulk copy
   :Tests: ``lat_copy_preempt`` (1); ``lat_copy_stages`` (1, 2) with the bulk lane backed
      up behind WREADY low at every stage (LCP-05).
   :Status: top level, both configurations. README, measured results (``make test``,
      revision 544ab7e): ``lat_copy_preempt`` worst 15 cycles (8 samples), its descriptor's
      last R beat to data AR worst 4 cycles (target 8); link-bringup 15 and 4 (4 samples),
      both enforced. Earlier record, on the merge of da05e8d (before the read-side figure
      was enforced): ``lat_copy_preempt`` passes. chiplet-io: 8 samples of 12 to 15 cycles (worst 15, target 16), the bulk copy
      issuing when each latency-class copy arrived (14 to 114 of about 129 read bursts
      before its doorbell, 15 to 21 after) and 3 to 9 bulk read bursts after its last R
      beat; its descriptor's last R beat to its data AR 4 or 5 cycles. link-bringup: 4
      samples of 12 to 15 cycles (logged), but the latency-class copy's data AR came 20,149
      to 80,424 cycles after its descriptor's last R beat, after every read of the 64 KiB
      bulk copy (0 bulk read bursts after its last R beat in every sample): in
      link-bringup a latency-class copy waits for the whole bulk descriptor to issue (a copy
      pool of 4 slots; the copy mark stays with the bulk descriptor until its last
      allocation, which the specification's copy-pool argument allows: one descriptor of the
      other lane). Logged there, not enforced. On the design before the lane (4498bdb), with an earlier form of the test (one
      bulk copy for four samples), chiplet-io took 858 and 850 cycles in the first sample of
      each bulk copy.

``LCP-03``
   :Item: The lanes are independent: errors, drain and abort of a channel act in its lane
      only, the other lane goes on; records and memory images as the model predicts under
      repeated preemptions
   :Tests: ``lat_copy_random`` (1-3).
   :Status: top level, both configurations, seeds 1 to 3, on the merge of da05e8d: all six
      runs pass. Per run 57 to 106 copies, 5 to 16 with a read error range and 5 to 13 with a
      write error range; a code predicted for 3 to 13 copies of the bulk lane and 7 to 14 of
      the latency-class lane; every drain and abort cut 2 to 7 copies of its target (12 to
      20 per run); while the target stopped the other lane completed every copy posted on it
      (4 to 26 records). Not checked: the latency figures of the latency-class copies here
      (stalls and errors; LCP-01 and LCP-02 measure them).

``LCP-04``
   :Item: Cut-through and the bulk lane's read enable at the packer: a latency-class slot's
      beat b is read only while the slot is ready or b is below ``wbeats``; the bulk copy
      lane's packer reads only with ``lbuf_pack_rd_en``; the output stream, codes and order
      are unchanged
   :Tests: unit bench ``pack``: egress (seeds 1 to 4, the latency-class channel's slots read
      as they land), bulk copy lane (seeds 11 to 14, read enable low in random runs), latency
      copy lane (seeds 22, 23, 25, 26 with ``+UT_PACK_CL``: every slot latency class, slow
      landing), both configurations.
   :Status: unit only: ``pack`` passes on every listed seed in both configurations (24 runs) on
      the merge of da05e8d; cut-through reads per run: egress 0 to 1,820 (none on the
      seeds whose slots are ready at once), latency copy lane 49 to 178 in chiplet-io and 340
      to 2,956 in link-bringup, at 1 to BURST_BEATS - 1 beats written; the bulk copy lane's
      reads waited for the read enable in 4,303 to 57,643 cycles per run. The landing buffer's
      own lane arbitration (``lbuf_cp_rd_en`` against the latency lane's head) is checked by
      the ``lbuf`` bench as changed with the design, not by this plan's benches.

``LCP-05``
   :Item: Cover points of the lanes (``dv/coverage/ut_cov_lcp.sv``, bound to ``ut_dma_top``;
      :doc:`coverage`): ``cg_lane_pre``, one point per stage, each a cycle in which a
      latency-class copy beat (or AW) passes the stage while a bulk copy burst is in
      progress at it or at its sibling of the bulk lane: the landing-buffer copy read
      (``lbuf_cp_rd_en`` low while the bulk lane's head slot is present and ready), the
      packers (``cp_wr_valid`` and ``cl_wr_valid`` in one cycle), the writers (both
      handshakes in one cycle), the write buffer (the latency copy writer writes a word of
      its part while the bulk copy writer has a slot open: allocated, not completed), the
      AW arbiter (a latency-class copy AW loaded into the AW register while a bulk AW waits
      in the bulk AW queue or a bulk copy channel's head slot is listed); and
      ``cg_lane_cut`` (reads of the latency copy lane by the leading beats of the slot in
      the array, 1 to BURST_BEATS; below BURST_BEATS a cut-through read)
   :Tests: ``lat_copy_stages`` (1, 2), written for these bins; ``lat_copy_preempt``,
      ``lat_copy_random``, ``lat_class_both`` for the landing-buffer point and
      ``cg_lane_cut``.
   :Status: ``make coverage`` in ``.ci/run`` on revision 0fd8341 hit every bin not excluded
      (870 of 870, 650 of 650), so every bin of ``cg_lane_pre`` and ``cg_lane_cut`` (none is
      excluded); that record gives no count per bin. The counts below are of an earlier
      measurement (recorded with revision e124169): a coverage build of ``tb_top``
      (``--coverage-user``, this module the only coverage module) per configuration and the
      runs of ``lat_copy_stages`` on seeds 1 and 2, the bins read from the coverage data
      file. Every bin hit in both configurations and on both seeds. Samples per
      point, seed 1 (seed 2): chiplet-io landing-buffer read 211 (211), packers 103 (103),
      writers 48 (48), write buffer 111 (111), AW arbiter 1 (1), ``cg_lane_cut`` 1 to 8 beats
      landed 3 to 54 times each; link-bringup landing-buffer read 117
      (115), packers 84 (84), writers 9 (9), write buffer 9 (9), AW arbiter 21 (21),
      ``cg_lane_cut`` 1 to 4 beats landed 4 to 55 times each. In link-bringup the AW-arbiter
      point is hit by listed bulk heads held back by the write-burst limit (WR_BURSTS = 2,
      one kept for the latency class) while W is stalled. The packer, writer and
      write-buffer stages are separate per lane by construction (own packer, aligner,
      write-buffer part, RAM and port): their points show both lanes' beats at the sibling
      units in one cycle, the landing-buffer and AW-arbiter points show the shared
      resource. The AW-arbiter point is thin in chiplet-io (one sample per run: the
      AWREADY-low windows of the test mostly come after the bulk lane's AWs were taken, so
      few bulk AWs wait when the latency-class AW is loaded). In chiplet-io the AW stall
      exclusion of the bound was used in 5 samples (1 to 17 cycles with an AW presented and
      AWREADY low between the last R beat and AWVALID; raw worst 23 cycles, 6 after the
      exclusion), in link-bringup in none. Also on these builds, seed 1:
      ``lat_copy_preempt`` in chiplet-io hits the landing-buffer read (73) and the write
      buffer (64) only, in link-bringup every point (packers 16, writers 12, write buffer 6,
      AW arbiter 4); in link-bringup ``lat_copy_random`` and ``lat_class_both`` hit every
      point but the writers (not run in chiplet-io on this build). On the test build
      (``scripts/run_tests.py --jobs 2 --only lat_copy``, both configurations): 14 of 14
      pass (``lat_copy_preempt`` 1, ``lat_copy_random`` 1, 2, 3 and 11, ``lat_copy_stages``
      1 and 2), with the checkers bound.

``LCP-06``
   :Item: Assertions: a latency-class copy beat waits behind at most one bulk burst at each
      stage, and no landing slot beat is read before its bank write
   :Tests: every top-level and unit run with the checkers bound (``rtl/ut_dma_chk.f``).
   :Status: the checkers that hold the property were in the design already; no new
      checker was written (they were reused, not duplicated): the landing-buffer copy read,
      no bulk read while the latency lane's head shows a latency copy beat in the array
      (``ut_lbuf_chk`` ``a_lat_first``), one copy read per cycle (``a_copy_port_onehot``),
      the bulk lane only with ``lbuf_cp_rd_en`` (``a_cp_rd_en``); the packers and writers,
      each copy lane reads only slots of its class (``ut_lbuf_slots_chk`` ``a_read_lane``)
      and offers only beats of its class's channels (``ut_wr_eng_chk`` ``a_lane_class``),
      so no bulk beat is ever ahead of a latency-class beat there; the write buffer, each
      writer allocates, writes and completes only slots of its own part (``ut_wr_buf_chk``
      ``a_alloc_ok``, ``a_wr_open``, ``a_done_open``) and no bulk channel holds a slot of the
      latency copy part (``a_cl_part_latency``); the AW arbiter, a latency-class request
      takes the next grant (``ut_sched_wr_chk`` ``a_lat_first``), no bulk data burst is
      granted while a latency-class data slot with room in the latency-class AW queue waits
      (``ut_wr_issue_chk`` ``a_lat_ahead``),
      no bulk AW is loaded while a latency-class AW waits (``a_lat_aw_first``) and a
      latency-class AW waits in its queue only behind an AW already presented
      (``a_lat_aw_wait``): at most the one bulk AW in the AW register. No beat read before
      its bank write: ``ut_lbuf_slots_chk`` ``a_read_written`` (against a written-beat mask
      the checker keeps from the write reports). None of these counts the bulk bursts a
      latency-class beat waits behind end to end across the stages; the bound follows
      from the per-stage properties above by argument.

What was read and what was run
------------------------------

This plan was written from the test bodies of ``dv/tests``, the test lists, the bench
(``dv/tb``, ``dv/agents``, ``dv/model``, ``dv/sb``, ``dv/coverage``), the bench checkers of
``dv/assertions``, the unit checkers ``rtl/*/*_chk.sv``, the unit benches of ``dv/unit``,
and the pages :doc:`coverage`, :doc:`formal` and :doc:`dv_faults`, whose figures are quoted
here as recorded there. The lists hold 571 top-level runs (``tests.list`` 129: 64 per
configuration and ``stop_cpl_writes`` in link-bringup; ``tests_fix.list`` 70,
``tests_wr.list`` 62, ``tests_rd.list`` 56, ``tests_cp.list`` 46, ``tests_featdv.list`` 36,
``tests_filldv.list`` 36, ``tests_cpperf.list`` 29, ``tests_crcdv.list`` 28,
``tests_cov.list`` 20, ``tests_eccdv.list`` 12, ``tests_fill.list`` 12,
``tests_lcpdv.list`` 10, ``tests_ecc_regs.list`` 6, ``tests_signoff.list`` 6,
``tests_rate.list`` 4, ``tests_crc.list`` 3, ``tests_ecc_rd.list``, ``tests_ecc_wr.list``
and ``tests_groups.list`` 2 each) and ``dv/unit/unit.list`` 68 unit runs;
``dv/known_issues.list`` lists none.

Latest run of the suite: ``make test`` in ``.ci/run`` on revision 16f78c3, the release RTL
of fde955d (a fresh clone with an empty HOME; README, Build and test): 639 passed, 0
failed, no known failure, that is every run of the lists above and of ``dv/unit/unit.list``.
The records below are of earlier revisions.

Run for the fill tests (section Fill descriptors (FILL)), on the design of branch ``fill``
at a347752 merged into the bench, with ``tb_top`` built once per configuration by
``scripts/run_tests.py --jobs 2`` and the same builds for every selection: ``--only fill``
38 passed, 0 failed (every run of ``dv/tests/tests_filldv.list`` and
``dv/tests/tests_fill.list``), and 40 of 40 after merging ``fill`` at 2a44fb7 (no RTL
change); for the bench's model, scoreboard, coverage and copy-frame
changes: ``--only mm2mm`` 46 passed, ``_cp`` 13, ``early`` 16, ``selftest_model`` 2,
``desc_interleave`` 6, ``perf_copy`` 6, ``lat_class`` 7 (and ``lat_class_both`` chiplet-io
its then-listed known failure, 22 cycles in its first sample), ``mixed3`` 7, ``s2mm`` 58,
``cov_wr`` 4, none failed. ``make lint`` passes. The rest of the suite, ``make coverage``
(the fill bins are not measured), ``make elab`` and ``make formal`` were not run for this
change.

Run for the bounded lending (recorded with revision 5beb1dc; the tests ``cov_inflight``,
``qos_levels``, the AW order check of ``lat_class_both`` and the ``lbuf`` unit bench), on the
design with lending bounded
to LBUF_CP_SLOTS - (HEAD_RESERVE + 1), the order-room caps and the write-side latency class,
both configurations: ``scripts/run_tests.py --only lbuf``: ``lbuf`` 12 of 12,
``lbuf_lend_drains`` and ``lbuf_lend_switch`` 4 of 4; ``scripts/run_tests.py --only
cov_inflight``: link-bringup 3 of 3 pass (4 read bursts in flight in every round),
chiplet-io 3 of 3 fail (then listed as known failures): the rounds with MM2S traffic
alone reach 30 read bursts in flight and no more, as required, but the rounds with MM2S,
MM2MM and latency-class traffic reach 31, not 32 (FEA-16): at the most (chiplet-io seed 1,
with the status logged) the egress pool and the latency reserve were full and
``rd_sched_room`` 1, and the copy pool's last slot, its head reserve, was free (free_copy
1): the copy order's head did not take it while the other bursts were in flight; whether
the stimulus or the design is the cause was not determined; and, with ``tb_top`` built once
per configuration with the suite's options and each run with the suite's run options and
its listed seed: ``qos_levels`` 2 of 2 pass (chiplet-io 6, 6, 6 and 0 of 18; 16, 8 and 4 of
28; 12 and 12 of 24; 12 and 3 of 15; link-bringup 13 and 11 of 24; 12 and 3 of 15; 12 and
12 of 24; 10 and 5 of 15), ``lat_class_both`` (link-bringup passes, chiplet-io fails on the
latency-class copy samples only, PERF-05), ``perf_egress`` 2 of 2 (chiplet-io 1,024 beats in
1,024 cycles; link-bringup 6,820 cycles, logged) and ``mm2s_all_channels`` 6 of 6. ``make
lint`` and ``make elab`` pass. The rest of the suite was not run for this change.

Run for the two copy orders in the ``lbuf`` unit bench and the latency-class post of
``cov_inflight`` (recorded with revision 988a7c3), on the design with the latency copy order
(no RTL change), with the
suite's build and run options: the ``lbuf`` unit bench built once per configuration and run
on its listed seeds, 12 of 12 pass (chiplet-io seeds 1 to 7: 49 to 142 latency copy packets
taken by the copy consumer per run, 27 to 91 copy marks given to a latency copy head, 423 to
11,129 cycles with the latency copy head hidden by the bulk copy head's mark; link-bringup
seeds 1 to 4 have no latency-class copy channel, seed 5: 88 packets and 57 marks, no cycle
hidden); ``scripts/run_tests.py --only cov_inflight``: 6 of 6 pass, chiplet-io 30 read
bursts in flight at most in the rounds with MM2S traffic alone and 32 in both rounds with
MM2S, MM2MM and latency-class traffic on each seed (30 bulk bursts in flight when the
latency-class channel was posted), link-bringup 4 in every round. The two tests' lines are
out of ``dv/known_issues.list``. The rest of the suite was not run for this change.

Run on the committed design with the copy path integrated (revision 8f5d8d1), both
configurations: the project's suite (``make test``, ``python3 scripts/run_tests.py``, every run of the five
top-level lists and of ``dv/unit/unit.list``): 361 runs passed, 0 failed, and the 2 known
failures listed in ``dv/known_issues.list`` (``mm2mm_err_order_tight`` in both
configurations, CP-03); among them the unit benches ``lbuf`` 12 of 12, ``pack`` 16 of 16 and
``wr_align`` 6 of 6. ``make lint`` (Verilator ``-Wall``, slang, Verible, the C driver) and
``make elab`` (Yosys ``read_slang``, both configurations) pass. The figures quoted for that
run (PERF-01, PERF-02, PERF-05, CP-06) are from its logs: chiplet-io ``perf_egress`` 1,024
beats in 1,024 cycles, ``perf_lat_class`` worst 6 cycles, ``perf_copy``,
``perf_copy_stall``, ``lat_class_both`` and ``perf_copy_egress`` as stated under those
items; link-bringup ``perf_egress`` 6,820 cycles and ``perf_copy`` 0.162 and 0.162 beats
per cycle, logged. The statuses of this plan that name no run rest on what the test bodies
check and on that suite run.

Run of the tests ``mm2mm_err_order_random``, ``lbuf_lend_drains``, ``lbuf_lend_switch``,
``s2mm_credit_zero`` and the extended ``lat_class_both`` on a design without the rules they
test (recorded with revision d33fdbc; ``tb_top`` built once per configuration with the suite's options, each run
with the suite's run options and its listed seed): in both configurations every run of
``mm2mm_err_order_random`` (1-3), ``lbuf_lend_drains``, ``lbuf_lend_switch`` and
``s2mm_credit_zero`` failed, and ``lat_class_both`` failed in chiplet-io and passed in
link-bringup. The tests pass on the design that has the rules (CP-03, CP-07, WR-05 and
PERF-05). With the same builds
``mm2mm_model``, ``selftest_model``, ``mm2mm_err_order``, ``s2mm_qos``, ``qos_levels`` and
``perf_copy`` pass in both configurations. The rest of the suite was not run with these
tests; ``make lint`` and ``make elab`` pass.

The runs below were made on builds before the copy path was integrated, and are kept as
records of those revisions.

Run for the copy section before the copy path was integrated (recorded with revision
8f5d8d1; ``tb_top`` built once per
configuration from the sources committed then, with the bench files of the copy section on
top, the suite's build and run options, seed as
listed): ``mm2mm_model`` passed in both configurations; every other run of
``dv/tests/tests_cp.list`` that was run failed, each waiting for its first copy record or its
first copy write burst (the build's sequencer accepts no MM2MM descriptor): in link-bringup
all 18 other runs; in chiplet-io ``mm2mm_aligned``, ``mm2mm_unaligned`` and ``mm2mm_4k``
(the other chiplet-io runs were stopped before they ended and are not counted). Beside them,
with the same binaries: every run of ``dv/tests/tests_wr.list`` (60 runs) and
``selftest_model``, ``selftest_sb``, ``selftest_mem``, ``mm2s_smoke``, ``mm2s_aligned``,
``mm2s_unaligned``, ``mm2s_keyhole``, ``mm2s_3d``, ``mm2s_read_errors`` and
``mm2s_early_errors`` in both configurations on seed 1: 80 passed, 0 failed.

Run for this plan, each test alone with the suite's build and run options (recorded with
revision 4b9801d; ``tb_top`` built once per configuration from the sources of then, ``+verilator+seed+1
+verilator+rand+reset+2 +UT_SEED=1``), in both configurations on seed 1:
``mm2s_drain_open``, ``mm2s_drain_offered``, ``req_halt_gather``, ``req_rderr_halt``,
``cpl_batching``, ``irq_coalesce``, ``error_resume``, ``desc_read_error``, ``chain_timeout``,
``qos_share``, ``perf_lat_class`` and ``regs_access``: 24 passed, 0 failed. Figures of that
run: ``perf_lat_class`` worst 4 cycles in chiplet-io (44 in link-bringup, logged);
``qos_share`` 18 and 6 ARs for weights 3 and 1 in both configurations, 69 and 8 (chiplet-io)
and 60 and 0 (link-bringup) ARs for priority 2 over 0, at most 2 bursts in flight with a
credit of 2; the batch timeout flushed 606 cycles after the head record and the coalescing
timer fired 404 cycles after the first B, in both configurations; the broken chain's record
came 126 (chiplet-io) and 127 (link-bringup) cycles after the doorbell (8 ticks of 16
cycles). After the five ``cov_*`` tests were added to the list, ``tb_top`` was built again
and they were run in both configurations on their listed seeds (``cov_rows`` and
``cov_inflight`` 1 to 3, the others 1): 18 passed, 0 failed; ``cov_inflight`` reached 16
channels and 32 read bursts in flight in chiplet-io in every round. The ``pack`` unit bench,
built the same way, on seeds 1 to 4 in both configurations: 8 passed, 0 failed (on seed 1, 4
and 5 of its 10 halts ended in a closing beat). The other tests of the suite, among them
every test of ``tests_rd.list`` and ``tests_wr.list`` (``s2mm_qos`` included) and the
``wr_align`` unit bench, were not run for this plan then; their statuses rested on what
their bodies check (``dv/known_issues.list`` listed no run then). The ``perf_s2mm`` figures
quoted here are the recorded ones of the project overview (section "Measured results"), not
measured again for this plan. Coverage, mutant and fault runs were not made again; of the
formal harnesses, only the two scheduler ones were run again then (:doc:`formal`).
