// Share counts

module spk_share
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic clk,
    input logic rst_n,

    // Only the class, move bit and register fields of a retire slot are read
    /* verilator lint_off UNUSEDSIGNAL */
    input retire_t [RET_WIDTH-1:0] rob_all_retire_rt,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [MAX_PREGS-1:0] shr_all_int_free_rt,
    output logic [MAX_PREGS-1:0] shr_all_fp_free_rt
);

  localparam int INT_REGS = CFG.int_pregs;
  localparam int FP_REGS = CFG.fp_pregs;
  localparam int HITS_W = $clog2(RET_WIDTH + 1);
  localparam int SUM_W = SHARE_W + 2;
  localparam logic [SHARE_W-1:0] SHARE_MAX = '1;

  typedef logic signed [SUM_W-1:0] sum_t;

  logic [ RET_WIDTH-1:0]              int_retire;
  logic [ RET_WIDTH-1:0]              fp_retire;
  logic [ RET_WIDTH-1:0]              int_move;
  logic [ RET_WIDTH-1:0]              fp_move;
  logic                               int_retire_any;
  logic                               fp_retire_any;

  logic [  INT_REGS-1:0][SHARE_W-1:0] int_count_q;
  logic [  INT_REGS-1:0][SHARE_W-1:0] int_count_d;
  logic [  INT_REGS-1:0][  SUM_W-1:0] int_sum;
  logic [  INT_REGS-1:0]              int_free_d;
  logic [   FP_REGS-1:0][SHARE_W-1:0] fp_count_q;
  logic [   FP_REGS-1:0][SHARE_W-1:0] fp_count_d;
  logic [   FP_REGS-1:0][  SUM_W-1:0] fp_sum;
  logic [   FP_REGS-1:0]              fp_free_d;

  // Net change of one register over a retire group
  function automatic sum_t group_sum(input logic [SHARE_W-1:0] count,
                                     input logic [RET_WIDTH-1:0] gains,
                                     input logic [RET_WIDTH-1:0] losses);
    logic [HITS_W-1:0] added;
    logic [HITS_W-1:0] removed;
    added   = '0;
    removed = '0;
    for (int k = 0; k < RET_WIDTH; k++) begin
      added   = added + HITS_W'(gains[k]);
      removed = removed + HITS_W'(losses[k]);
    end
    return sum_t'({1'b0, count}) + sum_t'({1'b0, added}) - sum_t'({1'b0, removed});
  endfunction

  // Qualify the retire slots by file
  always_comb begin
    for (int k = 0; k < RET_WIDTH; k++) begin
      int_retire[k] = rob_all_retire_rt[k].valid && (rob_all_retire_rt[k].dst.rclass == RC_INT);
      fp_retire[k]  = rob_all_retire_rt[k].valid && (rob_all_retire_rt[k].dst.rclass == RC_FP);
      int_move[k]   = int_retire[k] && rob_all_retire_rt[k].move;
      fp_move[k]    = fp_retire[k] && rob_all_retire_rt[k].move;
    end
    int_retire_any = |int_retire;
    fp_retire_any  = |fp_retire;
  end

  // Count the integer registers. A constant tag lies above INT_REGS and
  // decodes to no register. Register 0 belongs to x0 and is never freed.
  always_comb begin
    for (int p = 0; p < INT_REGS; p++) begin
      logic [RET_WIDTH-1:0] gains;
      logic [RET_WIDTH-1:0] losses;
      for (int k = 0; k < RET_WIDTH; k++) begin
        gains[k]  = int_move[k] && (rob_all_retire_rt[k].dst.idx == PREG_W'(p));
        losses[k] = int_retire[k] && (rob_all_retire_rt[k].prev == PREG_W'(p));
      end
      int_sum[p] = group_sum(int_count_q[p], gains, losses);
      int_free_d[p] = int_sum[p][SUM_W-1] && (p != 0);
      if (int_sum[p][SUM_W-1]) int_count_d[p] = '0;
      else if (int_sum[p][SUM_W-2:SHARE_W] != '0) int_count_d[p] = SHARE_MAX;
      else int_count_d[p] = int_sum[p][SHARE_W-1:0];
    end
  end

  // Count the FP registers
  always_comb begin
    for (int p = 0; p < FP_REGS; p++) begin
      logic [RET_WIDTH-1:0] gains;
      logic [RET_WIDTH-1:0] losses;
      for (int k = 0; k < RET_WIDTH; k++) begin
        gains[k]  = fp_move[k] && (rob_all_retire_rt[k].dst.idx == PREG_W'(p));
        losses[k] = fp_retire[k] && (rob_all_retire_rt[k].prev == PREG_W'(p));
      end
      fp_sum[p] = group_sum(fp_count_q[p], gains, losses);
      fp_free_d[p] = fp_sum[p][SUM_W-1];
      if (fp_sum[p][SUM_W-1]) fp_count_d[p] = '0;
      else if (fp_sum[p][SUM_W-2:SHARE_W] != '0) fp_count_d[p] = SHARE_MAX;
      else fp_count_d[p] = fp_sum[p][SHARE_W-1:0];
    end
  end

  // Register the counts and the free decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_count_q <= '0;
      fp_count_q <= '0;
      shr_all_int_free_rt <= '0;
      shr_all_fp_free_rt <= '0;
    end else begin
      if (int_retire_any) int_count_q <= int_count_d;
      if (fp_retire_any) fp_count_q <= fp_count_d;
      shr_all_int_free_rt <= MAX_PREGS'(int_free_d);
      shr_all_fp_free_rt <= MAX_PREGS'(fp_free_d);
    end
  end

endmodule
