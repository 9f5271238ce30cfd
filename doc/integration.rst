Integration
===========

Top level
---------

``ut_dma_top`` (``rtl/top/ut_dma_top.sv``) has no parameters: the configuration is a
parameter set of ``ut_cfg_pkg`` chosen by the build. ``rtl/chiplet_io.f`` builds the main
configuration; ``rtl/link_bringup.f`` defines ``UT_CFG_LINK_BRINGUP`` and builds the
smallest. Both list the same sources (``rtl/ut_dma.f``). The top level checks the set at
elaboration (stream width equal to data width, channel count, widths, burst length, slot
counts, reservations).

Ports
-----

=====================  =====================================================================
Group                  Signals
=====================  =====================================================================
clocks and resets      ``clk``, ``rst_n`` (core); ``pclk``, ``presetn`` (APB). Resets are
                       active low and asynchronous; each is synchronized inside
                       (asynchronous assert, synchronous deassert, two flops).
APB4 slave             ``psel penable paddr[15:0] pwrite pwdata[31:0] pstrb[3:0]
                       pprot[2:0] prdata[31:0] pready pslverr`` on ``pclk``
descriptor port        AXI4 manager ``d_*``: AW, W, B, AR, R; data DESC_PORT_W bits (128 in
                       chiplet-io, 64 in link-bringup); 6-bit IDs; ADDR_W-bit addresses.
                       AR/R carry descriptor fetches (ARID = channel), AW/W/B completion
                       records and MSI writes.
data port              AXI4 manager ``m_*``: AW, W, B, AR, R; DATA_W bits (512 / 64);
                       6-bit IDs (= channel); INCR and FIXED bursts; LEN, SIZE, BURST,
                       LOCK (always 0), CACHE, PROT, QOS from the channel's AXI_ATTR.
egress stream          AXI4-Stream manager ``eg_tdata eg_tkeep eg_tlast eg_tid eg_tvalid
                       eg_tready``; TID = channel
ingress stream         AXI4-Stream subordinate ``in_tdata in_tkeep in_tlast in_tdest
                       in_tvalid in_tready``; TDEST selects the channel
interrupt              ``irq``: level, registered (the physical function's line)
group interrupts       ``irq_grp[NUM_GROUPS-1:0]``: one level line per channel group (8 in
                       chiplet-io, 2 in link-bringup), registered, for the virtual function
                       of that group's page (:doc:`registers`, section "Channel groups")
=====================  =====================================================================

Read return order of the descriptor port: the subordinate (or interconnect) may return the
read bursts of different IDs in any order and interleave their R beats beat by beat; the
beats of one ID come in issue order, as AXI4 requires. ARID is the channel; the fetcher
assembles the descriptors of each channel with a fetch in flight in a context of its own
and takes every beat (RREADY high). ``ut_desc_fetch_chk`` checks in simulation that every
beat belongs to a fetch in flight of its ID and that RLAST ends each burst on beat ARLEN + 1.
The data port has no constraint on the return order either.

All AXI and AXI4-Stream outputs are driven from flops. Inputs of the AXI ready and valid
signals enter logic of the owning unit; the egress TREADY enters one register stage.

Clocks and the crossing
-----------------------

``clk`` and ``pclk`` are unrelated. The only crossing is the handshake synchronizer of the
register port (``ut_cdc_handshake``), whose levels pass ``ut_sync_bit`` two-flop
synchronizers and whose resets pass ``ut_reset_sync``. Its request and response buses are
not synchronized: each is loaded on the source edge that toggles its level and captured in
the destination domain two destination-clock edges after the first synchronizer flop has
taken the level (the request bus through the register bank's address decode into the
bank's first stage, the response bus into the APB read data and PSLVERR registers), and it
stays unchanged until the transfer after it, which starts only once the handshake has
returned to zero both ways.

``syn/ut_dma_top.sdc`` therefore declares no clock group. Its exceptions for the crossing:

- false paths from the other clock into the synchronizer flops (the register ``sync_q`` of
  ``ut_sync_bit``: the first flop of each level synchronizer, and both flops of each reset
  synchronizer, whose asynchronous reset comes from the other domain);
- every other path between the clocks (the two buses) bounded by one period of the
  capturing clock, from the launching flop's clock pin to the capturing flop with its setup
  time and without clock latency (``set_max_delay -ignore_clock_latency``, OpenSTA's form of
  ``-datapath_only``): the second period of the two is the margin for the skew between the
  two clock trees and for the synchronizer's sampling;
- no hold check between the clocks (false paths for hold): the buses are stable around
  every capture by the handshake.

The synchronizer flops are behind ``ut_sync_bit``, which an integrator replaces with the
library's synchronizer cell. The SDC finds them by their register name (``sync_q``); with a
library cell in their place, the false paths are set on that cell's first stage (and its
reset) instead, and the bound on the buses stays, as the buses pass no synchronizer.

Resets
------

``rst_n`` resets the core domain, ``presetn`` the APB domain; each is synchronized inside
(asynchronous assertion, deassertion after two flops of its own clock). The two resets are
independent: either may be asserted alone, for any length, at any time, or both together,
and their deassertions may come in any order. The register crossing (``ut_cdc_handshake``,
see :doc:`units/common`) has each half reset by its own domain's reset only; the reset state
of each domain reaches the other through the common cells (``ut_reset_sync``,
``ut_sync_bit``), and the crossing resynchronizes itself after either reset.

- ``presetn`` alone, while the core runs: the crossing returns to idle. An access whose
  request the core had already taken completes in the core once, with its own address and
  data; an access whose request the core had not yet taken never reaches it. No other
  register write, doorbell or control request is made in the core. The first access after
  ``presetn`` is released waits (PREADY low) until the crossing sees the core idle, then
  proceeds normally.
- ``rst_n`` alone, while an APB access waits with its request in the crossing: the access
  completes with PSLVERR = 1 and PRDATA = 0, PREADY high at the latest in the pclk cycle
  after the fourth rising pclk edge that follows the assertion of ``rst_n`` (the edge that
  samples PREADY is the fifth), however long the core reset lasts.
- An APB access started while the crossing sees the core in reset waits up to 8 pclk cycles
  for the core to leave reset; it is then carried normally, otherwise it completes with
  PSLVERR = 1 and PRDATA = 0, PREADY high at the latest in the tenth pclk cycle of its access
  phase. An access that starts just after ``rst_n`` is released (the crossing sees the
  release about 4 pclk cycles later) is therefore carried, not failed.
- After ``rst_n`` is released the next access works: the crossing relinks within about 4
  pclk and 6 core clock cycles, accesses meanwhile wait with PREADY low.
- A register write that the core performed before a core reset is lost with that reset,
  whatever its APB response.

A core reset under traffic is supported (tested at the top level by ``mm2s_reset_traffic``);
the memory system behind the AXI ports is reset with the core, as an AXI manager cannot
abandon outstanding bursts.

RAM macros
----------

RAMs are behind ``ut_ram_1p`` and ``ut_ram_1r1w``. With ``SYNTHESIS`` defined, arrays over
4,096 bits are tiled from the asap7 fakeram (one-port) and fakeregfile (one-read one-write)
macros; smaller arrays and simulation use the behavioral models of the wrappers. See
:doc:`units/common` for the mapping of each array.

Constraints
-----------

``syn/ut_dma_top.sdc``, the constraints of ``ut_dma_top``:

- clocks: ``clk`` 2,000 ps, ``pclk`` 10,000 ps;
- every port but the clocks, against the clock of its domain (the APB ports and ``presetn``
  against ``pclk``, all others against ``clk``): a maximum input or output delay of 30 % of
  the period (``io_fraction``, the share of the period taken outside the block), and a
  minimum input and output delay of 0 (``hold_time``): an input may change from the clock
  edge at the port on, and an output must not change before it. An integration with other
  figures sets its own, for setup and hold;
- resets: ``rst_n`` and ``presetn`` are false paths. Their only loads are the asynchronous
  resets of the two reset synchronizers (assertion asynchronous by design); the deassertion
  reaches the domain only from each synchronizer's last flop, and that path, to every reset
  flop of the domain, is timed (recovery and removal);
- the crossing: the exceptions of the section above, no clock group.

Every exception has its reason in the file. The same file constrains a unit of the design
synthesized or laid out as its own top (see :doc:`synthesis`): a unit's ports, its reset
inputs included, then have the port budgets of the synthesis page. A unit's ``rst_n`` and
``presetn`` are the reset synchronizers' outputs: they are timed as inputs with their
budgets, and the release of the unit's reset flops is checked for recovery and removal.
Only the reset ports of ``ut_dma_top`` are false paths.

Software
--------

``sw/ut_dma_regs.h`` is the register header; ``sw/ut_dma.h`` and ``sw/ut_dma.c`` are a small
driver (ring setup, start, posting descriptors with the phase bit, doorbells, completion
polling, halt, drain, abort, interrupt acknowledge). For channel groups the physical
function assigns channels and enables groups (``ut_dma_grp_assign``, ``ut_dma_grp_enable``);
a virtual function opens its local channels at its group page
(``ut_dma_grp_chan_init``, after which every channel function of the driver works on the
sub-page) and reads its group registers (``ut_dma_grp_channels``, ``ut_dma_grp_set_irq``,
``ut_dma_grp_irq_cause``, ``ut_dma_grp_err_log``); ``ut_dma_grp_page`` and
``ut_dma_grp_chan_reg`` give the offsets. Each group page lies in its own 4 KiB, so an
integrator can map one page into each virtual function's address space.
