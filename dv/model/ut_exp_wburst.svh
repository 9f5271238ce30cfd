// ut_exp_wburst: one expected write burst of an S2MM descriptor on the data port, from the
// write burst plan of the specification (rows split at 4 KB and burst-limit boundaries and
// at row ends; a keyhole destination in FIXED bursts at its word address with the bytes
// from lane 0). addr is AWADDR (the first byte, or the word address for FIXED); nbytes the
// plan's bytes, fill the bytes it received (fewer when the packet ended in it: the burst is
// trimmed). data holds the bytes, pre the memory bytes before the write (image check).
// resp is the data port's answer to the burst (its error ranges); keep_err marks a burst
// holding bytes of a beat whose TKEEP was not packed. The memory scoreboard fills in the
// cycles it was seen and answered.
class ut_exp_wburst;
  ut_exp_desc desc;
  int chan;
  int seq;  // running burst number of the channel
  longint unsigned addr;
  int nbytes;
  int fill;
  bit fixed;
  byte unsigned data[$];
  byte unsigned pre[$];
  bit keep_err;
  logic [1:0] resp;
  int win = -1;  // keyhole window of a FIXED burst, or -1
  longint unsigned win_off;  // offset of its first byte in the window's backing range
  logic [3:0] cache = 4'h3;  // the channel's AXI_ATTR
  logic [2:0] prot;
  logic [3:0] qos;
  // filled in by the memory scoreboard
  bit seen;
  bit answered;
  longint unsigned b_cycle;

  localparam longint unsigned W = 64'(ut_pkg::DATA_BYTES);

  // Data beats of the burst (AWLEN + 1).
  function int beats();
    if (fixed) return (fill + int'(W) - 1) / int'(W);
    return (int'(addr % W) + fill + int'(W) - 1) / int'(W);
  endfunction

  // The port commits the bytes (OKAY or EXOKAY).
  function bit committed();
    return resp == ut_pkg::AXI_RESP_OKAY || resp == ut_pkg::AXI_RESP_EXOKAY;
  endfunction

  // Lane and beat of byte i of the burst.
  function void place(int i, output int beat, output int lane);
    if (fixed) begin
      beat = i / int'(W);
      lane = i % int'(W);
    end else begin
      beat = (int'(addr % W) + i) / int'(W);
      lane = int'((addr + 64'(i)) % W);
    end
  endfunction

  // Memory address of byte i (FIXED: the window's backing range, else the word's lane).
  function longint unsigned byte_addr(ut_mem mem, int i);
    if (!fixed) return addr + 64'(i);
    if (win >= 0) return mem.windows[win].base + win_off + 64'(i);
    return addr + 64'(i % int'(W));
  endfunction

  // Expected WSTRB of beat k.
  function logic [ut_pkg::DATA_BYTES-1:0] strb(int k);
    logic [ut_pkg::DATA_BYTES-1:0] s;
    int                            bt;
    int                            ln;
    s = '0;
    for (int i = 0; i < fill; i++) begin
      place(i, bt, ln);
      if (bt == k) s[ln] = 1'b1;
    end
    return s;
  endfunction

  function string sprint();
    return $sformatf(
        "ch%0d burst %0d %s 0x%0h %0d of %0d bytes, %0d beats%s resp %0d",
        chan,
        seq,
        fixed ? "FIXED" : "INCR",
        addr,
        fill,
        nbytes,
        beats(),
        keep_err ? " keep_err" : "",
        resp
    );
  endfunction
endclass
