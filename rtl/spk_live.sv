// Reference masks and write filter

module spk_live
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic clk,
    input logic rst_n,

    // Rename group
    input ren_uop_t [DEC_WIDTH-1:0] rat_all_group_rn2,
    input logic                     arb_rat_stall_rn2,
    input close_t                   rat_live_close_rn2,

    // Retire and checkpoint commit
    input retire_t      [RET_WIDTH-1:0] rob_all_retire_rt,
    input ckpt_commit_t                 rob_all_commit_rt,
    input logic         [   CKPT_W-1:0] rat_rcv_committed_rt,

    // Restore and precise mode
    input restore_t rcv_all_restore_rs,
    input logic     rcv_all_precise_rt,

    // Pending frees of the share counts
    input logic [MAX_PREGS-1:0] shr_all_int_free_rt,
    input logic [MAX_PREGS-1:0] shr_all_fp_free_rt,

    // Write filter
    input  result_t [NUM_INT_BUSES-1:0] byp_all_int_wb,
    input  result_t [ NUM_FP_BUSES-1:0] byp_all_fp_wb,
    output logic    [NUM_INT_BUSES-1:0] live_prf_int_keep_wb,
    output logic    [ NUM_FP_BUSES-1:0] live_prf_fp_keep_wb,

    // Retirement map
    output logic [MAX_PREGS-1:0] live_fl_int_retire_map_rt,
    output logic [MAX_PREGS-1:0] live_fl_fp_retire_map_rt
);

  logic                                                 group_fire_rn2;
  logic [         MAX_SLOTS-1:0]                        ring_idle_rs;
  logic [            CKPT_W-1:0]                        ring_committed_rs;
  logic [MAX_CKPT_PER_GROUP-1:0]                        pick_valid_rn2;
  logic [MAX_CKPT_PER_GROUP-1:0][           CKPT_W-1:0] pick_slot_rn2;
  logic [MAX_CKPT_PER_GROUP-1:0][$clog2(DEC_WIDTH)-1:0] pick_index_rn2;

  // Fire the group once, in the cycle it leaves RN2
  always_comb begin
    group_fire_rn2 = 1'b0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      group_fire_rn2 = group_fire_rn2 | rat_all_group_rn2[s].valid;
    end
    group_fire_rn2 = group_fire_rn2 && !arb_rat_stall_rn2 && !rcv_all_restore_rs.valid;
  end

  // Track the slots in use
  spk_live_ring #(
      .CFG(CFG)
  ) u_ring (
      .clk                 (clk),
      .rst_n               (rst_n),
      .group_fire_rn2      (group_fire_rn2),
      .rat_all_group_rn2   (rat_all_group_rn2),
      .rob_all_commit_rt   (rob_all_commit_rt),
      .rat_rcv_committed_rt(rat_rcv_committed_rt),
      .rcv_all_restore_rs  (rcv_all_restore_rs),
      .ring_idle_rs        (ring_idle_rs),
      .ring_committed_rs   (ring_committed_rs)
  );

  // Find the checkpoints of the group
  spk_ckpt_pick u_pick (
      .rat_all_group_rn2(rat_all_group_rn2),
      .pick_valid_rn2   (pick_valid_rn2),
      .pick_slot_rn2    (pick_slot_rn2),
      .pick_index_rn2   (pick_index_rn2)
  );

  // Integer masks
  spk_live_file #(
      .CFG       (CFG),
      .FILE_CLASS(RC_INT),
      .ENTRIES   (CFG.int_pregs),
      .WRITERS   (NUM_INT_BUSES)
  ) u_int (
      .clk                  (clk),
      .rst_n                (rst_n),
      .group_fire_rn2       (group_fire_rn2),
      .rat_all_group_rn2    (rat_all_group_rn2),
      .rob_all_retire_rt    (rob_all_retire_rt),
      .rcv_all_restore_rs   (rcv_all_restore_rs),
      .pick_valid_rn2       (pick_valid_rn2),
      .pick_slot_rn2        (pick_slot_rn2),
      .pick_index_rn2       (pick_index_rn2),
      .rat_live_close_rn2   (rat_live_close_rn2),
      .ring_idle_rs         (ring_idle_rs),
      .ring_committed_rs    (ring_committed_rs),
      .rcv_all_precise_rt   (rcv_all_precise_rt),
      .shr_all_free_rt      (shr_all_int_free_rt),
      .byp_all_result_wb    (byp_all_int_wb),
      .live_prf_keep_wb     (live_prf_int_keep_wb),
      .live_fl_retire_map_rt(live_fl_int_retire_map_rt)
  );

  // FP masks
  spk_live_file #(
      .CFG       (CFG),
      .FILE_CLASS(RC_FP),
      .ENTRIES   (CFG.fp_pregs),
      .WRITERS   (NUM_FP_BUSES)
  ) u_fp (
      .clk                  (clk),
      .rst_n                (rst_n),
      .group_fire_rn2       (group_fire_rn2),
      .rat_all_group_rn2    (rat_all_group_rn2),
      .rob_all_retire_rt    (rob_all_retire_rt),
      .rcv_all_restore_rs   (rcv_all_restore_rs),
      .pick_valid_rn2       (pick_valid_rn2),
      .pick_slot_rn2        (pick_slot_rn2),
      .pick_index_rn2       (pick_index_rn2),
      .rat_live_close_rn2   (rat_live_close_rn2),
      .ring_idle_rs         (ring_idle_rs),
      .ring_committed_rs    (ring_committed_rs),
      .rcv_all_precise_rt   (rcv_all_precise_rt),
      .shr_all_free_rt      (shr_all_fp_free_rt),
      .byp_all_result_wb    (byp_all_fp_wb),
      .live_prf_keep_wb     (live_prf_fp_keep_wb),
      .live_fl_retire_map_rt(live_fl_fp_retire_map_rt)
  );

endmodule
