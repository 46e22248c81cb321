// Freelist ownership harness

module fv_fl_conserve
  import spk_pkg::*;
#(
    parameter bit FP_FILE = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic [DEC_WIDTH-1:0]             any_req_rn1,
    input logic [DEC_WIDTH-1:0]             any_take_rn1,
    input logic [DEC_WIDTH-1:0][CKPT_W-1:0] any_bound_rn1,

    input logic                                                   any_fire_rn2,
    input logic   [         DEC_WIDTH-1:0]                        any_map_rn2,
    input logic   [         DEC_WIDTH-1:0][           PREG_W-1:0] any_dst_rn2,
    input logic   [         DEC_WIDTH-1:0][           PREG_W-1:0] any_prev_rn2,
    input logic   [MAX_CKPT_PER_GROUP-1:0]                        any_pick_valid_rn2,
    input logic   [MAX_CKPT_PER_GROUP-1:0][           CKPT_W-1:0] any_pick_slot_rn2,
    input logic   [MAX_CKPT_PER_GROUP-1:0][$clog2(DEC_WIDTH)-1:0] any_pick_index_rn2,
    input close_t                                                 any_close_rn2,
    input logic   [            CKPT_W-1:0]                        any_ring_committed_rs,

    input logic [          1:0]             any_commit_valid_rt,
    input logic [   CKPT_W-1:0]             any_commit_slot_rt,
    input logic [   CKPT_W-1:0]             any_committed_rt,
    input logic [MAX_PREGS-1:0]             any_retire_map_rt,
    input logic [MAX_PREGS-1:0]             any_free_rt,
    input logic [NUM_BANKS-1:0][BANK_NAMES_W-1:0] any_names_rt,
    input logic                             any_restore_rs,
    input logic                             any_restore_map_rs,
    input logic [   CKPT_W-1:0]             any_restore_slot_rs
);

  localparam cfg_t CFG = CFG_FORMAL;
  localparam rclass_e FILE_CLASS = FP_FILE ? RC_FP : RC_INT;
  localparam int SLOTS = CFG.ckpt_slots;
  localparam int ENTRIES = (FILE_CLASS == RC_INT) ? CFG.int_pregs : CFG.fp_pregs;
  localparam int ROWS = ENTRIES / NUM_BANKS;
  localparam int REG_W = $clog2(ENTRIES);

  // Keep a slot number inside the ring
  function automatic logic [CKPT_W-1:0] slot_of(logic [CKPT_W-1:0] any);
    return (int'(any) < SLOTS) ? any : CKPT_W'(int'(any) % SLOTS);
  endfunction

  // Name a register, or one of the file's constants when the bit above the
  // register number is set
  function automatic logic [PREG_W-1:0] name_of(logic [PREG_W-1:0] any);
    logic [CONST_IDX_W-1:0] idx;
    idx = const_idx_valid(FILE_CLASS, any[CONST_IDX_W-1:0]) ? any[CONST_IDX_W-1:0] : '0;
    return any[REG_W] ? const_preg(CFG, FILE_CLASS, idx) : PREG_W'(any[REG_W-1:0]);
  endfunction

  function automatic logic in_span(input logic [CKPT_W-1:0] head, input logic [CKPT_W-1:0] tail,
                                   input logic [CKPT_W-1:0] slot);
    if (head <= tail) return (slot >= head) && (slot < tail);
    return (slot >= head) || (slot < tail);
  endfunction

  // Build legal inputs from the free choices
  logic         [         DEC_WIDTH-1:0][PREG_W-1:0] preg_rn1;
  logic         [         DEC_WIDTH-1:0]             avail_rn1;
  logic         [         DEC_WIDTH-1:0][CKPT_W-1:0] bound_rn1;
  ren_uop_t     [         DEC_WIDTH-1:0]             group_rn2;
  logic         [MAX_CKPT_PER_GROUP-1:0][CKPT_W-1:0] pick_slot_rn2;
  close_t                                            close_rn2;
  ckpt_commit_t                                      commit_rt;
  logic         [            CKPT_W-1:0]             committed_rt;
  restore_t                                          restore_rs;
  logic         [         MAX_PREGS-1:0]             free_rt;

  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      bound_rn1[s] = slot_of(any_bound_rn1[s]);
      group_rn2[s] = '0;
      group_rn2[s].valid = any_map_rn2[s];
      group_rn2[s].dst.rclass = FILE_CLASS;
      group_rn2[s].dst.idx = name_of(any_dst_rn2[s]);
      group_rn2[s].elim = preg_is_const(CFG, FILE_CLASS, group_rn2[s].dst.idx);
      group_rn2[s].prev = name_of(any_prev_rn2[s]);
    end
    for (int k = 0; k < MAX_CKPT_PER_GROUP; k++) begin
      pick_slot_rn2[k] = slot_of(any_pick_slot_rn2[k]);
    end
    close_rn2 = any_close_rn2;
    close_rn2.slot = slot_of(any_close_rn2.slot);
    commit_rt.valid = any_commit_valid_rt;
    commit_rt.slot[0] = slot_of(any_commit_slot_rt);
    commit_rt.slot[1] = '0;
    committed_rt = slot_of(any_committed_rt);
    restore_rs = '0;
    restore_rs.valid = any_restore_rs;
    restore_rs.retire_map = any_restore_map_rs;
    restore_rs.slot = slot_of(any_restore_slot_rs);

    // Free only registers of the file, and never integer register 0, which
    // the share unit keeps for x0
    free_rt = any_free_rt & MAX_PREGS'((1 << ENTRIES) - 1);
    if (FILE_CLASS == RC_INT) free_rt[0] = 1'b0;
  end

  // Unit under proof
  spk_freelist_file #(
      .CFG       (CFG),
      .FILE_CLASS(FILE_CLASS),
      .ENTRIES   (ENTRIES)
  ) u_file (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rat_fl_req_rn1       (any_req_rn1),
      .fl_rat_preg_rn1      (preg_rn1),
      .fl_rat_avail_rn1     (avail_rn1),
      .rat_fl_take_rn1      (any_take_rn1),
      .rat_fl_bound_rn1     (bound_rn1),
      .group_fire_rn2       (any_fire_rn2),
      .rat_all_group_rn2    (group_rn2),
      .pick_valid_rn2       (any_pick_valid_rn2),
      .pick_slot_rn2        (pick_slot_rn2),
      .pick_index_rn2       (any_pick_index_rn2),
      .rat_fl_close_rn2     (close_rn2),
      .ring_committed_rs    (slot_of(any_ring_committed_rs)),
      .rob_all_retire_rt    ('0),
      .rob_all_commit_rt    (commit_rt),
      .rat_rcv_committed_rt (committed_rt),
      .live_fl_retire_map_rt(any_retire_map_rt),
      .rat_fl_names_rt      (any_names_rt),
      .shr_all_free_rt      (free_rt),
      .rcv_all_restore_rs   (restore_rs)
  );

  // Hold reset in the first cycle only
  spk_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Registers held outside the freelist. A young register was allocated after
  // the committed checkpoint and is returned by a restore of an older slot.
  logic [  ENTRIES-1:0]             held_q;
  logic [  ENTRIES-1:0]             young_q;
  logic [  ENTRIES-1:0][CKPT_W-1:0] tag_q;
  logic [  ENTRIES-1:0]             held_d;
  logic [  ENTRIES-1:0]             young_d;
  logic [  ENTRIES-1:0][CKPT_W-1:0] tag_d;
  logic [DEC_WIDTH-1:0]             offer_rn1;
  logic [DEC_WIDTH-1:0]             grant_rn1;

  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      offer_rn1[s] = any_req_rn1[s] && avail_rn1[s];
      grant_rn1[s] = offer_rn1[s] && any_take_rn1[s] && !restore_rs.valid;
    end
  end

  always_comb begin
    for (int p = 0; p < ENTRIES; p++) begin
      logic freed;
      logic returned;
      logic dropped;

      // Retire reaches the freelist only as the frees that the share unit
      // decided a cycle earlier
      freed = free_rt[p];

      // Return young registers of the slots a restore drops
      returned = restore_rs.valid && !restore_rs.retire_map && young_q[p] &&
          !in_span(committed_rt, restore_rs.slot, tag_q[p]);
      dropped = young_q[p] && (((|commit_rt.valid) && tag_q[p] == committed_rt) ||
                               ((&commit_rt.valid) && tag_q[p] == commit_rt.slot[0]));

      if (restore_rs.valid && restore_rs.retire_map) begin
        held_d[p]  = any_retire_map_rt[p] && !freed;
        young_d[p] = 1'b0;
      end else begin
        held_d[p]  = held_q[p] && !freed && !returned;
        young_d[p] = young_q[p] && !freed && !returned && !dropped;
      end
      if (FILE_CLASS == RC_INT && p == 0) held_d[p] = 1'b1;
      tag_d[p] = tag_q[p];

      // Hand granted picks to their slots
      for (int s = 0; s < DEC_WIDTH; s++) begin
        if (grant_rn1[s] && preg_rn1[s] == PREG_W'(p)) begin
          held_d[p]  = 1'b1;
          young_d[p] = 1'b1;
          tag_d[p]   = bound_rn1[s];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < ENTRIES; p++) held_q[p] <= (p < int'(CFG.lregs));
      young_q <= '0;
      tag_q   <= '0;
    end else begin
      held_q  <= held_d;
      young_q <= young_d;
      tag_q   <= tag_d;
    end
  end

  // Collect the checks
  logic free_exact;
  logic offer_free;
  logic offer_distinct;
  logic alloc_young;
  logic young_tag;
  logic pick_lowest;
  logic order_perm;

  always_comb begin
    free_exact = 1'b1;
    young_tag  = 1'b1;
    for (int p = 0; p < ENTRIES; p++) begin
      if (u_file.free_q[p] == held_q[p]) free_exact = 1'b0;
      if (young_q[p] && (!held_q[p] || int'(tag_q[p]) >= SLOTS)) young_tag = 1'b0;
    end
    if (FILE_CLASS == RC_INT && !held_q[0]) free_exact = 1'b0;
    if (FILE_CLASS == RC_INT && young_q[0]) young_tag = 1'b0;
  end

  always_comb begin
    offer_free = 1'b1;
    offer_distinct = 1'b1;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (offer_rn1[s]) begin
        if (int'(preg_rn1[s]) >= ENTRIES) offer_free = 1'b0;
        else if (held_q[preg_rn1[s][REG_W-1:0]]) offer_free = 1'b0;
        for (int t = s + 1; t < DEC_WIDTH; t++) begin
          if (offer_rn1[t] && preg_rn1[t] == preg_rn1[s]) offer_distinct = 1'b0;
        end
      end
    end
  end

  // Lemmas that make the invariant inductive
  always_comb begin
    alloc_young = 1'b1;
    for (int j = 0; j < SLOTS; j++) begin
      for (int p = 0; p < ENTRIES; p++) begin
        if (u_file.alloc_q[j][p] != (young_q[p] && tag_q[p] == CKPT_W'(j))) alloc_young = 1'b0;
      end
    end
  end

  always_comb begin
    pick_lowest = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [ROW_W:0] lowest;
      lowest = '0;
      for (int r = ROWS - 1; r >= 0; r--) begin
        if (u_file.free_q[r*NUM_BANKS+b]) lowest = {1'b1, ROW_W'(r)};
      end
      if ({u_file.pick_valid_q[b], u_file.pick_row_q[b]} != lowest) pick_lowest = 1'b0;
    end
  end

  always_comb begin
    logic [NUM_BANKS-1:0] seen;
    seen = '0;
    for (int r = 0; r < NUM_BANKS; r++) seen[u_file.order_q[r]] = 1'b1;
    order_perm = &seen;
  end

  // Properties
  a_free_exact :
  assert property (@(posedge clk) !rst_n || free_exact);

  a_offer_free :
  assert property (@(posedge clk) !rst_n || offer_free);

  a_offer_distinct :
  assert property (@(posedge clk) !rst_n || offer_distinct);

  a_alloc_young :
  assert property (@(posedge clk) !rst_n || alloc_young);

  a_young_tag :
  assert property (@(posedge clk) !rst_n || young_tag);

  a_pick_lowest :
  assert property (@(posedge clk) !rst_n || pick_lowest);

  a_order_perm :
  assert property (@(posedge clk) !rst_n || order_perm);

  // Vectors that take their first register in this cycle, and vectors holding registers
  logic [SLOTS-1:0] opened_rn1;
  logic [SLOTS-1:0] holding;
  logic [SLOTS-1:0] picked_rn2;
  logic [      2:0] opened_count;
  logic             three_fired_rn2;

  always_comb begin
    opened_rn1 = '0;
    holding = '0;
    opened_count = '0;
    for (int j = 0; j < SLOTS; j++) begin
      holding[j] = |u_file.alloc_q[j];
      for (int s = 0; s < DEC_WIDTH; s++) begin
        if (grant_rn1[s] && bound_rn1[s] == CKPT_W'(j) && !holding[j]) opened_rn1[j] = 1'b1;
      end
      opened_count = opened_count + 3'(opened_rn1[j]);
    end
  end

  // Fire the group that takes the three slots in the next cycle
  logic [SLOTS-1:0] open_q;
  logic             fired_q;
  logic             restored_q;

  always_comb begin
    picked_rn2 = '0;
    for (int k = 0; k < MAX_CKPT_PER_GROUP; k++) begin
      if (any_pick_valid_rn2[k]) picked_rn2[pick_slot_rn2[k]] = 1'b1;
    end
    three_fired_rn2 = any_fire_rn2 && !restore_rs.valid && (&any_pick_valid_rn2) &&
        open_q != '0 && picked_rn2 == open_q && (holding & open_q) == open_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q     <= '0;
      fired_q    <= 1'b0;
      restored_q <= 1'b0;
    end else begin
      if (open_q == '0 && opened_count == 3'd3) open_q <= opened_rn1;
      if (three_fired_rn2) fired_q <= 1'b1;
      restored_q <= fired_q && restore_rs.valid && !restore_rs.retire_map &&
          open_q[restore_rs.slot] && (holding & open_q) == open_q && commit_rt.valid == '0;
    end
  end

  // Find a pending free of a register that the retirement column still
  // names, applied with a restore of the retirement map
  logic free_at_map_restore;

  assign free_at_map_restore = restore_rs.valid && restore_rs.retire_map &&
      |(free_rt & any_retire_map_rt);

  // States that the cover task must reach
  c_free_at_map_restore :
  cover property (@(posedge clk) rst_n && free_at_map_restore);

  c_three_vectors_opened :
  cover property (@(posedge clk) rst_n && three_fired_rn2);

  // Marked in the cycle after the restore, where the properties are checked. The three vectors
  // still hold their registers at the restore, which returns its own slot's vector and keeps an
  // older one of the three
  c_three_vectors_restored :
  cover property (@(posedge clk) rst_n && restored_q && |(open_q & holding) &&
                  |(open_q & ~holding));

endmodule
