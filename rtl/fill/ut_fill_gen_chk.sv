// ut_fill_gen_chk: assertions of the fill generator, bound to ut_fill_gen.
// Handshakes: the offered beat is held with a stable payload until taken, unless its
// channel drains. Command registers load only while empty (the sequencer's room rule) and
// only for channels of the lane; the room is low while a register is full. Picks: one-hot,
// only for a full register of a channel whose plan-queue head is the fill's first plan,
// that waits for no pop, does not drain, while the generator is free. Per descriptor, in
// pick order (the checker keeps the picked fills and their bytes): the channel of every
// taken beat, count DATA_BYTES but on the last beat, last only on the descriptor's final
// beat, and the data of every byte k against the fill mode's formula, computed here from
// the command's mode, pattern and the byte's index. A drain drops the channel's fills.
module ut_fill_gen_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input chan_cmd_t [NUM_CH-1:0] ctl_all_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input logic                   seq_fill_valid,
    input fill_cmd_t              seq_fill_cmd,
    input logic      [NUM_CH-1:0] fill_seq_room,
    input logic      [NUM_CH-1:0] seq_fill_head,
    input logic                   fill_mrg_valid,
    input pkt_beat_t              fill_mrg_beat,
    input logic                   mrg_fill_ready,
    // design internals
    input logic      [NUM_CH-1:0] serve,
    input logic      [NUM_CH-1:0] cmd_valid_q,
    input logic      [NUM_CH-1:0] cmd_load,
    input logic      [NUM_CH-1:0] pick,
    input logic      [NUM_CH-1:0] wait_pop_q,
    input logic                   gen_valid_q
);

  typedef struct {
    int          chan;
    logic [1:0]  mode;
    logic [63:0] pat;
    longint      bytes;
  } exp_t;

  fill_cmd_t cmd_m[NUM_CH];  // the command each register holds, as loaded
  exp_t exp_q[$];  // picked fills, in pick order
  longint done_q;  // bytes of the oldest picked fill already taken
  logic take;

  assign take = fill_mrg_valid && mrg_fill_ready;

  function automatic logic [7:0] exp_byte(logic [1:0] mode, logic [63:0] pat, longint k);
    logic [31:0] w;
    int          j;
    unique case (mode)
      FILL_PAT64: begin
        j = int'(k % 8);
        return pat[8*j+:8];
      end
      FILL_INCR: begin
        w = pat[31:0] + 32'(k / 4);
        j = int'(k % 4);
        return w[8*j+:8];
      end
      default: return pat[7:0];
    endcase
  endfunction

  // ---------------------------------------------------------------- handshakes
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_mrg_valid && !mrg_fill_ready && !ctl_all_cmd[fill_mrg_beat.chan].drain
    |=> (fill_mrg_valid && $stable(
      fill_mrg_beat
  )) || ctl_all_cmd[$past(
      fill_mrg_beat.chan
  )].drain)
  else $error("ut_fill_gen: offered beat withdrawn or changed before it was taken");

  a_no_drain_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_mrg_valid |-> !ctl_all_cmd[fill_mrg_beat.chan].drain)
  else $error("ut_fill_gen: beat of a draining channel offered");

  // ---------------------------------------------------------------- commands and picks
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick))
  else $error("ut_fill_gen: more than one pick");

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    a_load_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_fill_valid && seq_fill_cmd.chan == CH_W'(c) && serve[c] |-> !cmd_valid_q[c])
    else $error("ut_fill_gen: channel %0d command while its register is full", c);

    a_load_lane :
    assert property (@(posedge clk) disable iff (!rst_n) cmd_load[c] |-> serve[c])
    else $error("ut_fill_gen: channel %0d command taken by a lane that does not serve it", c);

    a_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      fill_seq_room[c] |-> serve[c] && !cmd_valid_q[c])
    else $error("ut_fill_gen: channel %0d room while its register is full", c);

    a_pick_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
      pick[c] |-> cmd_valid_q[c] && seq_fill_head[c] && !wait_pop_q[c] && !ctl_all_cmd[c].drain
      && !gen_valid_q)
    else $error("ut_fill_gen: channel %0d picked against the pick rule", c);
  end

  // ---------------------------------------------------------------- beats per descriptor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_q.delete();
      done_q <= 0;
    end else begin
      // a drain drops the channel's fills (at most the one in progress and its last beat)
      if ((exp_q.size() != 0) && ctl_all_cmd[exp_q[0].chan].drain) done_q <= 0;
      for (int i = exp_q.size() - 1; i >= 0; i--) begin
        if (ctl_all_cmd[exp_q[i].chan].drain) exp_q.delete(i);
      end
      if (take) begin
        if (exp_q.size() == 0) begin
          $error("ut_fill_gen: beat taken without a picked fill");
        end else begin
          longint left;
          int     cnt;
          left = exp_q[0].bytes - done_q;
          cnt  = (left > longint'(DATA_BYTES)) ? DATA_BYTES : int'(left);
          if (int'(fill_mrg_beat.chan) != exp_q[0].chan)
            $error(
                "ut_fill_gen: beat of channel %0d, expected %0d", fill_mrg_beat.chan, exp_q[0].chan
            );
          if (int'(fill_mrg_beat.count) != cnt)
            $error("ut_fill_gen: beat count %0d, expected %0d", fill_mrg_beat.count, cnt);
          if (fill_mrg_beat.last != (left <= longint'(DATA_BYTES)))
            $error("ut_fill_gen: last flag %0b wrong (%0d bytes left)", fill_mrg_beat.last, left);
          if (fill_mrg_beat.err != ERR_OK) $error("ut_fill_gen: beat with a code");
          for (int b = 0; b < cnt; b++) begin
            if (fill_mrg_beat.data[8*b+:8] != exp_byte(
                    exp_q[0].mode, exp_q[0].pat, done_q + longint'(b)
                ))
              $error(
                  "ut_fill_gen: channel %0d byte %0d of the fill is %02h, expected %02h",
                  exp_q[0].chan,
                  done_q + longint'(b),
                  fill_mrg_beat.data[8*b+:8],
                  exp_byte(
                      exp_q[0].mode, exp_q[0].pat, done_q + longint'(b)
                  )
              );
          end
          if (left <= longint'(DATA_BYTES)) begin
            void'(exp_q.pop_front());
            done_q <= 0;
          end else begin
            done_q <= done_q + longint'(cnt);
          end
        end
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (pick[c]) begin
          exp_t e;
          e.chan  = c;
          e.mode  = cmd_m[c].mode;
          e.pat   = cmd_m[c].pattern;
          e.bytes = longint'(cmd_m[c].bytes);
          exp_q.push_back(e);
        end
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (cmd_load[c]) cmd_m[c] <= seq_fill_cmd;
      end
      if (exp_q.size() > 2) $error("ut_fill_gen: more than two fills between pick and output");
    end
  end

endmodule

bind ut_fill_gen ut_fill_gen_chk u_fill_gen_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctl_all_cmd   (ctl_all_cmd),
    .seq_fill_valid(seq_fill_valid),
    .seq_fill_cmd  (seq_fill_cmd),
    .fill_seq_room (fill_seq_room),
    .seq_fill_head (seq_fill_head),
    .fill_mrg_valid(fill_mrg_valid),
    .fill_mrg_beat (fill_mrg_beat),
    .mrg_fill_ready(mrg_fill_ready),
    .serve         (serve),
    .cmd_valid_q   (cmd_valid_q),
    .cmd_load      (cmd_load),
    .pick          (pick),
    .wait_pop_q    (wait_pop_q),
    .gen_valid_q   (gen_valid_q)
);
