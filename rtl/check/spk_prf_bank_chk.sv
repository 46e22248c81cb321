// Register bank checks

module spk_prf_bank_chk
  import spk_pkg::*;
#(
    parameter int WQ_ENTRIES = 8,
    parameter int QUEUE_W = 4,
    parameter int SUM_W = 8,
    parameter int RANK_W = 3,
    parameter int ARRIVE_W = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic [ QUEUE_W-1:0] wq_count_q,
    input logic [   SUM_W-1:0] wq_count_sum,
    input logic [  RANK_W-1:0] new_count,
    input logic [ARRIVE_W-1:0] arrive_next,
    input logic [  RANK_W-1:0] variable_count,
    input logic [  ROOM_W-1:0] room_q
);

  // Queue never overflows
  a_wq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count_sum <= SUM_W'(WQ_ENTRIES + 2))
  else $error("write queue overflow: %0d entries would remain", wq_count_sum - SUM_W'(2));

  a_wq_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count_q <= QUEUE_W'(WQ_ENTRIES));

  a_room_range :
  assert property (@(posedge clk) disable iff (!rst_n) room_q <= ROOM_W'(WQ_ENTRIES));

  // Writes arrive only as scheduled or as the room allowed
  // Fixed-latency results were counted one cycle earlier as due next, and
  // variable-latency ones as ranks that the previous room let through.
  a_writes_committed :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 32'(new_count) <= 32'($past(
      arrive_next
  )) + 32'($past(
      variable_count
  )))
  else
    $error(
        "bank took %0d writes, only %0d were committed",
        new_count,
        32'($past(
            arrive_next
        )) + 32'($past(
            variable_count
        ))
    );

endmodule

bind spk_prf_bank spk_prf_bank_chk #(
    .WQ_ENTRIES(WQ_ENTRIES),
    .QUEUE_W   (QUEUE_W),
    .SUM_W     (SUM_W),
    .RANK_W    (RANK_W),
    .ARRIVE_W  (ARRIVE_W)
) u_prf_bank_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .wq_count_q    (wq_count_q),
    .wq_count_sum  (wq_count_sum),
    .new_count     (new_count),
    .arrive_next   (arrive_q[0]),
    .variable_count(variable_count),
    .room_q        (room_q)
);
