Write aligner (wr_align)
========================

Function
--------

``ut_wr_align`` is the write aligner of one writer of the write engine (:doc:`wr`). The
engine has three instances: the ingress writer (``u_align``, ``COPY`` = 0, ``SLOT_BASE`` = 0,
``SLOTS`` = ``WBUF_IN_SLOTS``, fed by the ingress port, S2MM channels), the bulk copy writer
(``u_cp_align``, ``COPY`` = 1, ``SLOT_BASE`` = ``WBUF_CP_BASE``, ``SLOTS`` =
``WBUF_CPB_SLOTS`` = ``WBUF_CP_SLOTS - WBUF_CP_LAT_SLOTS``, fed by the bulk copy lane's packer, MM2MM channels with
``QOS.LAT_CLASS`` = 0) and the latency copy writer (``u_cl_align``, ``COPY`` = 1,
``SLOT_BASE`` = ``WBUF_CL_BASE``, ``SLOTS`` = ``WBUF_CP_LAT_SLOTS``, fed by the latency copy
lane's packer, MM2MM channels with ``QOS.LAT_CLASS`` = 1). The two copy instances are the
same module with the same rules; each sees only its lane's channels. It takes lane-0 packed beats (``in_beat_t``), follows the write burst plans
of the sequencer (``wr_cmd_t``, one plan per write burst) and writes each plan's bytes into
one write-buffer slot at their destination lanes: INCR plans at any first lane, FIXED
(keyhole) plans from lane 0. It carries the descriptor ends (``desc_end``, ``desc_eop``,
``desc_bytes``) and the slot's code known before the write (``pre_err``: STREAM_FORMAT from
the ingress port's ``keep_err``, or the copy beats' read code ``src_err`` from its lane
``src_err_lane`` on) on the slot
metadata, trims the open slot at an early packet end and cuts the rest of the descriptor,
ends descriptors without bytes by null slots (empty last beats, and halts in the ingress
writer) and drops the open slot of a draining channel. The rules it implements are those of
the "Write aligner" and "Copy writer" sections of :doc:`wr`; this page gives the
microarchitecture.

=====================  ====================================================================
Module                 Content
=====================  ====================================================================
ut_wr_align            wiring of the two blocks below, ``wal_src_desc``, busy vector
ut_wr_align_ctl        control stage (stage 0): beat and plan select, held beat, per-beat
                       operation, plan pops and look-ahead, cuts, halt null slots (with a
                       ``ut_rr_arb`` over the halted channels), packet and descriptor state
ut_wr_align_dp         stage 1 and 2 operation registers, ``ut_byte_rotator`` (two stages),
                       descriptor byte count, residue merge, allocation, writes, completion,
                       drain drop, stall
ut_wr_align_pkg        ``ROT_STAGES``, the operation types ``wal_op_t`` and ``wal_out_t``
ut_wr_align_chk        assertions, bound to ``ut_wr_align``
ut_wr_align_dp_chk     assertions, bound to ``ut_wr_align_dp``
=====================  ====================================================================

Compile order: ``ut_wr_pkg`` (``first_err``), ``ut_wr_align_pkg``, ``ut_wr_align_ctl``,
``ut_wr_align_dp``, ``ut_wr_align``; checkers ``ut_wr_align_dp_chk``, ``ut_wr_align_chk``.

Parameters: ``SLOT_BASE`` and ``SLOTS`` (the writer's share, checked at elaboration to lie
inside the buffer) and ``COPY`` (the copy writer: no halt null slots, ``wal_src_desc``
independent of halt, the copy source's assertions).

Interfaces
----------

See :doc:`../interfaces` (write side) and the fixed ports of ``ut_wr_align``. Inputs:
``ctl_all_cmd`` (``halt``, ``drain``), ``src_wal_valid`` / ``src_wal_beat``,
``seq_wal_plan_valid`` / ``seq_wal_plan``, ``seq_wal_desc``, ``buf_wal_free``,
``buf_wal_slot``, ``buf_wal_credit``, ``src_wal_yield`` (the copy lane's merge: its other
source waits). Outputs: ``wal_src_ready``, ``wal_src_desc``, ``wal_src_bound`` (no plan in
use: a context may be exchanged, below), ``wal_seq_pop``, ``wal_seq_cut`` /
``wal_seq_cut_tag`` (registered), ``wal_buf_alloc`` / ``wal_buf_alloc_chan``,
``wal_buf_wr_valid`` / ``wal_buf_wr``, ``wal_buf_done_valid`` / ``wal_buf_done``,
``wal_busy``, and the CRC32C feed ``wal_crc_valid`` / ``wal_crc_beat`` and
``wal_crc_zero_valid`` / ``wal_crc_zero_chan`` (used from the ingress writer only). In the
write engine the ingress instance connects ``src_wal_*`` to ``ingr_wr_*`` and ``wal_src_*``
to ``wr_ingr_*``, with ``src_wal_yield`` tied low; each copy instance connects
``src_wal_valid`` to its lane's merge output (``cp_wr_valid``, ``cl_wr_valid``),
``src_wal_beat`` to the lane's beat mapped to ``in_beat_t`` (data, count, last, channel,
``keep_err`` = 0, ``src_err`` = the beat's ``err``, ``src_err_lane`` = its ``err_lane``),
``wal_src_ready`` to ``wr_cp_ready`` / ``wr_cl_ready`` and ``src_wal_yield`` /
``wal_src_bound`` to the merge (its ``wal_src_desc`` is not used). All three take their plan
ports from ``seq_wr_*``, with ``seq_wr_plan_valid`` and ``seq_wr_desc`` masked to the
writer's channels (S2MM for the ingress writer; MM2MM with ``QOS.LAT_CLASS`` = 0 for the
bulk copy writer and 1 for the latency copy writer, from ``regs_all_cfg[c]``), so each
writer pops, cuts and null-ends only plans of its own channels; the engine ORs the three
pop and cut vectors (cut tags selected by the cutting writer) into ``wr_seq_*``.

Byte placement
--------------

A plan with address ``a``, ``n`` bytes, first lane ``lo`` (``a mod DATA_BYTES`` for INCR, 0 for
FIXED) holds its byte ``i`` at lane offset ``lo + i`` of its slot: word ``(lo + i) >> LANE_W``,
lane ``(lo + i) & (DATA_BYTES - 1)``. Its last word is ``(lo + n - 1) >> LANE_W`` and the lane
of its last byte ``(lo + n - 1) & (DATA_BYTES - 1)`` (one 10-bit add per channel on the shown
plan, in parallel for all channels). A plan spans at most ``BURST_BEATS`` words (the sequencer
splits at burst-limit boundaries; asserted).

The control stage keeps, for the plan in use, the word being filled (``word_q``) and the fill
lane (``fill_q``, the lane of the next byte). A beat whose next unplaced byte is byte ``k`` (0
unless the beat is held) is rotated by ``(fill - k) mod DATA_BYTES``, so its byte ``k`` lands
at the fill lane and the following bytes at the following lanes, wrapping to lanes 0, 1, ...
after lane ``DATA_BYTES - 1``. The wrapped bytes are the start of the next word when that word
begins at lane 0 and continues the same byte stream.

Operations
----------

Per cycle the control stage issues at most one operation, for one beat (the held beat first,
then the offered beat) or one halt null slot. With ``rem`` = bytes of the beat still to place
and ``cap`` = bytes the current word can still take (to the word end, or to the plan's last
byte in its last word):

===============================  ===========================================================
Case                             Operation
===============================  ===========================================================
``rem`` = 0, no TLAST            nothing but the slot code (no pipeline operation)
``rem`` = 0, TLAST, no plan in   null slot of the shown plan: allocated and done, 0 bytes,
use                              descriptor end with EOP 1 and the descriptor's bytes so far
``rem`` <= ``cap``               the bytes join the word; the word is written when it is
                                 full or at TLAST (if it holds bytes); the slot completes
                                 when the plan is full or at TLAST (trimmed)
``rem`` > ``cap``, not the       the word is written; the rest continues in the next word
plan's last word                 (residue) unless the beat has TLAST or the rest would fill
                                 the plan's last word: then the beat is held
``rem`` > ``cap``, the plan's    the word is written, the slot completes (plan full, its
last word                        descriptor ends with EOP 0 if ``desc_last``); the rest
                                 continues in the shown next plan (look-ahead) or is held
===============================  ===========================================================

Look-ahead. The plan in use is popped with its first byte (the operation that places it) and
kept in the control stage (``cur_q``, its last word and end lane). From the next cycle the
sequencer shows the channel's next plan. A beat that runs past the end of the plan in use
continues in the shown next plan in the same operation when that plan starts at lane 0, the
plan in use ends at the word end and the rest does not fill the next plan's first word: the
next plan is popped in that operation and becomes the plan in use. This is the case of every
4 KB and burst-limit split inside a row, so plan boundaries inside a row cost no cycle.

Held beat. Otherwise (a row end or a descriptor end with a new first lane, a TLAST beat past
a word end, a rest that would fill a second word, or no next plan shown yet) the beat is taken
into the hold register (``hold_q``, its bytes placed so far in ``hold_k_q``) and finished by
the next operation(s) with a new rotation: one cycle per new lane offset. A held beat goes
before a halt null slot once its plan is in use or shown; no beat of the source is taken
while a beat is held. A beat held past the end of its descriptor's last plan waits for the
channel's next plan, which is the first plan of the channel's next descriptor: one accepted
already, or one accepted later (after a RUN), however long that takes.

Descriptor ends and packet ends
-------------------------------

- Plan full and ``desc_last``: the slot carries ``desc_end``; ``desc_eop`` = the beat has
  TLAST and its last byte is the plan's last byte. Bytes left in the beat continue in the
  channel's next descriptor.
- TLAST with the beat's last byte inside a plan: the slot is trimmed (``bytes`` = bytes
  placed), carries ``desc_end`` with EOP 1; when the plan is not ``desc_last`` the rest of the
  descriptor is cut: ``wal_seq_cut[c]`` with the plan's tag, a registered pulse. Also when the
  TLAST byte is the plan's last byte but the plan is not ``desc_last``.
- TLAST without a byte and no plan in use: a null slot of the shown plan (the descriptor's
  next plan, or the next descriptor's first) ends the descriptor with EOP 1 and its bytes so
  far (0 for a descriptor that received none). The shown plan is popped when it is the
  descriptor's last plan, else the descriptor is cut.
- A cut is visible in the cycle after the decision; in that cycle the channel's shown plan is
  not used (not popped) and no halt null slot is issued for it; from the next cycle the
  sequencer shows the next descriptor's plans.

The descriptor byte count (48 bits) is formed in stage 1 (one add), in operation order: each
operation carries the bytes it places into the plan in use (``d_cur``) and into the next plan
(``d_next``), and whether its plan starts a descriptor (``desc_first``) or the next plan does.
A slot's ``bytes`` = the plan's bytes placed before the operation plus ``d_cur`` (10-bit add,
stage 1).

CRC32C feed (ingress writer only, ``ut_wr_align_crc``). The ingress CRC32C engine takes the
bytes received into each buffer (S2MM: as many as the record's BYTES). Every operation of
the control stage places ``d_cur + d_next`` bytes of its beat, from byte ``beat_k`` on (0
for a source beat, the bytes already placed for the rest of a held beat): they are shifted
down by ``beat_k`` bytes (three 4:1 levels at 64 lanes) into a register, with the
descriptor end inside them (at ``d_cur``, when the operation ends its descriptor) and
``desc_first`` as the engine's "lane 0 starts a descriptor". A buffer end inside an ingress
beat thus becomes an end position inside the engine beat (the rest of the beat continues,
as ``d_next``, into the next descriptor, or is the held beat's next operation). The register
goes out to the engine in the next cycle when its last byte ends a descriptor, else with
the next operation: a TLAST beat without bytes (a null slot that ends a descriptor which
already has bytes) then adds a second end position at the register's count. An end
without bytes of a descriptor without bytes (a halt null slot, or an empty TLAST beat after
a buffer end) has no engine beat: it only pops the descriptor's CRC_EN flag
(``wal_crc_zero_*``) and the completion writer gives it the CRC32C of no bytes, 0. Packets
dropped by the ingress port never reach the aligner; a drain of the register's channel
discards it. The beat and the zero-byte pulse then pass an output register (one cycle), so
that the engine and the tag logic of the top level start at flops: without it the
operation's decision (from the ingress beat through the control stage) would run on into
the top level's tag queue pops, a path across three unit boundaries that the port budgets
do not fit (``make pnr-budgets`` on revision ``df3c8db``, without the register: 2,032.4
ps); a drain of the registered
beat's channel discards it too, and the channel stays busy while the register holds one of
its descriptor ends. The copy writers feed no engine (their bytes are fed at the copy
packers).

Halt, drain and format errors
-----------------------------

Packets. The source offers one packet at a time: packets of different channels interleave
only at TLAST, and the ingress port's drop mode drops whole packets only (those whose first
beat finds no descriptor), so it never cuts the tail of a packet whose first beats the
aligner has taken. The control stage keeps one packet context (``pkt_open_q``,
``pkt_chan_q``): open from a taken beat without TLAST until its TLAST beat is placed (a held
TLAST beat keeps it open). While it is open only beats of its channel are taken
(``wal_src_ready`` is low for a beat of another channel, which ``ut_wr_align_chk`` reports as
a broken source contract); a drain of its channel ends it (below). A packet whose bytes so
far end exactly at the end of the channel's last descriptor stays open with no descriptor:
its next beat waits at the source until the channel has a descriptor.

Halt (ingress writer; the copy writer issues no halt null slot, see below). A channel with
``halt``, no packet context of its own (no open packet, descriptor, plan or held beat) and a
shown plan (no cut visible) requests a null slot; one request is granted
per cycle (round-robin, ``ut_rr_arb``), before the offered beat (``wal_src_ready`` is low in
that cycle). The null slot has 0 bytes, ``desc_end`` with EOP 0 and ``desc_bytes`` 0; the plan
is popped when it is ``desc_last``, else the descriptor is cut. So each accepted descriptor
of a halted channel without an open packet ends without bytes. A halted channel with a
packet in progress (a beat taken, its TLAST not yet placed) issues no null slot: the packet
continues through the channel's accepted descriptors to its TLAST, after which the rest of
them are null-ended; when the descriptors are full first, the packet's remainder waits (a
held beat in the aligner, or the next beat at the source) and is not busy (below), so the
channel reaches STOPPED. After a RUN, the channel's next descriptor takes the remainder (the
held beat's bytes first, at the new descriptor's first lane). ``wal_src_desc[c]`` = a
descriptor or plan of ``c`` is open in the aligner, or ``seq_wal_desc[c]`` and (``c`` not
halted or a packet of ``c`` in progress).

Drain. The control stage forgets the channel's packet, descriptor, plan in use, held beat and
slot code (no pop, no cut: the sequencer drops the plans), in the first cycle of the drain;
no beat of the channel is taken while it drains. In the output stage the channel's open slot
is completed with ``drop`` = 1 in the first cycle of the drain, and every operation of the
channel still in the pipeline is discarded (no allocation, write or done). The drop has the
done port; an operation of another channel that needs it in that cycle waits one cycle. A
remainder that waits for a descriptor holds no slot and no operation: its drain allocates
nothing, completes nothing and gives no response. The ingress port discards the rest of the
drained packet, so the next beat offered may be of another channel; the packet context is
already forgotten then.

Slot codes. The code of a beat is ERR_STREAM_FORMAT when it has ``keep_err`` (every byte of
the beat carries it), else its ``src_err``, carried by the bytes from lane ``src_err_lane``
to ``count - 1`` (ingress port: ``src_err`` = ERR_OK and ``src_err_lane`` = 0, asserted; copy
packer: its read code and first lane, with ``keep_err`` = 0 and ``src_err_lane`` below the
count, asserted). A slot's ``pre_err`` is the first non-OK code, in byte order, of the bytes
placed into it; a beat without bytes marks the open slot, or the next slot of the packet
(data, trimmed or null) when none is open. A beat whose bytes span two slots gives its code
to the first slot only if some of its bytes there are at or after its code lane, and always
to the second (its bytes there end with the beat's last byte). Each operation places the
beat's bytes ``beat_k`` onward (``beat_k`` = 0, or the bytes of a held beat already placed):
all of them (the rest fits the word, or continues in the next word of the plan), or the
word's capacity ``cap``; with ``clean`` = ``src_err_lane - beat_k`` (0 when negative, and 0
for ``keep_err``), the placed bytes carry the code when all of the rest is placed or when
``cap`` > ``clean``. The register (``plan_code_q``) holds the code of the open slot's bytes so
far; it takes the beat's code at a look-ahead continuation (the next plan receives the beat's
last bytes), is cleared by the done of the slot that takes it, and a held beat's code is
applied again, from the bytes it has left, by the operation that places its rest. The
descriptor's code is formed later in burst order by the B tracking of :doc:`wr` (a slot's
``pre_err``, then its B, after every earlier slot of the descriptor), so the first failing
event in transfer order decides: a write burst before the one holding the first failing
read byte carries no read code, and its failing B wins. For a copy descriptor the packer's
``err`` is sticky from the first failing read beat's bytes on (``err_lane`` = 0 in the beats
after), so every slot from the one holding the first failing read byte on carries the read
code.

Copy writer (``COPY`` = 1). The copy packer gives each copy descriptor as its own packet:
``last`` on the beat with the descriptor's last byte, and the bytes of a copy descriptor are
exactly the bytes of its plans (source and destination have the same ``x_len``,
``y_count``, ``z_count``). So ``last`` falls on the last byte of the descriptor's last plan:
no slot is trimmed, no cut and no null slot is made, and every descriptor ends by its
``desc_last`` plan with EOP 1 and its full byte count (asserted, see below; the completion
writer takes the descriptor's EOP flag for MM2MM, not ``desc_eop``). Halt: no null slot is
requested (``null_req`` is zero), so a halted copy channel finishes its accepted descriptors
with their bytes, which the read side still delivers; ``wal_src_desc`` does not depend on
halt. Drain: as above, in the first cycle of the drain the context of the channel (packet,
descriptor, plan in use, held beat, slot code) is forgotten and its open slot dropped,
although no further beat of the channel arrives (the copy packer discards the drained
channel's data), so the next copy descriptor, of any channel, starts from a closed context.

Two contexts (copy writer). The copy writer's input comes from its lane's merge, which
interleaves the copy packer's and the fill generator's descriptors of different channels
by write burst (:doc:`wr`, fill generator and merge). The control stage keeps a parked
context beside the active one: ``pk_pkt_open_q``, ``pk_chan_q``, ``pk_desc_open_q``,
``pk_code_q``, ``pk_hold_valid_q``, ``pk_hold_q``, ``pk_hold_k_q``, and ``ctx_id_q`` names
the active context (0 or 1) for the descriptor byte count, which stage 1 keeps per context
(``dcnt_q[ctx]``, the operation's ``ctx`` field). A context is exchanged only while no plan
is in use (``cur_valid_q`` low: ``wal_src_bound``): then no slot is open for it, the residue
holds none of its bytes (the residue matters only inside a plan: the lanes that a plan's
first word takes from it lie below the plan's first lane, outside the plan), and the word, fill lane, plan count and
plan registers are free, so they are not saved. Swap: a beat is offered of the parked
context's channel, or of a channel other than the active context's while that one is open
and none is parked; the two are exchanged in one cycle in which no operation issues and
``wal_src_ready`` is low (the beat is taken from the next cycle). A held beat of the
active context goes first, unless the offered beat needs the swap. A drain of either
context's channel forgets it (a context moved by the swap in the drain's first cycle is
forgotten as it moves). ``src_wal_yield`` (the merge: its other source waits) stops the
look-ahead: a beat that would continue into the next plan is held at the plan end, so the
burst in progress ends at a boundary and the merge can turn; the held beat is finished
with a new rotation when its context is active again. Status: ``ctl_desc_inside``,
``ctl_pkt_open`` and the busy vector include the parked context. The ingress writer never
swaps (its yield is tied low and the swap is compiled out by ``COPY``).

Pipeline and latency
--------------------

=====  ======================================================================================
Cycle  Event
=====  ======================================================================================
t      stage 0: beat taken (``wal_src_ready``), operation decided, plan popped, cut decided;
       rotator stage 1 (hold/source select, rotate bits 5 to 3 in chiplet-io)
t+1    stage 1 register and rotator stage 2 (rotate bits 2 to 0); descriptor byte count, slot
       bytes, metadata; cut visible (``wal_seq_cut``)
t+2    stage 2 register with the rotated beat: merge with the residue, allocation (first write
       or null slot), write, done; residue reload
t+3    the completed slot is in the buffer's channel list
=====  ======================================================================================

Rotator: ``ut_byte_rotator`` with ``STAGES`` = 2 (``ROT_STAGES``): three 2:1 levels per stage
in chiplet-io (64 lanes), two and one in link-bringup (8 lanes); the operation travels in the
aligner's own stage registers beside it (the rotator's sideband is unused). Residue
(``acc_q``, one beat of flops): the output word takes lanes below the operation's fill lane
from the residue and the other lanes from the rotated beat; after a write the residue reloads
all lanes from the rotated beat (the wrapped bytes of the next word), otherwise the lanes at
and above the fill lane. Lanes below a plan's first byte or beyond its last are not bytes of
the slot (WSTRB comes from the metadata).

Flow control. An allocation needs ``buf_wal_free`` and the channel's ``buf_wal_credit`` in its
cycle (both from flops, including every allocation up to the previous cycle). When the
operation in stage 2 allocates and either is low, the whole pipeline stalls (``dp_ctl_stall``,
a function of flops, the rotator's enable and every stage's load enable). At most one
allocation, one write and one done per cycle; a slot's writes come before or with its done.

``wal_src_ready`` (``wr_cp_ready`` for the copy writer) = no stall, no held beat, no halt null
request, the beat's channel not
draining, no open packet (or descriptor, plan, held beat) of another channel, and the
channel's plan in use or its next plan shown (no cut visible): flops and
``src_wal_beat.chan`` only.

Throughput. One beat per cycle for full beats, aligned or at any lane offset, with plans
shown in time (the look-ahead needs the next plan in the cycle after a pop) and slots
available. A held beat costs one cycle per new lane offset (row end, descriptor boundary with
a new first lane), per TLAST beat whose bytes pass a word end, and per plan shorter than the
rest of a beat that crosses it.

Busy vector
-----------

``wal_busy[c]`` (from flops): the aligner holds work of an accepted descriptor of ``c``: the
control stage holds an open descriptor (``desc_open_q``) or plan in use (``cur_valid_q``) of
``c``, a cut of ``c`` is visible, an operation of ``c`` (bytes going into a slot, a word
write, a completion, a null slot) is in stage 1 or 2, or the output stage holds an open slot
of ``c``.

Not busy: an open packet of ``c`` without an open descriptor (its bytes so far ended the
channel's last descriptor), and a held beat of ``c`` past the end of its descriptor (no
descriptor or plan open): bytes that wait for a descriptor are not work of the channel. They
wait for the next descriptor and a drain discards them. A plan shown by the sequencer,
including one a halt null slot is about to end, is the sequencer's work (its busy vector)
until the operation that pops or cuts it is in stage 1; the cut or the operation is then
busy here. So a halted channel whose packet waits for a descriptor, with no slot or
operation left in the aligner, has ``wal_busy[c]`` low.

State and storage
-----------------

All flops, no RAM. Control (reset): packet, descriptor, plan-in-use, held-beat and stage valid
flags, word, fill lane, plan byte count, held byte count, slot code (4 bits), cut pulses and tags,
descriptor byte count (48 bits), open slot number and channel, the null arbiter pointer.
Datapath (enables, no reset): the plan in use (``wr_cmd_t``), the held beat (``in_beat_t``),
two operation registers, the rotator stages and the residue (``DATA_W`` bits each); in the
copy writers the parked context (packet, descriptor and code flags, channel, held beat and
its byte count) and the second descriptor byte count. On revision ``5b74904`` (the ingress
writer alone, before the slot codes, the copy writers and the parked context; not
elaborated since), Yosys elaboration of the unit gave 2,570 flop bits in chiplet-io, 2,048
of them the held beat's data, the two rotator stages and the residue. The write engine has
three instances.

Timing
------

Not measured (no synthesis run of this unit). By construction, per stage: stage 0 holds the
16-to-1 select of the shown plan by the beat's channel, two 7-bit compares of the remaining
bytes against the word capacity and the next-state select, and, in the rotator's first stage,
the rotate amount (6-bit subtract) driving three 2:1 levels after the hold/source select; the
slot code (a 4-bit test for ERR_OK and a select, after the channel select of the context) runs
beside the word compares; the code lane's subtract (``src_err_lane - beat_k``, 7 bits, from
the beat register or the held beat and the held byte count) runs beside ``rem`` =
``count - beat_k``, and its compare with ``cap`` beside the compare of ``rem`` with ``cap``
(``fits``); the placed bytes' code then takes that compare, ``fits`` and the in-plan
continuation test (the same terms that choose ``d_cur``), a 2:1 select and the first-code
select into the operation register and ``plan_code_q`` of stage 0, shallower than the
``d_cur`` select and the 10-bit plan byte-count add behind it; stage 1 holds the 48-bit
descriptor count add and the rotator's second three levels; stage 2 holds the residue/rotated
lane select of the output word and the stall (allocation check, 16-to-1 credit select).
``wal_src_ready`` depends on the stall, so the buffer's ``buf_wal_free`` and credit flops
reach the source ready through a few gates.

Assertions
----------

- ``ut_wr_align_chk`` (bound to ``ut_wr_align``): source valid held with a stable beat until
  ready unless its channel drains or its ``wal_src_desc`` is low (the ingress port withdraws
  its offer then, see :doc:`stream`); count at most ``DATA_BYTES`` and a partial beat before
  TLAST flagged ``keep_err``; no beat of another channel offered while a packet is open (from
  a taken beat without TLAST to the taken TLAST beat), except while the open packet's channel
  drains, which ends the packet (``a_src_one_packet``); no beat of a draining channel taken;
  pops only of shown plans, at most one per cycle, never in a cycle
  the channel's cut is visible; cuts one-cycle pulses; a popped plan fits one slot; allocation
  only with ``buf_wal_free`` and the channel's credit, inside the share; per slot: no second
  allocation before its done, one done per allocation, writes only to an allocated slot not
  yet done, beats written in order once each, a done slot holds exactly the beats of its
  bytes; the plans popped by a channel (except those popped by a null slot) are matched in
  order to its data slots: writes within the plan's beat count, done bytes never above the
  plan's, address, FIXED and channel equal, a slot short of its plan only with ``desc_end``
  and EOP, a full ``desc_last`` plan ends its descriptor; a null slot allocated and done in
  one cycle without a write; a drop only for a draining channel and an open slot;
  ``desc_bytes`` at least the slot's bytes; EOP only with ``desc_end``; a channel is busy
  while it holds a slot (a slot left without its done while the channel reports idle fails),
  while a plan it popped for bytes has no slot yet, and while its cut is visible.
  Ingress writer: a partial beat before TLAST has ``keep_err``; ``src_err`` is ERR_OK. Copy
  writer (``COPY``): no ``keep_err``, a last beat holds at least one byte, an offer is held
  until taken unless its channel drains; no null slot (``a_cp_no_null``); every data slot
  holds all the bytes of its plan (``a_cp_full``: the last beat did not come before the plan
  end); a descriptor end only on its ``desc_last`` plan, with EOP (``a_cp_end``: the last
  beat ends on the last byte of the descriptor's last plan); ``desc_bytes`` equal to the sum
  of the bytes of the descriptor's plans, summed at the pops (``a_cp_desc_bytes``).
- ``ut_wr_align_dp_chk`` (bound to ``ut_wr_align_dp``): the rotator output valid equals the
  stage-2 valid; a stalled operation stays in place; a drop only for an open slot.
- ``ut_byte_rotator_chk`` (bound to the rotator): every rotated beat against a reference.

What was run
------------

No record on this page covers the latency copy writer or the parked context of the copy
writers (revision ``e7b712b`` and later); the suite's runs of those revisions are in the
README (Build and test).

Slot codes per byte (``src_err_lane``), recorded with revision ``5887c67`` (the suite run
with ``5764c5d``), both configurations, ingress and bulk copy writer:

- The unit bench ``dv/unit/wr_align`` (seeds 1 to 3 of each configuration): 6 of 6 pass. Its
  copy phases put the read code's start on a random byte: on half of the coded descriptors
  at a random lane of the first coded beat (``src_err_lane``), the later beats coded from
  lane 0, and its reference model gives a slot the code only if it holds a byte from that
  lane on; each run must see codes starting above lane 0 and slots holding bytes of a coded
  beat before its code lane (chiplet-io seed 2: 1,102 and 343). The bench's busy check
  restarts its count in cycles where the buffer shows no free slot or a credit low (an
  operation of a drained channel may wait in stage 1 behind another channel's allocation
  stalled on its credit, and busy covers stage 1, see `Busy vector`_).
- A copy of the RTL whose control stage gives the code to every placed byte of a coded beat
  (``src_err_lane`` ignored), run with the bench without the busy-check restart: 6 of 6
  fail with wrong slot codes in the copy phases (255 to 553 errors per run, e.g. chiplet-io
  seed 2: first a slot with RD_SLAVE where ERR_OK is expected).
- Top-level tests with both writers (``mm2mm_*``, ``perf_copy*``, ``lat_class_*``,
  ``mixed3_random``, ``mixed_random``): 63 of 63 pass, ``mm2mm_err_order_tight`` among
  them. The project's suite once (every unit bench and top-level run of both
  configurations, the S2MM tests with the ingress writer among them): 363 passed, 0 failed.
- ``make lint``: pass. ``make elab`` (Yosys ``read_slang`` of the whole design): pass.

The copy writer before the per-byte slot codes (revision ``fe24242``; the suite run
recorded with ``8f5d8d1``; both writers, slot codes, ``COPY``):

- Lint of ``ut_wr_eng`` alone (the aligner's two instances inside it) with ``rtl/pkg``,
  ``rtl/common``, ``ut_sched_wrr``, ``ut_sched_arb``, ``ut_sched_wr``, ``rtl/wr/wr.f`` and
  every checker (``rtl/common/common_chk.f``, the two scheduler checkers, ``rtl/wr/wr_chk.f``),
  both configurations: Verilator ``-Wall`` with ``lint/verilator.vlt`` (and
  ``-Wno-SYNCASYNCNET``, the warning any unit linted alone with its checkers gives on
  ``rst_n``) clean; slang clean. Verible format check of ``rtl/wr`` and ``dv/unit/wr_align``:
  clean. No Yosys elaboration of the unit alone was run on that revision.
- On the committed design with the copy path integrated (both instances inside the write
  engine at the top level), both configurations: ``make lint`` (Verilator ``-Wall`` and slang
  on the whole design with the checkers, Verible format, the C driver) and ``make elab``
  (Yosys ``read_slang`` of the whole design) pass; the project's suite (``make test``): 361
  runs passed, 0 failed, and the two known failures of ``dv/known_issues.list``,
  ``mm2mm_err_order_tight`` in both configurations (read codes are carried per read burst
  and packed beat, not per byte, so a read error is reported ahead of a write error on
  earlier bytes of the same read burst). The S2MM tests run the ingress instance and the
  MM2MM tests (``mm2mm_*``, all pass but ``mm2mm_err_order_tight``; ``perf_copy``,
  ``perf_copy_stall``, ``lat_class_both``, ``mixed3_random``) the copy instance.
- The unit bench ``dv/unit/wr_align`` (``scripts/run_tests.py --only wr_align``, the three seeds
  of each configuration in ``dv/unit/unit.list``): 6 of 6 pass, also in that suite run. The
  bench instantiates both writers (``COPY`` = 0 with ``SLOT_BASE`` = 0, ``COPY`` = 1 with
  ``SLOT_BASE`` = ``WBUF_IN_SLOTS``); its sequencer, buffer and source models serve one at a
  time. Ingress phases (unchanged, with ``src_err`` = ERR_OK on every beat): random packets,
  halts and drains, the directed halt and drain cases, the throughput case. Copy phases, written
  from the copy-path section of :doc:`../interfaces`: 120,000 cycles of random copy traffic
  (each packet one descriptor of full beats with the rest in its last beat, last on the
  descriptor's last byte, offered once its descriptor is loaded and held until taken; in 20 to
  60 % of the descriptors a read code, RD_SLAVE or RD_DECODE, on every beat from a random beat
  on) with 16 halts and 16 drains in the middle of descriptors; the reference model predicts
  every slot, its ``pre_err`` as the first non-OK code of the beats that placed bytes in it, and
  reports any null slot of the copy writer; a directed halt (a copy descriptor loaded, the halt
  raised, its beats offered only then: it must end with all its bytes while halted); the 64 KiB
  throughput case at lane offsets 0, 1, 37 and 63 (modulo the data width), at most beats + 2
  cycles. Per seed in chiplet-io 9,273 to 13,774 copy packets, 5,571 to 10,775 slots with a read
  code, 19 to 28 copy descriptors ended while halted, 6 to 10 copy drop slots; link-bringup
  7,448 to 9,507 packets, 5,691 to 7,974 slots with a code, 22 to 27 ended while halted, 2 to 6
  drops. Copy throughput: chiplet-io 1,024 beats in 1,024 cycles, link-bringup 8,192 beats in
  8,192 cycles, at every lane offset.
- Faults injected into a copy of the RTL (never into the product), each run on the six
  listed runs: the copy beat's ``src_err`` ignored (all six fail: wrong slot codes); halt null
  slots in the copy writer (all six fail: ``a_cp_no_null``); the slot code not carried into
  the next plan at a look-ahead continuation (all six fail: wrong STREAM_FORMAT codes);
  the copy writer's context not closed by a drain (all six fail: the drained channel stays
  busy and never becomes quiet).

Earlier runs, on the unit before the copy writer and the slot codes (revision ``5b74904``;
not repeated since except as the ingress phases above): a private bench (the forerunner of
``dv/unit/wr_align``) on seeds 1 to 20 with 60 phases per channel in both configurations,
starve phases (packets running out of descriptors, halts, drains and resumes), the
``+bad`` source that breaks the one-packet rule (reported by ``a_src_one_packet``), Yosys
elaboration of the unit in both configurations, and fault injections (busy of a held beat,
halt nulls of an open packet, ``wal_src_desc`` under halt, drain of the held beat and of the
open packet, wrong rotation for ``keep_err`` beats, no look-ahead, in-plan continuation
without the last-word check, the format flag of empty beats, no cut at an empty TLAST, EOP
before the TLAST byte, the residue reload, the halt null pop, no drain drop, no credit
check, the descriptor count across the look-ahead, a held TLAST beat, no discard of a
draining channel's operations, no cut block of the shown plan, a wrong plan byte count):
all detected then, except ignoring the channel in the ``desc_first`` term (equivalent) and
a beat of another channel taken while a packet without a descriptor is open (unreachable
from a source that keeps the contract).

Not covered
-----------

- Reset in the middle of traffic.
- The ingress port and the copy packer themselves: the bench's source follows their rules as
  written in :doc:`stream` and in the copy path of :doc:`../interfaces` (one packet at a time;
  ingress offers withdrawn while ``wal_src_desc`` is low or the channel drains, whole-packet
  drops; copy offers held, each descriptor one packet of full beats); neither has run with the
  aligner in this bench (both run with it in the top-level tests). Copy beats with fewer than
  ``DATA_BYTES`` bytes before the last (the aligner takes them, the bench does not make them)
  and keyhole sources (the packer's business) are not in the copy phases.
- Both instances active in the same cycle: the bench drives one at a time (the two together
  run only inside the write engine, see :doc:`wr`, and in the top-level tests with S2MM and
  MM2MM traffic at once, such as ``mixed3_random``).
- A source that breaks the copy contract (last before or after the plan end): only the
  assertions ``a_cp_full``, ``a_cp_end`` and ``a_cp_desc_bytes`` cover it; no bench case
  drives it.
- That ``wal_busy`` is high whenever the aligner holds work is checked only through the
  checker (held slots, popped plans without their slot, visible cuts); an open descriptor
  between two plans (``desc_open_q`` without a plan in use) is not checked as busy by the
  bench.
- Timing of the unit (no synthesis run).
