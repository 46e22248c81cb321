// Decode queue checker

module spk_decode_queue_chk
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        dq_dec_ready_dq,
    input logic                                        dec_dq_valid_dq,
    // The idiom check reads the micro-ops alone
    /* verilator lint_off UNUSEDSIGNAL */
    input dec_group_t                                  dec_dq_group_dq,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [                   COUNT_W-1:0] dec_count_dq,
    input logic                                        dq_ready_q,
    input logic                                        dec_keep_dq,
    input logic       [                   COUNT_W-1:0] dq_write_count_dq,
    input logic       [$clog2(CFG.dq_entries + 1)-1:0] dq_count_q,
    input logic       [$clog2(CFG.dq_entries + 1)-1:0] dq_count_next,
    input logic                                        bru_mispredict_ex,
    // Only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input restore_t                                    rcv_all_restore_rs,
    /* verilator lint_on UNUSEDSIGNAL */
    input dec_uop_t   [                 DEC_WIDTH-1:0] dq_rat_head_rn1,
    input logic       [                   COUNT_W-1:0] rat_dq_take_rn1
);

  localparam int ENTRIES = CFG.dq_entries;
  localparam int OCC_W = $clog2(ENTRIES + 1);

  logic [DEC_WIDTH-1:0] head_valid;

  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) head_valid[s] = dq_rat_head_rn1[s].valid;
  end

  // Ready is a flop and is low in reset
  a_ready_flop :
  assert property (@(posedge clk) disable iff (!rst_n) dq_dec_ready_dq == dq_ready_q);


  a_ready_next :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> dq_dec_ready_dq == $past(
      dq_count_next <= OCC_W'(ENTRIES - DEC_WIDTH) || bru_mispredict_ex
  ));

  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !dq_dec_ready_dq);

  // Kept groups always fit
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_keep_dq && !rcv_all_restore_rs.valid |->
      {1'b0, dq_count_q} + (OCC_W + 1)'(dq_write_count_dq) <= (OCC_W + 1)'(ENTRIES));

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dq_count_q <= OCC_W'(ENTRIES));

  // Rename takes only what is presented, and nothing in a restore cycle
  a_take_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      OCC_W'(rat_dq_take_rn1) <= dq_count_q && rat_dq_take_rn1 <= COUNT_W'(DEC_WIDTH));

  a_no_take_restore :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_all_restore_rs.valid |-> rat_dq_take_rn1 == '0);

  // Keep a group in a restore cycle only after a resolution, and in the next cycle only after
  // a resolution or with a restore of its own
  logic resolution_restore;
  logic other_restore;

  assign resolution_restore = rcv_all_restore_rs.valid &&
      rcv_all_restore_rs.kind inside {RK_MISPREDICT, RK_BOUND};
  assign other_restore = rcv_all_restore_rs.valid && !resolution_restore;

  a_keep_resolution :
  assert property (@(posedge clk) disable iff (!rst_n) other_restore |-> !dec_keep_dq);

  a_discard_flush_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      other_restore ##1 !resolution_restore |-> !dec_keep_dq);

  // Take an idiom mark only on a micro-op that can complete at rename
  logic [DEC_WIDTH-1:0] mark_bad_dq;

  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      mark_bad_dq[s] = COUNT_W'(s) < dec_count_dq &&
          dec_dq_group_dq.uop[s].idiom.kind != ID_NONE &&
          (dec_dq_group_dq.uop[s].exc_valid || class_takes_ckpt(dec_dq_group_dq.uop[s].uclass));
    end
  end

  a_mark_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_dq_valid_dq && dq_dec_ready_dq |-> mark_bad_dq == '0)
  else $error("%m: idiom mark on a micro-op with an exception or a checkpoint");

  a_head_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) ((head_valid + 1'b1) & head_valid) == '0);

endmodule

bind spk_decode_queue spk_decode_queue_chk #(.CFG(CFG)) u_decode_queue_chk (.*);
