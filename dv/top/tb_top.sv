// Top-level testbench

module tb_top;
  import spk_pkg::*;
  import spk_tb_pkg::*;

  logic clk;

  spk_tb_if tb_if (.clk(clk));

  spk_top #(
      .CFG(CFG_SERVER)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (tb_if.rst_n),
      .dec_spk_valid_dq       (tb_if.dec_spk_valid_dq),
      .dec_spk_group_dq       (tb_if.dec_spk_group_dq),
      .spk_dec_ready_dq       (tb_if.spk_dec_ready_dq),
      .spk_exe_valid_ex       (tb_if.spk_exe_valid_ex),
      .spk_exe_uop_ex         (tb_if.spk_exe_uop_ex),
      .exe_spk_ready_is       (tb_if.exe_spk_ready_is),
      .exe_spk_div_ready_is   (tb_if.exe_spk_div_ready_is),
      .exe_spk_int_result_ex  (tb_if.exe_spk_int_result_ex),
      .exe_spk_fp_result_ex   (tb_if.exe_spk_fp_result_ex),
      .spk_exe_int_room_wb    (tb_if.spk_exe_int_room_wb),
      .spk_exe_fp_room_wb     (tb_if.spk_exe_fp_room_wb),
      .bru_spk_resolve_ex     (tb_if.bru_spk_resolve_ex),
      .lsu_spk_violation_ex   (tb_if.lsu_spk_violation_ex),
      .exe_spk_report_ex      (tb_if.exe_spk_report_ex),
      .lsu_spk_credit_rt      (tb_if.lsu_spk_credit_rt),
      .spk_lsu_commit_valid_rt(tb_if.spk_lsu_commit_valid_rt),
      .spk_lsu_commit_rt      (tb_if.spk_lsu_commit_rt),
      .lsu_spk_commit_ready_rt(tb_if.lsu_spk_commit_ready_rt),
      .spk_fe_flush_rs        (tb_if.spk_fe_flush_rs),
      .spk_fe_trap_rs         (tb_if.spk_fe_trap_rs),
      .spk_lsu_precise_rt     (tb_if.spk_lsu_precise_rt),
      .irq_spk_pending        (tb_if.irq_spk_pending),
      .lsu_spk_nonrep_rt      (tb_if.lsu_spk_nonrep_rt),
      .lsu_spk_cancel_ex      (tb_if.lsu_spk_cancel_ex),
      .spk_exe_kill_ex        (tb_if.spk_exe_kill_ex),
      .csr_spk_perf_req       (tb_if.csr_spk_perf_req),
      .spk_csr_perf_rsp       (tb_if.spk_csr_perf_rsp)
  );

  // Probe points named in the microarchitecture guide (Internal signals)
  assign tb_if.probe_conflict_ar = u_dut.arb_perf_conflict_ar;
  assign tb_if.probe_int_wb      = u_dut.byp_all_int_wb;
  assign tb_if.probe_fp_wb       = u_dut.byp_all_fp_wb;
  assign tb_if.probe_int_keep_wb = u_dut.live_prf_int_keep_wb;
  assign tb_if.probe_fp_keep_wb  = u_dut.live_prf_fp_keep_wb;
  assign tb_if.probe_group_rn2   = u_dut.rat_all_group_rn2;
  assign tb_if.probe_stall_rn2   = u_dut.arb_rat_stall_rn2;

  // Region closes, retire slots and precise mode, for the exact release and restore points
  assign tb_if.probe_close_rn2   = u_dut.rat_rob_close_rn2;
  assign tb_if.probe_retire_rt   = u_dut.rob_all_retire_rt;
  assign tb_if.probe_precise_rt  = u_dut.rcv_all_precise_rt;

  // RN1 prefix terms, for the account of lost rename slots
  for (genvar s = 0; s < DEC_WIDTH; s++) begin : g_probe_head
    assign tb_if.probe_head_valid_rn1[s] = u_dut.dq_rat_head_rn1[s].valid;
  end
  assign tb_if.probe_take_rn1       = u_dut.rat_dq_take_rn1;
  assign tb_if.probe_open_rn1       = u_dut.u_rat.rn1_open_rn1;
  assign tb_if.probe_fl_avail_rn1   = u_dut.fl_rat_avail_rn1;
  assign tb_if.probe_rob_free_rn1   = u_dut.rob_rat_free_rn1;
  assign tb_if.probe_lq_free_rn1    = u_dut.dsp_rat_lq_free_rn1;
  assign tb_if.probe_sq_free_rn1    = u_dut.dsp_rat_sq_free_rn1;
  assign tb_if.probe_load_rn1       = u_dut.u_rat.head_load_rn1;
  assign tb_if.probe_store_rn1      = u_dut.u_rat.head_store_rn1;
  assign tb_if.probe_ckpt_need_rn1  = u_dut.u_rat.head_need_rn1;
  assign tb_if.probe_ckpt_limit_rn1 = 3'(u_dut.u_rat.ckpt_limit_rn1);
  assign tb_if.probe_close_req_rt   = u_dut.rob_rat_close_req_rt;
  assign tb_if.probe_const_rn1      = u_dut.rat_perf_const_rn1;

  // Decode-queue head, AR advance, RR register, restore and committed slot, for the stage of a
  // micro-op and the restore point of the corner-case tests
  assign tb_if.probe_head_rn1     = u_dut.dq_rat_head_rn1;
  assign tb_if.probe_adv_ar       = u_dut.arb_all_adv_ar;
  assign tb_if.probe_group_rr     = u_dut.arb_dsp_group_rr;
  assign tb_if.probe_restore_rs   = u_dut.rcv_all_restore_rs;
  assign tb_if.probe_committed_rt = u_dut.rat_rcv_committed_rt;

  // Violation mark of a load's ROB entry, named in the interface guide
  assign tb_if.probe_mark_rs = u_dut.rcv_rob_mark_rs;

  // Bank reads, the RN1 take decision and its inputs, and the restore command
  assign tb_if.probe_int_read_rr    = u_dut.arb_prf_int_read_rr;
  assign tb_if.probe_fp_read_rr     = u_dut.arb_prf_fp_read_rr;
  assign tb_if.probe_preg_avail_rn1 = u_dut.fl_rat_avail_rn1;

  // Stall reason that spk_rat gives the counters, only to explain a mismatch
  assign tb_if.probe_stall_reason_rn2 = u_dut.rat_perf_stall_rn2;

  // Checkpoint slot state, for the slot account of +RATE_DETAIL
  assign tb_if.probe_slot_free_rn1   = u_dut.u_rat.rat_free_q;
  assign tb_if.probe_group_next_rn1  = u_dut.u_rat.group_next_rn1;
  assign tb_if.probe_ckpt_forced_rn1 = u_dut.u_rat.head_forced_rn1;
  assign tb_if.probe_close_rn1       = u_dut.u_rat.close_rn1;
  assign tb_if.probe_commit_rt       = u_dut.rob_all_commit_rt;

  // Select requests of each port inside its issue queue, for the share withheld for room
  localparam int PROBE_ENTRIES = int'(CFG_SERVER.iq_pair_entries);

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_room_probe
    for (genvar pick = 0; pick < int'(queue_picks(queue_e'(q))); pick++) begin : g_pick
      localparam port_e PORT = queue_port(queue_e'(q), pick);
      assign tb_if.probe_iq_candidate_is[PORT] =
          PROBE_ENTRIES'(u_dut.g_iq[q].u_iq.candidate_is[pick]);
      assign tb_if.probe_iq_request_is[PORT] = PROBE_ENTRIES'(u_dut.g_iq[q].u_iq.request_is[pick]);
    end
  end

  // Decode-queue head, RR register and queue writes, for the stage of each micro-op
  for (genvar s = 0; s < DEC_WIDTH; s++) begin : g_stage_probe
    assign tb_if.probe_head_ftag_rn1[s]  = u_dut.dq_rat_head_rn1[s].ftag;
    assign tb_if.probe_group_valid_rr[s] = u_dut.arb_dsp_group_rr[s].valid;
    assign tb_if.probe_group_ftag_rr[s]  = u_dut.arb_dsp_group_rr[s].ftag;
  end
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_write_probe
    for (genvar w = 0; w < MAX_IQ_WRITES; w++) begin : g_slot
      assign tb_if.probe_write_valid_ds[q*MAX_IQ_WRITES+w] = u_dut.dsp_iq_write_ds[q][w].valid;
      assign tb_if.probe_write_ftag_ds[q*MAX_IQ_WRITES+w]  = u_dut.dsp_iq_write_ds[q][w].uop.ctl.ftag;
    end
  end

  // Select of every port, for the split of the issue delay
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_select_probe
    for (genvar pick = 0; pick < int'(queue_picks(queue_e'(q))); pick++) begin : g_pick
      assign tb_if.probe_select_is[queue_port(queue_e'(q), pick)] =
          u_dut.g_iq[q].u_iq.select_is[pick];
    end
  end

  // With +PORT_TRACE=<file>, write the outputs at the top's ports in every cycle from the end
  // of reset: the control outputs whole, and each payload under its valid bit. Two runs of one
  // test and seed from different initial states of the flops must write the same file.
  initial begin
    string path;
    int    fd;
    int    cycle;
    if ($value$plusargs("PORT_TRACE=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "tb_top: cannot write the port trace %s", path);
      cycle = 0;
      forever begin
        @(negedge clk);
        if (tb_if.rst_n) begin
          $fwrite(fd, "%0d %h %h %h %h %h %h", cycle, u_dut.spk_dec_ready_dq,
                  u_dut.spk_exe_valid_ex, u_dut.spk_exe_kill_ex, u_dut.spk_exe_int_room_wb,
                  u_dut.spk_exe_fp_room_wb, u_dut.spk_lsu_precise_rt);
          for (int p = 0; p < NUM_PORTS; p++)
            if (u_dut.spk_exe_valid_ex[p]) $fwrite(fd, " u%0d:%h", p, u_dut.spk_exe_uop_ex[p]);
          if (u_dut.spk_lsu_commit_valid_rt) $fwrite(fd, " c:%h", u_dut.spk_lsu_commit_rt);
          if (u_dut.spk_fe_flush_rs.valid) $fwrite(fd, " f:%h", u_dut.spk_fe_flush_rs);
          if (u_dut.spk_fe_trap_rs.valid) $fwrite(fd, " t:%h", u_dut.spk_fe_trap_rs);
          $fwrite(fd, " p:%h\n", u_dut.spk_csr_perf_rsp);
          $fflush(fd);
          cycle++;
        end
      end
    end
  end

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Run the test named by +TEST
  initial begin
    spk_tb_env env;
    env = new(tb_if);
    env.run();
  end

endmodule
