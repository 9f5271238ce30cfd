// ut_exp_pkt: one expected egress packet of a channel: the descriptors of its chain in
// order and the bytes they send (concatenated). A packet is complete (closed) when the
// chain's EOP descriptor has been predicted; only closed packets may appear at egress.
// cut_off is set by the egress scoreboard when a halt closes the packet early, or when a
// drain closes it with a null beat (bytes sent before the close).
class ut_exp_pkt;
  int           chan;
  int           id;  // running packet number of the channel
  ut_exp_desc   descs                                       [$];
  byte unsigned data                                        [$];
  bit           closed;
  int           cut_off                                          = -1;

  function new(int chan, int id);
    this.chan = chan;
    this.id   = id;
  endfunction

  function string sprint();
    return $sformatf(
        "ch%0d packet %0d: %0d descriptors, %0d bytes%s",
        chan,
        id,
        descs.size(),
        data.size(),
        closed ? "" : " (chain open)"
    );
  endfunction
endclass
