// Event counters

module spk_perf
  import spk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Rename, bank arbitration and retire (only the valid bits of retire)
    input logic        [  COUNT_W-1:0] rat_dq_take_rn1,
    input logic        [DEC_WIDTH-1:0] rat_perf_const_rn1,
    input logic        [DEC_WIDTH-1:0] rat_perf_move_rn1,
    input logic        [DEC_WIDTH-1:0] rat_perf_move_exec_rn1,
    input perf_stall_t                 rat_perf_stall_rn2,
    input logic                        arb_perf_conflict_ar,
    /* verilator lint_off UNUSEDSIGNAL */
    input retire_t     [RET_WIDTH-1:0] rob_all_retire_rt,

    // Result registers and their filter decision (valid and class only)
    input result_t [NUM_INT_BUSES-1:0] byp_all_int_wb,
    input result_t [ NUM_FP_BUSES-1:0] byp_all_fp_wb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [NUM_INT_BUSES-1:0] live_prf_int_keep_wb,
    input logic    [ NUM_FP_BUSES-1:0] live_prf_fp_keep_wb,

    // Recovery and load-miss cancels (valid and kind only)
    /* verilator lint_off UNUSEDSIGNAL */
    input flush_t                       rcv_fe_flush_rs,
    input logic                         rcv_all_precise_rt,
    input cancel_t [NUM_LOAD_PORTS-1:0] lsu_perf_cancel_ex,
    /* verilator lint_on UNUSEDSIGNAL */

    // Register port
    input  perf_req_t csr_perf_req,
    output perf_rsp_t perf_csr_rsp
);

  // Counter numbers, in register order from PERF_FIRST_COUNTER
  typedef enum logic [4:0] {
    PC_CYCLES          = 5'd0,
    PC_UOPS_RENAMED    = 5'd1,
    PC_UOPS_RETIRED    = 5'd2,
    PC_BANK_CONFLICT   = 5'd3,
    PC_DST_WRITES      = 5'd4,
    PC_FILTERED_WRITES = 5'd5,
    PC_STALL_RN2_HELD  = 5'd6,
    PC_STALL_ROB       = 5'd7,
    PC_STALL_PREG      = 5'd8,
    PC_STALL_CKPT      = 5'd9,
    PC_MISPREDICT      = 5'd10,
    PC_REPLAY          = 5'd11,
    PC_EXCEPTION       = 5'd12,
    PC_TRAP            = 5'd13,
    PC_INTERRUPT       = 5'd14,
    PC_SERIAL          = 5'd15,
    PC_LOAD_CANCEL     = 5'd16,
    PC_PRECISE_CYCLES  = 5'd17,
    PC_STALL_LSQ       = 5'd18,
    PC_STALL_SERIAL    = 5'd19,
    PC_ELIM_CONST      = 5'd20,
    PC_ELIM_MOVE       = 5'd21,
    PC_MOVE_EXEC       = 5'd22
  } counter_e;

  localparam int NUM_COUNTERS = 23;
  localparam int INC_W = 4;
  localparam logic [PERF_ADDR_W-1:0] ADDR_CTRL = 8'h00;
  localparam logic [PERF_ADDR_W-1:0] ADDR_FIRST_COUNTER = 8'h10;
  localparam int CTRL_FREEZE = 0;
  localparam int CTRL_CLEAR = 1;

  typedef logic [PERF_DATA_W-1:0] count_t;
  typedef logic [INC_W-1:0] inc_t;

  // Events of one cycle, as registered at the end of that cycle
  typedef struct packed {
    logic cycle;
    logic [COUNT_W-1:0] renamed;
    logic [DEC_WIDTH-1:0] elim_const;
    logic [DEC_WIDTH-1:0] elim_move;
    logic [DEC_WIDTH-1:0] move_exec;
    logic [RET_WIDTH-1:0] retired;
    logic conflict;
    logic [NUM_BUSES-1:0] dst_write;
    logic [NUM_BUSES-1:0] filtered;
    logic flush_valid;
    rkind_e flush_kind;
    logic [NUM_LOAD_PORTS-1:0] cancel;
    logic precise;
  } events_t;

  events_t                      events_ev;
  events_t                      perf_events_q;
  perf_req_t                    perf_req_q;
  perf_rsp_t                    perf_rsp_q;
  logic                         perf_freeze_q;
  count_t    [NUM_COUNTERS-1:0] perf_count_q;

  inc_t      [NUM_COUNTERS-1:0] inc_ct;
  logic                         ctrl_write_ct;
  logic                         freeze_ct;
  logic                         clear_ct;
  logic      [NUM_COUNTERS-1:0] count_write_ct;
  logic      [NUM_COUNTERS-1:0] count_en_ct;
  count_t    [NUM_COUNTERS-1:0] count_next_ct;
  count_t                       read_data_ct;

  // Collect the events of this cycle
  always_comb begin
    events_ev = '0;
    events_ev.cycle = 1'b1;
    events_ev.renamed = rat_dq_take_rn1;
    events_ev.elim_const = rat_perf_const_rn1;
    events_ev.elim_move = rat_perf_move_rn1;
    events_ev.move_exec = rat_perf_move_exec_rn1;
    for (int k = 0; k < RET_WIDTH; k++) begin
      events_ev.retired[k] = rob_all_retire_rt[k].valid;
    end
    events_ev.conflict = arb_perf_conflict_ar;
    for (int b = 0; b < NUM_INT_BUSES; b++) begin
      events_ev.dst_write[b] = byp_all_int_wb[b].valid && byp_all_int_wb[b].dst.rclass != RC_NONE;
      events_ev.filtered[b]  = events_ev.dst_write[b] && !live_prf_int_keep_wb[b];
    end
    for (int b = 0; b < NUM_FP_BUSES; b++) begin
      events_ev.dst_write[NUM_INT_BUSES+b] = byp_all_fp_wb[b].valid &&
          byp_all_fp_wb[b].dst.rclass != RC_NONE;
      events_ev.filtered[NUM_INT_BUSES+b] = events_ev.dst_write[NUM_INT_BUSES+b] &&
          !live_prf_fp_keep_wb[b];
    end
    events_ev.flush_valid = rcv_fe_flush_rs.valid;
    events_ev.flush_kind  = rcv_fe_flush_rs.kind;
    for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
      events_ev.cancel[l] = lsu_perf_cancel_ex[l].valid;
    end
    events_ev.precise = rcv_all_precise_rt;
  end

  // Register the events and the access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_events_q <= '0;
    end else begin
      perf_events_q <= events_ev;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_req_q <= '0;
    end else begin
      perf_req_q <= csr_perf_req;
    end
  end

  // Turn the registered events into increments
  always_comb begin
    events_t ev;
    ev = perf_events_q;
    inc_ct = '0;
    inc_ct[PC_CYCLES] = inc_t'(ev.cycle);
    inc_ct[PC_UOPS_RENAMED] = inc_t'(ev.renamed);
    inc_ct[PC_UOPS_RETIRED] = inc_t'($countones(ev.retired));
    inc_ct[PC_BANK_CONFLICT] = inc_t'(ev.conflict);
    inc_ct[PC_DST_WRITES] = inc_t'($countones(ev.dst_write));
    inc_ct[PC_FILTERED_WRITES] = inc_t'($countones(ev.filtered));
    inc_ct[PC_STALL_RN2_HELD] = inc_t'(rat_perf_stall_rn2.rn2_held);
    inc_ct[PC_STALL_ROB] = inc_t'(rat_perf_stall_rn2.rob);
    inc_ct[PC_STALL_PREG] = inc_t'(rat_perf_stall_rn2.preg);
    inc_ct[PC_STALL_CKPT] = inc_t'(rat_perf_stall_rn2.ckpt);
    inc_ct[PC_MISPREDICT] = inc_t'(ev.flush_valid && ev.flush_kind inside {RK_MISPREDICT, RK_BOUND});
    inc_ct[PC_REPLAY] = inc_t'(ev.flush_valid && ev.flush_kind == RK_REPLAY);
    inc_ct[PC_EXCEPTION] = inc_t'(ev.flush_valid && ev.flush_kind == RK_EXCEPTION);
    inc_ct[PC_TRAP] = inc_t'(ev.flush_valid && ev.flush_kind == RK_TRAP);
    inc_ct[PC_INTERRUPT] = inc_t'(ev.flush_valid && ev.flush_kind == RK_INTERRUPT);
    inc_ct[PC_SERIAL] = inc_t'(ev.flush_valid && ev.flush_kind == RK_SERIAL);
    inc_ct[PC_LOAD_CANCEL] = inc_t'($countones(ev.cancel));
    inc_ct[PC_PRECISE_CYCLES] = inc_t'(ev.precise);
    inc_ct[PC_STALL_LSQ] = inc_t'(rat_perf_stall_rn2.lsq);
    inc_ct[PC_STALL_SERIAL] = inc_t'(rat_perf_stall_rn2.serial);
    inc_ct[PC_ELIM_CONST] = inc_t'($countones(ev.elim_const));
    inc_ct[PC_ELIM_MOVE] = inc_t'($countones(ev.elim_move));
    inc_ct[PC_MOVE_EXEC] = inc_t'($countones(ev.move_exec));
  end

  // Decode the registered access
  //
  // The access and the events in these registers were both presented one
  // cycle earlier, so a control write governs the events of its own cycle.
  assign ctrl_write_ct = perf_req_q.valid && perf_req_q.write && perf_req_q.addr == ADDR_CTRL;
  assign freeze_ct = ctrl_write_ct ? perf_req_q.wdata[CTRL_FREEZE] : perf_freeze_q;
  assign clear_ct = ctrl_write_ct && perf_req_q.wdata[CTRL_CLEAR];

  always_comb begin
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      count_write_ct[c] = perf_req_q.valid && perf_req_q.write &&
          perf_req_q.addr == ADDR_FIRST_COUNTER + PERF_ADDR_W'(c);
    end
  end

  // Load the written value, then add the events of the same cycle
  always_comb begin
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      count_t base;
      inc_t   inc;
      base = perf_count_q[c];
      if (count_write_ct[c]) base = perf_req_q.wdata;
      if (clear_ct) base = '0;
      inc = freeze_ct ? '0 : inc_ct[c];
      count_next_ct[c] = base + count_t'(inc);
      count_en_ct[c] = clear_ct || count_write_ct[c] || inc != '0;
    end
  end

  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        perf_count_q[c] <= '0;
      end else if (count_en_ct[c]) begin
        perf_count_q[c] <= count_next_ct[c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_freeze_q <= 1'b0;
    end else if (ctrl_write_ct) begin
      perf_freeze_q <= perf_req_q.wdata[CTRL_FREEZE];
    end
  end

  // Select the read data from the state before this access
  always_comb begin
    read_data_ct = '0;
    if (perf_req_q.addr == ADDR_CTRL) begin
      read_data_ct[CTRL_FREEZE] = perf_freeze_q;
    end
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      if (perf_req_q.addr == ADDR_FIRST_COUNTER + PERF_ADDR_W'(c)) begin
        read_data_ct = perf_count_q[c];
      end
    end
    if (!perf_req_q.valid || perf_req_q.write) read_data_ct = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_rsp_q <= '0;
    end else begin
      perf_rsp_q.valid <= perf_req_q.valid;
      perf_rsp_q.rdata <= read_data_ct;
    end
  end

  assign perf_csr_rsp = perf_rsp_q;

endmodule
