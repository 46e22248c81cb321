// Recovery checker

// The reset only disables the assertions here, it is not a synchronous flop input
// verilator lint_off SYNCASYNCNET

module spk_recover_chk
  import spk_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic     [       7:0] choice_rs,
    input restore_t              rcv_all_restore_rs,
    input logic                  rcv_all_precise_rt,
    input logic                  flush_valid_rs,
    input rkind_e                flush_kind_rs,
    input rob_id_t               flush_rob_rs,
    input logic                  trap_valid_rs,
    input logic                  rob_rcv_region_busy_rt,
    input logic                  serial_inflight_rt,
    input logic     [CKPT_W-1:0] rat_rcv_committed_rt,
    input rob_id_t               rob_all_head_rt,
    input logic                  head_flushed_rs
);

  // Choose at most one request, and restore exactly when one is chosen
  a_choice_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(choice_rs));

  a_restore_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rcv_all_restore_rs.valid == (choice_rs != '0));

  a_restore_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rcv_all_restore_rs.valid |->
                   rcv_all_restore_rs.kind inside {RK_MISPREDICT, RK_REPLAY, RK_EXCEPTION,
                                                   RK_INTERRUPT, RK_SERIAL, RK_TRAP});

  // Restore the retirement map only in precise mode, and always for a trap
  a_retire_map_precise :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rcv_all_restore_rs.retire_map |-> rcv_all_restore_rs.valid &&
                   rcv_all_precise_rt);

  a_trap_retire_map :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rcv_all_restore_rs.valid && rcv_all_restore_rs.kind == RK_TRAP |->
                   rcv_all_restore_rs.retire_map);

  // Restore the committed checkpoint for an exception, flushing from the head
  a_exception_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rcv_all_restore_rs.valid && rcv_all_restore_rs.kind == RK_EXCEPTION |->
                   !rcv_all_restore_rs.retire_map &&
                   rcv_all_restore_rs.slot == rat_rcv_committed_rt &&
                   rcv_all_restore_rs.flush_rob == rob_all_head_rt);

  // Match the registered head flush with the head of the flush cycle
  a_head_flushed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_flushed_rs == (flush_valid_rs && !rob_older(
      rob_all_head_rt, flush_rob_rs
  )));

  // Present the flush exactly one cycle after each restore
  a_flush_after_restore :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rcv_all_restore_rs.valid |=> flush_valid_rs &&
                   flush_rob_rs == $past(
      rcv_all_restore_rs.flush_rob
  ) && flush_kind_rs == $past(
      rcv_all_restore_rs.kind
  ));

  a_flush_only_after_restore :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !rcv_all_restore_rs.valid |=> !flush_valid_rs);

  // Present a trap only after a trap or interrupt restore
  a_trap_after_restore :
  assert property (@(posedge clk) disable iff (!rst_n) trap_valid_rs |-> $past(
      rcv_all_restore_rs.valid && rcv_all_restore_rs.kind inside {RK_TRAP, RK_INTERRUPT}
  ));

  // Enter precise mode only through an exception restore
  a_precise_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !rcv_all_precise_rt ##1 rcv_all_precise_rt |->
                   $past(
      rcv_all_restore_rs.valid && rcv_all_restore_rs.kind == RK_EXCEPTION
  ));

  // Take an interrupt only between regions and with no serializing micro-op in flight
  a_interrupt_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rcv_all_restore_rs.valid && rcv_all_restore_rs.kind == RK_INTERRUPT |->
                   !serial_inflight_rt && (rcv_all_precise_rt || !rob_rcv_region_busy_rt));

endmodule

bind spk_recover spk_recover_chk u_recover_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .choice_rs             (choice_rs),
    .rcv_all_restore_rs    (rcv_all_restore_rs),
    .rcv_all_precise_rt    (rcv_all_precise_rt),
    .flush_valid_rs        (rcv_fe_flush_rs.valid),
    .flush_kind_rs         (rcv_fe_flush_rs.kind),
    .flush_rob_rs          (rcv_fe_flush_rs.rob),
    .trap_valid_rs         (rcv_fe_trap_rs.valid),
    .rob_rcv_region_busy_rt(rob_rcv_region_busy_rt),
    .serial_inflight_rt    (serial_inflight_rt),
    .rat_rcv_committed_rt  (rat_rcv_committed_rt),
    .rob_all_head_rt       (rob_all_head_rt),
    .head_flushed_rs       (head_flushed_rs)
);
// verilator lint_on SYNCASYNCNET
