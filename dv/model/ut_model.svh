// ut_model: the transaction-level reference model of the engine, from the specification.
// Software posts a descriptor (ring index, lap phase, fields); predict() works out what the
// engine must do with it: the early codes that need no bus access (format, zero length,
// source beyond the address space), else the read-response code of the first failing word
// (data port error ranges), the bytes it sends at egress (1-D, 3-D with signed strides, or
// keyhole from the FIFO window's backing range), its chain's packet, its completion record
// and the interrupts. Extension points, one virtual function each: the early checks,
// the source and destination byte maps, the direction handlers (S2MM and MM2MM are not in
// this release of the engine), halt/drain/abort and the interrupt model.
class ut_model;
  ut_mem mem;
  ut_axi_port_cfg dport_cfg;  // data port: its error ranges decide read codes
  ut_model_chan ch[ut_cfg_pkg::NUM_CH];
  longint unsigned win_rd[int];  // bytes the model has consumed from each FIFO window
  ut_cov cov;  // optional: samples descriptor shapes

  localparam longint unsigned WORD = 64'(DATA_BYTES);  // bytes of a data-port word

  function new(ut_mem mem, ut_axi_port_cfg dport_cfg);
    this.mem       = mem;
    this.dport_cfg = dport_cfg;
    foreach (ch[c]) ch[c] = new(c);
  endfunction

  // ------------------------------------------------------------ early checks
  // First failing early check in the order of the specification: DESC_FORMAT, INTERNAL
  // (zero count), RD_DECODE (source extent), WR_DECODE (destination extent).
  virtual function err_e early_code(ut_model_chan m, ut_desc d);
    longint lo;
    longint hi;
    if (d.opcode != OPCODE_MOVE) return ERR_DESC_FORMAT;
    if (m.chain_open == d.sop) return ERR_DESC_FORMAT;  // SOP inside a chain or missing
    if (d.nbytes() > 64'hFFFF_FFFF_FFFF) return ERR_DESC_FORMAT;
    if (d.x_len == 0 || d.y_count == 0 || d.z_count == 0) return ERR_INTERNAL;
    if (m.dir != DIR_S2MM) begin
      ut_addr_gen::extent(d.src_addr, longint'(d.x_len), int'(d.y_count), int'(d.z_count),
                          d.src_y_stride, d.src_z_stride, d.src_keyhole, DATA_BYTES, lo, hi);
      if (ut_addr_gen::beyond_top(lo, hi, d.src_addr)) return ERR_RD_DECODE;
    end
    if (m.dir != DIR_MM2S) begin
      ut_addr_gen::extent(d.dst_addr, longint'(d.x_len), int'(d.y_count), int'(d.z_count),
                          d.dst_y_stride, d.dst_z_stride, d.dst_keyhole, DATA_BYTES, lo, hi);
      if (ut_addr_gen::beyond_top(lo, hi, d.dst_addr)) return ERR_WR_DECODE;
    end
    return ERR_OK;
  endfunction

  // ------------------------------------------------------------ read side
  // Code of the first failing read word, in the order the words are read.
  virtual function err_e read_code(ut_desc d);
    longint unsigned       words[$];
    logic            [1:0] resp;
    if (d.src_keyhole) begin
      words.delete();
      for (longint unsigned i = 0; i < (d.nbytes() + WORD - 1) / WORD; i++) begin
        words.push_back(d.src_addr & ~(WORD - 1));
      end
    end else begin
      ut_addr_gen::row_words(d, DATA_BYTES, words);
    end
    foreach (words[i]) begin
      resp = dport_cfg.resp_of(words[i], words[i] + WORD - 1, 1'b0);
      if (resp == AXI_RESP_DECERR) return ERR_RD_DECODE;
      if (resp == AXI_RESP_SLVERR || resp == AXI_RESP_EXOKAY) return ERR_RD_SLAVE;
    end
    return ERR_OK;
  endfunction

  // Bytes the source side delivers, in order.
  virtual function void source_bytes(ut_desc d, ref byte unsigned data[$]);
    longint          start;
    int              win;
    longint unsigned words;
    data.delete();
    if (d.src_keyhole) begin
      // Keyhole: successive words of the window's backing range, packed from lane 0.
      // Rows and planes of a keyhole side are not separated (its strides are ignored).
      win   = mem.find_window(d.src_addr & ~(WORD - 1));
      words = (d.nbytes() + WORD - 1) / WORD;
      for (longint unsigned k = 0; k < d.nbytes(); k++) begin
        if (win >= 0) begin
          data.push_back(mem.read_byte(mem.windows[win].base + win_rd[win] + k));
        end else begin
          data.push_back(mem.read_byte((d.src_addr & ~(WORD - 1)) + (k % WORD)));
        end
      end
      if (win >= 0) win_rd[win] += words * WORD;
      return;
    end
    for (int p = 0; p < int'(d.z_count); p++) begin
      for (int r = 0; r < int'(d.y_count); r++) begin
        start = ut_addr_gen::row_addr(d.src_addr, p, r, d.src_y_stride, d.src_z_stride);
        for (longint unsigned o = 0; o < longint'(d.x_len); o++) begin
          data.push_back(mem.read_byte(longint'(start) + o));
        end
      end
    end
  endfunction

  // ------------------------------------------------------------ prediction
  // Predict one posted descriptor of channel c; returns the expectation it created.
  virtual function ut_exp_desc predict(int c, int index, bit phase, ut_desc d);
    ut_model_chan m;
    ut_exp_desc   e;
    m       = ch[c];
    e       = new();
    e.chan  = c;
    e.seq   = m.desc_seq++;
    e.index = index;
    e.phase = phase;
    // the model sees the descriptor as it lies in memory (48-bit address fields)
    e.d     = new();
    e.d.from_raw(d.to_raw());
    e.optional = m.relaxed();
    case (m.dir)
      DIR_MM2S: predict_mm2s(m, e);
      default:  predict_write_side(m, e);
    endcase
    m.descs_predicted++;
    if (cov != null) cov.sample_desc(e);
    return e;
  endfunction

  virtual function void predict_mm2s(ut_model_chan m, ut_exp_desc e);
    ut_desc d;
    d     = e.d;
    e.err = early_code(m, d);
    // chain state follows the flags even for a rejected descriptor
    if (m.open_pkt == null) m.open_pkt = new(m.chan, m.pkt_seq++);
    if (e.err == ERR_OK) begin
      e.err = read_code(d);
      source_bytes(d, e.data);
      e.rec_bytes = d.nbytes();
    end else begin
      e.rec_bytes = 0;
    end
    e.pkt     = m.open_pkt;
    e.pkt_off = m.open_pkt.data.size();
    foreach (e.data[i]) m.open_pkt.data.push_back(e.data[i]);
    m.open_pkt.descs.push_back(e);
    m.exp_q.push_back(e);
    m.chain_open = !d.eop && (d.sop || m.chain_open);
    if (d.eop) close_chain(m);
    count_irq(m, e);
    if (e.err != ERR_OK && !m.cont_on_err) begin
      // error-halt: accepted work finishes, nothing after it need be accepted
      m.relax_after(e.seq);
    end
  endfunction

  // The chain's EOP descriptor is in: break it if longer than the prefetch depth, then
  // publish its packet (a chain without bytes sends nothing).
  virtual function void close_chain(ut_model_chan m);
    ut_exp_pkt p;
    bit        has_err;
    p            = m.open_pkt;
    m.open_pkt   = null;
    m.chain_open = 1'b0;
    if (p == null) return;
    has_err = 1'b0;
    foreach (p.descs[k]) if (p.descs[k].err != ERR_OK) has_err = 1'b1;
    if (cov != null) cov.sample_chain(p.descs.size(), has_err);
    if (p.descs.size() > PREFETCH) begin
      p.data.delete();
      foreach (p.descs[i]) begin
        p.descs[i].err       = ERR_CHAIN_LENGTH;
        p.descs[i].rec_bytes = 0;
        p.descs[i].data.delete();
        p.descs[i].pkt_off = 0;
      end
    end
    p.closed = 1'b1;
    if (p.data.size() > 0) begin
      m.pkt_q.push_back(p);
      m.pkts_predicted++;
    end
  endfunction

  // Write side (S2MM, MM2MM): not in this release of the engine. A descriptor posted to
  // such a channel is not accepted by the engine; the model predicts nothing for it.
  virtual function void predict_write_side(ut_model_chan m, ut_exp_desc e);
    ut_dv_report::error($sformatf("model: direction %s is not modeled in this release", m.dir.name()
                        ));
  endfunction

  // Coalescing by count: one interrupt per coal_count IRQ-flagged completions.
  virtual function void count_irq(ut_model_chan m, ut_exp_desc e);
    if (!e.d.irq) return;
    m.irq_flagged++;
    if (m.coal_count > 0 && (m.irq_flagged % m.coal_count) == 0) m.msi_expected++;
  endfunction

  // ------------------------------------------------------------ control
  virtual function void halt(int c);
    ch[c].relax(UT_EXP_HALT);
  endfunction

  virtual function void drain(int c);
    ch[c].relax(UT_EXP_DRAIN);
  endfunction

  // Abort or core reset: nothing of the channel is expected any more.
  virtual function void flush(int c);
    ch[c].flush();
  endfunction
endclass
