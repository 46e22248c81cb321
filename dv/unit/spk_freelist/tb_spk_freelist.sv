// Freelist unit testbench

`timescale 1ns / 1ps

module tb_spk_freelist;
  import spk_pkg::*;

  localparam cfg_t CFG = CFG_SERVER;
  localparam int SLOTS = CFG.ckpt_slots;
  localparam int LREGS = CFG.lregs;
  localparam int ROB_SIZE = CFG.rob_entries;
  localparam int CYCLES = 40000;
  localparam int FILE_INT = 0;
  localparam int FILE_FP = 1;

  // Micro-op as the model sees it
  typedef struct {
    longint seq;
    int     file;
    int     lreg;
    int     dst;
    int     prev;
    bit     elim;
    bit     move;
    int     src;
    int     bound;
    bit     ckpt_valid;
    int     ckpt;
  } op_t;

  // Decode-queue entry waiting for RN1
  typedef struct {
    int file;
    int lreg;
    bit ckpt;
    bit elim;
    bit move;
    int src;
    int const_idx;
  } pending_t;

  typedef int map_t[2][32];
  typedef int counts_t[2][NUM_BANKS];

  logic                                     clk;
  logic                                     rst_n;
  rclass_e      [DEC_WIDTH-1:0]             rat_fl_req_rn1;
  logic         [DEC_WIDTH-1:0][PREG_W-1:0] fl_rat_preg_rn1;
  logic         [DEC_WIDTH-1:0]             fl_rat_avail_rn1;
  logic         [DEC_WIDTH-1:0]             rat_fl_take_rn1;
  logic         [DEC_WIDTH-1:0][CKPT_W-1:0] rat_fl_bound_rn1;
  ren_uop_t     [DEC_WIDTH-1:0]             rat_all_group_rn2;
  logic                                     arb_rat_stall_rn2;
  close_t                                   rat_fl_close_rn2;
  retire_t      [RET_WIDTH-1:0]             rob_all_retire_rt;
  ckpt_commit_t                             rob_all_commit_rt;
  logic         [   CKPT_W-1:0]             rat_rcv_committed_rt;
  logic         [MAX_PREGS-1:0]             live_fl_int_retire_map_rt;
  logic         [MAX_PREGS-1:0]             live_fl_fp_retire_map_rt;
  logic         [MAX_PREGS-1:0]             shr_all_int_free_rt;
  logic         [MAX_PREGS-1:0]             shr_all_fp_free_rt;
  logic         [NUM_BANKS-1:0][BANK_NAMES_W-1:0] rat_fl_int_names_rt;
  logic         [NUM_BANKS-1:0][BANK_NAMES_W-1:0] rat_fl_fp_names_rt;
  restore_t                                 rcv_all_restore_rs;

  spk_freelist #(
      .CFG(CFG)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rat_fl_req_rn1           (rat_fl_req_rn1),
      .fl_rat_preg_rn1          (fl_rat_preg_rn1),
      .fl_rat_avail_rn1         (fl_rat_avail_rn1),
      .rat_fl_take_rn1          (rat_fl_take_rn1),
      .rat_fl_bound_rn1         (rat_fl_bound_rn1),
      .rat_all_group_rn2        (rat_all_group_rn2),
      .arb_rat_stall_rn2        (arb_rat_stall_rn2),
      .rat_fl_close_rn2         (rat_fl_close_rn2),
      .rob_all_retire_rt        (rob_all_retire_rt),
      .rob_all_commit_rt        (rob_all_commit_rt),
      .rat_rcv_committed_rt     (rat_rcv_committed_rt),
      .live_fl_int_retire_map_rt(live_fl_int_retire_map_rt),
      .live_fl_fp_retire_map_rt (live_fl_fp_retire_map_rt),
      .shr_all_int_free_rt      (shr_all_int_free_rt),
      .shr_all_fp_free_rt       (shr_all_fp_free_rt),
      .rat_fl_int_names_rt      (rat_fl_int_names_rt),
      .rat_fl_fp_names_rt       (rat_fl_fp_names_rt),
      .rcv_all_restore_rs       (rcv_all_restore_rs)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Model state
  int       file_size               [    2];
  bit       free_m                  [    2] [MAX_PREGS];
  map_t     map_rename;
  map_t     map_fired;
  map_t     map_retire;
  map_t     saved_map               [SLOTS];
  longint   slot_seq                [SLOTS];
  int       committed;
  int       tail;
  bit       region_retired;
  op_t      rob                     [    $];
  op_t      rn2                     [    $];
  pending_t pending                 [    $];
  longint   next_seq;
  counts_t  counts_prev;
  bit       alloc_m                 [    2] [    SLOTS] [MAX_PREGS];
  bit       pending_m               [    2] [MAX_PREGS];

  // Knobs for the directed phases
  bit       knob_restore;
  bit       knob_take;
  int       knob_retire_max;
  int       knob_ckpt_pct;
  int       knob_force_restore;
  int       knob_restore_permille;
  int       knob_int_pct;
  int       knob_fp_pct;
  int       knob_const_pct;
  int       knob_move_pct;
  bit       knob_full;
  int       knob_force_slot;

  // Plan of the current cycle
  int       plan_restore;
  int       plan_slot;
  int       plan_retire;
  int       plan_take;
  int       plan_commits;
  bit       plan_fire;
  bit       plan_close;
  op_t      plan_taken              [    $];
  op_t      retired_ops             [    $];
  bit       shared_m                [    2] [MAX_PREGS];
  counts_t  counts_start;

  // Statistics
  int       stat_ops;
  int       stat_retired;
  int       stat_restores;
  int       stat_retire_map;
  int       stat_closes;
  int       stat_ckpts;
  int       stat_short;
  int       stat_commits;
  int       stat_three;
  int       stat_three_reuse;
  int       stat_three_restores;
  int       stat_const_renamed;
  int       stat_const_dst_retired;
  int       stat_const_prev_retired;
  int       stat_const_over_const;
  int       stat_retire_map_consts;
  int       stat_moves;
  int       stat_move_consts;
  int       stat_shared_frees;
  int       stat_pending_restores;
  int       stat_pending_retire_map;
  int       cycle;

  function automatic void fail(input string message);
    $display("TEST FAILED: %s (cycle %0d)", message, cycle);
    $fatal(1, message);
  endfunction

  function automatic int urange(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic rclass_e file_class(input int file);
    if (file == FILE_INT) return RC_INT;
    if (file == FILE_FP) return RC_FP;
    return RC_NONE;
  endfunction

  // Constants sit just above the registers of each file
  function automatic bit is_const(input int file, input int preg);
    return (file == FILE_INT || file == FILE_FP) && preg >= file_size[file];
  endfunction

  function automatic int const_count(input int file);
    return (file == FILE_INT) ? NUM_INT_CONSTS : NUM_FP_CONSTS;
  endfunction

  function automatic int map_consts(input map_t map, input int file);
    int names;
    names = 0;
    for (int l = 0; l < LREGS; l++) names += is_const(file, map[file][l]);
    return names;
  endfunction

  function automatic bit consts_reach(input map_t map, input int int_names, input int fp_names);
    return map_consts(map, FILE_INT) >= int_names && map_consts(map, FILE_FP) >= fp_names;
  endfunction

  function automatic int slot_after(input int slot);
    return (slot == SLOTS - 1) ? 0 : slot + 1;
  endfunction

  function automatic int ring_used();
    return (tail > committed) ? tail - committed : tail + SLOTS - committed;
  endfunction

  function automatic counts_t counts_of(input map_t map);
    counts_t counts;
    for (int f = 0; f < 2; f++) begin
      for (int b = 0; b < NUM_BANKS; b++) counts[f][b] = 0;
      for (int l = 0; l < LREGS; l++) begin
        if (!is_const(f, map[f][l])) counts[f][map[f][l]%NUM_BANKS]++;
      end
    end
    return counts;
  endfunction

  // Reset state of the model
  task automatic model_reset();
    file_size[FILE_INT] = CFG.int_pregs;
    file_size[FILE_FP]  = CFG.fp_pregs;
    for (int f = 0; f < 2; f++) begin
      for (int p = 0; p < MAX_PREGS; p++) free_m[f][p] = (p >= LREGS) && (p < file_size[f]);
      for (int l = 0; l < LREGS; l++) begin
        map_rename[f][l] = l;
        map_fired[f][l]  = l;
        map_retire[f][l] = l;
      end
    end
    for (int j = 0; j < SLOTS; j++) begin
      saved_map[j] = map_rename;
      slot_seq[j]  = -1;
    end
    committed = 0;
    tail = 1;
    region_retired = 1'b0;
    rob.delete();
    rn2.delete();
    pending.delete();
    next_seq = 0;
    counts_prev = counts_of(map_fired);
    for (int f = 0; f < 2; f++) begin
      for (int j = 0; j < SLOTS; j++) for (int p = 0; p < MAX_PREGS; p++) alloc_m[f][j][p] = 1'b0;
      for (int p = 0; p < MAX_PREGS; p++) begin
        pending_m[f][p] = 1'b0;
        shared_m[f][p]  = 1'b0;
      end
    end
  endtask

  // Keep six micro-ops waiting in the decode queue
  task automatic refill_pending();
    while (pending.size() < DEC_WIDTH) begin
      pending_t entry;
      int pick;
      pick = urange(0, 99);
      entry.file = (pick < knob_int_pct) ? FILE_INT :
          (pick < knob_int_pct + knob_fp_pct) ? FILE_FP : 2;
      entry.lreg = (entry.file == FILE_INT) ? urange(1, LREGS - 1) : urange(0, LREGS - 1);
      entry.ckpt = (urange(0, 99) < knob_ckpt_pct);
      // Eliminated micro-ops never take a checkpoint of their own
      entry.elim = (entry.file != 2) && !entry.ckpt && (urange(0, 99) < knob_const_pct);
      entry.const_idx = (entry.file != 2) ? urange(0, const_count(entry.file) - 1) : 0;
      // A move names the register of its source and requests nothing
      entry.move = (entry.file != 2) && !entry.ckpt && !entry.elim &&
          (urange(0, 99) < knob_move_pct);
      entry.src = (entry.file == FILE_INT) ? urange(1, LREGS - 1) : urange(0, LREGS - 1);
      pending.push_back(entry);
    end
  endtask

  // Rename slot that asks the freelist for a register
  function automatic int request_file(input int s, input int present);
    if (s >= present || pending[s].elim || pending[s].move) return 2;
    return pending[s].file;
  endfunction

  // Check the offers of RN1 against the model and return the number of slots that can go
  function automatic int check_offers(input int present);
    int ordinal[2];
    int picks[2];
    int assigned_count[2];
    int assigned_bank[2][DEC_WIDTH];
    bit bank_pick[2][NUM_BANKS];
    int go;
    go = present;
    for (int f = 0; f < 2; f++) begin
      ordinal[f] = 0;
      picks[f] = 0;
      assigned_count[f] = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_pick[f][b] = 1'b0;
        for (int p = b; p < file_size[f]; p += NUM_BANKS) bank_pick[f][b] |= free_m[f][p];
        if (bank_pick[f][b]) picks[f]++;
      end
    end
    for (int s = 0; s < DEC_WIDTH; s++) begin
      int f;
      bit expect_avail;
      f = request_file(s, present);
      if (f == 2) begin
        if (!fl_rat_avail_rn1[s])
          fail($sformatf("slot %0d requests nothing but is not available", s));
        continue;
      end
      expect_avail = ordinal[f] < picks[f];
      if (fl_rat_avail_rn1[s] !== expect_avail) begin
        fail($sformatf(
             "slot %0d file %0d: avail %0b, model expects %0b (%0d banks with a pick)",
             s,
             f,
             fl_rat_avail_rn1[s],
             expect_avail,
             picks[f]
             ));
      end
      if (expect_avail) begin
        int preg;
        int bank;
        preg = int'(fl_rat_preg_rn1[s]);
        bank = preg % NUM_BANKS;
        if (preg >= file_size[f] || !free_m[f][preg]) begin
          fail($sformatf("slot %0d file %0d offered register %0d, which is not free", s, f, preg));
        end
        for (int k = 0; k < assigned_count[f]; k++) begin
          if (assigned_bank[f][k] == bank) fail($sformatf("slot %0d repeats bank %0d", s, bank));
          if (counts_prev[f][assigned_bank[f][k]] > counts_prev[f][bank]) begin
            fail($sformatf(
                 "slot %0d bank %0d has fewer mapped registers than earlier bank %0d",
                 s,
                 bank,
                 assigned_bank[f][k]
                 ));
          end
        end
        assigned_bank[f][assigned_count[f]] = bank;
        assigned_count[f]++;
      end else if (go > s) begin
        go = s;
      end
      ordinal[f]++;
    end
    // Banks passed over must not have fewer mapped registers than the ones used
    for (int f = 0; f < 2; f++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        bit used;
        used = 1'b0;
        for (int k = 0; k < assigned_count[f]; k++) used |= (assigned_bank[f][k] == b);
        if (!bank_pick[f][b] || used) continue;
        for (int k = 0; k < assigned_count[f]; k++) begin
          if (counts_prev[f][b] < counts_prev[f][assigned_bank[f][k]]) begin
            fail($sformatf(
                 "file %0d skipped bank %0d (%0d mapped) for bank %0d (%0d mapped)",
                 f,
                 b,
                 counts_prev[f][b],
                 assigned_bank[f][k],
                 counts_prev[f][assigned_bank[f][k]]
                 ));
          end
        end
      end
    end
    return go;
  endfunction

  // Choose this cycle's events and drive them
  task automatic plan_and_drive();
    int present;
    int go;
    int ckpts;
    int young;
    int limit;

    counts_start = counts_of(map_fired);
    refill_pending();

    // Restore
    plan_restore = 0;
    plan_slot = 0;
    if (knob_force_restore != 0) begin
      plan_restore = knob_force_restore;
      plan_slot = (knob_force_slot >= 0) ? knob_force_slot : committed;
      knob_force_restore = 0;
      knob_force_slot = -1;
    end else if (knob_restore && urange(0, 999) < knob_restore_permille) begin
      if (urange(0, 99) < 80) begin
        int unfired;
        // Checkpoints of the group still in RN2 cannot be restored yet
        unfired = 0;
        foreach (rn2[s]) unfired += rn2[s].ckpt_valid;
        plan_restore = 1;
        plan_slot = (committed + urange(0, ring_used() - 1 - unfired)) % SLOTS;
      end else begin
        plan_restore = 2;
      end
    end
    if (plan_restore == 1 && plan_slot == committed && region_retired) plan_restore = 2;

    // Retire a prefix of the ROB, older than the restored checkpoint
    limit = urange(0, knob_retire_max);
    if (limit > rob.size()) limit = rob.size();
    plan_retire = 0;
    ckpts = 0;
    // Nothing retires in a restore cycle
    if (plan_restore != 0) limit = 0;
    for (int k = 0; k < limit; k++) begin
      if (rob[k].ckpt_valid && ckpts == MAX_REGION_ENDS) break;
      if (rob[k].ckpt_valid) ckpts++;
      plan_retire++;
    end

    plan_commits = ckpts;
    arb_rat_stall_rn2 = !knob_full && (urange(0, 99) < 25);
    plan_fire = (rn2.size() != 0) && !arb_rat_stall_rn2 && (plan_restore == 0);

    // Drive the retire, commit and restore ports
    rob_all_commit_rt = '0;
    ckpts = 0;
    for (int k = 0; k < RET_WIDTH; k++) begin
      rob_all_retire_rt[k] = retire_t'({$urandom, $urandom});
      rob_all_retire_rt[k].valid = 1'b0;
      if (k < plan_retire) begin
        rob_all_retire_rt[k].valid = 1'b1;
        rob_all_retire_rt[k].move = rob[k].move;
        rob_all_retire_rt[k].dst.rclass = file_class(rob[k].file);
        rob_all_retire_rt[k].dst.idx = PREG_W'(rob[k].dst);
        rob_all_retire_rt[k].dst_lreg = LREG_W'(rob[k].lreg);
        rob_all_retire_rt[k].prev = PREG_W'(rob[k].prev);
        if (rob[k].ckpt_valid) begin
          rob_all_commit_rt.valid[ckpts] = 1'b1;
          rob_all_commit_rt.slot[ckpts]  = CKPT_W'(rob[k].ckpt);
          ckpts++;
        end
      end
    end
    rat_rcv_committed_rt = CKPT_W'(committed);
    for (int p = 0; p < MAX_PREGS; p++) begin
      live_fl_int_retire_map_rt[p] = 1'b0;
      live_fl_fp_retire_map_rt[p]  = 1'b0;
    end
    // The live masks have no row for a constant. The column keeps a pending free
    // until the cycle in which it is applied.
    for (int l = 0; l < LREGS; l++) begin
      if (!is_const(FILE_INT, map_retire[FILE_INT][l])) begin
        live_fl_int_retire_map_rt[map_retire[FILE_INT][l]] = 1'b1;
      end
      if (!is_const(FILE_FP, map_retire[FILE_FP][l])) begin
        live_fl_fp_retire_map_rt[map_retire[FILE_FP][l]] = 1'b1;
      end
    end
    begin
      counts_t names;
      names = counts_of(map_retire);
      for (int b = 0; b < NUM_BANKS; b++) begin
        rat_fl_int_names_rt[b] = BANK_NAMES_W'(names[FILE_INT][b]);
        rat_fl_fp_names_rt[b]  = BANK_NAMES_W'(names[FILE_FP][b]);
      end
    end
    for (int p = 0; p < MAX_PREGS; p++) begin
      shr_all_int_free_rt[p] = pending_m[FILE_INT][p];
      shr_all_fp_free_rt[p]  = pending_m[FILE_FP][p];
      live_fl_int_retire_map_rt[p] |= pending_m[FILE_INT][p];
      live_fl_fp_retire_map_rt[p] |= pending_m[FILE_FP][p];
    end
    rcv_all_restore_rs = restore_t'($urandom);
    rcv_all_restore_rs.valid = (plan_restore != 0);
    rcv_all_restore_rs.retire_map = (plan_restore == 2);
    rcv_all_restore_rs.slot = CKPT_W'(plan_slot);

    // Drive the group in RN2
    for (int s = 0; s < DEC_WIDTH; s++) begin
      rat_all_group_rn2[s] = '0;
      if (s < rn2.size()) begin
        rat_all_group_rn2[s].valid = 1'b1;
        rat_all_group_rn2[s].elim = rn2[s].elim || rn2[s].move;
        rat_all_group_rn2[s].move = rn2[s].move;
        rat_all_group_rn2[s].dst.rclass = file_class(rn2[s].file);
        rat_all_group_rn2[s].dst.idx = PREG_W'(rn2[s].dst);
        rat_all_group_rn2[s].dst_lreg = LREG_W'(rn2[s].lreg);
        rat_all_group_rn2[s].prev = PREG_W'(rn2[s].prev);
        rat_all_group_rn2[s].ckpt_valid = rn2[s].ckpt_valid;
        rat_all_group_rn2[s].ckpt = CKPT_W'(rn2[s].ckpt);
        rat_all_group_rn2[s].bound = CKPT_W'(rn2[s].bound);
      end
    end

    // Present the decode-queue head and read the offers
    present = (knob_full || urange(0, 99) < 80) ? DEC_WIDTH : urange(0, DEC_WIDTH);
    for (int s = 0; s < DEC_WIDTH; s++) begin
      rat_fl_req_rn1[s]   = file_class(request_file(s, present));
      rat_fl_take_rn1[s]  = 1'b0;
      rat_fl_bound_rn1[s] = CKPT_W'($urandom);
    end
    #1;
    go = check_offers(present);
    if (go < present) stat_short++;

    // Take a prefix that fits the ROB and the checkpoint ring
    plan_take = 0;
    plan_taken.delete();
    if (knob_take && plan_restore == 0 && (rn2.size() == 0 || plan_fire)) begin
      int room;
      int ring_room;
      room = ROB_SIZE - rob.size() - rn2.size() + plan_retire;
      // Offer the slots that this cycle's commits free as well
      ring_room = SLOTS - ring_used() + plan_commits;
      if (!knob_full && urange(0, 99) < 30) go = urange(0, go);
      ckpts = 0;
      young = (tail == 0) ? SLOTS - 1 : tail - 1;
      for (int s = 0; s < go && s < room; s++) begin
        op_t op;
        if (pending[s].ckpt && (ckpts == MAX_CKPT_PER_GROUP || ckpts == ring_room)) break;
        op.seq = next_seq + s;
        op.file = pending[s].file;
        op.lreg = pending[s].lreg;
        op.elim = pending[s].elim;
        op.move = pending[s].move;
        op.src = pending[s].src;
        op.dst = (op.file == 2 || op.move) ? 0 :
            op.elim ? file_size[op.file] + pending[s].const_idx : int'(fl_rat_preg_rn1[s]);
        op.prev = 0;
        op.bound = young;
        op.ckpt_valid = pending[s].ckpt;
        op.ckpt = 0;
        if (op.ckpt_valid) begin
          op.ckpt = (young == SLOTS - 1) ? 0 : young + 1;
          young   = op.ckpt;
          ckpts++;
        end
        rat_fl_take_rn1[s]  = 1'b1;
        rat_fl_bound_rn1[s] = CKPT_W'(op.bound);
        plan_taken.push_back(op);
        plan_take++;
      end
      if (ckpts == 3) begin
        stat_three++;
        if (ckpts > SLOTS - ring_used()) stat_three_reuse++;
      end
    end

    // Close the open region while rename is idle
    plan_close = (plan_take == 0) && (rn2.size() == 0) && (plan_restore == 0) &&
        (rob.size() > plan_retire) && !rob[rob.size()-1].ckpt_valid &&
        (ring_used() < SLOTS) && knob_take && (urange(0, 99) < 10);
    rat_fl_close_rn2.valid = plan_close;
    rat_fl_close_rn2.slot = plan_close ? CKPT_W'(tail) : CKPT_W'($urandom);
  endtask

  // Free a register in the model, which must not be free already. A constant
  // is never freed.
  task automatic model_free(input int file, input int preg, input string why);
    if (file == 2 || is_const(file, preg)) return;
    if (pending_m[file][preg]) fail($sformatf("%s frees pending register %0d", why, preg));
    if (free_m[file][preg])
      fail($sformatf("%s frees file %0d register %0d twice", why, file, preg));
    free_m[file][preg] = 1'b1;
  endtask

  // Apply the cycle to the model
  task automatic model_update();
    int committed_start;
    committed_start = committed;

    // Apply the frees that the retire of the previous cycle decided
    for (int f = 0; f < 2; f++) begin
      for (int p = 0; p < MAX_PREGS; p++) begin
        if (!pending_m[f][p]) continue;
        if (plan_restore == 1) stat_pending_restores++;
        if (plan_restore == 2) stat_pending_retire_map++;
        pending_m[f][p] = 1'b0;
        model_free(f, p, "pending free");
        for (int j = 0; j < SLOTS; j++) alloc_m[f][j][p] = 1'b0;
      end
    end

    // Drop the allocation vectors that a restore returns
    if (plan_restore == 2) begin
      for (int f = 0; f < 2; f++) begin
        for (int j = 0; j < SLOTS; j++) for (int p = 0; p < MAX_PREGS; p++) alloc_m[f][j][p] = 1'b0;
      end
    end
    // A restore of the committed slot returns every vector
    if (plan_restore == 1) begin
      int j;
      j = plan_slot;
      do begin
        for (int f = 0; f < 2; f++) for (int p = 0; p < MAX_PREGS; p++) alloc_m[f][j][p] = 1'b0;
        j = slot_after(j);
      end while (j != committed_start);
    end

    // Retire
    retired_ops.delete();
    for (int k = 0; k < plan_retire; k++) begin
      op_t op;
      op = rob.pop_front();
      retired_ops.push_back(op);
      if (op.file != 2) begin
        map_retire[op.file][op.lreg] = op.dst;
        stat_const_dst_retired += is_const(op.file, op.dst);
        stat_const_prev_retired += is_const(op.file, op.prev);
      end
      if (op.ckpt_valid) begin
        // The slot that stops being the committed one drops its vector
        for (int f = 0; f < 2; f++)
        for (int p = 0; p < MAX_PREGS; p++) alloc_m[f][committed][p] = 1'b0;
        committed = op.ckpt;
        region_retired = 1'b0;
        stat_commits++;
      end else begin
        region_retired = 1'b1;
      end
      stat_retired++;
    end

    // Free in the next cycle every previous mapping that has lost its last name
    for (int k = 0; k < plan_retire; k++) begin
      op_t op;
      bit named;
      op = retired_ops[k];
      if (op.file == 2 || is_const(op.file, op.prev)) continue;
      named = 1'b0;
      for (int l = 0; l < LREGS; l++) named |= (map_retire[op.file][l] == op.prev);
      if (!named) begin
        pending_m[op.file][op.prev] = 1'b1;
        stat_shared_frees += shared_m[op.file][op.prev];
        shared_m[op.file][op.prev] = 1'b0;
      end
    end

    // Fire
    if (plan_fire) begin
      foreach (rn2[s]) begin
        if (rn2[s].file != 2) map_fired[rn2[s].file][rn2[s].lreg] = rn2[s].dst;
        stat_const_over_const += rn2[s].elim && is_const(rn2[s].file, rn2[s].prev);
        rob.push_back(rn2[s]);
      end
      rn2.delete();
    end

    // Take
    for (int s = 0; s < plan_take; s++) begin
      op_t op;
      op = plan_taken[s];
      if (op.move) begin
        op.dst = map_rename[op.file][op.src];
        if (is_const(op.file, op.dst)) stat_move_consts++;
        else shared_m[op.file][op.dst] = 1'b1;
        stat_moves++;
      end
      if (op.file != 2 && !op.elim && !op.move) begin
        if (!free_m[op.file][op.dst]) fail($sformatf("allocated register %0d is not free", op.dst));
        free_m[op.file][op.dst] = 1'b0;
        alloc_m[op.file][op.bound][op.dst] = 1'b1;
      end
      if (op.file != 2) begin
        op.prev = map_rename[op.file][op.lreg];
        map_rename[op.file][op.lreg] = op.dst;
      end
      stat_const_renamed += op.elim;
      if (op.ckpt_valid) begin
        saved_map[op.ckpt] = map_rename;
        slot_seq[op.ckpt] = op.seq;
        tail = slot_after(op.ckpt);
        stat_ckpts++;
      end
      rn2.push_back(op);
      void'(pending.pop_front());
      stat_ops++;
    end
    next_seq += plan_take;

    // Close
    if (plan_close) begin
      rob[rob.size()-1].ckpt_valid = 1'b1;
      rob[rob.size()-1].ckpt = tail;
      saved_map[tail] = map_rename;
      slot_seq[tail] = rob[rob.size()-1].seq;
      tail = slot_after(tail);
      stat_closes++;
    end

    // Restore to a checkpoint: every micro-op after it is flushed
    if (plan_restore == 1) begin
      while (rob.size() != 0 && rob[rob.size()-1].seq > slot_seq[plan_slot]) begin
        op_t op;
        op = rob.pop_back();
        if (!op.move) model_free(op.file, op.dst, "restore");
      end
      foreach (rn2[s]) if (!rn2[s].move) model_free(rn2[s].file, rn2[s].dst, "restore");
      rn2.delete();
      pending.delete();
      map_rename = saved_map[plan_slot];
      map_fired = saved_map[plan_slot];
      tail = slot_after(plan_slot);
      stat_restores++;
    end

    // Restore to the retirement map: everything in flight is flushed
    if (plan_restore == 2) begin
      foreach (rob[k]) if (!rob[k].move) model_free(rob[k].file, rob[k].dst, "retirement-map restore");
      foreach (rn2[s]) if (!rn2[s].move) model_free(rn2[s].file, rn2[s].dst, "retirement-map restore");
      rob.delete();
      rn2.delete();
      pending.delete();
      map_rename = map_retire;
      map_fired = map_retire;
      saved_map[committed] = map_retire;
      tail = slot_after(committed);
      region_retired = 1'b0;
      stat_retire_map++;
      if (map_consts(map_retire, FILE_INT) != 0 && map_consts(map_retire, FILE_FP) != 0) begin
        stat_retire_map_consts++;
      end
    end

    counts_prev = counts_start;
  endtask

  // Compare the free vectors and counts of the design with the model
  task automatic compare_state();
    counts_t counts;
    counts = counts_of(map_fired);
    for (int p = 0; p < CFG.int_pregs; p++) begin
      if (dut.u_int.free_q[p] !== free_m[FILE_INT][p]) begin
        fail($sformatf(
             "integer register %0d free bit %0b, model %0b",
             p,
             dut.u_int.free_q[p],
             free_m[FILE_INT][p]
             ));
      end
    end
    for (int p = 0; p < CFG.fp_pregs; p++) begin
      if (dut.u_fp.free_q[p] !== free_m[FILE_FP][p]) begin
        fail($sformatf(
             "FP register %0d free bit %0b, model %0b", p, dut.u_fp.free_q[p], free_m[FILE_FP][p]));
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (int'(dut.u_int.count_q[b]) != counts[FILE_INT][b] ||
          int'(dut.u_fp.count_q[b]) != counts[FILE_FP][b]) begin
        fail($sformatf(
             "bank %0d mapped counts %0d/%0d, model %0d/%0d",
             b,
             dut.u_int.count_q[b],
             dut.u_fp.count_q[b],
             counts[FILE_INT][b],
             counts[FILE_FP][b]
             ));
      end
    end
    // Allocation vectors
    for (int j = 0; j < SLOTS; j++) begin
      for (int p = 0; p < CFG.int_pregs; p++) begin
        if (dut.u_int.alloc_q[j][p] !== alloc_m[FILE_INT][j][p]) begin
          fail($sformatf(
               "slot %0d allocation vector, integer register %0d: %0b, model %0b",
               j,
               p,
               dut.u_int.alloc_q[j][p],
               alloc_m[FILE_INT][j][p]
               ));
        end
      end
      for (int p = 0; p < CFG.fp_pregs; p++) begin
        if (dut.u_fp.alloc_q[j][p] !== alloc_m[FILE_FP][j][p]) begin
          fail($sformatf(
               "slot %0d allocation vector, FP register %0d: %0b, model %0b",
               j,
               p,
               dut.u_fp.alloc_q[j][p],
               alloc_m[FILE_FP][j][p]
               ));
        end
      end
    end

    // Saved counts of every checkpoint in use
    for (int n = 0, j = committed; n < ring_used(); n++, j = slot_after(j)) begin
      counts_t saved;
      // A checkpoint of the group in RN2 is written when the group fires
      if (rn2.size() != 0 && slot_seq[j] >= rn2[0].seq) continue;
      saved = counts_of(saved_map[j]);
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (int'(dut.u_int.saved_q[j][b]) != saved[FILE_INT][b] ||
            int'(dut.u_fp.saved_q[j][b]) != saved[FILE_FP][b]) begin
          fail($sformatf(
               "slot %0d bank %0d saved counts %0d/%0d, model %0d/%0d",
               j,
               b,
               dut.u_int.saved_q[j][b],
               dut.u_fp.saved_q[j][b],
               saved[FILE_INT][b],
               saved[FILE_FP][b]
               ));
        end
      end
    end
  endtask

  // Every register not named by the retirement map is free, and nothing else
  task automatic check_retire_map_free();
    for (int f = 0; f < 2; f++) begin
      bit named[MAX_PREGS];
      for (int p = 0; p < MAX_PREGS; p++) named[p] = 1'b0;
      for (int l = 0; l < LREGS; l++) named[map_retire[f][l]] = 1'b1;
      for (int p = 0; p < file_size[f]; p++) begin
        logic free_bit;
        free_bit = (f == FILE_INT) ? dut.u_int.free_q[p] : dut.u_fp.free_q[p];
        if (free_bit !== !named[p]) begin
          fail($sformatf(
               "after the retirement-map restore file %0d register %0d free bit %0b", f, p, free_bit
               ));
        end
      end
    end
  endtask

  task automatic run_cycle();
    @(negedge clk);
    plan_and_drive();
    @(posedge clk);
    #1;
    model_update();
    compare_state();
    cycle++;
  endtask

  // Trap in precise mode: a committed restore starts it, micro-ops of the committed
  // region retire one by one, and the trap restores the retirement map
  task automatic run_precise_trap();
    counts_t expected;
    $display("precise-mode trap: start at cycle %0d", cycle);
    knob_restore = 1'b0;
    knob_ckpt_pct = 15;
    knob_retire_max = 0;
    knob_take = 1'b1;
    if (region_retired) begin
      knob_force_restore = 2;
      run_cycle();
    end
    while (rob.size() < 40) run_cycle();
    knob_force_restore = 1;
    run_cycle();
    $display("precise-mode trap: committed checkpoint restored, %0d micro-ops in flight",
             rob.size() + rn2.size());

    knob_ckpt_pct = 0;
    while (rob.size() < 30) run_cycle();
    knob_take = 1'b0;
    knob_retire_max = 1;
    for (int n = 0; n < 200 && rob.size() > 8; n++) run_cycle();
    if (!region_retired) fail("precise-mode trap: no micro-op of the committed region retired");

    knob_retire_max = 0;
    knob_force_restore = 2;
    run_cycle();
    check_retire_map_free();
    expected = counts_of(map_retire);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (int'(dut.u_int.saved_q[committed][b]) != expected[FILE_INT][b] ||
          int'(dut.u_fp.saved_q[committed][b]) != expected[FILE_FP][b]) begin
        fail("precise-mode trap: committed slot counts differ from the retirement map");
      end
    end
    for (int j = 0; j < SLOTS; j++) begin
      if (dut.u_int.alloc_q[j] != '0 || dut.u_fp.alloc_q[j] != '0) begin
        fail($sformatf("precise-mode trap: allocation vector of slot %0d is not empty", j));
      end
    end
    $display("precise-mode trap: retirement map restored, free vectors match it");

    // Rename again and restore the committed checkpoint, which must match the retirement map
    knob_take = 1'b1;
    knob_ckpt_pct = 10;
    while (rob.size() < 20) run_cycle();
    knob_force_restore = 1;
    run_cycle();
    check_retire_map_free();
    $display(
        "precise-mode trap: committed restore after the trap frees only what the map does not name");
    knob_restore = 1'b1;
  endtask

  // Fill the retirement map with constants, restore it, and rename on from there
  task automatic run_const_maps();
    int saved_pct;
    int limit;
    counts_t expected;
    $display("constant maps: start at cycle %0d", cycle);
    saved_pct = knob_const_pct;
    knob_restore = 1'b0;
    knob_take = 1'b1;
    knob_retire_max = 6;
    knob_ckpt_pct = 10;
    knob_const_pct = 70;

    // Retire until half of each retirement map names constants, then restore it in the
    // cycle after a group retires
    limit = cycle + 3000;
    forever begin
      if (consts_reach(map_retire, LREGS / 2, LREGS / 2)) break;
      if (cycle > limit) fail("constant maps: the retirement map did not fill with constants");
      run_cycle();
    end
    while (rob.size() < 12) run_cycle();
    knob_force_restore = 2;
    run_cycle();
    check_retire_map_free();
    expected = counts_of(map_retire);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (int'(dut.u_int.saved_q[committed][b]) != expected[FILE_INT][b] ||
          int'(dut.u_fp.saved_q[committed][b]) != expected[FILE_FP][b]) begin
        fail("constant maps: committed slot counts differ from the retirement map");
      end
    end
    $display("constant maps: retirement map restored with %0d integer and %0d FP constants",
             map_consts(map_retire, FILE_INT), map_consts(map_retire, FILE_FP));

    // Rename every logical register to a constant and retire it all, so that no map
    // names a register but x0's
    knob_ckpt_pct = 0;
    knob_const_pct = 100;
    limit = cycle + 3000;
    forever begin
      if (consts_reach(map_rename, LREGS - 1, LREGS)) break;
      if (cycle > limit) fail("constant maps: some logical register still names a register");
      run_cycle();
    end
    knob_take = 1'b0;
    while (rob.size() != 0 || rn2.size() != 0) run_cycle();
    // The counts were compared with the model every cycle, so only the model is checked here
    if (!consts_reach(map_retire, LREGS - 1, LREGS)) begin
      fail("constant maps: the retirement map still names a register");
    end
    knob_force_restore = 2;
    run_cycle();
    check_retire_map_free();
    $display("constant maps: every name a constant, all registers but x0's free at cycle %0d",
             cycle);

    // Rename registers again from the empty banks
    knob_take = 1'b1;
    knob_ckpt_pct = 15;
    knob_const_pct = saved_pct;
    repeat (50) run_cycle();
    knob_restore = 1'b1;
  endtask

  // Groups of six with three checkpoints at every pattern of positions, each followed by a
  // restore of its first, second or third checkpoint
  task automatic run_three_ckpts();
    int patterns;
    patterns = 0;
    knob_restore = 1'b0;
    for (int mask = 0; mask < (1 << DEC_WIDTH); mask++) begin
      if ($countones(mask) != 3) continue;
      patterns++;
      for (int k = 0; k < 3; k++) begin
        int slots [$];
        int taken;

        // Flush, then rename a few random groups ahead of the pattern
        knob_take = 1'b0;
        knob_retire_max = 0;
        knob_force_restore = 2;
        run_cycle();
        knob_take = 1'b1;
        knob_ckpt_pct = 20;
        repeat (urange(0, 3)) run_cycle();

        // Take the pattern as one group with RN2 free or firing
        knob_take = 1'b0;
        knob_full = 1'b1;
        run_cycle();
        pending.delete();
        for (int s = 0; s < DEC_WIDTH; s++) begin
          pending_t entry;
          entry.file = urange(0, 2);
          entry.lreg = (entry.file == FILE_INT) ? urange(1, LREGS - 1) : urange(0, LREGS - 1);
          entry.ckpt = mask[s];
          entry.elim = !entry.ckpt && (entry.file != 2) && (urange(0, 99) < knob_const_pct);
          entry.const_idx = (entry.file != 2) ? urange(0, const_count(entry.file) - 1) : 0;
          pending.push_back(entry);
        end
        knob_take = 1'b1;
        taken = stat_ops;
        run_cycle();
        if (stat_ops - taken != DEC_WIDTH)
          fail($sformatf("pattern %b: group not taken whole", mask));
        foreach (rn2[s]) if (rn2[s].ckpt_valid) slots.push_back(rn2[s].ckpt);
        if (slots.size() != 3) fail($sformatf("pattern %b: %0d checkpoints", mask, slots.size()));

        // Fire, then restore the chosen checkpoint
        knob_take = 1'b0;
        run_cycle();
        knob_force_restore = 1;
        knob_force_slot = slots[k];
        run_cycle();
        knob_full = 1'b0;
        stat_three_restores++;
      end
    end
    $display("three checkpoints a group: %0d patterns, %0d restores checked at cycle %0d",
             patterns, stat_three_restores, cycle);
    knob_take = 1'b1;
    knob_restore = 1'b1;
    knob_retire_max = 6;
    knob_ckpt_pct = 15;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_spk_freelist: seed %0d, %0d cycles", seed, CYCLES);

    model_reset();
    cycle = 0;
    knob_restore = 1'b1;
    knob_take = 1'b1;
    knob_retire_max = 6;
    knob_ckpt_pct = 15;
    knob_force_restore = 0;
    knob_force_slot = -1;
    knob_full = 1'b0;
    knob_restore_permille = 20;
    knob_int_pct = 45;
    knob_fp_pct = 30;
    knob_const_pct = 12;
    knob_move_pct = 12;
    rst_n = 1'b0;
    for (int s = 0; s < DEC_WIDTH; s++) rat_fl_req_rn1[s] = RC_NONE;
    rat_fl_take_rn1 = '0;
    rat_fl_bound_rn1 = '0;
    rat_all_group_rn2 = '0;
    rat_fl_close_rn2 = '0;
    arb_rat_stall_rn2 = 1'b0;
    rob_all_retire_rt = '0;
    rob_all_commit_rt = '0;
    rat_rcv_committed_rt = '0;
    live_fl_int_retire_map_rt = '0;
    live_fl_fp_retire_map_rt = '0;
    shr_all_int_free_rt = '0;
    shr_all_fp_free_rt = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      rat_fl_int_names_rt[b] = BANK_NAMES_W'(counts_prev[FILE_INT][b]);
      rat_fl_fp_names_rt[b]  = BANK_NAMES_W'(counts_prev[FILE_FP][b]);
    end
    rcv_all_restore_rs = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    compare_state();
    $display("reset state matches the model");

    run_precise_trap();
    run_three_ckpts();
    run_const_maps();

    while (cycle < CYCLES) begin
      // Alternate phases that drain the registers with phases that fill one file
      case ((cycle / 1500) % 4)
        1: begin
          knob_retire_max = 2;
          knob_restore_permille = 2;
          knob_int_pct = 85;
          knob_fp_pct = 5;
        end
        3: begin
          knob_retire_max = 2;
          knob_restore_permille = 2;
          knob_int_pct = 5;
          knob_fp_pct = 85;
        end
        default: begin
          knob_retire_max = 6;
          knob_restore_permille = 20;
          knob_int_pct = 45;
          knob_fp_pct = 30;
        end
      endcase
      run_cycle();
      if (cycle % 5000 == 0) begin
        $display(
            "cycle %0d: %0d renamed, %0d retired, %0d restores, %0d retirement-map restores, %0d checkpoints, %0d closes, %0d commits, %0d short offers",
            cycle, stat_ops, stat_retired, stat_restores, stat_retire_map, stat_ckpts, stat_closes,
            stat_commits, stat_short);
      end
    end

    run_precise_trap();

    // A test that saw none of these did not test much
    $display("%0d groups with three checkpoints, %0d of them on a slot freed in the same cycle",
             stat_three, stat_three_reuse);
    $display(
        "%0d renamed to constants, %0d over a constant, %0d constant destinations and %0d constant previous mappings retired, %0d retirement-map restores with constants in both files",
        stat_const_renamed, stat_const_over_const, stat_const_dst_retired, stat_const_prev_retired,
        stat_retire_map_consts);
    if (stat_const_renamed < 1000 || stat_const_over_const < 100 ||
        stat_const_prev_retired < 100 || stat_retire_map_consts < 5) begin
      fail("too few constant renames, constant previous mappings or restores with constants");
    end
    $display(
        "%0d eliminated moves, %0d of a constant, %0d frees of moved registers, %0d pending frees applied with a checkpoint restore and %0d with a retirement-map restore",
        stat_moves, stat_move_consts, stat_shared_frees, stat_pending_restores,
        stat_pending_retire_map);
    if (stat_moves < 1000 || stat_move_consts < 20 || stat_shared_frees < 200 ||
        stat_pending_restores < 10 || stat_pending_retire_map < 10) begin
      fail("too few moves, frees of moved registers or restores that meet a pending free");
    end
    if (stat_restores < 50 || stat_retire_map < 10 || stat_closes < 20 || stat_short < 100 ||
        stat_commits < 100 || stat_three_reuse == 0) begin
      fail("too few restores, closes, commits, short offers or three-checkpoint slot reuses");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
