// Reference mask checker

module spk_live_chk
  import spk_pkg::*;
#(
    parameter cfg_t    CFG        = CFG_SERVER,
    parameter rclass_e FILE_CLASS = RC_INT,
    parameter int      ENTRIES    = 224,
    parameter int      WRITERS    = NUM_INT_BUSES
) (
    input logic clk,
    input logic rst_n,

    // State
    input logic [       ENTRIES-1:0]              spec_q,
    input logic [       ENTRIES-1:0]              retire_q,
    input logic [CFG.ckpt_slots-1:0][ENTRIES-1:0] slot_q,
    input logic [       ENTRIES-1:0]              named_q,
    input logic [       ENTRIES-1:0]              shared_q,
    input logic [       ENTRIES-1:0]              spec_d,
    input logic [       ENTRIES-1:0]              free_rt,
    input logic [     MAX_SLOTS-1:0]              ring_idle_rs,
    input logic [     MAX_PREGS-1:0]              live_fl_retire_map_rt,

    // Group in RN2
    input logic                                           group_fire_rn2,
    input ren_uop_t [         DEC_WIDTH-1:0]              rat_all_group_rn2,
    input logic     [         DEC_WIDTH-1:0][ENTRIES-1:0] group_set,
    input logic     [         DEC_WIDTH-1:0][ENTRIES-1:0] group_clear,
    input logic     [         DEC_WIDTH-1:0][ENTRIES-1:0] group_move,
    input logic     [         DEC_WIDTH-1:0][ENTRIES-1:0] shared_at,
    input logic     [         DEC_WIDTH-1:0][ENTRIES-1:0] spec_after,
    input logic     [MAX_CKPT_PER_GROUP-1:0]              pick_valid_rn2,
    input logic     [MAX_CKPT_PER_GROUP-1:0][ CKPT_W-1:0] pick_slot_rn2,

    // Retire
    input retire_t [RET_WIDTH-1:0] rob_all_retire_rt,
    input logic    [  ENTRIES-1:0] retire_set,
    // The retirement column clears only pending frees, which are checked as free_rt
    /* verilator lint_off UNUSEDSIGNAL */
    input logic    [  ENTRIES-1:0] retire_clear,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the valid bit of the restore is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input restore_t                rcv_all_restore_rs,
    /* verilator lint_on UNUSEDSIGNAL */

    // Write filter
    input result_t [WRITERS-1:0] byp_all_result_wb,
    input logic    [WRITERS-1:0] live_prf_keep_wb
);

  localparam int SLOTS = CFG.ckpt_slots;

  logic [  ENTRIES-1:0] named_all;
  logic [MAX_SLOTS-1:0] idle_seen_q;
  logic                 spec_filtered;
  logic                 fire_named;
  logic                 retire_named;
  logic                 picks_distinct;

  // Compare the checkpoint slots of the group, which the column write merges by OR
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

  // Merge the columns of the slots in the ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) idle_seen_q <= '1;
    else idle_seen_q <= ring_idle_rs;
  end

  always_comb begin
    named_all = spec_q | retire_q;
    for (int j = 0; j < SLOTS; j++) begin
      named_all = named_all | (slot_q[j] & {ENTRIES{!idle_seen_q[j]}});
    end
  end

  // Find a write of a register that the speculative map names and that is dropped
  always_comb begin
    spec_filtered = 1'b0;
    for (int i = 0; i < WRITERS; i++) begin
      for (int p = 0; p < ENTRIES; p++) begin
        if (byp_all_result_wb[i].valid && (byp_all_result_wb[i].dst.rclass == FILE_CLASS) &&
            (byp_all_result_wb[i].dst.idx == PREG_W'(p)) && spec_q[p] && !live_prf_keep_wb[i]) begin
          spec_filtered = 1'b1;
        end
      end
    end
  end

  // Find an allocated destination that a column still names
  // A move names a register that is already named, so moves are left out. A
  // register returned by a restore can keep a stale mark and the bit kept by it.
  always_comb begin
    fire_named   = 1'b0;
    retire_named = 1'b0;
    for (int p = 0; p < ENTRIES; p++) begin
      for (int s = 0; s < DEC_WIDTH; s++) begin
        if (group_fire_rn2 && rat_all_group_rn2[s].valid && !rat_all_group_rn2[s].move &&
            (rat_all_group_rn2[s].dst.rclass == FILE_CLASS) &&
            (rat_all_group_rn2[s].dst.idx == PREG_W'(p)) &&
            ((spec_q[p] && !shared_q[p]) || retire_q[p])) begin
          fire_named = 1'b1;
        end
      end
      for (int k = 0; k < RET_WIDTH; k++) begin
        if (rob_all_retire_rt[k].valid && !rob_all_retire_rt[k].move &&
            (rob_all_retire_rt[k].dst.rclass == FILE_CLASS) &&
            (rob_all_retire_rt[k].dst.idx == PREG_W'(p)) && retire_q[p]) begin
          retire_named = 1'b1;
        end
      end
    end
  end

  // Check the shared marks of the group
  logic shared_lost;
  logic move_unmarked;
  logic free_in_group;

  always_comb begin
    logic [ENTRIES-1:0] kept;
    kept          = shared_q & spec_q & ~free_rt;
    shared_lost   = 1'b0;
    move_unmarked = 1'b0;
    free_in_group = 1'b0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (group_fire_rn2 && ((kept & shared_at[s] & ~spec_after[s]) != '0)) shared_lost = 1'b1;
      kept = kept | (shared_at[s] & spec_after[s]);
      if ((group_move[s] & ~(shared_at[s] & spec_after[s])) != '0) move_unmarked = 1'b1;
      if (rat_all_group_rn2[s].valid && ((group_set[s] & free_rt) != '0)) free_in_group = 1'b1;
    end
    if (!group_fire_rn2 && !rcv_all_restore_rs.valid &&
        ((shared_q & spec_q & ~free_rt & ~spec_d) != '0)) begin
      shared_lost = 1'b1;
    end
  end

  // Find a constant that reaches a row, and a result that names a constant
  logic [RET_WIDTH-1:0] retire_reg_dst;
  logic                 const_row;
  logic                 const_result;
  logic                 set_match;

  always_comb begin
    const_row = 1'b0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      logic maps;
      logic const_dst;
      logic const_prev;
      maps = rat_all_group_rn2[s].valid && (rat_all_group_rn2[s].dst.rclass == FILE_CLASS);
      const_dst = preg_is_const(CFG, FILE_CLASS, rat_all_group_rn2[s].dst.idx);
      const_prev = preg_is_const(CFG, FILE_CLASS, rat_all_group_rn2[s].prev);
      if (maps && const_dst && (group_set[s] != '0)) const_row = 1'b1;
      if (maps && const_prev && (group_clear[s] != '0)) const_row = 1'b1;
    end
    for (int k = 0; k < RET_WIDTH; k++) begin
      logic retires;
      retires = rob_all_retire_rt[k].valid && (rob_all_retire_rt[k].dst.rclass == FILE_CLASS);
      retire_reg_dst[k] = retires && !preg_is_const(CFG, FILE_CLASS, rob_all_retire_rt[k].dst.idx);
    end
    const_result = 1'b0;
    for (int i = 0; i < WRITERS; i++) begin
      logic writes;
      writes = byp_all_result_wb[i].valid && (byp_all_result_wb[i].dst.rclass == FILE_CLASS);
      if (writes && preg_is_const(CFG, FILE_CLASS, byp_all_result_wb[i].dst.idx)) begin
        const_result = 1'b1;
      end
    end
  end

  // Compare the rows that retire decodes with the slots that name a register
  // Moves can retire several names of one register in a cycle, so the rows are
  // rebuilt from the register slots instead of counted.
  logic [ENTRIES-1:0] retire_rows;

  always_comb begin
    retire_rows = '0;
    for (int k = 0; k < RET_WIDTH; k++) begin
      for (int p = 0; p < ENTRIES; p++) begin
        if (retire_reg_dst[k] && (rob_all_retire_rt[k].dst.idx == PREG_W'(p))) retire_rows[p] = 1'b1;
      end
    end
  end

  assign set_match = retire_set == retire_rows;

  // The registered named vector is the OR of the columns in use
  a_named_merge :
  assert property (@(posedge clk) disable iff (!rst_n) named_q == named_all);

  // A register of the speculative map is never filtered
  a_spec_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !spec_filtered);

  // A register is allocated and retired only while no map names it, moves excepted
  a_fire_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) !fire_named);

  a_retire_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) !retire_named);

  // A marked register keeps its speculative bit while it stays marked
  a_shared_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !shared_lost);

  // An eliminated move marks its register and sets its bit from its own slot
  a_move_marks :
  assert property (@(posedge clk) disable iff (!rst_n) !move_unmarked);

  // A pending free is never a destination of the group in RN2
  a_free_not_in_group :
  assert property (@(posedge clk) disable iff (!rst_n) !(group_fire_rn2 && free_in_group));

  // The checkpoints of one group name distinct slots
  a_picks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) !group_fire_rn2 || picks_distinct);

  // A constant has no row, and no result names one
  a_const_no_row :
  assert property (@(posedge clk) disable iff (!rst_n) !const_row);

  a_const_retire_no_row :
  assert property (@(posedge clk) disable iff (!rst_n) set_match);

  a_const_no_result :
  assert property (@(posedge clk) disable iff (!rst_n) !const_result);

  a_retire_map_in_file :
  assert property (@(posedge clk) disable iff (!rst_n) (live_fl_retire_map_rt >> ENTRIES) == '0);

endmodule

bind spk_live_file spk_live_chk #(
    .CFG       (CFG),
    .FILE_CLASS(FILE_CLASS),
    .ENTRIES   (ENTRIES),
    .WRITERS   (WRITERS)
) u_live_chk (.*);
