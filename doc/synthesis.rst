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

All figures below were measured by ``make synth`` with the configuration
named (report ``syn_synth.rpt``). Timing is setup at the slow corner on the synthesized
netlist: no placement, no clock tree, no wire load beyond the pin capacitances.

=================  ===============  ===============  ====================================
Figure             link-bringup     chiplet-io       Note
=================  ===============  ===============  ====================================
cells              104,023          369,587          standard cells and macros
macros             0                16               see below
area               14,115.9 um2     61,731.7 um2     cells and macros, no placement
WNS ``clk`` (WC)   +322.1 ps        +85.3 ps         2,000 ps period
TNS ``clk`` (WC)   0.0 ps           0.0 ps           no failing endpoint
WNS ``pclk`` (WC)  +6,701.3 ps      +6,701.3 ps      10,000 ps period
synthesis time     8 min            48 min           Yosys step of the flow, one core
=================  ===============  ===============  ====================================

Both configurations meet 500 MHz and 100 MHz at the slow corner after synthesis. No path
fails, so no pipelining change is required by these figures. The margins are figures
before placement: wires, the clock tree and the placement of the RAM macros take part of
them, and the chiplet-io margin of 85 ps is small. The paths below are the ones to watch
first once a layout is timed.

chiplet-io macros (16): the landing buffer, 4 banks of 64 x 512 bits, is 8 fakeram7_64x256
(2 columns per bank); the completion transfer table is 2 fakeregfile_128x64; the
descriptor store, 64 descriptors, is 6 fakeregfile_64x64. The wrapper tiles the store in 7
columns of 64 bits; the second column holds only destination fields (stride and address
bits), which nothing reads while the write path is tied off at the top level, so synthesis
removes that macro. It returns once the write path reads the destination fields.

link-bringup has no macro: each of its arrays is at most 4,096 bits and stays in flops
(the four landing-buffer banks of 1,024 bits each are about 4,700 of its 15,000 flops).

Worst paths, chiplet-io
-----------------------

The 10 worst distinct paths on ``clk`` (``make synth CONFIG=chiplet-io``):

==========  =====  ===================================  ====================================
Slack (ps)  Depth  Start                                End
==========  =====  ===================================  ====================================
85.3        37     ``u_pack_egr.u_issue.pkt_chan_q``    ``u_lbuf.u_slots.rdy_q``
93.4        38     ``u_pack_egr.u_issue.pkt_chan_q``    ``u_lbuf.u_pkt.cnt_q``
107.1       38     ``u_pack_egr.u_issue.pkt_chan_q``    ``u_lbuf.u_pkt.sched_head``
124.6       38     ``u_pack_egr.u_issue.pkt_chan_q``    ``u_lbuf.u_pkt.g_order.u_fifo``
                                                        ``.entry_q``
131.1       32     ``u_cpl.g_chan.u_chan.wr_ptr_q``     descriptor store macro, read address
132.0       31     ``u_seq.u_rd_agen.seq_rd_cmd``       ``u_seq.u_rd_agen.ctx_walk_q``
157.4       37     ``u_regs.u_bank.batch_size_q``       completion transfer table macro,
                                                        read address
160.2       38     ``u_pack_egr.u_issue.pkt_chan_q``    ``u_lbuf.u_pkt.g_order.u_fifo.level``
178.5       37     ``u_pack_egr.u_issue.pkt_chan_q``    ``u_lbuf.u_pkt.g_order.u_fifo``
                                                        ``.wr_ptr_q``
194.8       37     ``u_pack_egr.u_issue.pkt_chan_q``    ``u_lbuf.u_pkt.g_order.u_fifo``
                                                        ``.rd_ptr_q``
==========  =====  ===================================  ====================================

(The report names the start flop of the first group ``pack_lbuf_chan``, the port that
``pkt_chan_q`` drives in ``ut_pack_issue``.)

Where they are and what would shorten them, should a layout make them fail:

- ``ut_pack_issue`` to ``ut_lbuf_slots`` and ``ut_lbuf_pkt`` (7 of the 10). The egress
  issue stage's channel ``pkt_chan_q`` selects the channel's head slot in
  ``ut_lbuf_slots`` (``chead_q[head_chan]``, then ``rdy_q`` and ``info_q`` of that slot),
  the head decides ``slot_go`` and the pop in ``ut_pack_issue``, and the pop and the read
  request come back into the slot table (the bank conflict of the read decides which
  queued writes complete, hence ``wcnt_q``/``rdy_q``) and into the packet order
  (``ut_lbuf_pkt``). Two table look-ups and two unit crossings in one cycle. Fix: register
  the head of the issue channel (``lbuf_pack_head`` from flops: the head of the next
  channel, updated on a pop and on a landing of the head slot), so that the issue
  decision starts from flops; or register the consumer read request in ``ut_lbuf_banks``
  before its bank arbitration, with one more cycle of ``LBUF_RD_LAT``.
- ``ut_cpl_chan`` to the descriptor store read address (``ut_desc_fetch_store``). The
  completion queue room ``chan_seq_room`` is computed from the queue pointers
  (``wr_ptr_q``, occupancy plus the entry arriving in the cycle) without a register; it
  is ``cpl_seq_room``, enters ``seq_fetch_ready`` in ``ut_xfer_seq`` and the store's
  selection request ``sel_req``, and the round-robin grant ``sel_idx`` with
  ``head_q[sel_idx]`` forms the macro's read address in the same cycle. Fix: register
  ``chan_seq_room`` in ``ut_cpl_chan`` (computed a cycle ahead, keeping one entry in
  reserve for the entry that may arrive meanwhile).
- ``ut_seq_rd_agen`` context update. Stage 2 updates ``ctx_walk_q`` (row and plane walk
  of the 3-D address) from the stage-2 command register ``seq_rd_cmd``. Fix: compute the
  next row and plane addresses in stage 1 beside the burst size, so that stage 2 only
  selects.
- ``ut_reg_bank`` to the completion transfer table read address (``ut_cpl``). The global
  batch size ``batch_size_q`` is clamped to the queue depth by combinational logic in
  ``ut_cpl`` (``batch_max``) and takes part in the decision that forms the table's read
  address. Fix: register ``batch_max`` in ``ut_cpl``; it follows a configuration
  register, so the only change is one more cycle before a new batch size applies.

Worst paths, link-bringup
-------------------------

The 10 worst distinct paths on ``clk`` (``make synth CONFIG=link-bringup``):

==========  =====  ======================================  ====================================
Slack (ps)  Depth  Start                                   End
==========  =====  ======================================  ====================================
322.1       24     port ``d_rdata``                        ``u_fetch.u_asm.xm1_q``
458.2       25     ``u_seq.u_rd_agen.seq_rd_cmd``          ``u_seq.u_rd_agen.ctx_walk_q``
473.9       31     ``u_lbuf.u_slots.chead_q``              ``u_lbuf.u_pkt.g_order.u_fifo``
                                                           ``.wr_ptr_q``
485.5       31     ``u_lbuf.u_slots.chead_q``              ``u_lbuf.u_pkt.g_order.u_fifo``
                                                           ``.entry_q``
504.0       31     ``u_lbuf.u_slots.chead_q``              ``u_lbuf.u_pkt.sched_head``
506.3       31     ``u_lbuf.u_slots.chead_q``              ``u_lbuf.u_slots.rdy_q``
526.1       29     ``u_lbuf.u_slots.chead_q``              ``u_lbuf.u_pkt.g_order.u_fifo.level``
528.9       30     ``u_fetch.u_asm.u_bytes.s1_yz_q``       ``u_fetch.u_asm.u_bytes.s2_lh_q``
531.3       29     ``u_lbuf.u_slots.chead_q``              ``u_lbuf.u_pkt.cnt_q``
532.7       31     ``u_fetch.u_asm.u_bytes.s1_x_q``        ``u_fetch.u_asm.u_bytes.s2_ll_q``
==========  =====  ======================================  ====================================

The worst is the input port: ``ut_desc_fetch_asm`` computes ``xm1_q`` (X_LEN - 1, a 32-bit
subtract) from the descriptor port's read data with 70 % of the period; the slot-table
paths are the same look-up chain as in chiplet-io, from ``chead_q`` (2 channels, 8 slots,
so shorter); the ``ut_desc_bytes`` paths are its 16 x 16 product stage. All have more than
300 ps of margin.

Layout (make pnr)
-----------------

link-bringup, the smallest configuration, synthesizes to 104,023 cells as a whole, past the
40,000 cells up to which the top level is laid out whole. It is therefore laid out unit by
unit: each unit instanced in ``ut_dma_top`` is synthesized and laid out as its own top,
all with the one link-bringup setting file (``syn/link-bringup/config.mk``) and the one
SDC (``syn/ut_dma_top.sdc``). From the repository root:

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
- The write engine, the ingress port and the copy packer are not in the RTL yet, so they
  are in no synthesis and no layout; the figures above are those of the design as it is.
