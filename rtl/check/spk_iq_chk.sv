// Spantik-PRF issue queue checker

module spk_iq_chk
  import spk_pkg::*;
#(
    parameter int                ENTRIES  = 16,
    parameter int                RES_W    = 2,
    parameter logic [ROOM_W-1:0] INT_RANK = '0,
    parameter logic [ROOM_W-1:0] FP_RANK  = '0
) (
    input logic clk,
    input logic rst_n,

    input iq_write_t [IQ_WRITES-1:0]             dsp_iq_write_ds,
    input logic      [          4:0]             iq_dsp_count_ds,
    input logic                                  exe_iq_ready_is,
    input logic      [NUM_BANKS-1:0][ROOM_W-1:0] prf_iq_int_room_wb,
    input logic      [NUM_BANKS-1:0][ROOM_W-1:0] prf_iq_fp_room_wb,
    input rob_id_t                               rob_all_head_rt,
    input logic                                  select_valid_is,
    input ptag_t                                 select_dst_is,
    input pl_uop_t                               iq_byp_uop_pl,
    input logic                                  iq_serial_issued_is,
    input logic                                  flush_valid_rs,
    input rob_id_t                               flush_rob_rs,

    input logic    [ENTRIES-1:0]              entry_valid_q,
    input logic    [ENTRIES-1:0][ENTRIES-1:0] entry_older_q,
    input logic    [ENTRIES-1:0][NUM_SRC-1:0] src_ready_q,
    input logic    [ENTRIES-1:0]              grant_is,
    input logic                               select_is,
    input rob_id_t                            select_rob_is,
    input logic                               select_fixed_is,
    input logic    [        2:0]              select_latency_is,
    input logic    [  RES_W-1:0]              bus_busy_q,
    input logic                               select_wake_now_is,
    input logic                               wake_delay_valid_is,

    input logic  [NUM_LOAD_PORTS-1:0]              byp_all_cancel_is,
    input logic  [       ENTRIES-1:0]              entry_issued_q,
    input logic  [       ENTRIES-1:0][NUM_SRC-1:0] src_captured_q,
    input ldep_t [       ENTRIES-1:0][NUM_SRC-1:0] src_ldep_q,
    input logic  [       ENTRIES-1:0]              shadow_is,
    input logic  [       ENTRIES-1:0]              squash_is,
    input logic  [       ENTRIES-1:0]              write_any_is
);

  // Count the writes of one cycle
  function automatic int unsigned write_count(iq_write_t [IQ_WRITES-1:0] write);
    int unsigned count = 0;
    for (int k = 0; k < IQ_WRITES; k++) count += int'(write[k].valid);
    return count;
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

  // Look up the room of a destination bank against the rank
  function automatic logic room_enough(ptag_t dst, logic [NUM_BANKS-1:0][ROOM_W-1:0] room_int,
                                       logic [NUM_BANKS-1:0][ROOM_W-1:0] room_fp);
    if (dst.rclass == RC_FP) return int'(room_fp[preg_bank(dst.idx)]) >= int'(FP_RANK);
    return int'(room_int[preg_bank(dst.idx)]) >= int'(INT_RANK);
  endfunction

  function automatic logic latency_busy(logic [2:0] latency, logic [RES_W-1:0] busy);
    for (int k = 0; k < RES_W; k++) begin
      if (latency == 3'(k + 1) && busy[k]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Dispatch stays within the registered count
  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_count(
      dsp_iq_write_ds
  ) + int'(iq_dsp_count_ds) <= ENTRIES)
  else $error("%m: queue write beyond the free entries");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(iq_dsp_count_ds) == $countones(
      entry_valid_q
  ))
  else $error("%m: occupancy count differs from the valid entries");

  // One grant, to a valid entry with every source ready
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_is))
  else $error("%m: more than one grant");

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    a_grant_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant_is[i] |-> entry_valid_q[i] && (&src_ready_q[i]))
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
      assert property (@(posedge clk) disable iff (!rst_n) grant_is[i] |-> !ldep_cancelled(
          src_ldep_q[i][s], byp_all_cancel_is
      ))
      else $error("%m: grant to an entry that the cancel clears");
    end

    a_issued_no_grant :
    assert property (@(posedge clk) disable iff (!rst_n) grant_is[i] |-> !entry_issued_q[i])
    else $error("%m: grant to an entry selected before");

    a_shadow_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant_is[i] && shadow_is[i] && !squash_is[i] |=> entry_valid_q[i] && entry_issued_q[i])
    else $error("%m: entry selected in a load shadow left its queue");

    a_issued_in_shadow :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_issued_q[i] |-> entry_valid_q[i] && src_ldep_q[i] != '0)
    else $error("%m: entry held after its load shadow");
  end

  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n) age_consistent(entry_valid_q, entry_older_q))
  else $error("%m: age matrix inconsistent");

  // No select in the cycle after the port was not ready
  a_port_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !exe_iq_ready_is |=> !select_is)
  else $error("%m: select while the port was not ready");

  // Serializing micro-ops only at the ROB head
  a_serial_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      iq_serial_issued_is |-> select_rob_is == rob_all_head_rt)
  else $error("%m: serializing micro-op selected away from the ROB head");

  // Fixed-latency writers only into a bank with room for this rank
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) select_valid_is |-> room_enough(
      select_dst_is, prf_iq_int_room_wb, prf_iq_fp_room_wb
  ))
  else $error("%m: select into a bank without room");

  // Fixed-latency results never meet on the bus
  a_bus_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      select_is && select_fixed_is |-> !latency_busy(
      select_latency_is, bus_busy_q
  ))
  else $error("%m: select into a reserved result cycle");

  a_wake_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(select_wake_now_is && wake_delay_valid_is))
  else $error("%m: two broadcasts in one cycle");

  // Nothing flushed reaches PL after the restore cycle
  a_pl_flushed :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid_rs |=> !(iq_byp_uop_pl.valid && !rob_older(
      iq_byp_uop_pl.uop.ctl.rob, $past(flush_rob_rs)
  )))
  else $error("%m: flushed micro-op in PL");

endmodule

bind spk_iq spk_iq_chk #(
    .ENTRIES (ENTRIES),
    .RES_W   (RES_W),
    .INT_RANK(INT_RANK),
    .FP_RANK (FP_RANK)
) u_iq_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .dsp_iq_write_ds    (dsp_iq_write_ds),
    .iq_dsp_count_ds    (iq_dsp_count_ds),
    .exe_iq_ready_is    (exe_iq_ready_is),
    .prf_iq_int_room_wb (prf_iq_int_room_wb),
    .prf_iq_fp_room_wb  (prf_iq_fp_room_wb),
    .rob_all_head_rt    (rob_all_head_rt),
    .select_valid_is    (iq_prf_select_is.valid),
    .select_dst_is      (iq_prf_select_is.dst),
    .iq_byp_uop_pl      (iq_byp_uop_pl),
    .iq_serial_issued_is(iq_serial_issued_is),
    .flush_valid_rs     (rcv_all_restore_rs.valid),
    .flush_rob_rs       (rcv_all_restore_rs.flush_rob),
    .entry_valid_q      (entry_valid_q),
    .entry_older_q      (entry_older_q),
    .src_ready_q        (src_ready_q),
    .grant_is           (grant_is),
    .select_is          (select_is),
    .select_rob_is      (select_uop_is.ctl.rob),
    .select_fixed_is    (select_fixed_is),
    .select_latency_is  (select_latency_is),
    .bus_busy_q         (bus_busy_q),
    .select_wake_now_is (select_wake_now_is),
    .wake_delay_valid_is(wake_delay_q[0].valid),
    .byp_all_cancel_is  (byp_all_cancel_is),
    .entry_issued_q     (entry_issued_q),
    .src_captured_q     (src_captured_q),
    .src_ldep_q         (src_ldep_q),
    .shadow_is          (shadow_is),
    .squash_is          (squash_is),
    .write_any_is       (write_any_is)
);
