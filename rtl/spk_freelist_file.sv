// Free registers of one register file

module spk_freelist_file
  import spk_pkg::*;
#(
    parameter cfg_t    CFG        = CFG_SERVER,
    parameter rclass_e FILE_CLASS = RC_INT,
    parameter int      ENTRIES    = 224
) (
    input logic clk,
    input logic rst_n,

    // Pick and allocation in RN1
    input  logic [DEC_WIDTH-1:0]             rat_fl_req_rn1,
    output logic [DEC_WIDTH-1:0][PREG_W-1:0] fl_rat_preg_rn1,
    output logic [DEC_WIDTH-1:0]             fl_rat_avail_rn1,
    input  logic [DEC_WIDTH-1:0]             rat_fl_take_rn1,
    input  logic [DEC_WIDTH-1:0][CKPT_W-1:0] rat_fl_bound_rn1,

    // Mapped counts in RN2
    input logic                                                     group_fire_rn2,
    input ren_uop_t [         DEC_WIDTH-1:0]                        rat_all_group_rn2,
    input logic     [MAX_CKPT_PER_GROUP-1:0]                        pick_valid_rn2,
    input logic     [MAX_CKPT_PER_GROUP-1:0][           CKPT_W-1:0] pick_slot_rn2,
    input logic     [MAX_CKPT_PER_GROUP-1:0][$clog2(DEC_WIDTH)-1:0] pick_index_rn2,
    input close_t                                                   rat_fl_close_rn2,
    input logic     [            CKPT_W-1:0]                        ring_committed_rs,

    // Pending frees, commit and restore
    // Retire reaches the freelist only through the share counts, and the bound
    // checker reads the retire slots
    /* verilator lint_off UNUSEDSIGNAL */
    input retire_t      [RET_WIDTH-1:0] rob_all_retire_rt,
    input logic         [MAX_PREGS-1:0] shr_all_free_rt,
    input logic         [MAX_PREGS-1:0] live_fl_retire_map_rt,
    /* verilator lint_on UNUSEDSIGNAL */
    input ckpt_commit_t                 rob_all_commit_rt,
    input logic         [   CKPT_W-1:0] rat_rcv_committed_rt,
    input logic         [NUM_BANKS-1:0][BANK_NAMES_W-1:0] rat_fl_names_rt,
    // Restore kind and flush id are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input restore_t                     rcv_all_restore_rs
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int SLOTS = CFG.ckpt_slots;
  localparam int ROWS = ENTRIES / NUM_BANKS;
  localparam int ORDINAL_W = $clog2(DEC_WIDTH + 1);

  typedef logic [ENTRIES-1:0] regs_t;
  typedef logic [ROWS-1:0] rows_t;
  typedef logic [NUM_BANKS-1:0][BANK_NAMES_W-1:0] counts_t;

  // Reset state
  function automatic regs_t reset_free();
    regs_t free;
    for (int p = 0; p < ENTRIES; p++) begin
      free[p] = (p >= int'(CFG.lregs));
    end
    return free;
  endfunction

  function automatic counts_t reset_counts();
    counts_t counts;
    counts = '0;
    for (int p = 0; p < ENTRIES; p++) begin
      if (p < int'(CFG.lregs)) counts[p[BANK_W-1:0]] = counts[p[BANK_W-1:0]] + 1'b1;
    end
    return counts;
  endfunction

  function automatic rows_t bank_rows(input regs_t regs, input int bank);
    rows_t rows;
    for (int r = 0; r < ROWS; r++) begin
      rows[r] = regs[r*NUM_BANKS+bank];
    end
    return rows;
  endfunction

  function automatic logic [ROW_W:0] lowest_row(input rows_t rows);
    logic [ROW_W:0] lowest;
    lowest = '0;
    for (int r = ROWS - 1; r >= 0; r--) begin
      if (rows[r]) lowest = {1'b1, ROW_W'(r)};
    end
    return lowest;
  endfunction

  function automatic logic [NUM_BANKS-1:0][ROW_W:0] reset_picks();
    logic [NUM_BANKS-1:0][ROW_W:0] picks;
    for (int b = 0; b < NUM_BANKS; b++) begin
      picks[b] = lowest_row(bank_rows(reset_free(), b));
    end
    return picks;
  endfunction

  // Slot range [head, tail) of the ring, empty when head equals tail
  function automatic logic in_span(input logic [CKPT_W-1:0] head, input logic [CKPT_W-1:0] tail,
                                   input logic [CKPT_W-1:0] slot);
    if (head <= tail) return (slot >= head) && (slot < tail);
    return (slot >= head) || (slot < tail);
  endfunction

  // Counts after the masked slots of a group
  function automatic counts_t group_counts(
      input counts_t base, input logic [DEC_WIDTH-1:0][NUM_BANKS-1:0] gain,
      input logic [DEC_WIDTH-1:0][NUM_BANKS-1:0] loss, input logic [DEC_WIDTH-1:0] slots);
    counts_t counts;
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [ORDINAL_W-1:0] gained;
      logic [ORDINAL_W-1:0] lost;
      gained = '0;
      lost   = '0;
      for (int s = 0; s < DEC_WIDTH; s++) begin
        gained = gained + ORDINAL_W'(gain[s][b] && slots[s]);
        lost   = lost + ORDINAL_W'(loss[s][b] && slots[s]);
      end
      counts[b] = base[b] + BANK_NAMES_W'(gained) - BANK_NAMES_W'(lost);
    end
    return counts;
  endfunction

  localparam regs_t RESET_FREE = reset_free();
  localparam counts_t RESET_COUNTS = reset_counts();
  localparam logic [NUM_BANKS-1:0][ROW_W:0] RESET_PICKS = reset_picks();

  // State
  regs_t                                           free_q;
  regs_t                                           free_d;
  logic                                            free_en;
  regs_t   [             SLOTS-1:0]                alloc_q;
  regs_t   [             SLOTS-1:0]                alloc_d;
  logic    [             SLOTS-1:0]                alloc_en;
  logic    [         NUM_BANKS-1:0]                pick_valid_q;
  logic    [         NUM_BANKS-1:0][    ROW_W-1:0] pick_row_q;
  logic    [         NUM_BANKS-1:0]                pick_valid_d;
  logic    [         NUM_BANKS-1:0][    ROW_W-1:0] pick_row_d;
  logic    [         NUM_BANKS-1:0][   BANK_W-1:0] order_q;
  logic    [         NUM_BANKS-1:0][   BANK_W-1:0] order_d;
  counts_t                                         count_q;
  counts_t                                         count_d;
  logic                                            count_en;
  counts_t [             SLOTS-1:0]                saved_q;
  counts_t [             SLOTS-1:0]                saved_d;
  logic    [             SLOTS-1:0]                saved_en;

  // RN1 assignment
  logic    [         DEC_WIDTH-1:0][ORDINAL_W-1:0] request_ordinal;
  logic    [         NUM_BANKS-1:0]                rank_has_pick;
  logic    [         NUM_BANKS-1:0][     BANK_W:0] picks_before;
  logic    [         DEC_WIDTH-1:0]                offer_valid;
  logic    [         DEC_WIDTH-1:0][   BANK_W-1:0] offer_bank;
  logic    [         DEC_WIDTH-1:0][   BANK_W-1:0] slot_bank;
  logic    [         DEC_WIDTH-1:0]                slot_has_pick;
  logic    [         DEC_WIDTH-1:0]                offered;
  logic    [         DEC_WIDTH-1:0]                grant;
  logic    [             SLOTS-1:0]                slot_allocates;
  logic    [         NUM_BANKS-1:0]                consumed;
  logic    [         NUM_BANKS-1:0][   CKPT_W-1:0] consumed_bound;
  regs_t                                           alloc_mask;
  regs_t   [             SLOTS-1:0]                alloc_set;

  // Returns and recovery
  regs_t                                           pending_free;
  logic                                            pending_any;
  logic                                            restore_retire_map;
  logic    [             SLOTS-1:0]                restore_slot_return;
  logic    [             SLOTS-1:0]                commit_slot_free;
  regs_t                                           restore_free;
  regs_t                                           retire_map_free;
  regs_t                                           free_keep;
  counts_t                                         restore_counts;

  // Mapped counts in RN2
  logic    [         DEC_WIDTH-1:0][NUM_BANKS-1:0] gain_rn2;
  logic    [         DEC_WIDTH-1:0][NUM_BANKS-1:0] loss_rn2;
  counts_t                                         counts_final;
  counts_t [MAX_CKPT_PER_GROUP-1:0]                copy_counts;
  logic                                            close_write;

  assign restore_retire_map = rcv_all_restore_rs.valid && rcv_all_restore_rs.retire_map;

  // Count the older requests of each slot
  always_comb begin
    logic [ORDINAL_W-1:0] ordinal;
    ordinal = '0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      request_ordinal[s] = ordinal;
      ordinal = ordinal + ORDINAL_W'(rat_fl_req_rn1[s]);
    end
  end

  // List the banks that hold a pick, fewest mapped registers first
  always_comb begin
    logic [BANK_W:0] count;
    count = '0;
    for (int r = 0; r < NUM_BANKS; r++) begin
      rank_has_pick[r] = pick_valid_q[order_q[r]];
      picks_before[r] = count;
      count = count + (BANK_W + 1)'(rank_has_pick[r]);
    end
  end

  always_comb begin
    for (int k = 0; k < DEC_WIDTH; k++) begin
      offer_valid[k] = 1'b0;
      offer_bank[k]  = '0;
      for (int r = 0; r < NUM_BANKS; r++) begin
        if (rank_has_pick[r] && (picks_before[r] == (BANK_W + 1)'(k))) begin
          offer_valid[k] = 1'b1;
          offer_bank[k]  = order_q[r];
        end
      end
    end
  end

  // Offer the k-th listed bank to the k-th requesting slot
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      slot_bank[s] = '0;
      slot_has_pick[s] = 1'b0;
      for (int k = 0; k < DEC_WIDTH; k++) begin
        if (request_ordinal[s] == ORDINAL_W'(k)) begin
          slot_bank[s] = offer_bank[k];
          slot_has_pick[s] = offer_valid[k];
        end
      end
      fl_rat_avail_rn1[s] = !rat_fl_req_rn1[s] || slot_has_pick[s];
      fl_rat_preg_rn1[s]  = {pick_row_q[slot_bank[s]], slot_bank[s]};
    end
  end

  // Allocate the picks of the taken slots. A restore cancels the allocation.
  // A bank is offered to one requesting slot at most, so its bound is chosen by
  // the offer alone and the take, which arrives late from the ROB's commit
  // through rename, only gates the consumed bit.
  always_comb begin
    consumed = '0;
    consumed_bound = '0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      offered[s] = rat_fl_req_rn1[s] && slot_has_pick[s];
      grant[s]   = offered[s] && rat_fl_take_rn1[s] && !rcv_all_restore_rs.valid;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (offered[s] && (slot_bank[s] == BANK_W'(b))) begin
          consumed[b] = consumed[b] || grant[s];
          consumed_bound[b] = rat_fl_bound_rn1[s];
        end
      end
    end
  end

  // Flag the slots that allocate, from the banks rather than from the wide vectors
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      slot_allocates[j] = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (consumed[b] && (consumed_bound[b] == CKPT_W'(j))) slot_allocates[j] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < ENTRIES; p++) begin
      alloc_mask[p] = consumed[p[BANK_W-1:0]] && (pick_row_q[p[BANK_W-1:0]] == ROW_W'(p >> BANK_W));
      for (int j = 0; j < SLOTS; j++) begin
        alloc_set[j][p] = alloc_mask[p] && (consumed_bound[p[BANK_W-1:0]] == CKPT_W'(j));
      end
    end
  end

  // Take the frees that the share counts decided in the previous cycle
  assign pending_free = shr_all_free_rt[ENTRIES-1:0];
  assign pending_any  = |pending_free;

  // Select the allocation vectors that a restore returns or a commit drops
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      restore_slot_return[j] = rcv_all_restore_rs.valid && !rcv_all_restore_rs.retire_map &&
          !in_span(rat_rcv_committed_rt, rcv_all_restore_rs.slot, CKPT_W'(j));
      commit_slot_free[j] = ((|rob_all_commit_rt.valid) && (rat_rcv_committed_rt == CKPT_W'(j))) ||
          ((&rob_all_commit_rt.valid) && (rob_all_commit_rt.slot[0] == CKPT_W'(j)));
    end
  end

  always_comb begin
    restore_free = '0;
    for (int j = 0; j < SLOTS; j++) begin
      if (restore_slot_return[j]) restore_free = restore_free | alloc_q[j];
    end
  end

  // Free every register the retirement map does not name. The column still
  // names the pending frees, which spk_live clears only at the end of this
  // cycle, so they are freed here as well.
  always_comb begin
    retire_map_free = ~live_fl_retire_map_rt[ENTRIES-1:0] | pending_free;
    if (FILE_CLASS == RC_INT) retire_map_free[0] = 1'b0;
  end

  // Update the free vector
  always_comb begin
    free_keep = restore_retire_map ? retire_map_free : (free_q | pending_free | restore_free);
    free_d = free_keep & ~alloc_mask;
    free_en = rcv_all_restore_rs.valid || pending_any || (|consumed);
  end

  // Pick the next register of each bank. Both candidates are ready before the take
  // arrives, so the late take only steers one mux per bank.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rows_t keep_rows;
      rows_t spare_rows;
      logic [ROW_W:0] first;
      logic [ROW_W:0] second;
      keep_rows  = bank_rows(free_keep, b);
      spare_rows = keep_rows;
      for (int r = 0; r < ROWS; r++) begin
        if (pick_row_q[b] == ROW_W'(r)) spare_rows[r] = 1'b0;
      end
      first = lowest_row(keep_rows);
      second = lowest_row(spare_rows);
      {pick_valid_d[b], pick_row_d[b]} = consumed[b] ? second : first;
    end
  end

  // Update the allocation vectors
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      logic drop;
      drop = restore_retire_map || restore_slot_return[j] || commit_slot_free[j];
      alloc_d[j] = ((drop ? '0 : alloc_q[j]) & ~pending_free) | alloc_set[j];
      alloc_en[j] = drop || pending_any || slot_allocates[j];
    end
  end

  // Mark the bank that each slot maps and unmaps
  // A constant has no bank, but the low bits of its tag look like one (224 like
  // bank 0), so a constant destination or previous mapping changes no count.
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      logic maps;
      logic gains;
      logic loses;
      maps  = rat_all_group_rn2[s].valid && (rat_all_group_rn2[s].dst.rclass == FILE_CLASS);
      gains = maps && !preg_is_const(CFG, FILE_CLASS, rat_all_group_rn2[s].dst.idx);
      loses = maps && !preg_is_const(CFG, FILE_CLASS, rat_all_group_rn2[s].prev);
      for (int b = 0; b < NUM_BANKS; b++) begin
        gain_rn2[s][b] = gains && (preg_bank(rat_all_group_rn2[s].dst.idx) == BANK_W'(b));
        loss_rn2[s][b] = loses && (preg_bank(rat_all_group_rn2[s].prev) == BANK_W'(b));
      end
    end
  end

  // Take the counts after each checkpoint of the group and after the last slot.
  // Each bank adds two population counts, so no count waits on an older slot's.
  always_comb begin
    for (int k = 0; k < MAX_CKPT_PER_GROUP; k++) begin
      logic [DEC_WIDTH-1:0] through;
      for (int s = 0; s < DEC_WIDTH; s++) through[s] = (s <= int'(pick_index_rn2[k]));
      copy_counts[k] = group_counts(count_q, gain_rn2, loss_rn2, through);
    end
    counts_final = group_counts(count_q, gain_rn2, loss_rn2, '1);
  end

  // Update the mapped counts
  always_comb begin
    restore_counts = '0;
    for (int j = 0; j < SLOTS; j++) begin
      if (rcv_all_restore_rs.slot == CKPT_W'(j)) restore_counts = saved_q[j];
    end
    count_d  = count_q;
    count_en = 1'b0;
    if (rcv_all_restore_rs.valid) begin
      count_en = 1'b1;
      count_d  = rcv_all_restore_rs.retire_map ? rat_fl_names_rt : restore_counts;
    end else if (group_fire_rn2) begin
      count_en = 1'b1;
      count_d  = counts_final;
    end
  end

  // Save counts per checkpoint
  // A checkpoint taken while rename is idle copies the counts as they stand,
  // because no group fires in that cycle.
  assign close_write = rat_fl_close_rn2.valid && !rcv_all_restore_rs.valid;

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      logic [MAX_CKPT_PER_GROUP-1:0] copy_hit;
      counts_t copy_data;
      copy_data = '0;
      for (int k = 0; k < MAX_CKPT_PER_GROUP; k++) begin
        copy_hit[k] = group_fire_rn2 && pick_valid_rn2[k] && (pick_slot_rn2[k] == CKPT_W'(j));
        copy_data   = copy_data | (copy_counts[k] & {$bits(counts_t) {copy_hit[k]}});
      end
      saved_d[j]  = saved_q[j];
      saved_en[j] = 1'b0;
      if (|copy_hit) begin
        saved_en[j] = 1'b1;
        saved_d[j]  = copy_data;
      end else if (restore_retire_map && (ring_committed_rs == CKPT_W'(j))) begin
        saved_en[j] = 1'b1;
        saved_d[j]  = rat_fl_names_rt;
      end else if (close_write && (rat_fl_close_rn2.slot == CKPT_W'(j))) begin
        saved_en[j] = 1'b1;
        saved_d[j]  = count_q;
      end
    end
  end

  // Rank the banks by mapped count, lower bank first on a tie
  always_comb begin
    order_d = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [BANK_W-1:0] rank;
      rank = '0;
      for (int c = 0; c < NUM_BANKS; c++) begin
        if ((count_q[c] < count_q[b]) || ((count_q[c] == count_q[b]) && (c < b))) begin
          rank = rank + 1'b1;
        end
      end
      for (int r = 0; r < NUM_BANKS; r++) begin
        if (rank == BANK_W'(r)) order_d[r] = BANK_W'(b);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q  <= RESET_FREE;
      count_q <= RESET_COUNTS;
      for (int b = 0; b < NUM_BANKS; b++) begin
        {pick_valid_q[b], pick_row_q[b]} <= RESET_PICKS[b];
        order_q[b] <= BANK_W'(b);
      end
    end else begin
      if (free_en) free_q <= free_d;
      if (count_en) count_q <= count_d;
      pick_valid_q <= pick_valid_d;
      pick_row_q <= pick_row_d;
      order_q <= order_d;
    end
  end

  for (genvar j = 0; j < SLOTS; j++) begin : g_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        alloc_q[j] <= '0;
        saved_q[j] <= RESET_COUNTS;
      end else begin
        if (alloc_en[j]) alloc_q[j] <= alloc_d[j];
        if (saved_en[j]) saved_q[j] <= saved_d[j];
      end
    end
  end

endmodule
