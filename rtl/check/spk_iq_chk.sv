// Spantik-PRF issue queue checker

module spk_iq_chk
  import spk_pkg::*;
#(
    parameter int                           ENTRIES  = 32,
    parameter int                           PICKS    = 2,
    parameter int                           WRITES   = 4,
    parameter int                           RES_W    = 2,
    parameter logic [PICKS-1:0][ROOM_W-1:0] INT_RANK = '0,
    parameter logic [PICKS-1:0][ROOM_W-1:0] FP_RANK  = '0,
    parameter logic [PICKS-1:0]             DIVIDER  = '0
) (
    input logic clk,
    input logic rst_n,

    input iq_write_t [   WRITES-1:0]             dsp_iq_write_ds,
    input logic      [ IQ_OCC_W-1:0]             iq_dsp_count_ds,
    input logic      [    PICKS-1:0]             exe_iq_ready_is,
    input logic      [    PICKS-1:0]             exe_iq_div_ready_is,
    input logic      [NUM_BANKS-1:0][ROOM_W-1:0] prf_iq_int_room_wb,
    input logic      [NUM_BANKS-1:0][ROOM_W-1:0] prf_iq_fp_room_wb,
    input rob_id_t                               rob_all_head_rt,
    input select_t   [    PICKS-1:0]             iq_prf_select_is,
    input pl_uop_t   [    PICKS-1:0]             iq_byp_uop_pl,
    input logic                                  iq_serial_issued_is,
    input logic                                  flush_valid_rs,
    input rob_id_t                               flush_rob_rs,

    input logic    [ENTRIES-1:0]              entry_valid_q,
    input logic    [ENTRIES-1:0][ENTRIES-1:0] entry_older_q,
    input logic    [ENTRIES-1:0][NUM_SRC-1:0] src_ready_q,
    input logic    [ WRITES-1:0][ENTRIES-1:0] write_hot_is,
    input logic    [  PICKS-1:0][ENTRIES-1:0] candidate_is,
    input logic    [  PICKS-1:0][ENTRIES-1:0] request_is,
    input logic    [  PICKS-1:0][ENTRIES-1:0] accept_is,
    input logic    [  PICKS-1:0][ENTRIES-1:0] grant_is,
    input logic    [  PICKS-1:0]              select_is,
    input rob_id_t                            select_rob_is,
    input logic    [  PICKS-1:0]              select_fixed_is,
    input logic    [  PICKS-1:0][        2:0] select_latency_is,
    input logic    [  PICKS-1:0][  RES_W-1:0] bus_busy_q,
    input logic    [  PICKS-1:0]              now_valid_is,
    input logic    [  PICKS-1:0]              wake_delay_valid_is,
    input logic    [ENTRIES-1:0]              divide_is,
    input logic    [ENTRIES-1:0][        2:0] latency_is,
    input logic    [  PICKS-1:0][ENTRIES-1:0] stalled_is,

    input logic  [NUM_LOAD_PORTS-1:0]              byp_all_cancel_is,
    input logic  [       ENTRIES-1:0]              entry_issued_q,
    input logic  [       ENTRIES-1:0][NUM_SRC-1:0] src_captured_q,
    input ldep_t [       ENTRIES-1:0][NUM_SRC-1:0] src_ldep_q,
    input logic  [       ENTRIES-1:0]              shadow_is,
    input logic  [       ENTRIES-1:0]              squash_is,
    input logic  [       ENTRIES-1:0]              write_any_is
);

  // Count the writes of one cycle
  function automatic int unsigned write_count(iq_write_t [WRITES-1:0] write);
    int unsigned total = 0;
    for (int k = 0; k < WRITES; k++) total += int'(write[k].valid);
    return total;
  endfunction

  // Check that every valid pair of entries has exactly one older
  function automatic logic age_consistent(logic [ENTRIES-1:0] valid,
                                          logic [ENTRIES-1:0][ENTRIES-1:0] older);
    for (int i = 0; i < ENTRIES; i++) begin
      if (valid[i] && older[i][i]) return 1'b0;
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (valid[i] && valid[j] && older[i][j] == older[j][i]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Oldest entry of a request vector, searched one entry at a time
  function automatic logic [ENTRIES-1:0] oldest(logic [ENTRIES-1:0] request,
                                                logic [ENTRIES-1:0][ENTRIES-1:0] older);
    logic [ENTRIES-1:0] result = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      logic beaten = 1'b0;
      for (int j = 0; j < ENTRIES; j++) beaten |= request[j] && older[i][j];
      if (request[i] && !beaten) result[i] = 1'b1;
    end
    return result;
  endfunction

  // Look up the room of a destination bank against a rank
  function automatic logic room_enough(
      ptag_t dst, logic [ROOM_W-1:0] int_rank, logic [ROOM_W-1:0] fp_rank,
      logic [NUM_BANKS-1:0][ROOM_W-1:0] room_int, logic [NUM_BANKS-1:0][ROOM_W-1:0] room_fp);
    if (dst.rclass == RC_FP) return room_fp[preg_bank(dst.idx)] >= fp_rank;
    return room_int[preg_bank(dst.idx)] >= int_rank;
  endfunction

  function automatic logic latency_busy(logic [2:0] latency, logic [RES_W-1:0] busy);
    for (int k = 0; k < RES_W; k++) begin
      if (latency == 3'(k + 1) && busy[k]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Divide selects and the shortest latency kept off by a booking, per pick
  logic [PICKS-1:0] divide_pick;
  logic [PICKS-1:0][2:0] stalled_latency;
  logic [PICKS-1:0][2:0] latency_limit_q;

  always_comb begin
    for (int p = 0; p < PICKS; p++) begin
      divide_pick[p] = |(grant_is[p] & divide_is);
      stalled_latency[p] = '1;
      for (int i = 0; i < ENTRIES; i++) begin
        if (stalled_is[p][i] && latency_is[i] < stalled_latency[p]) begin
          stalled_latency[p] = latency_is[i];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) latency_limit_q <= '1;
    else latency_limit_q <= stalled_latency;
  end

  // Dispatch stays within the registered count
  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_count(
      dsp_iq_write_ds
  ) + int'(iq_dsp_count_ds) <= ENTRIES)
  else $error("%m: queue write beyond the free entries");

  // Every write lands alone in an entry that was free
  for (genvar k = 0; k < WRITES; k++) begin : g_write
    a_write_free :
    assert property (@(posedge clk) disable iff (!rst_n) (write_hot_is[k] & entry_valid_q) == '0)
    else $error("%m: write %0d into an occupied entry", k);

    a_write_placed :
    assert property (@(posedge clk) disable iff (!rst_n) dsp_iq_write_ds[k].valid |-> $onehot(
        write_hot_is[k]
    ))
    else $error("%m: write %0d found no entry", k);

    for (genvar m = k + 1; m < WRITES; m++) begin : g_other
      a_write_apart :
      assert property (@(posedge clk) disable iff (!rst_n) (write_hot_is[k] & write_hot_is[m]) == '0)
      else $error("%m: writes %0d and %0d into one entry", k, m);
    end
  end

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(iq_dsp_count_ds) == $countones(
      entry_valid_q
  ))
  else $error("%m: occupancy count differs from the valid entries");

  // Grants of each pick
  for (genvar p = 0; p < PICKS; p++) begin : g_pick
    a_grant_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_is[p]))
    else $error("%m: more than one grant on pick %0d", p);

    a_grant_request :
    assert property (@(posedge clk) disable iff (!rst_n) (grant_is[p] & ~request_is[p]) == '0)
    else $error("%m: grant without a request on pick %0d", p);

    a_request_accept :
    assert property (@(posedge clk) disable iff (!rst_n)
        (candidate_is[p] & ~accept_is[p]) == '0 && (request_is[p] & ~candidate_is[p]) == '0)
    else $error("%m: request on pick %0d for a class its port does not take", p);

    a_select :
    assert property (@(posedge clk) disable iff (!rst_n) select_is[p] == |grant_is[p])
    else $error("%m: select of pick %0d differs from its grant", p);

    // No select in the cycle after the port was not ready
    a_port_ready :
    assert property (@(posedge clk) disable iff (!rst_n) !exe_iq_ready_is[p] |=> !select_is[p])
    else $error("%m: select on pick %0d while its port was not ready", p);

    // Fixed-latency writers only into a bank with room for this port's rank
    a_room :
    assert property (@(posedge clk) disable iff (!rst_n) iq_prf_select_is[p].valid |-> room_enough(
        iq_prf_select_is[p].dst, INT_RANK[p], FP_RANK[p], prf_iq_int_room_wb, prf_iq_fp_room_wb
    ))
    else $error("%m: select on pick %0d into a bank without room", p);

    // The port's own result-bus cycles are never booked twice
    a_bus_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        select_is[p] && select_fixed_is[p] |-> !latency_busy(
        select_latency_is[p], bus_busy_q[p]
    ))
    else $error("%m: select on pick %0d into a reserved result cycle", p);

    a_wake_single :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(now_valid_is[p] && wake_delay_valid_is[p]))
    else $error("%m: two broadcasts of pick %0d in one cycle", p);

    // No divide in the two cycles after a divide select, then only after divide ready
    a_divide_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        divide_pick[p] |=> !divide_pick[p] ##1 !divide_pick[p])
    else $error("%m: divide selected on pick %0d within two cycles of another", p);

    a_divide_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        !exe_iq_div_ready_is[p] |=> !divide_pick[p])
    else $error("%m: divide selected on pick %0d while its unit was not ready", p);

    if (!DIVIDER[p]) begin : g_no_divider
      a_divider_port :
      assert property (@(posedge clk) disable iff (!rst_n) !divide_pick[p])
      else $error("%m: divide selected on pick %0d, which has no divide unit", p);
    end

    // No longer latency in the cycle after a micro-op was kept off only by a booking
    a_fair_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        select_is[p] && select_fixed_is[p] |-> select_latency_is[p] <= latency_limit_q[p])
    else $error("%m: pick %0d booked a longer latency over a stalled micro-op", p);

    // Nothing flushed reaches PL after the restore cycle
    a_pl_flushed :
    assert property (@(posedge clk) disable iff (!rst_n)
        flush_valid_rs |=> !(iq_byp_uop_pl[p].valid && rob_at_or_after(
        iq_byp_uop_pl[p].uop.ctl.rob, $past(flush_rob_rs)
    )))
    else $error("%m: flushed micro-op in PL of pick %0d", p);
  end

  // Pick 0 takes its oldest request, and pick 1 its oldest among the rest
  a_grant_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) grant_is[0] == oldest(
      request_is[0], entry_older_q
  ))
  else $error("%m: pick 0 did not take its oldest request");

  if (PICKS > 1) begin : g_pair
    a_grant_apart :
    assert property (@(posedge clk) disable iff (!rst_n) (grant_is[0] & grant_is[1]) == '0)
    else $error("%m: both picks granted one entry");

    a_grant_second :
    assert property (@(posedge clk) disable iff (!rst_n) grant_is[1] == oldest(
        request_is[1] & ~grant_is[0], entry_older_q
    ))
    else $error("%m: pick 1 did not take its oldest request apart from pick 0's");
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    a_grant_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        (grant_is[0][i] || grant_is[PICKS-1][i]) |-> entry_valid_q[i] && (&src_ready_q[i]))
    else $error("%m: grant to an entry that is not ready");
  end

  // Load shadow: a cancelled source is cleared and its entry not selected
  for (genvar i = 0; i < ENTRIES; i++) begin : g_shadow
    for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
      a_cancel_clears :
      assert property (@(posedge clk) disable iff (!rst_n) entry_valid_q[i] && ldep_cancelled(
          src_ldep_q[i][s], byp_all_cancel_is
      ) && !write_any_is[i] |=> !src_ready_q[i][s] && src_ldep_q[i][s] == '0)
      else $error("%m: source still ready after the cancel of its load");

      a_ldep_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          entry_valid_q[i] && src_ldep_q[i][s] != '0 |-> src_ready_q[i][s] && !src_captured_q[i][s])
      else $error("%m: load dependence on a source that is not a speculative wakeup");

      a_cancel_no_grant :
      assert property (@(posedge clk) disable iff (!rst_n)
          (grant_is[0][i] || grant_is[PICKS-1][i]) |-> !ldep_cancelled(
          src_ldep_q[i][s], byp_all_cancel_is
      ))
      else $error("%m: grant to an entry that the cancel clears");
    end

    a_issued_no_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        (grant_is[0][i] || grant_is[PICKS-1][i]) |-> !entry_issued_q[i])
    else $error("%m: grant to an entry selected before");

    a_shadow_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        (grant_is[0][i] || grant_is[PICKS-1][i]) && shadow_is[i] && !squash_is[i]
        |=> entry_valid_q[i] && entry_issued_q[i])
    else $error("%m: entry selected in a load shadow left its queue");

    a_issued_in_shadow :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_issued_q[i] |-> entry_valid_q[i] && src_ldep_q[i] != '0)
    else $error("%m: entry held after its load shadow");
  end

  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n) age_consistent(entry_valid_q, entry_older_q))
  else $error("%m: age matrix inconsistent");

  // Serializing micro-ops only at the ROB head, and only on pick 0
  a_serial_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      iq_serial_issued_is |-> select_is[0] && select_rob_is == rob_all_head_rt)
  else $error("%m: serializing micro-op selected away from the ROB head");

endmodule

bind spk_iq spk_iq_chk #(
    .ENTRIES (ENTRIES),
    .PICKS   (PICKS),
    .WRITES  (WRITES),
    .RES_W   (RES_W),
    .INT_RANK(INT_RANK),
    .FP_RANK (FP_RANK),
    .DIVIDER (DIVIDER)
) u_iq_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .dsp_iq_write_ds    (dsp_iq_write_ds),
    .iq_dsp_count_ds    (iq_dsp_count_ds),
    .exe_iq_ready_is    (exe_iq_ready_is),
    .exe_iq_div_ready_is(exe_iq_div_ready_is),
    .prf_iq_int_room_wb (prf_iq_int_room_wb),
    .prf_iq_fp_room_wb  (prf_iq_fp_room_wb),
    .rob_all_head_rt    (rob_all_head_rt),
    .iq_prf_select_is   (iq_prf_select_is),
    .iq_byp_uop_pl      (iq_byp_uop_pl),
    .iq_serial_issued_is(iq_serial_issued_is),
    .flush_valid_rs     (rcv_all_restore_rs.valid),
    .flush_rob_rs       (rcv_all_restore_rs.flush_rob),
    .entry_valid_q      (entry_valid_q),
    .entry_older_q      (entry_older_q),
    .src_ready_q        (src_ready_q),
    .write_hot_is       (write_hot_is),
    .candidate_is       (candidate_is),
    .request_is         (request_is),
    .accept_is          (accept_is),
    .grant_is           (grant_is),
    .select_is          (select_is),
    .select_rob_is      (select_uop_is[0].ctl.rob),
    .select_fixed_is    (select_fixed_is),
    .select_latency_is  (select_latency_is),
    .bus_busy_q         (bus_busy_q),
    .now_valid_is       (now_valid_is),
    .wake_delay_valid_is(wake_delay_valid_is),
    .divide_is          (divide_is),
    .latency_is         (latency_is),
    .stalled_is         (stalled_is),
    .byp_all_cancel_is  (byp_all_cancel_is),
    .entry_issued_q     (entry_issued_q),
    .src_captured_q     (src_captured_q),
    .src_ldep_q         (src_ldep_q),
    .shadow_is          (shadow_is),
    .squash_is          (squash_is),
    .write_any_is       (write_any_is)
);
