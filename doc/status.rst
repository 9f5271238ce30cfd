Release status
==============

The state of version 2.0: what was run, on which revision, and what passed; the misses of
the requirements' and of the specification's targets, with their figures and causes; the
weak checks and the design limits; what is not tested. The project overview gives one
line per issue in its section Known issues and points here for the details.

The release RTL is ``rtl/`` as at revision ``fde955d``; it differs from ``2c64909`` (and
``dc12d37``, which has the same ``rtl/``) in the completion writer and the write engine's B
tracking only (their handling of poisoned entries).
A target is the requirements' figure unless it is marked as the specification's. Version 2.0
is not signed off: the misses below stand.

What was run
------------

Continuous integration (``.ci/run``, that is ``make lint test elab coverage formal``, on a
fresh clone with an empty HOME):

- Revision ``16f78c3`` (the release RTL of ``fde955d`` with its tests and pages): passed in
  104 minutes, held to 3 of the 8 cores (``taskset``) beside a chiplet-io synthesis, a
  layout and a gate-level build, its coverage stage paused for about 12 minutes while the
  layout's router needed the memory. lint passed; test 639 passed, 0 failed, no known
  failure; elab passed; coverage: chiplet-io lines 99.9 %, branches 97.0 %, bins 870 of
  870, link-bringup 99.9 %, 98.8 %, 650 of 650 (target met; 3,015 s of coverage wall time
  with 3 jobs); formal 238 passed, 0 failed (820 s of formal wall time).
- Revision ``4e473b3`` (the same RTL; the three new ECC tests call shared helpers of
  ``ut_test_ecc_base``): passed in 55 minutes on 6 of the 8 cores beside a chiplet-io
  synthesis; test 639 passed, 0 failed; coverage the same figures (1,162 s with 6 jobs);
  formal 238 passed, 0 failed (394 s).
- Revision ``2c64909`` (the RTL before the mends of poisoned completion and B-tracking
  entries): passed in 85 minutes on an 8-core machine shared with other runs; test 633
  passed.
- Revision ``4b0f48f`` (569 runs of ``make test``): passed in 25 minutes on an unloaded
  machine.
- The requirements aim at half an hour for this command. The runs of the release RTL took
  104 and 55 minutes on 3 and 6 cores of a loaded machine; its time on an unloaded machine
  is not measured, so the aim is not shown met.

No test fails: ``dv/known_issues.list`` lists no run.

Outside CI, each by its make target (details under Sign-off flows):

=====================================  ==============================  =========================
Target                                 Revision                        Result
=====================================  ==============================  =========================
``make synth CONFIG=chiplet-io``       ``fde955d``                     misses 500 MHz (-642.9 ps)
``make synth CONFIG=link-bringup``     ``fde955d``                     meets 500 MHz
``make pnr-budgets``                   ``220bd12``                     6 unit ports on paths
                                                                       over the period
``make pnr UNIT=<unit>``               ``7c6e64f``, ``2c64909``,       15 of 18 units laid out,
                                       ``fde955d``                     7 clean
``make gate``                          ``fde955d``                     passed (3 tests)
``make xstart``                        ``fde955d``                     passed
``make mutants``                       drawn on ``7a36fd9``, run on    27 killed, 2 proved
                                       ``ebfd15c`` and ``4498bdb``;    equivalent, 1 waived
                                       not as one command
``make mutants-eqv``                   link-bringup                    both proofs and their
                                                                       controls pass
=====================================  ==============================  =========================

Performance figures
-------------------

The project overview's table "Measured results" gives each figure with its test, target
and the revision on which it was read. Every performance test fails when its target is
missed in chiplet-io; in link-bringup it logs its figures, except ``lat_class_lb``,
``lat_copy_preempt``, ``lat_copy_stages``, ``lbuf_lend_switch`` and ``rate_block``, which
enforce theirs there too (the regulator's bounds of the specification are enforced in both
configurations). The run of ``make test`` in ``.ci/run`` of ``16f78c3`` passed every one of
them, and every figure of the table was read from its logs.

What the figures do not show:

- ``perf_lat_class`` saturates the read side only; the requirements ask for the latency
  class with both directions saturated, which ``lat_class_both`` measures. It counts a
  sample as saturated on the landing slots and the W beats, not on the read-engine entries,
  of which 3 to 4 were free at each arrival (the Test plan page, section Gaps).
- The copy throughput is measured at 40-cycle latency without data-port stalls only (the
  Test plan page, section Gaps).
- The figures that the tests log without a target are listed under the project overview's
  table.

Sign-off flows
--------------

Synthesis
~~~~~~~~~

chiplet-io, ``SYN_PATH_ROWS=200 make synth CONFIG=chiplet-io`` on ``fde955d`` (the release
RTL), slow corner before placement (ideal clocks, no wires): worst setup slack -642.9 ps,
total negative slack -7,271,212.0 ps, 24,987 failing endpoints, 33,331 endpoints under 300
ps; 1,205,649 cells, 55 macros, 185,119.6 um2; the report's last check, the crossing from ``clk`` to ``pclk``,
had not ended when this was written: not passed for this run (the other checks pass). On ``dc12d37`` (the RTL
before the mends of the poisoned completion and B-tracking entries): -665.4 ps, 24,760
failing endpoints; on ``87acb3a`` (the ECC and CRC32C RTL): -681.1 ps, 22,845 failing
endpoints; ``974566d`` (version 2.0 without the ECC and the CRC32C) met the clock (+96.2
ps).

- The worst path is inside a CRC32C engine's stage 1: a chain of about 45 XOR cells, 51
  cells in all (on ``87acb3a``), where the engine synthesized alone had 20 cells and +819.5
  ps.
- The other failing pairs (``fde955d``): the fetcher's assembly context into the prefetch
  store and the sequencer (down to -590.3 ps); the completion queues' ECC slot select into
  the completion writer (-561.6 ps); the copy packers' output queues into the copy
  aligners, the CRC32C tags and the sequencer's write plans (-505.3 ps); the sequencer's
  write plans into the write aligner's CRC32C engine (-385.4 ps); the B tracking's later
  retire into its head flags (-45.8 ps); on ``87acb3a`` also the ingress control decode into
  the CRC32C tag queues, the landing buffer status, the W reader's last-beat free into the
  write buffer's credits, the rate regulator's pay stage and the assembly's byte count.
- Pairs whose RTL did not change lost slack too; that general loss is not analysed. The
  pairs from 0 to 300 ps have no reason written one by one.
- The causes as read in the RTL and the proposed RTL changes (none made) are on the
  Synthesis and timing page, section Failing paths, chiplet-io (of ``87acb3a``).
- The latency copy lane's area, from a synthesis of its parts as their own tops on
  ``bf3ae55``: ``make synth CONFIG=chiplet-io UNIT=ut_pack PARAMS="COPY 1"`` (its packer)
  42,000 cells, 5,524.8 um2; ``make synth CONFIG=chiplet-io UNIT=ut_wr_align
  PARAMS="SLOT_BASE 14 SLOTS 2 COPY 1"`` (its aligner) 24,984 cells, 2,920.8 um2; with the
  write buffer's latency RAM (12 macros, 1,225.7 um2 by the wrapper's tiling rule) about
  9,671 um2, an upper figure (each part alone keeps logic that the top level's constants
  remove).

link-bringup, ``make synth CONFIG=link-bringup`` on ``fde955d`` (the release RTL; the
netlist that ``make gate`` and ``make xstart`` use, built by them): WC setup worst slack
+204.3 ps, 663 endpoints under 300 ps (no reason written one by one), 265,181 cells, no
macro, WC removal +63.6 ps; every constraint check passes (+213.7 ps on ``dc12d37``). Its
recovery, -26,604.3 ps on the unbuffered reset net before placement (one driver for every
reset pin), is not a layout figure.

Layout
~~~~~~

link-bringup is laid out unit by unit (``make pnr UNIT=<unit>``), each unit against the port
budget table of ``make pnr-budgets``. The constraints time every unit's reset input
(recovery and removal, with a port budget), the top-level ports with a maximum delay of 30 %
of the period and a minimum of 0, and the register crossing's bus paths against one
destination period; ``make synth`` and ``make pnr`` fail on a failed constraint check (the
Synthesis and timing page, What was run).

- Port budget table of ``220bd12`` (the release RTL but the prefetch store's chain-break
  mend, which changes no port): longest path between units 2,110.6 ps, through the copy
  packers' ``pack_egr_beat[26]``; 6 unit ports on paths longer than the period.
- Laid out with that table (revisions ``7c6e64f`` and ``2c64909``, whose RTL of these units
  is the release's, and ``fde955d`` for ``ut_cpl``), 15 of the 18 units: every net routed,
  0 DRC in all. Clean at both corners (setup, hold, recovery, removal): ``ut_chan_ctl``,
  ``ut_sched``, ``ut_desc_fetch_ctx``, ``ut_egress``, ``ut_rd_eng``, ``ut_desc_fetch_walk``
  and ``ut_cpl`` (WC setup +29.8 ps, 30,706 cells, 159 minutes, 9.5 GB).
- Misses: WC setup ``ut_ingress`` -4.7 ps (a path through the unit), ``ut_pack`` -23.5 ps (a
  path through the unit), ``ut_pack_COPY_1`` -62.9 ps (the output queue's read pointer to
  ``pack_egr_beat``, on a path between units longer than the period), ``ut_lbuf_slots``
  -29.5 ps (the head registers' outputs), ``ut_desc_fetch_asm`` -35.8 ps (a path through the
  unit), ``ut_desc_fetch_store`` -201.6 ps and BC -152.1 ps (the bypass offer through the
  unit, whose inputs have no timed budget: a window below zero); hold ``ut_regs`` -19.2 ps
  WC, -11.8 ps BC (two of the write engine's ECC event inputs, *t* 0.97, no setup room for
  the hold repair); removal ``ut_lbuf_pkt`` -5.6 ps WC, -5.1 ps BC (its reset input into
  the packet-order FIFO pointers).
- This is the second layout of the release: with the table of ``be1fe48`` on ``99ccff2``
  (the same RTL but the store's mend) 11 units were laid out, 6 clean, and ``ut_pack`` missed
  by -156.0 ps, ``ut_pack_COPY_1`` by -171.8 ps (budgets from before the read-stream gate).
- Not laid out: ``ut_lbuf_banks`` (its router stopped twice by the machine's memory, at about
  7 GB, beside other runs), ``ut_xfer_seq`` (stopped for memory), and ``ut_wr_eng``, which
  is past 40,000 cells and not split into its blocks.
  ``ut_dma_top`` itself holds cells in no layout unit: the rate regulator, the fill
  generators and merges, the CRC32C tags and ports.
- The reset budget is tight: the budget synthesis drives every unit's reset pin from one
  unbuffered cell, so the rule gives ``rst_n`` *t* = 0.9313 in five units (137 ps for the
  unit's reset tree and recovery); those laid out pass.
- The assembled design is not timed after layout.

The Synthesis and timing page, section Layout (make pnr), has the tables and the misses
with their proposals.

Gate level
~~~~~~~~~~

The link-bringup netlist of ``fde955d`` (the release RTL; 265,181 cells, built by the gate
targets), on a machine shared with a chiplet-io synthesis and a layout:

- ``make gate GATE_JOBS=2 GATE_TEST="mixed3_random lat_class_both perf_copy_stall"``
  passes: each of the three tests (seed 1) prints its PASS line on the netlist (runs of 53
  s, 190 s and 91 s; the bench build 51 minutes, 48 of them Verilator).
- ``make xstart`` passes: all 17 control outputs known in 425 samples from the reset
  assertion on (13 of them X or Z before the reset); 434 of the 504 other output bits
  (datapath, not checked) are X or Z at the end.

A test that reads RTL nets by name (``drain_fetch_race``) stops as not runnable on a
netlist.

Mutants
~~~~~~~

The 30 one-line faults drawn once across every unit on ``7a36fd9``, run in link-bringup
(the Mutation testing of the RTL page): 27 killed (2 of them by tests written for them
after they had survived, ``regs_counters_apart`` and ``regs_page_alias``; one more,
``stop_cpl_writes``, was written for its line before the run), 2 proved equivalent, 1
waived as equivalent by argument (``cpl-egr-hit-in-drain``).

- The two proofs (``make mutants-eqv``) are miters proved with SymbiYosys that assume the
  neighbouring units' rules, not eqy or mcy as the requirements name: the faults are
  equivalent only in the product, and eqy, run on one of them (``pool-eg-lend-ignored``),
  found the partition of the changed condition not equivalent, its inputs being free at the
  unit's boundary.
- ``make mutants`` has not been run as one command on the current RTL, whose changes moved
  some of the drawn lines, and is not in CI: it builds the bench once per fault (about 8
  minutes measured for one build on an unloaded machine). Two of the list's old texts no
  longer occur as written in the current RTL (``fast_rsp  = fast && hd_end_q[b_chan];`` of
  ``ut_wr_btrack``, ``push_entry.user_tag  = seq_cpl_xfer.user_tag;`` of ``ut_cpl_chan``:
  their spacing changed since ``4498bdb``), so the script would report those two as invalid
  on it (checked by searching the RTL, not by a run).

Formal
~~~~~~

``make formal`` in ``.ci/run`` of ``16f78c3``: 238 passed, 0 failed, both configurations.
The runs recorded on the Formal proofs of the control blocks page are of earlier revisions.
What the proofs do not cover:

- The write engine's AW and W issue (``ut_wr_issue``) is proved by k-induction in both
  configurations on a contract model of its ECC FIFOs (data through, no ECC flags, injection
  low; the codec's clean case is proved at each of their codeword widths), not on the ECC
  FIFOs themselves: a codeword invariant over every entry did not close in 5 minutes. The
  injected and corrected paths of those queues are in no proof.
- The write engine's B tracking and write-buffer credit counters are bounded checks only;
  the B tracking's harness ties its ECC injection and poison-mark inputs to 0, so its
  handling of poisoned entries is checked in simulation only (``ut_wr_btrack_chk``,
  ``ecc_wr``, ``ecc_wr_poison``).
- The landing-slot pool proof (``ut_lbuf_pool``) runs in link-bringup only and assumes that
  a head mark is stable between a grant's decision and its allocation.
- The W order equal to the AW presentation order is asserted in simulation only.
- Rate regulator (``ut_sched_rate``): the window bound is a bounded check of 10 cycles in
  link-bringup (task ``lb_win_bmc``), not a proof (its k-induction did not finish in 10
  minutes); the level bounds are proved. The harness ties the fill inputs off: the fill
  pays are checked by ``ut_sched_rate_chk`` in simulation only.

Coverage
~~~~~~~~

``make coverage`` in ``.ci/run`` of ``16f78c3``: the figures above. The Results of the
Coverage page are of an earlier revision. Each configuration has a few excluded lines and
branches and two excluded bins, each with its reason in ``dv/coverage/exclusions.list``; the
unreachable ones rest on a reading of the RTL, not a proof.

The copy-lane preemption cover points (``ut_cov_lcp``, ``cg_lane_pre``), one per stage
(landing-buffer copy read, packers, writers, write buffer, AW arbiter), are all hit in both
configurations in that run (``lat_copy_stages`` on seed 2 in ``dv/tests/tests_cov.list``).
The packer, writer and write-buffer stages are separate per lane by construction: their
points show both lanes' beats at the sibling units in one cycle, not a wait. The AW-arbiter
point is thin in chiplet-io: one sample per run of ``lat_copy_stages`` (seeds 1 and 2;
link-bringup 21), as the test's AWREADY-low windows come after the bulk lane's AWs were
taken.

Features: misses and limits
---------------------------

SEC-DED ECC
~~~~~~~~~~~

- Egress TDATA passes the ECC decoder after the output register (TVALID, TKEEP, TLAST and
  TID come straight from flops), so the requirement that egress starts at flops holds for
  TDATA only with that decoder; timed before placement only (``87acb3a``: at least +246.0
  ps). Why the decoder sits there: the Stream ports page, SEC-DED ECC of the egress data
  stage.
- The null beat that closes a drained egress packet carries the stored word of the beat
  before it, and the egress data stage counts an ECC event on every accepted beat, so an
  error of that word is counted again when the null beat is accepted: ECC_CE_CNT or
  ECC_UE_CNT of the egress data stage counts one error twice. No data and no record code is
  affected. No top-level test reaches it. A mend would count events only on beats with
  bytes, as the header of ``ut_egress`` states (events counted once per beat).
- A response that the completion writer's head takes in its arrival cycle is written into
  its response-queue slot and popped in the same cycle (the RTL's rule), so a one-shot
  CPL_RESP injection can take place (ARM reads 0) on a word that is never decoded. The
  Completion writer page, SEC-DED ECC, says such a response is not stored first.
- Not protected in this version, by decision written in the unit pages, where the
  requirements ask for SEC-DED ECC on the landing buffer and queues: the landing buffer's
  bank write queues and pool word addresses, its packet orders, slot table and free list;
  the egress port's side fields (TKEEP, TLAST, TID, descriptor ends and codes); the AR
  FIFO's channel FIFO and the AR register; the two head entries of each channel's
  completion transfer queue (flops between the queue RAM and the record select).
- A poisoned egress beat that is not last marks the next descriptor that ends after it, also
  when a descriptor ended exactly at the beat's last lane (the port does not know where the
  ends lie in the beat).
- A poisoned AR FIFO entry stops its channel's reads until the channel is drained or
  aborted; RUN alone does not recover it, and the egress (or copy) consumer waits for that
  channel's packet until then.
- A poisoned completion transfer entry's record carries DESC_INDEX, PHASE and USER_TAG as
  read (the index limited to the channel's ring, so the record is written inside its
  completion ring, but maybe in the wrong slot), BYTES as read on an MM2S channel (the
  channel's CNT_BYTES adds it) and EOP as read except on an S2MM channel.
- A poisoned completion transfer entry's IRQ flag is used as read: a flipped flag adds or
  drops one IRQ-flagged completion in the channel's coalescing count (with COAL_COUNT above
  1 every later interrupt comes one completion early or late, until the count fires or the
  ring is reset; with COAL_COUNT 1 one interrupt is lost or added). Found by reading
  ``ut_cpl_chan`` and ``ut_cpl_coal``; no test injects that case. A mend would keep a
  trusted IRQ flag per entry beside the needs-response flags.
- A poisoned write-engine queue entry is fatal (recovery by core reset). Of two
  uncorrectable B-tracking retires in one cycle only the B retire's channel gets the ECC
  halt at once; the other's channel error-halts when its record (ECC_UNCORR) is written,
  except when an earlier burst of that descriptor had already failed: the record then
  carries the earlier code and, with CONT_ON_ERR = 1, that channel is not halted (read in
  ``ut_wr_btrack``; no test makes two such retires meet). A mend would hold the later
  retire's halt for a cycle.
- A poisoned B-tracking entry of a channel that drains or aborts still raises its ECC halt:
  no state changes, but ERR_LOG, when not VALID, logs ECC_UNCORR with NO_INDEX for a
  descriptor the drain discards (as every error event while draining does); the completion
  writer and the read engine raise no halt for a draining channel.
- Registers: an ECC halt without a record (ERR_LOG.NO_INDEX) is not logged in the group's
  GERR_LOG; no capability bit tells software which memories are protected.
- Timing: the decoders sit in the existing read cycles (no added stage). In the chiplet-io
  synthesis of ``fde955d`` the response queues' decoders in the record cycle miss by up to
  561.6 ps (-473.8 ps on ``dc12d37``: the mended zero-byte test waits for the first
  codeword's uncorrectable flag), and the B tracking's later retire into its head flags
  misses by up to 45.8 ps (+67.6 ps on ``87acb3a``: the mended ECC_UNCORR and end-flag
  selects); in that of ``87acb3a`` the ingress beat register's control decode missed on
  its way into the CRC32C tag queues and engine, and the W reader's last-beat free into the
  write buffer's credits missed. Proposals: the Synthesis and timing page, run of
  ``fde955d``.

Inline CRC32C
~~~~~~~~~~~~~

- The record of a CRC_EN egress descriptor waits in the completion writer for its CRC32C,
  up to ``crc32c_lat - 3`` cycles (7 in chiplet-io) after the port's response, so the
  requirements' 3-cycle record figure (``perf_cpl``) holds for descriptors without CRC_EN
  only. Holding every egress beat in the packer's output queue until its CRC32C, which
  would meet it, would cost every egress beat 7 cycles and keep a draining channel behind a
  stalled sink; it is not used.
- An S2MM buffer that ends inside an ingress beat whose rest goes on into the next buffer
  gets its CRC32C only with the aligner's next operation (the packet's next beat): its
  record waits for that beat.
- The engines' stage 1 and the tag queues' pops miss the clock in the chiplet-io synthesis
  of ``87acb3a`` (Synthesis above).

Rate regulators
~~~~~~~~~~~~~~~

- Admission by packet lets a packet's later bursts go at the full rate into a debt below
  RATE_DEBT (16 bursts). A regulated packet of more than 17 bursts still holds its consumer
  (the egress or copy packet order) for its bursts beyond the debt; ``rate_block`` passes
  with 16-burst packets (97.6 % of the rest in chiplet-io, 91.5 % in link-bringup, target
  90 % of the specification). The window bound grows by the debt (at most the packet less
  one burst).
- S2MM write bursts are admitted one by one, so a regulated S2MM channel whose packet has
  filled its WR_CREDITS holds the ingress stream (not tested).
- A fill pays its bytes at its fill generator's pick and then writes at the full rate; the
  lane's writer input interleaves fills and copies of different channels by write burst
  (the copy writer keeps a context per source: the Write engine page, Fill generator and
  merge), so a picked fill waits for at most the copy burst in progress (``rate_fill`` and
  ``rate_fill_lane`` pass in both configurations).
- A fill larger than about 2 MiB less the depth pays only down to the bucket's floor (E
  saturates), so such fills exceed the rate.
- A regulated channel is granted at most once every five cycles: 80 % of the port in
  link-bringup (6.4 of 8 bytes per cycle), above the port in chiplet-io.
- A channel's admitted-packet flag (a packet whose first burst was admitted takes its later
  bursts by the debt rule) is cleared by the packet's last read command and while the
  channel is STOPPED (the bucket held full). A channel error-halted inside a packet and
  resumed with RUN goes from ERROR to RUNNING without STOPPED, so its next packet's first
  burst is admitted by the debt rule: one packet over-admitted, within RATE_DEBT. Found by
  reading the RTL (``ut_sched_rate``), not run.
- The formal limits are under Formal above.

Copy lanes and fills
~~~~~~~~~~~~~~~~~~~~

- The merge's turn lies on the path from the sources' flops through the beat multiplexer to
  the copy writer's ready (a turn in the cycle it is decided), and the swap and the
  yield-held beat each cost one cycle per turn. In the chiplet-io synthesis of ``dc12d37``
  the copy packers' output queue into the copy aligners misses by up to 562.8 ps, a path
  through the merge (not analysed cell by cell); the link-bringup synthesis meets it. The unit
  bench of the aligner drives one source and never makes the writer swap: the swap is
  exercised by the top-level tests only.
- A fill and a copy of different channels in one copy lane share its writer input by write
  burst (the merge's switching rule; the checker bounds a waiting source at 2 x BURST_BEATS
  + 4 beats of the other); a latency-class channel's fills and copies take the latency lane.
- A descriptor of a channel behind one of its fills is accepted only once the fill is
  picked (one fill command register per channel): a copy after a fill gets no read-ahead;
  one-beat fills reach about 0.5 beats per cycle.
- The copy lanes share the landing buffer's copy bank phase, the latency lane first: while
  the latency lane's head slot has written beats it has not read, the bulk lane does not
  read (the bulk lane's wait is not measured).
- The latency lane has 2 write-buffer slots (1 in link-bringup), so a long latency-class
  copy is bound by them and the write latency.
- The bulk copy lane reads a slot once it is ready (its slots show no written-beat count),
  so it can meet the bank-phase case that the egress packer's read stream avoids: the
  writes of the slot behind wait in their banks behind its reads, and the lane loses
  LBUF_BANKS = 4 cycles at the second slot at one bank alignment in four (the Landing
  buffer page). Performance only; not measured by a test (the copy figures of the
  measured-results table meet their targets).

Latency class
~~~~~~~~~~~~~

- The latency-class copy figure (worst 15 cycles against 16) has one cycle of margin: its
  budget is 12 + q + w cycles, w = 0 to 3 cycles of bank-phase wait and q the cycles the
  burst's last beat waits in its bank's write queue behind other channels' traffic (up to 2
  x WQ_BOUND = 16 by the write-queue bound); latency-class writes have no priority there.
- A latency-class copy burst may take any free latency-reserve slot. The reserve's head
  rule for the egress latency order rests on the copy lane freeing its reserve slot without
  egress (the Landing buffer page, Landing-slot pools): reasoned, and run in the landing
  buffer's unit bench and the formal harnesses of ``ut_sched`` and ``ut_lbuf_pool``, not
  proved for the whole design.
- The property that a latency-class copy beat waits behind at most one bulk burst per stage
  rests on the per-stage assertions of the unit checkers (the Test plan page, LCP-06); none
  counts the bulk bursts end to end.
- While a channel is in the latency class, bulk bursts leave one read-engine entry free;
  latency-class bursts may take every entry, and a channel joining the class then waits for
  one to return. The write-buffer latency reserves cost bulk traffic 2 of 8 slots per share
  in chiplet-io, 1 of 4 in link-bringup.
- The write engine counts the grant in flight against the latency-class AW queue's room
  whatever the grant is (a null or dropped pop included), so with one entry queued a
  latency-class data slot may not request in that cycle, and a bulk burst granted then can
  reach the AW register one cycle ahead of it: the latency-class burst then waits for that
  one AW (within the write-side figure; the Write engine page, Latency class: budgets).
- A latency-class egress packet of more bursts than the reserved latency slots may wait
  behind bulk traffic when the bulk slots are scarce.

Channel groups
~~~~~~~~~~~~~~

- A group page gives the virtual function every register of its channels, QOS and AXI_ATTR
  included, so it can set their latency class, credits and AxPROT.
- Ring, completion and MSI addresses are not range-checked.
- Record and MSI writes of every channel share AWID 0 on the descriptor port, so no ID tells
  their group.
- The physical function's ``irq`` also follows a group channel's interrupt; only
  GCTRL.LEVEL_IRQ_EN turns it off, for every channel.
- Moving a channel renumbers the group's channels above it: membership is to be changed
  while the group is disabled.

Other limits
~~~~~~~~~~~~

- A drain of an S2MM channel whose packet is open on the ingress stream ends only when the
  link sends that packet's TLAST.
- link-bringup S2MM, copy and fill are bound by its 2 write bursts in flight.
- While no channel is MM2MM, egress borrows at most ``LBUF_LEND_SLOTS`` copy-pool slots, so
  MM2S traffic alone holds at most 30 landing slots and 30 reads in flight in chiplet-io.
- The landing buffer's consumers read in fixed bank phases: a packet start or a read gap
  waits up to 3 cycles for its bank (the measured figures include it).

What is not tested
------------------

The Test plan page lists the cases with no test, or a weaker one than the requirement asks,
in its section Gaps. Beside them:

- Checked in a unit bench only: the latency-class burst's use of a reserved landing slot
  (the Test plan page, FEA-13); the cut-through reads of latency-class slots (LCP-04).
- Design properties that no test observes: the egress port's TVALID, TKEEP, TLAST and TID
  from flops, the packers' registered output-queue pop, the write engine's AW and W from
  flops (FEA-19).
- Not tested: the clamps of RING_SIZE, DIR and BATCH.SIZE (REG-13); the CTRL command
  precedence (FEA-26); the PROD_COUNT wrap at 2**17 (REG-07).
- SEC-DED ECC. The tests pass in ``make test`` of ``16f78c3``: ``ecc_random`` (seeds 1 to
  3), ``ecc_fatal``, ``ecc_every`` and ``ecc_saturate`` (``dv/tests/tests_eccdv.list``),
  ``ecc_rd``, ``ecc_regs``, ``ecc_cpl_xfer``, ``ecc_cpl_resp``, ``ecc_wr``,
  ``ecc_cpl_crc``, ``ecc_cpl_poison`` and ``ecc_wr_poison`` in both configurations, and the
  ``ut_ecc`` unit bench. Not tested: double errors in data bits of
  a fatal control word (the W queue entry, the ingress control word: the engine's state may
  then be inconsistent; ``ecc_fatal`` uses check bits); the AW queues and the W FIFO;
  EVERY = 1 on DESC, RD, WBUF_CP and the completion queues; the saturation of UE_CNT
  (65,535 double errors would need as many error-halt recoveries). ``ecc_random`` bounds
  ECC_CE_CNT of CPL_XFER and CPL_RESP from above only (an injected entry or response that
  goes straight into the head is written and never read back), so those two are counted
  exactly only by ``ecc_cpl_xfer`` and ``ecc_cpl_resp``.
- Inline CRC32C. The tests pass in both configurations: ``crc_smoke``, ``crc_random``
  (seeds 1 to 3), ``perf_egress_crc``, ``perf_copy_crc``, ``perf_s2mm_crc``, eight existing
  tests rerun with the CRC option at seed 11 (``dv/tests/tests_crcdv.list``) and the ``crc``
  unit bench. Not tested: an ingress packet stopped mid-way; a drain or abort while CRC32C
  results are in flight.
- Bench: the copy test frame's tasks ``expect_records_topup``, ``expect_stopped_topup``
  and ``wait_chan_quiet`` wait as long as their top-up period and so never top up while
  they wait: ``perf_copy_egress``, ``lat_class_both``, ``fill_mixed`` and four
  ``req_*_cp`` tests go without the background refills they describe during those waits.
