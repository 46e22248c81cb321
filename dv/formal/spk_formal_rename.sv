// Rename units in their formal environment

module spk_formal_rename
  import spk_pkg::*;
#(
    parameter cfg_t CFG        = CFG_FORMAL,
    parameter int   HEAD_SLOTS = DEC_WIDTH
) (
    input logic clk,
    input logic rst_n,

    // Choices
    input dec_uop_t [DEC_WIDTH-1:0]              any_head_rn1,
    input logic     [DEC_WIDTH-1:0][NUM_SRC-1:0] any_ready_rn1,
    input logic                                  any_stall_rn2,
    input logic     [          2:0]              any_retire_rt,
    input logic                                  any_restore_rs,
    input logic     [          1:0]              any_restore_kind_rs,
    input logic     [          3:0]              any_restore_entry_rs,
    input logic                                  any_precise_rs,
    input logic                                  any_close_rt,

    // Checks start in the first cycle after reset
    output logic check_en,

    // Unit outputs and ROB model
    output ren_uop_t     [      DEC_WIDTH-1:0]             group_rn2,
    output close_t                                         close_rn2,
    output retire_t      [      RET_WIDTH-1:0]             retire_rt,
    output ckpt_commit_t                                   commit_rt,
    output logic         [         CKPT_W-1:0]             committed_rt,
    output restore_t                                       restore_rs,
    output logic                                           precise_rt,
    output logic                                           fire_rn2,
    output logic         [CFG.rob_entries-1:0]             rob_live,
    output rclass_e      [CFG.rob_entries-1:0]             rob_class,
    output logic         [CFG.rob_entries-1:0][PREG_W-1:0] rob_prev,
    output logic         [CFG.rob_entries-1:0][PREG_W-1:0] rob_dst,

    // Rename state for the properties
    output logic [               1:0][CFG.lregs-1:0][   PREG_W-1:0]             spec_maps,
    output logic [               1:0][CFG.lregs-1:0][   PREG_W-1:0]             retire_maps,
    output logic [CFG.ckpt_slots-1:0][          1:0][CFG.lregs-1:0][PREG_W-1:0] ckpt_maps,
    output logic [        CKPT_W-1:0]                                           ring_committed,
    output logic [        CKPT_W-1:0]                                           ring_young,
    output logic [        CKPT_W-1:0]                                           ring_free,
    output logic [CFG.ckpt_slots-1:0]                                           ckpt_written,
    output logic [               1:0][MAX_PREGS-1:0]                            free_regs,
    output logic [               1:0][NUM_BANKS-1:0][BANK_NAMES_W-1:0]        mapped_counts,
    output logic [               1:0][CFG.lregs-1:0][   PREG_W-1:0]             model_retire_maps,

    // Share counts and the frees that this cycle applies
    output logic [               1:0][MAX_PREGS-1:0][  SHARE_W-1:0]             share_counts,
    output logic [               1:0][MAX_PREGS-1:0]                            pending_free,

    // Elimination that the marks of the RN2 group call for
    output logic  [DEC_WIDTH-1:0] elim_expect_rn2,
    output logic  [DEC_WIDTH-1:0] move_mark_rn2,
    output logic  [DEC_WIDTH-1:0] move_expect_rn2,
    output ptag_t [DEC_WIDTH-1:0] dst_expect_rn2,
    output logic  [DEC_WIDTH-1:0] prev_as_map_rn2
);

  localparam int LREGS = CFG.lregs;
  localparam int SLOTS = CFG.ckpt_slots;
  localparam int ROB_ENTRIES = CFG.rob_entries;

  dec_uop_t    [DEC_WIDTH-1:0]              head_rn1;
  logic        [  COUNT_W-1:0]              take_rn1;
  rclass_e     [DEC_WIDTH-1:0]              req_rn1;
  logic        [DEC_WIDTH-1:0][ PREG_W-1:0] preg_rn1;
  logic        [DEC_WIDTH-1:0]              avail_rn1;
  logic        [DEC_WIDTH-1:0]              fl_take_rn1;
  logic        [DEC_WIDTH-1:0][ CKPT_W-1:0] bound_rn1;
  ptag_t       [DEC_WIDTH-1:0][NUM_SRC-1:0] src_rn1;
  logic        [      ROB_W:0]              rob_free_rn1;
  logic                                     close_req_rt;
  perf_stall_t                              stall_reason_rn2;
  logic        [MAX_PREGS-1:0]              int_retire_names_rt;
  logic        [MAX_PREGS-1:0]              fp_retire_names_rt;
  logic        [MAX_PREGS-1:0]              int_retire_map_rt;
  logic        [MAX_PREGS-1:0]              fp_retire_map_rt;
  logic        [MAX_PREGS-1:0]              int_free_rt;
  logic        [MAX_PREGS-1:0]              fp_free_rt;
  logic        [NUM_BANKS-1:0][BANK_NAMES_W-1:0] int_names_rt;
  logic        [NUM_BANKS-1:0][BANK_NAMES_W-1:0] fp_names_rt;
  logic        [DEC_WIDTH-1:0]              perf_move_rn1;
  logic        [DEC_WIDTH-1:0]              perf_move_exec_rn1;
  logic                                     env_overflow;
  logic                                     env_close_bad;
  logic                                     env_bound_bad;
  logic                                     env_bound_restore;
  logic                                     env_bound_committed;

  // ROB and recovery model
  spk_formal_env #(
      .CFG       (CFG),
      .HEAD_SLOTS(HEAD_SLOTS)
  ) u_env (
      .clk                  (clk),
      .rst_n                (rst_n),
      .any_head_rn1         (any_head_rn1),
      .any_retire_rt        (any_retire_rt),
      .any_restore_rs       (any_restore_rs),
      .any_restore_kind_rs  (any_restore_kind_rs),
      .any_restore_entry_rs (any_restore_entry_rs),
      .any_precise_rs       (any_precise_rs),
      .any_close_rt         (any_close_rt),
      .env_rat_head_rn1     (head_rn1),
      .rat_all_group_rn2    (group_rn2),
      .arb_rat_stall_rn2    (any_stall_rn2),
      .rat_rob_close_rn2    (close_rn2),
      .rob_rat_free_rn1     (rob_free_rn1),
      .rob_rat_close_req_rt (close_req_rt),
      .rob_all_retire_rt    (retire_rt),
      .rob_all_commit_rt    (commit_rt),
      .rcv_all_restore_rs   (restore_rs),
      .rcv_all_precise_rt   (precise_rt),
      .env_int_retire_map_rt(int_retire_names_rt),
      .env_fp_retire_map_rt (fp_retire_names_rt),
      .env_live             (rob_live),
      .env_dst_class        (rob_class),
      .env_prev             (rob_prev),
      .env_dst              (rob_dst),
      .env_move             (),
      .env_retire_maps_rt   (model_retire_maps),
      .env_bound_restore    (env_bound_restore),
      .env_bound_committed  (env_bound_committed),
      .env_overflow         (env_overflow),
      .env_close_bad        (env_close_bad),
      .env_bound_bad        (env_bound_bad)
  );

  // Units under proof
  spk_rat #(
      .CFG(CFG)
  ) u_rat (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dq_rat_head_rn1     (head_rn1),
      .rat_dq_take_rn1     (take_rn1),
      .rat_fl_req_rn1      (req_rn1),
      .fl_rat_preg_rn1     (preg_rn1),
      .fl_rat_avail_rn1    (avail_rn1),
      .rat_fl_take_rn1     (fl_take_rn1),
      .rat_fl_bound_rn1    (bound_rn1),
      .rat_rdy_src_rn1     (src_rn1),
      .rdy_rat_ready_rn1   (any_ready_rn1),
      .rat_rdy_inherit_rn1 (),
      .rob_rat_free_rn1    (rob_free_rn1),
      .dsp_rat_lq_free_rn1 ((LQ_W + 1)'(CFG.lq_entries)),
      .dsp_rat_sq_free_rn1 ((SQ_W + 1)'(CFG.sq_entries)),
      .arb_rat_stall_rn2   (any_stall_rn2),
      .rat_all_group_rn2   (group_rn2),
      .rob_rat_close_req_rt(close_req_rt),
      .rat_rob_close_rn2   (close_rn2),
      .rob_all_retire_rt   (retire_rt),
      .rob_all_commit_rt   (commit_rt),
      .rat_rcv_committed_rt(committed_rt),
      .rat_fl_int_names_rt (int_names_rt),
      .rat_fl_fp_names_rt  (fp_names_rt),
      .rat_perf_stall_rn2  (stall_reason_rn2),
      .rat_perf_const_rn1  (),
      .rat_perf_move_rn1   (perf_move_rn1),
      .rat_perf_move_exec_rn1(perf_move_exec_rn1),
      .rcv_all_restore_rs  (restore_rs)
  );

  spk_freelist #(
      .CFG(CFG)
  ) u_freelist (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rat_fl_req_rn1           (req_rn1),
      .fl_rat_preg_rn1          (preg_rn1),
      .fl_rat_avail_rn1         (avail_rn1),
      .rat_fl_take_rn1          (fl_take_rn1),
      .rat_fl_bound_rn1         (bound_rn1),
      .rat_all_group_rn2        (group_rn2),
      .arb_rat_stall_rn2        (any_stall_rn2),
      .rat_fl_close_rn2         (close_rn2),
      .rob_all_retire_rt        (retire_rt),
      .rob_all_commit_rt        (commit_rt),
      .rat_rcv_committed_rt     (committed_rt),
      .live_fl_int_retire_map_rt(int_retire_map_rt),
      .live_fl_fp_retire_map_rt (fp_retire_map_rt),
      .rat_fl_int_names_rt      (int_names_rt),
      .rat_fl_fp_names_rt       (fp_names_rt),
      .shr_all_int_free_rt      (int_free_rt),
      .shr_all_fp_free_rt       (fp_free_rt),
      .rcv_all_restore_rs       (restore_rs)
  );

  spk_share #(
      .CFG(CFG)
  ) u_share (
      .clk                (clk),
      .rst_n              (rst_n),
      .rob_all_retire_rt  (retire_rt),
      .shr_all_int_free_rt(int_free_rt),
      .shr_all_fp_free_rt (fp_free_rt)
  );

  // Keep a register in the retirement column until its free is applied, as
  // spk_live does, so that the freelist sees the pending frees in the column
  assign int_retire_map_rt = int_retire_names_rt | int_free_rt;
  assign fp_retire_map_rt  = fp_retire_names_rt | fp_free_rt;
  assign pending_free[0]   = int_free_rt;
  assign pending_free[1]   = fp_free_rt;

  assign fire_rn2       = u_env.fire;

  // Read the unit state that the properties name. Every reach into the
  // units is here, so an RTL rename touches one file.
  assign spec_maps      = u_rat.rat_spec_q;
  assign retire_maps    = u_rat.rat_retire_q;
  assign ring_committed = u_rat.rat_committed_q;
  assign ring_young     = u_rat.rat_young_q;
  assign ring_free      = u_rat.rat_free_q;
  assign free_regs[0]   = MAX_PREGS'(u_freelist.u_int.free_q);
  assign free_regs[1]   = MAX_PREGS'(u_freelist.u_fp.free_q);

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      mapped_counts[0][b] = BANK_NAMES_W'(u_freelist.u_int.count_q[b]);
      mapped_counts[1][b] = BANK_NAMES_W'(u_freelist.u_fp.count_q[b]);
    end
  end

  always_comb begin
    share_counts = '0;
    for (int p = 0; p < CFG.int_pregs; p++) share_counts[0][p] = u_share.int_count_q[p];
    for (int p = 0; p < CFG.fp_pregs; p++) share_counts[1][p] = u_share.fp_count_q[p];
  end

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      for (int f = 0; f < 2; f++) begin
        for (int l = 0; l < LREGS; l++) begin
          ckpt_maps[j][f][l] = u_rat.u_ckpt.ckpt_read_rs[j][f*LREGS+l];
        end
      end
    end
  end

  // Mark the slots from the committed one to the youngest whose copy is written.
  // Slots that the RN2 group or a pending idle close will write are left out.
  function automatic logic slot_in_ring(logic [CKPT_W-1:0] older, logic [CKPT_W-1:0] younger,
                                        logic [CKPT_W-1:0] slot);
    if (older <= younger) return slot >= older && slot <= younger;
    return slot >= older || slot <= younger;
  endfunction

  logic [DEC_WIDTH-1:0] group_ckpt_rn2;
  logic                 three_ckpts_rn2;

  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      group_ckpt_rn2[s] = group_rn2[s].valid && group_rn2[s].ckpt_valid;
    end
    three_ckpts_rn2 = fire_rn2 && $countones(group_ckpt_rn2) == MAX_CKPT_PER_GROUP;
    for (int j = 0; j < SLOTS; j++) begin
      ckpt_written[j] = slot_in_ring(ring_committed, ring_young, CKPT_W'(j));
      if (close_rn2.valid && close_rn2.slot == CKPT_W'(j)) ckpt_written[j] = 1'b0;
      for (int s = 0; s < DEC_WIDTH; s++) begin
        if (group_ckpt_rn2[s] && group_rn2[s].ckpt == CKPT_W'(j)) ckpt_written[j] = 1'b0;
      end
    end
  end

  // Mark the slots last written by a group with three checkpoints, and the
  // cycle after a restore to one of them
  logic [SLOTS-1:0] three_slots_q;
  logic             three_restored_q;
  logic             three_restore_rs;

  always_comb begin
    three_restore_rs = 1'b0;
    for (int j = 0; j < SLOTS; j++) begin
      if (restore_rs.valid && !restore_rs.retire_map && restore_rs.slot == CKPT_W'(j) &&
          three_slots_q[j]) begin
        three_restore_rs = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      three_slots_q    <= '0;
      three_restored_q <= 1'b0;
    end else begin
      three_restored_q <= three_restore_rs;
      for (int j = 0; j < SLOTS; j++) begin
        if (close_rn2.valid && !restore_rs.valid && close_rn2.slot == CKPT_W'(j)) begin
          three_slots_q[j] <= 1'b0;
        end
        for (int s = 0; s < DEC_WIDTH; s++) begin
          if (fire_rn2 && group_ckpt_rn2[s] && group_rn2[s].ckpt == CKPT_W'(j)) begin
            three_slots_q[j] <= three_ckpts_rn2;
          end
        end
      end
    end
  end

  // Decide from the marks alone which slots are eliminated. A copy of x0
  // marked as a move, with no other source register, is constant 0 of the
  // destination's file. Any other move of a register of its own file is
  // eliminated unless an older move-marked slot of the group writes its
  // source 0. Marks count only on ALU and FP arithmetic micro-ops.
  logic  [DEC_WIDTH-1:0] elim_mark_rn1;
  logic  [DEC_WIDTH-1:0] zero_move_rn1;
  logic  [DEC_WIDTH-1:0] move_mark_rn1;
  logic  [DEC_WIDTH-1:0] move_exec_rn1;
  ptag_t [DEC_WIDTH-1:0] const_mark_rn1;
  logic  [DEC_WIDTH-1:0] elim_expect_q;
  logic  [DEC_WIDTH-1:0] zero_move_q;
  logic  [DEC_WIDTH-1:0] move_mark_q;
  logic  [DEC_WIDTH-1:0] move_exec_q;
  areg_t [DEC_WIDTH-1:0] move_src_q;
  ptag_t [DEC_WIDTH-1:0] const_expect_q;

  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      rclass_e file;
      areg_t   src;
      logic    renamed;
      logic    const_ok;
      logic    move_copy;
      logic    written;
      file = head_rn1[s].dst.rclass;
      src = head_rn1[s].src[0];
      renamed = (file == RC_FP || (file == RC_INT && head_rn1[s].dst.idx != '0)) &&
          head_rn1[s].uclass inside {UC_ALU, UC_FPU};
      const_ok = head_rn1[s].idiom.kind == ID_CONST &&
          const_idx_valid(file, head_rn1[s].idiom.const_idx);
      zero_move_rn1[s] = renamed && head_rn1[s].idiom.kind == ID_MOVE &&
          src.rclass == RC_INT && src.idx == '0;
      for (int i = 1; i < NUM_SRC; i++) begin
        if (!(head_rn1[s].src[i].rclass == RC_NONE ||
              (head_rn1[s].src[i].rclass == RC_INT && head_rn1[s].src[i].idx == '0))) begin
          zero_move_rn1[s] = 1'b0;
        end
      end

      // Find an older move-marked writer of source 0
      move_copy = renamed && head_rn1[s].idiom.kind == ID_MOVE && src.rclass == file &&
          !(src.rclass == RC_INT && src.idx == '0);
      written = 1'b0;
      for (int j = 0; j < s; j++) begin
        if (head_rn1[j].idiom.kind == ID_MOVE && head_rn1[j].dst.rclass == src.rclass &&
            head_rn1[j].dst.idx == src.idx) begin
          written = 1'b1;
        end
      end
      move_mark_rn1[s] = move_copy && !written;
      move_exec_rn1[s] = move_copy && written;

      elim_mark_rn1[s] = renamed && (const_ok || zero_move_rn1[s] || move_mark_rn1[s]);
      const_mark_rn1[s].rclass = file;
      const_mark_rn1[s].idx = const_preg(CFG, file, const_ok ? head_rn1[s].idiom.const_idx : '0);
    end
  end

  // Load the model with every take, as RN2 loads its group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elim_expect_q  <= '0;
      zero_move_q    <= '0;
      move_mark_q    <= '0;
      move_exec_q    <= '0;
      move_src_q     <= '0;
      const_expect_q <= '0;
    end else if (take_rn1 != '0 && !restore_rs.valid) begin
      elim_expect_q  <= elim_mark_rn1;
      zero_move_q    <= zero_move_rn1;
      move_mark_q    <= move_mark_rn1;
      move_exec_q    <= move_exec_rn1;
      const_expect_q <= const_mark_rn1;
      for (int s = 0; s < DEC_WIDTH; s++) begin
        move_src_q[s] <= '{rclass: head_rn1[s].src[0].rclass, idx: head_rn1[s].src[0].idx};
      end
    end
  end

  // Read a logical register as the map stands just before an RN2 slot
  function automatic logic [PREG_W-1:0] mapped_before(int slot, rclass_e rclass,
                                                      logic [LREG_W-1:0] idx);
    logic [PREG_W-1:0] preg;
    preg = spec_maps[rclass==RC_FP][idx[$clog2(LREGS)-1:0]];
    for (int j = 0; j < slot; j++) begin
      if (group_rn2[j].valid && group_rn2[j].dst.rclass == rclass &&
          group_rn2[j].dst_lreg == idx) begin
        preg = group_rn2[j].dst.idx;
      end
    end
    return preg;
  endfunction

  // Expect an eliminated move to name what its source 0 names at its slot,
  // and every previous mapping to be the map entry it replaces
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      logic [PREG_W-1:0] source;
      source = mapped_before(s, move_src_q[s].rclass, move_src_q[s].idx);
      dst_expect_rn2[s] = const_expect_q[s];
      if (move_mark_q[s]) dst_expect_rn2[s] = '{rclass: move_src_q[s].rclass, idx: source};
      move_expect_rn2[s] = move_mark_q[s] && !preg_is_const(CFG, move_src_q[s].rclass, source);
      prev_as_map_rn2[s] = !group_rn2[s].valid || group_rn2[s].dst.rclass == RC_NONE ||
          group_rn2[s].prev ==
          mapped_before(s, group_rn2[s].dst.rclass, group_rn2[s].dst_lreg);
    end
  end

  assign elim_expect_rn2 = elim_expect_q;
  assign move_mark_rn2   = move_mark_q;

  // Find a constant renamed, one retired as a previous mapping, and a restore
  // of a checkpoint whose map names one, with the cycle after it, in which the
  // restored map is checked
  logic [1:0] const_renamed_rn2;
  logic       zero_move_renamed_rn2;
  logic       const_prev_retired_rt;
  logic       const_restore_rs;
  logic       const_restored_q;

  always_comb begin
    const_renamed_rn2 = '0;
    zero_move_renamed_rn2 = 1'b0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (fire_rn2 && group_rn2[s].valid && tag_is_const(CFG, group_rn2[s].dst)) begin
        const_renamed_rn2[group_rn2[s].dst.rclass==RC_FP] = 1'b1;
        if (zero_move_q[s]) zero_move_renamed_rn2 = 1'b1;
      end
    end
  end

  always_comb begin
    const_prev_retired_rt = 1'b0;
    for (int k = 0; k < RET_WIDTH; k++) begin
      logic const_prev;
      const_prev = preg_is_const(CFG, retire_rt[k].dst.rclass, retire_rt[k].prev);
      if (retire_rt[k].valid && const_prev) const_prev_retired_rt = 1'b1;
    end
  end

  always_comb begin
    const_restore_rs = 1'b0;
    for (int j = 0; j < SLOTS; j++) begin
      logic names_const;
      names_const = 1'b0;
      for (int l = 0; l < LREGS; l++) begin
        names_const |= preg_is_const(CFG, RC_INT, ckpt_maps[j][0][l]);
        names_const |= preg_is_const(CFG, RC_FP, ckpt_maps[j][1][l]);
      end
      if (restore_rs.valid && !restore_rs.retire_map && restore_rs.slot == CKPT_W'(j) &&
          names_const) begin
        const_restore_rs = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) const_restored_q <= 1'b0;
    else const_restored_q <= const_restore_rs;
  end

  // Hold reset in the first cycle only
  spk_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic reset_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_done_q <= 1'b0;
    else reset_done_q <= 1'b1;
  end

  assign check_en = rst_n && reset_done_q;

  // Track registers freed after retire until the freelist hands them out
  logic [1:0][MAX_PREGS-1:0] retired_free_q;
  logic [1:0][MAX_PREGS-1:0] handed_rn1;
  logic                      reuse_rn1;

  always_comb begin
    handed_rn1 = '0;
    reuse_rn1  = 1'b0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (fl_take_rn1[s] && avail_rn1[s] && !restore_rs.valid && req_rn1[s] != RC_NONE) begin
        handed_rn1[req_rn1[s]==RC_FP][preg_rn1[s]] = 1'b1;
        if (retired_free_q[req_rn1[s]==RC_FP][preg_rn1[s]]) reuse_rn1 = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) retired_free_q <= '0;
    else retired_free_q <= (retired_free_q & ~handed_rn1) | pending_free;
  end

  // Mark registers that an eliminated move has named since their last
  // allocation, and find the frees and restores that meet shared registers
  logic [1:0][MAX_PREGS-1:0] shared_q;
  logic [1:0]                move_renamed_rn2;
  logic                      move_exec_rn2;
  logic                      share_two;
  logic                      shared_freed;
  logic                      pending_restore_map;
  logic                      pending_restore_ckpt;

  always_comb begin
    move_renamed_rn2 = '0;
    move_exec_rn2 = 1'b0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (fire_rn2 && group_rn2[s].valid && move_expect_rn2[s]) begin
        move_renamed_rn2[group_rn2[s].dst.rclass==RC_FP] = 1'b1;
      end
      if (fire_rn2 && group_rn2[s].valid && move_exec_q[s]) move_exec_rn2 = 1'b1;
    end
    share_two = 1'b0;
    for (int f = 0; f < 2; f++) begin
      for (int p = 0; p < MAX_PREGS; p++) begin
        if (share_counts[f][p] == SHARE_W'(2)) share_two = 1'b1;
      end
    end
    shared_freed = |(pending_free & shared_q);
    pending_restore_map = restore_rs.valid && restore_rs.retire_map && |pending_free;
    pending_restore_ckpt = restore_rs.valid && !restore_rs.retire_map && |pending_free;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_q <= '0;
    end else begin
      logic [1:0][MAX_PREGS-1:0] shared;
      shared = shared_q & ~handed_rn1;
      for (int s = 0; s < DEC_WIDTH; s++) begin
        if (fire_rn2 && group_rn2[s].valid && move_expect_rn2[s]) begin
          shared[group_rn2[s].dst.rclass==RC_FP][group_rn2[s].dst.idx] = 1'b1;
        end
      end
      shared_q <= shared;
    end
  end

  // Environment faults
  a_env_rob_room :
  assert property (@(posedge clk) !check_en || !env_overflow);

  a_env_close_open :
  assert property (@(posedge clk) !check_en || !env_close_bad);

  // A branch without a checkpoint is bound to the nearest older one
  a_env_bound_near :
  assert property (@(posedge clk) !check_en || !env_bound_bad);

  // States that the proof depth must reach
  c_ckpt_all_used :
  cover property (@(posedge clk) check_en && ring_free == '0);

  c_restore_all_used :
  cover property (@(posedge clk) check_en && restore_rs.valid && !restore_rs.retire_map &&
                  ring_free == '0);

  c_restore_retire_map :
  cover property (@(posedge clk) check_en && restore_rs.valid && restore_rs.retire_map);

  // A branch without a checkpoint mispredicts and restores its bound slot.
  // Groups of two reach this one step past the narrow depth, and a restore
  // after the bound slot has committed comes one step past the wide depth.
`ifndef FORMAL_NARROW
  c_bound_restore :
  cover property (@(posedge clk) check_en && env_bound_restore && !env_bound_committed);
`endif

`ifdef FORMAL_DEEP
  c_bound_restore_committed :
  cover property (@(posedge clk) check_en && env_bound_committed);
`endif

  // A group with three checkpoints fires
`ifndef FORMAL_NARROW
  c_three_ckpts :
  cover property (@(posedge clk) check_en && three_ckpts_rn2);
`endif

  // The state restored from a checkpoint of a group with three checkpoints is
  // checked one step after the restore, which the wide depth does not reach
`ifdef FORMAL_TRIPLE
  c_three_ckpts_restored :
  cover property (@(posedge clk) check_en && three_restored_q);
`endif

  // Constants renamed, returned at retire and restored
  c_int_const_renamed :
  cover property (@(posedge clk) check_en && const_renamed_rn2[0]);

  c_fp_const_renamed :
  cover property (@(posedge clk) check_en && const_renamed_rn2[1]);

  c_move_x0_renamed :
  cover property (@(posedge clk) check_en && zero_move_renamed_rn2);

  // Moves renamed and a move that executes under the group rule
  c_int_move_renamed :
  cover property (@(posedge clk) check_en && move_renamed_rn2[0]);

  c_fp_move_renamed :
  cover property (@(posedge clk) check_en && move_renamed_rn2[1]);

  c_move_exec :
  cover property (@(posedge clk) check_en && move_exec_rn2);

  // A register with three retired names, a shared register freed, and a
  // pending free meeting a checkpoint restore. Their retire comes one step
  // past the wide depth.
`ifndef FORMAL_WIDE
  c_share_two :
  cover property (@(posedge clk) check_en && share_two);

  c_shared_freed :
  cover property (@(posedge clk) check_en && shared_freed);

  c_pending_restore_ckpt :
  cover property (@(posedge clk) check_en && pending_restore_ckpt);
`endif

  // A pending free meeting a restore of the retirement map needs precise
  // mode first, which no bounded task reaches
`ifdef FORMAL_DEEP
  c_pending_restore_map :
  cover property (@(posedge clk) check_en && pending_restore_map);
`endif

  c_const_prev_retired :
  cover property (@(posedge clk) check_en && const_prev_retired_rt);

  c_const_ckpt_restore :
  cover property (@(posedge clk) check_en && const_restore_rs);

  // Full groups reach that restore one step short of the cycle in which the
  // restored map is checked, which the narrow and triple tasks reach
`ifndef FORMAL_WIDE
  c_const_ckpt_restored :
  cover property (@(posedge clk) check_en && const_restored_q);
`endif

  // A freed register comes back one step past the narrow and triple depth,
  // because the free is applied a cycle after retire
`ifdef FORMAL_DEEP
  c_retired_reg_reused :
  cover property (@(posedge clk) check_en && reuse_rn1);
`endif

  // Groups of two empty a freelist one step past the narrow depth, which the
  // wide task reaches, so the narrow task leaves these covers out
`ifndef FORMAL_NARROW
  c_int_free_empty :
  cover property (@(posedge clk) check_en && free_regs[0] == '0);

  c_fp_free_empty :
  cover property (@(posedge clk) check_en && free_regs[1] == '0);
`endif

endmodule
