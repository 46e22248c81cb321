// Recovery request choice

module spk_recover
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic clk,
    input logic rst_n,

    // Events at the block boundary
    input resolve_t   [NUM_BRANCH_PORTS-1:0] bru_rcv_resolve_ex,
    input violation_t                        lsu_rcv_violation_ex,
    input logic                              irq_rcv_pending,
    input logic                              lsu_rcv_nonrep_rt,

    // ROB state and lookups
    input  rob_id_t                                         rob_all_head_rt,
    output rob_id_t      [  NUM_BRANCH_PORTS:0]             rcv_rob_lookup_rs,
    input  logic         [  NUM_BRANCH_PORTS:0][CKPT_W-1:0] rob_rcv_slot_rs,
    // The resolution carries the bound flag, so the lookup's copy is only checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [NUM_BRANCH_PORTS-1:0]             rob_rcv_bound_rs,
    /* verilator lint_on UNUSEDSIGNAL */
    input  rob_id_t      [       MAX_SLOTS-1:0]             rob_rcv_slot_rob_rs,
    input  rob_exc_t                                        rob_rcv_exc_rt,
    input  logic                                            rob_rcv_serial_rt,
    input  logic         [          CKPT_W-1:0]             rob_rcv_serial_slot_rt,
    input  rob_id_t                                         rob_rcv_serial_rob_rt,
    input  logic                                            rob_rcv_region_busy_rt,
    input  logic         [          FTAG_W-1:0]             rob_rcv_head_ftag_rt,
    input  logic                                            rob_rcv_empty_rt,
    input  ckpt_commit_t                                    rob_all_commit_rt,
    input  logic         [          CKPT_W-1:0]             rat_rcv_committed_rt,
    input  logic                                            iq_rcv_serial_issued_is,
    input  logic         [            LQ_W-1:0]             dsp_rcv_lq_tail_rs,
    input  logic         [            SQ_W-1:0]             dsp_rcv_sq_tail_rs,

    // Restore and redirect
    output restore_t rcv_all_restore_rs,
    output logic     rcv_all_precise_rt,
    output violation_t rcv_rob_mark_rs,
    output flush_t   rcv_fe_flush_rs,
    output trap_t    rcv_fe_trap_rs,
    output logic     rcv_lsu_precise_rt,
    output logic     rcv_iq_order_rt
);

  // Requests of one restore cycle, committed-checkpoint kinds first
  typedef struct packed {
    logic serial;
    logic irq;
    logic trap;
    logic head_replay;
    logic exception;
    logic replay;
    logic branch0;
    logic branch1;
  } request_t;

  typedef struct packed {
    logic valid;
    logic [CKPT_W-1:0] slot;
    rob_id_t rob;
  } serial_t;

  typedef struct packed {
    logic valid;
    logic [CKPT_W-1:0] slot;
  } precise_t;

  localparam int unsigned LAST_SLOT = CFG.ckpt_slots - 1;

  function automatic logic [CKPT_W-1:0] slot_after(input logic [CKPT_W-1:0] slot);
    return (slot == CKPT_W'(LAST_SLOT)) ? '0 : slot + CKPT_W'(1);
  endfunction

  resolve_t [NUM_BRANCH_PORTS-1:0] resolve_rs;
  violation_t violation_rs;
  logic irq_pending_rs;
  logic nonrep_rt;
  serial_t serial_rs;
  logic serial_inflight_rt;
  precise_t precise_rt;
  logic flush_valid_rs;
  rkind_e flush_kind_rs;
  rob_id_t flush_rob_rs;
  rob_id_t flush_branch_rob_rs;
  logic [FTAG_W-1:0] flush_branch_ftag_rs;
  trap_t trap_rs;

  request_t request_rs;
  request_t choice_rs;
  logic committed_kind_rs;
  logic head_restore_rs;
  logic replay_committed_rs;
  logic mark_request_rs;
  logic mark_flushed_rs;
  logic [NUM_BRANCH_PORTS-1:0] branch_flushes_load_rs;
  logic branch0_older_rs;
  logic branch1_first_rs;
  logic [NUM_BRANCH_PORTS-1:0] branch_older_load_rs;
  logic [NUM_BRANCH_PORTS-1:0] branch_older_exc_rs;
  logic load_older_exc_rs;
  logic [NUM_BRANCH_PORTS-1:0] branch_committed_rs;
  rob_id_t [NUM_BRANCH_PORTS-1:0] branch_point_rs;
  logic point1_behind_rs;
  logic point1_before_rs;
  logic point_same_rs;
  logic oldest_committed_rs;
  logic oldest_before_exc_rs;
  logic oldest_wins_rs;
  logic [NUM_BRANCH_PORTS-1:0] branch_choice_rs;
  logic [NUM_BRANCH_PORTS-1:0] bound_choice_rs;
  logic [NUM_BRANCH_PORTS-1:0] branch_flushed_rs;
  logic load_flushed_rs;
  logic head_flushed_rs;
  logic head_flushed_next;
  logic exc_flushed_rs;
  rob_id_t [NUM_BRANCH_PORTS-1:0] branch_next_rs;
  rob_id_t [MAX_SLOTS-1:0] slot_next_rs;
  rob_id_t replay_next_rs;
  rob_id_t [NUM_BRANCH_PORTS-1:0] bound_next_rs;
  violation_t mark_rs;
  rob_id_t serial_next_rs;
  logic [CKPT_W-1:0] committed_next_rs;
  logic precise_commit_rt;
  precise_t order_rt;
  logic [CKPT_W-1:0] replay_next_slot_rs;
  logic order_commit_rt;
  restore_t restore_rs;

  // Register the boundary inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolve_rs <= '0;
      violation_rs <= '0;
      irq_pending_rs <= 1'b0;
      nonrep_rt <= 1'b0;
    end else begin
      resolve_rs <= bru_rcv_resolve_ex;
      violation_rs <= lsu_rcv_violation_ex;
      irq_pending_rs <= irq_rcv_pending;
      nonrep_rt <= lsu_rcv_nonrep_rt;
    end
  end

  // Hold the retire of a serializing micro-op for its restore
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serial_rs <= '0;
    end else begin
      serial_rs.valid <= rob_rcv_serial_rt;
      if (rob_rcv_serial_rt) begin
        serial_rs.slot <= rob_rcv_serial_slot_rt;
        serial_rs.rob  <= rob_rcv_serial_rob_rt;
      end
    end
  end

  // Track a serializing micro-op between issue and retire
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serial_inflight_rt <= 1'b0;
    end else if (restore_rs.valid && restore_rs.flush_rob == rob_all_head_rt) begin
      serial_inflight_rt <= 1'b0;
    end else if (iq_rcv_serial_issued_is) begin
      serial_inflight_rt <= 1'b1;
    end else if (rob_rcv_serial_rt) begin
      serial_inflight_rt <= 1'b0;
    end
  end

  // Look up the checkpoints of the registered branches and load
  always_comb begin
    for (int b = 0; b < NUM_BRANCH_PORTS; b++) begin
      rcv_rob_lookup_rs[b] = resolve_rs[b].rob;
    end
    rcv_rob_lookup_rs[NUM_BRANCH_PORTS] = violation_rs.rob;
  end

  // Drop requests of micro-ops that the previous restore flushed
  always_comb begin
    for (int b = 0; b < NUM_BRANCH_PORTS; b++) begin
      branch_flushed_rs[b] = flush_valid_rs && rob_at_or_after(resolve_rs[b].rob, flush_rob_rs);
    end
    load_flushed_rs = flush_valid_rs && rob_at_or_after(violation_rs.rob, flush_rob_rs);
    exc_flushed_rs  = flush_valid_rs && rob_at_or_after(rob_rcv_exc_rt.rob, flush_rob_rs);
  end

  // Compare the ages of the raw request ids
  always_comb begin
    branch0_older_rs  = rob_older(resolve_rs[0].rob, resolve_rs[1].rob);
    load_older_exc_rs = rob_older(violation_rs.rob, rob_rcv_exc_rt.rob);
    for (int b = 0; b < NUM_BRANCH_PORTS; b++) begin
      branch_older_load_rs[b] = rob_older(resolve_rs[b].rob, violation_rs.rob);
      branch_older_exc_rs[b]  = rob_older(resolve_rs[b].rob, rob_rcv_exc_rt.rob);
    end
  end

  // Compare the restore points that the resolutions carry
  //
  // The point of a branch with its own checkpoint is the branch, and that of a bound branch the
  // micro-op that took its checkpoint. A point on the committed checkpoint is older than every
  // other, whatever ROB id it carries.
  //
  // The micro-op of a bound point can have retired, so with a full ROB the point can be a whole
  // ROB behind the youngest branch, at its index with the other wrap bit, where rob_older() holds
  // neither way. Only a bound point can be that far back, so it is taken as the older.
  always_comb begin
    for (int b = 0; b < NUM_BRANCH_PORTS; b++) begin
      branch_committed_rs[b] = resolve_rs[b].bound && resolve_rs[b].bound_pt.committed;
      branch_point_rs[b] = resolve_rs[b].bound ? resolve_rs[b].bound_pt.rob : resolve_rs[b].rob;
    end
    point1_behind_rs = resolve_rs[1].bound &&
        branch_point_rs[1].idx == branch_point_rs[0].idx &&
        branch_point_rs[1].wrap != branch_point_rs[0].wrap;
    point1_before_rs = (branch_committed_rs[1] && !branch_committed_rs[0]) ||
        (!branch_committed_rs[1] && !branch_committed_rs[0] &&
         (rob_older(branch_point_rs[1], branch_point_rs[0]) || point1_behind_rs));
    point_same_rs = (branch_committed_rs[1] && branch_committed_rs[0]) ||
        (!branch_committed_rs[1] && !branch_committed_rs[0] &&
         branch_point_rs[1] == branch_point_rs[0]);
    branch1_first_rs = point1_before_rs || (point_same_rs && !branch0_older_rs);
  end

  // Find whether the load is bound to the committed checkpoint
  assign replay_committed_rs = rob_rcv_slot_rs[NUM_BRANCH_PORTS] == rat_rcv_committed_rt;

  // Collect the requests
  //
  // The interrupt also waits on the unregistered non-repeatable input, because the load-store
  // unit starts the access in the cycle it raises the input, and an interrupt restored in that
  // cycle would flush the access. This is the one input that reaches the restore choice
  // without a flop.
  //
  // A violation with precise set outside precise mode, or one on a load bound to the committed
  // checkpoint in precise mode, restores nothing. It marks the load in the ROB, which offers
  // the load as an exception once its region is the oldest, or in precise mode at the head.
  always_comb begin
    mark_request_rs = violation_rs.valid && !load_flushed_rs &&
        (precise_rt.valid ? replay_committed_rs : violation_rs.precise);

    request_rs.serial = serial_rs.valid;
    request_rs.irq = irq_pending_rs && (precise_rt.valid || !rob_rcv_region_busy_rt) &&
        !serial_inflight_rt && !nonrep_rt && !lsu_rcv_nonrep_rt && !rob_rcv_empty_rt &&
        !head_flushed_rs;
    request_rs.trap = rob_rcv_exc_rt.valid && rob_rcv_exc_rt.at_head && !rob_rcv_exc_rt.replay &&
        precise_rt.valid && !exc_flushed_rs;
    request_rs.head_replay = rob_rcv_exc_rt.valid && rob_rcv_exc_rt.at_head &&
        rob_rcv_exc_rt.replay && precise_rt.valid && !exc_flushed_rs;
    request_rs.exception = rob_rcv_exc_rt.valid && !precise_rt.valid && !exc_flushed_rs;
    request_rs.replay = violation_rs.valid && !load_flushed_rs && !mark_request_rs;
    request_rs.branch0 = resolve_rs[0].valid && resolve_rs[0].mispredict && !branch_flushed_rs[0];
    request_rs.branch1 = resolve_rs[1].valid && resolve_rs[1].mispredict && !branch_flushed_rs[1];
  end

  // Choose the request whose restore point is oldest
  //
  // The two branches are ordered by the restore points they carry, as decode orders them. A
  // branch and the plain replay are ordered by age, which gives the same order, because an
  // older micro-op never has a younger restore point, and it keeps the load's ROB lookup out of
  // that part of the choice. The exception restores the committed checkpoint whatever its
  // micro-op is bound to, so it loses only to an older request that is bound to the committed
  // checkpoint as well.
  always_comb begin
    choice_rs = '0;
    choice_rs.replay = request_rs.replay &&
        !(request_rs.branch0 && branch_older_load_rs[0]) &&
        !(request_rs.branch1 && branch_older_load_rs[1]);
    choice_rs.branch0 = request_rs.branch0 && !choice_rs.replay &&
        (!request_rs.branch1 || !branch1_first_rs);
    choice_rs.branch1 = request_rs.branch1 && !choice_rs.replay &&
        (!request_rs.branch0 || branch1_first_rs);

    oldest_committed_rs = (choice_rs.replay && replay_committed_rs) ||
        (choice_rs.branch0 && branch_committed_rs[0]) ||
        (choice_rs.branch1 && branch_committed_rs[1]);
    oldest_before_exc_rs = (choice_rs.replay && load_older_exc_rs) ||
        (choice_rs.branch0 && branch_older_exc_rs[0]) ||
        (choice_rs.branch1 && branch_older_exc_rs[1]);
    oldest_wins_rs = oldest_committed_rs && (!request_rs.exception || oldest_before_exc_rs);

    committed_kind_rs = request_rs.serial || request_rs.irq || request_rs.trap ||
        request_rs.head_replay || (request_rs.exception && !oldest_wins_rs);

    choice_rs.serial = request_rs.serial;
    choice_rs.irq = request_rs.irq && !request_rs.serial;
    choice_rs.trap = request_rs.trap && !request_rs.serial && !request_rs.irq;
    choice_rs.head_replay = request_rs.head_replay && !request_rs.serial && !request_rs.irq;
    choice_rs.exception = request_rs.exception && !request_rs.serial && !request_rs.irq &&
        !oldest_wins_rs;
    if (committed_kind_rs) begin
      choice_rs.replay  = 1'b0;
      choice_rs.branch0 = 1'b0;
      choice_rs.branch1 = 1'b0;
    end

    head_restore_rs = choice_rs.irq || choice_rs.trap || choice_rs.head_replay ||
        choice_rs.exception;
    branch_choice_rs = {choice_rs.branch1, choice_rs.branch0};
    bound_choice_rs = branch_choice_rs & {resolve_rs[1].bound, resolve_rs[0].bound};
  end

  // Mark the load unless a restore of this cycle flushes it
  //
  // The winner never has a younger restore point than any other request, so the load is
  // flushed exactly when some request reaches it. Testing the requests on their registered ids
  // keeps the flush id and the load's lookup off the mark.
  always_comb begin
    for (int b = 0; b < NUM_BRANCH_PORTS; b++) begin
      branch_flushes_load_rs[b] = !resolve_rs[b].bound ? branch_older_load_rs[b] :
          (resolve_rs[b].bound_pt.committed ||
           !rob_at_or_after(resolve_rs[b].bound_pt.rob, violation_rs.rob));
    end
    mark_flushed_rs = request_rs.serial || request_rs.irq || request_rs.trap ||
        request_rs.head_replay || request_rs.exception ||
        (request_rs.branch0 && branch_flushes_load_rs[0]) ||
        (request_rs.branch1 && branch_flushes_load_rs[1]);

    mark_rs = '0;
    mark_rs.valid = mark_request_rs && !mark_flushed_rs;
    mark_rs.rob = violation_rs.rob;
    mark_rs.precise = violation_rs.precise;
  end

  // Compute the flush ids of every candidate in parallel
  always_comb begin
    for (int b = 0; b < NUM_BRANCH_PORTS; b++) begin
      branch_next_rs[b] = rob_add(resolve_rs[b].rob, 1, CFG.rob_entries);
      bound_next_rs[b]  = rob_add(resolve_rs[b].bound_pt.rob, 1, CFG.rob_entries);
    end
    for (int c = 0; c < MAX_SLOTS; c++) begin
      slot_next_rs[c] = rob_add(rob_rcv_slot_rob_rs[c], 1, CFG.rob_entries);
    end
    serial_next_rs = rob_add(serial_rs.rob, 1, CFG.rob_entries);
  end

  // Select the restore point of the load
  always_comb begin
    replay_next_rs = '0;
    for (int c = 0; c < MAX_SLOTS; c++) begin
      if (rob_rcv_slot_rs[NUM_BRANCH_PORTS] == CKPT_W'(c)) begin
        replay_next_rs = slot_next_rs[c];
      end
    end
  end

  // Build the restore command from the one-hot choice
  always_comb begin
    restore_rs = '0;
    restore_rs.valid = |request_rs;

    // Kind
    restore_rs.kind = RK_MISPREDICT;
    if (bound_choice_rs != '0) restore_rs.kind = RK_BOUND;
    if (choice_rs.serial) restore_rs.kind = RK_SERIAL;
    if (choice_rs.irq) restore_rs.kind = RK_INTERRUPT;
    if (choice_rs.trap) restore_rs.kind = RK_TRAP;
    if (choice_rs.exception) restore_rs.kind = RK_EXCEPTION;
    if (choice_rs.replay || choice_rs.head_replay) restore_rs.kind = RK_REPLAY;

    // Checkpoint slot
    restore_rs.slot = ({CKPT_W{choice_rs.branch0}} & rob_rcv_slot_rs[0]) |
        ({CKPT_W{choice_rs.branch1}} & rob_rcv_slot_rs[1]) |
        ({CKPT_W{choice_rs.replay}} & rob_rcv_slot_rs[NUM_BRANCH_PORTS]) |
        ({CKPT_W{choice_rs.serial}} & serial_rs.slot) |
        ({CKPT_W{head_restore_rs}} & rat_rcv_committed_rt);

    // Retirement map in precise mode
    restore_rs.retire_map = precise_rt.valid &&
        (choice_rs.serial || choice_rs.irq || choice_rs.trap || choice_rs.head_replay ||
         (choice_rs.replay && replay_committed_rs) ||
         (choice_rs.branch0 && branch_committed_rs[0]) ||
         (choice_rs.branch1 && branch_committed_rs[1]));

    // Oldest flushed micro-op
    for (int b = 0; b < NUM_BRANCH_PORTS; b++) begin
      if (branch_choice_rs[b]) begin
        if (!resolve_rs[b].bound) begin
          restore_rs.flush_rob = branch_next_rs[b];
        end else if (branch_committed_rs[b]) begin
          restore_rs.flush_rob = rob_all_head_rt;
        end else begin
          restore_rs.flush_rob = bound_next_rs[b];
        end
      end
    end
    restore_rs.flush_rob = restore_rs.flush_rob |
        ({$bits(rob_id_t) {choice_rs.replay && !replay_committed_rs}} & replay_next_rs) |
        ({$bits(rob_id_t) {choice_rs.serial}} & serial_next_rs) |
        ({$bits(rob_id_t) {head_restore_rs || (choice_rs.replay && replay_committed_rs)}} &
         rob_all_head_rt);
  end

  assign rcv_all_restore_rs = restore_rs;

  // Find the first checkpoint taken after precise mode began
  always_comb begin
    committed_next_rs = slot_after(rat_rcv_committed_rt);

    precise_commit_rt = 1'b0;
    for (int k = 0; k < MAX_REGION_ENDS; k++) begin
      if (rob_all_commit_rt.valid[k] && rob_all_commit_rt.slot[k] == precise_rt.slot) begin
        precise_commit_rt = 1'b1;
      end
    end
  end

  // Enter precise mode with the exception restore and leave it on a trap or commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      precise_rt <= '0;
    end else if (choice_rs.exception) begin
      precise_rt.valid <= 1'b1;
      precise_rt.slot  <= committed_next_rs;
    end else if (precise_rt.valid && (choice_rs.trap || choice_rs.irq || precise_commit_rt)) begin
      precise_rt.valid <= 1'b0;
    end
  end

  assign rcv_all_precise_rt = precise_rt.valid;
  assign rcv_lsu_precise_rt = precise_rt.valid;

  // Order loads after a replay until the region that follows the restored checkpoint retires
  //
  // A replay restores the load's bound checkpoint, which also flushes the store that found the
  // violation. Both run again with the same timing, so without this the same violation can
  // repeat for ever. While the mode is on, a load issues only once every older micro-op has
  // completed.
  always_comb begin
    replay_next_slot_rs = slot_after(restore_rs.slot);

    order_commit_rt = 1'b0;
    for (int k = 0; k < MAX_REGION_ENDS; k++) begin
      if (rob_all_commit_rt.valid[k] && rob_all_commit_rt.slot[k] == order_rt.slot) begin
        order_commit_rt = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_rt <= '0;
    end else if (choice_rs.replay) begin
      order_rt.valid <= 1'b1;
      order_rt.slot  <= replay_next_slot_rs;
    end else if (order_rt.valid && order_commit_rt) begin
      order_rt.valid <= 1'b0;
    end
  end

  assign rcv_iq_order_rt = order_rt.valid;

  // Register the flush and trap outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_valid_rs <= 1'b0;
      flush_kind_rs <= RK_MISPREDICT;
      flush_rob_rs <= '0;
      flush_branch_rob_rs <= '0;
      flush_branch_ftag_rs <= '0;
      trap_rs <= '0;
    end else begin
      flush_valid_rs <= restore_rs.valid;
      if (restore_rs.valid) begin
        flush_kind_rs <= restore_rs.kind;
        flush_rob_rs <= restore_rs.flush_rob;
        flush_branch_rob_rs <= bound_choice_rs[0] ? resolve_rs[0].rob :
            bound_choice_rs[1] ? resolve_rs[1].rob : '0;
        flush_branch_ftag_rs <= bound_choice_rs[0] ? resolve_rs[0].ftag :
            bound_choice_rs[1] ? resolve_rs[1].ftag : '0;
      end
      trap_rs.valid <= choice_rs.trap || choice_rs.irq;
      if (choice_rs.trap || choice_rs.irq) begin
        trap_rs.interrupt <= choice_rs.irq;
        trap_rs.cause <= choice_rs.trap ? rob_rcv_exc_rt.cause : '0;
        trap_rs.ftag <= choice_rs.trap ? rob_rcv_exc_rt.ftag : rob_rcv_head_ftag_rt;
      end
    end
  end

  // Register whether this restore flushes the head
  //
  // Nothing retires in a restore cycle, so the head of the flush cycle is the head of this
  // one. Comparing it here keeps the head id, with its fan-out inside the ROB, out of the
  // restore decision of the next cycle and so out of the retire and commit paths behind it.
  assign head_flushed_next = restore_rs.valid && rob_at_or_after(rob_all_head_rt, restore_rs.flush_rob);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_flushed_rs <= 1'b0;
    end else begin
      head_flushed_rs <= head_flushed_next;
    end
  end

  // Take the tails from dispatch in the flush cycle
  always_comb begin
    rcv_fe_flush_rs.valid = flush_valid_rs;
    rcv_fe_flush_rs.kind = flush_kind_rs;
    rcv_fe_flush_rs.rob = flush_rob_rs;
    rcv_fe_flush_rs.lq_tail = flush_valid_rs ? dsp_rcv_lq_tail_rs : '0;
    rcv_fe_flush_rs.sq_tail = flush_valid_rs ? dsp_rcv_sq_tail_rs : '0;
    rcv_fe_flush_rs.branch_rob = flush_valid_rs ? flush_branch_rob_rs : '0;
    rcv_fe_flush_rs.branch_ftag = flush_valid_rs ? flush_branch_ftag_rs : '0;
  end

  assign rcv_fe_trap_rs = trap_rs;

  assign rcv_rob_mark_rs = mark_rs;

endmodule
