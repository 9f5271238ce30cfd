// ut_axi_burst: one AXI4 read or write burst as the memory model saw it.
// Address-channel fields, the cycles of the address valid, handshake and completion, and
// for writes the data and strobes of every beat and the B response sent; for reads taken by
// the self-test manager, the data and response of every beat.
class ut_axi_burst;
  bit is_write;
  int seq;  // acceptance order on its port and channel
  logic [ut_pkg::AXI_ID_W-1:0] id;
  longint unsigned addr;
  int len;  // AxLEN + 1 beats
  logic [2:0] size;
  logic [1:0] burst;
  logic lock;
  logic [3:0] cache;
  logic [2:0] prot;
  logic [3:0] qos;
  longint unsigned valid_cycle;  // first cycle with AxVALID for this burst
  longint unsigned accept_cycle;  // address handshake
  longint unsigned ready_cycle;  // first cycle a response may be sent
  longint unsigned done_cycle;  // last R beat or B handshake
  int beats_done;
  logic [1:0] resp;  // B response (writes)
  logic [ut_cfg_pkg::DATA_W-1:0] wdata[$];
  logic [ut_pkg::DATA_BYTES-1:0] wstrb[$];
  logic [ut_cfg_pkg::DATA_W-1:0] rdata[$];  // read data as a manager received it
  logic [1:0] rresp[$];

  function bit is_fixed();
    return burst == ut_pkg::AXI_BURST_FIXED;
  endfunction

  // Address of beat i (FIXED: every beat at the address; INCR: aligned address + i words).
  function longint unsigned beat_addr(int i, int bytes_per_beat);
    longint unsigned aligned;
    aligned = addr & ~(64'(bytes_per_beat) - 1);
    if (is_fixed()) return addr;
    if (i == 0) return addr;
    return aligned + longint'(i) * longint'(bytes_per_beat);
  endfunction

  function string sprint();
    return $sformatf(
        "%s id=%0d addr=0x%0h beats=%0d %s",
        is_write ? "AW" : "AR",
        id,
        addr,
        len,
        is_fixed() ? "FIXED" : (burst == ut_pkg::AXI_BURST_INCR ? "INCR" : "WRAP/reserved")
    );
  endfunction
endclass
