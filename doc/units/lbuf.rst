Landing buffer (lbuf)
=====================

Function
--------

``ut_lbuf`` holds the data of every read burst from its issue until its consumer has read
it. It has ``LBUF_SLOTS`` slots of ``BURST_BEATS`` beats in ``LBUF_BANKS`` one-port banks, a
free list of slots, per-slot metadata with the burst's first failing response and the pool
the slot is charged to, per-burst ready tracking, per channel two in-order slot lists, the
packet orders (egress bulk and latency class, copy bulk and latency class), and the slot
status the scheduler needs. It has three consumers: the egress packer (signals ``pack_*``),
the bulk copy lane's packer (signals ``cp_*``) and the latency copy lane's packer (signals
``cl_*``), each with its own orders, head register, read request and pops; the two copy
lanes share the copy bank phase and its read pipeline, the latency lane first (Copy lanes
and cut-through). Each consumer reads at most one beat per cycle, in the
bank its fixed bank phase allows; R writes never wait, so RREADY of the data port never
drops; consumer reads never wait and return data ``LBUF_RD_LAT`` = 2 cycles after the
request. A consumer reads a latency-class slot's beats as they are written, a bulk slot
once it is ready, and the egress packer a bulk slot's written beats also while it streams
(Copy lanes and cut-through).

Submodules:

=================  ======================================================================
Module             Content
=================  ======================================================================
ut_lbuf            wiring, consumer ports, channel of the reads in flight, busy vector
ut_lbuf_slots      slot table: free list, per-slot state and pool charge, consume and
                   landing lists, drain frees, the three head registers, read addresses
ut_lbuf_pool       slot accounting: the pool charge of each allocation, slots held per
                   charge, lending bound, scheduler status with the order-room caps
ut_lbuf_free       free list: FIFO of slot indices, one allocation and three frees per
                   cycle
ut_lbuf_banks      bank array: ``ut_ram_1p`` banks, bank phases, write queues, two read
                   pipelines
ut_lbuf_pkt        packet orders: four orders with registered heads, per-channel entry
                   and dead-entry counts, order rooms, three head vectors (one for
                   both copy orders)
ut_lbuf_pkg        sizes, bounds, pool encoding, slot metadata type, address functions
=================  ======================================================================

Interfaces
----------

See :doc:`../interfaces` (scheduler inputs; read engine and landing buffer; landing buffer to
egress packer; copy path): allocation (``rd_lbuf_alloc_valid``, ``rd_lbuf_alloc``,
``lbuf_rd_alloc_slot``), landing (``rd_lbuf_land_valid``, ``rd_lbuf_land``), cancelled
slots (``rd_lbuf_cancel_valid``, ``rd_lbuf_cancel_chan``), scheduler status
(``lbuf_sched_slots`` with ``free_lat``, ``free_bulk`` and ``free_copy``,
``lbuf_sched_held``, ``lbuf_sched_head``, ``lbuf_sched_lat_head``, ``lbuf_sched_cp_head``),
the egress consumer (``lbuf_pack_pkt``, ``lbuf_pack_lat_pkt`` and their pops, ``pack_lbuf_chan`` and
``lbuf_pack_head``, reads, pops, ``lbuf_pack_rd_bank``), the copy consumer
(``lbuf_cp_pkt`` and ``cp_lbuf_pkt_pop``, ``cp_lbuf_chan`` and ``lbuf_cp_head``,
``cp_lbuf_rd_valid``, ``cp_lbuf_rd``, ``lbuf_cp_rdata_valid``, ``lbuf_cp_rdata``,
``cp_lbuf_pop_valid``, ``cp_lbuf_pop_chan``, ``lbuf_cp_rd_bank``, and the latency copy order
``lbuf_cp_lat_pkt`` with ``cp_lbuf_lat_pkt_pop``) and ``lbuf_ctl_busy``.
Of ``ctl_all_cmd`` only ``drain`` is used. Each consumer reads only slots of its own
bursts: the egress consumer those with ``meta.copy = 0``, the copy consumer those with
``meta.copy = 1`` (a channel has one direction while it runs).

Array organization
------------------

Beat ``b`` of slot ``s`` lies in bank ``(b + rot(s)) mod LBUF_BANKS`` at word
``s * (BURST_BEATS / LBUF_BANKS) + b / LBUF_BANKS`` of that bank (the word is
``{s, b} >> log2(LBUF_BANKS)``: a concatenation and a shift). ``rot(s)`` is the slot's bank
rotation, set at allocation to the channel's bank phase: the number of beats of all earlier
slots of the channel, less the beats of those of them that were cancelled (below), modulo
``LBUF_BANKS``. So the beats a channel lands, counted across its slots in landing order,
visit the banks in strict rotation whatever the burst lengths, across drains included;
without the rotation a run of one-beat bursts would put every beat of every slot in bank 0.
Within one slot every bank holds ``BURST_BEATS / LBUF_BANKS`` of its beats at distinct
words, so the rotation never makes two beats share a word. ``BURST_BEATS`` must be at least
``LBUF_BANKS`` (checked at elaboration).

*Cancelled slots.* A cancelled slot (its command was cancelled by a drain before its AR,
see :doc:`rd`) gets no beats, so the channel's phase drops by its beat count at the cancel.
The read engine cancels only while the channel has no burst outstanding, the cancelled slots
are the channel's youngest landing slots, and every slot allocated after the first cancel of
a drain is cancelled too: once the drain has cancelled its last slot the phase is the bank
after the channel's last landed beat, and the next burst after the drain continues the
rotation. The checker asserts the rotation of every landing beat.

The consumer finds a beat's bank from its head register: ``(beat + rot) mod LBUF_BANKS``
with the head slot's rotation, registered with the head and shown as ``slot_head_t.rot``.

========================  ==========================  ====================================
Configuration             Banks                       Total
========================  ==========================  ====================================
chiplet-io                4 x ``ut_ram_1p`` 64 x 512  16 KiB (macros in synthesis)
link-bringup              4 x ``ut_ram_1p`` 16 x 64   512 B (flops: 1,024 bits per bank)
========================  ==========================  ====================================

Bank access, phases and write queues
------------------------------------

*Phases.* A phase counter (``LBANK_W`` bits) steps every cycle. The egress consumer may read
bank ``phase`` (``lbuf_pack_rd_bank``), the copy consumer bank ``phase + LBUF_BANKS / 2``
(``lbuf_cp_rd_bank``); both are registers (the copy phase has its own register, reset to
``LBUF_BANKS / 2``), so each consumer knows before the cycle which bank it may read. A
consumer reads a beat only in a cycle whose bank is the beat's bank; a read in another bank
is an error (asserted). The array selects the bank of each read by the phase (a decode of the
phase flops), so the two reads of a cycle are always in different banks. With
``LBUF_BANKS = 4`` bank ``k`` may be read by the egress consumer in the cycles of phase
``k`` and by the copy consumer in those of phase ``k + 2``: in every other cycle, and never
in two consecutive cycles (``LBUF_BANKS`` must be a power of two of at least 4, checked at
elaboration). A consumer streaming one channel reads one beat per cycle, as the channel's
beats follow the banks in the order the phase visits them; at the start of a slot, or after
a gap, it waits up to ``LBUF_BANKS - 1`` cycles for the bank of its next beat.

*Claims.* Each consumer gives, with its read, a claim of its phase bank for the cycle
(``pack_lbuf_rd_req``, ``cp_lbuf_rd_req``, ``cl_lbuf_rd_req``): a register of the consumer,
set for every cycle in which the consumer may read (the packer sets it from its state of the
cycle before: :doc:`pack`, read request). A read comes only with the claim (asserted in the
buffer's and the bank array's checkers); a claim may come without a read. The copy phase is
claimed by either copy lane. The bank array decides its writes from the claims, not from the
reads: its write decision and its report of the writes performed to the slot table (which
goes on into the written-beat masks, the ready bits, ``wbeats`` and the head registers in
the same cycle) depend on flops only (the claims, the phases, the write queues and the
landing beat), and no consumer logic of the cycle lies in front of them.

*Access.* In every cycle each bank does at most one access: a consumer read of that bank
(a claimed bank); otherwise, if the bank is not claimed, the oldest queued write of that
bank; otherwise the arriving R write if it is for that bank. A claimed bank that is not read
is idle for the cycle. An arriving write that meets a claim in its bank, or finds older
writes of its bank queued, is queued: its data and word go to a shared pool of
``POOL_BOUND + 1`` flop entries (the lowest free entry) and the entry index to the bank's
in-order queue (``ut_fifo`` of ``WQ_BOUND`` indices). A queued write leaves the pool in the cycle it is written to its bank;
the entry can be taken again from the next cycle. Writes of one bank are written in arrival
order, so two writes of one word (never the case for a correct burst, but harmless) keep
their order. The array reports each write performed (bank, word) to the slot table.

*Read pipelines.* One per consumer: the bank is read in the request cycle R, the bank index
of the read (the phase of R) is registered, the selected bank output is registered in R+1,
data and valid are visible in R+2 (``lbuf_pack_rdata*``, ``lbuf_cp_rdata*``). A bank is
never read in two consecutive cycles, so its output is not disturbed before it is
registered.

Write-queue storage (flops): chiplet-io 17 pool entries x (512 + 6) bits and 4 bank queues
of 8 x 5 bits; link-bringup 3 x (64 + 4) bits and 4 queues of 1 x 2 bits. Phases: two
registers of 2 bits. Read pipelines, each: the bank index (2 bits), the output register
(``DATA_W`` bits) and two valid flops.

Write-queue bound
-----------------

``WQ_BOUND = ceil(NUM_CH / 2)`` writes pending in one bank (8 in chiplet-io, 1 in
link-bringup) and ``POOL_BOUND = 2 * WQ_BOUND`` in all banks together (16 and 2). The bounds
hold under these conditions, which the units around the buffer meet: at most one R beat
arrives per cycle (the read engine's landing register); each channel's beats arrive in the
channel's allocation order (ARID = channel), so by the bank rotation (above, cancelled slots
included) the beats a channel lands visit the banks in strict rotation; each bank is claimed
in at most every other cycle (a claim is of a phase bank). Unlike the bound of a single
reader, they do not depend on the order in which the consumers read or claim: a bank is free
of claims in every other cycle whatever the consumers do. Below, "read" stands for "claimed"
(a claimed bank takes no write, read or not).

*Rotation.* Among ``x`` consecutive landed beats of one channel at most ``ceil(x / B)`` are
in a given bank (``B = LBUF_BANKS``).

*One bank.* Let ``Q(t)`` be the writes of bank ``k`` still pending at the end of cycle ``t``
and ``Q(t) > 0``. Let ``s`` be the first cycle of the window ``[s, t]`` of ``L`` cycles in
which ``Q`` stayed above 0 (so ``Q(s - 1) = 0``). In cycle ``s`` the arriving write was queued
with no older write pending, so bank ``k`` was read in ``s``. In every cycle of the window in
which bank ``k`` is not read a pending write exists at its start (``s`` excepted, which is a
read cycle) and is written, so ``Q(t) = A - F`` with ``A`` the writes for bank ``k`` arriving
in the window and ``F`` the cycles of the window in which bank ``k`` is not read. Bank ``k``
is read in at most every other cycle: ``F >= floor(L / 2)``. With ``N = NUM_CH`` channels,
``m <= min(L, N)`` of them landing ``x_c`` beats each in the window (``sum x_c <= L``, one
beat per cycle)::

   A <= sum_c ceil(x_c / B) <= m + (L - m) / B

For ``L <= N``: ``A <= L``, so ``Q(t) <= L - floor(L / 2) = ceil(L / 2) <= ceil(N / 2)``.
For ``L > N``: ``A <= N + (L - N) / 4`` (the bound grows with ``m`` and falls with ``B``;
``B >= 4``) and ``F >= (L - 1) / 2``, so
``Q(t) <= 3N/4 - L/4 + 1/2 < N/2 + 1/2``, hence ``Q(t) <= ceil(N / 2)``. So ``Q <= WQ_BOUND``
in every bank and every cycle. The bound is reached: all ``N`` channels land one beat each
in bank ``k`` in ``N`` consecutive cycles while the consumers read bank ``k`` in every cycle
they may (``N`` arrivals against ``N / 2`` free cycles).

*All banks.* The total of pending writes grows in a cycle only if the arriving write is
queued and no bank performs a queued write. Every bank with a pending write that is not read
in that cycle performs one, so all pending writes, the arriving one included, are then in
the two banks claimed in that cycle: the total is at most ``2 * WQ_BOUND = POOL_BOUND``;
between such cycles it does not grow. So the pool never holds more than ``POOL_BOUND``
pending writes; at the allocation of an entry at most ``POOL_BOUND`` entries are held from
earlier cycles, and ``POOL_BOUND + 1`` entries always have a free one. A bank queue of
``WQ_BOUND`` indices pushed while full is popped in the same cycle (``ut_fifo`` accepts it).
The total bound is not known to be reached: it needs two banks at their bound at once,
which the arrival rate of one beat per cycle makes unlikely; the pool keeps the size the
proof gives.

*Sizes.* chiplet-io: queues of 8 (``WQ_BOUND``), pool of 17 entries; link-bringup: queues of
1, pool of 3.

The checker asserts both bounds (pending writes per bank at most ``WQ_BOUND``, in all banks
at most ``POOL_BOUND``), a free pool entry and room in the bank queue at every queued write,
and the premises: one arrival per cycle, the phases half the banks apart and stepping, the
rotation of every channel's landing beats, every consumer read in its phase and with its
claim, and no write to a claimed bank.

*Cost of a claim without a read.* Such a claim keeps a write off its bank for one cycle (the
write is queued and written in a later cycle of its bank without a claim); it never costs a
read cycle. The packers claim only what they may read: the next beat's bank of a head slot
that stays, every cycle at a change of head slot or packet (:doc:`pack`).

*Cost of a delayed write.* A write that meets a claim (with or without a read) and finds no
older write of its bank queued is written in the next cycle: a bank is never claimed in two
consecutive cycles. A consumer that reads a slot's beats as they are written loses nothing
by such a delay: it could read the beat in the cycle after its arrival only if its phase
then was the beat's bank, so in the arrival cycle its phase was the bank before and the
other phase ``LBUF_BANKS / 2`` banks from that, neither claimed the beat's bank and the
write was not delayed by a claim; any later read finds the delayed beat written. Writes
that wait behind older writes of their bank (of other channels) can delay it, as they delay
any consumer.

A consumer that reads a slot only once it is ready can lose ``LBUF_BANKS`` cycles when the
delayed write is the slot's last beat and its beat 0 is in the bank of that consumer's next
phase cycle: the slot is shown ready one cycle after that read was due. One slot's reads
delay every write of the next in one case: a consumer that starts a slot in the first cycle
it is shown ready, while the channel's next slot lands behind it beat for beat, reads in the
bank of each arriving write (the two slots' beats of one index are ``BURST_BEATS`` beats
apart, a multiple of ``LBUF_BANKS``), so every write of the next slot waits a cycle, its
last one too, and on ready alone the consumer would wait ``LBUF_BANKS`` cycles at the start
of that slot. The bulk copy lane reads on ready and can meet this case. The egress packer
does not lose the cycles: in a read stream (a read of the packet in the cycle before) it
reads a bulk slot's beats below ``wbeats`` (:doc:`pack`, read enable and cut-through), so
from the last beat of the slot before it goes on to the next slot's beat 0, written one
cycle after its arrival, and on through its beats as they are written. A 64 KiB egress
transfer at 100-cycle read latency meets the case at its second slot whenever its first
slot is shown ready in the cycle of its beat 0's bank (one doorbell phase in four) and is
read without a gap.

Slot table
----------

Per slot (flops): static metadata (``chan``, ``first_lane``, ``bytes``, ``fixed``, ``lat``,
``copy``, ``pkt_first``, ``pkt_last``, ``desc_last``), bank rotation, beat count
``ceil((first_lane + bytes) / DATA_BYTES)`` (0 for a null burst), consume-list and
landing-list successor, first failing code, written-beat count, ready bit and pool charge.

Per channel (flops): consume list head, tail and count (every slot of the channel in
allocation order, null slots included); landing list head (the slot landing next), tail,
count, beat counter, its bank and beat count (non-null slots only); bank phase.

- Allocation (cycle of ``rd_lbuf_alloc_valid``): the free-list head ``lbuf_rd_alloc_slot``
  (from flops) is linked at the tail of the channel's consume list and, if not null, of its
  landing list; metadata, rotation, beat count and pool charge are written; code ERR_OK,
  written count 0; a null slot's ready bit is set (visible the next cycle).
- Landing (cycle of ``rd_lbuf_land_valid``): the beat goes to the channel's landing slot and
  beat counter (``land_bank`` and ``land_word`` are a per-channel look-up of flops); after the
  slot's last beat the landing list advances to the next slot (or to a slot allocated in the
  same cycle). No search: every step follows a pointer.
- Cancel (cycle of ``rd_lbuf_cancel_valid``): the landing slot of ``rd_lbuf_cancel_chan``
  gets no beats (its command was cancelled by a drain in the read engine). The landing list
  advances as after a last beat (successor ``lnext`` of that slot), the channel's bank phase
  drops by the slot's beat count, and the slot's ready bit is set, visible the next cycle:
  ready and empty, its code ERR_OK. The read engine reports only while the channel drains,
  has no burst outstanding and no beat in its landing register, so no landing beat of the
  channel meets a cancel, the named slot has no beat written, and the reported slots are the
  channel's youngest landing slots in their order.
- Ready: the written-beat count counts the writes performed in the array (up to one per bank
  per cycle); the slot is ready in the cycle after its last beat is in the array, not when it
  is queued. A slot with a queued write is therefore never ready and never freed; only its
  beats below ``wbeats``, which are in their banks, are read (Copy lanes and cut-through).
- First failing code: the first landing beat of the slot with a response other than OKAY
  sets the code (DECERR: ERR_RD_DECODE; SLVERR or EXOKAY: ERR_RD_SLAVE); later beats do not
  change it. The code is complete before the slot is ready.
- Head registers: ``lbuf_pack_head`` (egress), ``lbuf_cp_head`` (bulk copy lane) and
  ``lbuf_cl_head`` (latency copy lane), one register each (present = consume count not zero,
  ready, slot, metadata with the code, the rotation ``rot`` and the written beats
  ``wbeats``, Copy lanes and cut-through). With present low the register shows no slot: its
  other fields are undefined and the consumers ignore them.
  In every cycle each is loaded with the head slot of the channel its consumer names
  (``pack_lbuf_chan``, ``cp_lbuf_chan``, ``cl_lbuf_chan``: the consumer's channel of the next
  cycle) as the table will be after this cycle's allocation, pops of all consumers, drain
  free, landing and writes, so it equals a look-up of the table in the next cycle: a pop in cycle X shows the
  next slot in X+1, a slot whose last beat is written in T+1 shows ready in T+2, a null slot
  allocated in A shows ready in A+1. The candidates (the channel's current head, its
  successor, the slot allocated now) are looked up from flops; the cycle's pop or drain free
  of that channel only selects among them. The three registers follow the same rules; they
  may name the same channel (the head of a channel another consumer does not read is simply
  not used). A head register that showed no slot and is loaded again for the same channel
  shows, in the next cycle, either no slot again or a slot allocated in the cycle between,
  with no beat in the array (its first beat is written at the earliest in the cycle it is
  first shown): not ready unless null, no written beats (asserted in the buffer's checker,
  ``a_new_head_unwritten``, for a head that shows a slot). The packers' read claims
  rely on this (:doc:`pack`).
- Read addresses: a consumer read's bank is ``(beat + rot(slot)) mod LBUF_BANKS`` and its
  word ``{slot, beat} >> log2(LBUF_BANKS)``; reads are of the consumer's head slot, so
  ``rot`` comes from its head register. The bank must equal the consumer's phase (asserted).
- Pops: each consumer's pop frees the consume-list head of its ``*_pop_chan`` unless the
  channel drains. No two consumers pop the same channel in a cycle (asserted), and a
  drain free never names a channel that is popped (pops of a draining channel are ignored),
  so each channel loses at most one slot per cycle.

Free list: a flop FIFO of slot indices (``LBUF_SLOTS`` entries, full after reset with slots
0 to ``LBUF_SLOTS - 1``), one allocation and three frees per cycle (the egress pop, the copy
pop of either copy lane and a drain free, written at the write pointer and the next two positions: one 2-bit add
on the pointer each), a freed slot allocatable from the next cycle.

Storage (flops): chiplet-io 32 slots x 53 bits, 16 channels x 43 bits, free list 32 x 5 bits;
link-bringup 16 slots x 39 bits, 2 channels x 35 bits, free list 16 x 4 bits. Head registers,
each: present, ready, slot, metadata and rotation (chiplet-io 39 bits, link-bringup 28
bits) and ``wbeats`` (4 and 3 bits). Pool counts (``ut_lbuf_pool``): four held counts of ``SLOT_W + 1`` bits and the
status register (four counts).

Landing-slot pools
------------------

The slots are counted in three pools (:doc:`../interfaces`, copy path), by count, not by
slot index: the latency reserve (``LAT_SLOTS``: 2 in chiplet-io, 1 in link-bringup), the copy
pool (``LBUF_CP_SLOTS``: 10 and 4) and the egress pool (``LBUF_EG_SLOTS``, the rest: 20 and
11). At allocation the slot is charged to a pool, and the charge (2 bits, ``pool_e``: the
reserve, the egress pool, the copy pool for a copy burst, or the copy pool lent to an egress
burst) is kept with the slot. The accounting is a module of its own, ``ut_lbuf_pool``
(counts only; the slot table keeps the charge of each slot and gives the pool module the
charges of the slots freed in the cycle). The choice uses the free counts at the start of the cycle (a slot freed in the
same cycle counts from the next cycle) and the head marks that the buffer shows the
scheduler (``lbuf_sched_head``, ``lbuf_sched_lat_head``, below), with ``HR`` =
``HEAD_RESERVE``:

- a latency-class burst (``meta.lat``) to the latency reserve when the reserve has more
  than ``HR`` free slots, or at least one and the burst is of an egress channel with the
  latency head mark, or at least one and its consumer's pools have none for it (for a copy
  burst: the copy pool has no more than ``HR`` free slots, so a latency-class copy takes the
  reserve's last slot rather than the copy head's last slots; for an egress burst: the
  egress pool and the copy-pool slots egress may still borrow have none); otherwise as a
  bulk burst;
- a copy burst to the copy pool;
- an egress burst to the egress pool when it has more than ``HR`` free slots, or at least
  one and the channel has the bulk head mark, or when no copy-pool slot may be lent (the
  copy pool has no free slot, or egress bursts already hold ``LBUF_LEND_SLOTS`` of it);
  otherwise to the copy pool, lent (below).

When a slot is freed (a pop of either consumer or a drain free) its charge returns to its
pool. Per charge a held count (flops) takes this cycle's allocation and up to three frees;
a pool's free count is its size less its held slots (the copy pool's less its copy and its
lent slots), and the three free counts add up to the free list's count (asserted). The charge needs no search: the freed slot's charge is a
look-up by the freed slot index, which the pop or drain free already has.

The charge agrees with the scheduler's grant rules (:doc:`sched`): the status includes every
event up to the previous cycle, the scheduler subtracts every grant in flight from every
pool, and a head mark does not change between a grant's decision and its allocation (it
changes only by an allocation of its own channel, which is granted at most once in three
cycles, by a pop of its packet's entry, which comes only after the packet's last burst, or
by a drain of the channel, whose grant the sequencer then drops). So a burst granted on a
pool's rule finds that pool with a slot at its allocation, and with more than ``HR`` free
slots unless it had that pool's head mark; the charge above then picks that pool or one
that also has a slot. The last clause of each choice (the other pools are full) keeps every
count within its pool size whatever the marks. An allocation always finds a free slot in
the pool it is charged to (asserted).

*Head marks.* ``lbuf_sched_head`` (bulk egress order) and ``lbuf_sched_cp_head`` (copy
order) mark the channel ``h`` whose only entry in that order is its live head and which is
between its ``pkt_first`` and ``pkt_last`` allocations. ``lbuf_sched_lat_head`` does the
same for the egress latency order and, while that order is empty, marks the channel of the
last push into it, as long as that channel has pushed no packet into another order since and
has not drained: such a channel is between packets, so its next burst is a ``pkt_first``
burst that becomes the head of the empty order at its allocation. So a lone latency-class
channel is marked before each packet's first burst, and a packet of one burst (the
single-beat latency-class descriptor) may take the reserve's last slot: with ``LAT_SLOTS``
= 1 (link-bringup) and ``HR`` = 1 no burst without the mark can take the reserve at all. All
three vectors are registered from the next-state values, at most one bit each, and never
name one channel twice (asserted). A latency-class copy descriptor is never marked in the
egress latency order (it is in the latency copy order).

*Copy mark.* ``lbuf_sched_cp_head`` is one mark for both copy orders (bulk and latency
class), given to a head that is eligible as above (its channel's only entry in its order,
live, between its ``pkt_first`` and ``pkt_last`` allocations): the holder keeps it while it
stays eligible, that is until its ``pkt_last`` allocation or its drain; a free mark goes to an
eligible head, that of the order that did not take the mark last first (a flop records the
order of the last taker: the latency copy order's head first after reset and after a bulk
holder, the bulk copy order's head first after a latency-class holder). Each copy order has
its own consumer (the bulk copy lane and the latency copy lane, Copy lanes below), which
takes its order's head at once at a descriptor boundary; no head is hidden for the mark.
The mark moves only by its holder's own last allocation or drain, or to a channel when it
was free, so a grant made on the mark finds it at its allocation (asserted:
``a_cp_mark_kept``).

*Lending.* While no channel's direction is MM2MM (``regs_all_cfg[c].dir``, a shadow loaded
while the channel is stopped) the scheduler lets an egress burst borrow a copy-pool slot
(``free_lend - n > 0``, with or without a head mark, :doc:`sched`). Egress bursts may hold at
most ``LBUF_LEND_SLOTS = LBUF_CP_SLOTS - (HEAD_RESERVE + 1)`` copy-pool slots (chiplet-io 8
of 10, link-bringup 2 of 4; a parameter of ``ut_lbuf_pkg``, checked at elaboration in
``ut_lbuf_pool``), so the copy pool's head reserve and one slot more are never lent.
``free_lend`` is the smaller of ``LBUF_LEND_SLOTS`` less the lent slots held and the free
copy-pool slots, capped by the egress orders' room (a lent burst pushes into an egress
order: Scheduler status). The buffer needs no direction input: an egress burst goes to the
copy pool only when the egress pool has no more than ``HR`` free slots and the burst has no
bulk head mark, which happens only for a burst granted on ``free_lend``; such a burst finds a
slot to borrow at its allocation (the rule counts every allocation before it), so it never
falls back to the egress pool's last ``HR`` slots by the clause of no lendable slot. So the
egress consumer can hold every slot of the egress pool, ``LBUF_LEND_SLOTS`` copy-pool slots
and the reserve (chiplet-io: 28 egress bursts and the 2 reserve slots, 30 in flight;
link-bringup 13 and 1), and only the egress pool's last ``HR`` slots are kept for the head
packet. A borrowed slot keeps its lent charge until the egress consumer frees it. When a
channel becomes MM2MM, lending stops at once in the scheduler; the slots still borrowed
return to the copy pool only as the egress consumer frees them, but at least ``HR + 1`` of
the copy pool's slots are free whatever egress holds (``free_copy`` counts the borrowed slots
as held).

*Bound for a channel that becomes MM2MM.* With the egress sink stalled and every lent slot
held, a channel that becomes MM2MM issues its first copy read AR within 16 cycles of the last
R beat of its descriptor on the descriptor port. Its first burst is not yet at the head of
the copy order (no mark), so it needs ``free_copy - n > HR``: the ``HR + 1`` slots never lent
give it at ``n = 0``. Grants in flight of other channels can raise ``n`` for at most the
two cycles after each grant, and with a stalled sink egress bursts are granted only while
their own pools have slots (the egress pool is full but for the head's last ``HR`` slots,
``free_lend`` is 0), so the copy channel's grant waits only for those and for latency-class
or higher-priority grants of other channels; the path from the last descriptor beat to the
AR is otherwise the 4 cycles of the scheduler page (fetcher bypass, grant register, address
generator stages). The read-engine entries are freed as the bursts return, which a stalled
sink does not delay. The bound is stated from this reasoning; the top-level test written for
it measures it.

*Deadlock freedom, per order and pool.* A slot is freed only by its consumer, in its
consumer's order, or by a drain. The head marks keep the last ``HR`` free slots of each pool
for the packet at the head of the order that pool serves:

- Egress pool and bulk egress order. Only a burst with the bulk head mark takes one of the
  egress pool's last ``HR`` slots: bursts without it are charged to the egress pool only
  while it has more than ``HR`` free slots (or to the copy pool, lent; or, as shown above,
  never to a full copy pool unless granted on the egress rule, which leaves ``HR``). The
  head packet's slots are freed by the egress consumer as they become ready (which needs
  nothing but the memory), so the head packet always finds a slot and cannot be blocked by
  slots of other packets. While lending, the lent copy-pool slots are a second pool of the
  same order without a head reserve of its own: the head packet needs none there, since the
  egress pool's last ``HR`` slots are free or held by the head (or by a former head the
  consumer is finishing) whatever the lent slots are, and the lent slots are freed by the
  egress consumer in its order like the egress pool's. Lending does not change the egress
  pool's own reserve, so when lending stops the head still finds the egress pool's last
  ``HR`` slots. The copy consumer holds no egress-pool slot, so a stalled copy path never
  stops the egress path.
- Latency reserve and egress latency order. Let ``H`` be the packet at the head of the
  latency order while it still has bursts to issue (its entry is popped only when its
  ``pkt_last`` slot is at the head, see :doc:`pack`). A reserve slot is charged to a burst
  without the latency head mark only while the reserve has more than ``HR`` free slots
  (shown above for the clause of full pools), and a marked burst belongs to ``H`` or to the
  packet that becomes ``H`` at that allocation. So the reserve slots held by egress
  latency-class packets behind ``H`` in the order never exceed ``LAT_SLOTS - HR``: they grow
  only by an allocation that leaves ``HR`` free, and a new head takes its slots out of that
  set. The other ``HR`` or more reserve slots are free or held by ``H``, by the packet the
  consumer is finishing (popped, every burst issued), by copy descriptors (freed by the copy
  consumer, which never waits for egress) or by a draining channel (freed by the drain): all
  are freed without ``H``'s next burst. Once one is free, only ``H``'s channel may take it,
  and the egress consumer, which reaches ``H`` after the packet it is in (that packet
  finishes by its own order's rule), frees ``H``'s slots as they land. Two grants made
  while the order looked empty (a marked one behind an unmarked one still in flight) keep
  the bound: the unmarked one took a reserve slot only with more than ``HR`` free. The
  argument uses ``HR`` = 1 and ``LAT_SLOTS`` at most 2, the values of both configurations;
  a general ``HR`` needs the mark to count the slots its head packet holds.
- Copy pool and the two copy orders. Every copy descriptor is its own packet, and each copy
  order has its own consumer: the bulk copy lane takes the bulk copy order's head, the
  latency copy lane the latency copy order's head, each at once at a descriptor boundary.
  Let ``M`` be the packet holding the one copy mark. Only ``M``'s bursts take one of the copy
  pool's last ``HR`` slots (the scheduler grants a copy burst without the mark only on
  ``free_copy - n > HR``). ``M`` is eligible, so it is the head of its order, and its lane is
  in ``M`` or finishing the packet before it (popped, every burst issued, which needs no
  slot): ``M`` finds the last ``HR`` slots free or its own and finishes issuing, as its lane
  frees ``M``'s slots as they land (which needs nothing but the memory and the lane's own
  write-buffer slots, :doc:`wr`). At ``M``'s last allocation the mark is free and goes to the
  other order's eligible head first, so a lane that is in a packet ``P`` still issuing bursts
  without the mark gets it after at most one descriptor of the other lane has finished
  issuing (``P`` is eligible while it waits: it is its order's head and issuing). Every
  packet that holds no mark holds only slots taken while more than ``HR`` were free. Hence
  neither lane waits for the other without bound, and the packet each lane is in always
  finishes: no deadlock, and no starvation of either order by a stream of the other. The
  two lanes share the copy consumer's bank phase, the latency lane first (Copy lanes
  below); the latency lane holds the phase only while its head slot has a beat in the array,
  which its lane reads without waiting for anything but its own output queue, so the bulk
  lane's reads are delayed, never stopped, by it. A latency-class copy descriptor is never
  marked in the egress latency order; it takes a reserve slot while more than ``HR`` are
  free, or any free one when the copy pool has no more than ``HR`` free (the scheduler
  grants a latency-class copy on any free reserve slot, :doc:`sched`; in link-bringup,
  ``LAT_SLOTS`` = 1, this is its only way to the reserve), and those slots are freed by the
  latency copy lane, which reads its slot as the data lands and never waits for egress.
  This does not change the latency reserve's argument above: the slots it counts among
  those "freed without ``H``'s next burst" include the copy descriptors' slots, and a copy
  burst is not an egress latency-class packet behind ``H``, so the reserve slots held by
  such packets still never exceed ``LAT_SLOTS - HR``. What it costs ``H``: a freed reserve
  slot may go to a latency-class copy first; the scheduler's latency arbiter is round robin
  among eligible latency-class channels, so ``H``'s channel takes a freed slot after at most
  one grant of each other latency-class channel that competes for it. Slots borrowed by egress bursts are freed
  by the egress consumer (above); while any channel is MM2MM no new slot is lent, and the
  borrowed ones never exceed ``LBUF_LEND_SLOTS``, so the copy orders' marked head finds the
  copy pool's last ``HR`` slots (and the first burst of a new copy channel one more) even
  while a stalled egress sink holds every borrowed slot: a copy channel never waits for the
  egress consumer.

Without its head rule the reserve could deadlock (the egress consumer in one latency-class
packet, the reserve held by a younger latency-class packet behind it, the egress pool at its
last ``HR`` slots). With the rule this cannot arise: the younger packet could take the last
reserve slot only with the latency head mark, which only the older packet has.

Scheduler status
----------------

Registered, from the next-state counts, so each includes every allocation, pop and drain
free up to the previous cycle. The drain free's charge is known last in the cycle (the
drain pick, the freed slot, then its charge), so ``ut_lbuf_pool`` computes the status for
each of its five outcomes (no drain free, or one slot of each of the four charges) in
parallel from the counts after the allocation and both pops, and selects one with
``{free_valid[2], free_pool[2]}`` in the last multiplexer before the status register. The
result equals the status computed from the next-state counts (asserted in
``ut_lbuf_pool_chk``, ``a_status_serial``, against a serial computation from the held
counts and the rooms):

- ``free_lat`` = ``LAT_SLOTS`` less the slots charged to the reserve;
- ``free_bulk`` = ``LBUF_EG_SLOTS`` less the slots charged to the egress pool;
- ``free_copy`` = ``LBUF_CP_SLOTS`` less the slots charged to the copy pool;
- each capped by its consumer's packet-order room (below): ``free_bulk`` at most
  ``R_eg + HEAD_RESERVE``, ``free_copy`` at most ``R_cp + HEAD_RESERVE``, ``free_lat`` at most
  ``min(R_eg, R_cp)`` (a latency-class burst may push into an egress order or into a copy
  order);
- ``free_lend`` = the copy-pool slots egress may still borrow, the smaller of
  ``LBUF_LEND_SLOTS`` less the lent slots held and the copy pool's free slots, capped at
  ``R_eg`` (a lent burst pushes into an egress order). Every grant except one of a head
  packet needs ``free_lat - n > 0``, ``free_bulk - n > HEAD_RESERVE`` (egress),
  ``free_lend - n > 0`` (egress, lent) or ``free_copy - n > HEAD_RESERVE`` (copy), with ``n``
  every grant in flight (:doc:`sched`), hence at most ``R_eg`` pushes into the egress orders
  and ``R_cp`` into the copy order, dead entries included: no packet order overflows
  (asserted at every push, ``ut_lbuf_chk``; proved on the accounting with the scheduler,
  :doc:`../formal`). The caps bind only while dead entries wait in an order;
- ``lbuf_sched_held[c]`` = slots in ``c``'s consume list (the count flops);
- ``lbuf_sched_head``: at most one bit, the bulk egress head channel ``h`` when ``h`` has
  exactly one bulk entry, that entry is live, and ``h`` is between a ``pkt_first`` and its
  ``pkt_last`` allocation;
- ``lbuf_sched_lat_head``: the same for the egress latency order, or, with that order empty,
  the channel of its last push (Landing-slot pools, head marks);
- ``lbuf_sched_cp_head``: one mark for both copy orders (a copy channel issuing the
  descriptor at the head of its copy order; kept by its holder until its last burst, given
  to the latency copy head first: Landing-slot pools, copy mark).

Copy lanes and cut-through
--------------------------

*Three consumers.* The buffer has three consumers, each with its own orders, head register,
read request, read-data valid and pops: the egress packer (``pack_*``, the two egress
orders), the bulk copy lane (``cp_*``, the bulk copy order) and the latency copy lane
(``cl_*``, the latency copy order). The slot table keeps three head registers (index
``CONS_EG``, ``CONS_CP``, ``CONS_CL``), each loaded from its consumer's named channel by the
rules of the slot table (above). The bank array keeps two read ports, one per bank phase:
the egress phase and the copy phase, which both copy lanes share.

*Lane arbitration.* Latency lane first, in every cycle, decided from registers: the buffer
registers ``lbuf_cp_rd_en`` with the latency lane's head register, high unless the head
being loaded is present, of a latency copy slot (``copy`` and ``lat``) and has at least one
beat in the array (``wbeats`` above 0). The latency lane reads only beats that are in the
array, so in a cycle in which it reads, ``lbuf_cp_rd_en`` is low and the bulk lane does not
read: the copy phase's read port serves one lane per cycle (asserted). The bulk lane's reads
wait, at most, while the latency lane's head slot has landed beats that the lane has not yet
popped, that is for the latency burst being read; a latency-class beat in the array never
waits for a bulk read. Both lanes' read requests go to the copy port through a select that
is one-hot or zero (the bulk lane's read, or the latency lane's); the lane of the read is
registered in the copy read pipeline with the bank, and selects which of
``lbuf_cp_rdata_valid`` and ``lbuf_cl_rdata_valid`` rises in R+2 (both data buses carry the
port's output register).

*Pops.* A copy lane pops only with the read of a slot's last beat, so the two copy lanes
never pop in one cycle (asserted). Their pops go to the free list and to the pool accounting
through one port (the copy pop, the latency lane's when it pops): the free list still takes
one allocation and three frees per cycle.

*Cut-through.* Per slot a written-beat mask (``BURST_BEATS`` flops, cleared at allocation):
each write the array reports in a cycle (at most one per bank, with its word) sets the bit
of its beat, ``beat = {word mod (BURST_BEATS / LBUF_BANKS), (bank - rot) mod LBUF_BANKS}``
(a concatenation and a ``LBANK_W``-bit subtract). A head register shows ``wbeats``, the
number of leading ones of the mask after this cycle's writes (the beats 0 to ``wbeats - 1``
are in their banks), for every slot but a bulk copy slot (``copy`` = 1, ``lat`` = 0): egress
slots of both classes and latency-class copy slots; for a bulk copy slot it shows 0. The
egress packer and the latency copy lane read latency-class slots as their beats land, the
egress packer bulk slots once ready or, in a read stream, below ``wbeats`` (why: Bank
access, phases and write queues, cost of a delayed write), the bulk copy lane its slots once
ready. The count of leading ones, not the number of writes, is shown because writes of one
slot may be performed out of beat order: a beat that meets a read in its bank waits in that
bank's queue while the next beat, in another bank, is written at once. A consumer reads beat
``b`` of a slot only when it is ready or ``b < wbeats``; so a beat is never read before its
bank write (asserted against a mask the checker keeps from the write reports). The
written-beat count and the ready bit keep their rules (the drain free, the busy vector, null
slots and the reads of bulk slots outside an egress read stream use the ready bit). The
first failing code of the slot is set at landing, before the beat's write, and beats land in
order, so for every beat ``b`` below ``wbeats`` the code and its beat shown (``meta.err``,
``meta.err_beat``) include every beat up to ``b``: beat ``b``'s own code (the slot's first
failing code if ``err_beat <= b``, else ERR_OK) is known at its read, as the packers'
per-beat code needs (:doc:`pack`, descriptor ends and codes). A read of a slot's last beat,
which comes with its consumer's pop, needs every beat written in an earlier cycle, so the
slot is ready in the cycle of the pop and the code is final (asserted: a pop names a ready
head).

*Busy and drain.* The read-pipeline channel tags cover the latency lane's reads; a drain of a
channel on either lane acts on that channel's slots and order entries only.

Storage of the copy lanes and cut-through (flops): the mask, ``LBUF_SLOTS x BURST_BEATS``
(chiplet-io 256, link-bringup 64); a third head register; the lane tag of the copy read
pipeline (2 flops); the read enable register; the last-mark-taker flop.

Pipeline and latency
--------------------

The same for both consumers (``pack_*`` and ``cp_*`` signals):

=====================================================  =======================================
Event                                                  Cycle
=====================================================  =======================================
allocation (``rd_lbuf_alloc_valid``)                   A; a null slot is ready in A+1
R handshake of a burst's last beat (read engine)       T
landing of that beat (``rd_lbuf_land_valid``)          T+1; written in T+1 unless it waits
slot ready (``lbuf_pack_head.ready``)                  T+2 when the write did not wait
a beat written to its bank                             W; counted in the head's ``wbeats``
                                                       from W+1 (not for a bulk copy slot)
consumer read (``pack_lbuf_rd_valid``)                 R, a cycle whose bank
                                                       (``lbuf_pack_rd_bank``) is the beat's
                                                       bank: the bank is read in R
read data (``lbuf_pack_rdata_valid``)                  R+2 (bank output registered in R+1)
pop (``pack_lbuf_pop_valid``)                          X; head shows the next slot in X+1,
                                                       the slot is allocatable from X+1
bank phase (``lbuf_pack_rd_bank``)                     steps every cycle; the bank of a given
                                                       beat comes every ``LBUF_BANKS`` cycles
=====================================================  =======================================

A read in the cycle of the pop of its slot still returns the slot's data: the bank is read in
that cycle and the slot cannot be allocated, let alone written, before X+1. A write that
waits behind reads is written within ``2 * WQ_BOUND`` cycles of its arrival (its bank is free
in every other cycle and at most ``WQ_BOUND - 1`` older writes of the bank are before it), so
the slot is ready at most that much later.

Packet orders
-------------

Four orders: egress bulk, egress latency class, copy bulk and copy latency class, each a
head register with a ``ut_fifo`` of ``LBUF_SLOTS + HEAD_RESERVE`` entries behind it. An
allocation with ``pkt_first`` pushes ``{chan}`` into one order: ``meta.copy`` selects the
consumer (every copy descriptor is its own packet), ``meta.lat`` the bulk or latency order
of that consumer. A push into an empty order is the head in the next cycle. The head
registers hold ``lbuf_pack_pkt``, ``lbuf_pack_lat_pkt``, ``lbuf_cp_pkt`` and
``lbuf_cp_lat_pkt`` (the last hidden while the bulk copy head holds the copy mark,
Landing-slot pools); a pop (``pack_lbuf_pkt_pop``, ``pack_lbuf_lat_pkt_pop``,
``cp_lbuf_pkt_pop``, ``cp_lbuf_lat_pkt_pop``) removes the head and the next entry is the head
in the next cycle. Per
channel: the number of entries in each order, the number of dead entries in each order, and
whether the channel is between a ``pkt_first`` and its ``pkt_last`` allocation (one flag for
all orders, as a channel has one direction while it runs; cleared while it drains).

*Dead entries.* While ``c`` drains, every entry of ``c`` in an order is dead: the dead count
takes the entry count in every drain cycle. The order is not searched: the orders keep their
order, so the dead entries of ``c`` are its oldest entries there, and a head whose channel has
dead entries in that order is dead. A channel that starts again pushes live entries behind
its dead ones; the dead count falls by one as each dead head leaves. A head that is dead, or
whose channel drains, is hidden from its consumer (``valid`` low; a function of flops: the
head register, the drain level and the per-channel dead count) and popped by the buffer in
the same cycle. Each consumer pops only the heads it sees, and the head of its current
packet when the packet is dropped in the first cycle of its channel's drain (hidden then,
not yet dead): that pop and the buffer's are one pop. So a drained channel's entry behind
another channel's packet is no work of the channel (busy vector) and leaves as soon as it
reaches the head, whatever the packet ahead of it waits for. The copy orders follow the
same rules as the egress orders; the copy consumer may pop the latency copy head it took
while that head is hidden by the copy mark (the pop is checked against the live head,
``a_pop_cp_lat``).

*Order rooms.* A dead entry holds no slot, so the slots alone do not bound the entries of
an order (repeated drains and restarts behind a stalled head packet could add entries without
end). The scheduler status is therefore capped by the room of each consumer's orders:
``LBUF_SLOTS`` less the entries behind the head after this cycle, ``R_eg`` for the fuller
egress order and ``R_cp`` for the fuller copy order (see Scheduler status). Every entry behind a
head that is not dead holds at least its first slot, so without dead entries the room is at
least the free slots and changes nothing; with them it keeps the entries behind a head at
most ``LBUF_SLOTS``, plus at most ``HEAD_RESERVE`` bursts of the head packet that the
scheduler may grant without that room (they push no entry while the packet is open; the
``HEAD_RESERVE`` extra FIFO entries cover a grant made on a head-vector bit one cycle old).

Storage (flops): chiplet-io four FIFOs of 33 x 4 bits and four head registers, per channel
eight counts of 6 bits and the open flag; link-bringup four FIFOs of 17 x 1 bits, per channel
eight counts of 5 bits. Both: three head vectors of ``NUM_CH`` bits and the latency order's
last pusher (a valid bit and a channel index).

Flow control
------------

The buffer has no backpressure on any input: the scheduler only grants a burst when its pool
has a free slot (``free_lat``, ``free_bulk``, ``free_copy``), R beats are always written or
queued, and consumer reads are always served. Allocation without a free slot in its pool, a
read of a slot that is not the consumer's ready head, a read outside the consumer's bank
phase and a pop of an absent head are errors of the neighbouring units and asserted.

Drain, halt, abort
------------------

While ``ctl_all_cmd[c].drain`` is high, pops of ``c`` (from either consumer) are ignored and
the buffer frees ``c``'s consume-list slots itself, head first, each once it is ready: a
ready slot at once, a slot still landing in the cycle after its last beat is written, a slot
of a cancelled command (never issued on AR, see :doc:`rd`) once its cancel has made it ready.
R beats of ``c`` are still written (they never wait). Among draining channels with a ready
head a round-robin arbiter (``ut_rr_arb``) picks one free per cycle, in the same cycle as
pops of both consumers of other channels (the free list takes all three). The entries of
``c`` in every order, the copy order included, are dead (Packet orders). So a drain of a copy
channel discards its landed data and leaves every other channel untouched. Halt and
``ring_reset`` change nothing here; abort acts through its drain.

Busy vector
-----------

``lbuf_ctl_busy[c]``: ``c``'s consume list is not empty (slots of cancelled commands
included, until freed), or ``c`` has live (not dead) entries in a packet order (the copy
order included), or a read of ``c`` by either consumer is in that consumer's two-cycle read
pipeline (the channel of the head slot read, registered with the read). Queued writes of
``c`` belong to a slot that is not ready, which is in ``c``'s consume list, so they are
covered. All terms are flops.

Assertions
----------

- ``ut_lbuf_free_chk``: allocation only with a free slot (count and a shadow set of free
  slots); occupancy at most ``LBUF_SLOTS``; no double free (a freed slot must not be free,
  the three frees of a cycle are distinct); count equal to the shadow set.
- ``ut_lbuf_slots_chk``: per consumer, a read names a slot at the head of its channel's
  consume list, ready or not a bulk copy slot (Copy lanes and cut-through, below), of that
  consumer (``copy`` flag), and a beat of the burst; a pop of
  a channel not draining names a present, ready head of that consumer; the head register
  equals the table's head of the channel named in the previous cycle (present, slot, ready,
  code, every metadata field, rotation, the ``rot`` it shows), and a read names the
  registered head; a pop and the
  drain free never free one slot. The two consumers never pop one channel in a cycle; a
  landing beat finds a landing slot and lies in the bank after the channel's previous landed
  beat (the rotation); a burst has at most ``BURST_BEATS`` beats; slots in the consume lists
  plus free slots equal ``LBUF_SLOTS``, and the pools' held slots equal the slots in the
  consume lists (so held plus free slots of the pools is ``LBUF_SLOTS``); the drain grant is
  one-hot or zero; ``free_lat <= LAT_SLOTS``, ``free_bulk <= LBUF_EG_SLOTS``,
  ``free_copy <= LBUF_CP_SLOTS``, ``free_lend <= LBUF_LEND_SLOTS`` and the sum of the three
  pools' counts at most ``LBUF_SLOTS``; a cancel names a
  draining channel with a landing slot that has no beat landed or written, and meets no
  landing beat of that channel.
- ``ut_lbuf_pool_chk`` (the same properties are proved by SymbiYosys on ``ut_lbuf_pool``
  with the scheduler, :doc:`../formal`): each pool holds at most its size, the copy pool
  with its lent slots (``a_pool_size``); egress bursts hold at most ``LBUF_LEND_SLOTS``
  copy-pool slots (``a_lend_bound``); an allocation is charged to a pool with a free slot
  (``a_alloc_slot``), of its own consumer or the reserve (``a_alloc_consumer``); a reserve
  slot among its last ``HEAD_RESERVE`` goes only to an egress burst with the latency head
  mark (``a_lat_head_reserve``), an egress-pool one only to a burst with the bulk head mark
  (``a_eg_head_reserve``); a lent slot leaves the copy pool more than ``HEAD_RESERVE`` free
  slots while no copy burst holds one (``a_lend_keeps``); the held counts follow the
  allocations and frees (``a_held_count``), a free names a charge that holds a slot
  (``a_free_held``); the status within the pools (``a_status``) and equal to the serial
  computation from the held counts and the rooms of the previous cycle
  (``a_status_serial``).
- ``ut_lbuf_banks_chk``: at most one write arrives per cycle; every queued write finds a free
  pool entry and room in its bank queue; pending writes of each bank at most ``WQ_BOUND`` and
  of all banks at most ``POOL_BOUND``; the two phases half the banks apart, stepping every
  cycle; at most one access per bank and cycle; each consumer's read data exactly
  ``LBUF_RD_LAT`` cycles after each of its reads, and only then.
- ``ut_lbuf_pkt_chk``: each head vector (egress bulk, latency, copy) one-hot or zero, only
  its order head's channel (the copy vector the live head of either copy order), never one
  with a dead head there (the latency vector with its order empty only the channel of the
  last push, which then has no entry in any order); the copy mark leaves a channel only when
  its packet is no longer open (``a_cp_mark_kept``); the latency copy head shown only while
  the bulk copy head holds no mark (``a_cp_lat_hidden``); the copy consumer pops at most one
  copy order per cycle (``a_pop_cp_one``);
  consumer pops of each order only with a head entry and never of a dead one; a visible
  head is live and its channel not draining; no channel has live entries in an egress order
  and in a copy order at once; order FIFOs
  never written when full; order room at most ``LBUF_SLOTS``; entry counts within range,
  dead entries at most the entries, all entries dead the cycle after a drain cycle.
- Copy lanes and cut-through: ``ut_lbuf_chk``: the copy port's read select
  one-hot or zero (``a_copy_port_onehot``), the bulk copy lane reads only with
  ``lbuf_cp_rd_en`` (``a_cp_rd_en``) and never while the latency lane's head shows a latency
  copy beat in the array (``a_lat_first``: a latency-class beat waits behind no bulk read),
  each consumer's read data exactly ``LBUF_RD_LAT`` cycles after its own read and only then
  (``a_rdata_own``); ``ut_lbuf_slots_chk``: no beat read before its bank write, against a
  written-beat mask the checker keeps from the write reports (``a_read_written``), each copy
  lane reads only slots of its class (``a_read_lane``), a read of a slot that is not ready
  only of a slot other than a bulk copy slot and of a beat below the head's ``wbeats``
  (``a_read_ready_head``, ``a_read_head_reg``), the head's ``wbeats`` equal to the leading
  written beats of the table and of the checker's mask for such a slot and 0 for a bulk copy
  slot (``a_head_reg``), no
  two consumers pop one channel in a cycle, the two copy lanes never free a slot in one
  cycle (``a_copy_pops_apart``); ``ut_lbuf_pkt_chk``: the latency copy head shown exactly
  when live (``a_cp_lat_shown``), a free copy mark taken while both copy heads are eligible
  goes to the order that did not take it last (``a_cp_mark_alternates``).
- ``ut_lbuf_chk``: each consumer reads only in its bank phase (the beat's bank from its head
  register equals ``lbuf_pack_rd_bank`` or ``lbuf_cp_rd_bank``); no consumer read of a
  channel with dead packet entries; no two of the three head vectors name one channel; no
  packet order overflows, dead entries included: every push into an order finds room in
  its FIFO (``g_order[o].a_order_no_overflow``); a copy-pool slot among its last
  ``HEAD_RESERVE`` goes only to a copy burst of the copy order's head
  (``a_cp_head_reserve``).

SEC-DED ECC
-----------

Memory ``ECC_M_LBUF`` of the ECC registers (:doc:`../registers`, "SEC-DED ECC"). The code
is the ECC library's (:doc:`common`): Hsiao SEC-DED, 8 check bits per 64 data bits.

*What is protected.* The payload of every landing beat, from its arrival to its consumer:

- The bank words. Each ``ut_ram_1p`` bank is ``TW = DATA_W + CW`` bits wide (the check
  bits beside the data in the same word, no second array): chiplet-io 64 x 576 bits per
  bank (8 codewords of 72 bits), link-bringup 16 x 72 bits.
- The write pool. The R write is encoded once, as it arrives at the array
  (``ut_ecc_enc``); a write that waits goes into the pool with its check bits
  (``POOL_N x TW`` flops) and is written to its bank from there unchanged, so an error that
  arises while it waits is found by the bank read like one in the bank. There is no
  decoder between the pool and the bank.

*What is not protected, and why.*

- The bank write queues (``WQ_BOUND`` pool indices per bank: 8 x 5 bits in chiplet-io,
  1 x 2 bits in link-bringup) and the pool's word addresses (``POOL_N x WORD_W``): a few
  flops per entry; an error there writes a beat to a wrong word, which the code of the
  data does not see. Not protected in this release.
- The packet orders of ``ut_lbuf_pkt`` (four FIFOs of 33 channel numbers of 4 bits and
  their head registers): not protected in this release. A poisoned entry there would name
  no known channel (the word is the channel), so the rule would be the global fatal bit.
- The slot table (per-slot metadata, lists, counts: flops, chiplet-io 32 x 53 and 16 x 43
  bits) and the free list (32 x 5 bits): not protected in this release. The table is read
  by look-ups in parallel every cycle (the head candidates of three consumers, the landing
  slot), whose paths end in the head registers: a decoder per look-up would be needed.

These gaps are listed in the README's known issues.

*Read path and latency.* The consumer read's bank output is selected by the registered
bank index in R+1 and decoded there (``ut_ecc_dec``, combinational: the syndrome trees of
the 72-bit codewords, one compare and one XOR, about nine levels after the 4:1 select),
before the output register that was already there. The read latency stays
``LBUF_RD_LAT`` = 2 and no consumer path gains a cycle, by construction (the figures of
``lat_class_both``, ``perf_egress`` and ``perf_copy`` with the ECC: What was run). The added logic levels lie on the bank data path (bank output, select, decoder,
output register), not on the bank-phase control path of the port budget table.

*Outcomes.* A read beat with a single-bit error (data or check bit) is corrected in the
data path (``lbuf_*_rdata``) and counted. A beat with an uncorrectable error is delivered
as read and flagged (``lbuf_pack_rdata_ue``, ``lbuf_cp_rdata_ue``, ``lbuf_cl_rdata_ue``,
with the read data valid): its consumer treats it as a failing read beat with the code
ERR_ECC_UNCORR (:doc:`pack`, merge stage): the first failing beat of a descriptor decides
its code, so the descriptor completes with ECC_UNCORR unless a read response code of an
earlier (or the same) beat of it stands; the record carries the code, and the channel
error-halts with the descriptor's slot logged, whatever CONT_ON_ERR says (the channel
controller's rule for ECC_UNCORR, :doc:`ctl`). The slot table is not
involved: the code is known only when the beat is read, after the head register that the
consumer's issue stage decides from. No halt or fatal is raised from here (the channel is
known from the descriptor's record path).

*Events.* Two reading instances, the read ports: index 0 the egress port, index 1 the copy
port (both copy lanes); each read with ``ce`` or ``ue`` counts once (a beat is read once).
The error address is ``{bank, word}`` of the read (``LBANK_W + WORD_W`` bits: chiplet-io 8,
link-bringup 6). Events are registered once in ``ut_ecc_evt`` (counts and address one
cycle after the read data; ``inj_done`` one cycle after the write, from ``ut_ecc_inj``).

*Injection.* One writing instance: the landing write (``rd_lbuf_land_valid``). An armed
injection inverts bit ``bit0`` (and ``bit1`` with ``dbl``) of the next landing beat's
stored word ``{check, data}`` (positions at or above ``TW`` are ignored), or of every
landing beat while armed with ``every``. The injected word goes to the bank or the pool
exactly as a landing beat does.

*Storage of the ECC.* Per bank ``CW`` bits per word (chiplet-io 64, link-bringup 8): chiplet-io
4 x 64 x 64 = 16,384 bits (in synthesis a bank of 576 bits needs three 256-bit macro
columns in place of two), link-bringup 512 bits of flops. Pool: ``POOL_N x CW`` flops
(chiplet-io 17 x 64, link-bringup 3 x 8). Read pipelines: two flops (ce, ue) and the error
address per port.

What was run
------------

Read streams of bulk egress slots (revision ``aec77c0``: a head register shows ``wbeats``
for every slot but a bulk copy slot, and the egress packer reads a bulk slot's beats below
``wbeats`` in a read stream, :doc:`pack`), both configurations, checkers bound:
``make lint`` passes; ``scripts/run_tests.py --only lbuf`` (the unit bench ``dv/unit/lbuf``, 12
runs, and ``lbuf_lend_drains``, ``lbuf_lend_switch``): 16 of 16; ``--only pack``
(``dv/unit/pack``): 24 of 24; on the simulators that run built, with the lists' seeds and
plusargs, every run whose name contains ``perf``, ``lat_``, ``cov_inflight``, ``drain``,
``mm2s`` or ``copy``: 76 of 76 in chiplet-io and 76 of 76 in link-bringup.
``perf_egress_phases`` (the 64 KiB egress with the doorbell strobe in each of the 4 bank
phases, twice): chiplet-io 1,024 beats in 1,024 cycles in each of its 8 runs, no gap between
beats; link-bringup (logged) 6,820 cycles in each. chiplet-io figures: ``perf_egress`` 1,024
beats in 1,024 cycles; ``perf_copy`` 0.946 / 0.947, 0.932 / 0.932, 0.936 / 0.937;
``perf_copy_stall`` 0.946 / 0.946, 0.931 / 0.931; ``perf_copy_egress`` 1,024 beats in 1,228
cycles; ``perf_fill_egress`` 1,024 in 1,024; ``perf_s2mm`` 1,024 in 1,024 and 3 cycles to
the record; ``perf_cpl`` 3; ``perf_lat_class`` worst 6; ``lat_copy_preempt`` worst 15 (8
samples); ``lat_copy_stages`` worst 15 (21 samples); ``cov_inflight`` 32 (30 with MM2S
alone); ``lat_class_both``: latency class worst 4 cycles with 10 saturated samples, 4 in the
first sample after the join, latency-class copy worst 15 cycles over 10 samples (8
saturated), S2MM packet worst 6 over 8. Of the 32 chiplet-io runs whose name contains
``perf``, ``lat_`` or ``cov_inflight`` (then without ``perf_egress_phases``), run also on
its parent revision ``9e874f8``, only ``lat_class_both``, ``mm2mm_lat_class`` and
``req_abort_lat_cp`` log other lines (the only change of behavior is a read of a bulk slot
in a stream before its ready, so their egress packer made such reads); the others log the
same lines. ``lat_class_both`` on seeds 2 to 5 (not in the lists): latency-class copy worst
16, 15, 15 and 15 cycles (target 16; 15, 15, 16 and 15 on ``9e874f8``). Not run: formal
(``ut_lbuf_pool`` is unchanged), the whole suite, coverage, synthesis and layout; the cycles
the bulk copy lane loses at a delayed last write (Bank access, cost of a delayed write) were
not counted.

Bank claims (revision ``df3c8db``: the consumers' registered read requests, the write
decision and report from the claims), both configurations, checkers bound: ``make lint``
passes; top-level ``lat_class_both``, ``lat_class_lb``, ``lat_copy_preempt``,
``lat_copy_random`` (seeds 1, 2, 3, 11), ``mm2mm_lat_class``, ``perf_lat_class``,
``rate_lat_class``, ``req_abort_lat_cp`` (22 of 22 through ``scripts/run_tests.py``),
``perf_egress``, ``perf_copy``, ``perf_copy_stall``, ``perf_copy_egress`` and every
``mm2mm_*`` run of ``dv/tests/tests_cp.list`` (run with the bench binary directly, seeds of
the lists: 54 of 54 pass), and in link-bringup also the ``mm2s_backpressure``,
``mm2s_drain*``, ``mm2s_random``, ``req_*`` and ``cov_inflight`` runs of
``dv/tests/tests.list`` (17 of 17), and in chiplet-io ``cov_inflight``, ``fill_mixed``,
``lbuf_lend_drains``, ``lbuf_lend_switch``, ``long_backpressure``, ``mixed3_random``,
``mixed_random``, ``mm2s_backpressure``, ``mm2s_drain*``, ``mm2s_random`` and the ``req_*``
runs with halt, drain or abort of the lists (33 of 33): with the rest, every run of
``dv/tests/tests.list`` in both configurations passes (129 of 129, the bench binary run
directly, seeds and plusargs of the list), and so does every run of
``dv/tests/tests_fill.list``, ``tests_crc.list``, ``tests_cpperf.list`` and
``tests_lcpdv.list`` (52 of 52); ``make elab`` passes. chiplet-io figures:
``lat_class_both`` latency-class copy worst 15 cycles (bound 16), read side worst 6 (bound
8); ``lat_copy_preempt`` worst 15; ``perf_lat_class`` worst 6; ``perf_egress`` 1,024 beats
in 1,024 cycles; ``perf_copy`` 0.946 / 0.947, 0.932 / 0.932, 0.936 / 0.937;
``perf_copy_stall`` 0.946 / 0.946, 0.931 / 0.931 read / write beats per cycle. The unit
bench ``dv/unit/lbuf`` (its consumers claim with every read and in 30 % of the other
cycles), seeds of ``dv/unit/unit.list``: 12 of 12 pass. A planted fault on a copy of the
design (the packer's request without its next-bank term) made the packer bench fail
(``a_req_covers``, link-bringup seed 1). Not run on that revision: ``make test`` as a whole,
coverage, formal, mutants, the other seeds; the write cycles lost to claims without a read
were not counted (only the figures above were compared).

SEC-DED ECC (the design before the bank claims: encoded landing writes, check bits in the
pool and the banks, the decoder in the read pipelines, the poison flags to the packers).
Top-level runs (the read side's four memories protected and connected to the ECC register buses;
tb_top built once per configuration, the runs started from the built simulators with the
test lists' seeds and plusargs, not through ``make test``): ``ecc_rd`` (the directed
injection test, both configurations) passes; ``perf_egress``, ``perf_fetch_to_data``,
``perf_doorbell``, ``perf_lat_class``, ``lat_class_both``, ``perf_copy``,
``err_halt_codes``, ``early_codes``, ``chain_length``, ``desc_interleave``,
``mm2s_drain_open``, ``drain_queued_ar``, ``mixed3_random``, ``mm2mm_rd_err``,
``lbuf_lend_drains`` (seed 1 each, both configurations: 30 of 30 pass) and, in both configurations, also ``mm2s_random``, ``mixed_random``, ``lat_copy_random``, ``lat_copy_preempt``,
``long_backpressure``, ``mm2s_backpressure``, ``cov_inflight``, ``lbuf_lend_switch``,
``mm2mm_unaligned``, ``mm2mm_err_order``, ``halt_held_bytes``, ``error_resume``,
``chain_timeout``, ``desc_read_error``, ``perf_copy_stall``, ``perf_copy_egress`` (32 of 32). chiplet-io figures: ``perf_egress`` 1,024 beats in 1,024 cycles; ``perf_fetch_to_data``
worst 4 cycles; ``perf_doorbell`` worst 3; ``perf_lat_class`` worst 6; ``lat_class_both``
read-side latency class worst 6, latency-class copy worst 15 cycles (target 16);
``perf_copy`` 0.946 / 0.947, 0.932 / 0.932 and 0.936 / 0.937 read / write beats per cycle:
the same figures as without the ECC. ``ecc_rd`` was run once on a copy of the design with
two planted faults (the landing buffer's egress poison flag tied low; TDATA taken from the
output register without the decoder; link-bringup): it fails on both (the poisoned
descriptor's record has code 0 and the channel does not enter ERROR; an egress byte differs
by the injected bit). ``make lint`` and ``make elab`` pass on that design. Not run: the
other seeds and tests of the lists, ``make test`` as a whole, coverage, formal, synthesis
and layout. The unit bench ``dv/unit/lbuf`` in link-bringup, seeds 1 to 5: 5 of 5 pass (it
injects nothing; chiplet-io seeds not run). The packer's unit bench: see :doc:`pack`.


On the version with the copy lanes and cut-through (three consumers, the latency copy lane
first in the copy phase, written-beat masks and ``wbeats``, the copy mark alternating
between the copy orders), both configurations, checkers bound:

- ``make lint`` and ``make elab``: pass.
- Top-level tests (the seeds of the test lists): ``lat_class_both``, ``mm2mm_*``,
  ``req_*_cp``, ``perf_*``, ``cov_inflight``, ``lat_class*``, ``lbuf_lend_*``: 90 of 90 pass.
  ``lat_class_both`` chiplet-io: the one-burst latency-class copy from its last R beat to
  its AWVALID 14, 14, 15, 16, 12, 13, 15 and 15 cycles (target 16, met), the read-side latency class worst 6 cycles with 10 saturated samples, the
  S2MM latency class worst 6; link-bringup (logged) 12 to 15 cycles. The performance
  figures are unchanged (``perf_egress`` 1,024 beats in 1,024 cycles, ``perf_copy`` 0.946 /
  0.947 and 0.932 / 0.932, ``perf_copy_stall`` 0.946 / 0.946 and 0.931 / 0.931,
  ``cov_inflight`` 32 bursts in flight). The same tests in chiplet-io (45 of 45) again after
  the packers' registered output-queue pop, with the same figures, and in both
  configurations on that version ``mm2s_*``, the runs with ``drain`` in their name,
  ``mixed*``, ``s2mm_*``, ``qos_*``, ``desc_*``, ``cov_*`` (189 of 189) and ``req_*`` of the
  egress path, ``halt_held_bytes``, ``long_backpressure``, ``err_halt_codes``,
  ``error_resume``, ``burst_limits``, ``early_codes``, ``chain_*``, ``batch_cuts``,
  ``ar_attrs``, ``stop_cpl_writes`` (37 of 37), then the register, self-test, reset,
  interrupt and completion-batching tests (``regs_*``, ``selftest_*``, ``reset_*``,
  ``irq_coalesce``, ``cpl_*``, ``doorbell_no_work``: 36 of 36): every one of the 340 runs of
  the top-level test lists passed at least once on that version (run directly on one build
  per configuration, not through ``make test``); the ``wr_align`` unit bench 6 of 6. Not
  run: coverage, the unit benches of the common blocks.
- Unit bench ``dv/unit/lbuf`` (with a second copy consumer for the latency copy order,
  the bulk copy consumer reading only with ``lbuf_cp_rd_en``, copy consumers popping with
  their last read, the copy mark model alternating): 12 of 12 pass; the bench's consumers
  read only ready slots, so cut-through is not exercised there (only at the top level), and
  it does not count how often the bulk copy lane waited for the latency lane.
- Formal: ``ut_lbuf_pool`` (lb_pdr, lb_cover) pass; this unit's other modules have no
  formal block.
- Not run: synthesis, layout and the budget table of that version; a test that measures
  how long the bulk copy lane waits for the latency lane.

The status computed for each outcome of the drain free and selected last
(``a_status_serial`` added to ``ut_lbuf_pool_chk``), both configurations, checkers bound: ``make lint`` and ``make elab`` pass; ``python3 scripts/run_tests.py --jobs 2 --only``
perf_fetch_to_data (2 passed) and perf_lat_class (2 passed), and the tests of perf_egress (2),
perf_copy (6), lbuf_lend (4), mm2s_all_channels (6), mixed3_random (7), drain (20) and
req\_ (20) on the simulators that run built, all passed; lat_class_both: 1 passed and its
listed known failure with the same figures as before (20 to 22 and 84 cycles). ``python3
scripts/formal.py -j 3 ut_sched ut_lbuf_pool``: 56 passed, 0 failed (:doc:`../formal`).
Synthesis of that version: not run.

The latency copy order (an earlier design, revision ``b0d15aa``: four packet orders, one
copy mark for both copy orders kept by its holder, the latency copy head hidden while the
bulk copy head holds the mark, the copy packer taking the latency copy head first at a
descriptor boundary), both configurations, with the checkers bound, on the test lists'
seeds:

- ``make lint`` and ``make elab``: pass.
- Top-level tests: ``lat_class*`` and ``perf_lat_class`` 7 of 8 pass; ``lat_class_both``
  fails in chiplet-io on its copy target (listed in ``dv/known_issues.list``): from the last
  R beat of a one-burst (8-beat) latency-class copy to its AWVALID 20, 20, 20, 22, 22, 22, 22
  and 84 cycles over its 8 samples (target 16), the
  read-side latency class worst 6 cycles with 10 saturated samples, the S2MM latency class
  worst 6 cycles; in link-bringup (logged) the copy gave 15 to 29 cycles in 7 samples and 464
  in its first. ``perf_lat_class`` worst 6 (chiplet-io) and 4 cycles. ``perf_egress``,
  ``perf_copy``, ``perf_copy_stall``, ``perf_copy_egress`` 8 of 8 (chiplet-io figures
  unchanged: 1,024 beats in 1,024 cycles; 0.946 / 0.947 and 0.932 / 0.932 read / write beats
  per cycle, 0.936 / 0.937 for sixteen descriptors; with the sink stalled 0.946 / 0.946 and
  0.931 / 0.931; egress beside copies 1,024 beats in 1,228 cycles). ``mm2mm_*``,
  ``lbuf_lend_*``, ``mixed*``, the runs with ``drain`` in their name and ``req_*``: 48 of 48
  in chiplet-io and 47 of 47 in link-bringup; ``mm2mm_err_order_random`` (listed as a known
  failure) passes in every run of both configurations, as do ``lbuf_lend_drains`` and
  ``lbuf_lend_switch`` in link-bringup.
- Unit benches: ``dv/unit/pack`` 16 of 16 (its copy instance has the latency input tied
  off, so the latency copy order is not exercised there); ``dv/unit/lbuf`` 0 of 12 (listed
  in ``dv/known_issues.list``). The bench models one copy order, so a latency-class copy
  descriptor, in the latency copy order, is reported as a missing copy head (its
  latency copy head is left unread and its pop tied low: only the new ports were connected).
  In link-bringup seeds 1 to 4 fail first on the lending model, seed 5 on the
  missing copy head. In chiplet-io all 7 runs stop at ``a_cp_mark_kept`` within 4.4 us: the
  bench's copy consumer, out of step with the orders after the missing head, pops a bulk copy
  entry whose packet is still open (before its ``pkt_last`` slot, which the copy packer never
  does, ``a_pkt_pop_when`` of :doc:`pack`), and the mark leaves that channel. This reading
  is from the first errors of seed 4's log; the bench was not brought to the two copy
  orders.
- Formal: ``ut_lbuf_pool`` with the scheduler (:doc:`../formal`).
- Not run: a test that makes the copy mark stay on a bulk copy descriptor while a
  latency-class copy waits (reasoned above, not measured apart from ``lat_class_both``),
  the whole suite, synthesis.

Bounded lending, the order-room cap of the lent grants and ``ut_lbuf_pool`` (an earlier
design of the unit, before the latency copy order), both configurations, with the checkers bound:

- ``make lint`` and ``make elab``: clean.
- Top-level tests (``scripts/run_tests.py --only``, the seeds of the test lists):
  ``lat_class*`` 8 of 8 (``lat_class_both`` chiplet-io worst 5 cycles over 16 samples,
  ``perf_lat_class`` worst 6 and 4 cycles), ``perf_egress`` 2 of 2 (chiplet-io 1,024 beats in
  1,024 cycles; link-bringup logged, 6,820 cycles), ``perf_copy*`` 6 of 6 (chiplet-io 0.946 /
  0.947 and 0.932 / 0.932, with the egress sink stalled 0.946 / 0.946 and 0.931 / 0.931,
  beside egress 1,024 beats in 1,228 cycles), the runs with ``drain`` in their name 18 of
  18, ``req_*`` 20 of 20, ``mixed*`` 13 of 13, ``*abort*`` 8 of 8, ``mm2mm*`` 38 of 38 and
  the two known failures of ``mm2mm_err_order_tight``, ``qos_share`` 2 of 2, ``mm2s_*`` 62
  of 62;
  ``cov_inflight`` 3 of 6: it fails in chiplet-io (3 seeds, listed in
  ``dv/known_issues.list``) as it expects 32 read bursts in flight with MM2S traffic alone,
  which the lending bound does not allow (30 seen: 20 egress-pool, 8 lent and 2 reserve
  slots); ``qos_levels`` fails in both configurations (listed): its windows assume that the
  landing slots are not yet the limit, and with lending bounded the channels behind the
  egress order's head packet stop inside them (:doc:`sched`, What was run).
- The unit bench ``dv/unit/lbuf``, brought to the rule (it grants lent egress bursts on ``free_lend``, checks the lending
  bound every cycle, and models both copy orders and the one copy head mark (the latency
  copy head hidden while the bulk copy head holds the mark)): 12 of 12 runs pass (the
  figures are in :doc:`../testplan`). It never produces the tie in which both copy heads become
  eligible while the copy mark is free, so the rule that gives the mark to the latency copy
  head first is not tested there.
- Formal: ``ut_lbuf_pool`` with the scheduler (:doc:`../formal`).
- Not run: a test of the bound for a channel that becomes MM2MM (the 16 cycles above are
  reasoned, the top-level test is written from this page); a test that fills an order with
  dead entries while lending (the order caps are proved on the accounting, not simulated at
  their limit); synthesis of the unit.

On the committed design with the copy path integrated (an earlier design of the unit: two
consumers, bank phases, the three pools with the latency-reserve head rule and lending, the
copy order), both configurations, in the project's suite (``make test``: 361 runs passed, 0
failed, and the two known failures of ``dv/known_issues.list``, ``mm2mm_err_order_tight`` in
both configurations: read codes are carried per read burst and packed beat, not per byte, so
a read error is reported ahead of a write error on earlier bytes of the same read burst):

- The unit bench ``dv/unit/lbuf`` (read engine and buffer with an egress and a copy consumer,
  written from this page; seeds 1 to 7 in chiplet-io, 1 to 5 in link-bringup, as listed in
  ``dv/unit/unit.list``): 12 of 12 pass.
- Top-level tests with the checkers bound, among them every ``mm2s_*`` run and every run with
  ``drain`` in its name, ``cov_inflight`` (6 runs), the directed copy tests ``mm2mm_*`` (all pass but ``mm2mm_err_order_tight``),
  ``perf_copy``, ``perf_copy_stall`` (egress sink stalled with the egress pool held: chiplet-io
  0.946 read and 0.946 write beats per cycle on the first copy, 0.931 and 0.931 on the second),
  ``perf_copy_egress``, ``lat_class_both`` and ``perf_egress`` (chiplet-io 1,024 beats in 1,024
  cycles; link-bringup logged, 6,820 cycles).
- ``make lint`` (Verilator ``-Wall`` and slang on the whole design with the checkers, Verible
  format, the C driver) and ``make elab`` (Yosys ``read_slang`` of the whole design, both
  configurations): pass.

Earlier runs, on versions before the latency-reserve head rule and lending and before the
copy path was wired at the top level (two consumers, bank phases, pools, copy order), all
outside the project's suite and not repeated since except as above:

- Lint of ``ut_lbuf`` as top with the package, common and landing-buffer files, both
  configurations: Verilator ``-Wall`` without the checkers, no warning; Verilator ``-Wall``
  with the checkers, no warning but ``SYNCASYNCNET`` on the unit's reset port (the checkers'
  ``disable iff`` on a top-level reset; the single-consumer unit gives the same warning when
  linted alone); slang with the checkers, no warning. Verible format verified on every file.
- The bank array alone (a directed bench): all channels land one beat each in one bank in
  consecutive cycles, then in the next bank, and so on, with both consumers reading in every
  cycle of their phase: the writes pending in one bank reached ``WQ_BOUND`` (8 in
  chiplet-io, 1 in link-bringup) and never more, at most 8 (1) in all banks, every read and
  every write order compared with a model of the array; 200,000 cycles of random channels
  and read rates (at most 3 and 1 pending); with the rotation broken on purpose (every beat
  in bank 0) the queue assertion fired. The total bound ``POOL_BOUND`` was not reached.
- A copy of the unit bench of the read engine and the buffer (``dv/unit/lbuf``), outside the suite,
  in a version with the copy consumer (egress and copy consumers reading in their phases, MM2S and
  MM2MM channels, pool and status models, drains, ARREADY-held drains, stalls of each consumer, both
  reserve phases, a bank stress), with four local changes to that copy: the bank rotation leaves out
  the beats of cancelled slots, a reserve slot freed in a cycle counts for a charge from the next
  cycle (both as specified above), a stale candidate queue of its stress phase cleared, a switch to
  skip its copy reserve phase. Seeds 1 to 20 in each configuration: link-bringup 18 pass; seed 3
  fails on the bench's model of a drain free (it expects a latency-class burst charged to the copy
  pool in the cycle after the buffer freed a reserve slot by a drain) and seed 9 on the bench's own
  coverage (no dead entry removed). chiplet-io 13 pass; seeds 9, 11, 12 and 16 hang in the
  latency-reserve deadlock described under Landing-slot pools (two egress latency-class channels:
  the consumer in one latency packet, the reserve held by the other); seeds 3 and 7 miss the bench's
  target for its bank stress (3 writes pending in a bank, aimed at 8); seed 19 misses a bench
  threshold (the egress consumer read 9 slots, not 10, while the copy consumer stalled on a full
  pool). In seeds 9 and 11, after the hang, the bench's bank stress gave channels that still held
  slots the other direction, and ``a_read_own`` fired (the egress consumer read a slot of a copy
  burst); no other assertion of the buffer or the read engine fired in these runs.
- Top-level tests on a copy of the design outside the repository with this buffer, a version of the
  egress packer that reads in its bank phase, ``slot_head_t`` with the ``rot`` field (and its hookup
  in the head registers) and the copy ports tied off: all ``mm2s_*`` (62 runs), ``perf_*`` (14;
  ``perf_egress``: 1,024 beats in 1,024 cycles at read latency 100 with at most 20 bursts in
  flight), ``req_*`` (10), the tests with ``drain`` in their name (14, ``drain_queued_ar`` among
  them), ``s2mm_abort``, ``lat_class_lb``, ``desc_read_error_late`` and ``cov_keyhole``,
  ``cov_resp_pos``, ``cov_rows``, ``cov_sink_modes`` pass in both configurations. ``cov_inflight``
  fails in chiplet-io (3 seeds): it expects every landing slot to hold an MM2S read (32 in flight,
  16 channels), but MM2S bursts take at most the egress pool and the reserve (at most 22 bursts
  and 12 channels seen); in link-bringup it passes. With the final files of that version,
  ``mm2s_r*`` (16 runs) and the ``drain`` tests (14) were run again and pass.

Lint of that copy of the whole design with the checkers (Verilator ``-Wall``,
slang), both configurations: no warning but the empty pins of its copy-port tie-offs.

Latency-reserve head rule and lending (the charge and ``lbuf_sched_lat_head`` as specified
above): lint of ``ut_lbuf`` as top, both configurations, Verilator ``-Wall``
with and without the checkers and slang with them, and Verible format. The charge and the
marks as the scheduler sees them are modelled in the scheduler's formal harness and proved
there (:doc:`sched`: every charge within its pool, the last reserve and egress slots only to
a marked burst, the copy pool to egress only while lent). This charge is the one simulated
in the suite runs above. Of the seeds that failed in the earlier bench runs, chiplet-io 3
and 7 and link-bringup 3 are in ``dv/unit/unit.list`` and pass with this charge, with the
committed bench (which is not that copy, so a seed does not give the same stimulus);
chiplet-io 9, 11, 12, 16 and 19 and link-bringup 9 were not run again.
The deadlock argument above is reasoned, not proved by a tool.

Synthesis and layout of the unit's modules (``ut_lbuf_slots``, ``ut_lbuf_pkt``) and of the
whole design: :doc:`../synthesis`. Not run: Yosys elaboration of the unit
alone (the whole design elaborates in ``make elab``), the order-room caps at their limit (no
test is written to reach them; whether a run reached them was not measured).

Not in this release
-------------------

- ECC on the bank write queues, the pool's word addresses, the packet orders, the slot
  table and the free list (SEC-DED ECC, above).
