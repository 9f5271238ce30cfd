Read engine (rd)
================

Function
--------

``ut_rd_eng`` issues the read bursts of the data port. It takes one burst command per cycle
from the sequencer, allocates the burst's landing slot in the same cycle, issues the AR from
flops with ARID = channel, keeps RREADY high whenever out of reset and passes every R beat,
registered, to the landing buffer. It counts the bursts of each channel that are queued or
outstanding and reports the read room, and which channels hold an entry of it, to the
scheduler. A command of a draining channel
that has not reached the AR register is cancelled: it issues no AR, and its landing slot
is reported to the landing buffer, which frees it in the channel's list order. It holds no
data beyond one R beat: the landing buffer owns the slots, their order and the first
failing response of each burst.

Interfaces
----------

See :doc:`../interfaces` (sequencer, scheduler inputs; read engine and landing buffer):

- ``seq_rd_valid``, ``seq_rd_cmd`` (no ready), ``rd_sched_room`` and ``rd_sched_held``
  (registered);
- ``rd_lbuf_alloc_valid`` = ``seq_rd_valid`` with ``rd_lbuf_alloc`` derived from the
  command in the same cycle; ``lbuf_rd_alloc_slot`` is not used here (landing follows each
  channel's list order in the landing buffer, ARID = channel);
- ``rd_mar_valid``, ``rd_mar``, ``mar_ready`` (AR) and ``mr_valid``, ``rd_mr_ready``, ``mr``
  (R) of the data port;
- ``rd_lbuf_land_valid``, ``rd_lbuf_land``: the R beat one cycle after its handshake;
- ``rd_lbuf_cancel_valid``, ``rd_lbuf_cancel_chan`` (from flops): the next landing slot of
  the channel will get no beats, its command was cancelled (see drain below);
- ``rd_ctl_busy`` (from flops) and ``ctl_all_cmd`` (of which ``drain`` is used);
- ``regs_rd_ecc_inj`` and ``rd_regs_ecc_evt``: injection and events of memory ``ECC_M_RD``
  (section SEC-DED ECC).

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

The slot metadata carries ``chan``, ``first_lane``, ``bytes``, ``fixed``, ``lat``, ``copy``,
``pkt_first``, ``pkt_last``, ``desc_last``, ``err = ERR_OK`` and ``err_beat = 0`` (the
landing buffer fills both in as the beats land). A command with ``bytes = 0``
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

====================================  ============================  ===========================
Item                                  chiplet-io                    link-bringup
====================================  ============================  ===========================
AR register                           79 bits + valid               63 bits + valid
AR FIFO (``ut_fifo_ecc``, flops)      3 x (73 + 13 check) bits      3 x (57 + 7 check) bits
channel FIFO (``ut_fifo``, flops)     3 x 4 bits                    3 x 1 bits
R landing register                    519 bits + valid              68 bits + valid
RREADY flop                           1                             1
queued, outstanding totals            3 + 6 bits                    3 + 3 bits
per channel queued, cancelled         16 x (3 + 3) bits             2 x (3 + 3) bits
per channel outstanding               16 x 6 bits                   2 x 3 bits
per channel open slots                16 x 6 bits                   2 x 5 bits
cancel register, arbiter              1 + 4 bits, 4-bit pointer     1 + 1 bits, 1-bit pointer
room register                         6 bits                        5 bits
held vector                           16 bits                       2 bits
poisoned channels, ECC halt           16 + 1 + 4 bits               2 + 1 + 1 bits
====================================  ============================  ===========================

Each FIFO has its pointers and level besides; ``ut_ecc_inj`` and ``ut_ecc_evt`` add their
registers (:doc:`common`). No RAM. Control state has the asynchronous reset; the AR payload
and the landing register are datapath registers with enables.

Flow control
------------

The AR queue is the AR register and a 3-entry FIFO (4 entries). Commands queued (AR register
and FIFO) plus bursts outstanding (AR taken, RLAST not yet received) are the bursts in
flight. The registered room is::

   rd_sched_room = min(4 - queued, RD_BURSTS - queued - outstanding)

computed from the counts after the cycle's command, AR handshake, dropped FIFO head and
RLAST, so it includes every allocation up to the previous cycle. Counting queued commands
against ``RD_BURSTS`` keeps bursts outstanding at or below ``RD_BURSTS`` once the queued
ones are issued. The scheduler subtracts its grants in flight; the checker asserts that the
FIFO is never written when full. A null burst uses no AR entry and no room; nor does a
command cancelled on arrival. A cancelled command still in the FIFO keeps its entry (and
its room) until it reaches the head and is dropped, so the queued count always equals the
AR register and FIFO occupancy.

``rd_sched_held[c]`` is high while channel ``c`` holds an entry: a command of ``c`` queued
that is not cancelled (the channel's queued count above its cancelled count) or a burst of
``c`` outstanding. It is registered from the same next counts as the room, so an entry
allocated or returned shows in both in the same cycle. Cancelled commands still in the FIFO
keep their room but are held by no channel; a null burst holds nothing. The vector is an
output for verification (the top-level tests sample it; the checker asserts it); the
scheduler does not read it. The read-engine reserve of the latency class lives in the
scheduler and is kept whatever the latency class holds: while any channel is in the latency
class, a bulk burst is granted only with more than ``RD_LAT_RESERVE`` = 1 entry of
``rd_sched_room`` left after every grant in flight, so bulk bursts never hold more than
``RD_BURSTS - 1`` entries (and never the AR queue's last entry), and a channel that joins
the latency class finds an entry without waiting for a bulk burst to return (see
:doc:`sched`).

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
response of each burst and the index of that beat in the burst (``err``, ``err_beat`` of the
slot metadata, see :doc:`lbuf` and :doc:`../interfaces`). The egress packer reports the
first failing beat of a descriptor; the copy packer gives the code to the bytes of that beat
and the later ones, so that a copy's code is the first failing event in transfer order
(:doc:`pack`, :doc:`wr_align`).

Drain, halt, abort
------------------

Halt changes nothing here. Drain (and abort, which acts through its drain) stops the
channel's commands that are not yet on the bus; bursts taken by AR complete on the bus and
the landing buffer discards their data.

- *Which commands.* While ``ctl_all_cmd[c].drain`` is high, every command of ``c`` that is
  not in the AR register is cancelled: an arriving command does not enter the AR queue, and
  a FIFO head of ``c`` is popped without loading the AR register (also while the register
  waits for ARREADY). The FIFO is not searched: while ``c`` drains, a per-channel count of
  cancelled entries takes every entry of ``c`` in the FIFO (the channel's queued count less
  a command of ``c`` in the AR register); as the FIFO keeps the order, these are the oldest
  entries of ``c`` in it, so a FIFO head whose channel drains or still has cancelled entries
  is popped without an AR, and the count falls by one; the head's channel alone is looked
  up. A command already in the AR register (ARVALID high) stays until ARREADY, as
  AXI4 requires of a valid once asserted; it is issued and its data discarded. So the
  cancelled commands of ``c`` are all those after the last AR that ``c`` issues: the
  youngest of the channel, at the tail of its landing list.
- *Slot reports.* Per channel, a count of open slots (non-null commands whose slot has
  neither received its last beat nor been reported) is kept. While ``c`` drains, has no
  burst outstanding, none in the AR register and no beat in the landing register, every open
  slot of ``c`` belongs to a cancelled command and the next landing slot of ``c`` in the
  landing buffer is the oldest of them; a round-robin arbiter (``ut_rr_arb``) then picks one
  such channel per cycle, and ``rd_lbuf_cancel_valid`` / ``rd_lbuf_cancel_chan`` (registered)
  report one slot in the next cycle. The landing buffer treats it as a burst whose last beat
  has arrived (see :doc:`lbuf`). A cancelled command behind the head of another channel in
  the FIFO is reported before it leaves the FIFO: the slot frees whatever ARREADY does.
- *Timing.* A FIFO head of a draining channel leaves in the cycle it is seen. A report is
  visible two cycles after the last R beat of ``c`` is handed over to the landing buffer,
  or the cycle after the drain rises when nothing of ``c`` is outstanding or presented, then
  one per cycle (other draining channels interleave round robin).
- *End.* A cancelled entry that waits behind another channel's command keeps its FIFO
  place (and its share of the room) until it reaches the head, but it is no longer work of
  the channel: the read engine's busy bit does not count it, and a channel that starts again
  meanwhile queues its new commands behind it, which are not cancelled. (The landing
  buffer treats the drained channel's packet entries the same way: they are dead entries,
  not work of the channel, see :doc:`lbuf`.)

Busy vector
-----------

``rd_ctl_busy[c]`` is high while a command of ``c`` that is not cancelled is in the AR
register or the FIFO (the per-channel queued count above the cancelled count), a burst of ``c`` is outstanding (per
channel outstanding count), a slot of ``c`` is open (not landed, not reported), the landing
register holds a beat of ``c``, or the cancel register holds a report of ``c``. All terms are
flops.

Assertions
----------

``ut_rd_eng_chk`` (bound to ``ut_rd_eng``): ARVALID held until ARREADY with a stable payload;
no INCR burst across a 4 KB boundary; ARLEN at most ``BURST_BEATS - 1``; FIXED bursts at the
word address; ARID a channel, ARSIZE the data width, ARLOCK 0; RREADY high whenever RVALID is
high; every R beat on a channel with a burst outstanding; RLAST exactly on the expected beat
of the channel's oldest burst (a per-channel FIFO of expected beat counts kept in the checker
from the AR handshakes); at most ``RD_BURSTS`` bursts outstanding (counted in the checker);
the AR FIFO never written when full; the queued count equal to the AR register and FIFO
occupancy; the room never above ``RD_BURSTS``; command channel and byte count in range;
the AR register never loaded with a command of a draining channel (or of a poisoned one,
below) nor with a cancelled entry left in the FIFO; the channel FIFO's handshake equal to the
AR FIFO's (``a_chq_sync``); a report only for a
draining channel with no burst outstanding and none presented on AR; per channel, AR
handshakes plus reports never more than the non-null commands (counts kept in the checker).
Held vector, per channel, from the ports and the checker's counts: high in the cycle after
a non-null command accepted outside a drain, and while a burst is outstanding or presented
on AR; high only with a burst outstanding or a non-null command not yet taken by AR; it
rises only after an accepted command and falls only after an RLAST or during a drain of the
channel; in the cycle after a drain cycle it is exactly "a burst outstanding or presented".

SEC-DED ECC
-----------

Memory ``ECC_M_RD`` of the ECC registers (:doc:`../registers`, "SEC-DED ECC"). The read
engine has no RAM and no table: the per-channel counts are a few flops each and the AR
register is a single register. The queue with more than a few flops is the AR FIFO
(``AR_FIFO_DEPTH`` = 3 entries behind the AR register): it is a ``ut_fifo_ecc``
(:doc:`common`) of the AR without its ID (``axi_ax_t`` less ``AXI_ID_W`` bits: chiplet-io
73 data + 13 check bits, link-bringup 57 + 7), with the entry's channel in a small
``ut_fifo`` beside it (3 x ``CH_W`` bits, unprotected; written and popped with the AR FIFO,
asserted ``a_chq_sync``), so that a poisoned entry's channel is known from outside the
poisoned word.

- The FIFO head is decoded combinationally (the library's FIFO decodes its head register);
  the corrected AR goes to the AR register in the cycle the head is popped, so the ECC adds
  no cycle on the command to AR path (``perf_fetch_to_data``, ``perf_lat_class``).
- Single-bit error: corrected, counted at the pop.
- Uncorrectable error at the head (of a channel not draining): the entry is popped without
  an AR, its channel ``c`` gets ``ecc_evt_t.halt`` with ``halt_chan`` = ``c`` (registered)
  and ``ch_pois_q[c]`` is set. While it is set, ``c`` is stopped in the read engine as in a
  drain (``chan_stop``): its later commands are dropped on arrival and its FIFO entries
  become cancelled entries, so no further AR of ``c`` goes out and no burst of ``c`` lands
  out of its order. The landing slots of the dropped burst and of those after it stay open
  (the landing buffer receives no cancel until ``c`` drains), so ``c``'s packet in the
  egress order (or its copy descriptor) waits, and the egress (or copy) consumer with it,
  until software drains or aborts ``c``. The drain then cancels those slots (they are
  ``c``'s youngest, every older burst has landed) and ``ch_pois_q[c]`` clears once ``c`` has
  no open slot. Recovery: ABORT (or DRAIN) of ``c``, no core reset; RUN alone does not
  recover ``c`` (every burst of it would be dropped) and is not the documented way. Other
  channels' AR and R traffic is not stopped; other channels' packets behind ``c``'s in the
  egress order wait for the abort. No fatal bit is raised (the channel is always known).

Events: one instance, counted at the pop; error address = the entry's channel. Injection:
one writing instance, the FIFO write (``fifo_wr_valid``): the AR register loaded straight
from a command is not a FIFO write and takes no injection.

ECC storage: 3 x 13 check bits (chiplet-io; link-bringup 3 x 7), the channel FIFO
(3 x ``CH_W``), ``ch_pois_q`` (``NUM_CH``), the halt register (1 + ``CH_W``).

What was run
------------

SEC-DED ECC, on revision ``99ca4dd`` (its ``rtl/`` is that of ``caad420``: the
``ut_fifo_ecc`` AR FIFO, the channel FIFO, ``chan_stop`` and the ECC halt, ``a_chq_sync``;
the checker's drain input is ``chk_stop``, the drain and the poisoned channels). Top-level
runs on that revision (the read side's four memories protected
and connected to the ECC register buses; tb_top built once per configuration, the runs
started from the built simulators with the test lists' seeds and plusargs, not through
``make test``): ``ecc_rd`` (the directed injection test, both configurations) passes;
``perf_egress``, ``perf_fetch_to_data``, ``perf_doorbell``, ``perf_lat_class``,
``lat_class_both``, ``perf_copy``, ``err_halt_codes``, ``early_codes``, ``chain_length``,
``desc_interleave``, ``mm2s_drain_open``, ``drain_queued_ar``, ``mixed3_random``,
``mm2mm_rd_err``, ``lbuf_lend_drains`` (seed 1 each, both configurations: 30 of 30 pass) and, in both configurations, also ``mm2s_random``, ``mixed_random``, ``lat_copy_random``,
``lat_copy_preempt``, ``long_backpressure``, ``mm2s_backpressure``, ``cov_inflight``,
``lbuf_lend_switch``, ``mm2mm_unaligned``, ``mm2mm_err_order``, ``halt_held_bytes``,
``error_resume``, ``chain_timeout``, ``desc_read_error``, ``perf_copy_stall``,
``perf_copy_egress`` (32 of 32). chiplet-io figures: ``perf_egress`` 1,024 beats in 1,024
cycles; ``perf_fetch_to_data`` worst 4 cycles; ``perf_doorbell`` worst 3; ``perf_lat_class``
worst 6; ``lat_class_both`` read-side latency class worst 6, latency-class copy worst 15
cycles (target 16); ``perf_copy`` 0.946 / 0.947, 0.932 / 0.932 and 0.936 / 0.937 read /
write beats per cycle, the figures of the revisions before the read side's ECC. ``ecc_rd``
was run once on a
copy of the design with two planted faults (the landing buffer's egress poison flag tied
low; TDATA taken from the output register without the decoder; link-bringup): it fails on
both (the poisoned descriptor's record has code 0 and the channel does not enter ERROR; an
egress byte differs by the injected bit). ``make lint`` and ``make elab`` pass on that
revision. Not run on it: the other seeds and tests of the lists, ``make test`` as a whole,
coverage, formal, synthesis and layout. Later revisions were measured by the suite as a
whole (README, Build and test).


On revision ``afeb89e`` (the drain cancel, before the held vector and the ECC): lint
(Verilator ``-Wall`` and slang) of the whole design with the checkers, both
configurations: no warning in this unit. Yosys elaboration (``read_slang``, ``proc``,
``check -assert``, latch count) of the whole design in both configurations, chiplet-io with
the RAM macros read as blackboxes: no problem. The unit bench of the read engine with the landing buffer (``dv/unit/lbuf``, see
:doc:`lbuf`) runs in ``make test``: random traffic, drains, and drains while ARREADY is held
low with commands of the drained channel queued behind the AR register; its monitor fails
any AR of a cancelled command and compares each channel's reports with the commands it
cancelled. Earlier private simulations (not part of the suite) compared every AR with an
independently computed expectation and checked ARVALID the cycle after a command that found
the AR queue empty.

Held vector (``rd_sched_held``), on revision ``447cb46``: lint of the whole design as above,
both configurations,
clean; the unit bench ``lbuf`` (six runs) and the top-level tests ``cov_inflight``,
``qos_share``, ``perf_``, ``lat_class_lb``, ``mm2s_random``, ``mm2s_all_channels`` and
``burst_limits`` (both configurations) pass with the held assertions bound. On broken copies
in the unit bench, a held vector of the bursts outstanding only fails ``a_held_accept``
(link-bringup, seed 1), and one that counts cancelled entries as held fails ``a_held_drain``
(chiplet-io, seeds 1 and 2; seed 3 and link-bringup seeds 1 to 3 did not find it).

Not in this release
-------------------

Nothing of this unit's function is missing.
