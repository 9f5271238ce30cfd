Packer (pack)
=============

Function
--------

``ut_pack`` is the realigner and packer of the landing buffer's three consumers. The egress
instance (``COPY = 0``, ``u_pack_egr``) feeds the egress port; the two copy instances
(``COPY = 1``, ``u_pack_cp`` of the bulk copy lane and ``u_pack_cl`` of the latency copy lane)
feed the copy writers of the write engine (see `Copy mode`_). Each follows its
packet order, reads each packet's landing slots in order, one beat per cycle in its bank
phase (see `Bank phase`_), rotates the valid bytes of every beat to the current fill position
with the common ``ut_byte_rotator``, merges them into an accumulator and emits lane-0 packed
beats (``pkt_beat_t``): rows, bursts and the descriptors of a packet are joined without gaps,
every beat is full except the packet's last, and ``last`` is set only there. The beat that
holds a descriptor's last byte is held until it is known whether more bytes of the packet
follow, so that a halt can still put ``last`` on that byte. Each beat carries the number of
descriptors of its channel that end in it, their codes, and the read code ``err`` of its
youngest descriptor with the first lane ``err_lane`` that carries it.

=================  ========================================================================
Module             Content
=================  ========================================================================
ut_pack            wiring, drain filter at the output queue head, busy vector; parameter
                   ``COPY`` (egress or copy instance)
ut_pack_issue      packet order and next-packet look-up, bank phase, slot reads and pops,
                   per-beat decisions from the slot metadata, accumulator fill state,
                   descriptor ends and codes, read code and its lane, output-queue credits
ut_pack_merge      read-latency delay line, ``ut_byte_rotator``, accumulator, beat assembly
ut_pack_outq       output queue of ``OUTQ_DEPTH`` packed beats (flops)
ut_pack_pkg        ``ROT_STAGES``, ``MERGE_LAT``, ``OUTQ_DEPTH``, the merge operation type
=================  ========================================================================

Interfaces
----------

See :doc:`../interfaces` (landing buffer to egress packer; packer to egress port; copy path).
Parameter ``COPY`` (``bit``, default 0). Inputs: ``ctl_all_cmd`` (``halt`` and ``drain``),
``seq_pack_idle``, ``lbuf_pack_pkt``, ``lbuf_pack_lat_pkt``, ``lbuf_pack_head`` (with the head
slot's bank rotation ``rot`` and the written-beat count ``wbeats``), ``lbuf_pack_rd_bank``,
``lbuf_pack_rd_en`` (see `Read enable and cut-through`_), ``lbuf_pack_rdata_valid`` /
``lbuf_pack_rdata``, ``egr_pack_ready``. Outputs: ``pack_lbuf_pkt_pop``,
``pack_lbuf_lat_pkt_pop``, ``pack_lbuf_chan``, ``pack_lbuf_rd_valid`` / ``pack_lbuf_rd``,
``pack_lbuf_pop_valid`` / ``pack_lbuf_pop_chan``, ``pack_egr_valid`` / ``pack_egr_beat``,
``pack_ctl_busy``. The bulk copy instance is wired to the landing buffer's bulk copy ports
(``lbuf_cp_pkt``, ``cp_lbuf_pkt_pop``, ``cp_lbuf_chan``, ``lbuf_cp_head``, ``cp_lbuf_rd_valid``
/ ``cp_lbuf_rd``, ``lbuf_cp_rdata_valid`` / ``lbuf_cp_rdata``, ``cp_lbuf_pop_valid`` /
``cp_lbuf_pop_chan``, ``lbuf_cp_rd_bank``), with ``lbuf_pack_lat_pkt`` tied to zero and
``pack_lbuf_lat_pkt_pop`` unconnected; its ``pack_egr_valid`` / ``egr_pack_ready`` /
``pack_egr_beat`` are ``cp_wr_valid`` / ``wr_cp_ready`` / ``cp_wr_beat``; the latency copy
instance is wired in the same way to the ``cl`` ports (``lbuf_cl_*``, ``cl_lbuf_*``,
``cl_wr_valid`` / ``wr_cl_ready`` / ``cl_wr_beat``). The top level ORs the three
instances' busy vectors, with those of the fill generators, into the controller's
``pack_ctl_busy``.

``seq_pack_idle[c]`` is taken as: channel ``c`` has no accepted descriptor with bursts left
to issue and nothing in the sequencer's stage 1, and every burst issued so far is already
visible as a slot in ``c``'s list (the slot is linked in the cycle of its allocation, the
sequencer's context is cleared in the same cycle).

Copy mode
---------

With ``COPY = 1`` the packer follows one copy order, its instance's ``lbuf_pack_pkt``: the
bulk copy lane's instance ``u_pack_cp`` the bulk copy order (``lbuf_cp_pkt``), the latency
copy lane's instance ``u_pack_cl`` the latency copy order (``lbuf_cl_pkt``). The latency
order input ``lbuf_pack_lat_pkt`` of both copy instances is tied to zero (its pop is left
open), so each copy instance takes its order's head at once at a descriptor boundary and
never waits for a descriptor of the other lane. Every copy descriptor is one packet: its
first burst has ``pkt_first``, its last ``pkt_last`` and ``desc_last``, and no null burst is
issued. Halt finishes the accepted descriptor, so a copy packet is never left open by a halt:
the close operation is elaborated out, and the checker asserts that its condition (packet
open, no slot present, halt, sequencer idle) never arises. Rows of a 3-D source are joined
and a keyhole (FIXED) source is packed from lane 0 exactly as for egress; every beat is full
but the descriptor's last, which has ``last`` = 1, ``desc_ends`` = 1 and ``desc_errs[0]`` =
the descriptor's read code (equal to that beat's ``err``). The output handshake is the same
valid/ready; the copy writer's ready may stay low for many cycles (the output queue holds the
beats, see `Flow control`_). Drain, halt and the busy vector act as for egress
(`Drain, halt, abort`_), each instance on its own lane's channels.

Read enable and cut-through
---------------------------

Input ``lbuf_pack_rd_en`` (registered in the landing buffer): the instance may read in this
cycle. The egress instance has it tied high; the bulk copy instance gets ``lbuf_cp_rd_en``
(low while the latency copy lane's head slot has a beat in the array, :doc:`lbuf`, copy lanes
and cut-through); the latency copy instance has it tied high (it is served first). A read
needs ``lbuf_pack_rd_en`` beside the bank phase; a cycle without it is a cycle without a
read (the slot waits, a full accumulator may spill, as in a bank wait).

The issue stage reads beat ``b`` of the head slot when the slot is ready, or when ``b <
lbuf_pack_head.wbeats`` and either the slot is latency class (``meta.lat``) or the packer
read a beat of the current packet in the cycle before (``streak_q``, one flop: a read
stream). The landing buffer shows ``wbeats`` (the slot's leading beats in the array) for
every slot but a bulk copy slot. So the egress instance and the latency copy instance read
latency-class slots as their beats land; the egress instance reads a bulk slot once it is
ready or, in a read stream, its beats below ``wbeats``; the bulk copy instance reads its
slots once ready. The read stream rule keeps a stream going where the per-burst ready would
stop it: a packet whose first slot is read in the first cycle it is shown ready reads it in
the banks of the writes of the next slot landing behind it, which then wait a cycle each,
so the next slot is shown ready one cycle after the read of its beat 0 was due and would
cost ``LBUF_BANKS`` cycles (:doc:`lbuf`, cost of a delayed write); in the stream that beat
is in the array (written one cycle after its arrival) and is read on time. After a cycle
without a read a bulk slot is read only once it is ready. The rules are the same for every
slot: the pop comes with the read of the
last beat (all beats are then in the array, the slot is ready), the beat's code is taken
from the head's ``meta.err`` and ``meta.err_beat`` at the read (they include every landed
beat, so every beat below ``wbeats``), the descriptor's code at its last beat, and a null
slot is popped on ``ready``. The read request does not depend on the ready bit, ``wbeats``
or the stream (`Read request`_); the stream flop is loaded from the read and the packet end
of the cycle, and gates the read beside the ``wbeats`` compare (flops of the head
register).

Bank phase
----------

The landing buffer lets each consumer read one bank per cycle: ``lbuf_pack_rd_bank``
(registered; the buffer steps it every cycle, the copy consumer's bank is half a turn from
the egress consumer's). Beat ``b`` of a slot lies in bank ``(b + rot) mod LBUF_BANKS``, with
``rot`` the slot's bank rotation (:doc:`lbuf`, array organization), shown in the head
register. The issue stage reads beat ``b`` of the head slot only in a cycle where
``(b + rot) mod LBUF_BANKS = lbuf_pack_rd_bank`` (an ``LBANK_W``-bit add and compare of
flops); otherwise the slot waits. Since a channel's beats, counted across its slots, visit the
banks in rotation, a read in every cycle keeps the next beat in phase: streaming one channel
stays one beat per cycle, across slot and descriptor boundaries. A read that follows a cycle
without a read of its beat's predecessor (the first read of a packet, a slot that was not yet
ready, a null slot, a credit stall) waits up to ``LBUF_BANKS - 1`` cycles for its bank. A
cycle in which a ready slot waits for its bank may send a full accumulator that ends no
descriptor (spill).

Read request
------------

Output ``pack_lbuf_rd_req`` is a register of the issue stage: the claim of this cycle's bank
phase (:doc:`lbuf`, claims), which keeps the landing writes off that bank for the cycle. A
read is made only in a cycle with the request (``op_read`` is the read condition above and
the request), so the landing buffer can decide its writes and report them to its slot table
without waiting for the read decision: no logic of the packer lies between the buffer's
flops and its write report (the chain of three unit boundaries of :doc:`../synthesis`).
The request is computed in the cycle before from the issue stage's own state and the
registered inputs and covers every read the next cycle can make (the checker asserts that
no read condition ever arises without the request):

- While a packet is current and goes on, the look-up names its channel again and the head
  slot is not popped (the head register then shows the same slot again; only this consumer
  removes its channel's slots, and a drain stops the packet first), a read in the next cycle
  needs the slot present and not null now and its next beat in the next cycle's bank: the
  beat after this cycle's read (a read keeps the next beat in phase), or, without a read,
  this cycle's beat one bank further (``(beat + rot) mod LBUF_BANKS = lbuf_pack_rd_bank +
  1``). A head shown without a slot gives no read in the next cycle: the slot shown then was
  allocated in between and has no beat in the array yet (:doc:`lbuf`, head registers;
  asserted in the landing buffer's checker).
- Otherwise (a packet starts or ends, the next packet is named, the head slot is popped) the
  next head is not known in this cycle and the request is set whenever a packet is current
  in the next cycle.

The ready bit and the written beats of the next cycle, its credit, its read enable and its
drain are not predicted: the request covers them. A request without a read (the slot not yet
ready, a credit or read-enable stall, a new head slot) costs a landing write a cycle in the
claimed bank, never a read (:doc:`lbuf`, cost of a claim without a read). The request and
the register ``head_cur_q`` (the head register shows the current packet's channel) are two
flops per instance.

Packet order
------------

At a packet boundary the issue stage takes the latency-class head if it is valid (egress:
the egress latency order; copy: the latency copy order, at a descriptor boundary), else the
head of ``lbuf_pack_pkt``, and makes it the current packet. The landing buffer
shows no head of a draining channel and none of a drained channel's dead entries (it pops
those itself, see :doc:`lbuf`), so every head shown starts a packet.

The current packet's entry is popped as soon as the head register shows the packet's
``pkt_last`` slot (present, ready or not), or at its drop (first cycle of the drain) or close
if that comes first; it is popped once. When the ``pkt_last`` slot is at the head every burst
of the packet has its slot, so the head reserve (:doc:`../interfaces`, copy path) may pass to
the next packet without risk for this one. Because the order heads are registered, the next
entry is shown one cycle after the pop, normally well before the packet ends.

``pack_lbuf_chan`` names the channel whose head the landing buffer registers for the next
cycle: the current packet's channel, or, with no packet current, the head to be taken. In the
cycle the current packet ends, if its entry was popped in an earlier cycle and a next head is
shown, it names the next packet's channel and that packet is current from the next cycle, so
its first read can follow the last read of the previous packet without an idle cycle. The end
is predicted from shallow terms so that the named channel does not wait for the fill
arithmetic: a register ``fin_q`` (set in the cycle before from the head register and the beat
counter) says that the head is the ``pkt_last`` slot at its last beat, and the prediction is a
drop, a flush, a close, a null ``pkt_last`` slot or a read with ``fin_q``. A read with
``fin_q`` whose bytes need a flush ends the packet one cycle later; the flush needs no head,
and the next packet is taken (again from the heads shown then) in the cycle of the flush.
When the entry is popped in the packet's last cycle (a one-beat ``pkt_last`` slot read as soon
as it is shown) or the prediction does not hold, the next packet is taken in the cycle after
the end and read from the cycle after that, as in a packet start from idle.

Beats of a slot
---------------

Both INCR and FIXED slots (``first_lane`` = 0 for FIXED) hold the bytes at lane offsets
``first_lane`` to ``first_lane + bytes - 1`` of consecutive beats. With
``span = first_lane + bytes - 1``, the slot has ``(span >> LANE_W) + 1`` beats; beat ``k``
has its first valid lane at ``first_lane`` for ``k = 0`` (else 0) and its last at
``span mod DATA_BYTES`` for the last beat (else ``DATA_BYTES - 1``). A slot with
``bytes = 0`` (null slot) is not read. The issue stage reads the head slot of the current
channel, one beat per cycle while it is present, its beat is in the array (`Read enable and
cut-through`_) and in its bank phase, pops it in the
cycle of its last read, and reads beat 0 of the next slot in the next cycle (the look-up then
shows it, and by the bank rotation its beat 0 is in the next cycle's bank).

Per-beat decisions
------------------

The issue stage keeps the accumulator state as it will be once every issued operation has
been merged: the fill ``f`` (0 to ``DATA_BYTES`` bytes in lanes 0 to ``f - 1``), the number of
descriptors that end in it and their codes. For a read beat of ``n`` bytes starting at lane
``lo`` it sets the rotation ``(f - lo) mod DATA_BYTES``, so the bytes land in lanes ``f`` to
``f + n - 1`` (wrapping), and decides:

===============================  =====================================================
Case                             Result
===============================  =====================================================
accumulator full (``f`` = beat)  send the accumulator; the read beat starts a new one
``f + n`` > beat                 send the completed beat; the wrapped rest starts a new
                                 accumulator (with this beat's descriptor end, if any)
``f + n`` <= beat, packet ends   send the merged bytes with ``last``
``f + n`` = beat, no end         send the full merged beat
otherwise                        keep the merged bytes (a beat that ends a descriptor
                                 exactly at the beat end is kept full: held)
===============================  =====================================================

When the packet ends with a beat of the first two cases, its last bytes are sent by a flush
operation in the next cycle (no read in that cycle). In a cycle with no read (no slot ready,
or the slot waits for its bank), a full accumulator that ends no descriptor is sent (spill).
All of this depends on the slot metadata only, so it is decided at read-request time and
travels with the read.

Held beat, null slot and close
------------------------------

A beat that holds a descriptor's last byte is never sent before it is known whether more
bytes of the packet follow: it stays in the accumulator until the next slot of the packet is
ready and read (more bytes follow, the beat goes out with ``last`` = 0 or takes more bytes),
or the slot was ``pkt_last`` (the beat goes out with ``last``), or:

- a null slot (``bytes`` = 0, ``pkt_last``) is popped unread and the held bytes leave as a
  beat with ``last`` = 1; with no byte held the packet ends without a beat;
- close: when the current channel has ``halt``, ``seq_pack_idle`` is high and no slot is
  present, the held bytes leave as the closing beat with ``last`` = 1 and the
  ``desc_ends`` of the descriptors that ended in it; with no byte held the packet ends
  without a beat.

Descriptor ends and codes
-------------------------

A descriptor's code is the first code other than ERR_OK among its slots (kept across its
slots, taken at its ``desc_last`` slot). When the last beat of a ``desc_last`` slot is merged,
the descriptor is appended to the list of the beat that holds its last byte; a beat can end
up to ``PREFETCH`` descriptors (one packet has at most ``PREFETCH`` descriptors). The beat
carries ``desc_ends`` and ``desc_errs`` (oldest in index 0, zero beyond ``desc_ends``). A
null slot ends no descriptor.

``err`` and ``err_lane`` (read code in transfer order, both modes). A byte's code is the code
of the first failing read beat of its descriptor if that beat is the byte's own read beat or
an earlier one, else ERR_OK: the unit is the read beat. The landing buffer gives each slot its
first failing code and that beat's index in the burst (``meta.err``, ``meta.err_beat``, see
:doc:`../interfaces`); the first failing code of the descriptor's earlier slots is kept as its
code so far. A packed beat's ``err`` is the code of its last byte; with ``err`` other than
ERR_OK, ``err_lane`` is the lowest lane whose byte belongs to the same descriptor as the last
byte and carries the code (so lanes ``err_lane`` to ``count - 1`` carry it, the lanes below do
not or belong to an older descriptor); ``err_lane`` is 0 with ERR_OK. In a copy packet (one
descriptor) the code, once set, stays to the packet's end, and every beat after the one where
it starts has ``err_lane`` = 0. The issue stage keeps the code beside the fill: the read
beat's code is the descriptor's code so far if that is not ERR_OK, else the head slot's code
when the beat's index is at least ``err_beat``; the accumulator keeps the code of its youngest
descriptor and its first lane, and whether the next read starts a new descriptor (after a
``desc_last`` slot's last beat, and at a packet start). A read's code starts at the
accumulator's lane if the accumulator holds failing bytes of the read's descriptor, else at
the fill lane where the read's bytes go; bytes a read leaves for the next beat start it at
lane 0. A beat sent from the accumulator alone (full accumulator before a read, flush, null
slot, close, spill) carries the accumulator's code and lane, any other sent beat the read's.
The descriptor's code in ``desc_errs`` is its first failing code over all its beats (the
egress response). The egress port does not use ``err`` or ``err_lane``; the copy writer
passes them on as the beat's read code and its first lane (:doc:`wr_align`).

Poisoned read beats (SEC-DED ECC of the landing buffer)
-------------------------------------------------------

The landing buffer flags a read beat with an uncorrectable ECC error (``lbuf_pack_rdata_ue``,
with the read data, :doc:`lbuf`). The issue stage decides every code from the slot metadata
before the data is read, so it cannot see it; the merge stage applies it, as a failing read
beat with the code ERR_ECC_UNCORR (the first failing beat of a descriptor decides):

- Three bits more in the operation (``pack_op_t``): ``first`` (first operation of a packet:
  the merge stage's state below starts empty), ``rd_end`` (the read beat holds its
  descriptor's last byte) and ``rd_ok`` (the descriptor's code up to and including this beat
  is ERR_OK, so a poison of this beat comes first; otherwise the earlier code stands).
- The merge stage keeps the poison of the open descriptor and, beside the issue stage's
  list of descriptor ends held in the accumulator, one poison bit per listed end (with the
  count of the list, following the same rules: a sent beat sends the list, with the read
  beat's end appended when the beat ends the packet; otherwise the read beat's end starts
  the next list or is appended to the held one). Every code of a poisoned descriptor in the
  sent beat's ``desc_errs`` becomes ERR_ECC_UNCORR.
- Copy instances (one descriptor per packet): ``err`` becomes ERR_ECC_UNCORR in every beat
  from the one holding the first poisoned bytes on, with ``err_lane`` the first lane of
  those bytes in that beat and 0 in later beats, so the write side gives the code only to
  write slots that hold a byte at or after the poisoned beat's first byte.
- ``ut_pack_chk``: the sideband check allows exactly these changes (``merge_poison``;
  ``a_merge_poison``: a code changes only to ERR_ECC_UNCORR).

No cycle is added: the state is updated at the rotator output, in the cycle of the
output-queue write. Not covered by the packer's unit bench (its landing-buffer model never
flags a beat); the top-level test ``ecc_rd`` exercises it (MM2S and MM2MM double errors;
passes in both configurations, :doc:`lbuf`, What was run). The packer's unit bench
``dv/unit/pack`` (the poison input tied low), link-bringup seeds 1, 2, 11, 12 and 22 with the
lists' plusargs: 5 of 5 pass; chiplet-io seeds not run.

CRC32C sideband (both modes). Each beat also carries ``desc_end_at``: for each descriptor of
``desc_ends``, the bytes of the beat up to and including its last byte (1 to ``count``,
increasing, zero beyond ``desc_ends``), and ``first``: lane 0 holds a descriptor's first
byte. The issue stage keeps them beside ``ends_q``: an end appended to the accumulator
takes the fill once the read's bytes are in (``read_sum``), an end that starts a new
accumulator (the read passes the beat end, or meets a full accumulator) the new fill; the
accumulator's ``first`` is the read's "new descriptor" flag when the read loads lane 0, and 0
for the rest of a read that passed the beat end (a descriptor ends only at a slot's last
byte, so a read's rest never starts one). Keyhole slots (FIXED, lane 0) and unaligned heads
and tails are already packed from lane 0 at this point, so the beats are the descriptor
bytes in transfer order. ``ut_pack_chk`` checks the positions (a_beat_end_at). The egress
instance gives every beat to the egress CRC32C engine as it enters the output queue
(``pack_crc_valid``, ``pack_crc_beat``); the copy instances' engines take the beats the fill
merges accept (:doc:`cpl`, section "Inline CRC32C", and ``ut_dma_top``).

Pipeline and latency
--------------------

==================================================  =========================================
Event                                               Cycle
==================================================  =========================================
read request and its operation (issue stage)        R
read data (``lbuf_pack_rdata_valid``)               R+2, into the rotator
rotator output (``ROT_STAGES`` = 2)                 R+4: merge, output-queue write
beat at the output-queue head (``pack_egr_valid``)  R+5
TVALID at the egress port                           R+6 for the read that completes the beat
packet entry popped, its ``pkt_last`` slot shown    P; next entry shown P+1
last operation of a packet                          X
next packet's first read, entry popped before X     X+1 (plus the bank-phase wait)
next packet's first read, otherwise                 X+2 (plus the bank-phase wait)
==================================================  =========================================

Throughput: one read and one output beat per cycle. A long aligned or unaligned transfer
sends one beat per cycle; a partial first or last beat of a descriptor costs no cycle of its
own unless two partial beats meet at a descriptor (or row) boundary whose bytes do not fill a
beat, which takes one read more than output beats. Between packets whose next entry is shown
before the end, the stream has no idle cycle of its own, one when the packet's last bytes need
the flush; otherwise one idle cycle more. To that the next packet's first read adds its bank
wait, 0 to ``LBUF_BANKS - 1`` cycles: none when its first beat is in the bank that follows the
previous packet's last read (for example, packets of one channel whose slots are whole
multiples of ``LBUF_BANKS`` beats). A gap in the slots of a packet (a beat not yet in the
array) is likewise rounded up by up to ``LBUF_BANKS - 1`` cycles. The egress target (a 64 KiB
transfer at one beat per cycle, the cycles from the first to the last beat at most the beats
plus 2) holds: the phase wait of the packet start lies before its first beat, and in a read
stream the egress instance reads each beat once it is in the array, so a channel whose
beats land one per cycle is read without a gap at every doorbell phase (``perf_egress``:
1,024 beats in 1,024 cycles).

Latency-class copy of one burst of ``n`` beats, from the last R beat of its read (``T``),
when the latency copy instance is idle or in this descriptor: the instance reads the burst's
beats as they land, its last read is in T+2+q+w (``q`` cycles of the last beat in its bank's
write queue, ``w`` = 0 to 3 cycles of bank-phase wait), the last packed beat is at the
output in T+7+q+w and AWVALID in T+12+q+w: 12 to 15 cycles with ``q`` = 0, whatever ``n``
(:doc:`../interfaces`, copy path; target 16).

Flow control
------------

The landing buffer has no ready and its read data cannot wait, so the merge pipeline never
stalls (the rotator's enable is tied high). Every operation that sends a beat reserves an
output-queue entry at issue; the reservation returns in the cycle after the beat leaves the
queue: the queue's pop is registered (``pop_q``) before the issue stage uses it, so the
sink's ready (``egr_pack_ready`` or a copy writer's ready, each a function of the channel
commands) never reaches the read decision (the chains across four unit boundaries of
:doc:`../synthesis`); the read decision itself reaches only the landing buffer's bank
enables, not its write decision (`Read request`_). An operation is issued only while fewer than ``OUTQ_DEPTH`` entries are
reserved or one returns in the same cycle. The round trip is ``MERGE_LAT + 2`` = 6 cycles, so
6 entries would sustain one beat per cycle. After a ready stall that used every entry, the
next read waits up to ``LBUF_BANKS - 1`` cycles for its bank; so that the queue does not run
dry meanwhile, ``OUTQ_DEPTH = MERGE_LAT + 1 + LBUF_BANKS`` = 9: when the ready returns, the 9
reserved beats cover the pops until the beat of the first new read (issued at most 1 + 3
cycles later, at the queue head 5 cycles after its issue) arrives. A ready stall of ``n``
cycles therefore costs the stream ``n`` cycles. (The registered pop costs one output-queue
entry, 553 bits per instance in chiplet-io.) The handshake is
``pack_egr_valid`` / ``egr_pack_ready`` on the queue head (from flops).

Output-queue residence (parameter ``HOLD``, 0 in every instance of ``ut_dma_top``). With
``HOLD`` > 1 each queue entry counts its cycles since its write and the head is shown to
the port only from its ``HOLD``-th cycle; the round trip and the queue (``OUTQ_DEPTH +
HOLD`` entries) grow by ``HOLD``. ``HOLD = crc32c_lat - 2`` on the egress packer would let
the egress CRC32C engine, fed at the queue's input, have a beat's results when the port's
response reaches the completion writer; it was not kept (every egress beat 7 cycles later
in chiplet-io, and a draining channel's beats held behind a stalled sink's beat in the
deeper queue): the record of a CRC_EN descriptor waits for its CRC instead (:doc:`cpl`,
section "Inline CRC32C").

Ordering
--------

One packet at a time, in the packet order; slots of the current channel in list order, beats
of a slot in beat order; operations reach the merge stage in issue order.

Drain, halt, abort
------------------

Drain of the current channel: no further read or pop of it (the landing buffer frees its
slots), the accumulator state is cleared, the packet entry is popped in the first cycle of
the drain unless it was popped before (the landing buffer hides that head and pops it too, one
pop) and the packet order goes on (the next packet may be named in that cycle). Operations of
the channel still in the merge pipeline reach the output queue; a beat at the queue head
whose channel has ``drain`` is not offered (``pack_egr_valid`` low) and leaves the queue
unsent. Queued entries of a draining or drained channel never reach the packer: the landing
buffer removes them when they reach the head of their order. Halt: accepted work finishes;
an open egress packet is closed as above (a copy packet is never left open). Abort acts
through its drain; ``ring_reset`` is not used. The copy instance acts in the same way on the
copy channels.

Busy vector
-----------

``pack_ctl_busy[c]``: the current packet is ``c``'s, or an operation of ``c`` is in the
read-latency delay line or the rotator (channel tags kept beside the rotator), or a beat of
``c`` is in the output queue. All terms are flops. This covers the reads in flight, the held
bytes and the beats not yet taken by the egress port; it also holds while ``c``'s packet is
current and waiting for its next slot.

State and storage
-----------------

No RAM. Flops (Yosys ``read_slang``, ``proc``, ``flatten``, ``techmap``, count of flop cells)
per instance, counted with an output queue of 8 entries of 547 bits, before the read code's
first lane, the registered output-queue pop and the read-stream flop were added (not
counted since): chiplet-io 6,181 (``COPY = 0``) and 6,180 (``COPY = 1``), link-bringup 1,031
and 1,030. Main items in chiplet-io in that count: output queue 8 x 547 bits, rotator 2 x (512 + 45) bits, accumulator 512
bits, read-latency delay line 2 x (44 + 6) bits, issue state about 55 bits (packet, entry
popped, end prediction, beat counter, descriptor code, accumulator code, fill, descriptor
ends and codes, flush, credits). The three output-queue entries for the bank phase cost about
1,640 flops per instance in chiplet-io. The read code's first lane adds ``LANE_W`` bits (6 in
chiplet-io, 3 in link-bringup) to every output-queue entry (553 bits in chiplet-io), the
registered pop a ninth entry,
to the operation sideband in the delay line and the rotator, and ``LANE_W`` + 1 bits of issue
state (the accumulator's code lane, the new-descriptor flag), and one flop more marks a read
stream (``streak_q``, `Read enable and cut-through`_).

Timing
------

Every decision of the issue stage starts from flops: its own state and the landing
buffer's head register (``lbuf_pack_head``), bank register (``lbuf_pack_rd_bank``) and
packet-order heads. The deepest logic is a 10-bit add (``first_lane + bytes - 1``), the
last-beat compare and two 7-bit adds (beat count, fill), then the read, pop and packet-order
pop into the landing buffer, where they select the next head register value among candidates
looked up from flops (see :doc:`lbuf`). The bank test (a 2-bit add and compare) is in
parallel with the slot decode and gates the read and the pop. ``pack_lbuf_chan``, the index of
the landing buffer's look-up, is a 2:1 choice between the current and the next packet's
channel under the end prediction, which uses ``fin_q`` instead of the last-beat compare: it
sees the bank test, the credit and the slot's ready and null bits, not the adds. The head
register keeps the look-up of the head slot (channel head, then the slot's ready bit and
metadata) out of this cycle (:doc:`../synthesis`, worst paths of chiplet-io). The merge
stage is one 2:1 lane mux after the rotator's output register. Synthesis and layout
results of the unit: :doc:`../synthesis`. The read code's compare (``beat_q >= err_beat``, a ``BEAT_W``-bit compare of
the beat counter and the head register's ``err_beat``, 3 bits in chiplet-io, 2 in
link-bringup) sits in the issue stage beside the last-beat compare and starts from the same
flops. After it, the beat's code is a 2:1 choice (the descriptor's code so far or the slot's
code) and its first lane a 2:1 choice between the accumulator's lane and the fill lane
(flops; the select is a test of flops); both then take the choice of the sent beat's fields
that the code takes, and are registered in the first register of the
read-latency delay line (``ut_pack_merge``, the operation's sideband), and in the issue
stage's accumulator code and lane registers. The path is shorter than the one through the
adds, which stays the deepest.

Assertions
----------

- ``ut_pack_chk``: reads only of the current packet's channel and its head slot, with
  the head register of the channel named in the previous cycle, never of a draining channel,
  in beat order and within the slot, and only in the bank phase
  (``(beat + rot) mod LBUF_BANKS = lbuf_pack_rd_bank``); pops only after all beats were read
  (a null slot unread); packet-order pops only of a valid head and never both at once; read
  data ``LBUF_RD_LAT`` cycles after its read; every sent beat leaves the merge stage
  ``MERGE_LAT`` cycles after issue with its sideband (``err`` and ``err_lane`` included);
  reserved entries at most ``OUTQ_DEPTH``, no write into a full queue (packet-order pops also
  of the hidden head of a current packet dropped by a drain); packed beats with count 1 to
  ``DATA_BYTES``, full unless last, no code beyond ``desc_ends``; valid and payload held until
  ready unless the channel drains; one packet at a time; the offered beat's channel busy;
  a latency-class pop only of a shown head or a drained one; a copy instance never pops a
  latency order (``a_cp_no_lat_pop``: each copy instance has one order); reads only with
  ``lbuf_pack_rd_en`` (``a_rd_en``), of a beat that is in the array (the slot ready, or the
  beat below ``wbeats``), of a bulk slot that is not ready only in the cycle after a read of
  the same channel (``a_rd_bulk_stream``). Copy
  instance: no null slot, ``desc_last`` equal to ``pkt_last`` on every
  slot read; a beat has ``desc_ends`` = 1 exactly when it is last, and then ``err`` =
  ``desc_errs[0]``; ``err`` of a packet, once not ERR_OK, stays the same to its end, with
  ``err_lane`` = 0 in every later beat. Both instances: ``err_lane`` below the beat's count (0
  with ERR_OK).
- ``ut_pack_issue_chk``: one operation per cycle (one-hot select); no beat sent without a
  credit; fill, descriptor ends and credits within range; a packet starts only at a
  boundary, never for a draining channel, and from the latency-class order when it shows an
  entry (``a_lat_first``, both instances, at a start and at a next packet); the order of the
  current packet changes only at a packet start (``a_order_at_boundary``); the next packet
  follows without idle cycle only after the entry was popped; every packet's entry popped
  once, by its end; a read with the end prediction ends the packet; egress: close exactly on
  its condition; copy: the closing condition never arises; ``pkt_first`` on the first slot of
  a packet only; pops only with a read or a null slot.
- ``ut_pack_merge_chk``: rotator output valid and channel follow the channel tags; read data
  only with an operation.
- ``ut_pack_outq_chk``: writes into free entries, pops of a valid head, valid entries exactly
  those between the pointers.

What was run
------------

Read streams (revision ``aec77c0``: a bulk slot that is not ready read below ``wbeats`` in
the cycle after a read of its packet, ``streak_q``, with ``a_rd_bulk_stream``), both
configurations: the unit bench ``dv/unit/pack``, whose landing-buffer model writes every
slot beat by beat before its ready and shows ``wbeats`` for it (not in the bulk copy lane), and fails a
read of a bulk slot that is not ready outside a read stream: 24 of 24 runs of
``dv/unit/unit.list`` pass; the egress runs whose slots land over several cycles (seeds 1,
2 and 4) read 54 to 820 beats of bulk slots before their ready (such a run that reads none
fails the bench's coverage). With the stream flop
bypassed on a copy of the RTL (a bulk slot's beats read below ``wbeats`` after any cycle,
never in the product), ``a_rd_bulk_stream`` fired in the egress runs of seeds 1, 2 and 4
of chiplet-io (seed 3, whose slots land at once, passed). ``make lint`` passes. Top-level
runs and figures: :doc:`lbuf` (What was run, read streams of bulk egress slots).

Read request (revision ``df3c8db``): the packer's unit bench, whose model of the landing
buffer fails a read without ``pack_lbuf_rd_req`` and shows no beat of a
slot in the first cycle the slot can be shown (as the landing buffer does), with the
checker's assertion that the request covers every read the cycle allows: 24 of 24 runs of
``dv/unit/unit.list`` pass (egress, bulk copy and latency copy instances, both
configurations). Top-level runs and figures: :doc:`lbuf` (what was run, bank claims).

The copy lanes (revisions ``453baba`` and ``af21a45``: one order per copy instance, the latency copy instance
``u_pack_cl`` beside the bulk one, ``lbuf_pack_rd_en``, reads of latency-class slots below
``wbeats``, then the registered output-queue pop with ``OUTQ_DEPTH`` = 9), both
configurations, checkers bound: ``make lint``, ``make elab`` pass; the unit bench
``dv/unit/pack`` 16 of 16 before the registered pop (its model shows ``wbeats`` = 0 and
``lbuf_pack_rd_en`` high, so neither is exercised there; the run after the registered pop
is listed in the commit that made it); top level ``lat_class_both`` (chiplet-io: latency copy
worst 16 cycles, target 16), ``mm2mm_*``, ``req_*_cp``, ``perf_*``, ``cov_inflight``,
``lat_class*``, ``lbuf_lend_*``: 90 of 90, and the chiplet-io half (45) again after the
registered pop, with the same performance figures (:doc:`lbuf`, What was run). Not run on
those revisions: synthesis of either copy instance.

The latency copy order (revision ``b0d15aa``: the copy packer takes the latency copy head
first at a descriptor boundary, with ``a_lat_first`` for both instances and
``a_order_at_boundary``), both configurations: the unit bench
``dv/unit/pack`` 16 of 16 (its copy instance has the latency input tied off, so it does not
exercise the latency copy order); at the top level ``lat_class*``, ``perf_lat_class``,
``perf_egress``, ``perf_copy*``, ``mm2mm_*``, ``mixed*``, ``req_*`` and the runs with
``drain`` in their name, every run passing but ``lat_class_both`` in chiplet-io on its copy
target (figures in :doc:`lbuf`, What was run, and :doc:`wr`, latency class: budgets);
``make lint`` and ``make elab`` pass. The runs below are of earlier revisions.

Read code from the failing read beat on (revision ``ced93ae``: ``err_beat`` from the
landing buffer, ``err`` and ``err_lane`` on every packed beat), both configurations:

- The unit bench ``dv/unit/pack`` (egress seeds 1 to 4, copy seeds 11 to 14): 16 of 16 pass;
  per run 56 to 577 beats whose code starts inside the beat and 41 to 416 failing slots whose
  failing beat is not their first.
- Top-level tests (``scripts/run_tests.py`` on every run of ``mm2mm_*``, ``perf_copy*``,
  ``lat_class_*``, ``mixed3_random`` and ``mixed_random``): 63 of 63 pass, among them
  ``mm2mm_err_order_tight`` and ``mm2mm_err_order``. Figures: ``perf_copy`` chiplet-io 0.946 / 0.947 (lane 5 to 43), 0.932 / 0.932
  (lane 61 to 2), 0.936 / 0.937 (sixteen descriptors), link-bringup 0.162 / 0.162;
  ``perf_copy_stall`` 0.946 / 0.946 and 0.931 / 0.931; ``perf_copy_egress`` 1,024 egress beats
  in 1,228 cycles; ``lat_class_both`` worst 5 cycles (10 saturated samples).
- The project's suite once on that revision (``scripts/run_tests.py``: every unit bench and
  top-level run of both configurations): 363 passed, 0 failed.
- ``make lint``: pass. ``make elab`` (Yosys ``read_slang`` of the whole design): pass.
- Faults put into copies of the RTL (never into the product), each run on the 16 runs of the
  unit bench: the slot's code given to every beat of the slot (``err_beat`` ignored): 16 of 16
  fail (wrong ``err``); the code's first lane always the fill lane (the accumulator's lane
  ignored): 16 of 16 fail (wrong ``err_lane``). A copy with the landing buffer's ``err_beat``
  held at 0 (the code from the slot's first beat on), run on ``mm2mm_err_order_tight`` in
  link-bringup: fails (record code RD_SLAVE where WR_SLAVE is expected, 2 errors).

On an earlier design with the copy path integrated (both instances wired: egress and copy),
before the read code from the failing read beat on, both configurations, in the project's suite (``make test``: 361 runs
passed, 0 failed, and the two known failures of ``dv/known_issues.list``,
``mm2mm_err_order_tight`` in both configurations: read codes are carried per read burst and
packed beat, not per byte, so a read error is reported ahead of a write error on earlier bytes
of the same read burst):

- The unit bench ``dv/unit/pack`` (below), egress instance on seeds 1 to 4 and copy instance
  (``+UT_PACK_COPY``) on seeds 11 to 14, in each configuration: 16 of 16 pass.
- Top-level tests with the checkers bound: the egress packer in every MM2S test (among them
  ``perf_egress``, chiplet-io 1,024 beats in 1,024 cycles, link-bringup logged, 6,820 cycles;
  ``perf_lat_class``, worst 6 cycles in chiplet-io; ``perf_copy_egress``, logged, 1,024 egress
  beats in 1,228 cycles beside copies on 3 channels), the copy packer in every MM2MM test:
  the directed copy tests ``mm2mm_*`` (all pass but ``mm2mm_err_order_tight``), ``perf_copy``
  (chiplet-io 0.946 read and 0.947 write beats per cycle, 131,101 bytes from lane 5 to lane
  43; 0.932 and 0.932, 98,307 bytes from lane 61 to lane 2; at 40-cycle read and write
  latency, first AR to last B), ``perf_copy_stall``, ``lat_class_both``, ``mixed3_random``.
- ``make lint`` (Verilator ``-Wall`` and slang on the whole design with the checkers, Verible
  format, the C driver) and ``make elab`` (Yosys ``read_slang`` of the whole design, both
  configurations): pass.

Earlier runs, on the unit with the bank phase, copy mode, ``err``, early entry pop and
next-packet look-up, before it was wired at the top level, with the head slot's bank
rotation ``rot`` added to ``slot_head_t`` and, for the runs that need the landing buffer, a
stand-in phase counter for ``lbuf_pack_rd_bank`` (the landing buffer's own bank phase was not
yet built then):

- Lint of ``ut_pack`` alone with the package, common and packer files and checkers,
  ``COPY`` = 0 and 1, both configurations: slang no warning; Verilator ``-Wall`` no warning
  but ``SYNCASYNCNET`` on ``rst_n`` (asynchronous reset and the checkers' ``disable iff`` on
  the same top-level input).
  The whole design was not linted then (the other units' new ports were not in place). Verible
  format check of the unit's files: clean.
- Yosys elaboration of ``ut_pack`` (``read_slang``, ``proc``, ``flatten``, latch check,
  ``check -assert``, ``techmap``), ``COPY`` = 0 and 1, both configurations: no problem; flop
  counts above.
- A copy of the unit bench, extended for this page (the forerunner of the committed bench, run
  outside the project's suite): bank phase and rotation in the landing-buffer model (a slot's
  rotation from the channel's beats allocated before it, a random phase at reset, every read
  checked to be in phase), the early entry pop and the next-packet rule in its packet-order
  model, the expected ``err`` of every beat from the byte stream (the code of each byte's
  descriptor up to its burst), ``COPY = 1`` (one descriptor per packet, noise on the ignored
  latency-class input, halts only between descriptors), a ready stall of 37 cycles in the middle
  of a transfer, and back-to-back packets of one channel with no idle cycle. 16 seeds per
  configuration and mode (64 runs): 63 pass; link-bringup copy seed 5 found no fault but missed
  the bench's coverage goal of a dead entry removed by the landing-buffer model (with the early
  entry pop and one-descriptor packets, no draining channel had a queued entry). Chiplet-io,
  ready high: 64 KiB in one descriptor 1,024 beats in 1,024 cycles (aligned, lane 5 and a random
  lane, keyhole), four unaligned rows 1,024 beats in 1,026 cycles, egress gather of four
  unaligned descriptors 1,024 beats in 1,027 cycles; 128 beats with a 37-cycle stall in 165
  cycles. Faults put into copies of the RTL (never into the product; the first five on the
  version before the early entry pop), each detected: ``err`` forced to ERR_OK; the
  accumulator's code replaced by the read's; the bank test removed (the bench's own check and
  ``a_rd_phase``); an output queue of 5 entries (the stall case, 168 cycles); the copy packer
  taking the latency-class order (``a_cp_no_lat``); the next packet taken before the entry pop
  (the bench's check and ``a_next_start``); the entry popped at the first slot (the bench's
  check); the end prediction a cycle late (back-to-back case: 4 idle cycles). Taking the next
  packet on any end with the entry popped, instead of only on a predicted end, was not detected:
  by reasoning, an end with the entry popped is always a predicted end, so the two rules should
  not differ (not proved).
- Top-level tests with this packer in the egress position (the copy instance not wired
  then), both configurations, all runs of the lists except ``s2mm_*`` and ``selftest_*``: 182
  runs pass, among them ``perf_egress`` (chiplet-io: 1,024 beats in 1,024 cycles; link-bringup
  logged: 1,024 beats in 6,820 cycles), ``lat_class_lb`` and ``perf_lat_class`` (88 % R beats
  per cycle in chiplet-io), ``drain*``, ``halt*``, ``req_*``, ``cov_*``, ``mm2s_*``. Without the
  early entry pop (one idle cycle between packets plus the bank wait) ``lat_class_lb`` and
  ``perf_lat_class`` failed in chiplet-io: one-burst packets of eight beats took 12 cycles
  each, 61 to 67 % R beats.
- The unit bench of the packer without the bank phase, the copy mode, ``err`` and the early
  entry pop failed with it, as expected; the committed bench follows this page (see below).

Unit bench
----------

``dv/unit/pack`` (``tb_pack``, runs in ``dv/unit/unit.list``, part of ``make test``) is
written from this page and :doc:`../interfaces`, not from the RTL. It models the landing
buffer and sequencer side (packet orders with dead entries hidden and removed by the model,
the head register of the channel named in the cycle before, read data ``LBUF_RD_LAT`` cycles
after a read, pops, drain frees, the sequencer idle signal) and drives the egress ready with
random and long stalls; an independent byte-queue model per channel predicts every packed
beat (data, count, last, channel, descriptor ends and codes), compared beat by beat. Cases:
every first lane with six lengths each, gather of 1 to ``PREFETCH`` descriptors including
1 to 3-byte descriptors, multi-row and FIXED slots, read error codes, null slots, a
latency-class channel overtaking, halts that hold back the last burst of a cut packet (the
close must wait for the sequencer's idle signal) and drains of the current packet, and
throughput cases with ready high. It also follows the bank phase, the copy mode, ``err`` and
the early entry pop of this page: its landing-buffer model drives ``lbuf_pack_rd_bank`` and the
head slot's ``rot`` and checks that every read is in the bank's phase, it expects the packet
entry to be popped as soon as the head shows the ``pkt_last`` slot and no idle cycle between
back-to-back packets of whole slots, it checks every beat's ``err`` and ``err_lane`` (each
failing slot gets a random failing beat ``err_beat``; a byte carries its descriptor's code
from that beat on; the expected ``err_lane`` is the lowest lane of the last byte's
descriptor whose byte carries the code; a run must see codes that start inside a beat and
failing beats after a slot's first), it writes every slot's beats one by one before its
ready and shows ``wbeats`` (except in the bulk copy lane), allowing a read of a slot that is
not ready below ``wbeats`` only for a latency-class slot or, for a bulk slot, in the cycle
after a read of the same channel, and with
``+UT_PACK_COPY`` it tests the copy instance (``COPY = 1``: each copy descriptor one packet,
3-D and keyhole sources, read codes on some bursts, halts at descriptor boundaries, drains,
the long output stall, throughput); both instances are built and the one not under test must
stay idle. Runs in ``dv/unit/unit.list``: egress seeds 1 to 4, copy seeds 11 to 14, both
configurations.

Not in this release
-------------------

- More than one landing-buffer read per cycle: two partial beats at a descriptor or row
  boundary that do not fill a beat cost one cycle.
- A packet whose entry is popped in its last cycle (a one-beat ``pkt_last`` slot read as soon
  as it is shown) is followed by one idle cycle.
