Completion writer (cpl)
=======================

Function
--------

``ut_cpl`` writes one 16-byte completion record per accepted descriptor over the write
channels of the descriptor port, in descriptor order per channel, only after the
descriptor is complete: after the stream sink accepted its last egress beat (MM2S), after
its last write response (S2MM, MM2MM), or at once for a descriptor with an early code (no
bus access). It batches consecutive records of a channel into one burst when batching is
on, counts the records whose write response has returned, coalesces interrupts per channel
by count and timer, and writes the MSI after the write responses of the records it covers.
The completion timing follows "The Transmit DMA Path", sections 12 and 13 (a completion is
reported when the transfer is done, never when the descriptor is fetched); the pairing of
a transfer queue with a response queue of equal depth follows "odma_mm2s: Architecture and
Design Description", sections 4 and 5.

Submodules (all in ``rtl/cpl``):

==================  =======================================================================
Module              Function
==================  =======================================================================
ut_cpl              unit top: queue RAM, RAM read return, busy vector, instances
ut_cpl_chan         one per channel: transfer queue head flops and pointers, response queue,
                    head record, complete count, batch limits and timer
ut_cpl_writer       record selection, issue stage, AW and W queues, error events
ut_cpl_coal         B tracking, completion counts, record events, coalescing, MSI requests
ut_cpl_pkg          sizes and internal structs of the unit
==================  =======================================================================

Interfaces
----------

See :doc:`../interfaces`: ``seq_cpl_xfer`` and ``cpl_seq_room`` (sequencer, completion
entries), ``egr_cpl_rsp`` (egress port), ``wr_cpl_rsp`` (write side), the descriptor port
AW, W and B channels (the fetcher owns AR and R), ``ctl_all_cmd`` (``drain``,
``ring_reset``; ``accept`` and ``halt`` are not used here), ``cpl_ctl_busy``,
``cpl_all_err`` and the register bank outputs ``cpl_regs_cpl_idx``, ``cpl_regs_rec``,
``cpl_regs_irq_set`` and ``cpl_regs_gerr_set``; for SEC-DED ECC the injection controls
``regs_cpl_xfer_inj`` and ``regs_cpl_resp_inj`` (``ecc_inj_t``, the ECC_INJ registers of
the memories ECC_M_CPL_XFER and ECC_M_CPL_RESP) and the events ``cpl_regs_xfer_evt`` and
``cpl_regs_resp_evt`` (``ecc_evt_t``, section "SEC-DED ECC" below). The record and MSI formats are those of
:doc:`../formats`.

* ``cpl_seq_room[c]``: registered, computed a cycle ahead: the occupancy of channel c's
  transfer queue in the previous cycle, plus the entry shown in ``seq_cpl_xfer`` then,
  plus the entry that an acceptance of c in that cycle shows now (decoded from
  ``fetch_seq_valid``, the offered channel and ``seq_fetch_ready``: a short path that ends
  in this flop), is below ``CPL_DEPTH``. Pops are counted a cycle late. The sequencer's
  ready and the fetcher's store selection start from this flop.
* Every AW, W and B output comes from flops: ``cpl_daw`` is the head of the AW queue,
  ``cpl_dw`` the head of the W queue (with the beat select of a two-beat record), BREADY a
  flop that is high from the first cycle after reset.
* Record writes: AWID 0 for every write (B returns in issue order), INCR, AWSIZE of the port
  (16 bytes in chiplet-io, 8 bytes in link-bringup), AWLEN = records x ``CPL_REC_BEATS`` - 1,
  address = completion base + 16 x DESC_INDEX of the first record, all strobes set, AxCACHE,
  AxPROT and AxQOS from the channel's AXI attributes.
* MSI: AWSIZE 4 bytes, AWLEN 0, address MSI_ADDR with bits 1:0 cleared; the data word is
  repeated in every 32-bit lane and only the strobes of the four addressed bytes are set.
* ``cpl_all_err``: registered one-cycle pulse per record whose code is not ERR_OK, in the
  cycle after its selection (the same cycle as the issue stage), with channel, code and ring
  index.
* ``cpl_regs_rec``: registered one-cycle pulse per record, with channel and BYTES, one
  cycle after the record is retired (its burst's B returned). ``cpl_regs_cpl_idx[c]``
  counts the same records (``PIDX_W`` bits, wrapping) and is updated on the same edge.
* ``cpl_regs_gerr_set``: bit 0 for a record burst, bit 1 for an MSI whose B is not OKAY;
  one pulse per B, when the burst's last tracked entry is retired.
* ``cpl_regs_irq_set[c]``: registered one-cycle pulse per coalesced interrupt when IRQ_EN.

Record fields
-------------

BYTES is the entry's byte count (0 for an early code), or the write response's byte count
when the response came from the write side; PHASE, DESC_INDEX and USER_TAG are the entry's;
EOP is the entry's, or the write response's for an S2MM channel; ERR is the early code, else
the response code. Reserved bits are zero.

An MM2MM descriptor's response comes from the write side (the copy writer), after the B of
its last write burst, as for S2MM: BYTES is then the response's count, which for a copy is
the descriptor's byte count (every byte of the block is written, also the bytes of a
failing read); EOP is the entry's, that is the descriptor's EOP flag (the direction selects
the response's EOP for S2MM only); ERR is the response's code, the first failing event of
the copy in transfer order (:doc:`../formats`), or the early code with no response. The
unit has no other MM2MM rule: the direction only selects the EOP.

SEC-DED ECC
-----------

Two protected memories (:doc:`../registers`, section "SEC-DED ECC"): the transfer queue
RAM (ECC_M_CPL_XFER) and the response queues (ECC_M_CPL_RESP). Both are decoded in the
cycle that reads them, so the ECC adds no cycle to the record path (the latency table
below holds with it).

**Transfer queue RAM.** ``ut_ram_1r1w_ecc`` (``DEC_REG = 0``): each entry (137 data bits,
``cpl_entry_t``: early code [3:0], CRC_EXPECT [35:4], CRC_CMP [36], CRC_EN [37], IRQ [38],
EOP [39], BYTES [87:40], USER_TAG [119:88], PHASE [120], DESC_INDEX [136:121]) is stored
with its 21 check bits (three codewords: data bits 0 to 63 with 8, 64 to 127 with 8, 128 to
136 with 5), 158 bits, positions 137 to 157 in ECC_INJ. The decoder works on the RAM output
in the read-return cycle and the head flops load the corrected entry. One instance: the injection (``ut_ecc_inj``, N =
1) acts on the RAM writes, one per accepted descriptor; ARM reads 0 from the third core
cycle after the injected write (``inj_done`` is registered in ``ut_ecc_inj``, then once in
the register bank), for the response queues too. The error address is the RAM address
{channel, slot} (CH_W + log2(CPL_DEPTH) bits:
7 in chiplet-io, 3 in link-bringup). An entry is only read from the RAM when the two head
flops are occupied when it arrives; an entry that goes straight into the head flops (the
bypass) is never read back, so an error injected into its RAM copy never shows.

**Response queues.** Per channel, each of the ``CPL_DEPTH`` response slots stores two
codewords in its flops: {zero-byte flag, write-side flag, code} with 5 check bits and
{EOP, BYTES} (written by write-side responses only) with 7. Stored word for ECC_INJ, 67
bits: data bits code [3:0], write-side flag [4], zero-byte flag [5], BYTES [53:6], EOP
[54]; check bits of the first codeword [59:55], of the second [66:60]. The zero-byte flag
(a write-side response of 0 bytes) repeats in the first codeword what BYTES says in the
second: one injection makes at most one codeword uncorrectable, so whether the response's
CRC_EN entry takes a CRC32C result (section Inline CRC32C) is always read from a codeword
that decoded (the flag, or BYTES when the first codeword is the poisoned one), and the side
from the channel's direction. The encoders sit at the slot writes (one per response
position of an egress response, one for the write-side byte count), the two decoders after
the read multiplexer of the head response, in the record cycle, and only a queued response
is decoded (a response taken by the head in its arrival cycle is not stored first). The
second codeword counts only for a write-side response. N = NUM_CH instances (instance =
channel): a one-shot injection acts on the first slot written by the lowest-numbered
channel that writes a response in that cycle (a position in BYTES, EOP or their check bits
takes effect only on a write-side response, the only one that writes them). Errors are
counted once, when the record that takes the queued response is popped; the error address
is {channel, slot}, as for the transfer queue.

**Head flops.** The two head entries per channel (loaded from the decoded RAM output or
straight from the sequencer's entry) are not protected: they are pipeline registers of the
record path, and a decoder there would add logic to the record select. This is listed in
the known issues.

**Poisoned entries.** Both memories are per channel, so the channel of a poisoned word is
always known: an uncorrectable error gives an ECC halt of that channel
(``ecc_evt_t.halt``, registered with the counts, one cycle after the read or the pop; no
halt for a transfer entry read while its channel drains, since it is discarded) and the
record is still written, with ERR = ECC_UNCORR. ``fatal`` is never set here. Where the
record's fields come from:

==============  ==================================  ====================================
Field           Poisoned transfer entry             Poisoned response
==============  ==================================  ====================================
ERR             ECC_UNCORR                          ECC_UNCORR
DESC_INDEX      the entry as read, limited to the   the entry (trusted)
                channel's ring size (not trusted)
PHASE,          the entry as read (not trusted)     the entry (trusted)
USER_TAG
BYTES           the write-side response when there  the write-side response as read (not
                is one (trusted), else the entry    trusted when its codeword is the
                as read (not trusted)               poisoned one), else the entry
EOP             as BYTES (S2MM), else the entry     as BYTES (S2MM), else the entry
                as read (not trusted)
IRQ             the entry as read (not trusted):    the entry (trusted)
                the coalescing count and the MSI
                follow it
CRC_VALID,      CRC_VALID = 0, DESC_INDEX           CRC_VALID = 1 and the CRC32C with
bits 95:64                                          CRC_EN (trusted: the result pairs by
                                                    the queue's flags)
record address  completion base + 16 x DESC_INDEX   trusted
                above when the entry is the head
                of its burst: inside the channel's
                completion ring, the slot not
                trusted; else its slot in the
                burst of a trusted head
==============  ==================================  ====================================

A poisoned transfer entry lands in the head flops with its early code replaced by
ECC_UNCORR (the marker of the poison; the sequencer passes that code on only for a
descriptor whose fetch was poisoned, whose record is then handled alike) and its index
masked with the channel's ring size; the entry's need for a response is taken from the
queue's own needs-response flags (``need_q``, set from the sequencer's entry at the push,
never from the RAM), so a poisoned entry still pairs with its response and the response
queue stays aligned for the records that follow. The record's error event
(``cpl_all_err``) then carries ECC_UNCORR and DESC_INDEX as in the table, so the channel's
ERR_LOG, which first logged the ECC halt without an index, names that index (trusted for a
poisoned response, not trusted for a poisoned transfer entry). A poisoned transfer entry's
CRC_EN is not trusted either: its record has CRC_VALID = 0. Whether it takes a CRC32C
result is the queue's own needs-CRC32C flag (``cneed_q``, section Inline CRC32C): the
poisoned entry waits for the result that the engine still delivers for its bytes and pops
it with its record, which drops the value, so the channel's CRC32C queue stays aligned for
the records that follow. The side of a queued response (which decides BYTES, EOP and
whether its second codeword is decoded) is the channel's direction, never the stored
write-side flag, so a poisoned first codeword never makes the unit decode flops that no
response wrote. With batching on, a
poisoned head is requested alone (``want`` of one), and the record after it waits one cycle
for the ring-end and 4 KB limit of its own index, so a poisoned index never moves the
records of a burst after it (the burst address is that of its first record).

Inline CRC32C
-------------

The transfer entry carries CRC_EN, CRC_CMP (kept by the fetcher only with CRC_EN) and
CRC_EXPECT (``cpl_xfer_t``, stored in the queue RAM with the entry). The CRC32C results of
CRC_EN descriptors arrive from the four CRC engines (``crc_cpl_valid``, ``crc_cpl_res``:
the egress packer's, the two copy packers', the ingress aligner's; each gives up to
``PREFETCH`` results of one channel per cycle, in descriptor order from index 0; a
channel's results come from one engine only, the one of its direction and latency class)
and go into the channel's CRC32C queue: ``CPL_DEPTH`` results of 32 bits in flops, written
at the write pointer plus the result's index, with a count. Every result pairs with the
oldest CRC_EN entry without one, so the queue cannot overflow.

* A CRC_EN entry without an early code from the sequencer needs its result as it needs its
  response (a flag per entry, ``cneed_q``, set at the push from the sequencer's entry,
  never from the RAM, so also for an entry that the RAM read as poisoned): the
  head record is complete when its response is there (queued or arriving) and its result
  is there (queued, or arriving in the same cycle: bypass into the record, as for the
  response). The complete count of batching counts the results in the same way (by the
  same flags).
* The record then has CRC_VALID = 1 and the CRC32C in bits 95:64 in place of DESC_INDEX.
  With CRC_CMP a result that differs from CRC_EXPECT gives CRC_MISMATCH when the response's
  code is OK; every other code stands. A record with an early code from the sequencer has
  CRC_VALID = 0 and its DESC_INDEX; such an entry takes no result (its descriptor moved
  nothing, the engines never see it).
* An S2MM CRC_EN descriptor whose write response has 0 bytes (a null end: a halt null
  slot, or an ingress packet's empty last beat right after a buffer end) has no result:
  its CRC32C is that of no bytes, 0, and nothing is popped. The complete count leaves such
  an entry out (it waits for a result that does not come), so when it is the head of a
  complete record and the count is 0 the channel requests a burst of that one record.
* Drain flushes the CRC32C queue with the channel's other queues and takes no result while
  draining. Results of a drained descriptor still inside an engine keep the channel busy
  (``ut_crc_port``), so they cannot arrive after the drain has ended.

Timing: the head needs its result by the cycle its response is visible (cycle 1 of the
table below), else the record waits for it. The write side's responses come after the
descriptor's last B, many cycles after its last byte passed the copy packer or the
ingress aligner, whose engines give the result LAT cycles after the beat
(``ut_crc_pkg::crc32c_lat``: 10 in chiplet-io, 8 in link-bringup). For egress the port's
response comes two cycles after the port took the beat (output register, then the
registered response), so the egress engine takes each beat as it enters the egress
packer's output queue (cycle m); the port takes it in f >= m + 1 and the response is
visible in f + 2 >= m + 3, up to LAT - 3 cycles before the result. The record of a CRC_EN
egress descriptor then waits for its CRC32C (``crc_ok``), so the last egress beat to
AWVALID figure (3 cycles, perf_cpl) holds for descriptors without CRC_EN; with CRC_EN the
record comes up to LAT - 3 cycles later (7 in chiplet-io). The packer's output queue
has a parameter HOLD (``ut_pack``, a minimum residence of each beat) that would give the
3 cycles with CRC_EN too; it is 0 in ``ut_dma_top``, because a hold of LAT - 2 cycles
delays every egress beat by LAT - 3 cycles, with CRC off too, and keeps a draining
channel's beats behind a stalled sink's beat in the deeper queue (``lbuf_lend_drains``
failed with such a hold, on an earlier revision).

Pipeline and latency
--------------------

Cycle numbers count the cycles in which a register value is visible; the response register
of the egress port (or the write side) is visible in cycle 1.

=========  ==================================================================================
Cycle      Work
=========  ==================================================================================
1          The response is merged into the channel's head state (bypass into the head
           record when the response queue is empty). Every channel whose head record is
           complete requests; a round-robin arbiter (``ut_rr_arb``) picks one, its record,
           completion base and attributes are multiplexed into the select register. The
           head is popped: the next entry moves up from the second head register and the
           queue RAM is read for the entry after it.
2          Issue: the record address (base + 16 x index, one 48-bit add) is computed; the
           record enters the W queue and the B tracking queue; with the last record of its
           burst the AW entry is written and the burst's W entries are released.
3          ``cpl_daw_valid`` and ``cpl_dw_valid`` are visible (queue heads, from flops).
=========  ==================================================================================

With batching off the last egress beat accepted in cycle 0 (or the last B of the write side)
leads to AWVALID in cycle 3, the budget of the specification. One record per cycle can be
selected, also back to back from the same channel: records of early-coded entries that wait
behind an entry without its response go out in the cycles right after it. The queues ahead
of the port (W queue ``CPL_MAX_BATCH`` records, AW queue 3 bursts, B tracking
``2 x CPL_DEPTH`` writes) are counted at selection including the write of the issue stage,
so the issue stage never stalls.

Batching (BATCH.SIZE 2 to 8; 0 and 1 are off) takes up to ``min(BATCH.SIZE, CPL_MAX_BATCH)``
consecutive records of one channel, ``CPL_MAX_BATCH = min(8, CPL_DEPTH)`` (records wait in
the transfer queue until their burst goes, so a batch cannot exceed it). A channel requests
a burst when that many records are complete, when the records left before the end of the
completion ring or before the next 4 KB boundary of the completion ring are all complete,
or when its head record has been complete for BATCH.TIMEOUT cycles (the timer restarts with
each burst). The burst is taken one record per cycle from that channel only; its AW is
written with the last record, so all its W beats are in flops before the first is offered
and WVALID never drops inside a burst. The complete count that decides a burst is computed
from the channel's flops and registered, so it is one cycle old; the pop of that cycle is
subtracted, and since entries and responses only add complete records the count never
exceeds the truth. A batch therefore leaves one or two cycles after its last record became
complete.

State and storage
-----------------

=============================  =============================================================
Store                          Size and implementation
=============================  =============================================================
transfer queue RAM             ``NUM_CH x CPL_DEPTH`` entries of 137 bits (index, phase,
                               user tag, bytes, EOP, IRQ, CRC_EN, CRC_CMP, CRC_EXPECT, early
                               code) and 21 check bits at {channel, slot},
                               ``ut_ram_1r1w_ecc``: 128 x 158 in chiplet-io (three
                               fakeregfile_128x64 by the wrapper's rule, :doc:`common`), 8 x
                               158 in link-bringup (flops). Every accepted entry of a
                               channel that is not draining is written; one read per cycle.
head flops, per channel        two entries (the oldest and the next) and their count; pointers
                               (write, read, load) with wrap bit
response queue, per channel    ``CPL_DEPTH`` entries in flops: code, write-side flag and
                               zero-byte flag with 5 check bits, and BYTES and EOP of
                               write-side responses with 7 check bits; up to ``PREFETCH``
                               codes are written per cycle
CRC32C queue, per channel      ``CPL_DEPTH`` results of 32 bits in flops, write and read
                               pointers and a count; up to ``PREFETCH`` results written per
                               cycle
complete count, per channel    needs-response and needs-CRC32C flags of each queued entry
                               (head first), the registered complete count and the
                               registered ring-end and 4 KB limits, the batch timer (16 bits)
select and issue registers     one record, its base, burst bookkeeping, the AW of a burst
                               being issued
W queue                        ``CPL_MAX_BATCH`` entries (record data, strobes, one-beat flag,
                               last flag), ``ut_fifo``
AW queue                       3 entries, ``ut_fifo``
B tracking                     ``2 x CPL_DEPTH`` entries (channel, BYTES, IRQ, MSI, last of
                               burst) and a B response queue of the same depth, ``ut_fifo``
per channel counters           completion count (17 bits), coalescing count (8 bits) and
                               timer (16 bits), tracked writes, MSI pending
ECC                            the injection and event registers of ``ut_ecc_inj`` and
                               ``ut_ecc_evt`` for each memory, and each memory's halt
                               register (valid and channel)
=============================  =============================================================

Flop counts, on revision ``cc8468c`` (the unit without the ECC and the CRC32C fields and
queues; not counted since): Yosys (read_slang, proc, flatten) counted 1,752 reset flops and
12,992 datapath flops in chiplet-io, of which the write-side byte counts of the response
queues take 16 x 8 x 48 = 6,144; in link-bringup 239 and 2,470, with the 8 x 103 queue RAM
as an inferred memory. Counted from the RTL, not by a tool: the response queues' check bits
add 16 x 8 x 12 = 1,536 datapath flops in chiplet-io, their zero-byte flags 16 x 8 = 128,
and the CRC32C queues 16 x 8 x 32 = 4,096.

Flow control
------------

The sequencer accepts a descriptor of channel c only with ``cpl_seq_room[c]``, so the
transfer queue never overflows. Every response pairs with the oldest entries of its channel
that wait for one (entries with an early code from the sequencer take none), so the
response queue of equal
depth never overflows and has no ready. The head registers are refilled from the queue RAM
with the pop of the channel (a read in the pop cycle, data in the next), or loaded directly
from the arriving entry when every older entry is already in the head registers; so the RAM
read port only ever serves the channel popped in that cycle. BREADY is always high: the B
queue cannot overflow because there are never more bursts outstanding than tracked writes.

Ordering
--------

Records of a channel leave in queue order, which is acceptance order and so ring order.
Records of different channels and MSIs are interleaved by the selection; when records and
MSIs both wait they alternate. B responses return in issue order (one AXI ID) and retire
the tracked writes in order, one per cycle.

Interrupt coalescing and MSI
----------------------------

Per channel, retiring a record with the descriptor's IRQ flag adds one to the coalescing
count. The interrupt fires when the count reaches COAL_COUNT (0 acts as 1), or when
COAL_TIMER (non-zero) cycles have passed since the first record of the count was retired;
the count and timer restart, the record retired in the firing cycle being covered. The
interrupt pulses ``cpl_regs_irq_set[c]`` when IRQ_EN and, when MSI_EN, requests an MSI.
Because the interrupt is decided only when records retire, the MSI is issued after the B of
every record it covers. One MSI request is kept per channel: an interrupt that fires while
the channel's MSI is still waiting is covered by that MSI.

Error handling
--------------

A record with an early or response code other than ERR_OK is written normally and gives a
``cpl_all_err`` event at its selection (error log and error-halt are the register bank's
and the controller's). A B response other than OKAY sets GERR bit 0 (record) or 1 (MSI);
the write is not repeated and still counts as retired.

Drain, halt and abort
---------------------

Halt has no effect here: accepted entries complete and their records are written.
While ``drain`` is high for a channel, its queued entries and responses are discarded and
entries and responses that arrive are dropped, without records. Records already selected
(in the issue stage, the AW and W queues or waiting for their B) complete, as does a burst
of that channel that was already being taken when the drain rose (its records were complete;
the queue is cleared after its last record). ``ring_reset`` clears the channel's completion
count, coalescing count and timer and its MSI request.

Busy vector
-----------

``cpl_ctl_busy[c]`` is high while channel c has entries or responses queued, a record or
MSI in the select or issue stage, a burst being taken, writes in the AW or W queues or
waiting for their B (counted from the issue stage until retirement), or an MSI request
pending. Each part rises on the edge where the previous part falls. A coalescing count
below COAL_COUNT does not make the channel busy, even with the timer running.

Checkers
--------

Bound checker modules (``rtl/cpl/cpl_chk.f``): ``ut_cpl_chan_chk`` (room honoured, response
queue never above the waiting entries and never taking a response with no waiting entry,
head registers filled and never overflowing, load pointer consistent, pops only of complete
records, batch records complete from flops; CRC32C results never more than the CRC_EN
entries waiting for one, and from one engine per channel and cycle; the head's stored
CRC_EN equal to the queue's flag unless poisoned, ``a_crc_flag``; a poisoned head's record
alone, ``a_poison_alone``; a queued response's stored side flag equal to the channel's
direction unless its codeword is poisoned, ``a_rq_side``), ``ut_cpl_writer_chk`` (AW and
W valid held with a stable payload, W never dropping inside a burst, W beats per AWLEN,
queue writes only with room, one-hot pops and MSI takes), ``ut_cpl_coal_chk`` (tracking and B queues
never overflowing, B only with an issued ID, BREADY high after reset, MSI taken only when
pending) and ``ut_cpl_chk`` (records of each channel in ring index order, a record with
ECC_UNCORR not checked and taking the next slot of the order; B only with a write
outstanding, RAM reads only for the popped channel).

Verification status
-------------------

On revision ``cc8468c`` (the unit before its integration, without the ECC and the CRC32C
fields): lint (Verilator ``-Wall``, slang) and the Yosys elaboration check (no latch,
``check -assert``) were run on both configurations, and the unit was simulated alone
(Verilator 5.052 with assertions, random initial state) on both configurations and ten
seeds each, with a driver of entries and responses, an AXI write slave with random
AWREADY, WREADY and B latency, and an independent model of the expected records: record
contents and addresses, per-channel order, error events, record events and completion
counts, the latency (AWVALID visible in cycle 3 for egress and write-side responses),
early-coded records going out in consecutive cycles behind a held one, one record per cycle
from one channel in chiplet-io (one per two cycles in link-bringup, where a record is two
beats), coalescing by count and by timer with the MSI after the B of its records, drain and
abort (also during a batch), and batching with the 4 KB and ring-end limits and the
timeout. That bench is not part of the repository; the unit's tests in dv/ are written from
the specification. At the top level the write-side response input is driven by the write
engine in the S2MM tests (``s2mm_*``, ``mixed_random``; :doc:`../testplan`, section "Write
side (S2MM)"): the completion scoreboard requires each S2MM record's AWVALID in a cycle after
the B of its descriptor's last burst, and ``perf_s2mm`` measures the last B to the record's
AWVALID with batching off (at most 3 cycles; worst 3 cycles measured in chiplet-io).
``mixed_random`` also returns B responses of two channels out of AW order (chiplet-io), so
the write-side responses reach the completion writer in another order than their AWs. Those
tests are described here from the test plan; their runs are the suite's, not records of this
page.

SEC-DED ECC (section "SEC-DED ECC"), on revision ``08e4c00`` (before the CRC32C fields; the
transfer entry was 103 bits with 15 check bits): ``make lint`` and ``make elab`` in both
configurations;
``ecc_cpl_xfer`` and ``ecc_cpl_resp`` (``dv/tests/tests_ecc_regs.list``) passed in both
configurations on seed 1. Each holds four records in the queues with BATCH.SIZE = 4 and
injects into the third entry or response: a single-bit error in a data bit and in a check
bit (records equal to the model's, ECC_CE_CNT 1, ECC_ERR_ADDR {channel, slot}), a double-bit
error (the third record with ECC_UNCORR, the others the model's, the channel in ERROR with
CONT_ON_ERR set, ERR_LOG with the descriptor's index, ECC_UE_CNT 1), recovery by RUN = 1
without a core reset, and the uncorrectable address kept in ECC_ERR_ADDR. Two deliberate
faults on a copy of the RTL, built once in link-bringup, were caught: the poisoned transfer
entry landing without the ECC_UNCORR marker (``ecc_cpl_xfer``: the third record had ERR 0,
expected 10) and the uncorrectable queued response passed with its code as read
(``ecc_cpl_resp``: ERR 3, expected 10). With the same build
``perf_cpl`` (last egress beat to record AWVALID, worst 3 cycles, budget 3) and ``perf_s2mm``
(last B to record AWVALID, worst 3 cycles) passed in chiplet-io, and ``cpl_batching``,
``cpl_write_errors``, ``irq_coalesce``, ``stop_cpl_writes`` (link-bringup) and the other
tests listed in :doc:`regs` passed in both configurations. Not tested then: a poisoned
write-side response (BYTES, EOP codeword), now in ``ecc_cpl_poison`` (:doc:`../testplan`);
a poisoned entry during a drain, several channels' errors in one cycle. The record path
with ECC is timed in the synthesis of the whole design (:doc:`../synthesis`).

Not in this release
-------------------

* ECC on the two head entries of each channel's transfer queue (see "SEC-DED ECC").
* More than one MSI waiting per channel: an interrupt that fires while the MSI is waiting is
  covered by it (one MSI for both).
* Records outstanding on the descriptor port are limited to ``2 x CPL_DEPTH`` (16 in
  chiplet-io), so with a B latency of L cycles at most 16 / L records per cycle are written.
