Coverage
========

This page gives the code and functional coverage of the RTL under the top-level tests, how it
is measured, what is excluded and why, the holes that remain and the stimulus that would close
them. The target of the requirements is 90 % of the RTL's lines and branches, every exclusion
with a reason, and the cover points of the test plan (:doc:`testplan`, section Cover points,
and the covergroups below).

Command
-------

.. code-block:: sh

   make coverage                                  # python3 scripts/coverage.py
   python3 scripts/coverage.py --report-only      # figures only, no failure on the target
   python3 scripts/coverage.py --jobs 2 --build build/cov/mine

For each configuration (chiplet-io, link-bringup) the script builds ``tb_top`` with the
options of the test build plus ``--coverage-line --coverage-user`` and the bench's coverage
modules ``dv/coverage/*.sv`` (bound into the design; only this build compiles them), the
per-cycle code at ``-O1`` as in the test build and the run-once code at make's default
``-O0``. It runs every line of ``dv/tests/tests.list`` and of every ``dv/tests/tests_*.list``
(the top-level lists that ``make test`` runs) with its seed and plusargs, merges the data files of each configuration with
``verilator_coverage --write``, writes the lcov file (``--write-info``) and the annotated
sources (``--annotate``) and prints the report. Results go to ``build/cov/<configuration>/``
(``--build`` moves them): ``merged.dat``, ``merged.info``, ``annotate/``, ``report.txt``, the
log of every run in ``logs/``.

``--jobs`` (default: the cores the process may use, as ``nproc``) bounds what runs at once:
the two builds start together, chiplet-io with two thirds of the jobs as its ``-j`` and
link-bringup with the rest; each configuration's runs start as soon as its own build is done,
one job each, so link-bringup runs while chiplet-io still compiles. The report ends with the
ten longest runs and the wall time of the builds, the runs and the merge.

A run passes as in the test runner: exit code 0, one ``RESULT: PASS`` line, no ``RESULT: FAIL``
line, and here also a coverage data file; a run of more than 900 s of wall time fails. The
script exits non-zero when a build or a run fails (a run listed in ``dv/known_issues.list`` is
reported as a known failure and its data is not merged), when a file is missing (a test list,
the exclusion list, a coverage module, a data file), when a line of a data file, of the lcov
file or of the exclusion list cannot be parsed, when an exclusion matches nothing or its text
is no longer in its file, when a covergroup declared in ``dv/coverage`` has no bin in the
data, and, without ``--report-only``, when the line or branch total of a configuration is
under 90 % or a covergroup bin that is not excluded was never hit.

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
  counted once per channel, and the two packers and the two write aligners (``COPY`` = 0 and
  1) are separate copies. The report gives this figure per unit and in total, the branches per
  source point (an arm taken in any copy), and for each arm never taken the copies that
  missed it with the hierarchy of the first.
* **Covergroup bins**: every bin and cross bin of the covergroups of ``ut_cov`` and of the bound
  coverage modules, read from the merged data file (points of type ``covergroup``), not from
  ``get_coverage()``.

Covergroups
-----------

``ut_cov`` (``dv/coverage/ut_cov.svh``) is sampled by the reference model, the egress
scoreboard and the AXI monitor; five modules of ``dv/coverage`` are bound into the design for
events that only the design has (they read the same unit signals as that unit's checker, or,
``ut_cov_lcp``, the top level's inter-unit nets that the specification names and, for the
write-buffer and AW-arbiter stages, the write engine's buffer ports and AW load selects by
hierarchical name, so a renamed signal makes the coverage build fail rather than a bin go
unsampled).
The groups of the read side are those of the test plan (section Cover points); those of the
next release's features are in the test plan's sections Fill descriptors (FILL)
(``cg_fill``, ``cg_fill_err``) and Rate regulators and channel groups (``cg_rate``,
``cg_grp``, ``cg_grp_map``); the write side and the copy path add:

================  =========================================================  ====================
Covergroup        Cover points (bins)                                        Sampled by
================  =========================================================  ====================
``cg_wburst``     FIXED or INCR x full or trimmed; first-lane quarter x one  model, each write
                  or several beats; response                                 burst
``cg_wdesc``      EOP x bytes or none; code (WR_SLAVE, WR_DECODE,            model, each write
                  STREAM_FORMAT) x position of the failing burst             descriptor's end
``cg_pkt_end``    S2MM packet ends against buffer ends: the packet ends      model
                  inside a burst, at a burst's end, at the buffer's last
                  byte, with no byte; the buffer fills first at a beat's
                  end or inside a beat
``cg_in_beat``    ingress beat kinds (full, last, partial, empty, hole,      model
                  short)
``cg_in_keep``    TKEEP errors by kind (hole, short, empty) x place in the   model
                  packet (first, middle, last, only beat), the pairs that
                  exist
``cg_in_drop``    drop mode: a dropped beat at a packet start or inside x    model
                  its TLAST (a one-beat packet dropped whole)
``cg_in_wait``    a beat that waits for a buffer: drop mode off; in drop     model
                  mode the rest of a packet begun in a buffer (a later
                  beat, the rest of a first beat)
``cg_in_route``   misrouted packets: a channel not S2MM, TDEST beyond the    model
                  channels
``cg_wresp_pos``  write response (OKAY, EXOKAY, SLVERR, DECERR) x position   model
                  of the burst in its descriptor (first, middle, last,
                  single) x direction (S2MM, MM2MM)
``cg_wlimit``     BURST.MAX_WR_LOG2 as written (0 to 3; 3 is clamped in      model, each write
                  link-bringup) x bursts at and below the limit's length     burst
``cg_wcredit``    per writer (ingress, copy): allocations under              ``ut_cov_wbuf``
                  QOS.WR_CREDITS 1 (reaching it), 2 and 3 up to a share      (bound to
                  less one (below and reaching it), a share or more          ``ut_wr_buf``)
``cg_wshare``     a cycle with the ingress share or the copy share full      ``ut_cov_wbuf``
``cg_copy``       source x destination lane group (8 x 8, INCR sides); the   model, each copy
                  rotation between them (every lane); source lane below,     without an early
                  equal to or above the destination lane; keyhole sides      code
                  (none, source, destination, both) x length (below a word,
                  below a burst, bursts); 1-D, rows, planes
``cg_copy_err``   read response of the first failing source word x its       model
                  place among the words read (first, middle, last, single,
                  the keyhole word); response of the first failing
                  destination burst x its position; which side decided the
                  code (read only, write only, read first, write first)
``cg_lend``       an egress burst charged to a copy-pool slot (lent); the    ``ut_cov_lbuf``
                  lent slots at their bound (``LBUF_LEND_SLOTS``); a copy    (bound to
                  burst allocated while egress bursts still hold lent        ``ut_lbuf_slots``)
                  slots; a lent slot freed by the egress consumer, by a
                  drain
``cg_wlat``       per share (ingress, copy): a latency-class allocation      ``ut_cov_wbuf``
                  while the share's bulk slots are at their cap (the slot
                  is one of the latency reserve)
``cg_waw_lat``    a latency-class AW loaded into the AW register (from the   ``ut_cov_wiss``
                  latency queue's head or a latency-class pop) while a bulk  (bound to
                  AW waits in the bulk AW queue: it overtakes it             ``ut_wr_issue``)
``cg_lat_copy``   a pop of the latency-class copy order (the copy packer     ``ut_cov_lpkt``
                  took a latency-class copy)                                 (bound to
                                                                             ``ut_lbuf_pkt``)
``cg_lane_pre``   a latency-class copy beat (or AW) passing a stage while a  ``ut_cov_lcp``
                  bulk copy burst is in progress at it or at its sibling of  (bound to
                  the bulk lane, one point per stage: the landing-buffer     ``ut_dma_top``)
                  copy read (``lbuf_cp_rd_en`` low while the bulk lane's
                  head slot is present and ready); the packers (both
                  offer a beat); the writers (both take a beat); the write
                  buffer (the latency copy writer writes a word while the
                  bulk copy writer has a slot open); the AW arbiter (a
                  latency-class copy AW loaded into the AW register while
                  a bulk AW waits in the bulk queue or a bulk copy head
                  slot is listed); test plan LCP-05
``cg_lane_cut``   a read of the latency copy lane by the leading beats of    ``ut_cov_lcp``
                  its slot in the array (``wbeats`` 1 to ``BURST_BEATS``;
                  below ``BURST_BEATS`` a cut-through read)
================  =========================================================  ====================

Exclusions
----------

Exclusions come only from ``dv/coverage/exclusions.list``, one pattern, its qualifiers and its
reason a line. A pattern is a source glob with an optional line range, or ``bin:`` and a bin
name (glob). Qualifiers: ``text='...'`` names the lines by their source text (``span=N`` takes
N lines from each), so an entry follows its code when lines move and fails when the code
changes; ``inst=<glob>`` limits an entry to the branch points of the module copies whose
hierarchy matches (a line is not instance-scoped, so such an entry excludes no line);
``cfg=<configuration>`` limits it to one configuration. Every entry must match something, or
the script fails. Each excluded line or arm below is unreachable in the named copy or
configuration for the reason given; the ones marked "read from the RTL" rest on reading the
code, not on a proof.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Excluded
     - Where
     - Reason
   * - ``rtl/*/*_chk.sv``
     - all
     - Checker modules bound to the units: assertion support logic, not design logic.
   * - ``ut_fifo.sv``: the ``if (flush)`` arms
     - all
     - The flush input is tied low at every instance (read engine, write issue,
       landing-buffer banks and packet orders, completion coalescing and writer); the
       unit bench of the cell drives it.
   * - ``ut_fifo.sv``: the write-pointer step, module copy of the landing-buffer bank
       write queues
     - link-bringup
     - Those queues have one entry in link-bringup: the pointer is always at its last
       entry.
   * - ``ut_byte_rotator.sv``: ``rot_lo``
     - all
     - A constant function, called only to set localparams.
   * - ``ut_byte_rotator.sv``: stage hold (``else if (en)``), module copy of the
       packers' rotators
     - all
     - The packers tie ``en`` high, so a stage never holds (the write aligner's rotator
       copy runs it).
   * - ``ut_apb_front.sv``, ``ut_chan_ctl.sv``: default arms
     - all
     - Default arm of a unique case on a reset, enumerated state register that is only
       loaded with its enumerated states.
   * - ``ut_reg_bank.sv``: clamps of BURST.MAX_RD_LOG2 and MAX_WR_LOG2
     - chiplet-io
     - The clamp value log2(BURST_BEATS) = 3 is the largest value of the 2-bit fields
       (link-bringup runs the clamps).
   * - ``ut_seq_burst.sv``: clamp of the burst limit
     - chiplet-io
     - The same: the 2-bit limit cannot exceed 3 (link-bringup runs it).
   * - ``ut_seq_burst.sv``: the page-first burst length (``incr_bytes = to_page``)
     - all
     - The burst limit is a power of two of at most BURST_BYTES, which divides 4 KB, so the
       burst boundary never comes after the 4 KB boundary (read from the RTL; the same
       reasoning makes fault seq-page-first of :doc:`dv_faults` equivalent).
   * - ``ut_desc_fetch_asm.sv``: the loop over a descriptor word's earlier beats
     - chiplet-io
     - The 128-bit descriptor port carries a whole descriptor word per beat (WORD_BEATS
       = 1): the loop has no iteration (link-bringup runs it).
   * - ``ut_rd_eng.sv``: queue room below burst room
     - link-bringup
     - RD_BURSTS equals the AR queue (4) and the bursts in flight count the queued
       commands, so the burst room is never above the queue room.
   * - ``ut_pack_issue.sv``: the ``acc_full ?`` operands of a read (code, failing lane,
       fill), both copy packers (bulk and latency lane)
     - all
     - One descriptor per copy packet: the beat with a copy's last byte leaves with the
       packet end, so the accumulator is never full at a read (read from the RTL).
   * - ``ut_wr_align_ctl.sv``: null-slot arms (``null_sel``, ``null_go``, cut tags),
       both copy writers
     - all
     - COPY = 1 makes no null slot: ``null_req`` is constant 0.
   * - ``ut_wr_align_ctl.sv``: the ``beat_cut``, ``d_null`` and ``d_noop`` arms, both
       copy writers
     - all
     - A copy (or fill) is one packet per descriptor with no empty beat: its packed
       stream, and a fill generator's, never cuts a plan and has no beat without a byte
       (read from the RTL).
   * - bin ``cg_inflight.cp_bursts.over``
     - all
     - More read bursts in flight than RD_BURSTS would break the read engine's limit:
       an illegal value, not a goal.
   * - bin ``cg_waw_lat.cp_over.lat_over_bulk``
     - link-bringup
     - WR_BURSTS is 2 and, while a channel is in the latency class, a bulk data pop leaves
       one burst for it, so a bulk pop needs no burst outstanding: no bulk AW waits in the
       bulk AW queue when a latency-class AW is loaded (read from the RTL, not proved).
   * - bin ``cg_in_route.cp_route.beyond``
     - chiplet-io
     - TDEST has 4 bits and chiplet-io has 16 channels: no TDEST is beyond the channels
       (link-bringup runs it).

Results
-------

Latest run
~~~~~~~~~~

``make coverage`` in ``.ci/run`` on revision ``16f78c3``, the release RTL of ``fde955d`` (a
fresh clone with an empty HOME; README, Build and test), as on ``2c64909`` and ``0fd8341``
before it: the script exited 0, **both configurations meet every target**:

==================  ===========  ===========  ===================
Configuration       Lines        Branches     Covergroup bins hit
==================  ===========  ===========  ===================
chiplet-io          99.9 %       97.0 %       870 of 870
link-bringup        99.9 %       98.8 %       650 of 650
==================  ===========  ===========  ===================

571 runs with 3 jobs, 3,015 s of wall time (builds 1,569 s, merge and report 107 s) on a
machine shared with a synthesis and a layout, with a pause of about 12 minutes; on
``2c64909`` 96.9 % and 98.7 % of the branches. This page records these totals only: the
run's per-unit figures and its lists of lines and arms not covered were not copied here.
``rtl/``, ``dv/coverage`` (the covergroups and the exclusion list) and
``scripts/coverage.py`` are the same at the current revision. The detailed records below are of earlier revisions.

Run on revision 124255f
~~~~~~~~~~~~~~~~~~~~~~~

Measured by ``make coverage`` (``scripts/coverage.py --jobs 6``) on the tree of revision
``124255f`` (version 2.0: the latency copy lane and cut-through reads, the rate regulators,
the channel groups, the fill descriptors and their tests), in a shared machine: every run
of the thirteen top-level lists in both configurations, 430 in all: 428 passed and were
merged; 2 known failures (``rate_block`` in both configurations, listed in
``dv/known_issues.list``) were reported and not merged; no run failed otherwise; the
exclusion list matched in full. The script exited 0: **both configurations meet every
target**. Wall time 17 minutes.

==========  ====================  ====================  ====================  ====================
Unit        CIO lines             CIO branches          LB lines              LB branches
==========  ====================  ====================  ====================  ====================
common      128/128 (100.0 %)     212/212 (100.0 %)     128/128 (100.0 %)     210/210 (100.0 %)
cpl         337/337 (100.0 %)     1090/1102 (98.9 %)    340/340 (100.0 %)     209/210 (99.5 %)
ctl         45/45 (100.0 %)       18/18 (100.0 %)       45/45 (100.0 %)       18/18 (100.0 %)
fetch       617/617 (100.0 %)     152/152 (100.0 %)     618/618 (100.0 %)     152/152 (100.0 %)
fill        136/137 (99.3 %)      60/60 (100.0 %)       136/137 (99.3 %)      60/60 (100.0 %)
lbuf        567/567 (100.0 %)     150/150 (100.0 %)     567/567 (100.0 %)     150/150 (100.0 %)
pack        285/285 (100.0 %)     135/136 (99.3 %)      285/285 (100.0 %)     135/136 (99.3 %)
rd          124/124 (100.0 %)     34/34 (100.0 %)       123/123 (100.0 %)     32/32 (100.0 %)
regs        498/499 (99.8 %)      981/1056 (92.9 %)     502/503 (99.8 %)      213/220 (96.8 %)
sched       212/212 (100.0 %)     46/46 (100.0 %)       212/212 (100.0 %)     46/46 (100.0 %)
seq         424/424 (100.0 %)     64/64 (100.0 %)       426/426 (100.0 %)     66/66 (100.0 %)
stream      165/165 (100.0 %)     52/52 (100.0 %)       165/165 (100.0 %)     52/52 (100.0 %)
wr          599/599 (100.0 %)     341/342 (99.7 %)      599/599 (100.0 %)     338/342 (98.8 %)
**total**   4137/4139 (100.0 %)   3335/3424 (97.4 %)    4146/4148 (100.0 %)   1681/1694 (99.2 %)
==========  ====================  ====================  ====================  ====================

Branches per source point (an arm taken in any module copy): chiplet-io 1232/1238 (99.5 %),
link-bringup 1240/1246 (99.5 %). Covergroup bins hit: chiplet-io 866 of 866, link-bringup
646 of 646 (two bins excluded in each), with the new groups of the rate regulators, the
channel groups, the fill descriptors and the latency copy lane (``cg_rate``, ``cg_grp``,
``cg_grp_map``, ``cg_fill``, ``ut_cov_lcp``). The four stage points of ``cg_lane_pre``
(packers, writers, write buffer, AW arbiter: one bin each) and ``lat_copy_stages`` were not
in the design and the lists of that revision; they were measured on their own (test plan
LCP-05). The copy share's latency-reserve bin (``cg_wlat.copy_reserve``) is sampled at an
allocation of the latency copy writer while every slot of the bulk copy part is held (the
reserve is its own part). The two lines not covered, the same in both configurations, are
not excluded and count against the totals (line numbers of that revision):
``rtl/fill/ut_fill_gen.sv`` line 80 (line 92 at the current revision), the
``FILL_LANE_ALL`` arm of the lane select, which no instance of the top level uses (both
generators serve one lane), and ``rtl/regs/ut_reg_chan.sv`` line 581 (593), the carry into
the upper half of CNT_RATE_BYTES, which needs 4 GiB paid by one channel. The report's arms
never taken were not recorded for this run.

Run on revision ebfd15c (release 1.0)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Measured by ``make coverage`` (8 jobs, from ``nproc``) as ``.ci/run`` runs it, on a fresh
clone of revision ``ebfd15c``: the final RTL of the release (the latency-class copy order,
the pool accounting of ``ut_lbuf_pool`` with bounded lending and the timing changes of its
status, the one-hot read grant, the write buffer's latency reserve, the latency-class AW
queue, the copy read codes with a failing-beat index and lane). Every run of the six
top-level lists in both configurations, 340 in all: 339 passed and were merged; 1 known
failure (``lat_class_both`` of chiplet-io, listed in ``dv/known_issues.list``) was reported
and not merged; no run failed otherwise; the exclusion list matched in full. The script
exited 0: **both configurations meet every target**.

==========  ====================  ====================  ====================  ====================
Unit        CIO lines             CIO branches          LB lines              LB branches
==========  ====================  ====================  ====================  ====================
common      128/128 (100.0 %)     208/208 (100.0 %)     128/128 (100.0 %)     206/206 (100.0 %)
cpl         337/337 (100.0 %)     1088/1102 (98.7 %)    340/340 (100.0 %)     208/210 (99.0 %)
ctl         45/45 (100.0 %)       18/18 (100.0 %)       45/45 (100.0 %)       18/18 (100.0 %)
fetch       608/608 (100.0 %)     146/146 (100.0 %)     609/609 (100.0 %)     146/146 (100.0 %)
lbuf        499/499 (100.0 %)     134/134 (100.0 %)     499/499 (100.0 %)     134/134 (100.0 %)
pack        279/279 (100.0 %)     132/132 (100.0 %)     279/279 (100.0 %)     132/132 (100.0 %)
rd          124/124 (100.0 %)     34/34 (100.0 %)       123/123 (100.0 %)     32/32 (100.0 %)
regs        298/298 (100.0 %)     688/732 (94.0 %)      302/302 (100.0 %)     146/148 (98.6 %)
sched       117/117 (100.0 %)     22/22 (100.0 %)       117/117 (100.0 %)     22/22 (100.0 %)
seq         389/389 (100.0 %)     56/56 (100.0 %)       391/391 (100.0 %)     58/58 (100.0 %)
stream      165/165 (100.0 %)     52/52 (100.0 %)       165/165 (100.0 %)     52/52 (100.0 %)
wr          580/580 (100.0 %)     319/320 (99.7 %)      580/580 (100.0 %)     316/320 (98.8 %)
**total**   3569/3569 (100.0 %)   2897/2956 (98.0 %)    3578/3578 (100.0 %)   1470/1478 (99.5 %)
==========  ====================  ====================  ====================  ====================

Branches per source point (an arm taken in any module copy): chiplet-io 1087/1088 (99.9 %),
link-bringup 1095/1096 (99.9 %). Covergroup bins hit: chiplet-io 761 of 761 (two bins
excluded), link-bringup 545 of 545 (two bins excluded), see above. The three
``cg_inflight`` bins of chiplet-io that a run on revision ``9cc53d2`` missed (30 and 31
read bursts in flight, 15 channels with read bursts in flight) are hit in this run by
``cov_inflight`` (32 read bursts in flight with MM2S, MM2MM and latency-class traffic).

The tests written for the holes of the write side and the copy path (``dv/tests/tests_cov.list``,
seed 1, both configurations; the list also runs ``lat_copy_stages`` on seed 2, test plan
LCP-05; each is part of ``make test``):

* ``cov_wr_limits``: BURST.MAX_WR_LOG2 = 0 (one-beat write bursts, the data port limited to
  one beat) and 3 (clamped in link-bringup); QOS.WR_CREDITS 1, 2 and 3 on the ingress and the
  copy writer, with the write buffer filled by a slow write port.
* ``cov_pool_lend``: the copy pool lent to egress (the MM2S channel's read bursts reach the
  egress pool and the lending bound, ``LBUF_LEND_SLOTS``, with TREADY low), a channel
  becoming MM2MM while the slots are lent (its copies wait for them and complete after the
  sink resumes), lent slots freed by a drain.
* ``cov_lat_wr``: the write buffer's latency reserve and the latency-class AW queue: with
  AWREADY and WREADY low, a bulk S2MM channel fills the ingress share up to its bulk cap and a
  latency-class S2MM channel takes the reserve (the share full); after the release the
  latency-class AW comes second and bulk AWs follow it; the same with copies on the copy
  share.
* ``cov_wr_err``: EXOKAY, SLVERR and DECERR on a single-burst S2MM buffer and copy, on a copy's
  single source word and on a keyhole source word; a read error deciding over a later write
  error and a write error deciding over a later read error.
* ``cov_s2mm_ends``: TKEEP errors on a packet's first beat and in a one-beat packet, a packet
  ending at a burst's end, buffers filling inside and at the end of a beat, a beat that goes on
  into the next buffer at a word boundary, a one-beat packet dropped, a halt with an accepted
  buffer of several bursts (the write aligner's null slot that cuts the later plans).
* ``cov_btrack``: Bs held back and released together, so a B answers an entry behind an
  answered null slot of its channel (the B-tracking entries that retire after their B).
* ``cov_apb_hold``: APB accesses started while the core is in reset (the crossing's hold
  count; PSLVERR in the tenth access cycle, the bound of the integration page) and one carried
  when the core leaves reset within the hold.
* ``cov_coal_hold``: the coalescing timer saturated while an interrupt waits for its count.
* ``cov_msi_turn``: MSI writes of one channel waiting behind another channel's record bursts
  (link-bringup's completion writer arm).

Time of the run on ``ebfd15c`` (8 jobs, on a machine with no other work): 253 s in all; chiplet-io
built in 155 s (``-j 5``) and link-bringup in 105 s (``-j 3``), the runs done after 231 s,
merge and reports 22 s. The longest runs were ``cov_inflight`` of chiplet-io (45 to 46 s
each, seeds 1 to 3), ``lat_class_both`` (25 s) and ``cov_coal_hold`` (19 s) of chiplet-io.
An earlier run (revision ``9cc53d2``) with 4 jobs on a machine loaded by other work took
585 s.

Holes in the report of ebfd15c
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Arms never taken in the run on ``ebfd15c`` (module copies that missed them), none excluded;
line numbers of that revision, with the line of the same text at the current revision in
brackets. The later runs' reports are not recorded arm by arm, so whether each hole is still
open was not determined; the reasons and stimuli below are read from the current RTL and
tests.

* ``ut_cpl_chan.sv`` 420 [708] (chiplet-io 13 of 16, link-bringup 1 of 2): a record batch cut at
  the 4 KB boundary of the completion ring on the channels ``batch_cuts`` does not use (it
  runs channel 0). Reachable; stimulus: ``batch_cuts`` on every channel.
* ``ut_reg_chan.sv`` 357 [437] (15 of 16; 1 of 2): ERR_LOG cleared by software on the
  channels other than 0; 468 [612] (chiplet-io 14 of 16): CNT_DROPS on channels other than
  0 and 1; 488 [632] (15 of 16; 1 of 2): CNT_CHAIN_STALL on channels other than 0. Reachable; stimulus: the ERR_LOG
  clear of ``error_resume``, the drop of ``s2mm_drop`` and the stall of ``chain_timeout`` on
  every channel.
* ``ut_cpl_coal.sv`` 167 [167]: COAL_COUNT = 0, which the completion writer page says acts
  as 1. No test: the reference model predicts no interrupt for COAL_COUNT = 0 (it counts
  only when COAL_COUNT is above 0; ``dv/model/ut_model.svh``), against the specification,
  so a test would fail on the model; the model needs that fix first.
* ``ut_wr_align_ctl.sv`` 294 [334] ``cond_else`` (ingress writer, both configurations)
  and, in link-bringup only, 155 and 156 [194, 195] ``cond_then`` (copy writer) and 158
  [197] ``cond_then`` (ingress writer): the arms of the code-lane logic of the failing-lane
  read codes.
  Read from the RTL (not proved, not excluded): the copy packer never sets ``keep_err``, so
  155 and 156 cannot take their first operand in the copy writer; the ingress port gives
  ``src_err_lane`` 0, so in the ingress writer ``code_lane`` is 0, 158 cannot take its first
  operand and ``cur_coded`` (294) is always true. They look unreachable in those copies and
  are candidates for exclusion. Chiplet-io counts 155, 156 and 158 as taken in every copy,
  perhaps from their evaluation on the random initial state before reset (see below); that
  was not checked, and no exclusion is written for them.

Excluded arms that the run on ``ebfd15c`` counts as taken (an exclusion removes an arm whatever its
count, so these contradict, or at least do not support, the reason given for them): in the
copy writer (``u_cp_align.u_ctl``) the ``beat_cut`` arm of ``if (beat_go && beat_cut)``
once in chiplet-io, and the ``d_null`` operand of the ``beat_op.d_cur`` line 44 times in
link-bringup. Whether these counts come from evaluations on the random initial state before
reset (see below) or from a real cut or empty beat in the copy writer was not determined;
those two exclusions rest on a reading of the RTL that the data does not confirm. The other excluded arms of the copy instances (``acc_full ?`` of the copy
packer, the null-slot arms of the copy writer) have a count of 0 where the reason says they
cannot be taken.

What was not measured
---------------------

* Toggle, expression and FSM coverage (``--coverage-toggle``, ``--coverage-expr``,
  ``--coverage-fsm``) are not enabled.
* Continuous assignments without ``?:`` have no coverage point; ``case`` arms are line points,
  not branches, and a ``case`` without a matching arm is not counted.
* Files with no coverage point in the run on ``ebfd15c`` (the later records do not list
  them; the report lists such files): the packages (``rtl/pkg``, ``ut_cpl_pkg``,
  ``ut_lbuf_pkg``, ``ut_pack_pkg``, ``ut_seq_pkg``, ``ut_wr_pkg``, ``ut_wr_align_pkg``);
  ``ut_dma_top.sv``, ``ut_pack.sv``, ``ut_regs.sv``, ``ut_wr_align.sv`` and
  ``ut_reset_sync.sv`` (instances and assignments only); ``ut_clock_gate.sv`` and
  ``ut_reg_slice.sv`` (not instantiated in the design).
* Counts start at time zero, before reset, with the random initial state of the runs
  (``+verilator+rand+reset+2``): a combinational block evaluated on that state counts as
  reached (the sequencer's page-first arm, excluded above, is counted in chiplet-io from
  that evaluation only).
* Lines are not reported per module copy: a line of a per-channel module, or of a unit with an
  egress and a copy instance, counts as covered when any copy reached it. Branches are
  reported per copy.
* The unit benches of ``dv/unit`` are not part of this measurement; nor are the
  ``SYNTHESIS`` forms of the RAM and clock-gate wrappers, which are not compiled in
  simulation.
* No covergroup samples the channel states, the control commands, the priorities, the
  read side's latency class or the interrupt paths (the write side's and the copy lanes'
  latency-class events have the groups ``cg_wlat``, ``cg_waw_lat``, ``cg_lat_copy``,
  ``cg_lane_pre`` and ``cg_lane_cut`` above); their coverage is seen only through the RTL
  lines and branches.
