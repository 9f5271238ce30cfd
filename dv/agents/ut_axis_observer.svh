// ut_axis_observer: listener of the beats a stream sink accepts. Called in the cycle of the
// handshake with the beat as sampled. Empty default bodies.
class ut_axis_observer;
  virtual function void beat(string port, int tid, logic [ut_cfg_pkg::STREAM_W-1:0] data,
                             logic [ut_cfg_pkg::STREAM_W/8-1:0] keep, bit last,
                             longint unsigned cycle);
  endfunction
  virtual function void port_reset(string port, longint unsigned cycle);
  endfunction
endclass
