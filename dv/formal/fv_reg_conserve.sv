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

  ren_uop_t [  DEC_WIDTH-1:0]                                        group_rn2;
  close_t                                                            close_rn2;
  logic     [ROB_ENTRIES-1:0]                                        rob_live;
  rclass_e  [ROB_ENTRIES-1:0]                                        rob_class;
  logic     [ROB_ENTRIES-1:0][   PREG_W-1:0]                         rob_prev;
  logic     [ROB_ENTRIES-1:0][   PREG_W-1:0]                         rob_dst;
  logic     [            1:0][    LREGS-1:0][PREG_W-1:0]             spec_maps;
  logic     [            1:0][    LREGS-1:0][PREG_W-1:0]             retire_maps;
  logic     [      SLOTS-1:0][          1:0][ LREGS-1:0][PREG_W-1:0] ckpt_maps;
  logic     [     CKPT_W-1:0]                                        ring_committed;
  logic     [      SLOTS-1:0]                                        ckpt_written;
  logic     [      FILES-1:0][MAX_PREGS-1:0]                         free_view;
  logic     [      FILES-1:0][NUM_BANKS-1:0][BANK_NAMES_W-1:0]      mapped_counts;
  logic     [      FILES-1:0][    LREGS-1:0][PREG_W-1:0]             model_retire_maps;
  logic     [      FILES-1:0][MAX_PREGS-1:0][SHARE_W-1:0]            share_counts;
  logic     [      FILES-1:0][MAX_PREGS-1:0]                         pending_free;
  logic     [  DEC_WIDTH-1:0]                                        elim_expect;
  logic     [  DEC_WIDTH-1:0]                                        move_mark;
  logic     [  DEC_WIDTH-1:0]                                        move_expect;
  ptag_t    [  DEC_WIDTH-1:0]                                        dst_expect;
  logic     [  DEC_WIDTH-1:0]                                        prev_as_map;
  logic                                                              check_en;

  // Environment and units under proof
  spk_formal_rename #(
      .CFG       (CFG),
      .HEAD_SLOTS(HEAD_SLOTS)
  ) u_rename (
      .clk                 (clk),
      .rst_n               (rst_n),
      .any_head_rn1        (any_head_rn1),
      .any_ready_rn1       (any_ready_rn1),
      .any_stall_rn2       (any_stall_rn2),
      .any_retire_rt       (any_retire_rt),
      .any_restore_rs      (any_restore_rs),
      .any_restore_kind_rs (any_restore_kind_rs),
      .any_restore_entry_rs(any_restore_entry_rs),
      .any_precise_rs      (any_precise_rs),
      .any_close_rt        (any_close_rt),
      .check_en            (check_en),
      .group_rn2           (group_rn2),
      .close_rn2           (close_rn2),
      .retire_rt           (),
      .commit_rt           (),
      .committed_rt        (),
      .restore_rs          (),
      .precise_rt          (),
      .fire_rn2            (),
      .rob_live            (rob_live),
      .rob_class           (rob_class),
      .rob_prev            (rob_prev),
      .rob_dst             (rob_dst),
      .spec_maps           (spec_maps),
      .retire_maps         (retire_maps),
      .ckpt_maps           (ckpt_maps),
      .ring_committed      (ring_committed),
      .ring_young          (),
      .ring_free           (),
      .ckpt_written        (ckpt_written),
      .free_regs           (free_view),
      .mapped_counts       (mapped_counts),
      .model_retire_maps   (model_retire_maps),
      .share_counts        (share_counts),
      .pending_free        (pending_free),
      .elim_expect_rn2     (elim_expect),
      .move_mark_rn2       (move_mark),
      .move_expect_rn2     (move_expect),
      .dst_expect_rn2      (dst_expect),
      .prev_as_map_rn2     (prev_as_map)
  );

  localparam int COUNT_W = $clog2(LREGS + ROB_ENTRIES + 1);

  typedef logic [COUNT_W-1:0] count_t;

  function automatic int file_regs(int file);
    return (file == 0) ? int'(CFG.int_pregs) : int'(CFG.fp_pregs);
  endfunction

  function automatic rclass_e file_class(int file);
    return (file == 0) ? RC_INT : RC_FP;
  endfunction

  // A name is a register of its file or one of the file's constants
  function automatic logic name_valid(int file, logic [PREG_W-1:0] name);
    return int'(name) - file_regs(file) < ((file == 0) ? NUM_INT_CONSTS : NUM_FP_CONSTS);
  endfunction

  // Count the names of every register. The speculative map and the previous
  // mappings of the live ROB entries must hold exactly the names that the
  // retirement map and the destinations of those entries created, because
  // each entry moved one name from the map into its previous mapping.
  logic [FILES-1:0] names_once;
  logic [FILES-1:0] free_exact;
  logic [FILES-1:0] pending_unnamed;
  logic [FILES-1:0] share_exact;
  logic [FILES-1:0] ckpt_held;
  logic [FILES-1:0] names_in_range;

  always_comb begin
    for (int f = 0; f < FILES; f++) begin
      names_once[f] = 1'b1;
      free_exact[f] = 1'b1;
      pending_unnamed[f] = 1'b1;
      share_exact[f] = 1'b1;
      for (int p = 0; p < file_regs(f); p++) begin
        count_t spec_names;
        count_t prev_names;
        count_t retire_names;
        count_t dst_names;
        logic   group_named;
        logic   named;
        spec_names = '0;
        prev_names = '0;
        retire_names = '0;
        dst_names = '0;
        group_named = 1'b0;
        for (int l = 0; l < LREGS; l++) begin
          spec_names += count_t'(spec_maps[f][l] == PREG_W'(p));
          retire_names += count_t'(model_retire_maps[f][l] == PREG_W'(p));
        end
        for (int e = 0; e < ROB_ENTRIES; e++) begin
          logic mine;
          mine = rob_live[e] && rob_class[e] == file_class(f);
          prev_names += count_t'(mine && rob_prev[e] == PREG_W'(p));
          dst_names += count_t'(mine && rob_dst[e] == PREG_W'(p));
        end
        for (int s = 0; s < DEC_WIDTH; s++) begin
          if (group_rn2[s].valid && group_rn2[s].dst.rclass == file_class(f) &&
              group_rn2[s].dst.idx == PREG_W'(p)) begin
            group_named = 1'b1;
          end
        end
        named = spec_names != '0 || prev_names != '0 || group_named;

        // A pending free counts as a name until the freelist applies it
        if (spec_names + prev_names != retire_names + dst_names) names_once[f] = 1'b0;
        if (free_view[f][p] != (!named && !pending_free[f][p])) free_exact[f] = 1'b0;
        if (pending_free[f][p] && named) pending_unnamed[f] = 1'b0;
        if (share_counts[f][p] != ((retire_names == '0) ? '0 : SHARE_W'(retire_names - 1'b1))) begin
          share_exact[f] = 1'b0;
        end
      end
    end
  end

  // Every map, checkpoint and previous mapping names a register or a
  // constant, and an RN2 destination that is not eliminated is a register
  always_comb begin
    for (int f = 0; f < FILES; f++) begin
      names_in_range[f] = 1'b1;
      for (int l = 0; l < LREGS; l++) begin
        if (!name_valid(f, spec_maps[f][l]) || !name_valid(f, retire_maps[f][l])) begin
          names_in_range[f] = 1'b0;
        end
        for (int j = 0; j < SLOTS; j++) begin
          if (ckpt_written[j] && !name_valid(f, ckpt_maps[j][f][l])) names_in_range[f] = 1'b0;
        end
      end
      for (int s = 0; s < DEC_WIDTH; s++) begin
        if (group_rn2[s].valid && group_rn2[s].dst.rclass == file_class(f)) begin
          if (!name_valid(f, group_rn2[s].prev)) names_in_range[f] = 1'b0;
          if (!group_rn2[s].elim && int'(group_rn2[s].dst.idx) >= file_regs(f)) begin
            names_in_range[f] = 1'b0;
          end
        end
      end
      for (int e = 0; e < ROB_ENTRIES; e++) begin
        if (rob_live[e] && rob_class[e] == file_class(f) && !name_valid(f, rob_prev[e])) begin
          names_in_range[f] = 1'b0;
        end
      end
    end
  end

  // An RN2 slot is eliminated exactly when its marks call for it, and then
  // names the constant of its mark or what its source 0 names. A move that
  // takes a constant may leave its move bit either way.
  logic elim_as_marked;
  logic group_as_map;

  always_comb begin
    elim_as_marked = 1'b1;
    group_as_map = 1'b1;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (group_rn2[s].valid) begin
        if (group_rn2[s].elim != elim_expect[s]) elim_as_marked = 1'b0;
        if (elim_expect[s] && group_rn2[s].dst != dst_expect[s]) elim_as_marked = 1'b0;
        if (group_rn2[s].move ? !move_mark[s] : move_expect[s]) elim_as_marked = 1'b0;
        if (!prev_as_map[s]) group_as_map = 1'b0;
      end
    end
  end

  // The mapped count of each bank is the number of speculative map entries
  // that name a register of that bank, which leaves out every constant
  logic [FILES-1:0] counts_mapped;

  always_comb begin
    for (int f = 0; f < FILES; f++) begin
      counts_mapped[f] = 1'b1;
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic [BANK_NAMES_W-1:0] named;
        named = '0;
        for (int l = 0; l < LREGS; l++) begin
          logic in_bank;
          in_bank = preg_bank(spec_maps[f][l]) == BANK_W'(b);
          if (in_bank && int'(spec_maps[f][l]) < file_regs(f)) named = named + 1'b1;
        end
        if (mapped_counts[f][b] != named) counts_mapped[f] = 1'b0;
      end
    end
  end

  // No written checkpoint other than the committed one names a free register
  // or one whose free is pending
  always_comb begin
    for (int f = 0; f < FILES; f++) ckpt_held[f] = 1'b1;
    for (int j = 0; j < SLOTS; j++) begin
      logic checked;
      checked = ckpt_written[j] && ring_committed != CKPT_W'(j);
      for (int f = 0; f < FILES; f++) begin
        for (int l = 0; l < LREGS; l++) begin
          if (checked && !(f == 0 && l == 0) && (free_view[f][ckpt_maps[j][f][l]] ||
                                                 pending_free[f][ckpt_maps[j][f][l]])) begin
            ckpt_held[f] = 1'b0;
          end
        end
      end
    end
  end

  // Properties
  for (genvar f = 0; f < FILES; f++) begin : g_file
    a_names_once :
    assert property (@(posedge clk) !check_en || names_once[f]);

    a_free_unnamed :
    assert property (@(posedge clk) !check_en || free_exact[f]);

    a_pending_unnamed :
    assert property (@(posedge clk) !check_en || pending_unnamed[f]);

    a_share_count :
    assert property (@(posedge clk) !check_en || share_exact[f]);

    a_names_in_range :
    assert property (@(posedge clk) !check_en || names_in_range[f]);

    a_counts_mapped :
    assert property (@(posedge clk) !check_en || counts_mapped[f]);

    a_ckpt_not_free :
    assert property (@(posedge clk) !check_en || ckpt_held[f]);
  end

  a_elim_as_marked :
  assert property (@(posedge clk) !check_en || elim_as_marked);

  a_group_as_map :
  assert property (@(posedge clk) !check_en || group_as_map);

endmodule
