// ut_pack: realigner and packer; egress instance (COPY = 0) or copy instance (COPY = 1).
// Follows its packet order (egress: latency class first at a packet boundary; copy: the
// copy order, each copy descriptor one packet), reads each packet's landing slots in order
// (once ready, or a beat below the head's wbeats: latency class, bulk in a read stream), one
// beat per cycle in the consumer's bank phase (lbuf_pack_rd_bank) while lbuf_pack_rd_en is
// high (the bulk copy lane yields the copy phase to the latency copy lane), rotates the
// valid bytes to the fill position (ut_byte_rotator) and emits full lane-0 packed beats,
// joining rows, bursts and descriptors without gaps; each beat carries its descriptor's
// read code from the first failing read beat's bytes on and its first lane (err, err_lane);
// a poisoned read beat (lbuf_pack_rdata_ue) counts as failing with ERR_ECC_UNCORR.
// Holds the beat with a descriptor's last byte until the next bytes or the packet end are
// known; egress: closes a packet left open by a halt. Drops the packet of a draining
// channel. Structure: issue stage (ut_pack_issue), merge pipeline (ut_pack_merge), output
// queue (ut_pack_outq). Latency: read request to output-queue head
// LBUF_RD_LAT + ROT_STAGES + 1 cycles, one beat per cycle sustained. Handshakes: landing-
// buffer reads without ready; pack_egr_valid/egr_pack_ready to the egress port or the copy
// writer, the beat from flops of the queue head; a head beat of a draining channel is
// withdrawn and discarded.
module ut_pack
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_pack_pkg::*;
#(
    parameter bit COPY = 1'b0,  // copy packer: copy order only (lbuf_pack_lat_pkt ignored)
    parameter int HOLD = 0      // output-queue minimum residence (ut_pack_outq), cycles
) (
    input logic clk,
    input logic rst_n,
    input chan_cmd_t [NUM_CH-1:0] ctl_all_cmd,
    input logic [NUM_CH-1:0] seq_pack_idle,  // no burst of the channel left to issue
    // landing buffer
    input pkt_head_t lbuf_pack_pkt,
    input pkt_head_t lbuf_pack_lat_pkt,
    output logic pack_lbuf_pkt_pop,
    output logic pack_lbuf_lat_pkt_pop,
    output logic [CH_W-1:0] pack_lbuf_chan,
    input slot_head_t lbuf_pack_head,
    input logic [LBANK_W-1:0] lbuf_pack_rd_bank,  // bank this consumer may read now
    input logic lbuf_pack_rd_en,  // this consumer may read now (registered)
    output logic pack_lbuf_rd_req,  // a read may come now: writes kept off its bank (a flop)
    output logic pack_lbuf_rd_valid,
    output lbuf_rd_t pack_lbuf_rd,
    input logic lbuf_pack_rdata_valid,
    input logic [DATA_W-1:0] lbuf_pack_rdata,
    input logic lbuf_pack_rdata_ue,  // with lbuf_pack_rdata_valid: the beat is poisoned
    output logic pack_lbuf_pop_valid,
    output logic [CH_W-1:0] pack_lbuf_pop_chan,
    // packed beats to the egress port (copy: to the copy writer)
    output logic pack_egr_valid,
    input logic egr_pack_ready,
    output pkt_beat_t pack_egr_beat,
    // every beat as it enters the output queue (for a CRC32C engine)
    output logic pack_crc_valid,
    output pkt_beat_t pack_crc_beat,
    // status
    output logic [NUM_CH-1:0] pack_ctl_busy
);

  // Output-queue entries: the residence adds HOLD cycles to the credit round trip.
  localparam int OQ_DEPTH = OUTQ_DEPTH + HOLD;

  // ---------------------------------------------------------------- internal signals
  logic                   issue_merge_valid;
  pack_op_t               issue_merge_op;
  logic      [LANE_W-1:0] issue_merge_rot;
  logic                   merge_outq_valid;
  pkt_beat_t              merge_outq_beat;
  logic                   merge_poison;  // the merge stage set codes of a poisoned beat
  logic                   outq_valid;
  pkt_beat_t              outq_beat;
  logic                   outq_drain;  // the head beat's channel is draining
  logic                   outq_pop;
  logic      [NUM_CH-1:0] issue_busy;
  logic      [NUM_CH-1:0] merge_busy;
  logic      [NUM_CH-1:0] outq_busy;

  // ---------------------------------------------------------------- issue stage
  ut_pack_issue #(
      .COPY    (COPY),
      .OQ_DEPTH(OQ_DEPTH)
  ) u_issue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_all_cmd          (ctl_all_cmd),
      .seq_pack_idle        (seq_pack_idle),
      .lbuf_pack_pkt        (lbuf_pack_pkt),
      .lbuf_pack_lat_pkt    (lbuf_pack_lat_pkt),
      .pack_lbuf_pkt_pop    (pack_lbuf_pkt_pop),
      .pack_lbuf_lat_pkt_pop(pack_lbuf_lat_pkt_pop),
      .pack_lbuf_chan       (pack_lbuf_chan),
      .lbuf_pack_head       (lbuf_pack_head),
      .lbuf_pack_rd_bank    (lbuf_pack_rd_bank),
      .lbuf_pack_rd_en      (lbuf_pack_rd_en),
      .pack_lbuf_rd_req     (pack_lbuf_rd_req),
      .pack_lbuf_rd_valid   (pack_lbuf_rd_valid),
      .pack_lbuf_rd         (pack_lbuf_rd),
      .pack_lbuf_pop_valid  (pack_lbuf_pop_valid),
      .pack_lbuf_pop_chan   (pack_lbuf_pop_chan),
      .issue_merge_valid    (issue_merge_valid),
      .issue_merge_op       (issue_merge_op),
      .issue_merge_rot      (issue_merge_rot),
      .outq_issue_pop       (outq_pop),
      .issue_busy           (issue_busy)
  );

  // ---------------------------------------------------------------- merge pipeline
  ut_pack_merge #(
      .COPY(COPY)
  ) u_merge (
      .clk                  (clk),
      .rst_n                (rst_n),
      .issue_merge_valid    (issue_merge_valid),
      .issue_merge_op       (issue_merge_op),
      .issue_merge_rot      (issue_merge_rot),
      .lbuf_pack_rdata_valid(lbuf_pack_rdata_valid),
      .lbuf_pack_rdata      (lbuf_pack_rdata),
      .lbuf_pack_rdata_ue   (lbuf_pack_rdata_ue),
      .merge_outq_valid     (merge_outq_valid),
      .merge_outq_beat      (merge_outq_beat),
      .merge_poison         (merge_poison),
      .merge_busy           (merge_busy)
  );

  // ---------------------------------------------------------------- output queue
  ut_pack_outq #(
      .DEPTH(OQ_DEPTH),
      .HOLD (HOLD)
  ) u_outq (
      .clk             (clk),
      .rst_n           (rst_n),
      .merge_outq_valid(merge_outq_valid),
      .merge_outq_beat (merge_outq_beat),
      .outq_valid      (outq_valid),
      .outq_pop        (outq_pop),
      .outq_beat       (outq_beat),
      .outq_busy       (outq_busy)
  );

  // A beat of a draining channel is not offered; it leaves the queue unsent.
  assign outq_drain     = ctl_all_cmd[outq_beat.chan].drain;
  assign outq_pop       = outq_valid && (egr_pack_ready || outq_drain);
  assign pack_egr_valid = outq_valid && !outq_drain;
  assign pack_egr_beat  = outq_beat;
  assign pack_crc_valid = merge_outq_valid;
  assign pack_crc_beat  = merge_outq_beat;

  // ---------------------------------------------------------------- status
  // A channel is busy while its packet is current, an operation of it is in the merge
  // pipeline or a beat of it is in the output queue.
  assign pack_ctl_busy  = issue_busy | merge_busy | outq_busy;

endmodule
