Synthesis and timing
====================

What was run
------------

The flow is the stock OpenROAD flow scripts on the asap7 platform, driven by
``syn/syn.mk`` with the settings of ``syn/<configuration>/config.mk`` and the constraints
of ``syn/ut_dma_top.sdc``. From the repository root:

.. code-block:: sh

   make synth CONFIG=link-bringup
   make synth CONFIG=chiplet-io

Each run synthesizes ``ut_dma_top`` (Yosys with the slang frontend, flattened, mapped to
the RVT cells of the slow corner) and then runs ``syn/report.tcl`` on the synthesized
netlist: cells, area and macros, and setup timing at the slow corner (WC) with ideal
clocks and no wire parasitics, on data pins only (recovery and removal checks are off
before placement, as the reset nets are not yet buffered). The report is
``build/syn/<configuration>/reports/asap7/ut_dma_top/base/syn_synth.rpt``.

Constraints (``syn/ut_dma_top.sdc``): ``clk`` 2,000 ps (500 MHz), ``pclk`` 10,000 ps
(100 MHz), the requirement's figures. Every port but the clocks has an input or output
delay of 30 % of the period of its domain (the APB ports and ``presetn`` against ``pclk``,
all others against ``clk``), so a path from a port to a flop or from a flop to a port has
70 % of the period. The SDC has two exceptions, each with its reason in the file: the two
clocks are asynchronous groups (the only crossing is the handshake synchronizer of the
register port, whose buses are held stable while its toggles cross two-flop
synchronizers), and the reset inputs are false paths (asynchronous assertion, synchronized
inside; the deassertion is timed from the synchronizer's last flop). No path is excluded
and the clock is not relaxed.

In the path tables, *depth* is the number of cells on the path between the start flop (or
input port) and the end flop (or output port), buffers included; *start* and *end* are the
registers, with bus bits and per-channel instances merged, so each row is a distinct pair.

Results
-------

All figures below were measured by ``make synth`` with the configuration named (report
``syn_synth.rpt``; ``SYN_PATH_ROWS=200`` lists 200 distinct paths instead of 25). Timing is
setup at the slow corner on the synthesized netlist: no placement, no clock tree, no wire
load beyond the pin capacitances. The chiplet-io figures are of the design with the write
side wired in (ingress port, write-side address generator, write engine) and with the
registered egress issue head, the registered completion room and the read generator's
row and plane adds in stage 1; the run was made before the burst length of the two
address generators was moved into the shared ``ut_seq_burst`` (the same logic) and before
their context walk was shared in ``ut_seq_pkg`` (which moved the write side's row and plane
adds from stage 2 into stage 1, as on the read side); not synthesized again.
link-bringup was synthesized from the same design.

All figures on this page also predate the copy path (the copy instance of the packer, the
copy writer in the write engine, the landing buffer's second consumer and its three pools,
the scheduler's pool rules): no synthesis or layout figure of the design with the copy path
is on this page.

=================  ===============  ===============  ====================================
Figure             link-bringup     chiplet-io       Note
=================  ===============  ===============  ====================================
cells              128,846          539,831          standard cells and macros
macros             0                25               see below
area               17,841.1 um2     87,123.8 um2     cells and macros, no placement
WNS ``clk`` (WC)   +281.4 ps        +118.9 ps        2,000 ps period
TNS ``clk`` (WC)   0.0 ps           0.0 ps           no failing endpoint
=================  ===============  ===============  ====================================

Both configurations meet 500 MHz at the slow corner after synthesis; no path fails. The
margins are figures before placement: wires, the clock tree and the placement of the RAM
macros take part of them. In chiplet-io 49 distinct paths have less than 300 ps; none is
pipelined further in this release, each is listed below with its reason.

chiplet-io macros (25): the landing buffer, 4 banks of 64 x 512 bits, is 8 fakeram7_64x256
(2 columns per bank); the completion transfer table is 2 fakeregfile_128x64; the
descriptor store, 64 descriptors, is 7 fakeregfile_64x64 (its destination column is read
now that the write side uses the destination fields); the write buffer's ingress share, 64
words of 512 bits, is 8 fakeregfile_64x64.

Paths under 300 ps, chiplet-io
------------------------------

The 49 distinct paths of ``clk`` with less than 300 ps of slack
(``SYN_PATH_ROWS=200 make synth CONFIG=chiplet-io``), grouped by start and end. Depth is the
worst of the group.

==========  =====  =====  ============================================================
Worst (ps)  Paths  Depth  Start -> end, reason, and what would shorten it
==========  =====  =====  ============================================================
118.9       3      39     ``u_sched.sched_seq_grant`` -> ``u_seq.u_rd_agen`` stage-1
                          registers and command. The grant's channel number selects the
                          16-way multiplexer of the read contexts (about 1,700 bits): before
                          placement this is a chain of about 25 buffers of the select's
                          fanout, most of the path. Placement's buffering and sizing spread
                          it; should it still fail, the grant register can be kept one-hot
                          and duplicated per group of context bits.
121.5       1      37     ``u_seq.u_wr_agen.seq_wr_plan`` -> ``u_wr.u_align.u_ctl``: the
                          plan-queue heads of the 16 channels, multiplexed by the packet's
                          channel into the aligner's plan count. Fix: register the head of
                          the open packet's channel in the aligner (as the egress issue head).
121.8       1      33     ``u_seq.u_rd_agen.s1_q`` -> ``ctx_walk_q``: stage 2's one add
                          (address + bytes) and the row/plane select into the 16 contexts.
                          The row and plane adds are already in stage 1; what is left is the
                          write fanout of the 48-bit result to 16 contexts.
124.0       1      41     ``u_lbuf.u_slots.head`` -> ``sched_slots``: the free-slot count
                          with the packet orders' room cap (dead entries), registered for the
                          scheduler. Fix: compute the room cap from the previous cycle's
                          counts (it only lowers the figure).
125.3       6      38     ``u_fetch.u_asm.asm_cmp_q`` -> ``u_sched`` grant and weighted
                          round-robin turn: the fetcher's offer through the sequencer's
                          pending bypass into the arbitration, the path that the
                          last-descriptor-beat-to-data-AR budget of 4 cycles asks for
                          (Latency budgets). Registering it costs a cycle of that budget.
150.2       3      38     ``u_fetch.u_asm`` -> ``u_seq`` write and read contexts: the
                          acceptance and the one add of the next plane base at load.
154.1       1      30     ``u_seq.u_wr_agen.s1_valid_q`` -> descriptor store RAM read
                          address: an S2MM channel's ready (its write context free, also
                          while its last plan is in stage 2) into the store's selection and
                          RAM address. Fix: a registered ready as for the completion room.
156.7       12     37     ``u_cpl.g_chan.pop_q`` -> completion table RAM read address,
                          ``u_cpl.u_writer`` select stage and the channel queues: the
                          record selection (round-robin over the channels' head records)
                          and the RAM refill of the popped channel in one cycle, the
                          completion budget of 3 cycles (Latency budgets). Fix: a cycle of
                          that budget, or a second head register per channel.
166.3       5      25     ports ``d_rid``, ``d_rdata`` -> ``u_fetch.u_asm`` checks (extent
                          stage 1, zero flags): input ports with 30 % of the period taken by
                          their input delay; the beat's context number selects the check's
                          state. In the block, the descriptor port's R is a flop of the
                          interconnect; a register stage at the port costs one cycle of the
                          4-cycle budget.
179.8       9      37     ``u_seq.u_wr_agen`` stage 2 and plan queues: the queue push and the
                          context update of the write side (same structure as the read
                          side's stage 2).
215.1       8      36     port ``m_bid`` and ``u_wr.u_btrack`` -> response register and
                          head flags: the B's channel selects its oldest burst and the
                          descriptor's first code into ``wr_cpl_rsp``, the write side's
                          share of the 3-cycle completion budget. Fix: register the B
                          (one cycle of that budget).
274.9       2      35     ``u_fetch.u_asm.u_bytes`` product stages (X_LEN x Y_COUNT x
                          Z_COUNT): a 16 x 32 partial product and its sum per stage.
277.1       1      38     ``u_pack_egr.u_outq`` -> ``u_lbuf.u_slots.head_ready_q``: the
                          packer's next channel into the registered issue head (the head
                          now starts at flops; this is the path that loads it).
299.5       1      35     ``u_fetch.u_asm`` -> ``u_fetch.u_walk`` grant slot.
==========  =====  =====  ============================================================

Paths under 300 ps, link-bringup
--------------------------------

The worst distinct paths on ``clk`` (``make synth CONFIG=link-bringup``); three have less
than 300 ps:

==========  =====  ======================================  ====================================
Slack (ps)  Depth  Start                                   End
==========  =====  ======================================  ====================================
281.4       26     port ``d_rid``                          ``u_fetch.u_asm.xm1_q``
292.3       30     ``u_seq.u_wr_agen.s1_q``                ``u_seq.u_wr_agen.ctx_walk_q``
298.1       26     port ``d_rid``                          ``u_fetch.u_asm.zero_q``
342.1       29     ``u_seq.u_rd_agen.seq_rd_cmd``          ``u_seq.u_rd_agen.ctx_walk_q``
346.8       36     ``u_lbuf.u_slots.head``                 ``u_lbuf.u_slots.sched_slots``
423.7       32     ``u_fetch.u_asm.bin_y_q``               ``u_fetch.u_asm.u_bytes.s1_yz_q``
==========  =====  ======================================  ====================================

The two port paths are the fetcher's per-context checks behind the descriptor port's R
(the beat's ID selects its assembly context; X_LEN - 1 and the zero-length flags are
computed from the read data), with 30 % of the period taken by the input delay; the write
generator's stage 2 is its context update (see the chiplet-io list). The same reasons and
fixes apply as in chiplet-io.

Layout (make pnr)
-----------------

The layout runs below were made before the write side went in, and so also before the copy
path; the write engine (``ut_wr_eng``) and the ingress port (``ut_ingress``) are not in the
unit list below and were not laid out, and the units that are were laid out in their versions
before the copy path. link-bringup, the smallest configuration, synthesized then to 104,023
cells as a whole (128,846 with the write side), past the 40,000 cells up to which the top
level is laid out whole. It is therefore laid out unit by unit: each unit instanced in
``ut_dma_top`` is synthesized and laid out as its own top, all with the one link-bringup
setting file (``syn/link-bringup/config.mk``) and the one SDC (``syn/ut_dma_top.sdc``). From
the repository root:

.. code-block:: sh

   make synth CONFIG=link-bringup UNIT=<module>   # cells, area, setup after synthesis
   make pnr UNIT=<module>                         # layout of one unit and its report
   make -k pnr                                    # every unit of the list, one after another

``make pnr`` runs the flow through floorplan, placement, clock tree, global and detailed
routing, fill and the final extraction, then ``syn/report.tcl`` on the final layout: setup
and hold at the slow (WC) and fast (BC) corners with the extracted parasitics and
propagated clocks, recovery and removal checks on, the router's DRC count and whether every
net is routed. It fails on a negative slack, a DRC violation, an unrouted net, or a missing
DRC report. The report is
``build/syn/link-bringup-<module>/reports/asap7/<module>/base/syn_route.rpt``.

A unit as top: its clock port ``clk`` (and ``pclk`` for ``ut_regs``) gets the
requirement's period, and every other port the SDC's port delay of 30 % of the period of
its domain, so that a path from a port to a flop, or from a flop to a port, has 70 % of the
period and a path from an input port straight to an output port 40 %. These budgets do not
add up across a unit boundary: a path from a flop of one unit to a flop of the next may
take 70 % of the period on each side, 140 % in all, so units that meet them do not prove
the paths between units, nor a chain through several units (the egress issue to
landing-buffer loop of the worst paths above runs from ``ut_lbuf`` through ``ut_pack`` and
back). Budgets that add up would give each side of a boundary half of the period (port
delays of 50 %) and split it further for a path through a unit from input to output; the
figures below are at 30 %, and the assembled design was not timed.

Unit list and split. The list (``SYN_UNITS`` in ``syn/syn.mk``) holds the units in order of
size. ``ut_pack`` has one instance (the egress packer). The descriptor fetcher
``ut_desc_fetch`` synthesizes alone to 40,802 cells, just past the 40,000-cell limit, so
the list lays out its three blocks in its place, without any change to the RTL:
``ut_desc_fetch_walk`` (ring walkers and fetch issue), ``ut_desc_fetch_store`` (prefetch
store, chain hold and offers) and ``ut_desc_fetch_asm`` (descriptor assembly, the byte-count
product and the two extent checks).

Floorplan. The core utilization is 40 % and the placement density 0.60. Two small units
have more ports than a die of that utilization has pin positions on its edge (about 9 pin
positions per micron of perimeter on the M4 and M5 pin layers): ``ut_chan_ctl`` (476 ports
on 25 um2 of cells; the flow's pin placer stopped with "Number of IO pins (476) exceeds
maximum number of available positions (352)") gets 10 %, and ``ut_sched`` (419 ports on
57 um2) 30 %. There is no macro in link-bringup.

Corners and libraries. Setup and hold are reported at both corners after the final
extraction: WC with the slow (SS) RVT libraries and BC with the fast (FF) ones, both with
the parasitics of the final extraction. The timer warns, for XOR2 and XNOR2 (sizes xp5, x1
and x2) and HAxp5, that the platform's fast-corner library has a timing group that its
slow-corner library lacks. A delay calculation on an ``XOR2x2`` and an ``XNOR2x2`` of the
``ut_chan_ctl`` layout showed the fast-corner tables in use at BC for the arcs both
libraries have (one ``XOR2x2`` arc: 22.7 ps at BC, 51.7 ps at WC), so the BC figures of
those cells are fast-corner delays; the other sizes were not checked one by one.

Reset. A unit's ``rst_n`` is an input port and, as in the top level, a false path, so no
recovery or removal check is timed inside a unit; in the top level the reset synchronizers
of ``ut_dma_top`` drive these nets, and their recovery and removal paths are timed only by
a layout of the top level.

Results
~~~~~~~

Measured by ``make pnr UNIT=<module> NUM_CORES=2`` on the RTL of revision ``c5d0c79``, at
most two layouts at a time, on a shared machine (load of 7 to 16 on 8 cores). *Cells
(layout)* and *Area* are from the final layout (physical-only cells such as taps and fill
excluded); *Cells (synth)* from ``make synth CONFIG=link-bringup UNIT=<module>``. *Run
time* is the layout from floorplan to the report (synthesis excluded) and *Memory* the peak
resident size of the flow's largest step.

======================  =============  ==============  ==========  ===  ======  ========  ======
Unit                    Cells (synth)  Cells (layout)  Area (um2)  DRC  Routed  Run time  Memory
======================  =============  ==============  ==========  ===  ======  ========  ======
``ut_chan_ctl``         208            272             29.1        0    yes     5 min     1.1 GB
``ut_sched``            476            556             61.8        0    yes     6 min     1.1 GB
``ut_egress``           908            958             140.6       0    yes     13 min    2.5 GB
``ut_rd_eng``           1,376          1,586           227.0       0    yes     13 min    1.3 GB
``ut_desc_fetch_walk``  2,299          2,663           336.0       0    yes     19 min    3.4 GB
``ut_pack``             4,135          4,112           577.8       0    yes     31 min    3.2 GB
``ut_xfer_seq``         6,222          6,369           901.1       0    yes     39 min    5.3 GB
======================  =============  ==============  ==========  ===  ======  ========  ======

Worst slack / total negative slack in ps, final layout, all paths of ``clk`` (and ``pclk``
in ``ut_regs``), port delays included:

======================  ============  ==============  ============  ===========
Unit                    WC setup      BC setup        WC hold       BC hold
======================  ============  ==============  ============  ===========
``ut_chan_ctl``         +526.0 / 0.0  +677.5 / 0.0    +107.8 / 0.0  +46.2 / 0.0
``ut_sched``            +692.1 / 0.0  +1,094.1 / 0.0  +87.1 / 0.0   +38.9 / 0.0
``ut_egress``           +584.6 / 0.0  +699.0 / 0.0    +83.9 / 0.0   +38.5 / 0.0
``ut_rd_eng``           +636.9 / 0.0  +729.1 / 0.0    +103.8 / 0.0  +49.8 / 0.0
``ut_desc_fetch_walk``  +547.7 / 0.0  +1,016.0 / 0.0  +91.5 / 0.0   +41.9 / 0.0
``ut_pack``             +47.0 / 0.0   +453.4 / 0.0    +83.1 / 0.0   +37.3 / 0.0
``ut_xfer_seq``         +424.6 / 0.0  +636.8 / 0.0    +103.9 / 0.0  +51.5 / 0.0
======================  ============  ==============  ============  ===========

Every unit in the tables has every net routed, no router DRC violation and no negative
slack, setup or hold, at either corner. The smallest margin is that of ``ut_pack`` at the
slow corner, +47.0 ps (+70.1 ps after synthesis), on the path from the input
``lbuf_pack_head`` (the landing buffer's head slot of the issue channel) through the issue
decision to the outputs ``pack_lbuf_pkt_pop`` and ``pack_lbuf_lat_pkt_pop``: 15 cells in
the 800 ps (40 % of the period) that the port delays leave to a path from an input to an
output port. It is the same chain as the worst chiplet-io path above, and the fix given
there (the head of the issue channel from flops) would widen this margin as well. The worst
hold slacks, 37 to 52 ps at BC, are flops that feed themselves through one cell.

What was not run
----------------

- ``ut_lbuf`` (29,843 cells): started, did not finish in the time given to the layout
  runs, and was stopped. It went through floorplan, placement, clock tree and global
  routing (after global routing the flow's own estimate at WC: worst setup slack
  +122.7 ps, no failing endpoint, no hold violation) and was stopped in detailed routing,
  at 20 % of the router's second iteration, with 7,550 violations open after its first
  (the router removes them in its later iterations), after 104 minutes of layout and with
  a peak of 9.0 GB. It has no figure after routing: not finished.
- ``ut_regs`` (7,540 cells), ``ut_desc_fetch_store`` (11,715), ``ut_cpl`` (17,992) and
  ``ut_desc_fetch_asm`` (29,480): not run (no time was left for them after the runs
  above, at two at a time on a shared machine).
- ``ut_desc_fetch`` as one unit (40,802 cells): not laid out, as it is past the 40,000-cell
  limit; its three blocks stand in its place in the list (``ut_desc_fetch_walk`` laid out,
  the two others not run).
- ``make -k pnr`` over the whole list was not run as one command: the units above were
  run one by one with ``UNIT=<module>``.
- ``ut_dma_top`` whole (104,023 cells) and chiplet-io: not laid out.
- Hold, recovery and removal checks, and the fast corner, are not part of ``synth``.

What a release layout still lacks:

- The layouts of the units listed above as not run or not finished.
- A timing of the assembled design. Each unit is timed against the SDC's port budgets
  only, and at 30 % on each side these do not add up across a boundary (see above); the
  paths between units, and the recovery and removal paths from the reset synchronizers of
  ``ut_dma_top``, are not timed. Needed: port delays that add up for the unit layouts (half
  of the period on each side of a boundary), and a timing of the top-level netlist with
  each unit's extracted parasitics, or a top-level layout that places the unit layouts as
  blocks.
- The top-level test of the synthesized link-bringup netlist, and its start from X in
  Icarus Verilog, leaving reset with every control output known. Neither exists yet: there
  is no gate-level bench and no make target for it (the platform ships Verilog models of
  its RVT cells, which such a run would read). Both are part of the layout sign-off of the
  requirements; neither was run.
- The write engine and the ingress port are in the synthesis figures above (without the
  copy writer) but in no layout; the copy path (the copy instance of the packer, the copy
  writer, the landing buffer's second consumer and pools) is in no synthesis and no layout
  of this page: the figures above predate it.
