// ut_reg_grp_chk: assertions of the channel groups: the tags of one group have distinct
// local numbers below the group's member count; a map field changes only for a STOPPED
// channel; a group line is high only for an enabled group; a disabled group's GIRQ_CTRL
// and GERR_LOG hold their reset values. Bound into ut_reg_grp below.
module ut_reg_grp_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input chan_state_e [    NUM_CH-1:0]            ctl_regs_state,
    input logic        [NUM_GROUPS-1:0]            en_q,
    input logic        [    NUM_CH-1:0]            member_q,
    input logic        [    NUM_CH-1:0][GRP_W-1:0] group_q,
    input logic        [    NUM_CH-1:0]            tag_valid_q,
    input logic        [    NUM_CH-1:0][GRP_W-1:0] tag_group_q,
    input logic        [    NUM_CH-1:0][ CH_W-1:0] tag_lidx_q,
    input logic        [NUM_GROUPS-1:0]            girq_en_q,
    input logic        [NUM_GROUPS-1:0]            gerr_en_q,
    input logic        [NUM_GROUPS-1:0]            log_valid_q,
    input logic        [NUM_GROUPS-1:0]            irq_grp
);

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    a_map_stopped :
    assert property (@(posedge clk) disable iff (!rst_n) ($changed(
        member_q[c]
    ) || $changed(
        group_q[c]
    )) |-> $past(
        ctl_regs_state[c] == ST_STOPPED
    ))
    else $error("the group map of a channel that is not STOPPED changed");

    // Members of one group: local numbers distinct, each below the member count.
    for (genvar b = 0; b < c; b++) begin : g_pair
      a_lidx_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        (tag_valid_q[c] && tag_valid_q[b] && (tag_group_q[c] == tag_group_q[b])) |->
          (tag_lidx_q[c] > tag_lidx_q[b]))
      else $error("two channels of one group with local numbers out of physical order");
    end

    a_lidx_below_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      tag_valid_q[c] |-> (32'(tag_lidx_q[c]) < 32'($countones(
        tag_valid_q & chk_same_group(tag_group_q, tag_group_q[c])
    ))))
    else $error("a local number at or above the group's channel count");
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_grp
    a_line_enabled :
    assert property (@(posedge clk) disable iff (!rst_n) irq_grp[g] |-> $past(en_q[g]))
    else $error("a group line high for a disabled group");

    a_disabled_reset :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        !en_q[g]
    ) |-> (!girq_en_q[g] && !gerr_en_q[g] && !log_valid_q[g]))
    else $error("a disabled group's GIRQ_CTRL or GERR_LOG is not at its reset value");
  end

  // Channels whose tag names group grp.
  function automatic logic [NUM_CH-1:0] chk_same_group(input logic [NUM_CH-1:0][GRP_W-1:0] tags,
                                                       input logic [GRP_W-1:0] grp);
    for (int c = 0; c < NUM_CH; c++) chk_same_group[c] = (tags[c] == grp);
  endfunction

endmodule

bind ut_reg_grp ut_reg_grp_chk u_ut_reg_grp_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctl_regs_state(ctl_regs_state),
    .en_q          (en_q),
    .member_q      (member_q),
    .group_q       (group_q),
    .tag_valid_q   (tag_valid_q),
    .tag_group_q   (tag_group_q),
    .tag_lidx_q    (tag_lidx_q),
    .girq_en_q     (girq_en_q),
    .gerr_en_q     (gerr_en_q),
    .log_valid_q   (log_valid_q),
    .irq_grp       (irq_grp)
);
