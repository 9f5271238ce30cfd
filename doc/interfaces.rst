Unit interfaces
===============

This section is the contract between the units of ``ut_dma_top``. Types and widths are those
of ``ut_pkg``; signal names follow ``source_destination_meaning``. "Registered" means the
signal comes straight from a flop of the sending unit; "from flops" means it is a function of
the sending unit's flops only (no combinational path from the receiving unit). Cycle numbers
count the cycles in which a register value is visible.

Configuration and control
-------------------------

``regs_all_cfg``, ``regs_all_glb``
   Registered. QoS fields and the direction are shadows, loaded while the channel is
   STOPPED; the other fields follow software writes.

``regs_fetch_db_valid``, ``regs_fetch_db``
   Registered one-cycle pulse: the core-domain write strobe of a DOORBELL write, with the
   cumulative producer count (``PIDX_W`` bits, modulo ``2**PIDX_W``). The doorbell latency
   budget starts in the cycle this pulse is visible.

``regs_ctl_req[c]``
   ``run`` is the level of CTRL.RUN; ``run_set``, ``drain_set`` and ``abort_set`` are
   registered one-cycle pulses of the corresponding CTRL writes.

``ctl_all_cmd[c]``
   Registered. ``accept`` is high only in RUNNING; ``halt`` in HALTING and ERROR; ``drain``
   in DRAINING and ABORTING; ``ring_reset`` is a one-cycle pulse at the end of an abort,
   after which the channel is STOPPED. On ``ring_reset`` the fetcher clears the channel's
   fetch and producer counts, expected phase, prefetch store and timers, and the completion
   writer clears its completion count and coalescing state.

``*_ctl_busy[c]``
   From flops. A unit's busy bit of channel ``c`` is high while any of its registers, queues
   or held state belongs to ``c``, including an outgoing handoff register until the next
   unit has taken it. The receiving unit's bit rises in the cycle it takes the item, so work
   in transit between two units is never unseen. The controller reports STOPPED only when
   all bits of the channel are clear.

``fetch_all_err_valid``, ``cpl_all_err_valid``
   Registered one-cycle pulses with ``err_event_t``: a descriptor read error (fetcher) or a
   record with a code other than ERR_OK (completion writer). They feed the error log of the
   register bank and the error-halt of the controller.

Fetcher to sequencer
--------------------

``fetch_seq_valid``, ``fetch_seq_desc``
   From flops of the fetcher (its output register, or the bypass from the descriptor's
   assembly context when the channel's prefetch store is empty, :doc:`units/fetch`). A descriptor is accepted
   in a cycle in which ``fetch_seq_valid`` and ``seq_fetch_ready[fetch_seq_desc.chan]`` are
   both high. The fetcher may withdraw an offer that was not accepted.

``seq_fetch_ready[c]``
   From flops (sequencer context, ``ctl_all_cmd`` and ``cpl_seq_room``): channel ``c`` has a
   free context, ``accept`` is high and its transfer queue has room. It does not depend on
   ``fetch_seq_valid``, so the fetcher uses it to choose what to offer.

Order and holding rules of the fetcher: descriptors of one channel are offered in ring
order. For an MM2S channel a descriptor is offered only when the EOP descriptor of its chain
is in the prefetch store, or when the chain is broken (CHAIN_TIMEOUT, CHAIN_LENGTH), in which
case every descriptor of the broken chain up to and including its EOP descriptor is offered
with that code. ``desc_t.err`` carries the first failing early check in this order:
DESC_FORMAT, INTERNAL (zero count), RD_DECODE (source extent), WR_DECODE (destination
extent); a descriptor with an early code gets no bus access. ``desc_t.bytes`` is
X_LEN x Y_COUNT x Z_COUNT.

Fill fields: ``desc_t.fill`` is 1 for OPCODE 1 (FILL), ``fill_mode`` is FILL_MODE and
``fill_pattern`` is FILL_PATTERN (word 3, bits 63:0); all three are 0 for a move
descriptor. For a FILL descriptor ``desc_t.err`` is DESC_FORMAT (also for FILL_MODE 3 and
for a channel whose direction is not MM2MM), INTERNAL or WR_DECODE (destination extent),
first in that order; the source extent is not checked, so a fill never carries RD_DECODE.

Sequencer, scheduler, completion entries
----------------------------------------

``seq_cpl_xfer_valid``, ``seq_cpl_xfer``
   Registered: one entry per accepted descriptor, visible the cycle after acceptance.
   ``bytes`` is ``desc_t.bytes``, or 0 when ``early_err`` is not ERR_OK.

``cpl_seq_room[c]``
   Registered: channel ``c``'s transfer queue can take one more entry, counting an entry
   that is in ``seq_cpl_xfer`` in this cycle. It is computed a cycle ahead from the
   previous cycle's occupancy and acceptance: the completion writer also receives
   ``fetch_seq_valid``, the offered channel and ``seq_fetch_ready``.

``sched_seq_grant``
   Registered. Stage 1 of the sequencer computes the granted channel's next burst in the
   cycle the grant is visible (cycle G); stage 2 works from the stage-1 registers in cycle
   G+1: it updates the context (visible in G+2) and drives ``seq_rd_cmd``.

``seq_sched_pending[c]``
   Channel ``c`` has a burst to issue: its context holds a descriptor with bytes left, or
   a null burst (below) is due, or a descriptor of ``c`` that needs bursts is being accepted
   in this cycle (the bypass of the latency budget).

``seq_sched_busy[c]``
   Channel ``c`` is in the stage-1 registers. The scheduler masks a channel that is in its
   grant register or busy here, so a re-granted channel never reads a stale context.

``seq_rd_valid``, ``seq_rd_cmd``
   From the stage-1 registers (cycle G+1). No ready: the scheduler has counted room in the
   read engine and the landing buffer. The read engine allocates the landing slot in this
   same cycle and loads its AR register, which is visible in G+2.

A null burst (``rd_cmd_t.bytes = 0``, ``desc_last = 0``, ``pkt_last = 1``) is issued when an
MM2S descriptor with EOP and an early code arrives while the channel's packet is open (a
burst was issued since the last ``pkt_last``). It takes a slot, causes no AR and is ready at
once, so the packer closes the packet. ``pkt_first`` marks the first burst issued after the
previous ``pkt_last`` of the channel.

Scheduler inputs
----------------

``lbuf_sched_slots``, ``lbuf_sched_held``, ``rd_sched_room``
   Registered; they include every allocation up to the previous cycle. The scheduler
   subtracts the grants in its grant register and in the sequencer's stage 1 (allocation in
   progress), so it never grants more bursts than there are slots or read-engine entries.
   ``free_bulk`` is what a bulk burst may take (free slots less the latency reserve not held
   by latency-class bursts); ``free_lat`` is the free part of that latency reserve. A bulk
   burst may take one of the last HEAD_RESERVE bulk slots only if ``lbuf_sched_head`` marks
   its channel. A latency-class burst takes a reserve slot (``free_lat`` less grants in
   flight above HEAD_RESERVE, or above 0 when ``lbuf_sched_lat_head`` marks its channel),
   or else a bulk slot only while more than HEAD_RESERVE bulk slots remain: it never takes
   the last bulk slots, since the packer turns to the latency order only at a packet
   boundary and the bulk head packet must be able to finish. The pool rules of the copy
   path (below) refine these rules.

``rd_sched_held[c]``
   Registered with ``rd_sched_room`` (from the same counts, so an allocation or a return
   shows in both in the same cycle): channel ``c`` holds at least one read-engine entry, a
   command queued that is not cancelled or a burst outstanding (AR taken, RLAST not yet
   received). A cancelled command still queued keeps its room but is held by no channel; a
   null burst holds nothing. For verification only: the scheduler does not read it. While
   at least one channel is in the latency class, a bulk burst leaves the read-engine
   reserve (``RD_LAT_RESERVE`` = 1 entry) whatever the latency class holds,
   ``rd_sched_room`` less the grants in flight above 1; a latency-class burst needs only
   above 0.

``lbuf_sched_head[c]``
   From flops, at most one bit set: the next burst of channel ``c`` belongs to the packet at
   the head of the egress packet order (the head entry is ``c``'s only entry in the order and
   ``c`` is in the middle of issuing it). Zero when the order is empty.

``lbuf_sched_lat_head[c]``
   From flops, at most one bit set: as ``lbuf_sched_head`` for the egress latency order (its
   head entry is ``c``'s only entry in that order and ``c`` is between the ``pkt_first`` and
   ``pkt_last`` allocations of that packet); while the latency order is empty, the channel of
   the last push into it, unless that channel has since pushed into another order or
   drained (its next packet becomes the order's head at its first allocation). Never a mark
   of a copy descriptor. Only a marked channel's latency-class burst may take one of the
   reserve's last HEAD_RESERVE slots.

Read engine and landing buffer
------------------------------

``rd_lbuf_alloc_valid``, ``rd_lbuf_alloc``, ``lbuf_rd_alloc_slot``
   ``rd_lbuf_alloc_valid`` is ``seq_rd_valid`` of the same cycle, with the slot metadata
   derived from the command. ``lbuf_rd_alloc_slot`` is the free-list head (from flops); the
   landing buffer links that slot at the tail of the channel's list in that cycle.

``rd_lbuf_land_valid``, ``rd_lbuf_land``
   Registered R beat, one cycle after the R handshake. Each channel's bursts return in issue
   order (ARID = channel) and the landing buffer writes each beat at its channel's landing
   slot and beat counter. Null bursts are never landing slots. The landing buffer keeps,
   per slot, the first response other than OKAY as ``slot_meta_t.err`` (DECERR:
   RD_DECODE; SLVERR or EXOKAY: RD_SLAVE) and the index of that beat in the burst, 0 to
   beats - 1, as ``slot_meta_t.err_beat`` (0 while ``err`` is ERR_OK); the read engine
   allocates with both zero.

Landing buffer to egress packer
-------------------------------

``lbuf_pack_pkt``, ``lbuf_pack_lat_pkt``
   Registered heads of the bulk and the latency-class egress packet orders: one entry per
   packet, pushed when its ``pkt_first`` burst is allocated. ``pack_lbuf_pkt_pop`` and
   ``pack_lbuf_lat_pkt_pop`` remove the head entry. The head of a draining channel, and a
   drained channel's dead entries, are not shown (valid low, a function of flops) and are
   popped by the landing buffer itself; the packer pops the head of its current packet,
   also in the first cycle of that channel's drain. It pops the entry as soon as the
   packet's ``pkt_last`` slot is in its head register (or when it drops or closes the
   packet), before the packet's last beat is read, and may name the next packet's channel
   in ``pack_lbuf_chan`` in the cycle the current packet ends. The head reserve of a packet
   ends at its ``pkt_last`` allocation, so the early pop changes no slot rule.

``pack_lbuf_chan``, ``lbuf_pack_head``
   ``lbuf_pack_head`` is a register: the head slot of the channel that ``pack_lbuf_chan``
   named in the previous cycle (the packer names its next cycle's channel), its presence,
   readiness and metadata, with every event of that cycle. After a pop in cycle X the head
   shown in X+1 is the next slot. ``meta.err`` and ``meta.err_beat`` of a ready slot are
   final (every beat has landed). ``wbeats``: for every slot but a bulk copy slot the
   number of its leading beats written in the array, else 0 (cut-through, copy path below).

``pack_lbuf_rd_valid``, ``pack_lbuf_rd``, ``lbuf_pack_rdata_valid``, ``lbuf_pack_rdata``
   One beat read per cycle, beat ``b`` of the head slot only when the slot is ready or
   ``b < wbeats`` (a latency-class slot is read as its beats land, a bulk egress slot only
   in the egress packer's read stream: a read of the packet in the cycle before); the data
   returns ``LBUF_RD_LAT`` cycles later, in request order. A consumer read never waits. The egress
   packer has no read enable (``ut_pack``'s ``lbuf_pack_rd_en`` is tied high there).

``pack_lbuf_pop_valid``, ``pack_lbuf_pop_chan``
   Frees the head slot of the channel. It may come in the same cycle as the last beat read
   of that slot; that read still returns the old data. While ``drain`` is high for a
   channel the landing buffer ignores its pops and frees its slots itself: ready slots at
   once, slots still landing when their last beat arrives.

Packer to egress port to completion writer
------------------------------------------

``pack_egr_valid``, ``pack_egr_beat``, ``egr_pack_ready``
   Valid/ready; ``egr_pack_ready`` is a function of flops (and of ``ctl_all_cmd``).
   ``count`` is the number of valid bytes, lanes 0 to count-1; it is DATA_BYTES on every
   beat but the packet's last. ``desc_ends`` is the number of descriptors of ``chan`` whose
   last byte is in the beat and ``desc_errs`` their codes (the first failing read beat's code
   of each), oldest first. ``err`` and ``err_lane``: the code of the descriptor of the beat's
   last byte, up to that byte (the code of its first failing read beat, from that beat's
   bytes on), and the lowest lane of that descriptor's bytes in the beat that carries it
   (0 with ERR_OK); the egress port uses neither, the copy writer both (below).

``egr_cpl_rsp_valid``, ``egr_cpl_rsp``
   Registered one-cycle pulse, the cycle after the sink accepted a beat with
   ``desc_ends > 0``. No ready: every response matches the oldest entries of the channel
   that wait for one, so the response queue cannot overflow.

Descriptor port
---------------

The fetcher owns AR and R (ARID = channel), the completion writer owns AW, W and B. Every
AXI output comes from flops. RREADY of both manager ports is high whenever the receiving
side has reserved room, which the engines guarantee before they issue a burst.

Write side
----------

Sequencer to write engine (write burst plans):

``seq_wr_plan_valid[c]``, ``seq_wr_plan[c]``
   From flops: the head of channel ``c``'s plan queue (``WPLAN_DEPTH`` entries per channel),
   ``wr_cmd_t``. Plans of a channel are in destination-walk order; ``desc_last`` marks the
   last plan of a descriptor; ``tag`` is the descriptor's tag, which flips at each
   descriptor the channel's write context loads.

``wr_seq_plan_pop[c]``
   Pops the head of ``c``'s queue in this cycle (only while it is shown); the next plan is
   shown in the next cycle at the earliest. A vector, so that two writers can pop plans of
   different channels in one cycle.

``wr_seq_cut[c]``, ``wr_seq_cut_tag[c]``
   Registered one-cycle pulse: the descriptor of ``c`` with that tag has ended before its
   last plan (its ingress packet ended, or a halt ended it without bytes). The writer does
   not pop ``c`` in the cycle the pulse is visible; from the next cycle the sequencer shows
   no plan of that descriptor and its write context, if it held it, is free.

``seq_wr_desc[c]``
   From flops: the sequencer holds an accepted descriptor of ``c`` for the write side (the
   write context is valid, the next entry is full or the plan queue is not empty).

Ingress port to write engine:

``ingr_wr_valid``, ``ingr_wr_beat``, ``wr_ingr_ready``
   Valid/ready, one ``in_beat_t`` per cycle. ``wr_ingr_ready`` is a function of the write
   engine's flops and of ``ingr_wr_beat.chan`` from the ingress port's flops; it does not
   depend on ``ingr_wr_valid``. A beat offered may be withdrawn when its channel's
   ``drain`` rises (the ingress port then discards it) or when ``wr_ingr_desc`` of its
   channel falls (a halt before the packet's first beat is taken: the beat then waits).

``wr_ingr_desc[c]``
   From flops: a beat of ``c`` offered now will be taken once the write engine has room
   (the channel has a descriptor for it, see :doc:`units/wr`). The ingress port decides
   from it whether a beat waits or, in drop mode, is dropped.

Write engine to completion writer: ``wr_cpl_rsp_valid``, ``wr_cpl_rsp`` (``wr_rsp_t``),
registered one-cycle pulse in the cycle after the B handshake of the descriptor's last
burst (or after its null slot reached the head of the channel's B order); no ready.

Ingress port to register bank: ``ingr_regs_drop[c]`` one-cycle pulse per beat dropped in
drop mode; ``ingr_regs_route_err`` one-cycle pulse per packet discarded because its TDEST
named no channel or a channel that is not S2MM (GERR.IN_ROUTE).

Busy: ``wr_ctl_busy[c]`` (write engine) and ``ingr_ctl_busy[c]`` (ingress port) as every
unit's (configuration and control, above).

Copy path (MM2MM)
-----------------

Sequencer. A descriptor of an MM2MM channel is accepted when the channel's read context is
free and the write side's next entry is empty (and its transfer queue has room). It loads
the read context from the source fields and, from the destination fields, the write context
at once or the next entry, which loads the write context, in descriptor order, in the edge
that frees it; a descriptor's tag is given at that load (:doc:`units/seq`). So a copy's
reads start while the previous copy's writes are pending.
A descriptor with an early code loads neither and takes no burst, slot or plan. Read
bursts of an MM2MM channel carry ``rd_cmd_t.copy = 1``; every copy descriptor is its own
packet: its first burst has ``pkt_first``, its last burst ``pkt_last`` and ``desc_last``.
No null burst is ever issued for a copy channel. Write plans are made as for S2MM, from the
destination address, strides and ``dst_keyhole``; source and destination have the same
``x_len``, ``y_count`` and ``z_count``, so the packed bytes of a descriptor are exactly the
bytes of its plans.

Landing-slot pools (scheduler inputs). The slots form three pools by count (not by slot
index): the latency reserve (``LAT_SLOTS``), the copy pool (``LBUF_CP_SLOTS``) and the
egress pool (the rest, ``LBUF_EG_SLOTS``). At allocation the landing buffer charges the slot
to a pool, from the free counts at the start of the cycle and the head marks it shows the
scheduler: a latency-class burst to the latency reserve while the reserve has more than
HEAD_RESERVE free slots, or one for a channel marked by ``lbuf_sched_lat_head`` (or when its
consumer's pools are full), otherwise as a bulk burst; a copy burst to the copy pool; an
egress burst to the egress pool while it has more than HEAD_RESERVE free slots, or one for
the channel marked by ``lbuf_sched_head`` (or when no copy-pool slot may be lent), otherwise to the
copy pool (lent, below). The charge is kept with the slot and returned when it is freed.
``lbuf_sched_slots`` gives each pool's free count (``free_lat``, ``free_bulk`` for the egress
pool, ``free_copy``) and ``free_lend``, the copy-pool slots egress bursts may still borrow
(at most ``LBUF_LEND_SLOTS = LBUF_CP_SLOTS - (HEAD_RESERVE + 1)`` lent at once), registered,
each capped by the room of the packet orders a grant on it pushes into (the order-room rule
of :doc:`units/lbuf`; ``free_lend`` by the egress orders'). The scheduler grants a burst of channel ``c``
only when, with ``n`` the grants in flight (all of them, of every kind):

- latency-class burst: ``free_lat - n > HEAD_RESERVE``, or ``free_lat - n > 0`` when
  ``lbuf_sched_lat_head[c]`` (egress channels only), or else the rule of its consumer's
  pool;
- egress pool: ``free_bulk - n > HEAD_RESERVE``, or ``free_bulk - n > 0`` when
  ``lbuf_sched_head[c]``; while no channel is MM2MM also ``free_lend - n > 0``, marked or
  not (lent copy-pool slots);
- copy pool: ``free_copy - n > HEAD_RESERVE``, or ``free_copy - n > 0`` when
  ``lbuf_sched_cp_head[c]``.

Lending: while no channel's ``regs_all_cfg[c].dir`` is MM2MM, egress bursts may hold the
egress pool and ``LBUF_LEND_SLOTS`` copy-pool slots (chiplet-io: 20 and 8 of 10). Only the
egress pool's last ``HEAD_RESERVE`` slots stay for the head of the egress order: an egress
burst without ``lbuf_sched_head`` is charged to the copy pool (lent) when the egress pool has
no more than ``HEAD_RESERVE`` free (the charge above). When a channel becomes MM2MM lending
stops; the slots still borrowed return to the copy pool as the egress consumer frees them,
and the copy pool's ``HEAD_RESERVE + 1`` slots that are never lent let the new copy channel
start at once, however long a stalled egress sink holds the borrowed ones; the egress head
still finds the egress pool's last ``HEAD_RESERVE`` slots. Outside lending a pool holds only slots of its own consumer
(and of that consumer's latency-class bursts that overflowed the reserve), so the deadlock
argument of the architecture holds per pool: the head packet of each consumer order can
always take one of its pool's last ``HEAD_RESERVE`` slots, the head packet of the egress
latency order one of the reserve's last ``HEAD_RESERVE`` slots, and the copy path never
waits for a stalled egress sink (:doc:`units/lbuf`, landing-slot pools).

``lbuf_sched_cp_head[c]``
   From flops, at most one bit: one mark for both copy orders (bulk and latency class). A
   head is eligible while it is ``c``'s only entry in its copy order, live, and ``c`` is
   between that descriptor's ``pkt_first`` and ``pkt_last`` allocations. The holder keeps
   the mark while it stays eligible (until its ``pkt_last`` allocation or its drain); a free
   mark goes to an eligible head, the head of the order that did not take the mark last
   first (the latency copy order's first after reset and after a bulk holder, the bulk copy
   order's first after a latency-class holder). Neither copy head is ever hidden for the
   mark.

Copy lanes. The copy path has two lanes of the same structure: the bulk copy lane (MM2MM
channels with ``QOS.LAT_CLASS`` = 0: the bulk copy order, the copy packer ``u_pack_cp``, the
bulk copy writer ``u_cp_align`` and the bulk part of the write buffer's copy share) and the
latency copy lane (MM2MM channels with ``QOS.LAT_CLASS`` = 1: the latency copy order, the
latency copy packer ``u_pack_cl``, a second ``ut_pack`` with ``COPY = 1``, the latency copy
writer ``u_cl_align``, a third ``ut_wr_align`` with ``COPY = 1``, and the copy share's
latency slots). ``QOS.LAT_CLASS`` and the direction are shadows loaded only while the channel
is STOPPED, so a channel never changes lane while it has work in flight. A lane's units see
only the channels of their lane; the two lanes share only the copy consumer's bank phase of
the landing buffer (below), the slot pools, the B tracking and the AW and W issue.

Landing buffer to the copy lanes. Each lane has the signals of the egress packer, with
``cp`` (bulk copy lane) or ``cl`` (latency copy lane) in place of ``pack``, and the same
timing:

- bulk copy lane: ``lbuf_cp_pkt``, ``cp_lbuf_pkt_pop``, ``cp_lbuf_chan``, ``lbuf_cp_head``,
  ``cp_lbuf_rd_valid``, ``cp_lbuf_rd``, ``lbuf_cp_rdata_valid``, ``lbuf_cp_rdata``,
  ``cp_lbuf_pop_valid``, ``cp_lbuf_pop_chan``, ``lbuf_cp_rd_bank``, and ``lbuf_cp_rd_en``
  (below);
- latency copy lane: ``lbuf_cl_pkt``, ``cl_lbuf_pkt_pop``, ``cl_lbuf_chan``, ``lbuf_cl_head``,
  ``cl_lbuf_rd_valid``, ``cl_lbuf_rd``, ``lbuf_cl_rdata_valid``, ``lbuf_cl_rdata``,
  ``cl_lbuf_pop_valid``, ``cl_lbuf_pop_chan``, ``lbuf_cl_rd_bank``.

``lbuf_cp_pkt`` is the head of the bulk copy order and ``lbuf_cl_pkt`` the head of the latency
copy order: one entry per copy descriptor, pushed when its ``pkt_first`` burst is allocated
with ``copy = 1`` (``lat`` selects the order). Each packer has one order: the latency-order
input of both copy packers (``lbuf_pack_lat_pkt`` of ``ut_pack``) is tied to zero and its pop
left open. A copy packer pops its order's head when the descriptor's ``pkt_last`` slot is in
its head register, as the egress packer does.

``lbuf_cp_rd_bank``, ``lbuf_cl_rd_bank``, ``lbuf_cp_rd_en``
   Registered. Both copy lanes read in the copy consumer's bank phase:
   ``lbuf_cp_rd_bank`` and ``lbuf_cl_rd_bank`` carry the same value, the egress phase plus
   ``LBUF_BANKS / 2``. Lane arbitration, latency lane first in every cycle:
   ``lbuf_cp_rd_en`` is low in exactly the cycles in which ``lbuf_cl_head`` shows a present
   latency copy slot (``meta.copy`` = 1, ``meta.lat`` = 1) with at least one beat in the array
   (``wbeats`` above 0); it is loaded from the same next-state values as ``lbuf_cl_head``, so
   it is a register, never a function of this cycle's reads. The bulk copy lane reads only in
   cycles with ``lbuf_cp_rd_en`` high; the latency copy lane reads whenever the beat it needs
   is in the array and in the phase's bank. So the two lanes never read in one cycle, a
   latency-class beat never waits for a bulk read at the landing buffer, and the bulk lane
   loses the copy-phase cycles from the cycle a beat of the latency lane's head slot is in
   the array to the cycle after the lane pops that slot (the slot boundary). The bank array
   has one read port in the copy phase: it takes the read of the lane that reads, and the
   data returns ``LBUF_RD_LAT`` cycles later on both lanes' data buses with
   ``lbuf_cp_rdata_valid`` or ``lbuf_cl_rdata_valid`` of the lane that read (the lane is
   registered with the read).

``cp_lbuf_pop_valid``, ``cl_lbuf_pop_valid``
   A copy lane pops a slot only with the read of its last beat (copy slots are never null),
   so the two copy lanes never free a slot in one cycle (asserted on the pops that free a
   slot; a pop of a draining channel is ignored and frees nothing); the landing buffer frees
   their slots through one port of its free list. A consumer that popped later than its last
   read (which the egress interface allows) would break this: the copy lanes must not.

Cut-through (``slot_head_t.wbeats``, ``BEAT_W + 1`` bits). For every slot but a bulk copy
slot (``meta.lat`` = 1, or an egress slot) a head register shows ``wbeats``, the number of
the slot's leading beats that are written in the array: beats 0 to ``wbeats - 1`` are in
their banks. A beat still waiting in a bank's write queue is not counted, nor is any beat
after it, even if written (the banks write in arrival order per bank, not per slot). A write
performed in cycle W counts in the head register shown in W+1. For a bulk copy slot
``wbeats`` is 0. A consumer reads beat ``b`` of its head slot when ``ready`` is high or
``b < wbeats``: so the latency copy lane and the egress consumer read a latency-class slot's
beats as they land; the egress packer reads a bulk slot below ``wbeats`` only in a read
stream (it read a beat of the packet in the cycle before), else once the slot is ready, and
the bulk copy lane reads a slot once it is ready. ``meta.err`` and ``meta.err_beat`` shown
for a slot that is not yet ready are the first failing response among the beats landed so
far: a beat is written only after it landed and beats land in order, so the code of every
beat up to ``wbeats - 1`` is known; they are final once the last beat is written. The packer
takes a beat's code from them at its read, and the descriptor's code at its last beat.
RREADY stays high out of reset: cut-through changes no landing rule.

Copy packers to write engine: ``cp_wr_valid``, ``cp_wr_beat``, ``wr_cp_ready`` (bulk copy
lane) and ``cl_wr_valid``, ``cl_wr_beat``, ``wr_cl_ready`` (latency copy lane), each
``pkt_beat_t`` valid/ready; each ready is a function of the write engine's flops and of the
beat's ``chan`` (from the packer's flops), never of the valid. ``last`` marks
the beat with the descriptor's last byte (``desc_ends = 1`` there, ``desc_errs[0]`` the
descriptor's read code); ``err`` is the read code of the descriptor up to this beat's
last byte, in transfer order: the code of the descriptor's first failing read beat, carried
by that beat's bytes and every later byte; ``err_lane`` is the lowest lane that carries it
(below ``count``; 0 in every beat after the one where the code starts, and 0 with
ERR_OK). The bytes below ``err_lane`` were read without error. The write engine shows each
writer the plans of its channels only (S2MM to the ingress writer, MM2MM with
``QOS.LAT_CLASS`` = 0 to the bulk copy writer, MM2MM with ``QOS.LAT_CLASS`` = 1 to the latency
copy writer) and maps each copy beat to ``in_beat_t`` (``src_err = err``, ``src_err_lane =
err_lane``, ``keep_err = 0``) for its copy aligner. A copy beat's bytes are written
whatever its code (the read channel delivers the data of a failing beat); the descriptor's
code is the first failing one in transfer order: a write slot carries the read code of its
bytes (``wslot_meta_t.pre_err``: set only if the slot holds a byte at or after the first
failing read byte), which comes before the slot's own write response.

Write buffer of the copy lanes. The copy share (slot numbers ``WBUF_CP_BASE`` to
``WBUF_SLOTS - 1``) is split by slot number: the bulk copy writer allocates only slots
``WBUF_CP_BASE`` to ``WBUF_CL_BASE - 1`` and the latency copy writer only slots
``WBUF_CL_BASE = WBUF_SLOTS - WBUF_CP_LAT_SLOTS`` to ``WBUF_SLOTS - 1`` (the copy share's
latency reserve: 2 of 8 in chiplet-io, 1 of 4 in link-bringup). Each part has its own RAM
(``ut_ram_1r1w``, its slots x ``BURST_BEATS`` words), its own free list and its own writer
port, so the lanes never share a write port or a slot; the W reader reads the RAM of the
slot's part, selected by the slot number and registered with the read. The latency copy
lane's slots are never held by a bulk burst; a bulk copy channel has the other 6 of 8 (3 of
4) slots of the share. From the slot lists on, the two lanes share the
AW and W issue: a latency-class slot is granted first and its AW goes through the
latency-class AW queue, so it waits at most for the one AW already in the AW register
(:doc:`units/wr`, AW queues and overtaking), and its W beats for that burst's.

A latency-class beat waits behind at most one bulk burst at each stage: the landing-buffer
copy read (none: the latency lane reads first), the packer and the aligner (its own), the
write buffer (its own slots, RAM and port), the AW arbiter (the AW in the AW register).

Drain, abort and error-halt of a channel act in the units of its lane only (its packer drops
its packet, its aligner drops its open slot, the landing buffer frees its slots); the other
lane does not see the channel and goes on.

Busy. The three packers' busy vectors are ORed into ``pack_ctl_busy``; ``wr_ctl_busy`` covers
the three aligners, the buffer, the B tracking and the response register.

Latency of a one-burst latency-class copy of ``n`` beats, from the last R beat ``T`` of its
read to its AWVALID, when the latency copy lane is idle or in this descriptor (chiplet-io):
last beat landed and written T+1 (T+1+q when it waits ``q`` cycles in its bank's write
queue), shown in ``wbeats`` T+2+q, read T+2+q+w (``w`` = 0 to 3 cycles of bank-phase wait;
the earlier beats were read as they landed), last packed beat at the packer's output
T+7+q+w, slot complete in the latency copy writer T+9+q+w, listed T+10+q+w, granted and in
the AW register T+11+q+w, AWVALID T+12+q+w: 12 to 15 cycles with ``q`` = 0, whatever ``n``.
The target is 16.

Rate regulators
---------------

``ut_sched_rate`` (instance ``u_rate`` of ``ut_dma_top``; :doc:`units/sched`, section "Rate
regulators") sits between the register bank, the scheduler, the sequencer and the write
engine. Types of ``ut_pkg``: ``rate_cfg_t``, ``wrate_ev_t``, ``rate_ev_t``; constants
``RATE_W`` = 32, ``RATE_FRAC`` = 20, ``RATE_DEPTH_W`` = 20.

``regs_rate_cfg[c]`` (``rate_cfg_t``)
   Registered, from the register bank. ``en``: the copy of RATE_CTRL.EN (loaded while the
   channel is STOPPED); ``fill``: hold the bucket full (``en`` 0 or the channel STOPPED, and
   the cycle after); ``rate``: RATE, live (the register itself); ``thr``: RATE_DEPTH's copy
   minus BURST_BYTES (loaded while STOPPED; the stored depth is at least BURST_BYTES, so
   ``thr >= 0``).

``rate_sched_ok[c]``
   Registered, to ``ut_sched``: channel ``c``'s next read burst may be granted (its
   regulator is off, or its bucket holds BURST_BYTES with every earlier pay of ``c`` in it).
   An eligibility term ANDed with the work and resource terms (``ready``), so a turn holder
   held by its regulator ends its turn. Low in the three cycles after ``sched_seq_grant``
   names ``c`` (the cycle of the grant register's ``c`` is masked by ``ut_sched`` itself).

``rate_wr_ok[c]``
   Registered, to ``ut_wr_eng`` (its one added input, passed to ``ut_wr_issue``): the same
   for the write bursts of an S2MM channel; high for every channel that is not S2MM. It
   gates the AW request (``sched_ready``) of a data head slot only: a null slot, a drop
   slot and a slot of a draining channel are popped whatever the regulator says (they pay
   nothing).

``wr_rate_ev`` (``wrate_ev_t``)
   From ``ut_wr_eng`` (``ut_wr_issue``'s pop stage, not registered: the regulator registers
   it first). ``pop`` and ``chan``: the AW grant register (from flops); ``data`` and
   ``bytes``: the popped slot is a data slot (not null, not dropped, channel not draining)
   of ``bytes`` bytes; ``want[c]``: ``c`` has a complete data head slot and is not in the
   grant register (for CNT_RATE_HELD).

Existing signals the regulator reads
   ``seq_sched_pending``, ``seq_sched_busy``, ``sched_seq_grant``, ``seq_rd_valid``,
   ``seq_rd_cmd`` and ``regs_all_cfg`` (``dir``), as they are: the grant and the read command
   of each read burst (``seq_rd_cmd.bytes`` is the read side's pay), the work vector for
   CNT_RATE_HELD, the direction to choose the paying side.

``rate_regs_ev`` (``rate_ev_t``)
   Registered, to the register bank: the read pay and the write pay of the regulator's pay
   stage (``rd_valid``, ``rd_chan``, ``rd_bytes``; ``wr_valid``, ``wr_chan``, ``wr_bytes``;
   never the same channel in one cycle) and ``held[c]``, a cycle held by the regulator. The
   bank's channel pages count them (CNT_RATE_BYTES, CNT_RATE_HELD; :doc:`registers`).

With every regulator off (reset), ``rate_sched_ok`` and ``rate_wr_ok`` are all ones and no
grant, pop or burst differs from a design without the regulators.

Fill path (FILL descriptors of MM2MM channels)
----------------------------------------------

A fill descriptor (``desc_t.fill``, :doc:`formats`, fill descriptors) is accepted by the
sequencer under the MM2MM rule, with one more term (below); it loads the write context (or
the next entry) from the destination fields as a copy does and loads no read context: no
read burst, no landing slot, no ``seq_sched_pending``. Its bytes are made by a fill generator
(``ut_fill_gen``) and enter the copy writer's input through a merge (``ut_fill_merge``) in
front of it, interleaved with the copy packer's descriptors of other channels by write
burst. The writer sees a fill descriptor as a
copy descriptor whose bytes came from the packer: the same plans, beats and response. Both
modules take a parameter ``LANE`` naming the copy lane they serve (``FILL_LANE_BULK``: the
MM2MM channels with ``lat_class`` 0, ``FILL_LANE_LAT``: those with ``lat_class`` 1,
``FILL_LANE_ALL``: every MM2MM channel); one generator and one merge sit in front of each
copy writer input (``u_fill_gen_cp`` and ``u_fill_merge_cp`` with ``FILL_LANE_BULK`` before
the bulk copy writer, ``u_fill_gen_cl`` and ``u_fill_merge_cl`` with ``FILL_LANE_LAT`` before
the latency copy writer). All the signals below are registered or
from flops unless said otherwise.

``seq_fill_valid``, ``seq_fill_cmd``
   Registered: one ``fill_cmd_t`` (``chan``, ``mode``, ``pattern``, ``bytes``) per accepted
   fill descriptor without an early code, visible the cycle after acceptance (with the
   completion entry). No ready: the sequencer accepted it only with ``fill_seq_room[chan]``
   high. Every generator sees it and takes the commands of the channels of its lane.

``fill_seq_room[c]``
   From flops of the generators (ORed over the lanes; each channel belongs to one lane): the
   generator serving ``c`` can take a fill command of ``c``: its command register of ``c`` is
   empty and ``seq_fill_cmd`` does not hold a command of ``c`` in this cycle. The sequencer
   ANDs it into ``seq_fetch_ready[c]`` of an MM2MM channel, for every descriptor (the ready
   does not depend on the offered descriptor): a copy of ``c`` is not accepted while a fill of
   ``c`` waits in the generator (the ordering rule below needs that).

``seq_fill_head[c]``
   From flops of the sequencer: the head of ``c``'s plan queue (``seq_wr_plan_valid[c]``) is
   the first plan of a fill descriptor.

``wr_seq_plan_pop[c]``
   (Write side, above) also read by the generators, to see the pop of a fill's first plan.

``fill_mrg_valid``, ``fill_mrg_beat``, ``mrg_fill_ready``
   Generator to merge, valid/ready, ``pkt_beat_t`` from the generator's output register:
   lane-0 packed, ``count`` = DATA_BYTES on every beat but a descriptor's last, ``last`` on
   the beat with the descriptor's last byte (``desc_ends`` = 1 there, ``desc_errs`` and
   ``err`` ERR_OK, ``err_lane`` 0). ``mrg_fill_ready`` is a function of the merge's flops, of
   the writer's ready and of the beat's channel. A beat of a draining channel is not offered
   (it is dropped).

``cp_mrg_valid``, ``cp_mrg_beat``, ``mrg_cp_ready``
   The copy packer's output (the former ``cp_wr_*``, same timing) into the merge;
   ``mrg_cp_ready`` is a function of the merge's flops, of the writer's ready and boundary
   flag, of the generator's valid, of ``cp_mrg_beat.chan`` and of the sequencer's plan-queue
   heads (flops), never of ``cp_mrg_valid``.

``cp_wr_valid``, ``cp_wr_beat``, ``wr_cp_ready``
   Merge to copy writer: the beat of the source that the merge's select register names, or
   of the other source in a cycle in which the select turns (a multiplexer on the sources'
   flops; the turn is a function of flops of the merge, the sources and the writer), valid
   only when that source may pass (below).

``cp_wr_yield``, ``wr_cp_bound``
   Merge to copy writer, registered: the source not selected may pass and the selected one
   has had a beat taken since it was selected; the writer then ends its burst in progress
   without a look-ahead. Copy writer to merge, from flops: the writer's active context has
   no plan in use (a write-burst boundary). The latency lane has ``cl_wr_yield`` and
   ``wr_cl_bound``.

Merge. The select register names the packer or the generator; it turns only at a
write-burst boundary of the writer (``wr_cp_bound``), to the other source when that source
may pass and the current one has gone (``cp_wr_yield``) or may not pass, so under load the
two alternate by write burst and neither waits for more than the other's burst in progress
(:doc:`units/wr`, fill generator and merge; the writer keeps a context per source). A
generator beat of ``c`` may pass unless a copy descriptor of ``c`` is open in the merge; the
packer's first beat of a descriptor of ``c`` only while ``seq_wr_plan_valid[c]`` is high,
``seq_fill_head[c]`` low and no fill of ``c`` is open when it is first offered; an offered
packer beat stays offered until the writer takes it (the rule is not applied again while
it waits), except at a turn under yield, after which the rule is applied again when it is
offered again.

Generator pick. A fill command of ``c`` waits in the generator's command register of ``c``
(one per channel). It is picked (round-robin among the waiting channels) when the generator
is free, ``seq_fill_head[c]`` is high, no earlier pick of ``c`` waits for the pop of its
first plan, and ``c`` does not drain; its beats then follow at one per cycle.

Ordering rule. Per channel, descriptors complete in order and the copy aligner consumes a
channel's plans in order, so the bytes of each descriptor of ``c`` must reach the writer
after those of every earlier descriptor of ``c`` and before those of every later one. The
proof (:doc:`units/seq`, fill descriptors) rests on three facts: the plan queue of ``c``
shows plans in descriptor order and the writer pops a plan only with its first byte; a
source's beat of ``c`` does not pass the merge while the other source's descriptor of ``c``
is open, and each source gives a descriptor's beats back to back; a fill of ``c`` waiting in
the generator blocks the acceptance of every later descriptor of ``c``.

Busy: ``fill_ctl_busy[c]`` (command register, generator or output register of ``c``) of each
generator is ORed into ``pack_ctl_busy``; the merge holds no state of a channel beyond a
beat in transit and its sources' open descriptors, which the sources' and the copy writer's
busy bits cover.
