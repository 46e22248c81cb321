// Free registers

module spk_freelist
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic clk,
    input logic rst_n,

    // Pick and allocation in RN1
    input  rclass_e [DEC_WIDTH-1:0]             rat_fl_req_rn1,
    output logic    [DEC_WIDTH-1:0][PREG_W-1:0] fl_rat_preg_rn1,
    output logic    [DEC_WIDTH-1:0]             fl_rat_avail_rn1,
    input  logic    [DEC_WIDTH-1:0]             rat_fl_take_rn1,
    input  logic    [DEC_WIDTH-1:0][CKPT_W-1:0] rat_fl_bound_rn1,

    // Rename group
    input ren_uop_t [DEC_WIDTH-1:0] rat_all_group_rn2,
    input logic                     arb_rat_stall_rn2,
    input close_t                   rat_fl_close_rn2,

    // Retire and checkpoint commit
    input retire_t      [RET_WIDTH-1:0] rob_all_retire_rt,
    input ckpt_commit_t                 rob_all_commit_rt,
    input logic         [   CKPT_W-1:0] rat_rcv_committed_rt,

    // Pending frees, retirement map and restore
    input logic     [MAX_PREGS-1:0]                   shr_all_int_free_rt,
    input logic     [MAX_PREGS-1:0]                   shr_all_fp_free_rt,
    input logic     [MAX_PREGS-1:0]                   live_fl_int_retire_map_rt,
    input logic     [MAX_PREGS-1:0]                   live_fl_fp_retire_map_rt,
    input logic     [NUM_BANKS-1:0][BANK_NAMES_W-1:0] rat_fl_int_names_rt,
    input logic     [NUM_BANKS-1:0][BANK_NAMES_W-1:0] rat_fl_fp_names_rt,
    input restore_t                                   rcv_all_restore_rs
);

  logic                                                 group_fire_rn2;
  logic [         MAX_SLOTS-1:0]                        ring_idle_rs;
  logic [            CKPT_W-1:0]                        ring_committed_rs;
  logic [MAX_CKPT_PER_GROUP-1:0]                        pick_valid_rn2;
  logic [MAX_CKPT_PER_GROUP-1:0][           CKPT_W-1:0] pick_slot_rn2;
  logic [MAX_CKPT_PER_GROUP-1:0][$clog2(DEC_WIDTH)-1:0] pick_index_rn2;
  logic [         DEC_WIDTH-1:0]                        int_req_rn1;
  logic [         DEC_WIDTH-1:0]                        fp_req_rn1;
  logic [         DEC_WIDTH-1:0][           PREG_W-1:0] int_preg_rn1;
  logic [         DEC_WIDTH-1:0][           PREG_W-1:0] fp_preg_rn1;
  logic [         DEC_WIDTH-1:0]                        int_avail_rn1;
  logic [         DEC_WIDTH-1:0]                        fp_avail_rn1;

  // Fire the group once, in the cycle it leaves RN2
  always_comb begin
    group_fire_rn2 = 1'b0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      group_fire_rn2 = group_fire_rn2 | rat_all_group_rn2[s].valid;
    end
    group_fire_rn2 = group_fire_rn2 && !arb_rat_stall_rn2 && !rcv_all_restore_rs.valid;
  end

  // Split the requests by file
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      int_req_rn1[s] = (rat_fl_req_rn1[s] == RC_INT);
      fp_req_rn1[s]  = (rat_fl_req_rn1[s] == RC_FP);
    end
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

  // Integer file
  spk_freelist_file #(
      .CFG       (CFG),
      .FILE_CLASS(RC_INT),
      .ENTRIES   (CFG.int_pregs)
  ) u_int (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rat_fl_req_rn1       (int_req_rn1),
      .fl_rat_preg_rn1      (int_preg_rn1),
      .fl_rat_avail_rn1     (int_avail_rn1),
      .rat_fl_take_rn1      (rat_fl_take_rn1),
      .rat_fl_bound_rn1     (rat_fl_bound_rn1),
      .group_fire_rn2       (group_fire_rn2),
      .rat_all_group_rn2    (rat_all_group_rn2),
      .pick_valid_rn2       (pick_valid_rn2),
      .pick_slot_rn2        (pick_slot_rn2),
      .pick_index_rn2       (pick_index_rn2),
      .rat_fl_close_rn2     (rat_fl_close_rn2),
      .ring_committed_rs    (ring_committed_rs),
      .rob_all_retire_rt    (rob_all_retire_rt),
      .shr_all_free_rt      (shr_all_int_free_rt),
      .live_fl_retire_map_rt(live_fl_int_retire_map_rt),
      .rob_all_commit_rt    (rob_all_commit_rt),
      .rat_rcv_committed_rt (rat_rcv_committed_rt),
      .rat_fl_names_rt      (rat_fl_int_names_rt),
      .rcv_all_restore_rs   (rcv_all_restore_rs)
  );

  // FP file
  spk_freelist_file #(
      .CFG       (CFG),
      .FILE_CLASS(RC_FP),
      .ENTRIES   (CFG.fp_pregs)
  ) u_fp (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rat_fl_req_rn1       (fp_req_rn1),
      .fl_rat_preg_rn1      (fp_preg_rn1),
      .fl_rat_avail_rn1     (fp_avail_rn1),
      .rat_fl_take_rn1      (rat_fl_take_rn1),
      .rat_fl_bound_rn1     (rat_fl_bound_rn1),
      .group_fire_rn2       (group_fire_rn2),
      .rat_all_group_rn2    (rat_all_group_rn2),
      .pick_valid_rn2       (pick_valid_rn2),
      .pick_slot_rn2        (pick_slot_rn2),
      .pick_index_rn2       (pick_index_rn2),
      .rat_fl_close_rn2     (rat_fl_close_rn2),
      .ring_committed_rs    (ring_committed_rs),
      .rob_all_retire_rt    (rob_all_retire_rt),
      .shr_all_free_rt      (shr_all_fp_free_rt),
      .live_fl_retire_map_rt(live_fl_fp_retire_map_rt),
      .rob_all_commit_rt    (rob_all_commit_rt),
      .rat_rcv_committed_rt (rat_rcv_committed_rt),
      .rat_fl_names_rt      (rat_fl_fp_names_rt),
      .rcv_all_restore_rs   (rcv_all_restore_rs)
  );

  // Merge the offers of both files
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      fl_rat_avail_rn1[s] = int_avail_rn1[s] && fp_avail_rn1[s];
      fl_rat_preg_rn1[s]  = fp_req_rn1[s] ? fp_preg_rn1[s] : int_req_rn1[s] ? int_preg_rn1[s] : '0;
    end
  end

  // The freelist needs the committed slot of the ring only
  logic unused_ok;
  assign unused_ok = ^ring_idle_rs;

endmodule
