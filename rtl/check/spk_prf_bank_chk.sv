// Register bank checks

module spk_prf_bank_chk
  import spk_pkg::*;
#(
    parameter int WQ_ENTRIES = 8,
    parameter int QUEUE_W = 4,
    parameter int SUM_W = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic [QUEUE_W-1:0] wq_count_q,
    input logic [  SUM_W-1:0] wq_count_sum
);

  // Queue never overflows
  a_wq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count_sum <= SUM_W'(WQ_ENTRIES + 2))
  else $error("write queue overflow: %0d entries would remain", wq_count_sum - SUM_W'(2));

  a_wq_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count_q <= QUEUE_W'(WQ_ENTRIES));

endmodule

bind spk_prf_bank spk_prf_bank_chk #(
    .WQ_ENTRIES(WQ_ENTRIES),
    .QUEUE_W   (QUEUE_W),
    .SUM_W     (SUM_W)
) u_prf_bank_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .wq_count_q  (wq_count_q),
    .wq_count_sum(wq_count_sum)
);
