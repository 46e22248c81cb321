// Freelist checker

module spk_freelist_chk
  import spk_pkg::*;
#(
    parameter cfg_t    CFG        = CFG_SERVER,
    parameter rclass_e FILE_CLASS = RC_INT,
    parameter int      ENTRIES    = 224
) (
    input logic                                                                   clk,
    input logic                                                                   rst_n,
    input logic     [           ENTRIES-1:0]                                      free_q,
    input logic     [    CFG.ckpt_slots-1:0][                        ENTRIES-1:0] alloc_q,
    input logic     [         NUM_BANKS-1:0]                                      pick_valid_q,
    input logic     [         NUM_BANKS-1:0][                          ROW_W-1:0] pick_row_q,
    input logic     [         NUM_BANKS-1:0][$clog2(ENTRIES / NUM_BANKS + 1)-1:0] count_q,
    input logic     [         DEC_WIDTH-1:0]                                      rat_fl_req_rn1,
    input logic     [         DEC_WIDTH-1:0]                                      rat_fl_take_rn1,
    input logic     [         DEC_WIDTH-1:0]                                      fl_rat_avail_rn1,
    input logic     [         DEC_WIDTH-1:0][                         PREG_W-1:0] fl_rat_preg_rn1,
    input logic     [           ENTRIES-1:0]                                      alloc_mask,
    input logic     [           ENTRIES-1:0]                                      retire_free,
    input logic                                                                   group_fire_rn2,
    input logic     [MAX_CKPT_PER_GROUP-1:0]                                      pick_valid_rn2,
    input logic     [MAX_CKPT_PER_GROUP-1:0][                         CKPT_W-1:0] pick_slot_rn2,
    // Only the valid bit is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input restore_t                                                               rcv_all_restore_rs
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int SLOTS = CFG.ckpt_slots;

  logic [ENTRIES-1:0] alloc_any;
  logic [ENTRIES-1:0] alloc_twice;
  logic [ENTRIES-1:0] pick_regs;
  logic               banks_distinct;
  logic [       31:0] mapped_total;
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
    for (int b = 0; b < NUM_BANKS; b++) begin
      mapped_total = mapped_total + 32'(count_q[b]);
    end
  end

  // A register is free or held by one allocation vector, never both
  a_free_not_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) (free_q & alloc_any) == '0);

  a_allocated_once :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_twice == '0);

  // Registers are freed once and allocated only while free
  a_no_double_free :
  assert property (@(posedge clk) disable iff (!rst_n) (retire_free & free_q) == '0);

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

  // The speculative map names exactly one register per logical register
  a_mapped_total :
  assert property (@(posedge clk) disable iff (!rst_n) mapped_total == 32'(CFG.lregs));

endmodule

bind spk_freelist_file spk_freelist_chk #(
    .CFG       (CFG),
    .FILE_CLASS(FILE_CLASS),
    .ENTRIES   (ENTRIES)
) u_freelist_chk (.*);
