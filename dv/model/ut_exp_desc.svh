// ut_exp_desc: the model's prediction for one posted descriptor: its ring position and lap
// phase, the completion code and byte count of its record, the egress bytes it sends, its
// packet, and the state the scoreboards fill in (bytes sent, cycle of its last egress
// byte, record seen). optional marks a descriptor that a halt, an error-halt or a drain may
// leave unaccepted.
class ut_exp_desc;
  int chan;
  int seq;  // running descriptor number of the channel
  int index;  // ring index
  bit phase;  // lap parity
  ut_desc d;
  err_e err;
  longint unsigned rec_bytes;
  byte unsigned data[$];  // bytes this descriptor sends (empty without a read)
  ut_exp_pkt pkt;
  int pkt_off;  // offset of its first byte in the packet
  bit optional;
  // filled in by the scoreboards
  bit egress_done;  // every byte accepted by the sink
  longint unsigned egress_cycle;  // cycle of the beat with its last byte
  bit recorded;

  function ut_cpl_rec rec();
    ut_cpl_rec r;
    r            = new();
    r.bytes      = rec_bytes;
    r.phase      = phase;
    r.eop        = d.eop;
    r.err        = err;
    r.desc_index = 16'(index);
    r.user_tag   = d.user_tag;
    return r;
  endfunction

  function string sprint();
    return $sformatf(
        "ch%0d desc %0d (index %0d phase %0d) err=%0d bytes=%0d%s",
        chan,
        seq,
        index,
        phase,
        err,
        rec_bytes,
        optional ? " optional" : ""
    );
  endfunction
endclass
