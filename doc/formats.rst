Formats
=======

All memory structures are little-endian. Byte ``k`` of a structure is at address
``base + k`` and in bits ``8k+7:8k`` of the packed types of ``ut_pkg``.

Descriptor
----------

64 bytes, four 128-bit words, at ``ring base + 64 x slot``. The ring holds
``2**RING_SIZE`` descriptors; the ring base is 64-byte aligned. Type ``desc_raw_t``.

========  ========  ======================================================================
Word      Bits      Field
========  ========  ======================================================================
0         0         PHASE: ownership; equals the lap parity the engine expects (1 on the
                    first lap of the ring, flipping at every wrap)
0         1         SOP: first descriptor of a packet (egress) or chain
0         2         EOP: last descriptor of a packet or chain
0         3         IRQ: count this completion for interrupt coalescing
0         4         SRC_KEYHOLE: the source is a keyhole (FIFO window)
0         5         DST_KEYHOLE: the destination is a keyhole
0         6         CRC_EN: compute the CRC32C of the bytes the descriptor moves into its
                    completion record (section "Inline CRC32C")
0         7         CRC_CMP: with CRC_EN, compare the CRC32C with CRC_EXPECT; a difference
                    completes the descriptor with CRC_MISMATCH (written zero without
                    CRC_EN)
0         11:8      OPCODE: 0 = move, 1 = FILL (fill and pattern write, below); 2 to 15
                    are reserved and complete with DESC_FORMAT
0         13:12     FILL_MODE (FILL descriptors only; written zero otherwise): 0 constant
                    byte, 1 64-bit pattern repeated, 2 incrementing 32-bit pattern from a
                    seed, 3 reserved (DESC_FORMAT)
0         31:14     reserved, written zero
0         63:32     X_LEN: bytes per row
0         79:64     Y_COUNT: rows per plane
0         95:80     Z_COUNT: planes
0         127:96    USER_TAG: echoed in the completion record
1         47:0      SRC_ADDR: byte address of the first source byte
1         63:48     reserved, written zero
1         95:64     SRC_Y_STRIDE: signed byte distance between rows
1         127:96    SRC_Z_STRIDE: signed byte distance between planes
2         47:0      DST_ADDR
2         63:48     reserved, written zero
2         95:64     DST_Y_STRIDE: signed
2         127:96    DST_Z_STRIDE: signed
3         63:0      FILL_PATTERN (FILL descriptors only; written zero otherwise): the
                    constant byte in bits 7:0 (FILL_MODE 0), the 64-bit pattern (FILL_MODE
                    1), the 32-bit seed in bits 31:0 (FILL_MODE 2)
3         95:64     CRC_EXPECT: the expected CRC32C (with CRC_CMP; written zero otherwise)
3         127:96    reserved, written zero
========  ========  ======================================================================

Byte ``k`` of a descriptor's block (``0 <= k < X_LEN x Y_COUNT x Z_COUNT``) lies in row
``r = (k div X_LEN) mod Y_COUNT`` of plane ``p = k div (X_LEN x Y_COUNT)`` at offset
``o = k mod X_LEN``, at address ``ADDR + p x Z_STRIDE + r x Y_STRIDE + o`` of each side. A
keyhole side ignores its strides: every beat of that side uses the word address (ADDR with
the low bits of the data width cleared) in FIXED bursts, and the bytes are packed from lane
0. The unused side (the source of an S2MM channel or of a FILL descriptor, the destination
of an MM2S channel) is ignored. The engine computes these addresses with adders and counters only.

Completion record
-----------------

16 bytes at ``completion base + 16 x slot``, one per descriptor, in descriptor order per
channel. The completion ring is parallel to the descriptor ring (same size); its base is
16-byte aligned. Type ``cpl_rec_raw_t``.

=========  ================================================================================
Bits       Field
=========  ================================================================================
47:0       BYTES: bytes moved (0 for a descriptor that completed with an early code)
48         PHASE: the lap parity of the descriptor, so that software can poll the ring
49         EOP: the descriptor ended a packet (for S2MM: the ingress packet ended in it; for
           MM2MM: the descriptor's EOP flag)
53:50      ERR: error code (below)
54         CRC_VALID: bits 95:64 hold the CRC32C of the descriptor's bytes (section
           "Inline CRC32C")
63:55      reserved, zero
79:64      DESC_INDEX: ring slot of the descriptor (with CRC_VALID = 0)
95:80      reserved, zero (with CRC_VALID = 0)
95:64      CRC32C (with CRC_VALID = 1), in place of DESC_INDEX: the record's slot in the
           completion ring is its descriptor's slot, so the index is not lost
127:96     USER_TAG: the descriptor's USER_TAG
=========  ================================================================================

A record is written only when its descriptor is complete: after the sink accepted the last
egress beat of the descriptor (MM2S) or after the last write response (S2MM, MM2MM), never
when the descriptor is fetched.

MSI write
---------

A 4-byte write of the channel's MSI_DATA to the channel's MSI_ADDR (4-byte aligned) over
the descriptor port, with the byte strobes of those four bytes. It is sent only after the
write responses of the records it covers have returned.

Error codes
-----------

====  ==============  ==================================================  ==================
ERR   Name            Meaning                                             Bus access
====  ==============  ==================================================  ==================
0     OK
1     RD_SLAVE        the first failing read beat was SLVERR or EXOKAY    data delivered as
                                                                          read
2     RD_DECODE       the first failing read beat was DECERR, or the      none for the range
                      source extent is beyond the address space           case
3     INTERNAL        X_LEN, Y_COUNT or Z_COUNT is 0                      none
4     WR_SLAVE        the first failing write response was SLVERR or
                      EXOKAY
5     WR_DECODE       write DECERR, or the destination extent is beyond   none for the range
                      the address space                                   case
6     DESC_FORMAT     reserved OPCODE, a FILL descriptor on a channel     none
                      that is not MM2MM, with FILL_MODE 3 or with
                      CRC_EN or CRC_CMP, SOP/EOP out of sequence, or a
                      byte count above 2**48 - 1
7     CHAIN_TIMEOUT   an egress chain's EOP descriptor did not arrive     none
                      within the partial-chain timeout
8     CHAIN_LENGTH    an egress chain is longer than the prefetch depth   none
9     STREAM_FORMAT   an ingress beat of the descriptor had a TKEEP that  the beat's leading
                      is not packed (S2MM)                                bytes are written
10    ECC_UNCORR      a word holding data of the descriptor had an        data delivered as
                      uncorrectable (double-bit) ECC error in a           read, the poisoned
                      protected memory (section "SEC-DED ECC" of the      word included
                      registers page)
11    CRC_MISMATCH    CRC_CMP was set and the CRC32C of the moved bytes   data delivered
                      differs from CRC_EXPECT
====  ==============  ==================================================  ==================

The range check covers the whole 3-D extent with signed strides: lowest byte
``ADDR + min(0,(Z_COUNT-1) x Z_STRIDE) + min(0,(Y_COUNT-1) x Y_STRIDE)``, highest byte
``ADDR + max(0,(Z_COUNT-1) x Z_STRIDE) + max(0,(Y_COUNT-1) x Y_STRIDE) + X_LEN - 1``; the
extent is beyond the address space when the lowest byte is below 0 or the highest above
``2**ADDR_W - 1`` (in link-bringup, an address with bits above bit 31 set is beyond it). A
keyhole side checks its one word. When several early checks fail, the first in the order
DESC_FORMAT, INTERNAL, RD_DECODE, WR_DECODE is the code (a FILL descriptor has no source
check). Within a transfer the first failing
beat decides the code; on the write side the unit is the write burst: the first burst of the
descriptor, in address-walk order, whose write response failed (DECERR: WR_DECODE; SLVERR or
EXOKAY: WR_SLAVE) or which holds bytes of an ingress beat with a TKEEP that is not packed
(STREAM_FORMAT) decides. For an MM2MM descriptor both sides fail in one order, the order of
the transfer: a read beat comes before the write of its bytes, so the first write burst of
the descriptor, in destination-walk order, that holds bytes of a failing read beat (that
beat's read code, or an earlier failing read beat's of the same descriptor) or whose write
response failed (its write code) decides, and within one burst a read code comes before
the burst's own write response. The bytes of a failing read beat are written as the read
channel delivered them.

S2MM descriptors. The packet boundaries of an S2MM channel come from the ingress stream, not
from the descriptors: SOP and EOP of an S2MM descriptor have no effect on the transfer, but
the SOP/EOP sequence check applies to every direction, so software writes SOP = EOP = 1 on
every S2MM descriptor. The record's BYTES is the number of bytes received into the buffer,
its EOP is 1 when the ingress packet ended in the descriptor (its TLAST beat was written into
it), 0 when the buffer filled first (the packet continues in the next descriptor).

MM2MM descriptors. Both sides are used: the source block (SRC_ADDR, SRC_Y_STRIDE,
SRC_Z_STRIDE, SRC_KEYHOLE) is read and the destination block (DST_ADDR, DST_Y_STRIDE,
DST_Z_STRIDE, DST_KEYHOLE) written; both have the shape X_LEN x Y_COUNT x Z_COUNT, so byte
``k`` of the source block goes to byte ``k`` of the destination block, whatever the two
sides' strides, keyholes and lane offsets. Each descriptor is a transfer of its own: SOP and
EOP do not join descriptors and the fetcher does not hold MM2MM descriptors for a chain;
the SOP/EOP sequence check applies as to every direction, so software writes SOP = EOP = 1
on each copy descriptor (the driver's copy builder does) or a legal SOP ... EOP sequence,
which then only sets the records' EOP. The record's BYTES is X_LEN x Y_COUNT x Z_COUNT (0 for an
early code), its EOP the descriptor's EOP flag, its ERR the early code (DESC_FORMAT,
INTERNAL, RD_DECODE for the source extent, WR_DECODE for the destination extent, in that
order, with no bus access) or else the first failing event in transfer order (above). The
record is written after the last write response of the descriptor.

Fill descriptors
----------------

A descriptor with OPCODE 1 (FILL) writes its destination block (DST_ADDR, DST_Y_STRIDE,
DST_Z_STRIDE, DST_KEYHOLE, the shape X_LEN x Y_COUNT x Z_COUNT) with bytes generated from
FILL_MODE and FILL_PATTERN, without any read: strides, keyhole, unaligned heads and tails
and the 4 KB and burst-limit splits are those of a copy's destination. SRC_ADDR, the source
strides and SRC_KEYHOLE are ignored (software writes them zero).

Directions. Only a channel whose direction is MM2MM accepts a FILL descriptor; it shares
the channel's ring with its copy descriptors (move, OPCODE 0), in any mix. A FILL
descriptor on an MM2S or S2MM channel, and a FILL descriptor with FILL_MODE 3, completes with
DESC_FORMAT and no bus access. FILL_MODE is read only when OPCODE is 1.

Bytes. Byte ``k`` of a fill descriptor (``0 <= k < X_LEN x Y_COUNT x Z_COUNT``, its index in
the descriptor's transfer order: ``k = (p x Y_COUNT + r) x X_LEN + o`` for offset ``o`` of row
``r`` of plane ``p``, as in the descriptor's block above) is written at the address of byte
``k`` of the destination block (for a keyhole destination: into the keyhole word, in order,
packed from lane 0 in each beat, as a copy's). Its value, with ``P`` = FILL_PATTERN:

=========  =================================================================================
FILL_MODE  Byte ``k``
=========  =================================================================================
0          ``P[7:0]`` (P[63:8] ignored)
1          byte ``k mod 8`` of ``P``: ``P[8j+7:8j]`` with ``j = k mod 8``
2          byte ``k mod 4`` of the 32-bit value ``(P[31:0] + (k div 4)) mod 2**32``: bits
           ``8j+7:8j`` with ``j = k mod 4`` (P[63:32] ignored)
3          reserved: the descriptor completes with DESC_FORMAT
=========  =================================================================================

The pattern's phase is the byte's index in the descriptor, not its address: byte 0 of the
pattern goes to DST_ADDR whatever its lane, and the pattern runs on across row and plane
ends (row ``r`` of plane ``p`` starts with pattern byte ``((p x Y_COUNT + r) x X_LEN) mod
8`` in mode 1). So in mode 2, the little-endian 32-bit words of a contiguous destination
(Y_STRIDE = X_LEN, Z_STRIDE = X_LEN x Y_COUNT) starting at DST_ADDR hold seed, seed + 1,
seed + 2, ... modulo 2**32, and a last partial word holds the low bytes of its value.

Checks and record. The early checks are those of an MM2MM descriptor without the source:
DESC_FORMAT (as above, and every condition of the table), INTERNAL (X_LEN, Y_COUNT or
Z_COUNT is 0), WR_DECODE for the destination extent (the range check of the destination
only; the source extent is not checked and a fill never gives RD_DECODE), first in that order,
with no bus access. The SOP/EOP sequence check applies as to every descriptor (software
writes SOP = EOP = 1, or a legal sequence that only sets the records' EOP). Each fill
descriptor is a transfer of its own; its record, in descriptor order with the channel's copy
descriptors, is written after the last write response of the descriptor: BYTES =
X_LEN x Y_COUNT x Z_COUNT (0 for an early code), EOP = the descriptor's EOP flag, ERR = the
early code, or else the code of the first write burst of the descriptor, in destination-walk
order, whose write response failed (DECERR: WR_DECODE; SLVERR or EXOKAY: WR_SLAVE); the
bytes of later bursts are still written. Halt, drain and abort act on a fill as on a copy
descriptor of the channel: a halt lets it finish, a drain or abort stops its generation,
lets the bursts already issued complete and writes no record.

Descriptor read errors on the descriptor port and completion or MSI write errors write no
record: a descriptor read error sets the channel's error log (RD_SLAVE or RD_DECODE and the
ring slot); a completion or MSI write error sets the global error register only (the write
is not repeated and counts as retired in CPL_IDX; the record's content in memory is then
undefined; the channel goes on). A descriptor read error, or a record with a code other
than OK, puts the channel into ERROR unless its CONT_ON_ERR bit is set (an ECC error
whatever it says: :doc:`registers`, "SEC-DED ECC"); the failing descriptor still gets its
record (a descriptor read error consumes no descriptor and has none: the failing descriptor
is read again, :doc:`units/fetch`, "Rollback and retry"); the first failing descriptor's
slot and code are kept in the channel's error log.

Channel states
--------------

================  ======================================================================
State             Behaviour
================  ======================================================================
STOPPED           nothing of the channel is outstanding; a CTRL write with RUN = 1 starts
RUNNING           descriptors are fetched and accepted
HALTING           RUN = 0: no new acceptance; accepted work finishes, an open egress
                  packet is closed with TLAST on its last byte, records are written;
                  STOPPED follows when nothing is outstanding
DRAINING          DRAIN: no new acceptance, no further egress data beat (a beat already
                  offered is still held until accepted; a packet of the channel left open
                  on the stream is closed with one null beat: TKEEP zero, TLAST, its TID;
                  :doc:`units/stream`),
                  outstanding bursts complete on the bus and their data is discarded,
                  prefetched descriptors and queued entries are dropped without records;
                  STOPPED follows when nothing is outstanding
ABORTING          ABORT: as DRAINING, then the channel's ring state (indexes, phase,
                  prefetch, coalescing) is reset; other channels are untouched
ERROR             entered on an error without CONT_ON_ERR, or on an ECC error of the
                  channel; behaves as HALTING, then holds (STATUS.STOPPED reads 1 once
                  nothing is outstanding) until software writes CTRL with RUN = 1
                  (resume at the next descriptor not completed) or ABORT; transitions and
                  recovery: :doc:`units/ctl`
================  ======================================================================

Inline CRC32C
-------------

A descriptor with CRC_EN gets the CRC32C (Castagnoli: reflected, polynomial 0x82F63B78,
initial value and final XOR 0xFFFF_FFFF; the CRC of the nine ASCII digits "123456789" is
0xE306_9283) of the bytes it moves, in transfer order: the bytes read for MM2S and MM2MM
(byte ``k`` of the block first to last, as the formula above orders them), the bytes
received into the buffer for S2MM (as many as the record's BYTES). The CRC is computed
inline at the full rate, by one engine at the egress packer's output, one at each copy
packer's output and one at the ingress aligner's input (:doc:`units/crc`).

- The record of a CRC_EN descriptor that moved its bytes has CRC_VALID = 1 and the CRC32C in
  bits 95:64, also when it completes with a read, write or stream code (the CRC is then of
  the bytes as they were delivered). A descriptor that completes with an early code (no
  bus access) has CRC_VALID = 0 and its DESC_INDEX, and so does one whose completion entry
  was read poisoned (ERR = ECC_UNCORR; :doc:`units/cpl`, SEC-DED ECC).
- With CRC_CMP, a CRC that differs from CRC_EXPECT completes the descriptor with
  CRC_MISMATCH, unless it completes with another code, which then stands (every other code
  takes precedence over CRC_MISMATCH); CRC_MISMATCH error-halts the channel like any code.
- A FILL descriptor with CRC_EN or CRC_CMP completes with DESC_FORMAT (it reads nothing);
  CRC_CMP without CRC_EN is ignored.
