// ut_cov_wbuf: functional coverage of write credits and write-buffer shares, bound to
// ut_wr_buf (bench only, compiled by the coverage build). At each slot allocation of a
// writer (ingress or bulk copy) the channel's QOS.WR_CREDITS class (1, 2, 3 up to a share
// less one, a share or more) and whether the allocation brings the channel's held slots to
// its credit (the credit binds); each cycle a share has no free slot (the share binds); a
// latency-class allocation while the bulk slots of its share are at their cap, so the slot
// is one of the reserve: in the ingress share an ingress allocation of a latency-class
// channel with the share's bulk slots at the share less its reserve, in the copy share an
// allocation of the latency copy writer (its own part, the copy share's reserve) with every
// slot of the bulk copy part held. Reads the buffer's ports, its held-slot counts and its
// bulk-slot counts (as its checker does).
module ut_cov_wbuf
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_wr_pkg::*;
#(
    parameter int BULK_W = $clog2(WBUF_IN_SLOTS + 1),  // bulk-slot count of a part
    parameter int NW     = 3                           // writers: ingress, bulk, latency copy
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input chan_cfg_t [NUM_CH-1:0]                 regs_all_cfg,
    input logic                                   wal_buf_alloc,
    input logic      [  CH_W-1:0]                 wal_buf_alloc_chan,
    input logic                                   cal_buf_alloc,
    input logic      [  CH_W-1:0]                 cal_buf_alloc_chan,
    input logic                                   lal_buf_alloc,
    input logic                                   buf_wal_free,
    input logic                                   buf_cal_free,
    input logic      [NUM_CH-1:0][WBUF_CNT_W-1:0] held_q,
    input logic      [    NW-1:0][    BULK_W-1:0] bulk_held_q
);
  int ev;
  int full;

  // Per writer (ingress 0, copy 8): an allocation with credit 1 (it always reaches the
  // credit), 2 or 3 up to a share less one (below or reaching it; a bulk channel reaches
  // at most the share less its latency reserve), or a share or more (the share's free list
  // or its bulk cap binds first, never the credit).
  covergroup cg_wcredit;
    cp_alloc: coverpoint ev {
      bins ingress_one_reached = {1};
      bins ingress_two_below = {2};
      bins ingress_two_reached = {3};
      bins ingress_mid_below = {4};
      bins ingress_mid_reached = {5};
      bins ingress_share = {6};
      bins copy_one_reached = {9};
      bins copy_two_below = {10};
      bins copy_two_reached = {11};
      bins copy_mid_below = {12};
      bins copy_mid_reached = {13};
      bins copy_share = {14};
    }
  endgroup

  covergroup cg_wshare;
    cp_full: coverpoint full {bins ingress_full = {0}; bins copy_full = {1};}
  endgroup

  covergroup cg_wlat;
    cp_reserve: coverpoint lat_w {bins ingress_reserve = {0}; bins copy_reserve = {1};}
  endgroup

  int        lat_w;

  cg_wcredit u_cg_wcredit = new();
  cg_wshare  u_cg_wshare = new();
  cg_wlat    u_cg_wlat = new();

  function automatic void alloc(int w, logic [CH_W-1:0] c);
    int credit;
    bit reach;
    credit = int'(regs_all_cfg[c].wr_credits);
    reach  = (int'(held_q[c]) + 1 == credit);
    if (credit <= 1) ev = 1;
    else if (credit >= WBUF_IN_SLOTS) ev = 6;
    else ev = ((credit == 2) ? 2 : 4) + int'(reach);
    ev = ev + 8 * w;
    u_cg_wcredit.sample();
    if (w == 0 && regs_all_cfg[c].lat_class
        && int'(bulk_held_q[0]) >= WBUF_IN_SLOTS - WBUF_IN_LAT_SLOTS) begin
      lat_w = 0;
      u_cg_wlat.sample();
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (wal_buf_alloc) alloc(0, wal_buf_alloc_chan);
      if (cal_buf_alloc) alloc(1, cal_buf_alloc_chan);
      if (lal_buf_alloc && int'(bulk_held_q[1]) >= WBUF_CPB_SLOTS) begin
        lat_w = 1;
        u_cg_wlat.sample();
      end
      if (!buf_wal_free) begin
        full = 0;
        u_cg_wshare.sample();
      end
      if (!buf_cal_free) begin
        full = 1;
        u_cg_wshare.sample();
      end
    end
  end
endmodule

bind ut_wr_buf ut_cov_wbuf u_cov_wbuf (
    .clk               (clk),
    .rst_n             (rst_n),
    .regs_all_cfg      (regs_all_cfg),
    .wal_buf_alloc     (wal_buf_alloc),
    .wal_buf_alloc_chan(wal_buf_alloc_chan),
    .cal_buf_alloc     (cal_buf_alloc),
    .cal_buf_alloc_chan(cal_buf_alloc_chan),
    .lal_buf_alloc     (lal_buf_alloc),
    .buf_wal_free      (buf_wal_free),
    .buf_cal_free      (buf_cal_free),
    .held_q            (held_q),
    .bulk_held_q       (bulk_held_q)
);
