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
``egr_pack_ready`` is high while the skid register is empty and no closing beat is owed
(below); both come from flops and ``ctl_all_cmd``. A packed beat taken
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
is shared by all channels, so a drained channel's packet that has left in part must still be
closed before another channel's packet starts, or the link adapter would join the two. The
close is judged on the stream as it is once the offered beat, if any, is accepted: an
offered beat without TLAST of a draining channel is still sent and leaves its packet open,
also when it is the packet's first beat, and an offered TLAST beat closes its packet. While
the packet so open belongs to a channel with ``drain``, a close is owed: ``egr_pack_ready``
is low (the packer has moved on to the next packet, whose beats wait), and in the first
cycle in which the output register is empty or its held beat is accepted it is loaded with
one null beat: TKEEP all zero, TLAST high, TID the drained channel, whose packet is left
open once the offered beat, if any, is accepted (``after_chan``: the accepted beat's channel
when the close follows an accepted beat, else ``open_chan_q``; the same state the owed close
is judged on); TDATA keeps its previous value and is not meaningful. The AXI4-Stream
protocol allows a transfer whose bytes are all null. A normal packet never ends in a beat
without bytes (its last beat keeps 1 to ``DATA_BYTES`` lanes from lane 0), so the receiver
can tell a packet truncated by a drain from a complete one. No byte of the drained channel
follows the close; the close gives no response. The owed close counts in the channel's busy
bit, so the channel is not STOPPED before it is accepted.

==================================================  =========================================
Event                                               Cycle
==================================================  =========================================
``drain`` of the open channel, output register      D
empty; or the held beat (no TLAST) of a draining
channel accepted
null closing beat offered (TVALID)                  D+1
next packet's first beat offered, TREADY high       D+2 at the earliest
==================================================  =========================================

Busy vector
-----------

``egr_ctl_busy[c]``: the output register or the skid register holds a beat of ``c``, the
response register holds ``c``, or a closing beat is owed for ``c``'s open packet (flops and
``c``'s ``drain``).

State and storage
-----------------

No RAM. Flops, counted from the RTL without the ECC storage (below): chiplet-io 1,231 (two
entries of 512 data, 64 keep, last, 4 channel, 3 descriptor-end and 16 code bits; response
23 bits; three valid flops; the open packet, ``open_q`` and ``open_chan_q``, 5 bits),
link-bringup 184.

SEC-DED ECC of the egress data stage
------------------------------------

Memory ``ECC_M_EGR`` of the ECC registers (:doc:`../registers`, "SEC-DED ECC"). The data
of a packed beat is encoded as the port takes it (``ut_ecc_enc`` on ``pack_egr_beat.data``)
and its check bits (chiplet-io 64, link-bringup 8) are stored beside it in the skid and the
output register; a beat moved from the skid to the output register keeps its stored word.
The check is at the output: TDATA is the output register's data through a combinational
decoder (``ut_ecc_dec``: corrected). TVALID, TKEEP, TLAST and TID still come straight from
flops; TDATA has the decoder (about nine logic levels) between the output register and
the port, a change of the rule that the egress port starts at flops, for TDATA only, made
so that a single-bit error of the stage is corrected on the stream without an added
register (the top-level output delay of 30 % leaves the decoder the rest of the period; the
unit's timing results are on the :doc:`../synthesis` page). The side fields
(TKEEP, TLAST, TID, descriptor ends and codes: chiplet-io 88 bits per register) are not
protected.

Why the decoder is not moved in front of the output register (examined, not done): with
the decode before the output register, TDATA would come from a flop without a cycle more,
but the output register would then store corrected data without its check bits, so an
error in its data flops (chiplet-io 512, link-bringup 64) would reach the stream neither
corrected nor counted, and the injection into its loads (instance 0) would be corrected on
the way in instead of tested at the port: the stage would protect the skid register only,
a weaker design. It would also put the encoder (about five levels), the injection and the
decoder (about nine levels) in series on the path from the packer's beat to the output
register. Keeping the output register protected and driving TDATA from a flop needs a
register after the decoder: one cycle more from the accepted beat to TVALID (and a third
buffer entry to keep one beat per cycle with the registered ready). Neither is taken:
TDATA keeps its decoder after the output register, as described above.

- Single-bit error: TDATA corrected, counted once, at the beat's acceptance.
- Uncorrectable error: the beat is delivered as stored (TDATA as read, the word is not
  altered) and counted at its acceptance; every descriptor that ends in the beat gets
  ERR_ECC_UNCORR in the egress response (``egr_rsp_t.errs``) unless it already has a code
  (an earlier code stands); if the packet goes on after the beat, the first descriptor that
  ends in a later beat of the packet gets it too (the one that holds the beat's last bytes;
  when a descriptor ended exactly at the beat's last lane, the next descriptor of the
  packet is marked though it holds none of the beat's bytes: the port does not know where
  its descriptor ends lie in the beat). The completion writer writes the code into the
  record, and the channel error-halts as for any code. No ECC halt or fatal is raised:
  the channel is known.
- The pending mark is cleared at the packet's last beat and when the open packet's channel
  drains.

Events: one instance, error address = the beat's channel. Injection: two writing
instances, index 0 the output register's loads from the packer and index 1 the skid
register's; a one-shot injection goes to the lowest-index register written in that cycle.
A beat moved from the skid to the output register keeps its stored word: the move is not a
write of the memory and takes no injection, so with EVERY = 1 every beat is injected once
(a second inversion of the same bit at the move would cancel the first).

Storage added: 2 x ``CW`` check bits, the pending flag.

Assertions
----------

``ut_egress_chk``: TVALID held until TREADY with stable TDATA, TKEEP, TLAST and TID; TKEEP
contiguous from lane 0 and all ones unless TLAST; TKEEP empty only on a TLAST beat that
closes the open packet of a draining channel; TID constant inside a packet (no exception); a
packet left open by a drain (an accepted first beat included) closed in the next cycle by
its null beat with the packet's TID; a draining channel with an open packet busy; the
offered beat's channel busy; packed beats in with count 1 to ``DATA_BYTES`` and full unless
last, none lost or doubled (beats taken equal beats sent, discarded for a drain and held); a
response only in the cycle after an accepted beat, with 1 to ``PREFETCH`` descriptors.

What was run
------------

Closing beat's TID from the stream state after the offered beat (``after_chan``), with
``a_drain_close`` (revision ``19edfc3``). Top-level runs, tb_top built once per configuration, with the test lists'
seeds and plusargs: every run whose name contains ``drain``, ``halt``, ``abort`` or ``mm2s``
(26, 22, 10 and 66 runs by name, 116 in all, both configurations) passes; ``make lint``
passes. Private benches of the port alone (not part of the project's suite), both
configurations: a drain landing 0 to 5 cycles after a packet's first beat is offered, after
another channel's packet, with TREADY rising 0 to 63 cycles after it (384 cases each), and
200 seeds of random TREADY, packets and drains each: every null closing beat has its
packet's TID and no assertion fires. On a port whose closing beat takes its TID from
``open_chan_q`` alone, every directed case closes with the previous packet's TID
(``a_drain_close``, ``a_tkeep_null_close``, ``a_one_packet`` and ``a_open_busy`` fire) and 4
of the 200 random chiplet-io seeds fail. Not run: the other tests of the lists,
``make test`` as a whole, ``make elab``, coverage, formal, synthesis and layout.

SEC-DED ECC of the egress data stage, run before the closing beat took ``after_chan``.
Top-level runs (the read side's four memories protected and connected to the ECC register
buses; tb_top built once per configuration, the runs started from the built simulators with
the test lists' seeds and plusargs, not through ``make test``): ``ecc_rd`` (the directed
injection test, both configurations) passes; ``perf_egress``, ``perf_fetch_to_data``,
``perf_doorbell``, ``perf_lat_class``, ``lat_class_both``, ``perf_copy``,
``err_halt_codes``, ``early_codes``, ``chain_length``, ``desc_interleave``,
``mm2s_drain_open``, ``drain_queued_ar``, ``mixed3_random``, ``mm2mm_rd_err``,
``lbuf_lend_drains`` (seed 1 each, both configurations: 30 of 30 pass) and, in both
configurations, also ``mm2s_random``, ``mixed_random``, ``lat_copy_random``,
``lat_copy_preempt``, ``long_backpressure``, ``mm2s_backpressure``, ``cov_inflight``,
``lbuf_lend_switch``, ``mm2mm_unaligned``, ``mm2mm_err_order``, ``halt_held_bytes``,
``error_resume``, ``chain_timeout``, ``desc_read_error``, ``perf_copy_stall``,
``perf_copy_egress`` (32 of 32). chiplet-io figures: ``perf_egress`` 1,024 beats in 1,024
cycles; ``perf_fetch_to_data`` worst 4 cycles; ``perf_doorbell`` worst 3; ``perf_lat_class``
worst 6; ``lat_class_both`` read-side latency class worst 6, latency-class copy worst 15
cycles (target 16); ``perf_copy`` 0.946 / 0.947, 0.932 / 0.932 and 0.936 / 0.937 read /
write beats per cycle, the same figures as without the egress ECC. ``ecc_rd`` was run once
on a copy of the design with two planted faults (the landing buffer's egress poison flag tied
low; TDATA taken from the output register without the decoder; link-bringup): it fails on
both (the poisoned descriptor's record has code 0 and the channel does not enter ERROR; an
egress byte differs by the injected bit). ``make lint`` and ``make elab`` pass on that
design. Not run: the other seeds and tests of the lists, ``make test`` as a whole,
coverage, formal, synthesis and layout. The TDATA output path was not timed.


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
fails on a port that judges the close on accepted beats only: its first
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
the channel is in drop mode (CTRL) and the  accepted, dropped and counted; the rest of
beat is the first of its packet             the packet is dropped too
otherwise                                   waits (TREADY falls once the skid register
                                            holds a beat)
==========================================  =============================================

So TREADY falls only when the waiting beat's channel has no descriptor for it (none
accepted, or halted or stopped outside a packet) and is not in drop mode, or when the write
engine's ingress share is full. Each dropped beat pulses ``ingr_regs_drop[c]`` (CNT_DROPS).

Drop mode drops whole packets: those whose first beat finds no descriptor. A packet that
has begun in a descriptor is never cut by drop mode: when its channel's descriptors are
full, the rest of the packet waits for the next descriptor as without drop mode, so a packet
is either written whole (over as many descriptors as it needs) or not at all, and the
records of a channel never show a packet that began and did not end.

TKEEP. A beat is packed when TKEEP is all ones, or, on a TLAST beat, ones in lanes 0 to
n-1 and zeros above (n = 0 is an empty last beat). The beat goes to the write engine as
``in_beat_t`` with ``count`` = the number of leading ones of TKEEP and ``keep_err`` = the
beat is not packed (zeros below a one, or a beat without TLAST that is not full); the bytes
above the leading ones of such a beat are not written and the descriptor completes with
STREAM_FORMAT (:doc:`../formats`). An empty last beat ends the packet: the descriptor in
progress completes with the bytes received and EOP = 1 (:doc:`wr`).

Busy: ``ingr_ctl_busy[c]``: a register of the port holds a beat of ``c`` that is offered
to the write engine (``wr_ingr_desc[c]`` high), or the port is discarding the packet of a
draining channel ``c``. A beat that waits because its channel has no descriptor is not work
of the channel: it belongs to the stream until a descriptor is accepted (after a RUN), and
a DRAIN or ABORT of the channel discards it with the rest of its packet. So a halted channel
whose packet waits for a descriptor reaches STOPPED. Dropping in drop mode and discarding a
misrouted packet are not work of a channel either.

**Modules.** ``ut_ingress`` (register stage, TKEEP decode, packet trackers, classification,
pulses, busy vector) and ``ut_ingress_chk`` (assertions, bound to ``ut_ingress``).

**Interfaces.** Inputs: ``regs_all_cfg`` (``dir``, ``drop_mode``), ``ctl_all_cmd``
(``drain``), ``s_axis_tdata``, ``s_axis_tkeep``, ``s_axis_tlast``, ``s_axis_tdest`` (4 bits
in every configuration), ``s_axis_tvalid``, ``wr_ingr_ready``, ``wr_ingr_desc``. Outputs:
``s_axis_tready``, ``ingr_wr_valid`` / ``ingr_wr_beat`` (``in_beat_t``),
``ingr_regs_drop``, ``ingr_regs_route_err``, ``ingr_ctl_busy`` (see :doc:`../interfaces`,
"Write side").

**Register stage.** Two entries of one beat each: the beat register, whose beat is the
waiting beat that the classification acts on, and the skid register. ``s_axis_tready`` is
the skid register's empty flag. An accepted beat goes to the beat register when it is empty
or its beat leaves in the same cycle, otherwise to the skid register; when the beat register
frees, it loads from the skid register first (the older beat). A beat leaves the beat
register when it is taken (``ingr_wr_valid`` and ``wr_ingr_ready``), dropped or discarded;
dropping and discarding take one cycle per beat. So one beat per cycle passes while the
write engine takes one per cycle, and TREADY falls only in the cycle after a beat had to
enter the skid register (the waiting beat did not leave). After a stall, TREADY rises in the
cycle after the beat register frees.

==========================================================  ===============================
Event                                                       Cycle
==========================================================  ===============================
beat accepted (TVALID and TREADY), beat register free       A
beat offered (``ingr_wr_valid``), or dropped or discarded   A+1
beat taken (``wr_ingr_ready``)                              T, from A+1
``ingr_regs_drop[c]`` / ``ingr_regs_route_err`` pulse       the cycle after the beat leaves
waiting beat held, a second beat accepted (skid register)   S
TREADY low                                                  S+1, until the cycle after the
                                                            beat register frees
==========================================================  ===============================

**TKEEP decode** (before the flops, on the accepted beat): the leading ones of TKEEP as a
thermometer (prefix AND of the lanes), ``count`` as the position of its first zero (an OR
encoder of the one-hot boundary, DATA_BYTES when all lanes are kept), ``keep_err`` = not
all ones and (no TLAST, or a kept lane above the leading ones). About ten gate levels at 64
lanes. The beat registers store ``count`` and ``keep_err``, not TKEEP.

**Packet of a beat.** An input tracker follows the accepted beats (``in_open_q``,
``in_chan_q``, ``in_bad_q``): the first beat of a packet names its channel (TDEST, below
NUM_CH) and decides its route (misrouted when TDEST is at or above NUM_CH or the channel's
``dir`` is not S2MM, read from the configuration at that beat); every later beat of the
packet carries the same channel and decision, whatever its own TDEST (a TDEST that changes
inside a packet breaks the link adapter's contract; the checker reports it). So the channel
field of ``ingr_wr_beat`` and the route decision are flops of the beat register.

**Classification** (every cycle, of the beat in the beat register, in the order of the table
above): from the beat register's flops, the output packet state below, the configuration,
``ctl_all_cmd[c].drain`` and ``wr_ingr_desc[c]`` of the beat's channel ``c`` (all flops of
other units), so ``ingr_wr_valid`` depends on no input of this cycle from the link or on
``wr_ingr_ready``. Because the classification is redone every cycle, an offered beat that
has not been taken is withdrawn when its channel starts draining (it is discarded) and also
when ``wr_ingr_desc[c]`` falls (a halt that ends the channel's descriptors before the
packet's first beat was taken): the beat then waits, or is dropped in drop mode. The write
engine sees either case as a withdrawn offer; the interface allows it for the drain only
(:doc:`../interfaces`), the second case is this port's reading of the classification rule.

**Output packet state** (``out_open_q``, ``out_chan_q``, ``out_mode_q``): follows the beats
that leave the beat register. A beat that leaves without TLAST leaves its packet open in the
mode of its action: written (offered and taken), dropped, drained or misrouted; the next
beats of a dropped, drained or misrouted packet are dropped or discarded to TLAST. In any
cycle without a leaving beat, a written or dropped open packet whose channel has ``drain``
turns into a drained one (a registered update, one cycle after the drain is visible; beats
of the channel are discarded from the first cycle of the drain by the classification itself),
so the rest of a packet open when the drain started is discarded even when it arrives after
the drain has ended.

**Pulses.** ``ingr_regs_drop[c]``: one-cycle pulse, registered, in the cycle after each
dropped beat (drop mode, or the rest of a dropped packet). ``ingr_regs_route_err``:
one-cycle pulse, registered, in the cycle after the first beat of a misrouted packet leaves;
the other beats of that packet give none.

**Busy vector** (from flops only): ``ingr_ctl_busy[c]`` when the beat register or the skid
register holds a beat of ``c`` that is not misrouted, or the open packet is a drained packet
of ``c``. A drained channel therefore stays DRAINING until the link has sent the TLAST of its
open packet: a link that stops inside a packet holds the drain.

**State and storage.** No RAM. Flops (Yosys count after techmap): chiplet-io 1,084 (two
entries of 512 data, 7 count, keep_err, last, 4 channel and a route bit; 32 control flops:
the two valid flags, the input tracker, the output packet state, 16 drop pulses and the
route pulse), link-bringup 156.

**Timing.** The register stage takes the link's inputs through the TKEEP decode and the
entry multiplexer only; TREADY and every output to the write engine come from flops (the
offer valid through the classification of flops). The longest path is expected from the
beat register's channel through the write engine's ``wr_ingr_ready`` (the engine's logic)
into the leave decision and the load enable of the two entries (1,052 data flops in
chiplet-io), the same structure as TREADY in the egress port. Not synthesized with the
timing flow.

**SEC-DED ECC** (memory ``INGR``, :doc:`wr`, SEC-DED ECC, for the common rules). Both
registers of the stage store, beside the beat, the check bits of two codes: the data word
(DATA_W bits: 64 check bits in chiplet-io, 8 in link-bringup) and the control word
(``count``, ``last``, channel, ``keep_err`` and the route bit: 14 bits and 6 check bits in
chiplet-io, 8 and 5 in link-bringup; ``src_err`` and ``src_err_lane`` are not stored, they
are ERR_OK and 0 at entry). The stored word is ``{control check, control, data check,
data}``; an injection bit position below DATA_W plus the data check bits is a bit of
``{data check, data}``, the positions above it are the control word's. Both are encoded on
the accepted beat (after the TKEEP decode, with the injection of that write; one write per
accepted beat, ``ut_ecc_inj`` with one instance) and moved from the skid register to the
beat register as stored. The beat register is decoded at its output, combinationally: the
classification, the offered beat and the busy vector use the corrected fields. The skid
register's control word is decoded too, for the busy vector only (its channel and route
bit); its errors are counted when the beat has moved to the beat register.

- Events: one per beat that leaves the beat register (taken, dropped or discarded), address
  0; a beat with an uncorrectable data or control word counts in ``ue_cnt``, else one with a
  corrected word in ``ce_cnt``.
- A data word with an uncorrectable error is offered as read (the stored data bits) with
  ``src_err`` = ECC_UNCORR and ``src_err_lane`` = 0, the mark that the write aligner already
  takes from the copy packer: every slot that receives bytes of the beat carries ECC_UNCORR
  as its slot code unless an earlier code of its bytes stands (a beat that also has
  ``keep_err`` keeps STREAM_FORMAT), so the descriptor completes with ECC_UNCORR unless an
  earlier code stands (the write side's first failing burst in walk order), and its channel
  error-halts whatever CONT_ON_ERR says, the descriptor logged (:doc:`../registers`,
  SEC-DED ECC). The check is per beat: a double
  error in lanes above ``count`` also marks the beat. The aligner is not changed for it.
- A control word with an uncorrectable error: the channel, the byte count, TLAST or the
  route bit may be wrong, and the channel is known only from that word, so it is a fatal
  event (``ecc_evt_t.fatal``: GERR.ECC_FATAL and the level interrupt; recovery by core
  reset). The beat is used as read.

Latency: none added by the ECC (beat accepted in A, offered from A+1; ``perf_s2mm``). The
decoders lie in the paths from the beat register to the classification and to the write
engine: the control word's decode (a codeword of 20 bits in chiplet-io: about four XOR2
levels of syndrome, two of syndrome match, one correcting XOR) comes before the channel
select of ``wr_ingr_desc`` and of the write engine's ``wr_ingr_ready``, the longest path of
this port named under Timing; the data word's decode (eight 72-bit codewords) comes before
the aligner's rotator input. Not synthesized with the decoders. Flops added: 2 x 70 in
chiplet-io, 2 x 13 in link-bringup.

**Assertions** (``ut_ingress_chk``). Link side: TREADY equals the skid register's empty flag
(``a_tready_flop``); the link holds TVALID and the payload until TREADY
(``a_link_hold``) and keeps TDEST constant inside a packet (``a_tdest_in_packet``). Write
side: an offered beat not taken is offered again with the same payload in the next cycle,
unless its channel drains or ``wr_ingr_desc`` of its channel is low (``a_offer_held``); a
beat is offered only for a channel with ``wr_ingr_desc`` high, no drain and direction S2MM
(``a_offer_desc``), with ``count`` at most DATA_BYTES (``a_offer_count``); a reference queue
of the accepted beats (TKEEP decoded there by a loop over the lanes, the route decided there
at each packet's first beat) checks that the offered beat is the oldest one held, not
misrouted, with its data, ``count``, ``keep_err``, TLAST and channel (``a_offer_order``) and
that the port holds as many beats as the queue (``a_held_count``); none lost or doubled:
beats accepted = taken + dropped (the pulses) + discarded + held (``a_no_loss``); the
channel of an offered beat is busy (``a_offer_busy``). Pulses: the drop pulses are one-hot
and one per dropped beat (``a_drop_onehot``), a misrouted beat is never counted as dropped
(``a_drop_not_bad``) and is always discarded (``a_route_discard``), and the route-error pulse
comes exactly once per misrouted packet, after its first beat (``a_route_pulse``).

**What was run.** Verilator ``-Wall`` and slang lint of ``ut_ingress`` with its checker
alone (the package and common lists, both configurations): clean; Verible format check:
clean; Yosys elaboration alone, both configurations: no latch, no combinational loop. A
private bench (not part of the project's suite) with a cycle-accurate reference model of
this section (a queue of accepted beats, the classification table, the packet states, the
pulses and the busy vector) compared TREADY, ``ingr_wr_valid``, the offered beat, both
pulse outputs and the busy vector in every cycle, with the checker bound: a full-speed phase
(every beat taken: 1,999 beats in 2,000 cycles, TREADY never low), then 12 random phases of
4,000 cycles with random TVALID gaps and hold, packets of 1 to 6 beats, TDEST out of range or
to channels of other directions, TKEEP with holes, partial beats before TLAST and empty last
beats, random ``wr_ingr_ready``, ``wr_ingr_desc`` toggling (offers withdrawn), drains of 1 to
60 cycles and drop mode per channel; seeds 1 to 6 in both configurations (link-bringup: TDEST
2 to 15 out of range): no mismatch, no assertion. Injected faults (the skid beat lost, drain
not seen by the classification, a route pulse on every misrouted beat, ``keep_err`` missing
for a partial beat before TLAST, TKEEP holes not seen, no drop to TLAST, no drain of an open
packet) were each detected by the model comparison, all but the last also by the checker.
The port is not yet in the top level: no top-level test has run it.
