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
netlist: cells, area and macros; setup timing at the slow corner (WC) with ideal clocks and
no wire parasitics, with the number of endpoints under 300 ps of setup slack and the worst
path of each distinct pair of start and end among every one of them (or among the 5,000
worst endpoints, where fewer are under 300 ps); recovery and removal at the same corner,
each on a line of its own (the reset nets are not buffered before placement, so these two
are not layout figures); and the constraint checks below, any of which fails ``make
synth``. The report is
``build/syn/<configuration>/reports/asap7/ut_dma_top/base/syn_synth.rpt``.

Constraints (``syn/ut_dma_top.sdc``): ``clk`` 2,000 ps (500 MHz), ``pclk`` 10,000 ps
(100 MHz), the requirement's figures. Every port of ``ut_dma_top`` but the clocks has a
maximum input or output delay of 30 % of the period of its domain (``io_fraction``; the
APB ports and ``presetn`` against ``pclk``, all others against ``clk``), so a path from a
port to a flop or from a flop to a port has 70 % of the period, and a minimum input and
output delay of 0 (``hold_time``: an input may change from the clock edge at the port on,
an output must not change before it). A unit synthesized or laid out as its own top has
the port budgets of the layout section instead. The exceptions, each with its reason in
the file:

- Resets: ``rst_n`` and ``presetn`` of ``ut_dma_top`` are false paths. Their only loads
  are the asynchronous resets of the two reset synchronizers; the deassertion reaches a
  domain's flops only from its synchronizer's last flop, and that path is timed to every
  reset flop (recovery and removal). A unit's ``rst_n`` (and ``presetn`` of ``ut_regs``)
  is that synchronizer's output: an input with its port budget, not a false path.
- The crossing of the register port (``ut_cdc_handshake``), the only one; no clock group.
  Paths from the other clock into a synchronizer flop (``ut_sync_bit``'s register
  ``sync_q``: the first flop of each level synchronizer, both flops of each reset
  synchronizer) are false paths: that flop samples at any phase and the flop after it
  gives it a cycle to resolve. Every other path between the clocks is bounded by one period
  of the capturing clock, from the launching flop's clock pin to the capturing flop with
  its setup time and without clock latency (``set_max_delay -ignore_clock_latency``;
  OpenSTA has no ``-datapath_only``): the request and response buses are loaded on the
  edge that toggles their level and captured two destination edges after the first
  synchronizer flop takes the level (the request bus through the register bank's address
  decode into its stage-1 registers, the response bus into the APB read data and PSLVERR
  registers), so the second period is the margin for the skew between the two clock
  trees and the synchronizer's sampling. No hold check between the clocks (false paths for
  hold): a bus changes only at a transfer's start or acknowledge, and a transfer starts
  only after the one before has returned to zero both ways.

No other path is excluded and the clock is not relaxed.

Constraint checks of ``syn/report.tcl`` (``make synth`` and ``make pnr``), each a ``pass:``
or ``FAIL:`` line of the report; a failed one fails the run:

- port hold budget: every input port but the clocks has a minimum input delay of
  ``hold_time`` and every output port a minimum output delay of minus ``hold_time``, as the
  timer holds them (read from its own ``write_sdc`` of the constraints it has loaded);
- reset release: every asynchronous set or reset pin of a flop that is not tied off has a
  recovery and a removal check at each corner of the stage, the synchronizers' flops
  excepted (their reset may come from the other domain or from a top-level reset port);
- crossing: for each pair of clocks, every flop input of the one clock in the fanout of
  the other clock's flops, a synchronizer flop's excepted, has a timed path from the other
  clock, each bounded by a maximum delay of at most one period of the capturing clock.

In the path tables, *depth* is the number of cells on the path between the start flop (or
input port) and the end flop (or output port), buffers included; *start* and *end* are the
registers, with bus bits and per-channel instances merged, so each row is a distinct pair.

Results
-------

Constraint checks, revision ``3c3a0f7``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run with ``NUM_CORES=2`` on revision ``3c3a0f7`` (the constraints above and the port
budget table of ``20d9651``), one run at a time on a shared machine. *Before*: the same
report on the constraints of revision ``37a325e`` (an asynchronous clock group between
``clk`` and ``pclk``, the reset ports false paths in every run, top-level port delays
without ``-min``): for ``ut_regs`` and ``ut_desc_fetch_ctx`` a run of that revision's files
(its SDC and port budget table) with this report; for ``ut_dma_top`` this report on this
revision's synthesized netlist with that SDC (synthesis reads only the period from it).

=====================================  ===========================  ===========================  ===========================
Run                                    Port hold budget             Reset release                Crossing
=====================================  ===========================  ===========================  ===========================
``make synth CONFIG=link-bringup``     pass; before FAIL (832       pass (4,634 pins); before    pass (102 and 33 flop
                                       ports at 600 to 3,000 ps)    pass                         inputs); before FAIL (0)
``make synth ... UNIT=ut_regs``        pass; before pass            pass (2,221 pins); before    pass (102 and 33); before
                                                                    FAIL (2 timed)               FAIL (0)
``make pnr UNIT=ut_desc_fetch_ctx``    pass; before pass            pass (7 of 7, both           (one clock)
                                                                    corners); before FAIL (0
                                                                    of 7)
``make pnr UNIT=ut_regs``              pass                         pass (2,221, both corners)   pass (102 and 33)
=====================================  ===========================  ===========================  ===========================

The layout of ``ut_regs`` was not run on the earlier constraints. The link-bringup top
level of this run: 264,801 cells, area 36,600.7 um2, WC setup worst
slack +259.3 ps (684 endpoints under 300 ps), WC recovery -26,513.7 ps on 4,626 of its 4,646
reset pins (the core reset net, one driver for all of them and not buffered before
placement), WC removal +63.6 ps; Yosys 18 minutes 45 seconds, 2.29 GB peak. The crossing's
worst slack against its bound: +1,568.3 ps from ``pclk`` to ``clk`` (the request bus through
the bank's address decode), +9,822.9 ps from ``clk`` to ``pclk``. ``ut_regs`` alone, after
synthesis: removal -42.8 ps on its 2,233 reset pins (the reset input at the clock edge, no
buffer yet), not a layout figure; after layout it is +34.8 ps (below).

Run on revision ``fde955d`` (the release RTL)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RTL of ``dc12d37`` with the completion writer's and the B tracking's handling of
poisoned entries mended (their CRC32C take, zero-byte and end flags from trusted flops, a
poisoned completion head alone in its burst, a queued response's side from the channel's
direction).

chiplet-io: ``SYN_PATH_ROWS=200 make synth CONFIG=chiplet-io NUM_CORES=2`` on ``fde955d``,
on a machine shared with a layout, a gate-level build and a CI run: Yosys 2 hours 59
minutes, 5.32 GB peak. Slow corner before placement (ideal clocks, no wires): **WC setup
worst slack -642.9 ps**, total negative slack -7,271,212.0 ps, 24,987 failing endpoints,
33,331 endpoints under 300 ps; 1,205,649 cells (55 macros), 185,119.6 um2. WC recovery
-145,258.9 ps on the unbuffered core reset net (24,130 of its 24,150 pins; not a layout
figure), WC removal +63.6 ps. The constraint checks of the report that ended pass (port hold
budget, 1,327 inputs and 1,674 outputs; reset release, 24,138 of 24,138 pins timed; the
crossing bounded from ``pclk`` to ``clk``, 127 flop inputs, worst +1,446.1 ps); its last
check, the crossing from ``clk`` to ``pclk`` (a fanout walk from every ``clk`` flop), had
been running for 20 minutes when these figures were written, as on ``dc12d37``, so this
``make synth`` has no exit status here: that check is not passed for this run. Of the 200 worst pairs 130 fail; by class, against
``dc12d37`` (the same RTL outside the two mended units):

- a CRC32C engine's stage 1 (``g_crc[0].u_crc_port.u_crc32c`` ``data_q0`` to ``q_all``):
  -642.9 ps (-665.4 ps on ``dc12d37``);
- the completion queues' ECC slot select (``u_cpl.g_chan[*].u_chan.chan_ecc_slot``, the
  response read pointer) into the completion writer's first stage, the transfer RAM's read
  address and error address and the channels' head and count registers: down to -561.6 ps
  (-473.8 ps on ``dc12d37``), 39 of the 200 pairs. The mend puts the first codeword's
  uncorrectable flag (``c_ue``) in series with the zero-byte test that completes a CRC_EN
  head (``rsp_zero``), about 88 ps more on this path;
- the fetcher's assembly context (``u_fetch.u_asm.cmp_ctx``) into the prefetch store's RAM
  write data, the sequencer and the scheduler: down to -590.3 ps (-587.5 ps);
- the copy packers' output-queue read pointers into the copy aligners' plan counts, the
  CRC32C tag table and the engines' in-flight tags: down to -505.3 ps (-562.8 ps);
- the sequencer's write plans into the write aligner's CRC32C engine: down to -385.4 ps
  (-455.1 ps);
- new against ``87acb3a``'s pairs: the B tracking's later retire (``u_wr.u_btrack.rcnt_q``)
  into the retire-head flags and the open descriptor's code (``hd_ans_q``, ``acc_q``,
  ``hd_end_q``): -45.8 ps, -29.9 ps, -23.2 ps, where ``87acb3a`` had +67.6 ps, +59.7 ps and
  +79.2 ps from the retire arbiter's pointer to the same registers. The mend's per-entry
  select of ECC_UNCORR on the decoder's uncorrectable flag and of the trusted end flag lies
  on this path.

Proposed, not made (each would need a new synthesis and layout of its unit): a cheaper
uncorrectable flag for the two decoders of these paths (for the 55-bit B-tracking word, the
syndrome's parity and two column compares in place of the compare with every column), and
in the completion writer a zero-byte test that does not wait for the first codeword's
uncorrectable flag, for example from a head response decoded one cycle ahead into flops.

link-bringup: the netlist of ``make gate`` and ``make xstart`` (the Yosys step of ``make
synth CONFIG=link-bringup`` on ``fde955d``, built by ``make gate GATE_JOBS=2``, 16 minutes,
2.28 GB peak, on a machine shared with a chiplet-io synthesis and a layout): 265,181 cells,
no macro, 36,700.2 um2, **WC setup worst slack +204.3 ps**, 0 failing endpoints, 663
endpoints under 300 ps (no reason written one by one), WC removal +63.6 ps; every
constraint check passes (port hold budget; reset release, 4,649 of 4,649 pins timed; the
crossing, +1,568.4 ps from ``pclk`` to ``clk`` and +9,822.9 ps from ``clk`` to ``pclk``).
Its recovery, -26,604.3 ps on the unbuffered core reset net before placement, is not a
layout figure. The worst paths start at a completion channel's response read pointer
(``u_cpl.g_chan[1].u_chan.chan_ecc_slot``) and end in the head entry, the record and the
queue counts of the channels (36 levels, +204.3 to +278.6 ps); then the ingress beat
register into the write aligner's CRC32C engine (+259.2 ps) and the fetcher's R data into
the assembly (+281.8 ps).

Run on revision ``dc12d37``
~~~~~~~~~~~~~~~~~~~~~~~~~~~

chiplet-io: ``SYN_PATH_ROWS=200 make synth CONFIG=chiplet-io NUM_CORES=2`` on revision
``dc12d37`` (the RTL of ``2c64909``), on a machine shared with layouts, a gate-level build
and a CI run: Yosys 2 hours 0 minutes (ABC's mapping 89 minutes of it), 5.34 GB peak. Slow
corner before placement (ideal clocks, no wires): **WC setup worst slack -665.4 ps**, total
negative slack -7,179,844.4 ps, 24,760 failing endpoints, 32,938 endpoints under 300 ps;
1,206,459 cells (55 macros), 185,060.6 um2. WC recovery -145,017.4 ps on the core reset net
(one unbuffered driver for its 24,098 reset pins before placement, not a layout figure), WC
removal +63.6 ps. The constraint checks of the report that ended (port hold budget, reset
release timed, the crossing bounded from ``pclk`` to ``clk``, worst +1,406.1 ps) pass; its
last check, the crossing from ``clk`` to ``pclk``, had been running for 20 minutes when
these figures were written, so this ``make synth`` has no exit status: that check is not
passed for this run. The 200 worst pairs
fall in the classes that the run of ``87acb3a`` below analyses, with their proposed RTL
changes (none made):

- a CRC32C engine's stage 1 (``g_crc[0].u_crc_port.u_crc32c`` ``data_q0`` to ``q_all``):
  -665.4 ps (-681.1 ps on ``87acb3a``);
- the fetcher's assembly context (``u_fetch.u_asm.cmp_ctx``) into the prefetch store's RAM
  write data, the sequencer's context views and the scheduler's grant: down to -587.5 ps;
- the copy packer's output-queue read pointer (``u_pack_cp.u_outq.rd_ptr_q``) into the copy
  aligner's plan count, the CRC32C tag table and the sequencer's write plans: down to
  -562.8 ps (the same pair misses in the layout of ``ut_pack_COPY_1``, Layout, Results);
- the completion queues' ECC slot select (``u_cpl.g_chan[*].u_chan.chan_ecc_slot``) into
  the completion writer and the transfer RAM's read address: down to -473.8 ps;
- the sequencer's write plans into the write aligner's CRC32C engine: down to -455.1 ps.

link-bringup: the netlist of ``make gate`` and ``make xstart`` (the Yosys step of ``make
synth CONFIG=link-bringup`` on ``dc12d37``, 14 minutes, 2.31 GB): 262,665 cells, no macro,
WC setup worst slack +213.7 ps (990 endpoints under 300 ps), WC recovery -26,531.8 ps on
the unbuffered core reset net, WC removal +63.6 ps; every constraint check passes.

Run on revision ``87acb3a`` (the ECC and CRC32C RTL)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Command: ``SYN_PATH_ROWS=200 make synth CONFIG=chiplet-io NUM_CORES=2``, started at 02:00
UTC on revision ``87acb3a`` (no change in the working tree), on a shared machine (load 7 to
14 on 8 cores at the start, beside several simulation builds). Beyond the RTL of
``974566d`` this revision has SEC-DED ECC on the ten memories (encoders and decoders of the
landing buffer banks, descriptor store, read AR FIFO, egress stage, write buffer shares,
write-issue queues, B tracking, ingress registers, completion transfer RAM and response
queues), the four CRC32C engines with their tag queues and result queues, and the rate
regulators' admission by packet.

First attempt: killed by the kernel's out-of-memory killer at about 02:25 UTC, 23 minutes
40 seconds after its start, in Yosys's optimization after the technology map (step 4.5 of
its log) with 4.2 GB resident (peak 4.4 GB, the flow's log); the machine then had about
3 GB available beside other work (simulation builds and a layout), and none a few minutes
later. The run of ``974566d`` had 2.65 GB resident in Yosys in its mapping step. No
netlist and no figure from it.

Second attempt, the same command, started at 02:45 UTC when about 10 GB were available
(it reused the first attempt's canonicalized design, made from the same files): past the
technology map at 03:17 with 3.9 GB resident, in ABC's mapping (step 10 of Yosys's log)
from 03:22 (its input written then) with 4.07 GB resident in Yosys and up to 1.85 GB in
ABC; it ended at 04:54 UTC. Yosys took 2 hours 6 minutes 36 seconds (peak 4.43 GB
resident, the flow's log), the netlist's conversion 23 seconds, the report 46 seconds
(3.2 GB peak).

Result, read from its report (``syn_synth.rpt``): **WC setup worst slack -681.1 ps, total
negative slack -5,533,247.6 ps, 22,845 failing endpoints** at 500 MHz before placement:
this revision does not meet the clock after synthesis. 1,194,203 cells (1,194,148
standard cells and 55 macros, the count of the tiling rule above), area 183,689.7 um2;
30,130 setup endpoints under 300 ps (12,295 on ``974566d``). Against ``974566d``: 51.1 %
more cells, 47.7 % more area, 777.3 ps less worst slack. The worst ``pclk`` path has
+6,724.4 ps. The report lists the worst path of 200 distinct pairs (``SYN_PATH_ROWS``),
which reach +246.0 ps: every pair with negative slack is in the list, the pairs from
+246.0 to +300 ps are not (their number was not counted). The list as the report gives it
(slack in ps, depth in cells, start -> end):

.. code-block:: text

   slack depth  start -> end
   -681.1    51  g_crc[1].u_crc_port.u_crc32c.data_q0[47]$_DFFE_PP_/Q -> g_crc[1].u_crc_port.u_crc32c.q_all[2076]$_DFFE_PP_/D
   -551.9    43  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_fetch.u_store.u_ram.u_ram.g_macro.g_row[0].g_col[8].g_m.u_macro/wdata_in[20]
   -545.4    54  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_writer.s1_base_q[31]$_DFFE_PP_/D
   -539.7    54  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_writer.s1_data_q[10]$_DFFE_PP_/D
   -531.2    53  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_writer.cpl_all_err[5]$_DFFE_PP_/D
   -529.8    46  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_seq.u_wr_agen.nxt_q[1397]$_DFFE_PP_/D
   -528.5    56  u_ingress.beat_word_q[579]$_DFFE_PP_/Q -> u_crc_tags.rd_q[32]$_DFFE_PN0P_/D
   -521.1    54  u_ingress.beat_word_q[579]$_DFFE_PP_/Q -> u_crc_tags.cnt_q[62]$_DFFE_PN0P_/D
   -515.8    54  u_cpl.g_chan[12].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_writer.burst_left_q[2]$_DFFE_PN0P_/D
   -506.7    53  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_xfer_ram.rd_err_addr[2]$_DFFE_PP_/D
   -502.6    46  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_seq.u_wr_agen.ctx_view[1730]$_DFFE_PP_/D
   -501.7    55  u_cpl.g_chan[12].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_resp_evt.err_addr[1]$_DFF_PN0_/D
   -501.6    52  u_cpl.g_chan[12].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_writer.burst_chan_q[0]$_DFFE_PN0P_/D
   -495.2    55  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_writer.s1_attr_q[0]$_DFFE_PP_/D
   -493.8    52  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_xfer_ram.u_ram.g_macro.g_row[0].g_col[0].g_m.u_macro/raddr_in[2]
   -492.5    51  u_seq.u_wr_agen.s1_q[433]$_SDFFCE_PP1P_/Q -> u_seq.u_wr_agen.s1_q[271]$_DFFE_PP_/D
   -488.9    44  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_seq.u_rd_agen.ctx_view[1811]$_DFFE_PP_/D
   -479.5    54  u_cpl.g_chan[12].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_writer.cpl_all_err_valid$_DFF_PN0_/D
   -476.9    51  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.land_chan_q[2]$_DFFE_PP_/D
   -467.0    52  u_cpl.g_chan[12].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_writer.burst_q$_DFFE_PN0P_/D
   -458.7    52  u_cpl.g_chan[12].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_writer.s1_last_q$_DFFE_PP_/D
   -446.7    44  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_seq.u_rd_agen.ctx_desc_q[1174]$_DFFE_PP_/D
   -438.7    53  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_writer.s1_irq_q$_DFFE_PP_/D
   -416.5    44  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_seq.u_wr_agen.ctx_desc_q[127]$_DFFE_PP_/D
   -394.2    53  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.g_chan[14].u_chan.cq_cnt_q[3]$_DFF_PN0_/D
   -349.9    49  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.g_chan[14].u_chan.ld_ptr_q[3]$_DFF_PN0_/D
   -342.3    50  u_cpl.g_chan[12].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_writer.s1_n_q[1]$_DFFE_PP_/D
   -333.1    42  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_seq.seq_cpl_xfer[72]$_SDFFCE_PP0P_/D
   -332.6    51  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.g_chan[13].u_chan.need_q[3]$_DFFE_PN0P_/D
   -332.6    51  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.g_chan[13].u_chan.cneed_q[3]$_DFFE_PN0P_/D
   -331.6    51  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.g_chan[13].u_chan.rq_cnt_q[3]$_DFF_PN0_/D
   -326.6    42  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_seq.seq_fill_cmd[44]$_DFFE_PP_/D
   -321.5    49  u_cpl.g_chan[12].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_resp_evt.err_addr_ue$_DFF_PN0_/D
   -319.2    49  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.g_chan[15].u_chan.h1_q[130]$_DFFE_PP_/D
   -318.6    51  u_ingress.beat_word_q[579]$_DFFE_PP_/Q -> g_crc[3].u_crc_port.g_fly[8].fly_q[4]$_DFFE_PN0P_/D
   -309.4    49  u_lbuf.u_slots.head[111]$_DFF_P_/Q -> u_lbuf.u_slots.u_pool.sched_slots[0]$_DFF_PN0_/D
   -307.9    24  u_wr.u_issue.iss_buf_rd_beat[1]$_DFFE_PN0P_/QN -> u_wr.u_buf.buf_cal_credit[5]$_DFF_PN0_/D
   -307.9    24  u_wr.u_issue.iss_buf_rd_beat[1]$_DFFE_PN0P_/QN -> u_wr.u_buf.buf_wal_credit[5]$_DFF_PN0_/D
   -306.5    24  u_wr.u_issue.iss_buf_rd_beat[1]$_DFFE_PN0P_/QN -> u_wr.u_buf.buf_lal_credit[5]$_DFF_PN0_/D
   -305.7    45  u_cpl.g_chan[12].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_xfer_ram.rd_q$_DFF_PN0_/D
   -302.4    45  u_cpl.g_chan[12].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_xfer_ram.u_ram.g_macro.rd_q$_DFF_P_/D
   -296.2    48  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_sched.u_arb.g_lvl[3].u_wrr.turn_left_q[2]$_DFFE_PN0P_/D
   -288.9    48  u_cpl.g_chan[12].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_resp_evt.ue_cnt[0]$_DFF_PN0_/D
   -281.6    52  u_seq.u_wr_agen.seq_wr_plan[621]$_DFFE_PP_/Q -> u_wr.u_cp_align.u_ctl.plan_cnt_q[9]$_DFFE_PN0P_/D
   -279.1    48  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.g_chan[15].u_chan.rd_ptr_q[3]$_DFF_PN0_/D
   -276.4    46  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_sched.sched_seq_grant[17]$_DFF_PN0_/D
   -255.3    47  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.g_chan[14].u_chan.hcnt_q[0]$_DFF_PN0_/D
   -254.1    46  u_cpl.g_chan[12].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.g_chan[11].u_chan.btmr_q[15]$_DFFE_PN0P_/D
   -246.5    47  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_resp_evt.ce_cnt[0]$_DFF_PN0_/D
   -244.6    47  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.g_chan[15].u_chan.chan_wrt_index[1]$_DFFE_PP_/D
   -244.6    47  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.g_chan[15].u_chan.chan_wrt_rec[125]$_DFFE_PP_/D
   -244.4    47  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.g_chan[15].u_chan.h0_q[11]$_DFFE_PP_/D
   -236.1    48  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.g_chan[14].u_chan.cq_rd_q[2]$_DFF_PN0_/D
   -231.7    47  u_cpl.g_chan[12].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.rsp_halt_chan_q[3]$_DFF_PN0_/D
   -230.8    47  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_sched.u_arb.g_lvl[3].u_wrr.turn_valid_q$_DFFE_PN0P_/D
   -215.3    50  u_seq.u_wr_agen.seq_wr_plan[317]$_DFFE_PP_/Q -> u_wr.u_cl_align.u_ctl.plan_cnt_q[8]$_DFFE_PN0P_/D
   -213.5    39  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_fetch.u_store.hphase_q[0]$_DFFE_PN0P_/D
   -212.1    45  u_rate.op_q[4]$_DFF_PN0_/QN -> u_rate.e_q[641]$_DFFE_PN0P_/D
   -208.3    45  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.g_chan[11].u_chan.chan_ecc_slot[0]$_DFF_PN0_/D
   -196.2    46  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.g_chan[15].u_chan.chan_wrt_irq$_DFFE_PP_/D
   -184.0    21  u_wr.u_issue.iss_buf_rd_beat[1]$_DFFE_PN0P_/QN -> u_wr.u_buf.held_q[29]$_DFF_PN0_/D
   -176.9    44  u_cpl.g_chan[12].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_writer.u_rec_arb.last_idx_q[1]$_DFF_PN0_/D
   -169.2    44  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_sched.u_arb.g_lvl[3].u_wrr.turn_idx_q[2]$_DFFE_PN0P_/D
   -163.4    45  u_rate.e_q[373]$_DFFE_PN0P_/QN -> u_rate.e_q[373]$_DFFE_PN0P_/D
   -152.4    44  u_cpl.g_chan[9].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.g_chan[15].u_chan.pop_q$_DFF_PN0_/D
   -140.6    47  u_seq.u_wr_agen.seq_wr_plan[621]$_DFFE_PP_/Q -> u_seq.u_wr_agen.q_plan_q[187]$_DFFE_PP_/D
   -138.3    47  u_fetch.u_asm.u_bytes.s2_lh_q[2]$_DFFE_PP_/Q -> u_fetch.u_asm.bytes_q[119]$_DFFE_PP_/D
   -135.9    48  u_seq.u_wr_agen.seq_wr_plan[621]$_DFFE_PP_/Q -> u_seq.u_wr_agen.seq_wr_plan[100]$_DFFE_PP_/D
   -112.6    47  u_ingress.beat_word_q[579]$_DFFE_PP_/Q -> g_crc[3].u_crc_port.u_crc32c.side_q[0]$_DFFE_PP_/D
   -98.6    46  u_ingress.beat_word_q[579]$_DFFE_PP_/Q -> g_crc[3].u_crc_port.u_crc32c.data_q0[506]$_DFFE_PP_/D
   -80.1    35  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/D
   -76.8    50  u_seq.u_rd_agen.seq_rd_cmd[77]$_DFFE_PP_/Q -> u_lbuf.u_slots.u_pool.sched_slots[12]$_DFF_PN0_/D
   -73.9    47  u_seq.u_wr_agen.seq_wr_plan[621]$_DFFE_PP_/Q -> u_seq.u_wr_agen.seq_wr_plan_valid[1]$_DFFE_PN0P_/D
   -63.7    44  u_ingress.beat_word_q[579]$_DFFE_PP_/Q -> g_crc[3].u_crc_port.u_crc32c.v_q[0]$_DFF_PN0_/D
   -63.1    42  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_sched.u_arb.g_lvl[3].u_wrr.turn_holder_q[14]$_DFFE_PN0P_/D
   -62.9    42  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_sched.u_arb.g_lvl[3].u_wrr.u_arb.last_idx_q[8]$_DFF_PN0_/D
   -53.4    45  u_ingress.beat_word_q[579]$_DFFE_PP_/Q -> g_crc[3].u_crc_port.u_crc32c.at_q0[10]$_SDFFCE_PN0P_/D
   -53.3    47  u_seq.u_wr_agen.seq_wr_plan[621]$_DFFE_PP_/Q -> u_seq.u_wr_agen.q_valid_q[29]$_DFFE_PN0P_/D
   -52.4    50  u_fetch.u_asm.u_dst_extent.s1_y_neg_q$_DFFE_PP_/Q -> u_fetch.u_asm.dst_bad_q[1]$_DFFE_PP_/D
   -51.1    45  u_ingress.beat_word_q[579]$_DFFE_PP_/Q -> u_wr.u_align.u_ctl.plan_cnt_q[9]$_DFFE_PN0P_/D
   -48.4    44  u_ingress.beat_word_q[579]$_DFFE_PP_/Q -> g_crc[3].u_crc_port.u_crc32c.cnt_q0[2]$_DFFE_PP_/D
   -47.4    44  u_ingress.beat_word_q[579]$_DFFE_PP_/Q -> g_crc[3].u_crc_port.u_crc32c.first_q0$_DFFE_PP_/D
   -31.2    46  u_lbuf.u_slots.chead_q[6]$_DFFE_PN0P_/QN -> u_lbuf.u_slots.u_pool.sched_slots[19]$_DFF_PN0_/D
   -25.6    51  u_fetch.u_asm.u_src_extent.s1_addr_q[2]$_DFFE_PP_/Q -> u_fetch.u_asm.src_bad_q[0]$_DFFE_PP_/D
   -24.9    44  u_fetch.u_asm.u_bytes.s2_lh_q[2]$_DFFE_PP_/Q -> u_fetch.u_asm.over_q[1]$_DFFE_PP_/D
   -12.2    43  u_ctl.ctl_all_cmd[61]$_DFF_PN0_/QN -> u_lbuf.u_slots.g_head[1].head_wbeats_q[0]$_DFF_PN0_/D
   -10.9    16  u_wr.u_issue.iss_buf_rd_beat[1]$_DFFE_PN0P_/QN -> u_wr.u_issue.u_wq.u_fifo.entry_q[450]$_DFFE_PP_/D
   -9.6    34  u_seq.u_wr_agen.s1_valid_q$_DFF_PN0_/QN -> u_fetch.u_store.u_ram.rd_err_addr[0]$_DFFE_PP_/D
   -7.5    47  u_lbuf.u_slots.chead_q[6]$_DFFE_PN0P_/QN -> u_lbuf.u_slots.chead_q[52]$_DFFE_PN0P_/D
   -3.7    42  u_ctl.ctl_all_cmd[61]$_DFF_PN0_/QN -> u_lbuf.u_slots.head[56]$_SDFF_PP0_/D
   -2.4    45  u_lbuf.u_slots.chead_q[6]$_DFFE_PN0P_/QN -> u_lbuf.u_slots.u_pool.held[17]$_DFF_PN0_/D
   1.3    47  u_seq.u_rd_agen.seq_rd_cmd[77]$_DFFE_PP_/Q -> u_lbuf.u_slots.g_head[0].head_wbeats_q[2]$_DFF_PN0_/D
   7.8    43  u_ctl.ctl_all_cmd[61]$_DFF_PN0_/QN -> u_lbuf.u_slots.g_head[1].head_ready_q$_DFF_PN0_/D
   11.2    49  u_sched.sched_seq_grant[8]$_DFF_PN0_/QN -> u_seq.u_rd_agen.s1_q[268]$_DFFE_PP_/D
   14.2    40  u_seq.u_wr_agen.s1_valid_q$_DFF_PN0_/QN -> u_seq.u_wr_agen.s1_q[350]$_DFFE_PP_/D
   23.2    43  u_lbuf.u_slots.chead_q[6]$_DFFE_PN0P_/QN -> u_lbuf.u_slots.head[100]$_SDFF_PP0_/D
   27.7    46  u_lbuf.u_slots.chead_q[6]$_DFFE_PN0P_/QN -> u_lbuf.u_slots.g_head[2].head_wbeats_q[0]$_DFF_PN0_/D
   27.9    41  u_ingress.beat_word_q[579]$_DFFE_PP_/Q -> u_wr.u_align.g_crc.u_crc.f_data_q[163]$_SDFFCE_PP0P_/D
   28.3    15  u_wr.u_issue.iss_buf_rd_beat[1]$_DFFE_PN0P_/QN -> u_wr.u_issue.u_wq.u_fifo.wr_ptr_q[3]$_DFFE_PN0P_/D
   28.8    44  u_lbuf.u_slots.chead_q[6]$_DFFE_PN0P_/QN -> u_lbuf.u_slots.cp_rd_en$_DFF_PN1_/D
   29.4    44  u_seq.u_wr_agen.seq_wr_plan[621]$_DFFE_PP_/Q -> u_fill_gen_cp.wait_pop_q[11]$_DFFE_PN0P_/D
   29.7    44  u_seq.u_wr_agen.seq_wr_plan[621]$_DFFE_PP_/Q -> u_fill_gen_cl.wait_pop_q[11]$_DFFE_PN0P_/D
   32.4    47  u_seq.u_rd_agen.seq_rd_cmd[77]$_DFFE_PP_/Q -> u_lbuf.u_slots.g_head[0].head_ready_q$_DFF_PN0_/D
   33.2    47  u_wr.u_btrack.u_retire_arb.last_idx_q[1]$_DFF_PN0_/QN -> u_ctl.idle_cnt_q[24]$_DFF_PN0_/D
   36.0    43  u_lbuf.u_slots.chead_q[6]$_DFFE_PN0P_/QN -> u_lbuf.u_slots.g_head[2].head_ready_q$_DFF_PN0_/D
   38.7    45  u_seq.u_rd_agen.seq_rd_cmd[77]$_DFFE_PP_/Q -> u_lbuf.u_slots.head[10]$_SDFF_PP0_/D
   42.3    13  u_wr.u_issue.iss_buf_rd_beat[1]$_DFFE_PN0P_/QN -> u_wr.u_wr_evt.err_addr[0]$_DFF_PN0_/D
   49.7    15  u_wr.u_issue.iss_buf_rd_beat[1]$_DFFE_PN0P_/QN -> u_wr.u_buf.bulk_held_q[11]$_DFF_PN0_/D
   49.8    40  u_ingress.beat_word_q[579]$_DFFE_PP_/Q -> u_wr.u_align.g_crc.u_crc.f_count_q[5]$_DFFE_PP_/D
   51.1    36  u_cpl.g_chan[14].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_writer.u_msi_arb.last_idx_q[1]$_DFF_PN0_/D
   57.6    40  u_ingress.beat_word_q[579]$_DFFE_PP_/Q -> u_wr.u_align.g_crc.u_crc.f_end_at_q[2]$_DFFE_PP_/D
   59.7    45  u_wr.u_btrack.u_retire_arb.last_idx_q[1]$_DFF_PN0_/QN -> u_wr.u_btrack.acc_q[20]$_DFFE_PN0P_/D
   61.4    15  u_wr.u_issue.iss_buf_rd_beat[1]$_DFFE_PN0P_/QN -> u_wr.u_wr_evt.ue_cnt[1]$_DFF_PN0_/D
   65.3    42  u_seq.u_wr_agen.seq_wr_plan[317]$_DFFE_PP_/Q -> u_wr.u_cl_align.u_ctl.word_q[2]$_DFFE_PN0P_/D
   66.3    13  u_wr.u_issue.iss_buf_rd_beat[1]$_DFFE_PN0P_/QN -> u_wr.u_buf.g_share[0].u_free.avail$_DFF_PN1_/D
   67.6    42  u_wr.u_btrack.u_retire_arb.last_idx_q[1]$_DFF_PN0_/QN -> u_wr.u_btrack.hd_ans_q[11]$_DFFE_PN0P_/D
   71.6    36  u_seq.u_wr_agen.s1_valid_q$_DFF_PN0_/QN -> u_seq.u_wr_agen.u_arb.last_idx_q[14]$_DFF_PN0_/D
   72.4    37  u_seq.u_wr_agen.s1_valid_q$_DFF_PN0_/QN -> u_seq.u_wr_agen.fill_q[11]$_DFFE_PN0P_/D
   73.1    12  u_wr.u_issue.iss_buf_rd_beat[1]$_DFFE_PN0P_/QN -> u_wr.u_wr_evt.ce_cnt[0]$_DFF_PN0_/D
   74.4    41  u_ingress.beat_word_q[579]$_DFFE_PP_/Q -> u_wr.u_align.g_crc.u_crc.f_valid_q$_DFFE_PN0P_/D
   77.7    40  u_ingress.beat_word_q[579]$_DFFE_PP_/Q -> u_wr.u_align.g_crc.u_crc.f_closed_q$_DFFE_PP_/D
   78.4    46  u_wr.u_btrack.u_retire_arb.last_idx_q[1]$_DFF_PN0_/QN -> u_ctl.cmd_seen_q[12]$_DFF_PN0_/D
   79.2    42  u_wr.u_btrack.u_retire_arb.last_idx_q[1]$_DFF_PN0_/QN -> u_wr.u_btrack.hd_end_q[6]$_DFFE_PN0P_/D
   80.3    40  u_ingress.beat_word_q[579]$_DFFE_PP_/Q -> u_wr.u_align.g_crc.u_crc.f_end_q$_DFFE_PP_/D
   80.3    40  u_ingress.beat_word_q[579]$_DFFE_PP_/Q -> u_wr.u_align.g_crc.u_crc.f_chan_q[2]$_DFFE_PP_/D
   82.5    40  u_ingress.beat_word_q[579]$_DFFE_PP_/Q -> u_wr.u_align.g_crc.u_crc.f_first_q$_DFFE_PP_/D
   82.7    12  u_wr.u_issue.iss_buf_rd_beat[1]$_DFFE_PN0P_/QN -> u_wr.u_buf.g_share[0].u_free.entry_q[20]$_DFFE_PN1P_/D
   83.2    32  u_seq.u_wr_agen.s1_valid_q$_DFF_PN0_/QN -> u_fetch.u_store.u_ram.u_ram.g_macro.g_row[0].g_col[0].g_m.u_macro/raddr_in[1]
   88.8    47  u_fetch.u_asm.bin_z_q[2]$_DFFE_PP_/Q -> u_fetch.u_asm.u_bytes.s1_yz_q[31]$_DFFE_PP_/D
   89.6    12  u_wr.u_issue.iss_buf_rd_beat[1]$_DFFE_PN0P_/QN -> u_wr.u_buf.g_share[0].u_free.count[2]$_DFF_PN0_/D
   89.6    44  u_seq.u_wr_agen.seq_wr_plan[621]$_DFFE_PP_/Q -> u_wr.u_cp_align.u_ctl.hold_q[0]$_DFFE_PP_/D
   90.7    42  u_wr.u_btrack.u_retire_arb.last_idx_q[1]$_DFF_PN0_/QN -> u_wr.u_btrack.wr_cpl_rsp[2]$_DFFE_PP_/D
   91.2    36  u_cpl.g_chan[14].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_coal.coal_wrt_msi_req[2]$_DFF_PN0_/D
   93.9    41  u_pack_cp.u_outq.rd_ptr_q[1]$_DFFE_PN0P_/QN -> g_crc[2].u_crc_port.g_fly[14].fly_q[4]$_DFFE_PN0P_/D
   103.6    12  u_wr.u_issue.iss_buf_rd_beat[1]$_DFFE_PN0P_/QN -> u_regs.u_bank.gerr_q[3]$_DFF_PN0_/D
   103.8    46  u_wr.u_btrack.u_retire_arb.last_idx_q[1]$_DFF_PN0_/QN -> u_ctl.ctl_regs_err_entry[12]$_DFF_PN0_/D
   107.3    43  u_wr.u_btrack.u_retire_arb.last_idx_q[1]$_DFF_PN0_/QN -> u_wr.u_btrack.rnext_q[0]$_DFFE_PP_/D
   111.0    38  u_rate.k_next[0]$_DFF_PN1_/QN -> u_rate.op_q[40]$_DFF_PN0_/D
   112.4    41  u_seq.u_wr_agen.seq_wr_plan[317]$_DFFE_PP_/Q -> u_wr.u_cl_align.u_ctl.hold_q[16]$_DFFE_PP_/D
   112.4    41  u_seq.u_wr_agen.seq_wr_plan[317]$_DFFE_PP_/Q -> u_wr.u_cl_align.u_ctl.fill_q[1]$_DFFE_PN0P_/D
   116.9    45  u_cpl.u_writer.cpl_all_err[1]$_DFFE_PP_/Q -> u_cpl.u_writer.u_awq.entry_q[151]$_DFFE_PP_/D
   118.9    43  u_seq.u_wr_agen.seq_wr_plan[621]$_DFFE_PP_/Q -> u_wr.u_cp_align.u_ctl.wal_seq_cut_tag[1]$_DFFE_PN0P_/D
   125.2    42  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_sched.u_arb.u_lat_arb.last_idx_q[8]$_DFF_PN0_/D
   126.4    43  u_seq.u_wr_agen.seq_wr_plan[317]$_DFFE_PP_/Q -> u_wr.u_cl_align.u_ctl.cur_q[69]$_DFFE_PP_/D
   127.4    23  u_wr.u_issue.u_wq.u_fifo.rd_ptr_q[1]$_DFFE_PN0P_/QN -> u_wr.u_buf.g_share[1].u_free.entry_q[8]$_DFFE_PN0P_/D
   127.6    43  u_seq.u_wr_agen.seq_wr_plan[317]$_DFFE_PP_/Q -> u_wr.u_cl_align.u_ctl.cur_last_q[0]$_DFFE_PP_/D
   127.7    43  u_seq.u_wr_agen.seq_wr_plan[317]$_DFFE_PP_/Q -> u_wr.u_cl_align.u_ctl.cur_end_q[4]$_DFFE_PP_/D
   132.3    29  u_fetch.u_store.byp_valid_q$_DFF_PN0_/QN -> u_fetch.u_store.hidx_q[170]$_DFFE_PN0P_/D
   132.6    11  u_wr.u_issue.iss_buf_rd_beat[1]$_DFFE_PN0P_/QN -> u_wr.u_buf.g_share[1].u_free.pos_a[1]$_DFF_PN0_/D
   140.0    11  u_wr.u_issue.iss_buf_rd_beat[1]$_DFFE_PN0P_/QN -> u_wr.u_issue.u_wq.u_fifo.level[4]$_DFFE_PN0P_/D
   140.2    44  u_wr.u_btrack.u_retire_arb.last_idx_q[1]$_DFF_PN0_/QN -> u_ctl.ctl_all_cmd[29]$_DFF_PN0_/D
   145.3    43  u_seq.u_wr_agen.seq_wr_plan[621]$_DFFE_PP_/Q -> u_wr.u_cp_align.u_ctl.fill_q[5]$_DFFE_PN0P_/D
   145.5    42  u_seq.u_wr_agen.seq_wr_plan[621]$_DFFE_PP_/Q -> u_wr.u_cp_align.u_ctl.hold_k_q[5]$_DFFE_PN0P_/D
   145.7    41  u_fetch.u_asm.asm_cmp_q[27]$_DFFE_PP_/Q -> u_fetch.u_walk.gnt_slot_q[8]$_DFFE_PP_/D
   146.3    39  u_ctl.ctl_all_cmd[61]$_DFF_PN0_/QN -> u_lbuf.u_slots.g_head[1].head_slot_q[0]$_DFF_P_/D
   148.3    42  u_seq.u_wr_agen.seq_wr_plan[621]$_DFFE_PP_/Q -> u_wr.u_cp_align.u_ctl.wal_seq_cut[1]$_DFF_PN0_/D
   152.3    40  u_seq.u_wr_agen.seq_wr_plan[317]$_DFFE_PP_/Q -> u_wr.u_cl_align.u_ctl.cur_valid_q$_DFFE_PN0P_/D
   153.9    11  u_wr.u_issue.iss_buf_rd_beat[1]$_DFFE_PN0P_/QN -> u_wr.u_issue.rd_strb_q[50]$_DFFE_PP_/D
   154.5    44  u_cpl.u_writer.cpl_all_err[1]$_DFFE_PP_/Q -> u_cpl.u_writer.aw_hold_q[72]$_DFFE_PP_/D
   165.5    40  u_seq.u_wr_agen.seq_wr_plan[621]$_DFFE_PP_/Q -> u_wr.u_cp_align.u_ctl.plan_code_q[0]$_DFFE_PN0P_/D
   166.2    40  u_seq.u_wr_agen.seq_wr_plan[317]$_DFFE_PP_/Q -> u_wr.u_cl_align.u_dp.op_q1[3]$_SDFFCE_PN0P_/D
   166.9    39  u_lbuf.u_slots.chead_q[6]$_DFFE_PN0P_/QN -> u_lbuf.u_slots.g_head[2].head_slot_q[0]$_DFF_P_/D
   167.4    37  u_rd.u_ar_fifo.u_fifo.rd_ptr_q[0]$_DFFE_PN0P_/QN -> u_rd.rd_sched_room[1]$_DFF_PN0_/D
   169.4    43  u_seq.u_wr_agen.seq_wr_plan[621]$_DFFE_PP_/Q -> u_wr.u_cp_align.u_ctl.cur_last_q[0]$_DFFE_PP_/D
   169.5    43  u_seq.u_wr_agen.seq_wr_plan[621]$_DFFE_PP_/Q -> u_wr.u_cp_align.u_ctl.cur_end_q[2]$_DFFE_PP_/D
   169.6    43  u_seq.u_wr_agen.seq_wr_plan[621]$_DFFE_PP_/Q -> u_wr.u_cp_align.u_ctl.cur_q[12]$_DFFE_PP_/D
   171.8    39  u_fetch.u_asm.asm_cmp_q[27]$_DFFE_PP_/Q -> u_fetch.u_walk.gnt_n_q[2]$_DFFE_PP_/D
   175.6    41  u_seq.u_wr_agen.seq_wr_plan[621]$_DFFE_PP_/Q -> u_wr.u_cp_align.u_ctl.word_q[1]$_DFFE_PN0P_/D
   175.9    41  u_seq.u_wr_agen.seq_wr_plan[317]$_DFFE_PP_/Q -> u_wr.u_cl_align.u_ctl.hold_k_q[1]$_DFFE_PN0P_/D
   175.9    11  u_wr.u_issue.iss_buf_rd_beat[1]$_DFFE_PN0P_/QN -> u_wr.u_issue.u_wq.u_fifo.rd_ptr_q[3]$_DFFE_PN0P_/D
   175.9    40  u_fetch.u_asm.asm_cmp_q[27]$_DFFE_PP_/Q -> u_fetch.u_walk.gnt_base_q[45]$_DFFE_PP_/D
   177.0    36  u_seq.u_wr_agen.s1_q[433]$_SDFFCE_PP1P_/Q -> u_seq.u_wr_agen.fill_q[15]$_DFFE_PN0P_/D
   178.6    40  u_lbuf.u_slots.chead_q[6]$_DFFE_PN0P_/QN -> u_lbuf.u_slots.u_free.entry_q[112]$_DFFE_PN1P_/D
   179.0     9  u_wr.u_issue.iss_buf_rd_beat[1]$_DFFE_PN0P_/QN -> u_wr.u_issue.iss_buf_rd_beat[2]$_DFFE_PN0P_/D
   183.2    34  u_cpl.g_chan[14].u_chan.chan_ecc_slot[0]$_DFF_PN0_/QN -> u_cpl.u_writer.msi_turn_q$_DFFE_PN0P_/D
   187.1    41  u_wr.u_btrack.u_retire_arb.last_idx_q[1]$_DFF_PN0_/QN -> u_ctl.ctl_regs_state[36]$_DFF_PN0_/D
   188.7    43  u_seq.u_rd_agen.seq_rd_cmd[77]$_DFFE_PP_/Q -> u_lbuf.u_slots.g_head[0].head_slot_q[0]$_DFF_P_/D
   189.3    40  u_seq.u_wr_agen.seq_wr_plan[621]$_DFFE_PP_/Q -> u_wr.u_cp_align.u_ctl.cur_valid_q$_DFFE_PN0P_/D
   189.5    40  u_seq.u_wr_agen.seq_wr_plan[317]$_DFFE_PP_/Q -> u_wr.u_cl_align.u_ctl.wal_seq_cut_tag[1]$_DFFE_PN0P_/D
   193.0    39  u_seq.u_wr_agen.seq_wr_plan[317]$_DFFE_PP_/Q -> u_wr.u_cl_align.u_ctl.plan_code_q[0]$_DFFE_PN0P_/D
   196.9    44  u_fetch.u_asm.u_bytes.s1_yz_q[17]$_DFFE_PP_/Q -> u_fetch.u_asm.u_bytes.s2_lh_q[31]$_DFFE_PP_/D
   198.5    23  u_wr.u_issue.u_wq.u_fifo.rd_ptr_q[1]$_DFFE_PN0P_/QN -> u_wr.u_buf.g_share[0].u_ram.rd_err_addr[3]$_DFFE_PP_/D
   200.2    40  u_seq.u_wr_agen.seq_wr_plan[621]$_DFFE_PP_/Q -> u_wr.u_cp_align.u_dp.op_q1[1]$_DFFE_PP_/D
   206.4    46  u_fetch.u_asm.u_bytes.s1_x_q[16]$_DFFE_PP_/Q -> u_fetch.u_asm.u_bytes.s2_hh_q[31]$_DFFE_PP_/D
   206.5    10  u_wr.u_issue.iss_buf_rd_beat[1]$_DFFE_PN0P_/QN -> u_wr.u_wr_evt.err_addr_ue$_DFF_PN0_/D
   206.5    34  u_seq.u_wr_agen.s1_q[433]$_SDFFCE_PP1P_/Q -> u_seq.u_wr_agen.u_arb.last_idx_q[9]$_DFF_PN0_/D
   209.0    40  u_seq.u_wr_agen.seq_wr_plan[621]$_DFFE_PP_/Q -> u_wr.u_cp_align.u_ctl.desc_open_q$_DFFE_PN0P_/D
   209.7    39  u_seq.u_wr_agen.seq_wr_plan[317]$_DFFE_PP_/Q -> u_wr.u_cl_align.u_ctl.desc_open_q$_DFFE_PN0P_/D
   213.3    40  u_fetch.u_asm.u_bytes.s1_x_q[2]$_DFFE_PP_/Q -> u_fetch.u_asm.u_bytes.s2_ll_q[30]$_DFFE_PP_/D
   218.6    39  u_seq.u_wr_agen.seq_wr_plan[317]$_DFFE_PP_/Q -> u_wr.u_cl_align.u_ctl.wal_seq_cut[0]$_DFF_PN0_/D
   228.0    25  d_rid[0] -> u_fetch.u_asm.u_dst_extent.s1_pz_q[30]$_DFFE_PP_/D
   228.0    25  d_rid[0] -> u_fetch.u_asm.u_src_extent.s1_pz_q[30]$_DFFE_PP_/D
   228.6    26  u_fetch.u_store.byp_valid_q$_DFF_PN0_/QN -> u_fetch.u_store.g_ch[8].cnt_cq[1]$_DFF_PN0_/D
   232.7    40  u_seq.u_wr_agen.seq_wr_plan[317]$_DFFE_PP_/Q -> u_wr.u_cl_align.u_ctl.hold_valid_q$_DFFE_PN0P_/D
   233.3    41  u_fetch.u_asm.u_bytes.s1_x_q[18]$_DFFE_PP_/Q -> u_fetch.u_asm.u_bytes.s2_hl_q[30]$_DFFE_PP_/D
   233.4    37  u_regs.u_bank.rec_bytes_s1[1]$_DFFE_PP_/Q -> u_regs.u_bank.g_chan[0].u_chan.cnt_bytes_lo_q[31]$_DFFE_PN0P_/D
   238.0    39  u_wr.u_btrack.u_retire_arb.last_idx_q[1]$_DFF_PN0_/QN -> u_wr.u_btrack.rhead_q[61]$_DFFE_PN0P_/D
   240.9    25  u_fetch.u_store.byp_valid_q$_DFF_PN0_/QN -> u_fetch.u_store.eopf_q[32]$_DFFE_PN0P_/D
   246.0    24  d_rid[0] -> u_fetch.u_asm.u_dst_extent.s1_py_q[34]$_DFFE_PP_/D
   246.0    24  d_rid[0] -> u_fetch.u_asm.u_src_extent.s1_py_q[34]$_DFFE_PP_/D

Misses of this run, grouped by start and end from the list above (a negative slack is a
miss of the clock). The cause is read from the RTL along the start, the end and the depth,
and, for the first row, from the worst path's cells in the report; the other paths' cells
were not traced. *Fix* is the RTL change proposed; none is made here.

- CRC32C engine, stage 1 (``g_crc[1]``, the bulk copy lane's engine: ``data_q0`` -> ``q_all``,
  -681.1 ps, 51 cells): the worst path of the run. In the report it is a chain of about 45 two-input
  XOR and XNOR cells from one input register bit to one stage-1 register bit: the byte contributions
  and the prefix XOR of stage 1, mapped as a serial chain. The same engine synthesized as its own
  top (``PARTS 4``) had +819.5 ps with 20 cells on its worst path, so the depth comes from the
  mapping of the flattened top level, not from the RTL's operators (a tree of 6 prefix levels over a
  constant GF(2) product per byte). Fix: split stage 1 at the contributions (one more register:
  every CRC32C result a cycle later, LAT + 1, whose effect on the CRC_EN record's wait is to be
  checked), or keep the engine as a hierarchy of its own in synthesis (a flow change).

- Fetcher's offer context (``u_fetch.u_asm.cmp_ctx`` -> the descriptor store's RAM pins -551.9 ps,
  ``u_seq.u_wr_agen.nxt_q`` -529.8, ``ctx_view`` -502.6 and -488.9, ``ctx_desc_q`` -446.7 and
  -416.5, ``u_seq.seq_cpl_xfer`` -333.1, ``seq_fill_cmd`` -326.6, the scheduler's WRR state and
  grant -296.2 to -62.9, ``u_fetch.u_store.hphase_q`` -213.5, ``cmp_ctx`` itself -80.1): the pairs
  of the 8f5d8d1 table (248.7 and 173.6 ps then), lost 470 to 780 ps. New in series since then: the
  store's write data passes the SEC-DED encoder (499 data bits, 5 XOR levels) before the RAM, and
  the bypass offer carries the CRC32C fields; why the sequencer's and scheduler's ends lost as much
  was not analysed. Fix: register the bypass offer's descriptor in the store (the bypass then costs
  a cycle of the 4-cycle budget from the last descriptor beat to the data AR, Latency budgets), or
  encode the store's write data from the assembly registers a cycle earlier.

- Completion response queues (``u_cpl.g_chan.u_chan.chan_ecc_slot``, the response queue's read
  pointer ``rq_rd_q``, named by the output it drives -> ``u_cpl.u_writer`` select registers -545.4
  to -342.3 ps, the transfer RAM's pins and read registers -493.8 to -302.4, ``u_cpl.u_resp_evt``
  -501.7 to -246.5, the channel's own queue state -394.2 to -152.4): the head response's 8:1 select
  and decode in the record cycle (BYTES into the zero-byte test and ``crc_ok``, the code into the
  record's code), then the request and the writer's round-robin record select, as expected above, by
  far more than the release group's margin. Fix: a decoded head register of the response queue
  (loaded at the push into an empty queue and at each pop from the next entry, its decode one cycle
  ahead), so that the record cycle starts at flops as before the ECC change; or store the zero-byte
  flag of BYTES beside it at the push (covered by the code word's check bits).

- Ingress beat register into the CRC32C tag queues and the ingress engine (``u_ingress.beat_word_q``
  -> ``u_crc_tags`` ``rd_q`` -528.5 ps and ``cnt_q`` -521.1, the ingress port's ``fly_q`` -318.6,
  the engine's input registers -112.6 to -47.4, ``u_wr.u_align.u_ctl.plan_cnt_q`` -51.1): the
  control word's decode, the aligner's plan select and operation, the CRC feed's ``op_bytes`` and
  ``f_go``, then the tag queue's pop sums and the engine's enables, as expected above. Fix: the
  aligner's selects from the stored (uncorrected) control fields, with the offer withdrawn for a
  cycle when the control syndrome is not zero (the beat register rewritten with the corrected word);
  ``op_bytes`` as ``d_cur != 0 || d_next != 0`` (equal, without the add); and the tag queues' pops
  registered (the flags read a cycle later, into the engine's second sideband register).

- Write side's stage 1 (``u_seq.u_wr_agen.s1_q`` -> ``s1_q``, -492.5 ps, reason on the 7a36fd9 list:
  +3.6 ps then), the plan heads into the copy aligners' plan counts (``u_seq.u_wr_agen.seq_wr_plan``
  -> ``u_wr.u_cp_align.u_ctl.plan_cnt_q`` -281.6, ``u_wr.u_cl_align.u_ctl.plan_cnt_q`` -215.3) and
  into the plan queues (-140.6 to -53.3, reasons in the 8f5d8d1 table): the RTL of these paths
  changed little since ``974566d`` (the sequencer is unchanged in ``rtl/seq`` but for
  ``ut_xfer_seq``'s wiring); the loss was not analysed.

- Landing buffer status (``u_lbuf.u_slots.head`` -> ``u_pool.sched_slots`` -309.4 ps,
  ``u_seq.u_rd_agen.seq_rd_cmd`` -> ``sched_slots`` -76.8, ``u_lbuf.u_slots.chead_q`` ->
  ``sched_slots`` -31.2, ``chead_q`` and ``held`` -7.5 and -2.4) and the consumer heads from the
  channel commands (``u_ctl.ctl_all_cmd`` -> ``head_wbeats_q`` -12.2, ``head`` -3.7): the consumer's
  head through the packer's pop into the pools' counts; not analysed past start and end.

- W reader's beat count into the write buffer's credits (``u_wr.u_issue.iss_buf_rd_beat`` ->
  ``u_wr.u_buf.buf_*_credit`` -307.9 ps with 24 cells, ``held_q`` -184.0, the W queue's entries
  -10.9): the last-beat compare with the decoded W queue head frees the slot
  (``iss_buf_wfree_valid``); the freed slot's channel (a look-up by the slot) lowers that channel's
  held count (``held_d``, five terms), compared with its WR_CREDITS into the credit register, all in
  the same cycle. 24 cells for -307.9 ps means slow cells (large fan-out) on the path; not traced.
  Fix: register the free of the last W read (the slot returns to its free list a cycle later).

- Rate regulator's pay stage (``u_rate.op_q`` -> ``u_rate.e_q`` -212.1 ps, ``e_q`` -> ``e_q``
  -163.4, 45 cells): the one add of the bucket and the operand with its saturation, expected above
  300 ps (one add per stage); not traced. Fix: the saturation select from the operand's sign and the
  add's carry only, or the add split over the pay stage and the level stage.

- Descriptor assembly's byte count and extent checks (``u_fetch.u_asm.u_bytes.s2_lh_q`` ->
  ``bytes_q`` -138.3 ps and ``over_q`` -24.9, ``u_dst_extent.s1_y_neg_q`` -> ``dst_bad_q`` -52.4,
  ``u_src_extent.s1_addr_q`` -> ``src_bad_q`` -25.6): the product stages of the 8f5d8d1 table (262.2
  ps then, from ``s2_ll_q``; 67.2 ps on ``7a36fd9``); the RTL of ``ut_desc_bytes`` and
  ``ut_desc_extent`` is unchanged since ``974566d``; the loss was not analysed.

- The descriptor store's read address from the sequencer's ready (``u_seq.u_wr_agen.s1_valid_q`` ->
  ``u_fetch.u_store.u_ram.rd_err_addr``, -9.6 ps): the pair of the 8f5d8d1 table with the ECC
  wrapper's registered read address at its end.

Against the expectations read in the RTL before the run (above): the B tracking's ECC halt
met (``u_wr.u_btrack.u_retire_arb.last_idx_q`` into ``u_ctl``, +33.2 to +187.1 ps, under 300
ps as expected); the CRC engines' enables and tag pops, the ingress control decode and the
response-queue decode missed, as expected possible; the CRC engine's own stage 1, the rate
regulator's pay stage and the W reader's credit return were not expected under 300 ps and
miss. Many pairs whose RTL is unchanged lost slack as well (the fetcher's byte-count
stages, the sequencer's stage 1); the cause of that general loss was not analysed, and the
one path traced (the CRC engine's stage 1, 51 cells here against 20 alone) points at the
mapping of the flattened design. The pairs from 0 to +300 ps have no reason written one by
one here (108 of them in the list above, and those past its 200 rows); the pairs on the
earlier tables keep those tables' reasons. No RTL or clock was changed for this run.


Macros expected from the RAM wrappers' tiling rule and the widths with their check bits
(elaborated widths, not a netlist): the landing buffer's banks, 576 bits (512 and 64 check
bits), 3 ``fakeram7_64x256`` each, 12 in all (8 before); the descriptor store, 64 words of
562 bits (499 and 63), 9 ``fakeregfile_64x64`` (7 before); the completion transfer RAM,
128 words of 158 bits (137 and 21), 3 ``fakeregfile_128x64`` (2 before); the write
buffer's ingress share and bulk copy part, 64 words of 576 bits, 9 ``fakeregfile_64x64``
each (8 before); its latency copy part, 16 words of 576 bits, 13 ``fakeregfile_32x46`` (12
before): 55 macros by the rule, against 45 by the same rule on ``974566d``, whose netlist
had 46.

Paths of the new parts expected near or under 300 ps, read in the RTL (not measured; the
run's list gives the figures). *Levels* are counted on the RTL's operators (a two-input
XOR, a 2:1 multiplexer or a small AND-OR taken as one level), not on the netlist:

- Landing buffer banks (``ut_lbuf_banks``): the bank word (the macro's output, 218 ps after
  the clock in its timing model) passes the RAM wrapper's hold multiplexer and the 4:1 bank
  select of the read pipeline, then the decoder: per 72-bit codeword a syndrome bit is the
  XOR of 26 or 27 inputs (5 levels), the 8-bit column compare (2 to 3 levels) and the
  correcting XOR, into ``rd_s2_data_q``; ``rd_s2_ce_q`` and ``rd_s2_ue_q`` add the OR of
  the 64 flips and of the 8 codewords (about 5 levels). About 12 levels into the data and
  17 into the flags after the macro's 218 ps: not expected under 300 ps. The encoder is on
  the R data from the read engine's R register (5 XOR levels, the injection XOR, the pool
  and bank write-data multiplexer): short.
- Descriptor store (``ut_desc_fetch_store``): the RAM word through the decoder, whose
  uncorrectable flag selects, for each of the 499 bits of ``out_q``, the poisoned
  descriptor or the read one: the flag's 17 levels, a fan-out of about 500 selects (3 to 4
  buffer levels) and the multiplexer, after the macro: not expected under 300 ps.
- Read AR FIFO (``ut_rd_eng``): the FIFO head (a 3:1 select by the read pointer) through the
  decoder to the uncorrectable flag, the poisoned-head drop (``head_pois``, ``head_drop``),
  the FIFO pop (``fifo_rd_ready``) and the AR register's load (``ar_load``, the enable of
  the AR register's 73 payload bits): about 25 levels from flops, the longest of the FIFO
  sites; expected above 300 ps.
- Egress stage (``ut_egress``): TDATA is the output register's data through the decoder
  (about 9 levels) to the port, which has 70 % of the period; the uncorrectable flag gives
  the response codes (``rsp_errs``, a compare of the descriptor-end count per position) into
  ``rsp_q``: about 20 levels. Not expected under 300 ps.
- Write buffer shares (``ut_wr_buf``) and the W output FIFO (``ut_wr_issue``): the share's
  RAM word (macro, hold multiplexer, part select) through the decoder (about 9 levels) to
  the W register or, through the W FIFO's encoder (5 levels) and injection XOR, into a FIFO
  entry: about 18 levels after the macro; not expected under 300 ps. The uncorrectable
  flag marks the burst (``iss_bt_ecc_valid``) into the B-tracking entry's ``ecc_q``.
- Write-issue queues (``ut_wr_issue``, four ``ut_fifo_ecc``): the W queue's head (a select
  by the read pointer) is decoded and its ``len`` compared with the beat count
  (``rd_last``), which pops the queue and frees the slot, and its ``slot`` is the write
  buffer's RAM read address (a macro pin): about 15 levels; the AW queues' heads are decoded
  into the AW register. Not expected under 300 ps.
- B tracking (``ut_wr_btrack``): the 20 entries are decoded in parallel with the channel
  heads' look-up, so the retire fields wait at the entry multiplexers as before. New in
  series: the ECC halt of the later retire, ``bt_eng_halt`` (``slow_go`` and the
  uncorrectable flag of entry ``s_idx``), where ``s_idx`` is the round-robin pick of the
  retire counts (the release pair ``u_wr.u_btrack.rcnt_q`` -> ``hd_end_q``, 239.5 ps, 36
  cells) followed by a 20:1 select. ``wr_evt.halt`` and ``halt_chan`` leave the write
  engine unregistered: the channel controller compares ``halt_chan`` with each channel and
  ORs the ten memories' halts into its next state (``ut_chan_ctl``, ``err_ecc``), and the
  engine's ``ut_ecc_evt`` counts and selects the address of the six events. Expected under
  300 ps (``u_wr.u_btrack.rcnt_q`` -> ``u_ctl`` state and command registers and
  ``u_wr.u_wr_evt``), negative not excluded.
- Ingress registers (``ut_ingress``): the beat register's control word (14 bits, 6 check
  bits) is decoded at the register's output: syndrome (3 levels), compare (2 levels) and
  XOR, about 6 levels, in front of the channel (``beat_ctl.chan``) that selects the
  commands and ``wr_ingr_desc`` (the offer, ``act``) and, in the ingress aligner, the
  channel's plan head (``sel_chan``, ``seq_wal_plan[sel_chan]``) that the operation, the
  plan count, the plan pop and the CRC32C feed depend on. This lengthens the paths of the
  group that was the worst of ``974566d`` (``u_seq.u_wr_agen.seq_wr_plan`` ->
  ``u_wr.u_align.u_ctl.plan_cnt_q``, +96.2 ps) where they start at the beat: expected under
  300 ps, negative not excluded (``u_ingress.beat_word_q`` -> ``u_wr.u_align.u_ctl`` and
  ``u_seq.u_wr_agen`` plan queues).
- Completion transfer RAM (``ut_cpl``): the macro word through the decoder; the
  uncorrectable flag sets the early code and masks the index (``land_entry``) into the head
  flops' multiplexers: about 22 levels after the macro; not expected under 300 ps.
- Completion response queues (``ut_cpl_chan``): the head response (an 8:1 select by
  ``rq_rd_q``) is decoded in the record cycle; the {EOP, BYTES} word's BYTES (49 bits
  with 7 check bits; about 9 levels) gives the zero-byte test of a CRC_EN entry
  (``h0_crc_zero``, a 48-bit zero test), which enters ``crc_ok`` and so ``head_cmpl``
  and the batch request, in front of the
  writer's record select (the release group from ``u_cpl.g_chan.u_chan.pop_q``, 221.6 to
  299.2 ps); the code word's uncorrectable flag gives the record's code. About 12 levels
  before the request: expected under 300 ps (``u_cpl.g_chan.u_chan`` response queue
  registers -> ``u_cpl.u_writer`` select registers and the transfer RAM's read address).
- CRC32C engines (``ut_crc32c``, four): inside, one stage per register (the byte
  contributions and a Sklansky prefix XOR of 6 levels over 32-bit values; segment sums; two
  bits of inverse advance per stage; the state loop, a constant 32-bit advance, an XOR and
  a select); the engine synthesized as its own top (``make synth CONFIG=chiplet-io
  UNIT=ut_crc32c PARAMS="PARTS 4"``, 60,225 cells) had +819.5 ps, 20 cells on its worst
  path. Into the engine: the stage-0
  registers (about 560 bits) load with ``in_valid``. For the egress engine that is the
  egress packer's merge output valid (``merge_outq_valid``, from the merge pipeline's
  flops): short. For the copy engines it is
  ``cp_mrg_valid && mrg_cp_ready`` (``cl_`` for the latency lane): the fill merge's ready
  behind the copy aligner's ready for the beat's channel, the signal that the release pairs
  from ``u_pack_cp.u_outq.rd_ptr_q`` into the sequencer's plan queues end in (121.4 to
  212.3 ps), plus the enable's fan-out (3 to 4 buffer levels). For the ingress engine it is
  ``ut_wr_align_crc``'s ``f_go``, which depends on the aligner's current operation through
  ``op_bytes`` (``d_cur + d_next``, a 7-bit add, then a zero test) and which, with
  ``op_bytes``, also enables the feed's 512-bit ``f_data_q``: the +96.2 ps group's
  operation plus about 8 levels and the fan-out. Expected under 300 ps and the likeliest
  new misses: the copy packers' output-queue pointers and the sequencer's plan registers
  (and the ingress beat register) into ``g_crc[*].u_crc_port.u_crc32c`` stage-0 registers
  and ``u_wr.u_align.g_crc.u_crc``.
- CRC_EN tag queues (``ut_crc_tags``): each engine port's pop is its ``in_valid`` (above);
  per channel the pops of the five ports are added (a channel compare and a 2-bit count per
  port), limited to the count and applied to ``rd_q`` and ``cnt_q`` (about 12 levels after
  the pop), and the flags read for the engine's sideband pass the read offsets (compare and
  add over the earlier ports) and a head select. The same late signals as the engines'
  enables, plus about 12 levels: expected under 300 ps, negative the likeliest
  (``u_pack_cp.u_outq.rd_ptr_q``, ``u_pack_cl.u_outq.rd_ptr_q`` and
  ``u_seq.u_wr_agen.seq_wr_plan`` -> ``u_crc_tags`` ``rd_q``, ``cnt_q``). The push is the
  fetcher's offer accepted (``fetch_seq_valid`` and ``seq_fetch_ready`` of its channel, the
  ready of the release pair ``u_seq.u_wr_agen.s1_valid_q`` -> descriptor store read
  address, 87.9 to 168.8 ps) into ``tag_q``, ``wr_q`` and ``cnt_q``.
- CRC32C results into the completion writer: the engine's output registers through the
  port's packing of flagged results and the channel's source select (``crc_src_hit``) to
  ``in_crc_v[0]`` (``crc_ok``, ``head_cmpl``) and ``in_crc[0]`` (``crc_bad``, a 32-bit
  compare with CRC_EXPECT, into the record's code): about 8 levels in front of the
  writer's record select. Expected near the release group of that select (221.6 to 299.2
  ps).
- Rate regulator (``ut_sched_rate``, admission by packet since ``974566d``), channel groups,
  fill generators and merges, latency copy lane: as read before ``974566d`` (below); the
  five smallest margins of ``974566d`` are listed below.

Run on revision ``974566d`` (the version 2.0 RTL)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Result of the run described next, read from its report (``syn/report.tcl``,
``syn_synth.rpt``) after it ended at about 19:12 UTC (1 hour 32 minutes): **WC setup worst
slack +96.2 ps, total negative slack 0.0 ps, 0 failing endpoints** at 500 MHz before
placement; 790,423 cells (790,377 standard cells and 46 macros), area 124,395.0 um2;
12,295 setup endpoints under 300 ps (2,926 in the release run of ``e71e7a5``). The
smallest margins: ``u_seq.u_wr_agen.seq_wr_plan`` into the ingress aligner's ``plan_cnt_q``
(+96.2 ps, 39 cells), the landing buffer's head register into the pool's ``sched_slots``
(+99.1 ps), the descriptor assembly's ``asm_cmp_q`` into the scheduler's WRR turn registers
(+114.5 ps), the read command into the cut-through ``head_wbeats_q`` (+125.9 ps) and the
latency copy packer's output queue into the latency copy aligner's ``plan_cnt_q`` (+136.6
ps). Its RTL is that of the later revisions up to the ECC and CRC32C changes (the
changes between are comments, elaboration checks and the VERSION value). Not done for
this run: a reason for each new pair under 300 ps (the rule of this page), and the area
of the latency copy packer
and aligner apart from the rest (the flattened netlist does not name them; 46 macros
against 33 before: 13 more, where the wrapper's tiling rule gives 12 for the latency copy
part of the write buffer; the thirteenth was not identified).

Run on revision ``974566d`` (not finished when this page was written, 19:00 UTC): the
release's design with, beyond it, the latency-class copy lane (the copy packer
``u_pack_cl``, the write engine's third aligner ``u_wr.u_cl_align``, the copy share of the
write buffer split into two RAMs), cut-through of latency-class landing slots, the packers'
registered output-queue pop, the token-bucket rate regulators (``u_rate``), the channel
groups of the register bank (``ut_reg_grp``) and the fill descriptors (two fill generators
and two fill merges). Command: ``SYN_PATH_ROWS=200 make synth CONFIG=chiplet-io
NUM_CORES=2``, started 17:40 UTC on a shared machine (load 12 to 16 on 8 cores, beside a
layout and several simulation builds). At 19:00 Yosys was still in ABC's mapping (step 10 of
its log), 40 minutes after entering it (the run of ``7a36fd9`` spent about 26 minutes
there), with 2.65 GB resident in Yosys and 1.06 GB in ABC; the netlist, the report and so every
figure of this run (worst slack, total negative slack, cells, macros, area, the pairs under
300 ps) are not known here. No figure of the release below is replaced by it.

What is known without the run's result:

- Macros, from the RAM wrapper's tiling rule and the configuration's parameters (not from a
  netlist): the write buffer's copy share (64 words of 512 bits) is now two RAMs, the bulk
  copy part (kept at the share's depth, 64 words: 8 ``fakeregfile_64x64``, as before) and
  the latency copy part (2 slots of 8 beats, 16 words: 12 ``fakeregfile_32x46``, 46 bits
  wide). The design should therefore have 45 macros (33 + 12). The extra RAM is
  12 x 6.08 um x 16.80 um = 1,225.7 um2 (the macro's size in its LEF file), to be checked
  against the netlist.
- The area of the latency copy lane, from a synthesis of each of its parts as its own top
  (chiplet-io, revision ``bf3ae55``; the flattened top-level netlist does not name them):
  ``make synth CONFIG=chiplet-io UNIT=ut_pack PARAMS="COPY 1"``: 42,000 cells, 5,524.8 um2
  (worst setup slack +228.7 ps, on the input-to-output path ``ctl_all_cmd`` to
  ``pack_lbuf_chan``); ``make synth CONFIG=chiplet-io UNIT=ut_wr_align PARAMS="SLOT_BASE 14
  SLOTS 2 COPY 1"`` (the latency copy aligner): 24,984 cells, 2,920.8 um2 (its worst slack,
  -519.2 ps, is on the input-to-output path ``seq_wal_plan`` to ``wal_seq_pop``, which the
  unit's SDC gives both port budgets of the top level's environment; in the top level that
  path starts and ends at other units' flops and the top level meets timing). With the
  latency part of the write buffer's copy share (12 macros, 1,225.7 um2 by the tiling rule,
  above) the lane is about 9,671 um2 and 66,984 cells, an upper figure: each part alone
  keeps logic that the top level's constants remove (``u_pack_cl`` has
  ``lbuf_pack_rd_en`` tied high).

Paths of the new parts likely under 300 ps, read in the RTL (not measured; their slack is
the run's to give):

- Rate regulator (``ut_sched_rate``): the refill operand is one subtraction of 42 bits
  after a 16:1 select of the channel's RATE by the refill counter (a flop) and a compare of
  the pre-pay channels with it, into ``op_q``; the pay stage is one add of 42 bits
  (``e_q`` + ``op_q``) with the sign as the saturation select, into ``e_q``; the
  eligibility is a 20-bit compare of the bucket's integer part with the threshold, ORed
  with the busy terms (the write engine's AW grant register, not registered in the
  regulator but a flop of ``ut_sched_wr``), into ``sched_ok_q`` and ``wr_ok_q``. Each is one
  add or compare per stage from flops: at about 1.1 ns for a 32-bit add at the slow
  corner, none should be under 300 ps.
- Group translation (``ut_reg_grp``, in the bank's decode, cycle 0): the addressed group
  (an 8-bit subtraction of the region) and local channel from the synchronized APB
  address, compared with each channel's registered tags (3-bit group, 4-bit local number),
  into the bank's channel select registers: a few cells beyond the existing decode. The
  tags themselves are pairwise compares and a 15-bit count, flop to flop.
- Fill generator (``ut_fill_gen``): the incrementing pattern is 16 parallel 32-bit adds of
  the beat's first word and a constant, then the mode select and the zero mask above the
  count, into the output register ``out_q``. The longer path into it is its enable: the
  copy writer's ready (``wr_cp_ready``, a function of the aligner's flops and the beat's
  channel, through the merge's select register) into ``mrg_fill_ready``, the output
  register's pop and load, which enables 512 data bits and the generator's word and
  beat counter (``gen_word_q`` + 16, ``gen_left_q`` - 1): a fan-out of about 600 flops.
- Latency lane's arbitration register (``u_lbuf.u_slots.cp_rd_en_q``) and the cut-through
  count (``head_wbeats_q``): the latency copy packer's channel (``pack_lbuf_chan``, from its
  issue flops since the registered pop) looks up the channel's head slot and its successor,
  the pops and the drain free select one, and that slot's next written-beat mask (this
  cycle's bank writes, ``wr_done_word``, decoded per slot) gives the leading written beats
  (a serial run over 8 beats), into ``head_wbeats_q``; ``cp_rd_en_q`` adds a zero test of it
  and the head's flags. This is the path of the head registers (the release run's
  ``u_pack_cp.u_outq.rd_ptr_q`` -> ``head`` pairs) with the landing writes in place of the
  ready bit, so it is the most likely of the new paths to be under 300 ps.
- Registered output-queue pop (``ut_pack``): the pop still leaves the output queue in the
  cycle of the sink's ready (the read pointer, 9 entries, selects the head beat; its
  channel gives the sink's ready; the pop moves ``rd_ptr_q`` and the entry valids), and now
  ends in ``pop_q`` of the issue stage instead of going on into the credit check, the read
  decision and the landing buffer's head registers. The copy lanes' sink is now the fill
  merge, whose packer gate (``seq_wr_plan_valid`` and ``seq_fill_head`` of the beat's
  channel, two 16:1 selects of sequencer flops) lies in front of the copy aligner's
  ready, so the pairs from ``u_pack_cp.u_outq.rd_ptr_q`` and ``u_pack_cl.u_outq.rd_ptr_q``
  into the sequencer's plan queues and the aligners' plan counts (the release run's
  121.4 to 212.3 ps pairs) are the ones most likely to lose slack.

The page's rule (a path under 300 ps is pipelined or listed with its reason) is not checked
for this revision: without the run's list no new pair can be named, and no register change
is proposed.

The release: ``SYN_PATH_ROWS=200 make synth CONFIG=chiplet-io NUM_CORES=4`` on revision
``e71e7a5`` (its RTL is that of ``ebfd15c``, the revision ``.ci/run`` passed on: the design
with the timing fixes of the landing-buffer status and the one-hot read grant), 47 minutes
of wall-clock time on a machine with little other work. **WC setup: worst slack +109.8 ps,
total negative slack 0.0 ps, 0 failing endpoints** at 500 MHz before placement; 653,769
cells (653,736 standard cells, 33 macros), area 104,728.0 um2; 2,926 endpoints under
300 ps. The worst path of each distinct pair of start and end under 300 ps of the ``clk``
domain, as the report lists them (slack in ps, logic depth, start -> end):

.. code-block:: text

   109.8    32  u_seq.u_rd_agen.seq_rd_cmd[17]$_SDFFCE_PP0P_/Q -> u_seq.u_rd_agen.ctx_walk_q[77]$_DFFE_PP_/D
   121.4    36  u_pack_cp.u_outq.rd_ptr_q[1]$_DFFE_PN0P_/QN -> u_seq.u_wr_agen.seq_wr_plan[1005]$_DFFE_PP_/D
   134.3    32  u_seq.u_wr_agen.s1_q[373]$_DFFE_PP_/Q -> u_seq.u_wr_agen.ctx_walk_q[751]$_DFFE_PP_/D
   139.6    35  u_pack_cp.u_outq.rd_ptr_q[1]$_DFFE_PN0P_/QN -> u_seq.u_wr_agen.q_plan_q[427]$_DFFE_PP_/D
   148.7    33  u_wr.u_align.u_ctl.hold_valid_q$_DFFE_PN0P_/QN -> u_wr.u_align.u_ctl.plan_cnt_q[6]$_DFFE_PN0P_/D
   154.7    37  u_lbuf.u_slots.u_drain_arb.last_idx_q[9]$_DFF_PN0_/QN -> u_lbuf.u_slots.chead_q[65]$_DFFE_PN0P_/D
   157.1    36  u_pack_cp.u_outq.rd_ptr_q[1]$_DFFE_PN0P_/QN -> u_seq.u_wr_agen.seq_wr_plan_valid[0]$_DFFE_PN0P_/D
   164.5    34  u_lbuf.u_slots.head[58]$_DFF_P_/Q -> u_lbuf.u_slots.u_pool.sched_slots[0]$_DFF_PN0_/D
   172.9    36  u_lbuf.u_slots.u_drain_arb.last_idx_q[9]$_DFF_PN0_/QN -> u_lbuf.u_slots.u_pool.sched_slots[17]$_DFF_PN0_/D
   179.3    36  u_lbuf.u_slots.u_drain_arb.last_idx_q[9]$_DFF_PN0_/QN -> u_lbuf.u_slots.u_pool.held[17]$_DFF_PN0_/D
   181.4    32  u_seq.u_wr_agen.s1_valid_q$_DFF_PN0_/QN -> u_fetch.u_store.u_ram.g_macro.g_row[0].g_col[0].g_m.u_macro/raddr_in[1]
   204.7    35  u_pack_cp.u_outq.rd_ptr_q[1]$_DFFE_PN0P_/QN -> u_wr.u_cp_align.u_ctl.plan_cnt_q[8]$_DFFE_PN0P_/D
   212.3    35  u_pack_cp.u_outq.rd_ptr_q[1]$_DFFE_PN0P_/QN -> u_seq.u_wr_agen.q_valid_q[7]$_DFFE_PN0P_/D
   219.7    25  d_rid[0] -> u_fetch.u_asm.u_dst_extent.s1_pz_q[41]$_DFFE_PP_/D
   219.7    25  d_rid[0] -> u_fetch.u_asm.u_src_extent.s1_pz_q[41]$_DFFE_PP_/D
   221.6    35  u_cpl.g_chan[15].u_chan.pop_q$_DFF_PN0_/QN -> u_cpl.u_xfer_ram.g_macro.g_row[0].g_col[0].g_m.u_macro/raddr_in[0]
   225.3    36  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_seq.u_rd_agen.ctx_walk_q[1018]$_DFFE_PP_/D
   226.7    37  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_sched.u_arb.g_lvl[3].u_wrr.turn_left_q[3]$_DFFE_PN0P_/D
   232.4    36  u_pack_cp.u_outq.rd_ptr_q[1]$_DFFE_PN0P_/QN -> u_lbuf.u_slots.head[49]$_SDFF_PP0_/D
   239.5    36  u_wr.u_btrack.rcnt_q[65]$_DFF_PN0_/QN -> u_wr.u_btrack.hd_end_q[3]$_DFFE_PN0P_/D
   240.0    25  d_rid[0] -> u_fetch.u_asm.u_dst_extent.s1_py_q[41]$_DFFE_PP_/D
   240.0    25  d_rid[0] -> u_fetch.u_asm.u_src_extent.s1_py_q[41]$_DFFE_PP_/D
   242.8    38  u_pack_egr.u_outq.rd_ptr_q[1]$_DFFE_PN0P_/QN -> u_lbuf.u_slots.head[5]$_SDFF_PP0_/D
   247.4    37  u_pack_egr.u_outq.rd_ptr_q[1]$_DFFE_PN0P_/QN -> u_lbuf.u_slots.g_head[0].head_ready_q$_DFF_PN0_/D
   251.2    36  u_wr.u_btrack.rcnt_q[65]$_DFF_PN0_/QN -> u_wr.u_btrack.acc_q[0]$_DFFE_PN0P_/D
   252.8    35  u_cpl.g_chan[15].u_chan.pop_q$_DFF_PN0_/QN -> u_cpl.u_writer.s1_data_q[105]$_DFFE_PP_/D
   255.0    35  u_seq.u_wr_agen.u_arb.last_idx_q[1]$_DFF_PN0_/QN -> u_seq.u_wr_agen.s1_q[319]$_DFFE_PP_/D
   258.9    36  u_pack_cp.u_outq.rd_ptr_q[1]$_DFFE_PN0P_/QN -> u_lbuf.u_slots.g_head[1].head_ready_q$_DFF_PN0_/D
   262.3    35  u_cpl.g_chan[15].u_chan.pop_q$_DFF_PN0_/QN -> u_cpl.u_writer.s1_base_q[15]$_DFFE_PP_/D
   263.7    36  u_wr.u_btrack.rcnt_q[65]$_DFF_PN0_/QN -> u_wr.u_btrack.hd_ans_q[2]$_DFFE_PN0P_/D
   266.1    36  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_sched.u_arb.g_lvl[3].u_wrr.turn_valid_q$_DFFE_PN0P_/D
   280.7    35  u_cpl.g_chan[15].u_chan.pop_q$_DFF_PN0_/QN -> u_cpl.u_writer.s1_attr_q[0]$_DFFE_PP_/D
   280.8    35  u_cpl.g_chan[15].u_chan.pop_q$_DFF_PN0_/QN -> u_cpl.u_writer.cpl_all_err[0]$_DFFE_PP_/D
   285.5    35  u_wr.u_btrack.rcnt_q[65]$_DFF_PN0_/QN -> u_wr.u_btrack.wr_cpl_rsp[0]$_DFFE_PP_/D
   287.7    21  d_rdata[32] -> u_fetch.u_asm.zero_q[7]$_DFFE_PP_/D
   291.7    36  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_seq.u_wr_agen.ctx_walk_q[1695]$_DFFE_PP_/D
   295.4    35  u_cpl.g_chan[15].u_chan.pop_q$_DFF_PN0_/QN -> u_cpl.u_writer.s1_last_q$_DFFE_PP_/D
   296.2    37  u_fetch.u_asm.cmp_ctx[0]$_DFFE_PP_/Q -> u_sched.sched_seq_grant[17]$_DFF_PN0_/D
   299.2    34  u_cpl.g_chan[15].u_chan.pop_q$_DFF_PN0_/QN -> u_cpl.u_writer.burst_left_q[3]$_DFFE_PN0P_/D

Reasons: the pairs that were on the list of ``8f5d8d1`` keep the reasons given in the
tables below (the sequencer's walk adds, the copy packer's output-queue pointer into the
write-side plans and the landing buffer's head, the completion writer's record select, the
fetcher's extent products on the descriptor read data, the scheduler's grant from the
fetcher's compare context); the pairs new since then, the landing-buffer drain pick into
the status and the held counts (154.7 to 179.3 ps, now in the last multiplexer) and the
B tracking's response count (239.5 to 323.2 ps), have no reason written yet. None is
negative; none was pipelined further for this run. link-bringup was not synthesized again
on this revision (its figures below are of ``8f5d8d1``).

The runs before it:

chiplet-io was last measured by ``SYN_PATH_ROWS=200 make synth CONFIG=chiplet-io
NUM_CORES=2`` on the RTL of revision ``7a36fd9``: the design with the copy path and, since
the run before it, the write engine's latency-class AW queue (a third load source of the AW
register), the landing buffer's slot accounting in ``ut_lbuf_pool`` with its status field
``free_lend``, and the read codes of a copy in transfer order (the failing beat of a landing
slot, the failing lane in the copy packer and the copy aligner). ``SYN_PATH_ROWS=200``
lists up to 200 distinct paths instead of 25. link-bringup was not run again: its figures
are those of revision ``8f5d8d1`` (``make synth CONFIG=link-bringup``). The report is
``syn_synth.rpt``. Timing is setup at the slow corner on the synthesized netlist: no
placement, no clock tree, no wire load beyond the pin capacitances.

=================  ===============  ===============  ===============  =====================
Figure             chiplet-io       chiplet-io       link-bringup     Note
                   ``7a36fd9``      ``8f5d8d1``      ``8f5d8d1``
=================  ===============  ===============  ===============  =====================
cells              662,283          655,955          154,715          cells and macros
macros             33               33               0                see below
area               104,693.9 um2    104,393.7 um2    21,201.4 um2     no placement
WNS ``clk`` (WC)   -26.9 ps         +102.8 ps        +345.0 ps        2,000 ps period
TNS ``clk`` (WC)   -1,337.2 ps      0.0 ps           0.0 ps
failing endpoints  102              0                0                setup, slow corner
=================  ===============  ===============  ===============  =====================

The chiplet-io run of ``7a36fd9`` took 57 minutes 39 seconds of wall-clock time on 2 cores
of a shared machine (load 12 to 28 on 8 cores): Yosys 55 minutes 9 seconds (about 26
minutes of it in ABC's mapping), with a peak resident size of 2.59 GB (the flow's log); the
netlist's conversion 39 seconds (1.93 GB); the report about 90 seconds, the peak of the
run, 3.18 GB (OpenROAD with the netlist loaded; ``/usr/bin/time``'s maximum resident size
of the run). The run times and memory of the earlier runs were not recorded.

Run before the copy path (the design with the write side, the same constraints; it was
also made before the address generators shared ``ut_seq_burst`` and ``ut_seq_pkg``):

=================  ===============  ===============
Figure             link-bringup     chiplet-io
=================  ===============  ===============
cells              128,846          539,831
macros             0                25
area               17,841.1 um2     87,123.8 um2
WNS ``clk`` (WC)   +281.4 ps        +118.9 ps
TNS ``clk`` (WC)   0.0 ps           0.0 ps
=================  ===============  ===============

From that run to ``8f5d8d1``, chiplet-io gained 21.5 % cells and 19.8 % area, 8 macros
(the copy share of the write buffer) and lost 16.1 ps of worst slack; link-bringup gained
20.1 % cells, 18.8 % area and 63.6 ps of worst slack, on the same start and end as before
(port ``d_rid`` to the fetcher's ``xm1_q``). Why that path gained was not analysed. From
``8f5d8d1`` to ``7a36fd9``, chiplet-io gained 1.0 % cells and 0.3 % area and lost
129.7 ps of worst slack.

chiplet-io on ``7a36fd9`` does not meet 500 MHz at the slow corner after synthesis: 102
endpoints fail setup, in three pairs of start and end (below, with their causes and the
proposed register stages; the first two are changed in the RTL since, see "Changes after
the run" below, synthesized in the release run above: no failing path). The margins are
figures before
placement: wires, the clock tree and the placement of the RAM macros take part of them.
The page's rule: a path with less than 300 ps of slack is pipelined or listed with its
reason. link-bringup (``8f5d8d1``) has no path under 300 ps.

chiplet-io macros (33), by instance in the synthesized netlist: the landing buffer, 4 banks
of 64 x 512 bits, is 8 fakeram7_64x256 (2 columns per bank); the completion transfer table
is 2 fakeregfile_128x64; the descriptor store, 64 descriptors, is 7 fakeregfile_64x64; the
write buffer has two shares of 64 words of 512 bits, 8 fakeregfile_64x64 each: the ingress
share and, new with the copy path, the copy share. link-bringup has no macro: no RAM of
that configuration is over the 4,096 bits up to which the RAM wrappers keep an array in
flops.

Failing paths, chiplet-io
-------------------------

The three pairs of start and end with negative slack on ``7a36fd9``
(``SYN_PATH_ROWS=200 make synth CONFIG=chiplet-io NUM_CORES=2``). The cause is read from the
RTL along the path's start, end and depth; the path's cells were not traced one by one
past the worst path's listing in the report. The fixes were proposals on ``7a36fd9``; the
first fix of each row is now made in the RTL (below), without a synthesis run of it yet.

==========  =====  ======================================================================
Slack (ps)  Depth  Start -> end; cause; proposed fix
==========  =====  ======================================================================
-26.9       44     ``u_lbuf.u_slots.rdy_q`` -> ``u_lbuf.u_slots.u_pool.sched_slots``
                   (the worst endpoint is a bit of ``free_lend``); new since ``8f5d8d1``.
                   The slots' ready bits give the drain requests (``drain_req``: a
                   draining channel whose consume-list head slot is ready, a look-up by
                   ``chead_q``), the drain arbiter's round-robin pick, the freed slot
                   (``drain_slot``, a look-up by the picked channel) and its charge
                   (``pool_q[drain_slot]``); in ``ut_lbuf_pool`` the charge counts the
                   frees per pool, the next held counts (``held_d``), the free copy slots
                   (size less two held counts), then ``free_lend``, the smaller of three
                   (lent slots left, free copy slots, egress room), into the status
                   register. The same start (through ``u_drain_arb.last_idx_q``) had
                   127.5 ps into the status of ``8f5d8d1``, whose status had no
                   ``free_lend`` and a two-term free copy count. Proposed fix, in
                   ``rtl/lbuf/ut_lbuf_pool.sv``: take the drain free's charge last, that
                   is compute ``status_d`` for each possible charge of the drain free (none
                   or one of the four) from the other frees and the allocation, and select
                   among them with ``{free_valid[2], free_pool[2]}`` in front of
                   ``status_q`` (no change of behaviour); or register the drain free
                   (``drain_do`` and ``pool_q[drain_slot]``) in ``ut_lbuf_slots`` so that
                   the pool counts see it a cycle later (the status then shows a drained
                   slot free one cycle later, and the checker that adds the pools' free
                   counts up to the free list's must allow that cycle).
-15.3       39     ``u_sched.sched_seq_grant`` -> ``u_seq.u_rd_agen.s1_q`` (-15.3 ps) and
                   ``u_seq.u_rd_agen.seq_rd_cmd`` (-5.3 ps); ``seq_rd_valid`` 138.1 ps.
                   The same pairs as ``8f5d8d1``'s 125.6 ps path (and the worst path of
                   the run before it): the grant register's channel number selects the
                   granted channel's read context (16 contexts, descriptor and walk
                   fields), then the burst length (``ut_seq_burst``) and the row and
                   plane adds of stage 1. The sequencer's RTL is the same in both
                   revisions (no change under ``rtl/seq``); why the path lost 140.9 ps was
                   not analysed (the scheduler's grant logic changed, and the flattened
                   netlist is mapped as one). Proposed fix, in ``rtl/sched/ut_sched.sv``
                   and ``rtl/seq/ut_seq_rd_agen.sv``: a one-hot copy of the grant register
                   (``sched_seq_grant`` as one-hot beside the channel number), used by an
                   AND-OR select of the context in the read-side address generator as on
                   the write side, with the one-hot register duplicated per group of
                   context bits to cut its fan-out.
==========  =====  ======================================================================

Changes after the run
~~~~~~~~~~~~~~~~~~~~~

Both fixes keep every cycle of behaviour; the release run at the top of this section
(``e71e7a5``) synthesizes them: +109.8 ps, no failing endpoint.

- Landing-buffer status (``rtl/lbuf/ut_lbuf_pool.sv``): the held counts after the allocation
  and both consumers' pops are computed first; the status (the four counts with their
  order-room caps) is computed from them for each outcome of the drain free (none, or one
  slot of each of the four charges) in parallel, and ``{free_valid[2], free_pool[2]}``
  selects one in the last multiplexer before ``status_q``. The drain pick, the freed slot
  and its charge then pass only that multiplexer. ``ut_lbuf_pool_chk`` compares the status
  with a serial computation from the held counts and the previous cycle's rooms
  (``a_status_serial``); the formal harness's ``a_status`` checks the same against its own
  counts.
- Read grant (``rtl/sched/ut_sched.sv``, ``rtl/pkg/ut_pkg.sv``,
  ``rtl/seq/ut_seq_rd_agen.sv``): the scheduler's grant register holds, beside the channel
  number, the arbiter's one-hot winner (``seq_grant_t.chan_1h``, zero without a grant);
  stage 1 of the read-side address generator selects the granted context, the packet-open
  and context-valid flags, the drain bit, the latency class and the attributes with an
  AND-OR on it, so no decoder or 16:1 multiplexer on the channel number precedes the burst
  length and the row and plane adds. The one-hot register is not duplicated per group of
  context bits (Yosys merges identical flops unless they are kept apart; left for the
  synthesis figures to decide). Asserted equal to the number (``a_grant_chan_1h``, in
  ``ut_sched_chk`` and in the formal harness).

The 102 failing endpoints are all in these three pairs (the report searches every endpoint
under 300 ps, see below; which endpoints they are was not listed one by one).

Paths under 300 ps, chiplet-io (7a36fd9)
----------------------------------------

The report searches every endpoint of ``clk`` with less than 300 ps of slack (12,786 on
``7a36fd9``) and lists the worst path of each distinct pair of start and end among them
(the endpoint's worst path; a pair whose paths are never an endpoint's worst path is not
listed): 69 pairs, grouped below by start and end, with the status against ``8f5d8d1``
(*new*: a pair not in that run's list; otherwise that run's slack). The list was made by
``syn/report.tcl`` as changed in the same commit as this page (until then the report
searched the 5,000 worst endpoints, which on ``7a36fd9`` reached 189.8 ps only), run on the
netlist of the synthesis above (the second ``make synth`` found the synthesis up to date
and ran the report alone). The reasons of the pairs that are not new are those of the
table of ``8f5d8d1`` below; the new pairs were not analysed beyond their start and end and
have no reason yet.

==========  =====  ========================================================  ======================
Slack (ps)  Depth  Start -> end                                              ``8f5d8d1``
==========  =====  ========================================================  ======================
-26.9       44     ``u_lbuf.u_slots.rdy_q`` -> ``u_pool.sched_slots``        new
-15.3       39     ``u_sched.sched_seq_grant`` -> ``u_rd_agen.s1_q``         125.6
-5.3        38     ``u_sched.sched_seq_grant`` -> ``u_rd_agen.seq_rd_cmd``   125.6
3.6         43     ``u_wr_agen.s1_q`` -> ``u_wr_agen.s1_q``                  new
11.0        44     ``u_fetch.u_asm.cmp_ctx`` -> ``u_sched.u_arb`` weighted   173.6 (from
                   round-robin state (``turn_left_q``; ``turn_valid_q``      ``asm_cmp_q``)
                   31.1, ``turn_idx_q`` 113.7, ``turn_holder_q`` and
                   ``last_idx_q`` 178.4)
16.2        34     ``u_rd_agen.seq_rd_cmd`` -> ``u_rd_agen.ctx_walk_q``      new
34.8        41     ``u_wr_agen.seq_wr_plan`` -> ``u_wr_agen.seq_wr_plan``    128.7
38.7        41     ``u_fetch.u_asm.cmp_ctx`` -> ``u_rd_agen.ctx_walk_q``     248.7
41.4        43     ``u_pack_cp.u_outq.rd_ptr_q`` -> the landing buffer's     128.2
                   copy head register (``head_ready_q``; ``head`` 46.9,
                   ``head_slot_q`` 113.0)
43.2        40     ``u_fetch.u_asm.cmp_ctx`` -> ``u_wr_agen.ctx_walk_q``     248.7
49.5        36     ``u_wr_agen.s1_q`` -> ``u_wr_agen.ctx_walk_q``            204.1
52.4        43     ``u_fetch.u_asm.cmp_ctx`` -> ``u_sched.sched_seq_grant``  173.6 (from
                                                                             ``asm_cmp_q``)
56.6        40     ``u_fetch.u_asm.cmp_ctx`` -> ``u_wr_agen.nxt_q``          248.7
67.2        37     ``u_fetch.u_asm.u_bytes.s2_lh_q`` ->                      262.2 (from
                   ``u_fetch.u_asm.bytes_q``                                 ``s2_ll_q``)
68.3        41     ``u_pack_cp.u_outq.rd_ptr_q`` ->                          121.5
                   ``u_wr.u_cp_align.u_ctl.plan_cnt_q``
73.5        39     ``u_wr_agen.seq_wr_plan`` -> ``u_wr_agen.q_plan_q``       128.7
81.3        40     ``u_wr_agen.seq_wr_plan`` ->                              102.8
                   ``u_wr.u_align.u_ctl.plan_cnt_q``
81.4        41     ``u_pack_egr.u_outq.rd_ptr_q`` -> ``u_pool.sched_slots``  new
87.9        32     ``u_wr_agen.s1_valid_q`` -> descriptor store RAM read     168.8
                   address (``u_fetch.u_store.u_ram``)
103.0       40     ``u_wr_agen.seq_wr_plan`` ->                              128.7
                   ``u_wr_agen.seq_wr_plan_valid``
108.6       39     ``u_regs.u_bank.batch_timeout_q`` -> completion transfer  new (153.9 from
                   table RAM read address (``u_cpl.u_xfer_ram``)             ``u_cpl.g_chan.pop_q``)
115.0       39     ``u_wr_agen.seq_wr_plan`` -> ``u_wr_agen.q_valid_q``      128.7
121.4       36     ``u_fetch.u_asm.u_bytes.s2_lh_q`` ->                      new
                   ``u_fetch.u_asm.over_q``
132.7       28     ``u_fetch.u_store.byp_valid_q`` -> ``u_fetch.u_store``    new
                   ``cnt_cq``
138.1       36     ``u_sched.sched_seq_grant`` ->                            125.6
                   ``u_rd_agen.seq_rd_valid``
150.8       39     ``u_fetch.u_asm.asm_cmp_q`` -> ``u_fetch.u_walk`` fetch   new
                   grant registers (``gnt_slot_q``; ``gnt_base_q`` 186.9,
                   ``gnt_n_q`` 187.6)
154.4       38     ``u_pack_egr.u_outq.rd_ptr_q`` ->                         243.4
                   ``u_lbuf.u_slots.head``
189.8       37     ``u_fetch.u_asm.cmp_ctx`` -> ``u_rd_agen.ctx_desc_q``     new
196.7       39     ``u_wr.u_btrack.rcnt_q`` -> ``u_wr.u_btrack`` retire      231.5
                   heads (``hd_ans_q``; ``hd_end_q`` 200.9, ``rnext_q``
                   246.2, ``acc_q`` 260.1)
208.6       26     port ``d_rid`` -> ``u_fetch.u_asm`` extent checks, stage  252.8
                   1 (``s1_py_q``; ``s1_pz_q`` 217.3)
213.4       40     ``u_regs.u_bank.batch_timeout_q`` -> ``u_cpl.u_writer``   new (153.9 from
                   select stage (``burst_chan_q``; ``burst_left_q`` 217.9,   ``u_cpl.g_chan.pop_q``)
                   ``s1_data_q`` 223.8, ``cpl_all_err_valid`` 230.2,
                   ``cpl_all_err`` 241.9, ``s1_base_q`` 245.9, ``s1_irq_q``
                   255.4, ``s1_attr_q`` 256.4, ``burst_q`` 286.0) and
                   ``u_cpl.land_chan_q`` 266.6
217.5       35     ``u_fetch.u_asm.cmp_ctx`` -> ``u_wr_agen.ctx_desc_q``     new
219.8       40     ``u_fetch.u_asm.cmp_ctx`` ->                              new
                   ``u_sched.u_arb.u_lat_arb.last_idx_q``
230.2       35     ``u_fetch.u_asm.cmp_ctx`` -> ``seq_cpl_xfer``             new
231.1       36     ``u_regs.u_bank.rec_bytes_s1`` -> the channels'           new
                   ``cnt_bytes_lo_q`` (``bytes_carry_s2`` 270.9)
246.5       38     ``u_fetch.u_asm.u_bytes.s1_yz_q`` -> ``u_bytes.s2_hh_q``  new
                   (``s2_lh_q`` 270.5, ``s2_hl_q`` 287.3)
262.0       40     ``u_cpl.u_coal.u_trk.rd_ptr_q`` -> ``u_cpl.u_coal``       new
                   timers (``tmr_q``)
272.8       31     ``u_fetch.u_store.byp_valid_q`` ->                        new
                   ``u_wr_agen.ctx_walk_q`` (``u_fetch.u_store`` ``eop_cq``
                   276.5, ``u_wr_agen.ctx_desc_q`` 283.5)
273.1       35     ``u_wr_agen.seq_wr_plan`` -> ``u_wr.u_align.u_ctl``       new
                   current plan (``cur_last_q``; ``cur_end_q`` 276.9,
                   ``cur_q`` 277.0)
==========  =====  ========================================================  ======================

In this list ``u_rd_agen`` and ``u_wr_agen`` are ``u_seq.u_rd_agen`` and
``u_seq.u_wr_agen``, and ``u_pool`` is ``u_lbuf.u_slots.u_pool``. Against ``8f5d8d1`` every
pair that is in both lists lost slack, 21.5 to 210.0 ps, also in units whose RTL is the
same in both revisions (the sequencer and the descriptor fetcher: the write side's stage 2,
204.1 to 49.5 ps; the descriptor store's RAM address, 168.8 to 87.9 ps; the fetcher's offer
into the contexts, 248.7 to 38.7 ps). The flow's settings and the SDC are the same in both
revisions; why these paths lost slack was not analysed.

One new pair was read in the RTL: ``u_wr_agen.s1_q`` -> ``u_wr_agen.s1_q`` (+3.6 ps) is
stage 1's own channel (``s1_hold``, from ``s1_q.chan``) masking the round-robin requests
(``arb_req``), then the pick, the one-hot select of the context, ``ut_seq_burst`` and the
row and plane adds into ``s1_q``: the path of ``8f5d8d1``'s ``u_wr_agen.u_arb.last_idx_q``
-> ``u_wr_agen.s1_q`` (212.7 ps), started one step earlier. Listed, not pipelined.

Paths under 300 ps, chiplet-io (8f5d8d1)
----------------------------------------

The 48 distinct paths of ``clk`` with less than 300 ps of slack
(``SYN_PATH_ROWS=200 make synth CONFIG=chiplet-io``), grouped by start and end. Depth is the
worst of the group. The report takes one path per endpoint, the endpoint's worst, and lists
the worst of these for each distinct pair of start and end; its endpoint search reached
339.0 ps on ``clk``, so every endpoint under 300 ps is in it. A pair whose paths are never
an endpoint's worst path is not listed. Every group below is listed, none is pipelined;
what would shorten a path is a proposal, not made.

==========  =====  =====  ======================================================================
Worst (ps)  Paths  Depth  Start -> end, what the path crosses; status
==========  =====  =====  ======================================================================
102.8       1      36     ``u_seq.u_wr_agen.seq_wr_plan`` -> ``u_wr.u_align.u_ctl.plan_cnt_q``:
                          the plan-queue heads of the 16 channels (flops of the write-side
                          address generator), each head's span added (lane offset + bytes -
                          1) and selected by the beat's channel in the ingress aligner's
                          control stage, then the placement of the beat's bytes into the
                          plan count. The same pair had 121.5 ps in the previous run. Would
                          shorten it: the open packet's plan head registered in the aligner.
                          Listed.
121.5       5      38     ``u_pack_cp.u_outq.rd_ptr_q`` -> the write-side address generator's
                          plan queues (``u_seq.u_wr_agen``: ``q_plan_q``, ``q_valid_q`` and
                          the heads ``seq_wr_plan``, ``seq_wr_plan_valid``) and
                          ``u_wr.u_cp_align.u_ctl.plan_cnt_q``; new with the copy path. The
                          copy packer's output-queue read pointer selects the head beat
                          (channel, byte count); the copy aligner's ready (its flops and that
                          channel) and the beat's placement against the channel's plan give
                          the plan pop, which shifts the channel's plan queue in the
                          sequencer; the same placement loads the copy aligner's plan count.
                          Three units: packer, write engine, sequencer. Would shorten it: the
                          output queue's head beat in a register of its own. Listed.
125.6       3      37     ``u_sched.sched_seq_grant`` -> ``u_seq.u_rd_agen`` stage-1 registers
                          (``s1_q``, ``seq_rd_cmd``, ``seq_rd_valid``): the grant register's
                          channel number selects the granted channel's read context (16
                          contexts, descriptor and walk fields), then the burst length
                          (``ut_seq_burst``) and the row and plane adds of stage 1. The same
                          pair was the previous run's worst path, 118.9 ps. Would shorten it:
                          a one-hot grant with an AND-OR select (as on the write side),
                          duplicated per group of context bits. Listed.
127.5       1      35     ``u_lbuf.u_slots.u_drain_arb.last_idx_q`` ->
                          ``u_lbuf.u_slots.sched_slots``: the drain free's round-robin pick
                          (the draining channel whose ready head slot is freed) selects that
                          slot's pool charge; with the pops of the two consumers it gives the
                          held and free counts of the three pools, capped by the packet
                          orders' room and registered for the scheduler. Three pools and two
                          consumers come with the copy path. Listed.
128.2       4      41     ``u_pack_cp.u_outq.rd_ptr_q`` -> the landing buffer's copy head
                          register (``u_lbuf.u_slots``: ``g_head[1].head_ready_q``, ``head``,
                          ``head_slot_q``) and the consume-list successors ``cnext_q``; new
                          with the copy path. The output queue's head beat (its channel)
                          through the copy aligner's ready into the packer's output-queue
                          pop, the issue stage's credit check (the pop frees an entry in the
                          same cycle), the read and pop decision and the packer's
                          next-channel select (``pack_lbuf_chan``) into the head register's
                          look-up; the pop also decides whether this cycle's allocation
                          links behind the channel's tail (``cnext_q``). Packer, write engine,
                          packer, landing buffer. Would shorten it: the credit check from
                          flops alone (no same-cycle pop), with one more output-queue entry.
                          Listed.
128.7       4      35     ``u_seq.u_wr_agen.seq_wr_plan`` -> ``u_seq.u_wr_agen`` plan queues
                          (``seq_wr_plan``, ``q_plan_q``, ``seq_wr_plan_valid``,
                          ``q_valid_q``): the plan-head select and byte placement of the
                          102.8 ps path, then the ingress aligner's plan pop (ORed with the
                          copy aligner's into ``wr_seq_plan_pop``) into the shift of the
                          channel's plan queue. Listed.
153.9       10     37     ``u_cpl.g_chan.pop_q`` -> completion transfer table RAM read address
                          (``u_cpl.u_xfer_ram``) and the select-stage registers of
                          ``u_cpl.u_writer`` (``s1_*``, ``burst_*``, ``cpl_all_err``,
                          ``cpl_all_err_valid``): each channel's registered record counts less
                          the previous cycle's pop, the batch minimums and the batch request,
                          into the round-robin record select; the selected channel drives
                          the RAM refill address of its head entries and the select stage.
                          This is the record select of the 3-cycle completion budget (Latency
                          budgets). This group had 156.7 ps in the previous run. Would
                          shorten it: a cycle of that budget. Listed.
168.8       1      34     ``u_seq.u_wr_agen.s1_valid_q`` -> descriptor store RAM read address
                          (``u_fetch.u_store.u_ram``): an S2MM channel's write context free
                          (also while its last plan is in stage 2) into the sequencer's ready
                          to the fetcher, the store's round-robin selection and its RAM
                          address. The same pair had 154.1 ps in the previous run. Would
                          shorten it: a registered ready. Listed.
173.6       4      36     ``u_fetch.u_asm.asm_cmp_q`` -> ``u_sched`` grant register and
                          weighted round-robin state (``sched_seq_grant``, ``u_arb``:
                          ``turn_left_q``, ``turn_valid_q``, ``turn_idx_q``): the fetcher's
                          registered offer through the sequencer's acceptance and pending
                          bypass (``seq_sched_pending``), the scheduler's resource AND, the
                          arbiters and the level select; the fetcher register with bypass and
                          the grant register of the 4-cycle budget from the last descriptor
                          beat to the data AR (Latency budgets). Registering it costs a cycle
                          of that budget. The same pair had 125.3 ps in the previous run.
                          Listed.
204.1       1      30     ``u_seq.u_wr_agen.s1_q`` -> ``u_seq.u_wr_agen.ctx_walk_q``: stage 2
                          of the write side, the one 48-bit add of the next byte address and
                          the select among it and the row and plane bases of stage 1
                          (``seq_walk_step``), written into the channel's context. Listed.
212.7       1      34     ``u_seq.u_wr_agen.u_arb.last_idx_q`` -> ``u_seq.u_wr_agen.s1_q``:
                          stage 1 of the write side, the round-robin pick over the channels,
                          the one-hot grant's AND-OR select of the context, the burst length
                          (``ut_seq_burst``: 4 KB, write-burst-limit and row-end bounds in
                          parallel, then a select) and the row and plane adds. Listed.
231.5       4      35     ``u_wr.u_btrack.rcnt_q`` -> ``u_wr.u_btrack`` retire heads
                          (``hd_end_q``, ``hd_ans_q``, ``rnext_q``, ``acc_q``): the channels'
                          retire counts into the round-robin pick of the later retire (an
                          entry answered behind an older one, or a null entry), then the
                          picked entry's successor, flags and first failing code into the
                          channel's retire-head registers. Listed.
243.4       1      35     ``u_pack_egr.u_outq.rd_ptr_q`` -> ``u_lbuf.u_slots.head`` (the egress
                          consumer's head register): as the copy packer's path above, with
                          the egress port's ready in place of the copy aligner's. The
                          previous run's path from this start into the head
                          (``head_ready_q``) had 277.1 ps. Listed.
248.7       3      37     ``u_fetch.u_asm.cmp_ctx`` -> ``u_seq.u_wr_agen.ctx_walk_q``,
                          ``u_seq.u_rd_agen.ctx_walk_q`` and the write side's next entry
                          ``u_seq.u_wr_agen.nxt_q``: the offer's context number selects its
                          assembly registers; the acceptance and the one add of the load
                          (next plane base, address + Z_STRIDE, ``seq_walk_load``) into the
                          contexts or the next entry. Listed.
252.8       4      23     port ``d_rid`` -> ``u_fetch.u_asm`` extent checks, stage 1
                          (``u_src_extent``, ``u_dst_extent``: ``s1_py_q``, ``s1_pz_q``): an
                          input port with 30 % of the period taken by its input delay; the
                          beat's ID selects its assembly context for stage 1's radix-4 Booth
                          partial products of (Y-1) x Y_STRIDE and (Z-1) x Z_STRIDE, reduced
                          to carry-save form. A register stage at
                          the port would cost a cycle of the 4-cycle budget. Listed.
262.2       1      35     ``u_fetch.u_asm.u_bytes.s2_ll_q`` -> ``u_fetch.u_asm.bytes_q``: stage 3
                          of the byte count X_LEN x Y_COUNT x Z_COUNT, the four shifted
                          products reduced to carry-save form, one 48-bit add and the
                          overflow test, saturated into the context's byte-count register.
                          Listed.
==========  =====  =====  ======================================================================

Paths under 300 ps, link-bringup
--------------------------------

No path of ``clk`` has less than 300 ps (``make synth CONFIG=link-bringup``). The worst
distinct paths:

==========  =====  ======================================  ======================================
Slack (ps)  Depth  Start                                   End
==========  =====  ======================================  ======================================
345.0       25     port ``d_rid``                          ``u_fetch.u_asm.xm1_q``
348.4       25     port ``d_rid``                          ``u_fetch.u_asm.zero_q``
495.3       30     ``u_fetch.u_asm.u_bytes.s1_yz_q``       ``u_fetch.u_asm.u_bytes.s2_lh_q``
497.2       30     ``u_fetch.u_asm.bin_z_q``               ``u_fetch.u_asm.u_bytes.s1_yz_q``
503.9       19     port ``d_rid``                          ``u_fetch.u_asm.u_*_extent.s1_pz_q``
508.0       21     port ``d_rid``                          ``u_fetch.u_asm.u_*_extent.s1_py_q``
514.9       34     ``u_pack_egr.u_outq.rd_ptr_q``          ``u_lbuf.u_slots.g_head.head_ready_q``
523.1       24     ``u_seq.u_wr_agen.s1_q``                ``u_seq.u_wr_agen.ctx_walk_q``
527.5       31     ``u_pack_cp.u_outq.rd_ptr_q``           ``u_lbuf.u_slots.g_head.head_ready_q``
==========  =====  ======================================  ======================================

The two worst are the fetcher's per-context registers behind the descriptor port's R: the
beat's ID selects its assembly context, and X_LEN - 1 and the zero-length flag are computed
from the read data, with 30 % of the period taken by the input delay. Then come the byte
count's product stages, stage 1 of the extent checks (source and destination,
``u_*_extent``), the two packers' next-channel paths into the landing buffer's head
registers and the write side's stage 2, as in chiplet-io.

Gate-level and X-start
----------------------

Two checks run on the synthesized link-bringup netlist, the configuration that the layout
sign-off takes. Both build the netlist themselves, as ``make synth CONFIG=link-bringup``
does (the Yosys step of the flow, ``1_2_yosys.v``, no layout), in
``build/gate/syn/link-bringup`` whenever a file of ``rtl/``, the flow settings or the SDC is
newer than it; the revision it was made from is written beside it (``netlist.rev``). The
netlist is never committed. A missing tool, cell model or netlist, a build error, a
time-out or a run without its PASS line fails the target.

.. code-block:: sh

   make xstart   # the netlist from X in Icarus Verilog
   make gate     # top-level tests on the netlist in Verilator (GATE_TEST, GATE_SEED)

Cell models: the Verilog models that the flow ships for the asap7 RVT cells,
``$FLOW_HOME/platforms/asap7/verilog/stdcell/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_201020.v``
and ``asap7sc7p5t_SEQ_RVT_TT_220101.v``, unchanged. They are the typical-corner files; the
netlist is mapped to the slow-corner Liberty views of the same cells, whose functions are the
same. The flow's ``dff.v`` (a plain replacement of three DFFHQN cells) and ``empty.v`` are not
used: the netlist has no DFFHQN cell. On revision ``10eeed5`` its flops are 26,354
``DFFHQx4`` (no reset) and 3,511 ``DFFASRHQNx1`` (asynchronous reset and set), among 179,291
cells; no latch, no clock gate, no macro (on ``96754e5``: 22,523 and 2,623 among 154,715).

How the models behave in the two simulators, as found on this netlist and on a small probe of
the two flop cells in both simulators (reset, a 1 and a 0 clocked in, and a chain of two of
each cell):

- Combinational cells are gate primitives (``and``, ``or``, ``not``, ``buf``) with a
  ``specify`` block of zero path delays. Flops are user-defined primitives (UDP tables,
  ``altos_dff``, ``altos_dff_sr_0`` and their error-detection companions), clocked from
  copies of the pins that ``$setuphold`` produces (``delayed_CLK``, ``delayed_D``).
- Verilator 5.052 takes the UDP tables, ignores the ``specify`` blocks (``SPECIFYIGN``,
  waived in the gate build only) and connects the delayed copies to their pins, but orders
  the UDP flops wrongly in zero-delay simulation: on the probe, in a chain of two
  ``DFFASRHQNx1`` (the structure of the reset synchronizers) the second flop took the first
  one's new output at the same clock edge, where Icarus Verilog shifted correctly. On the
  netlist, ``mixed3_random`` with the flow's flop models failed at once: the APB port never
  answered (PREADY low for more than 64 pclk cycles, 20 errors within 456 core cycles). The
  gate build for Verilator therefore replaces the two sequential cells of the netlist with
  models of its own, ``dv/gate/cells/DFFHQx4_ASAP7_75t_R.sv`` and
  ``dv/gate/cells/DFFASRHQNx1_ASAP7_75t_R.sv`` (``always_ff`` blocks with the function of the
  flow's tables for 0 and 1; one difference, which the netlist cannot show as it ties SETN
  high, is in the second file's header), as the flow does for its own Verilator runs with
  ``dff.v``; every combinational cell is the flow's model. ``scripts/gate.py`` fails when the
  netlist uses a sequential cell that has no such model. Verilator is a two-state simulator:
  X does not exist there, and the build starts every flop at a random value
  (``--x-initial unique``, ``+verilator+rand+reset+2``) as the RTL tests do.
- Icarus Verilog 13, without ``-gspecify``, ignores the ``specify`` blocks and timing checks
  and makes the delayed signals copies of the originals; it prints "sorry: ifnone with an
  edge-sensitive path is not supported" three times for the path list of ``DFFASRHQNx1``,
  which has no effect without timing. With ``-gspecify`` it stops on the same lines, so the
  gate checks compile without it. The UDP tables propagate X: a flop is X until its reset
  or a clock edge with a known D.
- Both runs are zero-delay functional simulations: no path delay, no timing check, no clock
  tree (the netlist has none before layout). Timing is the static timing analysis' (above).

What runs where: the top-level bench's classes use clocking blocks and virtual interfaces,
which Icarus Verilog 13 does not parse (a syntax error at the first clocking block of
``ut_sys_if``), so the top-level test runs in Verilator, with the flow's combinational cell
models and the two flop models above. The start from X runs in Icarus Verilog, the only one of
the two with X, with every cell model of the flow unchanged, flops included.

Start from X (``make xstart``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/gate/tb_xstart.sv`` instances the netlist and initializes nothing (no random initial
state: every flop starts at X). The engine's inputs are valids 0 and readys 1; data, IDs,
responses, TLAST, TKEEP, TDEST and the APB address and data while no access is open stay X
for the whole run. Sequence: both clocks run with both resets high for 4 core cycles; then the
reset sequence of :doc:`integration` (resets asserted together, asynchronously; 16 core cycles;
``presetn`` released, ``rst_n`` 3 core cycles later, each synchronized inside by two flops of
its clock); 200 idle core cycles; APB reads of ID, channel 0 STATUS and an unmapped offset.
Checked, each failing the run:

- before the reset, at least one checked output is X (so the run did start from X);
- from the first falling ``clk`` edge after the reset assertion to the end, at every falling
  edge of ``clk`` and of ``pclk``, each of the 17 control output bits of link-bringup is 0 or
  1: ``d_awvalid``, ``d_wvalid``, ``d_bready``, ``d_arvalid``, ``d_rready``, ``m_awvalid``,
  ``m_wvalid``, ``m_bready``, ``m_arvalid``, ``m_rready``, ``eg_tvalid``, ``in_tready``,
  ``pready``, ``pslverr``, ``irq`` and the group lines ``irq_grp[1:0]`` (15 and
  ``NUM_GROUPS``; the run of ``96754e5`` below predates ``irq_grp`` and checked the 15);
- each APB read ends with PREADY within 64 pclk cycles and returns the register map's value
  and PSLVERR (ID ``0x5554_444D`` and 0, STATUS ``0x0000_0008`` (STOPPED) and 0, offset
  ``0x2000`` 0 and 1).

The other 504 output bits (addresses, IDs, burst fields, data, strobes, WLAST and TLAST,
TID, PRDATA outside a read) are counted and printed, not checked: they come from datapath
registers without reset, which the coding standard allows.

Gate-level test (``make gate``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The top-level bench runs unchanged: ``dv/tb/tb_top.sv``, the agents, the reference model,
the scoreboards and the bound port checkers of ``dv/dv.f``, with the tests given by
``GATE_TEST`` (default ``mixed3_random``: MM2S, S2MM and copies on both channels in three
rounds, with stalls, reordering and jitter; every egress byte, destination byte and record
checked against the reference model, the copies also against the bench's own computation)
on seed ``GATE_SEED`` (default 1). ``GATE_TEST`` takes one test name or several, separated by
spaces (in quotes) or commas; the netlist is built once and each test runs on it in turn,
every one of them even after one fails, and the target fails unless each prints its PASS
line, for example:

.. code-block:: sh

   make gate GATE_TEST="mixed3_random lat_class_both"

``lat_class_both`` (the latency class while the other channel saturates both directions)
and ``perf_copy_stall`` (copies while the egress sink stalls) can run on the netlist: they
take every cycle they measure from the top-level ports (data-port AR, R, AW, W and B, the
descriptor port, the stream handshakes). The landing-buffer status that their RTL runs
also read by name (``lbuf_sched_slots``, ``rd_sched_room``, ``rd_sched_held``: part of the
saturation verdict of ``lat_class_both`` and a second check of the full egress pool in
``perf_copy_stall``) is not read in the gate build, which defines ``UT_GATE_NETLIST``: there
the port figures alone decide, and the log says so. In link-bringup, the configuration of
the netlist, ``lat_class_both`` enforces none of its latency targets (they are chiplet-io's;
it logs them) and checks the traffic with the model and the scoreboards.

The netlist's top module is renamed ``ut_dma_top_netlist`` in the build's copy of the
netlist (nothing else changes), and ``dv/gate/ut_dma_top.sv`` stands in under the RTL top
level's name and ports. It gives the bench the top-level nets it reads by name:
``core_rst_n`` and ``apb_rst_n`` (the bound port checkers' resets) are the netlist's nets of
those names; the doorbell strobe that ``tb_top`` watches is the output of the netlist's flop
of that register. ``lbuf_sched_slots``, ``rd_sched_room`` and ``rd_sched_held`` have no net
of their name in the netlist (Yosys keeps the registers' names on the flops, not on the
nets); they are X in the stand-in and unread in the gate build. The unit checkers
(``rtl/ut_dma_chk.f``) are bound to units that the flattened netlist does not have and are
not in the gate build. ``drain_fetch_race`` reads the channel control's drain command by name
(``ctl_all_cmd``), which the netlist does not have: in the gate build it compiles without that
read and fails at once as not runnable there. In the gate build the status figures that
``lat_class_both`` prints beside each sample (``free_bulk``, ``free_copy``, ``free_lat``,
``rd_sched_room``, entries held) are not read from the design (the line says ``status read
0``): only the port figures of those lines are the netlist's.

Results
~~~~~~~

Recorded run, netlist of revision ``10eeed5`` (the latency-class copy lane, the rate
regulators, the channel groups with the output ``irq_grp`` and the fill descriptors), on a
machine shared with other builds (load average 4 to 13 on 8 cores), so the times are upper
figures. ``make gate BUILD=build/gate GATE_JOBS=2 GATE_TEST="mixed3_random lat_class_both"``,
then ``make xstart BUILD=build/gate`` on the same netlist:

==================  ======================================================================
Step                Result
==================  ======================================================================
netlist             ``make synth CONFIG=link-bringup NUM_CORES=2``, as the targets run it:
                    179,291 cells, 29,865 of them flops (26,354 ``DFFHQx4``, 3,511
                    ``DFFASRHQNx1``), no macro, area 24,838.6 um2; WC setup worst slack
                    +315.9 ps, 0 failing endpoints (the report of the same step); about
                    13 minutes, 11.6 of them in ABC
``make xstart``     PASS, with ``irq_grp[1:0]`` among the 17 checked outputs. Before reset 13
                    of the 17 are X (``d_rready``, ``d_bready``, ``m_rready`` and
                    ``m_bready`` are already 1; both ``irq_grp`` bits are X). From the reset
                    assertion to the end: 425 samples of the 17 outputs, no X or Z. APB
                    reads: ID ``0x5554_444D``, STATUS ``0x0000_0008``, the unmapped offset 0
                    with PSLVERR 1. At the end 409 of the 504 other output bits are X (not
                    checked). Icarus compile 29 s, run 54 s
``make gate``       The first build stopped in Verilator: ``drain_fetch_race`` read
                    ``tb_top.u_dut.ctl_all_cmd``, which the stand-in of the netlist does not
                    have (no test ran). With that read left out of the gate build (above),
                    build 1,535 s: Verilator 1,408 s, C++ 127 s at ``-O0``, Verilator at
                    1.8 GB resident while it ran (peak not measured).
                    Both tests PASS on seed 1:
``mixed3_random``   PASS: the report lines of the last round are those of the run of
                    ``96754e5`` below (56 data-port read bursts, 62 write bursts, 34 egress
                    beats, 40 ingress beats, 16 copy descriptors, 382 destination and 400
                    guard bytes right); every check of the model, the scoreboards and the
                    port checkers passed. About 14,500 core cycles in 30 s. The RTL run of
                    this revision was not repeated for a cycle-by-cycle comparison
``lat_class_both``  PASS (link-bringup logs the latency targets, as on the RTL): descriptor's
                    last beat to data AR worst 4 cycles over 60 samples, 0 saturated (the one
                    other channel does not saturate both directions); first sample after the
                    join 4 cycles; latency-class copy, last R beat to AWVALID 12 to 15 cycles,
                    worst 15 over 24 samples, 0 saturated (target 16; the link-bringup RTL
                    figure of the test plan is the same, worst 15 over 24); latency-class
                    S2MM packet, TLAST handshake to AWVALID 6 cycles in each of 8 samples
                    (target 8); the latency-class AW is handshake 2 after AWREADY rose, 6
                    bulk AWs after it. 237 copy descriptors, 14,217 destination and 3,792
                    guard bytes checked, 0 wrong; 582 ingress data writes matched the model.
                    About 46,500 core cycles in 101 s
==================  ======================================================================

Not run on this netlist: the further tests and seeds of the earlier run below
(``mixed3_random`` seeds 2 and 3, ``mixed_random``, ``mm2s_reset_traffic``,
``perf_doorbell``, ``req_sink_stall_cp``), ``perf_copy_stall``, the planted netlist fault and
the bench copy without the reset assertion.

Earlier run (history), netlist of revision ``96754e5``, on a machine shared with other builds
and layout runs (load average 14 to 24 on 8 cores), so the times are upper figures:

==================  ======================================================================
Step                Result
==================  ======================================================================
netlist             ``make synth CONFIG=link-bringup BUILD=build/gate NUM_CORES=2``, the
                    command the targets run: 154,715 cells, 25,146 of them flops; about
                    6 minutes
``make xstart``     PASS. Before reset 11 of the 15 checked outputs are X (``d_rready``,
                    ``d_bready``, ``m_rready`` and ``m_bready`` are already 1). From the
                    reset assertion to the end (about 355 core cycles): 425 samples of the
                    15 outputs, no X or Z. APB reads: ID ``0x5554_444D``, STATUS
                    ``0x0000_0008``, the unmapped offset 0 with PSLVERR 1. At the end 409
                    of the 504 other output bits are X (not checked). 65 s (Icarus compile
                    19 s, run 45 s), 151 s at the highest load seen
``make gate``       PASS ``mixed3_random``, seed 1: the same traffic to the cycle as the RTL
                    run of the same test and seed (the same report lines: 56 data-port read
                    bursts, 62 write bursts, 34 egress beats and 40 ingress beats in the last
                    round, 16 copy descriptors, 382 destination and 400 guard bytes right),
                    every check of the model, the scoreboards and the port checkers passed.
                    About 14,500 core cycles in 13 s. Build 1,483 s: Verilator 1,227 s,
                    C++ 256 s at ``-O0`` (``scripts/gate.py --cflags``), 2.7 GB peak
==================  ======================================================================

Further runs on that gate build (the binary that ``make gate`` built, run by hand with
the arguments ``scripts/gate.py`` gives it), all PASS: ``mixed3_random`` seeds 2 and 3,
``mixed_random`` seed 1, ``mm2s_reset_traffic`` seed 1 (core reset under traffic),
``perf_doorbell`` seed 1 (doorbell strobe to descriptor AR 3 cycles, read from the netlist's
flop of the strobe) and ``req_sink_stall_cp`` seed 1, 5 s to 31 s each.

A deliberate test bug, planted in a copy of the netlist (not in the design): the flop of
``m_wdata[5]`` takes the D input of ``m_wdata[6]``'s flop. ``scripts/gate.py sim`` on that copy
fails ``mixed3_random`` seed 1 as it must, at the memory scoreboard (the first write of
channel 1: byte 4 is ``0x1d``, expected ``0x3d``; 20 errors).

The gate-level target misses the few minutes that a make target should take: nearly all of
its 25 minutes are the Verilator build of the netlist (on ``10eeed5``, 179,291 cells: 23
minutes of Verilator and 2 of C++; on ``96754e5``, 155,000 cells: the front end alone took
20 minutes, and ``--lint-only`` alone did not end within 10); the tests run in 30 s
(``mixed3_random``) and 101 s (``lat_class_both``). The build with the flow's UDP flop models
in Verilator (before ``dv/gate/cells``, on ``96754e5``) took 28 minutes of front end and about
40 minutes of C++ at ``-O1``, and its run failed as described above.

Not covered by these two checks: timing of any kind (zero delay, no SDF, no timing
checks); the netlist after layout; X in the top-level test (Verilator is two-state: a flop
without reset that the design reads before writing it shows no X there, and the start from
X, which would show it, is idle apart from three APB reads); in the start from X, resets
other than both together with ``presetn`` released first; the other tests and seeds of the
suite on the netlist.

Layout (make pnr)
-----------------

link-bringup, the smallest configuration, synthesizes to 154,715 cells as a whole (above),
past the 40,000 cells up to which the top level is laid out whole, so it is laid out unit
by unit: each layout unit is synthesized and laid out as its own top, all with the one
link-bringup setting file (``syn/link-bringup/config.mk``) and the one SDC
(``syn/ut_dma_top.sdc``), whose port delays come from one port budget table
(``syn/link-bringup/port_budgets.tcl``, below). From the repository root:

.. code-block:: sh

   make pnr-budgets                 # the port budget table, from the synthesized top level
   make pnr UNIT=<unit>             # layout of one unit and its report
   make -k pnr                      # every unit of the list, one after another
   python3 scripts/pnr_table.py     # the two tables below, from the units' reports

``make pnr`` runs the flow through floorplan, placement, clock tree, global and detailed
routing, fill and the final extraction, then ``syn/report.tcl`` on the final layout: setup,
hold, recovery and removal at the slow (WC) and fast (BC) corners with the extracted
parasitics and propagated clocks (setup and hold on data checks, recovery and removal on
lines of their own), the constraint checks of the section above, the router's DRC count and
whether every net is routed. It fails on a negative slack of any of the four, a failed
constraint check, a DRC violation, an unrouted net, or a missing DRC report. The report is
``build/syn/link-bringup-<unit>/reports/asap7/<unit>/base/syn_route.rpt``; the run folder
also gets ``revision.txt``, the commit at the start of ``make pnr`` (with ``+`` when
``rtl/`` or ``syn/`` differed from it; a later ``make pnr`` in the same folder rewrites it,
whether or not the flow reruns). ``scripts/pnr_table.py`` reads these reports
(and the flow's synthesis statistics and step logs) into the tables below; a missing report,
a missing section or an unparsed line makes it fail.

Unit list. ``SYN_LAYOUT`` in ``syn/syn.mk`` names each layout unit and its instance in
``ut_dma_top``; a unit's name is the flow's run name (module and parameters), so the copy
packer, ``ut_pack`` with ``COPY 1``, is the unit ``ut_pack_COPY_1`` and the egress packer
``ut_pack``: the one module is laid out once per parameterization. Every unit instanced in
``ut_dma_top`` is in the list, whole or as its blocks:

- whole: ``ut_regs``, ``ut_chan_ctl``, ``ut_sched``, ``ut_xfer_seq``, ``ut_rd_eng``, both
  ``ut_pack`` parameterizations, ``ut_egress``, ``ut_cpl``, ``ut_ingress`` and ``ut_wr_eng``
  (30,077 cells in the budget synthesis of ``bf3ae55``, under 40,000, so laid out whole;
  47,995 in that of ``87acb3a``, with the ECC and the CRC32C beat taps, past 40,000: by
  the rule above it is to be laid out as its blocks, a change of the unit list not made
  yet, see What was not run);
- the descriptor fetcher ``ut_desc_fetch`` (past 40,000 cells) as its four blocks,
  ``ut_desc_fetch_walk`` (ring walkers and fetch issue), ``ut_desc_fetch_ctx`` (the read
  context map), ``ut_desc_fetch_asm`` (descriptor assembly, the byte-count product and the
  two extent checks) and ``ut_desc_fetch_store`` (prefetch store, chain hold and offers);
- the landing buffer ``ut_lbuf`` (33,247 cells) as its three blocks, ``ut_lbuf_banks`` (the
  four banks of the 512-byte buffer in flops and their read multiplexers, 24,540 cells),
  ``ut_lbuf_slots`` (slot lists, pools and head registers) and ``ut_lbuf_pkt`` (the packet
  orders). Laid out whole at 40 % it had not finished detailed routing after 104 minutes
  (7,550 violations open after the router's first iteration); the split puts the
  flop array, which holds three quarters of its cells, in a layout of its own with a lower
  utilization. No RTL was changed for the split: the blocks are its existing sub-modules.

The fetcher's and the landing buffer's own logic between their blocks is in no layout: in
the budget synthesis of ``bf3ae55`` 149 cells in ``ut_desc_fetch`` (the prefetch tick
counter, the poll and chain timer registers, the registered R ready, the R-last handshake
and the busy OR) and 28 in ``ut_lbuf`` (the read pipelines' channel registers for the
busy vector and the busy OR), and the top level's own 12 cells (the OR of the two packers'
busy flags and the reset synchronizers). In that of ``87acb3a`` (275,976 cells in all)
``ut_desc_fetch`` has 149 cells, ``ut_lbuf`` 230 and ``ut_dma_top`` itself 44,203: the
instances of ``ut_dma_top`` that are in no layout unit, the rate regulator
(``ut_sched_rate``), the fill generators and merges (``ut_fill_gen``, ``ut_fill_merge``) and
the CRC32C tag table and ports (``ut_crc_tags``, ``ut_crc_port``), are flattened into it.
They are timed only in the budget synthesis of the top level (below), not after layout.

Port budgets
~~~~~~~~~~~~

A unit laid out alone is timed against its port delays; the paths between units are
timed in no layout. The port delays are therefore budgets, and the rule is that they add
up: for every path between two units, the source unit's output budget (the time from the
clock edge to its output pin) plus the destination unit's input budget (from its input
pin to the capturing flop) is at most one period, and for a path through a unit from an
input to an output, the two units on either side and the unit between share the period
in the same way. Each unit pin bit on a net between units gets one time *t*, the moment
in the period at which the signal crosses its pin: the source unit's output has the
output delay T - *t* (it must deliver by its *t*) and each destination unit's input the
input delay *t* (it may assume arrival at its *t*). The destination's *t* is the source's
plus the reserve between them (below), so the two budgets of a boundary, the source's *t*
and the destination's T - *t*, add up to one period less the reserve: the reserve is in
neither unit's budget, and a unit's own port buffers come out of its stretched segments.

*t* is derived, by ``make pnr-budgets``, from the assembled design: the link-bringup top
level synthesized with the layout units (and the fetcher and the landing buffer above
their blocks) kept as hierarchy, so that the unit pins exist in the netlist; then sized
with its hierarchy by the flow's resizer (``syn/budget_size.tcl``: ``repair_design`` and
``repair_timing`` toward a setup slack of 100 ps, ``SYN_SIZE_MARGIN_PS``), as synthesis maps
each kept unit blind to the loads and paths outside it (one flop output of
``ut_chan_ctl``'s command vector drove 46 loads in four units through one ``INVx1``, 211
ps); and timed as a whole by OpenSTA (``syn/budget.tcl``) at the slow corner with ideal
clocks and no wires, with the SDC of ``ut_dma_top`` and recovery and removal checks on
(both steps), so that a unit's reset input, driven by a reset synchronizer of
``ut_dma_top``, has an arrival and a required time (its recovery check) and is budgeted
like a data input. Every arc of a net from
a unit's pin to another unit's pin carries a reserve of 40 ps (``SYN_WIRE_PS``: the output
buffer and the input buffer that the flow puts on every port of a unit layout, and the
pins' wires). For each unit pin bit on a net between units the timer gives the latest
arrival *A* (an output: at its driver; an input: at the unit's loads, the reserve
included) and the earliest required time *R* (an output: of its loads outside the unit,
less the reserve; an input: of its loads inside), so that *D* = *A* + T - *R* is the
longest path through the pin, reserves included. ``scripts/pnr_budget.py`` then sets

  *t* = *A* T / *D*

that is, every segment of the worst path through the pin (the source unit's flop to its
output, a unit's input to its output, the reserve between two units, the destination
unit's input to its flop) is stretched by the same factor T / *D*, so that a path with
slack shares it among all the units it crosses in proportion to their delay, and a path
through a unit keeps, from its input's *t* to its output's *t*, at least its synthesized
delay (this holds for any two pins of a unit as long as no path through them is longer
than the period). An output driven straight from a flop gets a small output budget (its
clock-to-output time, stretched) and its destination input a large input budget; a
combinational output, or a path from a unit's input to its output, gets its share from the
same stretch (``syn/link-bringup/port_budgets.tcl`` lists every pin bit's *t*). A pin on a
path longer than the period (*D* > T) gets the same formula, which then shrinks its
segments: such a pin cannot meet its budget in both units, and it is listed below. T is the
period of the pin's clock (``pclk`` for the APB names of the SDC, such as ``presetn`` of
``ut_regs``, ``clk`` for the others). A pin on a top-level port of ``ut_dma_top`` keeps the
top level's port delay (30 % of its domain's period, the block's environment); a pin with
no driver or no load across the boundary, and a pin that the timer leaves without a time,
are given that delay too and are counted in the table below. A unit's reset input left
without a time (no recovery check reached it) makes ``scripts/pnr_budget.py`` fail.

Clock. The budget timing has ideal clocks; in a unit layout the clock reaches the flops one
insertion delay after the unit's clock pin (75 ps in the ``ut_chan_ctl`` layout). The SDC
therefore counts each unit's port delays of ``clk`` from the clock's arrival at one flop of
the unit (``-reference_pin``: the clock pin of the first flop by name), at each corner: the
other side of a boundary is a flop of another unit, which the top level's clock tree would
clock at the same time. The APB ports of ``ut_regs`` (top-level ports) count from ``pclk``
likewise. A first table without this, and with the boundary at the middle of each pin's
window in place of the stretch, left ``ut_chan_ctl`` at -31.0 ps (WC setup) on a flop
output (its clock tree's 75 ps was in no budget) and -22.0 ps on a path from an input to
an output.

Hold. Each side takes the other to change no earlier than the clock's arrival at its
reference flop (``hold_time`` 0 in the SDC: minimum input delay 0 and minimum output delay
0 from the reference pin), the same figure on both sides of a boundary. Counted from the
clock pin instead, as in a first try, the hold checks of a unit's inputs lacked the unit's
own clock latency: ``ut_desc_fetch_ctx`` failed hold by 48.3 ps (WC) on an input that
arrives late for setup, and the flow's hold repair of ``ut_egress`` stopped at its buffer
limit (220 hold buffers, -39.0 ps left). The flow's hold repair aims at 20 ps
(``HOLD_SLACK_MARGIN``), its setup repair at 20 ps too.

What the budgets do not hold: no external load on a unit output and no input slew (the
unit layouts see neither), wires between units beyond the reserve, and skew between the
flops of two units beyond what the reference flop stands for (the assembled design's
clock tree is not built).

The committed table is that of revision ``220bd12`` (``make pnr-budgets NUM_CORES=2``, 18
minutes, 1.8 GB; the release RTL but the prefetch store's chain-break mend, which changes
no port of ``ut_desc_fetch_store``): with the reserves the longest path between units is
2,110.6 ps (through the copy packers' ``pack_egr_beat[26]``), and 6 unit ports are on paths
longer than the period (the list of ports is in the run's log, not copied here); the
sizing took the budget synthesis from a worst setup slack of -5,646.3 ps to +32.1 ps, and
its report ended with "Unable to repair all setup violations" (86 endpoints listed). In it the egress packer's path from ``lbuf_pack_head`` to
``pack_lbuf_pop_valid`` (through the read-stream gate) has 606 ps; the table before it, of
revision ``be1fe48`` (every RTL change of the release but that gate and the head's
``wbeats``), gave it 27 ps, with the longest path 2,108.4 ps (through ``ut_wr_eng``
``wr_seq_plan_pop[1]``) and 8 unit ports over the period. The
table before that one, of revision ``20d9651`` (the same constraints), is described in the rest of
this paragraph and the next. Its sizing took the budget
synthesis from a worst setup slack of -27,945.9 ps (the recovery of the unbuffered core
reset, below) to -36.5 ps, with 178 endpoints still failing (``repair_timing`` stopped short
of its aim). With the reserves, the longest path between units is 2,177.0 ps (through the
copy packers' ``pack_egr_beat[26]``), and 10 unit ports are on paths longer than the
period: ``ut_chan_ctl`` ``ctl_all_cmd`` (out) into ``ut_pack_COPY_1`` (in), that unit's
``pack_egr_beat`` and ``pack_egr_valid`` (out), ``ut_wr_eng`` ``cl_wr_beat`` and
``cp_wr_beat`` (in) and ``wr_cl_ready``, ``wr_cp_ready`` and ``wr_seq_plan_pop`` (out), and
``ut_xfer_seq`` ``wr_seq_plan_pop`` (in).

Reset inputs in this table. The budget synthesis does not buffer the core reset: one
``CKINVDCx20`` after the core reset synchronizer drives every reset pin of the design (the
sizing's ``repair_design``, without placement, only resizes that driver; a trial with a
fanout limit of 16 found 15 fanout violations in the hierarchical netlist and inserted no
buffer), and its arrival at the unit loads is 1,466.7 ps. The rule therefore gives a
unit's ``rst_n`` *t* = 0.9313 where its reset reaches only flops (required time 1,891.8
ps: ``ut_chan_ctl``, ``ut_desc_fetch_ctx``, ``ut_egress``, ``ut_lbuf_pkt``,
``ut_desc_fetch_asm``) and 0.7634 in the other units (1,545.4 ps), and ``presetn`` of
``ut_regs`` 0.8542 of the ``pclk`` period: a unit with 0.9313 has 137 ps for its reset
input buffer, its reset tree and the recovery time. The distribution of the reset in the
assembled design is a buffer tree that the budget synthesis does not have, so these
budgets put the whole distribution before the unit pins.

Per unit, of its pin bits in this table (the clock pins counted as top-level inputs): on
nets between units (the reset inputs included), on top-level ports, and given the top
level's delay as unused (no load or no driver across the boundary) or untimed:

=======================  ========  =============  =========  =============
Unit                     Pin bits  Between units  Top level  Unused/untimed
=======================  ========  =============  =========  =============
``ut_chan_ctl``          766       71             1          694
``ut_sched``             437       80             1          356
``ut_desc_fetch_ctx``    8         6              2          0
``ut_ingress``           612       119            80         413
``ut_egress``            250       127            77         46
``ut_lbuf_pkt``          42        39             1          2
``ut_rd_eng``            366       184            136        46
``ut_desc_fetch_walk``   595       227            66         302
``ut_pack``              328       283            1          44
``ut_pack_COPY_1``       328       200            1          127
``ut_lbuf_slots``        257       219            1          37
``ut_regs``              1,443     1,135          94         214
``ut_desc_fetch_store``  1,455     1,018          1          436
``ut_xfer_seq``          1,363     927            1          435
``ut_cpl``               1,300     885            145        270
``ut_lbuf_banks``        301       276            1          24
``ut_desc_fetch_asm``    1,023     550            69         404
``ut_wr_eng``            1,251     642            146        463
=======================  ========  =============  =========  =============

The layouts of the Results below on the ECC and CRC32C RTL were run against an earlier
table, which the next paragraph and the lists after it describe, with the constraints of
before this page's: a unit's reset input was a false path (no recovery or removal check
in a unit layout) and had the top level's delay in the table. That table was written by ``make pnr-budgets NUM_CORES=2`` on revision
``87acb3a`` (the RTL with the ECC and the inline CRC32C; the table of ``bf3ae55`` before it
lacked their ports in 13 of the 18 units, and the SDC stops on a port bit without an
entry). The sizing took the budget synthesis from a worst setup slack of -33.7 ps to no
violation (3 cells resized by ``repair_design``; 43 resized and 6 cloned by
``repair_timing``, which stopped short of its 100 ps aim). With the reserves, the longest
path between units is 2,041.2 ps, longer than the period, and 5 unit ports are on paths
longer than the period; those paths cannot meet their budgets on both sides (they are
listed as misses with the layouts below):

- ``ut_ingress`` ``ingr_wr_beat`` (out, logic after its flops) into ``ut_wr_eng``
  (``ingr_wr_beat`` in), through the write engine to its CRC32C beat outputs
  ``wr_crc_beat`` and ``wr_crc_valid`` (out) and into the CRC32C ports of ``ut_dma_top``
  (top-level logic, in no layout): two boundaries and 971 ps inside the write engine, the
  longest path (through ``ingr_wr_beat[8]``);
- the copy packer's ``pack_lbuf_rd_valid`` (out), into the landing buffer's bank
  arbitration (``ut_lbuf_banks`` ``rd_valid``): 2,001.0 ps, 1.0 ps over the period (the
  chain of the bullet under Misses and proposals).

Per unit, of its pin bits in that table (the clock pins counted as top-level inputs): on
nets between units, on top-level ports, and given the top level's delay as unused (no load
or no driver across the boundary), reset, or untimed:

=======================  ========  =============  =========  ====================
Unit                     Pin bits  Between units  Top level  Unused/reset/untimed
=======================  ========  =============  =========  ====================
``ut_chan_ctl``          766       70             1          695
``ut_sched``             437       79             1          357
``ut_desc_fetch_ctx``    8         5              2          1
``ut_ingress``           612       118            80         414
``ut_egress``            250       126            77         47
``ut_lbuf_pkt``          42        38             1          3
``ut_rd_eng``            366       183            136        47
``ut_desc_fetch_walk``   595       226            66         303
``ut_pack``              327       281            1          45
``ut_pack_COPY_1``       327       198            1          128
``ut_lbuf_slots``        257       218            1          38
``ut_regs``              1,443     1,133          94         216
``ut_desc_fetch_store``  1,455     1,017          1          437
``ut_xfer_seq``          1,363     926            1          436
``ut_cpl``               1,300     884            145        271
``ut_lbuf_banks``        299       273            1          25
``ut_desc_fetch_asm``    1,023     549            69         405
``ut_wr_eng``            1,247     637            146        464
=======================  ========  =============  =========  ====================

Unit outputs on paths between units that are not driven straight from a flop
(``syn/budget.tcl`` follows each output's driver back through buffers and inverters; *comb*:
logic after the unit's own flops, *thru*: a path from one of the unit's inputs reaches it),
from the budget synthesis; each gets its share of the period from the rule above, none has
a register at the pin. Bits in brackets. Between top-level units:

- ``ut_chan_ctl``: ``ctl_regs_busy`` (2), ``ctl_regs_stopped`` (2), thru (the busy vectors
  of the other units into the channel status).
- ``ut_egress``: ``egr_pack_ready`` (1), ``egr_ctl_busy`` (2), thru.
- ``ut_ingress``: ``ingr_wr_beat`` (73), comb; ``ingr_wr_valid`` (1), ``ingr_ctl_busy`` (2),
  ``ingr_regs_ecc_evt`` (1), thru.
- ``ut_pack``: ``pack_egr_beat`` (80), ``pack_crc_beat`` (64), ``pack_crc_valid`` (1),
  ``pack_ctl_busy`` (2), comb; ``pack_egr_valid``, ``pack_lbuf_chan``, ``pack_lbuf_pkt_pop``,
  ``pack_lbuf_lat_pkt_pop``, ``pack_lbuf_pop_valid``, ``pack_lbuf_rd_valid`` (1 each), thru.
- ``ut_pack_COPY_1`` (bits of its two instances added): ``pack_egr_beat`` (168),
  ``pack_ctl_busy`` (4), comb; ``pack_egr_valid``, ``pack_lbuf_chan``, ``pack_lbuf_pkt_pop``,
  ``pack_lbuf_pop_valid``, ``pack_lbuf_rd_valid`` (2 each), thru.
- ``ut_rd_eng``: ``rd_lbuf_alloc`` (3), thru; ``rd_ctl_busy`` (2), comb.
- ``ut_wr_eng``: ``wr_cp_ready``, ``wr_cl_ready``, ``wr_ingr_ready``, ``wr_crc_valid``,
  ``wr_crc_zero_chan``, ``wr_crc_zero_valid`` (1 each), ``wr_crc_beat`` (10), ``wr_ingr_desc``
  (2), ``wr_seq_plan_pop`` (2), ``wr_regs_ecc_evt_wr`` (3), thru; ``wr_rate_ev`` (6 comb, 3
  thru); ``wr_seq_cut`` (2), ``wr_seq_cut_tag`` (2), ``wr_ctl_busy`` (2), comb.
- ``ut_xfer_seq``: ``seq_fetch_ready`` (2), ``seq_sched_pending`` (2), thru;
  ``seq_ctl_busy``, ``seq_fill_head``, ``seq_pack_idle``, ``seq_sched_busy``, ``seq_wr_desc``
  (2 each), comb.
- ``ut_cpl``: ``cpl_ctl_busy`` (2), comb.
- the fetcher's outputs: ``fetch_seq_desc`` (463, thru) and ``fetch_seq_valid`` (1, comb) of
  ``ut_desc_fetch_store``.
- the landing buffer's packet-order heads to the packers (``ut_lbuf_pkt`` ``head_bulk``,
  ``head_lat``, ``head_cp``, ``head_cp_lat``, 1 bit each in the budget synthesis), thru.

Between the blocks of the fetcher and of the landing buffer (paths between layouts, inside
one unit of ``ut_dma_top``): ``ut_desc_fetch_asm`` ``asm_desc`` (443 comb, 19 thru),
``asm_cmp_q`` (16) and ``asm_cmp_d`` (5) thru; ``ut_desc_fetch_store`` ``store_busy`` (2),
thru; ``ut_desc_fetch_walk`` ``walk_gnt_valid``, ``walk_gnt_chan`` (1 each), thru, and
``walk_discard`` (2), comb; ``ut_lbuf_banks`` ``wr_done`` (4) and ``wr_done_word`` (16),
thru; ``ut_lbuf_slots`` ``land_bank`` (2), ``land_word`` (4), thru, and ``list_busy`` (2),
comb; ``ut_lbuf_pkt`` ``room_eg`` and ``room_cp`` (5 each), thru, and ``pkt_busy`` (2),
comb.

This list is that of the table of ``87acb3a`` (``make pnr-budgets`` writes it next to the
boundary times). Whether any of these gets a register is an RTL decision (latency budgets
and the one-cycle handshakes depend on them); no RTL was changed here. The two paths
longer than the period (above) cross ``ingr_wr_beat`` (comb) and ``wr_crc_beat`` (thru),
and ``pack_lbuf_rd_valid`` (thru).

Floorplan, corners, reset
~~~~~~~~~~~~~~~~~~~~~~~~~

Floorplan. The core utilization is 40 % and the placement density 0.60. Units with more
port bits than a die of that utilization has pin positions on its edge (about 9 pin
positions per micron of perimeter on the M4 and M5 pin layers) get less: ``ut_chan_ctl``
(476 port bits on 25 um2 of cells on the earlier RTL; at 40 % the flow's pin placer
stopped with "Number of IO pins (476) exceeds maximum number of available positions
(352)"; on ``87acb3a`` 766 port bits on 28 um2, and at the 10 % of the earlier layouts it
stopped with 720 positions) 8 %, ``ut_sched`` (437 on 71 um2) and ``ut_ingress`` (612 on
261 um2) 30 %. ``ut_lbuf_banks`` gets 30 % for routing
room (see the unit list). The utilization is keyed by the unit's name. There is no macro
in link-bringup. The flow's setup and hold repair aim at a slack of 20 ps
(``SETUP_SLACK_MARGIN``, ``HOLD_SLACK_MARGIN``).

Feed-throughs. A unit output driven from one of the unit's inputs through a buffer and no
logic (synthesis puts a buffer on a port-to-port connection) is a feed-through. The rule
gives the path its synthesized delay stretched, a few tens of ps, while the flow puts an
input and an output buffer on the unit's ports. ``syn/link-bringup/feed_through.tcl``, run
by the flow before global placement (``PRE_GLOBAL_PLACE_TCL``), marks the net of each
feed-through output don't-touch, so that the flow puts no output buffer on it and no later
repair buffers it: the path in the layout is the input buffer, the synthesis buffer and
the wire to the pin. The port delays are those of the table; the output buffer left out
is one of those the reserve between units stands for. ``ut_xfer_seq`` has 22 (the AXI
attributes of its write plans, ``seq_wr_plan`` attribute bits from ``regs_all_cfg``, which
the write engine takes from the register bank instead, so the plan's copy has no load and
the table gives it the top level's delay), ``ut_lbuf_slots`` 12 (``rd`` to ``rd_word``),
``ut_rd_eng`` 14, ``ut_pack`` 4 and ``ut_desc_fetch_asm`` 1 (counted on a flattening of
the RTL by Yosys, not on the layouts; the flow's log of global placement prints the count
it marked; it printed 22 for ``ut_xfer_seq``, 12 for ``ut_lbuf_slots``, 14 for
``ut_rd_eng``, 4 for ``ut_pack`` and ``ut_pack_COPY_1`` and 0 for the other units laid out). Layouts before
this change have both port buffers on every feed-through. In ``ut_xfer_seq`` this did not
shorten the path: the synthesis buffer stays between the two port nets and the timing
repair upsized it, so the path still has two buffers (Results); in ``ut_rd_eng`` the
feed-through path is one cell.

Corners and libraries. Setup and hold are reported at both corners after the final
extraction: WC with the slow (SS) RVT libraries and BC with the fast (FF) ones, both with
the parasitics of the final extraction. The timer warns, for XOR2 and XNOR2 (sizes xp5, x1
and x2) and HAxp5, that the platform's fast-corner library has a timing group that its
slow-corner library lacks. A delay calculation on an ``XOR2x2`` and an ``XNOR2x2`` of an
earlier ``ut_chan_ctl`` layout showed the fast-corner tables in use at BC for the arcs both
libraries have (one ``XOR2x2`` arc: 22.7 ps at BC, 51.7 ps at WC), so the BC figures of
those cells are fast-corner delays; the other sizes were not checked one by one, and the
check was not repeated on the layouts below.

Reset. A unit's ``rst_n`` (and ``presetn`` of ``ut_regs``) is an input port with its port
budget, maximum input delay *t* T and minimum input delay 0 from the reference flop like
any input: the flow buffers it, and the report times the release of every reset flop of
the unit (recovery and removal) at both corners. In the top level the reset synchronizers
of ``ut_dma_top`` drive these nets; their paths to the unit pins are in the budgets
(``syn/budget.tcl`` times them), not in a layout. Only the reset ports of ``ut_dma_top``
are false paths.

Results
~~~~~~~

On the release RTL, the constraints of this page and the committed port budget table (that
of ``220bd12``, Port budgets above): ``make pnr UNIT=<unit> NUM_CORES=2`` on revision
``7c6e64f`` (the RTL of these units but the prefetch store's chain-break mend, which lies
inside ``ut_desc_fetch_store`` alone), ``2c64909`` (``ut_desc_fetch_store`` was laid out on
it; the release RTL ``fde955d`` differs from it only in ``ut_cpl`` and ``ut_wr_eng``) or
``fde955d`` (``ut_cpl``), up to three layouts at a time beside a chiplet-io synthesis, a gate-level
build and a CI run on a shared 8-core machine, so the run times are upper figures. The
tables are the output of ``python3 scripts/pnr_table.py`` with the units named (worst slack
/ total negative slack in ps; for recovery and removal the number of timed endpoints):

=======================  =============  ==============  ==========  ===  ======  ========  ======  ===========
Unit                     Cells (synth)  Cells (layout)  Area (um2)  DRC  Routed  Run time  Memory  Revision
=======================  =============  ==============  ==========  ===  ======  ========  ======  ===========
``ut_chan_ctl``          228            323             34.5        0    yes     3 min     1.2 GB  ``7c6e64f``
``ut_sched``             604            703             78.8        0    yes     4 min     1.2 GB  ``2c64909``
``ut_desc_fetch_ctx``    40             66              8.0         0    yes     2 min     0.9 GB  ``2c64909``
``ut_egress``            1,955          2,080           283.9       0    yes     9 min     1.6 GB  ``2c64909``
``ut_rd_eng``            2,663          3,013           408.8       0    yes     13 min    1.8 GB  ``2c64909``
``ut_desc_fetch_walk``   2,461          2,880           356.8       0    yes     9 min     1.7 GB  ``2c64909``
``ut_ingress``           1,840          1,977           276.8       0    yes     10 min    1.6 GB  ``2c64909``
``ut_lbuf_pkt``          1,796          1,978           248.8       0    yes     6 min     1.5 GB  ``7c6e64f``
``ut_pack``              7,069          7,076           1,026.4     0    yes     25 min    3.3 GB  ``7c6e64f``
``ut_pack_COPY_1``       7,097          7,160           1,036.2     0    yes     23 min    2.8 GB  ``7c6e64f``
``ut_lbuf_slots``        10,132         10,403          1,269.3     0    yes     29 min    3.6 GB  ``7c6e64f``
``ut_regs``              16,736         20,002          2,602.1     0    yes     59 min    6.0 GB  ``7c6e64f``
``ut_desc_fetch_store``  21,729         22,112          3,166.4     0    yes     67 min    7.1 GB  ``2c64909``
``ut_desc_fetch_asm``    26,423         25,991          3,334.6     0    yes     58 min    7.3 GB  ``7c6e64f``
``ut_cpl``               30,637         30,706          4,352.9     0    yes     159 min   9.5 GB  ``fde955d``
=======================  =============  ==============  ==========  ===  ======  ========  ======  ===========

=======================  ===============  ===============  =============  =============
Unit                     WC setup         BC setup         WC hold        BC hold
=======================  ===============  ===============  =============  =============
``ut_chan_ctl``          +7.4 / 0.0       +82.2 / 0.0      +52.4 / 0.0    +24.4 / 0.0
``ut_sched``             +75.0 / 0.0      +147.0 / 0.0     +61.7 / 0.0    +27.7 / 0.0
``ut_desc_fetch_ctx``    +26.9 / 0.0      +101.3 / 0.0     +35.4 / 0.0    +19.6 / 0.0
``ut_egress``            +97.6 / 0.0      +171.0 / 0.0     +41.2 / 0.0    +19.2 / 0.0
``ut_rd_eng``            +13.0 / 0.0      +28.8 / 0.0      +15.2 / 0.0    +8.1 / 0.0
``ut_desc_fetch_walk``   +107.4 / 0.0     +172.4 / 0.0     +41.2 / 0.0    +19.6 / 0.0
``ut_ingress``           -4.7 / -4.7      +67.9 / 0.0      +47.3 / 0.0    +19.3 / 0.0
``ut_lbuf_pkt``          +17.9 / 0.0      +100.7 / 0.0     +64.6 / 0.0    +28.9 / 0.0
``ut_pack``              -23.5 / -38.8    +52.8 / 0.0      +17.7 / 0.0    +9.2 / 0.0
``ut_pack_COPY_1``       -62.9 / -161.4   +35.0 / 0.0      +17.7 / 0.0    +9.2 / 0.0
``ut_lbuf_slots``        -29.5 / -776.4   +41.5 / 0.0      +17.6 / 0.0    +9.2 / 0.0
``ut_regs``              +1.6 / 0.0       +28.9 / 0.0      -19.2 / -36.3  -11.8 / -21.5
``ut_desc_fetch_store``  -201.6 / -571.9  -152.1 / -152.1  +38.8 / 0.0    +13.9 / 0.0
``ut_desc_fetch_asm``    -35.8 / -82.9    +98.6 / 0.0      +60.4 / 0.0    +25.5 / 0.0
``ut_cpl``               +29.8 / 0.0      +147.6 / 0.0     +39.4 / 0.0    +17.9 / 0.0
=======================  ===============  ===============  =============  =============

=======================  ====================  ====================  ===================  ===================
Unit                     WC recovery           BC recovery           WC removal           BC removal
=======================  ====================  ====================  ===================  ===================
``ut_chan_ctl``          +81.0 / 0.0 (22)      +114.5 / 0.0 (22)     +10.1 / 0.0 (22)     +1.7 / 0.0 (22)
``ut_sched``             +301.6 / 0.0 (39)     +391.5 / 0.0 (39)     +38.7 / 0.0 (39)     +19.5 / 0.0 (39)
``ut_desc_fetch_ctx``    +55.0 / 0.0 (7)       +96.2 / 0.0 (7)       +57.3 / 0.0 (7)      +25.8 / 0.0 (7)
``ut_egress``            +59.7 / 0.0 (11)      +101.7 / 0.0 (11)     +38.5 / 0.0 (11)     +17.1 / 0.0 (11)
``ut_rd_eng``            +285.2 / 0.0 (68)     +386.9 / 0.0 (68)     +48.8 / 0.0 (68)     +25.0 / 0.0 (68)
``ut_desc_fetch_walk``   +265.0 / 0.0 (167)    +366.7 / 0.0 (167)    +36.8 / 0.0 (167)    +20.1 / 0.0 (167)
``ut_ingress``           +302.0 / 0.0 (17)     +396.8 / 0.0 (17)     +43.8 / 0.0 (17)     +20.8 / 0.0 (17)
``ut_lbuf_pkt``          +37.3 / 0.0 (159)     +82.0 / 0.0 (159)     -5.6 / -12.9 (159)   -5.1 / -8.1 (159)
``ut_pack``              +268.9 / 0.0 (80)     +371.9 / 0.0 (80)     +38.3 / 0.0 (80)     +17.3 / 0.0 (80)
``ut_pack_COPY_1``       +233.1 / 0.0 (84)     +358.0 / 0.0 (84)     +41.6 / 0.0 (84)     +18.3 / 0.0 (84)
``ut_lbuf_slots``        +216.1 / 0.0 (455)    +344.3 / 0.0 (455)    +44.3 / 0.0 (455)    +23.0 / 0.0 (455)
``ut_regs``              +120.9 / 0.0 (2,233)  +273.9 / 0.0 (2,233)  +49.2 / 0.0 (2,233)  +27.7 / 0.0 (2,233)
``ut_desc_fetch_store``  +242.1 / 0.0 (102)    +369.2 / 0.0 (102)    +62.1 / 0.0 (102)    +31.6 / 0.0 (102)
``ut_desc_fetch_asm``    +39.9 / 0.0 (14)      +76.3 / 0.0 (14)      +47.3 / 0.0 (14)     +26.4 / 0.0 (14)
``ut_cpl``               +233.1 / 0.0 (287)    +335.9 / 0.0 (287)    +56.5 / 0.0 (287)    +33.1 / 0.0 (287)
=======================  ====================  ====================  ===================  ===================

- Clean (every net routed, 0 DRC, no negative slack of setup, hold, recovery or removal at
  either corner, every constraint check passing): ``ut_chan_ctl``, ``ut_sched``,
  ``ut_desc_fetch_ctx``, ``ut_egress``, ``ut_rd_eng``, ``ut_desc_fetch_walk``, ``ut_cpl``.
- ``ut_cpl`` (the completion writer, the release RTL of ``fde955d``, alone on the machine
  but for a chiplet-io synthesis, a gate-level build and a CI run): WC setup +29.8 ps, its
  worst paths from the input ``regs_all_cfg[314]`` into the writer's first stage, the
  transfer RAM's read data and the head entries (15 to 19 cells deep), 1,020 endpoints
  under 300 ps; first layout of this unit on the budget table of ``220bd12`` (on ``87acb3a``'s
  table +83.4 ps, below).
- Every unit laid out has every net routed and 0 DRC; the misses below are slack misses.
- ``ut_ingress``: WC setup -4.7 ps on one endpoint, ``wr_ingr_desc[1]`` (*t* 0.40) to
  ``ingr_wr_valid`` (*t* 0.47), a path through the unit 6 cells deep (+29.0 ps on the table
  of ``be1fe48``).
- ``ut_lbuf_pkt``: setup and hold met (WC setup +17.9 ps; -22.1 ps on the table of
  ``be1fe48``), but WC removal -5.6 ps and BC removal -5.1 ps on 6 endpoints: ``rst_n``
  (minimum input delay 0) through its input buffer (fanout 29) into the packet-order FIFO
  pointers, against a capturing clock 8.7 ps later than the reference flop's and a library
  removal time of 44.1 ps. The flow's hold repair does not repair these removal paths (the
  layout on the table of ``be1fe48`` had removal +33.7 ps with the same RTL).
- ``ut_pack`` (the egress packer): WC setup -23.5 ps on 2 endpoints, from the input
  ``seq_pack_idle[1]`` (*t* 0.16) to the output ``pack_lbuf_pkt_pop``, a path through the
  unit 8 cells deep. On the table of ``be1fe48``, which predates the read-stream gate, it
  missed by -156.0 ps on ``lbuf_pack_head`` to ``pack_lbuf_pop_valid``; that path meets now.
- ``ut_pack_COPY_1`` (the copy packers, one layout for both): WC setup -62.9 ps on 3
  endpoints, from the output queue's read pointer ``u_outq.rd_ptr_q[1]`` to
  ``pack_egr_beat[26]`` and ``pack_egr_valid`` (-50.2 ps), and ``lbuf_pack_rd_bank[0]`` to
  ``pack_lbuf_pop_valid`` (-48.4 ps); -171.8 ps on the table of ``be1fe48``.
  ``pack_egr_beat[26]`` is on the longest path between units (2,110.6 ps with the reserves,
  over the period), so no split of the budgets meets it: it needs an RTL change (the same
  pair misses in the chiplet-io synthesis, from ``u_pack_cp.u_outq.rd_ptr_q`` into the copy
  aligner's plan count, -562.8 ps).
- ``ut_lbuf_slots``: WC setup -29.5 ps, 46 failing endpoints, the head registers' flop
  outputs to the ``head`` port (the same on the tables of ``be1fe48`` and ``87acb3a``): the
  output budget leaves less than the flop, its output buffer and the wire to the pin.
- ``ut_regs``: WC setup +1.6 ps, but WC hold -19.2 ps and BC hold -11.8 ps on
  ``all_regs_ecc_evt[204]`` and ``[205]`` (the write engine's ECC halt events, *t* 0.9703:
  the write engine's logic before its output takes most of the period) through one input
  buffer into ``u_bank.u_ecc.ev_halt_chan_s1[7]`` and ``ev_halt_s1[7]``: the hold repair
  cannot add delay where the setup slack is 1.6 ps (on the table of ``20d9651``: -1.5 ps
  setup, -13.0 ps hold). Recovery and removal clean (2,233 timed endpoints), the crossing
  within its bound.
- ``ut_desc_fetch_store``: WC setup -201.6 ps (BC -152.1 ps) on 30 endpoints, from
  ``asm_store_desc`` to ``fetch_seq_desc`` (the bypass offer, a path through the unit 5
  cells deep): those input bits have no timed path across the boundary in the budget
  synthesis, so the table gives them the top level's port delay (*t* 0.30), while their
  outputs are timed (*t* 0.25): a window below zero, which no layout meets. First layout
  of this unit (its router was stopped by the machine's memory twice before).
- ``ut_desc_fetch_asm``: WC setup -35.8 ps on 3 endpoints, from ``regs_all_cfg[313]``
  (*t* 0.12) to ``asm_desc[0]``, a path through the unit 9 cells deep. First layout of this
  unit.
- Not laid out: ``ut_lbuf_banks`` (its router was stopped by the machine's memory twice, at
  about 7 GB, beside other runs), ``ut_xfer_seq`` (stopped for memory; laid out on
  ``52db2da``, below) and ``ut_wr_eng`` (past 40,000 cells, not split into its blocks; not
  started).
  ``ut_dma_top``'s own cells are in no layout unit, and the assembled design is not timed
  after layout.

The layouts below were run on the constraints before this page's (a unit's reset input a
false path, so no recovery or removal check was timed in them, and the crossing untimed).

On the RTL of ``87acb3a`` (the ECC and the inline CRC32C), against the port budget table
of ``87acb3a``: measured by ``make pnr UNIT=<unit> NUM_CORES=2`` on revision ``0f5ecb5``
(that RTL and table, with the feed-through rule of the floorplan section; ``ut_chan_ctl``
on ``fc6074d``, the same with its 8 % floorplan), at most two layouts at a time on a
shared machine (load of 3 to 30 on 8 cores); the tables are the
output of ``python3 scripts/pnr_table.py`` with the units named. The columns are those of
the earlier tables below.

======================  =============  ==============  ==========  ===  ======  ========  ======  ===========
Unit                    Cells (synth)  Cells (layout)  Area (um2)  DRC  Routed  Run time  Memory  Revision
======================  =============  ==============  ==========  ===  ======  ========  ======  ===========
``ut_chan_ctl``         228            323             34.5        0    yes     2 min     1.2 GB  ``fc6074d``
``ut_desc_fetch_ctx``   40             60              7.6         0    yes     1 min     0.9 GB  ``0f5ecb5``
``ut_sched``            604            702             78.7        0    yes     3 min     1.2 GB  ``0f5ecb5``
``ut_egress``           1,975          2,104           282.1       0    yes     8 min     4.3 GB  ``0f5ecb5``
``ut_ingress``          1,792          1,953           279.5       0    yes     7 min     1.6 GB  ``0f5ecb5``
``ut_lbuf_pkt``         1,796          1,981           248.7       0    yes     5 min     1.5 GB  ``0f5ecb5``
``ut_rd_eng``           2,718          3,050           413.3       0    yes     9 min     1.7 GB  ``0f5ecb5``
``ut_desc_fetch_walk``  2,382          2,807           347.6       0    yes     6 min     1.7 GB  ``0f5ecb5``
``ut_lbuf_slots``       10,199         10,643          1,283.0     0    yes     57 min    3.6 GB  ``0f5ecb5``
``ut_xfer_seq``         16,053         16,475          2,382.2     0    yes     48 min    5.6 GB  ``0f5ecb5``
``ut_pack``             7,029          7,055           1,022.6     0    yes     16 min    3.5 GB  ``0f5ecb5``
``ut_pack_COPY_1``      6,990          7,030           1,022.5     0    yes     15 min    2.8 GB  ``0f5ecb5``
======================  =============  ==============  ==========  ===  ======  ========  ======  ===========

======================  ===============  ==============  ===========  ===========
Unit                    WC setup         BC setup        WC hold      BC hold
======================  ===============  ==============  ===========  ===========
``ut_chan_ctl``         +6.6 / 0.0       +81.2 / 0.0     +52.4 / 0.0  +24.4 / 0.0
``ut_desc_fetch_ctx``   +31.7 / 0.0      +108.5 / 0.0    +36.6 / 0.0  +19.6 / 0.0
``ut_sched``            +42.6 / 0.0      +120.6 / 0.0    +66.0 / 0.0  +30.4 / 0.0
``ut_egress``           +72.1 / 0.0      +148.3 / 0.0    +42.0 / 0.0  +20.8 / 0.0
``ut_ingress``          +21.3 / 0.0      +137.8 / 0.0    +42.1 / 0.0  +18.5 / 0.0
``ut_lbuf_pkt``         +15.8 / 0.0      +91.3 / 0.0     +55.5 / 0.0  +25.5 / 0.0
``ut_rd_eng``           +15.3 / 0.0      +30.0 / 0.0     +15.3 / 0.0  +8.1 / 0.0
``ut_desc_fetch_walk``  +89.9 / 0.0      +157.2 / 0.0    +41.5 / 0.0  +18.5 / 0.0
``ut_lbuf_slots``       -29.2 / -811.2   +42.9 / 0.0     +17.7 / 0.0  +9.2 / 0.0
``ut_xfer_seq``         -9.9 / -368.1    +14.9 / 0.0     +11.9 / 0.0  +2.6 / 0.0
``ut_pack``             -143.8 / -302.7  -79.5 / -108.8  +17.7 / 0.0  +9.2 / 0.0
``ut_pack_COPY_1``      -118.3 / -128.2  -13.7 / -13.7   +17.7 / 0.0  +9.2 / 0.0
======================  ===============  ==============  ===========  ===========

The second table gives the worst slack / total negative slack in ps of the final layout,
all paths of ``clk`` (and ``pclk`` in ``ut_regs``), against the unit's port budgets. A unit
with a negative figure fails ``make pnr`` and ``scripts/pnr_table.py`` (layout has
violations).

- ``ut_chan_ctl``, ``ut_desc_fetch_ctx``, ``ut_sched``, ``ut_egress``, ``ut_ingress``,
  ``ut_lbuf_pkt``, ``ut_rd_eng``, ``ut_desc_fetch_walk``: every net routed, 0 DRC, no
  negative slack, setup or hold, at either corner. Smallest margins (WC setup):
  ``ut_chan_ctl`` +6.6 ps on the flop output ``ctl_all_cmd[6]`` (the command vector, -1.4
  ps on the earlier RTL and table); ``ut_desc_fetch_ctx`` +31.7 ps on the flop output
  ``ctx_map[1]``;
  ``ut_sched`` +42.6 ps from the input ``seq_sched_pending[1]`` through 12 cells into a
  weighted round-robin turn register; ``ut_egress`` +72.1 ps on the flop output
  ``egr_cpl_rsp[10]``; ``ut_ingress`` +21.3 ps on ``ingr_wr_beat[8]`` (flop, 8 cells), the
  pin of the longest path between units, whose budget the stretch had shrunk; ``ut_lbuf_pkt``
  +15.8 ps from the input ``pop_bulk`` through 13 cells to the output ``room_eg[1]``;
  ``ut_rd_eng`` +15.3 ps on the flop output ``rd_lbuf_land[67]`` and +20.1 ps on the
  feed-through ``seq_rd_cmd[14]`` to ``rd_lbuf_alloc[9]``, one cell (no port buffer on
  either side), BC hold +8.1 ps on that feed-through; ``ut_desc_fetch_walk`` +89.9 ps from
  the input ``asm_walk_cmp[6]`` through 4 cells into an error register.
- ``ut_xfer_seq`` (second attempt; the first, on the RTL of ``bf3ae55``, is among the
  earlier layouts below at -6.1 ps): every net routed, 0 DRC, hold clean at both corners
  (BC +2.6 ps, from ``fetch_seq_desc[453]`` into a flop through 2 cells), BC setup +14.9 ps,
  WC setup -9.9 ps on 86 endpoints. The worst pairs are from the input
  ``wr_seq_plan_pop[0]`` (the write engine's plan pop, a path through that engine, 1,902.3
  ps through the pin in the budget synthesis) into the write plan queue's flops (-9.9 and
  -4.6 ps, 8 and 9 cells): the budget leaves the sequencer its synthesized 97.7 ps stretched
  to 102.7 ps, and the layout's input buffer and the wires to the queue's flops take more.
  The feed-through outputs (the 22 plan attribute bits) still miss, by up to 9.0 ps
  (``regs_all_cfg[289]`` to ``seq_wr_plan[60]``): the flow put no output buffer on them, as
  intended, but the synthesis buffer between the two port nets stayed and was upsized by
  the timing repair (a ``BUFx6f``, 28.4 ps at no load), so the path is the input buffer
  (21.5 ps) and that buffer, 50 ps against a window of 41.0 ps, where the first attempt
  had two port buffers of 43 ps against 36.2 ps. The feed-through rule as written does not
  end the miss: a feed-through without any buffer (the output pin on the input's net)
  would be the next step in ``syn/link-bringup/feed_through.tcl``, and the RTL end of it is
  the plan attribute field itself (the write engine takes the attributes from the register
  bank, so the field has no load: giving the plan no copy of them, or a register on it).
  Best figure over the two attempts: -6.1 ps (first), -9.9 ps (second).
- ``ut_pack`` (the egress packer; first layout on this RTL): every net routed, 0 DRC, hold
  clean, WC setup -143.8 ps and BC setup -79.5 ps on 3 endpoints, all from the input
  ``lbuf_pack_rd_en`` (to ``pack_lbuf_rd_valid``, ``pack_lbuf_pop_valid``,
  ``pack_lbuf_chan``; 5 to 11 cells). ``ut_dma_top`` ties that input to 1 for the egress
  packer (and for the latency copy packer), so in the budget synthesis its driver is a
  tie cell and the timer gives it no time: the table gives it the top level's delay (600
  ps), and the outputs it reaches have budgets that end at 581.8 to 897.8 ps. The same
  missing case as the constant input of ``ut_desc_fetch_store`` (What was not run): the
  rule has no budget for a constant input on a path through a unit. A constant input
  needs none in the assembled design; giving it the earliest time (``t`` = 0), or a case
  analysis of its value in the unit's SDC, is a change of the rule
  (``scripts/pnr_budget.py``, ``syn/budget.tcl``) not made here. No second attempt.
- ``ut_pack_COPY_1`` (the two copy packers as one layout; first layout on this RTL): every
  net routed, 0 DRC, hold clean, WC setup -118.3 ps and BC setup -13.7 ps on 2 endpoints.
  The worst is from the input ``lbuf_pack_pkt[1]`` through 8 cells to the output
  ``pack_lbuf_chan``: the table merges the two instances port by port, each port taking
  the tighter budget (``scripts/pnr_budget.py``), so this path gets the input time of the
  bulk copy packer (748.3 ps) and the output time of the latency copy packer (829.3 ps),
  81.0 ps, while each instance alone leaves 139.1 ps (bulk) and 206.1 ps (latency) for it
  (112.1 ps in the budget synthesis of the bulk copy packer). The merge is sound for paths
  from a flop to an output or from an input to a flop, not for a path from an input to an
  output; budgets per instance (two layouts, or one layout against the tighter window of
  each path) would be the change, in ``scripts/pnr_budget.py``, not made here. The second
  pair, -9.8 ps, is the flop output ``pack_egr_beat[26]`` (8 cells after the output queue's
  read pointer, a budget of 392.9 ps from the reference clock). No second attempt.
- ``ut_lbuf_slots`` (first layout on this RTL; a layout started on the table of
  ``bf3ae55`` was killed by the kernel's out-of-memory killer in its detailed router, 3.0
  GB resident, the machine's memory taken by other work, and is not counted): every net
  routed, 0 DRC, hold clean at both corners, BC setup +42.9 ps, WC setup -29.2 ps on 48
  endpoints. Of the five start and end pairs that fail, four are flop outputs
  (``head[66]``, ``head[85]``, ``head[97]``, ``cp_rd_en``; -29.2 to -21.0 ps): their
  budgets are 100 to 134 ps from the reference flop's clock (``head[66]``: 93.2 ps from
  the clock to the pin in the budget synthesis, a flop and an inverter with no wires, on a
  path of 1,860.4 ps, so stretched to 100.2 ps), and the layout spends 127.4 ps on the
  flop's clock-to-output at its load (84.6), the inverter (18.7) and the output port buffer
  (24.1), the buffer that the reserve stands for. The fifth is the input ``wr_done_word[4]``
  to ``head_ready_q`` (-26.8 ps, 21 cells), on the bank write report of the chain under
  Misses and proposals (1,974.8 ps through the pin, so the unit's side is its synthesized
  delay stretched by 1.3 %). No second attempt yet.

Earlier layouts
^^^^^^^^^^^^^^^

The tables below are those of the page before the ECC and CRC32C RTL; their run folders
are not kept, so ``scripts/pnr_table.py`` does not regenerate them, and none of them is a
figure of the current RTL.

Measured by ``make pnr UNIT=<unit> NUM_CORES=2`` with the committed port budget table, at
most two layouts at a time on a shared machine (load of 12 to 31 on 8 cores); the tables
are the output of ``python3 scripts/pnr_table.py`` with the units named. *Revision* is the
commit laid out (``revision.txt``): the RTL of all of them is that of ``96754e5``; the
units being changed by others (``ut_lbuf``, ``ut_pack``, ``ut_wr_eng``, ``ut_sched``,
``ut_rd_eng``) were laid out on that RTL too. *Cells (layout)* and *Area* are from the final
layout (physical-only cells such as taps and fill excluded); *Cells (synth)* from the
flow's synthesis of the unit in the same run. *Run time* is the layout from floorplan to
the end of the flow (synthesis and the report excluded) and *Memory* the peak resident size
of the flow's largest step.

======================  =============  ==============  ==========  ===  ======  ========  ======  ============
Unit                    Cells (synth)  Cells (layout)  Area (um2)  DRC  Routed  Run time  Memory  Revision
======================  =============  ==============  ==========  ===  ======  ========  ======  ============
``ut_chan_ctl``         208            273             29.2        0    yes     3 min     1.1 GB  ``0548de0``
``ut_desc_fetch_ctx``   40             60              7.6         0    yes     3 min     0.9 GB  ``0548de0``
``ut_sched``            516            609             68.3        0    yes     6 min     1.2 GB  ``0548de0``
``ut_ingress``          828            978             129.9       0    yes     5 min     1.2 GB  ``0548de0``
``ut_egress``           908            1,028           145.3       0    yes     6 min     1.2 GB  ``bceb4ab+``
``ut_lbuf_pkt``         1,276          1,424           182.1       0    yes     6 min     1.3 GB  ``0548de0``
``ut_rd_eng``           1,500          1,840           256.4       0    yes     12 min    1.5 GB  ``0548de0``
``ut_desc_fetch_walk``  2,382          2,816           349.4       0    yes     18 min    1.6 GB  ``0548de0``
``ut_pack``             5,636          5,637           812.5       0    yes     22 min    3.3 GB  ``0548de0``
``ut_regs``             7,710          8,961           1,190.4     0    yes     25 min    3.1 GB  ``0548de0``
``ut_cpl``              19,099         19,016          2,766.5     0    yes     166 min   6.3 GB  ``4498bdb``
``ut_xfer_seq``         15,896         16,134          2,345.8     0    yes     42 min    5.5 GB  ``52db2da``
======================  =============  ==============  ==========  ===  ======  ========  ======  ============

Worst slack / total negative slack in ps, final layout, all paths of ``clk`` (and ``pclk``
in ``ut_regs``), against the unit's port budgets:

======================  ============  ============  ===========  ===========
Unit                    WC setup      BC setup      WC hold      BC hold
======================  ============  ============  ===========  ===========
``ut_chan_ctl``         -1.4 / -1.4   +76.0 / 0.0   +54.7 / 0.0  +24.0 / 0.0
``ut_desc_fetch_ctx``   +28.9 / 0.0   +106.4 / 0.0  +35.5 / 0.0  +19.7 / 0.0
``ut_sched``            +116.3 / 0.0  +214.5 / 0.0  +75.8 / 0.0  +34.9 / 0.0
``ut_ingress``          +41.4 / 0.0   +112.1 / 0.0  +38.6 / 0.0  +17.6 / 0.0
``ut_egress``           +87.9 / 0.0   +166.4 / 0.0  +37.0 / 0.0  +17.8 / 0.0
``ut_lbuf_pkt``         +1.7 / 0.0    +167.3 / 0.0  +56.4 / 0.0  +25.8 / 0.0
``ut_rd_eng``           +14.7 / 0.0   +38.5 / 0.0   +17.7 / 0.0  +9.2 / 0.0
``ut_desc_fetch_walk``  +86.5 / 0.0   +154.8 / 0.0  +38.7 / 0.0  +18.0 / 0.0
``ut_pack``             +23.6 / 0.0   +50.2 / 0.0   +39.9 / 0.0  +20.4 / 0.0
``ut_regs``             +31.3 / 0.0   +108.9 / 0.0  +43.7 / 0.0  +19.7 / 0.0
``ut_cpl``              +83.4 / 0.0   +154.1 / 0.0  +39.3 / 0.0  +14.8 / 0.0
``ut_xfer_seq``         -6.1 / -30.9  +15.8 / 0.0   +17.9 / 0.0  +7.0 / 0.0
======================  ============  ============  ===========  ===========

``ut_xfer_seq`` was laid out alone with ``make pnr UNIT=ut_xfer_seq NUM_CORES=2`` on
revision ``52db2da`` against the port budgets of ``bf3ae55`` (the version 2.0 RTL, before
the ECC and CRC32C changes), read by ``python3 scripts/pnr_table.py ut_xfer_seq``, which
fails it (layout has violations): every net routed, 0 DRC, hold clean at both corners, WC
setup -6.1 ps on 12 endpoints. The worst path is a wire through the unit: the input
``regs_all_cfg[288]`` through its input buffer and an output buffer to the output
``seq_wr_plan[59]`` (a configuration bit the write plan carries), 43 ps of port buffers
between an input budget of 1,363.8 ps and an output budget that leaves 1,574.7 ps. A path
from a unit input straight to an output gets both budgets of the rule, which leave it
only the two port buffers and the reserve; the next change is to register that field in
the plan or to budget such pins as one. First attempt; not repeated.

Every path between units in these figures is met only by the rule: each unit meets its own
side of a boundary, and the two sides add up; no timing of the assembled layouts was run.

Ten of the twelve units have every net routed, no router DRC violation and no negative
slack, setup or hold, at either corner (``ut_pack`` and ``ut_regs`` finished after 13:30,
read by ``python3 scripts/pnr_table.py ut_pack ut_regs``); ``ut_chan_ctl`` misses setup at WC by 1.4 ps (below) and ``ut_xfer_seq`` by 6.1 ps (above).
``ut_cpl`` was laid out later, alone with ``make pnr UNIT=ut_cpl NUM_CORES=2`` on revision
``4498bdb`` against the same port budget table (the completion writer's RTL is the same in
every later revision up to this page's); its detailed router took five iterations from
4,021 violations to 0 in 166 minutes on a loaded machine; read by ``python3
scripts/pnr_table.py ut_cpl``. Its smallest margin is the output ``cpl_seq_room`` (+83.4
ps at WC setup, a flop through one inverter and the port buffer).
``ut_egress`` was laid out from the working tree just before commit ``0548de0``: its
``rtl/`` and ``syn/`` files were those of that commit (the commit added page text only).
The smallest margins: ``ut_lbuf_pkt`` +1.7 ps at WC setup, from the input ``pop_lat`` (the
egress packer's latency-order pop) through 12 cells to the output ``room_eg`` (the egress
order's room, to ``ut_lbuf_slots``), a path from an input to an output; ``ut_rd_eng`` +14.7
ps at WC setup on the flop output ``rd_lbuf_land`` and +9.2 ps at BC hold from the input
``seq_rd_cmd`` to the output ``rd_lbuf_alloc`` (one cell). The hold figures of 9 to 56 ps
are set by the flow's hold repair, which aims at 20 ps (``ut_rd_eng``'s BC hold is below
that: the repair works on its estimate before detailed routing).

Misses and proposals
~~~~~~~~~~~~~~~~~~~~

- ``ut_chan_ctl``: -1.4 ps at WC setup (one endpoint), on the output ``ctl_all_cmd[2]``,
  a port on the chains longer than the period (above): its budget, 135.8 ps from the
  reference flop's clock, is its synthesized flop-to-output delay shrunk by the chain's
  factor, and the layout's output buffer (25.4 ps) came on top. Best figure on this table:
  -1.4 ps. On the first table (window midpoint, no clock reference) it had -31.0 ps; on a
  second one (a 100 ps clock latency allowance in place of the reference pin) +23.3 ps.
  Laid out once on this table, not again: the miss is that of the chain, not of the
  unit. On the RTL and table of ``87acb3a`` it is clean (+6.6 ps, Results).
- The two chains of four boundaries (above) do not fit the period with the rule's
  reserves: a register on one of their outputs (``egr_pack_ready``, ``wr_cp_ready``,
  ``pack_lbuf_rd_valid``, ``wr_done_word``) would split them. Taken after this table, in the
  version with the copy lanes: each packer registers its output queue's pop before it
  returns the entry to the issue stage (:doc:`units/pack`, flow control), so neither ready
  reaches ``pack_lbuf_rd_valid`` in the same cycle; the chains end at that register, and
  what is left into the head registers starts at the packer's flops (and at
  ``ctl_all_cmd``'s drain, a flop of ``ut_chan_ctl``, through the packer, the bank array and
  the slot table: three boundaries). ``make pnr-budgets`` was run again on revision
  ``5b40231`` and failed in the budget synthesis's Yosys step (``ERROR: No such module:
  ut_chan_ctl.u_ctl``): the flow hands a command-line variable to its sub-make through
  ``$(shell echo "...")`` inside ``bash -c '...'``, so the ``$`` of the kept module names
  (``ut_chan_ctl$ut_dma_top.u_ctl``) was expanded by a shell on the way. ``syn/syn.mk`` now
  escapes it for both shells and the sub-make, and lists the latency copy packer
  ``u_pack_cl`` (with ``u_pack_cp`` one layout unit, ``ut_pack_COPY_1``, whose budget per
  port bit is the tighter of the two instances: ``scripts/pnr_budget.py``). Run on revision
  ``bf3ae55`` (``make pnr-budgets NUM_CORES=2``, 10 minutes): the sized top level has no
  setup violation (``repair_timing``: none found); with the 40 ps reserves the longest
  path between units is 2,078.4 ps, through ``ut_lbuf_banks`` ``rd_phase[3]``, and 10 unit
  ports are on paths longer than the period: ``ut_chan_ctl`` ``ctl_all_cmd`` (out),
  ``ut_pack_COPY_1`` ``ctl_all_cmd`` and ``lbuf_pack_rd_bank`` (in),
  ``pack_lbuf_rd_valid`` (out), ``ut_lbuf_banks`` ``rd_phase``, ``wr_done``,
  ``wr_done_word`` (out) and ``rd_valid`` (in), ``ut_lbuf_slots`` ``wr_done`` and
  ``wr_done_word`` (in). That is the chain left above, in both copy packers: the bank phase
  (a flop of the bank array) or the drain command into the copy packer's bank read
  request, into the bank arbitration, whose write decision depended on the request, and
  out as the write report into the slot table's written-beat mask: three boundaries, 120
  ps of reserves. A change that ends the chain at the bank's enable was
  tried: the bank array keeping writes off a bank in each of its phase cycles whether or
  not the consumer reads (the write-queue bound's proof holds with phase cycles in place
  of read cycles), so that the write decision and report depend on its own flops only.
  ``lat_class_both`` (``make test`` selection, chiplet-io) then measured the latency-class
  copy at 16 cycles in its worst sample against 15 before (bound 16): a landing write that
  meets an unused phase of its bank waits a cycle, and the cut-through read of that beat
  with it. The change was not kept. Taken instead, on revision ``df3c8db``: every packer
  registers a read request (``pack_lbuf_rd_req``, a flop set for each cycle in which a read
  may come, from the issue stage's state of the cycle before) and reads only with it, and
  the bank array keeps the writes off a consumer's phase bank only in a cycle with that
  consumer's request (:doc:`units/pack`, read request; :doc:`units/lbuf`, claims): its write
  decision and its write report to the slot table depend on flops only, and the read
  decision reaches only the bank enables. A request without a read costs a landing write a
  cycle, never a read cycle. ``lat_class_both`` (chiplet-io, seed 1) measured the
  latency-class copy at 15 cycles in its worst sample (11 samples, 8 saturated; bound 16),
  as before the change, and the read-side latency class at 6 cycles (bound 8);
  ``lat_copy_preempt`` 15 cycles (bound 16). ``make pnr-budgets BUILD=build/chain
  NUM_CORES=2`` on ``df3c8db`` (the committed table, generated by it; about 55 minutes on
  the shared machine): the sizing took the top level from a worst setup slack of -16.0 ps
  to no violation (29 cells resized, 7 cloned; the resizer's last worst slack 49.1 ps, at
  the CRC32C tag counter ``u_crc_tags.cnt_q``, short of its 100 ps aim); with the reserves
  the longest path between units is 2,032.4 ps, through ``ut_wr_eng`` ``wr_crc_valid``,
  **32.4 ps over the period**, and 4 unit ports are on paths longer than the period:
  ``ut_ingress`` ``ingr_wr_beat`` (out, driven after the unit's flops), ``ut_wr_eng``
  ``ingr_wr_beat`` (in), ``wr_crc_beat`` and ``wr_crc_valid`` (out, from that input): the
  ingress beat through the write engine's ingress aligner into the ingress CRC32C feed of
  ``ut_dma_top`` (two unit boundaries and the top level's CRC tag logic, which is in no
  layout unit), a path of the CRC32C change, not of the chain above. The bank read chain is
  no longer among the paths over the period: the longest path through a copy packer's pin
  is 1,947.4 ps (``u_pack_cl`` ``ctl_all_cmd``), through the bank phase 1,843.1 ps
  (``rd_phase`` into ``u_pack_cl``). The 4 ports are the misses of the rule in
  link-bringup; no unit was laid out on this table.
- The reserve of the rule is in neither unit's budget, while the port buffers it stands
  for are in the unit layouts; giving each side half of it (20 ps at each pin) would be the
  next change of the rule. It loosens every unit's budgets, so a layout that meets this
  table meets that one too. The four flop outputs on which ``ut_lbuf_slots`` misses on
  ``87acb3a`` (-29.2 to -21.0 ps, Results) are of this kind: 20 ps at the pin would leave
  them at -9.2 to -1.0 ps. The feed-through rule (floorplan section) applies the same
  reading to one case only: a feed-through output gets no port buffer, the port delays
  are unchanged.
- Two gaps of the budget rule found on ``87acb3a`` (Results, What was not run): a constant
  input (a tie cell in the assembled design) on a path through a unit gets the top level's
  delay, so ``ut_pack`` (-143.8 ps) and ``ut_desc_fetch_store`` (-173.6 ps estimated)
  miss on paths that do not exist in the assembled design; and the two copy packers'
  budgets, merged port by port, leave a path from an input to an output less than either
  instance has (``ut_pack_COPY_1``, -118.3 ps). Proposed: a constant input at the earliest
  time (or a case analysis of its value), and the merge per path (or one layout per
  instance); both are changes of ``scripts/pnr_budget.py`` and ``syn/budget.tcl``.
- ``ut_lbuf_slots`` on ``87acb3a``: -26.8 ps at WC setup from ``wr_done_word[4]`` (the bank
  write report, on the bank read chain of the second bullet above, 1,974.8 ps through the
  pin) into the consumer head register ``head_ready_q`` (21 cells in the layout). The
  registered read request taken on ``df3c8db`` (that bullet) makes the write report depend
  on flops only; ``ut_lbuf_slots`` was not laid out on that revision.

What was not run
----------------

On the committed table (``be1fe48``) and this page's constraints, the eleven units of the
first results table above are laid out (Results); on the table of ``20d9651``,
``ut_desc_fetch_ctx`` (clean) and ``ut_regs`` (two input pins failing). On the RTL of ``87acb3a`` (revisions ``0f5ecb5`` and ``fc6074d``), on the earlier
constraints, at the time of this page:

- laid out: ``ut_desc_fetch_ctx``, ``ut_sched``, ``ut_egress``, ``ut_ingress``,
  ``ut_lbuf_pkt``, ``ut_rd_eng``, ``ut_desc_fetch_walk`` and ``ut_chan_ctl`` (on
  ``fc6074d``) clean; ``ut_lbuf_slots`` (WC setup -29.2 ps), ``ut_xfer_seq`` (-9.9 ps),
  ``ut_pack`` (-143.8 ps, a constant input) and ``ut_pack_COPY_1`` (-118.3 ps, the merged
  budget of its two instances); Results above;
- not finished: ``ut_desc_fetch_store`` (22,154 cells after the flow's synthesis). Its
  detailed router was killed by the kernel's out-of-memory killer after 20 minutes, 6.9 GB
  resident, in its first iteration with 2,941 violations open (the machine's memory was
  taken by other work); not started again. No figure after routing. After global
  routing the flow's estimate had -173.6 ps at WC setup from the input
  ``asm_store_desc[3]`` to the output ``fetch_seq_desc[3]`` (four cells): in the budget synthesis that bit of the assembly's descriptor is a
  constant (a tie cell behind a buffer), which the timer leaves without a time, so the
  table gives the input the top level's delay (600 ps), while the output's budget, from
  the other paths through it, ends at 555.6 ps. The rule has no case for a constant on a
  path through a unit; such an input would need its own budget (or a case analysis of its
  value), a change of ``syn/budget.tcl`` and ``scripts/pnr_budget.py`` not made here.
- stopped: ``ut_wr_eng``, after its clock tree (47,824 cells after the flow's synthesis):
  past the 40,000 cells of the rule, and its detailed routing would need more memory than
  the shared machine had free (``ut_cpl``, 19,016 cells, took 6.3 GB). Its blocks
  (``ut_wr_align`` three times, ``ut_wr_buf``, ``ut_wr_issue``, ``ut_wr_btrack``) are to
  be layout units, with ``ut_wr_eng`` a parent kept as hierarchy in the budget synthesis;
  the unit list and the budget table are not changed yet. After the clock tree the flow's
  estimate had -27.3 ps at WC setup, from the input ``seq_wr_desc[1]`` to the output
  ``wr_ingr_desc[1]``.
- not run: ``ut_lbuf_banks`` (30,616 cells in the budget synthesis), ``ut_regs``
  (16,601; laid out since on ``3c3a0f7``, above), ``ut_cpl`` (29,700; laid out since on
  ``fde955d``, above) and ``ut_desc_fetch_asm`` (26,398, never laid out to the end): the units past about 15,000 cells need 5 to 7 GB in detailed routing,
  more than the shared machine kept free (two of the runs above were killed for it).
- not in any layout unit: the logic of ``ut_dma_top`` itself (44,203 cells in the budget
  synthesis: the rate regulator, the fill generators and merges, the CRC32C tags and
  ports); the unit list has no entry for them.

- ``ut_dma_top`` whole (154,715 cells) and chiplet-io: not laid out.
- ``make -k pnr`` over the whole list was not run as one command: the units were run one
  by one with ``UNIT=<unit>``, two at a time.
- Hold checks and the fast corner are not part of ``synth``; its recovery and removal
  figures are those of unbuffered reset nets.

What a release layout still lacks:

- The layouts listed above as running or not run, and clean layouts of the units listed
  as misses.
- A timing of the assembled design after layout: each unit is timed against its budgets,
  which add up across every boundary by the rule, but the assembled layouts (the units'
  extracted parasitics, the wires between them, the top level's clock tree) are not timed,
  nor the recovery and removal paths from the reset synchronizers of ``ut_dma_top``, nor
  the logic of ``ut_desc_fetch`` and ``ut_lbuf`` between their blocks and of ``ut_dma_top``
  itself (in no layout).
- The top-level test and the start from X of the synthesized link-bringup netlist are the
  section Gate-level and X-start above: they run on the netlist after synthesis, not on a
  netlist after layout, which does not exist for the whole design.

