// ut_in_beat: one ingress beat as the specification has the ingress port hand it to the
// write side (Ingress port, TKEEP): count = the leading ones of TKEEP, the bytes of those
// lanes, TLAST, and keep_err = the beat is not packed (zeros below a one, or a beat before
// TLAST that is not full). from_stream() derives it from a beat as driven, independently of
// the engine; off counts the bytes of the beat already placed by the model.
class ut_in_beat;
  byte unsigned data                                            [$];
  int           count;
  bit           last;
  bit           keep_err;
  bit           hole;  // a TKEEP one above the leading ones
  int           off;
  int           pkt_id;  // running packet number of the channel
  bit           pkt_first;

  static function ut_in_beat from_stream(logic [ut_cfg_pkg::STREAM_W-1:0] d,
                                         logic [ut_cfg_pkg::STREAM_W/8-1:0] keep, bit last);
    ut_in_beat b;
    int        w;
    bit        hole;
    b       = new();
    w       = ut_cfg_pkg::STREAM_W / 8;
    b.last  = last;
    b.count = 0;
    while (b.count < w && keep[b.count]) b.count++;
    hole = 1'b0;
    for (int l = b.count; l < w; l++) if (keep[l]) hole = 1'b1;
    b.hole     = hole;
    b.keep_err = hole || (!last && b.count != w);
    for (int l = 0; l < b.count; l++) b.data.push_back(d[8*l+:8]);
    return b;
  endfunction

  function string sprint();
    return
        $sformatf("beat count=%0d last=%0d keep_err=%0d (%0d placed)", count, last, keep_err, off);
  endfunction
endclass
