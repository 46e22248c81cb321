// Write filter cover point

// The reset only disables the cover property here, it is not a synchronous flop input
// verilator lint_off SYNCASYNCNET

module spk_live_cover_chk
  import spk_pkg::*;
#(
    parameter cfg_t CFG     = CFG_SERVER,
    parameter int   ENTRIES = 224,
    parameter int   WRITERS = NUM_INT_BUSES
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          group_fire_rn2,
    input logic    [MAX_CKPT_PER_GROUP-1:0]              pick_valid_rn2,
    input logic    [MAX_CKPT_PER_GROUP-1:0][ CKPT_W-1:0] pick_slot_rn2,
    input logic    [MAX_CKPT_PER_GROUP-1:0][ENTRIES-1:0] copy_column,
    input logic    [           ENTRIES-1:0]              spec_d,
    input logic    [           ENTRIES-1:0]              retire_d,
    input logic    [    CFG.ckpt_slots-1:0][ENTRIES-1:0] slot_d,
    input logic    [         MAX_SLOTS-1:0]              ring_idle_rs,
    input logic    [MAX_CKPT_PER_GROUP-1:0][$clog2(DEC_WIDTH)-1:0] pick_index_rn2,
    input logic    [         DEC_WIDTH-1:0][ENTRIES-1:0] group_move,
    input logic    [           ENTRIES-1:0]              shared_q,
    input logic    [           ENTRIES-1:0]              retire_q,
    input logic    [           ENTRIES-1:0]              free_rt,
    input logic                                          restore_retire_map,
    input result_t [           WRITERS-1:0]              byp_all_result_wb,
    input logic    [           WRITERS-1:0]              live_prf_keep_wb
);

  localparam int SLOTS = CFG.ckpt_slots;

  // Find a kept write whose register only the checkpoint taken this cycle
  // names from the next cycle on
  logic kept_for_new_ckpt;

  always_comb begin
    kept_for_new_ckpt = 1'b0;
    for (int i = 0; i < WRITERS; i++) begin
      int p;
      p = int'(byp_all_result_wb[i].dst.idx);
      for (int k = 0; k < MAX_CKPT_PER_GROUP; k++) begin
        logic only_this;
        only_this = live_prf_keep_wb[i] && p < ENTRIES && group_fire_rn2 && pick_valid_rn2[k] &&
            copy_column[k][p] && !spec_d[p] && !retire_d[p];
        for (int j = 0; j < SLOTS; j++) begin
          if (CKPT_W'(j) != pick_slot_rn2[k] && slot_d[j][p] && !ring_idle_rs[j]) only_this = 1'b0;
        end
        kept_for_new_ckpt |= only_this;
      end
    end
  end

  c_kept_for_new_ckpt :
  cover property (@(posedge clk) disable iff (!rst_n) kept_for_new_ckpt);

  // Free a register that an eliminated move shared
  c_shared_freed :
  cover property (@(posedge clk) disable iff (!rst_n) (shared_q & free_rt) != '0);

  // Apply a pending free of a retirement-column register in a retirement-map restore
  c_free_retire_restore :
  cover property (@(posedge clk) disable iff (!rst_n)
      restore_retire_map && ((retire_q & free_rt) != '0));

  // Copy the column at a checkpoint after a move of the same group
  logic copy_after_move;

  always_comb begin
    copy_after_move = 1'b0;
    for (int k = 0; k < MAX_CKPT_PER_GROUP; k++) begin
      for (int s = 0; s < DEC_WIDTH; s++) begin
        if (group_fire_rn2 && pick_valid_rn2[k] && (s <= int'(pick_index_rn2[k])) &&
            (group_move[s] != '0)) begin
          copy_after_move = 1'b1;
        end
      end
    end
  end

  c_copy_after_move :
  cover property (@(posedge clk) disable iff (!rst_n) copy_after_move);

  // Write every checkpoint column of a full group in one cycle
  c_all_columns :
  cover property (@(posedge clk) disable iff (!rst_n) group_fire_rn2 && &pick_valid_rn2);

endmodule

bind spk_live_file spk_live_cover_chk #(
    .CFG    (CFG),
    .ENTRIES(ENTRIES),
    .WRITERS(WRITERS)
) u_live_cover_chk (.*);
