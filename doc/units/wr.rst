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

This release has the ingress writer: the aligner instance fed by the ingress port (S2MM).
The copy writer (a second aligner instance fed by the copy packer, with its own share of the
write buffer) comes with MM2MM.

=================  ========================================================================
Module             Content
=================  ========================================================================
ut_wr_eng          instances and wiring of the blocks below, busy vector
ut_wr_align        write aligner: packed beats and plans in, slot beats out; descriptor
                   ends, early packet ends, halt cuts, drain (one instance per writer)
ut_wr_buf          write buffer: one ``ut_ram_1r1w`` per writer share, slot free lists,
                   per-channel lists of complete slots, slots held per channel (credits)
ut_wr_issue        AW arbitration (``ut_sched_wr``), AW register, W queue, W read pipeline
                   and W output register
ut_wr_btrack       bursts awaiting B per channel, first failing code per descriptor, the
                   response register to the completion writer
ut_sched_wr        (rtl/sched) AW arbiter: latency class, four levels, weighted round-robin
=================  ========================================================================

Each block has its checker (``<block>_chk``), bound to it.

Interfaces
----------

See :doc:`../interfaces` (write side). Inputs: ``regs_all_cfg`` (``lat_class``, ``prio``,
``weight``, ``wr_credits``, ``attr``), ``ctl_all_cmd`` (``halt``, ``drain``), the ingress
beats ``ingr_wr_valid`` / ``ingr_wr_beat``, the plans ``seq_wr_plan_valid`` /
``seq_wr_plan`` and ``seq_wr_desc``, the data port's AWREADY, WREADY and B. Outputs:
``wr_ingr_ready``, ``wr_ingr_desc``, ``wr_seq_plan_pop``, ``wr_seq_cut`` /
``wr_seq_cut_tag``, the data port's AW and W (from flops) and BREADY (high out of reset),
``wr_cpl_rsp_valid`` / ``wr_cpl_rsp``, ``wr_ctl_busy``.

Write aligner
-------------

Input: one packed beat per cycle (``in_beat_t``: ``count`` bytes in lanes 0 to count-1, any
count from 0 to DATA_BYTES on any beat, TLAST, channel, ``keep_err``). The ingress writer
works on one packet at a time (packets of different channels interleave only at TLAST), so
it has one open descriptor and one open slot at most.

For each plan of the packet's channel (address ``a``, ``n`` bytes, FIXED or INCR) the
aligner allocates a write-buffer slot when the plan's first byte arrives and writes the
plan's bytes into the slot's beats: INCR byte ``i`` of the plan goes to beat
``((a mod DATA_BYTES) + i) div DATA_BYTES``, lane ``(a + i) mod DATA_BYTES`` (shifts and
masks, DATA_BYTES is a power of two); FIXED byte ``i`` to beat ``i div DATA_BYTES``, lane
``i mod DATA_BYTES``. The byte rotation runs through a pipelined byte rotator (at most three
4:1 multiplexer levels per stage at 500 MHz) with a residue register, so that a stream of
full beats to an unaligned destination moves one beat per cycle. A plan whose bytes are all
written completes its slot (``wslot_meta_t``, ``bytes = n``) and is popped; the next plan
continues the same byte stream (rows of a 3-D destination are joined without losing a byte).

Descriptor ends. The aligner counts the bytes of the open descriptor (48 bits).
- The plan with ``desc_last`` completes: the descriptor ends with its full byte count and
  EOP = 1 if the beat holding its last byte has TLAST and no byte of that beat is left, else
  EOP = 0 (the packet continues in the channel's next descriptor).
- TLAST arrives before the descriptor's last plan is complete: the open slot (if any) is
  completed with the bytes written so far (the burst is trimmed) and ends the descriptor
  with EOP = 1 and the bytes received; the rest of the descriptor is cut: the aligner sends
  ``wr_seq_cut`` with the descriptor's tag and takes no further plan of that tag.
- A TLAST beat with no byte (count 0) when no slot of the descriptor is open: the end of
  the descriptor is carried by a null slot (``bytes = 0``, allocated and completed in one
  cycle, no data, no AW). If the descriptor has received no byte yet, it ends with 0 bytes
  and EOP = 1.
- Halt (``ctl_all_cmd.halt``) of a channel with no open packet in the aligner: each
  descriptor of the channel that has received no byte is ended at once by a null slot with
  0 bytes and EOP = 0, and cut. A packet in progress (its first beat taken, no TLAST yet)
  continues through the channel's accepted descriptors to its TLAST or until they are full;
  then the channel has no descriptor and the rest of the packet waits at the ingress port
  (or is dropped in drop mode).
- ``keep_err`` on a beat: its ``count`` leading bytes are written as usual, the slot that
  receives them carries ``pre_err = ERR_STREAM_FORMAT`` (a beat without bytes marks the
  open or next slot of the descriptor).

Readiness. ``wr_ingr_ready`` is high when the beat's bytes can go on: the channel's next
plan is shown (``seq_wr_plan_valid``), a slot of the writer's share is free and the channel
holds fewer slots than its ``wr_credits`` when a slot must be allocated, and the rotator
pipeline can take a beat. It is a function of the aligner's and the buffer's flops and of the
offered beat's channel (not of ``ingr_wr_valid``).

``wr_ingr_desc[c]`` (from flops): the aligner is inside a descriptor of ``c``, or the
sequencer shows one (``seq_wr_desc[c]``) and the channel is not halted, or is halted with a
packet of ``c`` in progress. The ingress port offers a beat of ``c`` only while it is high.

Drain of a channel: the open slot of the channel, if any, is completed with ``drop = 1``
(freed without AW, no response); the open descriptor is forgotten without a response; plans
are not popped (the sequencer drops them); beats of the channel are not offered by the
ingress port while ``drain`` is high.

Write buffer
------------

One ``ut_ram_1r1w`` per writer, WBUF_IN_SLOTS slots of one burst (BURST_BEATS words of
DATA_W bits, 64 x 512 in chiplet-io) for the ingress writer (slot numbers 0 to
WBUF_IN_SLOTS-1) and, with MM2MM, WBUF_CP_SLOTS for the copy writer, so each writer has its
reserved share and one write per cycle on each RAM; the W reader reads one of them per
cycle. WSTRB is not stored: it is computed at W issue from the slot metadata (the bytes of a
burst are contiguous from its first byte).

- Free list per share (a FIFO of slot numbers, in flops); ``free`` and the next slot number
  are from flops and include every allocation up to the previous cycle.
- Slots held per channel, from allocation to free (counters in flops); a channel may
  allocate while it holds fewer than its ``wr_credits`` (the QoS field, shadowed at idle).
- Complete slots are linked, per channel, in completion order (which is the address-walk
  order of the channel's plans); the AW side takes them in that order.
- A slot is freed after its last W beat has been read for W, or when it is popped as a null
  or drop slot.

AW and W issue
--------------

Requests: a channel whose list of complete slots is not empty. The AW arbiter
(``ut_sched_wr``) grants among channels with a complete head slot: latency-class channels
first (round-robin among them), then priority levels 3 to 0 with weighted round-robin inside
each, as the read scheduler (:doc:`sched`); it works at burst granularity, so a
latency-class channel wins the next AW. A granted channel's head slot is popped:

- a slot with data (``bytes > 0``, not ``drop``): needs a free B-tracking entry (at most
  WR_BURSTS bursts between AW and B) and room in the W queue; the AW register loads
  ``AWID`` = channel, ``AWADDR`` = the slot's address (the word address for FIXED),
  ``AWLEN`` = beats - 1 (INCR: from the first lane and the bytes; FIXED: the bytes rounded
  up to beats), ``AWSIZE`` of the data width, ``AWBURST`` INCR or FIXED, ``AWCACHE``,
  ``AWPROT``, ``AWQOS`` from the channel's ``attr``; the slot enters the W queue and the
  channel's B order;
- a null slot: no AW; it enters the channel's B order as already answered;
- a drop slot, or any slot of a channel with ``drain``: freed, nothing else.

W: slots leave in AW order; the W reader reads one RAM word per cycle into a small output
queue that counts reads in flight, so WVALID, WDATA, WSTRB and WLAST come from flops and
WVALID never drops between the first and the last beat of a burst. WSTRB: INCR beat ``k``
covers the lanes of the burst's bytes in that beat; FIXED beat ``k`` covers lanes 0 to
min(DATA_BYTES, bytes - k x DATA_BYTES) - 1. The slot frees after its last W beat.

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

Latency and throughput
----------------------

Ingress beat accepted by the aligner to its slot complete: the rotator stages plus one
cycle. Slot complete to AWVALID: arbiter grant register, AW register (two to three cycles).
The ingress writer sustains one beat per cycle into the buffer for full beats and one plan
per burst; a write burst occupies its slot for its fill, the AW arbitration and its W beats
(about 20 cycles), so the ingress share of 8 slots holds a burst being filled and the bursts
waiting for W, and WR_BURSTS (16) bursts between AW and B cover a 100-cycle write response
latency at one burst per 8 cycles.

Drain, halt, abort and busy
---------------------------

Drain: the channel's open slot is dropped, its complete slots are freed without AW as they
reach the AW side, bursts already on the bus (AW handshaken, or in the AW register) finish
their W beats and their B, no response is given. Halt acts in the aligner (above). Abort
acts through drain. ``wr_ctl_busy[c]``: the aligner's open descriptor, open slot or rotator
stages hold ``c``, a slot of ``c`` is held in the buffer, the AW register or W queue holds
``c``, a burst of ``c`` awaits its B, or the response register holds ``c``.

Error handling
--------------

Write response errors give WR_DECODE or WR_SLAVE (first failing burst of the descriptor);
the data of later bursts is still written. STREAM_FORMAT comes from the ingress port's
``keep_err``. Early codes (zero length, destination beyond the address space) never reach
this unit: such a descriptor has no plans and its record carries the early code.
