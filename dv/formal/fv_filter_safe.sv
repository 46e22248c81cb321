// Write filter safety harness

module fv_filter_safe
  import spk_pkg::*;
#(
    parameter int HEAD_SLOTS = DEC_WIDTH
) (
    input logic clk,
    input logic rst_n,

    input dec_uop_t [    DEC_WIDTH-1:0]              any_head_rn1,
    input logic     [    DEC_WIDTH-1:0][NUM_SRC-1:0] any_ready_rn1,
    input logic                                      any_stall_rn2,
    input logic     [              2:0]              any_retire_rt,
    input logic                                      any_restore_rs,
    input logic     [              1:0]              any_restore_kind_rs,
    input logic     [              3:0]              any_restore_entry_rs,
    input logic                                      any_precise_rs,
    input logic                                      any_close_rt,
    input result_t  [NUM_INT_BUSES-1:0]              any_int_wb,
    input result_t  [ NUM_FP_BUSES-1:0]              any_fp_wb
);

  localparam cfg_t CFG = CFG_FORMAL;
  localparam int LREGS = CFG.lregs;
  localparam int SLOTS = CFG.ckpt_slots;
  localparam int ROB_ENTRIES = CFG.rob_entries;
  localparam int FILES = 2;

  dec_uop_t     [    DEC_WIDTH-1:0]              head_rn1;
  logic         [      COUNT_W-1:0]              take_rn1;
  rclass_e      [    DEC_WIDTH-1:0]              req_rn1;
  logic         [    DEC_WIDTH-1:0][ PREG_W-1:0] preg_rn1;
  logic         [    DEC_WIDTH-1:0]              avail_rn1;
  logic         [    DEC_WIDTH-1:0]              fl_take_rn1;
  logic         [    DEC_WIDTH-1:0][ CKPT_W-1:0] bound_rn1;
  ptag_t        [    DEC_WIDTH-1:0][NUM_SRC-1:0] src_rn1;
  logic         [          ROB_W:0]              rob_free_rn1;
  ren_uop_t     [    DEC_WIDTH-1:0]              group_rn2;
  logic                                          close_req_rt;
  close_t                                        close_rn2;
  retire_t      [    RET_WIDTH-1:0]              retire_rt;
  ckpt_commit_t                                  commit_rt;
  logic         [       CKPT_W-1:0]              committed_rt;
  perf_stall_t                                   stall_reason_rn2;
  restore_t                                      restore_rs;
  logic                                          precise_rt;
  logic         [    MAX_PREGS-1:0]              int_retire_map_rt;
  logic         [    MAX_PREGS-1:0]              fp_retire_map_rt;
  logic         [  ROB_ENTRIES-1:0]              rob_live;
  rclass_e      [  ROB_ENTRIES-1:0]              rob_class;
  logic         [  ROB_ENTRIES-1:0][ PREG_W-1:0] rob_prev;
  logic                                          env_overflow;
  logic                                          env_close_bad;
  result_t      [NUM_INT_BUSES-1:0]              int_wb;
  result_t      [ NUM_FP_BUSES-1:0]              fp_wb;
  logic         [NUM_INT_BUSES-1:0]              int_keep_wb;
  logic         [ NUM_FP_BUSES-1:0]              fp_keep_wb;
  logic         [    MAX_PREGS-1:0]              live_int_retire_map_rt;
  logic         [    MAX_PREGS-1:0]              live_fp_retire_map_rt;

  // Environment
  spk_formal_env #(
      .CFG       (CFG),
      .HEAD_SLOTS(HEAD_SLOTS)
  ) u_env (
      .clk                  (clk),
      .rst_n                (rst_n),
      .any_head_rn1         (any_head_rn1),
      .any_retire_rt        (any_retire_rt),
      .any_restore_rs       (any_restore_rs),
      .any_restore_kind_rs  (any_restore_kind_rs),
      .any_restore_entry_rs (any_restore_entry_rs),
      .any_precise_rs       (any_precise_rs),
      .any_close_rt         (any_close_rt),
      .env_rat_head_rn1     (head_rn1),
      .rat_all_group_rn2    (group_rn2),
      .arb_rat_stall_rn2    (any_stall_rn2),
      .rat_rob_close_rn2    (close_rn2),
      .rob_rat_free_rn1     (rob_free_rn1),
      .rob_rat_close_req_rt (close_req_rt),
      .rob_all_retire_rt    (retire_rt),
      .rob_all_commit_rt    (commit_rt),
      .rcv_all_restore_rs   (restore_rs),
      .rcv_all_precise_rt   (precise_rt),
      .env_int_retire_map_rt(int_retire_map_rt),
      .env_fp_retire_map_rt (fp_retire_map_rt),
      .env_live             (rob_live),
      .env_dst_class        (rob_class),
      .env_prev             (rob_prev),
      .env_overflow         (env_overflow),
      .env_close_bad        (env_close_bad)
  );

  // Units under proof
  spk_rat #(
      .CFG(CFG)
  ) u_rat (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dq_rat_head_rn1     (head_rn1),
      .rat_dq_take_rn1     (take_rn1),
      .rat_fl_req_rn1      (req_rn1),
      .fl_rat_preg_rn1     (preg_rn1),
      .fl_rat_avail_rn1    (avail_rn1),
      .rat_fl_take_rn1     (fl_take_rn1),
      .rat_fl_bound_rn1    (bound_rn1),
      .rat_rdy_src_rn1     (src_rn1),
      .rdy_rat_ready_rn1   (any_ready_rn1),
      .rob_rat_free_rn1    (rob_free_rn1),
      .dsp_rat_lq_free_rn1 ((LQ_W + 1)'(CFG.lq_entries)),
      .dsp_rat_sq_free_rn1 ((SQ_W + 1)'(CFG.sq_entries)),
      .arb_rat_stall_rn2   (any_stall_rn2),
      .rat_all_group_rn2   (group_rn2),
      .rob_rat_close_req_rt(close_req_rt),
      .rat_rob_close_rn2   (close_rn2),
      .rob_all_retire_rt   (retire_rt),
      .rob_all_commit_rt   (commit_rt),
      .rat_rcv_committed_rt(committed_rt),
      .rat_perf_stall_rn2  (stall_reason_rn2),
      .rcv_all_restore_rs  (restore_rs)
  );

  spk_freelist #(
      .CFG(CFG)
  ) u_freelist (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rat_fl_req_rn1           (req_rn1),
      .fl_rat_preg_rn1          (preg_rn1),
      .fl_rat_avail_rn1         (avail_rn1),
      .rat_fl_take_rn1          (fl_take_rn1),
      .rat_fl_bound_rn1         (bound_rn1),
      .rat_all_group_rn2        (group_rn2),
      .arb_rat_stall_rn2        (any_stall_rn2),
      .rat_fl_close_rn2         (close_rn2),
      .rob_all_retire_rt        (retire_rt),
      .rob_all_commit_rt        (commit_rt),
      .rat_rcv_committed_rt     (committed_rt),
      .live_fl_int_retire_map_rt(int_retire_map_rt),
      .live_fl_fp_retire_map_rt (fp_retire_map_rt),
      .rcv_all_restore_rs       (restore_rs)
  );


  spk_live #(
      .CFG(CFG)
  ) u_live (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rat_all_group_rn2        (group_rn2),
      .arb_rat_stall_rn2        (any_stall_rn2),
      .rat_live_close_rn2       (close_rn2),
      .rob_all_retire_rt        (retire_rt),
      .rob_all_commit_rt        (commit_rt),
      .rat_rcv_committed_rt     (committed_rt),
      .rcv_all_restore_rs       (restore_rs),
      .rcv_all_precise_rt       (precise_rt),
      .byp_all_int_wb           (int_wb),
      .byp_all_fp_wb            (fp_wb),
      .live_prf_int_keep_wb     (int_keep_wb),
      .live_prf_fp_keep_wb      (fp_keep_wb),
      .live_fl_int_retire_map_rt(live_int_retire_map_rt),
      .live_fl_fp_retire_map_rt (live_fp_retire_map_rt)
  );

  // Hold reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    assume (rst_n == !first_q);
  end

  // Check from the first cycle after reset
  logic reset_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_done_q <= 1'b0;
    else reset_done_q <= 1'b1;
  end

  // Drop a result for a register that the RN2 group is allocating, because
  // such a register was free until RN1 and no micro-op in flight can write it
  function automatic result_t legal_result(result_t result, rclass_e file);
    result_t legal;
    legal = result;
    legal.dst.rclass = file;
    legal.dst.idx = PREG_W'(result.dst.idx[3:0]);
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (group_rn2[s].valid && group_rn2[s].dst.rclass == file &&
          group_rn2[s].dst.idx == legal.dst.idx) begin
        legal.valid = 1'b0;
      end
    end
    return legal;
  endfunction

  always_comb begin
    for (int i = 0; i < NUM_INT_BUSES; i++) int_wb[i] = legal_result(any_int_wb[i], RC_INT);
    for (int i = 0; i < NUM_FP_BUSES; i++) fp_wb[i] = legal_result(any_fp_wb[i], RC_FP);
  end

  // Names of the maps and checkpoints at the start of the cycle
  //
  // A checkpoint slot counts from the cycle after its group fires. A
  // checkpoint that the RN2 group takes in this cycle is the speculative map
  // after its slot, built here from the map and the group.
  function automatic logic slot_in_ring(logic [CKPT_W-1:0] older, logic [CKPT_W-1:0] younger,
                                        logic [CKPT_W-1:0] slot);
    if (older <= younger) return slot >= older && slot <= younger;
    return slot >= older || slot <= younger;
  endfunction

  logic [1:0][MAX_PREGS-1:0] named;
  logic                      fire;

  assign fire = group_rn2[0].valid && !any_stall_rn2 && !restore_rs.valid;

  always_comb begin
    logic [1:0][LREGS-1:0][PREG_W-1:0] maps;
    named = '0;

    // Speculative and retirement maps
    for (int f = 0; f < 2; f++) begin
      for (int l = 0; l < LREGS; l++) begin
        if (!(f == 0 && l == 0)) begin
          named[f][u_rat.rat_spec_q[f][l]]   = 1'b1;
          named[f][u_rat.rat_retire_q[f][l]] = 1'b1;
        end
      end
    end

    // Checkpoints already taken
    for (int j = 0; j < SLOTS; j++) begin
      logic taken;
      taken = slot_in_ring(u_rat.rat_committed_q, u_rat.rat_young_q, CKPT_W'(j));
      if (u_rat.rat_close_q.valid && u_rat.rat_close_q.slot == CKPT_W'(j)) taken = 1'b0;
      for (int s = 0; s < DEC_WIDTH; s++) begin
        if (group_rn2[s].valid && group_rn2[s].ckpt_valid && group_rn2[s].ckpt == CKPT_W'(j)) begin
          taken = 1'b0;
        end
      end
      for (int f = 0; f < 2; f++) begin
        for (int l = 0; l < LREGS; l++) begin
          if (taken && !(f == 0 && l == 0))
            named[f][u_rat.u_ckpt.ckpt_read_rs[j][f*LREGS+l]] = 1'b1;
        end
      end
    end

    // Checkpoints taken by the group in this cycle
    maps = u_rat.rat_spec_q;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (group_rn2[s].valid && group_rn2[s].dst.rclass == RC_INT) begin
        maps[0][group_rn2[s].dst_lreg[2:0]] = group_rn2[s].dst.idx;
      end
      if (group_rn2[s].valid && group_rn2[s].dst.rclass == RC_FP) begin
        maps[1][group_rn2[s].dst_lreg[2:0]] = group_rn2[s].dst.idx;
      end
      if (fire && group_rn2[s].valid && group_rn2[s].ckpt_valid) begin
        for (int f = 0; f < 2; f++) begin
          for (int l = 0; l < LREGS; l++) begin
            if (!(f == 0 && l == 0)) named[f][maps[f][l]] = 1'b1;
          end
        end
      end
    end
  end

  // A write to a named register is kept
  logic [NUM_INT_BUSES-1:0] int_safe;
  logic [ NUM_FP_BUSES-1:0] fp_safe;

  always_comb begin
    for (int i = 0; i < NUM_INT_BUSES; i++) begin
      int_safe[i] = !int_wb[i].valid || !named[0][int_wb[i].dst.idx] || int_keep_wb[i];
    end
    for (int i = 0; i < NUM_FP_BUSES; i++) begin
      fp_safe[i] = !fp_wb[i].valid || !named[1][fp_wb[i].dst.idx] || fp_keep_wb[i];
    end
  end

  // Properties
  a_env_rob_room :
  assert property (@(posedge clk) !(rst_n && reset_done_q) || !env_overflow);

  a_env_close_open :
  assert property (@(posedge clk) !(rst_n && reset_done_q) || !env_close_bad);

  a_int_kept :
  assert property (@(posedge clk) !(rst_n && reset_done_q) || &int_safe);

  a_fp_kept :
  assert property (@(posedge clk) !(rst_n && reset_done_q) || &fp_safe);

endmodule
