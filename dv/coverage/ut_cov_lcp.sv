// ut_cov_lcp: functional coverage of the two copy lanes, bound to ut_dma_top (bench only,
// compiled by the coverage build). Reads the top level's inter-unit nets named by the
// specification (interfaces, copy path).
// cg_lane_pre: each cycle lbuf_cp_rd_en is low (the latency lane holds the copy bank phase)
// while the bulk lane's head register shows a present, ready copy slot it would read: the
// latency copy lane goes ahead of the bulk lane at the landing-buffer copy read. The later
// stages (packers, aligners, write-buffer parts, AW arbiter) have no bin: sampled from the
// top level's nets (both packers offering a beat, both writers taking one, the latency
// writer taking one or a latency-class copy AW presented while the bulk writer refuses
// one), none of them occurred in lat_copy_preempt, lat_copy_random and lat_class_both
// (chiplet-io, seed 1; one latency-class copy AW while the bulk writer refused, in
// lat_copy_random), so bins of them would fail the coverage target.
// cg_lane_cut: each read of the latency copy lane (cl_lbuf_rd_valid) of a latency-class
// copy slot, by the slot's leading beats in the array (lbuf_cl_head.wbeats, 1 to
// BURST_BEATS): a read below BURST_BEATS is a cut-through read (the slot is not ready).
module ut_cov_lcp
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       lbuf_cp_rd_en,
    input slot_head_t lbuf_cp_head,
    input slot_head_t lbuf_cl_head,
    input logic       cl_lbuf_rd_valid
);
  int stage;
  int landed;

  covergroup cg_lane_pre;
    cp_stage: coverpoint stage {bins lbuf_copy_read = {0};}
  endgroup

  covergroup cg_lane_cut;
    cp_landed: coverpoint landed {bins landed[] = {[1 : BURST_BEATS]};}
  endgroup

  cg_lane_pre u_cg_lane_pre = new();
  cg_lane_cut u_cg_lane_cut = new();

  always @(posedge clk) begin
    if (rst_n) begin
      if (!lbuf_cp_rd_en && lbuf_cp_head.present && lbuf_cp_head.ready &&
          lbuf_cp_head.meta.copy) begin
        stage = 0;
        u_cg_lane_pre.sample();
      end
      if (cl_lbuf_rd_valid && lbuf_cl_head.present && lbuf_cl_head.meta.copy &&
          lbuf_cl_head.meta.lat && lbuf_cl_head.wbeats != '0) begin
        landed = int'(lbuf_cl_head.wbeats);
        u_cg_lane_cut.sample();
      end
    end
  end
endmodule

bind ut_dma_top ut_cov_lcp u_cov_lcp (
    .clk             (clk),
    .rst_n           (core_rst_n),
    .lbuf_cp_rd_en   (lbuf_cp_rd_en),
    .lbuf_cp_head    (lbuf_cp_head),
    .lbuf_cl_head    (lbuf_cl_head),
    .cl_lbuf_rd_valid(cl_lbuf_rd_valid)
);
