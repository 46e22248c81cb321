// Write queue cover point

// The reset only disables the cover property here, it is not a synchronous flop input
// verilator lint_off SYNCASYNCNET

module spk_prf_bank_cover_chk #(
    parameter int WQ_ENTRIES = 8,
    parameter int SUM_W = 8,
    parameter int RANK_W = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic [ SUM_W-1:0] wq_count_sum,
    input logic [RANK_W-1:0] new_count
);

  // Fill the queue to its last entry with three or more new results
  c_wq_full_three :
  cover property (@(posedge clk) disable iff (!rst_n)
      new_count >= RANK_W'(3) && wq_count_sum == SUM_W'(WQ_ENTRIES + 2));

endmodule

bind spk_prf_bank spk_prf_bank_cover_chk #(
    .WQ_ENTRIES(WQ_ENTRIES),
    .SUM_W     (SUM_W),
    .RANK_W    (RANK_W)
) u_prf_bank_cover_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .wq_count_sum(wq_count_sum),
    .new_count   (new_count)
);
