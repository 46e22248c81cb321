// Register conservation harness

module fv_reg_conserve
  import spk_pkg::*;
#(
    parameter int HEAD_SLOTS = DEC_WIDTH
) (
    input logic clk,
    input logic rst_n,

    input dec_uop_t [DEC_WIDTH-1:0]              any_head_rn1,
    input logic     [DEC_WIDTH-1:0][NUM_SRC-1:0] any_ready_rn1,
    input logic                                  any_stall_rn2,
    input logic     [          2:0]              any_retire_rt,
    input logic                                  any_restore_rs,
    input logic     [          1:0]              any_restore_kind_rs,
    input logic     [          3:0]              any_restore_entry_rs,
    input logic                                  any_precise_rs,
    input logic                                  any_close_rt
);

  localparam cfg_t CFG = CFG_FORMAL;
  localparam int LREGS = CFG.lregs;
  localparam int SLOTS = CFG.ckpt_slots;
  localparam int ROB_ENTRIES = CFG.rob_entries;
  localparam int FILES = 2;

  dec_uop_t     [  DEC_WIDTH-1:0]              head_rn1;
  logic         [    COUNT_W-1:0]              take_rn1;
  rclass_e      [  DEC_WIDTH-1:0]              req_rn1;
  logic         [  DEC_WIDTH-1:0][ PREG_W-1:0] preg_rn1;
  logic         [  DEC_WIDTH-1:0]              avail_rn1;
  logic         [  DEC_WIDTH-1:0]              fl_take_rn1;
  logic         [  DEC_WIDTH-1:0][ CKPT_W-1:0] bound_rn1;
  ptag_t        [  DEC_WIDTH-1:0][NUM_SRC-1:0] src_rn1;
  logic         [        ROB_W:0]              rob_free_rn1;
  ren_uop_t     [  DEC_WIDTH-1:0]              group_rn2;
  logic                                        close_req_rt;
  close_t                                      close_rn2;
  retire_t      [  RET_WIDTH-1:0]              retire_rt;
  ckpt_commit_t                                commit_rt;
  logic         [     CKPT_W-1:0]              committed_rt;
  perf_stall_t                                 stall_reason_rn2;
  restore_t                                    restore_rs;
  logic                                        precise_rt;
  logic         [  MAX_PREGS-1:0]              int_retire_map_rt;
  logic         [  MAX_PREGS-1:0]              fp_retire_map_rt;
  logic         [ROB_ENTRIES-1:0]              rob_live;
  rclass_e      [ROB_ENTRIES-1:0]              rob_class;
  logic         [ROB_ENTRIES-1:0][ PREG_W-1:0] rob_prev;
  logic                                        env_overflow;
  logic                                        env_close_bad;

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

  // Collect the owners of every register, one bit each
  localparam int OWNERS = 1 + LREGS + DEC_WIDTH + ROB_ENTRIES;

  typedef logic [OWNERS-1:0] owners_t;

  function automatic int file_regs(int file);
    return (file == 0) ? int'(CFG.int_pregs) : int'(CFG.fp_pregs);
  endfunction

  function automatic rclass_e file_class(int file);
    return (file == 0) ? RC_INT : RC_FP;
  endfunction

  logic [FILES-1:0][MAX_PREGS-1:0] free_view;
  logic [FILES-1:0]                owned_once;
  logic [FILES-1:0]                names_in_range;
  logic [FILES-1:0]                ckpt_held;

  assign free_view[0] = MAX_PREGS'(u_freelist.u_int.free_q);
  assign free_view[1] = MAX_PREGS'(u_freelist.u_fp.free_q);

  always_comb begin
    for (int f = 0; f < FILES; f++) begin
      owned_once[f] = 1'b1;
      names_in_range[f] = 1'b1;
      for (int p = 0; p < file_regs(f); p++) begin
        owners_t owners;
        owners[0] = free_view[f][p];
        for (int l = 0; l < LREGS; l++) begin
          owners[1+l] = u_rat.rat_spec_q[f][l] == PREG_W'(p);
        end
        for (int s = 0; s < DEC_WIDTH; s++) begin
          owners[1+LREGS+s] = group_rn2[s].valid && group_rn2[s].dst.rclass == file_class(f) &&
              group_rn2[s].dst.idx == PREG_W'(p);
        end
        for (int e = 0; e < ROB_ENTRIES; e++) begin
          owners[1+LREGS+DEC_WIDTH+e] = rob_live[e] && rob_class[e] == file_class(f) &&
              rob_prev[e] == PREG_W'(p);
        end
        if (owners == '0 || (owners & (owners - 1'b1)) != '0) owned_once[f] = 1'b0;
      end
      for (int l = 0; l < LREGS; l++) begin
        if (int'(u_rat.rat_spec_q[f][l]) >= file_regs(f)) names_in_range[f] = 1'b0;
      end
      for (int s = 0; s < DEC_WIDTH; s++) begin
        if (group_rn2[s].valid && group_rn2[s].dst.rclass == file_class(
                f
            ) && (int'(group_rn2[s].dst.idx) >= file_regs(
                f
            ) || int'(group_rn2[s].prev) >= file_regs(
                f
            )))
          names_in_range[f] = 1'b0;
      end
    end
  end

  // No live checkpoint other than the committed one names a free register.
  // Slots that the RN2 group or a pending idle close will write are left out.
  function automatic logic slot_after(logic [CKPT_W-1:0] older, logic [CKPT_W-1:0] younger,
                                      logic [CKPT_W-1:0] slot);
    if (older <= younger) return slot > older && slot <= younger;
    return slot > older || slot <= younger;
  endfunction

  always_comb begin
    for (int f = 0; f < FILES; f++) ckpt_held[f] = 1'b1;
    for (int j = 0; j < SLOTS; j++) begin
      logic checked;
      checked = slot_after(u_rat.rat_committed_q, u_rat.rat_young_q, CKPT_W'(j));
      if (u_rat.rat_close_q.valid && u_rat.rat_close_q.slot == CKPT_W'(j)) checked = 1'b0;
      for (int s = 0; s < DEC_WIDTH; s++) begin
        if (group_rn2[s].valid && group_rn2[s].ckpt_valid && group_rn2[s].ckpt == CKPT_W'(j)) begin
          checked = 1'b0;
        end
      end
      for (int f = 0; f < FILES; f++) begin
        for (int l = 0; l < LREGS; l++) begin
          if (checked && !(f == 0 && l == 0) &&
              free_view[f][u_rat.u_ckpt.ckpt_read_rs[j][f*LREGS+l]]) begin
            ckpt_held[f] = 1'b0;
          end
        end
      end
    end
  end

  // Properties
  a_env_rob_room :
  assert property (@(posedge clk) !(rst_n && reset_done_q) || !env_overflow);

  a_env_close_open :
  assert property (@(posedge clk) !(rst_n && reset_done_q) || !env_close_bad);

  for (genvar f = 0; f < FILES; f++) begin : g_file
    a_owned_once :
    assert property (@(posedge clk) !(rst_n && reset_done_q) || owned_once[f]);

    a_names_in_range :
    assert property (@(posedge clk) !(rst_n && reset_done_q) || names_in_range[f]);

    a_ckpt_not_free :
    assert property (@(posedge clk) !(rst_n && reset_done_q) || ckpt_held[f]);
  end

endmodule
