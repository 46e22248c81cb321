// Rename unit bench

module tb_rat_bench
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER,
    parameter int CYCLES = 24000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam int LREGS = CFG.lregs;
  localparam int SLOTS = CFG.ckpt_slots;
  localparam int ROB_CAP = CFG.rob_entries;
  localparam int PHASE_CYCLES = 1000;

  // Constants of each file, whose tags follow its last physical register
  localparam int INT_CONSTS = 3;
  localparam int FP_CONSTS = 2;

  // Stream and environment modes
  typedef enum int {
    M_RANDOM,
    M_SAME_REG,
    M_TWO_WRITERS,
    M_CKPT_SLOTS,
    M_TWO_CKPTS,
    M_THREE_CKPTS,
    M_FORCED,
    M_SYS,
    M_RESTORE,
    M_DRAIN,
    M_BIND,
    M_CONST,
    M_MOVE
  } mode_e;

  // Kind of the youngest writer of a logical register in RN1 or RN2
  typedef enum int {
    W_ALLOC,
    W_CONST,
    W_MOVE
  } writer_e;

  typedef struct {
    int cls;
    int lreg;
    int preg;
    int prev;
    bit writes;
    bit elim;
    bit move;
    bit ckpt;
    int slot;
    bit sys;
    bit binds;
    int bound;
    int id;
    rob_id_t rob;
    logic [FTAG_W-1:0] ftag;
  } rob_ent_t;

  // Why the committed checkpoint waits for the next group to learn its restart point
  typedef enum int {
    CP_RESET,
    CP_TRAP,
    CP_RETIRE_MAP
  } cp_cause_e;

  typedef int map_t[2][LREGS];

  // DUT ports
  dec_uop_t     [DEC_WIDTH-1:0]              dq_rat_head_rn1;
  logic         [  COUNT_W-1:0]              rat_dq_take_rn1;
  rclass_e      [DEC_WIDTH-1:0]              rat_fl_req_rn1;
  logic         [DEC_WIDTH-1:0][ PREG_W-1:0] fl_rat_preg_rn1;
  logic         [DEC_WIDTH-1:0]              fl_rat_avail_rn1;
  logic         [DEC_WIDTH-1:0]              rat_fl_take_rn1;
  logic         [DEC_WIDTH-1:0][ CKPT_W-1:0] rat_fl_bound_rn1;
  ptag_t        [DEC_WIDTH-1:0][NUM_SRC-1:0] rat_rdy_src_rn1;
  logic         [DEC_WIDTH-1:0][NUM_SRC-1:0] rdy_rat_ready_rn1;
  logic         [      ROB_W:0]              rob_rat_free_rn1;
  logic         [       LQ_W:0]              dsp_rat_lq_free_rn1;
  logic         [       SQ_W:0]              dsp_rat_sq_free_rn1;
  logic                                      arb_rat_stall_rn2;
  ren_uop_t     [DEC_WIDTH-1:0]              rat_all_group_rn2;
  logic                                      rob_rat_close_req_rt;
  close_t                                    rat_rob_close_rn2;
  retire_t      [RET_WIDTH-1:0]              rob_all_retire_rt;
  ckpt_commit_t                              rob_all_commit_rt;
  logic         [   CKPT_W-1:0]              rat_rcv_committed_rt;
  logic         [DEC_WIDTH-1:0]              rat_perf_const_rn1;
  logic         [DEC_WIDTH-1:0]              rat_perf_move_rn1;
  logic         [DEC_WIDTH-1:0]              rat_perf_move_exec_rn1;
  logic         [DEC_WIDTH-1:0][NUM_SRC-1:0][DEC_WIDTH-1:0] rat_rdy_inherit_rn1;
  logic         [NUM_BANKS-1:0][BANK_NAMES_W-1:0] rat_fl_int_names_rt;
  logic         [NUM_BANKS-1:0][BANK_NAMES_W-1:0] rat_fl_fp_names_rt;
  restore_t                                  rcv_all_restore_rs;

  spk_rat #(
      .CFG(CFG)
  ) u_rat (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dq_rat_head_rn1     (dq_rat_head_rn1),
      .rat_dq_take_rn1     (rat_dq_take_rn1),
      .rat_fl_req_rn1      (rat_fl_req_rn1),
      .fl_rat_preg_rn1     (fl_rat_preg_rn1),
      .fl_rat_avail_rn1    (fl_rat_avail_rn1),
      .rat_fl_take_rn1     (rat_fl_take_rn1),
      .rat_fl_bound_rn1    (rat_fl_bound_rn1),
      .rat_rdy_src_rn1     (rat_rdy_src_rn1),
      .rdy_rat_ready_rn1   (rdy_rat_ready_rn1),
      .rob_rat_free_rn1    (rob_rat_free_rn1),
      .dsp_rat_lq_free_rn1 (dsp_rat_lq_free_rn1),
      .dsp_rat_sq_free_rn1 (dsp_rat_sq_free_rn1),
      .arb_rat_stall_rn2   (arb_rat_stall_rn2),
      .rat_all_group_rn2   (rat_all_group_rn2),
      .rob_rat_close_req_rt(rob_rat_close_req_rt),
      .rat_rob_close_rn2   (rat_rob_close_rn2),
      .rob_all_retire_rt   (rob_all_retire_rt),
      .rob_all_commit_rt   (rob_all_commit_rt),
      .rat_rcv_committed_rt(rat_rcv_committed_rt),
      .rat_perf_const_rn1  (rat_perf_const_rn1),
      .rat_perf_move_rn1   (rat_perf_move_rn1),
      .rat_perf_move_exec_rn1(rat_perf_move_exec_rn1),
      .rat_rdy_inherit_rn1 (rat_rdy_inherit_rn1),
      .rat_fl_int_names_rt (rat_fl_int_names_rt),
      .rat_fl_fp_names_rt  (rat_fl_fp_names_rt),
      .rcv_all_restore_rs  (rcv_all_restore_rs)
  );

  // Freelist stand-in: distinct offers per slot, avail as a prefix over requests
  logic [DEC_WIDTH-1:0][PREG_W-1:0] pick_int;
  logic [DEC_WIDTH-1:0][PREG_W-1:0] pick_fp;
  logic [DEC_WIDTH-1:0]             pick_int_ok;
  logic [DEC_WIDTH-1:0]             pick_fp_ok;
  logic [DEC_WIDTH-1:0]             pick_fail;
  logic [DEC_WIDTH-1:0][PREG_W-1:0] pick_noise;

  always_comb begin
    logic ok;
    ok = 1'b1;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      fl_rat_preg_rn1[s] = (rat_fl_req_rn1[s] == RC_FP) ? pick_fp[s] :
          (rat_fl_req_rn1[s] == RC_INT) ? pick_int[s] : pick_noise[s];
      if (rat_fl_req_rn1[s] == RC_INT) ok &= pick_int_ok[s] && !pick_fail[s];
      if (rat_fl_req_rn1[s] == RC_FP) ok &= pick_fp_ok[s] && !pick_fail[s];
      fl_rat_avail_rn1[s] = (rat_fl_req_rn1[s] == RC_NONE) ? 1'b1 : ok;
    end
  end

  // Reference state
  dec_uop_t stream                       [        $];
  map_t     m_map;
  int       m_writer                     [        2] [LREGS];
  writer_e  m_wkind                      [        2] [LREGS];
  int       m_wslot                      [        2] [LREGS];
  bit       m_wsrc_dep                   [        2] [LREGS];
  int       m_wsrc_inherit               [        2] [LREGS];
  map_t     m_ret;
  map_t     m_ckpt                       [    SLOTS];
  bit       m_ckpt_from_ret              [    SLOTS];
  int       m_slots                      [        $];
  int       m_region;
  rob_ent_t m_rob                        [        $];
  rob_ent_t m_rn2                        [        $];
  ren_uop_t m_rn2_exp                    [DEC_WIDTH];
  int       m_rn2_seq;
  int       m_seq;
  bit       m_close_valid;
  int       m_close_slot;
  int       m_free_int                   [        $];
  int       m_free_fp                    [        $];
  int       m_ftag;

  // Restart points: ROB tail, the point of every slot, the committed point
  rob_id_t           m_tail;
  rob_id_t           m_last_rob;
  logic [FTAG_W-1:0] m_last_ftag;
  rob_id_t           m_point_rob                  [SLOTS];
  logic [FTAG_W-1:0] m_point_ftag                 [SLOTS];
  bit                m_cp_wait;
  cp_cause_e         m_cp_cause;
  bit                m_cp_at;
  logic [FTAG_W-1:0] m_cp_ftag;

  // Environment
  bit       first_after_reset;
  int       since_reset;
  bit       reset_restore_pending;
  int       pause;
  bit       in_reset;
  mode_e    mode;
  bit       precise;
  int       stall_pct;
  int       room_pct;
  int       restore_pct;
  int       retire_pct;
  int       close_pct;
  int       fail_pct;
  int       cycle;
  int       renamed;

  // Scenario counters
  int       cov_same_reg_rn2;
  int       cov_two_writers;
  int       cov_ckpt_slot                [DEC_WIDTH];
  int       cov_two_ckpts;
  int       cov_three_ckpts;
  int       cov_three_pattern            [int];
  int       cov_three_restore            [int]       [    3];
  int       cov_three_two_free;
  int       cov_three_reuse;
  int       cov_forced;
  int       cov_sys_after_ckpt;
  int       cov_sys_close;
  int       cov_close_req;
  int       cov_slot_reuse;
  int       cov_rob_reuse;
  int       cov_restore_live;
  int       cov_restore_committed;
  int       cov_restore_retire_map;
  int       cov_restore_after_retire_map;
  int       cov_restore_fire;
  int       cov_reset_mid;
  int       cov_first_after_reset;
  int       cov_restore_reset_map;
  int       cov_drained_open;
  int       cov_bind_fourth;
  int       cov_bind_ran_out;
  int       cov_bind_no_slot;
  int       cov_bind_then_held;
  int       cov_sys_held;
  int       cov_forced_held;
  int       cov_restore_bound_live;
  int       cov_restore_bound_committed;
  int       cov_pt_branch_older;
  int       cov_pt_branch_group;
  int       cov_pt_wait                  [cp_cause_e];
  int       cov_pt_wait_later;
  int       cov_pt_retired;
  int       cov_pt_learned;
  int       cov_const_kind               [        2] [INT_CONSTS];
  int       cov_zero_move                [        2];
  int       cov_ignored_index;
  int       cov_ignored_dst;
  int       cov_ignored_move;
  int       cov_const_read_group;
  int       cov_const_read_rn2;
  int       cov_const_read_map;
  int       cov_const_prev;
  int       cov_const_prev_group;
  int       cov_const_ckpt;
  int       cov_const_restore_ckpt;
  int       cov_const_restore_retire_map;
  int       cov_const_retire_prev;
  int       cov_const_flushed;
  int       cov_move_elim                [        2];
  int       cov_move_exec;
  int       cov_move_class;
  int       cov_move_const;
  int       cov_move_read_group;
  int       cov_move_read_rn2;
  int       cov_move_chain_groups;
  int       cov_move_inherit;
  int       cov_move_prev;
  int       cov_move_shared_free;

  // Checkpoint positions of three-taker groups, one pattern per block of six micro-ops
  int       patterns                     [        $];
  int       gen_pattern;
  int       gen_pos;

  // Restore to one checkpoint of the last three-taker group
  bit       aim_valid;
  int       aim_slot;
  int       aim_mask;
  int       aim_k;

  // Restore to the bound checkpoint of one bound branch
  bit       aim_bind_valid;
  bit       aim_bind_wait;
  int       aim_bind_id;

  // Restore chosen for this cycle
  bit       r_valid;
  bit       r_retire_map;
  int       r_slot;
  int       r_rob_keep;

  // Retire chosen for this cycle
  int       ret_count;
  bit       close_commit;

  function automatic int cls_of(rclass_e rclass);
    return (rclass == RC_FP) ? 1 : 0;
  endfunction

  function automatic int file_regs(int cls);
    return (cls == 1) ? CFG.fp_pregs : CFG.int_pregs;
  endfunction

  function automatic bit is_const(int cls, int preg);
    return preg >= file_regs(cls);
  endfunction

  // Constant tag that a micro-op's destination takes at rename, or -1 when it executes
  function automatic int const_tag(dec_uop_t uop);
    int cls;
    int idx;
    if (!uop.valid || !(uop.dst.rclass == RC_FP || (uop.dst.rclass == RC_INT && uop.dst.idx != 0)))
      return -1;
    if (!(uop.uclass inside {UC_ALU, UC_FPU})) return -1;
    cls = cls_of(uop.dst.rclass);
    if (uop.idiom.kind == ID_CONST) begin
      idx = int'(uop.idiom.const_idx);
      if (idx >= ((cls == 1) ? FP_CONSTS : INT_CONSTS)) return -1;
    end else if (uop.idiom.kind == ID_MOVE && uop.src[0].rclass == RC_INT &&
                 uop.src[0].idx == 0 && zero_or_none(uop.src[1]) && zero_or_none(uop.src[2])) begin
      idx = 0;
    end else begin
      return -1;
    end
    return file_regs(cls) + idx;
  endfunction

  function automatic bit zero_or_none(areg_t areg);
    return areg.rclass == RC_NONE || (areg.rclass == RC_INT && areg.idx == 0);
  endfunction

  // Copy of a register of the destination's file, eliminated or not
  function automatic bit is_copy(dec_uop_t uop);
    if (!uop.valid || uop.idiom.kind != ID_MOVE || !(uop.uclass inside {UC_ALU, UC_FPU})) return 0;
    if (!(uop.dst.rclass == RC_FP || (uop.dst.rclass == RC_INT && uop.dst.idx != 0))) return 0;
    return uop.src[0].rclass == uop.dst.rclass && !zero_or_none(uop.src[0]);
  endfunction

  // A copy executes when an older move-marked slot of the head writes its source
  function automatic bit copy_blocked(int s);
    for (int j = 0; j < s; j++) begin
      if (dq_rat_head_rn1[j].valid && dq_rat_head_rn1[j].idiom.kind == ID_MOVE &&
          dq_rat_head_rn1[j].dst == dq_rat_head_rn1[s].src[0] &&
          !zero_or_none(dq_rat_head_rn1[j].dst))
        return 1;
    end
    return 0;
  endfunction

  function automatic bit move_elim(int s);
    return is_copy(dq_rat_head_rn1[s]) && !copy_blocked(s);
  endfunction

  // Return a register to the model freelist, which never takes a constant
  task automatic free_preg(int cls, int preg);
    if (is_const(cls, preg)) return;
    if (cls == 1) m_free_fp.push_back(preg);
    else m_free_int.push_back(preg);
  endtask

  function automatic int slot_next(int slot);
    return (slot == SLOTS - 1) ? 0 : slot + 1;
  endfunction

  // ROB index of the oldest micro-op that a restore keeping this many entries flushes
  function automatic rob_id_t flush_id(int keep);
    return (keep < m_rob.size()) ? m_rob[keep].rob : m_tail;
  endfunction

  function automatic rkind_e pick_kind(rkind_e kinds[$]);
    return kinds[$urandom_range(kinds.size()-1, 0)];
  endfunction

  task automatic fail(string msg);
    $display("TEST FAILED: rename cycle %0d: %s", cycle, msg);
    $fatal(1, "rename bench mismatch");
  endtask

  // Build the reset state of the reference
  task automatic model_reset();
    stream.delete();
    m_rob.delete();
    m_rn2.delete();
    m_slots.delete();
    m_free_int.delete();
    m_free_fp.delete();
    for (int c = 0; c < 2; c++) begin
      for (int l = 0; l < LREGS; l++) begin
        m_map[c][l] = l;
        m_ret[c][l] = l;
        m_writer[c][l] = 0;
        m_wkind[c][l] = W_ALLOC;
      end
    end
    m_ckpt[0] = m_map;
    m_ckpt_from_ret[0] = 0;
    m_slots.push_back(0);
    m_region = 0;
    m_close_valid = 0;
    aim_valid = 0;
    aim_bind_valid = 0;
    gen_pos = 0;
    m_seq = 1;
    m_rn2_seq = 0;
    m_tail = '0;
    m_last_rob = '0;
    m_last_ftag = '0;
    m_cp_wait = 1;
    m_cp_cause = CP_RESET;
    m_cp_at = 1;
    m_cp_ftag = '0;
    for (int s = 0; s < DEC_WIDTH; s++) m_rn2_exp[s] = '0;
    for (int p = LREGS; p < CFG.int_pregs; p++) m_free_int.push_back(p);
    for (int p = LREGS; p < CFG.fp_pregs; p++) m_free_fp.push_back(p);
  endtask

  // Micro-op generator
  function automatic int pick_lreg(bit narrow);
    if (narrow || $urandom_range(1, 0) == 1) return $urandom_range(7, 0);
    return $urandom_range(LREGS - 1, 0);
  endfunction

  function automatic dec_uop_t gen_uop();
    dec_uop_t uop;
    int       roll;
    bit       narrow;
    uop = '0;
    uop.valid = 1'b1;
    narrow = mode != M_RANDOM;
    roll = $urandom_range(99, 0);
    case (mode)
      M_SAME_REG, M_TWO_WRITERS, M_FORCED:
      uop.uclass = (roll < 70) ? UC_ALU : (roll < 80) ? UC_LOAD : (roll < 88) ? UC_STORE : UC_FPU;
      M_CKPT_SLOTS: uop.uclass = ((m_ftag % 7) == 3) ? UC_BRANCH : UC_ALU;
      M_TWO_CKPTS: uop.uclass = (roll < 40) ? UC_BRANCH : (roll < 50) ? UC_JALR : UC_ALU;
      M_THREE_CKPTS: begin
        if (patterns[gen_pattern][gen_pos]) uop.uclass = (roll < 70) ? UC_BRANCH : UC_JALR;
        else uop.uclass = (roll < 75) ? UC_ALU : (roll < 90) ? UC_LOAD : UC_FPU;
        gen_pos = (gen_pos + 1) % DEC_WIDTH;
        if (gen_pos == 0) gen_pattern = (gen_pattern + 1) % patterns.size();
      end
      M_SYS: uop.uclass = (roll < 15) ? UC_SYS : (roll < 90) ? UC_ALU : UC_FPU;
      M_DRAIN:
      uop.uclass = (roll < 4) ? UC_SYS : (roll < 80) ? UC_ALU : (roll < 90) ? UC_LOAD : UC_FPU;
      M_BIND:
      uop.uclass = (roll < 35) ? UC_BRANCH : (roll < 45) ? UC_JALR : (roll < 50) ? UC_SYS :
          (roll < 80) ? UC_ALU : (roll < 90) ? UC_LOAD : UC_STORE;
      default: begin
        uop.uclass = uclass_e'($urandom_range(12, 0));
      end
    endcase
    uop.func = FUNC_W'($urandom);
    uop.imm  = $urandom;
    uop.ftag = FTAG_W'(m_ftag);
    m_ftag++;
    uop.exc_valid = $urandom_range(99, 0) < 2;
    uop.exc_cause = CAUSE_W'($urandom);

    // Sources and destination by class
    case (uop.uclass)
      UC_FPU, UC_FDIV: begin
        for (int i = 0; i < NUM_SRC; i++) uop.src[i] = '{RC_FP, LREG_W'(pick_lreg(narrow))};
        if ($urandom_range(1, 0) == 0) uop.src[2] = '{RC_NONE, '0};
        uop.dst = '{RC_FP, LREG_W'(pick_lreg(narrow))};
      end
      UC_F2I: begin
        uop.src[0] = '{RC_FP, LREG_W'(pick_lreg(narrow))};
        uop.dst = '{RC_INT, LREG_W'(pick_lreg(narrow))};
      end
      UC_LOAD: begin
        uop.src[0] = '{RC_INT, LREG_W'(pick_lreg(narrow))};
        uop.dst = '{($urandom_range(1, 0) == 0) ? RC_INT : RC_FP, LREG_W'(pick_lreg(narrow))};
      end
      UC_STORE: begin
        uop.src[0] = '{RC_INT, LREG_W'(pick_lreg(narrow))};
        uop.src[1] = '{($urandom_range(1, 0) == 0) ? RC_INT : RC_FP, LREG_W'(pick_lreg(narrow))};
      end
      UC_BRANCH: begin
        uop.src[0] = '{RC_INT, LREG_W'(pick_lreg(narrow))};
        uop.src[1] = '{RC_INT, LREG_W'(pick_lreg(narrow))};
      end
      UC_NOP: ;
      default: begin
        uop.src[0] = '{RC_INT, LREG_W'(pick_lreg(narrow))};
        if ($urandom_range(1, 0) == 0) uop.src[1] = '{RC_INT, LREG_W'(pick_lreg(narrow))};
        if (uop.uclass != UC_JAL || $urandom_range(3, 0) != 0) begin
          uop.dst = '{RC_INT, LREG_W'(pick_lreg(narrow))};
        end
      end
    endcase

    // Read and rewrite one register in every micro-op
    if (mode == M_SAME_REG && uop.uclass == UC_ALU) begin
      uop.src[0] = '{RC_INT, LREG_W'(5)};
      uop.dst = '{RC_INT, LREG_W'(5)};
    end
    if (mode == M_SAME_REG && uop.uclass == UC_FPU) begin
      uop.src[1] = '{RC_FP, LREG_W'(5)};
      uop.dst = '{RC_FP, LREG_W'(5)};
    end
    if (mode == M_TWO_WRITERS && uop.dst.rclass != RC_NONE) begin
      uop.dst.idx = LREG_W'($urandom_range(8, 7));
    end

    // Mark some micro-ops as decode would, never one that takes its own checkpoint
    if (!class_takes_ckpt(uop.uclass) && $urandom_range(99, 0) <
        ((mode == M_CONST || mode == M_MOVE) ? 50 : 8)) begin
      add_mark(uop, narrow);
    end
    return uop;
  endfunction

  function automatic void add_mark(ref dec_uop_t uop, input bit narrow);
    int roll;
    bit fp;
    roll = $urandom_range(99, 0);
    if (mode == M_MOVE) roll = ($urandom_range(99, 0) < 70) ? 70 + $urandom_range(9, 0) : roll;
    fp = $urandom_range(2, 0) == 0;
    uop.exc_valid = 1'b0;
    uop.idiom.const_idx = CONST_IDX_W'($urandom);
    if (roll < 80) begin
      uop.uclass = fp ? UC_FPU : UC_ALU;
      uop.dst = '{fp ? RC_FP : RC_INT, LREG_W'(pick_lreg(narrow))};
      if (uop.dst.idx == 0 && !fp && $urandom_range(3, 0) != 0) uop.dst.idx = 1;
    end
    if (roll < 55) begin
      // Constant of the destination's file, now and then an index the file lacks
      uop.idiom.kind = ID_CONST;
      if ($urandom_range(9, 0) != 0) begin
        uop.idiom.const_idx = CONST_IDX_W'($urandom_range(fp ? FP_CONSTS - 1 : INT_CONSTS - 1, 0));
      end else begin
        uop.idiom.const_idx = CONST_IDX_W'($urandom_range(3, fp ? FP_CONSTS : INT_CONSTS));
      end
    end else if (roll < 70) begin
      // Copy of x0, which rename completes as constant 0 unless a later source
      // names a register, as when a decoder leaves x0 in source 0 of an ADD copy
      uop.idiom.kind = ID_MOVE;
      uop.src[0] = '{RC_INT, '0};
      if ($urandom_range(3, 0) != 0) begin
        uop.src[1] = ($urandom_range(1, 0) == 0) ? '{RC_INT, '0} : '{RC_NONE, '0};
        uop.src[2] = '{RC_NONE, '0};
      end else begin
        uop.src[1] = '{RC_INT, LREG_W'($urandom_range(LREGS - 1, 1))};
      end
    end else if (roll < 80) begin
      // Copy of a register, now and then of the other file, which executes
      uop.idiom.kind = ID_MOVE;
      uop.src[0] = '{fp ? RC_FP : RC_INT, LREG_W'(pick_lreg(narrow))};
      if ($urandom_range(9, 0) == 0) uop.src[0].rclass = fp ? RC_INT : RC_FP;
      if (uop.src[0].rclass == RC_INT && uop.src[0].idx == 0) uop.src[0].idx = 1;
      uop.src[1] = fp ? uop.src[0] : '{RC_INT, '0};
      uop.src[2] = '{RC_NONE, '0};
    end else begin
      // Mark on a micro-op whose destination is x0 or absent
      uop.idiom.kind = ($urandom_range(1, 0) == 0) ? ID_CONST : ID_MOVE;
      uop.uclass = UC_ALU;
      uop.dst = '{RC_NONE, '0};
      if ($urandom_range(1, 0) == 0) uop.dst.rclass = RC_INT;
      if (uop.idiom.kind == ID_MOVE) uop.src[0] = '{RC_INT, '0};
    end
  endfunction

  // Retire plan from the ROB model
  task automatic plan_retire();
    int budget;
    int ends;
    int last_ckpt;
    ret_count = 0;
    close_commit = 0;
    rob_all_retire_rt = '0;
    rob_all_commit_rt = '0;
    ends = 0;
    if (m_rob.size() == 0 || $urandom_range(99, 0) >= retire_pct) budget = 0;
    else budget = precise ? 1 : $urandom_range(DEC_WIDTH, 1);
    last_ckpt = -1;
    for (int e = 0; e < m_rob.size(); e++) if (m_rob[e].ckpt) last_ckpt = e;
    for (int e = 0; e < m_rob.size() && ret_count < budget; e++) begin
      if (!precise && e > last_ckpt) break;
      if (m_rob[e].ckpt && ends == MAX_REGION_ENDS) break;
      if (m_close_valid && e == m_rob.size() - 1 && ends == MAX_REGION_ENDS) break;
      rob_all_retire_rt[ret_count].valid = 1'b1;
      rob_all_retire_rt[ret_count].move = m_rob[e].move;
      if (m_rob[e].writes) begin
        rob_all_retire_rt[ret_count].dst = '{m_rob[e].cls ? RC_FP : RC_INT, PREG_W'(m_rob[e].preg)};
        rob_all_retire_rt[ret_count].dst_lreg = LREG_W'(m_rob[e].lreg);
        rob_all_retire_rt[ret_count].prev = PREG_W'(m_rob[e].prev);
      end
      if (m_rob[e].ckpt) begin
        rob_all_commit_rt.valid[ends] = 1'b1;
        rob_all_commit_rt.slot[ends]  = CKPT_W'(m_rob[e].slot);
        ends++;
      end
      ret_count++;
    end

    // An idle close arriving after its micro-op retired is committed by the ROB itself
    if (m_close_valid && ret_count == m_rob.size()) begin
      rob_all_commit_rt.valid[ends] = 1'b1;
      rob_all_commit_rt.slot[ends] = CKPT_W'(m_close_slot);
      close_commit = 1;
    end
  endtask

  // Restore plan: a live checkpoint after this cycle's commits, or the retirement map
  task automatic plan_restore();
    int committed;
    int choices[$];
    int roll;
    r_valid = 0;
    r_retire_map = 0;
    r_slot = 0;
    r_rob_keep = 0;
    rcv_all_restore_rs = '0;
    if (reset_restore_pending && since_reset >= 4 && ret_count == 0 &&
        rob_all_commit_rt.valid == '0 && m_slots[0] == 0) begin
      // Restore the reset map held in the committed slot soon after each reset
      reset_restore_pending = 0;
      cov_restore_reset_map++;
      r_valid = 1;
      r_slot = 0;
      r_rob_keep = 0;
      rcv_all_restore_rs.valid = 1'b1;
      rcv_all_restore_rs.slot = '0;
      rcv_all_restore_rs.kind = RK_INTERRUPT;
      rcv_all_restore_rs.flush_rob = flush_id(0);
      return;
    end
    if (aim_valid && !first_after_reset && !close_commit) begin
      int hit;
      bit queued;
      hit = -1;
      queued = 0;
      for (int e = 0; e < m_rob.size(); e++)
      if (m_rob[e].ckpt && m_rob[e].slot == aim_slot) hit = e;
      foreach (m_rn2[k]) if (m_rn2[k].ckpt && m_rn2[k].slot == aim_slot) queued = 1;
      if (hit >= ret_count) begin
        aim_valid = 0;
        cov_three_restore[aim_mask][aim_k]++;
        r_valid = 1;
        r_slot = aim_slot;
        r_rob_keep = hit + 1;
        rcv_all_restore_rs.valid = 1'b1;
        rcv_all_restore_rs.slot = CKPT_W'(aim_slot);
        rcv_all_restore_rs.kind = RK_MISPREDICT;
        rcv_all_restore_rs.flush_rob = flush_id(r_rob_keep);
        return;
      end
      if (!queued) aim_valid = 0;
    end
    if (aim_bind_valid && !first_after_reset && !close_commit) begin
      int hit;
      bit queued;
      hit = -1;
      queued = 0;
      for (int e = 0; e < m_rob.size(); e++) if (m_rob[e].id == aim_bind_id) hit = e;
      foreach (m_rn2[k]) if (m_rn2[k].id == aim_bind_id) queued = 1;
      if (hit >= ret_count) begin
        int committed;
        int owner;
        int bound;
        bound = m_rob[hit].bound;
        committed = m_slots[0];
        for (int k = 0; k < MAX_REGION_ENDS; k++) begin
          if (rob_all_commit_rt.valid[k]) committed = rob_all_commit_rt.slot[k];
        end
        owner = -1;
        for (int e = ret_count; e < hit; e++)
        if (m_rob[e].ckpt && m_rob[e].slot == bound) owner = e;
        if (owner < 0 && bound != committed) fail("bound slot of an aimed branch is not live");

        // Wait for the commit of the bound slot on half of the aims
        if (owner < 0 && precise) begin
          aim_bind_valid = 0;
        end else if ((owner < 0 || !aim_bind_wait) && $urandom_range(99, 0) < 30) begin
          aim_bind_valid = 0;
          if (owner < 0) cov_restore_bound_committed++;
          else cov_restore_bound_live++;
          r_valid = 1;
          r_slot = bound;
          r_rob_keep = (owner < 0) ? ret_count : owner + 1;
          rcv_all_restore_rs.valid = 1'b1;
          rcv_all_restore_rs.slot = CKPT_W'(bound);
          rcv_all_restore_rs.kind = RK_BOUND;
          rcv_all_restore_rs.flush_rob = flush_id(r_rob_keep);
          return;
        end
      end else if (!queued) begin
        aim_bind_valid = 0;
      end
    end
    if ($urandom_range(999, 0) >= restore_pct || first_after_reset || close_commit) return;
    committed = m_slots[0];
    for (int k = 0; k < MAX_REGION_ENDS; k++) begin
      if (rob_all_commit_rt.valid[k]) committed = rob_all_commit_rt.slot[k];
    end
    roll = $urandom_range(99, 0);
    r_valid = 1;
    if (roll < 15) begin
      r_retire_map = 1;
      r_slot = committed;
      r_rob_keep = ret_count;
    end else if (roll < 35 || (m_ckpt_from_ret[committed] && roll < 60)) begin
      r_slot = committed;
      r_rob_keep = ret_count;
    end else begin
      for (int e = ret_count; e < m_rob.size(); e++) if (m_rob[e].ckpt) choices.push_back(e);
      if (choices.size() == 0) begin
        r_slot = committed;
        r_rob_keep = ret_count;
      end else begin
        int e;
        e = choices[$urandom_range(choices.size()-1, 0)];
        r_slot = m_rob[e].slot;
        r_rob_keep = e + 1;
      end
    end
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.retire_map = r_retire_map;
    rcv_all_restore_rs.slot = CKPT_W'(r_retire_map ? 0 : r_slot);
    rcv_all_restore_rs.flush_rob = flush_id(r_rob_keep);

    // Kinds that recovery can send for each restore point
    if (r_retire_map) begin
      rcv_all_restore_rs.kind = pick_kind('{RK_TRAP, RK_INTERRUPT, RK_SERIAL, RK_REPLAY, RK_BOUND});
    end else if (r_slot == committed) begin
      rcv_all_restore_rs.kind = pick_kind(
          '{RK_EXCEPTION, RK_INTERRUPT, RK_SERIAL, RK_REPLAY, RK_BOUND});
    end else begin
      rcv_all_restore_rs.kind = pick_kind('{RK_MISPREDICT, RK_REPLAY, RK_BOUND});
    end
  endtask

  // Drive every input of the cycle
  task automatic drive_inputs();
    int true_free;
    bit region_open;

    plan_retire();
    plan_restore();

    arb_rat_stall_rn2 = $urandom_range(99, 0) < stall_pct;

    true_free = ROB_CAP - m_rob.size() - m_rn2.size();
    rob_rat_free_rn1 = (ROB_W + 1)'(true_free);
    // Keep the ROB short under precise retire so that pauses drain it
    if (mode == M_DRAIN && true_free != ROB_CAP) begin
      int occupied;
      occupied = ROB_CAP - true_free;
      rob_rat_free_rn1 = (ROB_W + 1)'((occupied < 40) ? 40 - occupied : 0);
    end

    // Understate the room only while something is allocated, because an empty ROB
    // always reports its full size
    if ($urandom_range(99, 0) >= room_pct && !first_after_reset && true_free != ROB_CAP) begin
      rob_rat_free_rn1 = (ROB_W + 1)'($urandom_range((true_free < 7) ? true_free : 7, 0));
    end
    dsp_rat_lq_free_rn1 = ($urandom_range(99, 0) < room_pct || first_after_reset) ?
        (LQ_W + 1)'(CFG.lq_entries) : (LQ_W + 1)'($urandom_range(3, 0));
    dsp_rat_sq_free_rn1 = ($urandom_range(99, 0) < room_pct || first_after_reset) ?
        (SQ_W + 1)'(CFG.sq_entries) : (SQ_W + 1)'($urandom_range(3, 0));

    // Retire waits on the open region when no checkpoint is in the ROB, except
    // under precise retire
    region_open = m_rob.size() != 0;
    foreach (m_rob[e]) if (m_rob[e].ckpt) region_open = 0;
    rob_rat_close_req_rt = !precise &&
        ((region_open && $urandom_range(99, 0) < close_pct) || $urandom_range(99, 0) < 2);

    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRC; i++) rdy_rat_ready_rn1[s][i] = $urandom_range(1, 0);
    end

    // Rotate the free lists and offer their first entries
    repeat ($urandom_range(
        5, 0
    )) begin
      if (m_free_int.size() > 0) m_free_int.push_back(m_free_int.pop_front());
      if (m_free_fp.size() > 0) m_free_fp.push_back(m_free_fp.pop_front());
    end
    for (int s = 0; s < DEC_WIDTH; s++) begin
      pick_int_ok[s] = s < m_free_int.size();
      pick_fp_ok[s] = s < m_free_fp.size();
      pick_int[s] = pick_int_ok[s] ? PREG_W'(m_free_int[s]) : '0;
      pick_fp[s] = pick_fp_ok[s] ? PREG_W'(m_free_fp[s]) : '0;
      pick_fail[s] = $urandom_range(99, 0) < fail_pct && !first_after_reset;
      pick_noise[s] = PREG_W'($urandom);
    end

    // Present the oldest six of the stream, sometimes fewer
    while (stream.size() < DEC_WIDTH) stream.push_back(gen_uop());
    dq_rat_head_rn1 = '0;
    begin
      int present;
      present = ($urandom_range(99, 0) < 85) ? DEC_WIDTH : $urandom_range(DEC_WIDTH, 0);
      if (first_after_reset || mode == M_THREE_CKPTS) present = DEC_WIDTH;

      // Hold a pattern group until three slots are free, because its branches would bind
      if (mode == M_THREE_CKPTS && !first_after_reset && SLOTS - m_slots.size() + $countones(
              rob_all_commit_rt.valid
          ) < MAX_CKPT_PER_GROUP) begin
        present = 0;
      end

      // Pause the stream now and then under precise retire so the ROB drains
      if (pause > 0) pause--;
      else if (precise && $urandom_range(99, 0) < 3) pause = 80;
      if (pause > 0 && !first_after_reset) present = 0;
      for (int s = 0; s < present; s++) dq_rat_head_rn1[s] = stream[s];
    end
  endtask

  task automatic drive_idle();
    dq_rat_head_rn1 = '0;
    pick_int = '0;
    pick_fp = '0;
    pick_int_ok = '0;
    pick_fp_ok = '0;
    pick_fail = '0;
    pick_noise = '0;
    rdy_rat_ready_rn1 = '0;
    rob_rat_free_rn1 = '0;
    dsp_rat_lq_free_rn1 = '0;
    dsp_rat_sq_free_rn1 = '0;
    arb_rat_stall_rn2 = 1'b0;
    rob_rat_close_req_rt = 1'b0;
    rob_all_retire_rt = '0;
    rob_all_commit_rt = '0;
    rcv_all_restore_rs = '0;
  endtask

  // Compare the maps inside the DUT with the reference
  task automatic check_map(string what, logic [1:0][LREGS-1:0][PREG_W-1:0] dut_map, map_t ref_map);
    for (int c = 0; c < 2; c++) begin
      for (int l = 0; l < LREGS; l++) begin
        if (int'(dut_map[c][l]) != ref_map[c][l]) begin
          fail(
              $sformatf(
              "%s class %0d x%0d: got p%0d, expected p%0d", what, c, l, dut_map[c][l], ref_map[c][l]
              ));
        end
      end
    end
  endtask

  // Compare the per-bank name counts with the reference retirement map
  task automatic check_names();
    for (int b = 0; b < NUM_BANKS; b++) begin
      int names[2];
      names = '{0, 0};
      for (int c = 0; c < 2; c++) begin
        for (int l = 0; l < LREGS; l++) begin
          if (!is_const(c, m_ret[c][l]) && m_ret[c][l] % NUM_BANKS == b) names[c]++;
        end
      end
      if (int'(rat_fl_int_names_rt[b]) != names[0] || int'(rat_fl_fp_names_rt[b]) != names[1]) begin
        fail($sformatf("bank %0d names: got int %0d FP %0d, expected %0d %0d", b,
                       rat_fl_int_names_rt[b], rat_fl_fp_names_rt[b], names[0], names[1]));
      end
    end
  endtask

  task automatic check_group(int s, ren_uop_t got, ren_uop_t exp);
    string where;
    where = $sformatf("RN2 slot %0d (ftag %0d)", s, exp.ftag);
    if (got.valid != exp.valid)
      fail($sformatf("%s valid %0b, expected %0b", where, got.valid, exp.valid));
    if (!exp.valid) return;
    if (got.elim != exp.elim)
      fail($sformatf("%s elim %0b, expected %0b", where, got.elim, exp.elim));
    if (got.move != exp.move || got.move_ready != exp.move_ready)
      fail($sformatf("%s move %0b ready %0b, expected %0b %0b", where, got.move, got.move_ready,
                     exp.move, exp.move_ready));
    if (got.uclass != exp.uclass || got.func != exp.func || got.imm != exp.imm ||
        got.ftag != exp.ftag || got.exc_valid != exp.exc_valid || got.exc_cause != exp.exc_cause)
      fail($sformatf("%s payload differs", where));
    for (int i = 0; i < NUM_SRC; i++) begin
      if (got.src[i] != exp.src[i]) begin
        fail($sformatf(
             "%s src %0d: got class %0d p%0d zero %0b ready %0b, expected %0d p%0d %0b %0b",
             where,
             i,
             got.src[i].tag.rclass,
             got.src[i].tag.idx,
             got.src[i].zero,
             got.src[i].ready,
             exp.src[i].tag.rclass,
             exp.src[i].tag.idx,
             exp.src[i].zero,
             exp.src[i].ready
             ));
      end
    end
    if (got.dst != exp.dst || got.dst_lreg != exp.dst_lreg) begin
      fail($sformatf(
           "%s dst: got class %0d p%0d x%0d, expected %0d p%0d x%0d",
           where,
           got.dst.rclass,
           got.dst.idx,
           got.dst_lreg,
           exp.dst.rclass,
           exp.dst.idx,
           exp.dst_lreg
           ));
    end
    if (got.prev != exp.prev) begin
      fail($sformatf("%s previous mapping: got p%0d, expected p%0d", where, got.prev, exp.prev));
    end
    if (got.ckpt_valid != exp.ckpt_valid || (exp.ckpt_valid && got.ckpt != exp.ckpt)) begin
      fail($sformatf(
           "%s checkpoint: got %0b slot %0d, expected %0b slot %0d",
           where,
           got.ckpt_valid,
           got.ckpt,
           exp.ckpt_valid,
           exp.ckpt
           ));
    end
    if (got.bound != exp.bound) begin
      fail($sformatf("%s bound: got %0d, expected %0d", where, got.bound, exp.bound));
    end
    if (got.bound_pt != exp.bound_pt) begin
      fail($sformatf(
           "%s restart point: got committed %0b ROB %0b:%0d at %0b ftag %0d, expected %0b %0b:%0d %0b %0d",
           where,
           got.bound_pt.committed,
           got.bound_pt.rob.wrap,
           got.bound_pt.rob.idx,
           got.bound_pt.at,
           got.bound_pt.ftag,
           exp.bound_pt.committed,
           exp.bound_pt.rob.wrap,
           exp.bound_pt.rob.idx,
           exp.bound_pt.at,
           exp.bound_pt.ftag
           ));
    end
    if (got.rob != '0 || got.lq != '0 || got.sq != '0)
      fail($sformatf("%s ROB or LSQ field set", where));
  endtask

  // Reference step for one cycle: check the outputs, then advance to the clock edge
  task automatic model_step();
    bit      rn2_busy;
    bit      fire;
    bit      drained;
    int      region;
    bit      sys_wait;
    int      take;
    int      ckpt_free;
    int      loads;
    int      stores;
    int      ckpts;
    bit      need      [DEC_WIDTH];
    bit      binds     [DEC_WIDTH];
    bit      forced    [DEC_WIDTH];
    bit      close;
    rclass_e req       [DEC_WIDTH];
    bit      avail     [DEC_WIDTH];
    bit      ok;

    // Registered outputs
    if (int'(rat_rcv_committed_rt) != m_slots[0]) begin
      fail($sformatf("committed slot %0d, expected %0d", rat_rcv_committed_rt, m_slots[0]));
    end
    check_points();
    if (rat_rob_close_rn2.valid != m_close_valid ||
        (m_close_valid && int'(rat_rob_close_rn2.slot) != m_close_slot)) begin
      fail($sformatf(
           "close %0b slot %0d, expected %0b slot %0d",
           rat_rob_close_rn2.valid,
           rat_rob_close_rn2.slot,
           m_close_valid,
           m_close_slot
           ));
    end
    check_map("retirement map", u_rat.rat_retire_q, m_ret);
    check_names();
    if (m_rn2.size() == 0) check_map("speculative map", u_rat.rat_spec_q, m_map);

    // Freelist requests
    for (int s = 0; s < DEC_WIDTH; s++) begin
      dec_uop_t uop;
      uop = dq_rat_head_rn1[s];
      req[s] = RC_NONE;
      if (uop.valid && uop.dst.rclass == RC_FP) req[s] = RC_FP;
      if (uop.valid && uop.dst.rclass == RC_INT && uop.dst.idx != 0) req[s] = RC_INT;
      if (const_tag(uop) >= 0 || move_elim(s)) req[s] = RC_NONE;
      if (rat_fl_req_rn1[s] != req[s]) begin
        fail($sformatf("slot %0d request class %0d, expected %0d", s, rat_fl_req_rn1[s], req[s]));
      end
    end
    ok = 1;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (req[s] == RC_INT) ok &= pick_int_ok[s] && !pick_fail[s];
      if (req[s] == RC_FP) ok &= pick_fp_ok[s] && !pick_fail[s];
      avail[s] = (req[s] == RC_NONE) || ok;
    end

    // Prefix decision
    rn2_busy = m_rn2.size() != 0;
    fire = rn2_busy && !arb_rat_stall_rn2 && !r_valid;
    drained = !rn2_busy && int'(rob_rat_free_rn1) == ROB_CAP;
    region = drained ? 0 : m_region;
    if (drained && m_region != 0) cov_drained_open++;
    ckpt_free = SLOTS - m_slots.size();

    // Count the slots that this cycle's commit returns to rename
    for (int k = 0; k < ret_count && k < m_rob.size(); k++) if (m_rob[k].ckpt) ckpt_free++;
    if (close_commit) ckpt_free++;
    sys_wait = dq_rat_head_rn1[0].valid && dq_rat_head_rn1[0].uclass == UC_SYS && region != 0;
    take = 0;
    loads = 0;
    stores = 0;
    ckpts = 0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      need[s]   = 0;
      binds[s]  = 0;
      forced[s] = 0;
    end
    if (!r_valid && (!rn2_busy || !arb_rat_stall_rn2) && !sys_wait) begin
      int run;
      int limit;
      int branch_ckpts;
      bit bound_seen;
      run = region;
      limit = (ckpt_free < MAX_CKPT_PER_GROUP) ? ckpt_free : MAX_CKPT_PER_GROUP;
      branch_ckpts = 0;
      bound_seen = 0;
      for (int s = 0; s < DEC_WIDTH; s++) begin
        dec_uop_t uop;
        bit       branch;
        bit       serial;
        bit       at_cap;
        uop = dq_rat_head_rn1[s];
        if (!uop.valid) break;

        // Branches take a free slot or bind, the other takers wait for one
        branch = uop.uclass inside {UC_BRANCH, UC_JALR};
        serial = uop.uclass == UC_SYS || (s + 1 < DEC_WIDTH && dq_rat_head_rn1[s+1].valid &&
                                          dq_rat_head_rn1[s+1].uclass == UC_SYS);
        at_cap = run + 1 == CFG.region_max;
        forced[s] = at_cap && !branch && !serial;
        if (!avail[s]) break;
        if (serial || at_cap || rob_rat_close_req_rt) begin
          if (ckpts + 1 > limit) begin
            if (ckpts == 2 && ckpt_free == 2) cov_three_two_free++;
            if (ckpt_free == ckpts && !rob_rat_close_req_rt) begin
              if (serial) cov_sys_held++;
              else cov_forced_held++;
              if (bound_seen) cov_bind_then_held++;
            end
            break;
          end
          need[s] = serial || at_cap || branch;
        end else if (branch) begin
          need[s]  = ckpts < limit;
          binds[s] = !need[s];
          branch_ckpts += need[s];
        end
        if (binds[s]) begin
          bound_seen = 1;
          if (branch_ckpts == MAX_CKPT_PER_GROUP && ckpt_free > MAX_CKPT_PER_GROUP) begin
            cov_bind_fourth++;
          end
          if (ckpts == 0) cov_bind_no_slot++;
          else if (ckpts == ckpt_free) cov_bind_ran_out++;
        end
        if (s + 1 > int'(rob_rat_free_rn1) + ret_count) break;
        if (uop.uclass == UC_LOAD && loads + 1 > int'(dsp_rat_lq_free_rn1)) break;
        if (uop.uclass == UC_STORE && stores + 1 > int'(dsp_rat_sq_free_rn1)) break;
        if (uop.uclass == UC_LOAD) loads++;
        if (uop.uclass == UC_STORE) stores++;
        if (need[s]) ckpts++;
        run = need[s] ? 0 : run + 1;
        take++;
      end
      if (take > 0 && rob_rat_close_req_rt && !need[take-1]) begin
        need[take-1] = 1;
        cov_close_req++;
      end
    end
    if (int'(rat_dq_take_rn1) != take) begin
      fail($sformatf("take %0d, expected %0d", rat_dq_take_rn1, take));
    end
    if (ckpts > SLOTS - m_slots.size()) cov_slot_reuse++;
    begin
      int taken_ckpts;
      taken_ckpts = 0;
      for (int s = 0; s < take; s++) taken_ckpts += need[s];
      if (taken_ckpts == 3 && taken_ckpts > SLOTS - m_slots.size()) cov_three_reuse++;
    end
    if (take > int'(rob_rat_free_rn1)) cov_rob_reuse++;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (rat_fl_take_rn1[s] != (s < take)) fail($sformatf("freelist take slot %0d", s));
      if (rat_perf_const_rn1[s] != (s < take && const_tag(dq_rat_head_rn1[s]) >= 0)) begin
        fail($sformatf("slot %0d constant count %0b", s, rat_perf_const_rn1[s]));
      end
      if (rat_perf_move_rn1[s] != (s < take && move_elim(s))) begin
        fail($sformatf("slot %0d move count %0b", s, rat_perf_move_rn1[s]));
      end
      if (s < take && is_copy(dq_rat_head_rn1[s]) && copy_blocked(s)) cov_move_exec++;
      if (rat_perf_move_exec_rn1[s] != (s < take && is_copy(dq_rat_head_rn1[s]) && copy_blocked(s)))
      begin
        fail($sformatf("slot %0d executed-move count %0b", s, rat_perf_move_exec_rn1[s]));
      end
    end

    // No close while the ROB reports that this cycle retires its last micro-op
    close = !r_valid && !rn2_busy && take == 0 && region != 0 && ckpt_free > 0 &&
        (rob_rat_close_req_rt || sys_wait) && int'(rob_rat_free_rn1) + ret_count != ROB_CAP;

    // Retire in this cycle. A previous mapping is freed once the retirement map
    // no longer names it, as the share counts decide.
    begin
      int gone[$];
      int gone_cls[$];
      for (int k = 0; k < ret_count; k++) begin
        rob_ent_t ent;
        ent = m_rob.pop_front();
        if (ent.writes) begin
          m_ret[ent.cls][ent.lreg] = ent.preg;
          if (is_const(ent.cls, ent.prev)) cov_const_retire_prev++;
          gone.push_back(ent.prev);
          gone_cls.push_back(ent.cls);
        end
        if (ent.ckpt) begin
          if (m_slots.size() < 2 || m_slots[1] != ent.slot) fail("commit out of ring order");
          void'(m_slots.pop_front());
          commit_point();
        end
      end
      foreach (gone[k]) begin
        bit named;
        bit seen;
        named = 0;
        seen = 0;
        for (int l = 0; l < LREGS; l++) if (m_ret[gone_cls[k]][l] == gone[k]) named = 1;
        for (int j = 0; j < k; j++) if (gone[j] == gone[k] && gone_cls[j] == gone_cls[k]) seen = 1;
        if (named && !seen && !is_const(gone_cls[k], gone[k])) cov_move_shared_free++;
        if (!named && !seen) free_preg(gone_cls[k], gone[k]);
      end
    end
    if (r_valid) r_rob_keep -= ret_count;

    // Idle close reaches the ROB in the cycle after its decision
    if (close_commit) begin
      if (m_slots.size() < 2 || m_slots[1] != m_close_slot) fail("close commit out of ring order");
      void'(m_slots.pop_front());
      commit_point();
    end
    if (m_close_valid && !r_valid) begin
      if (!close_commit) begin
        if (m_rob.size() == 0) fail("close with an empty ROB");
        m_rob[$].ckpt = 1;
        m_rob[$].slot = m_close_slot;
      end
      m_ckpt[m_close_slot] = m_map;
      m_ckpt_from_ret[m_close_slot] = 0;
    end
    m_close_valid = 0;

    // The RN2 group leaves or is flushed
    if (fire) begin
      if (m_cp_wait) begin
        m_cp_wait = 0;
        m_cp_at = 1;
        m_cp_ftag = m_rn2[0].ftag;
      end
      foreach (m_rn2[k]) begin
        m_rn2[k].rob = m_tail;
        m_last_rob = m_tail;
        m_last_ftag = m_rn2[k].ftag;
        m_tail = rob_add(m_tail, 1, ROB_CAP);
        m_rob.push_back(m_rn2[k]);
      end
      m_rn2.delete();
      for (int s = 0; s < DEC_WIDTH; s++) m_rn2_exp[s] = '0;
    end

    if (r_valid) begin
      apply_restore(rn2_busy);
      return;
    end

    if (take > 0) begin
      apply_take(take, need, binds, forced, region, rn2_busy ? m_rn2_seq : 0);
    end else if (close) begin
      m_close_valid = 1;
      m_close_slot  = slot_next(m_slots[$]);
      m_slots.push_back(m_close_slot);
      m_point_rob[m_close_slot] = m_last_rob;
      m_point_ftag[m_close_slot] = m_last_ftag;
      m_region = 0;
      if (sys_wait) cov_sys_close++;
      else cov_close_req++;
    end else begin
      m_region = region;
    end
  endtask

  function automatic bit map_names_const(map_t map);
    for (int c = 0; c < 2; c++) begin
      for (int l = 0; l < LREGS; l++) if (is_const(c, map[c][l])) return 1;
    end
    return 0;
  endfunction

  task automatic apply_restore(bit rn2_busy);
    if (rn2_busy && !arb_rat_stall_rn2) cov_restore_fire++;
    m_tail = rcv_all_restore_rs.flush_rob;

    // The trap handler or the retirement map restarts at the next micro-op decoded
    if (r_retire_map || rcv_all_restore_rs.kind inside {RK_TRAP, RK_INTERRUPT}) begin
      m_cp_wait = 1;
      m_cp_cause = r_retire_map ? CP_RETIRE_MAP : CP_TRAP;
    end
    if (r_retire_map) begin
      cov_restore_retire_map++;
      if (map_names_const(m_ret)) cov_const_restore_retire_map++;
      m_map = m_ret;
      m_ckpt[m_slots[0]] = m_ret;
      m_ckpt_from_ret[m_slots[0]] = 1;
    end else begin
      if (r_slot == m_slots[0]) begin
        cov_restore_committed++;
        if (m_ckpt_from_ret[r_slot]) cov_restore_after_retire_map++;
      end else begin
        cov_restore_live++;
      end
      if (map_names_const(m_ckpt[r_slot])) cov_const_restore_ckpt++;
      m_map = m_ckpt[r_slot];
    end

    // Return the registers of flushed micro-ops
    while (m_rob.size() > r_rob_keep) begin
      rob_ent_t ent;
      ent = m_rob.pop_back();
      if (ent.elim) cov_const_flushed++;
      if (ent.writes && !ent.move) free_preg(ent.cls, ent.preg);
    end
    foreach (m_rn2[k]) begin
      if (m_rn2[k].elim) cov_const_flushed++;
      if (m_rn2[k].writes && !m_rn2[k].move) free_preg(m_rn2[k].cls, m_rn2[k].preg);
    end
    m_rn2.delete();
    for (int s = 0; s < DEC_WIDTH; s++) m_rn2_exp[s] = '0;

    // Free every younger slot
    while (m_slots[$] != (r_retire_map ? m_slots[0] : r_slot)) void'(m_slots.pop_back());
    for (int c = 0; c < 2; c++) for (int l = 0; l < LREGS; l++) m_writer[c][l] = 0;
    m_region = 0;
    stream.delete();
    gen_pos = 0;
  endtask

  task automatic apply_take(int take, bit need[DEC_WIDTH], bit binds[DEC_WIDTH],
                            bit forced[DEC_WIDTH], int region, int rn2_seq);
    int run;
    int seq;
    int group_ckpts;
    int ckpt_mask;
    int ckpt_slots[$];
    bit written[2][LREGS];
    bit two_writers;
    seq = m_seq++;
    run = region;
    group_ckpts = 0;
    ckpt_mask = 0;
    two_writers = 0;
    for (int c = 0; c < 2; c++) for (int l = 0; l < LREGS; l++) written[c][l] = 0;

    for (int s = 0; s < take; s++) begin
      dec_uop_t uop;
      ren_uop_t exp;
      rob_ent_t ent;
      bit       is_move;
      bit       src_dep[NUM_SRC];
      int       src_inherit[NUM_SRC];
      uop = stream.pop_front();
      exp = '0;
      exp.valid = 1'b1;
      exp.uclass = uop.uclass;
      exp.func = uop.func;
      exp.imm = uop.imm;
      exp.ftag = uop.ftag;
      exp.exc_valid = uop.exc_valid;
      exp.exc_cause = uop.exc_cause;

      // Sources. Only an allocating writer in the group or in RN2 makes a
      // source wait, and a source that reaches a register through a move in
      // RN2 takes that move's snoop state.
      is_move = move_elim(s);
      for (int i = 0; i < NUM_SRC; i++) begin
        areg_t                src;
        int                   c;
        logic [DEC_WIDTH-1:0] inherit;
        src = uop.src[i];
        c   = cls_of(src.rclass);
        inherit = '0;
        src_dep[i] = 0;
        src_inherit[i] = -1;
        if (src.rclass == RC_NONE || (src.rclass == RC_INT && src.idx == 0)) begin
          exp.src[i] = '{tag: '{RC_NONE, '0}, zero: 1'b1, ready: 1'b1};
        end else begin
          bit dep;
          bit in_group;
          bit in_rn2;
          bit named_const;
          in_group = m_writer[c][src.idx] == seq;
          in_rn2 = !in_group && rn2_seq != 0 && m_writer[c][src.idx] == rn2_seq;
          named_const = is_const(c, m_map[c][src.idx]);
          dep = 0;
          if (in_group && m_wkind[c][src.idx] == W_ALLOC) dep = 1;
          if (in_group && m_wkind[c][src.idx] == W_MOVE) begin
            dep = m_wsrc_dep[c][src.idx];
            src_inherit[i] = m_wsrc_inherit[c][src.idx];
            cov_move_read_group++;
          end
          if (in_rn2 && m_wkind[c][src.idx] == W_ALLOC) dep = 1;
          if (in_rn2 && m_wkind[c][src.idx] == W_MOVE && !named_const) begin
            src_inherit[i] = m_wslot[c][src.idx];
            cov_move_read_rn2++;
          end
          if (in_rn2) cov_same_reg_rn2++;
          if (named_const && in_group) cov_const_read_group++;
          else if (named_const && in_rn2) cov_const_read_rn2++;
          else if (named_const) cov_const_read_map++;
          src_dep[i] = dep;
          exp.src[i].tag   = '{src.rclass, PREG_W'(m_map[c][src.idx])};
          exp.src[i].zero  = 1'b0;
          exp.src[i].ready = named_const || (!dep && rdy_rat_ready_rn1[s][i]);
        end
        if (src_inherit[i] >= 0) inherit[src_inherit[i]] = 1'b1;
        if (const_tag(uop) >= 0 || (is_move && i != 0)) inherit = '0;
        if (src_inherit[i] >= 0 && inherit != '0) cov_move_inherit++;
        if (rat_rdy_inherit_rn1[s][i] != inherit) begin
          fail($sformatf("inherit slot %0d src %0d: got %b, expected %b", s, i,
                         rat_rdy_inherit_rn1[s][i], inherit));
        end
        if (rat_rdy_src_rn1[s][i] != exp.src[i].tag) begin
          fail($sformatf(
               "ready lookup slot %0d src %0d: got class %0d p%0d, expected %0d p%0d",
               s,
               i,
               rat_rdy_src_rn1[s][i].rclass,
               rat_rdy_src_rn1[s][i].idx,
               exp.src[i].tag.rclass,
               exp.src[i].tag.idx
               ));
        end
      end

      // Destination
      ent = '{default: 0};
      ent.sys = uop.uclass == UC_SYS;
      ent.ftag = uop.ftag;
      note_mark(uop);
      if (uop.dst.rclass == RC_FP || (uop.dst.rclass == RC_INT && uop.dst.idx != 0)) begin
        int c;
        c = cls_of(uop.dst.rclass);
        ent.writes = 1;
        ent.cls = c;
        ent.lreg = uop.dst.idx;
        ent.prev = m_map[c][uop.dst.idx];
        ent.elim = const_tag(uop) >= 0 || is_move;
        ent.move = is_move;
        if (const_tag(uop) >= 0) ent.preg = const_tag(uop);
        if (is_move) begin
          ent.preg = m_map[c][uop.src[0].idx];
          exp.move = 1'b1;
          exp.move_ready = exp.src[0].ready;
          cov_move_elim[c]++;
          if (is_const(c, ent.preg)) cov_move_const++;
          if (m_writer[c][uop.src[0].idx] == rn2_seq && rn2_seq != 0 &&
              m_wkind[c][uop.src[0].idx] == W_MOVE)
            cov_move_chain_groups++;
        end
        if (m_writer[c][uop.dst.idx] != 0 && m_wkind[c][uop.dst.idx] == W_MOVE &&
            (m_writer[c][uop.dst.idx] == seq || m_writer[c][uop.dst.idx] == rn2_seq))
          cov_move_prev++;
        if (ent.elim) begin
          for (int i = 0; i < NUM_SRC; i++) begin
            exp.src[i] = '{tag: '{RC_NONE, '0}, zero: 1'b1, ready: 1'b1};
          end
        end
        else ent.preg = (c == 1) ? int'(pick_fp[s]) : int'(pick_int[s]);
        if (is_const(c, ent.prev)) begin
          cov_const_prev++;
          if (m_writer[c][uop.dst.idx] == seq) cov_const_prev_group++;
        end
        if (written[c][uop.dst.idx]) two_writers = 1;
        written[c][uop.dst.idx] = 1;
        m_map[c][uop.dst.idx] = ent.preg;
        m_writer[c][uop.dst.idx] = seq;
        m_wkind[c][uop.dst.idx] = is_move ? W_MOVE : ent.elim ? W_CONST : W_ALLOC;
        m_wslot[c][uop.dst.idx] = s;
        m_wsrc_dep[c][uop.dst.idx] = src_dep[0];
        m_wsrc_inherit[c][uop.dst.idx] = src_inherit[0];
        if (!ent.elim && c == 1) remove_free(m_free_fp, ent.preg);
        if (!ent.elim && c == 0) remove_free(m_free_int, ent.preg);
        exp.elim = ent.elim;
        exp.dst = '{uop.dst.rclass, PREG_W'(ent.preg)};
        exp.dst_lreg = uop.dst.idx;
        exp.prev = PREG_W'(ent.prev);
      end

      // Checkpoint and bound
      ent.id = renamed;
      ent.bound = m_slots[$];
      ent.binds = binds[s];
      exp.bound = CKPT_W'(m_slots[$]);
      if (int'(rat_fl_bound_rn1[s]) != m_slots[$]) begin
        fail($sformatf("slot %0d bound %0d, expected %0d", s, rat_fl_bound_rn1[s], m_slots[$]));
      end
      if (need[s]) begin
        ent.ckpt = 1;
        ent.slot = slot_next(m_slots[$]);
        m_slots.push_back(ent.slot);
        m_ckpt[ent.slot] = m_map;
        m_ckpt_from_ret[ent.slot] = 0;
        m_point_rob[ent.slot] = rob_add(m_tail, s, ROB_CAP);
        m_point_ftag[ent.slot] = uop.ftag;
        exp.ckpt_valid = 1'b1;
        exp.ckpt = CKPT_W'(ent.slot);
        cov_ckpt_slot[s]++;
        group_ckpts++;
        ckpt_mask |= 1 << s;
        ckpt_slots.push_back(ent.slot);
        if (forced[s]) cov_forced++;
        if (ent.elim) cov_const_ckpt++;
      end
      if (ent.sys) begin
        if (s > 0) cov_sys_after_ckpt++;
      end
      if (binds[s] && mode == M_BIND && !aim_bind_valid && $urandom_range(99, 0) < 50) begin
        aim_bind_valid = 1;
        aim_bind_wait = $urandom_range(1, 0);
        aim_bind_id = ent.id;
      end
      run = need[s] ? 0 : run + 1;
      m_rn2_exp[s] = exp;
      m_rn2.push_back(ent);
      renamed++;
    end
    for (int s = take; s < DEC_WIDTH; s++) m_rn2_exp[s] = '0;
    m_region = run;
    if (group_ckpts == 2) cov_two_ckpts++;

    // Aim a restore at one of the three, the one this pattern has restored least
    if (group_ckpts == 3) begin
      cov_three_ckpts++;
      if (!cov_three_pattern.exists(ckpt_mask)) begin
        cov_three_pattern[ckpt_mask] = 0;
        for (int k = 0; k < 3; k++) cov_three_restore[ckpt_mask][k] = 0;
      end
      cov_three_pattern[ckpt_mask]++;
      if (mode == M_THREE_CKPTS && !aim_valid && $urandom_range(99, 0) < 60) begin
        aim_k = 0;
        for (int k = 1; k < 3; k++) begin
          if (cov_three_restore[ckpt_mask][k] < cov_three_restore[ckpt_mask][aim_k]) aim_k = k;
        end
        aim_valid = 1;
        aim_mask  = ckpt_mask;
        aim_slot  = ckpt_slots[aim_k];
      end
    end
    if (two_writers) cov_two_writers++;
    m_rn2_seq = seq;
  endtask

  // Count the marks that a taken micro-op carries
  task automatic note_mark(dec_uop_t uop);
    bit renamed;
    renamed = uop.dst.rclass == RC_FP || (uop.dst.rclass == RC_INT && uop.dst.idx != 0);
    if (uop.idiom.kind == ID_NONE) return;
    if (!renamed) cov_ignored_dst++;
    else if (uop.idiom.kind == ID_MOVE && const_tag(uop) >= 0)
      cov_zero_move[cls_of(uop.dst.rclass)]++;
    else if (is_copy(uop)) return;
    else if (uop.idiom.kind == ID_MOVE && uop.src[0].rclass != uop.dst.rclass) cov_move_class++;
    else if (uop.idiom.kind == ID_MOVE) cov_ignored_move++;
    else if (const_tag(uop) < 0) cov_ignored_index++;
    else cov_const_kind[cls_of(uop.dst.rclass)][uop.idiom.const_idx]++;
  endtask

  // The committed checkpoint takes the restart point of the slot that retired
  task automatic commit_point();
    m_cp_wait = 0;
    m_cp_at = 0;
    m_cp_ftag = m_point_ftag[m_slots[0]];
  endtask

  // Expected restart point of a slot: the micro-op that took it, or for the committed slot
  // the committed restart point, which the first group after a restart learns from its own
  // first micro-op
  function automatic bound_pt_t expected_point(int slot);
    bound_pt_t point;
    point = '0;
    if (slot == m_slots[0]) begin
      point.committed = 1'b1;
      point.at = m_cp_wait || m_cp_at;
      point.ftag = m_cp_wait ? m_rn2_exp[0].ftag : m_cp_ftag;
    end else begin
      point.rob  = m_point_rob[slot];
      point.ftag = m_point_ftag[slot];
    end
    return point;
  endfunction

  // Check the RN2 group with the restart points of its bound slots
  task automatic check_points();
    for (int s = 0; s < DEC_WIDTH; s++) begin
      ren_uop_t exp;
      bit       in_group;
      exp = m_rn2_exp[s];
      in_group = 0;
      for (int j = 0; j < s; j++) in_group |= m_rn2_exp[j].ckpt_valid && m_rn2_exp[j].ckpt == exp.bound;
      if (exp.valid) begin
        exp.bound_pt = expected_point(int'(exp.bound));
        if (exp.uclass inside {UC_BRANCH, UC_JALR} && !exp.ckpt_valid) begin
          if (in_group) cov_pt_branch_group++;
          else if (int'(exp.bound) != m_slots[0]) cov_pt_branch_older++;
        end
        if (int'(exp.bound) == m_slots[0] && m_cp_wait) begin
          if (cov_pt_wait.exists(m_cp_cause)) cov_pt_wait[m_cp_cause]++;
          else cov_pt_wait[m_cp_cause] = 1;
          if (s > 0) cov_pt_wait_later++;
        end
        if (int'(exp.bound) == m_slots[0] && !m_cp_wait) begin
          if (m_cp_at) cov_pt_learned++;
          else cov_pt_retired++;
        end
      end
      check_group(s, rat_all_group_rn2[s], exp);
    end
  endtask

  task automatic remove_free(ref int list[$], input int preg);
    int idx[$];
    idx = list.find_first_index(x) with (x == preg);
    if (idx.size() == 0) fail($sformatf("register p%0d offered but not free", preg));
    list.delete(idx[0]);
  endtask

  // Environment per mode
  task automatic set_mode(mode_e next);
    mode = next;
    precise = 0;
    stall_pct = 20;
    room_pct = 90;
    restore_pct = 8;
    retire_pct = 80;
    close_pct = 60;
    fail_pct = 3;
    case (mode)
      M_SAME_REG, M_TWO_WRITERS, M_CKPT_SLOTS, M_TWO_CKPTS, M_THREE_CKPTS: begin
        stall_pct = 5;
        room_pct = 100;
        restore_pct = 3;
        fail_pct = 0;
      end
      M_FORCED: begin
        stall_pct = 5;
        room_pct = 100;
        restore_pct = 1;
        close_pct = 0;
        fail_pct = 0;
      end
      M_SYS: begin
        restore_pct = 5;
      end
      M_RESTORE: begin
        restore_pct = 60;
        precise = $urandom_range(1, 0);
      end
      M_DRAIN: begin
        restore_pct = 2;
        precise = 1;
      end
      M_BIND: begin
        stall_pct = 5;
        room_pct = 100;
        restore_pct = 2;
        retire_pct = 25;
        fail_pct = 0;
      end
      M_CONST: begin
        stall_pct = 30;
        restore_pct = 20;
      end
      M_MOVE: begin
        stall_pct = 30;
        restore_pct = 10;
      end
      default: ;
    endcase
    if (precise) $display("[rename] cycle %0d: phase %s with precise retire", cycle, mode.name());
    else $display("[rename] cycle %0d: phase %s", cycle, mode.name());
  endtask

  always @(posedge rst_n) first_after_reset = 1;

  initial begin
    mode_e order[$];
    done = 0;
    cycle = 0;
    renamed = 0;
    m_ftag = 0;
    mode = M_RANDOM;
    for (int m = 0; m < (1 << DEC_WIDTH); m++) if ($countones(m) == 3) patterns.push_back(m);
    gen_pattern = 0;
    drive_idle();
    model_reset();
    order = '{
        M_RANDOM,
        M_SAME_REG,
        M_TWO_WRITERS,
        M_CKPT_SLOTS,
        M_TWO_CKPTS,
        M_THREE_CKPTS,
        M_FORCED,
        M_SYS,
        M_RESTORE,
        M_DRAIN,
        M_BIND,
        M_CONST,
        M_MOVE
    };
    while (cycle < CYCLES) begin
      @(negedge clk);
      if (!rst_n) begin
        if (cycle > 0 && !in_reset) cov_reset_mid++;
        in_reset = 1;
        since_reset = 0;
        reset_restore_pending = 1;
        pause = 0;
        drive_idle();
        model_reset();
        continue;
      end
      in_reset = 0;
      if (cycle % PHASE_CYCLES == 0) begin
        if (cycle / PHASE_CYCLES < order.size()) set_mode(order[cycle/PHASE_CYCLES]);
        else set_mode(mode_e'($urandom_range(M_MOVE, 0)));
      end
      drive_inputs();
      #1;
      if (first_after_reset && rat_dq_take_rn1 != '0) cov_first_after_reset++;
      model_step();
      first_after_reset = 0;
      since_reset++;
      cycle++;
      if (cycle % 4000 == 0) begin
        $display("[rename] cycle %0d: %0d renamed, ROB model %0d, live slots %0d", cycle, renamed,
                 m_rob.size(), m_slots.size());
      end
    end
    report();
    done = 1;
  end

  task automatic report();
    string missing;
    missing = "";
    $display("[rename] scenarios:");
    $display("  back-to-back groups reading and rewriting one register (RN2 dependence): %0d",
             cov_same_reg_rn2);
    $display("  two writers of one register in a group:                 %0d", cov_two_writers);
    for (int s = 0; s < DEC_WIDTH; s++) begin
      $display("  checkpoint in slot %0d:                                   %0d", s,
               cov_ckpt_slot[s]);
      if (cov_ckpt_slot[s] == 0) missing = {missing, $sformatf(" checkpoint-slot-%0d", s)};
    end
    $display("  two checkpoints in one group:                           %0d", cov_two_ckpts);
    $display("  three checkpoints in one group:                         %0d", cov_three_ckpts);
    $display("  three-taker position patterns reached:                  %0d of %0d",
             cov_three_pattern.num(), patterns.size());
    begin
      int restored;
      restored = 0;
      foreach (cov_three_restore[m, k]) restored += (cov_three_restore[m][k] != 0);
      $display("  pattern and checkpoint pairs restored after the group:  %0d of %0d", restored,
               3 * patterns.size());
      if (restored != 3 * patterns.size()) missing = {missing, " three-checkpoint-restores"};
    end
    $display("  third taker held back with two slots free:              %0d", cov_three_two_free);
    $display("  three checkpoints with a slot freed in the same cycle:  %0d", cov_three_reuse);
    $display("  forced checkpoint at region limit:                      %0d", cov_forced);
    $display("  region closed before UC_SYS inside a group:             %0d", cov_sys_after_ckpt);
    $display("  region closed before UC_SYS by idle close:              %0d", cov_sys_close);
    $display("  checkpoint for a close request:                         %0d", cov_close_req);
    $display("  checkpoint slot taken in the cycle it is freed:         %0d", cov_slot_reuse);
    $display("  ROB entry taken in the cycle it retires:                %0d", cov_rob_reuse);
    $display("  restore of a live checkpoint:                           %0d", cov_restore_live);
    $display("  restore of the committed checkpoint:                    %0d",
             cov_restore_committed);
    $display("  restore of the retirement map:                          %0d",
             cov_restore_retire_map);
    $display("  committed restore after a retirement-map restore:       %0d",
             cov_restore_after_retire_map);
    $display("  restore in the cycle an RN2 group would fire:           %0d", cov_restore_fire);
    $display("  restore of the reset map soon after reset:              %0d",
             cov_restore_reset_map);
    $display("  open region drained by precise retire:                  %0d", cov_drained_open);
    $display("  fourth branch bound behind three checkpoints:           %0d", cov_bind_fourth);
    $display("  branch bound after its group took the last free slot:   %0d", cov_bind_ran_out);
    $display("  branch bound to an older group with no slot free:       %0d", cov_bind_no_slot);
    $display("  UC_SYS close held with no slot free:                    %0d", cov_sys_held);
    $display("  forced checkpoint held with no slot free:               %0d", cov_forced_held);
    $display("  checkpoint held behind a bound branch of its group:     %0d", cov_bind_then_held);
    $display("  restore of a live slot bound by a branch:               %0d",
             cov_restore_bound_live);
    $display("  restore of a committed slot bound by a branch:          %0d",
             cov_restore_bound_committed);
    $display("  branch bound to an older group, with its restart point: %0d", cov_pt_branch_older);
    $display("  branch bound to its own group, with its restart point:  %0d", cov_pt_branch_group);
    $display("  committed restart point forwarded after reset:          %0d",
             cov_pt_wait.exists(CP_RESET) ? cov_pt_wait[CP_RESET] : 0);
    $display("  committed restart point forwarded after trap or irq:    %0d",
             cov_pt_wait.exists(CP_TRAP) ? cov_pt_wait[CP_TRAP] : 0);
    $display("  committed restart point forwarded after map restore:    %0d",
             cov_pt_wait.exists(CP_RETIRE_MAP) ? cov_pt_wait[CP_RETIRE_MAP] : 0);
    $display("  forwarded to a later slot of the first group:           %0d", cov_pt_wait_later);
    $display("  committed restart point learned by an earlier group:    %0d", cov_pt_learned);
    $display("  committed restart point taken from a retired slot:      %0d", cov_pt_retired);
    for (int c = 0; c < 2; c++) begin
      for (int k = 0; k < ((c == 1) ? FP_CONSTS : INT_CONSTS); k++) begin
        $display("  %s constant %0d renamed from a mark:                     %0d",
                 c ? "FP " : "int", k, cov_const_kind[c][k]);
        if (cov_const_kind[c][k] == 0) missing = {missing, $sformatf(" constant-%0d-%0d", c, k)};
      end
      $display("  %s copy of x0 renamed to constant 0:                    %0d", c ? "FP " : "int",
               cov_zero_move[c]);
    end
    $display("  constant mark ignored for an index the file lacks:      %0d", cov_ignored_index);
    $display("  mark ignored for a destination x0 or none:              %0d", cov_ignored_dst);
    $display("  move of a register left to execute:                     %0d", cov_ignored_move);
    $display("  constant read from an older slot of the group:          %0d", cov_const_read_group);
    $display("  constant read from the RN2 group:                       %0d", cov_const_read_rn2);
    $display("  constant read from the map:                             %0d", cov_const_read_map);
    $display("  constant previous mapping:                              %0d", cov_const_prev);
    $display("  constant previous mapping from the same group:          %0d", cov_const_prev_group);
    $display("  constant previous mapping retired:                      %0d",
             cov_const_retire_prev);
    $display("  checkpoint taken on an eliminated micro-op:             %0d", cov_const_ckpt);
    $display("  eliminated micro-op flushed:                            %0d", cov_const_flushed);
    $display("  checkpoint restore of a map naming a constant:          %0d",
             cov_const_restore_ckpt);
    $display("  retirement-map restore of a map naming a constant:      %0d",
             cov_const_restore_retire_map);
    $display("  int move eliminated:                                    %0d", cov_move_elim[0]);
    $display("  FP move eliminated:                                     %0d", cov_move_elim[1]);
    $display("  move executed under the group rule:                     %0d", cov_move_exec);
    $display("  move of another file left to execute:                   %0d", cov_move_class);
    $display("  move that took a constant:                              %0d", cov_move_const);
    $display("  source read through a move of the group:                %0d", cov_move_read_group);
    $display("  source read through a move in RN2:                      %0d", cov_move_read_rn2);
    $display("  source taking RN2 snoop state through a move:           %0d", cov_move_inherit);
    $display("  move of a move in the RN2 group:                        %0d", cov_move_chain_groups);
    $display("  overwrite of a move destination in RN1 or RN2:          %0d", cov_move_prev);
    $display("  retired previous mapping still named by a move:         %0d", cov_move_shared_free);
    $display("  reset in mid-traffic:                                   %0d", cov_reset_mid);
    $display("  group taken in the first cycle after reset:             %0d",
             cov_first_after_reset);
    if (cov_same_reg_rn2 == 0) missing = {missing, " back-to-back"};
    if (cov_two_writers == 0) missing = {missing, " two-writers"};
    if (cov_two_ckpts == 0) missing = {missing, " two-checkpoints"};
    if (cov_three_ckpts == 0) missing = {missing, " three-checkpoints"};
    if (cov_three_pattern.num() != patterns.size())
      missing = {missing, " three-checkpoint-patterns"};
    if (cov_three_two_free == 0) missing = {missing, " three-with-two-free"};
    if (cov_three_reuse == 0) missing = {missing, " three-with-slot-reuse"};
    if (cov_forced == 0) missing = {missing, " forced"};
    if (cov_sys_after_ckpt == 0 || cov_sys_close == 0) missing = {missing, " sys-close"};
    if (cov_close_req == 0) missing = {missing, " close-request"};
    if (cov_slot_reuse == 0) missing = {missing, " slot-reuse"};
    if (cov_rob_reuse == 0) missing = {missing, " rob-reuse"};
    if (cov_restore_live == 0) missing = {missing, " restore-live"};
    if (cov_restore_committed == 0) missing = {missing, " restore-committed"};
    if (cov_restore_retire_map == 0 || cov_restore_after_retire_map == 0) begin
      missing = {missing, " restore-retire-map"};
    end
    if (cov_restore_fire == 0) missing = {missing, " restore-with-fire"};
    if (cov_restore_reset_map == 0) missing = {missing, " restore-reset-map"};
    if (cov_drained_open == 0) missing = {missing, " drained-region"};
    if (cov_bind_fourth == 0 || cov_bind_ran_out == 0 || cov_bind_no_slot == 0) begin
      missing = {missing, " branch-bind"};
    end
    if (cov_sys_held == 0 || cov_forced_held == 0 || cov_bind_then_held == 0) begin
      missing = {missing, " held-without-slot"};
    end
    if (cov_restore_bound_live == 0 || cov_restore_bound_committed == 0) begin
      missing = {missing, " bound-restore"};
    end
    if (cov_reset_mid == 0 || cov_first_after_reset == 0) missing = {missing, " reset"};
    if (cov_zero_move[0] == 0 || cov_zero_move[1] == 0) missing = {missing, " copy-of-x0"};
    if (cov_ignored_index == 0 || cov_ignored_dst == 0 || cov_ignored_move == 0) begin
      missing = {missing, " ignored-mark"};
    end
    if (cov_const_read_group == 0 || cov_const_read_rn2 == 0 || cov_const_read_map == 0) begin
      missing = {missing, " constant-read"};
    end
    if (cov_const_prev == 0 || cov_const_prev_group == 0 || cov_const_retire_prev == 0) begin
      missing = {missing, " constant-previous"};
    end
    if (cov_const_ckpt == 0 || cov_const_flushed == 0) missing = {missing, " constant-checkpoint"};
    if (cov_const_restore_ckpt == 0 || cov_const_restore_retire_map == 0) begin
      missing = {missing, " constant-restore"};
    end
    if (cov_move_elim[0] == 0 || cov_move_elim[1] == 0 || cov_move_exec == 0 ||
        cov_move_class == 0 || cov_move_const == 0) begin
      missing = {missing, " move-elimination"};
    end
    if (cov_move_read_group == 0 || cov_move_read_rn2 == 0 || cov_move_inherit == 0 ||
        cov_move_chain_groups == 0 || cov_move_prev == 0 || cov_move_shared_free == 0) begin
      missing = {missing, " move-readers"};
    end
    if (cov_pt_branch_older == 0 || cov_pt_branch_group == 0) missing = {missing, " branch-point"};
    if (cov_pt_wait.num() != 3 || cov_pt_wait_later == 0) missing = {missing, " committed-forward"};
    if (cov_pt_learned == 0 || cov_pt_retired == 0) missing = {missing, " committed-point"};
    if (missing != "") begin
      $display("TEST FAILED: rename scenarios not reached:%s", missing);
      $fatal(1, "rename coverage");
    end
    $display("[rename] %0d cycles, %0d micro-ops renamed and checked", cycle, renamed);
  endtask

endmodule
