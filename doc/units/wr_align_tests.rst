Write aligner unit bench
========================

Function
--------

``dv/unit/wr_align/`` is the self-checking unit bench of the write aligner ``ut_wr_align``
(:doc:`wr`, "Write aligner"). It is written from the specification: the "Write aligner"
section of :doc:`wr`, the "Write side" section of :doc:`../interfaces`, the "Ingress port"
section of :doc:`stream` for what arrives at the input, :doc:`../formats` for the byte
mapping of 3-D and keyhole destinations, the write plan rules of :doc:`seq` and the types of
``ut_pkg``. Of the design it uses only the port list of ``ut_wr_align``; of
:doc:`wr_align` only the latency and throughput claims. Expected values come from the
bench's own models, never from the design. The checkers bound to the aligner stay attached.

Runs: ``wr_align`` in chiplet-io and link-bringup on seeds 1 to 3 (``dv/unit/unit.list``),
``python3 scripts/run_tests.py --only wr_align``. A run simulates the ingress phases (about
260,000 cycles, 250,000 of them random traffic) and then the copy phases (120,000 cycles of
random copy traffic, a directed halt and the throughput case). The aligner comes from the
design's file lists (``rtl/wr/wr.f`` in ``rtl/ut_dma.f``, its checkers in
``rtl/ut_dma_chk.f``); ``dv/unit/wr_align/files.f`` lists the bench's own files.

Structure
---------

=========================  ==================================================================
File                       Content
=========================  ==================================================================
tb_wr_align.sv             top: two aligners, the ingress writer (``u_dut``: ``COPY`` 0,
                           ``SLOT_BASE`` 0, ``SLOTS`` = WBUF_IN_SLOTS) and a copy writer
                           (``u_cp_dut``: ``COPY`` 1, ``SLOT_BASE`` = WBUF_IN_SLOTS,
                           ``SLOTS`` = WBUF_CP_SLOTS), one under test at a time, both
                           with ``src_wal_yield`` tied low; channel commands, cycle
                           checks of ``wal_busy`` and ``wal_src_desc``, phases, coverage,
                           result line, watchdog
tb_wr_align_pkg.sv         shared state; the destination walk (plans and the address of
                           every byte); packet and descriptor generation; the reference
                           model of the slots
tb_wr_align_seq.sv         plan source: the sequencer's write side at its interface
tb_wr_align_buf.sv         the writer's share of the write buffer
tb_wr_align_src.sv         packed-beat source: the ingress port at its interface, and
                           the copy packer's beats in the copy phases
=========================  ==================================================================

Plan source. Per channel, descriptors load into a write context while ``accept`` is high,
the tag flipping at each load (tag 0 first) and a load waiting while a queued plan carries
the new tag; the context gives one plan every two cycles at most (plus a random delay) into a
``WPLAN_DEPTH`` queue whose head is shown from flops (an invalid head carries random bits);
``seq_wal_desc`` is the context or the queue; a pop removes the head; a cut visible in cycle
X removes at the end of X the queued plans and the context of its tag; a drain clears
everything at every edge. Plans come from an independent walk of the destination: rows of
X_LEN bytes at DST_ADDR + p x Z_STRIDE + r x Y_STRIDE (signed strides, overlapping and
backward rows included), split at 4 KB, at the write burst limit (1, 2, 4 or 8 beats,
clamped to BURST_BEATS, chosen per descriptor) and at row ends; keyhole plans of the limit at
the word address, FIXED. Checked: a pop only of a shown plan, never in the cycle of the
channel's cut, never while it drains.

Write buffer. A free list of the share's slots in random order, per-channel credit limits
(1 to SLOTS), ``buf_wal_free``, ``buf_wal_slot`` and ``buf_wal_credit`` registered and
including every allocation up to the previous cycle (and a random cycle without a free slot
shown in some runs); data slots are released 1 to 41 cycles after completion, null and drop
slots 1 to 4. A memory image per slot is filled with random bits at allocation. Checked:
allocation only with ``buf_wal_free`` and the channel's credit, of the slot shown, never for
a draining channel; a write only into a slot allocated and not completed; a data slot is
allocated in the cycle of its first write and completes with exactly the beats of its bytes
written; a null slot is allocated and completed in one cycle without a write; a drop only for
a draining channel and any other completion never while it drains; the completion's channel
is the allocation's; a channel holding an open slot is busy.

Source. Packets leave one at a time in order (so channels interleave only at TLAST); a beat
is offered only while ``wal_src_desc`` of its channel is high and the channel does not drain;
a new beat waits a random time, an offered beat stays until taken unless ``wal_src_desc``
falls or a drain starts. Beats: full beats, with a per-run rate beats of 0 to DATA_BYTES-1
bytes before TLAST (``keep_err``), TLAST beats of any count, with TKEEP holes (``keep_err``)
at a per-run rate, and empty TLAST beats (with or without ``keep_err``). Each packet is made
with the descriptors it needs, and its end is placed inside its first descriptor, exactly at
a plan end, exactly at the descriptor end, over 2 to 4 descriptors (at, inside or at the
first plan end of the last), as one empty TLAST beat, or anywhere; some packets end with an
extra empty TLAST beat (after an exact descriptor end one more descriptor is made, which then
ends with 0 bytes and EOP 1). Drain discards the channel's packets (the rest of the open one
and those not begun). During some halts the channel is in drop mode: a packet whose first
beat finds ``wal_src_desc`` low is dropped whole.

Reference model
---------------

The model keeps, per channel, the beats taken (with their cycles), the descriptors in load
order with the plan in use, and the pops and cuts seen by the plan source. Each completed
slot that is not a drop is predicted when its completion is seen, by walking the taken byte
stream for the plan in use:

- a data slot takes the plan's bytes, or fewer when a TLAST beat's last byte (or an empty
  TLAST beat) comes first (trimmed); ``bytes``, ``addr`` and ``fixed`` of the plan;
  ``desc_end`` when the packet ends or the full plan is ``desc_last``; ``desc_eop`` when the
  beat holding the last byte has TLAST and no byte left (or an empty TLAST beat ends it);
  ``desc_bytes`` the descriptor's bytes; ``pre_err`` = STREAM_FORMAT when a byte of the slot
  came from a ``keep_err`` beat or an empty ``keep_err`` beat came before the slot's end and
  after the previous slot; every byte is compared at its beat and lane (INCR: beat
  ``((a mod DATA_BYTES) + i) div DATA_BYTES``, lane ``(a + i) mod DATA_BYTES``; FIXED: beat
  ``i div DATA_BYTES``, lane ``i mod DATA_BYTES``, from the slot's ``addr`` and ``fixed``),
  and its address against the formats rule for the descriptor's byte;
- a null slot with EOP 1: an empty TLAST beat with no byte of the plan in use placed; it ends
  the descriptor with its bytes so far (0 for a descriptor without bytes);
- the slot's plan must be the oldest popped plan of the channel (a null slot pops only a
  ``desc_last`` plan); a descriptor ended before its last plan must come with a cut naming
  it (the plan source resolves the tag to the descriptor it names);
- a null slot with EOP 0 and no bytes is a halt null slot: the descriptor must have received
  no byte, the channel's matched stream must be at a packet boundary, the decision cycle (its
  pop, or the cycle before its cut) must lie in a halt and before every beat of the channel
  still unmatched, and ``desc_end`` with 0 bytes and ERR_OK; a copy of such a descriptor made
  for a packet not yet begun is posted again for the next run of the channel;
- at the first cycle of a drain the channel's model is cleared (descriptors, plans, pops,
  cuts, bytes taken).

Cycle checks: a beat with bytes or TLAST taken keeps its channel busy in the next cycle; a
channel of which the model holds nothing (no open slot, plan in use, open descriptor, bytes
taken not in a slot, cut or completion to match) for 6 cycles in which the buffer shows a
free slot and every credit is not busy (while a slot or a credit is missing, an operation of
the channel, also one of a draining channel that is to be discarded, may wait in stage 1
behind another channel's allocation in stage 2, and busy covers it);
``wal_src_desc[c]`` is high 3 cycles after ``seq_wal_desc[c]`` has been high for a running
channel, and low when for 5 cycles the sequencer shows nothing (or the channel halts without
a packet in progress) and the model holds nothing of it; the aligner's control outputs are
never unknown after reset; nothing is driven after reset.

Phases
------

1. Random traffic for 250,000 cycles on 4 channels (2 in link-bringup), with per-seed knobs
   (offer rate, partial and hole rates, empty tails, keyhole rate, plan delay, load rate,
   release delays, free-slot holds, credits), and 40 halts and 30 drains: halts of the
   channel whose packet is in progress (preferably one spanning several descriptors) and of
   channels with a plan shown and no packet (one-plan descriptors preferred at every fourth
   halt), each held until the aligner's part of the channel is stopped (the bench's reading
   of STOPPED: no descriptor shown, not busy, nothing of the channel held by the model but
   bytes that wait for a descriptor), then run again or, at one in four, drained; drains of
   channels with an open slot, of the channel in a packet, or of any channel, each held until
   the channel is quiet.
2. End of traffic: the source empties and every byte taken is in a slot; every active channel
   is halted so that the descriptors no packet used end by null slots; end checks (nothing
   busy, no descriptor shown, nothing left in the model, every slot free).
3. Directed halt: a channel with a one-plan and a longer descriptor loaded and no packet; the
   halt must give one popped and one cut null slot.
4. Directed drain: a slowly offered packet of a long descriptor; a drain while its slot is
   open must give exactly one drop slot.
5. Throughput: 64 KiB of full beats in one descriptor of one row at lane offsets 0, 1, 37 and
   63 (modulo DATA_BYTES: 0, 1, 5 and 7 in link-bringup), burst limit BURST_BEATS, every
   credit, slots released 1 to 3 cycles after completion, plans one every two cycles, the
   source never idle: the cycles from the first to the last beat taken must be at most the
   beats + 2 (:doc:`wr`, "Latency and throughput"; :doc:`wr_align`, "Throughput").
6. Copy phases, on the copy writer (written from the copy path of :doc:`../interfaces`):
   120,000 cycles of random copy traffic, each packet one descriptor of full beats with the
   rest in its last beat, last on the descriptor's last byte, offered once its descriptor
   is loaded and held until taken; in 20 to 60 % of the descriptors a read code (RD_SLAVE
   or RD_DECODE) from a random beat on, starting at a random lane of that beat on half of
   them (``src_err_lane``), the later beats coded from lane 0; 16 halts and 16 drains in the
   middle of descriptors. The model predicts every slot, its ``pre_err`` as the first read
   code of the bytes placed in it, and reports any null slot of the copy writer. Then a
   directed halt (a copy descriptor loaded, the halt raised, its beats offered only then: it
   must end with all its bytes while halted) and the throughput case of phase 5 on the copy
   writer.

Coverage that must be reached or the run fails: INCR slots beginning at every lane; every
packet kind; trimmed slots and cuts; empty-TLAST null slots after bytes and without bytes;
popped and cut halt null slots; drops and drains in a packet; a halt in a packet; keyhole
slots; descriptor ends with EOP 0 and EOP 1; STREAM_FORMAT from bytes (when partial beats are
on) and from an empty beat; in the copy phases, slots of each read code, read codes that
start inside a beat before a slot end, at least two copy descriptors finished while halted,
and a drop slot of a draining copy channel.

What was run
------------

On revision ``5b74904`` (the bench of the ingress writer alone, before the copy phases and
the busy check's restart in cycles without a free slot or credit): ``python3
scripts/run_tests.py --jobs 4 --only wr_align``: seeds 1 to 3 in both configurations
pass. Seeds 1 to 30 of both configurations were also run by hand with the
same build: 52 of 60 pass; the other 8 (chiplet-io 9, 11, 13, 17, 27, 28; link-bringup 13,
17) fail one check, that a channel is busy with nothing held for 6 cycles, each time in the
first cycles of a drain that starts while the aligner holds a beat of the channel that it has
not finished (the channel's next beat refused in the cycle or cycles before the
drain). In chiplet-io seed 27 the drain of channel 13 is visible in cycle 6304, two cycles
after the first beat of its packet was taken (its next beat refused in 6303), and the channel
stays busy until cycle 6310 with no slot open and nothing of it to complete; the beats of
channel 12 (plan shown, a free slot and credit) are refused from 6305 to 6308. The
specification discards the bytes of a draining channel held in the aligner and defines busy
by the open descriptor, open slot and rotator stages, so the bench expects busy to fall
within a few cycles of the drain. These runs are not in ``dv/unit/unit.list``. The runs of
the bench with its copy phases are recorded in :doc:`wr_align` (What was run); the suite
runs it on every ``make test``.

Not covered
-----------

- The copy writers with the design's parameters: the bench's copy writer has the whole
  copy share (``SLOTS`` = WBUF_CP_SLOTS); the design's bulk copy writer has
  ``WBUF_CPB_SLOTS`` and its latency copy writer ``WBUF_CL_SLOTS`` from ``WBUF_CL_BASE``.
- The copy writer's parked context (two contexts, ``src_wal_yield``, ``wal_src_bound``): the
  bench's yield is tied low and its copy source offers one packet at a time, so no swap
  occurs; only top-level runs with fills and copies of different channels in one lane can
  reach it (whether they do was not measured).
- Reset in the middle of traffic.
- A held beat given up for a beat of another channel: the bench's source, like the ingress
  port, never drops the rest of a packet that has begun, so this path of :doc:`wr_align` does
  not run.
- ``wal_src_ready`` as a function of flops and ``src_wal_beat.chan`` only (not observable
  from outside without forcing); the readiness rule is checked only through liveness (every
  phase must finish) and the throughput case.
- This page records no faults injected into copies of the design; the faults run with the
  bench's copy phases are in :doc:`wr_align` (What was run).
