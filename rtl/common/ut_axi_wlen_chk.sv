// ut_axi_wlen_chk: assertion that an AXI4 write manager sends AWLEN + 1 W beats per burst,
// WLAST on the last. Keeps the AW lengths and the completed W bursts in handshake order (W
// may lead AW) and compares each pair. Instanced by the checkers of the units that own a
// write manager port; NAME prefixes the message. Simulation only.
module ut_axi_wlen_chk #(
    parameter string NAME = "ut_axi_wlen_chk"
) (
    input logic       clk,
    input logic       rst_n,
    input logic       aw_fire,  // AW handshake
    input logic [7:0] aw_len,   // its AWLEN
    input logic       w_fire,   // W handshake
    input logic       w_last    // its WLAST
);

  int unsigned aw_beats_q[$];
  int unsigned w_beats_q [$];
  int unsigned w_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_beats_q.delete();
      w_beats_q.delete();
      w_count <= 0;
    end else begin
      if (aw_fire) aw_beats_q.push_back(int'(aw_len) + 1);
      if (w_fire) begin
        if (w_last) begin
          w_beats_q.push_back(w_count + 1);
          w_count <= 0;
        end else begin
          w_count <= w_count + 1;
        end
      end
      if ((aw_beats_q.size() != 0) && (w_beats_q.size() != 0)) begin
        a_w_count :
        assert (aw_beats_q[0] == w_beats_q[0])
        else
          $error("%s: burst of %0d W beats for AWLEN+1 = %0d", NAME, w_beats_q[0], aw_beats_q[0]);
        void'(aw_beats_q.pop_front());
        void'(w_beats_q.pop_front());
      end
    end
  end

endmodule
