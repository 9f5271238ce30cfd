Register port and register bank (regs)
======================================

Function
--------

``ut_regs`` is the APB4 register port of the engine. An APB front end in the APB clock
domain takes one access at a time and carries it to the core clock through the common
pulse-and-acknowledge handshake synchronizer; the register bank in the core domain performs
the access and answers with read data and PSLVERR. The bank holds the register map of
:doc:`../registers`, drives the configuration of every unit, sends doorbells to the fetcher
and control requests to the channel controller, keeps the error logs, interrupt status and
counters, holds the ECC registers (the protected memories' error counters, error
addresses and injection controls), and drives the level interrupt.

================  =========================================================================
Module            Content
================  =========================================================================
ut_regs           the three parts below and the packing of the crossing's payloads
ut_apb_front      APB4 slave state machine on ``pclk``
ut_cdc_handshake  the common crossing cell (request {address, write, write data, strobes},
                  53 bits; response {read data, PSLVERR}, 33 bits)
ut_reg_bank       decode, access pipeline, global page, doorbell, level interrupt, record
                  event register; one ``ut_reg_chan`` per channel, ``ut_reg_grp``,
                  ``ut_reg_ecc``
ut_reg_chan       one channel page: RW registers, QoS and direction shadows, the rate
                  regulator's copies (RATE_CTRL.EN, the depth threshold) and its counters
                  (CNT_RATE_BYTES, CNT_RATE_HELD, from the regulator's registered events),
                  control request pulses, error log, interrupt status, counters, first
                  read-mux level
ut_reg_grp        channel groups: the group registers of the global page (GRP_EN,
                  GRP_MAP0/1, GRP_CAP, GRP_IRQ_STATUS), the per-channel group tags used by
                  the decode's translation, the group registers of each group page
                  (GINFO, GIRQ_CTRL, GIRQ_CAUSE, GERR_LOG) and the group level lines
ut_reg_ecc        the ECC registers (global page 0x100 - 0x1FF): ECC_CTRL, ECC_STATUS and
                  per protected memory ECC_CE_CNT, ECC_UE_CNT, ECC_ERR_ADDR, ECC_INJ; the
                  injection controls ``regs_all_ecc_inj``, the per-channel ECC halts to
                  the channel pages' error logs, the GERR.ECC_FATAL set
================  =========================================================================

Interfaces
----------

The APB4 slave ports are those of ``ut_dma_top`` (:doc:`../integration`). Towards the
units the bank drives ``regs_all_cfg``, ``regs_all_glb``, ``regs_fetch_db_valid`` /
``regs_fetch_db`` and ``regs_ctl_req``, and takes the status and event inputs listed in
:doc:`../interfaces` (configuration and control). It drives the level lines ``irq`` and
``irq_grp[NUM_GROUPS-1:0]``. Towards the protected memories' units it drives
``regs_all_ecc_inj[ECC_MEMS-1:0]`` (``ecc_inj_t``, the ECC_INJ registers) and takes
``all_regs_ecc_evt[ECC_MEMS-1:0]`` (``ecc_evt_t``; the channel controller takes the same
vector), indexed by ``ECC_M_*`` of ``ut_pkg``. All outputs come straight from flops.

APB front end
-------------

States IDLE, WAIT and RESP (``apb_state_e``). In IDLE, an access phase (PSEL and PENABLE
high) with the crossing not busy starts the crossing with the APB inputs, which the APB4
master holds stable until PREADY; the cell registers them at the start. In WAIT, PREADY is
low until the cell's ``src_done`` or ``src_fail``; ``src_done`` loads PRDATA and PSLVERR
with the response, ``src_fail`` (the core domain is or was in reset, see below) loads
PRDATA = 0 and PSLVERR = 1, and PREADY is high for the one RESP cycle. PREADY, PSLVERR and PRDATA come from flops; PSLVERR is 0
outside the PREADY cycle. PPROT is not used. The next access starts with its own setup
phase, so a completed access is never started twice.

Access pipeline (core domain)
-----------------------------

``dst_req`` of the crossing is a one-cycle pulse; the request data stays stable until the
acknowledge. The bank answers every request exactly three cycles later (cycle 0 is the
``dst_req`` cycle):

=====  ===================================================================================
Cycle  Work
=====  ===================================================================================
0      Decode from the crossing's request register: region (global page, its ECC page
       0x100 - 0x1FF, channel pages, group pages, other), channel number and one-hot, word one-hot of the 64 words of a
       page, alignment, and "mapped" (``GLB_WORD_MAP`` and ``GLB_GRP_WORD_MAP``,
       ``ECC_WORD_MAP``, ``CH_WORD_MAP``, ``GRP_WORD_MAP`` of ``ut_reg_pkg``; channel below NUM_CH, group
       below NUM_GROUPS, local number below NUM_CH). A group channel sub-page is
       translated here (section "Channel groups" below) into the channel one-hot and
       number of a channel page access. Registered into the s1 registers with the write
       data and strobes.
1      Write strobe: the addressed register takes the byte-merged value at the end of the
       cycle (visible in cycle 2). Read: the first mux level, a one-hot AND-OR over the
       words of the global page, of the ECC page and, in parallel, of each channel page,
       into the s2 registers (only the addressed page's register is enabled).
2      Page select: one-hot AND-OR over the channel pages, or the global word, or the
       ECC word, or the group page's register word; 0 for writes, unmapped accesses and accesses that
       select no channel or a disabled group; into the s3 response registers with
       PSLVERR = not mapped.
3      ``dst_ack`` high with the response registers.
=====  ===================================================================================

Each stage holds at most one AND-OR of up to 24 inputs (about three 4:1 levels) or one
32-bit compare and mux, within the 500 MHz budget. An APB access phase, from its first
cycle to the PREADY cycle included, lasts the request's two-flop synchronizer into clk, the
bank's three cycles, the acknowledge's two-flop synchronizer into pclk and the PREADY
register. Measured at the ports (revision ``37a325e``): 6 to 7 pclk cycles with pclk at 100 MHz and clk at 500 MHz
(5 or 6 wait states, by the phase of the clocks); 5 at 40 MHz; 6 at about 129 MHz; 8 to 9
at 333 MHz.

Channel groups
--------------

``ut_reg_grp`` holds GRP_EN and the map fields (MEMBER and GRP_W bits of GROUP per
channel). A map field is written only when its byte strobe is set and its channel's
``ctl_regs_state`` is ST_STOPPED; otherwise it keeps its value. The channel state changes
out of STOPPED only on a ``run_set``, which comes from a register write, so no map write
races a start.

**Tags.** From the map and the enables the unit registers, per channel, a tag {valid,
group, local number}: valid = MEMBER and the group's EN; the local number is the count of
lower-numbered channels with MEMBER = 1 and the same GROUP (one equality compare of GRP_W
bits per pair of channels and a population count of at most NUM_CH - 1 bits, from flops
into flops). The tags follow a map or enable write one cycle after its write strobe (cycle
2 of that access); the next access is decoded at the earliest four cycles later.

**Translation (cycle 0).** A group page access decodes the group ``g`` = PADDR[15:12] - 4
(regions 4 to 11: ``g`` = {PADDR[15], PADDR[13:12]}), and in a sub-page the local number ``l`` from PADDR[10:7] and the word
from PADDR[6:2] (the channel page's words 0 to 31). Each channel compares its tag with
{1, ``g``, ``l``}: an equality of 1 + GRP_W + CH_W bits per channel, the same depth as the
channel page decode's compares. The compare result is the channel one-hot of a channel
page access; it has at most one bit set, as the local numbers of one group are distinct.
Its encoding is the channel number (for the doorbell). From cycle 1 on the access is a
channel page access of that channel, with the same word one-hot, so every register of the
channel page (and any register a later change adds to ``CH_WORD_MAP``) appears in the
sub-page without a change in the group logic. "Mapped" (PSLVERR) depends on the address
alone; a translation that selects no channel (``l`` past the group's channels, or a
disabled group) makes an access that strobes no page: a read returns 0 and a write does
nothing, with PSLVERR = 0. A group page access never strobes the global page.

**Group registers.** A group header access carries the group one-hot, gated by the
group's EN, into cycle 1. Read in cycle 1: GINFO (a population count of the addressed
group's members), GIRQ_CTRL, GIRQ_CAUSE (for each local number ``l``, the OR over the
channels of the addressed group whose local number is ``l`` of their pending bit, the bit
of IRQ_SUMMARY), GERR_LOG, into one s2 register. While a group's EN is 0 its GIRQ_CTRL and
GERR_LOG are held at reset.

**Group error logs.** The fetcher's and the completion writer's error events are
registered once in ``ut_reg_grp``; in the next cycle each is looked up in the tags (a
NUM_CH to 1 multiplexer of the event channel's tag) and offered to the log of its group,
if the tag is valid. A log takes an event when free (VALID = 0 or being cleared in that
cycle); the completion writer's event wins a same-cycle tie within one group.

**Group lines.** ``irq_grp[g]`` is registered from EN, GIRQ_CTRL and (the OR of the pending
bits of the channels whose tag is valid with group ``g``, or GERR_LOG.VALID), the same two
cycles from a status event as ``irq``.

ECC registers
-------------

``ut_reg_ecc`` holds the registers of :doc:`../registers`, section "SEC-DED ECC". The ECC
page is page 1 of the global region (PADDR[15:8] = 0x01); its words are decoded with the
same word one-hot as the global page, and ``ECC_WORD_MAP`` (``ut_reg_pkg``) marks ECC_CTRL,
ECC_STATUS and the four words of each of the ``ECC_MAP_MEMS`` = 10 memory blocks; the other
words of the page are unmapped. A group page never decodes to it (its offsets 0x100 -
0x1FF lie in the group page's unmapped range; asserted in ``ut_reg_bank_chk``).

**Events.** Every cycle the unit of memory ``m`` presents ``all_regs_ecc_evt[m]`` (from its
flops): error counts of the cycle (``ce_cnt``, ``ue_cnt``), one error address with its UE
flag, ``inj_done`` (a one-shot injection took place), ``halt`` with ``halt_chan``, and
``fatal``. The timing from the cycle ``e`` in which the event is presented:

===============================  =========================================================
Effect                           Visible in cycle
===============================  =========================================================
ECC_STATUS.CE, ECC_STATUS.UE     e + 1 (set from the events directly; ``irq`` in e + 2)
GERR.ECC_FATAL                   e + 1 (``irq`` in e + 2)
ECC_CE_CNT, ECC_UE_CNT           e + 2 (the events are registered once, then added)
ECC_ERR_ADDR, ECC_STATUS.MEM     e + 2
ECC_INJ.ARM cleared              e + 2 (from ``inj_done``)
channel ERR_LOG (ECC halt)       e + 2 (the halt's channel decoded from the registered
                                 events; the channel controller enters ERROR in e + 1)
===============================  =========================================================

**Counters.** Each counter adds the registered count of its memory (at most
``2**ECC_CNT_W - 1`` = 15 per cycle) to its 16-bit value in a 17-bit adder and saturates
at 0xFFFF on the carry. A clearing write (strobe of cycle 1, PSTRB[0]) loads the
registered count of that cycle instead, so no error is lost.

**Error address.** Taken when the registered event has an error and either it is
uncorrectable, or the log does not hold an uncorrectable error, or the log is being cleared
in that cycle.

**Injection.** ECC_INJ is a 32-bit image with its field mask, written by bytes; ARM is
cleared by the registered ``inj_done`` of the memory, and that clear wins over a
same-cycle write (whose other fields are taken). ``regs_all_ecc_inj[m]`` is the register
itself. The unit's injection cell (``ut_ecc_inj``) blocks a second one-shot injection
until it sees ARM low, so the two or more cycles between the injection and the clear do
not inject twice.

**ECC halts.** ``ecc_bank_halt[c]``: some memory's registered ``halt`` with ``halt_chan``
= ``c`` (ECC_MEMS equality compares of CH_W bits per channel). The channel page logs it in
ERR_LOG as CODE = ECC_UNCORR, NO_INDEX = 1, INDEX = 0 when the log is free and no fetcher
or completion writer event of the channel comes in the same cycle; while the log holds such
an entry, a completion writer event of the channel with ECC_UNCORR replaces it.

**Storage.** Per memory: two 16-bit counters, the 16-bit address with its VALID and UE
flags, the 23 implemented bits of ECC_INJ, and the event register (two 4-bit counts,
``inj_done``, ``halt``, CH_W bits of ``halt_chan`` with reset; 16 address bits and the UE
flag with a load enable), 104 flops; ECC_CTRL and ECC_STATUS 4 flops: 1,044 flops in
chiplet-io (counted from the RTL, not synthesized).

Doorbell
--------

A write to a channel's DOORBELL (strobe of cycle 1) loads ``regs_fetch_db`` with the
channel and the register value after the byte merge, and raises ``regs_fetch_db_valid`` for
one cycle, visible in cycle 2: the cycle after the core-domain write strobe, where the
doorbell latency budget starts. Doorbells are at least four core cycles apart (one access at
a time).

Control requests and shadows
----------------------------

``regs_ctl_req[c].run`` is CTRL.RUN. ``run_set``, ``drain_set`` and ``abort_set`` are
registered one-cycle pulses of a CTRL write with RUN, DRAIN or ABORT written 1 (byte strobe
set), visible in cycle 2 together with the new RUN level. The QoS fields and the direction
in ``regs_all_cfg`` come from shadow registers that load from QOS and CTRL.DIR in every cycle
in which ``ctl_regs_state[c]`` is ST_STOPPED and hold otherwise; so do the rate regulator's
copies of RATE_CTRL.EN and of the depth threshold (RATE itself is live). A CTRL write with RUN = 1
seen in cycle 2 moves the controller to RUNNING in cycle 3; the shadows load in cycle 2 (the
last STOPPED cycle) and are visible in cycle 3, together with ``accept``. The other fields of
``regs_all_cfg`` and ``regs_all_glb`` are the register flops themselves.

Status and events
-----------------

- STATUS, FETCH_IDX and CPL_IDX are read from the controller's and units' inputs in cycle 1
  of the read.
- Error log: an ``fetch_all_err`` or ``cpl_all_err`` event of the channel is taken when the
  log is free (VALID = 0, or being cleared in that cycle); the completion writer's event
  wins a same-cycle tie.
- IRQ_STATUS.CPL is set by ``cpl_regs_irq_set[c]``, IRQ_STATUS.ERR by
  ``ctl_regs_err_entry[c]``; GERR by ``cpl_regs_gerr_set`` (CPL_WRITE, MSI_WRITE), the
  ingress port's route error (IN_ROUTE) and any memory's ``ecc_evt_t.fatal``
  (ECC_FATAL). Sets win over a same-cycle clear.
- Counters: the event pulses (own miss, chain stall, drop) are registered once in the page;
  the record event (``cpl_regs_rec``) is registered once in the bank and handed to its
  channel. Each counter has its own incrementer. The 64-bit byte counter adds its lower 32
  bits in one cycle and its upper 32 bits with the registered carry in the next, so no
  stage has an add wider than 33 bits.
- ``irq`` is registered from GCTRL.LEVEL_IRQ_EN, the channels' pending bits
  (IRQ_STATUS non-zero and IRQ_EN), GERR and the enabled ECC class bits (ECC_STATUS.CE
  with ECC_CTRL.CE_IRQ_EN, ECC_STATUS.UE with ECC_CTRL.UE_IRQ_EN).

State and storage
-----------------

No RAM; everything is flops. On revision ``0276bca`` (before the channel groups, the rate
regulator's registers and the ECC registers; not counted since), Yosys (``synth -noabc``,
generic cells) gave ``ut_regs`` 9,096 flops in chiplet-io and 1,379 in link-bringup, most
of them the channel pages (RW registers with their unimplemented bits removed as constants,
six 32-bit counters per channel, 21 shadow bits per channel). Control state (FSM, valid bits, RW
registers, shadows, counters, logs) has the asynchronous reset ``rst_n`` (``presetn`` on the
APB side); the pipeline data registers (decode, write data, read data, response, doorbell
value, record event) have load enables and no reset.

Flow control and ordering
-------------------------

One access at a time: the front end starts the crossing only in IDLE with ``src_busy`` low,
and the bank sees a new request only after it acknowledged the previous one. Writes take
effect in issue order. Reads return the value at cycle 1 of the access; a read of a
register written by the previous access sees the new value.

Error handling
--------------

PSLVERR for an unaligned address, an unmapped offset, the page of a channel or group the
configuration does not have, and a group sub-page of a local number at or above NUM_CH;
such a write changes nothing and such a read returns 0. A mapped offset of a disabled
group, or a sub-page whose local number the group does not have, reads 0 and ignores
writes without PSLVERR. Writes to RO registers are ignored without
PSLVERR. RING_SIZE saturates at 16, BATCH.SIZE at 8 and the BURST limits at
log2(BURST_BEATS); the reserved CTRL.DIR value 3 leaves DIR unchanged.

Resets
------

``presetn`` resets the front end and the source half of the crossing, ``rst_n`` the bank
and the destination half; either may be asserted alone (the crossing of
:doc:`common` resynchronizes itself), with the pclk figures below at 100 MHz pclk:

- APB reset alone: an access in the crossing is withdrawn. If the bank had already taken
  it, it completes once with its own data (its response is dropped); otherwise it never
  reaches the bank. No other register write, doorbell or control request is made. After
  ``presetn`` is released the first access waits (PREADY low) until the crossing has seen
  the bank idle again, a few pclk cycles, then proceeds normally.
- Core reset alone, access with its request in the crossing: the access ends with
  PSLVERR = 1 and PRDATA = 0; PREADY is high at the latest in the cycle after the fourth
  rising pclk edge that follows the assertion of ``rst_n`` (two synchronizer edges, one of
  late resolution, the front end's edge), whatever the core does meanwhile. A write the
  bank performed before the reset is lost with the reset.
- Core reset alone, access started while the crossing sees the core in reset: it waits up
  to 8 pclk cycles (``HOLD_CYC``) for the core to leave reset; it is then carried normally,
  otherwise it ends with PSLVERR = 1 and PRDATA = 0, PREADY high at the latest 10 pclk
  cycles after the access phase began. An access started within about 4 pclk cycles after
  ``rst_n`` is released, while the crossing still sees the reset, therefore waits and is
  carried.
- After the core leaves reset the crossing links again (alive, link and ready levels,
  about 4 pclk and 6 clk cycles); the next access works.

Drain, halt and abort
---------------------

The bank does not change its registers on a halt, drain or abort: RUN, the configuration,
the error log, the interrupt status and the counters keep their values. The ring state that
an abort resets lives in the fetcher and the completion writer; FETCH_IDX and CPL_IDX
follow them. The shadows reload whenever the channel is STOPPED.

Busy vector
-----------

The register bank holds no work of a channel and has no busy output.

Assertions
----------

``ut_apb_front_chk`` (bound to ``ut_apb_front``): PREADY only in an access phase, one cycle
long and only after the crossing returned or failed; PSLVERR only with PREADY; a failed
access answered with PSLVERR = 1 and PRDATA = 0; the APB master's setup and access phases
and stable address and data; the crossing started only when not busy and with no access
outstanding, ``src_done`` and ``src_fail`` only for an outstanding access.
``ut_reg_bank_chk`` (bound to ``ut_reg_bank``): one access at a time, request data stable
until the acknowledge, the acknowledge exactly three cycles after the request; one-hot word,
channel and page strobes; the doorbell pulse one cycle long, registered from a DOORBELL
write strobe, for an existing channel; the control request pulses one cycle long and
``run_set`` only with RUN; a group page access selects at most one channel, and only a
channel whose tag is valid with the accessed group and the accessed local number; a group
page access never strobes the global page; the group one-hot of a group header access is
one-hot (or zero for a disabled group) and names an enabled group; an ECC page access only
at the ECC page's offsets; a channel's read and write credits never 0.
``ut_reg_ecc_chk`` (bound to ``ut_reg_ecc``): the units' events well formed (a halt names an
existing channel, an error address only with an error count); a counter only grows,
saturates at its maximum and falls only at a clearing write; ARM falls only at a write of
ECC_INJ or at a one-shot injection; a logged uncorrectable address never replaced by a
corrected one before a clear; the injection control equal to the register.
``ut_reg_grp_chk`` (bound to ``ut_reg_grp``): the tags of one group have distinct local
numbers, below the group's member count; a map field changes only for a STOPPED channel
(or at reset); a group line high only for an enabled group; a disabled group's GIRQ_CTRL
and GERR_LOG at reset values.

What was run
------------

On revision ``0276bca``: a private smoke test (not part of the project's test suite) of
``ut_regs`` with
``ut_chan_ctl``, in both configurations, with pclk at 100 MHz and clk at 500 MHz and with
four other pclk periods, from random initial state, assertions on: reset values of every
global register and of the registers of the first and last channel; PSLVERR for unmapped,
unaligned, missing-channel and group-page addresses; RO writes ignored; RW masks and byte
strobes; saturation of RING_SIZE, BATCH.SIZE and BURST; the doorbell pulse in the cycle
after the write strobe, with strobe merge; shadows loading while stopped and holding while
running; error log, IRQ_STATUS, IRQ_SUMMARY, GERR and the level line; the counters with a
carry into CNT_BYTES_HI and CNT_CLEAR. Two deliberate faults (an APB master changing PADDR
in the access phase, an illegal controller state) were caught by the bound assertions.
On revision ``2b89bf5``, with the independent resets, the top-level tests ``regs_*``, ``selftest_*``,
``mm2s_smoke`` and ``mm2s_reset_traffic`` (both resets together) passed in both
configurations; the crossing's own bench and proof cover the resets of one domain alone
(see :doc:`common` and :doc:`../formal`). The top-level tests ``reset_apb_alone`` and
``reset_core_alone`` reset one domain alone under traffic (:doc:`../testplan`); their runs
are the suite's, not records of this page.

Channel groups (this page's section "Channel groups"), on revision ``6b1c47e``: ``make lint`` (Verilator ``-Wall``,
slang, Verible, the C driver as C99) and ``make elab`` (no latch, loop, undriven or multiply
driven net) in both configurations; with the ``irq_grp`` port, the top-level tests
``regs_access``, ``regs_strobe``, ``grp_smoke`` (:doc:`../testplan`, FEA-35) and 21 other
tests that use the registers (error logs, interrupts and coalescing, MSI, both independent
resets, the APB crossing, doorbells, QoS, counters), 60 runs in both configurations, all
passed with the group decode and its bound assertions. Two deliberate faults on a copy of
the RTL, each run with ``grp_smoke`` in link-bringup: local numbers counted over every
member instead of the channel's group (``ut_reg_grp_chk``, ``a_lidx_below_count``, fired),
and the translation without its group compare (``ut_reg_bank_chk``, two channel pages
strobed by one group access, fired). No formal task covers the
register bank. The group tests written after that run, several groups under traffic among
them (``grp_traffic``, ``grp_isolation``, ``grp_irq``, ``grp_errlog``, ``grp_reassign``,
``dv/tests/tests_featdv.list``), are in :doc:`../testplan` (FEA-35).
Synthesis of ``ut_regs`` alone in chiplet-io on the RTL of ``6b1c47e`` (``make synth
CONFIG=chiplet-io UNIT=ut_regs``, ideal clocks, no wires, slow corner, 500 MHz): 60,672
cells and 8,170.6 um2 against 55,317 cells and 7,533.3 um2 for the bank without groups (the
revision before them, synthesized the same way); worst setup slack +718.3 ps (+804.4 ps
without the groups), on the record counter path that
the groups do not change; the worst path into group logic is the group register read (the
addressed group's select into the s2 register) at +1,063.0 ps; the translation (tags into
the s1 channel select) and the tag computation are not among the 25 worst endpoints
(slack above +1,208.7 ps). Link-bringup was not synthesized for the groups, and no layout
was run.

ECC registers (this page's section "ECC registers"), on revision ``67df74c``: ``make lint``
and ``make elab`` in both
configurations; the top-level tests of ``dv/tests/tests_ecc_regs.list`` passed in both
configurations on seed 1: ``ecc_regs`` (reset values, field masks and byte strobes, the
RO and RW1C fields of an error-free engine, PSLVERR at the unmapped ECC offsets and
unaligned addresses, no effect and PSLVERR from every group page's offsets 0x100 - 0x1FF
with a group enabled, ARM held without writes and with EVERY, the one-shot clear of ARM
after a write of the completion transfer queue), ``ecc_cpl_xfer`` and ``ecc_cpl_resp``
(counters, ECC_ERR_ADDR with its UE kept against a later corrected error and replaced
after the clear, ECC_STATUS with MEM, the level line with the class enables and after the
clears, ERR_LOG: the ECC halt's NO_INDEX entry replaced by the ECC_UNCORR record's index;
see :doc:`cpl`). With the same build (``tb_top`` of this revision, the suite's options)
``cpl_batching``, ``cpl_write_errors``, ``cov_wr_err``, ``desc_read_error``,
``desc_read_error_late``, ``err_halt_codes``, ``error_resume``, ``fill_wr_err``, ``grp_errlog``,
``grp_irq``, ``grp_isolation``, ``grp_reassign``, ``grp_smoke``, ``grp_traffic`` (seeds 1 to
3), ``halt_drain``, ``irq_coalesce``, ``mm2mm_err_order``, ``mm2mm_wr_err``,
``mm2s_early_errors``, ``mm2s_irq``, ``mm2s_read_errors``, ``mm2s_smoke``, ``perf_cpl``,
``perf_s2mm``, ``rate_regs``, ``regs_access``, ``regs_counters_apart``, ``regs_page_alias``,
``regs_strobe``, ``req_drain_early_err``, ``req_halt_gather``, ``req_rderr_halt``,
``s2mm_berr``, ``s2mm_early_err``, ``s2mm_halt`` and (link-bringup only, as listed)
``stop_cpl_writes``: 37 runs in chiplet-io and 38 in link-bringup, all passed. Not reached
by those tests: an ECC halt that no record follows (ERR_LOG keeping NO_INDEX = 1),
GERR.ECC_FATAL and ECC_STATUS.FATAL (no unit of that revision raised a fatal event; in the
current RTL the write engine's queues and the ingress port's control word do,
:doc:`wr`, :doc:`stream`), and the saturation of the counters at 0xFFFF (asserted in
``ut_reg_ecc_chk``). The ECC registers were not synthesized on that revision.

The write-side fields are in use: CTRL.DROP_MODE goes to the ingress port, QOS.WR_CREDITS
(shadowed) to the write engine, BURST.MAX_WR_LOG2 to the sequencer's write-side address
generator; CNT_DROPS counts the ingress port's drop pulses and GERR.IN_ROUTE records its
route-error pulse. At the top level ``s2mm_drop`` writes CTRL.DROP_MODE and compares
CNT_DROPS with the model's count, and ``s2mm_qos`` writes QOS.WR_CREDITS, BURST.MAX_WR_LOG2
and AXI_ATTR of S2MM channels (:doc:`../testplan`, section "Write side (S2MM)"); their runs
are the suite's, not records of this page.

The MM2MM direction: CTRL.DIR = 2 is stored and shadowed like the other directions and
reaches the sequencer (acceptance into both contexts, copy bursts), the scheduler (the copy
pool of landing slots), the write engine (the copy writer) and the completion writer (the
record's EOP); QOS.RD_CREDITS and QOS.WR_CREDITS of an MM2MM channel apply to its landing
slots and to its write-buffer slots in the copy writer's share (:doc:`../registers`, section
"Memory-to-memory copy"). The register bank has no MM2MM rule of its own (read in the
channel registers: DIR = 2 is stored and shadowed, only the reserved value 3 is refused).

Not in this release
-------------------

- An atomic snapshot of the 64-bit byte counter (software uses the HI, LO, HI read).
- Registers of the inline CRC32C: the map has none; the feature is set per descriptor
  (:doc:`../formats`, section "Inline CRC32C").
- GERR_LOG of a group page does not log an ECC halt without a record (ERR_LOG.NO_INDEX =
  1); the channel's IRQ_STATUS.ERR still reaches GIRQ_CAUSE.
- No capability bit tells software which memories are protected; the map has a block for
  each of the ten.
