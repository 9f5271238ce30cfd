// ut_axis_pkt: one AXI4-Stream packet (bytes in order, TID or TDEST) with the cycles of its
// first and last beat; null_closed marks a packet that ended with a TKEEP-zero beat (a
// packet truncated by a drain).
// As ingress stimulus it also describes the beats a source sends (beat_of()): beat k
// carries bytes k*W to k*W+W-1 in lanes 0 up, TKEEP set on the lanes that hold bytes;
// empty_last adds a TKEEP-zero TLAST beat after the bytes (a packet of no byte is that beat
// alone); keep_beat replaces the TKEEP of one beat by keep_val (holes, a short beat before
// TLAST); pause_beat holds that beat back until released is set (mid-packet control).
class ut_axis_pkt;
  byte unsigned                                 data                         [$];
  int                                           tid;
  longint unsigned                              first_cycle;
  longint unsigned                              last_cycle;
  int                                           beats;
  bit                                           null_closed;
  // ingress stimulus shape
  bit                                           empty_last;
  int                                           keep_beat                         = -1;
  logic            [ut_cfg_pkg::STREAM_W/8-1:0] keep_val;
  int                                           pause_beat                        = -1;
  bit                                           released;
  bit                                           done;  // every beat accepted

  function new(int tid = 0);
    this.tid = tid;
  endfunction

  // Beats the source sends for this packet.
  function int num_beats();
    int w;
    int n;
    w = ut_cfg_pkg::STREAM_W / 8;
    n = (data.size() + w - 1) / w;
    if (empty_last || n == 0) n++;
    return n;
  endfunction

  // Beat k as driven: data lanes, TKEEP and TLAST.
  function void beat_of(input int k, output logic [ut_cfg_pkg::STREAM_W-1:0] d,
                        output logic [ut_cfg_pkg::STREAM_W/8-1:0] keep, output bit last);
    int w;
    w    = ut_cfg_pkg::STREAM_W / 8;
    d    = '0;
    keep = '0;
    for (int l = 0; l < w; l++) begin
      if (k * w + l < data.size()) begin
        d[8*l+:8] = data[k*w+l];
        keep[l]   = 1'b1;
      end
    end
    if (k == keep_beat) keep = keep_val;
    last = (k == num_beats() - 1);
  endfunction

  // The beat's TKEEP is not the packed form of the stream rules (all ones before TLAST;
  // lanes 0..n-1, n >= 1, on TLAST).
  function bit off_rule(int k);
    logic [  ut_cfg_pkg::STREAM_W-1:0] d;
    logic [ut_cfg_pkg::STREAM_W/8-1:0] keep;
    logic [  ut_cfg_pkg::STREAM_W/8:0] e;
    bit                                last;
    beat_of(k, d, keep, last);
    if (!last) return keep != '1;
    e = {1'b0, keep};
    return keep == '0 || ((e + 1'b1) & e) != '0;
  endfunction

  function string sprint();
    return $sformatf("packet tid=%0d %0d bytes%s", tid, data.size(),
                     null_closed ? " (closed by a drain)" : "");
  endfunction
endclass
