// Spantik-PRF bypass checker

module spk_bypass_chk
  import spk_pkg::*;
#(
    parameter cfg_t CFG  = CFG_SERVER,
    parameter int   HIST = 4
) (
    input logic clk,
    input logic rst_n,

    input result_t  [ NUM_INT_BUSES-1:0] exe_byp_int_result,
    input result_t  [  NUM_FP_BUSES-1:0] exe_byp_fp_result,
    input result_t  [ NUM_INT_BUSES-1:0] byp_all_int_wb,
    input result_t  [  NUM_FP_BUSES-1:0] byp_all_fp_wb,
    input pl_uop_t  [     NUM_PORTS-1:0] iq_byp_uop_pl,
    input logic     [     NUM_PORTS-1:0] byp_exe_valid_ex,
    input iss_uop_t [     NUM_PORTS-1:0] byp_exe_uop_ex,
    input cancel_t  [NUM_LOAD_PORTS-1:0] lsu_byp_cancel_ex,
    input logic     [NUM_LOAD_PORTS-1:0] byp_all_cancel_is,
    input logic     [     NUM_PORTS-1:0] byp_exe_kill_ex,
    input logic     [     NUM_PORTS-1:0] kill_d,
    input logic                          flush_valid_rs,
    input rob_id_t                       flush_rob_rs,

    input logic        [NUM_BUSES-1:0]                wb_valid,
    input ptag_t       [NUM_BUSES-1:0]                wb_tag,
    input logic        [     HIST-1:0][NUM_BUSES-1:0] hist_valid_q,
    input ptag_t       [     HIST-1:0][NUM_BUSES-1:0] hist_tag_q,
    input hist_route_t [DEC_WIDTH-1:0][  NUM_SRC-1:0] arb_byp_route_rr
);

  localparam int HORIZON = 3;

  function automatic logic is_flushed(rob_id_t rob, logic flush, rob_id_t flush_rob);
    return flush && rob_at_or_after(rob, flush_rob);
  endfunction

  // Find an operand on a live bus or in a result register
  function automatic logic operand_found(
      ptag_t tag, logic captured, result_t [NUM_INT_BUSES-1:0] int_live,
      result_t [NUM_FP_BUSES-1:0] fp_live, result_t [NUM_INT_BUSES-1:0] int_held,
      result_t [NUM_FP_BUSES-1:0] fp_held);
    if (captured || tag.rclass == RC_NONE) return 1'b1;
    for (int b = 0; b < NUM_INT_BUSES; b++) begin
      if (tag.rclass == RC_INT && int_live[b].valid && int_live[b].dst == tag) return 1'b1;
      if (tag.rclass == RC_INT && int_held[b].valid && int_held[b].dst == tag) return 1'b1;
    end
    for (int b = 0; b < NUM_FP_BUSES; b++) begin
      if (tag.rclass == RC_FP && fp_live[b].valid && fp_live[b].dst == tag) return 1'b1;
      if (tag.rclass == RC_FP && fp_held[b].valid && fp_held[b].dst == tag) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic issue_flushed(logic [NUM_PORTS-1:0] valid, iss_uop_t [NUM_PORTS-1:0] uop,
                                         rob_id_t flush_rob);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (valid[p] && rob_at_or_after(uop[p].ctl.rob, flush_rob)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic result_flushed(result_t [NUM_INT_BUSES-1:0] int_held,
                                          result_t [NUM_FP_BUSES-1:0] fp_held, rob_id_t flush_rob);
    for (int b = 0; b < NUM_INT_BUSES; b++) begin
      if (int_held[b].valid && rob_at_or_after(int_held[b].rob, flush_rob)) return 1'b1;
    end
    for (int b = 0; b < NUM_FP_BUSES; b++) begin
      if (fp_held[b].valid && rob_at_or_after(fp_held[b].rob, flush_rob)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Find two entries of the result registers and the history with one tag
  function automatic logic tag_repeated(
      logic [NUM_BUSES-1:0] valid_wb, ptag_t [NUM_BUSES-1:0] tag_wb,
      logic [HIST-1:0][NUM_BUSES-1:0] valid_hist, ptag_t [HIST-1:0][NUM_BUSES-1:0] tag_hist);
    logic  [(HIST+1)*NUM_BUSES-1:0] valid;
    ptag_t [(HIST+1)*NUM_BUSES-1:0] tag;
    for (int b = 0; b < NUM_BUSES; b++) begin
      valid[b] = valid_wb[b];
      tag[b]   = tag_wb[b];
      for (int k = 0; k < HIST; k++) begin
        valid[(k+1)*NUM_BUSES+b] = valid_hist[k][b];
        tag[(k+1)*NUM_BUSES+b]   = tag_hist[k][b];
      end
    end
    for (int e = 0; e < (HIST + 1) * NUM_BUSES; e++) begin
      for (int f = 0; f < e; f++) begin
        if (valid[e] && valid[f] && tag[e] == tag[f]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Load dependence of a PL micro-op
  function automatic ldep_t pl_ldep(opnd_t [NUM_SRC-1:0] opnd);
    ldep_t ldep = '0;
    for (int s = 0; s < NUM_SRC; s++) ldep = ldep | opnd[s].ldep;
    return ldep;
  endfunction

  // Every issued operand is captured or forwarded, unless the micro-op is killed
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
      ) || kill_d[p])
      else $error("%m: operand neither captured nor on a bus");
    end
  end

  // A kill comes with an issued micro-op that a load wakeup reached
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_kill
    ldep_t ldep_pl;

    assign ldep_pl = pl_ldep(iq_byp_uop_pl[p].uop.opnd);

    a_kill_valid :
    assert property (@(posedge clk) disable iff (!rst_n) byp_exe_kill_ex[p] |-> byp_exe_valid_ex[p])
    else $error("%m: kill without an issued micro-op");

    a_kill_tagged :
    assert property (@(posedge clk) disable iff (!rst_n) kill_d[p] |-> ldep_pl != '0)
    else $error("%m: kill of a micro-op without a load dependence");

    // A micro-op whose load missed is always killed
    for (genvar l = 0; l < NUM_LOAD_PORTS; l++) begin : g_load
      a_kill_raw :
      assert property (@(posedge clk) disable iff (!rst_n) iq_byp_uop_pl[p].valid && !is_flushed(
          iq_byp_uop_pl[p].uop.ctl.rob, flush_valid_rs, flush_rob_rs
      ) && lsu_byp_cancel_ex[l].valid && ldep_pl[l][LDEP_AGES-2] |=> byp_exe_kill_ex[p])
      else $error("%m: micro-op woken by a missed load not killed");

      a_kill_registered :
      assert property (@(posedge clk) disable iff (!rst_n) iq_byp_uop_pl[p].valid && !is_flushed(
          iq_byp_uop_pl[p].uop.ctl.rob, flush_valid_rs, flush_rob_rs
      ) && byp_all_cancel_is[l] && ldep_pl[l][LDEP_AGES-1] |=> byp_exe_kill_ex[p])
      else $error("%m: micro-op woken by a missed load not killed");
    end
  end

  // A cancel names the load presented on its port two cycles before, not killed
  for (genvar l = 0; l < NUM_LOAD_PORTS; l++) begin : g_cancel
    a_cancel_load :
    assert property (@(posedge clk) disable iff (!rst_n) lsu_byp_cancel_ex[l].valid |-> $past(
        byp_exe_valid_ex[int'(PORT_L0)+l], 2
    ) && !$past(
        byp_exe_kill_ex[int'(PORT_L0)+l], 2
    ) && $past(
        byp_exe_uop_ex[int'(PORT_L0)+l].ctl.rob, 2
    ) == lsu_byp_cancel_ex[l].rob)
    else $error("%m: cancel without its load on the port two cycles before");
  end

  // A register is written at most once within the history, so a tag match
  // never forwards the value of a register's previous owner
  a_hist_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !tag_repeated(
      wb_valid, wb_tag, hist_valid_q, hist_tag_q
  ))
  else $error("%m: one register written twice within the history");

  // A restore empties the history, so no squashed result is forwarded
  a_hist_restore_empty :
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid_rs |=> hist_valid_q == '0)
  else $error("%m: history kept across a restore");

  // Each forward names one valid history entry
  for (genvar s = 0; s < DEC_WIDTH; s++) begin : g_hist_slot
    for (genvar i = 0; i < NUM_SRC; i++) begin : g_hist_src
      hist_route_t route;
      logic entry_valid;

      assign route = arb_byp_route_rr[s][i];

      always_comb begin
        entry_valid = 1'b0;
        for (int k = 0; k < HIST; k++) begin
          for (int b = 0; b < NUM_BUSES; b++) begin
            entry_valid |= route.level[k] && route.bus[b] && hist_valid_q[k][b];
          end
        end
      end

      a_hist_route_entry :
      assert property (@(posedge clk) disable iff (!rst_n) route.valid |-> $onehot(
          route.level
      ) && $onehot(
          route.bus
      ) && entry_valid)
      else $error("%m: forward from an empty or ambiguous history entry");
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

  // Keep constants off the result buses, the result registers and the history
  // Only the constant tags themselves are matched, because unit testbenches use the unused tags
  // above them as names outside both files.
  function automatic logic names_constant(ptag_t tag);
    int unsigned consts;
    consts = (tag.rclass == RC_FP) ? NUM_FP_CONSTS : NUM_INT_CONSTS;
    return tag_is_const(CFG, tag) && int'(tag.idx) < int'(file_pregs(CFG, tag.rclass) + consts);
  endfunction

  for (genvar b = 0; b < NUM_INT_BUSES; b++) begin : g_int_const
    a_const_int_bus :
    assert property (@(posedge clk) disable iff (!rst_n)
        exe_byp_int_result[b].valid |-> !names_constant(
        exe_byp_int_result[b].dst
    ))
    else $error("%m: integer result bus names a constant");

    a_const_int_wb :
    assert property (@(posedge clk) disable iff (!rst_n) byp_all_int_wb[b].valid |-> !names_constant(
        byp_all_int_wb[b].dst
    ))
    else $error("%m: integer result register names a constant");
  end

  for (genvar b = 0; b < NUM_FP_BUSES; b++) begin : g_fp_const
    a_const_fp_bus :
    assert property (@(posedge clk) disable iff (!rst_n)
        exe_byp_fp_result[b].valid |-> !names_constant(
        exe_byp_fp_result[b].dst
    ))
    else $error("%m: FP result bus names a constant");

    a_const_fp_wb :
    assert property (@(posedge clk) disable iff (!rst_n) byp_all_fp_wb[b].valid |-> !names_constant(
        byp_all_fp_wb[b].dst
    ))
    else $error("%m: FP result register names a constant");
  end

  for (genvar k = 0; k < HIST; k++) begin : g_hist_const
    for (genvar b = 0; b < NUM_BUSES; b++) begin : g_bus
      a_const_hist :
      assert property (@(posedge clk) disable iff (!rst_n) hist_valid_q[k][b] |-> !names_constant(
          hist_tag_q[k][b]
      ))
      else $error("%m: history entry names a constant");
    end
  end

endmodule

bind spk_bypass spk_bypass_chk #(
    .CFG (CFG),
    .HIST(HIST)
) u_bypass_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .exe_byp_int_result(exe_byp_int_result),
    .exe_byp_fp_result (exe_byp_fp_result),
    .byp_all_int_wb    (byp_all_int_wb),
    .byp_all_fp_wb     (byp_all_fp_wb),
    .iq_byp_uop_pl     (iq_byp_uop_pl),
    .byp_exe_valid_ex  (byp_exe_valid_ex),
    .byp_exe_uop_ex    (byp_exe_uop_ex),
    .lsu_byp_cancel_ex (lsu_byp_cancel_ex),
    .byp_all_cancel_is (byp_all_cancel_is),
    .byp_exe_kill_ex   (byp_exe_kill_ex),
    .kill_d            (kill_d),
    .flush_valid_rs    (rcv_all_restore_rs.valid),
    .flush_rob_rs      (rcv_all_restore_rs.flush_rob),
    .wb_valid          (wb_valid),
    .wb_tag            (wb_tag),
    .hist_valid_q      (hist_valid_q),
    .hist_tag_q        (hist_tag_q),
    .arb_byp_route_rr  (arb_byp_route_rr)
);
