// ut_cpl_sb: per-channel scoreboard of the completion records and the other writes on the
// descriptor port. Writes are collected byte by byte; a 16-byte record in a channel's
// completion ring is decoded when all its bytes are in and compared, in descriptor order,
// with the model's next expected record (address = completion base + 16 x index). A record
// of a descriptor with egress bytes must be written after the sink accepted its last byte:
// its AWVALID comes in a later cycle (the cycles in between are kept for the latency
// measurement). Writes to a channel's MSI address go to the interrupt scoreboard; any other
// write is unexpected. A write-side record (S2MM, MM2MM) comes after the B of its last
// burst; after a halt, a copy descriptor that wrote a byte must have its record.
class ut_cpl_sb extends ut_axi_observer;
  ut_model model;
  ut_irq_sb irq_sb;
  string port_name = "desc";
  int records[ut_cfg_pkg::NUM_CH];
  int rec_latency[ut_cfg_pkg::NUM_CH][$];  // last egress beat to AWVALID
  int wr_latency[ut_cfg_pkg::NUM_CH][$];  // last write response (B) to AWVALID
  local bit [15:0] rec_mask[longint unsigned];  // by record address
  local byte unsigned rec_byte[longint unsigned];  // by byte address
  local bit [3:0] msi_mask[longint unsigned];
  local byte unsigned msi_byte[longint unsigned];

  function new(ut_model model, ut_irq_sb irq_sb);
    this.model  = model;
    this.irq_sb = irq_sb;
  endfunction

  virtual function void write_done(string port, ut_axi_burst b, longint unsigned cycle);
    longint unsigned aligned;
    longint unsigned a;
    int              bpb;
    bit              outside;
    if (port != port_name) return;
    outside = 1'b0;
    bpb     = ut_pkg::DESC_STRB_W;
    aligned = b.addr & ~(64'(bpb) - 1);
    if (b.resp != AXI_RESP_OKAY) return;  // not written (error response)
    for (int i = 0; i < b.wstrb.size(); i++) begin
      for (int l = 0; l < bpb; l++) begin
        if (b.wstrb[i][l] !== 1'b1) continue;
        a = aligned + 64'(i * bpb + l);
        if (!take_byte(a, b.wdata[i][8*l+:8], b) && !outside) begin
          outside = 1'b1;
          ut_dv_report::error($sformatf(
                              "desc port: write to 0x%0h outside every %s (%s)",
                              a,
                              "completion ring and MSI address",
                              b.sprint()
                              ));
        end
      end
    end
  endfunction

  // Returns 0 when the byte is neither in a completion ring nor at an MSI address.
  local function bit take_byte(longint unsigned a, byte unsigned v, ut_axi_burst b);
    longint unsigned ra;
    foreach (model.ch[c]) begin
      if (model.ch[c].ring_log2 > 0 && model.ch[c].in_cpl_ring(a)) begin
        ra          = a & ~longint'(15);
        rec_byte[a] = v;
        if (!rec_mask.exists(ra)) rec_mask[ra] = '0;
        rec_mask[ra][4'(a-ra)] = 1'b1;
        if (rec_mask[ra] == 16'hFFFF) begin
          rec_mask.delete(ra);
          record_in(c, ra, b);
        end
        return 1'b1;
      end
      if (model.ch[c].msi_en && a >= model.ch[c].msi_addr && a < model.ch[c].msi_addr + 4) begin
        ra          = model.ch[c].msi_addr;
        msi_byte[a] = v;
        if (!msi_mask.exists(ra)) msi_mask[ra] = '0;
        msi_mask[ra][2'(a-ra)] = 1'b1;
        if (msi_mask[ra] == 4'hF) begin
          msi_mask.delete(ra);
          irq_sb.msi(c, {msi_byte[ra+3], msi_byte[ra+2], msi_byte[ra+1], msi_byte[ra]}, b);
        end
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  local function void record_in(int c, longint unsigned ra, ut_axi_burst b);
    ut_model_chan m;
    ut_exp_desc   e;
    ut_cpl_rec    r;
    byte unsigned raw [16];
    string        d;
    int           idx;
    m = model.ch[c];
    for (int i = 0; i < 16; i++) raw[i] = rec_byte[ra+64'(i)];
    r = new();
    r.from_bytes(raw);
    idx = int'((ra - m.cpl_base) >> 4);
    records[c]++;
    if (m.exp_q.size() == 0) begin
      ut_dv_report::error($sformatf("cpl: ch%0d unexpected %s at ring index %0d", c, r.sprint(), idx
                          ));
      return;
    end
    e = m.exp_q.pop_front();
    d = r.diff(e.rec());
    if (idx != e.index) begin
      ut_dv_report::error($sformatf(
                          "cpl: ch%0d record of index %0d written at index %0d", c, e.index, idx));
    end
    if (d != "") begin
      ut_dv_report::error($sformatf(
                          "cpl: ch%0d index %0d record differs (got/expected):%s", c, e.index, d));
    end
    if (e.data.size() > 0) begin
      if (!e.egress_done) begin
        ut_dv_report::error($sformatf(
                            "cpl: ch%0d index %0d record written before %s",
                            c,
                            e.index,
                            "the sink accepted its last byte"
                            ));
      end else if (b.valid_cycle <= e.egress_cycle) begin
        ut_dv_report::error($sformatf(
                            {
                              "cpl: ch%0d index %0d record AWVALID in cycle %0d, not ",
                              "after the last egress beat (cycle %0d)"
                            },
                            c,
                            e.index,
                            b.valid_cycle,
                            e.egress_cycle
                            ));
      end else begin
        rec_latency[c].push_back(int'(b.valid_cycle - e.egress_cycle));
      end
    end
    if (m.cut && e.pkt != null && e.pkt.cut_off >= 0 && e.data.size() > 0 &&
        e.pkt_off + e.data.size() > e.pkt.cut_off) begin
      ut_dv_report::error($sformatf(
                          "cpl: ch%0d index %0d record for a descriptor %s",
                          c,
                          e.index,
                          "whose bytes a halt or a drain left unsent"
                          ));
    end
    if (e.wr) wr_record(c, e, b);
    e.recorded = 1'b1;
    if (e.d.irq) irq_sb.irq_record(c, b);
  endfunction

  // The record of S2MM descriptor e: after its last write response, or a halt's null end.
  local function void wr_record(int c, ut_exp_desc e, ut_axi_burst b);
    if (!e.wr_ended) begin
      if (model.ch[c].mode == UT_EXP_STRICT) begin
        ut_dv_report::error($sformatf(
                            "cpl: ch%0d index %0d record of an S2MM descriptor %s",
                            c,
                            e.index,
                            "that neither filled nor saw its packet end, without a halt"
                            ));
      end
      model.wr_recorded(e);
      return;
    end
    if (e.bursts.size() == 0) return;
    if (!e.wr_done) begin
      ut_dv_report::error($sformatf(
                          "cpl: ch%0d index %0d record written before %s (%0d bursts unanswered)",
                          c,
                          e.index,
                          "the write response of its last burst",
                          e.wr_b_left
                          ));
    end else if (b.valid_cycle <= e.wr_done_cycle) begin
      ut_dv_report::error($sformatf(
                          {
                            "cpl: ch%0d index %0d record AWVALID in cycle %0d, not after ",
                            "the last write response (cycle %0d)"
                          },
                          c,
                          e.index,
                          b.valid_cycle,
                          e.wr_done_cycle
                          ));
    end else begin
      wr_latency[c].push_back(int'(b.valid_cycle - e.wr_done_cycle));
    end
  endfunction

  function void flush(int c);
    records[c] = 0;
  endfunction

  // A burst of copy or fill descriptor e has been seen on the data port.
  static function bit copy_started(ut_exp_desc e);
    foreach (e.bursts[i]) if (e.bursts[i].seen) return 1'b1;
    return 1'b0;
  endfunction

  // End of test: no record may be half written; every expected record must be in unless
  // the channel's expectations were relaxed and it may be left out.
  function void end_check(int c);
    ut_model_chan m;
    string        why;
    m = model.ch[c];
    foreach (rec_mask[a]) begin
      if (m.in_cpl_ring(a)) begin
        ut_dv_report::error($sformatf("cpl: ch%0d record at 0x%0h only partly written", c, a));
      end
    end
    if (!m.all_optional(why)) ut_dv_report::error($sformatf("cpl: ch%0d %s", c, why));
    if (m.mode == UT_EXP_HALT) begin
      foreach (m.exp_q[i]) begin
        // a halt finishes an accepted copy or fill: one that wrote a byte has its record
        if ((m.exp_q[i].copy || m.exp_q[i].fill) && copy_started(m.exp_q[i])) begin
          ut_dv_report::error(
              $sformatf(
              "cpl: ch%0d index %0d copy wrote bytes, no record after a halt", c, m.exp_q[i].index
              ));
        end
        if (m.exp_q[i].egress_done) begin
          ut_dv_report::error(
              $sformatf("cpl: ch%0d index %0d sent its bytes but has no record", c, m.exp_q[i].index
              ));
        end
      end
    end
  endfunction
endclass
