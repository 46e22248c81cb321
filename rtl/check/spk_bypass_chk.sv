// Spantik-PRF bypass checker

module spk_bypass_chk
  import spk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input result_t  [NUM_INT_BUSES-1:0] exe_byp_int_result,
    input result_t  [ NUM_FP_BUSES-1:0] exe_byp_fp_result,
    input result_t  [NUM_INT_BUSES-1:0] byp_all_int_wb,
    input result_t  [ NUM_FP_BUSES-1:0] byp_all_fp_wb,
    input pl_uop_t  [    NUM_PORTS-1:0] iq_byp_uop_pl,
    input logic     [    NUM_PORTS-1:0] byp_exe_valid_ex,
    input iss_uop_t [    NUM_PORTS-1:0] byp_exe_uop_ex,
    input logic                         flush_valid_rs,
    input rob_id_t                      flush_rob_rs
);

  localparam int HORIZON = 3;

  // Live buses that the late forward compares, those with a wakeup broadcast
  localparam logic [NUM_INT_BUSES-1:0] INT_WAKE_BUSES = 6'b00_1111;
  localparam logic [NUM_FP_BUSES-1:0] FP_WAKE_BUSES = 4'b0011;

  function automatic logic is_flushed(rob_id_t rob, logic flush, rob_id_t flush_rob);
    return flush && !rob_older(rob, flush_rob);
  endfunction

  // Find an operand on a live bus or in a result register
  function automatic logic operand_found(
      ptag_t tag, logic captured, result_t [NUM_INT_BUSES-1:0] int_live,
      result_t [NUM_FP_BUSES-1:0] fp_live, result_t [NUM_INT_BUSES-1:0] int_held,
      result_t [NUM_FP_BUSES-1:0] fp_held);
    if (captured || tag.rclass == RC_NONE) return 1'b1;
    for (int b = 0; b < NUM_INT_BUSES; b++) begin
      if (tag.rclass == RC_INT && INT_WAKE_BUSES[b] && int_live[b].valid && int_live[b].dst == tag)
        return 1'b1;
      if (tag.rclass == RC_INT && int_held[b].valid && int_held[b].dst == tag) return 1'b1;
    end
    for (int b = 0; b < NUM_FP_BUSES; b++) begin
      if (tag.rclass == RC_FP && FP_WAKE_BUSES[b] && fp_live[b].valid && fp_live[b].dst == tag)
        return 1'b1;
      if (tag.rclass == RC_FP && fp_held[b].valid && fp_held[b].dst == tag) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic issue_flushed(logic [NUM_PORTS-1:0] valid, iss_uop_t [NUM_PORTS-1:0] uop,
                                         rob_id_t flush_rob);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (valid[p] && !rob_older(uop[p].ctl.rob, flush_rob)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic result_flushed(result_t [NUM_INT_BUSES-1:0] int_held,
                                          result_t [NUM_FP_BUSES-1:0] fp_held, rob_id_t flush_rob);
    for (int b = 0; b < NUM_INT_BUSES; b++) begin
      if (int_held[b].valid && !rob_older(int_held[b].rob, flush_rob)) return 1'b1;
    end
    for (int b = 0; b < NUM_FP_BUSES; b++) begin
      if (fp_held[b].valid && !rob_older(fp_held[b].rob, flush_rob)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every issued operand is captured or forwarded
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
      a_operand_found :
      assert property (@(posedge clk) disable iff (!rst_n) iq_byp_uop_pl[p].valid && !is_flushed(
          iq_byp_uop_pl[p].uop.ctl.rob, flush_valid_rs, flush_rob_rs
      ) |-> operand_found(
          iq_byp_uop_pl[p].uop.opnd[s].tag,
          iq_byp_uop_pl[p].uop.opnd[s].captured,
          exe_byp_int_result,
          exe_byp_fp_result,
          byp_all_int_wb,
          byp_all_fp_wb
      ))
      else $error("%m: operand neither captured nor on a bus");
    end
  end

  // No flushed micro-op issued or held as a result after its restore
  for (genvar k = 1; k <= HORIZON; k++) begin : g_after
    a_issue_flushed :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        flush_valid_rs, k
    ) |-> !issue_flushed(
        byp_exe_valid_ex, byp_exe_uop_ex, $past(flush_rob_rs, k)
    ))
    else $error("%m: flushed micro-op issued %0d cycles after its restore", k);
  end

  for (genvar k = 1; k <= 2; k++) begin : g_result
    a_result_flushed :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        flush_valid_rs, k
    ) |-> !result_flushed(
        byp_all_int_wb, byp_all_fp_wb, $past(flush_rob_rs, k)
    ))
    else $error("%m: result of a flushed micro-op in a result register");
  end

endmodule

bind spk_bypass spk_bypass_chk u_bypass_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .exe_byp_int_result(exe_byp_int_result),
    .exe_byp_fp_result (exe_byp_fp_result),
    .byp_all_int_wb    (byp_all_int_wb),
    .byp_all_fp_wb     (byp_all_fp_wb),
    .iq_byp_uop_pl     (iq_byp_uop_pl),
    .byp_exe_valid_ex  (byp_exe_valid_ex),
    .byp_exe_uop_ex    (byp_exe_uop_ex),
    .flush_valid_rs    (rcv_all_restore_rs.valid),
    .flush_rob_rs      (rcv_all_restore_rs.flush_rob)
);
