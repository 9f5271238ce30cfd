Write engine (wr)
=================

Function
--------

``ut_wr_eng`` moves the bytes of the write side into memory over the data port's AW, W and B
channels. A write aligner turns a lane-0 packed byte stream into destination-aligned beats
for the write burst plans of the write-side address generator (:doc:`seq`), one plan per
write burst; the beats of a burst collect in one slot of the write buffer; a slot is issued
only when it is complete, so W streams the burst without a gap; AWID is the channel, so each
channel's B responses return in order; the descriptor's response (bytes, EOP, first failing
code) goes to the completion writer after its last B.

There are two writers, each an aligner instance with its own share of the write buffer: the
ingress writer, fed by the ingress port, for S2MM channels (slots 0 to WBUF_IN_SLOTS-1), and
the copy writer, fed by the copy packer, for MM2MM channels (slots WBUF_IN_SLOTS to
WBUF_SLOTS-1). From the complete slots on, the two are one engine: one AW arbiter over all
channels, one W stream that reads either share, one B tracking; an MM2MM descriptor is
written, answered and ended as an S2MM descriptor.

=================  ========================================================================
Module             Content
=================  ========================================================================
ut_wr_eng          instances and wiring of the blocks below, busy vector
ut_wr_pkg          sizes, internal types and code functions of the blocks below
ut_wr_align        write aligner: packed beats and plans in, slot beats out; descriptor
                   ends, early packet ends, halt cuts, slot codes, drain (one instance per
                   writer: ``COPY`` = 0 ingress, ``COPY`` = 1 copy)
ut_wr_buf          write buffer: one ``ut_ram_1r1w`` and one free list per writer share,
                   per-channel lists of complete slots (both writers), slots held per
                   channel (credits), the latency reserve of each share
ut_wr_issue        AW arbitration (``ut_sched_wr``), AW register with a bulk and a
                   latency-class AW queue, W queue (in AW presentation order), W read
                   pipeline and W output register
ut_wr_btrack       bursts awaiting B per channel, first failing code per descriptor, the
                   response register to the completion writer
ut_wr_free         free list (slots of a share, B-tracking entries): FIFO of indices in
                   flops, one allocation and two frees per cycle
ut_sched_wr        (rtl/sched) AW arbiter: latency class, four levels, weighted round-robin
=================  ========================================================================

Each block has its checker (``<block>_chk``), bound to it.

Interfaces
----------

See :doc:`../interfaces` (write side). Inputs: ``regs_all_cfg`` (``lat_class``, ``prio``,
``weight``, ``wr_credits``, ``attr``, ``dir``), ``ctl_all_cmd`` (``halt``, ``drain``), the
ingress beats ``ingr_wr_valid`` / ``ingr_wr_beat``, the copy beats ``cp_wr_valid`` /
``cp_wr_beat`` (``pkt_beat_t``), the plans ``seq_wr_plan_valid`` / ``seq_wr_plan`` and
``seq_wr_desc``, the data port's AWREADY, WREADY and B. Outputs: ``wr_ingr_ready``,
``wr_ingr_desc``, ``wr_cp_ready`` (a function of the copy aligner's and the buffer's flops
and of ``cp_wr_beat.chan``, never of ``cp_wr_valid``), ``wr_seq_plan_pop``, ``wr_seq_cut`` /
``wr_seq_cut_tag``, the data port's AW and W (from flops) and BREADY (high out of reset),
``wr_cpl_rsp_valid`` / ``wr_cpl_rsp``, ``wr_ctl_busy``.

Write aligner
-------------

Microarchitecture: :doc:`wr_align`. This section gives the rules of the ingress writer; the
copy writer is the same aligner with the differences of the next section.

Input: one packed beat per cycle (``in_beat_t``: ``count`` bytes in lanes 0 to count-1, any
count from 0 to DATA_BYTES on any beat, TLAST, channel, ``keep_err``). The ingress writer
works on one packet at a time (packets of different channels interleave only at TLAST, and
the ingress port drops only whole packets), so it has one open descriptor and one open slot
at most; while a packet is open in the aligner, a beat of another channel is not taken.

For each plan of the packet's channel (address ``a``, ``n`` bytes, FIXED or INCR) the
aligner writes the plan's bytes into one write-buffer slot: INCR byte ``i`` of the plan goes
to beat ``((a mod DATA_BYTES) + i) div DATA_BYTES``, lane ``(a + i) mod DATA_BYTES`` (shifts
and masks, DATA_BYTES is a power of two); FIXED byte ``i`` to beat ``i div DATA_BYTES``, lane
``i mod DATA_BYTES``. The plan is popped with its first byte and kept in the aligner, so the
sequencer shows the channel's next plan while the slot fills; the slot is allocated with its
first write (the word holding the plan's first byte, once that word is full or the packet
ends), so a slot is held from its first written word on. The byte rotation runs through a
pipelined byte rotator (at most three 4:1 multiplexer levels per stage at 500 MHz) with a
residue register, so that a stream of full beats to an unaligned destination moves one beat
per cycle. A plan whose bytes are all written completes its slot (``wslot_meta_t``,
``bytes = n``); the next plan continues the same byte stream (rows of a 3-D destination are
joined without losing a byte). A beat that crosses into the next plan continues in the same
cycle when that plan starts at lane 0 (4 KB and burst-limit splits inside a row); at a new
lane offset (row end, descriptor boundary) the beat is held and finished in the next cycle.

Descriptor ends. The aligner counts the bytes of the open descriptor (48 bits).

- The plan with ``desc_last`` completes: the descriptor ends with its full byte count and
  EOP = 1 if the beat holding its last byte has TLAST and no byte of that beat is left, else
  EOP = 0 (the packet continues in the channel's next descriptor).
- TLAST arrives before the descriptor's last plan is complete: the open slot (if any) is
  completed with the bytes written so far (the burst is trimmed) and ends the descriptor
  with EOP = 1 and the bytes received; the rest of the descriptor is cut: the aligner sends
  ``wr_seq_cut`` with the descriptor's tag and takes no further plan of that tag. This also
  holds when the TLAST byte is the last byte of a plan that is not ``desc_last``.
- A TLAST beat with no byte (count 0) when no slot of the descriptor is open: the end of
  the descriptor is carried by a null slot (``bytes = 0``, allocated and completed in one
  cycle, no data, no AW). If the descriptor has received no byte yet, it ends with 0 bytes
  and EOP = 1. The shown plan is popped when it is the descriptor's last plan, otherwise the
  descriptor is cut.
- Halt (``ctl_all_cmd.halt``) of a channel with no open packet in the aligner: each
  descriptor of the channel that has received no byte is ended at once by a null slot with
  0 bytes and EOP = 0, and cut (popped instead when its shown plan is its last). A packet in
  progress (its first beat taken, its TLAST beat not yet placed) continues through the
  channel's accepted descriptors to its TLAST or until they are full; then the channel has
  no descriptor and the rest of the packet waits at the ingress port (also in drop mode,
  which drops only packets whose first beat finds no descriptor). Bytes of a beat already
  taken that pass the last descriptor wait in the aligner for the channel's next descriptor
  (the port is then blocked). Bytes that wait for a descriptor are not work of the channel:
  they do not count in ``wr_ctl_busy``, so a halted channel reaches STOPPED; a drain or
  abort discards them.
- ``keep_err`` on a beat: its ``count`` leading bytes are written as usual, every slot that
  receives them carries ``pre_err = ERR_STREAM_FORMAT`` (a beat without bytes marks the
  open or next slot of the descriptor).

Readiness. ``wr_ingr_ready`` is high when the beat's bytes can go on: the channel's plan in
use is open in the aligner or its next plan is shown (``seq_wr_plan_valid``, no cut of the
channel visible), no beat held in the aligner waits to be finished, no halt null slot is
issued in this cycle, the channel does not drain, and the pipeline does not stall; the
pipeline stalls while an allocation waits for a free slot of the writer's share or for the
channel's credit (fewer slots held than its ``wr_credits`` and, for a channel outside the
latency class, a slot of the share outside its latency reserve; see Write buffer). It is a
function of the aligner's and the buffer's flops and of the offered beat's channel (not of
``ingr_wr_valid``).

``wr_ingr_desc[c]`` (from flops): the aligner is inside a descriptor of ``c``, or the
sequencer shows one (``seq_wr_desc[c]``) and the channel is not halted, or is halted with a
packet of ``c`` in progress. The ingress port offers a beat of ``c`` only while it is high.

Drain of a channel: the open slot of the channel, if any, is completed with ``drop = 1``
(freed without AW, no response); the open descriptor is forgotten without a response; plans
are not popped (the sequencer drops them); beats of the channel are not offered by the
ingress port while ``drain`` is high; bytes of the channel held in the aligner are
discarded (a remainder that waits for a descriptor holds no slot: nothing is allocated or
completed for it and no response is given). The drain also ends the channel's open packet
in the aligner, so that the next beat, after the ingress port has discarded the rest of the
packet, may be of another channel.

Copy writers
------------

Two copy writers, one per copy lane (:doc:`../interfaces`, copy path): the bulk copy writer
``u_cp_align`` (MM2MM channels with ``QOS.LAT_CLASS`` = 0, beats ``cp_wr_*`` from the copy
packer ``u_pack_cp``) and the latency copy writer ``u_cl_align`` (MM2MM channels with
``QOS.LAT_CLASS`` = 1, beats ``cl_wr_*`` from the latency copy packer ``u_pack_cl``), both
``ut_wr_align`` with ``COPY`` = 1 and everything below. The engine masks the plan interface
per writer with the channel's direction and class (shadows loaded while the channel is
STOPPED): ``seq_wr_plan_valid`` and ``seq_wr_desc`` of S2MM channels to the ingress writer,
of MM2MM bulk channels to the bulk copy writer, of MM2MM latency-class channels to the
latency copy writer; the three pop and cut vectors are ORed (disjoint channels, asserted).
The bulk copy writer allocates the copy share's bulk slots, the latency copy writer the copy
share's latency slots (Write buffer, below); each has its own buffer port. A drain, abort
or error-halt of a channel acts in the writer of its lane only.

Microarchitecture: :doc:`wr_align` (instances ``u_cp_align`` and ``u_cl_align``, ``COPY`` = 1).

Two contexts. Each copy writer's input is fed by its lane's merge from two sources (the
copy packer and the fill generator, each one descriptor at a time), which alternate by write
burst. The control stage therefore keeps a second, parked context: packet, descriptor and
held beat flags, channel, slot code of the next slot and the held beat with its bytes placed,
and the dp stage a descriptor byte count per context (the operation carries its context's
number). A context is parked only at a burst boundary: no plan in use, so no slot is open
for it, the residue holds none of its bytes and the word, fill lane and plan counters are
free. A beat offered of the parked context's channel, or of a new channel while the active
context holds another channel's packet (none parked), exchanges the two contexts in one
cycle without an operation (the beat waits); a drain of either context's channel forgets
it, as it forgets the active one. ``cp_wr_yield`` (the merge: the other source waits) stops
the look-ahead, so that the burst in progress ends at a boundary: the beat that would have
continued into the next plan is held (its rest placed after the swap back, with a new
rotation). ``wr_cp_bound`` (no plan in use in the active context, a flop) tells the merge
when it may turn. The latency copy writer has the same logic with ``cl_wr_yield`` and
``wr_cl_bound``; the ingress writer has one source and never swaps (its yield is tied low).

Copy writer
-----------

Microarchitecture: :doc:`wr_align` (instance ``u_cp_align``, ``COPY`` = 1).

Input: the copy packer's beats (``pkt_beat_t``), mapped to ``in_beat_t``: data, count, last,
channel, ``keep_err`` = 0, ``src_err`` = the beat's ``err`` (the read code of the descriptor
up to the beat's last byte: the code of its first failing read beat, from that beat's bytes
on) and ``src_err_lane`` = its ``err_lane`` (the first lane that carries it); ``desc_ends``
and ``desc_errs`` are not used. Each copy descriptor is its own packet: its beats come
together in the copy order, ``last`` on the beat with its last byte. The bytes of a copy
descriptor are exactly the bytes of its plans (same ``x_len``, ``y_count``, ``z_count`` on
both sides), so ``last`` falls on the last byte of the descriptor's last plan: the copy writer
makes no trimmed slot, no cut and no null slot, and each descriptor ends by the completion of
its ``desc_last`` plan with its full byte count (asserted in ``ut_wr_align_chk``). EOP on that
slot is 1; the completion writer uses the descriptor's EOP flag for MM2MM, not ``eop`` of the
response.

Plans. Both writers take the plans from the one per-channel plan interface: the engine masks
``seq_wr_plan_valid`` and ``seq_wr_desc`` per writer with the channel's direction
(``regs_all_cfg[c].dir``: S2MM to the ingress writer, MM2MM to the copy writer), so each
writer sees, pops, cuts and null-ends only its own channels. The pop and cut vectors of the
two are ORed into ``wr_seq_plan_pop`` and ``wr_seq_cut`` (the cut tag is the copy writer's
where it cuts); ``ut_wr_eng_chk`` asserts that the two never pop or cut the same channel in
one cycle and that each pops only its direction. The direction is a shadow loaded while the
channel is stopped, so it does not change while a channel has plans or slots.

Errors. The data of a failing read beat is written (the read channel delivers it). A slot's
``pre_err`` is the first non-OK code of the bytes placed into it (:doc:`wr_align`, slot
codes): the read code of its bytes, which comes before the slot's own write response. The
precision is the byte: the landing buffer keeps each burst's first failing beat
(``err_beat``), the copy packer gives the code to that beat's bytes and every later byte of
the descriptor and marks the first lane that carries it in each packed beat (``err_lane``),
and the copy aligner gives a slot the code only if it holds a byte from that lane on, so a
packed beat whose bytes straddle two slots gives its code to the first slot only when that
slot holds a failing byte. The B tracking merges, per descriptor in burst order, each slot's
``pre_err`` and then its B code, so the descriptor's code is the first failing event in
transfer order: a read error of bytes in an earlier or the same slot wins over a write
error of that slot, a write error of an earlier slot wins over a later read error, also
when the two bytes lie in one read burst or one packed beat.

Readiness: ``wr_cp_ready`` as ``wr_ingr_ready`` for the copy aligner, without halt null
slots (a halted copy channel keeps taking the beats of its accepted descriptors).

Halt, drain, abort. Halt has no effect in the copy writer: the channel's accepted
descriptors are finished with their bytes. Drain of a copy channel: its open slot is
completed with ``drop = 1``, its operations in the aligner pipeline are discarded, and its
context (packet, descriptor, plan in use, held beat, slot code) is closed in the first cycle
of the drain although no further beat of the channel arrives (the copy packer discards the
drained channel's data); its complete slots not yet issued are freed without AW as they
reach the AW side; bursts already issued finish their W beats and B; no response is given.
Abort acts through drain and touches no other channel.

Fill generator and merge
------------------------

Fill descriptors (:doc:`../formats`, fill descriptors) are written by the copy writer
without a read. Two modules in ``rtl/fill/``, instanced at the top level in front of a copy
writer input (:doc:`../interfaces`, fill path), make their bytes: ``ut_fill_gen`` turns each
fill command into the lane-0 packed stream of the descriptor's bytes, exactly as the copy
packer would give a copy descriptor of the same length, and ``ut_fill_merge`` joins that
stream with the copy packer's at write-burst boundaries (the copy writer keeps a context
per source, below). A fill descriptor has the plans, slots, bursts, B tracking and response
of a copy descriptor. Both modules have a parameter ``LANE`` (``FILL_LANE_BULK``, ``FILL_LANE_LAT``,
``FILL_LANE_ALL``): the generator takes the commands of the channels of its lane only, so
one generator and one merge stand in front of each copy lane's writer input: ``u_fill_gen_cp``
and ``u_fill_merge_cp`` (``FILL_LANE_BULK``) before the bulk copy writer, ``u_fill_gen_cl``
and ``u_fill_merge_cl`` (``FILL_LANE_LAT``) before the latency copy writer. A fill of a
latency-class channel therefore takes the latency copy lane and never waits for a bulk copy
or fill; inside a lane a fill and a copy of different channels alternate by write burst, so
neither waits for more than the other's burst in progress.
``FILL_LANE_ALL`` (every MM2MM channel) serves a design with one copy lane and is not used
at the top level.

Generator (``ut_fill_gen``)
   - Command registers, one per channel (valid flag with reset, fields with an enable):
     loaded from ``seq_fill_cmd`` in the cycle after acceptance for a channel of the lane,
     with FILL_MODE, FILL_PATTERN, the beat count less one (``(bytes - 1) div DATA_BYTES``,
     one 48-bit decrement and a shift) and the last beat's byte count (``bytes mod
     DATA_BYTES``, 0 meaning DATA_BYTES). ``fill_seq_room[c]`` = the channel is of the lane,
     its register is empty and ``seq_fill_cmd`` holds no command of ``c``.
   - Pick: a round-robin arbiter (``ut_rr_arb``) over the channels whose register is full,
     whose plan-queue head is the fill's first plan (``seq_fill_head[c]``), which wait for no
     earlier pick's first-plan pop and do not drain and whose rate regulator consents
     (``rate_fill_ok[c]``, registered; high for every channel whose regulator is off), while
     the generator has no fill in progress. A fill held by its regulator keeps only its own
     channel's later descriptors waiting: the other channels' fills are picked and the lane's
     copies pass the merge (:doc:`sched`, rate regulators, fills). The pick is shown to the
     regulator (``fill_rate_pick``, the one-hot grant, in the pick cycle) and the picked
     fill's channel and size in the next cycle (``fill_rate_valid``, ``fill_rate_chan``,
     ``fill_rate_beats_m1``, ``fill_rate_last``: the generator register, not yet stepped),
     for the fill to pay its bytes; ``fill_rate_want[c]`` (the pick request without the
     consent) feeds the held counter. The pick frees the command register (the sequencer may accept the channel's
     next descriptor) and loads the generator register through an AND-OR select on the
     one-hot grant; it sets the channel's pop-wait flag, which clears with the pop of a plan
     of ``c`` while ``seq_fill_head[c]`` is high (the fill's first plan) or with a drain.
   - Generator register (valid with reset): channel, mode, pattern, the 32-bit value of
     the beat's first word (mode 2: seed + beat x DATA_BYTES / 4), beats left less one and
     the last count. Each cycle in which the output register can load, it gives one beat and
     steps (one 32-bit add for the next word value, one decrement of the beat count); the
     last beat frees it.
   - Beat data, byte ``k = beat x DATA_BYTES + lane``: mode 0 the constant byte in every lane;
     mode 1 the pattern in every 8-byte group (DATA_BYTES is a multiple of 8, so byte ``k``
     of the beat is pattern byte ``k mod 8``); mode 2 word ``j`` of the beat (lanes ``4j`` to
     ``4j + 3``) = first-word value + ``j``, DATA_BYTES / 4 parallel 32-bit adds of a
     constant. ``count`` = DATA_BYTES, or the last count on the last beat, which has ``last``
     and ``desc_ends`` = 1; ``err`` ERR_OK, ``err_lane`` 0, bytes above ``count`` zero.
   - Output register (valid with reset): ``fill_mrg_valid`` / ``fill_mrg_beat``, loaded while
     empty or taken. A beat of a draining channel is not offered and is dropped.
   - Latency: command in the cycle after acceptance, pick one cycle after the register and
     the head allow it, first beat offered two cycles after the pick; then one beat per
     cycle while the merge takes them. One cycle between two fills (the pick waits until the
     generator register is free).
   - Drain of ``c``: its command register, pop-wait flag, a fill of ``c`` in the generator
     register and a beat of ``c`` in the output register are dropped; no response (the
     write engine and the sequencer drop the rest). ``fill_ctl_busy[c]``: the command
     register, the generator register or the output register holds ``c``.

Merge (``ut_fill_merge``)
   - Design. A regulated fill must not wait behind a whole copy descriptor of another
     channel, and a copy must not wait behind a whole fill. The merge therefore turns between
     its two sources at write-burst boundaries, not at descriptor boundaries, and the copy
     writer keeps a second context for the descriptor that is not being fed (Copy writers,
     two contexts, below). Of the two designs considered, a context per source in the copy
     aligner was taken: it is a copy of the control stage's context registers and a second
     descriptor byte count, and leaves the write buffer, the AW side and the B tracking
     unchanged. A generator producing destination-aligned bursts into the copy share through
     a path of its own would have needed a second writer port into the copy share, a second
     allocation path and a second rotation of the pattern, for no gain in the switching rule.
   - State: a select register (packer or generator, reset: packer), the open descriptor of
     each source with its channel (set by a taken beat without ``last``, cleared by a taken
     ``last`` beat or when its channel drains), a ``took`` flag (the selected source has had
     a beat taken since it was selected), the yield register and the packer's hold flag.
   - May pass: a generator beat of ``c`` unless a copy descriptor of ``c`` is open; a packer
     beat inside its open descriptor; a packer beat that opens a descriptor of ``c`` only while
     ``seq_wr_plan_valid[c]`` is high, ``seq_fill_head[c]`` low and no fill of ``c`` is open when
     first offered, and then while it stays offered (the hold flag with the channel; the
     plan-queue head may change meanwhile by a late pop of the channel's previous plan).
   - Switch: the select turns to the other source only while the copy writer has no plan
     in use (``wr_cp_bound``, from the writer's flops), when the other source may pass and
     the current one either has gone (the yield register is high) or may not pass. The turn
     takes effect in the cycle it is decided (``cp_wr_beat`` is the multiplexer of the two
     sources' flops by the select register and the turn, both from flops). The yield register
     (``cp_wr_yield``) is ``took`` and "the source not selected may pass", registered: while
     it is high the copy writer makes no look-ahead into the next plan, so the burst in
     progress ends at a boundary (the beat that crosses into the next plan is held there,
     in the writer's context) and the turn follows. So, with both sources offering, fills
     and copies alternate by write burst; a source that may pass waits for at most the
     other's burst in progress (and, when it started to wait in the cycle of a look-ahead,
     the next burst, entered before the yield was seen): asserted as at most
     ``2 x BURST_BEATS + 4`` beats of the other source taken while it waits.
   - Readies: each source's ready is ``wr_cp_ready`` under its pass terms and the turn rule
     evaluated as if its own beat were offered, so it never depends on its own valid.
     An offered packer beat is withdrawn only by a turn at a boundary under yield (the copy
     writer's checker allows exactly that); the packer keeps it and offers it again after the
     generator's burst, when its rule is applied again.
   - Cost: a turn that needs the writer's contexts exchanged costs one cycle (the swap);
     a copy beat held at the burst end under yield costs one cycle when it resumes (the
     rotation for the next plan), as at a row end.
   - The ordering of fills and copies of one channel follows from these rules and the
     generator's pick (:doc:`seq`, fill descriptors, where it is proved): a source's beat of
     ``c`` never passes while the other source's descriptor of ``c`` is open, so the two
     sources' descriptors of one channel never interleave; different channels' do.

Throughput. The generator gives one beat per cycle and needs no landing slot, read burst or
read latency, so a fill is bounded by the copy writer and the write side alone: the copy
share of the write buffer (less its latency reserve), the bursts between AW and B
(``WR_BURSTS``) and the write latency. The target (chiplet-io): a 64 KiB fill at 40-cycle
write latency sustains at least 0.9 write beats per cycle (first AW to last B), and a fill
on one channel beside egress on another leaves the egress figures unchanged (the fill uses
none of the read side).

Checkers: ``ut_fill_gen_chk`` (handshakes: output valid held until taken unless its
channel drains, payload stable; a command register loads only while empty; picks only under
the pick rule, one-hot, only while the generator is free; per descriptor, from each pick,
the number of beats, ``count`` on every beat, ``last`` only on the final beat and the data
of every byte against the formula of the fill mode computed in the checker;
``fill_seq_room``), ``ut_fill_merge_chk`` (at most one source taken per cycle and it is the
selected one, the output beat equals it; the select turns only while the writer has no plan
in use; an opening packer beat only under the plan-head rule and with no fill of its
channel open, a generator beat only with no copy of its channel open; an offered packer
beat withdrawn only by a turn at a boundary under yield; inside a source's open descriptor
every beat taken from it is of its channel; the switching rule: a source that may pass
waits for at most ``2 x BURST_BEATS + 4`` beats of the other). The copy writer's checker
(``ut_wr_align_chk``) adds: at most two open packets, a context swap only at a burst
boundary and without a beat taken, no look-ahead operation while ``cp_wr_yield`` is high.
Both are bound in ``rtl/fill/fill_chk.f``.

What was run for the fill path (both configurations, every checker bound, the suite's
build and run options): ``make lint`` (Verilator ``-Wall``, slang, Verible format) and
``make elab`` pass. The directed smoke tests of ``dv/tests/tests_fill.list`` (seed 1, 12
runs) pass. ``fill_smoke``: on two MM2MM channels, fills of the three modes
(1-D and 3-D, unaligned heads and tails, a 4 KB crossing, a keyhole destination, a source
address beyond the address space) between copies of the same channel, back-to-back fills,
and the early codes (FILL_MODE 3 and a fill on an MM2S channel: DESC_FORMAT; zero X_LEN:
INTERNAL; destination beyond the address space: WR_DECODE); every data-port write matched
the expected bursts and bytes (chiplet-io 78 of 78, link-bringup 648 of 648), every record
matched, and every destination byte was compared with the formula after the test. The
expected bytes are the test's own computation of the formula; the reference model has no
fill yet, so the test asks it to predict a copy of the same destination shape from a
scratch area holding those bytes (same plans, bursts and record by the specification).
A fault planted in a copy of the generator (word 1 of each beat one too high in mode 2),
built without the checkers, was caught by the memory scoreboard. ``fill_perf_smoke``,
chiplet-io: a 64 KiB fill at 40-cycle write latency, 1,024 W beats in 1,067 cycles from
the first AW to the last B, 0.959 write beats per cycle (target 0.9), no read; link-bringup
(logged): 8,192 beats in 50,178 cycles, 0.163 (2 write bursts in flight, as for its copies).
``fill_drain_smoke``: a drain in mid-fill (a fill of 32 bursts at write latency 300, a fill
and a copy behind it) gave STOPPED with nothing outstanding, no record, a prefix of the
fill's bursts and no write after STOPPED; a fill posted on another channel after the drain
completed; after an abort a fill and a copy of the channel completed.
``fill_egress_smoke``: a 64 KiB egress transfer at read latency 100 on one channel, posted
just after two 64 KiB fills of another channel (write latency 40): 1,024 beats in 1,024
cycles in chiplet-io (the perf_egress figure; how much of the egress overlapped the fills
was not measured, the fills' 2,048 beats take at least 2,048 cycles from about the same
start); link-bringup 1,024 beats in 6,820 cycles, as perf_egress there.
``fill_mix_smoke``: fills of the three modes and copies of a latency-class MM2MM channel,
fills and copies of a bulk MM2MM channel and, in chiplet-io, three S2MM packets of a third
channel at the same time; a fill with SLVERR on its second burst (WR_SLAVE) and one with
DECERR on its first (WR_DECODE), later bursts written: every record, write and byte
matched (chiplet-io 77 of 77 writes, link-bringup 89 of 89). ``fill_halt_smoke``: RUN = 0
in the middle of eight descriptors of four bursts, fills and copies in turn (read latency
200, write latency 100): STOPPED with nothing outstanding, 1 to 7 records in order with all
their bursts answered, the other descriptors not started, and all of them completed after
RUN resumed them.
The copy tests with the merge in front of the copy writer: ``mm2mm_*``, ``perf_copy``,
``perf_copy_stall``, ``perf_copy_egress``, ``mixed3_random``, ``mixed_random``,
``lat_class_*``, ``req_*_cp`` and ``lbuf_lend_*``: 88 passed, 0 failed, and
``lat_class_both`` (chiplet-io) its listed known failure with the same figures (20 to 22
cycles, 84 in one sample); ``perf_copy`` 0.946 / 0.947 and 0.932 / 0.932, sixteen
descriptors 0.936 / 0.937, ``perf_copy_stall`` 0.946 / 0.946 and 0.931 / 0.931, and
``perf_copy_egress`` 1,024 beats in 1,228 cycles. A merge without the hold flag, which
withdraws a packer beat it has offered when the plan-queue head changes under it (a late pop
of the channel's previous plan, then no plan shown yet), failed ``mixed3_random``
(chiplet-io, seeds 1 and 2) through the copy aligner's ``a_src_hold``.

Burst interleaving of the copy lanes (the merge's turn at write-burst boundaries and the
copy writers' two contexts; both configurations, every checker bound, the suite's build
and run options, seed 1 unless stated): ``make lint`` (Verilator ``-Wall``, slang,
Verible format) and ``make elab`` pass. ``rate_fill`` passes in both configurations
(chiplet-io: the regulated fills 8.0000 bytes per cycle of 8, error -0.000 %, the
unregulated 64 KiB copies 53.8 bytes per cycle, 108.5 % of what the fills leave of 0.9
write beats per cycle) and ``rate_fill_lane`` (copies of 8
bursts: 8.0010, +0.013 %, 108.6 %); link-bringup logs 0.5003 of 0.5 in both. Every test of
``tests_fill.list``, ``tests_filldv.list``, ``tests_rate.list`` and ``tests_cp.list``
passes in both configurations, and so do ``perf_copy`` (0.946 / 0.947 and 0.932 / 0.932,
sixteen descriptors 0.936 / 0.937), ``perf_copy_stall`` (0.946 / 0.946, 0.931 / 0.931),
``perf_copy_egress``, ``perf_egress`` (1,024 beats in 1,024 cycles), ``perf_fill`` (0.959,
0.959, eight fills 0.955), ``perf_fill_egress`` (1,024 beats in 1,024 cycles),
``lat_class_both`` (worst 6 cycles, target 8), ``mixed3_random`` (seeds 1 to 3 and 11,
chiplet-io also 4), ``mixed_random`` (1 to 3, 11), ``lat_copy_preempt``,
``lat_copy_random`` (1 to 3, 11), ``perf_lat_class``, ``lat_class_lb``, ``req_*_cp``,
``lbuf_lend_*`` and ``perf_copy_crc``, and the added seeds ``fill_random`` 4,
``fill_mixed`` 4 and 5, ``rate_fill`` and ``rate_fill_lane`` 2. These were run on the
built benches directly (the suite's plusargs and seeds), ``rate_fill`` and
``rate_fill_lane`` also through ``scripts/run_tests.py``; the unit bench ``wr_align``
passes its six runs. The ingress writer's tests (every test of ``tests_wr.list`` and
``tests_crcdv.list``) and ``ecc_wr``, ``tests_cov.list``, ``grp_smoke``, ``crc_smoke``
and every test of ``tests.list``, ``tests_rd.list``, ``tests_signoff.list``,
``tests_ecc_rd.list`` and ``tests_ecc_regs.list`` pass in both configurations on the same
build, and so does every chiplet-io test of ``tests_featdv.list`` (rate and group tests).
A context that holds its packet's last beat (a fill's last beat crossing a plan end with no
next plan shown yet) is never parked: no further beat of that channel would come to restore
it (``fill_random``, link-bringup, hung on a design that parked it). The unit bench of
the aligner (``dv/unit/wr_align``) drives one source with ``src_wal_yield`` low, so it
runs the copy writer without a swap; the swap, the yield hold and the restore are
exercised only by the top-level tests above (how often each case occurred was not
measured: no coverage run for it).

Not run or not built for the fill path: random fill tests (random shapes, offsets and
mixes), error-halt of a channel during a fill, other seeds, the reference model's own fill; no formal harness covers the fetcher, the sequencer or the
fill path; no synthesis (the generator's mode-2 beat has DATA_BYTES / 4 parallel 32-bit adds
into the output register, the merge adds a 16:1 plan-head select and an AND into the copy
packer's ready). The second copy lane (``FILL_LANE_BULK`` and ``FILL_LANE_LAT`` instances)
is not built here; its generator and merge are the same modules with the lane's parameter.

Weaknesses: one fill command register per channel, so a descriptor of a channel is not
accepted while a fill of that channel waits for its turn (behind the channel's earlier
copies), and back-to-back fills of one channel lose a few cycles at each boundary; the
generator runs one fill at a time with one cycle between fills, so short fills of many
channels reach about half a beat per cycle at most when each is one beat long. The burst
interleaving costs a cycle per context swap and a cycle for a copy beat held at a burst
end under yield (so two sources that both stream lose up to about two cycles per burst
pair; ``rate_fill`` leaves the copy 108.5 % of its share); the merge's turn is decided in
the cycle it takes effect, so the path from the sources' flops (valids, the packer's
channel and the plan-head select) through the beat multiplexer to the copy writer's ready
is longer than without the turn and was not synthesized on its own; the checker's wait
bound (``2 x BURST_BEATS + 4`` beats of the other source) counts beats, not cycles, so a burst that
waits for read data or slots keeps the other source waiting for as long (the burst in
progress is never cut); a packer beat withdrawn at a turn has the plan-head rule applied
again when offered again (conservative, not proved beyond the argument in :doc:`seq`).

Write buffer
------------

Latency copy part: the copy share's last ``WBUF_CP_LAT_SLOTS`` slot numbers,
``WBUF_CL_BASE = WBUF_SLOTS - WBUF_CP_LAT_SLOTS`` to ``WBUF_SLOTS - 1``, have their own RAM
(``WBUF_CP_LAT_SLOTS x BURST_BEATS`` words: 16 x 512 in chiplet-io, 4 x 64 in link-bringup),
their own free list and a third writer port, written only by the latency copy writer; the
bulk copy RAM and free list keep slots ``WBUF_CP_BASE`` to ``WBUF_CL_BASE - 1`` (its RAM
keeps the full share's depth; the words of the latency slots there are not used). The three
writer ports each take one allocation, one word and one completion per cycle; completions of
one cycle are of different channels (a channel has one writer). A W read selects the RAM of
its slot's part (the part index registered with the read). The copy share's bulk rule
becomes the split itself: a bulk copy channel can hold only the bulk part, a latency-class
copy channel only the latency part, so neither waits for a slot of the other lane; the
ingress share keeps its latency reserve as below.

Size: WBUF_BYTES = 8 KiB in chiplet-io (16 slots of one 512-byte burst), 256 bytes in
link-bringup (8 slots of 32 bytes), in two equal shares: the ingress share (WBUF_IN_SLOTS,
slot numbers 0 to WBUF_IN_SLOTS-1) and the copy share (WBUF_CP_SLOTS, slot numbers
WBUF_IN_SLOTS to WBUF_SLOTS-1). The top bit of a slot number selects the share, the other
bits are the slot's index in its share (``ut_wr_buf`` checks at elaboration that the shares
are halves of a power of two).

RAMs: one ``ut_ram_1r1w`` per share, WBUF_IN_SLOTS x BURST_BEATS (resp. WBUF_CP_SLOTS x
BURST_BEATS) words of DATA_W bits: 64 x 512 each in chiplet-io, 16 x 64 each in link-bringup.
The ingress RAM is written only by the ingress aligner and the copy RAM only by the copy
aligner, one word per cycle each; the W reader reads one word per cycle from the RAM of the
slot it reads (read enable by the slot's share bit), and the share bit is registered with
the read to select the returning word, so consecutive reads may alternate between the
shares with no gap (W bursts of both shares follow each other back to back). WSTRB is not
stored: it is computed at W issue from the slot metadata (the bytes of a burst are
contiguous from its first byte). Word ``b`` of slot ``s`` is RAM word ``index(s) x
BURST_BEATS + b`` of its share (a concatenation, both are powers of two).

- Free list per share (``ut_wr_free``: a FIFO of slot numbers in flops, full after reset);
  ``buf_wal_free`` / ``buf_wal_slot`` (ingress) and ``buf_cal_free`` / ``buf_cal_slot``
  (copy) are their flops and include every allocation up to the previous cycle. The two
  frees of a cycle (a popped null or drop slot, a data slot whose last word was read) go to
  the free list of each slot's share, so either list may take both; a freed slot is
  allocated at the earliest in the next cycle.
- Slots held per channel, from allocation to free (counters in flops, the channel of a slot
  kept from its allocation); the credit flag of channel ``c`` for writer ``w``
  (``buf_wal_credit[c]``, ``buf_cal_credit[c]``) is the registered compare of the next
  count with ``wr_credits`` (the QoS field, shadowed at idle) and the share's latency
  reserve below, so a channel may allocate while it holds fewer than its credits. The
  register bank stores a credit written 0 as 1 (:doc:`../registers`, QOS), so every
  channel may take at least one slot. A channel writes through one writer (its
  direction), so one counter per channel serves both shares: it takes the allocations of
  both writers (never of one channel in one cycle, asserted) and the two frees.
- Latency reserve of each share: ``WBUF_IN_LAT_SLOTS`` slots of the ingress share and
  ``WBUF_CP_LAT_SLOTS`` of the copy share (``ut_cfg_pkg``: 2 and 2 of 8 in chiplet-io, 1
  and 1 of 4 in link-bringup; checked at elaboration to be at least 1 and below the
  share) are never held by bulk channels. Per share, a count of the slots held by bulk
  channels (flops; each slot keeps, from its allocation, whether its channel was in the
  latency class, so the count is exact on free) limits a bulk channel's allocation: its
  credit flag for that writer is set only while the share's bulk count after this cycle is
  below the share less its reserve. A latency-class channel may take any free slot of its
  share (the reserve in effect first, then the bulk slots that are free). So a
  latency-class burst finds a slot whatever the bulk traffic holds, unless latency-class
  bursts already hold the reserve and every other slot; a bulk channel never waits for a
  slot that only a latency-class burst holds longer than the latency-class traffic keeps
  it. The reserve is kept at all times, as the landing buffer's latency slots are: bulk
  traffic has 6 of 8 slots per share in chiplet-io and 3 of 4 in link-bringup. Deadlock
  freedom is unchanged: every held slot is either open in its writer or complete, and a
  complete slot leaves through AW and W without waiting for any allocation.
- Complete slots are linked, per channel, in completion order (which is the address-walk
  order of the channel's plans): head, tail and count per channel, a successor pointer per
  slot, all flops; a completion appends in its cycle, the list shows it from the next cycle
  (``buf_iss_ready``), and the head's null and drop flags are flops selected by the head.
  The AW side takes them in that order. The two writers may complete a slot each in one
  cycle; the two are of different channels (a channel has one direction, asserted), so each
  list takes at most one append per cycle, and a channel's list holds only slots of its
  writer's share (so the successor written at an append is in that share, asserted).
- The slot metadata (``wslot_meta_t``) is written at completion and read at the pop.
- A slot is freed when its last word has been read for W (the beats are then in the W
  output queue), or when it is popped as a null or drop slot.

AW and W issue
--------------

The issue side does not know the writers: slots of both shares, of S2MM and MM2MM
channels, are granted, popped, written and answered alike (the slot number names the RAM).

Rate regulation (:doc:`sched`, section "Rate regulators"): a data head slot of a channel
requests only while ``rate_wr_ok`` (the regulator's registered output, the engine's one
added input) is high for it; null, drop and drained slots request regardless. The pop
stage gives the regulator ``wr_rate_ev`` (the grant, the popped slot's data flag and bytes,
and the channels with a complete data head slot outside the grant register), which the
regulator registers before use.

Requests: a channel whose list of complete slots is not empty. The AW arbiter
(``ut_sched_wr``) grants among channels with a complete head slot: latency-class channels
first (round-robin among them), then priority levels 3 to 0 with weighted round-robin inside
each, as the read scheduler (:doc:`sched`); it works at burst granularity, so a
latency-class channel wins the next AW. A granted channel's head slot is popped:

- a slot with data (``bytes > 0``, not ``drop``): needs a free B-tracking entry (at most
  WR_BURSTS bursts between AW and B, less the latency reserve below for a bulk channel) and
  room in the AW queue of its class; the AW register, or the AW queue of the channel's
  class behind it, takes
  ``AWID`` = channel, ``AWADDR`` = the slot's address (the word address for FIXED),
  ``AWLEN`` = beats - 1 (INCR: from the first lane and the bytes; FIXED: the bytes rounded
  up to beats), ``AWSIZE`` of the data width, ``AWBURST`` INCR or FIXED, ``AWCACHE``,
  ``AWPROT``, ``AWQOS`` from the channel's ``attr``; the slot enters the channel's B order
  at the pop and the W queue when its AW enters the AW register;
- a null slot: no AW; it enters the channel's B order as already answered;
- a drop slot, or any slot of a channel with ``drain``: freed, nothing else.

Latency reserve. While at least one channel is in the latency class (``lat_class`` of any
channel; a QoS shadow loaded while that channel is stopped), a pop of a bulk channel must
leave ``WR_LAT_RESERVE`` = 1 B-tracking entry free, and a bulk data pop must also leave
``WR_LAT_RESERVE`` data bursts below WR_BURSTS (bulk bursts never hold more than
WR_BURSTS - 1 = 15 of 16 bursts, 1 of 2 in link-bringup). A latency-class pop needs only
one free entry (and one burst below WR_BURSTS): it may take the last. So the last entry and
the last burst are only ever taken by a latency-class pop, and a latency-class slot never
waits for a B because bulk bursts hold the entries: it waits for a B only when
latency-class bursts themselves hold the last free one. Without the reserve, bulk bursts
could hold all WR_BURSTS bursts and a latency-class burst waited for the next B (about the
write response latency; 2 to 153 cycles in the bench run below, where with the reserve it
is granted in the first cycle its slot is visible unless its own earlier bursts hold the
last entry).

The reserve is kept whatever the latency class holds, unlike the read side, which gives its
reserve entry to bulk bursts while a latency-class burst holds one (:doc:`sched`). Two
reasons: the later bursts of a latency-class descriptor, or of a second latency-class
descriptor, wait at most for the next B after the class itself took the last entry, and that
B's entry is theirs (under the read side's rule, bulk bursts may take every entry a return
frees while a latency-class burst holds one, and the second latency-class burst waits for
another); and the AW side needs no per-channel held vector from the B tracking (the rule reads
only the two counts it already has). Its cost is one burst of bulk traffic while a channel is
in the latency class, plus one per burst the latency class holds. This keeps the figures: the
copy figure needs about 7 bursts in flight at 40 cycles of write latency (above), 15 of 16
cover one 8-beat burst per 8 cycles up to about 100 cycles of write latency; link-bringup has
no write throughput figure (its two bursts already limit it, see below), and with a channel in
the latency class its bulk traffic has one burst in flight. With no channel in the latency
class there is no reserve and bulk traffic keeps all WR_BURSTS bursts (as the read side, whose
reserve without a latency-class channel cost throughput in link-bringup).

AW queues and overtaking. Behind the AW register there are two AW queues: a bulk queue
(``AWF_DEPTH`` = 3 entries) and a latency-class queue (``AWL_DEPTH`` = 2), each entry an AW
with its W queue entry (``wr_awq_t``). A data pop enters the AW register when the register is
free (empty, or its AW taken in this cycle) and no queue ahead of it in the load order holds
an AW; else it enters the queue of its channel's class. The AW register loads, in this order:
the latency queue's head, a latency-class pop, the bulk queue's head, a bulk pop. So a
latency-class burst overtakes every bulk burst that is granted but not yet presented; it
waits only for the AW in the AW register (already presented: AWVALID high) and for
latency-class AWs ahead of it. A latency-class data pop needs room in the latency queue, a
bulk data pop room in the bulk queue (each queue's level, a flop, plus the grant in flight
whatever its class), so a pop never waits.

W order. AXI4 has no WID: W bursts must follow the order of their AWs. The W queue takes
each burst's entry in the cycle its AW enters the AW register, so the W order is fixed when
the AW is presented, and the W bursts follow the AW presentation order (which is the AW
handshake order), whatever the order of the pops. A latency-class burst's W thus overtakes
the W of the bulk bursts it overtook on AW, and follows the W of every AW presented before
it. The W beats of a burst still cannot start before its AW is in the AW register; they
may be taken before its AW handshake (the AXI rule allows it). The B order per channel is
the pop order, which each channel's AWs keep (a channel has one class while it has bursts:
``lat_class`` is a shadow loaded while the channel is stopped), so B responses, in order
per ID, retire the channel's bursts in order.

What the reserve does not cover: a latency-class burst waits for the AW already in the AW
register (the time the data port takes to accept it is not part of the latency budgets
below) and for latency-class bursts ahead of it; in the write buffer, for a slot only when
latency-class bursts hold the reserve and no slot is free; and an S2MM packet arrives behind
the packets ahead of it on the ingress port, a copy descriptor behind the copy descriptors
ahead of it in the copy order (see the latency budget). The arbitration order gives the
grant: a latency-class channel whose head slot is complete requests whenever a bulk data
burst could and the latency queue has room (a bulk pop needs the reserve beyond the entries
and bursts a latency-class pop needs), and the AW arbiter grants latency-class requesters
first (:doc:`sched`, AW arbitration), so no bulk burst is granted ahead of it while the
latency queue has room. Without that room (its level plus the grant in flight, of any class
or kind, reaches ``AWL_DEPTH``) a bulk burst may be granted; the AW register loads the
latency queue and a latency-class pop before it, so it is presented ahead of no
latency-class AW already popped.

W: slots leave in AW presentation order; the W reader reads one RAM word per cycle into a small
output queue that counts reads in flight, so WVALID, WDATA, WSTRB and WLAST come from flops and
WVALID never drops between the first and the last beat of a burst. WSTRB: INCR beat ``k``
covers the lanes of the burst's bytes in that beat; FIXED beat ``k`` covers lanes 0 to
min(DATA_BYTES, bytes - k x DATA_BYTES) - 1. The slot frees after its last W beat has been
read.

Microarchitecture. The pop stage is the grant cycle itself: the grant register of
``ut_sched_wr`` selects the channel, whose head slot number and metadata are looked up in the
buffer's flops (a channel multiplexer, then a slot multiplexer), and the AW fields, the W
queue entry and the B-tracking entry are formed and written in that cycle. The list of the
granted channel shows the pop from the next cycle, so only the channel in the grant register
is masked in the requests. A request counts, from flops, the resources its head slot needs:
nothing for a drop slot or a draining channel, a free B-tracking entry for a null slot, and
for a data slot also fewer than WR_BURSTS data bursts before their B and room in the AW queue
of its class;
the grant in the grant register is counted as taking one of each, so a pop never waits and a
grant is never lost. For a bulk channel, with a channel in the latency class, the need is one
more entry and one more burst (the reserve). The counts are flops (``bt_iss_free``,
``bt_iss_outst`` from the B tracking, the two AW queue levels); each rule is one compare of a
count
with a two-bit need (grant in flight plus reserve), computed once for the latency class and
once for bulk; per channel, ``lat_class`` selects between the two, an AND-OR beside the list
flags, and the OR of the 16 ``lat_class`` bits is quasi-static. AWLEN is
``(first lane + bytes - 1) >> log2(DATA_BYTES)`` (a 10-bit add and a shift, first lane 0 for
FIXED); the last lane is the low bits of the same sum.

=========  ==================================================================================
Cycle      Work (a slot completed by the aligner in cycle D)
=========  ==================================================================================
D+1        The slot is in its channel's list; the channel requests (list not empty,
           resources counted with the grant in flight, not in the grant register).
D+2        Grant register (pop stage): head slot and metadata looked up, AWLEN and lanes
           computed; the AW register and the W queue are written (or the AW queue of the
           channel's class, the W queue when that AW enters the AW register), or the
           B-tracking entry alone (null slot), or the slot freed (drop, drain).
D+3        AWVALID (AW register). The W reader reads word 0 of the W queue's head slot.
D+4        Word 0 returns from the RAM and loads the W register (or the W FIFO).
D+5        WVALID with beat 0; word ``k`` is read in D+3+k, the slot frees in the cycle its
           last word is read.
=========  ==================================================================================

Queues. AW: the AW register and the two AW queues behind it (bulk, 3 entries; latency
class, 2), so AWVALID and the AW payload are flops and a burst popped while AWREADY is low
waits in its class's order. W queue: one entry per data burst whose AW is in or has left
the AW register (slot, AWLEN, first and last lane), ``WBUF_SLOTS`` entries, so it cannot
overflow (it holds slots). W reader: a
beat counter over the queue head; a read goes out while the beats read and not yet taken by
W (``WOUT_CAP`` = 3: the read in flight, the W register and a FIFO of two) are fewer than
three; the count is a flop, so WREADY does not reach the RAM address. Three keep one beat
per cycle: a beat occupies the count from the cycle after its read until the cycle after its
handshake. Once the first beat of a burst is in the W register, beat ``k + 1`` is read no
later than the cycle before beat ``k`` is taken (the count is below three then), so WVALID
stays high to the last beat; the next slot of the W queue is read right after the last word
of the previous one, so bursts follow without a gap. WSTRB of beat ``k`` is formed in the
read cycle: all ones, masked by ``ones << first_lane`` on beat 0 and ``ones >> (DATA_BYTES -
1 - last_lane)`` on the last beat (FIXED has first lane 0, so its last beat keeps lanes 0 to
``(bytes - 1) mod DATA_BYTES``). W beats may be offered before their AW is taken (the AXI
rule allows it), never before their AW is presented; normally they follow AWVALID by two
cycles.

Checks of the reserve and the order (``ut_wr_issue_chk``): every pop finds its entry (and a
data pop its burst below WR_BURSTS) in the counts (``a_pop_entry``); while a channel was in
the latency class in the request cycle, a bulk pop leaves ``WR_LAT_RESERVE`` entries free
(``a_lat_reserve_entry``) and a bulk data pop ``WR_LAT_RESERVE`` bursts below WR_BURSTS
(``a_lat_reserve_burst``); a latency-class channel with a complete data head slot, not in
the grant register, not drained, not held by its rate regulator and with room in the latency
queue, is never followed by a grant of a bulk data burst (``a_lat_ahead``).

Latency reserve, what was run. Verilator ``-Wall`` (with ``lint/verilator.vlt`` and
``-Wno-SYNCASYNCNET``) and slang of ``ut_wr_eng`` alone, with ``rtl/pkg``, ``rtl/common``,
``ut_sched_arb``, ``ut_sched_wrr``, ``ut_sched_wr``, ``rtl/wr/wr.f`` and every checker, both
configurations: clean; Verible format ``--verify`` clean. The smoke bench of ``ut_wr_eng``
described under verification status (not part of the repository; its B model was corrected
first: it could answer one burst twice and skip another) with a new mode: one latency-class
channel (S2MM or MM2MM) among bulk channels of both writers that saturate the write side (long
write latency, every tenth descriptor the latency-class channel's, of at most DATA_BYTES
bytes), all checkers bound, measuring per latency-class slot the cycles from its list showing
it to its grant and the bulk data bursts granted in between. Chiplet-io, write latency 40, 100
and 200 cycles, latency-class channel S2MM and MM2MM (6 runs of 600 descriptors, 65
latency-class slots each; all bytes and responses correct): no bulk burst ever granted ahead
of a waiting latency-class slot; every slot granted in the cycle after its list shows it (the
minimum) unless the latency class itself held a burst before B (between 26 and 55 of 65 slots
found one, and between 16 and 55 found WR_BURSTS - 1 or more bursts before B, the bulk
saturation); with AWREADY and WREADY at 85 % and 70 % (two runs) the same. Link-bringup,
latency 40 and 100, both channels as the latency class (4 runs): the same, the only waits
behind the class's own burst. The bench's mixed mode (chiplet-io at 40 and 100 cycles,
link-bringup at 40) and its copy throughput mode (chiplet-io, no channel in the latency class,
40 descriptors: 2,583 W beats in 2,638 cycles, 0.98 per cycle) pass. Broken copies of
``ut_wr_issue`` in the same bench: the reserve removed fails ``a_lat_reserve_burst`` and, with
the checkers left out, the bench's own measure (latency 40 and 200: in each run 8 of 65 slots
waited more than one cycle while the class held no burst, waits of up to 9 and 153 cycles; 6
and 8 of 65 granted at once); the two class rules swapped fails ``a_lat_reserve_burst``; the
latency class held to a stricter rule than bulk fails ``a_lat_ahead``. Top-level tests, on the
design before the copy path was wired at the top level, with this ``ut_wr_issue`` and its
checker, seeds of the test lists, both configurations: every ``s2mm_`` test (50 runs),
``perf_s2mm`` (2), ``mixed_random`` (6), ``perf_lat_class`` and ``lat_class_lb`` (4): all pass
(run before the last edit of that version, which changed comments and the elaboration check
only; ``s2mm_wbuf_full``, 6 runs, passed again on its final files); none of them has write
traffic while a channel is in the latency class. On the committed design with the copy path
integrated, in the project's suite (both configurations, every checker bound), write traffic
runs while a channel is in the latency class in ``lat_class_both``, ``mm2mm_lat_class`` and
``req_abort_lat_cp``, and all pass. ``lat_class_both`` (chiplet-io) holds AWREADY low while
bulk copy channels fill their share and a latency-class S2MM channel completes a one-burst
slot: the latency-class AW was granted at the next AW boundary after its slot completed, the
fifth handshake after AWREADY rose (the four before it were granted before its slot was
complete), and bulk AWs followed it. Whether the reserve itself (the kept B-tracking entry and
burst) held a bulk burst back in these runs was not measured.

B tracking and responses
------------------------

Per channel, the bursts in B order (AW order, with null entries); BREADY is high out of
reset, as every burst on the bus holds a tracking entry. A B of channel ``c`` (BID) answers
the oldest burst of ``c`` without a response. Per descriptor the first failing code in
burst order is kept: the burst's ``pre_err``, else its B code (DECERR: WR_DECODE; SLVERR or
EXOKAY: WR_SLAVE). When the entry that ends a descriptor (``desc_end``) is answered and it
is the oldest, the response register carries ``wr_rsp_t`` (channel, ``desc_bytes``,
``desc_eop``, the code) for one cycle, visible the cycle after the B handshake (the
completion writer's budget: AWVALID of the record two cycles later). A null entry at the
head of the channel's order answers in the cycle after it reaches the head. No response is
given for a channel while it drains; its B handshakes still retire its entries.

Microarchitecture. ``BT_ENTRIES`` = WR_BURSTS + 4 entries (20 in chiplet-io, 6 in
link-bringup; the four beyond WR_BURSTS are for null entries, which leave one cycle after
reaching the head) are taken at the pop from a free list (``ut_wr_free``). Each entry holds
null, ``desc_end``, ``desc_eop``, ``desc_bytes``, ``pre_err`` (the coded word, section
SEC-DED ECC), and in flops beside it the end and zero-byte flags of the push, an answered
flag, the B response and the poison mark. Each channel keeps two lists over next pointers
in flops: the retire order (every entry, pop order) and the B order (data entries without
their B), with head, tail and count, and per channel two head flags in flops: the retire
head is answered, the retire head ends a descriptor, and the first failing code of the
open descriptor.

- A B of channel ``c`` takes the head of ``c``'s B order. When the retire head of ``c`` is
  not answered, it is that entry (every older entry is retired), so it retires in the B
  cycle: its code ``first(acc[c], first(pre_err, code(BRESP)))`` is formed, an entry that
  ends its descriptor loads the response register (visible in the next cycle) and clears the
  channel's code, and the entry is freed. The path from BID to the response register is a
  channel multiplexer of the head flags and the head index, an entry multiplexer of the
  stored fields and the code merge.
- Otherwise (an answered entry or a null is older) the B only marks its entry answered and
  stores the response. Channels whose retire head is answered are served by a round-robin
  arbiter, one retire per cycle beside the B retire (the two are of different channels, the
  free list takes two frees); a retire that ends a descriptor waits while the B retire of
  the same cycle takes the response register. A new retire head that is answered in the same
  cycle (its B arrives while the older entry retires) takes the answer with it.
- A null entry pushed in cycle G is the retire head from G+1 (when its order is empty) and
  its response is visible in G+2 at the earliest.
- While a channel drains its code is cleared and its retires load no response.

Latency and throughput
----------------------

Ingress or copy beat accepted by its aligner to its slot complete: the rotator stages plus
one cycle. Slot complete to AWVALID: three cycles (list, grant register, AW register); first
W beat two cycles after AWVALID. Last B of a descriptor to its response: visible in the next
cycle when its entry is the channel's oldest. The ingress writer sustains one beat per cycle
into the buffer for full beats and one plan per burst; a write burst occupies its slot for
its fill, the AW arbitration and the read of its W beats (about 20 cycles), so the ingress
share of 8 slots holds a burst being filled and the bursts waiting for W, and WR_BURSTS (16)
bursts between AW and B cover a 100-cycle write response latency at one burst per 8 cycles.

The copy writer sustains the same one beat per cycle into its own share, in parallel with
the ingress writer (separate RAM write ports, separate free lists, per-channel lists with one
append per cycle each); the W port takes one beat per cycle from either share, so the write
side as a whole moves one beat per cycle for the two together. For the copy figure of the
requirements (unaligned copy at 40-cycle write latency, at least 0.9 write beats per cycle)
a burst needs its slot for about 20 cycles and its B-tracking entry for about 12 + 40
cycles: 8 copy slots and 16 entries cover one 8-beat burst per 8 cycles.

A data burst takes its B-tracking entry from its pop to its B, about 12 cycles plus the B
latency for an 8-beat burst; 16 entries at 100 cycles of B latency allow one burst per about
7 cycles. In link-bringup (WR_BURSTS = 2, 4-beat bursts) the two entries limit the write
side to two bursts per (about 8 + B latency) cycles: below one beat per cycle for any
B latency above zero (measured before integration: 4,000 beats in 4,499 cycles at a 1-cycle
B latency, 7,992 cycles at 8). The requirements set no write throughput for link-bringup.

Measured at the top level on the integrated design (``perf_copy``, 40-cycle read and write
latency, first AR to last B): chiplet-io 0.947 write beats per cycle for 131,101 bytes from
lane 5 to lane 43, 0.932 for 98,307 bytes from lane 61 to lane 2, 0.937 for sixteen
descriptors back to back (0.946 and 0.931 in ``perf_copy_stall``, with the egress sink
stalled); link-bringup, logged, 0.162 (2 write bursts in flight and a 4-slot copy pool).

With the latency reserve of the write buffer, bulk traffic keeps 6 of the 8 slots of each
share in chiplet-io (3 of 4 in link-bringup) at all times; the estimates above need about
3 slots per share for one 8-beat burst per 8 cycles.

Latency class: budgets
----------------------

Targets (chiplet-io, measured by ``lat_class_both``): a one-burst latency-class S2MM packet,
from the handshake of its TLAST beat on the ingress port to its AWVALID, at most 8 cycles; a
one-burst latency-class MM2MM copy, from the last R beat of its read to its AWVALID, at most
16 cycles; both while the other 15 channels saturate both directions, not counting the time
the data port takes to accept AWs already presented (AWVALID high) ahead of it. The budgets
below were written from the RTL before measuring.

S2MM packet (``A``: the cycle of the TLAST beat's handshake on the ingress port):

======  ================================================================================
Cycle   Stage
======  ================================================================================
A       TLAST beat taken into the ingress port's beat register
A+1     offered to the ingress writer (``ingr_wr_valid``) and taken by the aligner's
        control stage: the operation that writes the slot's last word and completes it
A+2     rotator stage (aligner stage 1)
A+3     aligner output stage: last word written, slot complete (``wal_buf_done``); the
        slot was allocated with its first word from the latency reserve, so no stall
A+4     slot in the channel's list; the channel requests (B-tracking entry and burst from
        the write-side latency reserve, room in the latency-class AW queue)
A+5     grant (latency class first), pop: the AW enters the AW register, or the latency
        AW queue when the register holds an AW already presented (then it is loaded in the
        cycle that AW is accepted, ahead of every bulk AW waiting)
A+6     AWVALID
======  ================================================================================

Budget: 6 cycles; 7 when the TLAST beat's bytes cross the end of a destination word past
which the packet's last bytes are held (the control stage finishes the beat in a second
cycle). Target 8. The budget holds only when: the TLAST beat finds the port's beat register
empty or moving (a stalled writer would hold it in the skid register); the ingress writer is
inside the latency-class packet (packets interleave only at TLAST, so a bulk packet ahead on
the stream is finished first, before the TLAST beat's handshake); the share's latency
reserve or a free slot is left (latency-class bursts of other channels may hold it); no other
latency-class channel is granted in the same cycle; the latency-class AW queue has room.

MM2MM copy of one burst of ``n`` beats (``T``: the cycle of the last R beat of its read;
read-side stages from :doc:`lbuf` and :doc:`pack`, "Pipeline and latency" and the copy lanes;
the latency copy lane reads the slot's beats as they land):

==================  ==============================================================
Cycle               Stage
==================  ==============================================================
T                   last R beat handshake
T+1                 beat landed and written in its bank (T+1+q when it waits ``q``
                    cycles in the bank's write queue)
T+2+q               the beat counts in the latency copy lane's head (``wbeats``)
T+2+q+w             last read, ``w`` = 0 to ``LBUF_BANKS - 1`` = 3 cycles of
                    bank-phase wait (the earlier beats were read as they landed)
T+7+q+w             last packed beat at the latency copy packer's output (read data 2,
                    rotator 2, output queue 1), taken by the latency copy writer
T+9+q+w             latency copy aligner: last word written, slot complete
T+10+q+w            slot in the list, request
T+11+q+w            grant, pop, AW register (or the latency-class AW queue)
T+12+q+w            AWVALID
==================  ==============================================================

Budget: ``12 + q + w`` cycles whatever ``n``: 12 to 15 cycles with ``q = 0``. Target 16.
The budget assumes the latency copy lane idle or in this descriptor (it serves only
latency-class copies, one order, so it waits only for an earlier latency-class copy), its
write-buffer slots free (only latency-class copy channels use them) and no other
latency-class AW granted in the same cycle; no bulk copy is in its path (:doc:`../interfaces`,
copy path).

Measured by ``lat_class_both`` (chiplet-io, seed 1, 8 samples, revision ``453baba``): 14,
14, 15, 16, 12, 13, 15 and 15 cycles, worst 16 (target met); link-bringup (logged): 15, 13,
14, 13, 14, 13, 12, 12. The sample of 16 cycles is one with ``q + w`` = 4. On revision
``aec77c0``: worst 15 cycles over 10 samples (:doc:`lbuf`, What was run).

State and storage
-----------------

=============================  =============================================================
Store                          Size and implementation (chiplet-io; link-bringup)
=============================  =============================================================
write buffer                   WBUF_BYTES: 8 KiB = 16 slots of 512 bytes; 256 bytes = 8
                               slots of 32 bytes, two equal shares
ingress share RAM              ``WBUF_IN_SLOTS x BURST_BEATS`` words of DATA_W bits,
                               ``ut_ram_1r1w`` ``u_share[0].u_ram``: 64 x 512
                               (fakeregfile_64x64 macros in synthesis); 16 x 64 (flops)
copy share RAM                 ``WBUF_CP_SLOTS x BURST_BEATS`` words of DATA_W bits,
                               ``ut_ram_1r1w`` ``u_share[1].u_ram``: 64 x 512
                               (fakeregfile_64x64 macros); 16 x 64 (flops)
free lists                     slot numbers of each share (2 x 8 x 4 bits; 2 x 4 x 3),
                               B-tracking entry numbers (20 x 5 bits; 6 x 3), pointers and
                               counts
read select                    one flop: the share of the W read in flight
slot table                     per slot of both shares (16; 8): metadata (118 bits; 95 bits),
                               channel, null and drop flags, list successor
complete lists, per channel    head, tail, count, slots held, credit flag
AW queues                      AW register; bulk queue, a 3-entry ``ut_fifo`` of
                               ``wr_awq_t`` (AW and W queue entry); latency-class queue, a
                               2-entry ``ut_fifo`` of ``wr_awq_t``
W queue                        ``WBUF_SLOTS`` entries (16 x 19 bits; 8 x 11), ``ut_fifo``
W output                       read stage (WSTRB, WLAST), W register and a 2-entry ``ut_fifo``
                               (577 bits; 73 bits), reads-in-flight count
B-tracking entries             20 x (55 bits of fields and 7 check bits, end and zero-byte
                               flags, answered flag, B response, poison mark, two
                               successors); 6 entries in link-bringup
B-tracking lists, per channel  retire order and B order (head, tail, count), two head flags,
                               first failing code
response register              ``wr_rsp_t`` (57 bits), valid flop
=============================  =============================================================

Drain, halt, abort and busy
---------------------------

Drain: the channel's open slot is dropped, its complete slots are freed without AW as they
reach the AW side, bursts already on the bus (AW handshaken, or in the AW register) finish
their W beats and their B, no response is given; for a copy channel the copy writer's
context is closed as well (copy writer, above). Halt acts in the ingress aligner (above) and
not in the copy writer, which finishes the accepted copy descriptors. Abort acts through
drain. ``wr_ctl_busy[c]``: either aligner's open descriptor, open slot or rotator stages hold
``c``, a slot of ``c`` is held in the buffer, the AW register or W queue holds ``c``, a burst
of ``c`` awaits its B, or the response register holds ``c``.

A burst popped before the drain rose (in an AW queue, or its W beats not yet read) is
written and its B retires its entry; a slot completed or popped while the channel drains
never gets an AW. The busy vector is the OR of the two aligners' busy vectors, the slots held per
channel (allocation to free) and the B-tracking entries per channel (pop to retire) or the
response register: a data slot holds its B-tracking entry from the cycle after its pop while
it is still held, and a null slot's entry appears on the edge where its slot is freed, so no
part of a channel's work falls out of the vector; the AW queues, the W queue and the W output
hold only bursts with an entry.

Error handling
--------------

Write response errors give WR_DECODE or WR_SLAVE (first failing burst of the descriptor);
the data of later bursts is still written. STREAM_FORMAT comes from the ingress port's
``keep_err``, RD_SLAVE and RD_DECODE of a copy descriptor from the copy beats' ``err``
(carried into ``pre_err`` of the slots of those bytes, which are still written); the first
failing event in transfer order decides (copy writer, above). Early codes (zero length,
source or destination beyond the address space) never reach this unit: such a descriptor
has no plans and no beats, and its record carries the early code.

SEC-DED ECC
-----------

The write engine holds three of the protected memories (:doc:`../formats`, ECC; the
register view is :doc:`../registers`, SEC-DED ECC): ``WBUF_IN`` (the write buffer's
ingress share), ``WBUF_CP`` (the copy share: two RAMs, two instances) and ``WR`` (the
queues of the AW and W issue and the B-tracking table). The ingress port's register stage is ``INGR``
(:doc:`stream`). Each protected word stores its check bits beside the data in the same
RAM or FIFO entry (``ut_ram_1r1w_ecc``, ``ut_fifo_ecc``: the word widened, no second
array); the check bits are encoded before the write and checked after the read, in the read
cycle that exists already (no added register stage in this unit). A single-bit error is
corrected in the data path and counted (``ce_cnt``); a double-bit error is detected, never
corrected, counted (``ue_cnt``) and handled as below.

=============  ==========  ====================================  ==============================
Memory         Instance    Storage                               Error address (ERR_ADDR)
=============  ==========  ====================================  ==============================
``WBUF_IN``    0           ingress share RAM, WBUF_IN_SLOTS x    RAM word: slot x BURST_BEATS
                           BURST_BEATS words                     + beat
``WBUF_CP``    0           bulk copy RAM (the share's depth)     RAM word: (slot -
                                                                 WBUF_CP_BASE) x BURST_BEATS
                                                                 + beat
               1           latency copy RAM (WBUF_CL_SLOTS x     0x1000 + RAM word: (slot -
                           BURST_BEATS words)                    WBUF_CL_BASE) x BURST_BEATS
                                                                 + beat
``WR``         0           latency-class AW queue (AWL_DEPTH)    0x0000
               1           bulk AW queue (AWF_DEPTH)             0x1000
               2           W queue (WQ_DEPTH = WBUF_SLOTS)       0x2000
               3           W FIFO (WOUT_FIFO beats)              0x3000
               4           B-tracking table (BT_ENTRIES          0x4000 + entry index
                           entries in flops)
=============  ==========  ====================================  ==============================

The instance number is in bits 15:12 of the error address, the word address in the
instance below it (a FIFO entry has no fixed address: 0). Stored words (bit positions of
ECC_INJ: data bits 0 to DW - 1, check bits from DW on): the write-buffer RAMs DW =
DATA_W, CW = 64 in chiplet-io (eight (72,64) codewords) and 8 in link-bringup; the queues
DW = ``$bits`` of their entry (``wr_awq_t``, ``wr_wq_t``, ``wr_wbeat_t``) and CW =
``ecc_check_w(DW)``; the B-tracking table DW = ``$bits(wr_bt_entry_t)`` (55: null, end
and EOP flags, the 48-bit descriptor byte count, ``pre_err``) and CW = 7. The engine
instances ``ut_ecc_inj`` and ``ut_ecc_evt`` of ``WR`` (``ut_wr_eng``), the issue and the
B tracking give it their writes and the flags of their reads.

Events are counted once per read: a write-buffer word per W read (one per W beat, with
the word, the cycle after the read), a queue entry at its pop (the head is decoded
combinationally and its flags counted with the pop handshake), a B-tracking entry at its
retire (two retires per cycle at most, the B retire and the later retire: two events of
instance 4). Injection (``ut_ecc_inj``)
acts on the writes of the memory's instances: the ingress aligner's word writes
(``WBUF_IN``), the two copy aligners' word writes (``WBUF_CP``, instance 0 before 1 when
both write in one cycle), and the writes of the four queues and the B-tracking pushes (``WR``, in the instance
order of the table; the W FIFO is written only while the W register is busy, the W queue
when an AW enters the AW register, an AW queue only when the AW register is taken).

Poisoned write-buffer data (``WBUF_IN``, ``WBUF_CP``). A W word read with an
uncorrectable error is written as read: its data are the stored bits (``rd_data`` of the
RAM, not corrected), and its WSTRB is kept as planned (WSTRB is not stored in the RAM: it
is formed from the slot's first lane and byte count, flops of the W queue entry). The burst
counts as failing with ECC_UNCORR: the W reader accumulates the flags of the burst's words
and, with the last word's return, marks the burst's B-tracking entry (its index is carried
in the W queue entry, ``wr_wq_t.bt``, taken at the pop from the free list's head). The mark
is set in the cycle after the last word's read returns; the last beat is offered on W one
cycle later at the earliest and its B follows the WLAST handshake, so the mark is always in
place before the burst's B (``ut_wr_btrack_chk``: ``a_poison_before_b``). At the B, the
burst's code is its ``pre_err``, else ECC_UNCORR for a marked burst, else its B code
(DECERR: WR_DECODE; SLVERR, EXOKAY: WR_SLAVE). So within one burst the bytes' own code
(a copy's read code, STREAM_FORMAT, or ECC_UNCORR of a poisoned ingress beat) wins over the
buffer's ECC_UNCORR, and ECC_UNCORR wins over a failing B response of the same burst (the
data was read from the buffer before the burst was answered); across bursts the write-side
rule is unchanged: the first failing burst of the descriptor in walk order decides. The code
reaches the completion writer in ``wr_rsp_t.err`` as every write code does; the descriptor
completes with ECC_UNCORR, and the channel error-halts whatever CONT_ON_ERR says, with
the descriptor logged in ERR_LOG (:doc:`../registers`, SEC-DED ECC; the channel control acts
on the record's code). The other bursts of the descriptor and of other channels are not
affected.

Poisoned queue entries (``WR``, instances 0 to 3). An uncorrectable entry of an AW
queue, the W queue or the W FIFO holds its channel only inside the poisoned word (AWID, or
the slot, whose channel the buffer knows by the slot number that may be wrong), and W FIFO
entries carry WSTRB and WLAST: the burst's address, length, W framing or the slot to free
may be wrong. No channel can be halted for it, so it raises ``ecc_evt_t.fatal``
(GERR.ECC_FATAL and the level interrupt). The entry is used as read: the engine is not
stopped, but its state may be inconsistent (a wrong address written, a wrong slot read or
freed, a W burst whose WLAST does not match its AWLEN, which can stop the data port for
every channel): recovery is by core reset only.

Poisoned B-tracking entries (``WR``, instance 4). The entry's channel is known from outside
the word: it is the channel whose retire order holds it (the B's ID, or the later retire's
arbiter grant). An uncorrectable entry raises ``ecc_evt_t.halt`` with ``halt_chan`` = that
channel (an ECC halt: the channel error-halts, ERR_LOG with NO_INDEX) and retires with the
code ECC_UNCORR in place of its own (its ``pre_err`` is not trusted; ECC_UNCORR also stands
in place of its poison mark and B code). The code is merged into the descriptor's first
failing code as any burst's is: the descriptor's record carries ECC_UNCORR unless an
earlier burst of the descriptor failed, and its error event then names the descriptor's
index in ERR_LOG (:doc:`../registers`, SEC-DED ECC). What pairs the responses with the
completion writer never comes from the coded word: whether the entry ends its descriptor
(which entry gives the response, and so how many responses the channel gives) and whether
the descriptor has 0 bytes are flops beside the word, set at the push, as are the entry's
answered flag (set at the push for a null entry), its B response, its poison mark and the
list pointers. A poisoned entry's descriptor therefore gives exactly one response, in its
place in the channel's order; the records after it and other channels are not affected.
The response of a poisoned end entry has EOP and BYTES as read, except that BYTES keeps the
zero-ness of the pushed count: 0 for a 0-byte descriptor, bit 0 set when a non-zero count
reads 0. The completion writer takes a CRC32C result for an S2MM CRC_EN descriptor only when
BYTES is not 0 (:doc:`cpl`, Inline CRC32C), so a poisoned entry neither takes the next
descriptor's result nor waits for one that never comes. Recovery is that of every
error-halt (:doc:`../registers`, SEC-DED ECC).
An uncorrectable entry of a channel that drains or aborts still raises the ECC halt: the
channel's state does not change, but the register bank logs ECC_UNCORR with NO_INDEX in
ERR_LOG when VALID is 0 (as for every error event in DRAINING or ABORTING,
:doc:`ctl`). Two uncorrectable retires in one cycle report the B retire's channel only:
the later retire's is counted and its code merged into its descriptor's, so its channel
error-halts when that record (ECC_UNCORR) is written; when an earlier burst of that
descriptor already failed, the record carries the earlier code, and with CONT_ON_ERR = 1
that channel is not halted. The null and end flags stay in the stored word (the ECC_INJ
positions are unchanged), but no retire reads them.

Not protected, and why:

- The write buffer's per-slot flops (metadata ``wslot_meta_t``, successor pointers,
  channel and class bits, free lists of ``ut_wr_free``), the per-channel list heads and
  counts, the B tracking's list pointers, per-entry B state and its end and zero-byte
  flags, the AW register, the W register and the response register: control flops and
  pipeline registers, not RAMs or queues of payload; the aligners' rotator and residue
  registers (:doc:`wr_align`) are pipeline stages of one beat.

Latency and timing. No figure changes: the RAM decode sits in the W read-data cycle
(RAM output, eight 72-bit codeword decoders in chiplet-io: a syndrome XOR tree of about 28
inputs, five XOR2 levels, the syndrome match, three levels, and the correcting XOR; then
the part multiplexer into the W register or the W FIFO), so a slot completed in cycle D
still gives AWVALID in D+3 and its first W beat in D+5; the copy share's W path comes
after AWVALID and adds nothing before it (``lat_class_both``). The queue heads are decoded
in the cycle of their use: the W queue head before the RAM read address and the last-beat
compare, the AW queue heads before the AW register's load multiplexer, the W FIFO head
before the W register. The B-tracking table has one decoder per entry (20 of 62 bits in
chiplet-io), so the corrected fields wait at the inputs of the entry multiplexers while
BID selects the channel's head: the path from BID to the response register (the response
visible in the cycle after the B, the 3-cycle record figure of ``perf_s2mm``) keeps its
multiplexers and gains no decoder in series; the decoders' own depth (about ten levels,
and about four more for the uncorrectable flag and the selects of ECC_UNCORR and of the
zero-ness of BYTES that follow it) runs from the entry flops in parallel with the BID
look-up. In the chiplet-io synthesis of ``fde955d`` the later retire's path into the
retire-head flags misses by 45.8 ps (:doc:`../synthesis`, run of ``fde955d``).

ECC, what was run. ``make lint`` passed with the ECC library and the ECC register block.
Formal: ``ut_wr_btrack`` (four tasks, five deliberate bugs each a counterexample),
``ut_ingress`` and ``ut_wr_buf`` tasks pass with the ECC cells in the harnesses (new ports
tied off; the ECC paths themselves are not in those properties). Top-level tests before the
B-tracking ECC, with pass-through stand-ins of the ECC cells (not part of the repository):
every ``s2mm`` run and the ``mm2mm``, ``perf_*``, ``lat_class*``, ``fill*``, ``cov_wr*`` and
``mixed*`` runs, both configurations, passed (``perf_s2mm``, ``perf_copy``, ``perf_fill``
and ``lat_class_both`` included). The directed injection test ``ecc_wr``
(``dv/tests/tests_ecc_wr.list``) passed in link-bringup (seed 1): single errors in data and
check bits corrected and counted in WBUF_IN, WBUF_CP (copy and fill), WR (W queue) and INGR;
double errors in data bits give the flipped bytes in memory (checked against the test's own
flip of the expected bytes), ECC_UNCORR in the record, ERROR whatever CONT_ON_ERR says,
ERR_LOG with the index, and a resume by RUN = 1 without a core reset; ECC_UNCORR wins over
SLVERR on the same burst; two check bits of a W queue entry or of the ingress control word
set GERR.ECC_FATAL; two check bits of the B-tracking entries (injection into every write)
give the descriptor's record with ECC_UNCORR, the error-halt with ERR_LOG naming its index,
and a resume; ``ecc_wr_poison`` poisons B-tracking entries of S2MM CRC_EN descriptors
(:doc:`../testplan`). On the design with the real ECC cells
and registers: ``ecc_wr`` passed in chiplet-io too; link-bringup, the ``s2mm``, ``mm2mm``,
``perf_``, ``lat_``, ``fill``, ``cov_``, ``mixed``, ``req_``, ``copy`` and ``ecc`` runs of
the lists: 127 passed, 0 failed; chiplet-io ``perf_s2mm`` (1,024 beats in 1,024 cycles,
last B to record AWVALID 3), ``perf_copy`` (0.946 / 0.947), ``perf_fill`` (0.959),
``lat_class_both`` and ``s2mm_berr`` passed (the rest of the chiplet-io runs not repeated
with the real cells); not covered: the latency copy RAM (WBUF_CP instance 1), the AW queues and W FIFO
injections (the data port of the test never stalls), an ECC_UNCORR burst behind an earlier
failing burst of the same descriptor; no synthesis.

Checkers
--------

Bound checker modules (``rtl/wr/wr_chk.f``), besides the aligner's:

- ``ut_wr_free_chk``: allocation only while an index is free, count never above the entries
  and equal to a shadow set of free indices, no double free, the two frees of a cycle differ.
- ``ut_wr_buf_chk``: a shadow state per slot of both shares (free, open, listed, popped):
  each writer allocates, writes and completes only slots of its own share, beat writes and
  completion only of an open slot, pops only of listed slots in completion order per channel
  (shadow queues), frees only of popped slots, W reads only of popped slots; allocation only
  with a free slot and the channel's credit; the two writers never allocate or complete for
  one channel in one cycle; an append only behind a slot of the writer's share; slots held
  per channel never above its ``wr_credits``; held slots and the two free lists add up to the
  buffer; slot bytes within one burst. Latency reserve (a shadow class bit per slot, taken at
  allocation): a bulk channel allocates only while the bulk slots of its share are below the
  share less its reserve (``a_bulk_alloc_room``), bulk slots of a share never above that
  (``a_bulk_bound``: the reserve is never taken by a bulk burst), and the design's bulk count
  equals the shadow (``a_bulk_count``).
- ``ut_wr_issue_chk``: AW and W valid held until ready with a stable payload; WVALID never
  drops from the first to the last beat of a burst; W beats per AWLEN with WLAST only on the
  last (AW lengths and W bursts paired in order); AW ID, size, lock, burst type and length;
  FIXED at the word address; no INCR burst across 4 KB; the grant requested in the previous
  cycle, one-hot, a granted channel masked; pops only of a complete head slot of the granted
  channel; the latency reserve of B-tracking entries and bursts, and a latency-class data head
  (not held by its rate regulator) with room in the latency-class AW queue lets no bulk data
  burst take the next grant (``a_lat_ahead``); no write into a full AW queue, W queue or W FIFO; each AW queue's level
  within its depth (``a_aw_levels``: at most 2 latency-class and 3 bulk AWs wait); a pop
  enters the queue of its class (``a_aw_queue_class``) or the AW register
  (``a_aw_load_pop``); overtaking: while a
  latency-class AW waits in its queue or is popped, the AW register loads a latency-class AW
  (``a_lat_aw_first``), and a latency-class AW waits in its queue only while the AW register
  holds a presented AW (``a_lat_aw_wait``); W order: each popped slot's AW is recorded, each
  AW presented on the port is queued, and the first W read of every burst must be of the slot
  of the oldest presented AW not yet read (``a_w_order``: W order equals AW presentation
  order); reads in flight never above ``WOUT_CAP``.
- ``ut_wr_btrack_chk``: BREADY high whenever BVALID is high after reset; B only for an ID
  with a data burst in its B order; a B that retires at once answers the retire head; data
  bursts before B never above WR_BURSTS; pushes only with a free entry; lists and free list
  add up; responses never above the descriptor ends taken per channel; no response of a
  channel that drained in the retire cycle; the poison mark only on a data entry waiting for
  its B; against the checker's own order model, each response in order with the pushed
  bytes and EOP (``a_rsp_order``), or, for an end entry that the checker's own injection
  model makes uncorrectable, in order with BYTES zero exactly when the pushed count is
  (``a_rsp_poison``), and every response's code the descriptor's first failing code
  (``a_rsp_first_code``).
- ``ut_wr_eng_chk``: counted from the port handshakes, a B only for an ID with a burst whose
  AW was taken, AW handshakes less B handshakes never above WR_BURSTS, AWID a channel,
  BREADY high after reset; the two aligners never pop or cut plans of one channel in one
  cycle, and each pops only plans of its direction.
- ``ut_wr_align_chk`` (both instances, see :doc:`wr_align`), for the copy writer also: no
  null or trimmed slot, descriptor ends only on the full ``desc_last`` plan with the byte
  count of the descriptor's plans.

Verification status
-------------------

Copy writers and the split copy share (revisions ``453baba`` and ``af21a45``), both
configurations, checkers bound:

- ``make lint`` and ``make elab``: pass.
- Top-level tests (the seeds of the lists): ``lat_class_both``, ``mm2mm_*``, ``req_*_cp``,
  ``perf_*``, ``cov_inflight``, ``lat_class*``, ``lbuf_lend_*``: 90 of 90 pass;
  ``lat_class_both`` chiplet-io latency copy worst 16 cycles (Latency class: budgets);
  ``perf_s2mm`` 1,024 beats in 1,024 cycles, ``perf_copy`` and ``perf_copy_stall`` with the
  figures of :doc:`lbuf` (What was run).
- Formal: ``ut_wr_buf`` with three writers (lb_bmc, cio_bmc, lb_cover, cio_cover) pass and
  its 8 deliberate bugs each give a counterexample; ``ut_wr_issue`` (not changed) run again
  (figures in the commit).
- The unit bench ``dv/unit/wr_align`` (the aligner is unchanged; the latency copy writer is
  a third instance of it): 6 of 6; ``s2mm_*``, ``mixed*``, ``qos_*`` and every other run of
  the top-level lists pass on the version with the packers' registered pop (:doc:`lbuf`,
  What was run).
- Not run: synthesis, coverage.

Latency reserve of the write buffer, latency-class AW queue and W order (revisions up to
``4eb8dd7``):

- ``make lint`` and ``make elab`` (both configurations): clean.
- Top-level tests with every checker bound, both configurations, the seeds of the test
  lists: ``s2mm_*`` and ``perf_s2mm`` (54 runs), ``mm2mm_*``, ``perf_copy``,
  ``perf_copy_stall``, ``perf_copy_egress``, ``lat_class_both``, ``lat_class_lb``,
  ``mixed_random``, ``mixed3_random``, ``qos_*`` and ``regs_*`` (69 runs): all pass but the
  known failure ``mm2mm_err_order_tight`` of that revision (both configurations). Figures:
  ``perf_s2mm`` 1,024 beats in 1,024 cycles (chiplet-io, aligned and unaligned;
  link-bringup logs 13,647 cycles); ``perf_copy`` 0.946 / 0.947 and 0.932 / 0.932, sixteen
  descriptors 0.936 / 0.937, ``perf_copy_stall`` 0.946 / 0.946 and 0.931 / 0.931.
  ``lat_class_both`` (write side: bulk copies fill their share while AWREADY is low, then
  the latency-class S2MM slot completes): the latency-class AW is the second AW handshake
  after AWREADY rises (the one before it is the AW that was already presented).
- The whole suite (``scripts/run_tests.py``, every unit bench and top-level test of the
  lists, both configurations) on that revision's design with the immediate form of
  ``a_w_order``: 361 runs passed, 0 failed, and the 2 known failures of
  ``dv/known_issues.list``.
- ``a_w_order`` was first an immediate assertion in the checker's clocked block (the runs
  above); the committed concurrent form was run on ``s2mm_*``, ``perf_s2mm``,
  ``mixed_random``, ``mixed3_random``, ``mm2mm_3d``, ``mm2mm_abort``, ``mm2mm_drain``,
  ``mm2mm_lat_class``, ``mm2mm_wr_err`` and ``lat_class_both`` in both configurations (81
  runs): all pass; ``make lint`` clean.
- The aligner's unit bench ``dv/unit/wr_align``: 6 of 6 runs pass (it has its own buffer
  model, so the reserve is not in it).
- ``make formal FORMAL_ARGS=ut_sched_wr``: 8 passed (four tasks and the two deliberate bugs
  in both prove tasks); the arbiter is unchanged, the overtaking is after the grant and is
  asserted in simulation only (``ut_wr_issue_chk``).
- A probe of the latency budgets, not part of the repository (a private copy of
  ``lat_class_both`` with one more phase between its read and write sides, chiplet-io,
  seed 1): channel 0 a latency-class S2MM channel while the other 15 channels run their
  MM2S, S2MM and MM2MM background traffic (95 to 100 % of the cycles with a W beat): from
  the TLAST handshake on the ingress port to AWVALID, 6 cycles in each of 12 samples
  (budget 6, target 8). Channel 0 then a latency-class MM2MM channel, copies of one beat
  and of one 8-beat burst in turn (16 samples), from the last R beat of the copy's read to
  its AWVALID: 12 cycles for the first (one beat: 7 to the copy writer, 5 in it), then 152
  to 510 cycles, of which the write side's part (the copy's last beat taken by the copy
  writer to AWVALID) is 5 cycles in every sample: the copy waits in the copy order behind
  the bulk copies (see the budget), and the copy target of 16 cycles is not met under
  saturation.
- Not run on that revision: synthesis (the AW register's load select has three sources
  behind the pop stage's look-up, and the W queue's write data passes through it),
  ``make coverage``, ``make mutants``.

Read codes per byte in the copy writer (revision ``ced93ae``; the B tracking unchanged),
both configurations: ``mm2mm_*``, ``perf_copy*``, ``lat_class_*``, ``mixed3_random`` and
``mixed_random``: 63 of 63 pass, ``mm2mm_err_order_tight`` among them; ``perf_copy``
(chiplet-io: 0.946 / 0.947 and 0.932 / 0.932 read / write beats per cycle),
``perf_copy_stall`` and ``perf_copy_egress`` give the figures above; the aligner bench 6
of 6 (:doc:`wr_align`). The project's suite once on that revision (every unit bench and
top-level run of both configurations): 363 passed, 0 failed. ``make lint``: pass.
``make elab`` (Yosys ``read_slang`` of the whole design): pass.

Two writers (before the latency copy lane):

- Lint: Verilator ``-Wall`` (with ``lint/verilator.vlt`` and ``-Wno-SYNCASYNCNET``, which a
  unit linted alone reports for ``disable iff`` on its top-level reset, as it does for the
  other units) and slang of ``ut_wr_eng`` alone with ``rtl/pkg``, ``rtl/common``,
  ``ut_sched_wrr``, ``ut_sched_arb``, ``ut_sched_wr``, ``rtl/wr/wr.f`` and every checker
  (``rtl/common/common_chk.f``, the two scheduler checkers, ``rtl/wr/wr_chk.f``), in both
  configurations: clean. Formatted with Verible (``--verify`` clean). Yosys
  (``read_slang``, ``hierarchy -check``, ``proc``, ``flatten``, no latch, ``check -assert``)
  elaborates ``ut_wr_eng`` (the same set without checkers) in both configurations. On the
  committed design with the copy path integrated, ``make lint`` (Verilator ``-Wall`` and
  slang on the whole design with the checkers, Verible format, the C driver) and
  ``make elab`` (Yosys ``read_slang`` of the whole design, both configurations) pass.
- The project's suite (``make test``) on the committed design with the copy path integrated,
  both configurations: 361 runs passed, 0 failed, and the two known failures of
  ``dv/known_issues.list``, ``mm2mm_err_order_tight`` in both configurations: read codes are
  carried per read burst and packed beat, not per byte, so a read error is reported ahead of a
  write error on earlier bytes of the same read burst. Both writers run at the top level there:
  every ``s2mm_*`` test, ``perf_s2mm``, the directed copy tests ``mm2mm_*`` (all pass but
  ``mm2mm_err_order_tight``), ``perf_copy``, ``perf_copy_stall``, ``perf_copy_egress``,
  ``lat_class_both``, ``mixed_random``, ``mixed3_random`` and the required cases with copy and
  S2MM traffic (``req_*_cp``).
- The unit bench of the aligner, ``dv/unit/wr_align``, with both instances (results in
  :doc:`wr_align`): 6 of 6 runs pass, also in the suite run above.
- A smoke bench of ``ut_wr_eng`` (not part of the repository; Verilator 5.052 with every
  checker bound, random initial state, both configurations): even channels S2MM fed by
  ingress packets, odd channels MM2MM fed by copy beats at the same time, each descriptor one
  packet of one row of 1 to 3 x BURST_BYTES bytes at a random lane offset (TLAST or last at its end,
  a quarter of the copy descriptors with a sticky read code from a random beat on), plans
  from a model split at 4 KB and at burst boundaries, an AXI slave with 85 % AWREADY and
  WREADY, B 40 cycles after WLAST, a memory image. Checked: every destination byte, no WSTRB
  outside a descriptor, WLAST, each response (bytes, code) in order per channel, busy low at
  the end. Chiplet-io: 600 descriptors, 469,074 bytes, all correct, 39 cycles with two
  completions, 29 with two allocations and 458 back-to-back W reads that switch shares.
  Link-bringup: 300 descriptors correct. Copy throughput (chiplet-io, two MM2MM channels
  at destination lane offsets 20 and 46, descriptors of up to 8 KiB, ready always high, B
  40 cycles after WLAST, the copy beats offered one per cycle): 39,910 W beats in 40,039
  cycles from the first AW to the last B, 0.997 beats per cycle. Two faults injected into a
  copy of ``ut_wr_buf`` were detected: the read-share select not registered with the read
  (wrong bytes in memory) and the copy writer's completions appended with the ingress
  writer's slot number (``a_pop_complete`` of ``ut_wr_issue_chk``). Not covered by it:
  drains, halts, cuts, keyholes, B errors, latency class, 3-D plans.

Before the copy writer, ``ut_wr_eng`` was simulated (Verilator 5.052 with assertions, random
initial state) with a stand-in aligner driven by the bench, in both configurations, with
the stand-in replaced by ``ut_sched_wr`` and with a round-robin stand-in arbiter that skips
grants at random. The bench allocates, fills and completes slots of random channels (INCR at
any first lane and length within one burst and one 4 KB page, FIXED, null, drop, descriptor
ends with random byte counts and EOP, STREAM_FORMAT pre-codes, random credits and
attributes), drains channels at random and ends the drain when the channel's busy bit has
been low for three cycles, and answers as an AXI write slave with random AWREADY and WREADY
stalls, random B latency, out-of-order B across IDs (in order per ID) and SLVERR, DECERR
and EXOKAY responses. It checks against its own model: every AW (address, length, burst
type, size, attributes) against the channel's oldest complete data slot, no AW for a slot
completed while its channel drains, every W beat's data and WSTRB (computed per byte from
the first lane and the byte count), WLAST, no W gap inside a burst, each response (bytes,
EOP, first failing code) in order per channel and none while draining, the busy bit while
the model holds work, and at the end every slot and entry free. Six run configurations
(default, drain, long AW/W stalls, 80 to 200 cycles of B latency, many null slots with
bursts of B of one ID, FIXED-null-drop heavy with drains) on eight seeds passed in both
configurations. Throughput run (chiplet-io, 100-cycle B latency, 8-beat bursts completed one
per 8 cycles on 1, 3 and 16 channels, all ready): 16,000 W beats in 16,000 cycles, no
allocation stall, AWVALID three cycles after the slot completes, every response in the
cycle after its B. Twelve hand-made faults in these blocks (strobe masks, code priority,
list heads, queue room counting, drain kill, response suppression, the forwarded answer of
a new retire head, the W register order) were each caught by at least one configuration,
except dropping the FIXED address mask, which the plans make redundant (a keyhole plan
carries the word address). That bench is not part of the repository; the aligner, the
ingress port and the sequencer were not in it.

Synthesis and layout of the design: :doc:`../synthesis`.
