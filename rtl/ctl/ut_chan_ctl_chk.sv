// ut_chan_ctl_chk: assertions of the channel controller, per channel: legal state
// encoding; commands that match the state and exclude each other (accept never with
// drain); ring_reset one cycle long and only at the end of an abort; STOPPED entered only
// after two clear busy cycles in a state held for at least three cycles; RUNNING entered
// only on run_set; the error entry pulse with the entry into ERROR. Bound below.
module ut_chan_ctl_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input chan_req_t   [NUM_CH-1:0] regs_ctl_req,
    input chan_state_e [NUM_CH-1:0] state_q,
    input chan_cmd_t   [NUM_CH-1:0] cmd_q,
    input logic        [NUM_CH-1:0] busy_any,
    input logic        [NUM_CH-1:0] err_entry_q,
    input logic        [NUM_CH-1:0] ctl_regs_stopped
);

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    a_state_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      state_q[c] inside {ST_STOPPED, ST_RUNNING, ST_HALTING, ST_DRAINING, ST_ERROR,
                         ST_ABORTING})
    else $error("illegal channel state");

    a_accept_not_drain :
    assert property (@(posedge clk) disable iff (!rst_n) !(cmd_q[c].accept && cmd_q[c].drain))
    else $error("accept together with drain");

    a_cmd_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {cmd_q[c].accept, cmd_q[c].halt, cmd_q[c].drain, cmd_q[c].ring_reset}
    ))
    else $error("more than one command");

    a_cmd_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_q[c].accept == (state_q[c] == ST_RUNNING)) &&
      (cmd_q[c].halt == ((state_q[c] == ST_HALTING) || (state_q[c] == ST_ERROR))) &&
      (cmd_q[c].drain == ((state_q[c] == ST_DRAINING) || (state_q[c] == ST_ABORTING))))
    else $error("command does not match the state");

    a_ring_reset_one_cycle :
    assert property (@(posedge clk) disable iff (!rst_n)
      cmd_q[c].ring_reset |=> !cmd_q[c].ring_reset)
    else $error("ring_reset longer than one cycle");

    a_ring_reset_from_abort :
    assert property (@(posedge clk) disable iff (!rst_n)
      cmd_q[c].ring_reset |-> ((state_q[c] == ST_STOPPED) &&
                               ($past(
        state_q[c]
    ) == ST_ABORTING)))
    else $error("ring_reset not at the end of an abort");

    a_abort_end_resets :
    assert property (@(posedge clk) disable iff (!rst_n) ((state_q[c] == ST_STOPPED) && ($past(
        state_q[c]
    ) == ST_ABORTING)) |-> cmd_q[c].ring_reset)
    else $error("abort ended without ring_reset");

    a_stop_after_idle :
    assert property (@(posedge clk) disable iff (!rst_n) ((state_q[c] == ST_STOPPED) && ($past(
        state_q[c]
    ) != ST_STOPPED)) |-> (!$past(
        busy_any[c], 1
    ) && !$past(
        busy_any[c], 2
    ) && ($past(
        state_q[c], 1
    ) == $past(
        state_q[c], 2
    )) && ($past(
        state_q[c], 2
    ) == $past(
        state_q[c], 3
    ))))
    else $error("STOPPED without two idle cycles after the command");

    a_run_on_run_set :
    assert property (@(posedge clk) disable iff (!rst_n) ((state_q[c] == ST_RUNNING) && ($past(
        state_q[c]
    ) != ST_RUNNING)) |-> $past(
        regs_ctl_req[c].run_set
    ))
    else $error("RUNNING entered without run_set");

    a_err_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      err_entry_q[c] == ((state_q[c] == ST_ERROR) && ($past(
        state_q[c]
    ) != ST_ERROR)))
    else $error("error entry pulse does not match the entry into ERROR");

    a_stopped_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      ctl_regs_stopped[c] |-> ((state_q[c] == ST_STOPPED) || (state_q[c] == ST_ERROR)))
    else $error("stopped reported in a busy state");
  end

endmodule

bind ut_chan_ctl ut_chan_ctl_chk u_ut_chan_ctl_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .regs_ctl_req    (regs_ctl_req),
    .state_q         (state_q),
    .cmd_q           (cmd_q),
    .busy_any        (busy_any),
    .err_entry_q     (err_entry_q),
    .ctl_regs_stopped(ctl_regs_stopped)
);
