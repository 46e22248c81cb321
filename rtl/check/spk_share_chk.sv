// Share count checker

module spk_share_chk
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic clk,
    input logic rst_n,

    // Only the class, move bit and register fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input retire_t [RET_WIDTH-1:0] rob_all_retire_rt,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [RET_WIDTH-1:0] int_retire,
    input logic [RET_WIDTH-1:0] fp_retire,
    input logic [CFG.int_pregs-1:0][SHARE_W-1:0] int_count_q,
    input logic [CFG.fp_pregs-1:0][SHARE_W-1:0] fp_count_q,
    input logic [CFG.int_pregs-1:0][SHARE_W+1:0] int_sum,
    input logic [CFG.fp_pregs-1:0][SHARE_W+1:0] fp_sum,
    input logic [CFG.int_pregs-1:0] int_free_d,
    input logic [CFG.fp_pregs-1:0] fp_free_d,
    input logic [MAX_PREGS-1:0] shr_all_int_free_rt,
    input logic [MAX_PREGS-1:0] shr_all_fp_free_rt
);

  localparam int INT_REGS = CFG.int_pregs;
  localparam int FP_REGS = CFG.fp_pregs;
  localparam int SHARE_MAX = (1 << SHARE_W) - 1;

  // Registers that the retirement map names, kept from the retire stream alone
  logic [INT_REGS-1:0] int_named_q;
  logic [INT_REGS-1:0] int_named_d;
  logic [ FP_REGS-1:0] fp_named_q;
  logic [ FP_REGS-1:0] fp_named_d;

  // Findings of this cycle, one bit a register
  logic [INT_REGS-1:0] int_over;
  logic [ FP_REGS-1:0] fp_over;
  logic [INT_REGS-1:0] int_loss_unnamed;
  logic [ FP_REGS-1:0] fp_loss_unnamed;
  logic [INT_REGS-1:0] int_free_unused;
  logic [ FP_REGS-1:0] fp_free_unused;
  logic [INT_REGS-1:0] int_written_free;
  logic [ FP_REGS-1:0] fp_written_free;
  logic [INT_REGS-1:0] int_alloc_named;
  logic [ FP_REGS-1:0] fp_alloc_named;
  logic [INT_REGS-1:0] int_move_unnamed;
  logic [ FP_REGS-1:0] fp_move_unnamed;
  logic [INT_REGS-1:0] int_count_unnamed;
  logic [ FP_REGS-1:0] fp_count_unnamed;

  // Follow one register through a retire group in program order
  // A register whose last event in the group is a destination keeps a name,
  // whatever previous mappings came before it.
  function automatic void walk(
      input logic [RET_WIDTH-1:0] retire, input logic [PREG_W-1:0] preg, input logic named,
      output logic last_write, output logic any_loss, output logic loss_unnamed,
      output logic alloc_named, output logic move_unnamed);
    logic known;
    known = named;
    last_write = 1'b0;
    any_loss = 1'b0;
    loss_unnamed = 1'b0;
    alloc_named = 1'b0;
    move_unnamed = 1'b0;
    for (int k = 0; k < RET_WIDTH; k++) begin
      if (retire[k]) begin
        if (rob_all_retire_rt[k].prev == preg) begin
          if (!known) loss_unnamed = 1'b1;
          last_write = 1'b0;
          any_loss   = 1'b1;
        end
        if (rob_all_retire_rt[k].dst.idx == preg) begin
          if (rob_all_retire_rt[k].move && !known) move_unnamed = 1'b1;
          if (!rob_all_retire_rt[k].move && known) alloc_named = 1'b1;
          known = 1'b1;
          last_write = 1'b1;
        end
      end
    end
  endfunction

  // Check every register of both files
  always_comb begin
    for (int p = 0; p < INT_REGS; p++) begin
      logic last_write;
      logic any_loss;
      walk(int_retire, PREG_W'(p), int_named_q[p], last_write, any_loss, int_loss_unnamed[p],
           int_alloc_named[p], int_move_unnamed[p]);
      int_over[p] = $signed(int_sum[p]) > $signed((SHARE_W + 2)'(SHARE_MAX));
      int_free_unused[p] = int_free_d[p] && !any_loss;
      int_written_free[p] = int_free_d[p] && last_write;
      int_count_unnamed[p] = (int_count_q[p] != '0) && !int_named_q[p];
      int_named_d[p] = last_write || (int_named_q[p] && !int_free_d[p]) ||
          (any_loss && !int_free_d[p]);
    end
    for (int p = 0; p < FP_REGS; p++) begin
      logic last_write;
      logic any_loss;
      walk(fp_retire, PREG_W'(p), fp_named_q[p], last_write, any_loss, fp_loss_unnamed[p],
           fp_alloc_named[p], fp_move_unnamed[p]);
      fp_over[p] = $signed(fp_sum[p]) > $signed((SHARE_W + 2)'(SHARE_MAX));
      fp_free_unused[p] = fp_free_d[p] && !any_loss;
      fp_written_free[p] = fp_free_d[p] && last_write;
      fp_count_unnamed[p] = (fp_count_q[p] != '0) && !fp_named_q[p];
      fp_named_d[p] = last_write || (fp_named_q[p] && !fp_free_d[p]) ||
          (any_loss && !fp_free_d[p]);
    end
  end

  // Start from the reset map, which names the first lregs registers of each file
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < INT_REGS; p++) int_named_q[p] <= (p < int'(CFG.lregs));
      for (int p = 0; p < FP_REGS; p++) fp_named_q[p] <= (p < int'(CFG.lregs));
    end else begin
      int_named_q <= int_named_d;
      fp_named_q  <= fp_named_d;
    end
  end

  // A count never passes 31, so the saturation never acts
  a_int_count_fits :
  assert property (@(posedge clk) disable iff (!rst_n) int_over == '0);

  a_fp_count_fits :
  assert property (@(posedge clk) disable iff (!rst_n) fp_over == '0);

  // A previous mapping names a register that has a name, and a free follows one
  a_int_loss_named :
  assert property (@(posedge clk) disable iff (!rst_n) int_loss_unnamed == '0);

  a_fp_loss_named :
  assert property (@(posedge clk) disable iff (!rst_n) fp_loss_unnamed == '0);

  a_int_free_on_loss :
  assert property (@(posedge clk) disable iff (!rst_n) int_free_unused == '0);

  a_fp_free_on_loss :
  assert property (@(posedge clk) disable iff (!rst_n) fp_free_unused == '0);

  // A register is never freed when the group leaves it a name
  a_int_free_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) int_written_free == '0);

  a_fp_free_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) fp_written_free == '0);

  // An allocation retires only on an unnamed register, and a move only on a named one
  a_int_alloc_unnamed :
  assert property (@(posedge clk) disable iff (!rst_n) int_alloc_named == '0);

  a_fp_alloc_unnamed :
  assert property (@(posedge clk) disable iff (!rst_n) fp_alloc_named == '0);

  a_int_move_named :
  assert property (@(posedge clk) disable iff (!rst_n) int_move_unnamed == '0);

  a_fp_move_named :
  assert property (@(posedge clk) disable iff (!rst_n) fp_move_unnamed == '0);

  // Only a named register carries extra names
  a_int_count_named :
  assert property (@(posedge clk) disable iff (!rst_n) int_count_unnamed == '0);

  a_fp_count_named :
  assert property (@(posedge clk) disable iff (!rst_n) fp_count_unnamed == '0);

  // Integer register 0 is never freed, and no free lies above the file
  a_x0_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !shr_all_int_free_rt[0]);

  a_free_in_file :
  assert property (@(posedge clk) disable iff (!rst_n)
      (shr_all_int_free_rt >> INT_REGS) == '0 && (shr_all_fp_free_rt >> FP_REGS) == '0);

  // Cases the tests must reach
  logic fp_count_full;
  logic shared_free;
  logic group_alloc_free;

  always_comb begin
    fp_count_full = 1'b0;
    shared_free = 1'b0;
    group_alloc_free = 1'b0;
    for (int p = 0; p < FP_REGS; p++) begin
      fp_count_full |= fp_count_q[p] == SHARE_W'(SHARE_MAX);
      shared_free |= fp_free_d[p] && fp_count_q[p] != '0;
      group_alloc_free |= fp_free_d[p] && !fp_named_q[p];
    end
    for (int p = 0; p < INT_REGS; p++) begin
      shared_free |= int_free_d[p] && int_count_q[p] != '0;
      group_alloc_free |= int_free_d[p] && !int_named_q[p];
    end
  end

  c_fp_count_full :
  cover property (@(posedge clk) disable iff (!rst_n) fp_count_full);

  c_shared_free :
  cover property (@(posedge clk) disable iff (!rst_n) shared_free);

  c_group_alloc_free :
  cover property (@(posedge clk) disable iff (!rst_n) group_alloc_free);

endmodule

bind spk_share spk_share_chk #(.CFG(CFG)) u_share_chk (.*);
