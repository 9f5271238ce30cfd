// ut_desc_fetch_arb: channel select of the descriptor fetcher, latency class first.
// Two round-robin arbiters (ut_rr_arb): one among the requesting latency-class channels,
// one among the others; a latency-class request always wins. Combinational: the grant
// depends on req, lat and the two pointer registers; the pointer of the arbiter that won
// moves past the granted channel when advance is high. No handshake.
module ut_desc_fetch_arb #(
    parameter  int N     = 16,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    // requests
    input  logic [    N-1:0] req,
    input  logic [    N-1:0] lat,          // requester is a latency-class channel
    input  logic             advance,      // the grant is used this cycle
    // grant
    output logic             grant_valid,
    output logic [    N-1:0] grant,        // one-hot or zero
    output logic [IDX_W-1:0] grant_idx
);

  logic             lat_valid;
  logic [    N-1:0] lat_grant;
  logic [IDX_W-1:0] lat_idx;
  logic             bulk_valid;
  logic [    N-1:0] bulk_grant;
  logic [IDX_W-1:0] bulk_idx;

  ut_rr_arb #(
      .N(N)
  ) u_lat_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req & lat),
      .advance    (advance && lat_valid),
      .grant_valid(lat_valid),
      .grant      (lat_grant),
      .grant_idx  (lat_idx)
  );

  ut_rr_arb #(
      .N(N)
  ) u_bulk_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req & ~lat),
      .advance    (advance && !lat_valid),
      .grant_valid(bulk_valid),
      .grant      (bulk_grant),
      .grant_idx  (bulk_idx)
  );

  assign grant_valid = lat_valid || bulk_valid;
  assign grant       = lat_valid ? lat_grant : bulk_grant;
  assign grant_idx   = lat_valid ? lat_idx : bulk_idx;

endmodule
