// Reference mask testbench

`timescale 1ns / 1ps

module tb_spk_live;
  import spk_pkg::*;

  localparam cfg_t CFG = CFG_SERVER;
  localparam int SLOTS = CFG.ckpt_slots;
  localparam int LREGS = CFG.lregs;
  localparam int FILE_INT = 0;
  localparam int FILE_FP = 1;
  localparam int RANDOM_CYCLES = 20000;

  logic                             clk;
  logic                             rst_n;
  ren_uop_t     [    DEC_WIDTH-1:0] rat_all_group_rn2;
  logic                             arb_rat_stall_rn2;
  close_t                           rat_live_close_rn2;
  retire_t      [    RET_WIDTH-1:0] rob_all_retire_rt;
  ckpt_commit_t                     rob_all_commit_rt;
  logic         [       CKPT_W-1:0] rat_rcv_committed_rt;
  restore_t                         rcv_all_restore_rs;
  logic                             rcv_all_precise_rt;
  logic         [    MAX_PREGS-1:0] shr_all_int_free_rt;
  logic         [    MAX_PREGS-1:0] shr_all_fp_free_rt;
  result_t      [NUM_INT_BUSES-1:0] byp_all_int_wb;
  result_t      [ NUM_FP_BUSES-1:0] byp_all_fp_wb;
  logic         [NUM_INT_BUSES-1:0] live_prf_int_keep_wb;
  logic         [ NUM_FP_BUSES-1:0] live_prf_fp_keep_wb;
  logic         [    MAX_PREGS-1:0] live_fl_int_retire_map_rt;
  logic         [    MAX_PREGS-1:0] live_fl_fp_retire_map_rt;

  spk_live #(
      .CFG(CFG)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rat_all_group_rn2        (rat_all_group_rn2),
      .arb_rat_stall_rn2        (arb_rat_stall_rn2),
      .rat_live_close_rn2       (rat_live_close_rn2),
      .rob_all_retire_rt        (rob_all_retire_rt),
      .rob_all_commit_rt        (rob_all_commit_rt),
      .rat_rcv_committed_rt     (rat_rcv_committed_rt),
      .rcv_all_restore_rs       (rcv_all_restore_rs),
      .rcv_all_precise_rt       (rcv_all_precise_rt),
      .shr_all_int_free_rt      (shr_all_int_free_rt),
      .shr_all_fp_free_rt       (shr_all_fp_free_rt),
      .byp_all_int_wb           (byp_all_int_wb),
      .byp_all_fp_wb            (byp_all_fp_wb),
      .live_prf_int_keep_wb     (live_prf_int_keep_wb),
      .live_prf_fp_keep_wb      (live_prf_fp_keep_wb),
      .live_fl_int_retire_map_rt(live_fl_int_retire_map_rt),
      .live_fl_fp_retire_map_rt (live_fl_fp_retire_map_rt)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  typedef int map_t[2][32];

  // Micro-op of the random phase
  typedef struct {
    longint seq;
    int     file;
    int     lreg;
    int     dst;
    int     prev;
    bit     elim;
    bit     move;
    bit     ckpt_valid;
    int     ckpt;
  } op_t;

  int     checks;
  int     model_checks;
  int     step;

  // Reference model: the maps by logical register and the live checkpoint slots
  int     file_size               [    2];
  map_t   spec_m;
  map_t   retire_m;
  map_t   saved_m                 [SLOTS];
  int     committed_m;
  int     young_m;
  bit     named_m                 [    2] [MAX_PREGS];

  // Reference model: the columns and shared marks by the rules of the masks, and the
  // frees of the share counts, applied one cycle after the retire that decides them
  bit     spec_col                [    2] [MAX_PREGS];
  bit     retire_col              [    2] [MAX_PREGS];
  bit     slot_col                [SLOTS] [    2] [MAX_PREGS];
  bit     mark_col                [    2] [MAX_PREGS];
  bit     pending_m               [    2] [MAX_PREGS];
  bit     column_named_m          [    2] [MAX_PREGS];
  bit     slot_freed              [SLOTS] [    2] [MAX_PREGS];

  // Random phase: micro-ops in flight and free registers
  op_t    rob_r                   [    $];
  op_t    rn2_r                   [    $];
  int     release_step            [    $];
  int     release_file            [    $];
  int     release_preg            [    $];
  bit     random_mode;
  bit     free_r                  [    2] [MAX_PREGS];
  longint slot_seq                [SLOTS];
  longint next_seq;
  bit     region_retired;

  // Statistics
  int     stat_const_fired;
  int     stat_const_prev_fired;
  int     stat_const_retired;
  int     stat_const_prev_retired;
  int     stat_const_ckpts;
  int     stat_retire_map_consts;
  int     stat_kept;
  int     stat_filtered;
  int     stat_restores;
  int     stat_moves_fired;
  int     stat_moves_retired;
  int     stat_shared_freed;
  int     stat_free_retire_restore;
  int     stat_free_ckpt_restore;
  int     stat_free_copy;
  int     stat_shared_kept;

  function automatic void fail(input string message);
    $display("TEST FAILED: %s (step %0d)", message, step);
    $fatal(1, message);
  endfunction

  function automatic int urange(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic int file_of(input rclass_e rclass);
    if (rclass == RC_INT) return FILE_INT;
    if (rclass == RC_FP) return FILE_FP;
    return -1;
  endfunction

  function automatic rclass_e file_class(input int file);
    if (file == FILE_INT) return RC_INT;
    if (file == FILE_FP) return RC_FP;
    return RC_NONE;
  endfunction

  // Constants sit just above the registers of each file and have no row
  function automatic bit is_const(input int file, input int preg);
    return preg >= file_size[file];
  endfunction

  function automatic int const_tag(input int file, input int index);
    return file_size[file] + index;
  endfunction

  function automatic int const_count(input int file);
    return (file == FILE_INT) ? NUM_INT_CONSTS : NUM_FP_CONSTS;
  endfunction

  function automatic int slot_after(input int slot);
    return (slot == SLOTS - 1) ? 0 : slot + 1;
  endfunction

  function automatic int ring_used();
    return ((young_m - committed_m + SLOTS) % SLOTS) + 1;
  endfunction

  function automatic bit in_ring(input int slot);
    return ((slot - committed_m + SLOTS) % SLOTS) < ring_used();
  endfunction

  function automatic int map_consts(input map_t map);
    int names;
    names = 0;
    for (int f = 0; f < 2; f++) for (int l = 0; l < LREGS; l++) names += is_const(f, map[f][l]);
    return names;
  endfunction

  // Reset state of the model
  task automatic model_reset();
    file_size[FILE_INT] = CFG.int_pregs;
    file_size[FILE_FP]  = CFG.fp_pregs;
    for (int f = 0; f < 2; f++) begin
      for (int l = 0; l < LREGS; l++) begin
        spec_m[f][l]   = l;
        retire_m[f][l] = l;
      end
    end
    for (int j = 0; j < SLOTS; j++) saved_m[j] = spec_m;
    committed_m = 0;
    young_m = 0;
    for (int f = 0; f < 2; f++) begin
      for (int p = 0; p < MAX_PREGS; p++) begin
        spec_col[f][p]   = (p < LREGS);
        retire_col[f][p] = (p < LREGS);
        mark_col[f][p]   = 1'b0;
        pending_m[f][p]  = 1'b0;
        for (int j = 0; j < SLOTS; j++) slot_freed[j][f][p] = 1'b0;
        for (int j = 0; j < SLOTS; j++) slot_col[j][f][p] = (p < LREGS);
      end
    end
  endtask

  // Registers the model columns name, which is what the filter must keep
  task automatic model_column_named();
    for (int f = 0; f < 2; f++) begin
      for (int p = 0; p < MAX_PREGS; p++) begin
        column_named_m[f][p] = spec_col[f][p] || retire_col[f][p];
        for (int j = 0; j < SLOTS; j++) if (in_ring(j)) column_named_m[f][p] |= slot_col[j][f][p];
      end
    end
  endtask

  function automatic int retire_names(input int file, input int preg);
    int names;
    names = 0;
    for (int l = 0; l < LREGS; l++) names += (retire_m[file][l] == preg);
    return names;
  endfunction

  // A register is named while the speculative map, the retirement map or a live
  // checkpoint names it. A checkpoint that names a register freed after it was
  // taken can no longer be restored, so that name does not count.
  task automatic model_named();
    for (int f = 0; f < 2; f++) begin
      for (int p = 0; p < MAX_PREGS; p++) named_m[f][p] = 1'b0;
      for (int l = 0; l < LREGS; l++) begin
        named_m[f][spec_m[f][l]]   = 1'b1;
        named_m[f][retire_m[f][l]] = 1'b1;
        for (int j = 0; j < SLOTS; j++) begin
          if (in_ring(j) && !slot_freed[j][f][saved_m[j][f][l]]) begin
            named_m[f][saved_m[j][f][l]] = 1'b1;
          end
        end
      end
      for (int p = file_size[f]; p < MAX_PREGS; p++) named_m[f][p] = 1'b0;
    end
  endtask

  // Compare the filter outputs with the model on the masks at the start of the cycle
  task automatic check_filter();
    model_named();
    model_column_named();
    for (int i = 0; i < NUM_INT_BUSES + NUM_FP_BUSES; i++) begin
      result_t result;
      logic keep;
      bit expected;
      int f;
      result = (i < NUM_INT_BUSES) ? byp_all_int_wb[i] : byp_all_fp_wb[i-NUM_INT_BUSES];
      keep = (i < NUM_INT_BUSES) ? live_prf_int_keep_wb[i] : live_prf_fp_keep_wb[i-NUM_INT_BUSES];
      f = (i < NUM_INT_BUSES) ? FILE_INT : FILE_FP;
      expected = result.valid && (file_of(result.dst.rclass) == f) &&
          (rcv_all_precise_rt || column_named_m[f][result.dst.idx]);
      if (result.valid && file_of(result.dst.rclass) == f && named_m[f][result.dst.idx] &&
          keep !== 1'b1) begin
        fail($sformatf("bus %0d register %0d is named by a map and filtered", i, result.dst.idx));
      end
      if (named_m[f][result.dst.idx] && !column_named_m[f][result.dst.idx]) begin
        fail($sformatf("model columns lost file %0d register %0d", f, result.dst.idx));
      end
      if (keep !== expected) begin
        fail($sformatf(
             "bus %0d register %0d: keep %0b, model %0b", i, result.dst.idx, keep, expected));
      end
      if (result.valid) begin
        if (expected) stat_kept++;
        else stat_filtered++;
        model_checks++;
      end
    end
  endtask

  // Apply the inputs of this cycle to the model
  task automatic model_step();
    bit restore;
    bit fire;
    bit free_now[2][MAX_PREGS];
    bit touched[2][MAX_PREGS];
    bit any_free;
    restore = rcv_all_restore_rs.valid;
    fire = 1'b0;
    for (int s = 0; s < DEC_WIDTH; s++) fire |= rat_all_group_rn2[s].valid;
    fire = fire && !arb_rat_stall_rn2 && !restore;

    // Take the pending frees that the share counts present in this cycle
    any_free = 1'b0;
    for (int p = 0; p < MAX_PREGS; p++) begin
      free_now[FILE_INT][p] = shr_all_int_free_rt[p];
      free_now[FILE_FP][p]  = shr_all_fp_free_rt[p];
      for (int f = 0; f < 2; f++) begin
        touched[f][p] = 1'b0;
        any_free |= free_now[f][p];
        if (free_now[f][p] && mark_col[f][p]) stat_shared_freed++;
      end
    end

    // Retire in order, then commit
    for (int k = 0; k < RET_WIDTH; k++) begin
      int f;
      int dst;
      int prev;
      f = file_of(rob_all_retire_rt[k].dst.rclass);
      if (!rob_all_retire_rt[k].valid || f < 0) continue;
      dst  = int'(rob_all_retire_rt[k].dst.idx);
      prev = int'(rob_all_retire_rt[k].prev);
      if (prev != retire_m[f][rob_all_retire_rt[k].dst_lreg]) begin
        fail($sformatf(
             "stimulus: retire slot %0d previous mapping %0d, retirement map has %0d",
             k,
             rob_all_retire_rt[k].prev,
             retire_m[f][rob_all_retire_rt[k].dst_lreg]
             ));
      end
      retire_m[f][rob_all_retire_rt[k].dst_lreg] = dst;
      if (!is_const(f, dst)) begin
        touched[f][dst] = 1'b1;
        retire_col[f][dst] = 1'b1;
      end
      if (!is_const(f, prev)) touched[f][prev] = 1'b1;
      stat_const_retired += is_const(f, dst);
      stat_const_prev_retired += is_const(f, prev);
      stat_moves_retired += rob_all_retire_rt[k].move;
    end
    for (int f = 0; f < 2; f++) begin
      for (int p = 0; p < MAX_PREGS; p++) if (free_now[f][p]) retire_col[f][p] = 1'b0;
    end
    for (int c = 0; c < MAX_REGION_ENDS; c++) begin
      if (rob_all_commit_rt.valid[c]) committed_m = int'(rob_all_commit_rt.slot[c]);
    end

    // Free a register whose last retirement name went in this cycle, from the next cycle
    for (int f = 0; f < 2; f++) begin
      for (int p = 0; p < MAX_PREGS; p++) begin
        pending_m[f][p] = touched[f][p] && !(f == FILE_INT && p == 0) && (retire_names(f, p) == 0);
        if (pending_m[f][p] && random_mode) begin
          release_step.push_back(step + 3);
          release_file.push_back(f);
          release_preg.push_back(p);
        end
      end
    end

    // Drop the pending frees from the marks and every column
    for (int f = 0; f < 2; f++) begin
      for (int p = 0; p < MAX_PREGS; p++) begin
        if (free_now[f][p]) begin
          for (int j = 0; j < SLOTS; j++) slot_freed[j][f][p] = 1'b1;
          mark_col[f][p] = 1'b0;
          spec_col[f][p] = 1'b0;
          for (int j = 0; j < SLOTS; j++) slot_col[j][f][p] = 1'b0;
        end
      end
    end

    if (restore && rcv_all_restore_rs.retire_map) begin
      spec_m = retire_m;
      saved_m[committed_m] = retire_m;
      spec_col = retire_col;
      for (int f = 0; f < 2; f++) slot_col[committed_m][f] = retire_col[f];
      slot_freed[committed_m] = '{default: '{default: 1'b0}};
      young_m = committed_m;
      if (map_consts(retire_m) != 0) stat_retire_map_consts++;
      if (any_free) stat_free_retire_restore++;
      stat_restores++;
    end else if (restore) begin
      spec_m  = saved_m[rcv_all_restore_rs.slot];
      young_m = int'(rcv_all_restore_rs.slot);
      for (int f = 0; f < 2; f++) begin
        for (int p = 0; p < MAX_PREGS; p++) begin
          spec_col[f][p] = slot_col[rcv_all_restore_rs.slot][f][p] && !free_now[f][p];
        end
      end
      if (any_free) stat_free_ckpt_restore++;
      stat_restores++;
    end else if (fire) begin
      for (int s = 0; s < DEC_WIDTH; s++) begin
        int f;
        int lreg;
        int dst;
        int prev;
        if (!rat_all_group_rn2[s].valid) continue;
        f = file_of(rat_all_group_rn2[s].dst.rclass);
        lreg = int'(rat_all_group_rn2[s].dst_lreg);
        if (f >= 0) begin
          dst  = int'(rat_all_group_rn2[s].dst.idx);
          prev = int'(rat_all_group_rn2[s].prev);
          if (prev != spec_m[f][lreg]) begin
            fail($sformatf(
                 "stimulus: RN2 slot %0d previous mapping %0d, map has %0d",
                 s,
                 rat_all_group_rn2[s].prev,
                 spec_m[f][lreg]
                 ));
          end
          if (rat_all_group_rn2[s].move && dst != spec_m[f][lreg] && !is_const(f, dst)) begin
            bit named;
            named = 1'b0;
            for (int l = 0; l < LREGS; l++) named |= (spec_m[f][l] == dst);
            if (!named) fail($sformatf("stimulus: RN2 slot %0d moves an unnamed register", s));
          end
          spec_m[f][lreg] = dst;

          // Mark before clearing, so that a move onto its own source keeps its register
          if (!is_const(f, dst)) begin
            mark_col[f][dst] = rat_all_group_rn2[s].move;
            spec_col[f][dst] = 1'b1;
            stat_moves_fired += rat_all_group_rn2[s].move;
          end
          if (!is_const(f, prev)) begin
            if (mark_col[f][prev]) stat_shared_kept += (prev != dst);
            else spec_col[f][prev] = 1'b0;
          end
          stat_const_fired += is_const(f, dst);
          stat_const_prev_fired += is_const(f, prev);
        end
        if (rat_all_group_rn2[s].ckpt_valid) begin
          saved_m[rat_all_group_rn2[s].ckpt] = spec_m;
          slot_col[rat_all_group_rn2[s].ckpt] = spec_col;
          slot_freed[rat_all_group_rn2[s].ckpt] = '{default: '{default: 1'b0}};
          young_m = int'(rat_all_group_rn2[s].ckpt);
          if (map_consts(spec_m) != 0) stat_const_ckpts++;
          if (any_free) stat_free_copy++;
        end
      end
    end else if (rat_live_close_rn2.valid) begin
      saved_m[rat_live_close_rn2.slot] = spec_m;
      slot_col[rat_live_close_rn2.slot] = spec_col;
      slot_freed[rat_live_close_rn2.slot] = '{default: '{default: 1'b0}};
      young_m = int'(rat_live_close_rn2.slot);
      if (any_free) stat_free_copy++;
    end
  endtask

  // Compare the columns and the retirement map output with the model
  // The retirement column holds the retirement map's names and the frees still
  // pending. The other columns follow the model's rules exactly and must
  // hold every name of their maps.
  task automatic compare_state();
    for (int f = 0; f < 2; f++) begin
      bit spec_named[MAX_PREGS];
      bit retire_named[MAX_PREGS];
      logic [MAX_PREGS-1:0] retire_out;
      for (int p = 0; p < MAX_PREGS; p++) begin
        spec_named[p]   = 1'b0;
        retire_named[p] = pending_m[f][p];
      end
      for (int l = 0; l < LREGS; l++) begin
        if (!is_const(f, spec_m[f][l])) spec_named[spec_m[f][l]] = 1'b1;
        if (!is_const(f, retire_m[f][l])) retire_named[retire_m[f][l]] = 1'b1;
      end
      retire_out = (f == FILE_INT) ? live_fl_int_retire_map_rt : live_fl_fp_retire_map_rt;
      for (int p = 0; p < MAX_PREGS; p++) begin
        if (retire_out[p] !== retire_named[p] || retire_col[f][p] != retire_named[p]) begin
          fail($sformatf(
               "file %0d retirement map output bit %0d is %0b, model %0b",
               f,
               p,
               retire_out[p],
               retire_named[p]
               ));
        end
      end
      for (int p = 0; p < file_size[f]; p++) begin
        logic spec_bit;
        logic shared_bit;
        spec_bit   = (f == FILE_INT) ? dut.u_int.spec_q[p] : dut.u_fp.spec_q[p];
        shared_bit = (f == FILE_INT) ? dut.u_int.shared_q[p] : dut.u_fp.shared_q[p];
        if (spec_bit !== spec_col[f][p] || shared_bit !== mark_col[f][p] ||
            (spec_named[p] && !spec_col[f][p])) begin
          fail($sformatf(
               "file %0d register %0d: speculative %0b shared %0b, model %0b %0b, named %0b",
               f,
               p,
               spec_bit,
               shared_bit,
               spec_col[f][p],
               mark_col[f][p],
               spec_named[p]
               ));
        end
      end
      for (int j = 0; j < SLOTS; j++) begin
        bit slot_named[MAX_PREGS];
        if (!in_ring(j)) continue;
        for (int p = 0; p < MAX_PREGS; p++) slot_named[p] = 1'b0;
        for (int l = 0; l < LREGS; l++) begin
          if (!is_const(f, saved_m[j][f][l]) && !slot_freed[j][f][saved_m[j][f][l]]) begin
            slot_named[saved_m[j][f][l]] = 1'b1;
          end
        end
        for (int p = 0; p < file_size[f]; p++) begin
          logic slot_bit;
          slot_bit = (f == FILE_INT) ? dut.u_int.slot_q[j][p] : dut.u_fp.slot_q[j][p];
          if (slot_bit !== slot_col[j][f][p] || (slot_named[p] && !slot_col[j][f][p])) begin
            fail($sformatf(
                 "file %0d slot %0d register %0d: column %0b, model %0b, named %0b",
                 f,
                 j,
                 p,
                 slot_bit,
                 slot_col[j][f][p],
                 slot_named[p]
                 ));
          end
        end
      end
    end
  endtask

  // Check that a directed step reaches the case it was written for
  task automatic require_named(input int file, input int preg, input bit named, input string what);
    model_named();
    if (named_m[file][preg] != named) begin
      fail(
          $sformatf(
          "%s: the model has file %0d register %0d named %0b", what, file, preg, named_m[file][preg]
          ));
    end
  endtask

  // Return every input to idle at the start of a cycle
  task automatic idle();
    rat_all_group_rn2 = '0;
    arb_rat_stall_rn2 = 1'b0;
    rat_live_close_rn2 = '{valid: 1'b0, slot: CKPT_W'($urandom)};
    rob_all_retire_rt = '0;
    rob_all_commit_rt = '0;
    rcv_all_restore_rs = '0;
    rcv_all_precise_rt = 1'b0;
    byp_all_int_wb = '0;
    byp_all_fp_wb = '0;
    for (int p = 0; p < MAX_PREGS; p++) begin
      shr_all_int_free_rt[p] = pending_m[FILE_INT][p];
      shr_all_fp_free_rt[p]  = pending_m[FILE_FP][p];
    end
  endtask

  task automatic group_op(input int s, input rclass_e rclass, input int lreg, input int dst,
                          input int prev, input int bound, input bit ckpt_valid, input int ckpt);
    rat_all_group_rn2[s].valid = 1'b1;
    rat_all_group_rn2[s].dst.rclass = rclass;
    rat_all_group_rn2[s].dst.idx = PREG_W'(dst);
    rat_all_group_rn2[s].dst_lreg = LREG_W'(lreg);
    rat_all_group_rn2[s].prev = PREG_W'(prev);
    rat_all_group_rn2[s].bound = CKPT_W'(bound);
    rat_all_group_rn2[s].ckpt_valid = ckpt_valid;
    rat_all_group_rn2[s].ckpt = CKPT_W'(ckpt);
  endtask

  // Eliminated micro-op renamed to a constant
  task automatic group_const(input int s, input rclass_e rclass, input int lreg, input int index,
                             input int prev, input int bound);
    group_op(s, rclass, lreg, const_tag(file_of(rclass), index), prev, bound, 1'b0, 0);
    rat_all_group_rn2[s].elim = 1'b1;
  endtask

  // Eliminated move, renamed to the register of its source
  task automatic group_move(input int s, input rclass_e rclass, input int lreg, input int dst,
                            input int prev, input int bound);
    group_op(s, rclass, lreg, dst, prev, bound, 1'b0, 0);
    rat_all_group_rn2[s].elim = 1'b1;
    rat_all_group_rn2[s].move = 1'b1;
  endtask

  task automatic retire_op(input int k, input rclass_e rclass, input int dst, input int lreg,
                           input int prev);
    rob_all_retire_rt[k].valid = 1'b1;
    rob_all_retire_rt[k].dst.rclass = rclass;
    rob_all_retire_rt[k].dst.idx = PREG_W'(dst);
    rob_all_retire_rt[k].dst_lreg = LREG_W'(lreg);
    rob_all_retire_rt[k].prev = PREG_W'(prev);
  endtask

  task automatic write_int(input int bus, input int preg);
    byp_all_int_wb[bus].valid = 1'b1;
    byp_all_int_wb[bus].dst.rclass = RC_INT;
    byp_all_int_wb[bus].dst.idx = PREG_W'(preg);
    byp_all_int_wb[bus].value = {$urandom, $urandom};
  endtask

  task automatic write_fp(input int bus, input int preg);
    byp_all_fp_wb[bus].valid = 1'b1;
    byp_all_fp_wb[bus].dst.rclass = RC_FP;
    byp_all_fp_wb[bus].dst.idx = PREG_W'(preg);
    byp_all_fp_wb[bus].value = {$urandom, $urandom};
  endtask

  // Compare the filter outputs of this cycle after the inputs settle
  task automatic expect_keep(input logic [NUM_INT_BUSES-1:0] int_keep,
                             input logic [NUM_FP_BUSES-1:0] fp_keep, input string what);
    #1;
    if (live_prf_int_keep_wb !== int_keep || live_prf_fp_keep_wb !== fp_keep) begin
      fail($sformatf(
           "%s: keep int %b fp %b, expected int %b fp %b",
           what,
           live_prf_int_keep_wb,
           live_prf_fp_keep_wb,
           int_keep,
           fp_keep
           ));
    end
    checks++;
    $display("step %0d: %s", step, what);
  endtask

  // Check the filter against the model, clock the cycle into the model and the design,
  // and compare their state
  // Run the model and its checks from one process each, so that the simulator
  // does not copy them into every call of next_cycle
  event model_event;
  event compare_event;

  always @(model_event) begin
    check_filter();
    model_step();
  end

  always @(compare_event) compare_state();

  task automatic next_cycle();
    #1;
    ->model_event;
    @(posedge clk);
    #1;
    ->compare_event;
    @(negedge clk);
    idle();
    step++;
  endtask

  task automatic move_cycle();
    next_cycle();
    rat_rcv_committed_rt = CKPT_W'(committed_m);
  endtask

  // Check the speculative bit and the shared mark of an integer register
  task automatic expect_shared(input int preg, input bit spec, input bit shared, input string what);
    if (dut.u_int.spec_q[preg] !== spec || dut.u_int.shared_q[preg] !== shared) begin
      fail($sformatf("%s: register %0d speculative %0b shared %0b, expected %0b %0b", what, preg,
                     dut.u_int.spec_q[preg], dut.u_int.shared_q[preg], spec, shared));
    end
    $display("step %0d: %s", step, what);
  endtask

  // Run ld x1 to P, then mv x2, x1 and li x1, 5 in one group, overwrite x2, retire up to
  // the last name of P and meet its pending free with a retirement-map restore (kind 0),
  // a checkpoint restore (kind 1) or a checkpoint copy in a group (kind 2). Kinds 1 and
  // 2 take a checkpoint in slot 2 of the move's group.
  task automatic directed_move(input int kind);
    int preg;
    int x1_old;
    int x2_old;
    int first_slot;
    int second_slot;
    int third_slot;
    int bound;
    preg = 100 + 10 * kind;
    rat_rcv_committed_rt = CKPT_W'(committed_m);
    for (int p = preg; p < preg + 3; p++) require_named(FILE_INT, p, 1'b0, "move case starts free");
    x1_old = spec_m[FILE_INT][1];
    x2_old = spec_m[FILE_INT][2];
    bound = young_m;

    // Allocate P to x1 for the load
    group_op(0, RC_INT, 1, preg, x1_old, bound, 1'b0, 0);
    move_cycle();

    // Move x1 to x2 in slot 0 and overwrite x1 in slot 1
    first_slot = slot_after(bound);
    group_move(0, RC_INT, 2, preg, x2_old, bound);
    group_const(1, RC_INT, 1, 1, preg, bound);
    if (kind != 0) group_op(2, RC_NONE, 0, 0, 0, bound, 1'b1, first_slot);
    write_int(0, preg);
    expect_keep(6'b000001, 4'b0000, "load result kept in the cycle of the move");
    move_cycle();
    if (kind != 0) bound = first_slot;
    write_int(0, preg);
    expect_keep(6'b000001, 4'b0000, "load result kept after an overwrite younger than the move");
    expect_shared(preg, 1'b1, 1'b1, "moved register stays in the speculative column");
    if (kind != 0 && dut.u_int.slot_q[first_slot][preg] !== 1'b1) begin
      fail("checkpoint after the move lost the moved register");
    end

    // Overwrite x2, so only the kept bit and the in-flight readers hold P
    second_slot = slot_after(bound);
    group_op(0, RC_INT, 2, preg + 1, preg, bound, 1'b0, 0);
    if (kind == 1) group_op(1, RC_NONE, 0, 0, 0, bound, 1'b1, second_slot);
    write_int(0, preg);
    expect_keep(6'b000001, 4'b0000, "load result kept in the cycle x2 is overwritten");
    move_cycle();
    if (kind == 1) bound = second_slot;
    write_int(0, preg);
    expect_keep(6'b000001, 4'b0000, "shared register kept with no name left in the map");
    expect_shared(preg, 1'b1, 1'b1, "overwritten shared register keeps its bit");

    // Retire the load, then the move, the constant and the overwrite of x2
    retire_op(0, RC_INT, preg, 1, x1_old);
    move_cycle();
    retire_op(0, RC_INT, preg, 2, x2_old);
    rob_all_retire_rt[0].move = 1'b1;
    retire_op(1, RC_INT, const_tag(FILE_INT, 1), 1, preg);
    if (kind != 0) begin
      rob_all_retire_rt[2].valid = 1'b1;
      rob_all_commit_rt.valid[0] = 1'b1;
      rob_all_commit_rt.slot[0]  = CKPT_W'(first_slot);
      retire_op(3, RC_INT, preg + 1, 2, preg);
    end else begin
      retire_op(2, RC_INT, preg + 1, 2, preg);
    end
    write_int(0, preg);
    expect_keep(6'b000001, 4'b0000, "shared register kept in the retire of its last name");
    move_cycle();
    if (!pending_m[FILE_INT][preg]) fail("the model does not free the shared register");

    // Meet the pending free
    third_slot = slot_after(bound);
    case (kind)
      0: begin
        rcv_all_restore_rs.valid = 1'b1;
        rcv_all_restore_rs.retire_map = 1'b1;
      end
      1: begin
        rcv_all_restore_rs.valid = 1'b1;
        rcv_all_restore_rs.slot  = CKPT_W'(second_slot);
      end
      default: begin
        group_op(0, RC_NONE, 0, 0, 0, bound, 1'b1, third_slot);
        group_op(1, RC_INT, 3, preg + 2, spec_m[FILE_INT][3], third_slot, 1'b0, 0);
      end
    endcase
    write_int(0, preg);
    expect_keep(6'b000001, 4'b0000, "shared register kept in the cycle its free is applied");
    move_cycle();
    write_int(0, preg);
    expect_keep(6'b000000, 4'b0000, "freed shared register filtered");
    expect_shared(preg, 1'b0, 1'b0, "pending free clears the bit and the mark");
    for (int j = 0; j < SLOTS; j++) begin
      if (dut.u_int.slot_q[j][preg] !== 1'b0) begin
        fail($sformatf("checkpoint slot %0d still names the freed register", j));
      end
    end
    move_cycle();

    // Return to the retirement map
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.retire_map = 1'b1;
    move_cycle();
  endtask

  // Allocate P to x1 in slot 0 and move it to x2 in slot 1, so P ends marked, and
  // overwrite x1 in the next group. Then move x3 onto itself and retire it.
  task automatic directed_move_same_group();
    int preg;
    int x1_old;
    int x2_old;
    int x3_reg;
    int bound;
    preg = 140;
    rat_rcv_committed_rt = CKPT_W'(committed_m);
    require_named(FILE_INT, preg, 1'b0, "allocate-then-move case starts free");
    x1_old = spec_m[FILE_INT][1];
    x2_old = spec_m[FILE_INT][2];
    bound = young_m;
    group_op(0, RC_INT, 1, preg, x1_old, bound, 1'b0, 0);
    group_move(1, RC_INT, 2, preg, x2_old, bound);
    move_cycle();
    expect_shared(preg, 1'b1, 1'b1, "move after the allocation of its group marks the register");
    group_const(0, RC_INT, 1, 2, preg, bound);
    move_cycle();
    write_int(0, preg);
    expect_keep(6'b000001, 4'b0000, "overwrite in the next group leaves the moved register kept");
    expect_shared(preg, 1'b1, 1'b1, "overwrite in the next group keeps the bit");

    // Move x3 onto itself: its own previous mapping is its destination
    x3_reg = spec_m[FILE_INT][3];
    if (is_const(FILE_INT, x3_reg)) fail("x3 holds a constant before its self move");
    group_move(0, RC_INT, 3, x3_reg, x3_reg, bound);
    move_cycle();
    expect_shared(x3_reg, 1'b1, 1'b1, "move onto itself keeps its register");
    retire_op(0, RC_INT, x3_reg, 3, x3_reg);
    rob_all_retire_rt[0].move = 1'b1;
    move_cycle();
    if (pending_m[FILE_INT][x3_reg]) fail("the model frees the register of a self move");
    move_cycle();
    write_int(0, x3_reg);
    expect_keep(6'b000001, 4'b0000, "retired self move leaves its register named");

    // Return to the retirement map
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.retire_map = 1'b1;
    move_cycle();
  endtask

  // Start the random phase from the retirement map, with nothing in flight
  task automatic random_start();
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.retire_map = 1'b1;
    next_cycle();

    // Let the last pending frees of the directed phase drain
    repeat (2) next_cycle();
    release_step.delete();
    release_file.delete();
    release_preg.delete();
    random_mode = 1'b1;
    for (int f = 0; f < 2; f++) begin
      for (int p = 0; p < MAX_PREGS; p++) free_r[f][p] = (p < file_size[f]);
      for (int l = 0; l < LREGS; l++) free_r[f][retire_m[f][l]] = 1'b0;
    end
    for (int j = 0; j < SLOTS; j++) slot_seq[j] = -1;
    rob_r.delete();
    rn2_r.delete();
    next_seq = 0;
    region_retired = 1'b0;
  endtask

  // Pick a free register of a file, or -1 when there is none
  function automatic int pick_free(input int file);
    int start;
    start = urange(0, file_size[file] - 1);
    for (int n = 0; n < file_size[file]; n++) begin
      int p;
      p = (start + n) % file_size[file];
      if (free_r[file][p]) return p;
    end
    return -1;
  endfunction

  task automatic release_reg(input int file, input int preg);
    if (file < 0 || is_const(file, preg)) return;
    if (free_r[file][preg])
      fail($sformatf("random phase frees file %0d register %0d twice", file, preg));
    free_r[file][preg] = 1'b1;
  endtask

  // Build a rename group for RN2 from the model's speculative map
  task automatic build_group(input int const_pct, input int move_pct);
    map_t rename;
    int   ckpts;
    int   bound;
    rename = spec_m;
    ckpts  = 0;
    bound  = young_m;
    repeat (urange(
        1, DEC_WIDTH
    )) begin
      op_t op;
      int  pick;
      if (rob_r.size() + rn2_r.size() >= 200) break;
      pick = urange(0, 99);
      op.file = (pick < 45) ? FILE_INT : (pick < 80) ? FILE_FP : -1;
      op.lreg = (op.file == FILE_INT) ? urange(1, LREGS - 1) : urange(0, LREGS - 1);
      op.ckpt_valid = (urange(0, 99) < 12) && (ckpts < MAX_CKPT_PER_GROUP) &&
          (ring_used() + ckpts < SLOTS);
      op.elim = (op.file >= 0) && !op.ckpt_valid && (urange(0, 99) < const_pct);
      op.move = 1'b0;
      op.dst = 0;
      op.prev = 0;

      // Copy a register, or its constant, from a source that can be the destination itself
      if (op.file >= 0 && !op.ckpt_valid && !op.elim && urange(0, 99) < move_pct) begin
        int source;
        source = (op.file == FILE_INT) ? urange(1, LREGS - 1) : urange(0, LREGS - 1);
        if (urange(0, 99) < 10) source = op.lreg;
        op.elim = 1'b1;
        op.dst = rename[op.file][source];
        op.move = !is_const(op.file, op.dst);
      end else if (op.elim) begin
        op.dst = const_tag(op.file, urange(0, const_count(op.file) - 1));
      end else if (op.file >= 0) begin
        op.dst = pick_free(op.file);
        if (op.dst < 0) break;
        free_r[op.file][op.dst] = 1'b0;
      end
      if (op.file >= 0) begin
        op.prev = rename[op.file][op.lreg];
        rename[op.file][op.lreg] = op.dst;
      end
      op.ckpt = 0;
      if (op.ckpt_valid) begin
        op.ckpt = slot_after(bound);
        bound   = op.ckpt;
        ckpts++;
      end
      op.seq = next_seq++;
      rn2_r.push_back(op);
    end
  endtask

  // Pick a written register: one in flight, one the speculative map names, or any
  function automatic int pick_written(input int file);
    int pick;
    pick = urange(0, 99);
    if (pick < 40) begin
      int index;
      index = urange(0, rob_r.size() + rn2_r.size());
      if (index < rob_r.size() && rob_r[index].file == file && !rob_r[index].elim) begin
        return rob_r[index].dst;
      end
      index -= rob_r.size();
      if (index >= 0 && index < rn2_r.size() && rn2_r[index].file == file && !rn2_r[index].elim) begin
        return rn2_r[index].dst;
      end
    end
    if (pick < 70) begin
      int lreg;
      lreg = urange(0, LREGS - 1);
      if (!is_const(file, spec_m[file][lreg])) return spec_m[file][lreg];
    end
    return urange(0, file_size[file] - 1);
  endfunction

  // One cycle of random traffic with restores, retire, commits, closes and writes
  task automatic random_cycle(input int restore_permille, input int const_pct,
                              input int move_pct);
    int plan_restore;
    int plan_slot;
    int plan_retire;
    int limit;
    int ckpts;
    bit plan_fire;
    bit plan_close;

    rat_rcv_committed_rt = CKPT_W'(committed_m);

    // Return the registers whose frees the freelist can offer by now
    while (release_step.size() != 0 && release_step[0] <= step) begin
      release_reg(release_file.pop_front(), release_preg.pop_front());
      void'(release_step.pop_front());
    end

    // Restore
    plan_restore = 0;
    plan_slot = 0;
    if (urange(0, 999) < restore_permille) begin
      if (urange(0, 99) < 75) begin
        plan_restore = 1;
        plan_slot = (committed_m + urange(0, ring_used() - 1)) % SLOTS;
        if (plan_slot == committed_m && region_retired) plan_restore = 2;
      end else begin
        plan_restore = 2;
      end
    end
    rcv_all_restore_rs.valid = (plan_restore != 0);
    rcv_all_restore_rs.retire_map = (plan_restore == 2);
    rcv_all_restore_rs.slot = CKPT_W'(plan_slot);

    // Retire a prefix older than the restored checkpoint, with at most two region ends
    plan_retire = 0;
    ckpts = 0;
    limit = urange(0, RET_WIDTH);
    for (int k = 0; k < limit && k < rob_r.size(); k++) begin
      if (plan_restore == 1 && (plan_slot == committed_m || rob_r[k].seq >= slot_seq[plan_slot]))
        break;
      if (rob_r[k].ckpt_valid && ckpts == MAX_REGION_ENDS) break;
      retire_op(k, file_class(rob_r[k].file), rob_r[k].dst, rob_r[k].lreg, rob_r[k].prev);
      rob_all_retire_rt[k].move = rob_r[k].move;
      if (rob_r[k].ckpt_valid) begin
        rob_all_commit_rt.valid[ckpts] = 1'b1;
        rob_all_commit_rt.slot[ckpts]  = CKPT_W'(rob_r[k].ckpt);
        ckpts++;
      end
      plan_retire++;
    end

    // Rename group in RN2, held while the arbiter stalls
    if (plan_restore == 0 && rn2_r.size() == 0 && urange(0, 99) < 85) begin
      build_group(const_pct, move_pct);
    end
    foreach (rn2_r[s]) begin
      int bound;
      bound = young_m;
      for (int t = 0; t < s; t++) if (rn2_r[t].ckpt_valid) bound = rn2_r[t].ckpt;
      group_op(s, file_class(rn2_r[s].file), rn2_r[s].lreg, rn2_r[s].dst, rn2_r[s].prev, bound,
               rn2_r[s].ckpt_valid, rn2_r[s].ckpt);
      rat_all_group_rn2[s].elim = rn2_r[s].elim;
      rat_all_group_rn2[s].move = rn2_r[s].move;
    end
    arb_rat_stall_rn2 = (rn2_r.size() != 0) && (urange(0, 99) < 20);
    plan_fire = (rn2_r.size() != 0) && !arb_rat_stall_rn2 && (plan_restore == 0);

    // Close the open region while rename is idle
    plan_close = (plan_restore == 0) && (rn2_r.size() == 0) && (rob_r.size() > plan_retire) &&
        !rob_r[rob_r.size()-1].ckpt_valid && (ring_used() < SLOTS) && (urange(0, 99) < 5);
    rat_live_close_rn2.valid = plan_close;
    rat_live_close_rn2.slot = plan_close ? CKPT_W'(slot_after(young_m)) : CKPT_W'($urandom);

    // Results, and precise mode now and then
    for (int i = 0; i < NUM_INT_BUSES; i++)
      if (urange(0, 99) < 60) write_int(i, pick_written(FILE_INT));
    for (int i = 0; i < NUM_FP_BUSES; i++)
      if (urange(0, 99) < 60) write_fp(i, pick_written(FILE_FP));
    rcv_all_precise_rt = (urange(0, 99) < 10);

    // Move the micro-ops in flight as the design will at the clock edge
    for (int k = 0; k < plan_retire; k++) begin
      op_t op;
      op = rob_r.pop_front();
      region_retired = !op.ckpt_valid;
    end
    if (plan_close) begin
      rob_r[rob_r.size()-1].ckpt_valid = 1'b1;
      rob_r[rob_r.size()-1].ckpt = slot_after(young_m);
      slot_seq[slot_after(young_m)] = rob_r[rob_r.size()-1].seq;
    end
    if (plan_fire) begin
      foreach (rn2_r[s]) begin
        if (rn2_r[s].ckpt_valid) slot_seq[rn2_r[s].ckpt] = rn2_r[s].seq;
        rob_r.push_back(rn2_r[s]);
      end
      rn2_r.delete();
    end
    if (plan_restore != 0) begin
      foreach (rn2_r[s]) if (!rn2_r[s].elim) release_reg(rn2_r[s].file, rn2_r[s].dst);
      rn2_r.delete();
      while (rob_r.size() != 0 &&
             (plan_restore == 2 || rob_r[rob_r.size()-1].seq > slot_seq[plan_slot])) begin
        op_t op;
        op = rob_r.pop_back();
        if (!op.elim) release_reg(op.file, op.dst);
      end
      if (plan_restore == 2) region_retired = 1'b0;
    end
    next_cycle();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_spk_live: seed %0d", seed);
    checks = 0;
    model_checks = 0;
    step = 0;
    model_reset();
    rat_rcv_committed_rt = '0;
    idle();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    compare_state();

    // Reset names the architectural registers only
    write_int(0, 5);
    write_int(1, 40);
    write_int(2, 0);
    write_fp(0, 31);
    write_fp(1, 32);
    expect_keep(6'b000101, 4'b0001, "reset map kept, unnamed registers filtered");
    for (int p = 0; p < MAX_PREGS; p++) begin
      if (live_fl_int_retire_map_rt[p] !== (p < 32) || live_fl_fp_retire_map_rt[p] !== (p < 32)) begin
        fail($sformatf("retirement map bit %0d after reset", p));
      end
    end
    next_cycle();

    // x5 moves to p40, which the speculative map then names
    group_op(0, RC_INT, 5, 40, 5, 0, 1'b0, 0);
    write_int(3, 5);
    expect_keep(6'b001000, 4'b0000, "write to the old x5 in the cycle x5 is renamed is kept");
    next_cycle();
    write_int(0, 40);
    write_int(1, 5);
    expect_keep(6'b000011, 4'b0000, "new x5 kept, old x5 still named by the committed slot");
    next_cycle();

    // Rename and retire x13, so the committed slot alone names p13, then fire a group
    // without a checkpoint while the free of p13 is pending. The committed column
    // drops p13 only when the free is applied.
    group_op(0, RC_INT, 13, 46, 13, 0, 1'b0, 0);
    next_cycle();
    retire_op(0, RC_INT, 46, 13, 13);
    next_cycle();
    group_op(0, RC_INT, 14, 47, 14, 0, 1'b0, 0);
    write_int(0, 13);
    write_int(1, 46);
    expect_keep(6'b000011, 4'b0000, "register named only by the committed slot kept until freed");
    next_cycle();
    write_int(0, 13);
    write_int(1, 46);
    expect_keep(6'b000010, 4'b0000, "applied free leaves the committed column");
    next_cycle();

    // Branch with a checkpoint in slot 0 and a rewrite of x5 in slot 1 of one group
    group_op(0, RC_NONE, 0, 0, 0, 0, 1'b1, 1);
    group_op(1, RC_INT, 5, 41, 40, 1, 1'b0, 0);
    write_int(2, 40);
    expect_keep(6'b000100, 4'b0000, "write to a register copied by a checkpoint taken this cycle");
    next_cycle();
    write_int(2, 40);
    write_int(4, 41);
    expect_keep(6'b010100, 4'b0000, "register named only by the new checkpoint stays kept");
    next_cycle();

    // Rewrite x5 again with no checkpoint, so p41 ends up named by nothing
    group_op(0, RC_INT, 5, 42, 41, 1, 1'b0, 0);
    write_int(5, 41);
    expect_keep(6'b100000, 4'b0000, "write in the renaming cycle uses the start-of-cycle masks");
    next_cycle();
    write_int(5, 41);
    write_int(0, 42);
    expect_keep(6'b000001, 4'b0000, "register named by no column is filtered");
    next_cycle();

    // Precise mode keeps every write
    rcv_all_precise_rt = 1'b1;
    write_int(5, 41);
    write_fp(3, 100);
    expect_keep(6'b100000, 4'b1000, "precise mode filters nothing");
    next_cycle();

    // Restore slot 1: x5 is p40 again and p42 is named by nothing
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.slot  = CKPT_W'(1);
    group_op(0, RC_INT, 5, 43, 40, 1, 1'b0, 0);
    write_int(1, 42);
    expect_keep(6'b000010, 4'b0000, "restore cycle filters on the start-of-cycle masks");
    next_cycle();
    write_int(1, 42);
    write_int(2, 40);
    write_int(3, 43);
    expect_keep(6'b000100, 4'b0000, "restore brings back slot 1 and drops the group it cancelled");
    next_cycle();

    // A checkpoint taken in slot 2 while rename is idle copies the speculative map,
    // and the next group is bound to it
    rat_live_close_rn2 = '{valid: 1'b1, slot: CKPT_W'(2)};
    next_cycle();
    group_op(0, RC_INT, 5, 44, 40, 2, 1'b0, 0);
    write_int(0, 44);
    expect_keep(6'b000000, 4'b0000, "register allocated this cycle is not named yet");
    next_cycle();
    group_op(0, RC_INT, 5, 45, 44, 2, 1'b0, 0);
    next_cycle();
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.slot  = CKPT_W'(2);
    next_cycle();
    write_int(0, 44);
    write_int(1, 40);
    write_int(2, 45);
    expect_keep(6'b000010, 4'b0000, "restore of the idle checkpoint in slot 2 brings back p40");
    next_cycle();

    // Retire the x5 rewrites, commit slot 1, then restore the retirement map
    retire_op(0, RC_INT, 40, 5, 5);
    rob_all_retire_rt[1].valid = 1'b1;
    rob_all_commit_rt.valid[0] = 1'b1;
    rob_all_commit_rt.slot[0]  = CKPT_W'(1);
    next_cycle();
    rat_rcv_committed_rt = CKPT_W'(1);
    write_int(0, 5);
    expect_keep(6'b000001, 4'b0000, "old x5 stays kept while its free is pending");
    if (live_fl_int_retire_map_rt[5] !== 1'b1 || live_fl_int_retire_map_rt[40] !== 1'b1) begin
      fail("retirement map drops the old x5 before its free is applied");
    end
    next_cycle();
    write_int(0, 5);
    expect_keep(6'b000000, 4'b0000, "old x5 freed by retire and commit is filtered");
    if (live_fl_int_retire_map_rt[5] !== 1'b0 || live_fl_int_retire_map_rt[40] !== 1'b1) begin
      fail("retirement map does not follow the retire of x5");
    end
    next_cycle();
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.retire_map = 1'b1;
    next_cycle();
    write_int(0, 40);
    write_int(1, 45);
    write_int(2, 44);
    expect_keep(6'b000001, 4'b0000, "retirement-map restore names the retired x5 only");
    next_cycle();

    // Restore the committed slot after the retirement-map restore
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.slot  = CKPT_W'(1);
    next_cycle();
    write_int(0, 40);
    write_int(1, 45);
    expect_keep(6'b000001, 4'b0000, "committed slot matches the retirement map");
    next_cycle();

    // Rename x6 and take a checkpoint in slot 2, rename x6 again, then squash slot 2.
    // The old column of slot 2 must not keep p50 named.
    group_op(0, RC_INT, 6, 50, 6, 1, 1'b0, 0);
    group_op(1, RC_NONE, 0, 0, 0, 1, 1'b1, 2);
    next_cycle();
    group_op(0, RC_INT, 6, 51, 50, 2, 1'b0, 0);
    next_cycle();
    write_int(0, 50);
    expect_keep(6'b000001, 4'b0000, "register named only by checkpoint slot 2 is kept");
    next_cycle();
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.slot  = CKPT_W'(1);
    next_cycle();
    write_int(0, 50);
    write_int(1, 51);
    write_int(2, 6);
    expect_keep(6'b000100, 4'b0000, "column of a squashed checkpoint names nothing");
    next_cycle();

    // One group takes checkpoints in slots 2, 3 and 4 at positions 0, 2 and 4, and renames
    // between and after them, so each column differs. p64 is named by the third column alone.
    group_op(0, RC_INT, 7, 60, 7, 1, 1'b1, 2);
    group_op(1, RC_INT, 8, 61, 8, 2, 1'b0, 0);
    group_op(2, RC_INT, 9, 62, 9, 2, 1'b1, 3);
    group_op(3, RC_INT, 7, 63, 60, 3, 1'b0, 0);
    group_op(4, RC_INT, 10, 64, 10, 3, 1'b1, 4);
    group_op(5, RC_INT, 10, 65, 64, 4, 1'b0, 0);
    write_int(0, 64);
    write_int(1, 60);
    write_int(2, 7);
    expect_keep(6'b000100, 4'b0000,
                "write to a register of the third column taken this cycle is filtered");
    next_cycle();
    write_int(0, 64);
    write_int(1, 60);
    write_int(2, 63);
    write_int(3, 66);
    write_int(4, 65);
    expect_keep(6'b010111, 4'b0000, "three columns written in one cycle keep their registers");
    next_cycle();

    // Restore each of the three checkpoints, youngest first
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.slot  = CKPT_W'(4);
    next_cycle();
    write_int(0, 64);
    write_int(1, 65);
    write_int(2, 63);
    write_int(3, 60);
    expect_keep(6'b001101, 4'b0000, "third column holds the map after its own micro-op");
    next_cycle();
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.slot  = CKPT_W'(3);
    next_cycle();
    write_int(0, 64);
    write_int(1, 63);
    write_int(2, 62);
    write_int(3, 60);
    write_int(4, 61);
    expect_keep(6'b011100, 4'b0000, "second column holds the map after its own micro-op");
    next_cycle();
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.slot  = CKPT_W'(2);
    next_cycle();
    write_int(0, 62);
    write_int(1, 61);
    write_int(2, 60);
    write_int(3, 64);
    expect_keep(6'b000100, 4'b0000, "first column holds the map after its own micro-op");
    next_cycle();

    // x11 goes to p70 and then to constant 0, and f3 to the NaN-boxed single +0.0, in one
    // group. p70 is then named by nothing.
    group_op(0, RC_INT, 11, 70, 11, 2, 1'b0, 0);
    group_const(1, RC_INT, 11, 0, 70, 2);
    group_const(2, RC_FP, 3, 1, 3, 2);
    write_int(0, 70);
    write_int(1, 11);
    next_cycle();
    write_int(0, 70);
    write_int(1, 11);
    write_fp(0, 3);
    require_named(FILE_INT, 70, 1'b0, "x11 renamed over p70 to a constant");
    require_named(FILE_FP, 3, 1'b1, "f3 renamed to a constant");
    $display("step %0d: constant destinations in a group set no row", step);
    next_cycle();

    // A checkpoint in slot 3 inside a group copies f4 as constant +0.0, and a younger slot
    // renames f4 from the constant to p80. x12 becomes constant -1 after the checkpoint.
    group_const(0, RC_FP, 4, 0, 4, 2);
    group_op(1, RC_NONE, 0, 0, 0, 2, 1'b1, 3);
    group_op(2, RC_FP, 4, 80, const_tag(FILE_FP, 0), 3, 1'b0, 0);
    group_const(3, RC_INT, 12, 2, 12, 3);
    write_fp(1, 80);
    next_cycle();
    write_fp(1, 80);
    write_fp(2, 4);
    write_int(2, 12);
    require_named(FILE_FP, 80, 1'b1, "f4 renamed from a constant to p80");
    next_cycle();
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.slot  = CKPT_W'(3);
    next_cycle();
    write_fp(1, 80);
    write_fp(2, 4);
    require_named(FILE_FP, 80, 1'b0, "restore of a checkpoint that holds a constant");
    $display("step %0d: checkpoint column of a map with constants", step);
    next_cycle();

    // Retire x11 to p70 and then to constant 0, and f3 to its constant. The committed
    // slot still names p11 and f3's p3.
    retire_op(0, RC_INT, 70, 11, 11);
    retire_op(1, RC_INT, const_tag(FILE_INT, 0), 11, 70);
    retire_op(2, RC_FP, const_tag(FILE_FP, 1), 3, 3);
    write_int(0, 11);
    next_cycle();
    write_int(0, 11);
    write_int(1, 70);
    write_fp(0, 3);
    require_named(FILE_INT, 11, 1'b1, "committed slot names p11 after x11 retired to a constant");
    next_cycle();

    // Restore the retirement map while f4's constant retires in the same cycle
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.retire_map = 1'b1;
    retire_op(0, RC_FP, const_tag(FILE_FP, 0), 4, 4);
    next_cycle();
    write_int(0, 11);
    write_int(1, 70);
    write_fp(0, 3);
    write_fp(1, 4);
    require_named(FILE_FP, 4, 1'b0, "retirement-map restore over constants");
    $display("step %0d: retirement-map restore with constants in the map", step);
    next_cycle();

    // Rename x11 from constant 0 to p71 and retire it, a constant previous mapping
    group_op(0, RC_INT, 11, 71, const_tag(FILE_INT, 0), 1, 1'b0, 0);
    next_cycle();
    retire_op(0, RC_INT, 71, 11, const_tag(FILE_INT, 0));
    write_int(0, 71);
    next_cycle();
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.retire_map = 1'b1;
    next_cycle();
    write_int(0, 71);
    require_named(FILE_INT, 71, 1'b1, "retire over a constant previous mapping");
    $display("step %0d: constant previous mapping retired", step);
    next_cycle();
    $display("%0d directed filter checks, %0d model checks at step %0d", checks, model_checks,
             step);

    // Shared registers and their frees
    for (int kind = 0; kind < 3; kind++) directed_move(kind);
    directed_move_same_group();
    $display("%0d directed filter checks after the move cases", checks);

    // Random traffic against the model, in phases with few and with many constants
    random_start();
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      case ((n / 2000) % 3)
        0: random_cycle(20, 20, 15);
        1: random_cycle(20, 60, 5);
        default: random_cycle(5, 5, 40);
      endcase
      if ((n + 1) % 5000 == 0) begin
        $display(
            "random cycle %0d: %0d model checks, %0d kept, %0d filtered, %0d restores, %0d constant destinations and %0d moves fired",
            n + 1, model_checks, stat_kept, stat_filtered, stat_restores, stat_const_fired,
            stat_moves_fired);
      end
    end

    // A run that saw too few of these did not test much
    $display(
        "constants: %0d destinations and %0d previous mappings fired, %0d and %0d retired, %0d checkpoints and %0d retirement-map restores over maps with constants",
        stat_const_fired, stat_const_prev_fired, stat_const_retired, stat_const_prev_retired,
        stat_const_ckpts, stat_retire_map_consts);
    if (stat_const_fired < 1000 || stat_const_prev_fired < 500 || stat_const_retired < 1000 ||
        stat_const_prev_retired < 500 || stat_const_ckpts < 500 || stat_retire_map_consts < 20 ||
        stat_filtered < 1000 || stat_restores < 100) begin
      fail("too few constants, restores or filtered writes in the random phase");
    end
    $display(
        "moves: %0d fired, %0d retired, %0d overwrites of a shared register kept, %0d shared registers freed",
        stat_moves_fired, stat_moves_retired, stat_shared_kept, stat_shared_freed);
    $display(
        "pending frees met %0d retirement-map restores, %0d checkpoint restores and %0d checkpoint copies",
        stat_free_retire_restore, stat_free_ckpt_restore, stat_free_copy);
    if (stat_moves_fired < 1000 || stat_moves_retired < 500 || stat_shared_kept < 200 ||
        stat_shared_freed < 100 || stat_free_retire_restore < 5 || stat_free_ckpt_restore < 5 ||
        stat_free_copy < 20) begin
      fail("too few moves, shared frees or pending frees meeting a restore or a copy");
    end
    $display("%0d filter checks, %0d model checks", checks, model_checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
