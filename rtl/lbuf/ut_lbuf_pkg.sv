// ut_lbuf_pkg: sizes, types and address functions shared by the landing-buffer modules.
// Beat b of slot s lies in bank (b + rot(s)) mod LBUF_BANKS at word
// s * (BURST_BEATS / LBUF_BANKS) + b / LBUF_BANKS of that bank, where rot(s) is the
// slot's bank rotation (landing buffer page, array organization). Consumers, write-queue
// bounds, packet orders and landing-slot pools. No logic.
package ut_lbuf_pkg;
  import ut_cfg_pkg::*;
  import ut_pkg::*;

  // ---------------------------------------------------------------- array geometry
  localparam int BANK_W = $clog2(LBUF_BANKS);  // bank index
  localparam int BANK_WORDS = LBUF_WORDS / LBUF_BANKS;  // words of one bank
  localparam int WORD_W = $clog2(BANK_WORDS);  // word address in a bank
  localparam int ROW_W = BEAT_W - BANK_W;  // log2 of words per slot per bank
  localparam int NBEATS_W = $clog2(BURST_BEATS + 1);  // beats of a slot, 0..BURST_BEATS
  localparam int SPAN_W = BBYTES_W;  // first_lane + bytes - 1

  // ---------------------------------------------------------------- consumers
  // The egress packer, the bulk copy lane and the latency copy lane. The egress packer reads
  // in the egress phase (the phase counter), the two copy lanes share the copy phase (the
  // counter plus LBUF_BANKS / 2), the latency lane first: the bank array has one read port
  // per phase (RD_PORTS), the copy port serving one lane per cycle.
  localparam int CONS = 3;
  localparam int CONS_EG = 0;
  localparam int CONS_CP = 1;
  localparam int CONS_CL = 2;
  localparam int RD_PORTS = 2;
  localparam int PORT_EG = 0;
  localparam int PORT_CP = 1;

  // ---------------------------------------------------------------- write queues
  // Each bank is read in at most every other cycle, and each channel's landing beats visit
  // the banks in rotation, so the R writes pending in one bank never exceed WQ_BOUND, and
  // those of all banks never exceed POOL_BOUND (proof in the landing buffer page). The
  // shared data pool has one entry more, as an entry freed in a cycle is reused from the
  // next cycle on.
  localparam int WQ_BOUND = (NUM_CH + 1) / 2;
  localparam int POOL_BOUND = 2 * WQ_BOUND;
  localparam int POOL_N = POOL_BOUND + 1;
  localparam int POOL_W = $clog2(POOL_N);
  localparam int POOL_CNT_W = $clog2(POOL_N + 1);
  localparam int WQ_LVL_W = $clog2(WQ_BOUND + 1);

  // ---------------------------------------------------------------- packet orders
  // Every entry but the head of an order holds at least its first slot, so an order
  // never holds more than LBUF_SLOTS + 1 entries.
  localparam int PKT_DEPTH = LBUF_SLOTS + 1;
  localparam int PKT_CNT_W = $clog2(PKT_DEPTH + 1);
  localparam int ORDER_BULK = 0;  // egress, bulk
  localparam int ORDER_LAT = 1;  // egress, latency class
  localparam int ORDER_CP = 2;  // copy descriptors, bulk
  localparam int ORDER_CP_LAT = 3;  // copy descriptors, latency class
  localparam int ORDERS = 4;

  // ---------------------------------------------------------------- landing-slot pools
  // The charge of a slot, set at allocation and kept with the slot until it is freed: its
  // pool, and for a copy-pool slot taken by an egress burst, that it is lent.
  typedef enum logic [1:0] {
    POOL_LAT  = 2'd0,  // latency reserve (LAT_SLOTS)
    POOL_EG   = 2'd1,  // egress pool (LBUF_EG_SLOTS)
    POOL_CP   = 2'd2,  // copy pool (LBUF_CP_SLOTS), a copy burst
    POOL_LENT = 2'd3   // copy pool, lent to an egress burst
  } pool_e;
  localparam int CHARGES = 4;  // the three pools and the lent copy-pool slots
  // Copy-pool slots that egress bursts may borrow while no channel is MM2MM: the copy
  // pool's head reserve and one slot more stay free for a channel that becomes MM2MM
  // (chiplet-io 8 of 10, link-bringup 2 of 4; checked at elaboration in ut_lbuf_pool).
  localparam int LBUF_LEND_SLOTS = LBUF_CP_SLOTS - (HEAD_RESERVE + 1);

  // ---------------------------------------------------------------- slot table
  localparam int FREE_CNT_W = SLOT_W + 1;  // free slots, 0..LBUF_SLOTS

  // Static slot metadata written at allocation (the code is kept apart: it changes as
  // the beats land).
  typedef struct packed {
    logic [CH_W-1:0]     chan;
    logic [LANE_W-1:0]   first_lane;
    logic [BBYTES_W-1:0] bytes;
    logic                fixed;
    logic                lat;
    logic                copy;
    logic                pkt_first;
    logic                pkt_last;
    logic                desc_last;
  } slot_info_t;

  // Beats of a burst: ceil((first_lane + bytes) / DATA_BYTES), 0 for a null burst.
  function automatic logic [NBEATS_W-1:0] slot_beats(logic [LANE_W-1:0] first_lane,
                                                     logic [BBYTES_W-1:0] bytes);
    logic [SPAN_W-1:0] span_m1;
    span_m1 = SPAN_W'(first_lane) + SPAN_W'(bytes) - SPAN_W'(1);
    if (bytes == '0) return '0;
    return NBEATS_W'(span_m1 >> LANE_W) + NBEATS_W'(1);
  endfunction

  // Word of beat b of slot s within its bank.
  function automatic logic [WORD_W-1:0] slot_word(logic [SLOT_W-1:0] slot, logic [BEAT_W-1:0] beat);
    logic [SLOT_W+BEAT_W-1:0] linear;
    linear = {slot, beat};
    return WORD_W'(linear >> BANK_W);
  endfunction

  // Beat of a slot held in a bank word, given the bank less the slot's rotation: the row of
  // the beat in the slot (the word's low ROW_W bits) above that bank offset.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [BEAT_W-1:0] word_beat(logic [WORD_W-1:0] word,
                                                  logic [BANK_W-1:0] bank_off);
    logic [WORD_W+BANK_W-1:0] linear;
    linear = {word, bank_off};
    return BEAT_W'(linear);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Slot of a bank word.
  function automatic logic [SLOT_W-1:0] word_slot(logic [WORD_W-1:0] word);
    return SLOT_W'(word >> ROW_W);
  endfunction

  // First failing response code of a read beat.
  function automatic err_e resp_err(logic [1:0] resp);
    case (resp)
      AXI_RESP_OKAY:   return ERR_OK;
      AXI_RESP_DECERR: return ERR_RD_DECODE;
      default:         return ERR_RD_SLAVE;  // SLVERR and EXOKAY
    endcase
  endfunction

endpackage
