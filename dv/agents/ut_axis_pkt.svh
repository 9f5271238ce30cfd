// ut_axis_pkt: one AXI4-Stream packet (bytes in order, TID or TDEST) with the cycles of its
// first and last beat; null_closed marks a packet that ended with a TKEEP-zero beat (a
// packet truncated by a drain).
class ut_axis_pkt;
  byte unsigned    data        [$];
  int              tid;
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  int              beats;
  bit              null_closed;

  function new(int tid = 0);
    this.tid = tid;
  endfunction

  function string sprint();
    return $sformatf("packet tid=%0d %0d bytes%s", tid, data.size(),
                     null_closed ? " (closed by a drain)" : "");
  endfunction
endclass
