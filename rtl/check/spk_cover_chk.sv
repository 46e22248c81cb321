// Test plan cover points

// The reset only disables the cover properties here, it is not a synchronous flop input
// verilator lint_off SYNCASYNCNET

// The reset flag starts at zero from its declaration, as simulation-only checker state
// verilator lint_off PROCASSINIT

module spk_cover_chk
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input dec_uop_t    [     DEC_WIDTH-1:0]              dq_rat_head_rn1,
    input ptag_t       [     DEC_WIDTH-1:0][NUM_SRC-1:0] rat_rdy_src_rn1,
    input ren_uop_t    [     DEC_WIDTH-1:0]              rat_all_group_rn2,
    input logic                                          arb_rat_stall_rn2,
    // Only the checkpoint stall reason and the restore's valid, retirement-map flag and flush
    // id are read
    /* verilator lint_off UNUSEDSIGNAL */
    input perf_stall_t                                   rat_perf_stall_rn2,
    input restore_t                                      rcv_all_restore_rs,
    /* verilator lint_on UNUSEDSIGNAL */
    input ren_uop_t    [     DEC_WIDTH-1:0]              arb_dsp_group_rr,
    input hist_route_t [     DEC_WIDTH-1:0][NUM_SRC-1:0] arb_byp_route_rr,
    input logic                                          dsp_arb_stall_rr,
    input logic                                          rcv_all_precise_rt,
    input logic        [     NUM_PORTS-1:0]              spk_exe_valid_ex,
    // Only the divide ready of I3 and F1 is read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        [     NUM_PORTS-1:0]              exe_spk_div_ready_is,
    /* verilator lint_on UNUSEDSIGNAL */
    input iss_uop_t    [     NUM_PORTS-1:0]              spk_exe_uop_ex,
    input cancel_t     [NUM_LOAD_PORTS-1:0]              lsu_spk_cancel_ex,
    input rob_id_t                                       rob_all_head_rt,
    // Only the valid and the ROB id of a bus result are read
    /* verilator lint_off UNUSEDSIGNAL */
    input result_t     [ NUM_INT_BUSES-1:0]              exe_spk_int_result_ex,
    input result_t     [  NUM_FP_BUSES-1:0]              exe_spk_fp_result_ex,
    /* verilator lint_on UNUSEDSIGNAL */
    input result_t     [ NUM_INT_BUSES-1:0]              byp_all_int_wb,
    input result_t     [  NUM_FP_BUSES-1:0]              byp_all_fp_wb,
    input logic        [ NUM_INT_BUSES-1:0]              live_prf_int_keep_wb,
    input logic        [  NUM_FP_BUSES-1:0]              live_prf_fp_keep_wb,
    input retire_t     [     RET_WIDTH-1:0]              rob_all_retire_rt
);

  localparam int STAGES = 5;
  localparam int STAGE_RN1 = 0;
  localparam int STAGE_RN2 = 1;
  localparam int STAGE_AR = 2;
  localparam int STAGE_RR = 3;
  localparam int STAGE_DS = 4;
  localparam int LOAD_TO_CANCEL = 2;

  typedef struct packed {
    logic valid;
    rob_id_t rob;
    ptag_t dst;
  } issued_load_t;

  // Count only after a clock edge in reset, because the flops hold random
  // start values until then
  logic reset_seen = 1'b0;
  logic checking;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checking = rst_n && reset_seen;

  // Look into the units through the spk_top instance names
  logic [$clog2(CFG.dq_entries+1)-1:0] dq_count_view;
  logic [DEC_WIDTH-1:0] ar_valid_view;
  ren_uop_t [DEC_WIDTH-1:0] ar_uop_view;
  logic [DEC_WIDTH-1:0] ar_fit_view;
  logic [DEC_WIDTH-1:0] ar_adv_view;
  logic [DEC_WIDTH-1:0] ar_split_view;
  logic ar_accept_view;
  logic [DEC_WIDTH-1:0] ds_valid_view;
  ren_uop_t [DEC_WIDTH-1:0] ds_uop_view;

  assign dq_count_view  = u_decode_queue.dq_count_q;
  assign ar_valid_view  = u_arb.ar_valid_q;
  assign ar_uop_view    = u_arb.ar_uop_q;
  assign ar_fit_view    = u_arb.slot_fit_ar;
  assign ar_adv_view    = u_arb.slot_adv_ar;
  assign ar_split_view  = u_arb.slot_split_ar;
  assign ar_accept_view = u_arb.rr_accept_ar;
  assign ds_valid_view  = u_dispatch.valid_ds;
  assign ds_uop_view    = u_dispatch.uop_ds;

  // Decode queue full in a restore cycle
  logic dq_full_restore;
  assign dq_full_restore = rcv_all_restore_rs.valid && (32'(dq_count_view) == CFG.dq_entries);

  // Checkpoints of a firing group
  logic group_fire_rn2;
  logic [$clog2(DEC_WIDTH+1)-1:0] group_ckpts_rn2;

  always_comb begin
    group_fire_rn2  = 1'b0;
    group_ckpts_rn2 = '0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      group_fire_rn2 |= rat_all_group_rn2[s].valid;
      if (rat_all_group_rn2[s].valid && rat_all_group_rn2[s].ckpt_valid) group_ckpts_rn2++;
    end
    group_fire_rn2 &= !arb_rat_stall_rn2 && !rcv_all_restore_rs.valid;
  end

  // Bank conflict that holds a younger slot while an older one advances
  logic conflict_partial_ar;
  assign conflict_partial_ar = ar_accept_view && |(ar_valid_view & ar_adv_view) &&
      |(ar_valid_view & ~ar_fit_view);

  // Filtered writes
  logic write_filtered_wb;

  always_comb begin
    write_filtered_wb = 1'b0;
    for (int b = 0; b < NUM_INT_BUSES; b++) begin
      write_filtered_wb |= byp_all_int_wb[b].valid && byp_all_int_wb[b].dst.rclass == RC_INT &&
          !live_prf_int_keep_wb[b];
    end
    for (int b = 0; b < NUM_FP_BUSES; b++) begin
      write_filtered_wb |= byp_all_fp_wb[b].valid && byp_all_fp_wb[b].dst.rclass == RC_FP &&
          !live_prf_fp_keep_wb[b];
    end
  end

  // Remember each issued load until its cancel would arrive
  // A load on its port in cycle t reports a miss in t+2, so a cancel is
  // matched to the load issued two cycles before with the same ROB id.
  issued_load_t [NUM_LOAD_PORTS-1:0][LOAD_TO_CANCEL-1:0] issued_q;

  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
      issued_q[l][0] <= '{
          valid: spk_exe_valid_ex[int'(PORT_L0)+l],
          rob: spk_exe_uop_ex[int'(PORT_L0)+l].ctl.rob,
          dst: spk_exe_uop_ex[int'(PORT_L0)+l].ctl.dst
      };
      for (int k = 1; k < LOAD_TO_CANCEL; k++) issued_q[l][k] <= issued_q[l][k-1];
    end
  end

  // Find a dependent of each cancelled load in every stage
  logic [STAGES-1:0] cancel_dependent;

  always_comb begin
    cancel_dependent = '0;
    for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
      issued_load_t load;
      logic hit;
      load = issued_q[l][LOAD_TO_CANCEL-1];
      hit = lsu_spk_cancel_ex[l].valid && load.valid && load.rob == lsu_spk_cancel_ex[l].rob &&
          load.dst.rclass != RC_NONE;
      for (int s = 0; s < DEC_WIDTH; s++) begin
        for (int i = 0; i < NUM_SRC; i++) begin
          if (hit && dq_rat_head_rn1[s].valid && rat_rdy_src_rn1[s][i] == load.dst)
            cancel_dependent[STAGE_RN1] = 1'b1;
          if (hit && rat_all_group_rn2[s].valid && !rat_all_group_rn2[s].src[i].zero &&
              rat_all_group_rn2[s].src[i].tag == load.dst)
            cancel_dependent[STAGE_RN2] = 1'b1;
          if (hit && ar_valid_view[s] && !ar_uop_view[s].src[i].zero &&
              ar_uop_view[s].src[i].tag == load.dst)
            cancel_dependent[STAGE_AR] = 1'b1;
          if (hit && arb_dsp_group_rr[s].valid && !arb_dsp_group_rr[s].src[i].zero &&
              arb_dsp_group_rr[s].src[i].tag == load.dst)
            cancel_dependent[STAGE_RR] = 1'b1;
          if (hit && ds_valid_view[s] && !ds_uop_view[s].src[i].zero &&
              ds_uop_view[s].src[i].tag == load.dst)
            cancel_dependent[STAGE_DS] = 1'b1;
        end
      end
    end
  end

  // Constants renamed in a firing group, by file and index
  logic [NUM_INT_CONSTS-1:0] int_const_rn2;
  logic [ NUM_FP_CONSTS-1:0] fp_const_rn2;

  always_comb begin
    int_const_rn2 = '0;
    fp_const_rn2  = '0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      ptag_t              dst;
      logic               renamed;
      logic  [PREG_W-1:0] offset;
      dst = rat_all_group_rn2[s].dst;
      renamed = group_fire_rn2 && rat_all_group_rn2[s].valid && tag_is_const(CFG, dst);
      offset = dst.idx - PREG_W'(file_pregs(CFG, dst.rclass));
      for (int c = 0; c < NUM_INT_CONSTS; c++) begin
        if (renamed && dst.rclass == RC_INT && offset == PREG_W'(c)) int_const_rn2[c] = 1'b1;
      end
      for (int c = 0; c < NUM_FP_CONSTS; c++) begin
        if (renamed && dst.rclass == RC_FP && offset == PREG_W'(c)) fp_const_rn2[c] = 1'b1;
      end
    end
  end

  // Constant source of a slot in RR, constant previous mapping at retire, and
  // a restore of a checkpoint whose map names a constant
  logic                                  const_src_rr;
  logic                                  const_prev_rt;
  logic                                  const_restore_rs;
  logic [1:0][CFG.lregs-1:0][PREG_W-1:0] restore_maps_view;

  assign restore_maps_view = u_rat.u_ckpt.ckpt_rat_maps_rs;

  always_comb begin
    const_src_rr = 1'b0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        logic const_src;
        const_src = tag_is_const(CFG, arb_dsp_group_rr[s].src[i].tag);
        if (arb_dsp_group_rr[s].valid && !arb_dsp_group_rr[s].elim && const_src)
          const_src_rr = 1'b1;
      end
    end
  end

  always_comb begin
    const_prev_rt = 1'b0;
    for (int k = 0; k < RET_WIDTH; k++) begin
      logic const_prev;
      const_prev = preg_is_const(CFG, rob_all_retire_rt[k].dst.rclass, rob_all_retire_rt[k].prev);
      if (rob_all_retire_rt[k].valid && const_prev) const_prev_rt = 1'b1;
    end
  end

  always_comb begin
    logic names_const;
    names_const = 1'b0;
    for (int l = 0; l < int'(CFG.lregs); l++) begin
      names_const |= preg_is_const(CFG, RC_INT, restore_maps_view[0][l]);
      names_const |= preg_is_const(CFG, RC_FP, restore_maps_view[1][l]);
    end
    const_restore_rs = rcv_all_restore_rs.valid && !rcv_all_restore_rs.retire_map && names_const;
  end

  // Recovery requests and the one chosen
  // The kinds are those of the restore command
  typedef enum int {
    KIND_MISPREDICT,
    KIND_REPLAY,
    KIND_EXCEPTION,
    KIND_TRAP,
    KIND_INTERRUPT,
    KIND_SERIAL,
    KINDS
  } kind_e;

  // A serializing micro-op always wins, so its own request is never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [KINDS-1:0] kind_request_rs;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [KINDS-1:0] kind_choice_rs;

  always_comb begin
    kind_request_rs[KIND_MISPREDICT] = u_recover.request_rs.branch0 || u_recover.request_rs.branch1;
    kind_request_rs[KIND_REPLAY] = u_recover.request_rs.replay;
    kind_request_rs[KIND_EXCEPTION] = u_recover.request_rs.exception;
    kind_request_rs[KIND_TRAP] = u_recover.request_rs.trap;
    kind_request_rs[KIND_INTERRUPT] = u_recover.request_rs.irq;
    kind_request_rs[KIND_SERIAL] = u_recover.request_rs.serial;
    kind_choice_rs[KIND_MISPREDICT] = u_recover.choice_rs.branch0 || u_recover.choice_rs.branch1;
    kind_choice_rs[KIND_REPLAY] = u_recover.choice_rs.replay;
    kind_choice_rs[KIND_EXCEPTION] = u_recover.choice_rs.exception;
    kind_choice_rs[KIND_TRAP] = u_recover.choice_rs.trap;
    kind_choice_rs[KIND_INTERRUPT] = u_recover.choice_rs.irq;
    kind_choice_rs[KIND_SERIAL] = u_recover.choice_rs.serial;
  end

  // Divide waiting on I3 or F1 while only the divide ready holds it
  // The queue's own two-cycle window after a divide select is excluded.
  logic [1:0] divide_wait_is;
  logic [1:0] divide_ready_q;
  logic [1:0][1:0] divide_sent_q;
  logic [1:0] divide_held_is;

  assign divide_wait_is[0] = |(g_iq[Q_IB].u_iq.eligible_is & g_iq[Q_IB].u_iq.accept_is[1] &
                               g_iq[Q_IB].u_iq.divide_is) && g_iq[Q_IB].u_iq.exe_ready_q[1];
  assign divide_wait_is[1] = |(g_iq[Q_FP].u_iq.eligible_is & g_iq[Q_FP].u_iq.accept_is[1] &
                               g_iq[Q_FP].u_iq.divide_is) && g_iq[Q_FP].u_iq.exe_ready_q[1];

  always_ff @(posedge clk) begin
    divide_ready_q   <= {exe_spk_div_ready_is[PORT_F1], exe_spk_div_ready_is[PORT_I3]};
    divide_sent_q[0] <= {divide_sent_q[0][0], g_iq[Q_IB].u_iq.select_divide_is[1]};
    divide_sent_q[1] <= {divide_sent_q[1][0], g_iq[Q_FP].u_iq.select_divide_is[1]};
  end

  always_comb begin
    for (int u = 0; u < 2; u++) begin
      divide_held_is[u] = divide_wait_is[u] && !divide_ready_q[u] && divide_sent_q[u] == '0;
    end
  end

  // FP-to-integer micro-op on I3 selected after a booking kept it off
  logic f2i_stalled_q;
  logic f2i_served_is;

  always_ff @(posedge clk) begin
    f2i_stalled_q <= 1'b0;
    for (int i = 0; i < int'(queue_entries(CFG, Q_IB)); i++) begin
      if (g_iq[Q_IB].u_iq.stalled_is[1][i] && g_iq[Q_IB].u_iq.entry_info_q[i].uclass == UC_F2I)
        f2i_stalled_q <= 1'b1;
    end
  end

  assign f2i_served_is = f2i_stalled_q && g_iq[Q_IB].u_iq.select_is[1] &&
      g_iq[Q_IB].u_iq.select_uop_is[1].ctl.uclass == UC_F2I;

  // Interrupt waiting behind a serializing micro-op
  logic irq_held_serial;
  assign irq_held_serial = u_recover.irq_pending_rs && u_recover.serial_inflight_rt;

  // Restore whose flush id is the head's index with the other wrap bit, a whole ROB ahead,
  // and a result of that head on a bus in the restore or the flush cycle
  rob_id_t full_rob_flush_id;
  logic    full_rob_restore_rs;
  logic    full_rob_flush_q;
  rob_id_t full_rob_head_q;
  logic    head_result_rs;
  logic    held_head_result_rs;

  assign full_rob_flush_id   = '{wrap: ~rob_all_head_rt.wrap, idx: rob_all_head_rt.idx};
  assign full_rob_restore_rs = rcv_all_restore_rs.valid &&
      rcv_all_restore_rs.flush_rob == full_rob_flush_id;

  always_ff @(posedge clk) begin
    full_rob_flush_q <= full_rob_restore_rs;
    full_rob_head_q  <= rob_all_head_rt;
  end

  always_comb begin
    head_result_rs = 1'b0;
    held_head_result_rs = 1'b0;
    for (int b = 0; b < NUM_INT_BUSES; b++) begin
      head_result_rs |= exe_spk_int_result_ex[b].valid &&
          exe_spk_int_result_ex[b].rob == rob_all_head_rt;
      held_head_result_rs |= exe_spk_int_result_ex[b].valid &&
          exe_spk_int_result_ex[b].rob == full_rob_head_q;
    end
    for (int b = 0; b < NUM_FP_BUSES; b++) begin
      head_result_rs |= exe_spk_fp_result_ex[b].valid &&
          exe_spk_fp_result_ex[b].rob == rob_all_head_rt;
      held_head_result_rs |= exe_spk_fp_result_ex[b].valid &&
          exe_spk_fp_result_ex[b].rob == full_rob_head_q;
    end
  end

  // Decode queue
  c_dq_full_restore :
  cover property (@(posedge clk) disable iff (!checking) dq_full_restore);

  // Checkpoints
  c_two_ckpt_group :
  cover property (@(posedge clk) disable iff (!checking) group_fire_rn2 && group_ckpts_rn2 == 2);

  c_three_ckpt_group :
  cover property (@(posedge clk) disable iff (!checking) group_fire_rn2 && group_ckpts_rn2 == 3);

  c_ckpt_stall :
  cover property (@(posedge clk) disable iff (!checking) rat_perf_stall_rn2.ckpt);

  // Bank arbitration
  c_conflict_younger :
  cover property (@(posedge clk) disable iff (!checking) conflict_partial_ar);

  c_three_read_split :
  cover property (@(posedge clk) disable iff (!checking) |ar_split_view);

  // History forward, and one held in RR past the history depth
  localparam int HELD_W = 4;

  logic              hist_loaded_rr;
  logic              rr_held;
  logic [HELD_W-1:0] hist_held_q;

  always_comb begin
    hist_loaded_rr = 1'b0;
    rr_held = 1'b0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      rr_held = rr_held || arb_dsp_group_rr[s].valid;
      for (int i = 0; i < NUM_SRC; i++) begin
        hist_loaded_rr = hist_loaded_rr || (arb_byp_route_rr[s][i].valid && arb_dsp_group_rr[s].valid);
      end
    end
    rr_held = rr_held && dsp_arb_stall_rr && !rcv_all_restore_rs.valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_held_q <= '0;
    end else if (!rr_held) begin
      hist_held_q <= '0;
    end else if (hist_loaded_rr) begin
      hist_held_q <= 1;
    end else if (hist_held_q != '0 && hist_held_q != '1) begin
      hist_held_q <= hist_held_q + 1'b1;
    end
  end

  c_hist_forward :
  cover property (@(posedge clk) disable iff (!checking) hist_loaded_rr);

  c_hist_held :
  cover property (@(posedge clk) disable iff (!checking) 32'(hist_held_q) > CFG.hist_depth);

  // Load-miss cancel with a dependent in each stage
  c_cancel_dep_rn1 :
  cover property (@(posedge clk) disable iff (!checking) cancel_dependent[STAGE_RN1]);

  c_cancel_dep_rn2 :
  cover property (@(posedge clk) disable iff (!checking) cancel_dependent[STAGE_RN2]);

  c_cancel_dep_ar :
  cover property (@(posedge clk) disable iff (!checking) cancel_dependent[STAGE_AR]);

  c_cancel_dep_rr :
  cover property (@(posedge clk) disable iff (!checking) cancel_dependent[STAGE_RR]);

  c_cancel_dep_ds :
  cover property (@(posedge clk) disable iff (!checking) cancel_dependent[STAGE_DS]);

  // Write filter
  c_write_filtered :
  cover property (@(posedge clk) disable iff (!checking) write_filtered_wb);

  // Constant registers
  c_const_int_zero :
  cover property (@(posedge clk) disable iff (!checking) int_const_rn2[0]);

  c_const_int_one :
  cover property (@(posedge clk) disable iff (!checking) int_const_rn2[1]);

  c_const_int_minus_one :
  cover property (@(posedge clk) disable iff (!checking) int_const_rn2[2]);

  c_const_fp_zero :
  cover property (@(posedge clk) disable iff (!checking) fp_const_rn2[0]);

  c_const_fp_single_zero :
  cover property (@(posedge clk) disable iff (!checking) fp_const_rn2[1]);

  c_const_src_rr :
  cover property (@(posedge clk) disable iff (!checking) const_src_rr);

  c_const_prev_retired :
  cover property (@(posedge clk) disable iff (!checking) const_prev_rt);

  c_const_ckpt_restored :
  cover property (@(posedge clk) disable iff (!checking) const_restore_rs);

  // Recovery kind winning against another kind in one cycle
  // Trap and exception never meet, because one needs precise mode and the
  // other needs it off. Every other pair that the choice order allows is listed.
  c_serial_over_irq :
  cover property (@(posedge clk) disable iff (!checking)
      kind_choice_rs[KIND_SERIAL] && kind_request_rs[KIND_INTERRUPT]);

  c_serial_over_trap :
  cover property (@(posedge clk) disable iff (!checking)
      kind_choice_rs[KIND_SERIAL] && kind_request_rs[KIND_TRAP]);

  c_serial_over_exc :
  cover property (@(posedge clk) disable iff (!checking)
      kind_choice_rs[KIND_SERIAL] && kind_request_rs[KIND_EXCEPTION]);

  c_serial_over_replay :
  cover property (@(posedge clk) disable iff (!checking)
      kind_choice_rs[KIND_SERIAL] && kind_request_rs[KIND_REPLAY]);

  c_serial_over_mispredict :
  cover property (@(posedge clk) disable iff (!checking)
      kind_choice_rs[KIND_SERIAL] && kind_request_rs[KIND_MISPREDICT]);

  c_irq_over_trap :
  cover property (@(posedge clk) disable iff (!checking)
      kind_choice_rs[KIND_INTERRUPT] && kind_request_rs[KIND_TRAP]);

  c_irq_over_exc :
  cover property (@(posedge clk) disable iff (!checking)
      kind_choice_rs[KIND_INTERRUPT] && kind_request_rs[KIND_EXCEPTION]);

  c_irq_over_replay :
  cover property (@(posedge clk) disable iff (!checking)
      kind_choice_rs[KIND_INTERRUPT] && kind_request_rs[KIND_REPLAY]);

  c_irq_over_mispredict :
  cover property (@(posedge clk) disable iff (!checking)
      kind_choice_rs[KIND_INTERRUPT] && kind_request_rs[KIND_MISPREDICT]);

  c_trap_over_replay :
  cover property (@(posedge clk) disable iff (!checking)
      kind_choice_rs[KIND_TRAP] && kind_request_rs[KIND_REPLAY]);

  c_trap_over_mispredict :
  cover property (@(posedge clk) disable iff (!checking)
      kind_choice_rs[KIND_TRAP] && kind_request_rs[KIND_MISPREDICT]);

  c_exc_over_replay :
  cover property (@(posedge clk) disable iff (!checking)
      kind_choice_rs[KIND_EXCEPTION] && kind_request_rs[KIND_REPLAY]);

  c_exc_over_mispredict :
  cover property (@(posedge clk) disable iff (!checking)
      kind_choice_rs[KIND_EXCEPTION] && kind_request_rs[KIND_MISPREDICT]);

  c_replay_over_mispredict :
  cover property (@(posedge clk) disable iff (!checking)
      kind_choice_rs[KIND_REPLAY] && kind_request_rs[KIND_MISPREDICT]);

  c_mispredict_over_replay :
  cover property (@(posedge clk) disable iff (!checking)
      kind_choice_rs[KIND_MISPREDICT] && kind_request_rs[KIND_REPLAY]);

  // Precise mode
  c_precise_enter :
  cover property (@(posedge clk) disable iff (!checking) $rose(rcv_all_precise_rt));

  c_precise_leave :
  cover property (@(posedge clk) disable iff (!checking) $fell(rcv_all_precise_rt));

  // Issue queue select
  c_divide_held :
  cover property (@(posedge clk) disable iff (!checking) |divide_held_is);

  c_f2i_past_booking :
  cover property (@(posedge clk) disable iff (!checking) f2i_served_is);

  // Interrupt held off by a serializing micro-op
  c_irq_held_serial :
  cover property (@(posedge clk) disable iff (!checking) irq_held_serial);

  // Full ROB flush
  c_full_rob_restore :
  cover property (@(posedge clk) disable iff (!checking) full_rob_restore_rs);

  c_full_rob_result_restore :
  cover property (@(posedge clk) disable iff (!checking) full_rob_restore_rs && head_result_rs);

  c_full_rob_result_flush :
  cover property (@(posedge clk) disable iff (!checking) full_rob_flush_q && held_head_result_rs);

endmodule

bind spk_top spk_cover_chk #(.CFG(CFG)) u_cover_chk (.*);
