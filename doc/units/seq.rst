Transfer sequencer (seq)
========================

Function
--------

``ut_xfer_seq`` accepts descriptors from the fetcher, writes one completion transfer entry
per accepted descriptor, keeps one read context per channel and turns each scheduler grant
into at most one read burst command for the read engine. The read-side address generator
walks the 3-D block of a descriptor (rows, planes, signed strides) and splits it at 4 KB
boundaries, at burst-limit boundaries and at row ends; a keyhole source gives FIXED bursts at
its word address. It also issues the null burst that closes an open packet when an
early-coded EOP descriptor arrives.

=================  ========================================================================
Module             Content
=================  ========================================================================
ut_xfer_seq        acceptance, completion entry register, pending, busy and idle vectors
ut_seq_rd_agen     per-channel read contexts, stage 1 (burst length), stage 2 (command,
                   context update), packet-open flags, burst-limit register
ut_xfer_seq_chk    assertions, bound to ``ut_xfer_seq``
=================  ========================================================================

Interfaces
----------

See :doc:`../interfaces` (fetcher to sequencer; sequencer, scheduler, completion entries).
Inputs: ``regs_all_cfg`` (``dir``, ``lat_class``, ``attr``), ``regs_all_glb``
(``max_rd_burst_log2``), ``ctl_all_cmd``, ``fetch_seq_valid`` / ``fetch_seq_desc``,
``cpl_seq_room``, ``sched_seq_grant``. Outputs: ``seq_fetch_ready``, ``seq_cpl_xfer_valid``
/ ``seq_cpl_xfer``, ``seq_sched_pending``, ``seq_sched_busy``, ``seq_rd_valid`` /
``seq_rd_cmd``, ``seq_pack_idle``, ``seq_ctl_busy``. The write-side address generator is
not in this release (see below).

Acceptance
----------

``seq_fetch_ready[c]`` = context of ``c`` free, ``accept``, ``cpl_seq_room[c]`` and
``dir == DIR_MM2S``; it is a function of flops only and does not depend on
``fetch_seq_valid``. A descriptor is accepted in a cycle with ``fetch_seq_valid`` and
``seq_fetch_ready[fetch_seq_desc.chan]``. The acceptance terms are evaluated per channel
(decoded channel number AND that channel's own flags), so no channel multiplexer lies on
the path to the scheduler.

- Every accepted descriptor loads the completion entry register: ``seq_cpl_xfer`` (channel,
  index, phase, user tag, EOP, IRQ, early code, and ``bytes`` = ``desc_t.bytes``, or 0 for
  an early code), visible in the next cycle with ``seq_cpl_xfer_valid``.
- A descriptor without an early code loads the channel's context in the same edge.
- An early-coded descriptor loads no context, except an EOP one that arrives while the
  channel's packet is open (a burst was issued since the last ``pkt_last``): it loads a
  context that only carries a null burst.

Context (per channel, flops)
----------------------------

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

Pipeline and latency
--------------------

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
         descriptor, ``pkt_first = !pkt_open``, ``lat = lat_class``, ``attr``. Registered
         into the stage-1 registers with the context operands of stage 2. A grant whose
         channel has no context, or is draining, is dropped (stage 1 stays empty).
G+1      Stage 2: ``seq_rd_valid`` / ``seq_rd_cmd`` come straight from the stage-1
         registers. Context update, three adds in parallel then a select: inside a row,
         addr + bytes (a keyhole keeps its address) and row_left - bytes; at a row end that
         is not the plane's last, row_base + Y_STRIDE becomes row base and address, the row
         length reloads; at a plane end, plane_next becomes row base and address,
         plane_next + Z_STRIDE the next plane base, the row counter reloads; at the last
         burst (or the null burst) the context is freed.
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
2.0 ns period.

Flow control and ordering
-------------------------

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

Error handling
--------------

The sequencer makes no bus accesses for early-coded descriptors; their entry carries the code
with 0 bytes. Read errors are not seen here.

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

Busy and idle
-------------

``seq_ctl_busy[c]`` = context valid, or stage 1 holds ``c``, or the completion entry
register holds ``c``. ``seq_pack_idle[c]`` = no context and stage 1 does not hold ``c``.
``seq_sched_busy[c]`` = stage 1 holds ``c``. All are functions of flops.

State and storage
-----------------

No RAM. Per channel: valid and packet-open flags (reset) and the context fields above
(datapath flops with load enables, no reset). Stage-1 registers: a valid flag (reset) and the
burst with the stage-2 operands (enable). Completion entry register: valid (reset) and the
entry (enable). Burst-limit register (reset). In the synthesis above ``ut_xfer_seq`` of
chiplet-io had 5,941 flops (39,453 cells), most of them the sixteen contexts and their
multiplexers.

Assertions
----------

``ut_xfer_seq_chk``: ready only with a free context, ``accept``, room and MM2S; one
completion entry per acceptance, in the next cycle, with the descriptor's channel, code and
bytes; the pending bypass; stage-1 status one-hot; no command without the grant of its
channel in the previous cycle; no INCR burst across 4 KB; bytes within the burst limit
(computed from the configuration two cycles earlier) and beats within the limit; bytes 0 only
for a null burst; FIXED exactly for the bursts of keyhole descriptors (the keyhole flag of
each channel's accepted descriptor is tracked in the checker) and only at a word address.

Not in this release
-------------------

- S2MM and MM2MM: ``seq_fetch_ready`` stays low for channels with another direction, and
  the write-side address generator (write burst plans) is not built.
- The destination side of a descriptor (DST_ADDR, strides, DST_KEYHOLE) is not used.
