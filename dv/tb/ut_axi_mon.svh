// ut_axi_mon: monitor of both AXI ports for measurements and coverage.
// Keeps, per channel (ARID), the cycles of the descriptor-port AR handshakes and last R
// beats and of the data-port AR handshakes with their bursts, and counts the data-port
// bursts in flight per channel, and the descriptor-port write bursts (records and MSIs).
// Samples coverage of response codes and of channels and bursts in flight.
class ut_axi_mon extends ut_axi_observer;
  ut_cov cov;
  string desc_port = "desc";
  string data_port = "data";
  longint unsigned desc_ar_cycle[ut_cfg_pkg::NUM_CH][$];
  longint unsigned desc_rlast_cycle[ut_cfg_pkg::NUM_CH][$];
  longint unsigned data_ar_cycle[ut_cfg_pkg::NUM_CH][$];
  ut_axi_burst data_ar[ut_cfg_pkg::NUM_CH][$];
  int inflight[ut_cfg_pkg::NUM_CH];
  int inflight_total;
  int resp_count[4];
  ut_axi_burst desc_aw[$];  // descriptor-port AW handshakes, in order

  virtual function void ar_accepted(string port, ut_axi_burst b);
    int c;
    int chans;
    c = int'(b.id);
    if (c >= ut_cfg_pkg::NUM_CH) return;  // the port's checks report the ID
    if (port == desc_port) begin
      desc_ar_cycle[c].push_back(b.accept_cycle);
    end else if (port == data_port) begin
      data_ar_cycle[c].push_back(b.accept_cycle);
      data_ar[c].push_back(b);
      inflight[c]++;
      inflight_total++;
      chans = 0;
      foreach (inflight[i]) if (inflight[i] > 0) chans++;
      if (cov != null) cov.sample_inflight(chans, inflight_total);
    end
  endfunction

  virtual function void aw_accepted(string port, ut_axi_burst b);
    if (port == desc_port) desc_aw.push_back(b);
  endfunction

  virtual function void r_beat(string port, ut_axi_burst b, int beat, logic [1:0] resp,
                               logic [ut_cfg_pkg::DATA_W-1:0] data, longint unsigned cycle);
    int c;
    c = int'(b.id);
    if (c >= ut_cfg_pkg::NUM_CH) return;
    if (port == desc_port) begin
      if (beat == b.len - 1) desc_rlast_cycle[c].push_back(cycle);
    end else if (port == data_port) begin
      resp_count[resp]++;
      if (cov != null) cov.sample_resp(resp, beat, b.len);
      if (beat == b.len - 1) begin
        inflight[c]--;
        inflight_total--;
      end
    end
  endfunction

  virtual function void port_reset(string port, longint unsigned cycle);
    if (port != data_port) return;
    foreach (inflight[i]) inflight[i] = 0;
    inflight_total = 0;
  endfunction

  // First data-port AR handshake of channel c at or after cycle t; -1 if none.
  function longint first_data_ar_after(int c, longint unsigned t);
    foreach (data_ar_cycle[c][i]) begin
      if (data_ar_cycle[c][i] >= t) return longint'(data_ar_cycle[c][i]);
    end
    return -1;
  endfunction

  function longint first_desc_ar_after(int c, longint unsigned t);
    foreach (desc_ar_cycle[c][i]) begin
      if (desc_ar_cycle[c][i] >= t) return longint'(desc_ar_cycle[c][i]);
    end
    return -1;
  endfunction

  function void clear();
    foreach (desc_ar_cycle[c]) begin
      desc_ar_cycle[c].delete();
      desc_rlast_cycle[c].delete();
      data_ar_cycle[c].delete();
      data_ar[c].delete();
    end
    foreach (resp_count[i]) resp_count[i] = 0;
    desc_aw.delete();
  endfunction
endclass
