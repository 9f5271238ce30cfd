Egress packer (pack)
====================

Function
--------

``ut_pack`` (egress instance ``u_pack_egr``) is the realigner and packer of the egress path.
It follows the egress packet order, reads each packet's landing slots in order, one beat per
cycle, rotates the valid bytes of every beat to the current fill position with the common
``ut_byte_rotator``, merges them into an accumulator and emits lane-0 packed beats
(``pkt_beat_t``) to the egress port: rows, bursts and the descriptors of a packet are joined
without gaps, every beat is full except the packet's last, and ``last`` is set only there.
The beat that holds a descriptor's last byte is held until it is known whether more bytes of
the packet follow, so that a halt can still put ``last`` on that byte. Each beat carries the
number of descriptors of its channel that end in it and their codes.

=================  ========================================================================
Module             Content
=================  ========================================================================
ut_pack            wiring, drain filter at the output queue head, busy vector
ut_pack_issue      packet order, slot reads and pops, per-beat decisions from the slot
                   metadata, accumulator fill state, descriptor ends, output-queue credits
ut_pack_merge      read-latency delay line, ``ut_byte_rotator``, accumulator, beat assembly
ut_pack_outq       output queue of ``OUTQ_DEPTH`` packed beats (flops)
ut_pack_pkg        ``ROT_STAGES``, ``MERGE_LAT``, ``OUTQ_DEPTH``, the merge operation type
=================  ========================================================================

Interfaces
----------

See :doc:`../interfaces` (landing buffer to egress packer; packer to egress port). Inputs:
``ctl_all_cmd`` (``halt`` and ``drain``), ``seq_pack_idle``, ``lbuf_pack_pkt``,
``lbuf_pack_lat_pkt``, ``lbuf_pack_head``, ``lbuf_pack_rdata_valid`` / ``lbuf_pack_rdata``,
``egr_pack_ready``. Outputs: ``pack_lbuf_pkt_pop``, ``pack_lbuf_lat_pkt_pop``,
``pack_lbuf_chan``, ``pack_lbuf_rd_valid`` / ``pack_lbuf_rd``, ``pack_lbuf_pop_valid`` /
``pack_lbuf_pop_chan``, ``pack_egr_valid`` / ``pack_egr_beat``, ``pack_ctl_busy``.

``seq_pack_idle[c]`` is taken as: channel ``c`` has no accepted descriptor with bursts left
to issue and nothing in the sequencer's stage 1, and every burst issued so far is already
visible as a slot in ``c``'s list (the slot is linked in the cycle of its allocation, the
sequencer's context is cleared in the same cycle).

Packet order
------------

At a packet boundary the issue stage takes the latency-class head if it is valid, else the
bulk head, and makes it the current packet. ``pack_lbuf_chan`` names the channel of the
next cycle's packet (``pkt_chan_d``: the selected channel in the cycle of the selection, else
the current one), since the landing buffer registers that channel's head slot for the next
cycle. The entry stays at the head of its order while the packet is current and is popped in
the cycle the packet ends (last beat sent, null slot, close) or is dropped (drain). The
landing buffer shows no head of a draining channel and none of a drained channel's dead
entries (it pops those itself, see :doc:`lbuf`), so every head shown starts a packet.
Because the heads are registered and a pop shows the next entry one cycle later, the next
packet is selected in the cycle after a pop and read from the cycle after that.

Beats of a slot
---------------

Both INCR and FIXED slots (``first_lane`` = 0 for FIXED) hold the bytes at lane offsets
``first_lane`` to ``first_lane + bytes - 1`` of consecutive beats. With
``span = first_lane + bytes - 1``, the slot has ``(span >> LANE_W) + 1`` beats; beat ``k``
has its first valid lane at ``first_lane`` for ``k = 0`` (else 0) and its last at
``span mod DATA_BYTES`` for the last beat (else ``DATA_BYTES - 1``). A slot with
``bytes = 0`` (null slot) is not read. The issue stage reads the head slot of the current
channel, one beat per cycle while it is present and ready, pops it in the cycle of its last
read, and reads beat 0 of the next slot in the next cycle (the look-up then shows it).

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
operation in the next cycle (no read in that cycle). In a cycle with no slot ready, a full
accumulator that ends no descriptor is sent (spill). All of this depends on the slot
metadata only, so it is decided at read-request time and travels with the read.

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
last operation of a packet                          X (pop of the packet entry)
next packet selected / first read                   X+1 / X+2
==================================================  =========================================

Throughput: one read and one output beat per cycle. A long aligned or unaligned transfer
sends one beat per cycle; a partial first or last beat of a descriptor costs no cycle of its
own unless two partial beats meet at a descriptor (or row) boundary whose bytes do not fill a
beat, which takes one read more than output beats. Between packets the stream has one idle
cycle, two when the packet's last bytes need the flush.

Flow control
------------

The landing buffer has no ready and its read data cannot wait, so the merge pipeline never
stalls (the rotator's enable is tied high). Every operation that sends a beat reserves an
output-queue entry at issue; the reservation returns when the beat leaves the queue. An
operation is issued only while fewer than ``OUTQ_DEPTH`` entries are reserved or one leaves
in the same cycle. The round trip is ``MERGE_LAT + 1`` = 5 cycles, so
``OUTQ_DEPTH`` = 5 entries sustain one beat per cycle. The egress handshake is
``pack_egr_valid`` / ``egr_pack_ready`` on the queue head (from flops).

Ordering
--------

One packet at a time, in the packet order; slots of the current channel in list order, beats
of a slot in beat order; operations reach the merge stage in issue order.

Drain, halt, abort
------------------

Drain of the current channel: no further read or pop of it (the landing buffer frees its
slots), the accumulator state is cleared, the packet entry is popped (in the first cycle of
the drain; the landing buffer hides that head and pops it too, one pop) and the packet order
goes on. Operations of the channel still in the merge pipeline reach the output queue; a
beat at the queue head whose channel has ``drain`` is not offered (``pack_egr_valid`` low)
and leaves the queue unsent. Queued entries of a draining or drained channel never reach the
packer: the landing buffer removes them when they reach the head of their order. Halt: accepted work finishes; the open packet is closed as above. Abort acts
through its drain; ``ring_reset`` is not used.

Busy vector
-----------

``pack_ctl_busy[c]``: the current packet is ``c``'s, or an operation of ``c`` is in the
read-latency delay line or the rotator (channel tags kept beside the rotator), or a beat of
``c`` is in the output queue. All terms are flops. This covers the reads in flight, the held
bytes and the beats not yet taken by the egress port; it also holds while ``c``'s packet is
current and waiting for its next slot.

State and storage
-----------------

No RAM. Flops (Yosys count after techmap): chiplet-io 4,494, link-bringup 733. Main items in
chiplet-io: output queue 5 x 543 bits, rotator 2 x (512 + 41) bits, accumulator 512 bits,
read-latency delay line 2 x (40 + 6) bits, issue state about 45 bits (packet, beat counter,
descriptor code, fill, descriptor ends and codes, flush, credits).

Timing
------

Every decision of the issue stage starts from flops: its own state and the landing
buffer's head register (``lbuf_pack_head``) and packet-order heads. The deepest logic is a
10-bit add (``first_lane + bytes - 1``), the last-beat compare and two 7-bit adds (beat
count, fill), then the read, pop and packet-order pop into the landing buffer, where they
select the next head register value among candidates looked up from flops (see
:doc:`lbuf`). Before the head register, the look-up of the head slot (channel head, then the
slot's ready bit and metadata) came first in the same cycle (:doc:`../synthesis`, worst paths
of chiplet-io). The merge stage is one 2:1 lane mux after the rotator's output register.

Assertions
----------

- ``ut_pack_chk``: reads only of the current channel's ready head slot, never of a draining
  channel, in beat order and within the slot; pops only after all beats were read (a null
  slot unread); packet-order pops only of a valid head and never both at once; read data
  ``LBUF_RD_LAT`` cycles after its read; every sent beat leaves the merge stage
  ``MERGE_LAT`` cycles after issue with its sideband; reserved entries at most
  ``OUTQ_DEPTH``, no write into a full queue (packet-order pops also of the hidden head of a
  current packet dropped by a drain); packed beats with count 1 to ``DATA_BYTES``,
  full unless last, no code beyond ``desc_ends``; valid and payload held until ready unless
  the channel drains; one packet at a time; the offered beat's channel busy.
- ``ut_pack_issue_chk``: one operation per cycle (one-hot select); no beat sent without a
  credit; fill, descriptor ends and credits within range; a packet starts only at a
  boundary, never for a draining channel, and from the latency-class order when it has an
  entry; ``pkt_first`` on the first slot of a packet only; pops only with a read or a null
  slot.
- ``ut_pack_merge_chk``: rotator output valid and channel follow the channel tags; read data
  only with an operation.
- ``ut_pack_outq_chk``: writes into free entries, pops of a valid head, valid entries exactly
  those between the pointers.

What was run
------------

With the registered head and the landing buffer's removal of dead entries: lint
(Verilator ``-Wall``, slang) of the whole design with the checkers, both configurations, no
warning; the unit bench below (four seeds per configuration, throughput cases included) and
the top-level tests ``drain*``, ``abort``, ``mm2s*``, ``req_*``, ``perf_egress`` and ``cov_*``
pass. The text below is from before these changes.

Lint (Verilator ``-Wall`` and slang) of the whole design with the checkers, both
configurations: no warning in this unit. Verible format check of the unit's files: clean.
Yosys elaboration of ``ut_pack`` (``read_slang``, ``proc``, ``flatten``, ``check -assert``,
latch count) in both configurations: no problem. Private simulations (not part of the
project's suite) of ``ut_pack`` with ``ut_egress``, both configurations, assertions on,
random initial state, over a thousand runs on fixed seeds: a behavioral landing buffer
(packet orders, per-channel slot lists, random slot readiness and allocation, drain frees, a
latency-class channel), a sink with random and long-stalled TREADY, and a byte-level
scoreboard built from the slot contents. Traffic: aligned and unaligned single descriptors,
gather packets of up to ``PREFETCH`` descriptors, FIXED slots, multi-row descriptors, read
error codes, null slots, halted channels whose last packet loses its last descriptors,
drains of current and queued packets (also of halted and latency-class channels). Checked:
every byte, TKEEP, TLAST, TID, the response after each beat that ends descriptors (count and
codes), no beat of a draining channel except the one offered, busy clear at the end. In
chiplet-io, 64 KiB in one descriptor took 1,024 cycles from the first to the last egress
beat (1,024 beats), aligned and at lane offset 5; four unaligned 16 KiB descriptors in one
packet took 1,027 cycles for 1,024 beats. Injected faults (missing ``last``, a held beat sent
early, a wrong descriptor code, a wrong rotation, a missing close, a missing drain filter, an
early slot pop) were each detected.

Unit bench
----------

``dv/unit/pack`` (``tb_pack``, runs in ``dv/unit/unit.list``, part of ``make test``) is
written from this page and :doc:`../interfaces`, not from the RTL. It models the landing
buffer and sequencer side (packet orders with dead entries hidden and removed by the model,
the head register of the channel named in the cycle before, read data ``LBUF_RD_LAT``
cycles after a read, pops, drain frees, the sequencer idle signal) and drives the egress ready with
random and long stalls; an independent byte-queue model per channel predicts every packed
beat (data, count, last, channel, descriptor ends and codes), compared beat by beat. Cases:
every first lane with six lengths each, gather of 1 to ``PREFETCH`` descriptors including
1 to 3-byte descriptors, multi-row and FIXED slots, read error codes, null slots, a
latency-class channel overtaking, halts that hold back the last burst of a cut packet (the
close must wait for the sequencer's idle signal) and drains of the current packet. A run
fails when one of these cases never occurred. Throughput with ready high and slots ready:
the bench predicts the cycle count of each case from the per-beat rules above and compares
(chiplet-io: 64 KiB in 1,024 cycles; four unaligned gather descriptors 1,024 beats in 1,027
cycles). Two deliberate test bugs, each applied to a copy of ``ut_pack_issue.sv`` and never
to the product, were caught:

=====================================================  ============================================
Old text / new text                                    Result
=====================================================  ============================================
``desc_code = (desc_err_q != ERR_OK) ? desc_err_q :    seeds 1 and 2 fail: desc_errs[0] 0,
head_meta.err;`` / ``desc_code = head_meta.err;``      expected 2
``op_close = ... && cur_halt && cur_seq_idle;`` /      seeds 1 to 4 fail: packet popped before its
``op_close = ... && cur_halt;``                        end (halt 1 idle 0)
=====================================================  ============================================

Not covered by the bench: reset in the middle of traffic; the copy-path instance.

Not in this release
-------------------

- The copy-path instance (copy descriptor order, packed stream to the write side): the write
  side is not in this release.
- Selecting the next packet in the cycle of the previous packet's end: there is one idle
  stream cycle between packets.
- More than one landing-buffer read per cycle: two partial beats at a descriptor or row
  boundary that do not fill a beat cost one cycle.
