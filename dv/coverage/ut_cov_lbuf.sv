// ut_cov_lbuf: functional coverage of landing-slot pool lending, bound to ut_lbuf_slots
// (bench only, compiled by the coverage build). Keeps its own mark per slot of a copy-pool
// slot that an egress burst holds (set at the allocation charged to the lent copy-pool
// slots, POOL_LENT, cleared when the egress consumer pops the slot or a drain frees it) and
// samples at each event: an egress burst takes a lent slot, the lent slots at their bound
// (LBUF_LEND_SLOTS, the copy pool less the slots that are never lent), a copy burst
// allocated while egress bursts still hold lent slots (lending has stopped and the slots
// come back), a lent slot popped by the egress consumer or freed by a drain.
// Reads the slot table's own allocation, pool and free signals (as its checker does).
module ut_cov_lbuf
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_lbuf_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                alloc_valid,
    input slot_meta_t                          alloc_meta,
    input logic       [SLOT_W-1:0]             alloc_slot,
    input pool_e                               a_pool,
    input logic       [  CONS-1:0]             pop_do,
    input logic       [  CONS-1:0][SLOT_W-1:0] pop_slot,
    input logic                                drain_do,
    input logic       [SLOT_W-1:0]             drain_slot
);
  bit lent   [LBUF_SLOTS];
  int lent_n;
  int ev;

  covergroup cg_lend;
    cp_event: coverpoint ev {
      bins egress_lent = {0};
      bins lend_at_bound = {1};
      bins copy_while_lent = {2};
      bins lent_popped = {3};
      bins lent_drained = {4};
    }
  endgroup

  cg_lend u_cg_lend = new();

  function automatic void hit(int e);
    ev = e;
    u_cg_lend.sample();
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (lent[i]) lent[i] = 1'b0;
      lent_n = 0;
    end else begin
      if (pop_do[CONS_EG] && lent[pop_slot[CONS_EG]]) begin
        lent[pop_slot[CONS_EG]] = 1'b0;
        lent_n--;
        hit(3);
      end
      if (drain_do && lent[drain_slot]) begin
        lent[drain_slot] = 1'b0;
        lent_n--;
        hit(4);
      end
      if (alloc_valid && alloc_meta.copy && lent_n > 0) hit(2);
      if (alloc_valid && !alloc_meta.copy && a_pool == POOL_LENT) begin
        lent[alloc_slot] = 1'b1;
        lent_n++;
        hit(0);
        if (lent_n == LBUF_LEND_SLOTS) hit(1);
      end
    end
  end
endmodule

bind ut_lbuf_slots ut_cov_lbuf u_cov_lbuf (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc_valid(alloc_valid),
    .alloc_meta (alloc_meta),
    .alloc_slot (alloc_slot),
    .a_pool     (a_pool),
    .pop_do     (pop_do),
    .pop_slot   (pop_slot),
    .drain_do   (drain_do),
    .drain_slot (drain_slot)
);
