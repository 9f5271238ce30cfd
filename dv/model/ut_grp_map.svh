// ut_grp_map: reference model of the channel-group map (Registers, "Channel groups"): the
// map field of every channel (MEMBER, GROUP) and the group enables as software wrote them,
// the reassignment rule (a write to the field of a channel that is not STOPPED is ignored),
// the local channel numbers (local channel l of group g is the (l+1)-th channel, in
// increasing physical number, with MEMBER = 1 and GROUP = g), GINFO, and the value GRP_MAP0 /
// GRP_MAP1 read back. A group page access of local number l reaches phys(g, l) when the
// group is enabled and l < nch(g), and no channel otherwise.
class ut_grp_map;
  bit member[ut_cfg_pkg::NUM_CH];
  int group[ut_cfg_pkg::NUM_CH];
  bit en[ut_cfg_pkg::NUM_GROUPS];

  localparam int GMASK = (1 << ut_pkg::GRP_W) - 1;

  // Apply a write of v to GRP_MAP<r> (all byte strobes) with stopped[c] the channels whose
  // STATE is STOPPED: a field of a channel that is not stopped keeps its value.
  function void write_map(int r, logic [31:0] v, bit stopped[ut_cfg_pkg::NUM_CH]);
    int c;
    for (int i = 0; i < 8; i++) begin
      c = 8 * r + i;
      if (c >= NUM_CH || !stopped[c]) continue;
      member[c] = v[4*i+3];
      group[c]  = int'(v[4*i+:3]) & GMASK;
    end
  endfunction

  function logic [31:0] map_value(int r);
    logic [31:0] v;
    int          c;
    v = 32'h0;
    for (int i = 0; i < 8; i++) begin
      c = 8 * r + i;
      if (c >= NUM_CH) continue;
      v[4*i+:3] = 3'(group[c] & GMASK);
      v[4*i+3]  = member[c];
    end
    return v;
  endfunction

  function logic [31:0] en_value();
    logic [31:0] v;
    v = 32'h0;
    foreach (en[g]) v[g] = en[g];
    return v;
  endfunction

  // Local number of channel c in its group (-1 when it is in none).
  function int local_of(int c);
    int l;
    if (!member[c]) return -1;
    l = 0;
    for (int k = 0; k < c; k++) if (member[k] && group[k] == group[c]) l++;
    return l;
  endfunction

  function int nch(int g);
    int n;
    n = 0;
    foreach (member[c]) if (member[c] && group[c] == g) n++;
    return n;
  endfunction

  // The physical channel that local number l of group g reaches (-1: none; the access
  // reads 0 and ignores writes).
  function int phys(int g, int l);
    if (g >= NUM_GROUPS || !en[g]) return -1;
    foreach (member[c]) if (member[c] && group[c] == g && local_of(c) == l) return c;
    return -1;
  endfunction

  // The group whose page reaches channel c (-1: none).
  function int group_of(int c);
    if (!member[c] || !en[group[c]]) return -1;
    return group[c];
  endfunction

  // GINFO of group g as it reads (0 for a disabled group: every mapped offset reads 0).
  function logic [31:0] ginfo(int g);
    if (!en[g]) return 32'h0;
    return (32'(g) << GINFO_GROUP_LSB) | 32'(nch(g));
  endfunction
endclass
