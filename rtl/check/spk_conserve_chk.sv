// Register conservation checker

// The reset only disables the assertions here, it is not a synchronous flop input
// verilator lint_off SYNCASYNCNET

// The reset flag starts at zero from its declaration, as simulation-only checker state
// verilator lint_off PROCASSINIT

module spk_conserve_chk
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic                     clk,
    input logic                     rst_n,
    input ren_uop_t [DEC_WIDTH-1:0] rat_all_group_rn2,
    input rob_id_t                  rob_all_head_rt
);

  localparam int LREGS = CFG.lregs;
  localparam int SLOTS = CFG.ckpt_slots;
  localparam int ROB_ENTRIES = CFG.rob_entries;
  localparam int ROB_BANKS = 8;
  localparam int ROB_ROWS = ROB_ENTRIES / ROB_BANKS;
  localparam int FILES = 2;
  localparam int FILE_INT = 0;
  localparam int FILE_FP = 1;

  typedef logic [PREG_W-1:0] preg_t;
  typedef logic [7:0] owners_t;
  typedef logic signed [9:0] balance_t;

  // Registers of each file
  function automatic int file_regs(int file);
    return (file == FILE_INT) ? int'(CFG.int_pregs) : int'(CFG.fp_pregs);
  endfunction

  function automatic rclass_e file_class(int file);
    return (file == FILE_INT) ? RC_INT : RC_FP;
  endfunction

  // Constants sit above the registers of a file and are owned by nobody
  function automatic logic is_const(int file, preg_t preg);
    return preg_is_const(CFG, file_class(file), preg);
  endfunction

  function automatic logic name_valid(int file, preg_t preg);
    int consts;
    consts = (file == FILE_INT) ? NUM_INT_CONSTS : NUM_FP_CONSTS;
    return int'(preg) < file_regs(file) + consts;
  endfunction

  // Distance from an older ROB id to a younger one
  function automatic int rob_dist(rob_id_t from, rob_id_t to);
    int diff;
    diff = int'(to.idx) - int'(from.idx);
    if (to.wrap != from.wrap) diff = diff + ROB_ENTRIES;
    return diff;
  endfunction

  // Slot ring membership of (older, younger]
  function automatic logic slot_after(logic [CKPT_W-1:0] older, logic [CKPT_W-1:0] younger,
                                      logic [CKPT_W-1:0] slot);
    if (older <= younger) return slot > older && slot <= younger;
    return slot > older || slot <= younger;
  endfunction

  // Check only after a clock edge in reset, because the flops hold random
  // start values until then
  logic reset_seen = 1'b0;
  logic checking;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checking = rst_n && reset_seen;

  // Look into the units through the spk_top instance names
  logic    [ FILES-1:0][MAX_PREGS-1:0]             free_view;
  logic    [ FILES-1:0][    LREGS-1:0][PREG_W-1:0] spec_view;
  rob_id_t                                         tail_view;
  ptag_t                                           rob_dst_view   [ROB_ENTRIES];
  preg_t                                           rob_prev_view  [ROB_ENTRIES];
  preg_t                                           ckpt_view      [      SLOTS] [FILES*LREGS];
  logic    [CKPT_W-1:0]                            committed_view;
  logic    [CKPT_W-1:0]                            young_view;
  close_t                                          close_view;
  logic    [ FILES-1:0][MAX_PREGS-1:0]             pending_view;
  logic    [ FILES-1:0][MAX_PREGS-1:0][SHARE_W-1:0] share_view;

  assign free_view[FILE_INT] = MAX_PREGS'(u_freelist.u_int.free_q);
  assign free_view[FILE_FP]  = MAX_PREGS'(u_freelist.u_fp.free_q);
  assign spec_view           = u_rat.rat_spec_q;
  assign tail_view           = u_rob.tail_q;
  assign committed_view      = u_rat.rat_committed_q;
  assign young_view          = u_rat.rat_young_q;
  assign close_view          = u_rat.rat_close_q;
  assign pending_view[FILE_INT] = u_share.shr_all_int_free_rt;
  assign pending_view[FILE_FP] = u_share.shr_all_fp_free_rt;

  always_comb begin
    share_view = '0;
    for (int p = 0; p < int'(CFG.int_pregs); p++) share_view[FILE_INT][p] = u_share.int_count_q[p];
    for (int p = 0; p < int'(CFG.fp_pregs); p++) share_view[FILE_FP][p] = u_share.fp_count_q[p];
  end

  for (genvar row = 0; row < ROB_ROWS; row++) begin : g_rob_row
    for (genvar bank = 0; bank < ROB_BANKS; bank++) begin : g_rob_bank
      assign rob_dst_view[row*ROB_BANKS+bank]  = u_rob.payload_view[row][bank].dst;
      assign rob_prev_view[row*ROB_BANKS+bank] = u_rob.payload_view[row][bank].prev;
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_ckpt_slot
    for (genvar entry = 0; entry < FILES * LREGS; entry++) begin : g_ckpt_entry
      assign ckpt_view[slot][entry] = u_rat.u_ckpt.ckpt_read_rs[slot][entry];
    end
  end

  // Count the names of every register
  //
  // A name is created by an allocation or an eliminated move and sits in the
  // speculative map or in the previous mapping of one ROB entry. A register
  // picked in RN1 leaves the free vector in the cycle RN1 takes it and is held
  // by the RN2 group until the group fires, so an allocating RN2 destination
  // counts as a name, and an RN2 move does not until it reaches the map. A
  // register whose last name retired in the previous cycle waits one cycle in
  // the pending frees of spk_share and counts as named until then.
  owners_t  [FILES-1:0][MAX_PREGS-1:0] owners_map;
  owners_t  [FILES-1:0][MAX_PREGS-1:0] owners_rn2;
  owners_t  [FILES-1:0][MAX_PREGS-1:0] owners_rob;
  owners_t  [FILES-1:0][MAX_PREGS-1:0] written_rob;
  balance_t [FILES-1:0][MAX_PREGS-1:0] retire_names;
  logic     [FILES-1:0]                range_bad;

  always_comb begin
    int occupancy;
    owners_map  = '0;
    owners_rn2  = '0;
    owners_rob  = '0;
    written_rob = '0;
    range_bad   = '0;
    occupancy   = rob_dist(rob_all_head_rt, tail_view);

    for (int f = 0; f < FILES; f++) begin
      for (int l = 0; l < LREGS; l++) begin
        if (!name_valid(f, spec_view[f][l])) range_bad[f] = 1'b1;
        else if (!is_const(f, spec_view[f][l])) owners_map[f][spec_view[f][l]] += 1'b1;
      end

      for (int s = 0; s < DEC_WIDTH; s++) begin
        if (rat_all_group_rn2[s].valid && rat_all_group_rn2[s].dst.rclass == file_class(f)) begin
          if (!name_valid(f, rat_all_group_rn2[s].dst.idx)) range_bad[f] = 1'b1;
          else if (!is_const(f, rat_all_group_rn2[s].dst.idx) && !rat_all_group_rn2[s].move) begin
            owners_rn2[f][rat_all_group_rn2[s].dst.idx] += 1'b1;
          end
        end
      end

      for (int k = 0; k < ROB_ENTRIES; k++) begin
        int index;
        index = int'(rob_all_head_rt.idx) + k;
        if (index >= ROB_ENTRIES) index = index - ROB_ENTRIES;
        if (k < occupancy && rob_dst_view[index].rclass == file_class(f)) begin
          if (!name_valid(f, rob_prev_view[index])) range_bad[f] = 1'b1;
          else if (!is_const(f, rob_prev_view[index])) owners_rob[f][rob_prev_view[index]] += 1'b1;
          if (!name_valid(f, rob_dst_view[index].idx)) range_bad[f] = 1'b1;
          else if (!is_const(f, rob_dst_view[index].idx)) begin
            written_rob[f][rob_dst_view[index].idx] += 1'b1;
          end
        end
      end

      // Undo every ROB entry on the speculative map to get the retirement map
      for (int p = 0; p < MAX_PREGS; p++) begin
        retire_names[f][p] = balance_t'(owners_map[f][p]) + balance_t'(owners_rob[f][p]) -
            balance_t'(written_rob[f][p]);
      end
    end
  end

  // Find the first register whose free bit, names or share count is wrong
  logic  [FILES-1:0] owner_bad;
  preg_t [FILES-1:0] owner_bad_preg;
  logic  [FILES-1:0] share_bad;
  preg_t [FILES-1:0] share_bad_preg;

  always_comb begin
    owner_bad = '0;
    owner_bad_preg = '0;
    share_bad = '0;
    share_bad_preg = '0;
    for (int f = 0; f < FILES; f++) begin
      for (int p = file_regs(f) - 1; p >= 0; p--) begin
        logic named;
        int expected_share;
        named = (owners_map[f][p] + owners_rn2[f][p] + owners_rob[f][p] != '0) ||
            pending_view[f][p];
        if (free_view[f][p] == named || (pending_view[f][p] && owners_map[f][p] + owners_rn2[f][p] +
            owners_rob[f][p] != '0)) begin
          owner_bad[f] = 1'b1;
          owner_bad_preg[f] = preg_t'(p);
        end
        expected_share = (retire_names[f][p] > 0) ? int'(retire_names[f][p]) - 1 : 0;
        if (retire_names[f][p] < 0 || int'(share_view[f][p]) != expected_share) begin
          share_bad[f] = 1'b1;
          share_bad_preg[f] = preg_t'(p);
        end
      end
    end
  end

  // Find a live checkpoint that names a free register
  //
  // The committed checkpoint is left out, because a region that retires over
  // several cycles frees registers that it still names. Slots taken by the
  // RN2 group or by a pending idle close are written later, so they are left
  // out until then.
  logic [ SLOTS-1:0] slot_checked;
  logic [ FILES-1:0] ckpt_bad;
  logic [CKPT_W-1:0] ckpt_bad_slot;

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      slot_checked[j] = slot_after(committed_view, young_view, CKPT_W'(j));
      if (close_view.valid && close_view.slot == CKPT_W'(j)) slot_checked[j] = 1'b0;
      for (int s = 0; s < DEC_WIDTH; s++) begin
        if (rat_all_group_rn2[s].valid && rat_all_group_rn2[s].ckpt_valid &&
            rat_all_group_rn2[s].ckpt == CKPT_W'(j)) begin
          slot_checked[j] = 1'b0;
        end
      end
    end

    ckpt_bad = '0;
    ckpt_bad_slot = '0;
    for (int j = 0; j < SLOTS; j++) begin
      for (int f = 0; f < FILES; f++) begin
        for (int l = 0; l < LREGS; l++) begin
          preg_t name;
          name = ckpt_view[j][f*LREGS+l];
          if (slot_checked[j] && !is_const(f, name) && free_view[f][name]) begin
            ckpt_bad[f]   = 1'b1;
            ckpt_bad_slot = CKPT_W'(j);
          end
        end
      end
    end
  end

  // Keep a register free exactly when it has no name, in both files
  for (genvar f = 0; f < FILES; f++) begin : g_file
    a_free_unnamed :
    assert property (@(posedge clk) disable iff (!checking) !owner_bad[f])
    else
      $error(
          "file %0d register %0d: free %0d, pending %0d, map %0d, RN2 %0d, ROB previous %0d",
          f,
          owner_bad_preg[f],
          free_view[f][owner_bad_preg[f]],
          pending_view[f][owner_bad_preg[f]],
          owners_map[f][owner_bad_preg[f]],
          owners_rn2[f][owner_bad_preg[f]],
          owners_rob[f][owner_bad_preg[f]]
      );

    a_share_count :
    assert property (@(posedge clk) disable iff (!checking) !share_bad[f])
    else
      $error(
          "file %0d register %0d: share count %0d, retirement map names %0d",
          f,
          share_bad_preg[f],
          share_view[f][share_bad_preg[f]],
          retire_names[f][share_bad_preg[f]]
      );

    a_names_in_range :
    assert property (@(posedge clk) disable iff (!checking) !range_bad[f]);

    a_ckpt_not_free :
    assert property (@(posedge clk) disable iff (!checking) !ckpt_bad[f])
    else $error("file %0d: checkpoint slot %0d names a free register", f, ckpt_bad_slot);
  end

endmodule

bind spk_top spk_conserve_chk #(.CFG(CFG)) u_conserve_chk (.*);
