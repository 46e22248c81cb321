// Spantik-PRF top level

module spk_top
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic clk,
    input logic rst_n,

    // Decode
    input  logic       dec_spk_valid_dq,
    input  dec_group_t dec_spk_group_dq,
    output logic       spk_dec_ready_dq,

    // Issue
    output logic     [NUM_PORTS-1:0] spk_exe_valid_ex,
    output iss_uop_t [NUM_PORTS-1:0] spk_exe_uop_ex,
    input  logic     [NUM_PORTS-1:0] exe_spk_ready_is,
    input  logic     [NUM_PORTS-1:0] exe_spk_div_ready_is,

    // Results
    input result_t [NUM_INT_BUSES-1:0] exe_spk_int_result_ex,
    input result_t [ NUM_FP_BUSES-1:0] exe_spk_fp_result_ex,

    // Bank room
    output logic [NUM_BANKS-1:0][ROOM_W-1:0] spk_exe_int_room_wb,
    output logic [NUM_BANKS-1:0][ROOM_W-1:0] spk_exe_fp_room_wb,

    // Events
    input resolve_t   [NUM_BRANCH_PORTS-1:0] bru_spk_resolve_ex,
    input violation_t                        lsu_spk_violation_ex,
    input report_t    [     NUM_REPORTS-1:0] exe_spk_report_ex,

    // Load and store queue credits
    input credit_t lsu_spk_credit_rt,

    // Commit
    output logic    spk_lsu_commit_valid_rt,
    output commit_t spk_lsu_commit_rt,
    input  logic    lsu_spk_commit_ready_rt,

    // Redirect
    output flush_t spk_fe_flush_rs,
    output trap_t  spk_fe_trap_rs,
    output logic   spk_lsu_precise_rt,

    // Interrupt and non-repeatable access in progress
    input logic irq_spk_pending,
    input logic lsu_spk_nonrep_rt,

    // Load-miss cancel and issue kill
    input  cancel_t [NUM_LOAD_PORTS-1:0] lsu_spk_cancel_ex,
    output logic    [     NUM_PORTS-1:0] spk_exe_kill_ex,

    // Event counter registers
    input  perf_req_t csr_spk_perf_req,
    output perf_rsp_t spk_csr_perf_rsp
);

  // Restore and precise mode
  restore_t                                                         rcv_all_restore_rs;
  logic                                                             rcv_all_precise_rt;

  // Decode queue to rename
  dec_uop_t     [     DEC_WIDTH-1:0]                                dq_rat_head_rn1;
  logic         [       COUNT_W-1:0]                                rat_dq_take_rn1;

  // Rename to freelist, ready table and the group in RN2
  rclass_e      [     DEC_WIDTH-1:0]                                rat_fl_req_rn1;
  logic         [     DEC_WIDTH-1:0][         PREG_W-1:0]           fl_rat_preg_rn1;
  logic         [     DEC_WIDTH-1:0]                                fl_rat_avail_rn1;
  logic         [     DEC_WIDTH-1:0]                                rat_fl_take_rn1;
  logic         [     DEC_WIDTH-1:0][         CKPT_W-1:0]           rat_fl_bound_rn1;
  ptag_t        [     DEC_WIDTH-1:0][        NUM_SRC-1:0]           rat_rdy_src_rn1;
  logic         [     DEC_WIDTH-1:0][        NUM_SRC-1:0][DEC_WIDTH-1:0] rat_rdy_inherit_rn1;
  logic         [     DEC_WIDTH-1:0][        NUM_SRC-1:0]           rdy_rat_ready_rn1;
  ren_uop_t     [     DEC_WIDTH-1:0]                                rat_all_group_rn2;
  close_t                                                           rat_rob_close_rn2;
  logic         [        CKPT_W-1:0]                                rat_rcv_committed_rt;

  // Allocation room for RN1
  logic         [           ROB_W:0]                                rob_rat_free_rn1;
  logic         [            LQ_W:0]                                dsp_rat_lq_free_rn1;
  logic         [            SQ_W:0]                                dsp_rat_sq_free_rn1;

  // Allocation in RN2
  rob_id_t      [     DEC_WIDTH-1:0]                                rob_arb_id_rn2;
  logic         [     DEC_WIDTH-1:0][           LQ_W-1:0]           dsp_arb_lq_rn2;
  logic         [     DEC_WIDTH-1:0][           SQ_W-1:0]           dsp_arb_sq_rn2;
  logic                                                             arb_rat_stall_rn2;

  // Bank arbitration and read
  logic         [     DEC_WIDTH-1:0]                                arb_all_adv_ar;
  logic                                                             arb_perf_conflict_ar;
  bank_read_t   [     NUM_BANKS-1:0][BANK_READ_PORTS-1:0]           arb_prf_int_read_rr;
  bank_read_t   [     NUM_BANKS-1:0][BANK_READ_PORTS-1:0]           arb_prf_fp_read_rr;
  read_route_t  [     DEC_WIDTH-1:0][        NUM_SRC-1:0]           arb_prf_route_rr;
  hist_tag_t    [MAX_HIST_DEPTH-1:0][      NUM_BUSES-1:0]           byp_arb_hist_rn2;
  hist_route_t  [     DEC_WIDTH-1:0][        NUM_SRC-1:0]           arb_byp_route_rr;
  logic         [     DEC_WIDTH-1:0][        NUM_SRC-1:0]           arb_dsp_load_rr;
  logic         [     DEC_WIDTH-1:0][        NUM_SRC-1:0][XLEN-1:0] byp_dsp_value_rr;
  logic         [     DEC_WIDTH-1:0][        NUM_SRC-1:0][XLEN-1:0] prf_dsp_int_value_rr;
  logic         [     DEC_WIDTH-1:0][        NUM_SRC-1:0][XLEN-1:0] prf_dsp_fp_value_rr;
  ren_uop_t     [     DEC_WIDTH-1:0]                                arb_dsp_group_rr;
  logic                                                             dsp_arb_stall_rr;

  // Dispatch
  opnd_t        [     DEC_WIDTH-1:0][        NUM_SRC-1:0]           rdy_dsp_opnd_ds;
  logic         [     DEC_WIDTH-1:0]                                dsp_all_adv_ds;
  iq_write_t    [    NUM_QUEUES-1:0][  MAX_IQ_WRITES-1:0]           dsp_iq_write_ds;
  logic         [    NUM_QUEUES-1:0][       IQ_OCC_W-1:0]           iq_dsp_count_ds;
  logic         [          LQ_W-1:0]                                dsp_rcv_lq_tail_rs;
  logic         [          SQ_W-1:0]                                dsp_rcv_sq_tail_rs;

  // Wakeup, select and operand capture
  wake_t        [     NUM_BUSES-1:0]                                iq_all_wake_is;
  select_t      [     NUM_PORTS-1:0]                                iq_prf_select_is;
  pl_uop_t      [     NUM_PORTS-1:0]                                iq_byp_uop_pl;
  result_t      [ NUM_INT_BUSES-1:0]                                byp_all_int_wb;
  result_t      [  NUM_FP_BUSES-1:0]                                byp_all_fp_wb;
  logic         [ NUM_INT_BUSES-1:0]                                live_prf_int_keep_wb;
  logic         [  NUM_FP_BUSES-1:0]                                live_prf_fp_keep_wb;
  logic         [NUM_LOAD_PORTS-1:0]                                byp_all_cancel_is;
  logic         [     MAX_PREGS-1:0]                                live_fl_int_retire_map_rt;
  logic         [     MAX_PREGS-1:0]                                live_fl_fp_retire_map_rt;
  logic         [     NUM_BANKS-1:0][   BANK_NAMES_W-1:0]           rat_fl_int_names_rt;
  logic         [     NUM_BANKS-1:0][   BANK_NAMES_W-1:0]           rat_fl_fp_names_rt;
  logic         [     MAX_PREGS-1:0]                                shr_all_int_free_rt;
  logic         [     MAX_PREGS-1:0]                                shr_all_fp_free_rt;

  // Retire
  rob_id_t                                                          rob_all_head_rt;
  logic                                                             rob_iq_drained_rt;
  rob_id_t                                                          rob_all_scan_rt;
  logic                                                             rcv_iq_order_rt;
  retire_t      [     RET_WIDTH-1:0]                                rob_all_retire_rt;
  ckpt_commit_t                                                     rob_all_commit_rt;
  commit_t                                                          rob_dsp_commit_rt;
  logic                                                             rob_rat_close_req_rt;

  // Recovery lookups
  rob_id_t      [NUM_BRANCH_PORTS:0]                                rcv_rob_lookup_rs;
  logic         [NUM_BRANCH_PORTS:0][         CKPT_W-1:0]           rob_rcv_slot_rs;
  rob_id_t      [     MAX_SLOTS-1:0]                                rob_rcv_slot_rob_rs;
  rob_exc_t                                                         rob_rcv_exc_rt;
  violation_t                                                       rcv_rob_mark_rs;
  logic                                                             rob_rcv_serial_rt;
  logic         [        CKPT_W-1:0]                                rob_rcv_serial_slot_rt;
  rob_id_t                                                          rob_rcv_serial_rob_rt;
  logic                                                             rob_rcv_region_busy_rt;
  logic         [        FTAG_W-1:0]                                rob_rcv_head_ftag_rt;
  logic                                                             rob_rcv_empty_rt;
  logic                                                             iq_rcv_serial_issued_is;
  wake_t        [     NUM_PORTS-1:0]                                iq_wake_is;
  logic         [    NUM_QUEUES-1:0]                                iq_serial_issued_is;

  // Rename stall reason and eliminations for the event counters
  perf_stall_t                                                      rat_perf_stall_rn2;
  logic         [     DEC_WIDTH-1:0]                                rat_perf_const_rn1;
  logic         [     DEC_WIDTH-1:0]                                rat_perf_move_rn1;
  logic         [     DEC_WIDTH-1:0]                                rat_perf_move_exec_rn1;

  // Decode queue
  spk_decode_queue #(
      .CFG(CFG)
  ) u_decode_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .dec_dq_valid_dq   (dec_spk_valid_dq),
      .dec_dq_group_dq   (dec_spk_group_dq),
      .dq_dec_ready_dq   (spk_dec_ready_dq),
      .bru_dq_resolve_ex (bru_spk_resolve_ex),
      .rcv_all_restore_rs(rcv_all_restore_rs),
      .dq_rat_head_rn1   (dq_rat_head_rn1),
      .rat_dq_take_rn1   (rat_dq_take_rn1)
  );

  // Rename maps and checkpoints
  spk_rat #(
      .CFG(CFG)
  ) u_rat (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dq_rat_head_rn1     (dq_rat_head_rn1),
      .rat_dq_take_rn1     (rat_dq_take_rn1),
      .rat_fl_req_rn1      (rat_fl_req_rn1),
      .fl_rat_preg_rn1     (fl_rat_preg_rn1),
      .fl_rat_avail_rn1    (fl_rat_avail_rn1),
      .rat_fl_take_rn1     (rat_fl_take_rn1),
      .rat_fl_bound_rn1    (rat_fl_bound_rn1),
      .rat_rdy_src_rn1     (rat_rdy_src_rn1),
      .rdy_rat_ready_rn1   (rdy_rat_ready_rn1),
      .rat_rdy_inherit_rn1 (rat_rdy_inherit_rn1),
      .rob_rat_free_rn1    (rob_rat_free_rn1),
      .dsp_rat_lq_free_rn1 (dsp_rat_lq_free_rn1),
      .dsp_rat_sq_free_rn1 (dsp_rat_sq_free_rn1),
      .arb_rat_stall_rn2   (arb_rat_stall_rn2),
      .rat_all_group_rn2   (rat_all_group_rn2),
      .rob_rat_close_req_rt(rob_rat_close_req_rt),
      .rat_rob_close_rn2   (rat_rob_close_rn2),
      .rob_all_retire_rt   (rob_all_retire_rt),
      .rob_all_commit_rt   (rob_all_commit_rt),
      .rat_rcv_committed_rt(rat_rcv_committed_rt),
      .rat_fl_int_names_rt (rat_fl_int_names_rt),
      .rat_fl_fp_names_rt  (rat_fl_fp_names_rt),
      .rat_perf_stall_rn2  (rat_perf_stall_rn2),
      .rat_perf_const_rn1  (rat_perf_const_rn1),
      .rat_perf_move_rn1   (rat_perf_move_rn1),
      .rat_perf_move_exec_rn1(rat_perf_move_exec_rn1),
      .rcv_all_restore_rs  (rcv_all_restore_rs)
  );

  // Free registers
  spk_freelist #(
      .CFG(CFG)
  ) u_freelist (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rat_fl_req_rn1           (rat_fl_req_rn1),
      .fl_rat_preg_rn1          (fl_rat_preg_rn1),
      .fl_rat_avail_rn1         (fl_rat_avail_rn1),
      .rat_fl_take_rn1          (rat_fl_take_rn1),
      .rat_fl_bound_rn1         (rat_fl_bound_rn1),
      .rat_all_group_rn2        (rat_all_group_rn2),
      .arb_rat_stall_rn2        (arb_rat_stall_rn2),
      .rat_fl_close_rn2         (rat_rob_close_rn2),
      .rob_all_retire_rt        (rob_all_retire_rt),
      .rob_all_commit_rt        (rob_all_commit_rt),
      .rat_rcv_committed_rt     (rat_rcv_committed_rt),
      .live_fl_int_retire_map_rt(live_fl_int_retire_map_rt),
      .live_fl_fp_retire_map_rt (live_fl_fp_retire_map_rt),
      .rat_fl_int_names_rt      (rat_fl_int_names_rt),
      .rat_fl_fp_names_rt       (rat_fl_fp_names_rt),
      .shr_all_int_free_rt      (shr_all_int_free_rt),
      .shr_all_fp_free_rt       (shr_all_fp_free_rt),
      .rcv_all_restore_rs       (rcv_all_restore_rs)
  );

  // Share counts and the registered free decision
  spk_share #(
      .CFG(CFG)
  ) u_share (
      .clk                (clk),
      .rst_n              (rst_n),
      .rob_all_retire_rt  (rob_all_retire_rt),
      .shr_all_int_free_rt(shr_all_int_free_rt),
      .shr_all_fp_free_rt (shr_all_fp_free_rt)
  );

  // Reference masks and write filter
  spk_live #(
      .CFG(CFG)
  ) u_live (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rat_all_group_rn2        (rat_all_group_rn2),
      .arb_rat_stall_rn2        (arb_rat_stall_rn2),
      .rat_live_close_rn2       (rat_rob_close_rn2),
      .rob_all_retire_rt        (rob_all_retire_rt),
      .rob_all_commit_rt        (rob_all_commit_rt),
      .rat_rcv_committed_rt     (rat_rcv_committed_rt),
      .rcv_all_restore_rs       (rcv_all_restore_rs),
      .rcv_all_precise_rt       (rcv_all_precise_rt),
      .byp_all_int_wb           (byp_all_int_wb),
      .byp_all_fp_wb            (byp_all_fp_wb),
      .live_prf_int_keep_wb     (live_prf_int_keep_wb),
      .live_prf_fp_keep_wb      (live_prf_fp_keep_wb),
      .live_fl_int_retire_map_rt(live_fl_int_retire_map_rt),
      .live_fl_fp_retire_map_rt (live_fl_fp_retire_map_rt),
      .shr_all_int_free_rt      (shr_all_int_free_rt),
      .shr_all_fp_free_rt       (shr_all_fp_free_rt)
  );

  // Ready table and snoop
  spk_ready #(
      .CFG(CFG)
  ) u_ready (
      .clk               (clk),
      .rst_n             (rst_n),
      .rat_rdy_src_rn1   (rat_rdy_src_rn1),
      .rdy_rat_ready_rn1 (rdy_rat_ready_rn1),
      .rat_rdy_inherit_rn1(rat_rdy_inherit_rn1),
      .rat_fl_take_rn1   (rat_fl_take_rn1),
      .rat_all_group_rn2 (rat_all_group_rn2),
      .arb_rat_stall_rn2 (arb_rat_stall_rn2),
      .arb_all_adv_ar    (arb_all_adv_ar),
      .dsp_arb_stall_rr  (dsp_arb_stall_rr),
      .arb_dsp_group_rr  (arb_dsp_group_rr),
      .dsp_all_adv_ds    (dsp_all_adv_ds),
      .iq_all_wake_is    (iq_all_wake_is),
      .byp_all_int_wb    (byp_all_int_wb),
      .byp_all_fp_wb     (byp_all_fp_wb),
      .byp_all_cancel_is (byp_all_cancel_is),
      .rdy_dsp_opnd_ds   (rdy_dsp_opnd_ds),
      .rcv_all_restore_rs(rcv_all_restore_rs)
  );

  // Bank arbitration
  spk_arb #(
      .CFG(CFG)
  ) u_arb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rat_all_group_rn2   (rat_all_group_rn2),
      .rob_arb_id_rn2      (rob_arb_id_rn2),
      .dsp_arb_lq_rn2      (dsp_arb_lq_rn2),
      .dsp_arb_sq_rn2      (dsp_arb_sq_rn2),
      .arb_rat_stall_rn2   (arb_rat_stall_rn2),
      .byp_arb_hist_rn2    (byp_arb_hist_rn2),
      .arb_all_adv_ar      (arb_all_adv_ar),
      .arb_perf_conflict_ar(arb_perf_conflict_ar),
      .arb_prf_int_read_rr (arb_prf_int_read_rr),
      .arb_prf_fp_read_rr  (arb_prf_fp_read_rr),
      .arb_prf_route_rr    (arb_prf_route_rr),
      .arb_byp_route_rr    (arb_byp_route_rr),
      .arb_dsp_load_rr     (arb_dsp_load_rr),
      .arb_dsp_group_rr    (arb_dsp_group_rr),
      .dsp_arb_stall_rr    (dsp_arb_stall_rr),
      .rcv_all_restore_rs  (rcv_all_restore_rs)
  );

  // Integer register file
  spk_prf #(
      .CFG       (CFG),
      .FILE_CLASS(RC_INT),
      .ENTRIES   (CFG.int_pregs),
      .WRITERS   (NUM_INT_BUSES)
  ) u_prf_int (
      .clk              (clk),
      .rst_n            (rst_n),
      .arb_prf_read_rr  (arb_prf_int_read_rr),
      .arb_prf_route_rr (arb_prf_route_rr),
      .prf_dsp_value_rr (prf_dsp_int_value_rr),
      .byp_prf_result_wb(byp_all_int_wb),
      .live_prf_keep_wb (live_prf_int_keep_wb),
      .iq_prf_select_is (iq_prf_select_is),
      .prf_all_room_wb  (spk_exe_int_room_wb)
  );

  // FP register file
  spk_prf #(
      .CFG       (CFG),
      .FILE_CLASS(RC_FP),
      .ENTRIES   (CFG.fp_pregs),
      .WRITERS   (NUM_FP_BUSES)
  ) u_prf_fp (
      .clk              (clk),
      .rst_n            (rst_n),
      .arb_prf_read_rr  (arb_prf_fp_read_rr),
      .arb_prf_route_rr (arb_prf_route_rr),
      .prf_dsp_value_rr (prf_dsp_fp_value_rr),
      .byp_prf_result_wb(byp_all_fp_wb),
      .live_prf_keep_wb (live_prf_fp_keep_wb),
      .iq_prf_select_is (iq_prf_select_is),
      .prf_all_room_wb  (spk_exe_fp_room_wb)
  );

  // Steering, queue write and load-store queue indices
  spk_dispatch #(
      .CFG(CFG)
  ) u_dispatch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rat_all_group_rn2   (rat_all_group_rn2),
      .arb_rat_stall_rn2   (arb_rat_stall_rn2),
      .dsp_arb_lq_rn2      (dsp_arb_lq_rn2),
      .dsp_arb_sq_rn2      (dsp_arb_sq_rn2),
      .dsp_rat_lq_free_rn1 (dsp_rat_lq_free_rn1),
      .dsp_rat_sq_free_rn1 (dsp_rat_sq_free_rn1),
      .lsu_dsp_credit_rt   (lsu_spk_credit_rt),
      .rob_dsp_commit_rt   (rob_dsp_commit_rt),
      .arb_dsp_group_rr    (arb_dsp_group_rr),
      .arb_dsp_load_rr     (arb_dsp_load_rr),
      .prf_dsp_int_value_rr(prf_dsp_int_value_rr),
      .prf_dsp_fp_value_rr (prf_dsp_fp_value_rr),
      .byp_dsp_value_rr    (byp_dsp_value_rr),
      .dsp_arb_stall_rr    (dsp_arb_stall_rr),
      .rdy_dsp_opnd_ds     (rdy_dsp_opnd_ds),
      .dsp_all_adv_ds      (dsp_all_adv_ds),
      .dsp_iq_write_ds     (dsp_iq_write_ds),
      .iq_dsp_count_ds     (iq_dsp_count_ds),
      .dsp_rcv_lq_tail_rs  (dsp_rcv_lq_tail_rs),
      .dsp_rcv_sq_tail_rs  (dsp_rcv_sq_tail_rs),
      .rcv_all_restore_rs  (rcv_all_restore_rs)
  );

  // Issue queues, two ports each and one for S0
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_iq
    localparam queue_e QUEUE = queue_e'(queue);
    localparam int PICKS = int'(queue_picks(QUEUE));
    localparam int WRITES = int'(queue_writes(QUEUE));

    logic    [PICKS-1:0] exe_iq_ready_is;
    logic    [PICKS-1:0] exe_iq_div_ready_is;
    wake_t   [PICKS-1:0] queue_wake_is;
    select_t [PICKS-1:0] queue_select_is;
    pl_uop_t [PICKS-1:0] queue_uop_pl;

    for (genvar pick = 0; pick < PICKS; pick++) begin : g_pick
      localparam port_e PORT = queue_port(QUEUE, pick);
      assign exe_iq_ready_is[pick]     = exe_spk_ready_is[PORT];
      assign exe_iq_div_ready_is[pick] = exe_spk_div_ready_is[PORT];
      assign iq_wake_is[PORT]          = queue_wake_is[pick];
      assign iq_prf_select_is[PORT]    = queue_select_is[pick];
      assign iq_byp_uop_pl[PORT]       = queue_uop_pl[pick];
    end

    spk_iq #(
        .CFG  (CFG),
        .QUEUE(QUEUE)
    ) u_iq (
        .clk                (clk),
        .rst_n              (rst_n),
        .dsp_iq_write_ds    (dsp_iq_write_ds[queue][WRITES-1:0]),
        .iq_dsp_count_ds    (iq_dsp_count_ds[queue]),
        .iq_all_wake_is     (iq_all_wake_is),
        .iq_wake_is         (queue_wake_is),
        .byp_all_int_wb     (byp_all_int_wb),
        .byp_all_fp_wb      (byp_all_fp_wb),
        .byp_all_cancel_is  (byp_all_cancel_is),
        .exe_iq_ready_is    (exe_iq_ready_is),
        .exe_iq_div_ready_is(exe_iq_div_ready_is),
        .prf_iq_int_room_wb (spk_exe_int_room_wb),
        .prf_iq_fp_room_wb  (spk_exe_fp_room_wb),
        .rob_all_head_rt    (rob_all_head_rt),
        .rob_iq_drained_rt  (rob_iq_drained_rt),
        .rob_all_scan_rt    (rob_all_scan_rt),
        .rcv_iq_order_rt    (rcv_iq_order_rt),
        .iq_prf_select_is   (queue_select_is),
        .iq_byp_uop_pl      (queue_uop_pl),
        .iq_serial_issued_is(iq_serial_issued_is[queue]),
        .rcv_all_restore_rs (rcv_all_restore_rs)
    );
  end

  assign iq_rcv_serial_issued_is = iq_serial_issued_is[Q_IA];

  // Tag broadcasts by result bus
  // I0 to I3 broadcast on integer buses 0 to 3 and F0 and F1 on FP buses 0
  // and 1. L0 and L1 use integer buses 4 and 5 or FP buses 2 and 3 by the
  // class of the load's destination.
  always_comb begin
    iq_all_wake_is = '0;
    iq_all_wake_is[0] = iq_wake_is[PORT_I0];
    iq_all_wake_is[1] = iq_wake_is[PORT_I1];
    iq_all_wake_is[2] = iq_wake_is[PORT_I2];
    iq_all_wake_is[3] = iq_wake_is[PORT_I3];
    iq_all_wake_is[NUM_INT_BUSES+0] = iq_wake_is[PORT_F0];
    iq_all_wake_is[NUM_INT_BUSES+1] = iq_wake_is[PORT_F1];
    for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
      wake_t load_wake;
      load_wake = iq_wake_is[int'(PORT_L0)+l];
      if (load_wake.tag.rclass == RC_FP) iq_all_wake_is[NUM_INT_BUSES+2+l] = load_wake;
      else iq_all_wake_is[4+l] = load_wake;
    end
  end

  // Result registers, late forward and issue registers
  spk_bypass #(
      .CFG(CFG)
  ) u_bypass (
      .clk               (clk),
      .rst_n             (rst_n),
      .exe_byp_int_result(exe_spk_int_result_ex),
      .exe_byp_fp_result (exe_spk_fp_result_ex),
      .byp_all_int_wb    (byp_all_int_wb),
      .byp_all_fp_wb     (byp_all_fp_wb),
      .byp_arb_hist_rn2  (byp_arb_hist_rn2),
      .arb_byp_route_rr  (arb_byp_route_rr),
      .byp_dsp_value_rr  (byp_dsp_value_rr),
      .iq_byp_uop_pl     (iq_byp_uop_pl),
      .byp_exe_valid_ex  (spk_exe_valid_ex),
      .byp_exe_uop_ex    (spk_exe_uop_ex),
      .lsu_byp_cancel_ex (lsu_spk_cancel_ex),
      .byp_all_cancel_is (byp_all_cancel_is),
      .byp_exe_kill_ex   (spk_exe_kill_ex),
      .rcv_all_restore_rs(rcv_all_restore_rs)
  );

  // Reorder buffer
  logic [NUM_BRANCH_PORTS-1:0] rob_rcv_bound_rs;

  spk_rob #(
      .CFG(CFG)
  ) u_rob (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rat_all_group_rn2      (rat_all_group_rn2),
      .arb_rat_stall_rn2      (arb_rat_stall_rn2),
      .rob_arb_id_rn2         (rob_arb_id_rn2),
      .rob_rat_free_rn1       (rob_rat_free_rn1),
      .rat_rob_close_rn2      (rat_rob_close_rn2),
      .rob_rat_close_req_rt   (rob_rat_close_req_rt),
      .byp_all_int_wb         (byp_all_int_wb),
      .byp_all_fp_wb          (byp_all_fp_wb),
      .exe_rob_report_ex      (exe_spk_report_ex),
      .rob_all_head_rt        (rob_all_head_rt),
      .rob_iq_drained_rt      (rob_iq_drained_rt),
      .rob_all_scan_rt        (rob_all_scan_rt),
      .rob_all_retire_rt      (rob_all_retire_rt),
      .rob_all_commit_rt      (rob_all_commit_rt),
      .rob_dsp_commit_rt      (rob_dsp_commit_rt),
      .rob_lsu_commit_valid_rt(spk_lsu_commit_valid_rt),
      .rob_lsu_commit_rt      (spk_lsu_commit_rt),
      .lsu_rob_commit_ready_rt(lsu_spk_commit_ready_rt),
      .rcv_rob_lookup_rs      (rcv_rob_lookup_rs),
      .rob_rcv_slot_rs        (rob_rcv_slot_rs),
      .rob_rcv_bound_rs       (rob_rcv_bound_rs),
      .rob_rcv_slot_rob_rs    (rob_rcv_slot_rob_rs),
      .rob_rcv_exc_rt         (rob_rcv_exc_rt),
      .rob_rcv_serial_rt      (rob_rcv_serial_rt),
      .rob_rcv_serial_slot_rt (rob_rcv_serial_slot_rt),
      .rob_rcv_serial_rob_rt  (rob_rcv_serial_rob_rt),
      .rob_rcv_region_busy_rt (rob_rcv_region_busy_rt),
      .rob_rcv_head_ftag_rt   (rob_rcv_head_ftag_rt),
      .rob_rcv_empty_rt       (rob_rcv_empty_rt),
      .rcv_all_precise_rt     (rcv_all_precise_rt),
      .rcv_rob_mark_rs        (rcv_rob_mark_rs),
      .rcv_all_restore_rs     (rcv_all_restore_rs)
  );

  // Recovery
  spk_recover #(
      .CFG(CFG)
  ) u_recover (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .bru_rcv_resolve_ex     (bru_spk_resolve_ex),
      .lsu_rcv_violation_ex   (lsu_spk_violation_ex),
      .irq_rcv_pending        (irq_spk_pending),
      .lsu_rcv_nonrep_rt      (lsu_spk_nonrep_rt),
      .rob_all_head_rt        (rob_all_head_rt),
      .rcv_rob_lookup_rs      (rcv_rob_lookup_rs),
      .rob_rcv_slot_rs        (rob_rcv_slot_rs),
      .rob_rcv_bound_rs       (rob_rcv_bound_rs),
      .rob_rcv_slot_rob_rs    (rob_rcv_slot_rob_rs),
      .rob_rcv_exc_rt         (rob_rcv_exc_rt),
      .rob_rcv_serial_rt      (rob_rcv_serial_rt),
      .rob_rcv_serial_slot_rt (rob_rcv_serial_slot_rt),
      .rob_rcv_serial_rob_rt  (rob_rcv_serial_rob_rt),
      .rob_rcv_region_busy_rt (rob_rcv_region_busy_rt),
      .rob_rcv_head_ftag_rt   (rob_rcv_head_ftag_rt),
      .rob_rcv_empty_rt       (rob_rcv_empty_rt),
      .rob_all_commit_rt      (rob_all_commit_rt),
      .rat_rcv_committed_rt   (rat_rcv_committed_rt),
      .iq_rcv_serial_issued_is(iq_rcv_serial_issued_is),
      .dsp_rcv_lq_tail_rs     (dsp_rcv_lq_tail_rs),
      .dsp_rcv_sq_tail_rs     (dsp_rcv_sq_tail_rs),
      .rcv_all_restore_rs     (rcv_all_restore_rs),
      .rcv_all_precise_rt     (rcv_all_precise_rt),
      .rcv_rob_mark_rs        (rcv_rob_mark_rs),
      .rcv_fe_flush_rs        (spk_fe_flush_rs),
      .rcv_fe_trap_rs         (spk_fe_trap_rs),
      .rcv_lsu_precise_rt     (spk_lsu_precise_rt),
      .rcv_iq_order_rt        (rcv_iq_order_rt)
  );

  // Event counters
  spk_perf u_perf (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rat_dq_take_rn1     (rat_dq_take_rn1),
      .rat_perf_const_rn1  (rat_perf_const_rn1),
      .rat_perf_move_rn1   (rat_perf_move_rn1),
      .rat_perf_move_exec_rn1(rat_perf_move_exec_rn1),
      .rat_perf_stall_rn2  (rat_perf_stall_rn2),
      .arb_perf_conflict_ar(arb_perf_conflict_ar),
      .rob_all_retire_rt   (rob_all_retire_rt),
      .byp_all_int_wb      (byp_all_int_wb),
      .byp_all_fp_wb       (byp_all_fp_wb),
      .live_prf_int_keep_wb(live_prf_int_keep_wb),
      .live_prf_fp_keep_wb (live_prf_fp_keep_wb),
      .rcv_fe_flush_rs     (spk_fe_flush_rs),
      .rcv_all_precise_rt  (rcv_all_precise_rt),
      .lsu_perf_cancel_ex  (lsu_spk_cancel_ex),
      .csr_perf_req        (csr_spk_perf_req),
      .perf_csr_rsp        (spk_csr_perf_rsp)
  );

endmodule
