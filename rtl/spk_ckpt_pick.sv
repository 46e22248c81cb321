// Checkpoints of a rename group

module spk_ckpt_pick
  import spk_pkg::*;
(
    input  ren_uop_t [         DEC_WIDTH-1:0]                        rat_all_group_rn2,
    output logic     [MAX_CKPT_PER_GROUP-1:0]                        pick_valid_rn2,
    output logic     [MAX_CKPT_PER_GROUP-1:0][           CKPT_W-1:0] pick_slot_rn2,
    output logic     [MAX_CKPT_PER_GROUP-1:0][$clog2(DEC_WIDTH)-1:0] pick_index_rn2
);

  // List the checkpoints in slot order
  always_comb begin
    pick_valid_rn2 = '0;
    pick_slot_rn2  = '0;
    pick_index_rn2 = '0;
    for (int s = DEC_WIDTH - 1; s >= 0; s--) begin
      if (rat_all_group_rn2[s].valid && rat_all_group_rn2[s].ckpt_valid) begin
        for (int k = MAX_CKPT_PER_GROUP - 1; k > 0; k--) begin
          pick_valid_rn2[k] = pick_valid_rn2[k-1];
          pick_slot_rn2[k]  = pick_slot_rn2[k-1];
          pick_index_rn2[k] = pick_index_rn2[k-1];
        end
        pick_valid_rn2[0] = 1'b1;
        pick_slot_rn2[0]  = rat_all_group_rn2[s].ckpt;
        pick_index_rn2[0] = $clog2(DEC_WIDTH)'(s);
      end
    end
  end

endmodule
