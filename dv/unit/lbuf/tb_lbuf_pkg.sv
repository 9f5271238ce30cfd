// tb_lbuf_pkg: reference functions and shared scoreboard state of the unit bench of the
// read engine and the landing buffer (tb_lbuf).
// The memory pattern gives every byte address its own value, computed from all address
// bits; a keyhole (FIFO window) returns a different word on every beat. Expected values are
// computed here from the burst commands the bench issues and from the responses its memory
// model returns, never from the design. Every burst command gets a serial number; its
// record lives in a ring of records indexed by the serial. No logic.
package tb_lbuf_pkg;
  import ut_cfg_pkg::*;
  import ut_pkg::*;

  localparam int CMD_RING = 4096;  // records kept; far above the bursts alive at once
  localparam int MAX_PRINT = 10;  // error lines printed

  // One burst command and what the bench has seen of it.
  typedef struct {
    rd_cmd_t     cmd;
    bit          null_burst;
    int unsigned ar_seq;      // number of this burst among the channel's ARs
    int unsigned beats;       // AR beats (0 for a null burst)
    logic [63:0] word_addr;   // address of the first data word
    int          slot;        // landing slot given at allocation (-1 before)
    longint      alloc_cyc;   // cycle of the allocation
    int unsigned r_beats;     // R beats seen
    bit          r_err_seen;  // a failing beat was seen
    err_e        r_err;       // code of the first failing beat
    longint      r_done_cyc;  // cycle of the last R handshake (-1 before)
    int unsigned land_beats;  // beats passed to the landing buffer
    longint      land_cyc;    // cycle the last beat was passed (-1 before)
    bit          cancelled;   // cancelled by a drain before its AR: no AR, no beats
  } cmd_rec_t;

  // A packet order entry of the bench's model. An entry of a channel that drains is dead:
  // the buffer hides it at the head and removes it itself (landing buffer page, Packet
  // order).
  typedef struct {
    int unsigned chan;
    longint      push_cyc;
    bit          dead;
  } pkt_rec_t;

  // ---------------------------------------------------------------- shared state
  longint cyc;  // rising edges since the start
  int unsigned err_count;
  string first_err;
  cmd_rec_t cmds[CMD_RING];
  int unsigned slot_q[NUM_CH][$];  // serials in each channel's list order
  int unsigned ar_q[NUM_CH][$];  // serials waiting for their AR
  int unsigned r_q[NUM_CH][$];  // serials waiting for R beats
  int unsigned land_q[NUM_CH][$];  // serials waiting for landing beats
  pkt_rec_t pkt_bulk_q[$];
  pkt_rec_t pkt_lat_q[$];
  bit pkt_open[NUM_CH];  // pkt_first issued, pkt_last not yet
  int held[NUM_CH];  // slots held, by the bench's count
  int held_lat;  // slots held by latency-class bursts
  int slot_owner[LBUF_SLOTS];  // serial holding the slot, -1 when free
  bit slot_drained[LBUF_SLOTS];  // held by a drained burst, freed by the buffer
  longint last_event_cyc;  // last allocation, pop or packet pop
  bit chan_drain[NUM_CH];  // drain command, as driven
  int unsigned n_issued;  // burst commands issued
  int unsigned n_slots_read;  // slots consumed with all beats checked
  int unsigned n_beats_read;
  int unsigned n_err_slots;  // consumed slots with a failing code
  int unsigned n_null;
  int unsigned n_fixed;
  int unsigned n_drains;
  int unsigned n_ignored_pops;  // pops sent for draining channels
  int unsigned n_dead_pops;  // dead packet entries removed by the buffer
  int unsigned n_head_res;  // bulk bursts issued on the head reserve
  int unsigned n_lat_res;  // latency-class bursts issued on the reserve
  int unsigned n_multi_err;  // failing beats after a first of another code
  int unsigned n_cancel;  // commands cancelled by a drain (bench's expectation)
  int unsigned cancel_exp[NUM_CH];  // cancels expected in the channel's current drain
  int unsigned cancel_seen[NUM_CH];  // cancels the read engine reported in it

  // ---------------------------------------------------------------- reporting
  function automatic void fail(input string msg);
    if (err_count == 0) first_err = $sformatf("cycle %0d: %s", cyc, msg);
    if (err_count < MAX_PRINT) $display("ERROR: cycle %0d: %s", cyc, msg);
    err_count++;
  endfunction

  // ---------------------------------------------------------------- memory pattern
  function automatic logic [7:0] mem_byte(input logic [63:0] a);
    logic [63:0] x;
    x = a ^ 64'h5851_F42D_4C95_7F2D;
    x = x * 64'h9E37_79B9_7F4A_7C15;
    x = x ^ (x >> 31);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    return x[63:56] ^ x[7:0];
  endfunction

  // Data word at a word address of ordinary memory.
  function automatic logic [DATA_W-1:0] mem_word(input logic [63:0] word_addr);
    logic [DATA_W-1:0] w;
    for (int i = 0; i < DATA_BYTES; i++) w[8*i+:8] = mem_byte(word_addr + 64'(i));
    return w;
  endfunction

  // Word of beat 'beat' of the ar_seq-th burst of channel 'chan' read from a keyhole.
  function automatic logic [DATA_W-1:0] fifo_word(
      input logic [63:0] word_addr, input int unsigned chan, input int unsigned ar_seq,
      input int unsigned beat);
    logic [DATA_W-1:0] w;
    logic [      63:0] k;
    k = {8'hA5, 8'(chan), 24'(ar_seq), 8'(beat), 16'h0};
    for (int i = 0; i < DATA_BYTES; i++) begin
      w[8*i+:8] = mem_byte(word_addr + 64'(i)) ^ mem_byte(k + 64'(i));
    end
    return w;
  endfunction

  // Error code of a failing read response (specification: error codes).
  function automatic err_e resp_code(input logic [1:0] resp);
    case (resp)
      AXI_RESP_DECERR:                  return ERR_RD_DECODE;
      AXI_RESP_SLVERR, AXI_RESP_EXOKAY: return ERR_RD_SLAVE;
      default:                          return ERR_OK;
    endcase
  endfunction

  // Lanes of beat 'beat' that carry bytes of a burst.
  function automatic logic [DATA_BYTES-1:0] beat_lanes(
      input int unsigned first_lane, input int unsigned bytes, input int unsigned beat);
    logic        [DATA_BYTES-1:0] m;
    int unsigned                  pos;
    for (int j = 0; j < DATA_BYTES; j++) begin
      pos  = beat * DATA_BYTES + j;
      m[j] = (pos >= first_lane) && (pos < first_lane + bytes);
    end
    return m;
  endfunction

  function automatic int unsigned ring(input int unsigned serial);
    return serial % CMD_RING;
  endfunction

  function automatic int count_chan(input pkt_rec_t q[$], input int unsigned chan);
    int n;
    n = 0;
    foreach (q[i]) if (q[i].chan == chan) n++;
    return n;
  endfunction

endpackage
