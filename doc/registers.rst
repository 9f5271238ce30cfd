Registers
=========

The register map is reached over the APB4 port (``pclk``). ``rtl/pkg/ut_reg_pkg.sv`` holds
the offsets and field positions; ``sw/ut_dma_regs.h`` mirrors them for software. Every
register is 32 bits wide at a 4-byte aligned offset.

Address map
-----------

=================  ==========================================================================
Offsets            Content
=================  ==========================================================================
0x0000 - 0x0FFF    Global page of the physical function. Registers at 0x000 - 0x058
                   (below) and the ECC registers at 0x100 - 0x1DC (section "SEC-DED
                   ECC"); every other offset of the page is unmapped.
0x1000 - 0x1FFF    Channel pages: channel ``c`` at ``0x1000 + c x 0x100``, for the 16
                   channels of the map. Pages of channels the configuration does not have
                   (``c >= NUM_CH``, channels 2 to 15 in link-bringup) are unmapped.
0x2000 - 0x3FFF    Unmapped.
0x4000 - 0xBFFF    Group pages (virtual functions): group ``g`` at ``0x4000 + g x 0x1000``,
                   for the 8 groups of the map (section "Channel groups"). Pages of groups
                   the configuration does not have (``g >= NUM_GROUPS``, groups 2 to 7 in
                   link-bringup) are unmapped.
0xC000 - 0xFFFF    Unmapped.
=================  ==========================================================================

Access rules
------------

- **PSLVERR.** An access to an unmapped offset, to the page of a channel or group the
  configuration does not have, or to an address with ``PADDR[1:0] != 0`` completes with
  PSLVERR = 1; a write has no effect and a read returns 0. Whether an access gets PSLVERR
  depends on its address and the configuration only, never on register contents (the
  group map and enables included).
- **Read as zero, write ignored.** An access to a mapped offset of a disabled group's page,
  or to the channel sub-page of a local channel number that the group does not have,
  completes with PSLVERR = 0; a read returns 0 and a write has no effect (section "Channel
  groups", Access rules of the group pages).
- **RO** registers and fields ignore writes, without an error.
- **RW** fields are written byte by byte: a byte whose PSTRB bit is 0 keeps its value. Bits
  that the table does not list read 0 and ignore writes.
- **RW1C** bits are cleared by writing 1 with the byte strobe of that bit set. When the
  hardware sets a bit in the cycle of the clearing write, the bit stays set, so no event is
  lost.
- **W1P** (write-one pulse) bits act when written 1 with their byte strobe set and always
  read 0.
- Read data of a write access is 0. PPROT is accepted and ignored.
- Accesses are served one at a time. PREADY stays low while the access crosses to the core
  clock and back (see :doc:`units/regs` for the cycle counts).

Reset values are those after ``presetn`` and ``rst_n``; the register bank is in the core
domain and is reset by ``rst_n``.

Global page
-----------

============  ===============  ======  ==============================================
Offset        Register         Access  Reset
============  ===============  ======  ==============================================
0x000         ID               RO      0x5554_444D ("UTDM")
0x004         VERSION          RO      0x0002_0000 (2.0)
0x008         CAP0             RO      configuration (below)
0x00C         CAP1             RO      configuration
0x010         CAP2             RO      configuration
0x020         GCTRL            RW      0x0000_0001
0x024         POLL_INTERVAL    RW      0x0000_0000
0x028         CHAIN_TIMEOUT    RW      0x0000_0100
0x02C         BATCH            RW      0x0040_0001
0x030         BURST            RW      0x0000_0303 (chiplet-io), 0x0000_0202 (link-bringup)
0x040         GERR             RW1C    0x0000_0000
0x044         IRQ_SUMMARY      RO      0x0000_0000
0x048         GRP_CAP          RO      configuration (section "Channel groups")
0x04C         GRP_EN           RW      0x0000_0000
0x050         GRP_MAP0         RW      0x0000_0000
0x054         GRP_MAP1         RW      0x0000_0000
0x058         GRP_IRQ_STATUS   RO      0x0000_0000
============  ===============  ======  ==============================================

Offsets 0x048 to 0x07C are the channel-group registers of the physical function; 0x05C to
0x07C are unmapped in this map.

**VERSION**: [31:16] major version, [15:0] minor version.

**CAP0** (RO)

=======  ============  ==================================================================
Bits     Field         Value
=======  ============  ==================================================================
7:0      NUM_CH        channels (16 in chiplet-io, 2 in link-bringup)
15:8     DATA_BYTES    data port and stream width in bytes (64, 8)
23:16    ADDR_W        memory address width in bits (48, 32)
31:24    DESC_BYTES    descriptor port width in bytes (16, 8)
=======  ============  ==================================================================

**CAP1** (RO)

=======  ============  ==================================================================
Bits     Field         Value
=======  ============  ==================================================================
7:0      RD_BURSTS     read bursts in flight (32, 4)
15:8     WR_BURSTS     write bursts in flight (16, 2)
23:16    BURST_BEATS   beats per burst, the landing slot size (8, 4)
27:24    PREFETCH      descriptor prefetch entries per channel (4, 2)
31:28    LAT_SLOTS     landing slots reserved for the latency class (2, 1)
=======  ============  ==================================================================

**CAP2** (RO)

=======  ==============  ================================================================
Bits     Field           Value
=======  ==============  ================================================================
7:0      LBUF_SLOTS      landing-buffer slots (32, 16)
15:8     WBUF_SLOTS      write-buffer slots (16, 8)
23:16    CPL_DEPTH       completion queue depth per channel (8, 4)
31:24    FETCH_INFLIGHT  descriptor fetches in flight (8, 2)
=======  ==============  ================================================================

CAP0, CAP1 and CAP2 read 0x1030_4010, 0x2408_1020 and 0x0808_1020 in chiplet-io and
0x0820_0802, 0x1204_0204 and 0x0204_0810 in link-bringup.

**GCTRL** (RW)

=====  ==============  ======  =====  =========================================================
Bit    Field           Access  Reset  Meaning
=====  ==============  ======  =====  =========================================================
0      LEVEL_IRQ_EN    RW      1      enables the level line ``irq``
1      CNT_CLEAR       W1P     0      clears every counter of every channel (CNT_DESC,
                                      CNT_BYTES, CNT_DROPS, CNT_OWN_MISS, CNT_CHAIN_STALL,
                                      CNT_RATE_BYTES, CNT_RATE_HELD); an event that
                                      arrives in the clearing cycle is not counted
=====  ==============  ======  =====  =========================================================

**POLL_INTERVAL** (RW): [15:0] INTERVAL, in units of 16 core cycles; 0 turns the poll timer
off. Channels with CTRL.POLL_EN fetch when the timer expires, as a backstop for a lost or
early doorbell; no poll runs for a channel that waits after a descriptor read error
(CTRL.CONT_ON_ERR).

**CHAIN_TIMEOUT** (RW): [15:0] TIMEOUT, in units of 16 core cycles, reset 0x0100; 0 turns
the partial-chain timeout off. An egress chain whose EOP descriptor has not arrived within
the timeout completes with CHAIN_TIMEOUT.

**BATCH** (RW)

=======  ========  =====  =================================================================
Bits     Field     Reset  Meaning
=======  ========  =====  =================================================================
3:0      SIZE      1      completion records per batch, 1 to 8; 0 and 1 turn batching off.
                          A write of 9 to 15 stores 8.
31:16    TIMEOUT   64     batch timeout in core cycles
=======  ========  =====  =================================================================

**BURST** (RW)

=======  ============  =====================================================================
Bits     Field         Meaning
=======  ============  =====================================================================
1:0      MAX_RD_LOG2   read bursts are at most ``2**MAX_RD_LOG2`` beats
9:8      MAX_WR_LOG2   write bursts are at most ``2**MAX_WR_LOG2`` beats
=======  ============  =====================================================================

Both reset to log2(BURST_BEATS) (3 in chiplet-io, 2 in link-bringup); a write of a larger
value stores log2(BURST_BEATS).

**GERR** (RW1C): [0] CPL_WRITE, a completion record write received an error response;
[1] MSI_WRITE, an MSI write received an error response (both set by the completion
writer); [2] IN_ROUTE, an ingress packet was discarded because its TDEST named no channel
(TDEST at or above the channel count) or a channel whose direction is not S2MM (set by the
ingress port, once per packet, at its first beat); [3] ECC_FATAL, an uncorrectable ECC
error hit a control entry whose channel is not known (set by the unit of the protected
memory, section "SEC-DED ECC"; ECC_STATUS.FATAL reads it).

**IRQ_SUMMARY** (RO): bit ``c`` (``c < NUM_CH``) is 1 when channel ``c``'s IRQ_STATUS is not
zero and its IRQ_CTRL.IRQ_EN is 1.

**Level interrupt.** ``irq`` is registered: GCTRL.LEVEL_IRQ_EN and (any IRQ_SUMMARY bit or
any GERR bit or ECC_STATUS.CE with ECC_CTRL.CE_IRQ_EN or ECC_STATUS.UE with
ECC_CTRL.UE_IRQ_EN). It rises two core cycles after the event that sets a cause and falls
two core cycles after the write strobe that clears the last cause.

Channel page
------------

Offsets within the page of channel ``c`` (``0x1000 + c x 0x100``). Offsets 0x48, 0x4C and
0x80 to 0xFC are unmapped.

======  ==================  ======  ===========================================================
Offset  Register            Access  Reset
======  ==================  ======  ===========================================================
0x00    CTRL                RW      0x0000_0000
0x04    STATUS              RO      0x0000_0008 (STOPPED)
0x08    QOS                 RW      0x1020_0010 (chiplet-io), 0x0810_0010 (link-bringup)
0x0C    AXI_ATTR            RW      0x0000_0003
0x10    RING_BASE_LO        RW      0x0000_0000
0x14    RING_BASE_HI        RW      0x0000_0000
0x18    RING_SIZE           RW      0x0000_0000
0x1C    CPL_BASE_LO         RW      0x0000_0000
0x20    CPL_BASE_HI         RW      0x0000_0000
0x24    DOORBELL            RW      0x0000_0000
0x28    FETCH_IDX           RO      from the descriptor fetcher
0x2C    CPL_IDX             RO      from the completion writer
0x30    ERR_LOG             RO,     0x0000_0000
                            RW1C
0x34    IRQ_CTRL            RW      0x0000_0100
0x38    MSI_ADDR_LO         RW      0x0000_0000
0x3C    MSI_ADDR_HI         RW      0x0000_0000
0x40    MSI_DATA            RW      0x0000_0000
0x44    IRQ_STATUS          RW1C    0x0000_0000
0x50    CNT_DESC            RO      0x0000_0000
0x54    CNT_BYTES_LO        RO      0x0000_0000
0x58    CNT_BYTES_HI        RO      0x0000_0000
0x5C    CNT_DROPS           RO      0x0000_0000
0x60    CNT_OWN_MISS        RO      0x0000_0000
0x64    CNT_CHAIN_STALL     RO      0x0000_0000
0x68    RATE_CTRL           RW      0x0000_0000
0x6C    RATE                RW      0x0400_0000 (chiplet-io), 0x0080_0000 (link-bringup):
                                    DATA_BYTES bytes per cycle
0x70    RATE_DEPTH          RW      0x0000_1000 (4,096 bytes)
0x74    CNT_RATE_BYTES_LO   RO      0x0000_0000
0x78    CNT_RATE_BYTES_HI   RO      0x0000_0000
0x7C    CNT_RATE_HELD       RO      0x0000_0000
======  ==================  ======  ===========================================================

**CTRL** (RW)

=====  ===========  ======  ==================================================================
Bit    Field        Access  Meaning
=====  ===========  ======  ==================================================================
0      RUN          RW      1: run. A write with RUN = 1 (byte 0 strobe set) is a start
                            request: it starts a STOPPED channel (it is ignored while
                            HALTING: wait for STATUS.STOPPED), and resumes a channel in
                            ERROR, at the next descriptor not completed, once
                            STATUS.STOPPED reads 1 (a start request while the channel in
                            ERROR is still busy is ignored; :doc:`units/ctl`). RUN = 0
                            halts a RUNNING channel. Hardware never
                            changes RUN: after a drain, an abort or an error the channel
                            stays stopped until the next write with RUN = 1.
3:2    DIR          RW      direction: 0 MM2S (memory to egress), 1 S2MM (ingress to memory),
                            2 MM2MM (memory to memory). 3 is reserved: a write of 3 leaves
                            DIR unchanged. Shadowed (below).
4      CONT_ON_ERR  RW      1: an error does not stop the channel (it is still logged); an
                            ECC error stops it whatever this bit says (section "SEC-DED
                            ECC"). After a descriptor read error, which consumes no
                            descriptor, the channel reads the failing descriptor again
                            about 4,096 core cycles (256 ticks of 16 cycles) after the
                            failing read, or at the next DOORBELL write if that comes
                            first, whatever POLL_INTERVAL and POLL_EN are, and goes on from
                            there once the read succeeds (:doc:`units/fetch`, "Rollback
                            and retry"). While the error persists each retry fails again
                            and is logged again once ERR_LOG.VALID is cleared
5      DROP_MODE    RW      1: an ingress packet whose first beat finds no descriptor is
                            dropped whole and its beats counted (CNT_DROPS)
6      POLL_EN      RW      1: the poll timer (POLL_INTERVAL) also starts fetches
8      DRAIN        W1P     drain the channel: no new acceptance, outstanding bursts complete,
                            their data and the queued work are discarded without records (a
                            packet of the channel left open on the egress stream is closed
                            with one null beat: :doc:`formats`, channel states)
9      ABORT        W1P     abort the channel: drain, then reset its ring state (fetch and
                            producer counts, expected phase, prefetch store, completion count,
                            coalescing); the other channels are untouched
=====  ===========  ======  ==================================================================

When one write sets several of RUN, DRAIN and ABORT, ABORT wins over DRAIN and DRAIN over
RUN. A DRAIN request while the channel is ABORTING is ignored (the abort completes). The
channel states and their transitions are specified in :doc:`units/ctl`.

**STATUS** (RO)

======  =======  ============================================================================
Bits    Field    Meaning
======  =======  ============================================================================
2:0     STATE    0 STOPPED, 1 RUNNING, 2 HALTING, 3 DRAINING, 4 ERROR, 5 ABORTING
3       STOPPED  1 in STOPPED, and in ERROR once nothing of the channel is outstanding
4       BUSY     some unit holds work of the channel (OR of the units' busy bits)
======  =======  ============================================================================

**QOS** (RW, shadowed)

=======  ==========  ============================================================================
Bits     Field       Meaning
=======  ==========  ============================================================================
1:0      PRIO        priority level, 3 is the highest; reset 0
7:4      WEIGHT      weighted round-robin weight, bursts per turn (0 acts as 1); reset 1
8        LAT_CLASS   1: the channel is in the latency class; reset 0
21:16    RD_CREDITS  landing slots the channel may hold (MM2S and MM2MM); reset LBUF_SLOTS
                     (32, 16); written 0, stored as 1
29:24    WR_CREDITS  write-buffer slots the channel may hold (S2MM and MM2MM); reset
                     WBUF_SLOTS (16, 8); written 0, stored as 1
=======  ==========  ============================================================================

The credit fields implement CREDIT_W bits (6 in chiplet-io; 5 in link-bringup, where bits
21 and 29 read 0). A credit field whose implemented bits are written 0 is stored as 1 and
reads back 1 (a write whose byte strobe leaves the field out keeps it): the least credit is
one slot, so no register value keeps a channel from ever taking a slot. With a credit of 0
a channel would never allocate: on the read side that channel alone would wait for ever;
on the write side its first ingress beat would hold the ingress stream of every channel
(the ingress writer takes one packet at a time). The rule is applied when the register is
written, so the shadow the units see is never 0 (asserted in ``ut_reg_bank_chk``).

**Shadowing.** The units see QOS and CTRL.DIR only through copies that the bank loads in
every cycle in which the channel is STOPPED and holds in every other state. A write while
the channel is not STOPPED reads back at once and reaches the units when the channel is
next STOPPED. A write of CTRL with RUN = 1 and a new DIR from STOPPED takes effect in the
same start: the copy is loaded in the last STOPPED cycle. All other channel fields reach
the units directly, so software changes them only while the channel is stopped.

**AXI_ATTR** (RW): [3:0] CACHE (AxCACHE, reset 0b0011), [6:4] PROT (AxPROT), [11:8] QOS
(AxQOS) of the channel's data-port bursts.

**RING_BASE_LO / RING_BASE_HI** (RW): the descriptor ring base, bits [31:6] in LO (bits 5:0
read 0: the base is 64-byte aligned) and bits [ADDR_W-1:32] in HI (HI bits 15:0 in
chiplet-io; in link-bringup HI has no bits and reads 0).

**RING_SIZE** (RW): [4:0] SIZE_LOG2, the ring has ``2**SIZE_LOG2`` descriptors, 0 to 16. A
write of 17 to 31 stores 16. The completion ring has the same size.

**CPL_BASE_LO / CPL_BASE_HI** (RW): the completion ring base, bits [31:4] in LO (16-byte
aligned) and [ADDR_W-1:32] in HI.

**DOORBELL** (RW): [16:0] PROD_COUNT, the cumulative count of descriptors software has
posted, modulo ``2**17`` (a count, never a number of new descriptors). Every write is a
doorbell: the descriptor fetcher receives the register value after the write (merged by
the byte strobes) in the core cycle after the write strobe. Reading returns the last value
written.

**FETCH_IDX** (RO): [16:0] the fetcher's cumulative count of descriptors fetched, modulo
``2**17``. **CPL_IDX** (RO): [16:0] the completion writer's cumulative count of records
retired: written, or written with an error response (GERR.CPL_WRITE; the write is not
repeated). Both return to 0 at the end of an abort.

**ERR_LOG** (RO, VALID RW1C)

=======  ========  ======  =================================================================
Bits     Field     Access  Meaning
=======  ========  ======  =================================================================
3:0      CODE      RO      error code of the logged event (see :doc:`formats`)
8        VALID     RW1C    an event is logged
9        NO_INDEX  RO      the logged event named no descriptor: an ECC halt (section
                           "SEC-DED ECC"); INDEX is then 0
31:16    INDEX     RO      ring slot of the descriptor of the logged event
=======  ========  ======  =================================================================

The first error event of the channel (a descriptor read error from the fetcher, a record
with a code other than OK from the completion writer, or an ECC halt of the channel from
the unit of a protected memory) is logged with VALID = 1. Later events do not overwrite it
until software clears VALID; CODE, NO_INDEX and INDEX keep their values after the clear.
An event in the cycle of the clearing write is logged. When several sources report the
channel in the same cycle, the completion writer's event is logged, else the fetcher's
(an ECC halt, which names no descriptor, is logged only alone). One exception to "the
first event": while the log holds an ECC halt (VALID = 1, NO_INDEX = 1), a record of the
channel with code ECC_UNCORR replaces it (CODE, INDEX, NO_INDEX = 0), so that the log
names the descriptor when a record follows the halt. An ECC halt is logged with CODE =
ECC_UNCORR, NO_INDEX = 1 and INDEX = 0, two core cycles after the unit's event. The log is
kept across halts, drains and aborts.

**IRQ_CTRL** (RW)

=======  ==========  =====  ==================================================================
Bits     Field       Reset  Meaning
=======  ==========  =====  ==================================================================
0        IRQ_EN      0      1: coalesced interrupts set IRQ_STATUS.CPL, and the channel's
                            IRQ_STATUS contributes to IRQ_SUMMARY and ``irq``
1        MSI_EN      0      coalesced interrupts also send the MSI write
15:8     COAL_COUNT  1      IRQ-flagged completions per interrupt
31:16    COAL_TIMER  0      coalescing timer in core cycles, started by the first pending
                            completion; 0 turns the timer off
=======  ==========  =====  ==================================================================

**MSI_ADDR_LO / MSI_ADDR_HI** (RW): the MSI write address, bits [31:2] in LO (4-byte
aligned) and [ADDR_W-1:32] in HI. **MSI_DATA** (RW): [31:0] the MSI data word.

**IRQ_STATUS** (RW1C): [0] CPL, set by the completion writer's coalesced interrupt of the
channel while IRQ_CTRL.IRQ_EN is 1; [1] ERR, set when the channel enters ERROR.

**Counters** (RO)

=================  =======================================================================
Register           Counts
=================  =======================================================================
CNT_DESC           completion records written for the channel
CNT_BYTES_LO/HI    the BYTES of those records, a 64-bit count (LO bits 31:0, HI 63:32)
CNT_DROPS          ingress beats the channel dropped in drop mode
CNT_OWN_MISS       fetched descriptors whose PHASE showed them not yet published
CNT_CHAIN_STALL    partial-chain stalls (an egress chain waiting for its EOP descriptor)
=================  =======================================================================

Counters wrap at ``2**32`` (CNT_BYTES at ``2**64``) and are cleared by GCTRL.CNT_CLEAR. An
event is counted two core cycles after it arrives; the upper half of CNT_BYTES follows its
lower half one cycle later. Software reads the 64-bit count as HI, LO, HI and repeats when
the two HI values differ.

Channel groups
--------------

The physical function (the global page and the channel pages above) assigns each channel
to one of NUM_GROUPS groups (8 in chiplet-io, 2 in link-bringup) or to none, and enables
each group. Each group has its own 4 KiB page for a virtual function. Through it the group
sees only its own channels, numbered from 0 within the group in physical channel order
(*local channel numbers*), with every register of the channel page at the same offsets, and
its own interrupt cause register, level line and error log. The group page has no path to
the global page, to the channel pages of the physical function or to another group's
channels. The physical function still reaches every channel at its own page; IRQ_SUMMARY,
the level line ``irq`` and GERR do not change with the groups.

**GRP_CAP** (RO): [7:0] NUM_GROUPS, groups of the configuration (8 in chiplet-io, 2 in
link-bringup). Reads 0x0000_0008 and 0x0000_0002.

**GRP_EN** (RW): bit ``g`` (``g < NUM_GROUPS``) EN, group ``g`` is enabled; reset 0. Other
bits read 0. A group that is not enabled has no channels in its page (every mapped offset
reads 0 and ignores writes), its level line is low, and its group registers (GIRQ_CTRL,
GERR_LOG) are held at their reset values, so a group enabled again starts from reset
values. GRP_EN can be written at any time; it does not change any channel's state or
registers (a running channel of a disabled group keeps running; the physical function
controls it at its own page).

**GRP_MAP0 / GRP_MAP1** (RW): one 4-bit field per channel, channels 0 to 7 in GRP_MAP0 and
8 to 15 in GRP_MAP1; channel ``c``'s field is at bits ``[4 x (c mod 8) + 3 : 4 x (c mod
8)]``:

=======  ========  ======================================================================
Bits     Field     Meaning
=======  ========  ======================================================================
2:0      GROUP     the group of the channel (GRP_W bits implemented: 3 in chiplet-io, 1 in
                   link-bringup, where bits 2:1 read 0)
3        MEMBER    1: the channel belongs to group GROUP; 0: to no group (only the
                   physical function reaches it)
=======  ========  ======================================================================

All fields reset to 0 (no channel in a group). The fields of channels the configuration
does not have (channels 2 to 15 in link-bringup) read 0 and ignore writes. A field is
written when the byte strobe of its byte is set (a byte holds two channels' fields).

*Reassignment.* A channel may be moved only while it is stopped: the field of a channel
whose STATUS.STATE is not STOPPED (RUNNING, HALTING, DRAINING, ERROR or ABORTING) ignores
the write and reads back its current value; the fields of the other channels in the same
write take it, and the write completes without PSLVERR. Software reads the register back to
see which fields were taken. (A channel in ERROR is moved after an abort, which ends in
STOPPED.) The local numbers follow the map: moving a channel into or out of a group
renumbers the group's channels above it, so the physical function changes a group's
membership while that group is disabled. A map or enable write takes effect for the group
pages, the group interrupts and the error logs in the core cycle after its write strobe,
before the next register access.

**GRP_IRQ_STATUS** (RO): bit ``g`` (``g < NUM_GROUPS``) is the level of the group's line
``irq_grp[g]`` (below).

Group page map
~~~~~~~~~~~~~~

Offsets within the page of group ``g`` (``0x4000 + g x 0x1000``):

===============  ===========================================================================
Offset           Content
===============  ===========================================================================
0x000 - 0x00F    Group registers (below).
0x010 - 0x7FF    Unmapped.
0x800 - 0xFFF    Channel sub-pages: local channel ``l`` at ``0x800 + l x 0x80`` (``l <
                 16``). Each sub-page holds the registers of the channel page at the same
                 offsets (0x00 - 0x7F, every register of the channel page, with the same
                 access and the same unmapped offsets); the sub-pages of local numbers
                 ``l >= NUM_CH`` (2 to 15 in link-bringup) are unmapped.
===============  ===========================================================================

Local channel ``l`` of group ``g`` is the ``(l+1)``-th channel, in increasing physical
channel number, whose map field has MEMBER = 1 and GROUP = ``g``. A sub-page access is an
address translation: it performs the access of the same offset at the page of that
physical channel, with the same effects (a DOORBELL write is the channel's doorbell, a CTRL
write its run, drain or abort request, RW1C clears its status), and the same read data.

====== ============  =======  ==============================================================
Offset Register      Access   Reset
====== ============  =======  ==============================================================
0x000  GINFO         RO       the group's channels
0x004  GIRQ_CTRL     RW       0x0000_0000
0x008  GIRQ_CAUSE    RO       0x0000_0000
0x00C  GERR_LOG      RO,      0x0000_0000
                     RW1C
====== ============  =======  ==============================================================

**GINFO** (RO): [7:0] NCH, the number of channels in the group (local numbers 0 to NCH - 1);
[19:16] GROUP, the group number ``g``.

**GIRQ_CTRL** (RW): [0] IRQ_EN, any GIRQ_CAUSE bit drives the group's line; [1] ERR_EN,
GERR_LOG.VALID drives the group's line. Reset 0.

**GIRQ_CAUSE** (RO): bit ``l`` (``l < NCH``) is 1 when local channel ``l``'s IRQ_STATUS is
not zero and its IRQ_CTRL.IRQ_EN is 1 (its IRQ_SUMMARY bit); the other bits read 0. A cause
is cleared by clearing the channel's IRQ_STATUS (RW1C) in its sub-page.

**Group level interrupt.** ``irq_grp[g]`` is registered: GRP_EN.EN of ``g`` and ((IRQ_EN and
any GIRQ_CAUSE bit) or (ERR_EN and GERR_LOG.VALID)). Like ``irq`` it rises two core cycles
after the event that sets a channel's IRQ_STATUS and falls two core cycles after the write
strobe that clears the last cause. GCTRL.LEVEL_IRQ_EN gates ``irq`` only. A channel's
IRQ_STATUS drives its group's line and also IRQ_SUMMARY and ``irq``. MSI address,
data and coalescing are per channel, in the channel's (sub-)page.

**GERR_LOG** (RO, VALID RW1C)

=======  ======  ======  ===================================================================
Bits     Field   Access  Meaning
=======  ======  ======  ===================================================================
3:0      CODE    RO      error code of the logged event (see :doc:`formats`)
8        VALID   RW1C    an event is logged
15:12    LCHAN   RO      local channel number of the channel of the logged event
31:16    INDEX   RO      ring slot of the descriptor of the logged event
=======  ======  ======  ===================================================================

The first error event among the group's channels (the events of ERR_LOG: a descriptor read
error from the fetcher, or a record with a code other than OK from the completion writer) is
logged with VALID = 1, one core cycle after the event reaches the channel's ERR_LOG, with
the channel's local number at that time. Later events do not overwrite it until software
clears VALID; CODE, LCHAN and INDEX keep their values after the clear. An event in the
cycle of the clearing write is logged. When both sources report channels of the group in
the same cycle, the completion writer's event is logged. Events of a channel that is in no
group, or in a disabled group, are logged in no group log. The channel's own ERR_LOG is
unchanged and is also read in its sub-page.

Access rules of the group pages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===============================================  ==========================================
Access                                           Result
===============================================  ==========================================
page of a group ``g >= NUM_GROUPS``              PSLVERR (unmapped)
offset 0x010 - 0x7FF, or an offset that the      PSLVERR (unmapped)
group registers or the channel page do not
list, or sub-page ``l >= NUM_CH``
mapped offset of a disabled group                read 0, write ignored, no PSLVERR
sub-page of a local number ``l >= NCH`` (no      read 0, write ignored, no PSLVERR
channel of the group has that number)
sub-page of a local channel of an enabled group  the access of that channel's page
===============================================  ==========================================

Since a sub-page names a local number, a group page cannot name a channel outside its group:
a number past its channels reads 0. Nothing in a group page reads or writes the global page
(the ECC registers included: offset 0x100 - 0x1FF of a group page is in its unmapped range)
or a channel of another group. GERR_LOG takes the events of the fetcher and the completion
writer only: an ECC halt without a record (ERR_LOG.NO_INDEX = 1) is not a group log event;
it still sets the channel's IRQ_STATUS.ERR, which reaches GIRQ_CAUSE.

What the group page does not isolate: it gives the virtual function every register of its
channels, so it sets their QOS (priority, weight, latency class, credits, which share the
engine with the other groups) and AXI_ATTR (AxCACHE, AxPROT, AxQOS of their bursts), and
the ring, completion and MSI addresses are not checked against any range. Memory isolation
between groups is left to the interconnect: the data-port IDs and the descriptor port's AR
IDs are the channel number, so an IOMMU or firewall keyed by ID, programmed by the physical
function with the same map, can separate those accesses; the completion record and MSI
writes of every channel share AWID 0 on the descriptor port (:doc:`units/cpl`), so no ID
tells their group.

Rate regulator registers
------------------------

Each channel has a token-bucket rate regulator (:doc:`units/sched`, section "Rate
regulators"). It regulates the channel's bursts on one side: the read bursts of an MM2S or
MM2MM channel (in the read scheduler), the write bursts of an S2MM channel (in the AW
arbiter of the write engine) and the fill descriptors of an MM2MM channel (in its copy
lane's fill generator); the write bursts of an MM2MM copy are not regulated (its read bursts
pay).

**What the regulator charges, and when.** Every regulated burst pays its own bytes (the
read burst's bytes, the strobed bytes of a write burst), two core cycles after its grant is
visible. Read bursts are admitted by packet: an MM2S packet (from its SOP descriptor's first
burst to its EOP descriptor's last) or one MM2MM descriptor. Its first burst is eligible only
while the bucket holds BURST_BYTES (level >= BURST_BYTES); its later bursts are eligible
while the level is above BURST_BYTES - RATE_DEBT, so a packet started on the bucket's
tokens finishes at the full rate and takes the level below zero: the debt. ``RATE_DEBT`` is
a constant, 16 x BURST_BYTES (8,192 bytes in chiplet-io, 512 in link-bringup): a packet of
at most 17 bursts is never held between its bursts; a longer one runs at the full rate until
the level reaches BURST_BYTES - RATE_DEBT and then, burst by burst, at the regulated rate.
The next packet's first burst waits until the debt is repaid and the bucket holds
BURST_BYTES again. S2MM write bursts are admitted one by one (each as a first burst). A fill
descriptor of a regulated MM2MM channel (OPCODE FILL, which reads nothing) is admitted as a
first burst by its copy lane's fill generator and pays its whole bytes (X_LEN x Y_COUNT x
Z_COUNT) when the generator picks it, then writes at the full rate; while it waits for the
bucket the lane serves the other channels' fills and copies. A fill's pay may take the level
below -RATE_DEBT (down to DEPTH - (2**21 - 1); a fill of more bytes than that pays only
that much); the channel's next burst or fill then waits until the bucket holds BURST_BYTES
again. In every case a channel has at most one burst or fill between its grant (pick) and
its pay, which pays before the channel's next one is decided.

**RATE_CTRL** (RW)

=====  ======  ======  =====  ==============================================================
Bit    Field   Access  Reset  Meaning
=====  ======  ======  =====  ==============================================================
0      EN      RW      0      1: the regulator gates the channel's bursts. Shadowed as QOS
                              (reaches the regulator while the channel is STOPPED)
=====  ======  ======  =====  ==============================================================

**RATE** (RW, live): [31:0] the fill rate in bytes per core cycle, an unsigned fixed-point
number with 20 fraction bits (bytes per cycle = RATE / 2**20; resolution 2**-20 bytes per
cycle, about 477 bytes per second at 500 MHz). Reset: DATA_BYTES bytes per cycle
(0x0400_0000 in chiplet-io, 0x0080_0000 in link-bringup). Examples at 500 MHz: 1 MB/s is
0.002 bytes per cycle, RATE = 0x0000_0831 (2,097, error -0.007 %); the full port rate of
chiplet-io, 32 GB/s, is 64 bytes per cycle, 0x0400_0000. A value at or above DATA_BYTES x
2**20 never limits the channel below the port. RATE = 0 stops the channel's regulated
bursts once the bucket is empty (a drain or an abort still completes). Not shadowed: a write
takes effect while the channel runs, at the point stated below (rate change point); the
bucket's level is kept across the change.

**RATE_DEPTH** (RW, shadowed as QOS): [19:0] DEPTH, the bucket depth in bytes, 1 to
1,048,575. A write whose DEPTH is below BURST_BYTES (512 in chiplet-io, 32 in link-bringup)
stores BURST_BYTES (the least depth that holds the largest burst, so no register value keeps
a regulated channel from ever issuing). Bits 31:20 read 0. Reset 0x0000_1000.

**Counters** (RO, wrap, cleared by GCTRL.CNT_CLEAR as the other counters):

=================  =======================================================================
Register           Counts
=================  =======================================================================
CNT_RATE_BYTES     bytes granted: the bytes of every burst of the channel's regulated side
LO/HI              (read bursts of MM2S and MM2MM, write bursts of S2MM) and of every fill
                   descriptor of an MM2MM channel (its bytes, at most 2**21 - 1, as paid),
                   counted when the burst or fill pays, whether EN is 1 or 0; a 64-bit
                   count (LO bits 31:0, HI 63:32), read as CNT_BYTES (HI, LO, HI)
CNT_RATE_HELD      cycles held by the regulator: cycles in which EN is 1, the channel has a
                   burst to issue on its regulated side (read: ``seq_sched_pending`` and
                   not in the scheduler's grant register or the sequencer's stage 1;
                   write: a complete data head slot, not in the AW grant register; fill:
                   a fill the generator would pick but for the regulator) and the
                   regulator's output for the channel is low
=================  =======================================================================

A burst pays in the regulator's pay stage, two core cycles after its grant is visible
(:doc:`units/sched`); it is counted in CNT_RATE_BYTES two core cycles after that, the upper
half one cycle later. A held cycle is counted three core cycles after it.

**Shadowing and reset of the bucket.** EN and DEPTH reach the regulator through copies that
follow the registers while the channel is STOPPED and hold in every other state (as QOS).
While EN (its copy) is 0 or the channel is STOPPED, and in the first cycle after, the bucket
is held full (level = DEPTH); so a regulated channel starts with a full bucket.

**Rate change point.** A RATE write whose core-domain write strobe is in cycle W (cycle 1 of
the bank's access pipeline, :doc:`units/regs`) is visible in the register in W+1; the
regulator's refills from cycle W+2 on use the new value (a refill that happens in W+2 or later
adds NUM_CH x the new rate). With R1 the old rate and R2 the new one, the bytes granted up to
cycle t >= W+2 are thus bounded by the level before, R1 up to W+1 and R2 from W+2 on (below).

**Bounds** (the level bounds below are proved for the bucket in the formal block of the
regulator; the window bound follows from them by the argument of :doc:`units/sched`, section
"Rate regulators", and is checked in that block by a bounded run only).
With the regulator enabled, rate ``r`` (bytes per cycle, RATE / 2**20) and depth ``D``, over
every window of ``T`` consecutive cycles the bytes that pay (CNT_RATE_BYTES) are at most
``D + X + r x NUM_CH x ceil(T / NUM_CH)`` (at most ``D + X + r x (T + NUM_CH - 1)``), with
``X`` the debt: the level never goes below ``-X`` and a refill adds NUM_CH x ``r`` once every
NUM_CH cycles. ``X`` is below RATE_DEBT, and at most ``P - BURST_BYTES`` when the channel's
packets have at most ``P`` bytes; with packets of one burst (and for S2MM) ``X = 0``: the
bucket never goes below 0. In the long run the rate is exact: over ``T`` cycles in which the
channel always has a burst waiting and the bucket never reaches its depth, the bytes paid are
``r x T`` within ``D + X + r x NUM_CH``. The
bucket reaches its depth only while the channel is kept from a grant by something else than
its regulator (another channel, credits, landing slots) for ``(D - BURST_BYTES) / r`` cycles
or more; the refill cut off at the depth is lost (a token bucket's rule).

SEC-DED ECC
-----------

Every RAM and every queue that holds payload or control state of more than a few flops is
protected by a SEC-DED code (Hsiao, odd-weight columns): each stored word carries its check
bits beside its data in the same RAM or queue storage, 8 check bits per 64-bit codeword (a
word wider than 64 bits is split into codewords; the ECC cells of :doc:`units/common`). The
check bits are computed before the write and checked after the read. A single-bit error of
a codeword read (in a data or a check bit) is corrected in the data path and counted; a
double-bit error is detected and counted, never corrected. The protected memories, with
their index ``m`` in the ECC registers:

===  ========  ==========================================================  ==================
m    Name      Memory                                                      Unit page
===  ========  ==========================================================  ==================
0    LBUF      landing-buffer banks                                        :doc:`units/lbuf`
1    WBUF_IN   write buffer, ingress share                                 :doc:`units/wr`
2    WBUF_CP   write buffer, copy share (bulk and latency parts)           :doc:`units/wr`
3    DESC      descriptor prefetch store                                   :doc:`units/fetch`
4    CPL_XFER  completion transfer queues                                  :doc:`units/cpl`
5    CPL_RESP  completion response queues                                  :doc:`units/cpl`
6    RD        read-engine queues and tables                               :doc:`units/rd`
7    WR        write-engine queues and the B-tracking table                :doc:`units/wr`
8    INGR      ingress data stage                                          :doc:`units/stream`
9    EGR       egress data stage                                           :doc:`units/stream`
===  ========  ==========================================================  ==================

Each unit page gives the memory's stored word (data width DW and check width CW, so the bit
positions of the injection), the numbering of its instances, how the error address is
formed, and what a poisoned word does there. The rules all units follow:

- **Poisoned data.** A payload word with an uncorrectable error is delivered as read and
  marked poisoned; the descriptor whose data it is completes with ERR = ECC_UNCORR
  (:doc:`formats`) and the channel error-halts, whatever CTRL.CONT_ON_ERR says; ERR_LOG
  holds the descriptor's slot.
- **Poisoned control entry, channel known.** A descriptor, a queue entry or a table entry
  of a known channel with an uncorrectable error gives an *ECC halt* of that channel: the
  channel error-halts whatever CONT_ON_ERR says, and ERR_LOG logs CODE = ECC_UNCORR with
  NO_INDEX = 1 (or the descriptor's slot when a record with ECC_UNCORR follows, see
  ERR_LOG). The unit page says which fields of the entry are not trusted.
- **Poisoned control entry, channel not known.** GERR.ECC_FATAL is set, which drives the
  level interrupt as every GERR bit. The unit page says what state may be lost.
- **Error-halt and recovery.** An ECC error-halt is the error-halt of :doc:`units/ctl`:
  from RUNNING or HALTING the channel enters ERROR (an ECC halt or an ECC_UNCORR record in
  another state changes no state), accepted work finishes, STATUS.STOPPED reads 1 once
  nothing of the channel is outstanding, IRQ_STATUS.ERR is set. Software recovers without a
  core reset, as from every error-halt (:doc:`units/ctl`, "Flow control, ordering,
  errors").

ECC registers
~~~~~~~~~~~~~

Offsets 0x100 to 0x1FF of the global page; one block of four registers per memory ``m`` at
``0x140 + m x 0x10``. Offsets 0x108 to 0x13C and 0x1E0 to 0x1FC are unmapped (PSLVERR).
The map is the same in both configurations. Group pages never reach these registers.

================  ===============  ================  ===========
Offset            Register         Access            Reset
================  ===============  ================  ===========
0x100             ECC_CTRL         RW                0x0000_0000
0x104             ECC_STATUS       RW1C, RO          0x0000_0000
0x140 + m x 0x10  ECC_CE_CNT(m)    RO, write clears  0x0000_0000
0x144 + m x 0x10  ECC_UE_CNT(m)    RO, write clears  0x0000_0000
0x148 + m x 0x10  ECC_ERR_ADDR(m)  RO, VALID RW1C    0x0000_0000
0x14C + m x 0x10  ECC_INJ(m)       RW (ARM also      0x0000_0000
                                   cleared by
                                   hardware)
================  ===============  ================  ===========

**ECC_CTRL** (RW): [0] CE_IRQ_EN, ECC_STATUS.CE drives the level interrupt ``irq``; [1]
UE_IRQ_EN, ECC_STATUS.UE drives it. Reset 0. GERR.ECC_FATAL needs no enable of its own
(GCTRL.LEVEL_IRQ_EN gates it, as every GERR bit).

**ECC_STATUS**

=======  ======  ======  ===================================================================
Bits     Field   Access  Meaning
=======  ======  ======  ===================================================================
0        CE      RW1C    a corrected (single-bit) error was read in some memory
1        UE      RW1C    an uncorrectable (double-bit) error was read in some memory
2        FATAL   RO      GERR.ECC_FATAL (cleared there)
25:16    MEM     RO      bit ``m``: ECC_ERR_ADDR(m).VALID
=======  ======  ======  ===================================================================

CE and UE are set in the core cycle after a unit reports the error (so ``irq`` rises two
core cycles after it, as for the other causes); a set wins over a same-cycle clear.

**ECC_CE_CNT(m), ECC_UE_CNT(m)**: [15:0] COUNT, the reads of memory ``m`` that found a
corrected (CE_CNT) or an uncorrectable (UE_CNT) error, one per word read (a word of several
codewords counts once in CE_CNT when one of its codewords had a corrected error and once in
UE_CNT when one had an uncorrectable error). The counters saturate at 0xFFFF. A write with
PSTRB[0] = 1 clears the counter, whatever the write data (a write with PSTRB[0] = 0 is
ignored); errors of the clearing cycle are counted after the clear, so none is lost. Bits
31:16 read 0. GCTRL.CNT_CLEAR does not clear them. An error is counted two core cycles after
the unit reports it.

**ECC_ERR_ADDR(m)**

=======  ======  ======  ===================================================================
Bits     Field   Access  Meaning
=======  ======  ======  ===================================================================
15:0     ADDR    RO      word address of the last error of memory ``m`` (formed as its
                         unit page says: the word's address in its instance, with the
                         instance number in the upper bits)
30       UE      RO      that error was uncorrectable
31       VALID   RW1C    an error is logged
=======  ======  ======  ===================================================================

In every cycle in which memory ``m`` reports an error, the reported word (of several in one
cycle: an uncorrectable one first, then the lowest-numbered instance) is logged with
VALID = 1, except that a corrected error does not replace a logged uncorrectable one
(VALID = 1, UE = 1): the address of an uncorrectable error is kept until software clears
VALID or a newer uncorrectable error replaces it. Writing 1 to VALID (PSTRB[3] set) clears
VALID and UE; ADDR keeps its value. An error in the cycle of the clearing write is logged.
The register follows the error two core cycles after the unit reports it.

**ECC_INJ(m)** (RW, byte strobes as every RW register)

=======  ======  =============================================================================
Bits     Field   Meaning
=======  ======  =============================================================================
9:0      BIT0    position of the first bit to invert in the stored word: 0 to DW - 1 are the
                 data bits, DW to DW + CW - 1 the check bits (the unit page gives DW and CW);
                 a position at or above DW + CW inverts nothing
25:16    BIT1    position of the second bit to invert, with DOUBLE = 1
28       DOUBLE  1: invert BIT1 as well (a double-bit error when BIT1 and BIT0 lie in one
                 codeword; with BIT1 = BIT0 that one bit is inverted)
29       EVERY   1: inject into every write of the memory while ARM is 1; 0: into one write
31       ARM     1: injection armed. With EVERY = 0 the hardware clears ARM once the one
                 write has been injected
=======  ======  =============================================================================

Error injection is a product feature for software to test its error handling; it is off
at reset and acts only when software sets ARM. With ARM = 1 and EVERY = 0 the next write of
the memory stores its word with BIT0 (and BIT1 with DOUBLE) inverted: in a memory of
several instances, the lowest-numbered instance that writes in that cycle (the unit page
numbers them); later writes are not injected until software arms again. The hardware
clears ARM a few core cycles after that write (the unit page gives the figure); no further
write is injected in between, and a write of ECC_INJ in the cycle of the clearing leaves
ARM 0 (its other fields are taken), so software arms again only after it has read ARM = 0.
With EVERY = 1, every write of every instance of the memory is injected while ARM is 1;
ARM stays 1 until software writes it 0. The error shows when the word is read by its
consumer: it is then corrected or detected, counted and logged as any error of the memory;
a word that is never read gives no error. The fields reach the unit in every cycle, so a
change of BIT0, BIT1, DOUBLE or EVERY applies from the next injected write.

Fields of units not in this version
-----------------------------------

====================  ======================================================================
Field or range        In version 2.0
====================  ======================================================================
0x4000 - 0xBFFF       the group pages (section "Channel groups"); unmapped (PSLVERR) in
                      release 1.0
0xC000 - 0xFFFF       unmapped (PSLVERR)
0x05C - 0x07C         unmapped (PSLVERR); kept for channel-group registers
channel 0x68 - 0x7C   the rate regulator registers (section "Rate regulator registers");
                      unmapped in release 1.0
====================  ======================================================================

The SEC-DED ECC registers (0x100 - 0x1FF of the global page, section "SEC-DED ECC") and
ERR_LOG.NO_INDEX and GERR.ECC_FATAL are new in the next release; the range was unmapped
(PSLVERR) and the bits read 0 in version 2.0. The registers of the inline CRC32C, a feature
of the next release, are not in this map.

Memory-to-memory copy
---------------------

CTRL.DIR = 2 runs the channel as MM2MM (:doc:`formats`, "MM2MM descriptors"): each
descriptor copies its source block to its destination block through the landing buffer,
the copy packer and the copy writer of the write engine (:doc:`units/seq`,
:doc:`units/wr`). The fields act on the copy path as follows:

====================  ======================================================================
Field                 Effect on an MM2MM channel
====================  ======================================================================
CTRL.DIR = 2          the sequencer accepts a descriptor when the channel's read and write
                      contexts are both free; an ingress packet whose TDEST names the
                      channel is discarded (GERR.IN_ROUTE), since only S2MM channels take
                      ingress packets
QOS.PRIO, WEIGHT,     the read scheduler's order for the copy's read bursts and the AW
LAT_CLASS             arbiter's order for its write bursts, as for the other directions; a
                      latency-class copy takes the latency reserve of landing slots and of
                      the copy share of the write buffer, and its AWs (with their W) overtake
                      bulk AWs not yet presented
QOS.RD_CREDITS        landing slots the channel may hold (they are counted in the copy pool
                      of LBUF_CP_SLOTS slots, or the latency reserve)
QOS.WR_CREDITS        write-buffer slots the channel may hold in the copy writer's share
BURST.MAX_RD_LOG2,    the read and write burst limits, as for MM2S reads and S2MM writes
BURST.MAX_WR_LOG2
AXI_ATTR              the attributes of the channel's read and write bursts
CTRL.DROP_MODE        no effect (ingress only)
====================  ======================================================================

The write-side fields act on the ingress port, the write-side address generator and the
write engine (:doc:`units/stream`, section "Ingress port"; :doc:`units/seq`, section "Write
plans"; :doc:`units/wr`, sections "Write aligner" and "Write buffer"):

====================  ======================================================================
Field                 Effect
====================  ======================================================================
CTRL.DIR = 1          S2MM: the channel's descriptors are receive buffers for the ingress
                      packets whose TDEST names the channel
CTRL.DROP_MODE        a packet whose first beat finds no descriptor of its channel is
                      accepted and dropped whole, to its TLAST, instead of waiting; a
                      packet that began in a descriptor is never cut (its rest waits for
                      the next descriptor). Not shadowed: it reaches the ingress port at
                      once
QOS.LAT_CLASS         a latency-class S2MM channel takes the ingress share's latency reserve
                      of write-buffer slots (WBUF_IN_LAT_SLOTS, never held by bulk
                      channels), and its AWs (with their W) overtake bulk AWs not yet
                      presented (:doc:`units/wr`, AW queues and overtaking)
QOS.WR_CREDITS        write-buffer slots the channel may hold in the ingress share; a
                      channel holding that many waits before it takes another slot. The
                      least value is 1 (0 is stored as 1, see QOS), so a channel always
                      takes at least one slot and its packets never hold the ingress
                      stream of the other channels for want of a credit
BURST.MAX_WR_LOG2     write bursts (plans) are at most ``2**min(MAX_WR_LOG2,
                      log2(BURST_BEATS))`` beats and, after a row's head, aligned to that
                      limit; a change applies to plans computed two cycles later
CNT_DROPS             counts the ingress beats of the channel dropped in drop mode (every
                      beat of a dropped packet); discarded beats of a draining channel and of
                      misrouted packets are not counted
====================  ======================================================================
