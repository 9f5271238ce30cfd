// ut_cov_lpkt: functional coverage of the landing buffer's copy packet orders, bound to
// ut_lbuf_pkt (bench only, compiled by the coverage build). Samples each pop of the
// latency-class copy order (the copy packer took a latency-class copy head). Reads the
// packet orders' own ports (as their checker does).
module ut_cov_lpkt (
    input logic clk,
    input logic rst_n,
    input logic pop_cp_lat
);
  bit taken = 1'b1;

  covergroup cg_lat_copy;
    cp_taken: coverpoint taken {bins lat_copy_taken = {1'b1};}
  endgroup

  cg_lat_copy u_cg_lat_copy = new();

  always @(posedge clk) begin
    if (rst_n && pop_cp_lat) begin
      u_cg_lat_copy.sample();
    end
  end
endmodule

bind ut_lbuf_pkt ut_cov_lpkt u_cov_lpkt (
    .clk       (clk),
    .rst_n     (rst_n),
    .pop_cp_lat(pop_cp_lat)
);
