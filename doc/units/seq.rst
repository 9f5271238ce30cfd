Transfer sequencer (seq)
========================

Function
--------

``ut_xfer_seq`` accepts descriptors from the fetcher, writes one completion transfer entry
per accepted descriptor and keeps, per channel, one read context (MM2S) and one write
context (S2MM). The read-side address generator turns each scheduler grant into at most one
read burst command for the read engine; the write-side address generator turns each write
context into write burst plans, queued per channel for the write engine (:doc:`wr`). Both
walk the 3-D block of a descriptor (rows, planes, signed strides) on their side (the source
for reads, the destination for writes) and split it at 4 KB boundaries, at burst-limit
boundaries and at row ends; a keyhole side gives FIXED bursts at its word address. The read
side also issues the null burst that closes an open packet when an early-coded EOP
descriptor arrives.

====================  =====================================================================
Module                Content
====================  =====================================================================
ut_xfer_seq           acceptance, completion entry register, pending, busy and idle vectors
ut_seq_rd_agen        per-channel read contexts, stage 1 (burst length), stage 2 (command,
                      context update), packet-open flags
ut_seq_wr_agen        per-channel write contexts and plan queues, round-robin pick, stage 1
                      (plan length), stage 2 (queue push, context update)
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
``wr_seq_cut`` / ``wr_seq_cut_tag``. Outputs: ``seq_fetch_ready``, ``seq_cpl_xfer_valid`` /
``seq_cpl_xfer``, ``seq_sched_pending``, ``seq_sched_busy``, ``seq_rd_valid`` /
``seq_rd_cmd``, ``seq_pack_idle``, ``seq_wr_plan_valid`` / ``seq_wr_plan``,
``seq_wr_desc``, ``seq_ctl_busy``.

Acceptance
----------

``seq_fetch_ready[c]`` = ``accept``, ``cpl_seq_room[c]`` and the context of the channel's
direction free: the read context for ``dir == DIR_MM2S``, the write context for
``dir == DIR_S2MM`` (see "Write context free" below). It stays low for MM2MM. It is a
function of flops only and does not depend on ``fetch_seq_valid``. A descriptor is accepted
in a cycle with ``fetch_seq_valid`` and ``seq_fetch_ready[fetch_seq_desc.chan]``. The
acceptance terms are evaluated per channel (decoded channel number AND that channel's own
flags), so no channel multiplexer lies on the path to the scheduler.

- Every accepted descriptor loads the completion entry register: ``seq_cpl_xfer`` (channel,
  index, phase, user tag, EOP, IRQ, early code, and ``bytes`` = ``desc_t.bytes``, or 0 for
  an early code), visible in the next cycle with ``seq_cpl_xfer_valid``.
- An MM2S descriptor without an early code loads the channel's read context in the same
  edge; an S2MM descriptor without an early code loads the channel's write context.
- An early-coded descriptor loads no context, except an MM2S EOP one that arrives while the
  channel's packet is open (a burst was issued since the last ``pkt_last``): it loads a
  read context that only carries a null burst. An early-coded S2MM descriptor gives no plan;
  its completion entry carries the code (the write engine never sees it).
- An S2MM descriptor never raises ``seq_sched_pending`` (it needs no read burst).

Read context (per channel, flops)
---------------------------------

==================  ===========================================================================
Field               Meaning
==================  ===========================================================================
valid               the context holds work (reset)
null burst          only a null burst is due
fixed               keyhole source: FIXED bursts, strides ignored
eop                 the descriptor ends a packet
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
burst.

Read pipeline and latency
-------------------------

Cycle G is the cycle in which ``sched_seq_grant`` is visible.

=======  ===================================================================================
Cycle    Work
=======  ===================================================================================
G        Stage 1: the granted channel's context is read (multiplexer on the grant's channel
         number). INCR: bytes to the next 4 KB boundary (4096 - addr[11:0]), bytes to the
         next burst-limit boundary (limit - (addr mod limit), so bursts after the head are
         aligned), bytes left in the row; the three compares run in parallel, then a 3:1
         select gives the minimum. FIXED: the minimum of the limit and the bytes left in the
         descriptor, at the word address. Flags: ``desc_last`` when the burst ends the row
         in the last row of the last plane, ``pkt_last`` for such a burst of an EOP
         descriptor, ``pkt_first = !pkt_open``, ``lat = lat_class``, ``attr``. Beside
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
:doc:`../interfaces`).

The burst limit is 2**min(``max_rd_burst_log2``, log2 BURST_BEATS) beats of DATA_BYTES; it
is registered once (bytes and mask) and used by stage 1, so a change applies to bursts
computed two cycles later and later. The burst limit divides 4 KB (checked at elaboration),
so the 4 KB term never gives a shorter INCR burst than the burst-limit term; it is kept as the
rule is stated.

Each stage holds at most one 48-bit add or a 48-bit compare against a 13-bit value, after
the 16-to-1 context multiplexer in stage 1. Synthesized for chiplet-io with the
OpenROAD-flow-scripts synthesis step on asap7 and timed at the slow corner before placement
(no wire load, inputs at the clock edge), the longest path was 0.89 ns (stage 2 into the
context), the longest into the stage-1 registers 0.82 ns, the longest from the fetcher's offer
into a context 0.76 ns and from the offer to ``seq_sched_pending`` 0.42 ns, against the
2.0 ns period. These figures are from before the row and plane adds moved into stage 1 (which
shortens stage 2 and adds one add after the multiplexer in stage 1); they were not measured
again for this page.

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

``bytes = 0``, ``pkt_last = 1``, ``desc_last = 0``, ``pkt_first = 0``, ``fixed = 0``; the
address field is the descriptor's source address and carries no meaning. It is granted and
counted like any burst.

Write context (per channel, flops)
----------------------------------

``ut_seq_wr_agen`` keeps one write context per channel, loaded by an accepted S2MM
descriptor without an early code. The walk is the read side's, on the destination fields.

==================  ===========================================================================
Field               Meaning
==================  ===========================================================================
valid               the context holds a descriptor with plans still to compute (reset)
tag                 the tag of the channel's last loaded descriptor; flips at each load, so
                    the first descriptor after reset has tag 0; a drain does not change it,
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
   ``agen_acc_ctx_free[c]`` (into ``seq_fetch_ready``, from flops) = (context not valid,
   or its last plan is in stage 2) and the plan queue holds no plan of a descriptor older than the
   context's last loaded one. The first term lets a descriptor posted ahead load in the
   edge in which the previous context's last plan leaves stage 2, while the earlier plans
   still wait in the queue. The second term keeps tags unique: the new descriptor takes the
   tag of the descriptor before the previous one, so it waits until no plan of that one is
   queued; the context and the queue then never hold two descriptors with one tag, and a cut
   names exactly one descriptor. With ``WPLAN_DEPTH`` = 2 the second term holds a load back
   only when the queue still has the last plan of the descriptor before the previous one,
   that is, after descriptors of one plan each.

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
  descriptor is offered as soon as the write context is free (it loads in the cycle of the
  previous last plan's stage 2). A writer needs one plan per burst (BURST_BEATS beats at
  one beat per cycle), so this rate and the queue of ``WPLAN_DEPTH`` = 2 keep the next
  plan shown while the current burst fills; the room is counted from flops, so a pop
  frees its entry for a pick in the next cycle.
- Several channels: one plan per cycle overall.

Plan queue and writer handshake
-------------------------------

Per channel ``WPLAN_DEPTH`` entries in flops, entry 0 the head, valid bits in order
(thermometer). ``seq_wr_plan_valid[c]`` / ``seq_wr_plan[c]`` come from entry 0 (flops and
the configuration). ``wr_seq_plan_pop[c]`` removes the head in this cycle; the entries that
stay move down and the plan of stage 2 goes behind them, so after a pop in cycle X the next
plan is shown in X+1 if it was queued. There is no ready on the plans: the room is counted
at the pick. ``seq_wr_desc[c]`` = context valid or queue not empty (flops); a plan in stage 1
belongs to a valid context, so it is covered.

Cut
---

``wr_seq_cut[c]`` with ``wr_seq_cut_tag[c]`` (registered pulse, visible in cycle X): at the
edge that ends X the queue entries of ``c`` with that tag are dropped (a compare on each of
the ``WPLAN_DEPTH`` entries), a plan of ``c`` with that tag in stage 2 does not enter the
queue, and the context is freed if its tag is the cut's; the pick of cycle X skips the
channel when the cut names the context's tag. From X+1 no plan of that descriptor is shown,
computed or queued, and the context, if it held it, is free. A cut whose tag names nothing
of the channel changes nothing. The writer does not pop ``c`` in cycle X (checked); if it
did, the head would leave as a pop and the cut would drop the entries of its tag.

Error handling
--------------

The sequencer makes no bus accesses for early-coded descriptors; their entry carries the code
with 0 bytes. An early-coded S2MM descriptor (zero length, destination extent beyond the
address space, format) loads no write context and gives no plan. Read and write errors are
not seen here.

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
- Write side, drain: while ``drain`` is high the channel's write context and plan queue are
  cleared at every edge, a plan of the channel in stage 2 does not enter the queue and the
  channel is not picked; from the cycle after the first drain cycle ``seq_wr_plan_valid[c]``
  and ``seq_wr_desc[c]`` are low. The tag register keeps its value through a drain;
  ``ring_reset`` (the end of an abort, the channel idle) returns it to its reset value, so
  the first descriptor after an abort has tag 0 as after reset. Halt: nothing is accepted;
  the writer ends or cuts the accepted descriptors (:doc:`wr`), the plans of a descriptor
  the writer has not cut stay shown.

Busy and idle
-------------

``seq_ctl_busy[c]`` = read context valid, or the read stage 1 holds ``c``, or the
completion entry register holds ``c``, or the write context is valid, or the write stage 1
holds ``c``, or the plan queue of ``c`` is not empty. ``seq_pack_idle[c]`` = no read
context and the read stage 1 does not hold ``c``. ``seq_sched_busy[c]`` = the read stage 1
holds ``c``. All are functions of flops.

State and storage
-----------------

No RAM. Per channel: valid and packet-open flags (reset) and the context fields above
(datapath flops with load enables, no reset). Stage-1 registers: a valid flag (reset) and the
burst with the stage-2 operands (enable). Completion entry register: valid (reset) and the
entry (enable). Burst-limit register (reset). In the synthesis above ``ut_xfer_seq`` of
chiplet-io had 5,941 flops (39,453 cells), most of them the sixteen contexts and their
multiplexers; that synthesis predates the write side.

Write side (``ut_seq_wr_agen``), no RAM. Per channel: valid and tag flags (reset), the write
context fields above (datapath flops with load enables, no reset: 337 bits in chiplet-io),
``WPLAN_DEPTH`` queue valid bits (reset) and entries (61 bits each in chiplet-io: address,
bytes, fixed, desc_last, tag; enables). Stage-1 registers: a valid flag (reset) and the plan
with the stage-2 operands (enable). The arbiter's pointer and the write burst-limit
register (reset). Counted from the RTL for chiplet-io: about 7,800 flops (the write side has
not been synthesized).

Assertions
----------

``ut_xfer_seq_chk``: ready exactly when ``accept``, room and the context of the channel's
direction is free (read context for MM2S, write context for S2MM, never MM2MM); an MM2S
descriptor without an early code loads the read context and not the write one; an S2MM
descriptor never loads the read context and loads the write context exactly when it has no
early code; no context load without an acceptance of that direction; pending only with a
read context or an MM2S load; one completion entry per acceptance, in the next cycle, with
the descriptor's channel, code and bytes; the pending bypass (MM2S); stage-1 status
one-hot; no command without the grant of its channel in the previous cycle; no INCR burst
across 4 KB; bytes within the burst limit (computed from the configuration two cycles
earlier) and beats within the limit; bytes 0 only for a null burst; FIXED exactly for the
bursts of keyhole descriptors (the keyhole flag of each channel's accepted MM2S descriptor
is tracked in the checker) and only at a word address.

``ut_seq_wr_agen_chk``: shown plans have 1 to BURST_BYTES bytes, no INCR plan crosses
4 KB, FIXED plans are at a word address, a queue shows only its own channel; a pop only of a
shown plan and never in a cut cycle; queue valid bits in order and no push into a full
queue (at most ``WPLAN_DEPTH`` plans); at most one load per cycle, only into a free context.
Each plan entering a queue is checked against a walk of the loaded descriptor kept in the
checker (row and plane bases computed with multiplies from DST_ADDR and the strides,
contiguous addresses inside a row, bytes within the row and within the write burst limit
configured two cycles earlier, beats within the limit, FIXED exactly for keyhole
descriptors, the tag of the channel's current descriptor, ``desc_last`` exactly on the plan
that completes X_LEN x Y_COUNT x Z_COUNT bytes, so once per descriptor that is not cut);
a load only after the previous descriptor ended, was cut or drained; after a cut no plan of
that tag is shown or queued until a descriptor with that tag loads again; after a drain
nothing is shown.

What was run
------------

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
- Not run: the top-level S2MM tests (the write side is not yet integrated at the top level);
  synthesis of the write side.

Not in this release
-------------------

- MM2MM: ``seq_fetch_ready`` stays low for MM2MM channels. An MM2MM descriptor will load
  both contexts (the read side for the copy packer, the write side for the copy writer).
- The source side of an S2MM descriptor and the destination side of an MM2S descriptor are
  not used.
