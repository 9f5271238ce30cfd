Landing buffer (lbuf)
=====================

Function
--------

``ut_lbuf`` holds the data of every read burst from its issue until its consumer has read
it. It has ``LBUF_SLOTS`` slots of ``BURST_BEATS`` beats in ``LBUF_BANKS`` one-port banks, a
free list of slots, per-slot metadata with the burst's first failing response, per-burst
ready tracking, per channel two in-order slot lists, the egress packet order (bulk and
latency class), and the slot status the scheduler needs. R writes never wait, so RREADY of
the data port never drops; consumer reads never wait and return data ``LBUF_RD_LAT`` = 2
cycles after the request.

Submodules:

=================  ======================================================================
Module             Content
=================  ======================================================================
ut_lbuf            wiring, channel of the reads in flight, busy vector
ut_lbuf_slots      slot table: free list, per-slot state, consume and landing lists,
                   drain frees, head look-up, read address, scheduler status
ut_lbuf_free       free list: FIFO of slot indices, one allocation and two frees per cycle
ut_lbuf_banks      bank array: ``ut_ram_1p`` banks, write queues, read pipeline
ut_lbuf_pkt        packet order: two orders with registered heads, per-channel entry
                   and dead-entry counts, order room, head vector
ut_lbuf_pkg        sizes, slot metadata type, address functions
=================  ======================================================================

Interfaces
----------

See :doc:`../interfaces` (scheduler inputs; read engine and landing buffer; landing buffer to
egress packer): allocation (``rd_lbuf_alloc_valid``, ``rd_lbuf_alloc``,
``lbuf_rd_alloc_slot``), landing (``rd_lbuf_land_valid``, ``rd_lbuf_land``), cancelled
slots (``rd_lbuf_cancel_valid``, ``rd_lbuf_cancel_chan``), scheduler status
(``lbuf_sched_slots``, ``lbuf_sched_held``, ``lbuf_sched_head``), the consumer interface
(``lbuf_pack_pkt``, ``lbuf_pack_lat_pkt`` and their pops, ``pack_lbuf_chan`` and
``lbuf_pack_head``, reads, pops) and ``lbuf_ctl_busy``. Of ``ctl_all_cmd`` only ``drain`` is
used.

Array organization
------------------

Beat ``b`` of slot ``s`` lies in bank ``(b + rot(s)) mod LBUF_BANKS`` at word
``s * (BURST_BEATS / LBUF_BANKS) + b / LBUF_BANKS`` of that bank (the word is
``{s, b} >> log2(LBUF_BANKS)``: a concatenation and a shift). ``rot(s)`` is the slot's bank
rotation, set at allocation to the channel's bank phase: the number of beats of all earlier
slots of the channel, modulo ``LBUF_BANKS``. So the beats of a channel, counted across its
slots in allocation order, visit the banks in strict rotation whatever the burst lengths;
without the rotation a run of one-beat bursts would put every beat of every slot in bank 0.
Within one slot every bank holds ``BURST_BEATS / LBUF_BANKS`` of its beats at distinct words,
so the rotation never makes two beats share a word. ``BURST_BEATS`` must be at least
``LBUF_BANKS`` (checked at elaboration).

========================  ==========================  ====================================
Configuration             Banks                       Total
========================  ==========================  ====================================
chiplet-io                4 x ``ut_ram_1p`` 64 x 512  16 KiB (macros in synthesis)
link-bringup              4 x ``ut_ram_1p`` 16 x 64   512 B (flops: 1,024 bits per bank)
========================  ==========================  ====================================

Bank access and write queues
----------------------------

In every cycle each bank does at most one access: a consumer read of that bank; otherwise
the oldest queued write of that bank; otherwise the arriving R write if it is for that
bank. An arriving write that meets a read in its bank, or finds older writes of its bank
queued, is queued: its data and word go to a shared pool of ``WQ_BOUND + 1`` flop entries
(the lowest free entry) and the entry index to the bank's in-order queue (``ut_fifo`` of
``WQ_BOUND`` indices). A queued write leaves the pool in the cycle it is written to its bank;
the entry can be taken again from the next cycle. Writes of one bank are written in arrival
order, so two writes of one word (never the case for a correct burst, but harmless) keep
their order. The array reports each write performed (bank, word) to the slot table.

Write-queue storage (flops): chiplet-io 17 pool entries x (512 + 6) bits and 4 bank queues
of 16 x 5 bits; link-bringup 3 x (64 + 4) bits and 4 queues of 2 x 2 bits. Read pipeline: the
bank index of the read (2 bits), the output register (``DATA_W`` bits) and two valid flops.

Write-queue bound
-----------------

``WQ_BOUND = NUM_CH`` (16 in chiplet-io, 2 in link-bringup). The bound holds under these
conditions, which the units around the buffer meet: at most one R beat arrives per cycle
(the read engine's landing register); each channel's beats arrive in the channel's
allocation order (ARID = channel); at most one consumer read per cycle; the consumer reads
each slot's beats in order from beat 0, each beat once, and a channel's slots in its consume
order (the egress packer does this).

*Rotation.* Count the beats of channel ``c`` in allocation order. By the bank rotation the
j-th beat is in bank ``(j + const) mod LBUF_BANKS``. Landing follows this order, and so do the
consumer reads of ``c``. Hence among ``x`` consecutive landed beats of ``c`` at most
``ceil(x / LBUF_BANKS)`` are in a given bank, and likewise for ``y`` consecutive reads.

*One bank.* Let ``Q(t)`` be the writes of bank ``k`` still pending at the end of cycle ``t``.
Bank ``k`` writes one pending write in every cycle it is not read, so for the window
``[s, t]`` of ``L`` cycles that starts when ``Q`` was last zero,
``Q(t) = A - (L - R)``, with ``A`` the writes for ``k`` arriving and ``R`` the reads of ``k`` in
the window. With ``N = NUM_CH`` channels, ``x_c`` beats of channel ``c`` landing and ``y_c``
reads of ``c`` in the window (sums at most ``L`` each), and ``B = LBUF_BANKS``::

   A <= sum_c ceil(x_c / B) <= min(L, N) + (L - min(L, N)) / B

and the same bound for ``R``. For ``L <= N`` this gives ``Q <= A + R - L <= L <= N``; for
``L > N`` it gives ``Q <= N - (L - N)(1 - 2/B) <= N`` (``B >= 2``). So ``Q <= N`` in every
bank and every cycle.

*All banks.* The total of pending writes grows in a cycle only if the arriving write is for
the read bank and no other bank has a pending write (each other bank with a pending write
performs one). Then all pending writes are in that one bank, so the total equals that bank's
``Q <= N``; between such cycles it does not grow. So the pool never holds more than ``N``
pending writes; at the allocation of an entry at most ``N`` entries are held from earlier
cycles, and ``N + 1`` entries always have a free one. A bank queue of ``N`` indices pushed
while full is popped in the same cycle (``ut_fifo`` accepts it).

*Drain.* A drained channel's unread slots are never read, so its read order restarts at
another bank after the drain: each restart adds at most one term ``(B - 1) / B`` to the sum
for ``R`` of a long window (``L > N``), whose margin is ``(L - N)(1 - 2/B)``. A restart needs
the channel to stop, restart and land a new burst (many cycles), so the margin covers it.

The checker asserts the bound (pending writes at most ``WQ_BOUND``), a free pool entry and
room in the bank queue at every queued write. The bound is a worst case: it needs all
channels to land one-beat bursts in one bank while the consumer reads one-beat packets of all
channels in the same bank.

Slot table
----------

Per slot (flops): static metadata (``chan``, ``first_lane``, ``bytes``, ``fixed``, ``lat``,
``pkt_first``, ``pkt_last``, ``desc_last``), bank rotation, beat count
``ceil((first_lane + bytes) / DATA_BYTES)`` (0 for a null burst), consume-list and
landing-list successor, first failing code, written-beat count and ready bit.

Per channel (flops): consume list head, tail and count (every slot of the channel in
allocation order, null slots included); landing list head (the slot landing next), tail,
count, beat counter, its bank and beat count (non-null slots only); bank phase.

- Allocation (cycle of ``rd_lbuf_alloc_valid``): the free-list head ``lbuf_rd_alloc_slot``
  (from flops) is linked at the tail of the channel's consume list and, if not null, of its
  landing list; metadata, rotation and beat count are written; code ERR_OK, written count 0;
  a null slot's ready bit is set (visible the next cycle).
- Landing (cycle of ``rd_lbuf_land_valid``): the beat goes to the channel's landing slot and
  beat counter (``land_bank`` and ``land_word`` are a per-channel look-up of flops); after the
  slot's last beat the landing list advances to the next slot (or to a slot allocated in the
  same cycle). No search: every step follows a pointer.
- Cancel (cycle of ``rd_lbuf_cancel_valid``): the landing slot of ``rd_lbuf_cancel_chan``
  gets no beats (its command was cancelled by a drain in the read engine). The landing list
  advances as after a last beat (successor ``lnext`` of that slot), and the slot's ready
  bit is set, visible the next cycle: ready and empty, its code ERR_OK. The read engine
  reports only while the channel drains, has no burst outstanding and no beat in its
  landing register, so no landing beat of the channel meets a cancel, the named slot has no
  beat written, and the reported slots are the channel's youngest landing slots in their
  order.
- Ready: the written-beat count counts the writes performed in the array (up to one per bank
  per cycle); the slot is ready in the cycle after its last beat is in the array, not when it
  is queued. A slot with a queued write is therefore never ready, never read and never freed.
- First failing code: the first landing beat of the slot with a response other than OKAY
  sets the code (DECERR: ERR_RD_DECODE; SLVERR or EXOKAY: ERR_RD_SLAVE); later beats do not
  change it. The code is complete before the slot is ready.
- Head register: ``lbuf_pack_head`` (present = consume count not zero, ready, slot,
  metadata with the code) is a register. In every cycle it is loaded with the head slot of
  the channel ``pack_lbuf_chan`` names (the packer's channel of the next cycle) as the table
  will be after this cycle's allocation, pop, drain free, landing and writes, so it equals a
  look-up of the table in the next cycle: a pop in cycle X shows the next slot in X+1, a
  slot whose last beat is written in T+1 shows ready in T+2, a null slot allocated in A
  shows ready in A+1. The candidates (the channel's current head, its successor, the slot
  allocated now) are looked up from flops; the cycle's pop or drain free of that channel only
  selects among them. The head's bank rotation is registered with it.
- Read address: the consumer read's bank is ``(beat + rot(slot)) mod LBUF_BANKS``; reads
  are of the head slot, so ``rot`` comes from the head register.
- Pop: frees the consume-list head of ``pack_lbuf_pop_chan`` unless the channel drains.

Free list: a flop FIFO of slot indices (``LBUF_SLOTS`` entries, full after reset with slots
0 to ``LBUF_SLOTS - 1``), one allocation and two frees per cycle (a pop and a drain free), a
freed slot allocatable from the next cycle.

Storage (flops): chiplet-io 32 slots x 50 bits, 16 channels x 43 bits, free list 32 x 5 bits;
link-bringup 16 slots x 36 bits, 2 channels x 35 bits, free list 16 x 4 bits. Head register:
present, ready, slot, metadata and rotation (chiplet-io 44 bits, link-bringup 33 bits).

Pipeline and latency
--------------------

=====================================================  =======================================
Event                                                  Cycle
=====================================================  =======================================
allocation (``rd_lbuf_alloc_valid``)                   A; a null slot is ready in A+1
R handshake of a burst's last beat (read engine)       T
landing of that beat (``rd_lbuf_land_valid``)          T+1; written in T+1 unless it waits
slot ready (``lbuf_pack_head.ready``)                  T+2 when the write did not wait
consumer read (``pack_lbuf_rd_valid``)                 R: the bank is read in R
read data (``lbuf_pack_rdata_valid``)                  R+2 (bank output registered in R+1)
pop (``pack_lbuf_pop_valid``)                          X; head shows the next slot in X+1,
                                                       the slot is allocatable from X+1
=====================================================  =======================================

A read in the cycle of the pop of its slot still returns the slot's data: the bank is read in
that cycle and the slot cannot be allocated, let alone written, before X+1.

Packet order
------------

Two orders, bulk and latency class, each a head register with a ``ut_fifo`` of
``LBUF_SLOTS + HEAD_RESERVE`` entries behind it. An allocation with ``pkt_first`` pushes
``{chan}`` into the order ``meta.lat`` selects; a push into an empty order is the head in the
next cycle. The head registers hold ``lbuf_pack_pkt`` and ``lbuf_pack_lat_pkt``; a pop
removes the head and the next entry is the head in the next cycle. Per channel: the number of
entries in each order, the number of dead entries in each order, and whether the channel is
between a ``pkt_first`` and its ``pkt_last`` allocation (cleared while it drains).

*Dead entries.* While ``c`` drains, every entry of ``c`` in an order is dead: the dead count
takes the entry count in every drain cycle. The order is not searched: the orders keep their
order, so the dead entries of ``c`` are its oldest entries there, and a head whose channel has
dead entries in that order is dead. A channel that starts again pushes live entries behind
its dead ones; the dead count falls by one as each dead head leaves. A head that is dead, or
whose channel drains, is hidden from the packer (``valid`` low; a function of flops: the
head register, the drain level and the per-channel dead count) and popped by the buffer in
the same cycle. The packer pops only the heads it sees, and the head of its current packet
when the packet is dropped in the first cycle of its channel's drain (hidden then, not yet
dead): that pop and the buffer's are one pop. So a drained channel's entry behind another
channel's packet is no work of the channel (busy vector) and leaves as soon as it reaches the
head, whatever the packet ahead of it waits for.

*Order room.* A dead entry holds no slot, so the slots alone no longer bound the entries of an
order (repeated drains and restarts behind a stalled head packet could add entries without
end). The scheduler status therefore includes the room of the fuller order: ``LBUF_SLOTS``
less its entries behind the head after this cycle (``order_room``, see below). Every entry
behind a head that is not dead holds at least its first slot, so without dead entries the room
is at least the free slots and changes nothing; with them it keeps the entries behind a head
at most ``LBUF_SLOTS``, plus at most ``HEAD_RESERVE`` bursts of the bulk head packet that the
scheduler may grant without that room (they push no entry while the packet is open; the
``HEAD_RESERVE`` extra FIFO entries cover a grant made on a head-vector bit one cycle old).

Scheduler status
----------------

Registered, from the next-state values, so each includes every allocation, pop and drain
free up to the previous cycle:

- ``free_lat`` = the free part of the latency reserve: ``min(free slots, LAT_SLOTS - slots
  held by latency-class bursts)``;
- ``free_bulk`` = free slots minus the latency reserve not in use, that is
  ``max(0, LAT_SLOTS - slots held by latency-class bursts)``, not below 0 (a slot counts as
  held by a latency-class burst from its allocation to its free);
- both capped by the packet-order room ``R`` (above): ``free_lat`` at most ``R``,
  ``free_bulk`` at most ``R + HEAD_RESERVE``. Every grant except one of the bulk head packet
  needs ``free_lat - n > 0`` or ``free_bulk - n > HEAD_RESERVE`` (:doc:`sched`, with ``n``
  every grant in flight), hence at most ``R`` pushes; the cap binds only while dead entries
  wait in an order;
- ``lbuf_sched_held[c]`` = slots in ``c``'s consume list (the count flops);
- ``lbuf_sched_head``: at most one bit, the bulk head channel ``h`` when ``h`` has exactly one
  bulk entry, that entry is live, and ``h`` is between a ``pkt_first`` and its ``pkt_last``
  allocation.

Flow control
------------

The buffer has no backpressure on any input: the scheduler only grants a burst when a slot
is free (``free_lat``, ``free_bulk``), R beats are always written or queued, and consumer
reads are always served. Allocation without a free slot, a read of a slot that is not a
ready head and a pop of an absent head are errors of the neighbouring units and asserted.

Drain, halt, abort
------------------

While ``ctl_all_cmd[c].drain`` is high, pops of ``c`` are ignored and the buffer frees
``c``'s consume-list slots itself, head first, each once it is ready: a ready slot at once, a
slot still landing in the cycle after its last beat is written, a slot of a cancelled
command (never issued on AR, see :doc:`rd`) once its cancel has made it ready. R beats of
``c`` are still written (they never wait). Among draining channels with a ready head a round-robin arbiter
(``ut_rr_arb``) picks one free per cycle, in the same cycle as a consumer pop of another
channel (the free list takes both). Halt and ``ring_reset`` change nothing here; abort acts
through its drain.

Busy vector
-----------

``lbuf_ctl_busy[c]``: ``c``'s consume list is not empty (slots of cancelled commands
included, until freed), or ``c`` has live (not dead) entries in a packet order, or a consumer
read of ``c`` is in the two-cycle read pipeline. Queued writes of ``c``
belong to a slot that is not ready, which is in ``c``'s consume list, so they are covered.
All terms are flops.

Assertions
----------

- ``ut_lbuf_free_chk``: allocation only with a free slot (count and a shadow set of free
  slots); occupancy at most ``LBUF_SLOTS``; no double free (a freed slot must not be free,
  the two frees of a cycle differ); count equal to the shadow set.
- ``ut_lbuf_slots_chk``: a read names a ready slot at the head of its channel's consume list
  and a beat of the burst; a pop of a channel not draining names a present, ready head; a
  landing beat finds a landing slot; a burst has at most ``BURST_BEATS`` beats; slots in the
  consume lists plus free slots equal ``LBUF_SLOTS``; the drain grant is one-hot or zero and
  never frees the slot a pop frees; ``free_lat <= LAT_SLOTS`` and
  ``free_bulk + free_lat <= LBUF_SLOTS``; a cancel names a draining channel with a landing
  slot that has no beat landed or written, and meets no landing beat of that channel; the
  head register equals the table's head of the channel named in the previous cycle (present,
  slot, ready, code, every metadata field, rotation), and a read names the registered head.
- ``ut_lbuf_banks_chk``: at most one write arrives per cycle; every queued write finds a free
  pool entry and room in its bank queue; pending writes at most ``WQ_BOUND``; at most one
  access per bank and cycle; read data exactly ``LBUF_RD_LAT`` cycles after each read.
- ``ut_lbuf_pkt_chk``: head vector one-hot or zero, only the bulk head's channel, never one
  with a dead bulk head; consumer pops only with a head entry and never of a dead one; a
  visible head is live and its channel not draining; order FIFOs never written when full;
  order room at most ``LBUF_SLOTS``; entry counts within range, dead entries at most the
  entries, all entries dead the cycle after a drain cycle.
- ``ut_lbuf_chk``: no consumer read of a channel with dead packet entries (a drained
  channel's packets are never read).

What was run
------------

Dead entries and the head register: lint (Verilator ``-Wall``, slang) of the whole design
with the checkers, both configurations, no warning; the unit bench below (both
configurations, three seeds each) and the top-level tests ``drain*``, ``abort``, ``mm2s*``,
``req_*``, ``perf_egress`` and ``cov_*`` pass, among them ``drain_queued_ar`` (a drained
channel reports STOPPED while another channel's packet heads the order and its ARREADY is
held low). The order-room cap has not been driven to its limit by a test (repeated drains and
restarts behind a stalled head packet until an order is full): only its value without dead
entries is compared (the status comparisons below).

Synthesis of ``ut_lbuf`` alone (``make synth UNIT=ut_lbuf CONFIG=chiplet-io``; the unit's
ports constrained as the top's, 600 ps of external input delay), with the dead entries and
the head register: worst slack -126.4 ps (31 levels) from the input ``ctl_all_cmd`` (the
drain level) through the drain-free arbitration, the free count and the order-room cap into
``sched_slots``; four endpoints fail, all of that group. In the top level ``ctl_all_cmd``
comes from flops of the channel controller, not 600 ps into the cycle. The head register
ends paths with at least 144.1 ps of slack (from ``ctl_all_cmd``); paths from the packer's
inputs have at least 538.7 ps (``pack_lbuf_pop_chan`` to ``sched_held``). The top level
was not synthesized again.

Earlier runs, before the dead entries and the head register: lint (Verilator ``-Wall`` and
slang) of the whole design with the checkers, both configurations: no warning in this unit.
Yosys elaboration (``read_slang``, ``proc``,
``check -assert``, latch count) of the whole design in both configurations, chiplet-io with
the RAM macros read as blackboxes: no problem. Private simulations (not part of the
project's suite), both configurations, assertions on, random initial state, many seeds:

- the read engine and the buffer with an AXI read slave model (random latency, out-of-order
  and beat-interleaved return across IDs, random error responses) and an in-order consumer
  that follows the packet orders like the egress packer, with random read gaps; bursts of
  random address and length (many of one beat), FIXED and null bursts, a latency-class
  channel; random drains. (This bench is now ``dv/unit/lbuf`` in ``make test``; it also
  drains channels while ARREADY is held low with their commands queued behind the AR
  register, expects those commands cancelled from the specification, fails any AR of one of
  them, and counts the read engine's cancels per drain. Its packet-order model marks every
  entry of a draining channel dead, expects a dead head hidden and removed by the buffer in
  the cycle it heads its order, and does not count dead entries as work of the channel; a run
  fails when no dead entry was removed.) Checked against models written in
  the test: every beat read, the
  metadata and first failing code of every slot, the packet-order heads, the head vector,
  ``free_lat``, ``free_bulk`` and ``lbuf_sched_held``, all slots free and all queues empty
  at the end, RREADY never low with RVALID high. Writes did queue behind reads (hundreds of
  times per run), and pops coincided with drain frees;
- the bank array alone, hammering one bank with a read and a write in every cycle until
  ``WQ_BOUND`` writes were pending (16 and 2), including repeated writes of one word, mixed
  with random traffic; every read compared with a model of the array. With one write more
  than the bound, the queue assertion fired as intended.

Not in this release
-------------------

- A second consumer (the copy packer and its copy descriptor order): the buffer serves the
  egress consumer only.
- ECC on the banks and queues (next release).
- The write-queue bound assumes the consumer reads each slot's beats in order, once each; no
  assertion checks the read order itself (the bound is asserted).
