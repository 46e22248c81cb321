// Reorder buffer unit testbench

module tb_spk_rob;
  import spk_pkg::*;
  import spk_rob_model_pkg::*;

  localparam cfg_t CFG = CFG_SERVER;
  localparam int ENTRIES = CFG.rob_entries;
  localparam int SLOTS = CFG.ckpt_slots;
  localparam int NUM_RESULTS = NUM_INT_BUSES + NUM_FP_BUSES;
  localparam int STUCK_LIMIT = 48;
  localparam int RANDOM_CYCLES = 24000;
  localparam int STREAM_CYCLES = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  ren_uop_t [DEC_WIDTH-1:0] rat_all_group_rn2;
  logic arb_rat_stall_rn2;
  rob_id_t [DEC_WIDTH-1:0] rob_arb_id_rn2;
  logic [ROB_W:0] rob_rat_free_rn1;
  close_t rat_rob_close_rn2;
  logic rob_rat_close_req_rt;
  result_t [NUM_INT_BUSES-1:0] byp_all_int_wb;
  result_t [NUM_FP_BUSES-1:0] byp_all_fp_wb;
  report_t [NUM_REPORTS-1:0] exe_rob_report_ex;
  rob_id_t rob_all_head_rt;
  retire_t [RET_WIDTH-1:0] rob_all_retire_rt;
  ckpt_commit_t rob_all_commit_rt;
  commit_t rob_dsp_commit_rt;
  logic rob_lsu_commit_valid_rt;
  logic rob_iq_drained_rt;
  commit_t rob_lsu_commit_rt;
  logic lsu_rob_commit_ready_rt;
  rob_id_t [NUM_BRANCH_PORTS:0] rcv_rob_lookup_rs;
  logic [NUM_BRANCH_PORTS:0][CKPT_W-1:0] rob_rcv_slot_rs;
  logic [NUM_BRANCH_PORTS-1:0] rob_rcv_bound_rs;
  rob_id_t [MAX_SLOTS-1:0] rob_rcv_slot_rob_rs;
  rob_exc_t rob_rcv_exc_rt;
  logic rob_rcv_serial_rt;
  logic [CKPT_W-1:0] rob_rcv_serial_slot_rt;
  rob_id_t rob_rcv_serial_rob_rt;
  logic rob_rcv_region_busy_rt;
  logic [FTAG_W-1:0] rob_rcv_head_ftag_rt;
  logic rob_rcv_empty_rt;
  logic rcv_all_precise_rt;
  violation_t rcv_rob_mark_rs;
  restore_t rcv_all_restore_rs;

  spk_rob #(
      .CFG(CFG)
  ) u_rob (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rat_all_group_rn2      (rat_all_group_rn2),
      .arb_rat_stall_rn2      (arb_rat_stall_rn2),
      .rob_arb_id_rn2         (rob_arb_id_rn2),
      .rob_rat_free_rn1       (rob_rat_free_rn1),
      .rat_rob_close_rn2      (rat_rob_close_rn2),
      .rob_rat_close_req_rt   (rob_rat_close_req_rt),
      .rob_iq_drained_rt      (rob_iq_drained_rt),
      .byp_all_int_wb         (byp_all_int_wb),
      .byp_all_fp_wb          (byp_all_fp_wb),
      .exe_rob_report_ex      (exe_rob_report_ex),
      .rob_all_head_rt        (rob_all_head_rt),
      .rob_all_retire_rt      (rob_all_retire_rt),
      .rob_all_commit_rt      (rob_all_commit_rt),
      .rob_dsp_commit_rt      (rob_dsp_commit_rt),
      .rob_lsu_commit_valid_rt(rob_lsu_commit_valid_rt),
      .rob_lsu_commit_rt      (rob_lsu_commit_rt),
      .lsu_rob_commit_ready_rt(lsu_rob_commit_ready_rt),
      .rcv_rob_lookup_rs      (rcv_rob_lookup_rs),
      .rob_rcv_slot_rs        (rob_rcv_slot_rs),
      .rob_rcv_bound_rs       (rob_rcv_bound_rs),
      .rob_rcv_slot_rob_rs    (rob_rcv_slot_rob_rs),
      .rob_rcv_exc_rt         (rob_rcv_exc_rt),
      .rob_rcv_serial_rt      (rob_rcv_serial_rt),
      .rob_rcv_serial_slot_rt (rob_rcv_serial_slot_rt),
      .rob_rcv_serial_rob_rt  (rob_rcv_serial_rob_rt),
      .rob_rcv_region_busy_rt (rob_rcv_region_busy_rt),
      .rob_rcv_head_ftag_rt   (rob_rcv_head_ftag_rt),
      .rob_rcv_empty_rt       (rob_rcv_empty_rt),
      .rcv_all_precise_rt     (rcv_all_precise_rt),
      .rcv_rob_mark_rs        (rcv_rob_mark_rs),
      .rcv_all_restore_rs     (rcv_all_restore_rs)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------

  rob_model model;
  int cycle;
  int errors;

  // Stimulus knobs
  int complete_pct;
  int ready_pct;
  int stall_pct;
  int restore_permille;
  int exc_pct;
  int sys_pct;
  int branch_pct;
  int elim_pct;
  bit stream_mode;

  // Group in RN2
  ren_uop_t [DEC_WIDTH-1:0] rn2_group;
  bit rn2_valid;

  // Checkpoint slots in program order, oldest first, after the committed one
  int committed_slot;
  int live_slots[$];
  int next_slot;
  bit last_marked;
  int open_length;
  logic [FTAG_W-1:0] ftag_count;

  // Recovery actions the testbench takes in place of spk_recover
  int restore_due;
  bit restore_pending;
  bit restore_from_pending;
  bit precise_after;
  bit precise_level;
  int precise_timer;
  bit alloc_enable;
  bit ready_on_close;

  // Registered outputs are compared with the model as it stood a cycle earlier
  int exc_expect_prev;
  rob_exc_t exc_expect_value;
  bit close_wanted_prev;
  int exc_stuck;
  int close_stuck;
  int retire_stuck;
  commit_t commit_expect[$];

  // Directed stimulus and checks
  bit manual_recovery;
  restore_t manual_restore;
  violation_t manual_mark;
  bit lookup_youngest;
  int mark_pct;
  int count_marks;
  int count_replay_offers;
  int count_outside_marks;
  int count_outside_offers;
  rob_id_t directed_exc_id;
  bit directed_exc_armed;
  bit directed_exc_seen;

  // Coverage counters
  int count_retired;
  int count_retire_cycles;
  int count_two_ends;
  int count_exc_reports;
  int count_exc_at_head;
  int count_restores;
  int count_serial;
  int count_closes;
  int count_closed_lookups;
  int count_port_stalls;
  int count_precise_retired;
  int count_full;
  int count_elim_retired;
  int count_move_retired;
  int count_elim_const_prev;

  function automatic void fail(string reason);
    errors++;
    $display("[%0t] cycle %0d ERROR: %s", $time, cycle, reason);
    if (errors > 10) begin
      $display("TEST FAILED: %s", reason);
      $fatal(1, "spk_rob unit test failed");
    end
  endfunction

  function automatic int rand_pct();
    return int'($urandom_range(99, 0));
  endfunction

  // ---------------------------------------------------------------------------
  // Checkpoint slots
  // ---------------------------------------------------------------------------

  function automatic bit slot_free();
    return live_slots.size() < SLOTS - 1;
  endfunction

  function automatic int take_slot();
    int slot;
    slot = next_slot;
    live_slots.push_back(slot);
    next_slot = (next_slot + 1 == SLOTS) ? 0 : next_slot + 1;
    return slot;
  endfunction

  // Rebuild the slot queue and region state from what survived a restore
  function automatic void rebuild_slots();
    int last;
    live_slots.delete();
    open_length = 0;
    last_marked = 1'b1;
    for (int i = 0; i < model.size(); i++) begin
      if (model.rob[i].uop.ckpt_valid) begin
        live_slots.push_back(int'(model.rob[i].uop.ckpt));
        open_length = 0;
        last_marked = 1'b1;
      end else begin
        open_length++;
        last_marked = 1'b0;
      end
    end
    last = (live_slots.size() != 0) ? live_slots[$] : committed_slot;
    next_slot = (last + 1 == SLOTS) ? 0 : last + 1;
  endfunction

  function automatic int current_bound();
    return (live_slots.size() != 0) ? live_slots[$] : committed_slot;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function automatic uclass_e pick_class();
    int roll;
    roll = rand_pct();
    if (roll < sys_pct) return UC_SYS;
    if (roll < sys_pct + branch_pct) return ($urandom_range(3, 0) == 0) ? UC_JALR : UC_BRANCH;
    roll = rand_pct();
    if (roll < 35) return UC_ALU;
    if (roll < 52) return UC_LOAD;
    if (roll < 64) return UC_STORE;
    if (roll < 76) return UC_FPU;
    if (roll < 82) return UC_MUL;
    if (roll < 85) return UC_DIV;
    if (roll < 88) return UC_FDIV;
    if (roll < 92) return UC_F2I;
    if (roll < 96) return UC_JAL;
    return UC_NOP;
  endfunction

  // Rename a micro-op to a constant of its destination's file, as a constant mark does
  // Its previous mapping can be a constant too, when the map already named one.
  // One in three becomes an eliminated move instead, which keeps its register destination.
  function automatic ren_uop_t eliminate(ren_uop_t uop);
    int consts;
    consts = (uop.dst.rclass == RC_FP) ? NUM_FP_CONSTS : NUM_INT_CONSTS;
    uop.elim = 1'b1;
    if (rand_pct() < 33) begin
      uop.move = 1'b1;
      uop.move_ready = rand_pct() < 50;
      uop.dst.idx = PREG_W'($urandom_range(
          ((uop.dst.rclass == RC_FP) ? CFG.fp_pregs : CFG.int_pregs) - 1, 0));
      return uop;
    end
    uop.dst.idx = const_preg(CFG, uop.dst.rclass, CONST_IDX_W'($urandom_range(consts - 1, 0)));
    if (rand_pct() < 30) begin
      uop.prev = const_preg(CFG, uop.dst.rclass, CONST_IDX_W'($urandom_range(consts - 1, 0)));
    end
    return uop;
  endfunction

  // Build the next RN2 group the way rename would, at most room micro-ops
  function automatic void make_group(int room);
    int count;
    int marks;
    rn2_group = '0;
    count = (stream_mode || rand_pct() < 70) ? DEC_WIDTH : int'($urandom_range(DEC_WIDTH, 1));
    if (count > room) count = room;
    marks = 0;
    for (int s = 0; s < count; s++) begin
      ren_uop_t uop;
      bit mark;
      uop = '0;
      uop.valid = 1'b1;
      uop.uclass = pick_class();
      uop.dst.rclass = ($urandom_range(1, 0) != 0) ? RC_INT : RC_FP;
      uop.dst.idx = PREG_W'($urandom);
      uop.dst_lreg = LREG_W'($urandom);
      uop.prev = PREG_W'($urandom);
      ftag_count = ftag_count + 1'b1;
      uop.ftag = ftag_count;
      if (!stream_mode && rand_pct() * 10 < exc_pct) begin
        uop.exc_valid = 1'b1;
        uop.exc_cause = CAUSE_W'($urandom);
      end

      // A serializing micro-op must start its own region
      if (uop.uclass == UC_SYS && !last_marked) begin
        if (s > 0 && marks < MAX_CKPT_PER_GROUP && slot_free()) begin
          rn2_group[s-1].ckpt_valid = 1'b1;
          rn2_group[s-1].ckpt = CKPT_W'(take_slot());
          marks++;
          open_length = 0;
        end else begin
          uop.uclass = UC_ALU;
        end
      end

      if (!stream_mode && !uop.exc_valid && uop.uclass inside {UC_ALU, UC_FPU} &&
          rand_pct() < elim_pct) begin
        uop = eliminate(uop);
      end

      mark = class_takes_ckpt(uop.uclass) || (open_length + 1 >= CFG.region_max) ||
          (!stream_mode && rand_pct() < 2);
      if (mark && (marks == MAX_CKPT_PER_GROUP || !slot_free())) begin
        count = s;
        break;
      end
      uop.bound = CKPT_W'(current_bound());
      if (mark) begin
        uop.ckpt_valid = 1'b1;
        uop.ckpt = CKPT_W'(take_slot());
        marks++;
        open_length = 0;
      end else begin
        open_length++;
      end
      last_marked  = mark;
      rn2_group[s] = uop;
    end
    rn2_valid = (count != 0);
  endfunction

  // Plan how an allocated micro-op completes
  function automatic entry_t new_entry(ren_uop_t uop, rob_id_t id);
    entry_t entry;
    entry.id = id;
    entry.uop = uop;
    entry.own_ckpt = uop.ckpt_valid;
    entry.cause = uop.exc_cause;
    entry.replay = 1'b0;
    entry.fflags = '0;
    entry.by_report = (uop.uclass == UC_STORE);
    entry.plan_exc = 1'b0;
    entry.plan_cause = '0;
    entry.exc_with_complete = 1'b0;
    entry.never_done = 1'b0;
    entry.earliest = cycle + 1 +
        ((stream_mode || rand_pct() < 50) ? 0 : int'($urandom_range(40, 0)));
    entry.exc_sent = 1'b0;
    entry.exc_cycle = NEVER;
    entry.done_sent = 1'b0;
    entry.done_visible = NEVER;
    entry.exc_visible = NEVER;
    if (class_no_exec(uop.uclass) || uop.exc_valid || uop.elim) begin
      entry.done_visible = cycle + 1;
      entry.done_sent = 1'b1;
      entry.exc_sent = 1'b1;
      if (uop.exc_valid) entry.exc_visible = cycle + 1;
    end else if (!stream_mode && rand_pct() * 10 < exc_pct) begin
      entry.plan_exc = 1'b1;
      entry.plan_cause = CAUSE_W'($urandom);
      entry.exc_with_complete = ($urandom_range(1, 0) != 0);
      entry.never_done = !entry.exc_with_complete && ($urandom_range(3, 0) == 0);
    end
    return entry;
  endfunction

  // Drive results and reports for a random set of waiting micro-ops
  task automatic drive_completions();
    int result_order[NUM_RESULTS];
    int report_order[NUM_REPORTS];
    int results_used;
    int reports_used;
    result_t [NUM_RESULTS-1:0] results;
    int start;
    results = '0;
    exe_rob_report_ex = '0;
    for (int i = 0; i < NUM_RESULTS; i++) result_order[i] = i;
    for (int j = 0; j < NUM_REPORTS; j++) report_order[j] = j;
    result_order.shuffle();
    report_order.shuffle();
    results_used = 0;
    reports_used = 0;
    start = (model.size() != 0) ? int'($urandom_range(model.size() - 1, 0)) : 0;
    if (stream_mode) start = 0;
    for (int n = 0; n < model.size(); n++) begin
      int pos;
      pos = (start + n) % model.size();
      if (model.rob[pos].earliest > cycle || rand_pct() >= complete_pct) continue;

      // Exception report first, completion no earlier than the next cycle
      if (model.rob[pos].plan_exc && !model.rob[pos].exc_sent) begin
        if (reports_used == NUM_REPORTS) continue;
        exe_rob_report_ex[report_order[reports_used]] = '{
            valid: 1'b1,
            rob: model.rob[pos].id,
            complete: model.rob[pos].exc_with_complete,
            exc_valid: 1'b1,
            exc_cause: model.rob[pos].plan_cause
        };
        reports_used++;

        // A second fault for the same micro-op on another port must not replace the first
        if (reports_used < NUM_REPORTS && rand_pct() < 25) begin
          exe_rob_report_ex[report_order[reports_used]] = '{
              valid: 1'b1,
              rob: model.rob[pos].id,
              complete: 1'b0,
              exc_valid: 1'b1,
              exc_cause: model.rob[pos].plan_cause ^ CAUSE_W'($urandom_range(63, 1))
          };
          reports_used++;
        end
        model.rob[pos].exc_sent  = 1'b1;
        model.rob[pos].exc_cycle = cycle;
        if (model.rob[pos].exc_with_complete) model.rob[pos].done_sent = 1'b1;
        continue;
      end

      // A later fault before completion keeps the first cause
      if (model.rob[pos].exc_sent && model.rob[pos].plan_exc && !model.rob[pos].done_sent &&
          model.rob[pos].exc_cycle < cycle && reports_used < NUM_REPORTS && rand_pct() < 20) begin
        exe_rob_report_ex[report_order[reports_used]] = '{
            valid: 1'b1,
            rob: model.rob[pos].id,
            complete: 1'b0,
            exc_valid: 1'b1,
            exc_cause: CAUSE_W'($urandom)
        };
        reports_used++;
        continue;
      end
      if (model.rob[pos].done_sent || model.rob[pos].never_done) continue;
      if (model.rob[pos].plan_exc && model.rob[pos].exc_cycle >= cycle) continue;

      if (model.rob[pos].by_report) begin
        if (reports_used == NUM_REPORTS) continue;
        exe_rob_report_ex[report_order[reports_used]] = '{
            valid: 1'b1,
            rob: model.rob[pos].id,
            complete: 1'b1,
            exc_valid: 1'b0,
            exc_cause: CAUSE_W'($urandom)
        };
        reports_used++;
      end else begin
        if (results_used == NUM_RESULTS) continue;
        results[result_order[results_used]] = '{
            valid: 1'b1,
            rob: model.rob[pos].id,
            dst: model.rob[pos].uop.dst,
            value: {$urandom, $urandom},
            fflags: FFLAGS_W'($urandom)
        };
        results_used++;
      end
      model.rob[pos].done_sent = 1'b1;
    end
    byp_all_int_wb = results[NUM_INT_BUSES-1:0];
    byp_all_fp_wb  = results[NUM_RESULTS-1:NUM_INT_BUSES];
  endtask

  // Record what the driven results and reports make visible to the DUT
  function automatic void note_completions();
    result_t [NUM_RESULTS-1:0] results;
    results = {byp_all_fp_wb, byp_all_int_wb};

    for (int i = 0; i < NUM_RESULTS; i++) begin
      int pos;
      if (!results[i].valid) continue;
      pos = model.find(results[i].rob);
      if (pos < 0) continue;
      model.rob[pos].done_visible = cycle + 1;
      model.rob[pos].fflags |= results[i].fflags;
    end
    for (int j = 0; j < NUM_REPORTS; j++) begin
      int pos;
      if (!exe_rob_report_ex[j].valid) continue;
      pos = model.find(exe_rob_report_ex[j].rob);
      if (pos < 0) continue;
      if (exe_rob_report_ex[j].complete) model.rob[pos].done_visible = cycle + 2;
      if (exe_rob_report_ex[j].exc_valid && model.rob[pos].exc_visible == NEVER) begin
        model.rob[pos].exc_visible = cycle + 2;
        model.rob[pos].cause = exe_rob_report_ex[j].exc_cause;
      end
    end
  endfunction

  // Pick a restore point that no retire can have passed
  function automatic void drive_restore();
    int first;
    int pick;
    int marks [$];
    rcv_all_restore_rs   = '0;
    restore_from_pending = 1'b0;
    if (manual_recovery) begin
      rcv_all_restore_rs = manual_restore;
      manual_restore = '0;
      return;
    end
    if (restore_pending && cycle >= restore_due) begin
      rcv_all_restore_rs.valid = 1'b1;
      rcv_all_restore_rs.kind = RK_EXCEPTION;
      rcv_all_restore_rs.flush_rob = model.head_id;
      restore_pending = 1'b0;
      restore_from_pending = 1'b1;
      return;
    end
    if (restore_pending || model.size() == 0 || $urandom_range(999, 0) >= restore_permille) return;
    first = model.first_not_ok(cycle);
    if (first >= model.size()) return;
    rcv_all_restore_rs.valid = 1'b1;
    case ($urandom_range(
        5, 0
    ))
      0: begin
        rcv_all_restore_rs.kind = RK_INTERRUPT;
        rcv_all_restore_rs.flush_rob = model.head_id;
      end
      1, 2: begin
        rcv_all_restore_rs.kind = RK_REPLAY;
        pick = int'($urandom_range(model.size() - 1, first));
        rcv_all_restore_rs.flush_rob = rob_add(model.rob[pick].id, 1, ENTRIES);
      end
      default: begin
        for (int i = first; i < model.size(); i++) begin
          if (model.rob[i].uop.ckpt_valid) marks.push_back(i);
        end
        if (marks.size() == 0) begin
          rcv_all_restore_rs = '0;
          return;
        end
        rcv_all_restore_rs.kind = RK_MISPREDICT;
        pick = marks[$urandom_range(marks.size()-1, 0)];
        rcv_all_restore_rs.flush_rob = rob_add(model.rob[pick].id, 1, ENTRIES);
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of one cycle, made mid-cycle before the model moves on
  // ---------------------------------------------------------------------------

  task automatic check_cycle();
    int count;
    int ends;
    bit serial_seen;
    commit_t record;
    bit port_busy;
    bit restore_now;
    bit close_now;
    int exc_now;

    restore_now = rcv_all_restore_rs.valid;
    close_now   = rat_rob_close_rn2.valid && !restore_now;
    port_busy   = commit_expect.size() >= 2;
    if (rob_iq_drained_rt != (commit_expect.size() == 0)) fail("drained flag wrong");

    // Pointers, room and identifiers
    if (rob_all_head_rt != model.head_id)
      fail($sformatf("head %0h, expected %0h", rob_all_head_rt, model.head_id));
    if (rob_rcv_empty_rt != (model.size() == 0)) fail("empty flag wrong");
    begin
      int group_count;
      group_count = 0;
      for (int s = 0; s < DEC_WIDTH; s++) if (rn2_valid && rn2_group[s].valid) group_count++;
      if (int'(rob_rat_free_rn1) != ENTRIES - model.size() - group_count)
        fail($sformatf(
             "free %0d, expected %0d", rob_rat_free_rn1, ENTRIES - model.size() - group_count));
      for (int s = 0; s < DEC_WIDTH; s++) begin
        if (rn2_valid && rn2_group[s].valid && rob_arb_id_rn2[s] != rob_add(
                model.tail_id, s, ENTRIES
            ))
          fail($sformatf("slot %0d id %0h", s, rob_arb_id_rn2[s]));
      end
    end
    if (model.size() != 0 && rob_rcv_head_ftag_rt != model.rob[0].uop.ftag) fail("head ftag");
    if (rob_rcv_region_busy_rt != model.busy) fail("region busy flag");
    if (model.size() == ENTRIES) count_full++;

    // Checkpoint owners and lookups
    for (int i = 0; i < model.size(); i++) begin
      if (model.rob[i].uop.ckpt_valid &&
          rob_rcv_slot_rob_rs[model.rob[i].uop.ckpt] != model.rob[i].id)
        fail($sformatf(
             "slot %0d owner %0h, expected %0h",
             model.rob[i].uop.ckpt,
             rob_rcv_slot_rob_rs[model.rob[i].uop.ckpt],
             model.rob[i].id
             ));
    end
    if (model.size() != 0) begin
      for (int k = 0; k <= NUM_BRANCH_PORTS; k++) begin
        int pos;
        pos = model.find(rcv_rob_lookup_rs[k]);
        if (pos < 0) continue;
        if (k < NUM_BRANCH_PORTS) begin
          int expect_slot;
          expect_slot = model.rob[pos].own_ckpt ? model.rob[pos].uop.ckpt : model.rob[pos].uop.bound;
          if (rob_rcv_bound_rs[k] != !model.rob[pos].own_ckpt)
            fail($sformatf("branch lookup %0d bound flag %0b", k, rob_rcv_bound_rs[k]));
          if (rob_rcv_slot_rs[k] != CKPT_W'(expect_slot))
            fail($sformatf(
                 "branch lookup %0d slot %0d, expected %0d", k, rob_rcv_slot_rs[k], expect_slot));
          if (!model.rob[pos].own_ckpt && model.rob[pos].uop.ckpt_valid) count_closed_lookups++;
        end
        if (k == NUM_BRANCH_PORTS && rob_rcv_slot_rs[k] != model.rob[pos].uop.bound)
          fail($sformatf(
               "load lookup slot %0d, expected %0d", rob_rcv_slot_rs[k], model.rob[pos].uop.bound));
      end
    end

    // Commit port against the records retired earlier
    if (rob_lsu_commit_valid_rt) begin
      if (commit_expect.size() == 0) fail("commit record with nothing retired");
      else if (rob_lsu_commit_rt != commit_expect[0]) fail("commit record contents");
      else if (lsu_rob_commit_ready_rt) void'(commit_expect.pop_front());
    end else if (commit_expect.size() != 0) begin
      fail("retired record never presented");
    end

    // Retire
    count = 0;
    for (int k = 0; k < RET_WIDTH; k++) begin
      if (rob_all_retire_rt[k].valid) begin
        if (k != count) fail("retire slots are not a prefix");
        count = k + 1;
      end
    end
    ends = 0;
    serial_seen = 1'b0;
    record = '0;
    if (count != 0) begin
      if (restore_now) fail("retire in a restore cycle");
      if (port_busy) fail("retire while the commit record waits");
      if (model.serial_hold) fail("retire after a serializing micro-op");
      if (count > model.size()) fail("retire past the tail");
      if (close_now && count == model.size()) fail("youngest entry retired while closed");
      if (count > model.size()) count = model.size();
      for (int k = 0; k < count; k++) begin
        entry_t entry;
        entry = model.rob[k];
        if (serial_seen) fail("retire continued after a serializing micro-op");
        if (ends == MAX_REGION_ENDS) fail("retire crossed a third region end");
        if (rob_all_retire_rt[k].dst != entry.uop.dst ||
            rob_all_retire_rt[k].dst_lreg != entry.uop.dst_lreg ||
            rob_all_retire_rt[k].prev != entry.uop.prev ||
            rob_all_retire_rt[k].move != entry.uop.move)
          fail($sformatf("retire slot %0d mapping differs for id %0h", k, entry.id));
        if (!model.ok_at(k, cycle))
          fail($sformatf("retired id %0h before it completed cleanly", entry.id));
        if (entry.replay) fail($sformatf("marked load %0h retired", entry.id));
        if (entry.uop.ckpt_valid) begin
          if (ends < MAX_REGION_ENDS && (!rob_all_commit_rt.valid[ends] ||
                                            rob_all_commit_rt.slot[ends] != entry.uop.ckpt))
            fail($sformatf("commit list entry %0d for slot %0d", ends, entry.uop.ckpt));
          ends++;
        end
        if (entry.uop.uclass == UC_SYS) begin
          serial_seen = 1'b1;
          if (!rob_rcv_serial_rt || rob_rcv_serial_slot_rt != entry.uop.ckpt ||
              rob_rcv_serial_rob_rt != entry.id)
            fail("serial pulse missing or wrong");
        end
        if (entry.uop.move) count_move_retired++;
        if (entry.uop.elim) begin
          count_elim_retired++;
          if (preg_is_const(CFG, entry.uop.dst.rclass, entry.uop.prev)) count_elim_const_prev++;
        end
        record.loads += COUNT_W'(entry.uop.uclass == UC_LOAD);
        record.stores += COUNT_W'(entry.uop.uclass == UC_STORE);
        record.fflags |= entry.fflags;
      end
      if (!rcv_all_precise_rt && !model.region_ready(count - 1, cycle))
        fail("retire entered a region that has not completed");
      record.retired = COUNT_W'(count);
      if (rob_dsp_commit_rt != record) fail("commit record of the retire cycle");
      commit_expect.push_back(record);
      count_retired += count;
      count_retire_cycles++;
      if (ends == 2) count_two_ends++;
      if (rcv_all_precise_rt) count_precise_retired += count;
    end else if (rob_dsp_commit_rt.retired != '0) begin
      fail("commit record without retire");
    end
    for (int e = ends; e < MAX_REGION_ENDS; e++) begin
      if (rob_all_commit_rt.valid[e]) fail("extra commit list entry");
    end
    if (rob_rcv_serial_rt && !serial_seen) fail("serial pulse without a serializing retire");
    if (port_busy && model.head_can_retire(cycle, rcv_all_precise_rt)) count_port_stalls++;

    // Retire must not stall on a retirable head
    if (count == 0 && !restore_now && !port_busy && model.head_can_retire(
            cycle, rcv_all_precise_rt
        ) && !(close_now && model.size() == 1)) begin
      retire_stuck++;
      if (retire_stuck > STUCK_LIMIT) begin
        fail("retire stalled on a retirable head");
        retire_stuck = 0;
      end
    end else begin
      retire_stuck = 0;
    end

    // Exception report, registered from the previous cycle
    if (rob_rcv_exc_rt.valid) begin
      count_exc_reports++;
      if (rob_rcv_exc_rt.at_head) count_exc_at_head++;
      if (rob_rcv_exc_rt.replay) count_replay_offers++;
      if (rob_rcv_exc_rt.replay && !rcv_all_precise_rt) count_outside_offers++;
      if (exc_expect_prev < 0)
        fail($sformatf("unexpected exception report for %0h", rob_rcv_exc_rt.rob));
      else if (rob_rcv_exc_rt != exc_expect_value)
        fail($sformatf("exception report %p, expected %p", rob_rcv_exc_rt, exc_expect_value));
      if (directed_exc_armed) begin
        if (rob_rcv_exc_rt.rob != directed_exc_id) fail("younger exception reported first");
        directed_exc_armed = 1'b0;
        directed_exc_seen  = 1'b1;
      end
      exc_stuck = 0;
    end else if (exc_expect_prev >= 0) begin
      exc_stuck++;
      if (exc_stuck > STUCK_LIMIT) begin
        fail("exception in the head region never reported");
        exc_stuck = 0;
      end
    end else begin
      exc_stuck = 0;
    end

    // Close request, registered from the previous cycle
    if (rob_rat_close_req_rt && !close_wanted_prev)
      fail("close request without an open done region");
    if (close_wanted_prev && !rob_rat_close_req_rt) begin
      close_stuck++;
      if (close_stuck > STUCK_LIMIT) begin
        fail("close request never raised");
        close_stuck = 0;
      end
    end else begin
      close_stuck = 0;
    end

    // Expected registered outputs for the next cycle
    exc_now = model.exc_candidate(cycle, rcv_all_precise_rt);
    if (restore_now || serial_seen) exc_now = -1;
    exc_expect_prev = exc_now;
    if (exc_now >= 0) begin
      exc_expect_value.valid = 1'b1;
      exc_expect_value.rob = model.rob[exc_now].id;
      exc_expect_value.cause = model.rob[exc_now].cause;
      exc_expect_value.ftag = model.rob[exc_now].uop.ftag;
      exc_expect_value.at_head = (exc_now == 0);
      exc_expect_value.replay = model.rob[exc_now].replay;
    end
    close_wanted_prev = model.close_wanted(cycle) && !close_now && !restore_now && count == 0;

    // Act on the exception and serial reports as recovery would
    if (rob_rcv_exc_rt.valid && !restore_pending && !restore_now && !manual_recovery) begin
      restore_pending = 1'b1;
      restore_due = cycle + int'($urandom_range(2, 1));
      precise_after = !(rcv_all_precise_rt && rob_rcv_exc_rt.at_head);
    end
    if (serial_seen) count_serial++;
    if (serial_seen && !manual_recovery) begin
      restore_pending = 1'b1;
      restore_due = cycle + int'($urandom_range(3, 1));
      precise_after = precise_level;
    end

    // Apply a violation mark to the entries of this cycle, ahead of any registered report
    if (rcv_rob_mark_rs.valid) begin
      int pos;
      pos = model.find(rcv_rob_mark_rs.rob);
      if (pos >= 0 && model.rob[pos].exc_visible == NEVER) begin
        model.rob[pos].exc_visible = cycle + 1;
        model.rob[pos].replay = 1'b1;
      end
    end

    // Move the model to the end of the cycle
    if (restore_now) begin
      count_restores++;
      model.restore(rcv_all_restore_rs.flush_rob);
      rn2_valid = 1'b0;
      rebuild_slots();
      if (restore_from_pending) precise_level = precise_after;
      else if (rcv_all_restore_rs.kind == RK_INTERRUPT) precise_level = 1'b0;
    end else begin
      for (int k = 0; k < count; k++) begin
        entry_t entry;
        entry = model.pop();
        if (entry.uop.ckpt_valid) begin
          committed_slot = int'(entry.uop.ckpt);
          if (live_slots.size() == 0 || live_slots[0] != committed_slot)
            fail("testbench slot queue out of order");
          else void'(live_slots.pop_front());
        end
      end
      if (rn2_valid && !arb_rat_stall_rn2) begin
        for (int s = 0; s < DEC_WIDTH; s++) begin
          if (rn2_group[s].valid) model.push(new_entry(rn2_group[s], model.tail_id));
        end
        rn2_valid = 1'b0;
      end
      if (close_now) begin
        count_closes++;
        model.rob[model.size()-1].uop.ckpt_valid = 1'b1;
        model.rob[model.size()-1].uop.ckpt = rat_rob_close_rn2.slot;
        open_length = 0;
        last_marked = 1'b1;
      end
    end
    note_completions();
  endtask

  // ---------------------------------------------------------------------------
  // Cycle driver
  // ---------------------------------------------------------------------------

  task automatic drive_cycle();
    bit closing;

    drive_restore();

    // Offer a close when asked and rename is idle
    rat_rob_close_rn2 = '0;
    closing = 1'b0;
    if (rob_rat_close_req_rt && !rn2_valid && slot_free() && rand_pct() < 70 &&
        !rcv_all_restore_rs.valid && model.size() != 0) begin
      rat_rob_close_rn2.valid = 1'b1;
      rat_rob_close_rn2.slot = CKPT_W'(take_slot());
      closing = 1'b1;
    end

    rat_all_group_rn2 = rn2_valid ? rn2_group : '0;
    arb_rat_stall_rn2 = rn2_valid && (rand_pct() < stall_pct);
    lsu_rob_commit_ready_rt = (rand_pct() < ready_pct) || (ready_on_close && closing);
    rcv_all_precise_rt = precise_level;

    // Random lookups of live entries
    for (int k = 0; k <= NUM_BRANCH_PORTS; k++) begin
      int pick;
      pick = (model.size() != 0) ? int'($urandom_range(model.size() - 1, 0)) : 0;
      if (lookup_youngest && model.size() != 0) pick = model.size() - 1;
      rcv_rob_lookup_rs[k] = (model.size() != 0) ? model.rob[pick].id : rob_id_t'($urandom);
    end

    // Violation marks on loads, and now and then on a flushed entry
    rcv_rob_mark_rs = manual_mark;
    manual_mark = '0;
    if (!rcv_rob_mark_rs.valid && model.size() != 0 && rand_pct() < mark_pct) begin
      int pick;
      bit undone;
      pick = int'($urandom_range(model.size() - 1, 0));
      undone = model.rob[pick].done_visible > cycle;
      // In precise mode mark a load behind an incomplete older entry, as the violating store
      // is, and with precise set only before the load completes. Outside precise mode only a
      // precise report marks, and it comes before the load completes.
      if (precise_level && model.rob[pick].uop.uclass == UC_LOAD &&
          pick > model.first_not_ok(cycle)) begin
        rcv_rob_mark_rs = '{valid: 1'b1, rob: model.rob[pick].id, precise: undone};
      end else if (!precise_level && model.rob[pick].uop.uclass == UC_LOAD && undone &&
                   rand_pct() < 50) begin
        rcv_rob_mark_rs = '{valid: 1'b1, rob: model.rob[pick].id, precise: 1'b1};
        count_outside_marks++;
      end else if (model.size() < ENTRIES && rand_pct() < 50) begin
        rcv_rob_mark_rs = '{valid: 1'b1, rob: model.tail_id, precise: 1'b1};
      end
    end
    if (rcv_rob_mark_rs.valid) count_marks++;

    drive_completions();

    // A report for a flushed entry may still arrive in the restore cycle
    if (rcv_all_restore_rs.valid && model.size() != 0 && rand_pct() < 30) begin
      int pos;
      pos = model.find(rcv_all_restore_rs.flush_rob);
      if (pos >= 0 && !exe_rob_report_ex[NUM_REPORTS-1].valid) begin
        exe_rob_report_ex[NUM_REPORTS-1] = '{
            valid: 1'b1,
            rob: rcv_all_restore_rs.flush_rob,
            complete: 1'b1,
            exc_valid: 1'b1,
            exc_cause: '0
        };
      end
    end

    #4;
    check_cycle();

    // Next RN2 group, sized by the room shown this cycle
    if (alloc_enable && !rn2_valid && !closing && !rcv_all_restore_rs.valid) begin
      if (stream_mode || rand_pct() < 75) make_group(int'(rob_rat_free_rn1));
    end
  endtask

  task automatic run_cycles(int cycles, string name);
    for (int n = 0; n < cycles; n++) begin
      @(posedge clk);
      cycle++;
      #1;
      if (precise_level) begin
        if (precise_timer > 1) begin
          precise_timer--;
        end else if (precise_timer == 1) begin
          precise_timer = 0;
          precise_level = 1'b0;
        end else begin
          precise_timer = int'($urandom_range(300, 30));
        end
      end
      drive_cycle();
      if (n % 2000 == 1999) begin
        $display("[%0t] %s: cycle %0d, retired %0d, occupancy %0d, restores %0d, exceptions %0d",
                 $time, name, cycle, count_retired, model.size(), count_restores,
                 count_exc_reports);
      end
    end
  endtask

  // Reset the DUT and the model together
  task automatic apply_reset();
    rst_n = 1'b0;
    model.reset();
    rn2_valid = 1'b0;
    committed_slot = 0;
    live_slots.delete();
    next_slot = 1;
    last_marked = 1'b1;
    open_length = 0;
    restore_pending = 1'b0;
    restore_from_pending = 1'b0;
    precise_after = 1'b0;
    precise_level = 1'b0;
    precise_timer = 0;
    alloc_enable = 1'b1;
    ready_on_close = 1'b0;
    exc_expect_prev = -1;
    close_wanted_prev = 1'b0;
    commit_expect.delete();
    directed_exc_armed = 1'b0;
    rat_all_group_rn2 = '0;
    arb_rat_stall_rn2 = 1'b0;
    rat_rob_close_rn2 = '0;
    byp_all_int_wb = '0;
    byp_all_fp_wb = '0;
    exe_rob_report_ex = '0;
    lsu_rob_commit_ready_rt = 1'b0;
    rcv_rob_lookup_rs = '0;
    rcv_all_precise_rt = 1'b0;
    rcv_all_restore_rs = '0;
    rcv_rob_mark_rs = '0;
    manual_recovery = 1'b0;
    manual_restore = '0;
    manual_mark = '0;
    lookup_youngest = 1'b0;
    repeat (3) @(posedge clk);
    #1;

    // Offer a group in the first cycle out of reset
    rst_n = 1'b1;
    cycle++;
    make_group(ENTRIES);
    drive_cycle();
  endtask

  // Wait until the ROB drains with every completion allowed
  task automatic drain(string name);
    int saved_complete;
    int saved_ready;
    int guard;
    saved_complete = complete_pct;
    saved_ready = ready_pct;
    complete_pct = 100;
    ready_pct = 100;
    guard = 0;
    alloc_enable = 1'b0;
    while ((model.size() != 0 || rn2_valid || restore_pending) && guard < 2000) begin
      run_cycles(1, name);
      guard++;
    end
    if (model.size() != 0) fail("ROB did not drain");
    alloc_enable = 1'b1;
    complete_pct = saved_complete;
    ready_pct = saved_ready;
  endtask

  // Two exceptions in one region, the younger reported first to the execution side
  task automatic directed_exception_order();
    ren_uop_t [DEC_WIDTH-1:0] group;
    rob_id_t first_id;
    drain("exception order");
    $display("[%0t] directed: two exceptions in one region", $time);
    group = '0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      group[s].valid = 1'b1;
      group[s].uclass = UC_ALU;
      group[s].bound = CKPT_W'(current_bound());
      ftag_count = ftag_count + 1'b1;
      group[s].ftag = ftag_count;
    end
    group[DEC_WIDTH-1].uclass = UC_BRANCH;
    group[DEC_WIDTH-1].ckpt_valid = 1'b1;
    group[DEC_WIDTH-1].ckpt = CKPT_W'(take_slot());
    last_marked = 1'b1;
    open_length = 0;
    rn2_group = group;
    rn2_valid = 1'b1;
    first_id = model.tail_id;
    complete_pct = 0;
    stall_pct = 0;
    restore_permille = 0;
    alloc_enable = 1'b0;
    run_cycles(1, "exception order");
    if (model.size() != DEC_WIDTH) fail("directed group not allocated");

    // Slot 4 faults early, slot 1 faults late, everything else completes
    for (int pos = 0; pos < DEC_WIDTH; pos++) begin
      model.rob[pos].earliest   = cycle + 1;
      model.rob[pos].plan_exc   = 1'b0;
      model.rob[pos].never_done = 1'b0;
    end
    model.rob[4].plan_exc = 1'b1;
    model.rob[4].plan_cause = 6'd13;
    model.rob[4].exc_with_complete = 1'b1;
    model.rob[1].plan_exc = 1'b1;
    model.rob[1].plan_cause = 6'd5;
    model.rob[1].exc_with_complete = 1'b1;
    model.rob[1].earliest = cycle + 20;
    directed_exc_id = rob_add(first_id, 1, ENTRIES);
    directed_exc_armed = 1'b1;
    directed_exc_seen = 1'b0;
    complete_pct = 100;
    run_cycles(60, "exception order");
    if (!directed_exc_seen) fail("directed exception never reported");
    drain("exception order");
    set_random_knobs();
  endtask

  // An open region that completes must be closed on request before it retires
  task automatic directed_close(bit precise);
    int start_closes;
    drain("close");
    $display("[%0t] directed: close of a completed open region%s", $time,
             precise ? " in precise mode" : "");
    precise_level = precise;
    precise_timer = precise ? 200 : 0;
    start_closes = count_closes;
    rn2_group = '0;
    for (int s = 0; s < 4; s++) begin
      rn2_group[s].valid = 1'b1;
      rn2_group[s].uclass = UC_ALU;
      rn2_group[s].bound = CKPT_W'(current_bound());
      ftag_count = ftag_count + 1'b1;
      rn2_group[s].ftag = ftag_count;
    end
    last_marked = 1'b0;
    open_length = 4;
    rn2_valid = 1'b1;
    stall_pct = 0;
    restore_permille = 0;
    complete_pct = 100;
    alloc_enable = 1'b0;

    // In precise mode the first retire leaves a record waiting, and the port opens with the close
    ready_pct = precise ? 0 : 100;
    ready_on_close = precise;

    // Look up the youngest entry every cycle, so the cycle after the close finds it marked
    lookup_youngest = 1'b1;
    run_cycles(1, "close");
    for (int pos = 0; pos < model.size(); pos++) begin
      model.rob[pos].earliest   = cycle + ((pos == 0) ? 1 : 4);
      model.rob[pos].plan_exc   = 1'b0;
      model.rob[pos].never_done = 1'b0;
    end
    run_cycles(40, "close");
    ready_pct = 100;
    ready_on_close = 1'b0;
    run_cycles(10, "close");
    lookup_youngest = 1'b0;
    // Precise mode retires without regions, so it must not ask for a close
    if (!precise && count_closes == start_closes) fail("completed open region was never closed");
    if (precise && count_closes != start_closes) fail("close requested in precise mode");
    if (model.size() != 0) fail("closed region did not retire");
    alloc_enable = 1'b1;
    set_random_knobs();
  endtask

  // Full-rate stream without faults, measuring the retire rate
  task automatic stream_rate();
    int  start_retired;
    int  start_cycle;
    real rate;
    drain("stream");
    $display("[%0t] directed: full-rate stream", $time);
    stream_mode = 1'b1;
    complete_pct = 100;
    ready_pct = 100;
    stall_pct = 0;
    restore_permille = 0;
    sys_pct = 0;
    branch_pct = 12;
    run_cycles(200, "stream");
    start_retired = count_retired;
    start_cycle   = cycle;
    run_cycles(STREAM_CYCLES, "stream");
    rate = real'(count_retired - start_retired) / real'(cycle - start_cycle);
    $display("[%0t] stream retire rate %0.2f micro-ops per cycle", $time, rate);
    if (rate < 5.4) fail($sformatf("stream retire rate %0.2f below 5.4", rate));
    stream_mode = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Directed retire-limit cases
  // ---------------------------------------------------------------------------

  // Build one micro-op of a directed sequence, in program order
  function automatic ren_uop_t directed_uop(uclass_e uclass, bit mark);
    ren_uop_t uop;
    uop = '0;
    uop.valid = 1'b1;
    uop.uclass = uclass;
    uop.dst.rclass = RC_INT;
    uop.dst.idx = PREG_W'($urandom);
    uop.dst_lreg = LREG_W'($urandom);
    uop.prev = PREG_W'($urandom);
    ftag_count = ftag_count + 1'b1;
    uop.ftag = ftag_count;
    uop.bound = CKPT_W'(current_bound());
    if (mark) begin
      uop.ckpt_valid = 1'b1;
      uop.ckpt = CKPT_W'(take_slot());
      open_length = 0;
    end else begin
      open_length++;
    end
    last_marked = mark;
    return uop;
  endfunction

  // Append regions of the given length, each ending at a branch
  function automatic void add_regions(ref ren_uop_t uops[$], input int regions, input int length);
    for (int r = 0; r < regions; r++) begin
      for (int n = 0; n < length - 1; n++) uops.push_back(directed_uop(UC_ALU, 1'b0));
      uops.push_back(directed_uop(UC_BRANCH, 1'b1));
    end
  endfunction

  // Drain the ROB and stop every random source
  task automatic directed_start(string name);
    drain(name);
    $display("[%0t] directed: %s", $time, name);
    complete_pct = 100;
    ready_pct = 100;
    stall_pct = 0;
    restore_permille = 0;
    exc_pct = 0;
    sys_pct = 0;
    mark_pct = 0;
    elim_pct = 0;
    alloc_enable = 1'b0;
    precise_level = 1'b0;
    precise_timer = 0;
  endtask

  task automatic directed_end(string name);
    manual_recovery = 1'b0;
    drain(name);
    set_random_knobs();
  endtask

  // Allocate a sequence six a cycle, and hold back every entry until it is released
  task automatic directed_fill(ren_uop_t uops[$], string name);
    int start;
    // Random groups would take checkpoint slots that the directed groups then overwrite
    if (alloc_enable) fail($sformatf("%s: directed fill with random allocation on", name));
    start = model.size();
    while (uops.size() != 0) begin
      rn2_group = '0;
      for (int s = 0; s < DEC_WIDTH && uops.size() != 0; s++) rn2_group[s] = uops.pop_front();
      rn2_valid = 1'b1;
      run_cycles(1, name);
      for (int pos = start; pos < model.size(); pos++) begin
        model.rob[pos].earliest   = NEVER;
        model.rob[pos].plan_exc   = 1'b0;
        model.rob[pos].never_done = 1'b0;
      end
    end
  endtask

  // Let every held entry but one complete, and return the id of the one kept
  task automatic release_all_but(int keep_pos, output rob_id_t kept, input string name);
    kept = (keep_pos >= 0) ? model.rob[keep_pos].id : '0;
    for (int pos = 0; pos < model.size(); pos++) begin
      if (pos != keep_pos) model.rob[pos].earliest = cycle + 1;
    end
    for (int guard = 0; guard < 40; guard++) begin
      bit waiting;
      waiting = 1'b0;
      for (int pos = 0; pos < model.size(); pos++) begin
        if ((keep_pos < 0 || pos != model.find(kept)) && !model.rob[pos].done_sent)
          waiting = 1'b1;
      end
      if (!waiting) break;
      run_cycles(1, name);
    end
  endtask

  // Release one entry and return the cycle in which its result is on a bus
  task automatic release_one(rob_id_t id, output int result_cycle, input string name);
    int pos;
    pos = model.find(id);
    model.rob[pos].earliest = cycle + 1;
    for (int guard = 0; guard < 20 && !model.rob[pos].done_sent; guard++) begin
      run_cycles(1, name);
      pos = model.find(id);
    end
    if (!model.rob[pos].done_sent) fail("released entry never completed");
    result_cycle = cycle;
  endtask

  // Expect total entries to retire six a cycle, from no later than the third cycle after
  // the last result
  task automatic expect_retire_run(int result_cycle, int total, string name);
    int left;
    int first_cycle;
    left = total;
    first_cycle = -1;
    for (int guard = 0; guard < total + 20 && left > 0; guard++) begin
      int previous;
      int got;
      previous = count_retired;
      run_cycles(1, name);
      got = count_retired - previous;
      if (got == 0 && first_cycle < 0) continue;
      if (first_cycle < 0) first_cycle = cycle;
      if (got != ((left < RET_WIDTH) ? left : RET_WIDTH))
        fail($sformatf("%s: %0d retired in cycle %0d with %0d left", name, got, cycle, left));
      left -= got;
    end
    if (left != 0) fail($sformatf("%s: %0d entries never retired", name, left));
    if (first_cycle < 0 || first_cycle > result_cycle + 3)
      fail($sformatf("%s: first retire in cycle %0d, last result in cycle %0d", name,
                     first_cycle, result_cycle));
    $display("[%0t] %s: %0d retired from cycle w+%0d", $time, name, total,
             first_cycle - result_cycle);
  endtask

  // Run until retire stops, and return how many retired
  task automatic run_until_idle(output int retired, input string name);
    int start;
    int idle;
    start = count_retired;
    idle = 0;
    for (int guard = 0; guard < 200 && idle < 4; guard++) begin
      int previous;
      previous = count_retired;
      run_cycles(1, name);
      idle = (count_retired == previous) ? idle + 1 : 0;
    end
    retired = count_retired - start;
  endtask

  // A 32-entry region whose oldest entry completes last
  task automatic directed_long_region();
    ren_uop_t uops[$];
    rob_id_t held;
    int result_cycle;
    directed_start("32-entry region");
    add_regions(uops, 1, 32);
    directed_fill(uops, "long region");
    release_all_but(0, held, "long region");
    release_one(held, result_cycle, "long region");
    expect_retire_run(result_cycle, 32, "long region");
    directed_end("long region");
  endtask

  // Eliminated micro-ops behind a late entry, then a region of eliminated micro-ops alone
  task automatic directed_elim();
    ren_uop_t uops[$];
    rob_id_t held;
    int result_cycle;
    directed_start("eliminated micro-ops done at allocation");
    uops.push_back(directed_uop(UC_ALU, 1'b0));
    for (int n = 0; n < 10; n++) begin
      ren_uop_t uop;
      uop = directed_uop(UC_ALU, 1'b0);
      if (n % 2 != 0) uop.dst.rclass = RC_FP;
      uops.push_back(eliminate(uop));
    end
    uops.push_back(directed_uop(UC_BRANCH, 1'b1));
    directed_fill(uops, "elim behind a late entry");
    release_all_but(0, held, "elim behind a late entry");
    release_one(held, result_cycle, "elim behind a late entry");
    expect_retire_run(result_cycle, 12, "elim behind a late entry");

    // A region at the size limit ends on an eliminated micro-op, and no entry needs a result
    uops.delete();
    for (int n = 0; n < CFG.region_max; n++) begin
      uops.push_back(eliminate(directed_uop(UC_ALU, n == CFG.region_max - 1)));
    end
    directed_fill(uops, "region of eliminated micro-ops");
    expect_retire_run(cycle, CFG.region_max, "region of eliminated micro-ops");
    directed_end("elim");
  endtask

  // A late completion, or an exception, inside a run of 96 completed entries
  task automatic directed_late_entry(bit fault);
    ren_uop_t uops[$];
    rob_id_t held;
    int result_cycle;
    int retired;
    int start_retired;
    int start_reports;
    directed_start(fault ? "exception inside a completed run" : "late entry inside a completed run");
    add_regions(uops, 12, 8);
    directed_fill(uops, "late entry");
    start_retired = count_retired;
    release_all_but(50, held, "late entry");
    run_until_idle(retired, "late entry");
    retired = count_retired - start_retired;
    if (retired != 48) fail($sformatf("late entry: %0d retired ahead of it, expected 48", retired));
    if (!fault) begin
      release_one(held, result_cycle, "late entry");
      expect_retire_run(result_cycle, 48, "late entry");
    end else begin
      int pos;
      pos = model.find(held);
      model.rob[pos].plan_exc = 1'b1;
      model.rob[pos].plan_cause = 6'd7;
      model.rob[pos].exc_with_complete = 1'b1;
      model.rob[pos].earliest = cycle + 1;
      directed_exc_id = held;
      directed_exc_armed = 1'b1;
      directed_exc_seen = 1'b0;
      start_reports = count_exc_reports;
      run_until_idle(retired, "late entry");
      if (retired != 0) fail("late entry: retire passed the exception");
      if (!directed_exc_seen) fail("late entry: exception never offered");
    end
    directed_end("late entry");
  endtask

  // A full ROB of completed regions across the index wrap, released by its oldest entry
  task automatic directed_full_rob();
    ren_uop_t uops[$];
    rob_id_t held;
    int result_cycle;
    directed_start("full ROB of completed regions");
    if (model.head_id.idx == '0) begin
      int retired;
      add_regions(uops, 1, 5);
      directed_fill(uops, "full ROB");
      release_all_but(-1, held, "full ROB");
      run_until_idle(retired, "full ROB");
      uops.delete();
    end
    add_regions(uops, ENTRIES / 8, 8);
    directed_fill(uops, "full ROB");
    $display("[%0t] full ROB: head %0d, occupancy %0d, free %0d", $time, model.head_id.idx,
             model.size(), rob_rat_free_rn1);
    if (model.size() != ENTRIES) fail("full ROB: the ROB did not fill");
    release_all_but(0, held, "full ROB");
    release_one(held, result_cycle, "full ROB");
    expect_retire_run(result_cycle, ENTRIES, "full ROB");
    directed_end("full ROB");
  endtask

  // A serializing micro-op completing after the region behind it, then its restore in the
  // cycle in which the limit reaches that region
  task automatic directed_serial();
    ren_uop_t uops[$];
    rob_id_t held;
    rob_id_t serial_id;
    int result_cycle;
    int start_serial;
    directed_start("serializing micro-op behind a completed younger region");
    manual_recovery = 1'b1;
    add_regions(uops, 1, 6);
    uops.push_back(directed_uop(UC_SYS, 1'b1));
    add_regions(uops, 1, 6);
    directed_fill(uops, "serial");
    release_all_but(6, held, "serial");
    serial_id = held;
    start_serial = count_serial;
    release_one(held, result_cycle, "serial");
    for (int guard = 0; guard < 10 && count_serial == start_serial; guard++) run_cycles(1, "serial");
    if (count_serial == start_serial) fail("serial: serializing micro-op never retired");
    if (cycle > result_cycle + 3) fail("serial: serializing micro-op retired late");
    if (model.size() != 6) fail($sformatf("serial: %0d entries left, expected 6", model.size()));
    manual_restore = '{valid: 1'b1, kind: RK_SERIAL, flush_rob: model.head_id, default: '0};
    run_cycles(4, "serial");
    if (model.size() != 0) fail("serial: restore left entries");
    directed_end("serial");
  endtask

  // A restore to the head in the cycle in which the limit first covers two completed regions
  task automatic directed_restore_on_move(rkind_e kind, bit precise, bit retire_map);
    ren_uop_t uops[$];
    rob_id_t held;
    int result_cycle;
    int start_retired;
    directed_start($sformatf("%s restore while the limit moves", kind.name()));
    manual_recovery = 1'b1;
    precise_level = precise;
    precise_timer = precise ? 500 : 0;
    add_regions(uops, 2, 5);
    directed_fill(uops, "restore");
    release_all_but(0, held, "restore");
    release_one(held, result_cycle, "restore");
    start_retired = count_retired;
    manual_restore = '{valid: 1'b1, kind: kind, flush_rob: model.head_id, retire_map: retire_map,
                       default: '0};
    run_cycles(1, "restore");
    precise_level = 1'b0;
    precise_timer = 0;
    run_cycles(4, "restore");
    if (count_retired != start_retired) fail("restore: a flushed entry retired");
    directed_end("restore");
  endtask

  // A precise-mode violation mark on a load behind an older incomplete entry, and a mark on
  // a flushed entry
  task automatic directed_mark();
    ren_uop_t uops[$];
    rob_id_t held;
    rob_id_t load_id;
    rob_id_t flushed_id;
    int result_cycle;
    int start_offers;
    int start_reports;
    directed_start("violation mark on a load in precise mode");
    precise_level = 1'b1;
    precise_timer = 400;
    uops.push_back(directed_uop(UC_ALU, 1'b0));
    uops.push_back(directed_uop(UC_LOAD, 1'b0));
    for (int n = 0; n < 3; n++) uops.push_back(directed_uop(UC_ALU, 1'b0));
    uops.push_back(directed_uop(UC_BRANCH, 1'b1));
    directed_fill(uops, "mark");
    load_id = model.rob[1].id;
    release_all_but(0, held, "mark");
    manual_mark = '{valid: 1'b1, rob: load_id, precise: 1'b0};
    run_cycles(1, "mark");
    directed_exc_id = load_id;
    directed_exc_armed = 1'b1;
    directed_exc_seen = 1'b0;
    start_offers = count_replay_offers;
    release_one(held, result_cycle, "mark");
    run_cycles(8, "mark");
    if (!directed_exc_seen || count_replay_offers == start_offers)
      fail("mark: marked load never offered with replay set");
    precise_level = 1'b0;
    precise_timer = 0;

    // Mark an entry in the cycle after a restore flushed it, then reuse its index
    directed_start("violation mark on a flushed entry");
    uops.delete();
    add_regions(uops, 2, 6);
    directed_fill(uops, "flushed mark");
    flushed_id = model.rob[8].id;
    manual_recovery = 1'b1;
    manual_restore = '{valid: 1'b1, kind: RK_MISPREDICT, flush_rob: model.rob[6].id,
                       default: '0};
    run_cycles(1, "flushed mark");
    manual_mark = '{valid: 1'b1, rob: flushed_id, precise: 1'b1};
    run_cycles(1, "flushed mark");
    manual_recovery = 1'b0;
    uops.delete();
    add_regions(uops, 1, 6);
    directed_fill(uops, "flushed mark");
    if (model.rob[8].id != flushed_id) fail("flushed mark: index not reused");
    start_reports = count_exc_reports;
    release_all_but(-1, held, "flushed mark");
    drain("flushed mark");
    if (count_exc_reports != start_reports) fail("flushed mark: a flushed mark was offered");
    set_random_knobs();
  endtask

  // A mark on a completed load in the cycle after the older store's completion report, the
  // latest cycle the violation input allows
  task automatic directed_mark_late();
    ren_uop_t uops[$];
    rob_id_t store_id;
    rob_id_t load_id;
    int report_cycle;
    int start_offers;
    int start_retired;
    directed_start("violation mark in the cycle after the store completes");
    precise_level = 1'b1;
    precise_timer = 400;
    uops.push_back(directed_uop(UC_ALU, 1'b0));
    uops.push_back(directed_uop(UC_STORE, 1'b0));
    uops.push_back(directed_uop(UC_LOAD, 1'b0));
    for (int n = 0; n < 2; n++) uops.push_back(directed_uop(UC_ALU, 1'b0));
    uops.push_back(directed_uop(UC_BRANCH, 1'b1));
    directed_fill(uops, "late mark");
    load_id = model.rob[2].id;

    // Complete everything but the store, and let the oldest entry retire
    release_all_but(1, store_id, "late mark");
    run_cycles(4, "late mark");
    if (model.size() != 5 || model.rob[0].id != store_id)
      fail("late mark: the store is not at the head");

    // Release the store, then mark the load one cycle after its report
    start_retired = count_retired;
    start_offers = count_replay_offers;
    release_one(store_id, report_cycle, "late mark");
    manual_mark = '{valid: 1'b1, rob: load_id, precise: 1'b0};
    directed_exc_id = load_id;
    directed_exc_armed = 1'b1;
    directed_exc_seen = 1'b0;
    run_cycles(12, "late mark");
    if (count_retired != start_retired + 1)
      fail($sformatf("late mark: %0d retired, expected the store alone",
                     count_retired - start_retired));
    if (!directed_exc_seen || count_replay_offers == start_offers)
      fail("late mark: marked load never offered with replay set");
    directed_end("late mark");
  endtask

  // A precise report outside precise mode marks a load that has not completed. The region
  // does not retire, and the load is offered with replay set at the scan pointer, behind done
  // entries of its own region, once the older region has retired.
  task automatic directed_precise_report();
    ren_uop_t uops[$];
    rob_id_t held;
    rob_id_t load_id;
    int result_cycle;
    int start_retired;
    int start_offers;
    directed_start("precise report outside precise mode");
    uops.push_back(directed_uop(UC_ALU, 1'b0));
    uops.push_back(directed_uop(UC_BRANCH, 1'b1));
    uops.push_back(directed_uop(UC_ALU, 1'b0));
    uops.push_back(directed_uop(UC_ALU, 1'b0));
    uops.push_back(directed_uop(UC_LOAD, 1'b0));
    uops.push_back(directed_uop(UC_ALU, 1'b0));
    uops.push_back(directed_uop(UC_BRANCH, 1'b1));
    directed_fill(uops, "precise report");
    load_id = model.rob[4].id;

    // Hold the older region's first entry, complete the rest and mark the unfinished load
    manual_mark = '{valid: 1'b1, rob: load_id, precise: 1'b1};
    run_cycles(1, "precise report");
    release_all_but(0, held, "precise report");
    start_retired = count_retired;
    start_offers = count_replay_offers;
    run_cycles(6, "precise report");
    if (count_retired != start_retired) fail("precise report: a region retired past its hold");
    if (count_replay_offers != start_offers) fail("precise report: offered before its region");

    // Let the older region retire, then expect the offer at the scan pointer, not the head
    manual_recovery = 1'b1;
    directed_exc_id = load_id;
    directed_exc_armed = 1'b1;
    directed_exc_seen = 1'b0;
    release_one(held, result_cycle, "precise report");
    for (int guard = 0; guard < 12 && !directed_exc_seen; guard++) begin
      run_cycles(1, "precise report");
      if (directed_exc_seen && (rob_rcv_exc_rt.at_head || !rob_rcv_exc_rt.replay)) begin
        fail("precise report: the offer is at the head or has replay clear");
      end
    end
    if (!directed_exc_seen) fail("precise report: marked load never offered");
    if (count_retired != start_retired + 2) begin
      fail($sformatf("precise report: %0d retired, expected the older region of 2",
                     count_retired - start_retired));
    end
    if (model.rob[0].id == load_id) fail("precise report: the region of the load retired");

    // Restore from the head as recovery does, and let precise mode begin
    manual_restore = '{valid: 1'b1, kind: RK_EXCEPTION, flush_rob: model.head_id, default: '0};
    run_cycles(1, "precise report");
    if (model.size() != 0) fail("precise report: restore left entries");
    directed_end("precise report");
  endtask

  // A mark on a load older than an entry that already holds an exception in the same region is
  // offered first
  task automatic directed_mark_before_exception();
    ren_uop_t uops[$];
    rob_id_t held;
    rob_id_t load_id;
    int start_offers;
    directed_start("precise mark older than an exception");
    uops.push_back(directed_uop(UC_ALU, 1'b0));
    uops.push_back(directed_uop(UC_LOAD, 1'b0));
    uops.push_back(directed_uop(UC_ALU, 1'b0));
    uops.push_back(directed_uop(UC_ALU, 1'b0));
    uops.push_back(directed_uop(UC_BRANCH, 1'b1));
    directed_fill(uops, "mark before exception");
    load_id = model.rob[1].id;
    model.rob[3].plan_exc = 1'b1;
    model.rob[3].plan_cause = 6'd9;
    model.rob[3].exc_with_complete = 1'b1;

    // The exception is reported first, then the load is marked before it completes
    release_all_but(1, held, "mark before exception");
    run_cycles(3, "mark before exception");
    if (model.rob[3].exc_visible > cycle) fail("mark before exception: no exception yet");
    manual_recovery = 1'b1;
    directed_exc_id = load_id;
    directed_exc_armed = 1'b1;
    directed_exc_seen = 1'b0;
    start_offers = count_replay_offers;
    manual_mark = '{valid: 1'b1, rob: load_id, precise: 1'b1};
    run_cycles(8, "mark before exception");
    if (!directed_exc_seen || count_replay_offers == start_offers)
      fail("mark before exception: the marked load was not offered first");
    manual_restore = '{valid: 1'b1, kind: RK_EXCEPTION, flush_rob: model.head_id, default: '0};
    run_cycles(1, "mark before exception");
    directed_end("mark before exception");
  endtask

  // A mark in the cycle of a restore that flushes the load leaves nothing on the entry, which
  // is then allocated again and retires
  task automatic directed_mark_restore_same_cycle();
    ren_uop_t uops[$];
    rob_id_t held;
    rob_id_t flushed_id;
    int start_reports;
    int start_retired;
    directed_start("precise mark in the cycle of a restore that flushes the load");
    add_regions(uops, 2, 6);
    directed_fill(uops, "same-cycle mark");
    flushed_id = model.rob[8].id;
    manual_recovery = 1'b1;
    manual_restore = '{valid: 1'b1, kind: RK_MISPREDICT, flush_rob: model.rob[6].id,
                       default: '0};
    manual_mark = '{valid: 1'b1, rob: flushed_id, precise: 1'b1};
    run_cycles(1, "same-cycle mark");
    manual_recovery = 1'b0;
    uops.delete();
    add_regions(uops, 1, 6);
    directed_fill(uops, "same-cycle mark");
    if (model.rob[8].id != flushed_id) fail("same-cycle mark: index not reused");
    start_reports = count_exc_reports;
    start_retired = count_retired;
    release_all_but(-1, held, "same-cycle mark");
    drain("same-cycle mark");
    if (count_exc_reports != start_reports) fail("same-cycle mark: the flushed mark was offered");
    if (count_retired != start_retired + 12) fail("same-cycle mark: not every entry retired");
    set_random_knobs();
  endtask

  task automatic set_random_knobs();
    complete_pct = 12;
    ready_pct = 85;
    stall_pct = 10;
    restore_permille = 6;
    exc_pct = 3;
    sys_pct = 2;
    branch_pct = 10;
    mark_pct = 3;
    elim_pct = 8;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("[%0t] spk_rob unit test, seed %0d", $time, seed);
    model = new(ENTRIES);
    errors = 0;
    cycle = 0;
    ftag_count = '0;
    stream_mode = 1'b0;
    set_random_knobs();
    apply_reset();

    // Random traffic, with a long backpressure stretch and a precise-mode stretch
    run_cycles(RANDOM_CYCLES / 3, "random");
    $display("[%0t] commit port held off", $time);
    ready_pct = 3;
    run_cycles(400, "backpressure");
    set_random_knobs();
    $display("[%0t] precise mode", $time);
    drain("precise");
    precise_level = 1'b1;
    precise_timer = 2000;
    run_cycles(2000, "precise");
    run_cycles(RANDOM_CYCLES / 3, "random");

    // Reset in mid-traffic and carry on
    $display("[%0t] reset in mid-traffic", $time);
    apply_reset();
    run_cycles(RANDOM_CYCLES / 3, "random");

    // Slow completion, so that the ROB fills
    complete_pct = 2;
    run_cycles(1500, "full");
    set_random_knobs();

    directed_exception_order();
    directed_close(1'b0);
    directed_close(1'b1);
    directed_long_region();
    directed_elim();
    directed_late_entry(1'b0);
    directed_late_entry(1'b1);
    directed_full_rob();
    directed_serial();
    directed_restore_on_move(RK_INTERRUPT, 1'b0, 1'b0);
    directed_restore_on_move(RK_TRAP, 1'b1, 1'b1);
    directed_mark();
    directed_mark_late();
    directed_precise_report();
    directed_mark_before_exception();
    directed_mark_restore_same_cycle();
    stream_rate();
    drain("end");

    $display("[%0t] retired %0d in %0d cycles, two-end cycles %0d, exceptions %0d (at head %0d)",
             $time, count_retired, count_retire_cycles, count_two_ends, count_exc_reports,
             count_exc_at_head);
    $display("[%0t] restores %0d, serial %0d, closes %0d, port stalls %0d, precise %0d, full %0d",
             $time, count_restores, count_serial, count_closes, count_port_stalls,
             count_precise_retired, count_full);
    if (count_two_ends == 0) fail("no retire crossed two region ends");
    if (count_exc_at_head == 0 || count_exc_reports == count_exc_at_head)
      fail("exception reports not seen both at and behind the head");
    if (count_serial == 0) fail("no serializing retire");
    if (count_closes == 0) fail("no region closed on request");
    $display("[%0t] branch lookups of entries marked by a close: %0d", $time, count_closed_lookups);
    if (count_closed_lookups == 0) fail("no branch lookup of an entry marked by a close");
    $display("[%0t] violation marks %0d, replay offers %0d", $time, count_marks,
             count_replay_offers);
    if (count_replay_offers == 0) fail("no exception offer with replay set");
    $display("[%0t] precise reports outside precise mode: %0d marks, %0d offers", $time,
             count_outside_marks, count_outside_offers);
    if (count_outside_marks == 0 || count_outside_offers == 0)
      fail("no mark or replay offer outside precise mode");
    if (count_port_stalls == 0) fail("commit backpressure never held a retire");
    if (count_precise_retired == 0) fail("nothing retired in precise mode");
    if (count_full == 0) fail("ROB never filled");
    $display("[%0t] eliminated micro-ops retired %0d, with a constant previous mapping %0d",
             $time, count_elim_retired, count_elim_const_prev);
    if (count_elim_retired == 0 || count_elim_const_prev == 0)
      fail("no eliminated micro-op retired with a constant previous mapping");
    $display("[%0t] eliminated moves retired %0d", $time, count_move_retired);
    if (count_move_retired == 0) fail("no eliminated move retired");
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "spk_rob unit test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
