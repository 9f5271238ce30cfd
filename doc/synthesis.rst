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

What was not run
----------------

- ``make pnr`` was not started. link-bringup synthesizes to 104,023 cells,
  above the 40,000 cells up to which the whole top level is laid out; past that the
  layout is done unit by unit (``UNIT=<module>`` with the same configuration and SDC),
  which has not been run. So there is no figure after placement or routing, no hold
  figure at either corner, no router DRC count and no unrouted-net count for any
  configuration.
- Hold, recovery and removal checks, and the fast corner, are not part of ``synth``.
