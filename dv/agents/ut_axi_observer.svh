// ut_axi_observer: listener of the AXI4 memory model's events (monitors, scoreboards,
// coverage, measurements). Every method has an empty default body; a listener overrides
// the events it needs. Called in the cycle of the handshake, with its cycle number.
class ut_axi_observer;
  // Address handshake of a read burst.
  virtual function void ar_accepted(string port, ut_axi_burst b);
  endfunction
  // R beat accepted by the manager (beat index, response, data as sent).
  virtual function void r_beat(string port, ut_axi_burst b, int beat, logic [1:0] resp,
                               logic [ut_cfg_pkg::DATA_W-1:0] data, longint unsigned cycle);
  endfunction
  // Address handshake of a write burst.
  virtual function void aw_accepted(string port, ut_axi_burst b);
  endfunction
  // All W beats of a write burst are in (data and strobes in b); resp is the B to come.
  virtual function void write_done(string port, ut_axi_burst b, longint unsigned cycle);
  endfunction
  // B handshake of a write burst.
  virtual function void b_done(string port, ut_axi_burst b, longint unsigned cycle);
  endfunction
  // The port saw its reset.
  virtual function void port_reset(string port, longint unsigned cycle);
  endfunction
endclass
