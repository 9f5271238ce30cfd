Coverage
========

This page gives the code and functional coverage of the RTL under the top-level tests, how it
is measured, what is excluded and why, the holes that remain and the stimulus that would close
them. The target of the requirements is 90 % of the RTL's lines and branches, every exclusion
with a reason, and the cover points of the test plan (:doc:`testplan`, section Cover points).

Command
-------

.. code-block:: sh

   python3 scripts/coverage.py --report-only   # figures only
   python3 scripts/coverage.py                 # also fails when the target is missed

For each configuration (chiplet-io, link-bringup) the script builds ``tb_top`` with the
options of the test build plus ``--coverage-line --coverage-user`` (the per-cycle code at
``-O1`` as in the test build, the run-once code at make's default ``-O0``, ``-j 2``), runs every
line of ``dv/tests/tests.list`` of that configuration with its seed and plusargs (at most three
runs at once), merges the data files with ``verilator_coverage --write``, writes the lcov file
(``--write-info``) and the annotated sources (``--annotate``), and prints the report. Results
go to ``build/cov/<configuration>/``: ``merged.dat``, ``merged.info``, ``annotate/``,
``report.txt``, and the log of every run in ``logs/``.

A run passes as in the test runner: exit code 0, one ``RESULT: PASS`` line, no
``RESULT: FAIL`` line, and here also a coverage data file. The script exits non-zero when a
build or a run fails (a run listed in ``dv/known_issues.list`` is reported as a known failure
and its data is not merged), when a file is missing, when a line of a data file, of the lcov
file or of the exclusion list cannot be parsed, when an exclusion matches nothing, and, without
``--report-only``, when the line or branch total of a configuration is under 90 % or a
covergroup bin that is not excluded was never hit.

What the figures are
--------------------

Only files under ``rtl/`` are counted; the bench (``dv/``) is compiled with coverage but not
reported. A unit is a folder ``rtl/<unit>``.

* **Lines**: the ``DA`` records of the lcov file that ``verilator_coverage`` writes, one per
  source line inside a procedural block or function, hit when any of Verilator's line points
  on that line was reached in any module copy.
* **Branches**: Verilator's points of type ``branch``: both arms of each ``if`` (also an ``if``
  without ``else``) and both operands of each ``?:``, in procedural code and in continuous
  assignments. Verilator makes one module copy per parameter set; the per-channel modules
  (completion channel, register page) have a channel-index parameter, so their branches are
  counted once per channel. The report gives this figure per unit and in total, and also the
  branches per source point (an arm taken in any copy).
* **Covergroup bins**: every bin and cross bin of the covergroups of ``ut_cov``, read from the
  merged data file (points of type ``covergroup``), not from ``get_coverage()``.

Exclusions
----------

Exclusions come only from ``dv/coverage/exclusions.list``, one pattern and its reason a line. A
pattern is a source glob with an optional line range, applied to lines and branches, or
``bin:`` and a bin name. Every entry must match something, so a line range that no longer
points at its code fails the script instead of hiding other code.

===================================  ==============================================================
Exclusion                            Reason
===================================  ==============================================================
``rtl/*/*_chk.sv``                   Checker modules bound to the units: assertion support logic,
                                     not design logic (``rtl/ut_dma.f`` does not list them).
``ut_fifo.sv`` lines 67-68, 76-77,   The flush input is tied low in every instance of the design;
86-87                                the unit bench of the cell drives it.
``ut_byte_rotator.sv`` lines 49-50   A constant function, called only to set localparams.
``ut_apb_front.sv`` line 66,         The default arm of a unique case on a state register that is
``ut_chan_ctl.sv`` line 122          reset and only ever loaded with enumerated states.
``bin:cg_inflight.cp_bursts.over``   More read bursts in flight than RD_BURSTS would break the
                                     read engine's limit: an illegal value, not a goal.
===================================  ==============================================================

Paths that are unreachable only because a function is not built in this release (the write
engine and the ingress port) are not excluded: they are holes until those units exist.

Results
-------

Run of ``scripts/coverage.py --report-only`` on the current tree: all 44 runs of each
configuration passed (no known failure listed). Lines and branches per unit, hit/total (CIO:
chiplet-io, LB: link-bringup):

=========  ==================  ==================  ==================  ==================
Unit       CIO lines           CIO branches        LB lines            LB branches
=========  ==================  ==================  ==================  ==================
common     104/104 (100.0 %)   125/126 (99.2 %)    104/104 (100.0 %)   125/126 (99.2 %)
cpl        317/327 (96.9 %)    925/1068 (86.6 %)   323/330 (97.9 %)    186/204 (91.2 %)
ctl        45/45 (100.0 %)     18/18 (100.0 %)     45/45 (100.0 %)     18/18 (100.0 %)
fetch      532/548 (97.1 %)    128/130 (98.5 %)    532/548 (97.1 %)    127/130 (97.7 %)
lbuf       320/320 (100.0 %)   89/90 (98.9 %)      320/320 (100.0 %)   89/90 (98.9 %)
pack       224/224 (100.0 %)   68/68 (100.0 %)     224/224 (100.0 %)   68/68 (100.0 %)
rd         100/100 (100.0 %)   32/32 (100.0 %)     100/100 (100.0 %)   31/32 (96.9 %)
regs       282/298 (94.6 %)    591/670 (88.2 %)    284/298 (95.3 %)    131/138 (94.9 %)
sched      79/86 (91.9 %)      10/12 (83.3 %)      79/86 (91.9 %)      10/12 (83.3 %)
seq        204/205 (99.5 %)    33/34 (97.1 %)      204/205 (99.5 %)    34/34 (100.0 %)
stream     69/69 (100.0 %)     24/24 (100.0 %)     69/69 (100.0 %)     24/24 (100.0 %)
**total**  2276/2326 (97.9 %)  2043/2272 (89.9 %)  2284/2329 (98.1 %)  843/876 (96.2 %)
=========  ==================  ==================  ==================  ==================

Branches per source point (an arm taken in any module copy): chiplet-io 678/698 (97.1 %),
link-bringup 683/702 (97.3 %).

Covergroup bins hit: chiplet-io 361 of 388, link-bringup 206 of 228 (one bin excluded in
each).

Against the target: lines pass in both configurations. Branches pass in link-bringup and miss
in chiplet-io by two arms (2043 of 2272, 89.9 %; 90 % needs 2045): the misses there are
mostly per-channel arms of the completion channel and the register page, each missed in 15 or
16 channel copies. The cover points of the test plan are not all hit in either configuration.
The target is therefore not met; ``scripts/coverage.py`` without ``--report-only`` exits
non-zero.

Covergroup bins never hit
-------------------------

In both configurations:

* ``cg_chain.cp_len.over`` and the crosses ``x_len_err.over_x_clean`` and
  ``over_x_with_error``: no chain longer than PREFETCH is posted.
* ``cg_resp.x_resp_pos``: ``decerr_x_single``, ``exokay_x_single``, ``slverr_x_single``
  (an error on a single-beat burst); chiplet-io also ``slverr_x_last``, link-bringup also
  ``decerr_x_first``.
* ``cg_shape.x_len_keyhole``: ``one_burst_x_keyhole``, ``over_4k_x_keyhole``.
* ``cg_shape.x_len_rows``: ``one_burst_x_many``, ``over_4k_x_many`` (rows of exactly one
  burst, or over 4 KB, in a 2-D or 3-D descriptor).
* ``cg_sink.x_mode_wait``: ``always_ready_x_short_wait``, ``always_ready_x_mid_wait``,
  ``always_ready_x_thousands``, ``before_beat_x_short_wait``, ``before_beat_x_mid_wait``,
  ``before_beat_x_long_wait``, ``held_low_x_mid_wait``, ``held_low_x_thousands``,
  ``percent_x_thousands``; link-bringup also ``held_low_x_short_wait`` and
  ``held_low_x_long_wait``. The mode is sampled when the beat is accepted, so a wait under
  ``always_ready`` means the sink changed mode during the wait; some of these crosses may be
  unreachable with the sink's modes and are to be reviewed with the bench's author before any
  of them is excluded.

Only in chiplet-io:

* ``cg_inflight.cp_bursts`` bins ``n[30]`` and ``n[31]``: never 31 or 32 read bursts in
  flight.
* ``cg_inflight.cp_chans`` bins ``n[11]`` to ``n[15]``: never more than 11 channels with read
  bursts in flight at once.

Largest uncovered regions
-------------------------

A region is a run of uncovered lines of one file, ended by a covered line. The twenty largest,
over both configurations (CIO: chiplet-io only, LB: link-bringup only), with the RTL they
hold and the stimulus that would reach them:

.. list-table::
   :header-rows: 1
   :widths: 28 32 40

   * - Region (lines)
     - What it is
     - Stimulus
   * - ``ut_desc_fetch_store.sv`` 161-164 (4)
     - A broken chain ends at its EOP; the store full of one open chain breaks it
       (CHAIN_LENGTH); with the timeout row, also branches 65-66 (the code of a break).
     - Post an MM2S gather chain of more than PREFETCH descriptors before its EOP descriptor
       (also hits ``cg_chain.cp_len.over``); expect the CHAIN_LENGTH code on the records.
   * - ``ut_desc_fetch_store.sv`` 172-175 (4), 166 (1)
     - The partial-chain timer counts, and on expiry breaks the chain (CHAIN_TIMEOUT).
     - CHAIN_TIMEOUT non-zero; ring a doorbell for the first descriptors of a chain only,
       wait longer than the timeout, then post the rest; expect CHAIN_TIMEOUT and the
       chain-stall counter to count.
   * - ``ut_cpl_writer.sv`` 204-206 (3), 200-202 (3, CIO)
     - A batch of several contiguous records written as one burst.
     - BATCH.SIZE above 1 with several descriptors of one channel completing back to back
       (short transfers), and a batch timeout long enough for the batch to fill.
   * - ``ut_cpl_writer.sv`` 215 (1, CIO)
     - The MSI gets the next turn after a record burst while an MSI is pending.
     - The batching test above with coalesced interrupts (IRQ flag, IRQ_CTRL.COAL_COUNT 1) on
       another channel at the same time.
   * - ``ut_desc_fetch_walk.sv`` 468-470 (3)
     - Capture of a descriptor read error (channel, code, index) for the error log.
     - Place a ring, or one descriptor slot of it, in an SLVERR or DECERR range of the
       descriptor memory; expect error-halt, the logged index and code.
   * - ``ut_desc_fetch_walk.sv`` 259-260 (2)
     - The walker waits for a doorbell after a descriptor read error.
     - The same test, then a new doorbell after the error range is removed.
   * - ``ut_sched_wrr.sv`` 78-80 (3), 96-99 (3)
     - A weighted round-robin turn longer than one grant: the holder keeps the turn.
     - Two or more channels at one priority with QOS.WEIGHT above 1 and enough work to be
       granted several bursts in a row.
   * - ``ut_cpl_chan.sv`` 342-343 (2), 135 (1)
     - Bytes and EOP of a write response of an S2MM or MM2MM transfer.
     - Not reachable: the write engine is not built in this release.
   * - ``ut_reg_chan.sv`` 412-413, 422-423, 447-448, 457-458, 467-468, 477-478 (2 each)
     - The per-channel statistics counters cleared by GCTRL.CNT_CLEAR.
     - Write GCTRL.CNT_CLEAR under traffic and read the counters of every channel before and
       after (the six regions are one test).
   * - ``ut_desc_fetch_asm.sv`` 292 (1)
     - Early WR_DECODE code: an S2MM or MM2MM descriptor whose destination lies beyond the
       top of the address space.
     - Such a descriptor on a channel set to S2MM or MM2MM; the error record needs no write
       engine, but the sequencer does not accept those directions, so the test must first
       check with the reference model what the record path does with it.
   * - ``ut_desc_fetch_walk.sv`` 237 (1)
     - Descriptors in flight after a rollback are discarded one by one.
     - An ownership miss (a slot not yet handed to the engine) while further fetches of the
       channel are in flight: ring the doorbell ahead of the descriptor writes with the
       prefetch deep enough.
   * - ``ut_cpl_chan.sv`` 402 (1, LB)
     - A batch cut at the 4 KB boundary of the completion ring.
     - Batching on, with a completion ring whose base puts a 4 KB boundary a few records
       after the head.

The rows hold the twenty largest regions of each configuration, regions with one cause grouped
in a row, except the twentieth of link-bringup, line 460 of ``ut_reg_chan.sv``, listed below.
Further holes of one line or one branch arm:

* ``ut_reg_chan.sv`` 460 (LB) and branch 459 in every copy: the ingress drop counter; the
  ingress port is not built (the top level ties the drop events low).
* ``ut_reg_chan.sv`` branches 348 (ERR_LOG.VALID cleared by software), 469 (ownership-miss
  counter) and 520 (page read): missed in all channel copies but one; read and clear the error
  log and read the register page of every channel, with an ownership miss on a channel other
  than 0.
* ``ut_reg_chan.sv`` line 480 and branch 479 in every copy: the chain-stall counter, reached
  by the partial-chain timeout test of the table.
* ``ut_cpl_coal.sv`` branches 167 (IRQ_CTRL.COAL_COUNT 0, taken as 1) and 190 (the coalescing
  timer at its maximum): write a count of 0 (it resets to 1), and leave an interrupt pending
  under a long timer.
* ``ut_cpl_chan.sv`` branches 401, 413-414, 441: batch limits at the page boundary, the
  flush of the batch state by a drain or abort while records are waiting, and the batch
  timer at its maximum; per channel copy.
* ``ut_cpl_writer.sv`` branches 179, 203, 214: the batch-size selection and MSI turn above.
* ``ut_lbuf_slots.sv`` branch 414: fewer free slots than the unused latency reserve; fill the
  landing buffer with bulk traffic while a latency-class channel is idle.
* ``ut_reg_bank.sv`` branches 224 and 226 (CIO): a burst limit written above the maximum is
  saturated; in chiplet-io the field cannot hold a larger value (the comment in the RTL says
  so), so these two arms are unreachable there.
* ``ut_seq_rd_agen.sv`` line 115 and branch 114 (CIO): a burst limit register above the
  configuration's burst length; line 277 (LB): a keyhole (FIXED) burst that the 4 KB term
  cuts before the burst limit, which the keyhole test reaches in chiplet-io only (the RTL
  comment says the term never wins for INCR bursts).
* ``ut_rd_eng.sv`` branch 265 (LB): the command queue, not the burst count, limits the room.
* ``ut_byte_rotator.sv`` branch 97: the stage enable low; the packer keeps it high.
* ``ut_sched_wrr.sv`` branch 106: a turn dropped because the holder ran out of work.

The full list per configuration is in ``build/cov/<configuration>/report.txt``.

Test ideas to close the holes
-----------------------------

In order of the lines and branches they reach:

1. Chain breaks: a chain longer than PREFETCH (CHAIN_LENGTH) and a chain whose last
   descriptor comes after the partial-chain timeout (CHAIN_TIMEOUT), with the chain-stall
   counter read back.
2. Completion batching: BATCH.SIZE 2 to 8 on several channels with short transfers, one
   completion ring placed so a batch meets its 4 KB boundary, coalesced interrupts on another
   channel, and a drain while records wait in a batch.
3. Descriptor read errors: ring slots in an SLVERR and a DECERR range, error-halt, the error
   log read and cleared on every channel, and a new doorbell after the range is removed.
4. QoS: channels at one priority with weights above 1; a holder that runs dry inside its
   turn.
5. Registers: GCTRL.CNT_CLEAR under traffic, and every channel's page read back (counters,
   error log, status), which reaches the per-channel copies.
6. Stimulus for the bins: single-beat bursts with SLVERR, DECERR and EXOKAY; keyhole
   transfers of exactly one burst and over 4 KB; 2-D transfers with one-burst and over-4 KB
   rows; 12 to 16 channels with reads in flight at once and 31 to 32 bursts in flight
   (chiplet-io: long memory latency, all channels active).

What was not measured
---------------------

* Toggle, expression and FSM coverage (``--coverage-toggle``, ``--coverage-expr``,
  ``--coverage-fsm``) are not enabled.
* Continuous assignments without ``?:`` have no coverage point; ``case`` arms are line points,
  not branches, and a ``case`` without a matching arm is not counted.
* Files with no coverage point in this build: the packages (``rtl/pkg``, ``ut_cpl_pkg``,
  ``ut_lbuf_pkg``, ``ut_pack_pkg``); ``ut_dma_top.sv``, ``ut_pack.sv``, ``ut_regs.sv`` and
  ``ut_reset_sync.sv`` (instances and assignments only); ``ut_clock_gate.sv`` and
  ``ut_reg_slice.sv`` (not instantiated in the design).
* Counts start at time zero, before reset, with the random initial state of the runs
  (``+verilator+rand+reset+2``): a combinational block evaluated on that state counts as
  reached. In link-bringup ``ut_cpl_writer.sv`` lines 200-202 are counted (6 hits) although
  the only path that sets ``burst_q`` (lines 204-206) never ran; they belong with the
  batching holes above. Zeroing the counts at the end of reset would need a hook in
  the bench, which it does not have.
* Lines are not reported per module copy: a line of a per-channel module counts as covered
  when any channel reached it. Branches are reported per copy.
* The unit benches of ``dv/unit`` are not part of this measurement; nor are the
  ``SYNTHESIS`` forms of the RAM and clock-gate wrappers, which are not compiled in
  simulation.
* The covergroups sample what the test plan lists; the channel states, control commands,
  priorities, latency class and interrupt paths have no cover point, so their coverage is
  seen only through the RTL lines and branches above.
