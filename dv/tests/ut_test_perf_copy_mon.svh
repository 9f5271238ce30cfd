// ut_test_perf_copy_mon: data-port measurements of the copy-path tests, per channel (AXI
// ID): read bursts and R beats with the cycles of the first AR handshake and the last R
// beat, write bursts and W beats (counted when a burst's data is in) with the cycles of the
// first AW handshake and the last B, B handshakes, and the AW handshakes of the port in
// order. clear_chan() starts one channel's figures over; the AW order is kept until
// clear_aw().
class ut_test_perf_copy_mon extends ut_axi_observer;
  string           port_name                                                  = "data";
  int              rd_bursts[NUM_CH];
  int              rd_beats [NUM_CH];
  longint unsigned first_ar [NUM_CH];
  longint unsigned last_r   [NUM_CH];
  int              wr_bursts[NUM_CH];
  int              wr_beats [NUM_CH];
  longint unsigned first_aw [NUM_CH];
  longint unsigned last_b   [NUM_CH];
  int              b_count  [NUM_CH];
  bit              seen_ar  [NUM_CH];
  bit              seen_aw  [NUM_CH];
  ut_axi_burst     aw_order [     $];  // AW handshakes of the port, in order

  function void clear_chan(int c);
    rd_bursts[c] = 0;
    rd_beats[c]  = 0;
    first_ar[c]  = 0;
    last_r[c]    = 0;
    wr_bursts[c] = 0;
    wr_beats[c]  = 0;
    first_aw[c]  = 0;
    last_b[c]    = 0;
    b_count[c]   = 0;
    seen_ar[c]   = 1'b0;
    seen_aw[c]   = 1'b0;
  endfunction

  function void clear_aw();
    aw_order.delete();
  endfunction

  virtual function void ar_accepted(string port, ut_axi_burst b);
    int c;
    c = int'(b.id);
    if (port != port_name || c >= NUM_CH) return;
    if (!seen_ar[c]) first_ar[c] = b.accept_cycle;
    seen_ar[c] = 1'b1;
    rd_bursts[c]++;
  endfunction

  virtual function void r_beat(string port, ut_axi_burst b, int beat, logic [1:0] resp,
                               logic [ut_cfg_pkg::DATA_W-1:0] data, longint unsigned cycle);
    int c;
    c = int'(b.id);
    if (port != port_name || c >= NUM_CH) return;
    rd_beats[c]++;
    last_r[c] = cycle;
  endfunction

  virtual function void aw_accepted(string port, ut_axi_burst b);
    int c;
    c = int'(b.id);
    if (port != port_name || c >= NUM_CH) return;
    if (!seen_aw[c]) first_aw[c] = b.accept_cycle;
    seen_aw[c] = 1'b1;
    wr_bursts[c]++;
    aw_order.push_back(b);
  endfunction

  virtual function void write_done(string port, ut_axi_burst b, longint unsigned cycle);
    int c;
    c = int'(b.id);
    if (port != port_name || c >= NUM_CH) return;
    wr_beats[c] += b.wdata.size();
  endfunction

  virtual function void b_done(string port, ut_axi_burst b, longint unsigned cycle);
    int c;
    c = int'(b.id);
    if (port != port_name || c >= NUM_CH) return;
    b_count[c]++;
    last_b[c] = cycle;
  endfunction

  // Cycles from the first AR handshake to the last B of channel c (both counted).
  function longint unsigned copy_span(int c);
    if (!seen_ar[c] || b_count[c] == 0 || last_b[c] < first_ar[c]) return 0;
    return last_b[c] - first_ar[c] + 1;
  endfunction
endclass
