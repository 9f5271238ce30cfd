Read engine (rd)
================

Function
--------

``ut_rd_eng`` issues the read bursts of the data port. It takes one burst command per cycle
from the sequencer, allocates the burst's landing slot in the same cycle, issues the AR from
flops with ARID = channel, keeps RREADY high whenever out of reset and passes every R beat,
registered, to the landing buffer. It counts the bursts of each channel that are queued or
outstanding and reports the read room to the scheduler. It holds no data beyond one R beat:
the landing buffer owns the slots, their order and the first failing response of each burst.

Interfaces
----------

See :doc:`../interfaces` (sequencer, scheduler inputs; read engine and landing buffer):

- ``seq_rd_valid``, ``seq_rd_cmd`` (no ready) and ``rd_sched_room`` (registered);
- ``rd_lbuf_alloc_valid`` = ``seq_rd_valid`` with ``rd_lbuf_alloc`` derived from the
  command in the same cycle; ``lbuf_rd_alloc_slot`` is not used here (landing follows each
  channel's list order in the landing buffer, ARID = channel);
- ``rd_mar_valid``, ``rd_mar``, ``mar_ready`` (AR) and ``mr_valid``, ``rd_mr_ready``, ``mr``
  (R) of the data port;
- ``rd_lbuf_land_valid``, ``rd_lbuf_land``: the R beat one cycle after its handshake;
- ``rd_ctl_busy`` (from flops) and ``ctl_all_cmd`` (not used: see drain below).

Command decode
--------------

For a command with ``bytes`` not 0:

===================  ====================================================================
Field                Value
===================  ====================================================================
first_lane           ``addr`` bits ``LANE_W-1:0`` for INCR, 0 for FIXED (keyhole)
ARID                 channel, zero-extended to 6 bits
ARADDR               ``addr`` (INCR); ``addr`` with bits ``LANE_W-1:0`` cleared (FIXED)
ARLEN                ``(first_lane + bytes - 1) >> LANE_W``, that is beats - 1 with
                     beats = ceil((first_lane + bytes) / DATA_BYTES); one add of
                     ``BBYTES_W`` bits and a shift, no divide
ARSIZE               ``AXI_SIZE_DATA``
ARBURST              INCR, or FIXED for a keyhole command
ARLOCK               0
ARCACHE, PROT, QOS   ``attr.cache``, ``attr.prot``, ``attr.qos`` of the command
===================  ====================================================================

The slot metadata carries ``chan``, ``first_lane``, ``bytes``, ``fixed``, ``lat``,
``pkt_first``, ``pkt_last``, ``desc_last`` and ``err = ERR_OK``. A command with ``bytes = 0``
(null burst) allocates its slot and issues no AR. The 4 KB and burst-length rules are the
sequencer's: a command never spans more than ``BURST_BYTES`` from its burst-aligned start, so
ARLEN is at most ``BURST_BEATS - 1``; the checker asserts both.

Pipeline and latency
--------------------

- Command in cycle G+1 (sequencer stage 1, :doc:`../interfaces`): slot allocated in G+1, AR
  register loaded at the end of G+1, ARVALID visible in G+2 when the AR register is empty
  or its burst is taken in G+1 and the FIFO is empty. Otherwise the command waits in the AR
  FIFO behind the register (order kept: the register always loads the oldest command).
- ARVALID and the AR payload hold until ARREADY.
- R handshake in cycle T: ``rd_lbuf_land_valid`` and ``rd_lbuf_land`` (``chan`` = RID,
  data, resp, last) visible in T+1.

State and storage
-----------------

===============================  ================================  =======================
Item                             chiplet-io                        link-bringup
===============================  ================================  =======================
AR register                      79 bits + valid                   63 bits + valid
AR FIFO (``ut_fifo``, flops)     3 x 79 bits                       3 x 63 bits
R landing register               519 bits + valid                  68 bits + valid
RREADY flop                      1                                 1
queued, outstanding totals       3 + 6 bits                        3 + 3 bits
per channel queued, outstanding  16 x (3 + 6) bits                 2 x (3 + 3) bits
room register                    6 bits                            5 bits
===============================  ================================  =======================

No RAM. Control state has the asynchronous reset; the AR payload and the landing register
are datapath registers with enables.

Flow control
------------

The AR queue is the AR register and a 3-entry FIFO (4 entries). Commands queued (AR register
and FIFO) plus bursts outstanding (AR taken, RLAST not yet received) are the bursts in
flight. The registered room is::

   rd_sched_room = min(4 - queued, RD_BURSTS - queued - outstanding)

computed from the counts after the cycle's command, AR handshake and RLAST, so it includes
every allocation up to the previous cycle. Counting queued commands against ``RD_BURSTS``
keeps bursts outstanding at or below ``RD_BURSTS`` once the queued ones are issued. The
scheduler subtracts its grants in flight; the checker asserts that the FIFO is never written
when full. A null burst uses no AR entry and no room.

RREADY is a flop that is set in the first cycle after reset and stays high: every burst has
its landing slot before its AR is issued, so no R beat ever waits.

Ordering
--------

Commands leave as AR in command order. ARID = channel, so each channel's bursts return in
issue order while channels may return out of order and interleave beat by beat; the landing
buffer lands each beat at its channel's next landing slot.

Errors
------

The read engine passes RRESP with each beat; the landing buffer keeps the first failing
response of each burst (see :doc:`lbuf`).

Drain, halt, abort
------------------

None changes the read engine: a command already taken is issued, and every burst completes
on the bus. The landing buffer discards the data of a draining channel and frees its slots.
``ctl_all_cmd`` is therefore not used.

Busy vector
-----------

``rd_ctl_busy[c]`` is high while a command of ``c`` is in the AR register or the FIFO (per
channel queued count), a burst of ``c`` is outstanding (per channel outstanding count), or the
landing register holds a beat of ``c``. All three are flops.

Assertions
----------

``ut_rd_eng_chk`` (bound to ``ut_rd_eng``): ARVALID held until ARREADY with a stable payload;
no INCR burst across a 4 KB boundary; ARLEN at most ``BURST_BEATS - 1``; FIXED bursts at the
word address; ARID a channel, ARSIZE the data width, ARLOCK 0; RREADY high whenever RVALID is
high; every R beat on a channel with a burst outstanding; RLAST exactly on the expected beat
of the channel's oldest burst (a per-channel FIFO of expected beat counts kept in the checker
from the AR handshakes); at most ``RD_BURSTS`` bursts outstanding (counted in the checker);
the AR FIFO never written when full; the queued count equal to the AR register and FIFO
occupancy; the room never above ``RD_BURSTS``; command channel and byte count in range.

What was run
------------

Lint (Verilator ``-Wall`` and slang) of the whole design with the checkers, both
configurations: no warning in this unit. Yosys elaboration (``read_slang``, ``proc``,
``check -assert``, latch count) of the whole design in both configurations, chiplet-io with
the RAM macros read as blackboxes: no problem. Private simulations (not part of the
project's suite), both configurations, assertions on, random initial state, many seeds:
the read engine together with the landing buffer, an AXI read slave model (random ARREADY,
random latency, bursts of different IDs returned out of order and interleaved beat by beat,
random OKAY, EXOKAY, SLVERR and DECERR responses) and an in-order consumer. Every AR was
compared with an independently computed expectation (ID, address, ARLEN, size, burst type,
attributes); ARVALID was checked to be visible the cycle after each command that found the
AR queue empty; RREADY was never low while RVALID was high; the room returned to its reset
value at the end of every run.

Not in this release
-------------------

- No use of ``ctl_all_cmd``: the read engine cannot cancel a queued command of a draining
  channel (the command is issued and its data discarded by the landing buffer).
