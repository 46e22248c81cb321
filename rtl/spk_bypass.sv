// Spantik-PRF result registers and late forward

module spk_bypass
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic clk,
    input logic rst_n,

    // Live result buses
    input result_t [NUM_INT_BUSES-1:0] exe_byp_int_result,
    input result_t [ NUM_FP_BUSES-1:0] exe_byp_fp_result,

    // Result registers
    output result_t [NUM_INT_BUSES-1:0] byp_all_int_wb,
    output result_t [ NUM_FP_BUSES-1:0] byp_all_fp_wb,

    // History tags for the forward compare, and the forward into RR, whose
    // levels below HIST_FIRST_LEVEL are never set
    output hist_tag_t   [MAX_HIST_DEPTH-1:0][NUM_BUSES-1:0]           byp_arb_hist_rn2,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hist_route_t [     DEC_WIDTH-1:0][  NUM_SRC-1:0]           arb_byp_route_rr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [     DEC_WIDTH-1:0][  NUM_SRC-1:0][XLEN-1:0] byp_dsp_value_rr,

    // Issue registers
    input  pl_uop_t  [NUM_PORTS-1:0] iq_byp_uop_pl,
    output logic     [NUM_PORTS-1:0] byp_exe_valid_ex,
    output iss_uop_t [NUM_PORTS-1:0] byp_exe_uop_ex,

    // Load-miss cancel, registered for the queues, and issue kill
    // The ROB id of a cancel is read only by the checker, because the port
    // and the cycle name the load.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cancel_t [NUM_LOAD_PORTS-1:0] lsu_byp_cancel_ex,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [NUM_LOAD_PORTS-1:0] byp_all_cancel_is,
    output logic    [     NUM_PORTS-1:0] byp_exe_kill_ex,

    // Recovery, of which only the flush id is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input restore_t rcv_all_restore_rs
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int HIST = CFG.hist_depth;

  typedef struct packed {
    rob_id_t rob;
    ptag_t dst;
    logic [XLEN-1:0] value;
    logic [FFLAGS_W-1:0] fflags;
  } result_data_t;

  // Check the history depth against the route width
  if (HIST < 3 || HIST > MAX_HIST_DEPTH) begin : g_hist_check
    $error("spk_bypass needs 3 <= CFG.hist_depth <= %0d", MAX_HIST_DEPTH);
  end

  function automatic logic is_flushed(rob_id_t rob, logic flush, rob_id_t flush_rob);
    return flush && rob_at_or_after(rob, flush_rob);
  endfunction

  // Flush id of the previous cycle
  logic    flush_prev_valid_q;
  rob_id_t flush_prev_rob_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_prev_valid_q <= 1'b0;
      flush_prev_rob_q   <= '0;
    end else begin
      flush_prev_valid_q <= rcv_all_restore_rs.valid;
      if (rcv_all_restore_rs.valid) flush_prev_rob_q <= rcv_all_restore_rs.flush_rob;
    end
  end

  // Drop results of micro-ops flushed in this or the previous cycle
  logic [NUM_INT_BUSES-1:0] int_keep_wb;
  logic [ NUM_FP_BUSES-1:0] fp_keep_wb;

  always_comb begin
    for (int b = 0; b < NUM_INT_BUSES; b++) begin
      int_keep_wb[b] = exe_byp_int_result[b].valid && !is_flushed(
          exe_byp_int_result[b].rob, rcv_all_restore_rs.valid, rcv_all_restore_rs.flush_rob) &&
          !is_flushed(exe_byp_int_result[b].rob, flush_prev_valid_q, flush_prev_rob_q);
    end
    for (int b = 0; b < NUM_FP_BUSES; b++) begin
      fp_keep_wb[b] = exe_byp_fp_result[b].valid && !is_flushed(
          exe_byp_fp_result[b].rob, rcv_all_restore_rs.valid, rcv_all_restore_rs.flush_rob) &&
          !is_flushed(exe_byp_fp_result[b].rob, flush_prev_valid_q, flush_prev_rob_q);
    end
  end

  // Result registers
  logic         [NUM_INT_BUSES-1:0] int_valid_q;
  logic         [ NUM_FP_BUSES-1:0] fp_valid_q;
  result_data_t [NUM_INT_BUSES-1:0] int_data_q;
  result_data_t [ NUM_FP_BUSES-1:0] fp_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_valid_q <= '0;
      fp_valid_q  <= '0;
    end else begin
      int_valid_q <= int_keep_wb;
      fp_valid_q  <= fp_keep_wb;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_INT_BUSES; b++) begin
      if (exe_byp_int_result[b].valid) begin
        int_data_q[b].rob <= exe_byp_int_result[b].rob;
        int_data_q[b].dst <= exe_byp_int_result[b].dst;
        int_data_q[b].value <= exe_byp_int_result[b].value;
        int_data_q[b].fflags <= exe_byp_int_result[b].fflags;
      end
    end
    for (int b = 0; b < NUM_FP_BUSES; b++) begin
      if (exe_byp_fp_result[b].valid) begin
        fp_data_q[b].rob <= exe_byp_fp_result[b].rob;
        fp_data_q[b].dst <= exe_byp_fp_result[b].dst;
        fp_data_q[b].value <= exe_byp_fp_result[b].value;
        fp_data_q[b].fflags <= exe_byp_fp_result[b].fflags;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_INT_BUSES; b++) begin
      byp_all_int_wb[b].valid = int_valid_q[b];
      byp_all_int_wb[b].rob = int_data_q[b].rob;
      byp_all_int_wb[b].dst = int_data_q[b].dst;
      byp_all_int_wb[b].value = int_data_q[b].value;
      byp_all_int_wb[b].fflags = int_data_q[b].fflags;
    end
    for (int b = 0; b < NUM_FP_BUSES; b++) begin
      byp_all_fp_wb[b].valid = fp_valid_q[b];
      byp_all_fp_wb[b].rob = fp_data_q[b].rob;
      byp_all_fp_wb[b].dst = fp_data_q[b].dst;
      byp_all_fp_wb[b].value = fp_data_q[b].value;
      byp_all_fp_wb[b].fflags = fp_data_q[b].fflags;
    end
  end

  // Shift the results that write a register into the history
  // A restore empties the whole history, because the result registers can
  // still hold a squashed result in the restore cycle.
  logic  [NUM_BUSES-1:0]                          wb_valid;
  ptag_t [NUM_BUSES-1:0]                          wb_tag;
  logic  [NUM_BUSES-1:0][     XLEN-1:0]           wb_value;
  logic  [     HIST-1:0][NUM_BUSES-1:0]           hist_valid_q;
  ptag_t [     HIST-1:0][NUM_BUSES-1:0]           hist_tag_q;
  logic  [     HIST-1:0][NUM_BUSES-1:0][XLEN-1:0] hist_value_q;

  always_comb begin
    for (int b = 0; b < NUM_INT_BUSES; b++) begin
      wb_valid[b] = int_valid_q[b] && int_data_q[b].dst.rclass != RC_NONE;
      wb_tag[b]   = int_data_q[b].dst;
      wb_value[b] = int_data_q[b].value;
    end
    for (int b = 0; b < NUM_FP_BUSES; b++) begin
      wb_valid[NUM_INT_BUSES+b] = fp_valid_q[b] && fp_data_q[b].dst.rclass != RC_NONE;
      wb_tag[NUM_INT_BUSES+b]   = fp_data_q[b].dst;
      wb_value[NUM_INT_BUSES+b] = fp_data_q[b].value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_q <= '0;
    end else if (rcv_all_restore_rs.valid) begin
      hist_valid_q <= '0;
    end else begin
      hist_valid_q[0] <= wb_valid;
      for (int k = 1; k < HIST; k++) hist_valid_q[k] <= hist_valid_q[k-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BUSES; b++) begin
      if (wb_valid[b]) begin
        hist_tag_q[0][b]   <= wb_tag[b];
        hist_value_q[0][b] <= wb_value[b];
      end
      for (int k = 1; k < HIST; k++) begin
        if (hist_valid_q[k-1][b]) begin
          hist_tag_q[k][b]   <= hist_tag_q[k-1][b];
          hist_value_q[k][b] <= hist_value_q[k-1][b];
        end
      end
    end
  end

  // Offer the history tags to the compare in RN2
  always_comb begin
    byp_arb_hist_rn2 = '0;
    for (int k = 0; k < HIST; k++) begin
      for (int b = 0; b < NUM_BUSES; b++) begin
        byp_arb_hist_rn2[k][b].valid = hist_valid_q[k][b];
        byp_arb_hist_rn2[k][b].tag   = hist_tag_q[k][b];
      end
    end
  end

  // Forward history values into RR
  // The level and bus come registered from AR, so this is a plain AND-OR mux.
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        hist_route_t route;

        route = arb_byp_route_rr[s][i];
        byp_dsp_value_rr[s][i] = '0;
        for (int k = HIST_FIRST_LEVEL - 1; k < HIST; k++) begin
          for (int b = 0; b < NUM_BUSES; b++) begin
            if (route.valid && route.level[k] && route.bus[b]) begin
              byp_dsp_value_rr[s][i] |= hist_value_q[k][b];
            end
          end
        end
      end
    end
  end

  // Late forward into the operands of each PL micro-op
  logic [NUM_PORTS-1:0][NUM_SRC-1:0][XLEN-1:0] operand_pl;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        logic             live_hit;
        logic  [XLEN-1:0] live_value;
        logic  [XLEN-1:0] held_value;
        // The ready bit is always set on a selected micro-op
        /* verilator lint_off UNUSEDSIGNAL */
        opnd_t            opnd;
        /* verilator lint_on UNUSEDSIGNAL */

        opnd = iq_byp_uop_pl[p].uop.opnd[s];
        live_hit = 1'b0;
        live_value = '0;
        held_value = '0;

        for (int b = 0; b < NUM_INT_BUSES; b++) begin
          if (exe_byp_int_result[b].valid
              && exe_byp_int_result[b].dst == opnd.tag && opnd.tag.rclass == RC_INT) begin
            live_hit = 1'b1;
            live_value |= exe_byp_int_result[b].value;
          end
          if (byp_all_int_wb[b].valid && byp_all_int_wb[b].dst == opnd.tag
              && opnd.tag.rclass == RC_INT) begin
            held_value |= byp_all_int_wb[b].value;
          end
        end
        for (int b = 0; b < NUM_FP_BUSES; b++) begin
          if (exe_byp_fp_result[b].valid
              && exe_byp_fp_result[b].dst == opnd.tag && opnd.tag.rclass == RC_FP) begin
            live_hit = 1'b1;
            live_value |= exe_byp_fp_result[b].value;
          end
          if (byp_all_fp_wb[b].valid && byp_all_fp_wb[b].dst == opnd.tag
              && opnd.tag.rclass == RC_FP) begin
            held_value |= byp_all_fp_wb[b].value;
          end
        end

        if (opnd.captured) operand_pl[p][s] = opnd.value;
        else if (live_hit) operand_pl[p][s] = live_value;
        else operand_pl[p][s] = held_value;
      end
    end
  end

  // Registered cancel
  logic [NUM_LOAD_PORTS-1:0] cancel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_q <= '0;
    end else begin
      for (int l = 0; l < NUM_LOAD_PORTS; l++) cancel_q[l] <= lsu_byp_cancel_ex[l].valid;
    end
  end

  // Kill a PL micro-op whose load dependence this cycle's cancel or the
  // registered one hits. The cancel input reaches the kill flop through one
  // AND-OR level, the only input besides the result buses that is not
  // registered first.
  logic [NUM_LOAD_PORTS-1:0] cancel_in;
  logic [     NUM_PORTS-1:0] issue_valid_d;
  logic [     NUM_PORTS-1:0] kill_d;

  always_comb begin
    for (int l = 0; l < NUM_LOAD_PORTS; l++) cancel_in[l] = lsu_byp_cancel_ex[l].valid;
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      ldep_t ldep;
      logic  hit;
      ldep = '0;
      for (int s = 0; s < NUM_SRC; s++) ldep = ldep | iq_byp_uop_pl[p].uop.opnd[s].ldep;
      hit = ldep_cancelled(ldep_age(ldep), cancel_in) || ldep_cancelled(ldep, cancel_q);
      issue_valid_d[p] = iq_byp_uop_pl[p].valid && !is_flushed(
          iq_byp_uop_pl[p].uop.ctl.rob, rcv_all_restore_rs.valid, rcv_all_restore_rs.flush_rob);
      kill_d[p] = issue_valid_d[p] && hit;
    end
  end

  // Issue registers
  logic     [NUM_PORTS-1:0] issue_valid_q;
  logic     [NUM_PORTS-1:0] issue_kill_q;
  iss_uop_t [NUM_PORTS-1:0] issue_uop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= '0;
      issue_kill_q  <= '0;
    end else begin
      issue_valid_q <= issue_valid_d;
      issue_kill_q  <= kill_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (iq_byp_uop_pl[p].valid) begin
        issue_uop_q[p].ctl  <= iq_byp_uop_pl[p].uop.ctl;
        issue_uop_q[p].opnd <= operand_pl[p];
      end
    end
  end

  assign byp_exe_valid_ex  = issue_valid_q;
  assign byp_exe_uop_ex    = issue_uop_q;
  assign byp_exe_kill_ex   = issue_kill_q;
  assign byp_all_cancel_is = cancel_q;

endmodule
