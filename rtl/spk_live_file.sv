// Reference masks of one register file

module spk_live_file
  import spk_pkg::*;
#(
    parameter cfg_t    CFG        = CFG_SERVER,
    parameter rclass_e FILE_CLASS = RC_INT,
    parameter int      ENTRIES    = 224,
    parameter int      WRITERS    = NUM_INT_BUSES
) (
    input logic clk,
    input logic rst_n,

    input logic                                                     group_fire_rn2,
    input ren_uop_t [         DEC_WIDTH-1:0]                        rat_all_group_rn2,
    input retire_t  [         RET_WIDTH-1:0]                        rob_all_retire_rt,
    // Restore kind and flush id are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input restore_t                                                 rcv_all_restore_rs,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [MAX_CKPT_PER_GROUP-1:0]                        pick_valid_rn2,
    input logic     [MAX_CKPT_PER_GROUP-1:0][           CKPT_W-1:0] pick_slot_rn2,
    input logic     [MAX_CKPT_PER_GROUP-1:0][$clog2(DEC_WIDTH)-1:0] pick_index_rn2,
    input close_t                                                   rat_live_close_rn2,
    input logic     [         MAX_SLOTS-1:0]                        ring_idle_rs,
    input logic     [            CKPT_W-1:0]                        ring_committed_rs,
    input logic                                                     rcv_all_precise_rt,
    // Only the rows of this file are freed
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     [         MAX_PREGS-1:0]                        shr_all_free_rt,
    /* verilator lint_on UNUSEDSIGNAL */

    input  result_t [WRITERS-1:0] byp_all_result_wb,
    output logic    [WRITERS-1:0] live_prf_keep_wb,

    output logic [MAX_PREGS-1:0] live_fl_retire_map_rt
);

  localparam int SLOTS = CFG.ckpt_slots;

  typedef logic [ENTRIES-1:0] column_t;

  function automatic column_t reset_column();
    column_t column;
    column = '0;
    for (int p = 0; p < ENTRIES; p++) begin
      column[p] = (p < int'(CFG.lregs));
    end
    return column;
  endfunction

  localparam column_t RESET_COLUMN = reset_column();

  column_t                          spec_q;
  column_t                          spec_d;
  logic                             spec_en;
  column_t                          retire_q;
  column_t                          retire_d;
  logic                             retire_en;
  column_t [             SLOTS-1:0] slot_q;
  column_t [             SLOTS-1:0] slot_d;
  logic    [             SLOTS-1:0] slot_en;
  column_t                          named_q;
  column_t                          named_d;
  column_t                          shared_q;
  column_t                          shared_d;
  column_t                          free_rt;
  logic                             free_any;

  column_t [         DEC_WIDTH-1:0] group_set;
  column_t [         DEC_WIDTH-1:0] group_clear;
  column_t [         DEC_WIDTH-1:0] group_move;
  column_t [         DEC_WIDTH-1:0] shared_at;
  column_t [         DEC_WIDTH-1:0] clear_kept;
  column_t [         DEC_WIDTH-1:0] spec_after;
  column_t [MAX_CKPT_PER_GROUP-1:0] copy_column;
  logic                             close_write;
  column_t                          restore_column;
  column_t                          retire_set;
  column_t                          retire_clear;
  logic                             restore_retire_map;

  assign restore_retire_map = rcv_all_restore_rs.valid && rcv_all_restore_rs.retire_map;
  assign free_rt = shr_all_free_rt[ENTRIES-1:0];
  assign free_any = free_rt != '0;

  // Decode the destinations and previous mappings of the group
  // A constant tag lies at or above ENTRIES, so a constant destination or previous
  // mapping decodes to no row and leaves every column alone, checkpoint copies included.
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int p = 0; p < ENTRIES; p++) begin
        group_set[s][p] = rat_all_group_rn2[s].valid &&
            (rat_all_group_rn2[s].dst.rclass == FILE_CLASS) &&
            (rat_all_group_rn2[s].dst.idx == PREG_W'(p));
        group_clear[s][p] = rat_all_group_rn2[s].valid &&
            (rat_all_group_rn2[s].dst.rclass == FILE_CLASS) &&
            (rat_all_group_rn2[s].prev == PREG_W'(p));
      end
      group_move[s] = group_set[s] & {ENTRIES{rat_all_group_rn2[s].move}};
    end
  end

  // Follow the shared marks through the group
  // A move marks its register before its own previous mapping is cleared, because
  // a move onto its own source (mv x1, x1) has the register as both.
  always_comb begin
    column_t mark;
    mark = shared_q & ~free_rt;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      mark = (mark & ~(group_set[s] & ~group_move[s])) | group_move[s];
      shared_at[s] = mark;
      clear_kept[s] = group_clear[s] & ~mark;
    end
  end

  // Build the speculative column after each slot of the group. A register cleared
  // within the group is never set again after it, so the order of set and clear is free.
  always_comb begin
    column_t set_acc;
    column_t clear_acc;
    set_acc   = '0;
    clear_acc = '0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      set_acc = set_acc | group_set[s];
      clear_acc = clear_acc | clear_kept[s];
      spec_after[s] = ((spec_q & ~free_rt) | set_acc) & ~clear_acc;
    end
  end

  // Take the speculative column after each checkpoint of the group
  always_comb begin
    for (int k = 0; k < MAX_CKPT_PER_GROUP; k++) copy_column[k] = spec_after[pick_index_rn2[k]];
  end

  // Read the column of the restored slot
  always_comb begin
    restore_column = '0;
    for (int j = 0; j < SLOTS; j++) begin
      if (rcv_all_restore_rs.slot == CKPT_W'(j)) restore_column = slot_q[j];
    end
  end

  // Update the speculative column
  always_comb begin
    spec_d  = spec_q;
    spec_en = 1'b0;
    if (rcv_all_restore_rs.valid) begin
      spec_en = 1'b1;
      spec_d  = rcv_all_restore_rs.retire_map ? retire_d : (restore_column & ~free_rt);
    end else if (group_fire_rn2) begin
      spec_en = 1'b1;
      spec_d  = spec_after[DEC_WIDTH-1];
    end else if (free_any) begin
      spec_en = 1'b1;
      spec_d  = spec_q & ~free_rt;
    end
  end

  // Update the shared marks, which no restore changes
  assign shared_d = group_fire_rn2 ? shared_at[DEC_WIDTH-1] : (shared_q & ~free_rt);

  // Update the retirement column, where constants decode to no row too
  // A previous mapping leaves its bit set at retire, since the register can
  // still have other names. Only the pending free of the next cycle clears it.
  always_comb begin
    retire_set = '0;
    for (int k = 0; k < RET_WIDTH; k++) begin
      for (int p = 0; p < ENTRIES; p++) begin
        if (rob_all_retire_rt[k].valid && (rob_all_retire_rt[k].dst.rclass == FILE_CLASS) &&
            (rob_all_retire_rt[k].dst.idx == PREG_W'(p))) begin
          retire_set[p] = 1'b1;
        end
      end
    end
    retire_clear = free_rt;
    retire_en = |(retire_set | retire_clear);
    retire_d  = (retire_q | retire_set) & ~retire_clear;
  end

  // Update the checkpoint columns
  // Pending frees leave every column, so that a checkpoint column names a
  // register only while a map can, apart from the kept bits of shared registers.
  // No live checkpoint can restore a register whose last name has retired.
  // A checkpoint taken while rename is idle copies the speculative column as
  // it stands, because no group fires in that cycle.
  assign close_write = rat_live_close_rn2.valid && !rcv_all_restore_rs.valid;

  // The checkpoints of one group name distinct slots, so at most one copy hits a slot
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      logic [MAX_CKPT_PER_GROUP-1:0] copy_hit;
      column_t copy_data;
      copy_data = '0;
      for (int k = 0; k < MAX_CKPT_PER_GROUP; k++) begin
        copy_hit[k] = group_fire_rn2 && pick_valid_rn2[k] && (pick_slot_rn2[k] == CKPT_W'(j));
        copy_data   = copy_data | (copy_column[k] & {ENTRIES{copy_hit[k]}});
      end
      slot_d[j]  = slot_q[j];
      slot_en[j] = 1'b0;
      if (|copy_hit) begin
        slot_en[j] = 1'b1;
        slot_d[j]  = copy_data;
      end else if (restore_retire_map && (ring_committed_rs == CKPT_W'(j))) begin
        slot_en[j] = 1'b1;
        slot_d[j]  = retire_d;
      end else if (close_write && (rat_live_close_rn2.slot == CKPT_W'(j))) begin
        slot_en[j] = 1'b1;
        slot_d[j]  = spec_q & ~free_rt;
      end else if (free_any) begin
        slot_en[j] = 1'b1;
        slot_d[j]  = slot_q[j] & ~free_rt;
      end
    end
  end

  // Merge the columns in use into the named vector for the next cycle
  // A slot outside the ring keeps its old column, so it is left out. A
  // checkpoint taken while rename is idle is outside the ring until a group
  // binds to it, and until then the speculative column holds its names.
  always_comb begin
    named_d = spec_d | retire_d;
    for (int j = 0; j < SLOTS; j++) begin
      named_d = named_d | (slot_d[j] & {ENTRIES{!ring_idle_rs[j]}});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_q   <= RESET_COLUMN;
      retire_q <= RESET_COLUMN;
      named_q  <= RESET_COLUMN;
      shared_q <= '0;
    end else begin
      if (spec_en) spec_q <= spec_d;
      if (retire_en) retire_q <= retire_d;
      named_q <= named_d;
      shared_q <= shared_d;
    end
  end

  for (genvar j = 0; j < SLOTS; j++) begin : g_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_q[j] <= RESET_COLUMN;
      end else if (slot_en[j]) begin
        slot_q[j] <= slot_d[j];
      end
    end
  end

  // Filter the result registers on the start-of-cycle masks
  always_comb begin
    for (int i = 0; i < WRITERS; i++) begin
      logic named_hit;
      named_hit = 1'b0;
      for (int p = 0; p < ENTRIES; p++) begin
        if (byp_all_result_wb[i].dst.idx == PREG_W'(p)) named_hit = named_q[p];
      end
      live_prf_keep_wb[i] = byp_all_result_wb[i].valid &&
          (byp_all_result_wb[i].dst.rclass == FILE_CLASS) && (rcv_all_precise_rt || named_hit);
    end
  end

  assign live_fl_retire_map_rt = MAX_PREGS'(retire_q);

endmodule
