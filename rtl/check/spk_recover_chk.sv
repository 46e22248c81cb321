// Recovery checker

// The reset only disables the assertions here, it is not a synchronous flop input
// verilator lint_off SYNCASYNCNET

module spk_recover_chk
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic     [                 4:0]             aged_request_rs,
    input logic     [                 7:0]             choice_rs,
    input resolve_t [NUM_BRANCH_PORTS-1:0]             resolve_rs,
    input rob_id_t                                     violation_rob_rs,
    input rob_id_t                                     exc_rob_rt,
    input logic     [  NUM_BRANCH_PORTS:0][CKPT_W-1:0] rob_rcv_slot_rs,
    input logic     [NUM_BRANCH_PORTS-1:0]             rob_rcv_bound_rs,
    input rob_id_t                                     flush_branch_rob_rs,
    input logic     [          FTAG_W-1:0]             flush_branch_ftag_rs,
    input restore_t                                    rcv_all_restore_rs,
    input logic                                        rcv_all_precise_rt,
    input logic                                        flush_valid_rs,
    input rkind_e                                      flush_kind_rs,
    input rob_id_t                                     flush_rob_rs,
    input logic                                        trap_valid_rs,
    input logic                                        rob_rcv_region_busy_rt,
    input logic                                        serial_inflight_rt,
    input logic     [          CKPT_W-1:0]             rat_rcv_committed_rt,
    input rob_id_t                                     rob_all_head_rt,
    input logic                                        head_flushed_rs
);

  localparam int unsigned SLOTS = CFG.ckpt_slots;

  // Request bits, in the order of the packed request struct
  localparam int R_EXCEPTION = 4;
  localparam int R_PRECISE_REPLAY = 3;
  localparam int R_REPLAY = 2;
  localparam int R_BRANCH0 = 1;
  localparam int R_BRANCH1 = 0;
  localparam int NUM_AGED = 5;

  typedef logic [CKPT_W-1:0] dist_t;

  function automatic dist_t slot_dist(logic [CKPT_W-1:0] slot, logic [CKPT_W-1:0] committed);
    return (slot >= committed) ? slot - committed : dist_t'(slot + CKPT_W'(SLOTS) - committed);
  endfunction

  dist_t [NUM_AGED-1:0] point_dist;
  rob_id_t [NUM_AGED-1:0] point_rob;
  logic [NUM_AGED-1:0] point_valid;
  logic point_win;
  dist_t win_dist;
  rob_id_t win_rob;
  logic point_order_ok;

  // Restate the choice among aged requests by slot distance from the committed checkpoint
  always_comb begin
    point_valid = aged_request_rs;
    for (int b = 0; b < NUM_BRANCH_PORTS; b++) begin
      point_dist[R_BRANCH0-b] = slot_dist(rob_rcv_slot_rs[b], rat_rcv_committed_rt);
      point_rob[R_BRANCH0-b]  = resolve_rs[b].rob;
    end
    point_dist[R_REPLAY] = slot_dist(rob_rcv_slot_rs[NUM_BRANCH_PORTS], rat_rcv_committed_rt);
    point_rob[R_REPLAY] = violation_rob_rs;
    point_dist[R_PRECISE_REPLAY] = '0;
    point_rob[R_PRECISE_REPLAY] = violation_rob_rs;
    point_dist[R_EXCEPTION] = '0;
    point_rob[R_EXCEPTION] = exc_rob_rt;

    // Take the older of an exception and a precise replay, which restore alike
    if (point_valid[R_EXCEPTION] && point_valid[R_PRECISE_REPLAY]) begin
      if (rob_older(violation_rob_rs, exc_rob_rt)) begin
        point_rob[R_EXCEPTION] = violation_rob_rs;
      end
      point_rob[R_PRECISE_REPLAY] = point_rob[R_EXCEPTION];
    end

    point_win = 1'b0;
    win_dist  = '0;
    win_rob   = '0;
    for (int i = 0; i < NUM_AGED; i++) begin
      if (choice_rs[i]) begin
        point_win = 1'b1;
        win_dist  = point_dist[i];
        win_rob   = point_rob[i];
      end
    end

    point_order_ok = 1'b1;
    for (int i = 0; i < NUM_AGED; i++) begin
      if (point_valid[i] && point_dist[i] < win_dist) begin
        point_order_ok = 1'b0;
      end
      if (point_valid[i] && point_dist[i] == win_dist && rob_older(point_rob[i], win_rob)) begin
        point_order_ok = 1'b0;
      end
    end
  end

  // Keep the oldest restore point, then the oldest micro-op
  a_restore_point_order :
  assert property (@(posedge clk) disable iff (!rst_n) point_win |-> point_order_ok);

  // Name the branch only in a flush of a branch without a checkpoint
  a_flush_branch_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(flush_valid_rs && flush_kind_rs == RK_BOUND) |->
                   flush_branch_rob_rs == '0 && flush_branch_ftag_rs == '0);

  a_bound_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rcv_all_restore_rs.valid &&
                   (choice_rs[R_BRANCH0] || choice_rs[R_BRANCH1]) |->
                   rcv_all_restore_rs.kind == ((choice_rs[R_BRANCH0] ? rob_rcv_bound_rs[0] :
                   rob_rcv_bound_rs[1]) ? RK_BOUND : RK_MISPREDICT));

  // Restart every restore of the retirement map at the ROB head
  a_retire_map_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rcv_all_restore_rs.retire_map |->
                   rcv_all_restore_rs.flush_rob == rob_all_head_rt);

  // Choose at most one request, and restore exactly when one is chosen
  a_choice_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(choice_rs));

  a_restore_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rcv_all_restore_rs.valid == (choice_rs != '0));

  a_restore_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rcv_all_restore_rs.valid |->
                   rcv_all_restore_rs.kind inside {RK_MISPREDICT, RK_BOUND, RK_REPLAY,
                                                   RK_EXCEPTION, RK_INTERRUPT, RK_SERIAL,
                                                   RK_TRAP});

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

bind spk_recover spk_recover_chk #(
    .CFG(CFG)
) u_recover_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .aged_request_rs       (request_rs[4:0]),
    .choice_rs             (choice_rs),
    .resolve_rs            (resolve_rs),
    .violation_rob_rs      (violation_rs.rob),
    .exc_rob_rt            (rob_rcv_exc_rt.rob),
    .rob_rcv_slot_rs       (rob_rcv_slot_rs),
    .rob_rcv_bound_rs      (rob_rcv_bound_rs),
    .flush_branch_rob_rs   (rcv_fe_flush_rs.branch_rob),
    .flush_branch_ftag_rs  (rcv_fe_flush_rs.branch_ftag),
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
