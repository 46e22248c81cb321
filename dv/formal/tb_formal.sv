// Random run of the formal harnesses

module tb_formal;
  import spk_pkg::*;

  logic                                         clk = 1'b0;
  logic                                         rst_n = 1'b0;
  int unsigned                                  cycles = 20000;
  int unsigned                                  seed = 1;
  int unsigned                                  cycle = 0;

  // Choices for the rename harnesses
  dec_uop_t    [    DEC_WIDTH-1:0]              head_rn1;
  logic        [    DEC_WIDTH-1:0][NUM_SRC-1:0] ready_rn1;
  logic                                         stall_rn2;
  logic        [              2:0]              retire_rt;
  logic                                         restore_rs;
  logic        [              1:0]              restore_kind_rs;
  logic        [              3:0]              restore_entry_rs;
  logic                                         precise_rs;
  logic                                         close_rt;

  // Results for the filter harness
  result_t     [NUM_INT_BUSES-1:0]              int_wb;
  result_t     [ NUM_FP_BUSES-1:0]              fp_wb;

  // Choices for the arbiter harness
  logic        [    DEC_WIDTH-1:0]              arb_valid_rn2;
  ren_src_t    [    DEC_WIDTH-1:0][NUM_SRC-1:0] arb_src_rn2;
  logic                                         arb_stall_rr;
  logic                                         arb_restore_rs;

  fv_reg_conserve u_reg_conserve (
      .clk                 (clk),
      .rst_n               (rst_n),
      .any_head_rn1        (head_rn1),
      .any_ready_rn1       (ready_rn1),
      .any_stall_rn2       (stall_rn2),
      .any_retire_rt       (retire_rt),
      .any_restore_rs      (restore_rs),
      .any_restore_kind_rs (restore_kind_rs),
      .any_restore_entry_rs(restore_entry_rs),
      .any_precise_rs      (precise_rs),
      .any_close_rt        (close_rt)
  );

  fv_filter_safe u_filter_safe (
      .clk                 (clk),
      .rst_n               (rst_n),
      .any_head_rn1        (head_rn1),
      .any_ready_rn1       (ready_rn1),
      .any_stall_rn2       (stall_rn2),
      .any_retire_rt       (retire_rt),
      .any_restore_rs      (restore_rs),
      .any_restore_kind_rs (restore_kind_rs),
      .any_restore_entry_rs(restore_entry_rs),
      .any_precise_rs      (precise_rs),
      .any_close_rt        (close_rt),
      .any_int_wb          (int_wb),
      .any_fp_wb           (fp_wb)
  );

  fv_arb_order u_arb_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .any_valid_rn2 (arb_valid_rn2),
      .any_src_rn2   (arb_src_rn2),
      .any_stall_rr  (arb_stall_rr),
      .any_restore_rs(arb_restore_rs)
  );

  // Choices for the ROB age harness
  rob_id_t             age_head;
  logic    [ROB_W-1:0] age_count;
  logic    [ROB_W-1:0] age_flush_offset;
  logic    [ROB_W-1:0] age_offset;
  logic    [ROB_W-1:0] age_other_offset;

  fv_rob_age u_rob_age (
      .clk             (clk),
      .any_head        (age_head),
      .any_count       (age_count),
      .any_flush_offset(age_flush_offset),
      .any_offset      (age_offset),
      .any_other_offset(age_other_offset)
  );

  // Choices for the freelist harnesses
  logic   [         DEC_WIDTH-1:0]                        fl_req_rn1;
  logic   [         DEC_WIDTH-1:0]                        fl_take_rn1;
  logic   [         DEC_WIDTH-1:0][           CKPT_W-1:0] fl_bound_rn1;
  logic                                                   fl_fire_rn2;
  logic   [         DEC_WIDTH-1:0]                        fl_map_rn2;
  logic   [         DEC_WIDTH-1:0][           PREG_W-1:0] fl_dst_rn2;
  logic   [         DEC_WIDTH-1:0][           PREG_W-1:0] fl_prev_rn2;
  logic   [MAX_CKPT_PER_GROUP-1:0]                        fl_pick_valid_rn2;
  logic   [MAX_CKPT_PER_GROUP-1:0][           CKPT_W-1:0] fl_pick_slot_rn2;
  logic   [MAX_CKPT_PER_GROUP-1:0][$clog2(DEC_WIDTH)-1:0] fl_pick_index_rn2;
  close_t                                                 fl_close_rn2;
  logic   [            CKPT_W-1:0]                        fl_ring_committed_rs;
  logic   [                   1:0]                        fl_commit_valid_rt;
  logic   [            CKPT_W-1:0]                        fl_commit_slot_rt;
  logic   [            CKPT_W-1:0]                        fl_committed_rt;
  logic   [         MAX_PREGS-1:0]                        fl_retire_map_rt;
  logic   [         MAX_PREGS-1:0]                        fl_free_rt;
  logic   [         NUM_BANKS-1:0][     BANK_NAMES_W-1:0] fl_names_rt;
  logic                                                   fl_restore_rs;
  logic                                                   fl_restore_map_rs;
  logic   [            CKPT_W-1:0]                        fl_restore_slot_rs;

  // Check both register files
  for (genvar f = 0; f < 2; f++) begin : g_fl
    fv_fl_conserve #(
        .FP_FILE(1'(f))
    ) u_fl (
        .clk                  (clk),
        .rst_n                (rst_n),
        .any_req_rn1          (fl_req_rn1),
        .any_take_rn1         (fl_take_rn1),
        .any_bound_rn1        (fl_bound_rn1),
        .any_fire_rn2         (fl_fire_rn2),
        .any_map_rn2          (fl_map_rn2),
        .any_dst_rn2          (fl_dst_rn2),
        .any_prev_rn2         (fl_prev_rn2),
        .any_pick_valid_rn2   (fl_pick_valid_rn2),
        .any_pick_slot_rn2    (fl_pick_slot_rn2),
        .any_pick_index_rn2   (fl_pick_index_rn2),
        .any_close_rn2        (fl_close_rn2),
        .any_ring_committed_rs(fl_ring_committed_rs),
        .any_commit_valid_rt  (fl_commit_valid_rt),
        .any_commit_slot_rt   (fl_commit_slot_rt),
        .any_committed_rt     (fl_committed_rt),
        .any_retire_map_rt    (fl_retire_map_rt),
        .any_free_rt          (fl_free_rt),
        .any_names_rt         (fl_names_rt),
        .any_restore_rs       (fl_restore_rs),
        .any_restore_map_rs   (fl_restore_map_rs),
        .any_restore_slot_rs  (fl_restore_slot_rs)
    );
  end

  // Draw a register from a few rows so that banks collide
  function automatic ren_src_t draw_src();
    ren_src_t src;
    src = '0;
    src.tag.rclass = rclass_e'($urandom_range(2, 0));
    src.tag.idx = PREG_W'($urandom_range(31, 0));
    src.ready = $urandom_range(99, 0) < 70;
    src.zero = $urandom_range(99, 0) < 5;
    return src;
  endfunction

  // Draw a register, or a constant one time in five, as the freelist
  // harness reads bit 4
  function automatic logic [PREG_W-1:0] draw_name();
    if ($urandom_range(99, 0) < 20) return PREG_W'(16 + $urandom_range(3, 0));
    return PREG_W'($urandom_range(15, 0));
  endfunction

  // Draw an offset in an occupied ROB, its ends one time in four each
  function automatic logic [ROB_W-1:0] draw_offset(int unsigned count);
    int unsigned pick;
    if (count == 0) return '0;
    pick = $urandom_range(99, 0);
    if (pick < 25) return '0;
    if (pick < 50) return ROB_W'(count - 1);
    return ROB_W'($urandom_range(count - 1, 0));
  endfunction

  // Draw every choice of the cycle
  task automatic draw();
    for (int s = 0; s < DEC_WIDTH; s++) begin
      head_rn1[s] = dec_uop_t'({$urandom, $urandom, $urandom, $urandom});
      head_rn1[s].valid = $urandom_range(99, 0) < 85;
      head_rn1[s].uclass = uclass_e
          '($urandom_range(99, 0) < 20 ? UC_BRANCH : $urandom_range(99, 0) < 5 ? UC_SYS :
            $urandom_range(99, 0) < 15 ? UC_FPU : UC_ALU);

      // Mark one micro-op in five. More marks leave too few allocations to
      // empty the integer freelist.
      head_rn1[s].idiom.kind = idiom_e
          '($urandom_range(99, 0) < 80 ? ID_NONE : $urandom_range(99, 0) < 50 ? ID_CONST : ID_MOVE);
      head_rn1[s].idiom.const_idx = CONST_IDX_W'($urandom_range(3, 0));

      // Let a quarter of the moves copy x0 and the rest copy a register of
      // their own file from the low indices, so that chains form in a group
      if (head_rn1[s].idiom.kind == ID_MOVE) begin
        head_rn1[s].src[0].rclass = head_rn1[s].dst.rclass;
        head_rn1[s].src[0].idx = LREG_W'($urandom_range(3, 0));
        head_rn1[s].dst.idx = LREG_W'($urandom_range(3, 0));
        if ($urandom_range(99, 0) < 25) head_rn1[s].src[0] = '{rclass: RC_INT, idx: '0};
      end else if ($urandom_range(1, 0) == 1) begin
        head_rn1[s].src[0] = '{rclass: RC_INT, idx: '0};
      end
      arb_valid_rn2[s] = $urandom_range(99, 0) < 85;
      for (int i = 0; i < NUM_SRC; i++) begin
        ready_rn1[s][i]   = $urandom_range(1, 0);
        arb_src_rn2[s][i] = draw_src();
      end
    end
    for (int i = 0; i < NUM_INT_BUSES; i++) begin
      int_wb[i] = '0;
      int_wb[i].valid = $urandom_range(99, 0) < 60;
      int_wb[i].dst.idx = PREG_W'($urandom_range(15, 0));
    end
    for (int i = 0; i < NUM_FP_BUSES; i++) begin
      fp_wb[i] = '0;
      fp_wb[i].valid = $urandom_range(99, 0) < 60;
      fp_wb[i].dst.idx = PREG_W'($urandom_range(15, 0));
    end
    for (int s = 0; s < DEC_WIDTH; s++) begin
      fl_req_rn1[s]   = $urandom_range(99, 0) < 60;
      fl_take_rn1[s]  = $urandom_range(99, 0) < 70;
      fl_bound_rn1[s] = CKPT_W'($urandom_range(7, 0));
      fl_map_rn2[s]   = $urandom_range(1, 0);
      fl_dst_rn2[s]   = draw_name();
      fl_prev_rn2[s]  = draw_name();
    end
    for (int k = 0; k < MAX_CKPT_PER_GROUP; k++) begin
      fl_pick_valid_rn2[k] = $urandom_range(1, 0);
      fl_pick_slot_rn2[k]  = CKPT_W'($urandom_range(7, 0));
      fl_pick_index_rn2[k] = $urandom_range(5, 0);
    end
    fl_fire_rn2 = $urandom_range(99, 0) < 60;
    fl_close_rn2 = close_t'($urandom);
    fl_ring_committed_rs = CKPT_W'($urandom_range(4, 0));
    fl_commit_valid_rt = 2'($urandom_range(99, 0) < 30 ? $urandom_range(3, 1) : 0);
    fl_commit_slot_rt = CKPT_W'($urandom_range(4, 0));
    fl_committed_rt = CKPT_W'($urandom_range(4, 0));
    fl_retire_map_rt = {
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    };
    fl_free_rt = '0;
    for (int p = 0; p < 16; p++) fl_free_rt[p] = $urandom_range(99, 0) < 8;
    for (int b = 0; b < NUM_BANKS; b++) fl_names_rt[b] = BANK_NAMES_W'($urandom_range(4, 0));
    fl_restore_rs = $urandom_range(99, 0) < 8;
    fl_restore_map_rs = $urandom_range(99, 0) < 25;
    fl_restore_slot_rs = CKPT_W'($urandom_range(4, 0));
    stall_rn2 = $urandom_range(99, 0) < 20;
    retire_rt = 3'($urandom_range(7, 0));
    restore_rs = $urandom_range(99, 0) < 6;
    restore_kind_rs = 2'($urandom_range(3, 0));

    // Restore the retirement map more often in precise mode, so that some of
    // these restores meet a pending free
    if (u_reg_conserve.u_rename.u_env.precise_q && $urandom_range(99, 0) < 30) begin
      restore_rs = $urandom_range(99, 0) < 30;
      restore_kind_rs = 2'd2;
    end
    restore_entry_rs = 4'($urandom_range(15, 0));
    precise_rs = $urandom_range(99, 0) < 30;
    close_rt = $urandom_range(99, 0) < 10;
    arb_stall_rr = $urandom_range(99, 0) < 20;
    arb_restore_rs = $urandom_range(99, 0) < 3;

    // Fill the ROB and put the flush point past its youngest micro-op one
    // time in four each, so that a full ROB that flushes nothing comes up
    age_head.wrap = 1'($urandom_range(1, 0));
    age_head.idx = ROB_W'($urandom_range(CFG_SERVER.rob_entries - 1, 0));
    age_count = ROB_W'($urandom_range(99, 0) < 25 ? CFG_SERVER.rob_entries :
                       $urandom_range(CFG_SERVER.rob_entries, 0));
    age_flush_offset = $urandom_range(99, 0) < 25 ? age_count :
        ROB_W'($urandom_range(32'(age_count), 0));
    age_offset = draw_offset(32'(age_count));
    age_other_offset = draw_offset(32'(age_count));
  endtask

  initial begin
    void'($value$plusargs("CYCLES=%d", cycles));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    $display("tb_formal: %0d cycles, seed %0d", cycles, seed);
    draw();
    forever begin
      #5 clk = 1'b1;
      #1 draw();
      #4 clk = 1'b0;
    end
  end

  // Count what the random choices reached
  int unsigned fired = 0;
  int unsigned retired = 0;
  int unsigned restores = 0;
  int unsigned committed_restores = 0;
  int unsigned map_restores = 0;
  int unsigned closes = 0;
  int unsigned arb_stalls = 0;
  int unsigned arb_splits = 0;
  int unsigned kept = 0;
  int unsigned filtered = 0;
  int unsigned fl_grants = 0;
  int unsigned fl_returns = 0;
  int unsigned all_used = 0;
  int unsigned all_used_restores = 0;
  int unsigned reused = 0;
  int unsigned three_ckpts = 0;
  int unsigned three_restores = 0;
  int unsigned int_empty = 0;
  int unsigned named_by_ckpt = 0;
  int unsigned dropped_at_ckpt = 0;
  int unsigned three_reads = 0;
  int unsigned partial_advances = 0;
  int unsigned int_consts = 0;
  int unsigned fp_consts = 0;
  int unsigned x0_moves = 0;
  int unsigned const_prevs = 0;
  int unsigned const_restores = 0;
  int unsigned int_moves = 0;
  int unsigned fp_moves = 0;
  int unsigned moves_executed = 0;
  int unsigned shares_of_two = 0;
  int unsigned shared_frees = 0;
  int unsigned pending_ckpt_restores = 0;
  int unsigned pending_map_restores = 0;
  int unsigned shared_writes = 0;
  int unsigned fl_map_frees = 0;
  int unsigned age_flushed = 0;
  int unsigned age_kept = 0;
  int unsigned age_wrapped = 0;
  int unsigned age_full_kept = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      fired += 32'(u_reg_conserve.u_rename.u_env.fire);
      retired += 32'(u_reg_conserve.u_rename.u_env.retire_count);
      restores += 32'(u_reg_conserve.u_rename.u_env.restore);
      committed_restores += 32'(u_reg_conserve.u_rename.u_env.restore && restore_kind_rs == 2'd1);
      map_restores += 32'(u_reg_conserve.u_rename.u_env.restore && restore_kind_rs == 2'd2);
      closes += 32'(u_reg_conserve.u_rename.u_env.close_mark);
      arb_stalls += 32'(u_arb_order.accept && |(u_arb_order.ref_valid_q & ~u_arb_order.ref_adv));
      arb_splits += 32'(|u_arb_order.ref_split);
      fl_grants += 32'($countones(g_fl[0].u_fl.grant_rn1));
      fl_returns += 32'(fl_restore_rs && !fl_restore_map_rs &&
                        |(g_fl[0].u_fl.young_q & g_fl[0].u_fl.held_q & ~g_fl[0].u_fl.held_d));
      all_used += 32'(u_reg_conserve.u_rename.ring_free == '0);
      all_used_restores += 32'(u_reg_conserve.u_rename.ring_free == '0 &&
                               u_reg_conserve.u_rename.restore_rs.valid &&
                               !u_reg_conserve.u_rename.restore_rs.retire_map);
      reused += 32'(u_reg_conserve.u_rename.reuse_rn1);
      three_ckpts += 32'(u_reg_conserve.u_rename.three_ckpts_rn2);
      three_restores += 32'(u_reg_conserve.u_rename.three_restore_rs);
      int_empty += 32'(u_reg_conserve.u_rename.free_regs[0] == '0);
      named_by_ckpt += 32'(u_filter_safe.write_named_by_ckpt);
      dropped_at_ckpt += 32'(u_filter_safe.write_dropped_at_ckpt);
      three_reads += 32'(|u_arb_order.bank_reads);
      partial_advances += 32'(|u_arb_order.adv_ar && |(u_arb_order.ref_valid_q & ~u_arb_order.adv_ar));
      int_consts += 32'(u_reg_conserve.u_rename.const_renamed_rn2[0]);
      fp_consts += 32'(u_reg_conserve.u_rename.const_renamed_rn2[1]);
      x0_moves += 32'(u_reg_conserve.u_rename.zero_move_renamed_rn2);
      int_moves += 32'(u_reg_conserve.u_rename.move_renamed_rn2[0]);
      fp_moves += 32'(u_reg_conserve.u_rename.move_renamed_rn2[1]);
      moves_executed += 32'(u_reg_conserve.u_rename.move_exec_rn2);
      shares_of_two += 32'(u_reg_conserve.u_rename.share_two);
      shared_frees += 32'(u_reg_conserve.u_rename.shared_freed);
      pending_ckpt_restores += 32'(u_reg_conserve.u_rename.pending_restore_ckpt);
      pending_map_restores += 32'(u_reg_conserve.u_rename.pending_restore_map);
      shared_writes += 32'(u_filter_safe.write_shared_overwritten);
      fl_map_frees += 32'(g_fl[0].u_fl.free_at_map_restore);
      const_prevs += 32'(u_reg_conserve.u_rename.const_prev_retired_rt);
      const_restores += 32'(u_reg_conserve.u_rename.const_restore_rs);
      age_flushed += 32'(u_rob_age.in_flight && u_rob_age.flushed);
      age_kept += 32'(u_rob_age.in_flight && !u_rob_age.flushed);
      age_wrapped += 32'(u_rob_age.in_flight && u_rob_age.id.wrap != age_head.wrap);
      age_full_kept += 32'(u_rob_age.full_head_kept);
      for (int i = 0; i < NUM_INT_BUSES; i++) begin
        kept += 32'(u_filter_safe.int_wb[i].valid && u_filter_safe.int_keep_wb[i]);
        filtered += 32'(u_filter_safe.int_wb[i].valid && !u_filter_safe.int_keep_wb[i]);
      end
    end
  end

  // Print the rename state from a chosen cycle on, to read a failure
  int unsigned trace_from = 32'hffff_ffff;

  initial void'($value$plusargs("TRACE_FROM=%d", trace_from));

  always @(posedge clk) begin
    if (cycle >= trace_from) begin
      $display("trace %0d: rob %0d head %0d precise %0b partial %0b fire %0b retire %0d", cycle,
               u_reg_conserve.u_rename.u_env.count_q, u_reg_conserve.u_rename.u_env.head_q,
               u_reg_conserve.u_rename.u_env.precise_q, u_reg_conserve.u_rename.u_env.partial_q,
               u_reg_conserve.u_rename.u_env.fire, u_reg_conserve.u_rename.u_env.retire_count);
      $display("trace %0d: restore %0b kind %0d slot %0d retire map %0b close %0b/%0d mark %0b",
               cycle, u_reg_conserve.u_rename.restore_rs.valid, restore_kind_rs,
               u_reg_conserve.u_rename.restore_rs.slot,
               u_reg_conserve.u_rename.restore_rs.retire_map, u_reg_conserve.close_rn2.valid,
               u_reg_conserve.close_rn2.slot, u_reg_conserve.u_rename.u_env.close_mark);
      $display("trace %0d: committed %0d young %0d commit %b/%0d,%0d held %b", cycle,
               u_reg_conserve.ring_committed, u_reg_conserve.u_rename.ring_young,
               u_reg_conserve.u_rename.commit_rt.valid, u_reg_conserve.u_rename.commit_rt.slot[0],
               u_reg_conserve.u_rename.commit_rt.slot[1], u_reg_conserve.ckpt_held);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == 0) rst_n <= 1'b1;
    if (cycle % 5000 == 0 && cycle != 0) $display("tb_formal: cycle %0d", cycle);
    if (cycle == cycles) begin
      $display("tb_formal: %0d groups fired, %0d micro-ops retired", fired, retired);
      $display("tb_formal: %0d restores, %0d of the committed slot, %0d of the retirement map",
               restores, committed_restores, map_restores);
      $display("tb_formal: %0d idle closes, %0d arbiter stalls, %0d split reads", closes,
               arb_stalls, arb_splits);
      $display("tb_formal: %0d integer writes kept, %0d filtered", kept, filtered);
      $display("tb_formal: %0d freelist grants, %0d restores that return registers", fl_grants,
               fl_returns);
      $display("tb_formal: %0d cycles with every checkpoint in use, %0d restores in them",
               all_used, all_used_restores);
      $display("tb_formal: %0d registers handed out again after retire", reused);
      $display("tb_formal: %0d groups fired with three checkpoints, %0d restores to their slots",
               three_ckpts, three_restores);
      $display("tb_formal: %0d cycles with the integer freelist empty", int_empty);
      $display("tb_formal: %0d writes named only by a new checkpoint, %0d dropped as it is taken",
               named_by_ckpt, dropped_at_ckpt);
      $display("tb_formal: %0d groups with three reads of a bank, %0d partial advances",
               three_reads, partial_advances);
      $display("tb_formal: %0d integer constants renamed, %0d FP, %0d copies of x0", int_consts,
               fp_consts, x0_moves);
      $display("tb_formal: %0d constant previous mappings retired, %0d restores naming one",
               const_prevs, const_restores);
      $display("tb_formal: %0d integer moves eliminated, %0d FP, %0d executed in a chain",
               int_moves, fp_moves, moves_executed);
      $display("tb_formal: %0d cycles with a share count of two, %0d shared registers freed",
               shares_of_two, shared_frees);
      $display("tb_formal: %0d pending frees meeting a checkpoint restore, %0d the retirement map",
               pending_ckpt_restores, pending_map_restores);
      $display("tb_formal: %0d writes to a shared register after one of its names was overwritten",
               shared_writes);
      $display("tb_formal: %0d pending frees applied with a retirement-map restore in the freelist harness",
               fl_map_frees);
      $display("tb_formal: %0d ROB ids flushed, %0d kept, %0d past the wrap of the head",
               age_flushed, age_kept, age_wrapped);
      $display("tb_formal: %0d heads of a full ROB kept by a flush past its youngest micro-op",
               age_full_kept);
      if (age_flushed == 0 || age_kept == 0 || age_wrapped == 0 || age_full_kept == 0) begin
        $display("TEST FAILED: a ROB age case was never reached");
        $fatal(1);
      end
      if (int_consts == 0 || fp_consts == 0 || x0_moves == 0 || const_prevs == 0 ||
          const_restores == 0) begin
        $display("TEST FAILED: a constant register case was never reached");
        $fatal(1);
      end
      if (int_moves == 0 || fp_moves == 0 || moves_executed == 0 || shares_of_two == 0 ||
          shared_frees == 0 || pending_ckpt_restores == 0 || pending_map_restores == 0 ||
          shared_writes == 0 || fl_map_frees == 0) begin
        $display("TEST FAILED: a move elimination case was never reached");
        $fatal(1);
      end
      if (kept == 0 || filtered == 0 || fired == 0 || retired == 0 || committed_restores == 0 || map_restores == 0 ||
          closes == 0 || arb_stalls == 0 || arb_splits == 0 || fl_grants == 0 || fl_returns == 0 ||
          all_used == 0 || all_used_restores == 0 || reused == 0 || three_ckpts == 0 || three_restores == 0 || int_empty == 0 ||
          named_by_ckpt == 0 || dropped_at_ckpt == 0 || three_reads == 0 ||
          partial_advances == 0) begin
        $display("TEST FAILED: a kind of event was never reached");
        $fatal(1);
      end
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule
