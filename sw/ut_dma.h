/*
 * ut_dma.h - small driver for one Utica-DMA engine (C99).
 *
 * The integrator supplies the two register access functions below. Rings live in memory
 * the caller provides (CPU pointer and bus address). Descriptors and completion records
 * are little-endian (doc/formats.rst); the driver stores them as 32-bit words, so on a
 * big-endian CPU UT_DMA_CPU_TO_LE32 and UT_DMA_LE32_TO_CPU must be defined to swap.
 *
 * Ownership: a descriptor belongs to the engine when its PHASE bit equals the lap parity
 * of its ring slot (1 on the first lap, flipping at each wrap). The driver writes every
 * other word of a descriptor first, then word 0 with PHASE, then rings the doorbell with
 * the cumulative count of posted descriptors; a barrier separates each step ("The Transmit
 * DMA Path", section 4). Completions are polled the same way on the completion ring.
 */
#ifndef UT_DMA_H
#define UT_DMA_H

#include <stdint.h>

#include "ut_dma_regs.h"

/* ------------------------------------------------------------------ integration */
/* Register access, supplied by the integrator. offset is the APB byte offset. */
uint32_t ut_dma_reg_read(void *dev, uint32_t offset);
void     ut_dma_reg_write(void *dev, uint32_t offset, uint32_t value);

/* Full memory barrier between ring stores or loads and register accesses. */
#ifndef UT_DMA_BARRIER
#if defined(__GNUC__)
#define UT_DMA_BARRIER() __sync_synchronize()
#else
#error "define UT_DMA_BARRIER() for this compiler"
#endif
#endif

#ifndef UT_DMA_CPU_TO_LE32
#define UT_DMA_CPU_TO_LE32(x) (x)
#endif
#ifndef UT_DMA_LE32_TO_CPU
#define UT_DMA_LE32_TO_CPU(x) (x)
#endif

/* ------------------------------------------------------------------ memory formats */
#define UT_DMA_DESC_BYTES      64u
#define UT_DMA_CPL_BYTES       16u

/* Descriptor word 0 flags (bits of 32-bit word 0). */
#define UT_DMA_DESC_PHASE       (1u << 0)
#define UT_DMA_DESC_SOP         (1u << 1)
#define UT_DMA_DESC_EOP         (1u << 2)
#define UT_DMA_DESC_IRQ         (1u << 3)
#define UT_DMA_DESC_SRC_KEYHOLE (1u << 4)
#define UT_DMA_DESC_DST_KEYHOLE (1u << 5)
#define UT_DMA_DESC_OPCODE_SHIFT 8u
#define UT_DMA_DESC_OPCODE_MOVE 0u
#define UT_DMA_DESC_OPCODE_FILL 1u
#define UT_DMA_DESC_FILL_MODE_SHIFT 12u

/* FILL_MODE of a fill descriptor (word 0 bits 13:12; FILL_PATTERN in word 3 bits 63:0). */
#define UT_DMA_FILL_BYTE      0u   /* the constant byte in pattern bits 7:0 */
#define UT_DMA_FILL_PATTERN64 1u   /* the 64-bit pattern repeated */
#define UT_DMA_FILL_INCR32    2u   /* 32-bit words from the seed in pattern bits 31:0, +1 each */

/* A descriptor as 16 little-endian 32-bit words (64 bytes, 64-byte aligned). */
typedef struct {
  uint32_t w[16];
} ut_dma_desc_t;

/* A completion record as 4 little-endian 32-bit words (16 bytes). */
typedef struct {
  uint32_t w[4];
} ut_dma_cpl_t;

/* Completion record fields in 32-bit word 1 (bits 63:32 of the record). */
#define UT_DMA_CPL_W1_BYTES_HI_MASK 0x0000FFFFu
#define UT_DMA_CPL_W1_PHASE         (1u << 16)
#define UT_DMA_CPL_W1_EOP           (1u << 17)
#define UT_DMA_CPL_W1_ERR_SHIFT     18u
#define UT_DMA_CPL_W1_ERR_MASK      0x003C0000u
#define UT_DMA_CPL_W2_INDEX_MASK    0x0000FFFFu

/* One transfer: a 3-D block (x_len bytes per row, y_count rows, z_count planes). */
typedef struct {
  uint64_t src_addr;
  uint64_t dst_addr;
  uint32_t x_len;
  uint16_t y_count;        /* 1 for a 1-D transfer */
  uint16_t z_count;        /* 1 for a 1-D or 2-D transfer */
  int32_t  src_y_stride;
  int32_t  src_z_stride;
  int32_t  dst_y_stride;
  int32_t  dst_z_stride;
  uint32_t flags;          /* UT_DMA_DESC_SOP, _EOP, _IRQ, _SRC_KEYHOLE, _DST_KEYHOLE */
  uint32_t user_tag;
} ut_dma_xfer_t;

/* One side (source or destination) of an MM2MM copy. A keyhole side is a FIFO window: every
 * beat uses the word address of addr (the low bits of the data width cleared) in FIXED
 * bursts, the bytes are packed from lane 0, and the strides are ignored. */
typedef struct {
  uint64_t addr;           /* bus address of the first byte */
  int32_t  y_stride;       /* signed byte distance between rows */
  int32_t  z_stride;       /* signed byte distance between planes */
  int      keyhole;        /* nonzero: keyhole side */
} ut_dma_side_t;

/* One polled completion. */
typedef struct {
  uint64_t bytes;
  uint32_t user_tag;
  uint16_t desc_index;
  uint8_t  err;            /* UT_DMA_ERR_* */
  uint8_t  eop;
} ut_dma_result_t;

/* Software state of one channel. */
typedef struct {
  void                  *dev;        /* passed to the register access functions */
  unsigned               chan;       /* channel number; local number in a group page */
  uint32_t               page;       /* APB offset of the channel's register page */
  volatile ut_dma_desc_t *ring;      /* CPU view of the descriptor ring */
  volatile ut_dma_cpl_t  *cpl;       /* CPU view of the completion ring */
  unsigned               size_log2;  /* ring entries = 2**size_log2 */
  uint32_t               prod;       /* descriptors posted, modulo 2**17 */
  uint32_t               cons;       /* completions consumed, modulo 2**17 */
  uint32_t               ctrl;       /* CTRL value without RUN and the pulse bits */
} ut_dma_chan_t;

/* Return codes */
#define UT_DMA_OK         0
#define UT_DMA_E_ARG     (-1)   /* bad argument */
#define UT_DMA_E_BUSY    (-2)   /* channel not stopped */
#define UT_DMA_E_FULL    (-3)   /* ring full */
#define UT_DMA_E_TIMEOUT (-4)   /* the channel did not stop within max_polls reads */

/* Checks ID and VERSION; returns the number of channels, or UT_DMA_E_ARG. */
int ut_dma_probe(void *dev);

/* Sets up a stopped channel: zeroes both rings, writes the ring and completion bases and
 * the size, and CTRL with the direction (UT_DMA_DIR_MM2S, _S2MM or _MM2MM) and options
 * (UT_DMA_CTRL_CONT_ON_ERR, _DROP_MODE, _POLL_EN) and RUN = 0. ring must be 64-byte aligned,
 * cpl 16-byte aligned, both with 2**size_log2 entries. */
int ut_dma_chan_init(ut_dma_chan_t *ch, void *dev, unsigned chan,
                     volatile ut_dma_desc_t *ring, uint64_t ring_bus,
                     volatile ut_dma_cpl_t *cpl, uint64_t cpl_bus,
                     unsigned size_log2, unsigned dir, uint32_t options);

/* The same for local channel lchan of a group (a virtual function): every register access
 * of the channel goes to its sub-page in group page `group`, so the driver's other channel
 * functions work unchanged on it. ch->chan is the local number. UT_DMA_E_ARG for a group
 * at or above UT_DMA_MAP_MAX_GROUPS; a local number the group does not have reads 0 (the
 * STATUS check then passes and the writes are ignored): check ut_dma_grp_channels first. */
int ut_dma_grp_chan_init(ut_dma_chan_t *ch, void *dev, unsigned group, unsigned lchan,
                         volatile ut_dma_desc_t *ring, uint64_t ring_bus,
                         volatile ut_dma_cpl_t *cpl, uint64_t cpl_bus,
                         unsigned size_log2, unsigned dir, uint32_t options);

/* QoS (loaded by the engine while the channel is stopped) and interrupt settings. A credit
 * of 0 (rd_credits or wr_credits, in the field's implemented bits) is stored as
 * UT_DMA_QOS_CREDITS_MIN = 1 and reads back 1. */
void ut_dma_set_qos(ut_dma_chan_t *ch, unsigned prio, unsigned weight, int lat_class,
                    unsigned rd_credits, unsigned wr_credits);
void ut_dma_set_irq(ut_dma_chan_t *ch, int irq_en, int msi_en, unsigned coal_count,
                    unsigned coal_timer, uint64_t msi_addr, uint32_t msi_data);

/* Rate regulator: bytes_per_s at a core clock of clk_hz (RATE = bytes_per_s x 2**20 /
 * clk_hz, rounded to nearest, saturated at 0xFFFFFFFF), the bucket depth in bytes (the
 * engine stores a depth below BURST_BYTES as BURST_BYTES; at most UT_DMA_RATE_DEPTH_MASK)
 * and the enable. EN and the depth reach the engine while the channel is stopped; RATE is
 * live (the new rate applies from the second core cycle after the write). */
void ut_dma_set_rate(ut_dma_chan_t *ch, uint64_t bytes_per_s, uint64_t clk_hz,
                     uint32_t depth, int en);
/* The regulator's counters: bytes granted (64-bit, read HI, LO, HI) and held cycles. */
uint64_t ut_dma_rate_bytes(ut_dma_chan_t *ch);
uint32_t ut_dma_rate_held(ut_dma_chan_t *ch);

/* Starts (or resumes after a halt or an error) the channel: CTRL with RUN = 1. A channel in
 * ERROR is resumed only once STATUS.STOPPED reads 1 (ut_dma_status); it goes on at the next
 * descriptor not completed (after a descriptor read error, the failing one) with the
 * descriptors already posted, with no new doorbell. */
void ut_dma_start(ut_dma_chan_t *ch);

/* Writes one descriptor with the phase bit of its slot; no doorbell. UT_DMA_E_FULL when
 * every slot holds a descriptor whose completion has not been polled. */
int ut_dma_post(ut_dma_chan_t *ch, const ut_dma_xfer_t *x);

/* S2MM: posts one receive buffer of len bytes at dst (bus address) for the ingress packets
 * of the channel (TDEST = channel). The packet boundaries come from the stream: SOP and EOP
 * are written 1 (the sequence check applies to every direction); the record's BYTES are the
 * bytes received and its EOP tells whether the packet ended in this buffer. flags may add
 * UT_DMA_DESC_IRQ and UT_DMA_DESC_DST_KEYHOLE. No doorbell. */
int ut_dma_post_rx(ut_dma_chan_t *ch, uint64_t dst, uint32_t len, uint32_t flags,
                   uint32_t user_tag);

/* MM2MM: posts one copy of a 3-D block of x_len bytes per row, y_count rows and z_count
 * planes from src to dst (bus addresses). Both sides walk the same block shape with their
 * own strides (or a keyhole). Every copy descriptor is a whole transfer: SOP and EOP are
 * written 1, and the record's EOP is the descriptor's EOP (1). Its BYTES are the bytes of
 * the block; its ERR is the first failing event in transfer order (a failing read comes
 * before the write of its bytes; the bytes of a failing read are still written). flags may
 * add UT_DMA_DESC_IRQ. UT_DMA_E_ARG when the channel's direction is not MM2MM, a count is
 * 0 or flags has other bits. No doorbell. */
int ut_dma_post_copy(ut_dma_chan_t *ch, const ut_dma_side_t *src, const ut_dma_side_t *dst,
                     uint32_t x_len, uint16_t y_count, uint16_t z_count, uint32_t flags,
                     uint32_t user_tag);

/* MM2MM fill: posts one fill of a 3-D block of x_len bytes per row, y_count rows and
 * z_count planes at dst (bus address, strides, or a keyhole), written with FILL_MODE mode
 * (UT_DMA_FILL_BYTE, _PATTERN64 or _INCR32) and FILL_PATTERN pattern; nothing is read and
 * the source fields are written 0. SOP and EOP are written 1. The record's BYTES are the
 * bytes of the block, its ERR the first failing write burst's code. flags may add
 * UT_DMA_DESC_IRQ. UT_DMA_E_ARG when the channel's direction is not MM2MM, mode is not one
 * of the three, a count is 0 or flags has other bits. No doorbell. */
int ut_dma_post_fill(ut_dma_chan_t *ch, const ut_dma_side_t *dst, uint32_t x_len,
                     uint16_t y_count, uint16_t z_count, unsigned mode, uint64_t pattern,
                     uint32_t flags, uint32_t user_tag);

/* S2MM drop mode (CTRL.DROP_MODE, reaches the ingress port at once): ingress beats that
 * find no buffer are dropped and counted in CNT_DROPS instead of holding the stream. */
void ut_dma_set_drop_mode(ut_dma_chan_t *ch, int on);

/* CNT_DROPS: ingress beats the channel dropped in drop mode. */
uint32_t ut_dma_drops(ut_dma_chan_t *ch);

/* BURST: read and write burst limits, 2**log2 beats (the engine stores at most its burst
 * length). */
void ut_dma_set_burst(void *dev, unsigned rd_log2, unsigned wr_log2);

/* Rings the doorbell with the cumulative count of posted descriptors. */
void ut_dma_doorbell(ut_dma_chan_t *ch);

/* Polls the next completion: 1 and *res filled when one was written, 0 when none. */
int ut_dma_poll(ut_dma_chan_t *ch, ut_dma_result_t *res);

/* RUN = 0: accepted work finishes and is completed; waits for STATUS.STOPPED. */
int ut_dma_halt(ut_dma_chan_t *ch, unsigned max_polls);

/* DRAIN: outstanding work is discarded without records; waits for STATUS.STOPPED. The
 * descriptors it discards get no completion, so before the ring is used again the
 * channel is reset with ut_dma_abort. */
int ut_dma_drain(ut_dma_chan_t *ch, unsigned max_polls);

/* ABORT: drain plus a reset of the channel's ring state in the engine; waits for
 * STATUS.STOPPED, then zeroes both rings and resets the software counts. */
int ut_dma_abort(ut_dma_chan_t *ch, unsigned max_polls);

/* Reads and acknowledges the channel's IRQ_STATUS; returns the bits that were set. */
uint32_t ut_dma_irq_ack(ut_dma_chan_t *ch);

/* Reads and acknowledges GERR (CPL_WRITE, MSI_WRITE, IN_ROUTE, ECC_FATAL); returns the
 * bits that were set. */
uint32_t ut_dma_gerr_ack(void *dev);

/* Reads the channel's error log. Returns 1 and clears VALID when an error was logged. */
int ut_dma_err_log(ut_dma_chan_t *ch, unsigned *code, unsigned *index);

/* STATUS of the channel. */
uint32_t ut_dma_status(ut_dma_chan_t *ch);

/* ------------------------------------------------------------------ channel groups */
/* Physical function: puts channel chan into group `group` (group < 0: into no group).
 * UT_DMA_E_BUSY when the engine kept the old assignment because the channel is not
 * STOPPED. Moving a channel renumbers the local channels above it in both groups: change
 * a group's channels while the group is disabled. */
int ut_dma_grp_assign(void *dev, unsigned chan, int group);

/* Physical function: enables or disables a group page (GRP_EN). */
void ut_dma_grp_enable(void *dev, unsigned group, int on);

/* APB offset of a group's page, and of register off of its local channel lchan. */
uint32_t ut_dma_grp_page(unsigned group);
uint32_t ut_dma_grp_chan_reg(unsigned group, unsigned lchan, uint32_t off);

/* Group page (virtual function): number of channels of the group (GINFO.NCH; 0 while the
 * group is disabled). */
unsigned ut_dma_grp_channels(void *dev, unsigned group);

/* Group page: GIRQ_CTRL (channel causes, error log) of the group's level line. */
void ut_dma_grp_set_irq(void *dev, unsigned group, int irq_en, int err_en);

/* Group page: GIRQ_CAUSE, bit l for local channel l with an enabled pending IRQ_STATUS
 * (acknowledged with ut_dma_irq_ack on that channel). */
uint32_t ut_dma_grp_irq_cause(void *dev, unsigned group);

/* Group page: reads the group's error log. Returns 1 and clears VALID when an error was
 * logged, with its code, local channel and ring index (each pointer may be NULL). */
int ut_dma_grp_err_log(void *dev, unsigned group, unsigned *code, unsigned *lchan,
                       unsigned *index);

#endif /* UT_DMA_H */
