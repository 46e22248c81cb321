// Register bank room count

module spk_prf_room
  import spk_pkg::*;
#(
    parameter int WRITERS = NUM_INT_BUSES,
    parameter int WQ_ENTRIES = 8,
    parameter int SELECTS = NUM_PORTS,
    // Bit r-1 is set when the writer of rank r returns variable-latency results
    parameter logic [WRITERS-1:0] VARIABLE_RANKS = '0,
    localparam int QUEUE_W = $clog2(WQ_ENTRIES + 1),
    localparam int RANK_W = $clog2(WRITERS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Queue state of the bank
    input logic [QUEUE_W-1:0] bank_room_queued_wb,
    input logic [ RANK_W-1:0] bank_room_written_wb,

    // Fixed-latency selects that target the bank
    input logic [SELECTS-1:0]      prf_room_select_valid_is,
    input logic [SELECTS-1:0][2:0] prf_room_select_latency_is,

    output logic [ROOM_W-1:0] room_prf_count_wb
);

  localparam int LATENCY_MAX = 7;
  localparam int SCHEDULE = LATENCY_MAX + 1;
  localparam int ARRIVE_W = $clog2(WRITERS + SELECTS + 1);
  localparam int PENDING_W = ARRIVE_W + $clog2(SCHEDULE + 1);
  localparam int ROOM_SUM_W = PENDING_W + 2;

  // Lowest rank that returns variable-latency results
  function automatic int first_variable_rank();
    for (int r = 1; r <= WRITERS; r++) begin
      if (VARIABLE_RANKS[r-1]) return r;
    end
    return WRITERS + 1;
  endfunction

  localparam int FIRST_VARIABLE = first_variable_rank();
  localparam logic [ROOM_W-1:0] ROOM_EMPTY = (WQ_ENTRIES >= FIRST_VARIABLE) ?
      ROOM_W'(WQ_ENTRIES - 1) : ROOM_W'(WQ_ENTRIES);

  // Room count
  logic      [        SCHEDULE-1:0][ARRIVE_W-1:0] arrive_q;
  logic      [        SCHEDULE-1:0][ARRIVE_W-1:0] arrive_d;
  logic      [        ARRIVE_W-1:0]               select_count;
  logic      [       PENDING_W-1:0]               excess;
  logic      [          RANK_W-1:0]               variable_count;
  logic      [      ROOM_SUM_W-1:0]               room_used;
  logic      [      ROOM_SUM_W-1:0]               room_total;
  logic      [          ROOM_W-1:0]               room_q;
  logic      [          ROOM_W-1:0]               room_free;
  logic      [          ROOM_W-1:0]               room_d;

  // Schedule fixed-latency arrivals
  // Entry j counts the results due in the result registers in cycle t+1+j. A
  // select in cycle t with latency L is due in cycle t+L+2.
  always_comb begin
    select_count = '0;
    for (int p = 0; p < SELECTS; p++) begin
      select_count = select_count + ARRIVE_W'(prf_room_select_valid_is[p]);
    end
  end

  for (genvar j = 0; j < SCHEDULE; j++) begin : g_arrive
    logic [ARRIVE_W-1:0] select_due;

    always_comb begin
      select_due = '0;
      for (int p = 0; p < SELECTS; p++) begin
        select_due = select_due + ARRIVE_W'(prf_room_select_valid_is[p] &&
                                            (prf_room_select_latency_is[p] == 3'(j)));
      end
    end

    if (j + 1 < SCHEDULE) begin : g_shift
      assign arrive_d[j] = arrive_q[j+1] + select_due;
    end else begin : g_last
      assign arrive_d[j] = select_due;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_q <= '0;
    end else begin
      arrive_q <= arrive_d;
    end
  end

  // Count variable-latency ranks that the current room lets through
  always_comb begin
    variable_count = '0;
    for (int r = 1; r <= WRITERS; r++) begin
      if (VARIABLE_RANKS[r-1] && (room_q >= ROOM_W'(r))) begin
        variable_count = variable_count + RANK_W'(1);
      end
    end
  end

  // Count the arrivals that the two write ports cannot take in their own cycle
  // Variable-latency results let through now arrive with the first scheduled cycle.
  always_comb begin
    excess = '0;
    for (int j = 0; j < SCHEDULE; j++) begin
      logic [PENDING_W-1:0] due;
      due = PENDING_W'(arrive_q[j]);
      if (j == 0) due = due + PENDING_W'(variable_count);
      if (due > PENDING_W'(BANK_WRITE_PORTS)) begin
        excess = excess + (due - PENDING_W'(BANK_WRITE_PORTS));
      end
    end
  end

  // Register the room left after every commitment
  // This cycle's selects arrive late from the issue queues, so they are
  // subtracted last from a sum of the earlier terms. The lowest variable rank
  // belongs to the divide port, which also selects fixed-latency work, so a
  // room that reaches it is cut by one to cover both commitments.
  assign room_used = ROOM_SUM_W'(bank_room_queued_wb) + ROOM_SUM_W'(excess);
  assign room_total = room_used + ROOM_SUM_W'(select_count);
  assign room_free = (room_total >= ROOM_SUM_W'(WQ_ENTRIES)) ? '0 :
      ROOM_W'(ROOM_SUM_W'(WQ_ENTRIES) - room_total);
  assign room_d = (room_free >= ROOM_W'(FIRST_VARIABLE)) ? room_free - 1'b1 : room_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= ROOM_EMPTY;
    end else begin
      room_q <= room_d;
    end
  end

  assign room_prf_count_wb = room_q;

endmodule
