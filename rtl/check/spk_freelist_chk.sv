// Freelist checker

module spk_freelist_chk
  import spk_pkg::*;
#(
    parameter cfg_t    CFG        = CFG_SERVER,
    parameter rclass_e FILE_CLASS = RC_INT,
    parameter int      ENTRIES    = 224
) (
    input logic clk,
    input logic rst_n,

    // State
    input logic [       ENTRIES-1:0]                                      free_q,
    input logic [CFG.ckpt_slots-1:0][                        ENTRIES-1:0] alloc_q,
    input logic [     NUM_BANKS-1:0]                                      pick_valid_q,
    input logic [     NUM_BANKS-1:0][                          ROW_W-1:0] pick_row_q,
    input logic [     NUM_BANKS-1:0][                   BANK_NAMES_W-1:0] count_q,

    // Pick and allocation in RN1
    input logic [DEC_WIDTH-1:0]             rat_fl_req_rn1,
    input logic [DEC_WIDTH-1:0]             rat_fl_take_rn1,
    input logic [DEC_WIDTH-1:0]             fl_rat_avail_rn1,
    input logic [DEC_WIDTH-1:0][PREG_W-1:0] fl_rat_preg_rn1,
    input logic [  ENTRIES-1:0]             alloc_mask,

    // Group in RN2
    input logic                                                     group_fire_rn2,
    input ren_uop_t [         DEC_WIDTH-1:0]                        rat_all_group_rn2,
    input logic     [         DEC_WIDTH-1:0][        NUM_BANKS-1:0] gain_rn2,
    input logic     [         DEC_WIDTH-1:0][        NUM_BANKS-1:0] loss_rn2,
    input logic     [MAX_CKPT_PER_GROUP-1:0]                        pick_valid_rn2,
    input logic     [MAX_CKPT_PER_GROUP-1:0][           CKPT_W-1:0] pick_slot_rn2,
    input logic     [MAX_CKPT_PER_GROUP-1:0][$clog2(DEC_WIDTH)-1:0] pick_index_rn2,
    input close_t                                                   rat_fl_close_rn2,

    // Retire, pending frees and restore
    input retire_t  [RET_WIDTH-1:0]                   rob_all_retire_rt,
    input logic     [MAX_PREGS-1:0]                   shr_all_free_rt,
    input logic     [  ENTRIES-1:0]                   pending_free,
    input logic     [MAX_PREGS-1:0]                   live_fl_retire_map_rt,
    input logic     [NUM_BANKS-1:0][BANK_NAMES_W-1:0] rat_fl_names_rt,
    input logic     [   CKPT_W-1:0]                   ring_committed_rs,
    // Kind and flush id are not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input restore_t                 rcv_all_restore_rs
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int SLOTS = CFG.ckpt_slots;
  localparam int NAMES_W = $clog2(CFG.lregs + 1);

  typedef logic [NAMES_W-1:0] names_t;

  logic [ENTRIES-1:0] alloc_any;
  logic [ENTRIES-1:0] alloc_twice;
  logic [ENTRIES-1:0] pick_regs;
  logic               banks_distinct;
  logic [       31:0] mapped_total;
  logic [       31:0] retire_names_total;
  logic               picks_distinct;

  // Compare the checkpoint slots of the group, which the count save merges by OR
  always_comb begin
    picks_distinct = 1'b1;
    for (int k = 0; k < MAX_CKPT_PER_GROUP; k++) begin
      for (int m = k + 1; m < MAX_CKPT_PER_GROUP; m++) begin
        if (pick_valid_rn2[k] && pick_valid_rn2[m] && pick_slot_rn2[k] == pick_slot_rn2[m]) begin
          picks_distinct = 1'b0;
        end
      end
    end
  end

  // Merge the allocation vectors and find registers held twice
  always_comb begin
    alloc_any   = '0;
    alloc_twice = '0;
    for (int j = 0; j < SLOTS; j++) begin
      alloc_twice = alloc_twice | (alloc_any & alloc_q[j]);
      alloc_any   = alloc_any | alloc_q[j];
    end
  end

  // Collect the registers picked for the next allocation
  always_comb begin
    pick_regs = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < ENTRIES; p++) begin
        if (pick_valid_q[b] && (PREG_W'(p) == {pick_row_q[b], BANK_W'(b)})) pick_regs[p] = 1'b1;
      end
    end
  end

  // Check that every offer names a register of the file
  logic offers_in_file;

  always_comb begin
    offers_in_file = 1'b1;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (rat_fl_req_rn1[s] && fl_rat_avail_rn1[s] && int'(fl_rat_preg_rn1[s]) >= ENTRIES) begin
        offers_in_file = 1'b0;
      end
    end
  end

  // Compare the banks offered within the group
  always_comb begin
    banks_distinct = 1'b1;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int t = s + 1; t < DEC_WIDTH; t++) begin
        if (rat_fl_req_rn1[s] && rat_fl_req_rn1[t] && fl_rat_avail_rn1[s] && fl_rat_avail_rn1[t] &&
            (preg_bank(
                fl_rat_preg_rn1[s]
            ) == preg_bank(
                fl_rat_preg_rn1[t]
            ))) begin
          banks_distinct = 1'b0;
        end
      end
    end
  end

  always_comb begin
    mapped_total = '0;
    retire_names_total = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      mapped_total = mapped_total + 32'(count_q[b]);
      retire_names_total = retire_names_total + 32'(rat_fl_names_rt[b]);
    end
  end

  // Find the slots of the group and of retire that name a constant
  logic [DEC_WIDTH-1:0] group_const_dst;
  logic [DEC_WIDTH-1:0] group_const_prev;
  logic [RET_WIDTH-1:0] retire_const_dst;
  logic [RET_WIDTH-1:0] retire_const_prev;
  logic                 retire_any;
  logic                 const_counted;

  always_comb begin
    const_counted = 1'b0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      logic maps;
      maps = rat_all_group_rn2[s].valid && (rat_all_group_rn2[s].dst.rclass == FILE_CLASS);
      group_const_dst[s] = maps && preg_is_const(CFG, FILE_CLASS, rat_all_group_rn2[s].dst.idx);
      group_const_prev[s] = maps && preg_is_const(CFG, FILE_CLASS, rat_all_group_rn2[s].prev);
      if ((group_const_dst[s] && gain_rn2[s] != '0) || (group_const_prev[s] && loss_rn2[s] != '0))
      begin
        const_counted = 1'b1;
      end
    end
    for (int k = 0; k < RET_WIDTH; k++) begin
      logic retires;
      retires = rob_all_retire_rt[k].valid && (rob_all_retire_rt[k].dst.rclass == FILE_CLASS);
      retire_const_dst[k] = retires && preg_is_const(CFG, FILE_CLASS, rob_all_retire_rt[k].dst.idx);
      retire_const_prev[k] = retires && preg_is_const(CFG, FILE_CLASS, rob_all_retire_rt[k].prev);
    end
    retire_any = 1'b0;
    for (int k = 0; k < RET_WIDTH; k++) retire_any |= rob_all_retire_rt[k].valid;
  end

  // Count the logical registers that each map points at a constant, so that the
  // bank counts can be held to the number of logical registers
  names_t                          const_spec_q;
  names_t                          const_retire_q;
  names_t                          const_retire_d;
  names_t                          const_group;
  names_t [MAX_CKPT_PER_GROUP-1:0] const_copy;
  names_t [             SLOTS-1:0] const_saved_q;
  names_t [             SLOTS-1:0] const_saved_d;

  function automatic names_t group_names(input names_t base, input logic [DEC_WIDTH-1:0] gain,
                                         input logic [DEC_WIDTH-1:0] loss, input int last);
    names_t names;
    names = base;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (s <= last) names = names + NAMES_W'(gain[s]) - NAMES_W'(loss[s]);
    end
    return names;
  endfunction

  always_comb begin
    const_retire_d = const_retire_q;
    for (int k = 0; k < RET_WIDTH; k++) begin
      const_retire_d = const_retire_d + NAMES_W'(retire_const_dst[k]) -
          NAMES_W'(retire_const_prev[k]);
    end
    for (int k = 0; k < MAX_CKPT_PER_GROUP; k++) begin
      const_copy[k] =
          group_names(const_spec_q, group_const_dst, group_const_prev, int'(pick_index_rn2[k]));
    end
    const_group = group_names(const_spec_q, group_const_dst, group_const_prev, DEC_WIDTH - 1);
  end

  // Save the account with each checkpoint, a copy of the group taking precedence
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      const_saved_d[j] = const_saved_q[j];
      if (rcv_all_restore_rs.valid && rcv_all_restore_rs.retire_map &&
          (ring_committed_rs == CKPT_W'(j))) begin
        const_saved_d[j] = const_retire_d;
      end else if (rat_fl_close_rn2.valid && !rcv_all_restore_rs.valid &&
                   (rat_fl_close_rn2.slot == CKPT_W'(j))) begin
        const_saved_d[j] = const_spec_q;
      end
      for (int k = 0; k < MAX_CKPT_PER_GROUP; k++) begin
        if (group_fire_rn2 && pick_valid_rn2[k] && (pick_slot_rn2[k] == CKPT_W'(j))) begin
          const_saved_d[j] = const_copy[k];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      const_spec_q   <= '0;
      const_retire_q <= '0;
      const_saved_q  <= '0;
    end else begin
      const_retire_q <= const_retire_d;
      const_saved_q  <= const_saved_d;
      if (rcv_all_restore_rs.valid) begin
        const_spec_q <= rcv_all_restore_rs.retire_map ? const_retire_d :
            const_saved_q[rcv_all_restore_rs.slot];
      end else if (group_fire_rn2) begin
        const_spec_q <= const_group;
      end
    end
  end

  // A register is free or held by one allocation vector, never both
  a_free_not_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) (free_q & alloc_any) == '0);

  a_allocated_once :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_twice == '0);

  // Registers are freed once and allocated only while free
  a_no_double_free :
  assert property (@(posedge clk) disable iff (!rst_n) (pending_free & free_q) == '0);

  // A pending free is never offered or allocated before it is applied
  a_pending_not_offered :
  assert property (@(posedge clk) disable iff (!rst_n) (pending_free & pick_regs) == '0);

  a_pending_not_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) (pending_free & alloc_mask) == '0);

  // The share counts free only registers of this file
  a_pending_in_file :
  assert property (@(posedge clk) disable iff (!rst_n)
      (shr_all_free_rt >> ENTRIES) == '0 && ((FILE_CLASS != RC_INT) || !shr_all_free_rt[0]));

  a_allocate_free :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_mask & ~free_q) == '0);

  a_pick_free :
  assert property (@(posedge clk) disable iff (!rst_n) (pick_regs & ~free_q) == '0);

  // Integer register 0 stays with x0
  a_x0_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (FILE_CLASS != RC_INT) || !free_q[0]);

  // Destinations of one group land in distinct banks
  a_banks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) banks_distinct);

  // Rename takes a register only when it was offered
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rat_fl_req_rn1 & rat_fl_take_rn1 & ~fl_rat_avail_rn1) == '0 || rcv_all_restore_rs.valid);

  // The checkpoints of one group name distinct slots
  a_picks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) !group_fire_rn2 || picks_distinct);

  // Every logical register is one name, of a register or a constant, in the
  // speculative map and in the retirement map
  a_mapped_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      mapped_total + 32'(const_spec_q) == 32'(CFG.lregs));

  a_retire_names_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_names_total + 32'(const_retire_q) == 32'(CFG.lregs));

  // The recount reads the registered retirement map, which misses a group retiring with it
  a_no_retire_at_restore :
  assert property (@(posedge clk) disable iff (!rst_n) !(rcv_all_restore_rs.valid && retire_any));

  // A constant is never offered, freed, counted or named by the retirement map input
  a_offer_in_file :
  assert property (@(posedge clk) disable iff (!rst_n) offers_in_file);

  a_const_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n) !const_counted);

  a_retire_map_in_file :
  assert property (@(posedge clk) disable iff (!rst_n) (live_fl_retire_map_rt >> ENTRIES) == '0);

  // Restores that meet a pending free
  c_pending_retire_map :
  cover property (@(posedge clk) disable iff (!rst_n)
      rcv_all_restore_rs.valid && rcv_all_restore_rs.retire_map && pending_free != '0);

  c_pending_ckpt_restore :
  cover property (@(posedge clk) disable iff (!rst_n)
      rcv_all_restore_rs.valid && !rcv_all_restore_rs.retire_map && pending_free != '0);

endmodule

bind spk_freelist_file spk_freelist_chk #(
    .CFG       (CFG),
    .FILE_CLASS(FILE_CLASS),
    .ENTRIES   (ENTRIES)
) u_freelist_chk (.*);
