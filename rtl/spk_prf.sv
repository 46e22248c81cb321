// Banked physical register file

module spk_prf
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER,
    parameter rclass_e FILE_CLASS = RC_INT,
    parameter int ENTRIES = 224,
    parameter int WRITERS = NUM_INT_BUSES
) (
    input logic clk,
    input logic rst_n,

    // Bank reads and routes to operand slots
    input  bank_read_t  [NUM_BANKS-1:0][BANK_READ_PORTS-1:0]           arb_prf_read_rr,
    input  read_route_t [DEC_WIDTH-1:0][        NUM_SRC-1:0]           arb_prf_route_rr,
    output logic        [DEC_WIDTH-1:0][        NUM_SRC-1:0][XLEN-1:0] prf_dsp_value_rr,

    // Results
    input result_t [WRITERS-1:0] byp_prf_result_wb,
    input logic    [WRITERS-1:0] live_prf_keep_wb,

    // Selects and room
    input  select_t [NUM_PORTS-1:0]             iq_prf_select_is,
    output logic    [NUM_BANKS-1:0][ROOM_W-1:0] prf_all_room_wb
);

  localparam int ROWS = ENTRIES / NUM_BANKS;
  localparam int RANKS = (FILE_CLASS == RC_FP) ? NUM_FP_RANKS : NUM_INT_RANKS;

  // Stop the build unless the rank table names one port for every writer of the file
  if (WRITERS != RANKS) begin : g_writers_check
    $error("spk_prf has %0d writers, the rank table %0d", WRITERS, RANKS);
  end

  // Classes whose results this file takes
  function automatic logic class_writes_file(uclass_e uclass);
    if (uclass == UC_LOAD) return 1'b1;
    if (FILE_CLASS == RC_FP) return uclass inside {UC_FPU, UC_FDIV};
    return uclass inside {UC_ALU, UC_BRANCH, UC_JAL, UC_JALR, UC_MUL, UC_DIV, UC_F2I, UC_SYS};
  endfunction

  // Mark the ranks whose port returns variable-latency results to this file
  // A load counts, because a miss returns its data late.
  function automatic logic [WRITERS-1:0] variable_ranks();
    logic [WRITERS-1:0] ranks = '0;
    for (int r = 1; r <= WRITERS; r++) begin
      for (int c = 0; c < 16; c++) begin
        logic variable;
        variable = class_writes_file(uclass_e'(c)) && class_latency(CFG, uclass_e'(c)) == 0;
        if (variable && port_accepts(rank_port(FILE_CLASS, r), uclass_e'(c))) ranks[r-1] = 1'b1;
      end
    end
    return ranks;
  endfunction

  localparam logic [WRITERS-1:0] VARIABLE_RANKS = variable_ranks();

  // Mark the fixed latencies of each rank, loads at the hit latency
  function automatic logic [WRITERS-1:0][7:0] select_latencies();
    logic [WRITERS-1:0][7:0] sets = '0;
    for (int r = 1; r <= WRITERS; r++) begin
      for (int c = 0; c < 16; c++) begin
        int unsigned latency;
        latency = (uclass_e'(c) == UC_LOAD) ? CFG.lat_load : class_latency(CFG, uclass_e'(c));
        if (port_accepts(rank_port(FILE_CLASS, r), uclass_e'(c)) && latency != 0)
          sets[r-1][latency] = 1'b1;
      end
    end
    return sets;
  endfunction

  localparam logic [WRITERS-1:0][7:0] SELECT_LATENCIES = select_latencies();

  logic [NUM_BANKS-1:0][BANK_READ_PORTS-1:0][XLEN-1:0] bank_value_rr;
  logic [DEC_WIDTH-1:0][NUM_SRC-1:0] route_hit_rr;
  logic [DEC_WIDTH-1:0][NUM_SRC-1:0][XLEN-1:0] route_value_rr;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic [BANK_READ_PORTS-1:0][ROW_W-1:0] read_row_rr;
    logic [WRITERS-1:0] write_valid_wb;
    logic [WRITERS-1:0][ROW_W-1:0] write_row_wb;
    logic [WRITERS-1:0][XLEN-1:0] write_value_wb;
    logic [NUM_PORTS-1:0] select_valid_is;
    logic [NUM_PORTS-1:0][2:0] select_latency_is;
    logic [$clog2(CFG.wq_entries + 1)-1:0] queued_wb;
    logic [$clog2(WRITERS + 1)-1:0] written_wb;

    for (genvar port = 0; port < BANK_READ_PORTS; port++) begin : g_read
      assign read_row_rr[port] = arb_prf_read_rr[bank][port].row;
    end

    // Steer kept results of this file to their bank
    for (genvar bus = 0; bus < WRITERS; bus++) begin : g_write
      assign write_valid_wb[bus] = byp_prf_result_wb[bus].valid && live_prf_keep_wb[bus] &&
          (byp_prf_result_wb[bus].dst.rclass == FILE_CLASS) &&
          (preg_bank(
          byp_prf_result_wb[bus].dst.idx
      ) == BANK_W'(bank));
      assign write_row_wb[bus] = preg_row(byp_prf_result_wb[bus].dst.idx);
      assign write_value_wb[bus] = byp_prf_result_wb[bus].value;
    end

    // Count selects that will write this bank
    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_select
      assign select_valid_is[port] = iq_prf_select_is[port].valid &&
          (iq_prf_select_is[port].dst.rclass == FILE_CLASS) &&
          (preg_bank(
          iq_prf_select_is[port].dst.idx
      ) == BANK_W'(bank));
      assign select_latency_is[port] = iq_prf_select_is[port].latency;
    end

    spk_prf_bank #(
        .DEPTH     (ROWS),
        .WRITERS   (WRITERS),
        .WQ_ENTRIES(CFG.wq_entries)
    ) u_bank (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .prf_bank_read_row_rr   (read_row_rr),
        .bank_prf_read_value_rr (bank_value_rr[bank]),
        .prf_bank_write_valid_wb(write_valid_wb),
        .prf_bank_write_row_wb  (write_row_wb),
        .prf_bank_write_value_wb(write_value_wb),
        .bank_room_queued_wb    (queued_wb),
        .bank_room_written_wb   (written_wb)
    );

    spk_prf_room #(
        .WRITERS         (WRITERS),
        .WQ_ENTRIES      (CFG.wq_entries),
        .SELECTS         (NUM_PORTS),
        .VARIABLE_RANKS  (VARIABLE_RANKS),
        .SELECT_LATENCIES(SELECT_LATENCIES)
    ) u_room (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .bank_room_queued_wb       (queued_wb),
        .bank_room_written_wb      (written_wb),
        .prf_room_select_valid_is  (select_valid_is),
        .prf_room_select_latency_is(select_latency_is),
        .room_prf_count_wb         (prf_all_room_wb[bank])
    );
  end

  // Route bank ports to operand slots
  for (genvar slot = 0; slot < DEC_WIDTH; slot++) begin : g_slot
    for (genvar src = 0; src < NUM_SRC; src++) begin : g_src
      assign route_hit_rr[slot][src] = arb_prf_route_rr[slot][src].valid &&
          (arb_prf_route_rr[slot][src].rclass == FILE_CLASS);
      assign route_value_rr[slot][src] =
          bank_value_rr[arb_prf_route_rr[slot][src].bank][arb_prf_route_rr[slot][src].port];
    end
  end

  // Show each routed value, zero elsewhere
  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      for (int src = 0; src < NUM_SRC; src++) begin
        prf_dsp_value_rr[slot][src] = route_hit_rr[slot][src] ? route_value_rr[slot][src] : '0;
      end
    end
  end

endmodule
