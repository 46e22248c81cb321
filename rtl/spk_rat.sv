// Register alias table

module spk_rat
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic clk,
    input logic rst_n,

    // Decode queue head
    input  dec_uop_t [DEC_WIDTH-1:0] dq_rat_head_rn1,
    output logic     [  COUNT_W-1:0] rat_dq_take_rn1,

    // Freelist
    output rclass_e [DEC_WIDTH-1:0]             rat_fl_req_rn1,
    input  logic    [DEC_WIDTH-1:0][PREG_W-1:0] fl_rat_preg_rn1,
    input  logic    [DEC_WIDTH-1:0]             fl_rat_avail_rn1,
    output logic    [DEC_WIDTH-1:0]             rat_fl_take_rn1,
    output logic    [DEC_WIDTH-1:0][CKPT_W-1:0] rat_fl_bound_rn1,

    // Ready table
    output ptag_t [DEC_WIDTH-1:0][NUM_SRC-1:0] rat_rdy_src_rn1,
    input  logic  [DEC_WIDTH-1:0][NUM_SRC-1:0] rdy_rat_ready_rn1,

    // Allocation room
    input logic [ROB_W:0] rob_rat_free_rn1,
    input logic [ LQ_W:0] dsp_rat_lq_free_rn1,
    input logic [ SQ_W:0] dsp_rat_sq_free_rn1,

    // RN2 group
    input  logic                     arb_rat_stall_rn2,
    output ren_uop_t [DEC_WIDTH-1:0] rat_all_group_rn2,

    // Region close
    input  logic   rob_rat_close_req_rt,
    output close_t rat_rob_close_rn2,

    // Retire and checkpoint commit
    input  retire_t      [RET_WIDTH-1:0] rob_all_retire_rt,
    input  ckpt_commit_t                 rob_all_commit_rt,
    output logic         [   CKPT_W-1:0] rat_rcv_committed_rt,

    // Event counters
    output perf_stall_t                 rat_perf_stall_rn2,
    output logic        [DEC_WIDTH-1:0] rat_perf_const_rn1,
    output logic        [DEC_WIDTH-1:0] rat_perf_move_rn1,
    output logic        [DEC_WIDTH-1:0] rat_perf_move_exec_rn1,

    // Snoop state taken through a move in RN2
    output logic [DEC_WIDTH-1:0][NUM_SRC-1:0][DEC_WIDTH-1:0] rat_rdy_inherit_rn1,

    // Names held by the retirement map, per bank
    output logic [NUM_BANKS-1:0][BANK_NAMES_W-1:0] rat_fl_int_names_rt,
    output logic [NUM_BANKS-1:0][BANK_NAMES_W-1:0] rat_fl_fp_names_rt,

    // Restore
    input restore_t rcv_all_restore_rs
);

  localparam int LREGS = CFG.lregs;
  localparam int LIDX_W = $clog2(LREGS);
  localparam int SLOTS = CFG.ckpt_slots;
  localparam int REGION_MAX = CFG.region_max;
  localparam int REGION_W = $clog2(REGION_MAX + DEC_WIDTH + 1);
  localparam int GROUP_COUNT_W = $clog2(DEC_WIDTH + 1);
  localparam int CKPT_COUNT_W = $clog2(MAX_CKPT_PER_GROUP + 1);
  localparam int CLASS_INT = 0;
  localparam int CLASS_FP = 1;

  typedef logic [CKPT_W-1:0] slot_t;
  typedef logic [REGION_W-1:0] region_t;
  typedef logic [GROUP_COUNT_W-1:0] group_count_t;
  typedef logic [CKPT_COUNT_W-1:0] ckpt_count_t;
  typedef logic [LREGS-1:0][PREG_W-1:0] map_t;
  typedef map_t [1:0] maps_t;

  // Early part of a rename lookup: the tag without the offer, the older slots
  // whose offer it takes, and what it says about readiness
  typedef struct packed {
    logic [PREG_W-1:0]    preg;
    logic [DEC_WIDTH-1:0] offer;
    logic [DEC_WIDTH-1:0] via_move;
    logic                 const_tag;
    logic                 dep;
    logic [DEC_WIDTH-1:0] inherit;
  } resolve_t;

  // Slot ring arithmetic
  function automatic slot_t slot_inc(slot_t slot);
    return (slot == slot_t'(SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Distance from an older slot to a younger one along the ring
  function automatic slot_t slot_dist(slot_t older, slot_t younger);
    return (younger >= older) ? younger - older : younger + slot_t'(SLOTS) - older;
  endfunction

  // ROB index one entry older
  function automatic rob_id_t rob_prev(rob_id_t id);
    rob_id_t result;
    if (id.idx == '0) begin
      result.idx  = ROB_W'(CFG.rob_entries - 1);
      result.wrap = ~id.wrap;
    end else begin
      result.idx  = id.idx - 1'b1;
      result.wrap = id.wrap;
    end
    return result;
  endfunction

  function automatic logic [LIDX_W-1:0] lidx(logic [LREG_W-1:0] idx);
    return idx[LIDX_W-1:0];
  endfunction

  // Map read by register class
  function automatic logic [PREG_W-1:0] map_read(maps_t maps, areg_t areg);
    return (areg.rclass == RC_FP) ? maps[CLASS_FP][lidx(areg.idx)] :
        maps[CLASS_INT][lidx(areg.idx)];
  endfunction

  function automatic logic zero_or_none(areg_t areg);
    return areg.rclass == RC_NONE || (areg.rclass == RC_INT && areg.idx == '0);
  endfunction

  // Keep the highest set bit of a slot vector
  function automatic logic [DEC_WIDTH-1:0] youngest(logic [DEC_WIDTH-1:0] match);
    logic [DEC_WIDTH-1:0] result;
    for (int j = 0; j < DEC_WIDTH; j++) begin
      result[j] = match[j] && ((match >> (j + 1)) == '0);
    end
    return result;
  endfunction

  // Apply the destinations of the masked RN2 slots to a map, youngest last
  function automatic maps_t maps_apply(maps_t maps, ren_uop_t [DEC_WIDTH-1:0] group,
                                       logic [DEC_WIDTH-1:0] mask);
    maps_t result;
    result = maps;
    for (int j = 0; j < DEC_WIDTH; j++) begin
      if (mask[j] && group[j].valid && group[j].dst.rclass == RC_INT) begin
        result[CLASS_INT][lidx(group[j].dst_lreg)] = group[j].dst.idx;
      end
      if (mask[j] && group[j].valid && group[j].dst.rclass == RC_FP) begin
        result[CLASS_FP][lidx(group[j].dst_lreg)] = group[j].dst.idx;
      end
    end
    return result;
  endfunction

  // Reset map: logical i of each class on physical i
  function automatic maps_t maps_reset();
    maps_t result;
    for (int l = 0; l < LREGS; l++) begin
      result[CLASS_INT][l] = PREG_W'(l);
      result[CLASS_FP][l]  = PREG_W'(l);
    end
    return result;
  endfunction

  // State
  maps_t                                                               rat_spec_q;
  maps_t                                                               rat_retire_q;
  ren_uop_t     [         DEC_WIDTH-1:0]                               rat_group_q;
  close_t                                                              rat_close_q;
  slot_t                                                               rat_committed_q;
  slot_t                                                               rat_young_q;
  slot_t                                                               rat_tail_q;
  slot_t                                                               rat_free_q;
  region_t                                                             rat_region_q;

  // Restart points
  rob_id_t                                                             rat_rob_tail_q;
  logic         [            FTAG_W-1:0]                               rat_last_ftag_q;
  rob_id_t                                                             rat_young_rob_q;
  logic         [            FTAG_W-1:0]                               rat_young_ftag_q;
  logic                                                                rat_committed_wait_q;
  logic                                                                rat_committed_at_q;
  logic         [            FTAG_W-1:0]                               rat_committed_ftag_q;

  // RN1 decode
  logic         [         DEC_WIDTH-1:0]                               head_valid_rn1;
  rclass_e      [         DEC_WIDTH-1:0]                               head_dst_class_rn1;
  logic         [         DEC_WIDTH-1:0]                               elim_rn1;
  logic         [         DEC_WIDTH-1:0][   PREG_W-1:0]                const_preg_rn1;
  logic         [         DEC_WIDTH-1:0]                               move_mark_rn1;
  logic         [         DEC_WIDTH-1:0]                               move_copy_rn1;
  logic         [         DEC_WIDTH-1:0]                               move_blocked_rn1;
  logic         [         DEC_WIDTH-1:0]                               move_rn1;
  logic         [         DEC_WIDTH-1:0]                               head_load_rn1;
  logic         [         DEC_WIDTH-1:0]                               head_store_rn1;
  logic         [         DEC_WIDTH-1:0]                               head_natural_rn1;
  logic         [         DEC_WIDTH-1:0]                               head_cap_rn1;
  logic         [         DEC_WIDTH-1:0]                               head_forced_rn1;
  logic         [         DEC_WIDTH-1:0]                               head_need_rn1;
  logic         [         DEC_WIDTH-1:0]                               head_branch_rn1;
  logic         [         DEC_WIDTH-1:0]                               head_must_rn1;
  group_count_t [         DEC_WIDTH-1:0]                               head_ckpt_before_rn1;

  // RN1 rename
  logic         [         DEC_WIDTH-1:0][  NUM_SRC-1:0]                src_zero_rn1;
  logic         [         DEC_WIDTH-1:0][  NUM_SRC-1:0]                src_dep_rn1;
  logic         [         DEC_WIDTH-1:0][  NUM_SRC-1:0]                src_const_rn1;
  ptag_t        [         DEC_WIDTH-1:0][  NUM_SRC-1:0]                src_tag_rn1;
  logic         [         DEC_WIDTH-1:0][   PREG_W-1:0]                dst_prev_rn1;
  resolve_t     [         DEC_WIDTH-1:0][  NUM_SRC-1:0]                src_direct_rn1;
  resolve_t     [         DEC_WIDTH-1:0][  NUM_SRC-1:0]                src_flat_rn1;
  resolve_t     [         DEC_WIDTH-1:0]                               prev_direct_rn1;
  resolve_t     [         DEC_WIDTH-1:0]                               prev_flat_rn1;
  resolve_t     [         DEC_WIDTH-1:0]                               move_src_rn1;
  logic         [         DEC_WIDTH-1:0][  NUM_SRC-1:0][DEC_WIDTH-1:0] src_inherit_rn1;
  logic         [         DEC_WIDTH-1:0][   PREG_W-1:0]                dst_early_rn1;
  logic         [         DEC_WIDTH-1:0][   PREG_W-1:0]                dst_preg_rn1;
  logic         [         DEC_WIDTH-1:0]                               move_ready_rn1;

  // RN1 prefix decision
  logic                                                                rn2_busy_rn1;
  logic                                                                rn1_open_rn1;
  logic                                                                rob_drained_rn1;
  logic                                                                rob_drains_rn1;
  logic         [           COUNT_W-1:0]                               retire_count_rt;
  region_t                                                             region_rn1;
  logic                                                                sys_wait_rn1;
  slot_t                                                               slot_room_rn1;
  logic         [               ROB_W:0]                               rob_room_rn1;
  group_count_t                                                        ckpt_limit_rn1;
  logic         [     MAX_REGION_ENDS:0][DEC_WIDTH-1:0]                commit_fit_rn1;
  logic         [     MAX_REGION_ENDS:0][DEC_WIDTH-1:0]                commit_bind_rn1;
  logic         [         DEC_WIDTH-1:0]                               slot_fit_rn1;
  logic         [         DEC_WIDTH-1:0]                               slot_bind_rn1;
  logic         [         DEC_WIDTH-1:0]                               slot_ok_rn1;
  logic         [         DEC_WIDTH-1:0]                               slot_rob_ok_rn1;
  logic         [         DEC_WIDTH-1:0]                               slot_ckpt_ok_rn1;
  logic         [         DEC_WIDTH-1:0]                               take_rn1;
  logic         [           COUNT_W-1:0]                               take_count_rn1;
  logic         [         DEC_WIDTH-1:0]                               take_last_rn1;
  logic         [         DEC_WIDTH-1:0]                               head_taker_rn1;
  logic         [         DEC_WIDTH-1:0]                               take_ckpt_rn1;
  ckpt_count_t                                                         alloc_count_rn1;
  slot_t        [MAX_CKPT_PER_GROUP-1:0]                               ckpt_slot_rn1;
  region_t      [         DEC_WIDTH-1:0]                               region_after_rn1;
  logic                                                                close_rn1;
  ren_uop_t     [         DEC_WIDTH-1:0]                               group_next_rn1;

  // RN2 and restore
  logic                                                                restore_rs;
  logic                                                                fire_rn2;
  logic         [         DEC_WIDTH-1:0]                               group_ckpt_rn2;
  logic         [MAX_CKPT_PER_GROUP-1:0][DEC_WIDTH-1:0]                mask_ckpt_rn2;
  logic         [MAX_CKPT_PER_GROUP-1:0]                               has_ckpt_rn2;
  slot_t        [MAX_CKPT_PER_GROUP-1:0]                               slot_ckpt_rn2;
  maps_t        [MAX_CKPT_PER_GROUP-1:0]                               maps_ckpt_rn2;
  maps_t                                                               maps_group_rn2;
  maps_t                                                               maps_ckpt_rs;
  logic         [MAX_CKPT_PER_GROUP-1:0]                               ckpt_write_rn2;
  slot_t        [MAX_CKPT_PER_GROUP-1:0]                               ckpt_write_slot_rn2;
  maps_t        [MAX_CKPT_PER_GROUP-1:0]                               ckpt_write_maps_rn2;
  rob_id_t      [MAX_CKPT_PER_GROUP-1:0]                               ckpt_write_rob_rn2;
  logic         [MAX_CKPT_PER_GROUP-1:0][   FTAG_W-1:0]                ckpt_write_ftag_rn2;

  // RN2 restart points
  rob_id_t      [         DEC_WIDTH-1:0]                               group_rob_rn2;
  logic         [           COUNT_W-1:0]                               group_count_rn2;
  rob_id_t      [MAX_CKPT_PER_GROUP-1:0]                               rob_ckpt_rn2;
  logic         [MAX_CKPT_PER_GROUP-1:0][   FTAG_W-1:0]                ftag_ckpt_rn2;
  logic         [            FTAG_W-1:0]                               ftag_last_rn2;
  rob_id_t                                                             close_rob_rn2;
  logic                                                                committed_at_rn2;
  logic         [            FTAG_W-1:0]                               committed_ftag_rn2;
  logic                                                                base_committed_rn2;
  bound_pt_t    [         DEC_WIDTH-1:0]                               bound_pt_rn2;
  rob_id_t                                                             restore_rob_rs;
  logic         [            FTAG_W-1:0]                               restore_ftag_rs;
  logic                                                                committed_rewrite_rs;
  logic         [            FTAG_W-1:0]                               commit_ftag_rt;
  logic         [            FTAG_W-1:0]                               committed_ftag_next_rt;

  // Retire
  maps_t                                                               retire_next_rt;
  slot_t                                                               committed_next_rt;
  ckpt_count_t                                                         commit_count_rt;

  // Stall reason
  perf_stall_t                                                         stall_next_rn1;
  perf_stall_t                                                         rat_stall_q;

  // Next state
  logic                                                                retire_any_rt;
  logic                                                                ring_update;
  maps_t                                                               spec_next;
  slot_t                                                               young_next;
  slot_t                                                               free_next;
  region_t                                                             region_next;

  assign restore_rs = rcv_all_restore_rs.valid;

  // Decode the head, where x0 and absent destinations request nothing
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      head_valid_rn1[s] = dq_rat_head_rn1[s].valid;
      head_load_rn1[s]  = head_valid_rn1[s] && dq_rat_head_rn1[s].uclass == UC_LOAD;
      head_store_rn1[s] = head_valid_rn1[s] && dq_rat_head_rn1[s].uclass == UC_STORE;
      unique case (dq_rat_head_rn1[s].dst.rclass)
        RC_INT: begin
          head_dst_class_rn1[s] = (dq_rat_head_rn1[s].dst.idx != '0) ? RC_INT : RC_NONE;
        end
        RC_FP:   head_dst_class_rn1[s] = RC_FP;
        default: head_dst_class_rn1[s] = RC_NONE;
      endcase
      if (!head_valid_rn1[s]) head_dst_class_rn1[s] = RC_NONE;
    end
  end

  // Complete constant marks and copies of x0 at rename. Any other mark is
  // ignored and the micro-op executes. A move mark becomes constant 0 only when
  // every source is x0 or unused, so that a decoder that leaves x0 in source 0
  // of an ADD or OR copy still gets the copy executed.
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      idiom_t                   idiom;
      logic                     arith;
      logic                     const_mark;
      logic                     zero_move;
      logic   [CONST_IDX_W-1:0] const_idx;
      idiom = dq_rat_head_rn1[s].idiom;
      arith = dq_rat_head_rn1[s].uclass inside {UC_ALU, UC_FPU};
      const_mark = idiom.kind == ID_CONST &&
          const_idx_valid(head_dst_class_rn1[s], idiom.const_idx);
      zero_move = idiom.kind == ID_MOVE && dq_rat_head_rn1[s].src[0].rclass == RC_INT &&
          zero_or_none(dq_rat_head_rn1[s].src[0]) && zero_or_none(dq_rat_head_rn1[s].src[1]) &&
          zero_or_none(dq_rat_head_rn1[s].src[2]);
      const_idx = const_mark ? idiom.const_idx : '0;
      elim_rn1[s] = arith && head_dst_class_rn1[s] != RC_NONE && (const_mark || zero_move);
      const_preg_rn1[s] = const_preg(CFG, head_dst_class_rn1[s], const_idx);
    end
  end

  // Find the copies of a register of the destination's file
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      areg_t copied;
      copied = dq_rat_head_rn1[s].src[0];
      move_mark_rn1[s] = head_valid_rn1[s] && dq_rat_head_rn1[s].idiom.kind == ID_MOVE;
      move_copy_rn1[s] = move_mark_rn1[s] && dq_rat_head_rn1[s].uclass inside {UC_ALU, UC_FPU} &&
          head_dst_class_rn1[s] != RC_NONE && copied.rclass == head_dst_class_rn1[s] &&
          !zero_or_none(copied);
    end
  end

  // Execute a copy whose source an older move-marked slot of the group writes.
  // Only marks and logical indices are compared, so every RN1 source is at most
  // one move deep and the register demand is known ahead of the offer.
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      move_blocked_rn1[s] = 1'b0;
      for (int j = 0; j < s; j++) begin
        move_blocked_rn1[s] |= move_mark_rn1[j] && head_dst_class_rn1[j] != RC_NONE &&
            head_dst_class_rn1[j] == dq_rat_head_rn1[s].src[0].rclass &&
            dq_rat_head_rn1[s].src[0].idx == dq_rat_head_rn1[j].dst.idx;
      end
    end
    move_rn1 = move_copy_rn1 & ~move_blocked_rn1;
  end

  // Request a register for every renamed destination that is not eliminated
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      rat_fl_req_rn1[s] = (elim_rn1[s] || move_rn1[s]) ? RC_NONE : head_dst_class_rn1[s];
    end
  end

  // Take a checkpoint by class, and on the micro-op ahead of a UC_SYS
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      head_natural_rn1[s] = head_valid_rn1[s] && class_takes_ckpt(dq_rat_head_rn1[s].uclass);
      if (s + 1 < DEC_WIDTH) begin
        head_natural_rn1[s] |= head_valid_rn1[s] && head_valid_rn1[s+1] &&
            dq_rat_head_rn1[s+1].uclass == UC_SYS;
      end
    end
  end

  // Force a checkpoint on the micro-op that fills the open region
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      head_cap_rn1[s] = 1'b0;
      if (REGION_MAX - 1 - s >= 0) begin
        head_cap_rn1[s] = head_valid_rn1[s] && region_rn1 == region_t'(REGION_MAX - 1 - s);
      end
      head_forced_rn1[s] = head_cap_rn1[s] && (head_natural_rn1 & DEC_WIDTH'((1 << s) - 1)) == '0;
    end
    head_need_rn1 = head_natural_rn1 | head_forced_rn1;
  end

  // Let a branch bind when no slot is left, unless it closes a region
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      head_branch_rn1[s] = head_valid_rn1[s] &&
          dq_rat_head_rn1[s].uclass inside {UC_BRANCH, UC_JALR} && !head_forced_rn1[s];
      if (s + 1 < DEC_WIDTH) begin
        head_branch_rn1[s] &= !(head_valid_rn1[s+1] && dq_rat_head_rn1[s+1].uclass == UC_SYS);
      end
    end
    head_must_rn1 = head_need_rn1 & ~head_branch_rn1;
  end

  // Count checkpoints ahead of each slot
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      head_ckpt_before_rn1[s] = '0;
      for (int j = 0; j < s; j++) begin
        head_ckpt_before_rn1[s] += group_count_t'(head_need_rn1[j]);
      end
    end
  end

  // RN1 rename

  // Resolve a name at slot s from the older slots of the group, the RN2 group
  // and the map, leaving the freelist offer out. An eliminated move of the group
  // is reported in via_move and resolved by the caller.
  function automatic resolve_t resolve_early(
      areg_t name, int s, dec_uop_t [DEC_WIDTH-1:0] head, rclass_e [DEC_WIDTH-1:0] dst_class,
      logic [DEC_WIDTH-1:0] elim, logic [DEC_WIDTH-1:0] move,
      logic [DEC_WIDTH-1:0][PREG_W-1:0] const_pregs, ren_uop_t [DEC_WIDTH-1:0] group, maps_t maps);
    resolve_t                 result;
    logic     [DEC_WIDTH-1:0] group_match;
    logic     [DEC_WIDTH-1:0] rn2_match;
    logic     [DEC_WIDTH-1:0] group_pick;
    logic     [DEC_WIDTH-1:0] rn2_pick;
    logic     [   PREG_W-1:0] group_const;
    logic     [   PREG_W-1:0] rn2_preg;
    logic                     rn2_alloc;
    logic     [DEC_WIDTH-1:0] rn2_move;
    logic     [   PREG_W-1:0] map_preg;
    result = '0;

    for (int j = 0; j < DEC_WIDTH; j++) begin
      group_match[j] = j < s && dst_class[j] != RC_NONE && dst_class[j] == name.rclass &&
          head[j].dst.idx == name.idx;
      rn2_match[j] = group[j].valid && group[j].dst.rclass != RC_NONE &&
          group[j].dst.rclass == name.rclass && group[j].dst_lreg == name.idx;
    end
    group_pick = youngest(group_match);
    rn2_pick = youngest(rn2_match);

    group_const = '0;
    rn2_preg = '0;
    rn2_alloc = 1'b0;
    for (int j = 0; j < DEC_WIDTH; j++) begin
      group_const |= const_pregs[j] & {PREG_W{group_pick[j] && elim[j]}};
      rn2_preg |= group[j].dst.idx & {PREG_W{rn2_pick[j]}};
      rn2_alloc |= rn2_pick[j] && !group[j].elim;
      rn2_move[j] = group[j].move && !tag_is_const(CFG, group[j].dst);
    end
    map_preg = map_read(maps, name);

    if (|group_match) begin
      result.preg = group_const;
      result.offer = group_pick & ~elim & ~move;
      result.via_move = group_pick & move;
      result.const_tag = |(group_pick & elim);
      result.dep = |(group_pick & ~elim & ~move);
    end else if (|rn2_match) begin
      result.preg = rn2_preg;
      result.const_tag = preg_is_const(CFG, name.rclass, rn2_preg);
      result.dep = rn2_alloc;
      result.inherit = rn2_pick & rn2_move;
    end else begin
      result.preg = map_preg;
      result.const_tag = preg_is_const(CFG, name.rclass, map_preg);
    end
    return result;
  endfunction

  // Replace a resolution that ends on an eliminated move of the group by that
  // move's own source-0 resolution. One level is enough, because a move whose
  // source is written by an older move-marked slot is never eliminated.
  function automatic resolve_t resolve_flat(resolve_t direct, resolve_t [DEC_WIDTH-1:0] move_src);
    resolve_t result;
    result = (direct.via_move == '0) ? direct : '0;
    for (int j = 0; j < DEC_WIDTH; j++) begin
      if (direct.via_move[j]) begin
        result.preg |= move_src[j].preg;
        result.offer |= move_src[j].offer;
        result.const_tag |= move_src[j].const_tag;
        result.dep |= move_src[j].dep;
        result.inherit |= move_src[j].inherit;
      end
    end
    result.via_move = '0;
    return result;
  endfunction

  // Decide the early part of every source and previous mapping
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      areg_t dst;
      for (int i = 0; i < NUM_SRC; i++) begin
        areg_t src;
        src = dq_rat_head_rn1[s].src[i];
        src_zero_rn1[s][i] = zero_or_none(src);
        src_direct_rn1[s][i] = src_zero_rn1[s][i] ? '0 : resolve_early(
          src,
          s,
          dq_rat_head_rn1,
          head_dst_class_rn1,
          elim_rn1,
          move_rn1,
          const_preg_rn1,
          rat_group_q,
          rat_spec_q
        );
      end
      dst = '{rclass: head_dst_class_rn1[s], idx: dq_rat_head_rn1[s].dst.idx};
      prev_direct_rn1[s] = (dst.rclass == RC_NONE) ? '0 : resolve_early(
        dst,
        s,
        dq_rat_head_rn1,
        head_dst_class_rn1,
        elim_rn1,
        move_rn1,
        const_preg_rn1,
        rat_group_q,
        rat_spec_q
      );
      move_src_rn1[s] = src_direct_rn1[s][0];
    end
  end

  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        src_flat_rn1[s][i] = resolve_flat(src_direct_rn1[s][i], move_src_rn1);
      end
      prev_flat_rn1[s] = resolve_flat(prev_direct_rn1[s], move_src_rn1);
    end
  end

  // Merge the freelist offer last. This AND-OR is the only logic between the
  // offer and the tags, because the offer is the latest RN1 input.
  function automatic logic [PREG_W-1:0] merge_offer(logic [PREG_W-1:0] early,
                                                    logic [DEC_WIDTH-1:0] pick,
                                                    logic [DEC_WIDTH-1:0][PREG_W-1:0] offer);
    logic [PREG_W-1:0] result;
    result = early;
    for (int j = 0; j < DEC_WIDTH; j++) begin
      result |= offer[j] & {PREG_W{pick[j]}};
    end
    return result;
  endfunction

  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      logic [DEC_WIDTH-1:0] dst_pick;
      for (int i = 0; i < NUM_SRC; i++) begin
        src_const_rn1[s][i] = !src_zero_rn1[s][i] && src_flat_rn1[s][i].const_tag;
        src_dep_rn1[s][i] = !src_zero_rn1[s][i] && src_flat_rn1[s][i].dep;
        src_inherit_rn1[s][i] = src_flat_rn1[s][i].inherit;
        src_tag_rn1[s][i].rclass = src_zero_rn1[s][i] ? RC_NONE : dq_rat_head_rn1[s].src[i].rclass;
        src_tag_rn1[s][i].idx =
            merge_offer(src_flat_rn1[s][i].preg, src_flat_rn1[s][i].offer, fl_rat_preg_rn1);
      end
      dst_prev_rn1[s] = merge_offer(prev_flat_rn1[s].preg, prev_flat_rn1[s].offer, fl_rat_preg_rn1);

      // Name the own offer, a constant, or the register of source 0 of a move
      dst_pick = '0;
      dst_pick[s] = rat_fl_req_rn1[s] != RC_NONE;
      if (move_rn1[s]) dst_pick = src_flat_rn1[s][0].offer;
      dst_early_rn1[s] = (const_preg_rn1[s] & {PREG_W{elim_rn1[s]}}) |
          (src_flat_rn1[s][0].preg & {PREG_W{move_rn1[s]}});
      dst_preg_rn1[s] = merge_offer(dst_early_rn1[s], dst_pick, fl_rat_preg_rn1);
    end
  end

  assign rat_rdy_src_rn1 = src_tag_rn1;

  // Keep the readiness of the copied register for the RN2 snoop of a move
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      move_ready_rn1[s] = src_const_rn1[s][0] || (!src_dep_rn1[s][0] && rdy_rat_ready_rn1[s][0]);
    end
  end

  // Point each source at the RN2 move whose snoop state it takes. Eliminated
  // slots read nothing, except source 0 of a move, whose entry is watched in RN2.
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        rat_rdy_inherit_rn1[s][i] = src_inherit_rn1[s][i];
        if (elim_rn1[s] || (move_rn1[s] && i != 0)) rat_rdy_inherit_rn1[s][i] = '0;
      end
    end
  end

  // RN1 prefix decision

  assign rn2_busy_rn1 = |{rat_group_q[5].valid, rat_group_q[4].valid, rat_group_q[3].valid,
                          rat_group_q[2].valid, rat_group_q[1].valid, rat_group_q[0].valid};
  assign rn1_open_rn1 = !restore_rs && (!rn2_busy_rn1 || !arb_rat_stall_rn2);

  // An empty ROB and RN2 leave the open region empty. Only precise retire can
  // drain a region before it closes, and no close may name a missing micro-op.
  assign rob_drained_rn1 = !rn2_busy_rn1 && rob_rat_free_rn1 == (ROB_W + 1)'(CFG.rob_entries);
  assign region_rn1 = rob_drained_rn1 ? '0 : rat_region_q;

  // Hold a UC_SYS at the head until the open region is closed
  assign sys_wait_rn1 = head_valid_rn1[0] && dq_rat_head_rn1[0].uclass == UC_SYS &&
      region_rn1 != '0;

  // Offer the slots that this cycle's commit returns as well, so a slot is free
  // again in the cycle its region retires
  assign slot_room_rn1 = rat_free_q + slot_t'(commit_count_rt);
  assign ckpt_limit_rn1 = (slot_room_rn1 >= slot_t'(MAX_CKPT_PER_GROUP)) ?
      group_count_t'(MAX_CKPT_PER_GROUP) : group_count_t'(slot_room_rn1);

  // Judge every slot against each possible commit count, then select by the
  // count. The commit list arrives late, so it only drives the final select.
  always_comb begin
    for (int c = 0; c <= MAX_REGION_ENDS; c++) begin
      slot_t        room;
      group_count_t limit;
      room = rat_free_q + slot_t'(c);
      limit = (room >= slot_t'(MAX_CKPT_PER_GROUP)) ? group_count_t'(MAX_CKPT_PER_GROUP) :
          group_count_t'(room);
      for (int s = 0; s < DEC_WIDTH; s++) begin
        commit_fit_rn1[c][s]  = head_ckpt_before_rn1[s] < limit;
        commit_bind_rn1[c][s] = !head_must_rn1[s] && !(room == '0 && head_cap_rn1[s]);
      end
    end
    slot_fit_rn1  = commit_fit_rn1[0];
    slot_bind_rn1 = commit_bind_rn1[0];
    for (int c = 1; c <= MAX_REGION_ENDS; c++) begin
      if (commit_count_rt == ckpt_count_t'(c)) begin
        slot_fit_rn1  = commit_fit_rn1[c];
        slot_bind_rn1 = commit_bind_rn1[c];
      end
    end
  end

  // Offer the ROB entries that retire this cycle as well
  assign rob_room_rn1 = rob_rat_free_rn1 + (ROB_W + 1)'(retire_count_rt);

  logic [DEC_WIDTH-1:0] slot_lsq_ok_rn1;

  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      group_count_t loads;
      group_count_t stores;
      loads  = '0;
      stores = '0;
      for (int j = 0; j <= s; j++) begin
        loads += group_count_t'(head_load_rn1[j]);
        stores += group_count_t'(head_store_rn1[j]);
      end

      // A close request puts a checkpoint on the youngest slot taken, so no slot may bind
      slot_ckpt_ok_rn1[s] = slot_fit_rn1[s] || (slot_bind_rn1[s] && !rob_rat_close_req_rt);
      slot_rob_ok_rn1[s] = (ROB_W + 1)'(s + 1) <= rob_room_rn1;
      slot_lsq_ok_rn1[s] = (LQ_W + 1)'(loads) <= dsp_rat_lq_free_rn1 &&
          (SQ_W + 1)'(stores) <= dsp_rat_sq_free_rn1;
      slot_ok_rn1[s] = head_valid_rn1[s] && fl_rat_avail_rn1[s] &&
          slot_ckpt_ok_rn1[s] && slot_rob_ok_rn1[s] && slot_lsq_ok_rn1[s];
    end
    slot_ok_rn1[0] &= !sys_wait_rn1;
  end

  always_comb begin
    logic prefix;
    prefix = rn1_open_rn1;
    take_count_rn1 = '0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      prefix &= slot_ok_rn1[s];
      take_rn1[s] = prefix;
      take_count_rn1 += COUNT_W'(prefix);
    end
  end

  assign rat_dq_take_rn1 = take_count_rn1;
  assign rat_fl_take_rn1 = take_rn1;

  // Mark checkpoint takers among the taken slots
  assign take_last_rn1   = take_rn1 & ~(take_rn1 >> 1);

  assign head_taker_rn1  = head_need_rn1 & slot_fit_rn1;

  always_comb begin
    take_ckpt_rn1 = take_rn1 &
        (head_taker_rn1 | (take_last_rn1 & {DEC_WIDTH{rob_rat_close_req_rt}}));
    alloc_count_rn1 = '0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      alloc_count_rn1 += ckpt_count_t'(take_ckpt_rn1[s]);
    end
  end

  // Count the micro-ops that retire this cycle
  always_comb begin
    retire_count_rt = '0;
    for (int k = 0; k < RET_WIDTH; k++) begin
      retire_count_rt += COUNT_W'(rob_all_retire_rt[k].valid);
    end
  end

  // Skip the close when this cycle retires the last micro-op in the ROB. Precise retire can
  // empty the region that a UC_SYS waits on, and the ROB would then find no entry to mark, so
  // the slot would never commit. The UC_SYS goes ahead in the next cycle without a close.
  assign rob_drains_rn1 = (ROB_W + 2)'(rob_rat_free_rn1) + (ROB_W + 2)'(retire_count_rt) ==
      (ROB_W + 2)'(CFG.rob_entries);

  // Close the open region on the youngest micro-op in the ROB while idle
  assign close_rn1 = !restore_rs && !rn2_busy_rn1 && take_count_rn1 == '0 &&
      region_rn1 != '0 && slot_room_rn1 != '0 && !rob_drains_rn1 &&
      (rob_rat_close_req_rt || sys_wait_rn1);

  // Slot assignment and bound per slot
  always_comb begin
    slot_t slot;
    slot = rat_tail_q;
    for (int k = 0; k < MAX_CKPT_PER_GROUP; k++) begin
      ckpt_slot_rn1[k] = slot;
      slot = slot_inc(slot);
    end
  end

  // Bind to the youngest slot that the group takes ahead of this one
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      rat_fl_bound_rn1[s] = rat_young_q;
      for (int k = 0; k < MAX_CKPT_PER_GROUP; k++) begin
        if (head_ckpt_before_rn1[s] > group_count_t'(k) && ckpt_limit_rn1 > group_count_t'(k)) begin
          rat_fl_bound_rn1[s] = ckpt_slot_rn1[k];
        end
      end
    end
  end

  // Open-region length after each slot
  always_comb begin
    region_t length;
    length = region_rn1;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      length = head_taker_rn1[s] ? '0 : length + 1'b1;
      region_after_rn1[s] = length;
    end
  end

  // Next RN2 group
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      group_next_rn1[s] = '0;
      group_next_rn1[s].valid = take_rn1[s];
      group_next_rn1[s].elim = elim_rn1[s] || move_rn1[s];
      group_next_rn1[s].move = move_rn1[s];
      group_next_rn1[s].move_ready = move_rn1[s] && move_ready_rn1[s];
      group_next_rn1[s].uclass = dq_rat_head_rn1[s].uclass;
      group_next_rn1[s].func = dq_rat_head_rn1[s].func;
      group_next_rn1[s].imm = dq_rat_head_rn1[s].imm;
      group_next_rn1[s].ftag = dq_rat_head_rn1[s].ftag;
      group_next_rn1[s].exc_valid = dq_rat_head_rn1[s].exc_valid;
      group_next_rn1[s].exc_cause = dq_rat_head_rn1[s].exc_cause;
      for (int i = 0; i < NUM_SRC; i++) begin
        group_next_rn1[s].src[i].tag = group_next_rn1[s].elim ? '0 : src_tag_rn1[s][i];
        group_next_rn1[s].src[i].zero = src_zero_rn1[s][i] || group_next_rn1[s].elim;
        group_next_rn1[s].src[i].ready = src_zero_rn1[s][i] || src_const_rn1[s][i] ||
            group_next_rn1[s].elim || (!src_dep_rn1[s][i] && rdy_rat_ready_rn1[s][i]);
      end
      group_next_rn1[s].dst.rclass = head_dst_class_rn1[s];
      group_next_rn1[s].dst.idx = dst_preg_rn1[s];
      group_next_rn1[s].dst_lreg = (head_dst_class_rn1[s] == RC_NONE) ? '0 : dq_rat_head_rn1[s].dst.idx;
      group_next_rn1[s].prev = dst_prev_rn1[s];
      group_next_rn1[s].ckpt_valid = take_ckpt_rn1[s];
      group_next_rn1[s].ckpt = ckpt_slot_rn1[0];
      for (int k = 1; k < MAX_CKPT_PER_GROUP; k++) begin
        if (head_ckpt_before_rn1[s] >= group_count_t'(k)) group_next_rn1[s].ckpt = ckpt_slot_rn1[k];
      end
      group_next_rn1[s].bound = rat_fl_bound_rn1[s];
    end
  end

  // RN2 map write and checkpoint copies

  assign fire_rn2 = rn2_busy_rn1 && !arb_rat_stall_rn2 && !restore_rs;

  // Split the group after each of its checkpoints, so the k-th copy takes the
  // slots up to and including the k-th checkpoint micro-op
  always_comb begin
    ckpt_count_t seen;
    seen = '0;
    has_ckpt_rn2 = '0;
    slot_ckpt_rn2 = '0;
    rob_ckpt_rn2 = '0;
    ftag_ckpt_rn2 = '0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      group_ckpt_rn2[s] = rat_group_q[s].valid && rat_group_q[s].ckpt_valid;
      for (int k = 0; k < MAX_CKPT_PER_GROUP; k++) begin
        mask_ckpt_rn2[k][s] = seen <= ckpt_count_t'(k);
        if (group_ckpt_rn2[s] && seen == ckpt_count_t'(k)) begin
          has_ckpt_rn2[k]  = 1'b1;
          slot_ckpt_rn2[k] = rat_group_q[s].ckpt;
          rob_ckpt_rn2[k]  = group_rob_rn2[s];
          ftag_ckpt_rn2[k] = rat_group_q[s].ftag;
        end
      end
      seen += ckpt_count_t'(group_ckpt_rn2[s]);
    end
  end

  always_comb begin
    for (int k = 0; k < MAX_CKPT_PER_GROUP; k++) begin
      maps_ckpt_rn2[k] = maps_apply(rat_spec_q, rat_group_q, mask_ckpt_rn2[k]);
    end
  end

  assign maps_group_rn2 = maps_apply(rat_spec_q, rat_group_q, '1);

  // Port 0 also takes the idle close and the retirement-map copy into the
  // committed slot, which never meet a group firing in the same cycle. The
  // copy leaves the slot's restart point stale, because the committed restart
  // point is held apart.
  always_comb begin
    for (int k = 0; k < MAX_CKPT_PER_GROUP; k++) begin
      ckpt_write_rn2[k]      = fire_rn2 && has_ckpt_rn2[k];
      ckpt_write_slot_rn2[k] = slot_ckpt_rn2[k];
      ckpt_write_maps_rn2[k] = maps_ckpt_rn2[k];
      ckpt_write_rob_rn2[k]  = rob_ckpt_rn2[k];
      ckpt_write_ftag_rn2[k] = ftag_ckpt_rn2[k];
    end
    if (restore_rs && rcv_all_restore_rs.retire_map) begin
      ckpt_write_rn2[0]      = 1'b1;
      ckpt_write_slot_rn2[0] = committed_next_rt;
      ckpt_write_maps_rn2[0] = retire_next_rt;
      ckpt_write_rob_rn2[0]  = '0;
      ckpt_write_ftag_rn2[0] = '0;
    end else if (!restore_rs && rat_close_q.valid) begin
      ckpt_write_rn2[0]      = 1'b1;
      ckpt_write_slot_rn2[0] = rat_close_q.slot;
      ckpt_write_maps_rn2[0] = rat_spec_q;
      ckpt_write_rob_rn2[0]  = close_rob_rn2;
      ckpt_write_ftag_rn2[0] = rat_last_ftag_q;
    end
  end

  spk_rat_ckpt #(
      .LREGS (LREGS),
      .SLOTS (SLOTS),
      .WRITES(MAX_CKPT_PER_GROUP)
  ) u_ckpt (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rat_ckpt_write_rn2     (ckpt_write_rn2),
      .rat_ckpt_write_slot_rn2(ckpt_write_slot_rn2),
      .rat_ckpt_write_maps_rn2(ckpt_write_maps_rn2),
      .rat_ckpt_write_rob_rn2 (ckpt_write_rob_rn2),
      .rat_ckpt_write_ftag_rn2(ckpt_write_ftag_rn2),
      .rcv_ckpt_slot_rs       (rcv_all_restore_rs.slot),
      .ckpt_rat_maps_rs       (maps_ckpt_rs),
      .ckpt_rat_rob_rs        (restore_rob_rs),
      .ckpt_rat_ftag_rs       (restore_ftag_rs),
      .rat_ckpt_commit_slot_rt(committed_next_rt),
      .ckpt_rat_commit_ftag_rt(commit_ftag_rt)
  );

  // RN2 restart points

  // Number the group from the ROB tail as the ROB does
  always_comb begin
    group_count_rn2 = '0;
    ftag_last_rn2   = rat_last_ftag_q;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      group_rob_rn2[s] = rob_add(rat_rob_tail_q, s, CFG.rob_entries);
      group_count_rn2 += COUNT_W'(rat_group_q[s].valid);
      if (rat_group_q[s].valid) ftag_last_rn2 = rat_group_q[s].ftag;
    end
  end

  // The idle close lands on the youngest micro-op in the ROB
  assign close_rob_rn2 = rob_prev(rat_rob_tail_q);

  // Until the first group after a reset, trap, interrupt or retirement-map
  // restore fires, the committed checkpoint restarts at that group's first
  // micro-op, so the group itself reads it from slot 0
  assign committed_at_rn2 = rat_committed_wait_q || rat_committed_at_q;
  assign committed_ftag_rn2 = rat_committed_wait_q ? rat_group_q[0].ftag : rat_committed_ftag_q;

  // A slot with no older checkpoint in its group binds where slot 0 does
  assign base_committed_rn2 = rat_group_q[0].bound == rat_committed_q;

  // Name the bound checkpoint's restart point, the youngest older taker of
  // the group first
  always_comb begin
    bound_pt_t point;
    if (base_committed_rn2) begin
      point = '{committed: 1'b1, rob: '0, at: committed_at_rn2, ftag: committed_ftag_rn2};
    end else begin
      point = '{committed: 1'b0, rob: rat_young_rob_q, at: 1'b0, ftag: rat_young_ftag_q};
    end
    for (int s = 0; s < DEC_WIDTH; s++) begin
      bound_pt_rn2[s] = rat_group_q[s].valid ? point : '0;
      if (group_ckpt_rn2[s]) begin
        point = '{committed: 1'b0, rob: group_rob_rn2[s], at: 1'b0, ftag: rat_group_q[s].ftag};
      end
    end
  end

  // Retire and commit

  // Write the retirement map, youngest retiring writer last
  always_comb begin
    retire_next_rt = rat_retire_q;
    for (int k = 0; k < RET_WIDTH; k++) begin
      if (rob_all_retire_rt[k].valid && rob_all_retire_rt[k].dst.rclass == RC_INT && rob_all_retire_rt[k].dst_lreg != '0) begin
        retire_next_rt[CLASS_INT][lidx(rob_all_retire_rt[k].dst_lreg)] =
            rob_all_retire_rt[k].dst.idx;
      end
      if (rob_all_retire_rt[k].valid && rob_all_retire_rt[k].dst.rclass == RC_FP) begin
        retire_next_rt[CLASS_FP][lidx(rob_all_retire_rt[k].dst_lreg)] =
            rob_all_retire_rt[k].dst.idx;
      end
    end
  end

  // Advance the committed slot to the last listed one
  always_comb begin
    committed_next_rt = rat_committed_q;
    commit_count_rt   = '0;
    for (int k = 0; k < MAX_REGION_ENDS; k++) begin
      if (rob_all_commit_rt.valid[k]) begin
        committed_next_rt = rob_all_commit_rt.slot[k];
        commit_count_rt += 1'b1;
      end
    end
  end

  assign rat_rcv_committed_rt = rat_committed_q;

  // Next state

  // Restore wins over a group firing and over a take in the same cycle
  always_comb begin
    if (restore_rs) begin
      spec_next = rcv_all_restore_rs.retire_map ? retire_next_rt : maps_ckpt_rs;
    end else if (fire_rn2) begin
      spec_next = maps_group_rn2;
    end else begin
      spec_next = rat_spec_q;
    end
  end

  always_comb begin
    if (restore_rs) begin
      young_next = rcv_all_restore_rs.retire_map ? committed_next_rt : rcv_all_restore_rs.slot;
      free_next  = slot_t'(SLOTS - 1) - slot_dist(committed_next_rt, young_next);
    end else begin
      young_next = close_rn1 ? rat_tail_q : rat_young_q;
      for (int k = 0; k < MAX_CKPT_PER_GROUP; k++) begin
        if (alloc_count_rn1 == ckpt_count_t'(k + 1)) young_next = ckpt_slot_rn1[k];
      end
      free_next = rat_free_q - slot_t'(alloc_count_rn1) - slot_t'(close_rn1) +
          slot_t'(commit_count_rt);
    end
  end

  always_comb begin
    if (restore_rs || close_rn1) begin
      region_next = '0;
    end else if (take_count_rn1 != '0) begin
      region_next = '0;
      for (int s = 0; s < DEC_WIDTH; s++) begin
        if (take_count_rn1 == COUNT_W'(s + 1)) begin
          region_next = rob_rat_close_req_rt ? '0 : region_after_rn1[s];
        end
      end
    end else begin
      region_next = region_rn1;
    end
  end

  assign retire_any_rt = |{rob_all_retire_rt[5].valid, rob_all_retire_rt[4].valid,
                           rob_all_retire_rt[3].valid, rob_all_retire_rt[2].valid,
                           rob_all_retire_rt[1].valid, rob_all_retire_rt[0].valid};
  assign ring_update = restore_rs || close_rn1 || alloc_count_rn1 != '0 || commit_count_rt != '0;

  // Maps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rat_spec_q <= maps_reset();
    end else if (restore_rs || fire_rn2) begin
      rat_spec_q <= spec_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rat_retire_q <= maps_reset();
    end else if (retire_any_rt) begin
      rat_retire_q <= retire_next_rt;
    end
  end

  // Slot ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rat_committed_q <= '0;
    end else if (commit_count_rt != '0) begin
      rat_committed_q <= committed_next_rt;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rat_young_q <= '0;
      rat_tail_q  <= slot_t'(1);
      rat_free_q  <= slot_t'(SLOTS - 1);
    end else if (ring_update) begin
      rat_young_q <= young_next;
      rat_tail_q  <= slot_inc(young_next);
      rat_free_q  <= free_next;
    end
  end

  // Open region and idle close
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rat_region_q <= '0;
    end else begin
      rat_region_q <= region_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rat_close_q <= '0;
    end else if (close_rn1 || rat_close_q.valid) begin
      rat_close_q.valid <= close_rn1;
      rat_close_q.slot  <= rat_tail_q;
    end
  end

  // Restart points

  // Follow the ROB tail, which takes the fired group and returns to the
  // restore point
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rat_rob_tail_q <= '0;
    end else if (restore_rs) begin
      rat_rob_tail_q <= rcv_all_restore_rs.flush_rob;
    end else if (fire_rn2) begin
      rat_rob_tail_q <= rob_add(rat_rob_tail_q, int'(group_count_rn2), CFG.rob_entries);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rat_last_ftag_q <= '0;
    end else if (fire_rn2) begin
      rat_last_ftag_q <= ftag_last_rn2;
    end
  end

  // Youngest checkpoint up to the RN2 group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rat_young_rob_q  <= '0;
      rat_young_ftag_q <= '0;
    end else if (restore_rs) begin
      rat_young_rob_q  <= restore_rob_rs;
      rat_young_ftag_q <= restore_ftag_rs;
    end else if (fire_rn2 && has_ckpt_rn2 != '0) begin
      for (int k = 0; k < MAX_CKPT_PER_GROUP; k++) begin
        if (has_ckpt_rn2[k]) begin
          rat_young_rob_q  <= rob_ckpt_rn2[k];
          rat_young_ftag_q <= ftag_ckpt_rn2[k];
        end
      end
    end else if (rat_close_q.valid) begin
      rat_young_rob_q  <= close_rob_rn2;
      rat_young_ftag_q <= rat_last_ftag_q;
    end
  end

  // Take the restart point of a close from its write port when the ROB commits the
  // closed slot in the same cycle, because the store still holds the slot's last user
  assign committed_ftag_next_rt = (!restore_rs && rat_close_q.valid &&
                                   committed_next_rt == rat_close_q.slot) ?
      rat_last_ftag_q : commit_ftag_rt;

  // Committed restart point: rewritten with the committed checkpoint, and
  // learned from the next group after a restart from the trap handler or the
  // retirement map
  assign committed_rewrite_rs = restore_rs && (rcv_all_restore_rs.retire_map ||
      rcv_all_restore_rs.kind inside {RK_TRAP, RK_INTERRUPT});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rat_committed_wait_q <= 1'b1;
      rat_committed_at_q   <= 1'b1;
      rat_committed_ftag_q <= '0;
    end else if (committed_rewrite_rs) begin
      rat_committed_wait_q <= 1'b1;
    end else if (commit_count_rt != '0) begin
      rat_committed_wait_q <= 1'b0;
      rat_committed_at_q   <= 1'b0;
      rat_committed_ftag_q <= committed_ftag_next_rt;
    end else if (rat_committed_wait_q && fire_rn2) begin
      rat_committed_wait_q <= 1'b0;
      rat_committed_at_q   <= 1'b1;
      rat_committed_ftag_q <= rat_group_q[0].ftag;
    end
  end

  // RN2 group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rat_group_q <= '0;
    end else if (restore_rs) begin
      rat_group_q <= '0;
    end else if (take_count_rn1 != '0) begin
      rat_group_q <= group_next_rn1;
    end else if (fire_rn2) begin
      rat_group_q <= '0;
    end
  end

  always_comb begin
    rat_all_group_rn2 = rat_group_q;
    for (int s = 0; s < DEC_WIDTH; s++) rat_all_group_rn2[s].bound_pt = bound_pt_rn2[s];
  end
  assign rat_rob_close_rn2 = rat_close_q;

  // Rename stall reason

  // Judge the first offered slot left behind, reasons in counter priority
  always_comb begin
    stall_next_rn1 = '0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (take_count_rn1 == COUNT_W'(s) && head_valid_rn1[s] && !restore_rs) begin
        if (rn2_busy_rn1 && arb_rat_stall_rn2) begin
          stall_next_rn1.rn2_held = 1'b1;
        end else if (!slot_rob_ok_rn1[s]) begin
          stall_next_rn1.rob = 1'b1;
        end else if (!fl_rat_avail_rn1[s]) begin
          stall_next_rn1.preg = 1'b1;
        end else if (!slot_ckpt_ok_rn1[s]) begin
          stall_next_rn1.ckpt = 1'b1;
        end else if (!slot_lsq_ok_rn1[s]) begin
          stall_next_rn1.lsq = 1'b1;
        end else if (s == 0 && sys_wait_rn1) begin
          stall_next_rn1.serial = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rat_stall_q <= '0;
    end else begin
      rat_stall_q <= stall_next_rn1;
    end
  end

  assign rat_perf_stall_rn2 = rat_stall_q;

  assign rat_perf_const_rn1 = take_rn1 & elim_rn1;
  assign rat_perf_move_rn1 = take_rn1 & move_rn1;
  assign rat_perf_move_exec_rn1 = take_rn1 & move_copy_rn1 & move_blocked_rn1;

  // Retirement map names

  // Count the registers that the registered retirement map names in each bank.
  // Integer x0 keeps register 0 and counts, as the freelist reset counts do.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rat_fl_int_names_rt[b] = '0;
      rat_fl_fp_names_rt[b]  = '0;
      for (int l = 0; l < LREGS; l++) begin
        rat_fl_int_names_rt[b] += BANK_NAMES_W'(!preg_is_const(
            CFG, RC_INT, rat_retire_q[CLASS_INT][l]
        ) && preg_bank(
            rat_retire_q[CLASS_INT][l]
        ) == BANK_W'(b));
        rat_fl_fp_names_rt[b] += BANK_NAMES_W'(!preg_is_const(
            CFG, RC_FP, rat_retire_q[CLASS_FP][l]
        ) && preg_bank(
            rat_retire_q[CLASS_FP][l]
        ) == BANK_W'(b));
      end
    end
  end

endmodule
