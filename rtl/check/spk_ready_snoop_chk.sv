// Spantik-PRF operand snoop checker

module spk_ready_snoop_chk
  import spk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  [     DEC_WIDTH-1:0]              stage_load,
    input logic                                    stage_clear,
    input logic  [NUM_LOAD_PORTS-1:0]              byp_all_cancel_is,
    input logic  [     DEC_WIDTH-1:0][NUM_SRC-1:0] woken_q,
    input logic  [     DEC_WIDTH-1:0][NUM_SRC-1:0] captured_q,
    input ldep_t [     DEC_WIDTH-1:0][NUM_SRC-1:0] ldep_q
);

  for (genvar s = 0; s < DEC_WIDTH; s++) begin : g_slot
    for (genvar i = 0; i < NUM_SRC; i++) begin : g_src
      // A wakeup that the cancel hits does not survive the cycle
      a_cancel_clears :
      assert property (@(posedge clk) disable iff (!rst_n) ldep_cancelled(
          ldep_q[s][i], byp_all_cancel_is
      ) && !stage_load[s] |=> !woken_q[s][i])
      else $error("%m: snoop source still woken after the cancel of its load");

      // Only a speculative wakeup carries a load dependence
      a_ldep_woken :
      assert property (@(posedge clk) disable iff (!rst_n)
          ldep_q[s][i] != '0 |-> woken_q[s][i] && !captured_q[s][i])
      else $error("%m: load dependence on a source that is not woken");
    end
  end

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) stage_clear |=> ldep_q == '0)
  else $error("%m: load dependence left after a restore");

endmodule

bind spk_ready_snoop spk_ready_snoop_chk u_ready_snoop_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .stage_load       (stage_load),
    .stage_clear      (stage_clear),
    .byp_all_cancel_is(byp_all_cancel_is),
    .woken_q          (woken_q),
    .captured_q       (captured_q),
    .ldep_q           (ldep_q)
);
