// ut_axis_collect: stream observer that rebuilds packets per TID from the accepted beats
// (self-tests of the stream agents). Counts packets and the packet boundaries at which the
// TID changed. A TKEEP-zero TLAST beat closes the open packet of its TID and marks it as
// truncated by a drain; one that finds no packet open is counted as stray (the sink's
// checks report it).
class ut_axis_collect extends ut_axis_observer;
  ut_axis_pkt       got         [16] [$];
  int               pkts;
  int               interleaved;
  int               null_closes;
  int               stray_nulls;
  local ut_axis_pkt cur         [16];
  local int         last_tid              = -1;

  virtual function void beat(string port, int tid, logic [ut_cfg_pkg::STREAM_W-1:0] data,
                             logic [ut_cfg_pkg::STREAM_W/8-1:0] keep, bit last,
                             longint unsigned cycle);
    if (keep == '0 && cur[tid] == null) begin
      stray_nulls++;
      return;
    end
    if (cur[tid] == null) begin
      cur[tid]             = new(tid);
      cur[tid].first_cycle = cycle;
      if (last_tid >= 0 && last_tid != tid) interleaved++;
    end
    for (int l = 0; l < ut_cfg_pkg::STREAM_W / 8; l++) begin
      if (keep[l]) cur[tid].data.push_back(data[8*l+:8]);
    end
    cur[tid].beats++;
    if (last) begin
      if (keep == '0) begin
        cur[tid].null_closed = 1'b1;
        null_closes++;
      end
      cur[tid].last_cycle = cycle;
      got[tid].push_back(cur[tid]);
      cur[tid] = null;
      pkts++;
      last_tid = tid;
    end
  endfunction
endclass
