Transfer sequencer (seq)
========================

Function
--------

``ut_xfer_seq`` accepts descriptors from the fetcher, writes one completion transfer entry
per accepted descriptor and keeps, per channel, one read context (MM2S and MM2MM) and one
write context (S2MM and MM2MM). The read-side address generator turns each scheduler grant
into at most one read burst command for the read engine; the write-side address generator
turns each write context into write burst plans, queued per channel for the write engine
(:doc:`wr`). Both walk the 3-D block of a descriptor (rows, planes, signed strides) on their
side (the source for reads, the destination for writes) and split it at 4 KB boundaries, at
burst-limit boundaries and at row ends; a keyhole side gives FIXED bursts at its word
address. The read side also issues the null burst that closes an open packet when an
early-coded EOP descriptor arrives. An MM2MM descriptor uses both: its source walk gives
copy read bursts (``rd_cmd_t.copy``) for the copy packer, its destination walk gives the
write plans of the copy writer.

====================  =====================================================================
Module                Content
====================  =====================================================================
ut_xfer_seq           acceptance, completion entry register, pending, busy and idle vectors
ut_seq_rd_agen        per-channel read contexts, stage 1 (burst length), stage 2 (command,
                      context update), packet-open flags
ut_seq_wr_agen        per-channel write contexts, next entries and plan queues, round-robin
                      pick, stage 1 (plan length), stage 2 (queue push, context update)
ut_seq_burst          burst-limit register and the stage-1 burst length (4 KB, burst-limit
                      and row-end terms, keyhole), one instance in each generator
ut_seq_pkg            the walk fields of a context, their load at acceptance and their
                      stage-2 update, shared by both generators
ut_xfer_seq_chk       assertions, bound to ``ut_xfer_seq``
ut_seq_wr_agen_chk    assertions, bound to ``ut_seq_wr_agen``
====================  =====================================================================

Interfaces
----------

See :doc:`../interfaces` (fetcher to sequencer; sequencer, scheduler, completion entries;
write side). Inputs: ``regs_all_cfg`` (``dir``, ``lat_class``, ``attr``), ``regs_all_glb``
(``max_rd_burst_log2``, ``max_wr_burst_log2``), ``ctl_all_cmd``, ``fetch_seq_valid`` /
``fetch_seq_desc``, ``cpl_seq_room``, ``sched_seq_grant``, ``wr_seq_plan_pop``,
``wr_seq_cut`` / ``wr_seq_cut_tag``, ``fill_seq_room`` (fill path). Outputs: ``seq_fetch_ready``, ``seq_cpl_xfer_valid`` /
``seq_cpl_xfer``, ``seq_sched_pending``, ``seq_sched_busy``, ``seq_rd_valid`` /
``seq_rd_cmd``, ``seq_pack_idle``, ``seq_wr_plan_valid`` / ``seq_wr_plan``,
``seq_wr_desc``, ``seq_ctl_busy``, and for the fill path (:doc:`../interfaces`, fill path)
``seq_fill_valid`` / ``seq_fill_cmd`` and ``seq_fill_head``.

Acceptance
----------

``seq_fetch_ready[c]`` = ``accept``, ``cpl_seq_room[c]`` and the contexts of the channel's
direction: the read context free for ``dir == DIR_MM2S``; the write context free for
``dir == DIR_S2MM`` (``agen_acc_ctx_free``, see "Write context free" below); for
``dir == DIR_MM2MM`` the read context free and the write side's next entry empty
(``agen_acc_copy_free``: the descriptor loads the write context at once if it can, else waits
in the next entry, see "Next entry" below). It is a function of flops only and does not
depend on ``fetch_seq_valid``. A descriptor is accepted
in a cycle with ``fetch_seq_valid`` and ``seq_fetch_ready[fetch_seq_desc.chan]``. The
acceptance terms are evaluated per channel (decoded channel number AND that channel's own
flags), so no channel multiplexer lies on the path to the scheduler.

- Every accepted descriptor loads the completion entry register: ``seq_cpl_xfer`` (channel,
  index, phase, user tag, EOP, IRQ, CRC_EN, CRC_CMP, CRC_EXPECT, early code, and ``bytes``
  = ``desc_t.bytes``, or 0 for an early code), visible in the next cycle with
  ``seq_cpl_xfer_valid``.
- An MM2S descriptor without an early code loads the channel's read context in the same
  edge; an S2MM descriptor without an early code loads the channel's write context; an
  MM2MM descriptor without an early code loads both in that edge, or the read context and
  the write side's next entry: the read context from SRC_ADDR, the source strides and
  SRC_KEYHOLE, the write context (or next entry) from DST_ADDR, the destination strides and
  DST_KEYHOLE. Both sides walk the same X_LEN, Y_COUNT and
  Z_COUNT, so the bytes the copy bursts read are exactly the bytes of the write plans.
- An early-coded descriptor loads no context, except an MM2S EOP one that arrives while the
  channel's packet is open (a burst was issued since the last ``pkt_last``): it loads a
  read context that only carries a null burst. An early-coded S2MM or MM2MM descriptor
  loads no context and gives no burst, slot or plan; its completion entry carries the code
  (the write engine never sees it).
- An S2MM descriptor never raises ``seq_sched_pending`` (it needs no read burst); an MM2MM
  descriptor raises it through the bypass in its acceptance cycle as an MM2S one does.
- An MM2MM descriptor posted behind another of its channel waits for the read context,
  which frees at the previous descriptor's last read burst, and for the next entry, which
  empties into the write context when the previous descriptor's last plan leaves stage 2.
  So the next copy's reads follow the previous copy's last read burst while that copy's
  data is still landing, packed and written: the read latency is hidden at descriptor
  boundaries on one channel. Without the next entry the acceptance would wait for the write
  context, that is until the previous copy's data was within about ``WPLAN_DEPTH`` + 1
  write bursts of its end at the writer.

Read context (per channel, flops)
---------------------------------

==================  ===========================================================================
Field               Meaning
==================  ===========================================================================
valid               the context holds work (reset)
null burst          only a null burst is due
fixed               keyhole source: FIXED bursts, strides ignored
copy                the channel is MM2MM: copy bursts (``rd_cmd_t.copy``), loaded from the
                    channel's direction (a shadow, constant while the channel has work)
eop                 the descriptor ends a packet; set for every copy descriptor (each copy
                    descriptor is its own packet of the copy order, whatever its EOP flag,
                    which only goes to the completion record)
y_stride, z_stride  signed 32-bit strides, sign-extended to ADDR_W where added
x_len, y_count      reload values of the row length and the row counter
addr                next byte to read (the word address for a keyhole)
row_base            first byte of the current row
plane_next          first byte of the next plane, precomputed (SRC_ADDR + Z_STRIDE at
                    acceptance, advanced by Z_STRIDE at each plane end)
row_left            bytes left in the row, 48 bits (keyhole: bytes left in the descriptor)
rows_left           rows of the plane from the current one on (keyhole: 1)
planes_left         planes from the current one on (keyhole: 1)
pkt_open            a burst was issued since the channel's last ``pkt_last`` (reset)
==================  ===========================================================================

The base of the current plane is not stored: only the precomputed next plane base is ever
read. ``pkt_open`` persists across descriptors; it gives ``pkt_first = !pkt_open`` at each
burst. Since the context's ``eop`` is set for a copy descriptor, its last burst has
``pkt_last`` with ``desc_last`` and clears ``pkt_open``: the next copy descriptor's first
burst has ``pkt_first``. A copy channel's packet is therefore never open between
descriptors, and no null burst is ever due for it.

Read pipeline and latency
-------------------------

Cycle G is the cycle in which ``sched_seq_grant`` is visible.

=======  ===================================================================================
Cycle    Work
=======  ===================================================================================
G        Stage 1: the granted channel's context is read (AND-OR select on the grant
         register's one-hot copy of the channel, ``sched_seq_grant.chan_1h``). INCR:
         bytes to the next 4 KB boundary (4096 - addr[11:0]), bytes to the
         next burst-limit boundary (limit - (addr mod limit), so bursts after the head are
         aligned), bytes left in the row; the three compares run in parallel, then a 3:1
         select gives the minimum. FIXED: the minimum of the limit and the bytes left in the
         descriptor, at the word address. Flags: ``desc_last`` when the burst ends the row
         in the last row of the last plane, ``pkt_last`` for such a burst of an EOP
         descriptor (every copy descriptor), ``pkt_first = !pkt_open``, ``lat =
         lat_class``, ``copy`` from the context, ``attr``. Beside
         them, two adds that need only the context: the next row base (row_base +
         Y_STRIDE) and the plane after next (plane_next + Z_STRIDE). Registered into the
         stage-1 registers with the context operands of stage 2. A grant whose channel has
         no context, or is draining, is dropped (stage 1 stays empty).
G+1      Stage 2: ``seq_rd_valid`` / ``seq_rd_cmd`` come straight from the stage-1
         registers. Context update, one add (addr + bytes) and a select: inside a row,
         addr + bytes (a keyhole keeps its address) and row_left - bytes; at a row end that
         is not the plane's last, the next row base from stage 1 becomes row base and
         address, the row length reloads; at a plane end, plane_next becomes row base and
         address, the plane after next from stage 1 the next plane base, the row counter
         reloads; at the last burst (or the null burst) the context is freed.
G+2      The updated context is visible.
=======  ===================================================================================

Latency from an offered descriptor to its first command: the offer is accepted in the cycle
it is visible (cycle 1 of the budget), ``seq_sched_pending`` rises in that cycle through the
bypass, the grant is visible in cycle 2, the stage-1 registers and ``seq_rd_valid`` in cycle
3; the read engine loads its AR register in that cycle (visible in cycle 4,
:doc:`../interfaces`). An MM2MM descriptor takes the same path (the write context loads in
the same edge and needs nothing on it): 4 cycles from the last descriptor beat to the data
AR as for MM2S, given a grant in cycle 2 (the scheduler's copy-pool rule, below).

The burst limit is 2**min(``max_rd_burst_log2``, log2 BURST_BEATS) beats of DATA_BYTES; it
is registered once (bytes and mask) and used by stage 1, so a change applies to bursts
computed two cycles later and later. The burst limit divides 4 KB (checked at elaboration),
so the 4 KB term never gives a shorter INCR burst than the burst-limit term; it is kept as the
rule is stated.

Each stage holds at most one 48-bit add or a 48-bit compare against a 13-bit value, after
the 16-way AND-OR context select in stage 1 (the scheduler registers the one-hot copy of
the granted channel beside its number, so stage 1 has no decoder in front of the select;
the context flags, the latency class and the attributes are selected the same way, the
binary number goes only into the stage-1 registers). Synthesized for chiplet-io on revision
``5e1d6e2`` (the read side alone, with the row and plane adds in stage 2) with the
OpenROAD-flow-scripts synthesis step on asap7 and timed at the slow corner before placement
(no wire load, inputs at the clock edge), the longest path was 0.89 ns (stage 2 into the
context), the longest into the stage-1 registers 0.82 ns, the longest from the fetcher's offer
into a context 0.76 ns and from the offer to ``seq_sched_pending`` 0.42 ns, against the
2.0 ns period. The adds in stage 1 shorten stage 2 and add one add after the multiplexer in
stage 1; the unit alone was not synthesized with them.

Read flow control and ordering
------------------------------

There is no ready on ``seq_rd_cmd``: the scheduler has counted read-engine room and landing
slots for every grant. One burst per grant; bursts of a channel leave in address-walk order
(rows in order inside a plane, planes in order), descriptors of a channel in acceptance
order, which is ring order. The scheduler masks a channel that is in its grant register or
in stage 1 (``seq_sched_busy``), so a context is never read while its update is pending; a
channel's next grant is read in G+3 at the earliest.

``seq_sched_pending[c]`` = context valid and not draining, or a descriptor of ``c`` that
needs bursts is being accepted in this cycle.

Null bursts
-----------

``bytes = 0``, ``pkt_last = 1``, ``desc_last = 0``, ``pkt_first = 0``, ``fixed = 0``,
``copy = 0``; the address field is the descriptor's source address and carries no meaning.
It is granted and counted like any burst. Only MM2S channels have null bursts.

Write context (per channel, flops)
----------------------------------

``ut_seq_wr_agen`` keeps one write context per channel, loaded by an accepted S2MM or
MM2MM descriptor without an early code. The walk is the read side's, on the destination
fields. The plans of an MM2MM channel are made exactly as those of an S2MM channel; the write
engine routes them to its copy writer by the channel's direction (:doc:`wr`).

==================  ===========================================================================
Field               Meaning
==================  ===========================================================================
valid               the context holds a descriptor with plans still to compute (reset)
tag                 the tag of the descriptor last loaded into the context; flips at each
                    context load (from the acceptance or the next entry), so the first
                    descriptor after reset has tag 0; a drain does not change it,
                    ``ring_reset`` returns it to its reset value (reset)
fixed               keyhole destination (DST_KEYHOLE): FIXED plans, strides ignored
y_stride, z_stride  DST_Y_STRIDE, DST_Z_STRIDE, signed 32-bit, sign-extended to ADDR_W where
                    added
x_len, y_count      reload values of the row length and the row counter
addr                next destination byte (the word address for a keyhole)
row_base            first byte of the current row
plane_next          first byte of the next plane, precomputed (DST_ADDR + DST_Z_STRIDE at
                    acceptance, advanced by DST_Z_STRIDE at each plane end)
row_left            bytes left in the row, 48 bits (keyhole: bytes left in the descriptor)
rows_left           rows of the plane from the current one on (keyhole: 1)
planes_left         planes from the current one on (keyhole: 1)
==================  ===========================================================================

Write context free
   ``agen_acc_ctx_free[c]`` (into ``seq_fetch_ready`` for S2MM, from flops) = (context not
   valid, or its last plan is in stage 2), the next entry empty, and the plan queue holds no
   plan of a descriptor older than the context's (``q_prev`` low: no queued plan whose tag
   differs from the context's). The first term lets a descriptor posted ahead load in the
   edge in which the previous context's last plan leaves stage 2, while the earlier plans
   still wait in the queue. The last term keeps tags unique (below). An S2MM descriptor is
   accepted only under this rule, so it always loads the context in its acceptance edge and
   never uses the next entry.

Next entry (per channel, flops)
   One descriptor's write-context load values (the fixed fields and the walk fields of the
   table above, as the acceptance computes them) and a valid flag (reset). Only an MM2MM
   descriptor uses it: ``agen_acc_copy_free[c]`` (into ``seq_fetch_ready`` for MM2MM, from
   flops) = next entry empty. An accepted MM2MM descriptor loads the context in its
   acceptance edge when the context may load (as for S2MM), else it is written into the next
   entry. The context loads from the next entry, in the edge in which the context frees (its
   last plan leaves stage 2, a cut names it, or it is already empty), provided ``q_prev`` is
   low; the load is a 2:1 multiplexer per field selected by the next entry's valid flag (a
   flop), so the next descriptor's first pick is in the cycle after the previous
   descriptor's last plan left stage 2, as for a descriptor loaded at acceptance (one plan
   every two cycles across the boundary, no lost cycle). Descriptor order is kept: the next
   entry is older than any descriptor being accepted, and is never full when one is
   accepted.

Why the 1-bit tag stays unambiguous
   A descriptor gets its tag when it loads into the context (``tag`` flips there), not at
   acceptance; a descriptor in the next entry has no tag yet and has shown no plan. A
   context load gives the tag of the descriptor before the context's, and happens only
   while ``q_prev`` is low, that is while no plan of that older descriptor is queued; stage
   1 only ever holds a plan of the context's descriptor. So at any time the tagged
   descriptors of a channel's write side are at most two, the context's (its plans in stage
   1 and in the queue) and the one before it (its last plans in the queue), with different
   tags, and the next entry holds at most one untagged descriptor. The writer cuts a
   descriptor only by the tag of a plan it holds or is shown that is not the descriptor's
   last (:doc:`wr`), so that descriptor still has plans in the queue or the context: a cut
   names exactly one descriptor, and never the next entry's. For S2MM (the only direction
   that is cut) the next entry is never used, so no S2MM cut involves it. The copy writer
   never cuts (every copy descriptor ends on its last plan), and an
   MM2MM plan's tag is only its descriptor's name. With ``WPLAN_DEPTH`` = 2, ``q_prev`` holds
   a context load back only after descriptors of one plan each.

Write plans
-----------

One plan per write burst, ``wr_cmd_t``: ``chan``, ``addr`` (first byte; the word address
for FIXED), ``bytes`` (1 to BURST_BYTES), ``fixed``, ``desc_last`` (the plan that ends the
descriptor's last row of its last plane), ``tag``, ``attr`` (the channel's ``attr``). The
length rule is the read side's: INCR bytes = min(bytes to the next 4 KB boundary, bytes to
the next write-burst-limit boundary, bytes left in the row), so every plan after a row's
head is aligned to the limit and a plan never spans more beats than the limit; FIXED bytes
= min(limit, bytes left in the descriptor) at the word address. The write burst limit is
2**min(``max_wr_burst_log2``, log2 BURST_BEATS) beats of DATA_BYTES, registered once (bytes
and mask), so a change applies to plans computed two cycles later and later.

Channel and ``attr`` are not stored in the queue: they are added at the queue head, the
channel from the queue's number and ``attr`` from ``regs_all_cfg`` (a shadow register that is
constant while the channel has work).

Write pipeline, latency and throughput
--------------------------------------

Cycle P is the cycle in which the pick is made.

=======  ===================================================================================
Cycle    Work
=======  ===================================================================================
P        Pick: a round-robin arbiter (``ut_rr_arb``, pointer advanced at each pick) over the
         channels with a valid context, a free queue entry (the queue count from flops;
         since a channel in stage 1 is not picked, no plan of a requesting channel is in the
         pipeline), no plan in stage 1, no drain and no cut of the context's tag in this
         cycle. One pick per cycle overall. Stage 1: the picked channel's context through an
         AND-OR multiplexer on the one-hot grant; bytes to the 4 KB boundary, to the
         burst-limit boundary and to the row end with the three compares in parallel, a 3:1
         select; FIXED: minimum of the limit and the bytes left; ``desc_last``; beside them
         the next row base and the plane after next (the read side's two adds). Registered
         into the stage-1 registers with the stage-2 operands.
P+1      Stage 2: the plan enters the channel's queue unless the channel drains or a cut of
         its tag is visible in this cycle. Context update as the read side (the walk of
         ``ut_seq_pkg``): one add (addr + bytes), then a select; the last plan frees the
         context.
P+2      The plan is at the queue head if the queue was empty (``seq_wr_plan_valid``), and
         the updated context is visible; the channel may be picked again.
=======  ===================================================================================

A channel is picked at most every second cycle, so an address add of stage 2 and the next
length computation of the same channel never fall in one cycle (the cycle is skipped, not
forwarded). Each stage holds one 48-bit add (stage 2) or a 48-bit compare against a 13-bit
value (stage 1, after the 16-input arbiter and the 16-to-1 multiplexer).

- Latency: a descriptor accepted in cycle A (the context visible in A+1) has its first
  plan at the queue head in A+3.
- One channel: one plan every two cycles, also across descriptor boundaries when the next
  descriptor is offered as soon as the write context is free or is waiting in the next entry
  (it loads in the cycle of the previous last plan's stage 2). A writer needs one plan per
  burst (BURST_BEATS beats at one beat per cycle), so this rate and the queue of
  ``WPLAN_DEPTH`` = 2 keep the next plan shown while the current burst fills; the room is
  counted from flops, so a pop frees its entry for a pick in the next cycle.
- Several channels: one plan per cycle overall.

Plan queue and writer handshake
-------------------------------

Per channel ``WPLAN_DEPTH`` entries in flops, entry 0 the head, valid bits in order
(thermometer). ``seq_wr_plan_valid[c]`` / ``seq_wr_plan[c]`` come from entry 0 (flops and
the configuration). ``wr_seq_plan_pop[c]`` removes the head in this cycle; the entries that
stay move down and the plan of stage 2 goes behind them, so after a pop in cycle X the next
plan is shown in X+1 if it was queued. There is no ready on the plans: the room is counted
at the pick. ``seq_wr_desc[c]`` = context valid, next entry valid or queue not empty (flops);
a plan in stage 1 belongs to a valid context, so it is covered.

Cut
---

``wr_seq_cut[c]`` with ``wr_seq_cut_tag[c]`` (registered pulse, visible in cycle X): at the
edge that ends X the queue entries of ``c`` with that tag are dropped (a compare on each of
the ``WPLAN_DEPTH`` entries), a plan of ``c`` with that tag in stage 2 does not enter the
queue, and the context is freed if its tag is the cut's (it then loads from the next entry if that
is full and ``q_prev`` is low); the pick of cycle X skips the
channel when the cut names the context's tag. From X+1 no plan of that descriptor is shown,
computed or queued, and the context, if it held it, is free. A cut whose tag names nothing
of the channel changes nothing. The writer does not pop ``c`` in cycle X (checked); if it
did, the head would leave as a pop and the cut would drop the entries of its tag.

Fill descriptors
----------------

A fill descriptor (``desc_t.fill``, :doc:`../formats`, fill descriptors) arrives only on an
MM2MM channel without an early code (the fetcher gives DESC_FORMAT to a fill of another
direction or with FILL_MODE 3, and an early-coded fill is handled as an early-coded MM2MM
descriptor: no context, no burst, no plan, no command).

- Acceptance: ``seq_fetch_ready[c]`` of an MM2MM channel is the copy rule (read context free,
  next entry empty, ``accept``, completion room) AND ``fill_seq_room[c]``, for every
  descriptor: the ready does not depend on the offered descriptor. So while a fill of ``c``
  waits in the generator's command register, nothing of ``c`` is accepted (a copy or a
  second fill waits at the fetcher).
- A fill without an early code loads the write context or the next entry from the
  destination fields exactly as a copy (the same plans: 4 KB, burst-limit and row splits,
  keyhole, tag), with the context's ``fill`` flag set; it loads no read context and raises no
  ``seq_sched_pending`` (no read burst, no landing slot). The first plan a context with
  ``fill`` computes carries a ``fill_first`` flag in the plan queue (the flag of the context
  clears when that plan is picked): ``seq_fill_head[c]`` = the head entry of ``c``'s queue is
  valid and has ``fill_first`` (flops).
- In the acceptance edge the fill command register loads ``fill_cmd_t`` (channel,
  FILL_MODE, FILL_PATTERN, byte count), shown as ``seq_fill_valid`` / ``seq_fill_cmd`` in the
  next cycle, with the completion entry. The register is counted in ``seq_ctl_busy`` of its
  channel. ``fill_seq_room[c]`` is low while the register holds a command of ``c`` (the
  generator computes it), so the room covers the command in transit.
- The completion entry is that of an MM2MM descriptor: bytes X_LEN x Y_COUNT x Z_COUNT, the
  descriptor's EOP, the early code.

Ordering of fills and copies of one channel
   Claim: the bytes of every descriptor of channel ``c`` reach the copy writer's input in
   the channel's descriptor order, and the bytes of one descriptor are contiguous there.
   Facts used: (1) ``c``'s plan queue shows the plans of ``c``'s descriptors in descriptor
   order (write context and next entry load in acceptance order, above); (2) the writer pops
   a plan of ``c`` only in the cycle in which a byte of that plan is placed, and every byte
   of a beat belongs to one descriptor (a copy beat ends at its descriptor's ``last``; a
   fill beat too), so a plan is popped only after a byte of its own descriptor has passed
   the merge; (3) the merge passes no beat of ``c`` from one source while the other
   source's descriptor of ``c`` is open (its open flags per source), and each source gives a
   descriptor's beats back to back (the packer in the copy order, the generator one fill at
   a time), so once the first beat of a descriptor of ``c`` has passed, its remaining beats
   pass before any beat of another descriptor of ``c`` (beats of other channels may pass
   between them, by write burst); (4) the
   generator produces its picks in pick order, one at a time; (5) ``fill_seq_room[c]`` blocks
   the acceptance of any descriptor of ``c`` while a fill of ``c`` waits in its command register.

   Earlier copies before a fill F of ``c``: F is picked only while ``seq_fill_head[c]``
   shows F's first plan (the ``fill_first`` head cannot be an earlier fill's: the pick also
   waits until the previous pick's first plan of ``c`` has been popped). Then every plan of
   every earlier descriptor of ``c`` has been popped (1), so a byte of each has passed the
   merge (2); by (3) each is either complete at the writer or is the copy of ``c`` open in
   the merge, whose last beat passes before F's first. Later descriptors after F: by (5) a
   descriptor L of ``c`` after F is accepted only after F is picked. If L is a fill, it is
   picked after F (4). If L is a copy, its first beat may pass the merge only while the head
   of ``c`` is a shown plan that is not a fill's first: F's first plan is shown from before
   L's acceptance until it is popped, which needs F's first byte at the writer (2); from then
   F is open in the merge until its last beat, and no beat of L passes meanwhile (3). A stale head (a plan of an earlier
   descriptor whose pop is still to come) cannot let L pass early: an earlier descriptor's
   plan at the head means F's first plan is still behind it. The merge applies the rule when
   it first offers L's first beat and keeps that offer until the writer takes it or the
   merge turns to the generator at a burst boundary (then the rule is applied again at the
   next offer): meanwhile the head changes only by pops of
   plans of descriptors before L (the pop of the previous descriptor's last plan may come a
   cycle after its last beat, and L's first plan may not be shown yet), so the rule's
   premises hold from the first offer on. So L's bytes follow F's. The
   copies among themselves keep the copy order of the packer, which is the read order of the
   channel, which is its acceptance order.

   Cost: a fill of ``c`` is accepted as a copy would be, and is picked once the earlier
   copies' last plans have been popped, so its generation starts while the last copy's last
   burst fills (no read latency at that boundary). A descriptor of ``c`` behind a fill is
   accepted only once the fill is picked (one fill command register per channel): a copy's
   reads then overlap the fill's generation, which hides its read latency only for a fill of
   about that many beats or more; back-to-back fills of one channel give a gap of a few
   cycles per descriptor (the acceptance, the context load and the first plan). Fills and
   copies of other channels are not held.

Error handling
--------------

The sequencer makes no bus accesses for early-coded descriptors; their entry carries the code
with 0 bytes. An early-coded S2MM descriptor (zero length, destination extent beyond the
address space, format) loads no write context and gives no plan; an early-coded MM2MM
descriptor (zero length, source or destination extent, format) loads neither context and
gives no burst and no plan. Read and write errors are not seen here.

Drain, halt and abort
---------------------

- Drain (``ctl_all_cmd.drain``): the channel's context is dropped in the next cycle and its
  packet-open flag cleared; a burst already in stage 1 still leaves as a command in that
  cycle (its data is discarded downstream); a grant of a draining channel is dropped.
  ``accept`` is low, so nothing is accepted.
- Halt: ``accept`` is low, so nothing is accepted; accepted descriptors finish their
  bursts. Once the channel has no context and nothing in stage 1 (``seq_pack_idle[c]``)
  while ``halt`` is high, the packet-open flag is cleared, because the packer then closes the
  open packet with its closing beat; the next burst after a resume starts a new packet.
- Abort: the drain behaviour; ``ring_reset`` also clears the packet-open flag.
- Write side, drain: while ``drain`` is high the channel's write context, next entry and
  plan queue are cleared at every edge, a plan of the channel in stage 2 does not enter the
  queue and the channel is not picked; from the cycle after the first drain cycle
  ``seq_wr_plan_valid[c]`` and ``seq_wr_desc[c]`` are low. The tag register keeps its value
  through a drain; ``ring_reset`` (the end of an abort, the channel idle) returns it to its
  reset value, so the first descriptor after an abort has tag 0 as after reset. Halt:
  nothing is accepted; the writer ends or cuts the accepted descriptors (:doc:`wr`), the
  plans of a descriptor the writer has not cut stay shown.
- MM2MM: both rules apply to the channel's two contexts. A drain drops the read context,
  the write context, the next entry and the plan queue; bursts already issued complete
  downstream and their data is discarded there. A halt accepts nothing and lets the
  accepted copy descriptors finish (up to two: one in the write context, or whose last
  plans are queued, and one in the read context and the next entry): their read bursts are
  still granted, the next entry still loads into the context and their plans stay shown
  until the writer pops them.

Busy and idle
-------------

``seq_ctl_busy[c]`` = read context valid, or the read stage 1 holds ``c``, or the completion
entry register holds ``c``, or the write context is valid, or the next entry is valid, or
the write stage 1 holds ``c``, or the plan queue of ``c`` is not empty. ``seq_pack_idle[c]`` =
no read context and the read stage 1 does not hold ``c``. ``seq_sched_busy[c]`` = the read
stage 1 holds ``c``. ``seq_wr_desc[c]`` = write context valid, next entry valid or plan
queue not empty. All are functions of flops and do not depend on the direction, so for an
MM2MM channel they cover both contexts: ``seq_pack_idle`` and ``seq_sched_busy`` the source
side, ``seq_wr_desc`` the destination side, ``seq_ctl_busy`` both.

State and storage
-----------------

No RAM. Per channel: valid and packet-open flags (reset) and the context fields above
(datapath flops with load enables, no reset). Stage-1 registers: a valid flag (reset) and the
burst with the stage-2 operands (enable). Completion entry register: valid (reset) and the
entry (enable). Burst-limit register (reset). In the synthesis of revision ``5e1d6e2``
above (the read side alone), ``ut_xfer_seq`` of chiplet-io had 5,941 flops (39,453 cells),
most of them the sixteen contexts and their multiplexers.

Write side (``ut_seq_wr_agen``), no RAM. Per channel: valid and tag flags (reset), the write
context fields above (datapath flops with load enables, no reset: 337 bits in chiplet-io),
``WPLAN_DEPTH`` queue valid bits (reset) and entries (61 bits each in chiplet-io: address,
bytes, fixed, desc_last, tag; enables). Stage-1 registers: a valid flag (reset) and the plan
with the stage-2 operands (enable). The arbiter's pointer and the write burst-limit
register (reset). Next entry per channel: a valid flag (reset) and the context's load values
(the fixed fields and the walk fields, datapath flops with a load enable, no reset: 337 bits
in chiplet-io, 289 in link-bringup), 5,408 flops for the sixteen channels of chiplet-io. Counted
from the RTL of revision ``74ab58a`` for chiplet-io: about 13,200 flops with the next entries
(the write side was not synthesized alone). The next entry keeps the full walk fields, although the address could
be rebuilt from the row base, so that the context load stays a plain multiplexer.

Assertions
----------

``ut_xfer_seq_chk``: ready exactly when ``accept``, room and the contexts of the channel's
direction allow it (read context free for MM2S, write context free for S2MM, read context
free and next entry empty for MM2MM); the S2MM write rule implies the MM2MM one
(``a_ctx_free_copy_free``); an MM2S
descriptor without an early code loads the read context and not the write one; an S2MM
descriptor never loads the read context and loads the write context exactly when it has no
early code; an MM2MM descriptor loads both contexts exactly when it has no early code
(``a_load_mm2mm``); no read-context load without an MM2S or MM2MM acceptance, no
write-context load without an S2MM or MM2MM acceptance without an early code; pending only
with a read context or a read-context load; one completion entry per acceptance, in the
next cycle, with the descriptor's channel, code and bytes; the pending bypass (MM2S and
MM2MM); stage-1 status one-hot; no command without the grant of its channel in the
previous cycle; no INCR burst across 4 KB; bytes within the burst limit (computed from the
configuration two cycles earlier) and beats within the limit; bytes 0 only for a null burst;
FIXED exactly for the bursts of keyhole descriptors (the keyhole flag of each channel's
accepted MM2S or MM2MM descriptor is tracked in the checker) and only at a word address.
Copy bursts: ``copy`` exactly for the bursts of MM2MM channels (``a_copy_dir``), never a
null burst (``a_copy_no_null``), ``pkt_last`` exactly with ``desc_last``
(``a_copy_pkt_last``), ``pkt_first`` exactly on a descriptor's first burst, from a
per-channel flag the checker keeps from the commands (``a_copy_pkt_first``).

``ut_seq_wr_agen_chk``: shown plans have 1 to BURST_BYTES bytes, no INCR plan crosses 4 KB,
FIXED plans are at a word address, a queue shows only its own channel; a pop only of a shown
plan and never in a cut cycle; queue valid bits in order and no push into a full queue (at
most ``WPLAN_DEPTH`` plans); the queue holds exactly the plans pushed and not popped or cut,
counted per tag in the checker (``a_queue_count``), and shows the older descriptor's plans
first (``a_head_order``); ``seq_wr_desc`` exactly when a descriptor or a plan is held
(``a_wr_desc``). Loads: at most one acceptance per cycle, only with the next entry empty
(``a_load_free``), never with a descriptor already waiting (``a_load_two``); the checker
keeps the accepted descriptors in order (current, at most one waiting) and makes the next
one current when the design's context loads: only after the current one ended and in
acceptance order (``a_promote_order``), with a tag of which no plan stays queued
(``a_tag_unique``), at once for a descriptor accepted under the S2MM rule
(``a_ctx_free_direct``), and in the edge the current one ends unless a plan of the tag it
would get is queued (``a_next_prompt``, the no-lost-cycle rule); no ring reset with a
descriptor waiting. Each plan entering a queue is checked against a walk of the current
descriptor kept in the checker (row and plane bases computed with multiplies from DST_ADDR
and the strides, contiguous addresses inside a row, bytes within the row and within the
write burst limit configured two cycles earlier, beats within the limit, FIXED exactly for
keyhole descriptors, the tag of the channel's current descriptor, ``desc_last`` exactly on
the plan that completes X_LEN x Y_COUNT x Z_COUNT bytes, so once per descriptor that is not
cut); after a cut no plan of that tag is shown or queued until a descriptor with that tag
loads again; after a drain nothing is shown.

What was run
------------

Fill descriptors and the shared stage-1 select (``seq_ctx_sel`` of ``ut_seq_pkg``, used by
both generators), on revision ``a347752``: ``make lint`` and ``make
elab`` pass in both configurations; the select alone was run on the top-level tests of the
sequencer (``mm2s_3d``, ``mm2s_4k``, ``mm2s_keyhole``, ``s2mm_*``, ``mm2mm_3d``,
``mm2mm_keyhole_*``, ``perf_fetch_to_data``, ``burst_limits``, ``cov_keyhole``,
``cov_rows``, ``cov_s2mm_ends``, ``cov_wr_limits``: 94 passed, 0 failed); the fill
acceptance, plans, fill command and ``seq_fill_head`` by the fill smoke tests and the copy
tests listed in :doc:`wr` (fill generator and merge), with the new assertions of
``ut_xfer_seq_chk`` (``a_load_mm2mm`` for fills, ``a_fill_mm2mm``, ``a_fill_cmd``,
``a_fill_cmd_fields``, ``a_fill_room``). No stand-alone bench of the sequencer was run
for fills, and ``ut_seq_wr_agen_chk`` does not check ``agen_fill_head`` (it is checked
indirectly by the generator's pick rule and the merge's plan-head rule).

The AND-OR context select of stage 1 on the grant's one-hot channel copy, on revision
``6165bee``, both configurations, checkers bound: ``make lint`` and ``make elab`` pass; ``python3 scripts/run_tests.py --jobs 2 --only``
perf_fetch_to_data (2 passed) and perf_lat_class (2 passed), and the tests of perf_egress (2),
perf_copy (6), lbuf_lend (4), mm2s_all_channels (6), mixed3_random (7), drain (20) and
req\_ (20) on the simulators that run built, all passed; lat_class_both: 1 passed and its
run then listed as a known failure with the figures of the revision before (20 to 22 and 84
cycles). ``python3 scripts/formal.py -j 3 ut_sched ut_lbuf_pool``: 56 passed, 0 failed
(:doc:`../formal`). Synthesis of that revision: not run.

The write-side next entry and the MM2MM acceptance with it (revision ``74ab58a``; the suite
run recorded with ``8f5d8d1``):

- On the committed design with the copy path integrated, both configurations: ``make lint``
  (Verilator ``-Wall`` and slang on the whole design with the checkers, Verible format, the
  C driver) and ``make elab`` (Yosys ``read_slang`` of the whole design) pass; the project's
  suite (``make test``, both checkers of this unit bound in every top-level test): 361 runs
  passed, 0 failed, and the two known failures of ``dv/known_issues.list``,
  ``mm2mm_err_order_tight`` in both configurations (read codes are carried per read burst
  and packed beat, not per byte, so a read error is reported ahead of a write error on
  earlier bytes of the same read burst). Among the passing runs: every MM2S and S2MM test,
  the directed copy tests ``mm2mm_*`` (halt, drain and abort of a copy channel among them),
  ``mixed3_random`` and ``perf_copy``: chiplet-io, at 40-cycle read and write latency, first
  AR to last B, 0.946 read and 0.947 write beats per cycle for one copy of 131,101 bytes, 0.932
  and 0.932 for 98,307 bytes, 0.936 and 0.937 for sixteen descriptors back to back (logged);
  link-bringup, logged, 0.162 and 0.162 (2 write bursts in flight and a 4-slot copy pool).
- Verilator ``--lint-only -Wall`` (with ``lint/verilator.vlt``) and slang on ``ut_xfer_seq``
  alone with its submodules (``rtl/pkg/pkg.f``, ``rtl/common/common.f``, ``rtl/seq/seq.f``),
  both configurations, without and with both checkers bound (with the checkers, Verilator's
  SYNCASYNCNET on ``rst_n``, which only appears when the unit is the top, turned off): no
  warning. Verible format check of the four changed files. The whole design was not linted
  in that run (it is in ``make lint``, above).
- A stand-alone bench of ``ut_xfer_seq`` with both checkers bound (outside the repository):
  one MM2MM channel, 16 descriptors offered back to back, a scheduler stub granting while
  fewer than ``LBUF_CP_SLOTS`` bursts are held (issued and not yet written), a read model
  landing each burst's bytes 40 cycles after its command at one beat per cycle, a writer
  model popping the head plan with its first landed byte and writing up to DATA_BYTES of
  it per cycle. Every read command was compared with a walk of the source block, every
  popped plan with an independent walk of the destination block (address, bytes,
  ``desc_last``, the tag alternating 0, 1, 0, ... per descriptor, plan order). Four shapes
  (4 KiB aligned, 4 KiB unaligned, 3-D 1000 x 2 x 2 unaligned, 1 KiB aligned), seeds 1 and
  2, both configurations: 16 runs, no mismatch, no assertion. In every run each
  descriptor's first read command came before the previous descriptor's last write.
  Chiplet-io, seed 1, descriptors 1 to 14 (the steady part): 4 KiB aligned 1.00 write beats
  per cycle, unaligned 0.985, 3-D 0.94, 1 KiB 0.90; the first read of a descriptor came on
  average 70, 63, 47 and 40 cycles before the previous one's last write. The same bench on
  the design before the next entry: 0.77, 0.73, 0.67 and 0.60, and 64, 66, 39 and 23 cycles
  from a descriptor's last read command to the next one's first (with the next entry: 8, 4,
  4 and 15, bounded by the bench's copy-pool count). In link-bringup the bench gave 0.33 to
  0.34 in both designs: four copy-pool slots of 4 beats cover 16 beats of a 40-cycle latency,
  so the pool, not the sequencer, bounds one channel there. These are figures of this
  bench's models, not of the engine.
- The earlier random bench of ``ut_xfer_seq`` (MM2S, S2MM and MM2MM channels, random
  offers with early codes, withdrawn offers, random ``accept``, completion room, grants and
  pops; read commands against an independent walk; ready per direction checked against
  the next-entry flag and the S2MM rule), both configurations, seeds 1 to 3, three
  direction mixes: 18 runs, no mismatch, no assertion, nothing left at the end.
- Not run on that revision: the stand-alone bench of ``ut_seq_wr_agen`` with cuts and
  drains and the planted faults (below, run on the design before the next entry); no
  bench drove cuts, drains or ring resets with a descriptor in the next entry (whether a
  top-level test did was not measured); no synthesis (the figures of :doc:`../synthesis`
  predate the copy path).

Earlier revisions (the RTL before the next entry, from ``cf090ee``, the write-side address
generator; not repeated):

- Verilator ``--lint-only -Wall`` and slang on the whole design in both configurations with
  the sequencer's new ports tied off at the top level, and on ``ut_xfer_seq`` alone: no
  warning in the sequencer's files.
- A stand-alone bench of ``ut_seq_wr_agen`` with its checker bound (outside the
  repository), in both configurations, seeds 1 to 8: random descriptors (1-D of 1 byte to
  more than two pages, 3-D with negative and page-sized strides, keyhole, unaligned starts,
  starts just before a 4 KB boundary, tiny 3-D blocks), random pops (every cycle down to
  8 %), cuts of the head descriptor, of the newest descriptor and of tags naming nothing,
  drains of 1 to 4 cycles, the four burst limits. Every shown plan was compared with the
  next plan of an independent model of the destination walk, with ``seq_wr_desc``, busy and
  context free compared each cycle. Measured there: first plan 3 cycles after the load; one
  channel with descriptors posted ahead and a pop of every shown plan, one plan every two
  cycles with no longer gap across descriptor boundaries; all channels busy, 397 plans in
  400 cycles. Fourteen faults planted one at a time in a copy of the module (cut ignored in
  stage 2 or in the queue or at the pick, tag uniqueness term removed, re-pick of a channel
  in stage 1, tag not flipping, last-plane term removed, keyhole address not masked, stride
  not sign-extended, queue room ignored, early free removed, drain not clearing the queue,
  ring reset not returning the tag, burst limit ignored) were all caught (the stride fault
  only in chiplet-io, where ADDR_W is above the stride width).
- A stand-alone bench of ``ut_xfer_seq`` with both checkers bound (outside the repository),
  both configurations: MM2S, S2MM and MM2MM channels, random offers with and without early
  codes, random completion room, random pops; ready per direction, completion entries,
  pending only for MM2S, plans only for S2MM descriptors without an early code, and
  ``seq_wr_desc`` against the bytes accepted and popped.
- The top-level MM2S tests (the 62 runs whose names contain ``mm2s``, both configurations)
  with the sequencer's new ports tied off at the top level: 62 passed.
- Not run on those revisions: the top-level S2MM tests (the write side was not integrated at
  the top level then); synthesis of the write side.

MM2MM acceptance and copy bursts on a design before the next entry (recorded with
``74ab58a``; that design was not committed): Verilator
``--lint-only -Wall`` and slang on ``ut_xfer_seq`` alone with its submodules, both
configurations, without and with both checkers bound: no warning (with the checkers bound,
Verilator's SYNCASYNCNET on ``rst_n``, which only appears when the unit is the top and which
the unit had before, was turned off). Verible format check of the changed files. A stand-alone
bench of ``ut_xfer_seq`` with both checkers bound (outside the repository), both
configurations, seeds 1 and 2, three direction mixes (MM2S, S2MM and MM2MM channels; all
MM2MM; random): random offers (1-D to 3-D, rows of 1 byte to about 9 KB, signed strides,
keyhole sides, starts just before a 4 KB boundary, INTERNAL early codes on S2MM and MM2MM
offers), withdrawn offers, random ``accept`` and completion room, a scheduler stub granting a
random pending channel that is neither in its grant register nor busy, random plan pops,
20,000 cycles of offers then 20,000 to finish. Every read command was compared with an
independent walk of the accepted source block (address of the next byte from the strides,
bytes within the row, FIXED and the word address for a keyhole, ``copy``, ``lat``,
``pkt_first`` from a packet-open flag kept by the bench, ``desc_last`` on the byte that
completes the block, ``pkt_last`` with ``desc_last`` for every copy descriptor and for an EOP
one otherwise, no null burst); at the end no descriptor was left, ``seq_ctl_busy`` and
``seq_wr_desc`` were zero. 12 runs, no mismatch and no assertion (for example chiplet-io seed
1, all MM2MM: 583 descriptors, 18,457 copy bursts, 9,616 plans popped). Acceptance to the
first copy command was 2 cycles when the stub granted at once (the budget of "Read pipeline
and latency"). Five faults planted one at a time in copies (the copy descriptor's packet end
taken from EOP only, ready without the write-context term, the write context not loaded for
MM2MM, the copy flag held at 0, an early-coded MM2MM descriptor loading the read context) were
each caught by the checkers (``a_copy_pkt_last``; ``a_load_free`` of the write-side checker;
``a_load_mm2mm`` twice; ``a_copy_dir``). The top-level MM2MM tests were not run on that
design (the copy path was not wired at the top level then); they ran on the committed design
(above).

Not in this release
-------------------

- The source side of an S2MM descriptor and the destination side of an MM2S descriptor are
  not used.
- One next entry per channel: an MM2MM channel's next descriptor is accepted only once the
  previous one's reads are all issued and it has loaded the write context; a write side
  holds at most two tagged descriptors (1-bit tag), so a series of descriptors of one plan
  each can still wait for ``q_prev`` at the context load.
