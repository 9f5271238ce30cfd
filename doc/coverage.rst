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

The run below is from before the write side went in, and so it also predates the copy path
(the copy instance of the packer, the copy writer, the landing buffer's second consumer and
pools); ``make coverage`` was not run again since (it also reads ``dv/tests/tests.list`` only,
not ``tests_rd.list``, ``tests_wr.list``, ``tests_cp.list`` and ``tests_cpperf.list``), so the
write-side units and the copy path have no coverage figure and the figures of the other units
are those of the earlier revision.

Run of ``scripts/coverage.py --report-only`` (the command of ``make coverage`` without the
failure on a miss) on the tree of that revision: every run of ``dv/tests/tests.list`` of each
configuration passed and was merged; the exclusion list matched in full.

=========  ==================  ==================  ==================  ==================
Unit       CIO lines           CIO branches        LB lines            LB branches
=========  ==================  ==================  ==================  ==================
common     104/104 (100.0 %)   125/126 (99.2 %)    104/104 (100.0 %)   125/126 (99.2 %)
cpl        328/332 (98.8 %)    932/1070 (87.1 %)   331/335 (98.8 %)    191/206 (92.7 %)
ctl        45/45 (100.0 %)     18/18 (100.0 %)     45/45 (100.0 %)     18/18 (100.0 %)
fetch      547/548 (99.8 %)    130/130 (100.0 %)   547/548 (99.8 %)    130/130 (100.0 %)
lbuf       320/320 (100.0 %)   89/90 (98.9 %)      320/320 (100.0 %)   89/90 (98.9 %)
pack       224/224 (100.0 %)   68/68 (100.0 %)     224/224 (100.0 %)   68/68 (100.0 %)
rd         100/100 (100.0 %)   32/32 (100.0 %)     100/100 (100.0 %)   31/32 (96.9 %)
regs       295/298 (99.0 %)    593/670 (88.5 %)    297/298 (99.7 %)    133/138 (96.4 %)
sched      86/86 (100.0 %)     12/12 (100.0 %)     85/86 (98.8 %)      11/12 (91.7 %)
seq        204/205 (99.5 %)    33/34 (97.1 %)      204/205 (99.5 %)    34/34 (100.0 %)
stream     69/69 (100.0 %)     28/28 (100.0 %)     69/69 (100.0 %)     28/28 (100.0 %)
**total**  2322/2331 (99.6 %)  2060/2278 (90.4 %)  2326/2334 (99.7 %)  858/882 (97.3 %)
=========  ==================  ==================  ==================  ==================

Branches per source point (an arm taken in any module copy): chiplet-io 691/704 (98.2 %),
link-bringup 695/708 (98.2 %). Covergroup bins hit: chiplet-io 388 of 388, link-bringup 228
of 228 (one bin excluded in each, see above). Against the target: lines, branches and bins
meet it in both configurations. The chiplet-io branch figure has the smallest margin (90.4 %):
most of its misses are arms of the per-channel modules (completion channel, register page)
counted once per channel, so an arm that one test takes on one channel only counts 1 of 16.

Remaining holes
---------------

Arms never taken (chiplet-io; module copies that missed them):

* ``ut_cpl_chan.sv`` 134 and 341-343 (all 16): write responses of the completion queue;
  reached only by the write engine, not in this release.
* ``ut_reg_chan.sv`` 459-460 (all 16): the ingress drop counter; no ingress port in this
  release.
* ``ut_cpl_chan.sv`` 186-187, 317, 401-414, 441 (14 to 16 of 16): batching and the batch
  limit at the ring end or a 4 KB boundary of the completion ring on most channels
  (``cpl_batching`` runs on one channel); ``ut_reg_chan.sv`` 348, 469, 479, 520 (14 or 15
  of 16): register writes and event counts on the other channels. A test that runs the
  batching and counter cases on every channel closes them.
* ``ut_cpl_writer.sv`` 214-215 and ``ut_cpl_coal.sv`` 167 and 190: a record burst cut by the
  completion ring's 4 KB boundary; an MSI waiting while a second interrupt fires.
* ``ut_reg_bank.sv`` 223-226: clamps of out-of-range global register values.
* ``ut_seq_rd_agen.sv`` 114-115, ``ut_desc_fetch_asm.sv`` 292, ``ut_lbuf_slots.sv`` 414 and
  ``ut_byte_rotator.sv`` 97: single corner arms (a 3-D extent check, a descriptor-format
  case, the latency reserve when every slot is free, a rotator stage not used in this
  configuration).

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
