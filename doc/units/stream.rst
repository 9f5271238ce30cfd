Stream ports (stream)
=====================

Function
--------

``ut_egress`` is the egress AXI4-Stream port. It takes the packer's lane-0 packed beats and
offers them on ``eg_t*`` with TVALID, TDATA, TKEEP, TLAST and TID (= channel) from flops,
holding every offered beat with stable payload until the sink accepts it. It tells the
completion writer when the sink has accepted a beat in which descriptors end.

The ingress port ``ut_ingress`` routes ingress beats to the write engine (see below).

=================  ========================================================================
Module             Content
=================  ========================================================================
ut_egress          two-entry output buffer, TKEEP expansion, response register, busy vector
ut_egress_chk      assertions, bound to ``ut_egress``
=================  ========================================================================

Interfaces
----------

See :doc:`../interfaces` (packer to egress port to completion writer). Inputs:
``ctl_all_cmd`` (``drain``), ``pack_egr_valid`` / ``pack_egr_beat``, ``m_axis_tready``.
Outputs: ``egr_pack_ready``, ``m_axis_tvalid``, ``m_axis_tdata``, ``m_axis_tkeep``,
``m_axis_tlast``, ``m_axis_tid``, ``egr_cpl_rsp_valid`` / ``egr_cpl_rsp``, ``egr_ctl_busy``.

Output buffer
-------------

Two entries: the output register, which drives the stream, and a skid register.
``egr_pack_ready`` is high while the skid register is empty (a flop). A packed beat taken
while the output register is empty or being accepted goes to the output register, otherwise
to the skid register; the skid register refills the output register first. TREADY thus only
enters the next-state logic of the two registers (one register stage) and one beat per cycle
is sustained with TREADY high. TKEEP is expanded from ``count`` (lanes 0 to ``count - 1``)
before the flops; TLAST is ``last``, TID is ``chan``. One packet at a time is the packer's
order already.

==================================================  =========================================
Event                                               Cycle
==================================================  =========================================
packed beat taken (``pack_egr_valid`` and ready)    P
TVALID with that beat (output register empty)       P+1
sink accepts a beat with ``desc_ends`` > 0          A
``egr_cpl_rsp_valid`` (one-cycle pulse)             A+1
==================================================  =========================================

Responses
---------

On acceptance of a beat with ``desc_ends`` > 0, the response register carries ``chan``,
``count`` = ``desc_ends`` and ``errs`` = ``desc_errs`` for one cycle. There is no ready: the
completion writer matches every response with its oldest entries waiting for one.

Drain, halt, abort
------------------

A beat in the output register (offered) is held until accepted, also while its channel
drains. A beat in the skid register whose channel has ``drain`` is discarded without being
offered. A beat accepted while its channel drains gives no response (drain returns no
results). Halt changes nothing here (the packer closes the open packet on its last byte);
abort acts through its drain.

**Packet left open by a drain.** The port follows the accepted beats: a beat without TLAST
opens a packet (``open_q``, ``open_chan_q``), a beat with TLAST closes it. The egress stream
is shared by all channels, so a drained channel's packet that has left in part must still
be closed before another channel's packet starts, or the link adapter would join the two.
While the open packet's channel has ``drain``, a close is owed: ``egr_pack_ready`` is low
(the packer has moved on to the next packet, whose beats wait), and as soon as the output
register is empty (after the held beat, if any, is accepted) it is loaded with one null beat:
TKEEP all zero, TLAST high, TID the drained channel; TDATA keeps its previous value and is
not meaningful. The AXI4-Stream protocol allows a transfer whose bytes are all null. A
normal packet never ends in a beat without bytes (its last beat keeps 1 to ``DATA_BYTES``
lanes from lane 0), so the receiver can tell a packet truncated by a drain from a complete
one. No byte of the drained channel follows the close; the close gives no response. The owed
close counts in the channel's busy bit, so the channel is not STOPPED before it is accepted.

==================================================  =========================================
Event                                               Cycle
==================================================  =========================================
``drain`` of the open channel, output register      D
empty
null closing beat offered (TVALID)                  D+1
next packet's first beat offered, TREADY high       D+3 at the earliest
==================================================  =========================================

Busy vector
-----------

``egr_ctl_busy[c]``: the output register or the skid register holds a beat of ``c``, the
response register holds ``c``, or a closing beat is owed for ``c``'s open packet (flops and
``c``'s ``drain``).

State and storage
-----------------

No RAM. Flops (Yosys count after techmap): chiplet-io 1,226 (two entries of 512 data, 64
keep, last, 4 channel, 3 descriptor-end and 16 code bits; response 23 bits; three valid
flops), link-bringup 182.

Assertions
----------

``ut_egress_chk``: TVALID held until TREADY with stable TDATA, TKEEP, TLAST and TID; TKEEP
contiguous from lane 0 and all ones unless TLAST; TKEEP empty only on a TLAST beat that
closes the open packet of a draining channel; TID constant inside a packet (no exception);
a draining channel with an open packet busy; the offered beat's channel busy; packed beats
in with count 1 to ``DATA_BYTES`` and full unless last, none lost or doubled (beats taken
equal beats sent, discarded for a drain and held); a response only in the cycle after an
accepted beat, with 1 to ``PREFETCH`` descriptors.

What was run
------------

Lint (Verilator ``-Wall`` and slang) of the whole design with the checkers, both
configurations: no warning in this unit. Verible format check: clean. Yosys elaboration of
``ut_egress`` in both configurations: no problem. Private simulations (not part of the
project's suite) together with the packer, as described in :doc:`pack`: random and
long-stalled TREADY, drains with beats in both registers, responses compared after every
beat; one beat per cycle with TREADY high (64 KiB in 1,024 cycles in chiplet-io). Injected
faults (no skid discard on drain, output register reloaded under a stalled TREADY) were
detected.

Top-level tests of the drain close (``make test``): ``mm2s_drain_open`` (a packet open on
the stream is drained and aborted with another channel's packets queued) and
``mm2s_drain_offered`` (the sink holds the first, then the last beat of the drained
channel's packet while the next channel's first beat waits in the port). The second test
fails on the port's earlier version, which judged the close on accepted beats only: its first
round ends in "TID changed inside a packet", its second round (run alone on a copy) in a
packet of the other channel that lost its first beat.

Ingress port
------------

``ut_ingress`` is the ingress AXI4-Stream port (``in_t*``: TDATA, TKEEP, TLAST, a 4-bit
TDEST that selects the channel, TVALID, TREADY). TREADY comes from a flop: the port takes
beats into a register stage (a beat register and a skid register; TREADY is high while the
skid register is empty), so the link sees one register stage and one beat per cycle is
sustained while the write side takes one beat per cycle.

Packets of different TDEST interleave only at TLAST boundaries (the link adapter's
contract; ``ut_ingress_chk`` asserts it on the port). The port tracks the open packet (a
beat without TLAST opens it, a TLAST beat closes it) and classifies the waiting beat, every
cycle, from flops and the configuration:

==========================================  =============================================
Condition (first that holds)                Action
==========================================  =============================================
TDEST at or above NUM_CH, or the channel's  the whole packet is accepted and discarded;
direction is not S2MM (decided at the       ``ingr_regs_route_err`` pulses once, at its
packet's first beat)                        first beat (GERR.IN_ROUTE)
the channel drains (``ctl_all_cmd.drain``)  accepted and discarded; a packet of the
                                            channel open when the drain starts is
                                            discarded up to its TLAST
the packet is being dropped                 accepted, dropped and counted, to its TLAST
``wr_ingr_desc[c]``                         offered to the write engine
                                            (``ingr_wr_valid``), moves when
                                            ``wr_ingr_ready``
the channel is in drop mode (CTRL)          accepted, dropped and counted; the rest of
                                            the packet is dropped too
otherwise                                   waits (TREADY falls once the skid register
                                            holds a beat)
==========================================  =============================================

So TREADY falls only when the waiting beat's channel has no descriptor for it (none
accepted, or halted or stopped outside a packet) and is not in drop mode, or when the write
engine's ingress share is full. Each dropped beat pulses ``ingr_regs_drop[c]`` (CNT_DROPS).

TKEEP. A beat is packed when TKEEP is all ones, or, on a TLAST beat, ones in lanes 0 to
n-1 and zeros above (n = 0 is an empty last beat). The beat goes to the write engine as
``in_beat_t`` with ``count`` = the number of leading ones of TKEEP and ``keep_err`` = the
beat is not packed (zeros below a one, or a beat without TLAST that is not full); the bytes
above the leading ones of such a beat are not written and the descriptor completes with
STREAM_FORMAT (:doc:`../formats`). An empty last beat ends the packet: the descriptor in
progress completes with the bytes received and EOP = 1 (:doc:`wr`).

Busy: ``ingr_ctl_busy[c]``: a register of the port holds a beat of ``c``, or the port is
discarding the packet of a draining channel ``c``. Dropping in drop mode and discarding a
misrouted packet are not work of a channel.
