Descriptor fetcher
==================

``ut_desc_fetch`` (``rtl/fetch/``) walks the 16 descriptor rings, reads descriptors over
the AR and R channels of the descriptor port, checks ownership and the early error
conditions while the beats arrive, keeps up to ``PREFETCH`` descriptors per channel in a
prefetch store and offers them to the transfer sequencer in ring order, holding an MM2S
chain until its EOP descriptor is stored. The doorbell is a cumulative producer count and
the poll timer is the backstop for a lost or early doorbell, as in "The Transmit DMA Path",
sections "RTL 5 — The Doorbell" and "Doorbell Against Polling, Derived"; the hold until
last-of-chain and the bounded wait for a partial chain follow its section "RTL 1 — The
Transmit Ring Walker".

Structure
---------

=========================  =================================================================
Module                     Function
=========================  =================================================================
``ut_desc_fetch``          unit top: submodules, 16-cycle timer tick, registered timer
                           settings, RREADY, busy vector
``ut_desc_fetch_walk``     per-channel ring walkers, request stage, fetch arbitration, grant
                           and AR registers, fetches in flight, rollback, retry wait, poll
                           timer, read-error and ownership-miss events
``ut_desc_fetch_ctx``      assembly context map: fetches in flight and context of each
                           channel, allocation at the grant
``ut_desc_fetch_asm``      R beats into the assembly contexts, check pipelines, chain
                           sequence state, classification of each descriptor, early code
``ut_desc_bytes``          X_LEN x Y_COUNT x Z_COUNT, three stages, with a context tag
``ut_desc_extent``         range check of one side (two instances: source, destination), two
                           stages, with a context tag
``ut_desc_fetch_store``    prefetch store (``ut_ram_1r1w``), chain hold, chain breaks and the
                           partial-chain timer, offer select, output register, bypass
``ut_desc_fetch_arb``      latency class first, round-robin (two ``ut_rr_arb``); used for
                           the fetch grant and for the offer select
``ut_fetch_pkg``           internal widths, completion event and chain-break encodings,
                           ring helpers
=========================  =================================================================

Checkers: ``ut_desc_fetch_chk`` (ports), ``ut_desc_fetch_walk_chk``,
``ut_desc_fetch_ctx_chk``, ``ut_desc_fetch_asm_chk`` and ``ut_desc_fetch_store_chk``
(internals), bound in the same files and listed in ``rtl/fetch/fetch_chk.f``.

Interfaces
----------

The ports and their timing are those of :doc:`../interfaces`. In particular:

- ``regs_fetch_db_valid``/``regs_fetch_db``: the producer count of a channel is replaced by
  the doorbell value; a doorbell with an unchanged value still re-arms a retry.
- Descriptor port: ``fetch_dar_valid``/``fetch_dar`` come from the AR register;
  ``fetch_dr_ready`` is a flop that is high from the first cycle after reset. ARID is the
  channel, ARLEN = n x DESC_BEATS - 1, ARSIZE = ``AXI_SIZE_DESC``, INCR, ARLOCK 0, ARCACHE,
  ARPROT and ARQOS from the channel's AXI attributes.
- ``fetch_seq_valid``/``fetch_seq_desc`` come from flops through selects: the output
  register, or on the bypass the assembly context of the descriptor just completed (its
  early code and ring slot formed in that cycle from flops). A descriptor is loaded into
  either only for a channel whose ``seq_fetch_ready`` bit is high in the loading cycle, so
  an offer is made only for a channel that was ready in the previous cycle. Every offer
  lasts one cycle; an offer that is not accepted is withdrawn and the descriptor stays in
  the store.
- ``fetch_regs_fetch_idx[c]`` is the consume count (descriptors taken into the store as
  owned). ``fetch_regs_own_miss``, ``fetch_regs_chain_stall`` and ``fetch_all_err_valid``
  are registered one-cycle pulses.

Return order: every AXI4-legal order is accepted. Bursts of different IDs (channels) may
return in any order and their R beats may interleave beat by beat; the beats of one ID
come in issue order. ``ut_desc_fetch_chk`` checks that each beat belongs to a fetch in
flight of its ID and that RLAST ends each burst on beat ARLEN + 1, per ID.

Ring walkers
------------

Per channel, in flops: producer count, fetch count (next descriptor to request), consume
count (``PIDX_W`` bits each, cumulative modulo ``2**PIDX_W``), descriptors reserved by
fetches in flight, descriptors still to be discarded, the retry state, a flag that a
doorbell arrived after the oldest fetch in flight was issued, and the poll timer. The
expected PHASE of the descriptor at count ``k`` is the lap parity: bit ``RING_SIZE`` of
``k`` inverted (1 on the first lap). The ring slot is ``k mod 2**RING_SIZE`` (a mask; a
RING_SIZE above 16 is taken as 16).

Work exists when 1 to ``2**RING_SIZE`` descriptors are pending (producer minus fetch
count), or when the channel's poll is due. A pending difference outside that range means
the fetch count is ahead of the producer count (a poll found descriptors before their
doorbell) and counts as no work. One fetch reads n descriptors, n the smallest of: free
prefetch entries (``PREFETCH`` minus stored minus reserved), the pending count (``PREFETCH``
for a poll, which trusts the PHASE bit), descriptors to the ring end and descriptors to the
4 KB boundary (from bits 11:6 of the ring base plus the slot).

Issue pipeline
--------------

========  =====================================================================================
Cycle     Stage
========  =====================================================================================
0         request stage: per channel, from its state and a doorbell visible in this cycle,
          request and n are registered
1         arbitration among requests of RUNNING channels (``ctl_all_cmd.accept``), latency
          class first, round-robin; the grant reserves n entries and one fetch in flight and
          advances the fetch count; channel, n, slot and ring base into the grant register
2         ARADDR = ring base + 64 x slot (one 48-bit add) and the AR fields into the AR
          register
3         ARVALID; the handshake in this cycle when ARREADY is high
========  =====================================================================================

A doorbell visible in cycle 0 gives the AR handshake in cycle 3 when ARREADY is high (budget:
cycle 4). The grant register takes a new grant only when empty, so fetches issue at most
every second cycle (one fetch carries up to ``PREFETCH`` descriptors). A request is not used
in the cycle after its channel was granted, rolled back, drained or reset, because it was
computed from the state before that change. Up to ``FETCH_INFLIGHT`` fetches are in flight
(grant to RLAST); a channel without the latency class may be granted only while fewer than
``FETCH_INFLIGHT - 1`` are in flight.

Assembly and early checks
-------------------------

ARID is the channel, so the beats of one channel come in issue order while those of other
channels may interleave with them at any beat. Each channel with a fetch in flight owns an
assembly context (``ut_desc_fetch_ctx``); a channel has one descriptor in assembly at a
time, so one context serves all its fetches in flight.

- Context map: per channel in flops, the fetches in flight and the context number. The
  walker's grant is registered in the map; in the next cycle the fetch is counted and, for
  a channel with no fetch in flight, takes the lowest free context (a priority encoder
  over the in-use vector, which is decoded from those flops). The count falls with the
  RLAST handshake; the context is free again in the next cycle, in which the descriptor
  completed by that beat is read from it (cycle 1). A new owner's first beat comes at
  least two cycles after it takes the context (AR register, then the handshake), so
  release and reuse do not overlap. ``NCTX`` = min(``FETCH_INFLIGHT``, ``NUM_CH``)
  contexts (chiplet-io 8, link-bringup 2): a grant is made only while fewer than
  ``FETCH_INFLIGHT`` fetches are in flight, so a free context always exists and the
  context count never holds a fetch back.
- Per channel, indexed by the beat's ID: the position of the beat in its descriptor, the
  first failing response and the PHASE, SOP and EOP bits of word 0 (the bits cycle 0
  reads), and Y_COUNT - 1 and Z_COUNT - 1, loaded in the beat that completes word 0 (the
  Booth digits of the extents' stage 1: one 16:1 select from the beat's ID instead of the
  map and an 8:1 select in series).
- Per context, indexed by the context of the beat's channel: words 0 to 2 of the
  descriptor and FILL_PATTERN (word 3, bits 63:0; the rest of word 3 is only counted);
  X_LEN - 1 and the two keyhole flags, loaded in the beat that completes word 0, for the
  extent checks that start in later beats; the opcode, fill, FILL_MODE and zero-length
  flags; the check results (the fill fields take 64 + 3 flops per context and 67 bits per
  prefetch-store word through ``desc_t``).

The checks are shared pipelines, each started by the beat that completes its input word
(at most one beat per cycle, so at most one start per pipeline per cycle; the stages are
registers with enables and never stall) and carrying the context number as a tag; the
last stage of each writes its result into the context's register. The checks run while the
beats arrive (chiplet-io, 4 beats per descriptor; link-bringup, 8):

- ``ut_desc_bytes``: from an input register loaded with the counts of word 0 (context
  tag alongside), stage 1 Y x Z (16 x 16), stage 2 the four 16 x 16 products with X, stage
  3 a carry-save reduction and one 48-bit add; the count is above ``2**48 - 1`` when a
  carry-save bit at or above bit 48, or the carry out, is set. The context keeps the count
  saturated to all ones in that case (``desc_t.bytes``; the descriptor has DESC_FORMAT).
  Written four cycles after the beat of word 0, so by the last beat.
- ``ut_desc_extent`` (source and destination): stage 1 in the cycle of the beat that
  completes the side's word, taking that beat from the port: radix-4 Booth partial products
  of (Y_COUNT-1) x Y_STRIDE and (Z_COUNT-1) x Z_STRIDE (digits from the channel's counts),
  each reduced to a carry-save pair; stage 2: lowest and highest byte, the pairs selected by
  the stride signs, three compressor levels and one 51-bit add each, written one cycle
  after the word's beat. In chiplet-io the destination word ends with beat 2, so its result
  is written with the last beat at the latest.
- Format: OPCODE neither 0 nor 1 (FILL), or FILL with FILL_MODE 3, or (in cycle 1, from the
  channel's direction) FILL on a channel that is not MM2MM, or FILL with CRC_EN or CRC_CMP
  (word 0 bits 6 and 7); SOP not equal to "no chain open" (a chain is open after a consumed
  descriptor with EOP = 0, closed after one with EOP = 1, and after reset or a ring reset);
  the byte count above ``2**48 - 1``. Zero X_LEN, Y_COUNT or Z_COUNT gives INTERNAL.
- Inline CRC32C fields: CRC_EN and CRC_CMP are kept per context from word 0, CRC_EXPECT
  (word 3 bits 95:64, in the last beat in both configurations) per context from its beat;
  in cycle 1 ``desc_t.crc_en`` is CRC_EN, ``desc_t.crc_cmp`` CRC_CMP and CRC_EN (CRC_CMP
  without CRC_EN is ignored), ``desc_t.crc_expect`` CRC_EXPECT with ``crc_cmp``, else 0. The
  sequencer passes them into the completion transfer entry (``cpl_xfer_t``); they are
  checked nowhere else (a move descriptor with an early code keeps them, and its record has
  CRC_VALID = 0 because it moved nothing).

In the cycle of the last beat (cycle 0) the descriptor is classified from the per-channel
state selected by the beat's ID: discarded (the channel has descriptors to discard, or is
draining or reset), read error (the first beat answered other than OKAY: DECERR gives
RD_DECODE, SLVERR and EXOKAY give RD_SLAVE), ownership miss (PHASE differs from the lap
parity of the consume count), or kept; the completion names the context. In cycle 1 the
event updates the walker and the store, the descriptor is read from that context, and
``desc_t.err`` is the first of DESC_FORMAT, INTERNAL, RD_DECODE (source extent, MM2S and
MM2MM; not for a FILL descriptor, which reads nothing), WR_DECODE (destination extent,
S2MM and MM2MM). For a FILL descriptor ``desc_t.fill``, ``fill_mode`` and ``fill_pattern``
are set (FILL_PATTERN is kept per context from the first beat of word 3: the last beat in
chiplet-io, the seventh of eight in link-bringup); for a move descriptor they are 0.

Choice and cost
~~~~~~~~~~~~~~~

Per-ID assembly contexts were chosen over fewer distinct ARIDs (one ID for bulk fetches and
one for the latency class, each with one context, and a FIFO of fetches per ID to name the
channel). That scheme would cost about a quarter of the flops below (two contexts), but
ARID would not be the channel (as the architecture, the data port and the bench's port
monitors have it), and the bulk fetches of all channels would have to return in issue
order behind one another. A single assembly register with one beat counter would need the
descriptor port never to interleave the beats of two bursts. The cost of the contexts,
against that single register, chiplet-io (flops counted from the RTL; cells, area and slack
from ``make synth CONFIG=chiplet-io UNIT=ut_desc_fetch``, the fetcher alone, before
placement, with port delays of 30 % of the period):

- Flops: per context about 413 (326 bits of words 0 to 2 that cycle 1 reads, the other
  bits of those words having no reader; X_LEN - 1; 4 flags; 51 result bits), eight
  contexts about 3,300 against about 440 for the single register; per channel 41 (beat
  position, first failing response, PHASE, SOP, EOP, Y_COUNT - 1, Z_COUNT - 1) and 6 in the
  context map, 752 for 16 channels; the input register of the byte count, 68. About 3,700
  flops more in all. link-bringup has two contexts.
- Logic: the cycle-1 read of a context (an 8:1 select of about 380 bits into the prefetch
  store's write data and the bypass offer), the 16:1 select of Y_COUNT - 1 and
  Z_COUNT - 1 and the 8:1 select of X_LEN - 1 into the extents' stage 1, and a write
  enable per context register.
- Timing: the beat's ID selects its channel's state (16:1) and, through the map, its
  context (8:1); the Booth digits of the extents' stage 1 come behind one 16:1 select
  from the ID; the classification in cycle 0 starts from the port's RID, not from a
  register. The cycle-1 read adds three select levels before the bypass offer, whose
  early code comes from per-context flags (no 32-bit compare in cycle 1); the ring slot
  is selected in cycle 1 by the completion's channel, off the ID's fan-out. The pipelines
  have the depth they would have with the single register, so the latencies below hold
  for both.
- Synthesis: 66,724 cells and 10,321 um2, against 51,668 cells and 8,101 um2 for the
  fetcher with the single register (the same run on that design): 15,056 cells (29 %) and
  2,220 um2 (27 %) more.
- Paths this design adds below 300 ps of slack in that run: the beat's ID to the extents'
  stage-1 registers, 215 to 237 ps (the ID's fan-out, the 16:1 select of the counts, the
  Booth digits, five compressor levels); the read data to the per-context X_LEN - 1 and
  zero-length flag, 297 and 283 ps (a 32-bit decrement or compare into eight context
  registers); the configuration to the ring slot of the bypass offer, 251 ps (port to
  port: 550 ps of logic between the two 30 % budgets). None is pipelined: in chiplet-io
  the destination word completes on beat 2 of 4, so its extent has no room for a third
  stage before the last beat, and a register behind the port would add a cycle to the
  last beat to offer (budget: 1 cycle). Should a layout make them fail: the Booth digits
  recoded per channel when word 0 arrives (one decode less behind the ID), and the -1 of
  X_LEN - 1 folded into the extents' stage-2 compressors.
- What serializes: nothing beyond the port. One beat is taken per cycle and at most one
  descriptor completes per cycle; the context count never limits the fetches in flight.

Prefetch store and offers
-------------------------

One ``ut_ram_1r1w`` of ``NUM_CH x 2**ceil(log2 PREFETCH)`` words of ``desc_t``, addressed
{channel, entry}: 64 x 398 bits in chiplet-io (seven ``fakeregfile_64x64`` in synthesis),
4 x 363 bits in link-bringup (flops). Per channel in flops: head, tail, count, stored EOP
descriptors, chain-break state and the partial-chain timer. A kept descriptor is written in
cycle 1 unless the bypass offer of that cycle is accepted.

- Bypass: decided in cycle 0 when the channel's store is empty, its chain may be released
  and ``seq_fetch_ready`` of the channel is high; the descriptor is offered from the
  assembly context in cycle 1 (budget: cycle 1). The bypass wins over the output register
  in the same cycle; that descriptor stays stored and is selected again.
- Otherwise: select (cycle S) a ready channel, not already in the offer pipeline, with a
  stored head that may be released, latency class first, round-robin; read the RAM; load
  the output register in S+1 and offer it in S+2 if the channel was still ready in S+1 (the
  register's data follows every RAM read; only its valid waits for the bypass decision of
  S+1, which starts at the port's RID). Different channels are offered back to back, one
  per cycle.
- Hold until last-of-chain (MM2S): the head is released while an EOP descriptor is stored
  (the head's chain ends at the first stored EOP) or the chain is broken. Other directions
  are not held: an MM2MM descriptor is a transfer of its own and is offered as soon as it
  is stored and ``seq_fetch_ready`` of its channel is high (the sequencer raises it when the
  channel's read and write contexts are both free).
- Chain breaks (MM2S): CHAIN_LENGTH when the store is full of one open chain; CHAIN_TIMEOUT
  when an open chain has been held, with the channel RUNNING, for ``chain_timeout`` ticks of
  16 cycles (0 = off; the first tick falls anywhere in the first 16 cycles), with one
  ``fetch_regs_chain_stall`` pulse. Every descriptor of the broken chain, up to and
  including its EOP descriptor, also when fetched later, is offered with that code in place
  of its own; the break ends when that EOP descriptor is accepted. A drain that consumes
  the broken chain's EOP descriptor (stored, or kept in the drain's first cycle and not
  taken by the bypass) ends the break as its acceptance would; a drain that drops no EOP
  descriptor of the chain keeps the break (the chain's descriptors still in flight or not
  yet fetched are fetched again after the next start and still belong to the broken
  chain); an abort ends it with the ring reset.

SEC-DED ECC of the prefetch store
---------------------------------

Memory ``ECC_M_DESC`` of the ECC registers (:doc:`../registers`, "SEC-DED ECC"). The store
RAM is a ``ut_ram_1r1w_ecc`` (:doc:`common`): each word holds the ``desc_t`` and its check
bits side by side (no second array): chiplet-io 64 x (398 + 54) = 452 bits (six codewords of
72 bits and one of 14 + 6; eight ``fakeregfile_64x64`` columns in synthesis in place of
seven), link-bringup 4 x (363 + 47) bits of flops. The descriptor is encoded at the write
(cycle 1 of a kept descriptor) and decoded combinationally in S+1, between the RAM output
and the output register, with the chain-break code: the offer stays at S+2, no cycle is
added. The bypass (cycle 1 from the assembly context) does not pass through the RAM and is
not changed, so ``perf_fetch_to_data`` (bypass path) and ``perf_doorbell`` gain no cycle
by construction (figures under What was run).

- Single-bit error (data or check bit): corrected, counted.
- Uncorrectable error in the word: the output register is loaded with a poisoned
  descriptor: every field zero except ``chan`` (the channel of the read, from the select
  register), ``index`` and ``phase`` (the ring slot and lap parity of the channel's store
  head, kept in flops: set from the written descriptor when it becomes the head, stepped
  by one ring slot, modulo the ring size, at each pop, the parity flipping at the wrap),
  ``sop`` = ``eop`` = 1 and ``err`` = ERR_ECC_UNCORR. It is offered like any stored
  descriptor. The sequencer takes it as an early-coded descriptor: its completion entry has
  the code, zero bytes, zero USER_TAG, no IRQ, EOP 1, and no bus access is made for it; an
  MM2S packet left open by the chain it belonged to is closed by a null burst (the rule of
  any early-coded EOP descriptor). The record is written at its ring slot.
- Its acceptance (``out_acc`` with the poisoned entry) raises ``ecc_evt_t.halt`` with
  ``halt_chan`` = its channel one cycle later: the channel error-halts whatever
  CONT_ON_ERR says, its error log has the slot and code from the record path. The halt is
  raised at the acceptance, not at the read, so the record is certain: an offer that is not
  accepted is withdrawn and the entry read again later (each such read counts again).
- Chain logic: the store's chain hold counts the EOP bits of its entries from flops
  (``eopf_q``, one bit per entry, written with the entry), not from the RAM word, so a
  poisoned EOP, SOP or OPCODE cannot change the hold, the break state or the stored-EOP
  count; the poisoned descriptor is a chain of one (SOP and EOP set) for the sequencer and
  the packer; a chain-break code is not applied to it (ECC_UNCORR stands). The remaining
  descriptors of its chain, if any, are offered after the channel resumes, as after any
  error-halt in a chain.

Events: one instance; the error address is the RAM address ``{channel, entry}``; counts
and address registered in ``ut_ecc_evt``. Injection: one writing instance, the store write
(``store_wr``); the bypass writes nothing and takes no injection.

Storage added: the check bits (chiplet-io 64 x 54, link-bringup 4 x 47), per channel the
head index and phase (17 flops) and the EOP bits of the entries (``PF_SLOTS``), one flop of
the output entry's EOP and one poison flag, the halt register (1 + ``CH_W``).

Rollback and retry
------------------

On an ownership miss or a read error in cycle 1: the fetch count returns to the consume
count (the failing descriptor is fetched again later), every descriptor of the channel
still in flight is counted for discarding (its data is dropped as it arrives and returns its
reservation), and the channel waits. After a miss it waits for a doorbell or a due poll; if
a doorbell arrived after the oldest fetch in flight was issued, it retries at once, so a
doorbell that races the fetch it announces is not lost.

After a read error (``fetch_all_err`` carries the channel, code and ring slot) the channel
waits for the next doorbell or the retry interval, whichever comes first. No poll runs
during the wait; the channel's poll counter times the retry instead: it counts ticks of 16
cycles from the error, whatever ``poll_interval`` and ``poll_en`` are, and at the 256th tick
(``ERR_RETRY_TICKS``; 4,081 to 4,096 cycles after cycle 1 of the failing descriptor) the
wait ends. The channel then requests as after a doorbell, the failing slot first. The wait
also ends in the first cycle in which the channel does not accept (``accept`` low:
error-halt, halt, drain), so a channel that error-halted on the read error fetches its
posted descriptors again, from the failing slot, as soon as CTRL.RUN = 1 resumes it, with
no doorbell. A channel with CONT_ON_ERR stays RUNNING and retries on the interval (or at a
doorbell) until the read succeeds; each failing retry is an error event again.

Why an interval: a retry at once would repeat a persistently failing read (a SLVERR on the
ring's memory) every few cycles, each taking a fetch in flight for a round trip (in
link-bringup the only one a bulk channel may use) and the descriptor port from the other
channels; a retry only at a doorbell leaves a RUNNING channel whose descriptors are all
posted hung. With the interval a persistent error costs the channel at most one fetch per
4,081 cycles besides those its doorbells start, and the ring goes on by itself once a
transient error is gone. The interval is fixed and timed by the poll counter, which has
nothing else to count during the wait, so no flop or register is added.

The poll timer of a channel with ``poll_en`` counts ticks of 16 cycles from its last fetch
while RUNNING and not in a read-error wait; at ``poll_interval`` ticks (0 = off) a poll fetch
is due.

``ut_desc_fetch_walk_chk`` asserts the wait: no grant of a waiting channel
(``a_err_wait_no_grant``); the wait ends by the ``ERR_RETRY_TICKS``-th tick
(``a_err_retry_late``), not before it without a doorbell (``a_err_retry_early``), and in the
cycle after the channel does not accept (``a_err_wait_resume``). The top-level tests of the
rule are those of item ERR-10 of :doc:`../testplan`.

Ordering
--------

Descriptors of one channel are requested, returned (same ARID), consumed and offered in
ring order; the bypass is used only when nothing of the channel is stored or in the offer
pipeline. Channels are independent.

Drain, halt, abort
------------------

- Halt and error-halt (``accept`` low): no new fetch; stored descriptors wait (ring state,
  not busy); no offer because ``seq_fetch_ready`` is low; a read-error wait ends, so the
  next start fetches again.
- Drain (``drain`` high): the channel's store is emptied (its descriptors count as
  consumed, no records), the fetch count is set to the consume count, and every descriptor
  still in flight is discarded as it arrives.
- Ring reset (``ring_reset``, end of an abort): producer, fetch and consume counts to 0
  (expected PHASE 1), the store, break state, chain sequence, timers and retry state
  cleared; descriptors still in flight are discarded.

Busy vector
-----------

``fetch_ctl_busy[c]`` is high while a fetch of ``c`` is in flight (reservations cover the
grant and AR registers, the beats and the assembly context up to cycle 1), while ``c`` is
in the RAM read stage or the output register, or offered on the bypass.

Latency and throughput (chiplet-io)
-----------------------------------

==========================================================  ======  ======
Path                                                        Cycles  Budget
==========================================================  ======  ======
doorbell visible to descriptor AR handshake (ARREADY high)  3       4
last descriptor R beat to ``fetch_seq_valid`` (bypass)      1       1
stored head to offer (select, RAM read, output register)    2
==========================================================  ======  ======

The first two figures were measured in a unit-level simulation of the fetcher alone with
per-ID contexts, in both configurations (ten descriptors each, ports ready); the third is
the depth of the offer pipeline by design. The top-level figures are those of
``perf_doorbell`` and ``perf_fetch_to_data``.

What was run (SEC-DED ECC)
--------------------------

On the design with the ECC of the prefetch store (the ECC RAM wrapper, the poisoned
descriptor, the head index, phase and EOP flops, the ECC halt), before the read-error retry
interval: top-level runs (the read side's four memories protected and connected to the ECC
register buses; tb_top built once per configuration, the runs started from the built
simulators with the test lists' seeds and plusargs, not through ``make test``): ``ecc_rd``
(the directed injection test, both configurations) passes; ``perf_egress``,
``perf_fetch_to_data``, ``perf_doorbell``, ``perf_lat_class``, ``lat_class_both``,
``perf_copy``, ``err_halt_codes``, ``early_codes``, ``chain_length``, ``desc_interleave``,
``mm2s_drain_open``, ``drain_queued_ar``, ``mixed3_random``, ``mm2mm_rd_err``,
``lbuf_lend_drains`` (seed 1 each, both configurations: 30 of 30 pass) and, in both
configurations, also ``mm2s_random``, ``mixed_random``, ``lat_copy_random``,
``lat_copy_preempt``, ``long_backpressure``, ``mm2s_backpressure``, ``cov_inflight``,
``lbuf_lend_switch``, ``mm2mm_unaligned``, ``mm2mm_err_order``, ``halt_held_bytes``,
``error_resume``, ``chain_timeout``, ``desc_read_error``, ``perf_copy_stall``,
``perf_copy_egress`` (32 of 32). chiplet-io figures: ``perf_egress`` 1,024 beats in 1,024
cycles; ``perf_fetch_to_data`` worst 4 cycles; ``perf_doorbell`` worst 3; ``perf_lat_class``
worst 6; ``lat_class_both`` read-side latency class worst 6, latency-class copy worst 15
cycles (target 16); ``perf_copy`` 0.946 / 0.947, 0.932 / 0.932 and 0.936 / 0.937 read /
write beats per cycle, the same figures as without the ECC. ``ecc_rd`` was run once on a
copy of the design with two planted faults (the landing buffer's egress poison flag tied
low; TDATA taken from the output register without the decoder; link-bringup): it fails on
both (the poisoned descriptor's record has code 0 and the channel does not enter ERROR; an
egress byte differs by the injected bit). ``make lint`` and ``make elab`` pass on that
design. Not run: the other seeds and tests of the lists, ``make test`` as a whole, coverage,
formal, synthesis and layout.

Not in this release
-------------------

- Word 3 bits 127:64 and the reserved fields of words 0 to 3 are not checked.
- The timers count in ticks of 16 cycles shared by all channels, so a timeout starts up to
  15 cycles early or late.
