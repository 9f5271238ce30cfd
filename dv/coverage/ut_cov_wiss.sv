// ut_cov_wiss: functional coverage of the write issue's AW queues, bound to ut_wr_issue
// (bench only, compiled by the coverage build). Samples each cycle the AW register loads a
// latency-class AW (the latency queue's head or a latency-class pop) while a bulk AW waits
// in the bulk queue: the latency-class AW overtakes it. Reads the issue stage's own load
// selects and queue status (as its checker does).
module ut_cov_wiss (
    input logic clk,
    input logic rst_n,
    input logic ld_lat_q,
    input logic ld_lat_pop,
    input logic awb_rd_valid
);
  bit lat_over = 1'b1;

  covergroup cg_waw_lat;
    cp_over: coverpoint lat_over {bins lat_over_bulk = {1'b1};}
  endgroup

  cg_waw_lat u_cg_waw_lat = new();

  always @(posedge clk) begin
    if (rst_n && awb_rd_valid && (ld_lat_q || ld_lat_pop)) begin
      u_cg_waw_lat.sample();
    end
  end
endmodule

bind ut_wr_issue ut_cov_wiss u_cov_wiss (
    .clk         (clk),
    .rst_n       (rst_n),
    .ld_lat_q    (ld_lat_q),
    .ld_lat_pop  (ld_lat_pop),
    .awb_rd_valid(awb_rd_valid)
);
