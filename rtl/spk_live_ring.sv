// Checkpoint ring occupancy

module spk_live_ring
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic clk,
    input logic rst_n,

    input logic                         group_fire_rn2,
    input ren_uop_t     [DEC_WIDTH-1:0] rat_all_group_rn2,
    input ckpt_commit_t                 rob_all_commit_rt,
    input logic         [   CKPT_W-1:0] rat_rcv_committed_rt,
    // Restore kind and flush id are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input restore_t                     rcv_all_restore_rs,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [MAX_SLOTS-1:0] ring_idle_rs,
    output logic [   CKPT_W-1:0] ring_committed_rs
);

  localparam int SLOTS = CFG.ckpt_slots;
  localparam logic [CKPT_W-1:0] LAST_SLOT = CKPT_W'(SLOTS - 1);

  logic [CKPT_W-1:0] tail_q;
  logic [CKPT_W-1:0] tail_d;
  logic              tail_en;
  logic [CKPT_W-1:0] group_last_slot;
  logic              commit_any;
  logic [CKPT_W-1:0] commit_last_slot;

  function automatic logic [CKPT_W-1:0] slot_after(input logic [CKPT_W-1:0] slot);
    return (slot == LAST_SLOT) ? '0 : slot + 1'b1;
  endfunction

  // A ring with head equal to tail is full, because the committed slot is always held
  function automatic logic in_ring(input logic [CKPT_W-1:0] head, input logic [CKPT_W-1:0] tail,
                                   input logic [CKPT_W-1:0] slot);
    if (head < tail) return (slot >= head) && (slot < tail);
    return (slot >= head) || (slot < tail);
  endfunction

  // Find the youngest slot the group names
  always_comb begin
    group_last_slot = rat_all_group_rn2[0].bound;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (rat_all_group_rn2[s].valid) begin
        group_last_slot = rat_all_group_rn2[s].ckpt_valid ? rat_all_group_rn2[s].ckpt :
            rat_all_group_rn2[s].bound;
      end
    end
  end

  // Select the committed slot of the next cycle
  assign commit_any = |rob_all_commit_rt.valid;
  assign commit_last_slot = rob_all_commit_rt.valid[1] ? rob_all_commit_rt.slot[1] :
      rob_all_commit_rt.slot[0];
  assign ring_committed_rs = commit_any ? commit_last_slot : rat_rcv_committed_rt;

  // Move the tail. A checkpoint taken while rename is idle is not seen here, so the
  // tail also follows the slots that later groups are bound to and the slots that commit.
  always_comb begin
    tail_d  = tail_q;
    tail_en = 1'b0;
    if (rcv_all_restore_rs.valid) begin
      tail_en = 1'b1;
      tail_d = rcv_all_restore_rs.retire_map ? slot_after(ring_committed_rs) :
          slot_after(rcv_all_restore_rs.slot);
    end else if (group_fire_rn2) begin
      tail_en = 1'b1;
      tail_d  = slot_after(group_last_slot);
    end else if (commit_any && !in_ring(rat_rcv_committed_rt, tail_q, commit_last_slot)) begin
      tail_en = 1'b1;
      tail_d  = slot_after(commit_last_slot);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= CKPT_W'(1);
    end else if (tail_en) begin
      tail_q <= tail_d;
    end
  end

  // Mark the slots that hold no checkpoint after this cycle
  always_comb begin
    ring_idle_rs = '0;
    for (int j = 0; j < SLOTS; j++) begin
      ring_idle_rs[j] = !in_ring(ring_committed_rs, tail_d, CKPT_W'(j));
    end
  end

endmodule
