// Register bank checks

module spk_prf_bank_chk
  import spk_pkg::*;
#(
    parameter int DEPTH = 28,
    parameter int WRITERS = NUM_INT_BUSES,
    parameter int WQ_ENTRIES = 8,
    parameter int QUEUE_W = 4,
    parameter int SUM_W = 8
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic [        QUEUE_W-1:0]                 wq_count_q,
    input logic [          SUM_W-1:0]                 wq_count_sum,
    input logic [BANK_READ_PORTS-1:0][     ROW_W-1:0] prf_bank_read_row_rr,
    input logic [        WRITERS-1:0]                 prf_bank_write_valid_wb,
    input logic [        WRITERS-1:0][     ROW_W-1:0] prf_bank_write_row_wb,
    input logic [     WQ_ENTRIES-1:0]                 wq_entry_live,
    input logic [     WQ_ENTRIES-1:0][ROW_W+XLEN-1:0] wq_entry_q
);

  // Queue never overflows
  a_wq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count_sum <= SUM_W'(WQ_ENTRIES + 2))
  else $error("write queue overflow: %0d entries would remain", wq_count_sum - SUM_W'(2));

  a_wq_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count_q <= QUEUE_W'(WQ_ENTRIES));

  // Address only rows that hold registers, because the constants map to the rows above them
  for (genvar port = 0; port < BANK_READ_PORTS; port++) begin : g_read
    a_read_row :
    assert property (@(posedge clk) disable iff (!rst_n) int'(prf_bank_read_row_rr[port]) < DEPTH)
    else $error("read port %0d addresses row %0d of %0d", port, prf_bank_read_row_rr[port], DEPTH);
  end

  for (genvar j = 0; j < WRITERS; j++) begin : g_write
    a_write_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        prf_bank_write_valid_wb[j] |-> int'(prf_bank_write_row_wb[j]) < DEPTH)
    else $error("writer %0d addresses row %0d of %0d", j, prf_bank_write_row_wb[j], DEPTH);
  end

  for (genvar k = 0; k < WQ_ENTRIES; k++) begin : g_queue
    a_queue_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        wq_entry_live[k] |-> int'(wq_entry_q[k][ROW_W+XLEN-1:XLEN]) < DEPTH)
    else $error("write queue entry %0d holds a row above %0d", k, DEPTH);
  end

endmodule

bind spk_prf_bank spk_prf_bank_chk #(
    .DEPTH     (DEPTH),
    .WRITERS   (WRITERS),
    .WQ_ENTRIES(WQ_ENTRIES),
    .QUEUE_W   (QUEUE_W),
    .SUM_W     (SUM_W)
) u_prf_bank_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .wq_count_q             (wq_count_q),
    .wq_count_sum           (wq_count_sum),
    .prf_bank_read_row_rr   (prf_bank_read_row_rr),
    .prf_bank_write_valid_wb(prf_bank_write_valid_wb),
    .prf_bank_write_row_wb  (prf_bank_write_row_wb),
    .wq_entry_live          (wq_entry_live),
    .wq_entry_q             (wq_entry_q)
);
