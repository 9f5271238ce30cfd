// ut_rate_obs: the bench's own count of each channel's regulated bursts (Registers, rate
// regulator registers: read bursts of MM2S and MM2MM, write bursts of S2MM). An observer of
// the data port: every AR handshake of channel c with the bytes of the descriptors of c that
// the burst carries (the overlap of the burst's byte range with the one-dimensional source
// ranges the test registered; every byte of the burst when none is registered), and every
// AW handshake with the bytes its WSTRB sets (known when its last W beat is in). Times are
// the address handshake cycles. Cleared by clear().
class ut_rate_obs extends ut_axi_observer;
  string data_port = "data";
  longint unsigned rd_cycle[ut_cfg_pkg::NUM_CH][$];
  int rd_bytes[ut_cfg_pkg::NUM_CH][$];
  ut_axi_burst wr_burst[ut_cfg_pkg::NUM_CH][$];
  // source ranges [lo, hi) per channel (one-dimensional, incrementing)
  longint unsigned src_lo[ut_cfg_pkg::NUM_CH][$];
  longint unsigned src_hi[ut_cfg_pkg::NUM_CH][$];

  function void add_src(int c, longint unsigned lo, longint unsigned nbytes);
    src_lo[c].push_back(lo);
    src_hi[c].push_back(lo + nbytes);
  endfunction

  function void clear();
    foreach (rd_cycle[c]) begin
      rd_cycle[c].delete();
      rd_bytes[c].delete();
      wr_burst[c].delete();
      src_lo[c].delete();
      src_hi[c].delete();
    end
  endfunction

  // Bytes of channel c's registered sources in [lo, hi).
  local function int overlap(int c, longint unsigned lo, longint unsigned hi);
    longint unsigned n;
    longint unsigned a;
    longint unsigned b;
    if (src_lo[c].size() == 0) return int'(hi - lo);
    n = 0;
    foreach (src_lo[c][i]) begin
      a = (lo > src_lo[c][i]) ? lo : src_lo[c][i];
      b = (hi < src_hi[c][i]) ? hi : src_hi[c][i];
      if (b > a) n += b - a;
    end
    return int'(n);
  endfunction

  virtual function void ar_accepted(string port, ut_axi_burst b);
    int              c;
    longint unsigned lo;
    longint unsigned hi;
    c = int'(b.id);
    if (port != data_port || c >= ut_cfg_pkg::NUM_CH) return;
    lo = b.addr;
    hi = (b.addr & ~(64'(DATA_BYTES) - 1)) + 64'(b.len) * 64'(DATA_BYTES);
    rd_cycle[c].push_back(b.accept_cycle);
    rd_bytes[c].push_back(overlap(c, lo, hi));
  endfunction

  virtual function void aw_accepted(string port, ut_axi_burst b);
    int c;
    c = int'(b.id);
    if (port != data_port || c >= ut_cfg_pkg::NUM_CH) return;
    wr_burst[c].push_back(b);
  endfunction

  // Bytes of write burst b (its WSTRB ones; 0 while its W beats are not all in).
  static function int strobed(ut_axi_burst b);
    int n;
    n = 0;
    foreach (b.wstrb[i]) n += $countones(b.wstrb[i]);
    return n;
  endfunction

  // The regulated bursts of channel c: read bursts (wr = 0) or write bursts (wr = 1), as
  // (cycle, bytes) lists.
  function void events(int c, bit wr, ref longint unsigned t[$], ref int n[$]);
    t.delete();
    n.delete();
    if (!wr) begin
      foreach (rd_cycle[c][i]) begin
        t.push_back(rd_cycle[c][i]);
        n.push_back(rd_bytes[c][i]);
      end
    end else begin
      foreach (wr_burst[c][i]) begin
        t.push_back(wr_burst[c][i].accept_cycle);
        n.push_back(strobed(wr_burst[c][i]));
      end
    end
  endfunction

  function longint unsigned total(int c, bit wr);
    longint unsigned t [$];
    int              n [$];
    longint unsigned s;
    events(c, wr, t, n);
    s = 0;
    foreach (n[i]) s += 64'(n[i]);
    return s;
  endfunction
endclass
