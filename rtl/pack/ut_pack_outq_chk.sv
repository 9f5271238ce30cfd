// ut_pack_outq_chk: assertions on the output queue of the packer (egress and copy instances).
// A write finds a free entry (the issue stage reserved it), a pop finds a valid head, and
// the valid entries are exactly those between the read and the write pointer.
module ut_pack_outq_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
#(
    parameter  int DEPTH = 5,
    localparam int PTR_W = $clog2(DEPTH)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             merge_outq_valid,
    input logic             outq_valid,
    input logic             outq_pop,
    input logic [PTR_W-1:0] wr_ptr_q,
    input logic [PTR_W-1:0] rd_ptr_q,
    input logic [DEPTH-1:0] entry_valid_q
);

  // Entries from the read pointer up to the write pointer, computed here.
  logic [DEPTH-1:0] span;

  always_comb begin
    span = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (wr_ptr_q >= rd_ptr_q) begin
        span[e] = (PTR_W'(e) >= rd_ptr_q) && (PTR_W'(e) < wr_ptr_q);
      end else begin
        span[e] = (PTR_W'(e) >= rd_ptr_q) || (PTR_W'(e) < wr_ptr_q);
      end
    end
  end

  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_outq_valid |-> !entry_valid_q[wr_ptr_q])
  else $error("ut_pack_outq: write into a valid entry");

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) outq_pop |-> outq_valid)
  else $error("ut_pack_outq: pop of an empty queue");

  a_valid_span :
  assert property (@(posedge clk) disable iff (!rst_n)
    (entry_valid_q == span) || (entry_valid_q == '1))
  else $error("ut_pack_outq: valid entries are not those between the pointers");

endmodule

bind ut_pack_outq ut_pack_outq_chk #(.DEPTH(DEPTH)) u_pack_outq_chk (.*);
