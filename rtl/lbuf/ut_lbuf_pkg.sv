// ut_lbuf_pkg: sizes, types and address functions shared by the landing-buffer modules.
// Beat b of slot s lies in bank (b + rot(s)) mod LBUF_BANKS at word
// s * (BURST_BEATS / LBUF_BANKS) + b / LBUF_BANKS of that bank, where rot(s) is the
// slot's bank rotation (landing buffer page, Bank access and write queues). No logic.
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

  // ---------------------------------------------------------------- write queues
  // Pending R writes (bank busy with a consumer read, or older writes queued) never
  // exceed WQ_BOUND in one bank nor in all banks together (proof in the landing buffer page).
  // The shared data pool has one entry more, as an entry freed in a cycle is reused
  // from the next cycle on.
  localparam int WQ_BOUND = NUM_CH;
  localparam int POOL_N = WQ_BOUND + 1;
  localparam int POOL_W = $clog2(POOL_N);
  localparam int POOL_CNT_W = $clog2(POOL_N + 1);

  // ---------------------------------------------------------------- packet order
  // Every entry but the head of an order holds at least its first slot, so an order
  // never holds more than LBUF_SLOTS + 1 entries.
  localparam int PKT_DEPTH = LBUF_SLOTS + 1;
  localparam int PKT_CNT_W = $clog2(PKT_DEPTH + 1);
  localparam int ORDER_BULK = 0;
  localparam int ORDER_LAT = 1;
  localparam int ORDERS = 2;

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
