// Register file bank with write queue

module spk_prf_bank
  import spk_pkg::*;
#(
    parameter int DEPTH = 28,
    parameter int WRITERS = NUM_INT_BUSES,
    parameter int WQ_ENTRIES = 8,
    localparam int QUEUE_W = $clog2(WQ_ENTRIES + 1),
    localparam int RANK_W = $clog2(WRITERS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Reads
    input  logic [BANK_READ_PORTS-1:0][ROW_W-1:0] prf_bank_read_row_rr,
    output logic [BANK_READ_PORTS-1:0][ XLEN-1:0] bank_prf_read_value_rr,

    // Results, writer i has rank i+1
    input logic [WRITERS-1:0]            prf_bank_write_valid_wb,
    input logic [WRITERS-1:0][ROW_W-1:0] prf_bank_write_row_wb,
    input logic [WRITERS-1:0][ XLEN-1:0] prf_bank_write_value_wb,

    // Queue state for the room count
    output logic [QUEUE_W-1:0] bank_room_queued_wb,
    output logic [ RANK_W-1:0] bank_room_written_wb
);

  localparam int SUM_W = QUEUE_W + RANK_W + 1;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [XLEN-1:0]  value;
  } wq_entry_t;

  // Write queue, entry 0 oldest
  logic      [         QUEUE_W-1:0]               wq_count_q;
  logic      [         QUEUE_W-1:0]               wq_count_d;
  logic      [           SUM_W-1:0]               wq_count_sum;
  wq_entry_t [      WQ_ENTRIES-1:0]               wq_entry_q;
  wq_entry_t [      WQ_ENTRIES-1:0]               wq_entry_d;
  logic      [      WQ_ENTRIES-1:0]               wq_entry_en;
  logic      [      WQ_ENTRIES-1:0]               wq_entry_live;
  logic      [                 1:0]               wq_drain;

  // New results ordered by rank
  logic      [         WRITERS-1:0][  RANK_W-1:0] new_rank;
  logic      [          RANK_W-1:0]               new_count;
  logic      [BANK_WRITE_PORTS-1:0][ WRITERS-1:0] new_pick;
  wq_entry_t [BANK_WRITE_PORTS-1:0]               new_entry;
  logic      [      WQ_ENTRIES-1:0][ WRITERS-1:0] new_to_entry;

  // Array write ports
  logic      [BANK_WRITE_PORTS-1:0]               ram_write_en;
  wq_entry_t [BANK_WRITE_PORTS-1:0]               ram_write_entry;
  logic      [BANK_WRITE_PORTS-1:0][   ROW_W-1:0] ram_write_row;
  logic      [BANK_WRITE_PORTS-1:0][    XLEN-1:0] ram_write_value;
  logic      [ BANK_READ_PORTS-1:0][    XLEN-1:0] ram_read_value;

  // Rank new results in input order
  always_comb begin
    new_count = '0;
    for (int j = 0; j < WRITERS; j++) begin
      new_rank[j] = new_count;
      new_count   = new_count + RANK_W'(prf_bank_write_valid_wb[j]);
    end
  end

  for (genvar n = 0; n < BANK_WRITE_PORTS; n++) begin : g_new_pick
    for (genvar j = 0; j < WRITERS; j++) begin : g_writer
      assign new_pick[n][j] = prf_bank_write_valid_wb[j] && (new_rank[j] == RANK_W'(n));
    end

    always_comb begin
      new_entry[n] = '0;
      for (int j = 0; j < WRITERS; j++) begin
        new_entry[n] |= {ROW_W + XLEN{new_pick[n][j]}} &
            {prf_bank_write_row_wb[j], prf_bank_write_value_wb[j]};
      end
    end
  end

  // Drain the two oldest queue entries first
  assign wq_drain = (wq_count_q >= QUEUE_W'(2)) ? 2'd2 : wq_count_q[1:0];

  // Give the ports left over to the oldest new results
  always_comb begin
    unique case (wq_drain)
      2'd0: begin
        ram_write_entry[0] = new_entry[0];
        ram_write_entry[1] = new_entry[1];
        ram_write_en[0]    = new_count >= RANK_W'(1);
        ram_write_en[1]    = new_count >= RANK_W'(2);
      end
      2'd1: begin
        ram_write_entry[0] = wq_entry_q[0];
        ram_write_entry[1] = new_entry[0];
        ram_write_en[0]    = 1'b1;
        ram_write_en[1]    = new_count >= RANK_W'(1);
      end
      default: begin
        ram_write_entry[0] = wq_entry_q[0];
        ram_write_entry[1] = wq_entry_q[1];
        ram_write_en[0]    = 1'b1;
        ram_write_en[1]    = 1'b1;
      end
    endcase
  end

  for (genvar port = 0; port < BANK_WRITE_PORTS; port++) begin : g_ram_write
    assign ram_write_row[port]   = ram_write_entry[port].row;
    assign ram_write_value[port] = ram_write_entry[port].value;
  end

  // Queue the rest behind the entries that stay
  // New result j lands in entry count + rank - 2 once the ports are used up.
  for (genvar k = 0; k < WQ_ENTRIES; k++) begin : g_wq_entry
    localparam int NEXT_ONE = (k + 1 < WQ_ENTRIES) ? k + 1 : k;
    localparam int NEXT_TWO = (k + 2 < WQ_ENTRIES) ? k + 2 : k;

    for (genvar j = 0; j < WRITERS; j++) begin : g_writer
      assign new_to_entry[k][j] = prf_bank_write_valid_wb[j] &&
          ({{(SUM_W - QUEUE_W) {1'b0}}, wq_count_q} + {{(SUM_W - RANK_W) {1'b0}}, new_rank[j]}
           == SUM_W'(k + 2));
    end

    always_comb begin
      wq_entry_d[k]  = wq_entry_q[k];
      wq_entry_en[k] = 1'b0;
      if ((wq_drain != 2'd0) && (SUM_W'(k) + SUM_W'(wq_drain) < SUM_W'(wq_count_q))) begin
        wq_entry_d[k]  = (wq_drain == 2'd1) ? wq_entry_q[NEXT_ONE] : wq_entry_q[NEXT_TWO];
        wq_entry_en[k] = 1'b1;
      end else if (|new_to_entry[k]) begin
        wq_entry_d[k] = '0;
        for (int j = 0; j < WRITERS; j++) begin
          wq_entry_d[k] |= {ROW_W + XLEN{new_to_entry[k][j]}} &
              {prf_bank_write_row_wb[j], prf_bank_write_value_wb[j]};
        end
        wq_entry_en[k] = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (wq_entry_en[k]) begin
        wq_entry_q[k] <= wq_entry_d[k];
      end
    end

    assign wq_entry_live[k] = QUEUE_W'(k) < wq_count_q;
  end

  // Count what stays queued
  assign wq_count_sum = {{(SUM_W - QUEUE_W) {1'b0}}, wq_count_q} +
      {{(SUM_W - RANK_W) {1'b0}}, new_count};
  assign wq_count_d = (wq_count_sum <= SUM_W'(2)) ? '0 :
      (wq_count_sum >= SUM_W'(WQ_ENTRIES + 2)) ? QUEUE_W'(WQ_ENTRIES) :
      QUEUE_W'(wq_count_sum - SUM_W'(2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_count_q <= '0;
    end else begin
      wq_count_q <= wq_count_d;
    end
  end

  // Row array
  spk_ram_2r2w #(
      .WIDTH (XLEN),
      .DEPTH (DEPTH),
      .ADDR_W(ROW_W)
  ) u_ram (
      .clk       (clk),
      .write_en  (ram_write_en),
      .write_addr(ram_write_row),
      .write_data(ram_write_value),
      .read_addr (prf_bank_read_row_rr),
      .read_data (ram_read_value)
  );

  // Forward reads from the youngest queued match
  for (genvar port = 0; port < BANK_READ_PORTS; port++) begin : g_read
    logic [WQ_ENTRIES-1:0] read_match;
    logic [WQ_ENTRIES-1:0] read_youngest;

    for (genvar k = 0; k < WQ_ENTRIES; k++) begin : g_match
      assign read_match[k] = wq_entry_live[k] && (wq_entry_q[k].row == prf_bank_read_row_rr[port]);
      if (k == WQ_ENTRIES - 1) begin : g_top
        assign read_youngest[k] = read_match[k];
      end else begin : g_below
        assign read_youngest[k] = read_match[k] && !(|read_match[WQ_ENTRIES-1:k+1]);
      end
    end

    always_comb begin
      bank_prf_read_value_rr[port] = (|read_match) ? '0 : ram_read_value[port];
      for (int k = 0; k < WQ_ENTRIES; k++) begin
        bank_prf_read_value_rr[port] |= {XLEN{read_youngest[k]}} & wq_entry_q[k].value;
      end
    end
  end

  // Report queue state to the room count
  assign bank_room_queued_wb  = wq_count_d;
  assign bank_room_written_wb = new_count;

endmodule
