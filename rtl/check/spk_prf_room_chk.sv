// Register bank room checks

module spk_prf_room_chk
  import spk_pkg::*;
#(
    parameter int WQ_ENTRIES = 8,
    parameter int QUEUE_W = 4,
    parameter int WRITER_COUNT_W = 3,
    parameter int ARRIVE_W = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [       QUEUE_W-1:0] queued,
    input logic [WRITER_COUNT_W-1:0] written,
    input logic [      ARRIVE_W-1:0] arrive_next,
    input logic [WRITER_COUNT_W-1:0] variable_count,
    input logic [        ROOM_W-1:0] room_d,
    input logic [        ROOM_W-1:0] room_q
);

  a_room_range :
  assert property (@(posedge clk) disable iff (!rst_n) room_q <= ROOM_W'(WQ_ENTRIES));

  // Room never above the entries free after this cycle's writes
  a_room_free :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(room_d) + 32'(queued) <= 32'(WQ_ENTRIES))
  else $error("room %0d with %0d entries queued", room_d, queued);

  // Writes arrive only as scheduled or as the room allowed
  // Fixed-latency results were counted one cycle earlier as due next, and
  // variable-latency ones as ranks that the previous room let through.
  a_writes_committed :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 32'(written) <= 32'($past(
      arrive_next
  )) + 32'($past(
      variable_count
  )))
  else
    $error(
        "bank took %0d writes, only %0d were committed",
        written,
        32'($past(
            arrive_next
        )) + 32'($past(
            variable_count
        ))
    );

endmodule

bind spk_prf_room spk_prf_room_chk #(
    .WQ_ENTRIES    (WQ_ENTRIES),
    .QUEUE_W       (QUEUE_W),
    .WRITER_COUNT_W(WRITER_COUNT_W),
    .ARRIVE_W      (ARRIVE_W)
) u_prf_room_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .queued        (bank_room_queued_wb),
    .written       (bank_room_written_wb),
    .arrive_next   (arrive_q[0]),
    .variable_count(variable_count),
    .room_d        (room_d),
    .room_q        (room_q)
);
