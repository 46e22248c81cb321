// Rename checker

module spk_rat_chk
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic                                                                  clk,
    input logic                                                                  rst_n,
    input dec_uop_t     [                             DEC_WIDTH-1:0]             dq_rat_head_rn1,
    input logic         [                               COUNT_W-1:0]             rat_dq_take_rn1,
    input logic         [                             DEC_WIDTH-1:0]             rat_fl_take_rn1,
    input rclass_e      [                             DEC_WIDTH-1:0]             rat_fl_req_rn1,
    input logic         [                             DEC_WIDTH-1:0][PREG_W-1:0] fl_rat_preg_rn1,
    input logic         [                             DEC_WIDTH-1:0]             elim_rn1,
    input logic         [                             DEC_WIDTH-1:0]             take_ckpt_rn1,
    input ren_uop_t     [                             DEC_WIDTH-1:0]             group_next_rn1,
    input ren_uop_t     [                             DEC_WIDTH-1:0]             rat_all_group_rn2,
    // Only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input close_t                                                                rat_rob_close_rn2,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                                  close_rn1,
    input ckpt_commit_t                                                          rob_all_commit_rt,
    // Only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input restore_t                                                              rcv_all_restore_rs,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [                                CKPT_W-1:0]             rat_committed_q,
    input logic         [                                CKPT_W-1:0]             rat_young_q,
    input logic         [                                CKPT_W-1:0]             rat_tail_q,
    input logic         [                                CKPT_W-1:0]             rat_free_q,
    input logic         [                                CKPT_W-1:0]             committed_next_rt,
    input logic         [$clog2(CFG.region_max + DEC_WIDTH + 1)-1:0]             rat_region_q,
    input logic                                                                  rob_drained_rn1,
    input logic         [                             DEC_WIDTH-1:0]             move_rn1,
    input logic         [                             DEC_WIDTH-1:0]             rat_perf_move_rn1,
    input logic         [                             DEC_WIDTH-1:0]             rat_perf_move_exec_rn1,
    input ptag_t        [                             DEC_WIDTH-1:0][NUM_SRC-1:0] rat_rdy_src_rn1,
    input logic [DEC_WIDTH-1:0][NUM_SRC-1:0][DEC_WIDTH-1:0] rat_rdy_inherit_rn1,
    input logic [1:0][CFG.lregs-1:0][PREG_W-1:0] rat_retire_q,
    input logic [NUM_BANKS-1:0][BANK_NAMES_W-1:0] rat_fl_int_names_rt,
    input logic [NUM_BANKS-1:0][BANK_NAMES_W-1:0] rat_fl_fp_names_rt
);

  localparam int SLOTS = CFG.ckpt_slots;

  typedef logic [CKPT_W-1:0] slot_t;

  function automatic slot_t slot_inc(slot_t slot);
    return (slot == slot_t'(SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  function automatic slot_t slot_dist(slot_t older, slot_t younger);
    return (younger >= older) ? younger - older : younger + slot_t'(SLOTS) - older;
  endfunction

  logic [DEC_WIDTH-1:0] rn2_ckpt;
  logic                 rn2_busy;
  logic                 alloc_in_order;
  logic                 bound_nearest;
  logic                 branch_bind;
  logic                 sys_alone;
  logic                 point_ok;
  logic                 branch_live;
  logic [DEC_WIDTH-1:0] zero_move;
  logic [DEC_WIDTH-1:0] marked;
  logic [DEC_WIDTH-1:0] rn2_const_ok;
  logic [DEC_WIDTH-1:0] request_ok;
  logic [DEC_WIDTH-1:0] marked_plain;
  logic [DEC_WIDTH-1:0] copy;
  logic [DEC_WIDTH-1:0] copy_blocked;
  logic [DEC_WIDTH-1:0] inherit_ok;
  int                   int_names;
  int                   fp_names;

  // Walk the taken group in slot order to check its allocations and UC_SYS regions
  always_comb begin
    slot_t expected;
    slot_t nearest;
    int    room;
    int    taken;
    expected = rat_tail_q;
    nearest = rat_young_q;
    room = int'(rat_free_q) + $countones(rob_all_commit_rt.valid);
    taken = 0;
    alloc_in_order = 1'b1;
    bound_nearest = 1'b1;
    branch_bind = 1'b1;
    sys_alone = 1'b1;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      rn2_ckpt[s] = rat_all_group_rn2[s].valid && rat_all_group_rn2[s].ckpt_valid;
      if (rat_fl_take_rn1[s]) bound_nearest &= group_next_rn1[s].bound == nearest;
      if (rat_fl_take_rn1[s] && dq_rat_head_rn1[s].uclass inside {UC_BRANCH, UC_JALR} &&
          !take_ckpt_rn1[s]) begin
        branch_bind &= taken == MAX_CKPT_PER_GROUP || taken == room;
      end
      taken += int'(take_ckpt_rn1[s]);
      if (take_ckpt_rn1[s]) begin
        alloc_in_order &= group_next_rn1[s].ckpt == expected && expected != committed_next_rt;
        nearest  = expected;
        expected = slot_inc(expected);
      end
      if (rat_fl_take_rn1[s] && dq_rat_head_rn1[s].uclass == UC_SYS) begin
        if (s == 0) sys_alone &= rat_region_q == '0 || rob_drained_rn1;
        else sys_alone &= take_ckpt_rn1[s-1];
        sys_alone &= take_ckpt_rn1[s];
      end
    end
    rn2_busy = 1'b0;
    for (int s = 0; s < DEC_WIDTH; s++) rn2_busy |= rat_all_group_rn2[s].valid;
  end

  // Compare each RN2 restart point with the slot it names
  always_comb begin
    int taker;
    taker = -1;
    point_ok = 1'b1;
    branch_live = 1'b1;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      bound_pt_t point;
      point = rat_all_group_rn2[s].bound_pt;
      if (rat_all_group_rn2[s].valid && taker >= 0) begin
        point_ok &= rat_all_group_rn2[s].bound == rat_all_group_rn2[taker].ckpt &&
            !point.committed && !point.at && point.ftag == rat_all_group_rn2[taker].ftag;
      end else if (rat_all_group_rn2[s].valid) begin
        point_ok &= point.committed == (rat_all_group_rn2[s].bound == rat_committed_q);
        point_ok &= point.committed || !point.at;
      end else begin
        point_ok &= point == '0;
      end
      if (rat_all_group_rn2[s].valid && rat_all_group_rn2[s].uclass inside {UC_BRANCH, UC_JALR} &&
          !rat_all_group_rn2[s].ckpt_valid) begin
        branch_live &= !point.committed;
      end
      if (rn2_ckpt[s]) taker = s;
    end
  end

  // Find the marks that rename must complete, from the decode fields alone
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      areg_t  dst;
      areg_t  copied;
      idiom_t idiom;
      logic   renamed;
      dst = dq_rat_head_rn1[s].dst;
      copied = dq_rat_head_rn1[s].src[0];
      idiom = dq_rat_head_rn1[s].idiom;
      renamed = dq_rat_head_rn1[s].valid && dq_rat_head_rn1[s].uclass inside {UC_ALU, UC_FPU} &&
          (dst.rclass == RC_FP || (dst.rclass == RC_INT && dst.idx != '0));
      zero_move[s] = renamed && idiom.kind == ID_MOVE && copied.rclass == RC_INT &&
          copied.idx == '0;
      for (int i = 1; i < NUM_SRC; i++) begin
        if (!(dq_rat_head_rn1[s].src[i].rclass == RC_NONE ||
              (dq_rat_head_rn1[s].src[i].rclass == RC_INT && dq_rat_head_rn1[s].src[i].idx == '0)))
          zero_move[s] = 1'b0;
      end
      marked[s] = zero_move[s] ||
          (renamed && idiom.kind == ID_CONST && const_idx_valid(dst.rclass, idiom.const_idx));
      marked_plain[s] = !dq_rat_head_rn1[s].exc_valid &&
          !class_takes_ckpt(dq_rat_head_rn1[s].uclass);
      copy[s] = renamed && idiom.kind == ID_MOVE && copied.rclass == dst.rclass &&
          !(copied.rclass == RC_INT && copied.idx == '0);
      copy_blocked[s] = 1'b0;
      for (int j = 0; j < s; j++) begin
        if (dq_rat_head_rn1[j].valid && dq_rat_head_rn1[j].idiom.kind == ID_MOVE &&
            dq_rat_head_rn1[j].dst == copied)
          copy_blocked[s] = 1'b1;
      end
    end
  end

  // Check that each inherit select names one RN2 move that holds a register
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      inherit_ok[s] = 1'b1;
      for (int i = 0; i < NUM_SRC; i++) begin
        if ($countones(rat_rdy_inherit_rn1[s][i]) > 1) inherit_ok[s] = 1'b0;
        for (int m = 0; m < DEC_WIDTH; m++) begin
          if (rat_rdy_inherit_rn1[s][i][m] && !(rat_all_group_rn2[m].valid &&
              rat_all_group_rn2[m].move && !tag_is_const(CFG, rat_all_group_rn2[m].dst) &&
              rat_all_group_rn2[m].dst == rat_rdy_src_rn1[s][i]))
            inherit_ok[s] = 1'b0;
        end
      end
    end
  end

  // Add the bank counts and the constant names of each file
  always_comb begin
    int_names = 0;
    fp_names  = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      int_names += int'(rat_fl_int_names_rt[b]);
      fp_names  += int'(rat_fl_fp_names_rt[b]);
    end
    for (int l = 0; l < CFG.lregs; l++) begin
      int_names += int'(preg_is_const(CFG, RC_INT, rat_retire_q[0][l]));
      fp_names  += int'(preg_is_const(CFG, RC_FP, rat_retire_q[1][l]));
    end
  end

  // Check the destination of every RN2 slot and every freelist request of a taken slot
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      rn2_const_ok[s] = !rat_all_group_rn2[s].valid || rat_all_group_rn2[s].move ||
          rat_all_group_rn2[s].elim == tag_is_const(CFG, rat_all_group_rn2[s].dst);
      request_ok[s] = !rat_fl_take_rn1[s] || ((elim_rn1[s] || move_rn1[s]) ?
          rat_fl_req_rn1[s] == RC_NONE : !preg_is_const(CFG, rat_fl_req_rn1[s], fl_rat_preg_rn1[s]));
    end
  end

  // Take is a prefix and never happens in a restore cycle
  a_take_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((rat_fl_take_rn1 + 1'b1) & rat_fl_take_rn1) == '0 &&
      $countones(
      rat_fl_take_rn1
  ) == int'(rat_dq_take_rn1));

  a_no_take_restore :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_all_restore_rs.valid |-> rat_fl_take_rn1 == '0 && !close_rn1);

  // At most MAX_CKPT_PER_GROUP checkpoints per group
  a_group_ckpt_max :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      rn2_ckpt
  ) <= MAX_CKPT_PER_GROUP && $countones(
      take_ckpt_rn1
  ) <= MAX_CKPT_PER_GROUP);

  // Slots are allocated in ring order and never past the committed slot, counting the
  // slots that this cycle's commit returns
  a_ring_tail :
  assert property (@(posedge clk) disable iff (!rst_n) rat_tail_q == slot_inc(rat_young_q));

  a_ring_free :
  assert property (@(posedge clk) disable iff (!rst_n) rat_free_q == slot_t'(SLOTS - 1) - slot_dist(
      rat_committed_q, rat_young_q
  ));

  a_alloc_order :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_in_order);

  // Every taken micro-op binds to the nearest older checkpoint, which can be one of its own group
  a_bound_nearest :
  assert property (@(posedge clk) disable iff (!rst_n) bound_nearest);

  // A branch goes without a checkpoint only when no slot is free or its group took three
  a_branch_bind :
  assert property (@(posedge clk) disable iff (!rst_n) branch_bind);

  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      take_ckpt_rn1
  ) + int'(close_rn1) <= int'(rat_free_q) + $countones(
      rob_all_commit_rt.valid
  ));

  // Only allocated slots are committed, in ring order
  a_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_all_commit_rt.valid[0] |->
      rob_all_commit_rt.slot[0] == slot_inc(
      rat_committed_q
  ) && rat_committed_q != rat_young_q);

  a_commit_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_all_commit_rt.valid[1] |->
      rob_all_commit_rt.valid[0] && rob_all_commit_rt.slot[1] == slot_inc(
      rob_all_commit_rt.slot[0]
  ) && rob_all_commit_rt.slot[0] != rat_young_q);

  // A restore keeps the committed slot and frees only younger ones
  a_restore_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_all_restore_rs.valid && !rcv_all_restore_rs.retire_map |->
      slot_dist(
      committed_next_rt, rcv_all_restore_rs.slot
  ) <= slot_dist(
      committed_next_rt, rat_young_q
  ) && slot_dist(
      rat_committed_q, committed_next_rt
  ) <= slot_dist(
      rat_committed_q, rat_young_q
  ));

  // The idle close happens only with RN2 empty
  a_close_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rat_rob_close_rn2.valid |-> !rn2_busy);

  // The open region never exceeds the limit, and a UC_SYS sits alone in its region
  a_region_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rat_region_q < $bits(
      rat_region_q
  )'(CFG.region_max));

  a_sys_alone :
  assert property (@(posedge clk) disable iff (!rst_n) sys_alone);

  // The restart point names the bound slot, the committed one only by the mark
  a_bound_point :
  assert property (@(posedge clk) disable iff (!rst_n) point_ok);

  // A branch goes without a checkpoint only when the slots ahead of it in its group
  // took the room, or when no slot is free, and then the youngest slot is live. It
  // therefore never binds to the committed checkpoint in RN1.
  a_bound_branch_live :
  assert property (@(posedge clk) disable iff (!rst_n) branch_live);

  // A copy of x0 reaches RN2 as a constant 0, never as a move
  for (genvar s = 0; s < DEC_WIDTH; s++) begin : g_slot
    a_zero_move_const :
    assert property (@(posedge clk) disable iff (!rst_n)
        rat_fl_take_rn1[s] && zero_move[s] |=>
        rat_all_group_rn2[s].valid && rat_all_group_rn2[s].elim && !rat_all_group_rn2[s].move &&
        rat_all_group_rn2[s].dst.idx == const_preg(
        CFG, rat_all_group_rn2[s].dst.rclass, '0
    ));
  end

  // Every taken micro-op is eliminated exactly when its mark asks for it
  a_elim_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rat_fl_take_rn1 & (elim_rn1 ^ marked)) == '0);

  // A constant-marked RN2 slot names a constant, and no executing slot does
  a_elim_dst :
  assert property (@(posedge clk) disable iff (!rst_n) rn2_const_ok == '1);

  // An eliminated constant or move requests no register, and the freelist never
  // offers a constant
  a_elim_request :
  assert property (@(posedge clk) disable iff (!rst_n) request_ok == '1);

  // A source that names a constant enters RN2 ready
  for (genvar s = 0; s < DEC_WIDTH; s++) begin : g_const_src
    for (genvar i = 0; i < NUM_SRC; i++) begin : g_src
      a_const_src_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          rat_all_group_rn2[s].valid && tag_is_const(CFG, rat_all_group_rn2[s].src[i].tag) |->
          rat_all_group_rn2[s].src[i].ready);
    end
  end

  // An eliminated micro-op reads none of its sources
  for (genvar s = 0; s < DEC_WIDTH; s++) begin : g_elim_src
    for (genvar i = 0; i < NUM_SRC; i++) begin : g_src
      a_elim_no_read :
      assert property (@(posedge clk) disable iff (!rst_n)
          rat_all_group_rn2[s].valid && rat_all_group_rn2[s].elim |->
          rat_all_group_rn2[s].src[i].zero && rat_all_group_rn2[s].src[i].ready &&
          rat_all_group_rn2[s].src[i].tag.rclass == RC_NONE);
    end
  end

  // Decode marks no micro-op with an exception or a checkpoint class of its own
  a_elim_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rat_fl_take_rn1 & marked & ~marked_plain) == '0);

  // Every taken copy is eliminated exactly when no older move-marked slot writes its source
  a_move_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rat_fl_take_rn1 & (move_rn1 ^ (copy & ~copy_blocked))) == '0);

  a_move_perf :
  assert property (@(posedge clk) disable iff (!rst_n)
      rat_perf_move_rn1 == (rat_fl_take_rn1 & copy & ~copy_blocked) &&
      rat_perf_move_exec_rn1 == (rat_fl_take_rn1 & copy & copy_blocked));

  // An eliminated move names what its source 0 resolved to
  for (genvar s = 0; s < DEC_WIDTH; s++) begin : g_move_dst
    a_move_dst :
    assert property (@(posedge clk) disable iff (!rst_n)
        rat_fl_take_rn1[s] && move_rn1[s] |->
        group_next_rn1[s].move && group_next_rn1[s].elim &&
        group_next_rn1[s].dst == rat_rdy_src_rn1[s][0]);
  end

  // Only an eliminated move carries the move bits
  a_move_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rat_fl_take_rn1 & ~move_rn1 & {group_next_rn1[5].move, group_next_rn1[4].move,
       group_next_rn1[3].move, group_next_rn1[2].move, group_next_rn1[1].move,
       group_next_rn1[0].move}) == '0);

  a_inherit :
  assert property (@(posedge clk) disable iff (!rst_n) inherit_ok == '1);

  // The retirement map holds one name per logical register of each file
  a_names :
  assert property (@(posedge clk) disable iff (!rst_n)
      int_names == CFG.lregs && fp_names == CFG.lregs);

endmodule

bind spk_rat spk_rat_chk #(.CFG(CFG)) u_rat_chk (.*);
