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

  ren_uop_t     [    DEC_WIDTH-1:0]                                    group_rn2;
  close_t                                                              close_rn2;
  retire_t      [    RET_WIDTH-1:0]                                    retire_rt;
  ckpt_commit_t                                                        commit_rt;
  logic         [       CKPT_W-1:0]                                    committed_rt;
  restore_t                                                            restore_rs;
  logic                                                                precise_rt;
  logic                                                                fire_rn2;
  logic         [              1:0][LREGS-1:0][PREG_W-1:0]             spec_maps;
  logic         [              1:0][LREGS-1:0][PREG_W-1:0]             retire_maps;
  logic         [        SLOTS-1:0][      1:0][ LREGS-1:0][PREG_W-1:0] ckpt_maps;
  logic         [        SLOTS-1:0]                                    ckpt_written;
  logic         [       CKPT_W-1:0]                                    ring_committed;
  logic                                                                check_en;
  logic         [  ROB_ENTRIES-1:0]                                    rob_live;
  rclass_e      [  ROB_ENTRIES-1:0]                                    rob_class;
  logic         [  ROB_ENTRIES-1:0][PREG_W-1:0]                        rob_prev;
  logic         [              1:0][MAX_PREGS-1:0]                     pending_free;
  result_t      [NUM_INT_BUSES-1:0]                                    int_wb;
  result_t      [ NUM_FP_BUSES-1:0]                                    fp_wb;
  logic         [NUM_INT_BUSES-1:0]                                    int_keep_wb;
  logic         [ NUM_FP_BUSES-1:0]                                    fp_keep_wb;

  // Environment and rename units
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
      .retire_rt           (retire_rt),
      .commit_rt           (commit_rt),
      .committed_rt        (committed_rt),
      .restore_rs          (restore_rs),
      .precise_rt          (precise_rt),
      .fire_rn2            (fire_rn2),
      .rob_live            (rob_live),
      .rob_class           (rob_class),
      .rob_prev            (rob_prev),
      .rob_dst             (),
      .spec_maps           (spec_maps),
      .retire_maps         (retire_maps),
      .ckpt_maps           (ckpt_maps),
      .ring_committed      (ring_committed),
      .ring_young          (),
      .ring_free           (),
      .ckpt_written        (ckpt_written),
      .free_regs           (),
      .mapped_counts       (),
      .model_retire_maps   (),
      .share_counts        (),
      .pending_free        (pending_free),
      .elim_expect_rn2     (),
      .move_mark_rn2       (),
      .move_expect_rn2     (),
      .dst_expect_rn2      (),
      .prev_as_map_rn2     ()
  );

  // Unit under proof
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
      .live_fl_int_retire_map_rt(),
      .live_fl_fp_retire_map_rt (),
      .shr_all_int_free_rt      (pending_free[0]),
      .shr_all_fp_free_rt       (pending_free[1])
  );

  // Drop a result for a register that the RN2 group is allocating, because
  // such a register was free until RN1 and no micro-op in flight can write it.
  // An eliminated move allocates nothing, so its register keeps its writes.
  function automatic result_t legal_result(result_t result, rclass_e file);
    result_t legal;
    legal = result;
    legal.dst.rclass = file;
    legal.dst.idx = PREG_W'(result.dst.idx[3:0]);
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (group_rn2[s].valid && !group_rn2[s].elim && group_rn2[s].dst.rclass == file &&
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
  typedef logic [1:0][LREGS-1:0][PREG_W-1:0] maps_t;
  typedef logic [1:0][MAX_PREGS-1:0] names_t;

  // Mark the registers that a map names, leaving out x0
  function automatic names_t names_of(maps_t maps);
    names_t names;
    names = '0;
    for (int f = 0; f < 2; f++) begin
      for (int l = 0; l < LREGS; l++) begin
        if (!(f == 0 && l == 0)) names[f][maps[f][l]] = 1'b1;
      end
    end
    return names;
  endfunction

  names_t named;
  names_t ckpt_named;
  names_t group_named;
  logic   ckpt_taken;

  always_comb begin
    maps_t maps;

    // Speculative and retirement maps
    named = names_of(spec_maps) | names_of(retire_maps);

    // Checkpoints already taken. The committed one is left out, because at a
    // region boundary it equals the retirement map, and inside a region it can
    // no longer be restored, so a pending free may clear its column.
    for (int j = 0; j < SLOTS; j++) begin
      if (ckpt_written[j] && ring_committed != CKPT_W'(j)) named |= names_of(ckpt_maps[j]);
    end

    // Checkpoints taken by the group in this cycle
    maps = spec_maps;
    ckpt_named = '0;
    ckpt_taken = 1'b0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (group_rn2[s].valid && group_rn2[s].dst.rclass == RC_INT) begin
        maps[0][group_rn2[s].dst_lreg[2:0]] = group_rn2[s].dst.idx;
      end
      if (group_rn2[s].valid && group_rn2[s].dst.rclass == RC_FP) begin
        maps[1][group_rn2[s].dst_lreg[2:0]] = group_rn2[s].dst.idx;
      end
      if (fire_rn2 && group_rn2[s].valid && group_rn2[s].ckpt_valid) begin
        ckpt_taken = 1'b1;
        ckpt_named |= names_of(maps);
      end
    end
    named |= ckpt_named;

    // Map after the whole group, for the cover below
    group_named = names_of(maps);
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

  // Find writes the filter judges while the group takes a checkpoint. The
  // second case is a register that only the new checkpoint keeps named.
  logic write_dropped_at_ckpt;
  logic write_named_by_ckpt;

  always_comb begin
    write_dropped_at_ckpt = 1'b0;
    write_named_by_ckpt   = 1'b0;
    for (int i = 0; i < NUM_INT_BUSES; i++) begin
      if (int_wb[i].valid && ckpt_taken && !precise_rt) begin
        if (!int_keep_wb[i]) write_dropped_at_ckpt = 1'b1;
        if (ckpt_named[0][int_wb[i].dst.idx] && !group_named[0][int_wb[i].dst.idx]) begin
          write_named_by_ckpt = 1'b1;
        end
      end
    end
  end

  // Find writes to a register that the speculative map still names after
  // an older name of it was overwritten, which only an eliminated move allows
  logic write_shared_overwritten;

  always_comb begin
    logic [1:0][MAX_PREGS-1:0] spec_named;
    logic [1:0][MAX_PREGS-1:0] prev_named;
    spec_named = names_of(spec_maps);
    prev_named = '0;
    for (int e = 0; e < ROB_ENTRIES; e++) begin
      if (rob_live[e] && rob_class[e] != RC_NONE) prev_named[rob_class[e]==RC_FP][rob_prev[e]] = 1'b1;
    end
    write_shared_overwritten = 1'b0;
    for (int i = 0; i < NUM_INT_BUSES; i++) begin
      if (int_wb[i].valid && spec_named[0][int_wb[i].dst.idx] && prev_named[0][int_wb[i].dst.idx]) begin
        write_shared_overwritten = 1'b1;
      end
    end
    for (int i = 0; i < NUM_FP_BUSES; i++) begin
      if (fp_wb[i].valid && spec_named[1][fp_wb[i].dst.idx] && prev_named[1][fp_wb[i].dst.idx]) begin
        write_shared_overwritten = 1'b1;
      end
    end
  end

  // Properties
  a_int_kept :
  assert property (@(posedge clk) !check_en || &int_safe);

  a_fp_kept :
  assert property (@(posedge clk) !check_en || &fp_safe);

  // States that the proof depth must reach
  c_write_dropped_at_ckpt :
  cover property (@(posedge clk) check_en && write_dropped_at_ckpt);

  c_write_named_by_ckpt :
  cover property (@(posedge clk) check_en && write_named_by_ckpt);

  c_write_shared_overwritten :
  cover property (@(posedge clk) check_en && write_shared_overwritten);

endmodule
