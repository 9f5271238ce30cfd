// ut_lbuf_free: free list of the landing-buffer slots.
// A FIFO of slot indices in flops, full after reset (slots 0 to LBUF_SLOTS-1). One
// allocation (pop of the head) and up to three frees per cycle (a pop of the egress
// consumer, a pop of the copy consumer and a drain free), written in that order; a freed
// slot is at the earliest allocated in the next cycle. The head and the count come from
// flops; no handshake (allocation and frees are strobes). The caller allocates only when
// the count is not zero (the scheduler counts free slots; asserted in the checker).
module ut_lbuf_free
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_lbuf_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    // allocation
    input  logic                  alloc,
    output logic [    SLOT_W-1:0] head,
    // frees
    input  logic                  free_a_valid,  // egress consumer pop
    input  logic [    SLOT_W-1:0] free_a_slot,
    input  logic                  free_b_valid,  // copy consumer pop
    input  logic [    SLOT_W-1:0] free_b_slot,
    input  logic                  free_c_valid,  // drain free
    input  logic [    SLOT_W-1:0] free_c_slot,
    // status
    output logic [FREE_CNT_W-1:0] count
);

  localparam logic [FREE_CNT_W-1:0] COUNT_FULL = FREE_CNT_W'(LBUF_SLOTS);

  if ((LBUF_SLOTS & (LBUF_SLOTS - 1)) != 0) begin : g_chk_slots
    $fatal(1, "ut_lbuf_free: LBUF_SLOTS must be a power of two (pointers wrap)");
  end

  // ---------------------------------------------------------------- state
  logic [    SLOT_W-1:0]             rd_ptr_q;
  logic [    SLOT_W-1:0]             wr_ptr_q;
  logic [FREE_CNT_W-1:0]             count_q;
  logic [LBUF_SLOTS-1:0][SLOT_W-1:0] entry_q;

  // ---------------------------------------------------------------- write positions
  // Free a goes to the write pointer, b and c to the next positions the frees before
  // them leave (a 2-bit add on the pointer each).
  logic [    SLOT_W-1:0]             pos_a;
  logic [    SLOT_W-1:0]             pos_b;
  logic [    SLOT_W-1:0]             pos_c;
  logic [           1:0]             n_ab;
  logic [           1:0]             n_free;

  always_comb begin
    n_ab   = 2'(free_a_valid) + 2'(free_b_valid);
    n_free = n_ab + 2'(free_c_valid);
    pos_a  = wr_ptr_q;
    pos_b  = wr_ptr_q + SLOT_W'(free_a_valid);
    pos_c  = wr_ptr_q + SLOT_W'(n_ab);
  end

  // ---------------------------------------------------------------- next pointers
  logic [    SLOT_W-1:0] rd_ptr_d;
  logic [    SLOT_W-1:0] wr_ptr_d;
  logic [FREE_CNT_W-1:0] count_d;

  always_comb begin
    rd_ptr_d = alloc ? rd_ptr_q + 1'b1 : rd_ptr_q;
    wr_ptr_d = wr_ptr_q + SLOT_W'(n_free);
    count_d  = count_q + FREE_CNT_W'(n_free) - FREE_CNT_W'(alloc);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= COUNT_FULL;
    end else begin
      rd_ptr_q <= rd_ptr_d;
      wr_ptr_q <= wr_ptr_d;
      count_q  <= count_d;
    end
  end

  // ---------------------------------------------------------------- entries
  // The entries are control state: after reset entry i holds slot i.
  for (genvar e = 0; e < LBUF_SLOTS; e++) begin : g_entry
    logic we_a;
    logic we_b;
    logic we_c;

    assign we_a = free_a_valid && (pos_a == SLOT_W'(e));
    assign we_b = free_b_valid && (pos_b == SLOT_W'(e));
    assign we_c = free_c_valid && (pos_c == SLOT_W'(e));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_q[e] <= SLOT_W'(e);
      end else if (we_a) begin
        entry_q[e] <= free_a_slot;
      end else if (we_b) begin
        entry_q[e] <= free_b_slot;
      end else if (we_c) begin
        entry_q[e] <= free_c_slot;
      end
    end
  end

  assign head  = entry_q[rd_ptr_q];
  assign count = count_q;

endmodule
