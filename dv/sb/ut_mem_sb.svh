// ut_mem_sb: scoreboard of the memory image written over the data port. The model lists
// the bytes it expects written (write path: S2MM and MM2MM); every byte the engine writes
// must be one of them with the expected value, and at the end every expected byte must be
// written. With no write-side channel, any data-port write is unexpected.
class ut_mem_sb extends ut_axi_observer;
  string        port_name                   = "data";
  byte unsigned exp_byte[longint unsigned];
  bit           got[longint unsigned];
  int           writes;

  function void expect_byte(longint unsigned a, byte unsigned v);
    exp_byte[a] = v;
  endfunction

  virtual function void write_done(string port, ut_axi_burst b, longint unsigned cycle);
    longint unsigned aligned;
    longint unsigned a;
    int              bpb;
    if (port != port_name) return;
    writes++;
    bpb     = ut_pkg::DATA_BYTES;
    aligned = b.addr & ~(64'(bpb) - 1);
    for (int i = 0; i < b.wstrb.size(); i++) begin
      for (int l = 0; l < bpb; l++) begin
        if (b.wstrb[i][l] !== 1'b1) continue;
        a = b.is_fixed() ? (aligned + 64'(l)) : (aligned + 64'(i * bpb + l));
        if (!exp_byte.exists(a)) begin
          ut_dv_report::error($sformatf(
                              "mem: unexpected data-port write to 0x%0h (%s)", a, b.sprint()));
          return;
        end
        if (exp_byte[a] != b.wdata[i][8*l+:8]) begin
          ut_dv_report::error(
              $sformatf(
              "mem: byte 0x%0h written 0x%02h, expected 0x%02h", a, b.wdata[i][8*l+:8], exp_byte[a]
              ));
        end
        got[a] = 1'b1;
      end
    end
  endfunction

  function void flush();
    exp_byte.delete();
    got.delete();
  endfunction

  function void end_check();
    foreach (exp_byte[a]) begin
      if (!got.exists(a)) begin
        ut_dv_report::error($sformatf("mem: expected write of byte 0x%0h missing", a));
        return;
      end
    end
  endfunction
endclass
