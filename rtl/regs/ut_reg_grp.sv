// ut_reg_grp: channel groups of the register bank (core domain): GRP_EN and GRP_MAP0/1 of
// the global page, the per-channel group tags that translate a group page's local channel
// number into a physical channel, the group registers of every group page (GINFO,
// GIRQ_CTRL, GIRQ_CAUSE, GERR_LOG) and the group level lines irq_grp.
// Access comes from the bank: the translation (grp_bank_xlat_oh) is combinational for the
// bank's decode stage (cycle 0) from registered tags; writes act in the bank's strobe
// cycle (cycle 1, registers visible in cycle 2); the group register read loads
// grp_bank_pg_rdata_s2 at the end of cycle 1; grp_bank_glb_rdata is the first read-mux
// level of the global group words, combinational in cycle 1.
// The tags follow the map and the enables one cycle after a write strobe. Error events
// are registered once and logged in their group's GERR_LOG one cycle later. irq_grp is
// registered: two cycles from a channel's status event, like the bank's irq.
module ut_reg_grp
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // global page access from the bank's strobe stage
    input logic bank_grp_glb_wr,  // write of the global page, this cycle
    input logic [PAGE_WORDS-1:0] bank_grp_word,  // one-hot word of the page
    input logic [31:0] bank_grp_wdata,
    input logic [3:0] bank_grp_strb,
    output logic [31:0] grp_bank_glb_rdata,  // global group words, first mux level
    // group register access (group page offsets 0x000 to 0x00F) from the strobe stage
    input logic bank_grp_pg_wr,
    input logic bank_grp_pg_rd,
    input logic [NUM_GROUPS-1:0] bank_grp_pg_oh,  // addressed group, enabled groups only
    output logic [31:0] grp_bank_pg_rdata_s2,  // group register read data, registered
    // translation of a channel sub-page for the bank's decode stage (combinational)
    input logic [GRP_W-1:0] bank_grp_xlat_grp,
    input logic [CH_W-1:0] bank_grp_xlat_lch,  // local channel number
    output logic [NUM_CH-1:0] grp_bank_xlat_oh,  // the channel, or none
    // map state for the bank's decode and its checker
    output logic [NUM_GROUPS-1:0] grp_bank_en,
    output logic [NUM_CH-1:0] grp_bank_member,
    output logic [NUM_CH-1:0][GRP_W-1:0] grp_bank_group,
    // channel state, pending interrupts and error events
    input chan_state_e [NUM_CH-1:0] ctl_regs_state,
    input logic [NUM_CH-1:0] bank_grp_irq_pend,  // IRQ_STATUS non-zero and IRQ_EN
    input logic fetch_all_err_valid,
    input err_event_t fetch_all_err,
    input logic cpl_all_err_valid,
    input err_event_t cpl_all_err,
    // group level lines
    output logic [NUM_GROUPS-1:0] irq_grp
);

  // ---------------------------------------------------------------- elaboration checks
  if (NUM_GROUPS < 1 || NUM_GROUPS > MAP_MAX_GROUPS) begin : g_chk_groups
    $fatal(1, "NUM_GROUPS must be 1 to MAP_MAX_GROUPS");
  end
  // Every value of a map field's GRP_W implemented bits must name a group: the group
  // vectors are indexed by the field without a range compare.
  if (NUM_GROUPS != (1 << GRP_W)) begin : g_chk_groups_pow2
    $fatal(1, "NUM_GROUPS must be a power of two, at least 2");
  end
  if (GRP_W > GRP_MAP_GROUP_W || GRP_W > GINFO_GROUP_W) begin : g_chk_grp_w
    $fatal(1, "GRP_W exceeds the GROUP fields");
  end
  if (CH_W > GERR_LOG_LCHAN_W || NUM_CH > MAP_MAX_CH) begin : g_chk_ch_w
    $fatal(1, "the local channel number does not fit GERR_LOG.LCHAN");
  end

  localparam int W_GRP_CAP = int'(REG_GRP_CAP) / 4;
  localparam int W_GRP_EN = int'(REG_GRP_EN) / 4;
  localparam int W_GRP_MAP0 = int'(REG_GRP_MAP0) / 4;
  localparam int W_GRP_IRQ = int'(REG_GRP_IRQ_STATUS) / 4;
  localparam int W_GINFO = int'(GP_GINFO) / 4;
  localparam int W_GIRQ_CTRL = int'(GP_GIRQ_CTRL) / 4;
  localparam int W_GIRQ_CAUSE = int'(GP_GIRQ_CAUSE) / 4;
  localparam int W_GERR_LOG = int'(GP_GERR_LOG) / 4;

  // ---------------------------------------------------------------- enables and map
  logic [NUM_GROUPS-1:0]            en_q;
  logic [    NUM_CH-1:0]            member_q;
  logic [    NUM_CH-1:0][GRP_W-1:0] group_q;
  logic                             en_wr;

  assign en_wr = bank_grp_glb_wr && bank_grp_word[W_GRP_EN] && bank_grp_strb[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_q <= '0;
    end else if (en_wr) begin
      en_q <= bank_grp_wdata[NUM_GROUPS-1:0];
    end
  end

  // A channel's field is written only while the channel is STOPPED; otherwise it keeps its
  // value. The state leaves STOPPED only on run_set, itself from a register write, so a
  // map write never races a start.
  for (genvar c = 0; c < NUM_CH; c++) begin : g_map
    localparam int REG = c / GRP_MAP_CH_PER_REG;
    localparam int LSB = GRP_MAP_FIELD_W * (c % GRP_MAP_CH_PER_REG);
    logic field_wr;

    assign field_wr = bank_grp_glb_wr && bank_grp_word[W_GRP_MAP0+REG] &&
                      bank_grp_strb[LSB/8] && (ctl_regs_state[c] == ST_STOPPED);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        member_q[c] <= 1'b0;
        group_q[c]  <= '0;
      end else if (field_wr) begin
        member_q[c] <= bank_grp_wdata[LSB+GRP_MAP_MEMBER];
        group_q[c]  <= bank_grp_wdata[LSB+GRP_MAP_GROUP_LSB+:GRP_W];
      end
    end
  end

  assign grp_bank_en     = en_q;
  assign grp_bank_member = member_q;
  assign grp_bank_group  = group_q;

  // ---------------------------------------------------------------- tags
  // Local number of channel c: the members of c's group below c. Pairwise GRP_W-bit
  // compares and a population count of at most NUM_CH - 1 bits, flop to flop.
  logic [NUM_CH-1:0]            tag_valid_d;
  logic [NUM_CH-1:0][ CH_W-1:0] tag_lidx_d;
  logic [NUM_CH-1:0]            tag_valid_q;
  logic [NUM_CH-1:0][GRP_W-1:0] tag_group_q;
  logic [NUM_CH-1:0][ CH_W-1:0] tag_lidx_q;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      tag_valid_d[c] = member_q[c] && en_q[group_q[c]];
      tag_lidx_d[c]  = '0;
      for (int b = 0; b < c; b++) begin
        tag_lidx_d[c] = tag_lidx_d[c] + CH_W'(member_q[b] && (group_q[b] == group_q[c]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
      tag_group_q <= '0;
      tag_lidx_q  <= '0;
    end else begin
      tag_valid_q <= tag_valid_d;
      tag_group_q <= group_q;
      tag_lidx_q  <= tag_lidx_d;
    end
  end

  // ---------------------------------------------------------------- translation
  // The local numbers of one group are distinct, so at most one channel matches.
  for (genvar c = 0; c < NUM_CH; c++) begin : g_xlat
    assign grp_bank_xlat_oh[c] = tag_valid_q[c] && (tag_group_q[c] == bank_grp_xlat_grp) &&
                                 (tag_lidx_q[c] == bank_grp_xlat_lch);
  end

  // ---------------------------------------------------------------- error events
  // Registered once; the group and local number of the event's channel are looked up in
  // the tags in the next cycle.
  logic       ev_fetch_valid_s1;
  logic       ev_cpl_valid_s1;
  err_event_t ev_fetch_s1;
  err_event_t ev_cpl_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_fetch_valid_s1 <= 1'b0;
      ev_cpl_valid_s1   <= 1'b0;
    end else begin
      ev_fetch_valid_s1 <= fetch_all_err_valid;
      ev_cpl_valid_s1   <= cpl_all_err_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_all_err_valid) ev_fetch_s1 <= fetch_all_err;
    if (cpl_all_err_valid) ev_cpl_s1 <= cpl_all_err;
  end

  logic             ev_fetch_in;
  logic             ev_cpl_in;
  logic [GRP_W-1:0] ev_fetch_grp;
  logic [GRP_W-1:0] ev_cpl_grp;
  logic [ CH_W-1:0] ev_fetch_lidx;
  logic [ CH_W-1:0] ev_cpl_lidx;

  assign ev_fetch_in   = ev_fetch_valid_s1 && tag_valid_q[ev_fetch_s1.chan];
  assign ev_cpl_in     = ev_cpl_valid_s1 && tag_valid_q[ev_cpl_s1.chan];
  assign ev_fetch_grp  = tag_group_q[ev_fetch_s1.chan];
  assign ev_cpl_grp    = tag_group_q[ev_cpl_s1.chan];
  assign ev_fetch_lidx = tag_lidx_q[ev_fetch_s1.chan];
  assign ev_cpl_lidx   = tag_lidx_q[ev_cpl_s1.chan];

  // ---------------------------------------------------------------- group registers
  logic [31:0] acc_byte_mask;

  assign acc_byte_mask = {
    {8{bank_grp_strb[3]}}, {8{bank_grp_strb[2]}}, {8{bank_grp_strb[1]}}, {8{bank_grp_strb[0]}}
  };

  logic [NUM_GROUPS-1:0]            girq_en_q;
  logic [NUM_GROUPS-1:0]            gerr_en_q;
  logic [NUM_GROUPS-1:0]            log_valid_q;
  err_e [NUM_GROUPS-1:0]            log_code_q;
  logic [NUM_GROUPS-1:0][ CH_W-1:0] log_lchan_q;
  logic [NUM_GROUPS-1:0][IDX_W-1:0] log_index_q;
  logic [NUM_GROUPS-1:0]            grp_pend;
  logic [NUM_GROUPS-1:0]            irq_grp_q;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_grp
    logic ctrl_wr;
    logic log_clear;
    logic fetch_hit;
    logic cpl_hit;
    logic log_take;

    assign ctrl_wr   = bank_grp_pg_wr && bank_grp_pg_oh[g] && bank_grp_word[W_GIRQ_CTRL] &&
                       bank_grp_strb[0];
    assign log_clear = bank_grp_pg_wr && bank_grp_pg_oh[g] && bank_grp_word[W_GERR_LOG] &&
                       acc_byte_mask[GERR_LOG_VALID] && bank_grp_wdata[GERR_LOG_VALID];
    assign fetch_hit = ev_fetch_in && (ev_fetch_grp == GRP_W'(g));
    assign cpl_hit = ev_cpl_in && (ev_cpl_grp == GRP_W'(g));
    assign log_take = (fetch_hit || cpl_hit) && (!log_valid_q[g] || log_clear);

    // A disabled group's registers are held at their reset values.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        girq_en_q[g] <= 1'b0;
        gerr_en_q[g] <= 1'b0;
      end else if (!en_q[g]) begin
        girq_en_q[g] <= 1'b0;
        gerr_en_q[g] <= 1'b0;
      end else if (ctrl_wr) begin
        girq_en_q[g] <= bank_grp_wdata[GIRQ_CTRL_IRQ_EN];
        gerr_en_q[g] <= bank_grp_wdata[GIRQ_CTRL_ERR_EN];
      end
    end

    // First error event of the group's channels; the completion writer's event wins a
    // same-cycle tie (as in the channel's ERR_LOG). An event in the clearing cycle is kept.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        log_valid_q[g] <= 1'b0;
        log_code_q[g]  <= ERR_OK;
        log_lchan_q[g] <= '0;
        log_index_q[g] <= '0;
      end else if (!en_q[g]) begin
        log_valid_q[g] <= 1'b0;
        log_code_q[g]  <= ERR_OK;
        log_lchan_q[g] <= '0;
        log_index_q[g] <= '0;
      end else if (log_take) begin
        log_valid_q[g] <= 1'b1;
        log_code_q[g]  <= cpl_hit ? ev_cpl_s1.code : ev_fetch_s1.code;
        log_lchan_q[g] <= cpl_hit ? ev_cpl_lidx : ev_fetch_lidx;
        log_index_q[g] <= cpl_hit ? ev_cpl_s1.index : ev_fetch_s1.index;
      end else if (log_clear) begin
        log_valid_q[g] <= 1'b0;
      end
    end

    // Pending channels of the group: IRQ_SUMMARY bits of the channels tagged with g.
    always_comb begin
      grp_pend[g] = 1'b0;
      for (int c = 0; c < NUM_CH; c++) begin
        grp_pend[g] = grp_pend[g] ||
                      (bank_grp_irq_pend[c] && tag_valid_q[c] && (tag_group_q[c] == GRP_W'(g)));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        irq_grp_q[g] <= 1'b0;
      end else begin
        irq_grp_q[g] <= en_q[g] &&
                        ((girq_en_q[g] && grp_pend[g]) || (gerr_en_q[g] && log_valid_q[g]));
      end
    end
  end

  assign irq_grp = irq_grp_q;

  // ---------------------------------------------------------------- group register read
  // Only the addressed group's words are formed: its members (one-hot group select of each
  // channel's tag), their count, and the cause bit of each local number.
  logic [    NUM_CH-1:0]       sel_member;
  logic [    NUM_CH-1:0]       sel_cause;
  logic [     GRP_W-1:0]       sel_group;
  logic [          31:0]       sel_ctrl;
  logic [          31:0]       sel_log;
  logic [PAGE_WORDS-1:0][31:0] pg_word;
  logic [          31:0]       pg_rdata;

  always_comb begin
    sel_member = '0;
    sel_cause  = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      sel_member[c] = tag_valid_q[c] && bank_grp_pg_oh[tag_group_q[c]];
    end
    for (int l = 0; l < NUM_CH; l++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        sel_cause[l] = sel_cause[l] ||
                       (sel_member[c] && bank_grp_irq_pend[c] && (tag_lidx_q[c] == CH_W'(l)));
      end
    end
  end

  always_comb begin
    sel_group = '0;
    sel_ctrl  = '0;
    sel_log   = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (bank_grp_pg_oh[g]) begin
        sel_group                                  = sel_group | GRP_W'(g);
        sel_ctrl[GIRQ_CTRL_IRQ_EN]                 = girq_en_q[g];
        sel_ctrl[GIRQ_CTRL_ERR_EN]                 = gerr_en_q[g];
        sel_log[GERR_LOG_CODE_LSB+:ERR_LOG_CODE_W] = log_code_q[g];
        sel_log[GERR_LOG_VALID]                    = log_valid_q[g];
        sel_log[GERR_LOG_LCHAN_LSB+:CH_W]          = log_lchan_q[g];
        sel_log[GERR_LOG_INDEX_LSB+:IDX_W]         = log_index_q[g];
      end
    end
  end

  always_comb begin
    pg_word                                      = '0;
    pg_word[W_GINFO][GINFO_NCH_LSB+:GINFO_NCH_W] = GINFO_NCH_W'($countones(sel_member));
    pg_word[W_GINFO][GINFO_GROUP_LSB+:GRP_W]     = sel_group;
    pg_word[W_GIRQ_CTRL]                         = sel_ctrl;
    pg_word[W_GIRQ_CAUSE][NUM_CH-1:0]            = sel_cause;
    pg_word[W_GERR_LOG]                          = sel_log;
  end

  always_comb begin
    pg_rdata = '0;
    for (int w = 0; w < PAGE_WORDS; w++) begin
      pg_rdata = pg_rdata | (pg_word[w] & {32{bank_grp_word[w]}});
    end
  end

  always_ff @(posedge clk) begin
    if (bank_grp_pg_rd) grp_bank_pg_rdata_s2 <= pg_rdata;
  end

  // ---------------------------------------------------------------- global words
  logic [PAGE_WORDS-1:0][31:0] glb_word;

  always_comb begin
    glb_word                            = '0;
    glb_word[W_GRP_CAP]                 = 32'(NUM_GROUPS) << GRP_CAP_NUM_GROUPS_LSB;
    glb_word[W_GRP_EN][NUM_GROUPS-1:0]  = en_q;
    glb_word[W_GRP_IRQ][NUM_GROUPS-1:0] = irq_grp_q;
    for (int c = 0; c < NUM_CH; c++) begin
      glb_word[W_GRP_MAP0+c/GRP_MAP_CH_PER_REG]
              [GRP_MAP_FIELD_W*(c%GRP_MAP_CH_PER_REG)+GRP_MAP_MEMBER] = member_q[c];
      glb_word[W_GRP_MAP0+c/GRP_MAP_CH_PER_REG]
              [GRP_MAP_FIELD_W*(c%GRP_MAP_CH_PER_REG)+GRP_MAP_GROUP_LSB+:GRP_W] = group_q[c];
    end
  end

  always_comb begin
    grp_bank_glb_rdata = '0;
    for (int w = 0; w < PAGE_WORDS; w++) begin
      grp_bank_glb_rdata = grp_bank_glb_rdata | (glb_word[w] & {32{bank_grp_word[w]}});
    end
  end

endmodule
