// Recovery checker

// The reset only disables the assertions here, it is not a synchronous flop input
// verilator lint_off SYNCASYNCNET

module spk_recover_chk
  import spk_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic     [                 3:0]             aged_request_rs,
    input logic     [                 7:0]             choice_rs,
    input resolve_t [NUM_BRANCH_PORTS-1:0]             resolve_rs,
    input violation_t                                  violation_rs,
    input logic                                        load_flushed_rs,
    input logic                                        replay_committed_rs,
    input rob_id_t                                     exc_rob_rt,
    input logic                                        exc_valid_rt,
    input logic                                        exc_replay_rt,
    input violation_t                                  lsu_rcv_violation_ex,
    input logic                                        lsu_rcv_nonrep_rt,
    input logic                                        nonrep_rt,
    input violation_t                                  rcv_rob_mark_rs,
    input logic     [NUM_BRANCH_PORTS-1:0]             rob_rcv_bound_rs,
    input logic     [  NUM_BRANCH_PORTS:0][CKPT_W-1:0] rob_rcv_slot_rs,
    input rob_id_t  [       MAX_SLOTS-1:0]             rob_rcv_slot_rob_rs,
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

  // Request bits, in the order of the packed request struct
  localparam int R_HEAD_REPLAY = 4;
  localparam int R_EXCEPTION = 3;
  localparam int R_REPLAY = 2;
  localparam int R_BRANCH0 = 1;
  localparam int R_BRANCH1 = 0;
  localparam int NUM_AGED = 4;

  // Restore point of a resolution, with the committed checkpoint before every ROB id
  typedef struct packed {
    logic committed;
    rob_id_t rob;
  } point_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic point_t point_of(resolve_t resolve);
    point_t point;
    point.committed = resolve.bound && resolve.bound_pt.committed;
    point.rob = point.committed ? '0 : resolve.bound ? resolve.bound_pt.rob : resolve.rob;
    return point;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A retired bound point can be a full ROB behind the youngest branch's own point
  function automatic logic point_before(point_t a, point_t b, logic a_bound);
    if (a.committed || b.committed) return a.committed && !b.committed;
    if (a_bound && a.rob.idx == b.rob.idx && a.rob.wrap != b.rob.wrap) return 1'b1;
    return rob_older(a.rob, b.rob);
  endfunction

  rob_id_t [NUM_AGED-1:0] request_rob;
  logic lost_survives;
  point_t [NUM_BRANCH_PORTS-1:0] point;
  logic branch_order_ok;

  // Find a losing request whose micro-op the winning flush leaves in place
  always_comb begin
    request_rob[R_EXCEPTION] = exc_rob_rt;
    request_rob[R_REPLAY] = violation_rs.rob;
    request_rob[R_BRANCH0] = resolve_rs[0].rob;
    request_rob[R_BRANCH1] = resolve_rs[1].rob;
    lost_survives = 1'b0;
    for (int i = 0; i < NUM_AGED; i++) begin
      if (aged_request_rs[i] && !choice_rs[i] &&
          !rob_at_or_after(request_rob[i], rcv_all_restore_rs.flush_rob)) begin
        lost_survives = 1'b1;
      end
    end
  end

  // Order two branches by restore point, then by age
  always_comb begin
    for (int b = 0; b < NUM_BRANCH_PORTS; b++) point[b] = point_of(resolve_rs[b]);
    branch_order_ok = 1'b1;
    if (aged_request_rs[R_BRANCH0] && aged_request_rs[R_BRANCH1]) begin
      if (choice_rs[R_BRANCH0]) begin
        branch_order_ok = !point_before(point[1], point[0], resolve_rs[1].bound) &&
            !(point[1] == point[0] && rob_older(resolve_rs[1].rob, resolve_rs[0].rob));
      end
      if (choice_rs[R_BRANCH1]) begin
        branch_order_ok = !point_before(point[0], point[1], resolve_rs[0].bound) &&
            !(point[1] == point[0] && rob_older(resolve_rs[0].rob, resolve_rs[1].rob));
      end
    end
  end

  // Squash the micro-op of every request that loses
  a_loser_flushed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rcv_all_restore_rs.valid |-> !lost_survives)
  else $error("losing request left in place: requests %b choice %b flush %0d/%0d",
              aged_request_rs, choice_rs, rcv_all_restore_rs.flush_rob.wrap,
              rcv_all_restore_rs.flush_rob.idx);

  a_branch_point_order :
  assert property (@(posedge clk) disable iff (!rst_n) branch_order_ok);

  // Take the bound flag from the resolution, and match it with the ROB lookup
  a_bound_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!aged_request_rs[R_BRANCH0] || rob_rcv_bound_rs[0] == resolve_rs[0].bound) &&
                   (!aged_request_rs[R_BRANCH1] || rob_rcv_bound_rs[1] == resolve_rs[1].bound));

  // Match the carried restore point with the bound slot that the ROB returns
  //
  // A slot that was committed at rename stays committed while its branch is in flight. A live
  // slot can have become the committed one since, and is then not compared.
  logic [NUM_BRANCH_PORTS-1:0] point_match;

  always_comb begin
    for (int b = 0; b < NUM_BRANCH_PORTS; b++) begin
      point_match[b] = 1'b1;
      if (resolve_rs[b].bound && resolve_rs[b].bound_pt.committed) begin
        point_match[b] = rob_rcv_slot_rs[b] == rat_rcv_committed_rt;
      end else if (resolve_rs[b].bound && rob_rcv_slot_rs[b] != rat_rcv_committed_rt) begin
        point_match[b] = rob_rcv_slot_rob_rs[rob_rcv_slot_rs[b]] == resolve_rs[b].bound_pt.rob;
      end
    end
  end

  a_bound_point :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!aged_request_rs[R_BRANCH0] || point_match[0]) &&
                   (!aged_request_rs[R_BRANCH1] || point_match[1]));

  // Mark the load of a precise report outside precise mode, or in precise mode a load bound to
  // the committed checkpoint, and never replay it as well
  logic mark_due_rs;

  assign mark_due_rs = violation_rs.valid && !load_flushed_rs &&
      (rcv_all_precise_rt ? replay_committed_rs : violation_rs.precise);

  a_mark_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rcv_rob_mark_rs.valid |-> mark_due_rs && !aged_request_rs[R_REPLAY] &&
                   rcv_rob_mark_rs.rob == violation_rs.rob &&
                   rcv_rob_mark_rs.precise == violation_rs.precise);

  a_precise_report_no_restore :
  assert property (@(posedge clk) disable iff (!rst_n)
                   violation_rs.valid && violation_rs.precise && !rcv_all_precise_rt |->
                   !aged_request_rs[R_REPLAY]);

  // Drop a mark exactly when the restore of the same cycle flushes the load
  a_mark_survives :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rcv_rob_mark_rs.valid && rcv_all_restore_rs.valid |->
                   !rob_at_or_after(rcv_rob_mark_rs.rob, rcv_all_restore_rs.flush_rob));

  a_mark_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mark_due_rs && !(rcv_all_restore_rs.valid &&
                   rob_at_or_after(violation_rs.rob, rcv_all_restore_rs.flush_rob)) |->
                   rcv_rob_mark_rs.valid);

  // Take a marked offer outside precise mode as an exception that starts precise mode
  a_marked_offer_exception :
  assert property (@(posedge clk) disable iff (!rst_n)
                   choice_rs[R_EXCEPTION] |->
                   (rcv_all_restore_rs.kind == RK_EXCEPTION && !rcv_all_precise_rt) ##1
                   rcv_all_precise_rt);

  a_marked_offer_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   exc_valid_rt && exc_replay_rt && !rcv_all_precise_rt |->
                   aged_request_rs[R_EXCEPTION] ||
                   (flush_valid_rs && rob_at_or_after(exc_rob_rt, flush_rob_rs)));

  // Start a non-repeatable access only in precise mode
  //
  // A load reported with precise set outside precise mode stays in the ROB until its offer
  // flushes it, so an access started on it then would be made again after the restore.
  a_nonrep_precise :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lsu_rcv_nonrep_rt && !nonrep_rt |-> rcv_all_precise_rt);

  // Never ask for precise mode for the oldest micro-op in precise mode
  //
  // Its mark would be replayed at the head, and the same report after the replay would repeat
  // that for ever.
  a_precise_report_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lsu_rcv_violation_ex.valid && lsu_rcv_violation_ex.precise &&
                   rcv_all_precise_rt |-> lsu_rcv_violation_ex.rob != rob_all_head_rt);

  // Restore the retirement map for a replay offer in precise mode
  a_head_replay_restore :
  assert property (@(posedge clk) disable iff (!rst_n)
                   choice_rs[R_HEAD_REPLAY] |-> rcv_all_restore_rs.kind == RK_REPLAY &&
                   rcv_all_restore_rs.retire_map && rcv_all_restore_rs.flush_rob == exc_rob_rt);

  // Name the branch only in a flush of a branch without a checkpoint
  a_flush_branch_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(flush_valid_rs && flush_kind_rs == RK_BOUND) |->
                   flush_branch_rob_rs == '0 && flush_branch_ftag_rs == '0);

  a_bound_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rcv_all_restore_rs.valid &&
                   (choice_rs[R_BRANCH0] || choice_rs[R_BRANCH1]) |->
                   rcv_all_restore_rs.kind == ((choice_rs[R_BRANCH0] ? resolve_rs[0].bound :
                   resolve_rs[1].bound) ? RK_BOUND : RK_MISPREDICT));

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
                   head_flushed_rs == (flush_valid_rs && rob_at_or_after(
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
    .aged_request_rs       (request_rs[3:0]),
    .choice_rs             (choice_rs),
    .resolve_rs            (resolve_rs),
    .violation_rs          (violation_rs),
    .load_flushed_rs       (load_flushed_rs),
    .replay_committed_rs   (replay_committed_rs),
    .exc_rob_rt            (rob_rcv_exc_rt.rob),
    .exc_valid_rt          (rob_rcv_exc_rt.valid),
    .exc_replay_rt         (rob_rcv_exc_rt.replay),
    .lsu_rcv_violation_ex  (lsu_rcv_violation_ex),
    .lsu_rcv_nonrep_rt     (lsu_rcv_nonrep_rt),
    .nonrep_rt             (nonrep_rt),
    .rcv_rob_mark_rs       (rcv_rob_mark_rs),
    .rob_rcv_bound_rs      (rob_rcv_bound_rs),
    .rob_rcv_slot_rs       (rob_rcv_slot_rs),
    .rob_rcv_slot_rob_rs   (rob_rcv_slot_rob_rs),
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
