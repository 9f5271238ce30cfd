// tb_lbuf_axi_slave: AXI4 read subordinate of the lbuf unit bench (memory model).
// ARREADY is random (arready_pct percent of the cycles, with stall windows of up to 200 cycles when
// ar_stall is set); ar_hold holds it low. Each accepted burst waits a random latency (lat_min to
// lat_max cycles) in its ID's queue; bursts of one ID return in order, different IDs return out of
// order, beat by beat interleaved when interleave is set, with random gaps (rgap_pct percent). INCR
// beats carry the memory pattern at the beat's word address, FIXED beats the keyhole word of
// tb_lbuf_pkg::fifo_word. Each beat fails with probability err_pm per mille, with SLVERR, DECERR or
// EXOKAY; in one burst of 32 every beat fails with probability one half, so that bursts with
// several failing beats of different codes occur. RVALID and the payload hold until RREADY. Inputs
// are sampled on the rising edge, outputs change on the falling edge.
module tb_lbuf_axi_slave
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import tb_lbuf_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    // knobs
    input  int unsigned arready_pct,
    input  bit          ar_stall,
    input  bit          ar_hold,
    input  int unsigned lat_min,
    input  int unsigned lat_max,
    input  int unsigned rgap_pct,
    input  bit          interleave,
    input  int unsigned err_pm,
    // read address channel
    input  logic        ar_valid,
    output logic        ar_ready,
    input  axi_ax_t     ar,
    // read data channel
    output logic        r_valid,
    input  logic        r_ready,
    output axi_r_t      r
);

  localparam int NUM_ID = 1 << AXI_ID_W;

  typedef struct {
    logic [63:0] word_addr;
    int unsigned len;
    bit          fixed;
    int unsigned ar_seq;
    longint      due_cyc;
    bit          err_heavy;  // half of the beats fail
  } burst_t;

  burst_t      q          [NUM_ID] [$];
  int unsigned ar_count   [NUM_ID];
  int unsigned beat_no    [NUM_ID];
  int          cur_id;
  int unsigned stall_left;
  bit          r_taken;

  // ---------------------------------------------------------------- rising edge: handshakes
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_ID; i++) begin
        q[i].delete();
        ar_count[i] = 0;
        beat_no[i]  = 0;
      end
    end else begin
      if (ar_valid && ar_ready) begin
        burst_t      b;
        int unsigned lat;
        lat         = lat_min + ((lat_max > lat_min) ? $urandom_range(lat_max - lat_min) : 0);
        b.word_addr = 64'(ar.addr) & ~64'(DATA_BYTES - 1);
        b.len       = int'(ar.len);
        b.fixed     = (ar.burst == AXI_BURST_FIXED);
        b.ar_seq    = ar_count[ar.id];
        b.due_cyc   = cyc + longint'(lat);
        b.err_heavy = ($urandom_range(31) == 0);
        ar_count[ar.id]++;
        q[ar.id].push_back(b);
      end
      r_taken = r_valid && r_ready;
    end
  end

  // ---------------------------------------------------------------- falling edge: outputs
  function automatic logic [1:0] pick_resp(input bit heavy);
    if ($urandom_range(999) >= (heavy ? 500 : err_pm)) return AXI_RESP_OKAY;
    case ($urandom_range(
        2
    ))
      0:       return AXI_RESP_SLVERR;
      1:       return AXI_RESP_DECERR;
      default: return AXI_RESP_EXOKAY;
    endcase
  endfunction

  function automatic int pick_id();
    int cand[$];
    for (int i = 0; i < NUM_ID; i++) begin
      if (q[i].size() > 0 && q[i][0].due_cyc <= cyc) cand.push_back(i);
    end
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      ar_ready   = 1'b0;
      r_valid    = 1'b0;
      r          = '0;
      cur_id     = -1;
      stall_left = 0;
      r_taken    = 1'b0;
    end else begin
      // AR acceptance
      if (ar_hold) begin
        ar_ready = 1'b0;
      end else if (stall_left > 0) begin
        stall_left--;
        ar_ready = 1'b0;
      end else if (ar_stall && $urandom_range(999) < 2) begin
        stall_left = $urandom_range(200, 20);
        ar_ready   = 1'b0;
      end else begin
        ar_ready = ($urandom_range(99) < arready_pct);
      end
      // R beat: a beat offered and not taken is held unchanged
      if (r_valid && !r_taken) begin
        // hold
      end else begin
        int     id;
        burst_t b;
        if (r_valid && r_taken) begin
          id = int'(r.id);
          beat_no[id]++;
          if (r.last) begin
            void'(q[id].pop_front());
            beat_no[id] = 0;
            cur_id      = -1;
          end
        end
        r_valid = 1'b0;
        if ($urandom_range(99) >= rgap_pct) begin
          id = (interleave || cur_id < 0) ? pick_id() : cur_id;
          if (id >= 0) begin
            b       = q[id][0];
            cur_id  = id;
            r_valid = 1'b1;
            r.id    = AXI_ID_W'(id);
            r.resp  = pick_resp(b.err_heavy);
            r.last  = (beat_no[id] == b.len);
            if (b.fixed) begin
              r.data = fifo_word(b.word_addr, id, b.ar_seq, beat_no[id]);
            end else begin
              r.data = mem_word(b.word_addr + 64'(beat_no[id] * DATA_BYTES));
            end
          end
        end
      end
      r_taken = 1'b0;
    end
  end

endmodule
