// ut_wr_free: free list of the write engine (write-buffer slots of one share, B-tracking
// entries). A FIFO of indices in flops, full after reset (BASE to BASE + N - 1). One
// allocation (pop of the head) and up to two frees per cycle; a freed index is allocated
// at the earliest in the next cycle. head, count and avail come from flops, so they
// include every allocation and free up to the previous cycle. No handshake: allocation
// and frees are strobes; the caller allocates only while avail is high (asserted in the
// checker). N need not be a power of two (the pointers wrap by compare).
module ut_wr_free #(
    parameter  int N       = 8,             // entries
    parameter  int BASE    = 0,             // first index
    parameter  int IDX_W   = 3,             // index width
    localparam int COUNT_W = $clog2(N + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    // allocation
    input  logic               alloc,
    output logic [  IDX_W-1:0] head,          // the index an allocation now takes
    output logic               avail,         // an index can be allocated now
    // frees
    input  logic               free_a_valid,
    input  logic [  IDX_W-1:0] free_a_idx,
    input  logic               free_b_valid,
    input  logic [  IDX_W-1:0] free_b_idx,
    // status
    output logic [COUNT_W-1:0] count
);

  localparam int PTR_W = (N > 1) ? $clog2(N) : 1;
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(N - 1);
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(N);

  if (N < 1) begin : g_chk_n
    $fatal(1, "ut_wr_free: N must be at least 1");
  end
  if (BASE < 0 || BASE + N > (1 << IDX_W)) begin : g_chk_idx
    $fatal(1, "ut_wr_free: the indices do not fit IDX_W");
  end

  function automatic logic [PTR_W-1:0] ptr_next(logic [PTR_W-1:0] p);
    return (p == PTR_LAST) ? '0 : p + 1'b1;
  endfunction

  // ---------------------------------------------------------------- state
  logic [  PTR_W-1:0]            rd_ptr_q;
  logic [  PTR_W-1:0]            wr_ptr_q;
  logic [COUNT_W-1:0]            count_q;
  logic                          avail_q;
  logic [      N-1:0][IDX_W-1:0] entry_q;

  // ---------------------------------------------------------------- write positions
  // Free a goes to the write pointer, free b after it (or to the write pointer alone).
  logic [  PTR_W-1:0]            pos_a;
  logic [  PTR_W-1:0]            pos_b;
  logic [  PTR_W-1:0]            wr_ptr_d;
  logic [  PTR_W-1:0]            rd_ptr_d;
  logic [COUNT_W-1:0]            count_d;

  always_comb begin
    pos_a    = wr_ptr_q;
    pos_b    = free_a_valid ? ptr_next(wr_ptr_q) : wr_ptr_q;
    wr_ptr_d = free_b_valid ? ptr_next(pos_b) : pos_b;
    rd_ptr_d = alloc ? ptr_next(rd_ptr_q) : rd_ptr_q;
    count_d  = count_q + COUNT_W'(free_a_valid) + COUNT_W'(free_b_valid) - COUNT_W'(alloc);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= COUNT_FULL;
      avail_q  <= 1'b1;
    end else begin
      rd_ptr_q <= rd_ptr_d;
      wr_ptr_q <= wr_ptr_d;
      count_q  <= count_d;
      avail_q  <= (count_d != '0);
    end
  end

  // ---------------------------------------------------------------- entries
  // The entries are control state: after reset entry e holds index BASE + e.
  for (genvar e = 0; e < N; e++) begin : g_entry
    logic we_a;
    logic we_b;

    assign we_a = free_a_valid && (pos_a == PTR_W'(e));
    assign we_b = free_b_valid && (pos_b == PTR_W'(e));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_q[e] <= IDX_W'(BASE + e);
      end else if (we_a) begin
        entry_q[e] <= free_a_idx;
      end else if (we_b) begin
        entry_q[e] <= free_b_idx;
      end
    end
  end

  assign head  = entry_q[rd_ptr_q];
  assign avail = avail_q;
  assign count = count_q;

endmodule
