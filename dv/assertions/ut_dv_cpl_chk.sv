// ut_dv_cpl_chk: completions after egress, checked at the ports of ut_dma_top.
// While the engine has written nothing on the data port (egress channels only), the sum of
// the BYTES fields of the completion records written on the descriptor port never exceeds
// the egress bytes the sink had accepted before the AWVALID of the record's burst: a
// record is never written before the bytes it reports have left. Records are the 16-byte
// units of descriptor-port bursts with every strobe set (an MSI write has four strobes).
// Failures are reported through the bench's report. Bound to ut_dma_top.
module ut_dv_cpl_chk #(
    parameter int SDW = 64,  // stream data width
    parameter int DDW = 64   // descriptor port data width
) (
    input logic             clk,
    input logic             rst_n,
    // egress stream
    input logic [SDW/8-1:0] eg_tkeep,
    input logic             eg_tvalid,
    input logic             eg_tready,
    // descriptor port writes
    input logic             d_awvalid,
    input logic             d_awready,
    input logic [  DDW-1:0] d_wdata,
    input logic [DDW/8-1:0] d_wstrb,
    input logic             d_wlast,
    input logic             d_wvalid,
    input logic             d_wready,
    // data port writes (any write ends the check)
    input logic             m_awvalid
);
  import ut_dv_pkg::*;

  longint unsigned egress_bytes;  // bytes accepted by the sink so far
  longint unsigned record_bytes;  // BYTES of the records written so far
  longint unsigned aw_snap_q[$];  // egress bytes at the first AWVALID cycle of each burst
  longint unsigned w_sum_q[$];  // record bytes written up to each W burst's last beat
  bit aw_pending;  // AWVALID high, not yet accepted
  bit write_side_seen;
  byte unsigned wbytes[$];
  bit wfull;

  // W may complete before or after its AW: bursts are paired in order, each check made
  // when both the burst's AWVALID cycle and its last W beat are known.
  always @(posedge clk) begin
    int              n;
    longint unsigned b;
    longint unsigned snap;
    longint unsigned sum;
    if (!rst_n) begin
      egress_bytes = 0;
      record_bytes = 0;
      aw_snap_q.delete();
      w_sum_q.delete();
      aw_pending = 1'b0;
      wbytes.delete();
      wfull = 1'b1;
    end else begin
      if (m_awvalid) write_side_seen = 1'b1;
      if (d_awvalid && !aw_pending) aw_snap_q.push_back(egress_bytes);
      aw_pending = d_awvalid && !d_awready;
      if (d_wvalid && d_wready) begin
        for (int l = 0; l < DDW / 8; l++) wbytes.push_back(d_wdata[8*l+:8]);
        if (d_wstrb != '1) wfull = 1'b0;
        if (d_wlast) begin
          if (wfull) begin
            for (int r = 0; r + 16 <= wbytes.size(); r += 16) begin
              b = 0;
              for (int i = 5; i >= 0; i--) b = (b << 8) | 64'(wbytes[r+i]);
              record_bytes += b;
            end
          end
          w_sum_q.push_back(record_bytes);
          wbytes.delete();
          wfull = 1'b1;
        end
      end
      while (aw_snap_q.size() > 0 && w_sum_q.size() > 0) begin
        snap = aw_snap_q.pop_front();
        sum  = w_sum_q.pop_front();
        if (!write_side_seen && sum > snap) begin
          ut_dv_report::error($sformatf(
                              {
                                "cpl: records report %0d bytes, only %0d had left ",
                                "egress before their AWVALID"
                              },
                              sum,
                              snap
                              ));
        end
      end
      if (eg_tvalid && eg_tready) begin
        n = 0;
        for (int l = 0; l < SDW / 8; l++) if (eg_tkeep[l]) n++;
        egress_bytes += 64'(n);
      end
    end
  end
endmodule
