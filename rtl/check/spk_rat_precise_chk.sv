// Rename precise-mode checker

module spk_rat_precise_chk
  import spk_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input ren_uop_t [DEC_WIDTH-1:0]       rat_all_group_rn2,
    input logic                           rcv_all_precise_rt
);

  logic committed_branch;

  always_comb begin
    committed_branch = 1'b0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      committed_branch |= rat_all_group_rn2[s].valid &&
          rat_all_group_rn2[s].uclass inside {UC_BRANCH, UC_JALR} &&
          !rat_all_group_rn2[s].ckpt_valid && rat_all_group_rn2[s].bound_pt.committed;
    end
  end

  // No branch is bound to the committed checkpoint in precise mode
  a_precise_branch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rcv_all_precise_rt |-> !committed_branch);

endmodule

bind spk_top spk_rat_precise_chk u_rat_precise_chk (.*);
