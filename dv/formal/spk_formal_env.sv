// Formal environment of the rename state

// Every choice input is legal whatever its value, so the harnesses need no
// assumption beyond reset and also run under random stimulus.

module spk_formal_env
  import spk_pkg::*;
#(
    parameter cfg_t CFG        = CFG_FORMAL,
    parameter int   HEAD_SLOTS = DEC_WIDTH
) (
    input logic clk,
    input logic rst_n,

    // Choices
    input dec_uop_t [DEC_WIDTH-1:0] any_head_rn1,
    input logic     [          2:0] any_retire_rt,
    input logic                     any_restore_rs,
    input logic     [          1:0] any_restore_kind_rs,
    input logic     [          3:0] any_restore_entry_rs,
    input logic                     any_precise_rs,
    input logic                     any_close_rt,

    // Decode head, legal form
    output dec_uop_t [DEC_WIDTH-1:0] env_rat_head_rn1,

    // Rename group and idle close
    input ren_uop_t [DEC_WIDTH-1:0] rat_all_group_rn2,
    input logic                     arb_rat_stall_rn2,
    input close_t                   rat_rob_close_rn2,

    // ROB and recovery
    output logic         [      ROB_W:0] rob_rat_free_rn1,
    output logic                         rob_rat_close_req_rt,
    output retire_t      [RET_WIDTH-1:0] rob_all_retire_rt,
    output ckpt_commit_t                 rob_all_commit_rt,
    output restore_t                     rcv_all_restore_rs,
    output logic                         rcv_all_precise_rt,

    // Retirement map as the retire stream defines it
    output logic [MAX_PREGS-1:0] env_int_retire_map_rt,
    output logic [MAX_PREGS-1:0] env_fp_retire_map_rt,

    // Live ROB entries for the properties
    output logic    [CFG.rob_entries-1:0]             env_live,
    output rclass_e [CFG.rob_entries-1:0]             env_dst_class,
    output logic    [CFG.rob_entries-1:0][PREG_W-1:0] env_prev,
    output logic    [CFG.rob_entries-1:0][PREG_W-1:0] env_dst,
    output logic    [CFG.rob_entries-1:0]             env_move,

    // Logical retirement map, for the name counts
    output logic [1:0][CFG.lregs-1:0][PREG_W-1:0] env_retire_maps_rt,

    // Restore of a branch without a checkpoint
    output logic env_bound_restore,
    output logic env_bound_committed,

    // Environment faults that the properties report
    output logic env_overflow,
    output logic env_close_bad,
    output logic env_bound_bad
);

  localparam int ENTRIES = CFG.rob_entries;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int LREGS = CFG.lregs;
  localparam int LIDX_W = $clog2(LREGS);
  localparam int KIND_ENTRY = 0;
  localparam int KIND_COMMITTED = 1;
  localparam int KIND_RETIRE_MAP = 2;
  localparam int KIND_BOUND = 3;

  typedef struct packed {
    rclass_e cls;
    logic [PREG_W-1:0] dst;
    logic [LIDX_W-1:0] lreg;
    logic [PREG_W-1:0] prev;
    logic move;
    logic ckpt_valid;
    logic [CKPT_W-1:0] ckpt;
    logic branch;
    logic [CKPT_W-1:0] bound;
  } entry_t;

  typedef logic [1:0][LREGS-1:0][PREG_W-1:0] maps_t;

  function automatic maps_t maps_reset();
    maps_t maps;
    for (int l = 0; l < LREGS; l++) begin
      maps[0][l] = PREG_W'(l);
      maps[1][l] = PREG_W'(l);
    end
    return maps;
  endfunction

  // State
  entry_t [  ENTRIES-1:0] rob_q;
  logic   [  ENTRY_W-1:0] head_q;
  logic   [    ENTRY_W:0] count_q;
  logic   [   CKPT_W-1:0] committed_q;
  logic                   precise_q;
  logic                   partial_q;
  logic                   retired_q;
  maps_t                  retire_map_q;

  entry_t [  ENTRIES-1:0] rel;
  logic   [  ENTRIES-1:0] rel_live;
  logic   [  ENTRIES-1:0] end_from;
  logic   [RET_WIDTH-1:0] retire;
  logic   [    ENTRY_W:0] retire_count;
  logic   [   CKPT_W-1:0] committed_next;
  logic                   partial_next;
  logic                   precise_next;
  maps_t                  retire_map_next;
  logic                   restore;
  logic   [    ENTRY_W:0] keep_count;
  logic   [DEC_WIDTH-1:0] group_valid;
  logic                   fire;
  logic   [    ENTRY_W:0] group_count;
  logic                   close_mark;
  logic   [  ENTRIES-1:0] bound_owner;
  logic                   bound_live;

  // Legalize the decode head
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      env_rat_head_rn1[s] = '0;
      env_rat_head_rn1[s].valid = any_head_rn1[s].valid && (s < HEAD_SLOTS) &&
          (s == 0 || env_rat_head_rn1[s-1].valid);
      env_rat_head_rn1[s].uclass = (any_head_rn1[s].uclass > UC_SYS) ? UC_ALU :
          any_head_rn1[s].uclass;
      env_rat_head_rn1[s].dst.rclass = (any_head_rn1[s].dst.rclass == RC_FP) ? RC_FP :
          (any_head_rn1[s].dst.rclass == RC_INT) ? RC_INT : RC_NONE;
      env_rat_head_rn1[s].dst.idx = LREG_W'(any_head_rn1[s].dst.idx[LIDX_W-1:0]);
      for (int i = 0; i < NUM_SRC; i++) begin
        env_rat_head_rn1[s].src[i].rclass = RC_NONE;
      end

      // Name source 0, which a move mark copies and which may be x0
      env_rat_head_rn1[s].src[0].rclass = (any_head_rn1[s].src[0].rclass == RC_FP) ? RC_FP :
          (any_head_rn1[s].src[0].rclass == RC_INT) ? RC_INT : RC_NONE;
      env_rat_head_rn1[s].src[0].idx = LREG_W'(any_head_rn1[s].src[0].idx[LIDX_W-1:0]);

      // Mark any micro-op except one of a class that takes a checkpoint, with
      // any constant index. No micro-op here has a decode-time exception.
      env_rat_head_rn1[s].idiom.const_idx = any_head_rn1[s].idiom.const_idx;
      env_rat_head_rn1[s].idiom.kind = (any_head_rn1[s].idiom.kind inside {ID_CONST, ID_MOVE} &&
          !class_takes_ckpt(env_rat_head_rn1[s].uclass)) ? any_head_rn1[s].idiom.kind : ID_NONE;
    end
  end

  // View the ROB from its head
  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      rel[k] = rob_q[ENTRY_W'(head_q+ENTRY_W'(k))];
      rel_live[k] = (ENTRY_W + 1)'(k) < count_q;
    end
    end_from[ENTRIES-1] = rel_live[ENTRIES-1] && rel[ENTRIES-1].ckpt_valid;
    for (int k = ENTRIES - 2; k >= 0; k--) begin
      end_from[k] = end_from[k+1] || (rel_live[k] && rel[k].ckpt_valid);
    end
  end

  // Close the open region only outside precise mode and never right after a retire
  assign rob_rat_close_req_rt = any_close_rt && !precise_q && !retired_q;

  // Retire a prefix: whole regions and at most two region ends, or one
  // micro-op at a time in precise mode. Nothing retires in a restore cycle,
  // as in spk_rob.
  always_comb begin
    int ends;
    ends = 0;
    rob_all_retire_rt = '0;
    rob_all_commit_rt = '0;
    retire_count = '0;
    committed_next = committed_q;
    partial_next = partial_q;
    precise_next = precise_q;
    retire_map_next = retire_map_q;
    for (int k = 0; k < RET_WIDTH; k++) begin
      retire[k] = rel_live[k] && (3'(k) < any_retire_rt) && (k == 0 || retire[k-1]) &&
          !rob_rat_close_req_rt && !rat_rob_close_rn2.valid && !restore &&
          (precise_q ? (k == 0) : (end_from[k] && ends < MAX_REGION_ENDS));
      if (retire[k]) begin
        retire_count = retire_count + 1'b1;
        rob_all_retire_rt[k].valid = 1'b1;
        rob_all_retire_rt[k].move = rel[k].move;
        rob_all_retire_rt[k].dst = '{rclass: rel[k].cls, idx: rel[k].dst};
        rob_all_retire_rt[k].dst_lreg = LREG_W'(rel[k].lreg);
        rob_all_retire_rt[k].prev = rel[k].prev;
        partial_next = !rel[k].ckpt_valid;
        if (rel[k].cls == RC_INT && rel[k].lreg != '0) retire_map_next[0][rel[k].lreg] = rel[k].dst;
        if (rel[k].cls == RC_FP) retire_map_next[1][rel[k].lreg] = rel[k].dst;
        if (rel[k].ckpt_valid) begin
          rob_all_commit_rt.valid[ends] = 1'b1;
          rob_all_commit_rt.slot[ends] = rel[k].ckpt;
          committed_next = rel[k].ckpt;
          precise_next = 1'b0;
          ends++;
        end
      end
    end
  end

  // Find the checkpoint that a branch without one is bound to
  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      bound_owner[k] = rel_live[k] && rel[k].ckpt_valid && (k < int'(any_restore_entry_rs)) &&
          rel[k].ckpt == rel[any_restore_entry_rs].bound;
    end
    bound_live = |bound_owner;
  end

  // Restore a live checkpoint, the committed one at a region boundary, or
  // the retirement map in precise mode. A mispredicted branch without a
  // checkpoint restores the slot it is bound to and flushes every entry after
  // that slot's micro-op.
  always_comb begin
    rcv_all_restore_rs = '0;
    keep_count = '0;
    restore = 1'b0;
    env_bound_restore = 1'b0;
    env_bound_committed = 1'b0;
    if (any_restore_rs) begin
      unique case (int'(any_restore_kind_rs))
        KIND_COMMITTED: begin
          restore = !precise_q && !partial_q;
          rcv_all_restore_rs.slot = committed_q;
          rcv_all_restore_rs.kind = RK_INTERRUPT;
          keep_count = '0;
        end
        KIND_RETIRE_MAP: begin
          restore = precise_q;
          rcv_all_restore_rs.retire_map = 1'b1;
          rcv_all_restore_rs.slot = committed_q;
          rcv_all_restore_rs.kind = RK_TRAP;
          keep_count = '0;
        end
        KIND_BOUND: begin
          restore = rel_live[any_restore_entry_rs] && rel[any_restore_entry_rs].branch &&
              !rel[any_restore_entry_rs].ckpt_valid;
          rcv_all_restore_rs.slot = rel[any_restore_entry_rs].bound;
          rcv_all_restore_rs.kind = RK_BOUND;
          keep_count = '0;
          for (int k = 0; k < ENTRIES; k++) begin
            if (bound_owner[k]) keep_count = (ENTRY_W + 1)'(k) + 1'b1;
          end

          // Without a live owner the bound slot is the committed one, which
          // precise mode replaces with the retirement map
          if (!bound_live) begin
            restore &= rel[any_restore_entry_rs].bound == committed_q &&
                (precise_q || !partial_q);
            rcv_all_restore_rs.retire_map = precise_q;
            if (precise_q) rcv_all_restore_rs.kind = RK_TRAP;
          end
          env_bound_restore   = restore;
          env_bound_committed = restore && !bound_live;
        end
        default: begin
          restore = rel_live[any_restore_entry_rs] && rel[any_restore_entry_rs].ckpt_valid;
          rcv_all_restore_rs.slot = rel[any_restore_entry_rs].ckpt;
          rcv_all_restore_rs.kind = RK_MISPREDICT;
          keep_count = (ENTRY_W + 1)'(any_restore_entry_rs) + 1'b1;
        end
      endcase
    end
    if (!restore) keep_count = '0;
    rcv_all_restore_rs.valid = restore;
  end

  assign rcv_all_precise_rt = precise_q;

  // Count the RN2 group, which holds ROB room already
  always_comb begin
    group_count = '0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      group_valid[s] = rat_all_group_rn2[s].valid;
      group_count = group_count + (ENTRY_W + 1)'(group_valid[s]);
    end
  end

  assign fire = (|group_valid) && !arb_rat_stall_rn2 && !restore;
  assign rob_rat_free_rn1 = (ROB_W + 1)'(ENTRIES) - (ROB_W + 1)'(count_q) -
      (ROB_W + 1)'(group_count);
  assign close_mark = rat_rob_close_rn2.valid && !restore && count_q != '0;

  // Report a group that overfills the ROB, and a close on an empty ROB or of a closed region
  assign env_overflow = fire && ((ENTRY_W + 2)'(count_q) + (ENTRY_W + 2)'(group_count) >
      (ENTRY_W + 2)'(ENTRIES));
  assign env_close_bad = rat_rob_close_rn2.valid && !restore && (count_q == '0 ||
      rel[ENTRY_W'(count_q-1'b1)].ckpt_valid || retire_count != '0);

  // Update the ROB
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      count_q <= '0;
      committed_q <= '0;
      precise_q <= 1'b0;
      partial_q <= 1'b0;
      retired_q <= 1'b0;
      retire_map_q <= maps_reset();
    end else begin
      logic [ENTRY_W:0] tail;
      head_q <= head_q + ENTRY_W'(retire_count);
      retired_q <= retire_count != '0;
      committed_q <= committed_next;
      retire_map_q <= retire_map_next;
      partial_q <= partial_next;
      precise_q <= precise_next;
      if (restore && any_restore_kind_rs == 2'(KIND_COMMITTED) && any_precise_rs) begin
        precise_q <= 1'b1;
      end
      if (restore && rcv_all_restore_rs.retire_map) begin
        precise_q <= 1'b0;
        partial_q <= 1'b0;
      end
      count_q <= restore ? keep_count : count_q - retire_count;
      if (close_mark) begin
        rob_q[ENTRY_W'(head_q+count_q-1'b1)].ckpt_valid <= 1'b1;
        rob_q[ENTRY_W'(head_q+count_q-1'b1)].ckpt <= rat_rob_close_rn2.slot;
      end
      if (fire) begin
        tail = '0;
        for (int s = 0; s < DEC_WIDTH; s++) begin
          if (group_valid[s]) begin
            rob_q[ENTRY_W'(head_q+count_q+tail)] <= '{
                cls: rat_all_group_rn2[s].dst.rclass,
                dst: rat_all_group_rn2[s].dst.idx,
                lreg: rat_all_group_rn2[s].dst_lreg[LIDX_W-1:0],
                prev: rat_all_group_rn2[s].prev,
                move: rat_all_group_rn2[s].move,
                ckpt_valid: rat_all_group_rn2[s].ckpt_valid,
                ckpt: rat_all_group_rn2[s].ckpt,
                branch: rat_all_group_rn2[s].uclass inside {UC_BRANCH, UC_JALR},
                bound: rat_all_group_rn2[s].bound
            };
            tail = tail + 1'b1;
          end
        end
        count_q <= count_q - retire_count + group_count;
      end
    end
  end

  // Report a branch without a checkpoint whose bound slot is not the nearest
  // older checkpoint, or the committed one when no older entry holds one
  always_comb begin
    env_bound_bad = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      logic [CKPT_W-1:0] nearest;
      nearest = committed_q;
      for (int k = 0; k < e; k++) begin
        if (rel_live[k] && rel[k].ckpt_valid) nearest = rel[k].ckpt;
      end
      if (rel_live[e] && rel[e].branch && !rel[e].ckpt_valid && rel[e].bound != nearest) begin
        env_bound_bad = 1'b1;
      end
    end
  end

  assign env_retire_maps_rt = retire_map_q;

  // Export the retirement map and the live entries. A constant has no column
  // in spk_live, so a map entry naming one sets no bit.
  always_comb begin
    env_int_retire_map_rt = '0;
    env_fp_retire_map_rt  = '0;
    for (int l = 0; l < LREGS; l++) begin
      if (!preg_is_const(CFG, RC_INT, retire_map_q[0][l]))
        env_int_retire_map_rt[retire_map_q[0][l]] = 1'b1;
      if (!preg_is_const(CFG, RC_FP, retire_map_q[1][l]))
        env_fp_retire_map_rt[retire_map_q[1][l]] = 1'b1;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      env_live[e] = ENTRY_W'(ENTRY_W'(e) - head_q) < ENTRY_W'(count_q) || count_q == (ENTRY_W + 1)'(ENTRIES);
      env_dst_class[e] = rob_q[e].cls;
      env_prev[e] = rob_q[e].prev;
      env_dst[e] = rob_q[e].dst;
      env_move[e] = rob_q[e].move;
    end
  end

endmodule
