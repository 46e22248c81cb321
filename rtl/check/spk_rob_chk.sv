// Spantik-PRF reorder buffer checker

module spk_rob_chk
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic                          clk,
    input logic                          rst_n,
    input rob_id_t                       head_q,
    input rob_id_t                       rob_all_head_rt,
    input rob_id_t                       rob_all_scan_rt,
    input rob_id_t                       tail_q,
    input rob_id_t                       scan_q,
    input logic    [            ROB_W:0] scan_dist_q,
    input logic    [            ROB_W:0] limit_dist_q,
    input logic    [            ROB_W:0] free_q,
    input logic                          empty_rt,
    input logic    [CFG.rob_entries-1:0] done_view,
    input logic    [CFG.rob_entries-1:0] exc_view,
    input logic    [CFG.rob_entries-1:0] replay_view,
    input logic    [CFG.rob_entries-1:0] mark_valid_view,
    input logic    [CFG.rob_entries-1:0] serial_view,
    input logic                          fire_rn2,
    // Only the valid, exception and move fields of the group are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input ren_uop_t [     DEC_WIDTH-1:0] rat_all_group_rn2,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [        COUNT_W-1:0] group_count_rn2,
    input logic                          close_valid_rn2,
    input retire_t [      RET_WIDTH-1:0] rob_all_retire_rt,
    input logic                          serial_hold_q,
    input logic    [                1:0] commit_count_q,
    input logic                          rob_lsu_commit_valid_rt,
    input commit_t                       rob_lsu_commit_rt,
    input logic                          lsu_rob_commit_ready_rt,
    input logic                          exc_valid_rt,
    input rob_id_t                       exc_rob_rt,
    input logic                          rcv_all_precise_rt,
    input logic                          mark_valid_rs,
    input rob_id_t                       mark_rob_rs,
    input rob_id_t                       search_first,
    input logic                          restore_valid_rs,
    input rob_id_t                       restore_flush_rs
);

  localparam int unsigned ENTRIES = CFG.rob_entries;
  localparam int unsigned DIST_W = ROB_W + 1;

  typedef logic [DIST_W-1:0] dist_t;

  function automatic dist_t id_dist(rob_id_t from, rob_id_t to);
    dist_t diff;
    diff = {1'b0, to.idx} - {1'b0, from.idx};
    if (to.wrap != from.wrap) diff = diff + dist_t'(ENTRIES);
    return diff;
  endfunction

  dist_t occupancy;
  dist_t scan_dist;
  dist_t limit_dist;
  logic retire_any;
  logic [RET_WIDTH-1:0] retire_ok;
  logic region_ok;
  logic retire_prefix;
  int retire_count;
  logic limit_on_end;
  logic limit_past_serial;
  logic [ROB_W-1:0] youngest;

  // Check every retiring entry, and that the last one closes or leads into a finished region
  always_comb begin
    occupancy = id_dist(head_q, tail_q);
    scan_dist = id_dist(head_q, scan_q);
    limit_dist = limit_dist_q;
    retire_any = rob_all_retire_rt[0].valid;
    youngest = rob_add(tail_q, ENTRIES - 1, ENTRIES).idx;
    region_ok = 1'b1;
    retire_prefix = 1'b1;
    retire_count = 0;
    for (int k = 1; k < RET_WIDTH; k++) begin
      if (rob_all_retire_rt[k].valid && !rob_all_retire_rt[k-1].valid) retire_prefix = 1'b0;
    end
    for (int k = 0; k < RET_WIDTH; k++) retire_count += int'(rob_all_retire_rt[k].valid);

    // The limit sits just after a region end, and no completed serializing micro-op is
    // left behind it
    limit_on_end = (limit_dist == '0) ||
        mark_valid_view[rob_add(head_q, int'(limit_dist) - 1, ENTRIES).idx];
    limit_past_serial = 1'b0;
    for (int d = 0; d + 1 < int'(limit_dist); d++) begin
      logic [ROB_W-1:0] index;
      index = rob_add(head_q, d, ENTRIES).idx;
      if (serial_view[index] && done_view[index]) limit_past_serial = 1'b1;
    end
    for (int k = 0; k < RET_WIDTH; k++) begin
      logic [ROB_W-1:0] index;
      logic walking;
      index = rob_add(head_q, k, ENTRIES).idx;
      retire_ok[k] = !rob_all_retire_rt[k].valid ||
          ((k < int'(occupancy)) && done_view[index] && !exc_view[index]);
      walking = 1'b0;
      if (rob_all_retire_rt[k].valid && (k == RET_WIDTH - 1 || !rob_all_retire_rt[k+1].valid)) begin
        region_ok = 1'b0;
        walking   = 1'b1;
        for (int d = k; d < int'(occupancy); d++) begin
          index = rob_add(head_q, d, ENTRIES).idx;
          if (walking && (!done_view[index] || exc_view[index])) walking = 1'b0;
          if (walking && mark_valid_view[index]) begin
            region_ok = 1'b1;
            walking   = 1'b0;
          end
        end
      end
    end
  end

  // The lint reads a disable iff on the reset as a synchronous use of it.
  /* verilator lint_off SYNCASYNCNET */

  // Pointers
  a_head_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(head_q.idx) < ENTRIES);
  a_head_copy :
  assert property (@(posedge clk) disable iff (!rst_n) rob_all_head_rt == head_q);
  a_scan_copy :
  assert property (@(posedge clk) disable iff (!rst_n) rob_all_scan_rt == scan_q);
  a_tail_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(tail_q.idx) < ENTRIES);
  a_scan_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(scan_q.idx) < ENTRIES);
  a_scan_dist :
  assert property (@(posedge clk) disable iff (!rst_n) scan_dist_q == id_dist(head_q, scan_q));
  a_limit_end :
  assert property (@(posedge clk) disable iff (!rst_n) limit_on_end);
  a_limit_serial :
  assert property (@(posedge clk) disable iff (!rst_n) !limit_past_serial);
  a_pointer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      limit_dist <= scan_dist && scan_dist <= occupancy);

  // Occupancy
  a_occupancy_max :
  assert property (@(posedge clk) disable iff (!rst_n) int'(occupancy) <= ENTRIES);
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_q) + int'(occupancy) == ENTRIES);
  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty_rt == (head_q == tail_q));
  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_rn2 |-> dist_t'(group_count_rn2) <= free_q);

  // Moves
  logic move_ok_rn2;
  logic move_ok_rt;

  always_comb begin
    move_ok_rn2 = 1'b1;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (rat_all_group_rn2[s].valid && rat_all_group_rn2[s].move &&
          (!rat_all_group_rn2[s].elim || tag_is_const(CFG, rat_all_group_rn2[s].dst))) begin
        move_ok_rn2 = 1'b0;
      end
    end
    move_ok_rt = 1'b1;
    for (int k = 0; k < RET_WIDTH; k++) begin
      if (rob_all_retire_rt[k].valid && rob_all_retire_rt[k].move &&
          tag_is_const(CFG, rob_all_retire_rt[k].dst)) begin
        move_ok_rt = 1'b0;
      end
    end
  end

  // A move is eliminated and names a register, at allocation and at retire
  a_move_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) fire_rn2 |-> move_ok_rn2);
  a_move_retire :
  assert property (@(posedge clk) disable iff (!rst_n) move_ok_rt);

  // Retire
  a_retire_tail :
  assert property (@(posedge clk) disable iff (!rst_n) retire_count <= int'(occupancy));
  a_retire_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) retire_prefix);
  a_retire_completed :
  assert property (@(posedge clk) disable iff (!rst_n) &retire_ok);
  a_retire_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_any && !rcv_all_precise_rt |-> region_ok);
  a_retire_serial_hold :
  assert property (@(posedge clk) disable iff (!rst_n) serial_hold_q |-> !retire_any);
  a_retire_restore :
  assert property (@(posedge clk) disable iff (!rst_n) restore_valid_rs |-> !retire_any);
  a_retire_port :
  assert property (@(posedge clk) disable iff (!rst_n) retire_any |-> commit_count_q != 2'd2);

  // Commit port holds until taken
  a_commit_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_lsu_commit_valid_rt && !lsu_rob_commit_ready_rt |=>
      rob_lsu_commit_valid_rt && $stable(
      rob_lsu_commit_rt
  ));

  // Close and restore requests
  a_close_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid_rn2 && !restore_valid_rs |->
      !fire_rn2 && occupancy != '0 && !mark_valid_view[youngest]);
  a_restore_range :
  assert property (@(posedge clk) disable iff (!rst_n) restore_valid_rs |-> id_dist(
      head_q, restore_flush_rs
  ) <= occupancy);

  // Mark a load before retire can pass it
  //
  // The mark is seen by the search of the next cycle, and the search of this cycle sets the
  // retire bound of the next one. A mark is in time when this cycle's search stops at the
  // marked entry or before it, which a report meets when it comes no later than the load's own
  // completion, or than the completion report of the older store that detected it.
  a_mark_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_valid_rs && id_dist(head_q, mark_rob_rs) < occupancy |->
      id_dist(head_q, search_first) <= id_dist(head_q, mark_rob_rs))
  else $error("mark of entry %0d after the search passed it", mark_rob_rs.idx);

  // Begin precise mode with an empty ROB, so no earlier mark reaches it
  a_precise_entry_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rcv_all_precise_rt ##1 rcv_all_precise_rt |-> occupancy == '0);

  // Allocate every entry with its own exception state, never a stale mark
  logic [ENTRIES-1:0] alloc_check_q;
  logic [ENTRIES-1:0] alloc_exc_q;
  logic alloc_state_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_check_q <= '0;
      alloc_exc_q <= '0;
    end else begin
      alloc_check_q <= '0;
      if (fire_rn2) begin
        for (int s = 0; s < DEC_WIDTH; s++) begin
          if (rat_all_group_rn2[s].valid) begin
            alloc_check_q[rob_add(tail_q, s, ENTRIES).idx] <= 1'b1;
            alloc_exc_q[rob_add(tail_q, s, ENTRIES).idx] <= rat_all_group_rn2[s].exc_valid;
          end
        end
      end
    end
  end

  always_comb begin
    alloc_state_ok = 1'b1;
    for (int i = 0; i < ENTRIES; i++) begin
      if (alloc_check_q[i] && (exc_view[i] != alloc_exc_q[i] || replay_view[i])) begin
        alloc_state_ok = 1'b0;
      end
    end
  end

  a_alloc_exc_state :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_state_ok);

  // Exception report names an allocated entry with an exception
  a_exc_entry :
  assert property (@(posedge clk) disable iff (!rst_n) exc_valid_rt |-> id_dist(
      head_q, exc_rob_rt
  ) < occupancy && exc_view[exc_rob_rt.idx]);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind spk_rob spk_rob_chk #(
    .CFG(CFG)
) u_spk_rob_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .head_q                 (head_q),
    .rob_all_head_rt        (rob_all_head_rt),
    .rob_all_scan_rt        (rob_all_scan_rt),
    .tail_q                 (tail_q),
    .scan_q                 (scan_q),
    .scan_dist_q            (scan_dist_q),
    .limit_dist_q           (limit_dist_q),
    .free_q                 (free_q),
    .empty_rt               (rob_rcv_empty_rt),
    .done_view              (done_view),
    .exc_view               (exc_view),
    .replay_view            (replay_view),
    .mark_valid_view        (mark_valid_view),
    .serial_view            (serial_view),
    .fire_rn2               (fire_rn2),
    .rat_all_group_rn2      (rat_all_group_rn2),
    .group_count_rn2        (group_count_rn2),
    .close_valid_rn2        (rat_rob_close_rn2.valid),
    .rob_all_retire_rt      (rob_all_retire_rt),
    .serial_hold_q          (serial_hold_q),
    .commit_count_q         (commit_count_q),
    .rob_lsu_commit_valid_rt(rob_lsu_commit_valid_rt),
    .rob_lsu_commit_rt      (rob_lsu_commit_rt),
    .lsu_rob_commit_ready_rt(lsu_rob_commit_ready_rt),
    .exc_valid_rt           (rob_rcv_exc_rt.valid),
    .exc_rob_rt             (rob_rcv_exc_rt.rob),
    .rcv_all_precise_rt     (rcv_all_precise_rt),
    .mark_valid_rs          (rcv_rob_mark_rs.valid),
    .mark_rob_rs            (rcv_rob_mark_rs.rob),
    .search_first           (search_first),
    .restore_valid_rs       (rcv_all_restore_rs.valid),
    .restore_flush_rs       (rcv_all_restore_rs.flush_rob)
);
