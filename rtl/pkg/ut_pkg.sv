// ut_pkg: shared widths, encodings and the packed structs passed between units.
// Every width derives from the configuration set in ut_cfg_pkg. Field layouts of the
// descriptor and the completion record follow the specification (specification, Formats).
// No logic.
package ut_pkg;
  import ut_cfg_pkg::*;

  // ---------------------------------------------------------------- widths
  localparam int CH_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam int GRP_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;  // group number
  localparam int AXI_ID_W = 6;
  localparam int DATA_BYTES = DATA_W / 8;
  localparam int LANE_W = $clog2(DATA_BYTES);  // byte lane index
  localparam int CNT_W = $clog2(DATA_BYTES + 1);  // byte count of one beat
  localparam int BURST_BYTES = BURST_BEATS * DATA_BYTES;
  localparam int BEAT_W = (BURST_BEATS > 1) ? $clog2(BURST_BEATS) : 1;
  localparam int BBYTES_W = $clog2(BURST_BYTES + 1);  // byte count of one burst
  localparam int LBUF_SLOTS = LBUF_BYTES / BURST_BYTES;
  localparam int SLOT_W = $clog2(LBUF_SLOTS);
  localparam int LBUF_WORDS = LBUF_SLOTS * BURST_BEATS;
  localparam int LBANK_W = $clog2(LBUF_BANKS);  // landing-buffer bank index
  // Landing-slot pools: latency reserve, copy pool, egress pool (the rest).
  localparam int LBUF_EG_SLOTS = LBUF_SLOTS - LAT_SLOTS - LBUF_CP_SLOTS;
  localparam int WBUF_SLOTS = WBUF_BYTES / BURST_BYTES;
  localparam int WSLOT_W = $clog2(WBUF_SLOTS);
  localparam int IDX_W = 16;  // descriptor ring index
  localparam int PIDX_W = IDX_W + 1;  // cumulative ring count
  localparam int RING_LOG_W = 5;  // log2 of ring entries, 0..16
  localparam int BYTES_W = 48;  // bytes of one descriptor
  localparam int ERR_W = 4;
  localparam int DEND_W = $clog2(PREFETCH + 1);  // descriptors ending in a beat
  localparam int DESC_BYTES = 64;
  localparam int DESC_BEATS = DESC_BYTES * 8 / DESC_PORT_W;  // descriptor port beats
  localparam int CPL_REC_BYTES = 16;
  localparam int CPL_REC_BEATS = CPL_REC_BYTES * 8 / DESC_PORT_W;
  localparam int DESC_STRB_W = DESC_PORT_W / 8;
  localparam int APB_ADDR_W = 16;
  localparam int BURST_LOG_W = 2;  // log2 of a burst length limit
  localparam int TIMER_W = 16;
  localparam int CREDIT_W = SLOT_W + 1;
  // Write buffer: one RAM per writer part: the ingress share, the copy share's two parts.
  localparam int WBUF_IN_SLOTS = WBUF_SLOTS / 2;  // slots of the ingress writer
  localparam int WBUF_CP_SLOTS = WBUF_SLOTS - WBUF_IN_SLOTS;  // slots of the copy writers
  localparam int WPLAN_DEPTH = 2;  // write burst plans queued per channel

  // ---------------------------------------------------------------- AXI encodings
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_DATA = 3'($clog2(DATA_BYTES));
  localparam logic [2:0] AXI_SIZE_DESC = 3'($clog2(DESC_STRB_W));

  // ---------------------------------------------------------------- enums
  typedef enum logic [ERR_W-1:0] {
    ERR_OK            = 4'd0,
    ERR_RD_SLAVE      = 4'd1,   // first failing read beat SLVERR or EXOKAY
    ERR_RD_DECODE     = 4'd2,   // read DECERR, or source extent beyond the address space
    ERR_INTERNAL      = 4'd3,   // zero length
    ERR_WR_SLAVE      = 4'd4,
    ERR_WR_DECODE     = 4'd5,
    ERR_DESC_FORMAT   = 4'd6,   // reserved opcode, SOP/EOP out of sequence, byte count
    ERR_CHAIN_TIMEOUT = 4'd7,
    ERR_CHAIN_LENGTH  = 4'd8,
    ERR_STREAM_FORMAT = 4'd9,   // an ingress beat's TKEEP was not packed
    ERR_ECC_UNCORR    = 4'd10,  // data of the descriptor had an uncorrectable ECC error
    ERR_CRC_MISMATCH  = 4'd11   // the CRC32C of the moved bytes differs from CRC_EXPECT
  } err_e;

  typedef enum logic [1:0] {
    DIR_MM2S  = 2'd0,  // memory to egress stream
    DIR_S2MM  = 2'd1,  // ingress stream to memory
    DIR_MM2MM = 2'd2   // memory to memory
  } dir_e;

  typedef enum logic [2:0] {
    ST_STOPPED  = 3'd0,
    ST_RUNNING  = 3'd1,
    ST_HALTING  = 3'd2,
    ST_DRAINING = 3'd3,
    ST_ERROR    = 3'd4,
    ST_ABORTING = 3'd5   // draining, then the ring state of the channel is reset
  } chan_state_e;

  // ---------------------------------------------------------------- AXI payloads
  // Address channel (AR or AW) of either manager port.
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic                lock;
    logic [3:0]          cache;
    logic [2:0]          prot;
    logic [3:0]          qos;
  } axi_ax_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [DATA_W-1:0]   data;
    logic [1:0]          resp;
    logic                last;
  } axi_r_t;

  typedef struct packed {
    logic [DATA_W-1:0]     data;
    logic [DATA_BYTES-1:0] strb;
    logic                  last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } axi_b_t;

  // Descriptor port read data and write data.
  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [DESC_PORT_W-1:0] data;
    logic [1:0]             resp;
    logic                   last;
  } axi_dr_t;

  typedef struct packed {
    logic [DESC_PORT_W-1:0] data;
    logic [DESC_STRB_W-1:0] strb;
    logic                   last;
  } axi_dw_t;

  // AXI attributes of one channel (AxCACHE, AxPROT, AxQOS).
  typedef struct packed {
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_attr_t;

  // ---------------------------------------------------------------- memory formats
  // Descriptor as it lies in memory: 64 bytes, little-endian, word 0 in bits 127:0.
  typedef struct packed {
    logic [31:0] rsvd_w3;       // word 3, bits 127:96: reserved
    logic [31:0] crc_expect;    // word 3, bits 95:64: CRC_EXPECT (with CRC_CMP)
    logic [63:0] fill_pattern;  // word 3: FILL_PATTERN (FILL descriptors)
    logic [31:0] dst_z_stride;  // word 2
    logic [31:0] dst_y_stride;
    logic [15:0] rsvd_w2;
    logic [47:0] dst_addr;
    logic [31:0] src_z_stride;  // word 1
    logic [31:0] src_y_stride;
    logic [15:0] rsvd_w1;
    logic [47:0] src_addr;
    logic [31:0] user_tag;      // word 0
    logic [15:0] z_count;
    logic [15:0] y_count;
    logic [31:0] x_len;
    logic [17:0] rsvd_w0b;
    logic [1:0]  fill_mode;     // FILL_MODE (FILL descriptors)
    logic [3:0]  opcode;
    logic        crc_cmp;       // CRC_CMP: compare the CRC32C with CRC_EXPECT
    logic        crc_en;        // CRC_EN: CRC32C of the moved bytes into the record
    logic        dst_keyhole;
    logic        src_keyhole;
    logic        irq;
    logic        eop;
    logic        sop;
    logic        phase;
  } desc_raw_t;

  localparam logic [3:0] OPCODE_MOVE = 4'd0;
  localparam logic [3:0] OPCODE_FILL = 4'd1;  // fill and pattern write (MM2MM channels)

  // FILL_MODE: byte k of a fill descriptor (its index in transfer order) is
  localparam logic [1:0] FILL_CONST = 2'd0;  // FILL_PATTERN[7:0]
  localparam logic [1:0] FILL_PAT64 = 2'd1;  // byte k mod 8 of FILL_PATTERN
  localparam logic [1:0] FILL_INCR = 2'd2;  // byte k mod 4 of (seed + k div 4) mod 2**32
  localparam logic [1:0] FILL_RSVD = 2'd3;  // reserved: DESC_FORMAT

  // Completion record as it lies in memory: 16 bytes. With crc_valid, bits 95:64
  // ({rsvd_b, desc_index}) hold the CRC32C of the descriptor's bytes instead of DESC_INDEX.
  typedef struct packed {
    logic [31:0]        user_tag;
    logic [15:0]        rsvd_b;
    logic [IDX_W-1:0]   desc_index;
    logic [8:0]         rsvd_a;
    logic               crc_valid;
    logic [ERR_W-1:0]   err;
    logic               eop;
    logic               phase;
    logic [BYTES_W-1:0] bytes;
  } cpl_rec_raw_t;

  // ---------------------------------------------------------------- configuration
  // Per-channel configuration from the register bank. QoS fields and the direction are
  // the shadows loaded while the channel is stopped.
  typedef struct packed {
    logic [ADDR_W-1:0]     ring_base;       // 64-byte aligned
    logic [RING_LOG_W-1:0] ring_size_log2;  // ring entries = 2**ring_size_log2
    logic [ADDR_W-1:0]     cpl_base;        // 16-byte aligned
    dir_e                  dir;
    logic                  cont_on_err;
    logic                  drop_mode;
    logic                  poll_en;
    logic [1:0]            prio;            // 3 = highest
    logic [3:0]            weight;          // WRR weight, bursts per turn (0 acts as 1)
    logic                  lat_class;
    logic [CREDIT_W-1:0]   rd_credits;      // landing slots the channel may hold
    logic [CREDIT_W-1:0]   wr_credits;      // write-buffer slots the channel may hold
    axi_attr_t             attr;
    logic                  irq_en;
    logic [7:0]            coal_count;      // IRQ-flagged completions per interrupt
    logic [TIMER_W-1:0]    coal_timer;      // cycles; 0 = timer off
    logic                  msi_en;
    logic [ADDR_W-1:0]     msi_addr;        // 4-byte aligned
    logic [31:0]           msi_data;
  } chan_cfg_t;

  // Global configuration from the register bank.
  typedef struct packed {
    logic [TIMER_W-1:0]     poll_interval;      // cycles x 16; 0 = poll timer off
    logic [TIMER_W-1:0]     chain_timeout;      // cycles x 16; 0 = timeout off
    logic [3:0]             batch_size;         // records per batch, 1..8; 0 and 1 = off
    logic [TIMER_W-1:0]     batch_timeout;      // cycles
    logic [BURST_LOG_W-1:0] max_rd_burst_log2;  // read burst limit 2**n beats (clamped)
    logic [BURST_LOG_W-1:0] max_wr_burst_log2;  // write burst limit 2**n beats (clamped)
  } glb_cfg_t;

  // Doorbell: the cumulative producer index written by software, in the core domain.
  typedef struct packed {
    logic [CH_W-1:0]   chan;
    logic [PIDX_W-1:0] prod_idx;
  } doorbell_t;

  // Channel control requests from the register bank to the channel controller.
  typedef struct packed {
    logic run;        // level: CTRL.RUN
    logic run_set;    // pulse: a write of CTRL with RUN = 1 (start or resume)
    logic drain_set;  // pulse: CTRL.DRAIN written 1
    logic abort_set;  // pulse: CTRL.ABORT written 1
  } chan_req_t;

  // Per-channel commands from the channel controller to every unit.
  typedef struct packed {
    logic accept;      // new descriptors may be accepted (RUNNING)
    logic halt;        // HALTING or ERROR: finish accepted work, close an open packet
    logic drain;       // DRAINING or ABORTING: discard, no records
    logic ring_reset;  // pulse at the end of an abort: reset the channel's ring state
  } chan_cmd_t;

  // Error event (first failing descriptor log, error-halt).
  typedef struct packed {
    logic [CH_W-1:0]  chan;
    err_e             code;
    logic [IDX_W-1:0] index;
  } err_event_t;

  // ---------------------------------------------------------------- fetcher to sequencer
  // One decoded descriptor. err carries the early code of the checks that need no bus
  // access (zero length, range, format, chain timeout or length); ERR_OK otherwise.
  typedef struct packed {
    logic [CH_W-1:0]    chan;
    logic [IDX_W-1:0]   index;         // ring index
    logic               phase;         // lap parity, echoed in the completion record
    logic               sop;
    logic               eop;
    logic               irq;
    logic               src_keyhole;
    logic               dst_keyhole;
    logic [31:0]        x_len;
    logic [15:0]        y_count;
    logic [15:0]        z_count;
    logic [31:0]        user_tag;
    logic [ADDR_W-1:0]  src_addr;
    logic [31:0]        src_y_stride;  // signed
    logic [31:0]        src_z_stride;  // signed
    logic [ADDR_W-1:0]  dst_addr;
    logic [31:0]        dst_y_stride;  // signed
    logic [31:0]        dst_z_stride;  // signed
    logic [BYTES_W-1:0] bytes;         // x_len * y_count * z_count
    logic               fill;          // OPCODE is FILL (0 for a move descriptor)
    logic [1:0]         fill_mode;     // FILL_MODE (0 for a move descriptor)
    logic [63:0]        fill_pattern;  // FILL_PATTERN (0 for a move descriptor)
    logic               crc_en;        // CRC_EN: CRC32C of the moved bytes into the record
    logic               crc_cmp;       // CRC_CMP with CRC_EN (0 without CRC_EN)
    logic [31:0]        crc_expect;    // CRC_EXPECT (0 without crc_cmp)
    err_e               err;
  } desc_t;

  // ---------------------------------------------------------------- fill path
  // Sequencer to the fill generators: one accepted fill descriptor without an early code.
  typedef struct packed {
    logic [CH_W-1:0]    chan;
    logic [1:0]         mode;     // FILL_MODE: FILL_CONST, FILL_PAT64 or FILL_INCR
    logic [63:0]        pattern;  // FILL_PATTERN
    logic [BYTES_W-1:0] bytes;    // X_LEN x Y_COUNT x Z_COUNT, at least 1
  } fill_cmd_t;

  // Copy lane served by a fill generator and merge (parameter LANE).
  localparam int FILL_LANE_BULK = 0;  // MM2MM channels with lat_class 0
  localparam int FILL_LANE_LAT = 1;  // MM2MM channels with lat_class 1
  localparam int FILL_LANE_ALL = 2;  // every MM2MM channel (a design with one copy lane)

  // ---------------------------------------------------------------- scheduler
  typedef struct packed {
    logic            valid;
    logic [CH_W-1:0] chan;
  } grant_t;

  // Read-scheduler grant to the sequencer: the binary channel and a one-hot copy of it,
  // registered side by side (chan_1h is zero without a grant), so that stage 1 selects the
  // granted channel's context with an AND-OR instead of a decoder and a 16:1 multiplexer.
  typedef struct packed {
    logic              valid;
    logic [CH_W-1:0]   chan;
    logic [NUM_CH-1:0] chan_1h;  // one-hot of chan while valid, zero otherwise
  } seq_grant_t;

  // ---------------------------------------------------------------- rate regulators
  // Token buckets (specification: scheduler, rate regulators). Amounts are in units of
  // 2**-RATE_FRAC byte; RATE is bytes per cycle in that format; depths are whole bytes.
  localparam int RATE_W = 32;
  localparam int RATE_FRAC = 20;
  localparam int RATE_DEPTH_W = 20;

  // Regulator configuration of one channel, registered in the register bank.
  typedef struct packed {
    logic                    en;    // RATE_CTRL.EN copy (loaded while stopped)
    logic                    fill;  // hold the bucket full: en 0 or stopped
    logic [RATE_W-1:0]       rate;  // RATE, live
    logic [RATE_DEPTH_W-1:0] thr;   // depth copy minus BURST_BYTES
  } rate_cfg_t;

  // Write engine pop stage to the regulators (not registered).
  typedef struct packed {
    logic                pop;    // the AW grant register holds a grant (pop stage)
    logic [CH_W-1:0]     chan;   // its channel
    logic                data;   // the popped slot is a data slot that goes to AW
    logic [BBYTES_W-1:0] bytes;  // its bytes
    logic [NUM_CH-1:0]   want;   // complete data head slot, not in the grant register
  } wrate_ev_t;

  // Regulator pays and held cycles to the register bank counters (registered).
  typedef struct packed {
    logic                       rd_valid;
    logic [CH_W-1:0]            rd_chan;
    logic [BBYTES_W-1:0]        rd_bytes;
    logic                       wr_valid;
    logic [CH_W-1:0]            wr_chan;
    logic [BBYTES_W-1:0]        wr_bytes;
    logic [1:0]                 fl_valid;  // fill pays, one per fill generator
    logic [1:0][CH_W-1:0]       fl_chan;
    logic [1:0][RATE_DEPTH_W:0] fl_bytes;  // a fill's bytes, at most 2**21 - 1
    logic [NUM_CH-1:0]          held;      // a cycle held by the channel's regulator
  } rate_ev_t;

  // Landing-slot status for the scheduler, registered in the landing buffer: the free
  // slots of each pool (specification: landing-slot pools).
  typedef struct packed {
    logic [SLOT_W:0] free_bulk;  // egress pool: bulk egress bursts, latency overflow
    logic [SLOT_W:0] free_lat;   // latency reserve: latency-class bursts of either consumer
    logic [SLOT_W:0] free_copy;  // copy pool: bulk copy bursts, latency copy overflow
    logic [SLOT_W:0] free_lend;  // copy-pool slots an egress burst may still borrow
  } slot_status_t;

  // ---------------------------------------------------------------- read side
  // One read burst from the sequencer. bytes = 0 is a null burst: no AR, a slot entry that
  // is ready at once and only carries the packet end of an early-error EOP descriptor.
  typedef struct packed {
    logic [CH_W-1:0]     chan;
    logic [ADDR_W-1:0]   addr;       // address of the first byte
    logic [BBYTES_W-1:0] bytes;      // bytes of the burst, 0..BURST_BYTES
    logic                fixed;      // keyhole: FIXED at the word address, lane-0 packing
    logic                lat;        // latency class
    logic                copy;       // MM2MM: read by the copy consumer
    logic                pkt_first;  // first burst of a packet (SOP descriptor)
    logic                pkt_last;   // last burst of a packet (EOP descriptor)
    logic                desc_last;  // last burst of its descriptor
    axi_attr_t           attr;
  } rd_cmd_t;

  // Landing-slot metadata, written at issue; err and err_beat are filled as the beats land.
  typedef struct packed {
    logic [CH_W-1:0]     chan;
    logic [LANE_W-1:0]   first_lane;  // lane of the first byte (0 for FIXED)
    logic [BBYTES_W-1:0] bytes;
    logic                fixed;
    logic                lat;
    logic                copy;        // read by the copy consumer (copy order)
    logic                pkt_first;
    logic                pkt_last;
    logic                desc_last;
    err_e                err;         // first failing response of the burst
    logic [BEAT_W-1:0]   err_beat;    // with err /= ERR_OK: index of that beat in the burst
  } slot_meta_t;

  // Head slot of one channel's in-order list, as a consumer sees it.
  typedef struct packed {
    logic               present;  // the list holds at least one slot
    logic               ready;    // the head slot's last beat is in the array
    logic [SLOT_W-1:0]  slot;
    slot_meta_t         meta;
    logic [LBANK_W-1:0] rot;      // bank of the slot's beat 0 (bank rotation)
    logic [BEAT_W:0]    wbeats;   // leading beats in the array; 0 for a bulk copy slot
  } slot_head_t;

  // Consumer read of one landing-buffer beat; data returns LBUF_RD_LAT cycles later.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [BEAT_W-1:0] beat;
  } lbuf_rd_t;

  localparam int LBUF_RD_LAT = 2;

  // One R beat passed from the read engine to the landing buffer.
  typedef struct packed {
    logic [CH_W-1:0]   chan;  // from RID
    logic [DATA_W-1:0] data;
    logic [1:0]        resp;
    logic              last;
  } land_t;

  // Packet order entry of a consumer (egress bulk, egress latency class, copy).
  typedef struct packed {
    logic            valid;
    logic [CH_W-1:0] chan;
  } pkt_head_t;

  // ---------------------------------------------------------------- packed stream
  // Lane-0 packed beat between the packers and the egress port or the write side.
  typedef struct packed {
    logic [DATA_W-1:0]              data;
    logic [CNT_W-1:0]               count;        // valid bytes in lanes 0..count-1
    logic                           last;         // end of packet (TLAST)
    logic [CH_W-1:0]                chan;
    logic [DEND_W-1:0]              desc_ends;    // descriptors of chan that end here
    logic [PREFETCH-1:0][ERR_W-1:0] desc_errs;    // their codes, oldest in index 0
    logic [PREFETCH-1:0][CNT_W-1:0] desc_end_at;  // their ends: bytes of the beat up to and
                                                  // including each one's last byte
                                                  // (1..count, increasing), 0 past desc_ends
    logic                           first;        // lane 0 is the first byte of a descriptor
    err_e                           err;          // read code of the descriptor of the
                                                  // beat's last byte, up to that byte
    logic [LANE_W-1:0]              err_lane;     // with err /= ERR_OK: first lane whose
                                                  // byte carries err (its descriptor's
                                                  // bytes from the failing read beat on)
  } pkt_beat_t;

  // ---------------------------------------------------------------- write side
  // One write burst plan of the write-side address generator: a destination range inside
  // one row that crosses no 4 KB boundary and fits the write burst limit. Plans of a
  // channel leave in destination-walk order; tag is the descriptor's tag (it flips at each
  // descriptor the channel's write context loads), so a cut names one descriptor.
  typedef struct packed {
    logic [CH_W-1:0]     chan;
    logic [ADDR_W-1:0]   addr;       // first byte; the word address for a keyhole
    logic [BBYTES_W-1:0] bytes;      // 1..BURST_BYTES
    logic                fixed;      // keyhole destination: FIXED, bytes from lane 0
    logic                desc_last;  // last plan of its descriptor
    logic                tag;        // descriptor tag
    axi_attr_t           attr;
  } wr_cmd_t;

  // One source beat of a write aligner, lane-0 packed: from the ingress port (count =
  // leading TKEEP ones, 0..DATA_BYTES; keep_err: TKEEP was not packed; src_err ERR_OK) or
  // from the copy packer (last = the descriptor's last byte; src_err = read code of the
  // descriptor up to the beat's last byte, carried by lanes src_err_lane..count-1;
  // keep_err 0). keep_err marks every byte of the beat.
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [CNT_W-1:0]  count;         // valid bytes in lanes 0..count-1
    logic              last;          // TLAST, or the copy descriptor's end
    logic [CH_W-1:0]   chan;          // TDEST, below NUM_CH, or the copy channel
    logic              keep_err;      // holes in TKEEP, or a beat before TLAST not full
    err_e              src_err;       // read code carried by a copy beat
    logic [LANE_W-1:0] src_err_lane;  // with src_err /= ERR_OK: its first lane (else 0)
  } in_beat_t;

  // Write-buffer slot metadata, given by a writer when the slot is complete. bytes = 0 is
  // a null slot: no data, no AW; it only carries the end of a descriptor. drop: the slot
  // of a draining channel, freed without AW and without a response.
  typedef struct packed {
    logic [CH_W-1:0]     chan;
    logic [ADDR_W-1:0]   addr;        // first byte (word address when fixed)
    logic [BBYTES_W-1:0] bytes;       // bytes written from the first byte on
    logic                fixed;
    logic                drop;
    logic                desc_end;    // the slot ends its descriptor
    logic                desc_eop;    // with desc_end: the descriptor ended a packet
    logic [BYTES_W-1:0]  desc_bytes;  // with desc_end: bytes of the whole descriptor
    err_e                pre_err;     // code known before the write (ERR_STREAM_FORMAT)
  } wslot_meta_t;

  // A writer's beat write into its write-buffer slot.
  typedef struct packed {
    logic [WSLOT_W-1:0] slot;
    logic [BEAT_W-1:0]  beat;
    logic [DATA_W-1:0]  data;
  } wbuf_wr_t;

  // A writer's slot completion.
  typedef struct packed {
    logic [WSLOT_W-1:0] slot;
    wslot_meta_t        meta;
  } wslot_done_t;

  // ---------------------------------------------------------------- completions
  // Transfer entry, written at acceptance. early_err /= ERR_OK takes no response.
  typedef struct packed {
    logic [CH_W-1:0]    chan;
    logic [IDX_W-1:0]   index;
    logic               phase;
    logic [31:0]        user_tag;
    logic [BYTES_W-1:0] bytes;
    logic               eop;
    logic               irq;
    logic               crc_en;      // CRC_EN (a descriptor with an early code pushes no CRC)
    logic               crc_cmp;     // CRC_CMP with CRC_EN
    logic [31:0]        crc_expect;  // CRC_EXPECT
    err_e               early_err;
  } cpl_xfer_t;

  // Egress response: the sink accepted the beat in which count descriptors of chan ended.
  typedef struct packed {
    logic [CH_W-1:0]                chan;
    logic [DEND_W-1:0]              count;
    logic [PREFETCH-1:0][ERR_W-1:0] errs;
  } egr_rsp_t;

  // Write-side response: the last B of one descriptor (S2MM and MM2MM).
  typedef struct packed {
    logic [CH_W-1:0]    chan;
    logic [BYTES_W-1:0] bytes;
    logic               eop;
    err_e               err;
  } wr_rsp_t;

  // Record event for the register bank counters.
  typedef struct packed {
    logic [CH_W-1:0]    chan;
    logic [BYTES_W-1:0] bytes;
  } cpl_event_t;

  // ---------------------------------------------------------------- SEC-DED ECC
  // Protected memories: index of each memory's counters, error address and injection
  // control in the ECC registers (doc/registers.rst, "ECC registers").
  localparam int ECC_MEMS = 10;
  localparam int ECC_M_LBUF = 0;  // landing-buffer banks
  localparam int ECC_M_WBUF_IN = 1;  // write buffer, ingress share
  localparam int ECC_M_WBUF_CP = 2;  // write buffer, copy share (bulk and latency parts)
  localparam int ECC_M_DESC = 3;  // descriptor prefetch store
  localparam int ECC_M_CPL_XFER = 4;  // completion transfer queues
  localparam int ECC_M_CPL_RESP = 5;  // completion response queues
  localparam int ECC_M_RD = 6;  // read-engine queues and tables
  localparam int ECC_M_WR = 7;  // write-engine queues and the B-tracking table
  localparam int ECC_M_INGR = 8;  // ingress data stage
  localparam int ECC_M_EGR = 9;  // egress data stage
  localparam int ECC_BIT_W = 10;  // bit index in a stored word (data bits, then check bits)
  localparam int ECC_ADDR_W = 16;  // word address of an error (with the instance, unit page)
  localparam int ECC_CNT_W = 4;  // errors of one memory in one cycle

  // Injection control of one memory, from the register bank. arm: inject at the next write
  // of the memory (one write of one instance), or at every write while armed with every;
  // the stored word of that write has bit bit0 inverted, and bit bit1 too with dbl.
  typedef struct packed {
    logic                 arm;
    logic                 every;
    logic                 dbl;
    logic [ECC_BIT_W-1:0] bit1;
    logic [ECC_BIT_W-1:0] bit0;
  } ecc_inj_t;

  // Events of one memory in one cycle, to the register bank and the channel control.
  typedef struct packed {
    logic [ECC_CNT_W-1:0]  ce_cnt;     // reads with a corrected single-bit error
    logic [ECC_CNT_W-1:0]  ue_cnt;     // reads with an uncorrectable (double-bit) error
    logic [ECC_ADDR_W-1:0] addr;       // with ce_cnt or ue_cnt: one erroneous word's address
    logic                  addr_ue;    // that word's error was uncorrectable
    logic                  inj_done;   // a one-shot injection took place at a write
    logic                  halt;       // a poisoned control entry of channel halt_chan
    logic [CH_W-1:0]       halt_chan;
    logic                  fatal;      // a poisoned control entry of no known channel
  } ecc_evt_t;

  // ---------------------------------------------------------------- inline CRC32C
  localparam int CRC_W = 32;

  // One lane-0 packed beat into a CRC32C engine (ut_crc32c): bytes 0..count-1 of chan,
  // cut at the end positions of the descriptors that end in it (set bits of ends contiguous
  // from bit 0, end_at increasing, 1..count); first: lane 0 starts a descriptor.
  typedef struct packed {
    logic [DATA_W-1:0]              data;
    logic [CNT_W-1:0]               count;   // 1..DATA_BYTES
    logic [CH_W-1:0]                chan;
    logic                           first;
    logic [PREFETCH-1:0]            ends;
    logic [PREFETCH-1:0][CNT_W-1:0] end_at;
  } crc_beat_t;

  // One CRC32C result of a descriptor with CRC_EN, from a CRC engine to the completion
  // writer, in descriptor order per channel (final XOR applied).
  typedef struct packed {
    logic [CH_W-1:0]  chan;
    logic [CRC_W-1:0] crc;
  } crc_res_t;

endpackage
