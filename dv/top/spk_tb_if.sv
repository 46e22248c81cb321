// Top-level testbench interface

interface spk_tb_if (
    input logic clk
);
  import spk_pkg::*;

  localparam int WRITE_PROBES = NUM_QUEUES * MAX_IQ_WRITES;
  localparam int IQ_ENTRIES = int'(CFG_SERVER.iq_pair_entries);

  logic                                          rst_n;

  // Decode
  logic                                          dec_spk_valid_dq;
  dec_group_t                                    dec_spk_group_dq;
  logic                                          spk_dec_ready_dq;

  // Issue
  logic       [       NUM_PORTS-1:0]             spk_exe_valid_ex;
  iss_uop_t   [       NUM_PORTS-1:0]             spk_exe_uop_ex;
  logic       [       NUM_PORTS-1:0]             exe_spk_ready_is;
  logic       [       NUM_PORTS-1:0]             exe_spk_div_ready_is;

  // Results and bank room
  result_t    [   NUM_INT_BUSES-1:0]             exe_spk_int_result_ex;
  result_t    [    NUM_FP_BUSES-1:0]             exe_spk_fp_result_ex;
  logic       [       NUM_BANKS-1:0][ROOM_W-1:0] spk_exe_int_room_wb;
  logic       [       NUM_BANKS-1:0][ROOM_W-1:0] spk_exe_fp_room_wb;

  // Events
  resolve_t   [NUM_BRANCH_PORTS-1:0]             bru_spk_resolve_ex;
  violation_t                                    lsu_spk_violation_ex;
  report_t    [     NUM_REPORTS-1:0]             exe_spk_report_ex;
  credit_t                                       lsu_spk_credit_rt;

  // Commit and redirect
  logic                                          spk_lsu_commit_valid_rt;
  commit_t                                       spk_lsu_commit_rt;
  logic                                          lsu_spk_commit_ready_rt;
  flush_t                                        spk_fe_flush_rs;
  trap_t                                         spk_fe_trap_rs;
  logic                                          spk_lsu_precise_rt;
  logic                                          irq_spk_pending;
  logic                                          lsu_spk_nonrep_rt;

  // Load-miss cancel, issue kill and counter registers
  cancel_t    [  NUM_LOAD_PORTS-1:0]             lsu_spk_cancel_ex;
  logic       [       NUM_PORTS-1:0]             spk_exe_kill_ex;
  perf_req_t                                     csr_spk_perf_req;
  perf_rsp_t                                     spk_csr_perf_rsp;

  // Probe points inside spk_top, read only
  logic                                          probe_conflict_ar;
  result_t    [   NUM_INT_BUSES-1:0]             probe_int_wb;
  result_t    [    NUM_FP_BUSES-1:0]             probe_fp_wb;
  logic       [   NUM_INT_BUSES-1:0]             probe_int_keep_wb;
  logic       [    NUM_FP_BUSES-1:0]             probe_fp_keep_wb;
  ren_uop_t   [       DEC_WIDTH-1:0]             probe_group_rn2;
  logic                                          probe_stall_rn2;
  close_t                                        probe_close_rn2;
  retire_t    [       RET_WIDTH-1:0]             probe_retire_rt;
  logic                                          probe_precise_rt;
  logic       [       DEC_WIDTH-1:0][FTAG_W-1:0] probe_head_ftag_rn1;
  logic       [       DEC_WIDTH-1:0]             probe_group_valid_rr;
  logic       [       DEC_WIDTH-1:0][FTAG_W-1:0] probe_group_ftag_rr;
  logic       [    WRITE_PROBES-1:0]             probe_write_valid_ds;
  logic       [    WRITE_PROBES-1:0][FTAG_W-1:0] probe_write_ftag_ds;

  // RN1 prefix terms, for the account of lost rename slots
  logic       [       DEC_WIDTH-1:0]             probe_head_valid_rn1;
  logic       [         COUNT_W-1:0]             probe_take_rn1;
  logic                                          probe_open_rn1;
  logic       [       DEC_WIDTH-1:0]             probe_fl_avail_rn1;
  logic       [             ROB_W:0]             probe_rob_free_rn1;
  logic       [              LQ_W:0]             probe_lq_free_rn1;
  logic       [              SQ_W:0]             probe_sq_free_rn1;
  logic       [       DEC_WIDTH-1:0]             probe_load_rn1;
  logic       [       DEC_WIDTH-1:0]             probe_store_rn1;
  logic       [       DEC_WIDTH-1:0]             probe_ckpt_need_rn1;
  logic       [                 2:0]             probe_ckpt_limit_rn1;
  logic                                          probe_close_req_rt;
  logic       [       DEC_WIDTH-1:0]             probe_const_rn1;

  // Stage, restore and checkpoint probes of the corner-case tests
  dec_uop_t   [       DEC_WIDTH-1:0]             probe_head_rn1;
  logic       [       DEC_WIDTH-1:0]             probe_adv_ar;
  ren_uop_t   [       DEC_WIDTH-1:0]             probe_group_rr;
  restore_t                                      probe_restore_rs;
  logic       [          CKPT_W-1:0]             probe_committed_rt;
  violation_t                                    probe_mark_rs;

  // Bank reads and the RN1 decision, for the filter invariant and the counters
  bank_read_t [       NUM_BANKS-1:0][BANK_READ_PORTS-1:0] probe_int_read_rr;
  bank_read_t [       NUM_BANKS-1:0][BANK_READ_PORTS-1:0] probe_fp_read_rr;
  logic       [       DEC_WIDTH-1:0]             probe_preg_avail_rn1;
  perf_stall_t                                   probe_stall_reason_rn2;

  // Select of every issue queue, for the split of the issue delay
  logic       [       NUM_PORTS-1:0]             probe_select_is;

  // Checkpoint slot state, for the slot account of +RATE_DETAIL
  logic       [          CKPT_W-1:0]             probe_slot_free_rn1;
  ren_uop_t   [       DEC_WIDTH-1:0]             probe_group_next_rn1;
  logic       [       DEC_WIDTH-1:0]             probe_ckpt_forced_rn1;
  logic                                          probe_close_rn1;
  ckpt_commit_t                                  probe_commit_rt;

  // Select requests of each port with and without the room check, for the withheld share.
  // The store queue is smaller, and its upper bits read zero.
  logic       [       NUM_PORTS-1:0][IQ_ENTRIES-1:0] probe_iq_candidate_is;
  logic       [       NUM_PORTS-1:0][IQ_ENTRIES-1:0] probe_iq_request_is;

endinterface
