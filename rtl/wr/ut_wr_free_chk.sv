// ut_wr_free_chk: assertions of the write-engine free list (ut_wr_free), bound below.
// Allocation only while avail is high; the count never above N and equal to a shadow set
// of free indices kept here; no double free (a freed index is not free, the two frees of
// a cycle differ); every allocated head is free and in range.
module ut_wr_free_chk #(
    parameter int N       = 8,
    parameter int BASE    = 0,
    parameter int IDX_W   = 3,
    parameter int COUNT_W = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               alloc,
    input logic [  IDX_W-1:0] head,
    input logic               avail,
    input logic               free_a_valid,
    input logic [  IDX_W-1:0] free_a_idx,
    input logic               free_b_valid,
    input logic [  IDX_W-1:0] free_b_idx,
    input logic [COUNT_W-1:0] count
);

  logic [N-1:0] is_free_q;  // shadow set, bit e for index BASE + e

  function automatic int loc(logic [IDX_W-1:0] idx);
    return int'(idx) - BASE;
  endfunction

  function automatic bit in_range(logic [IDX_W-1:0] idx);
    return (int'(idx) >= BASE) && (int'(idx) < BASE + N);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_free_q <= '1;
    end else begin
      if (alloc && in_range(head)) is_free_q[loc(head)] <= 1'b0;
      if (free_a_valid && in_range(free_a_idx)) is_free_q[loc(free_a_idx)] <= 1'b1;
      if (free_b_valid && in_range(free_b_idx)) is_free_q[loc(free_b_idx)] <= 1'b1;
    end
  end

  a_alloc_avail :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc |-> (avail && (count != '0) && in_range(
      head
  ) && is_free_q[loc(
      head
  )]))
  else $error("ut_wr_free: allocation without a free index");

  a_avail_flag :
  assert property (@(posedge clk) disable iff (!rst_n) avail == (count != '0))
  else $error("ut_wr_free: avail differs from the count");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= N)
  else $error("ut_wr_free: count above the entries");

  a_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) free_a_valid |-> (in_range(
      free_a_idx
  ) && !is_free_q[loc(
      free_a_idx
  )]))
  else $error("ut_wr_free: free a of an index out of range or already free");

  a_free_b :
  assert property (@(posedge clk) disable iff (!rst_n) free_b_valid |-> (in_range(
      free_b_idx
  ) && !is_free_q[loc(
      free_b_idx
  )]))
  else $error("ut_wr_free: free b of an index out of range or already free");

  a_frees_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
    (free_a_valid && free_b_valid) |-> (free_a_idx != free_b_idx))
  else $error("ut_wr_free: one index freed twice in a cycle");

  a_count_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == $countones(is_free_q))
  else $error("ut_wr_free: count differs from the free indices");

endmodule

bind ut_wr_free ut_wr_free_chk #(
    .N      (N),
    .BASE   (BASE),
    .IDX_W  (IDX_W),
    .COUNT_W(COUNT_W)
) u_wr_free_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .alloc       (alloc),
    .head        (head),
    .avail       (avail),
    .free_a_valid(free_a_valid),
    .free_a_idx  (free_a_idx),
    .free_b_valid(free_b_valid),
    .free_b_idx  (free_b_idx),
    .count       (count)
);
