// Dispatch unit testbench

module tb_spk_dispatch;
  import spk_pkg::*;

  localparam cfg_t CFG = CFG_SERVER;
  localparam int SLOTS = CFG.ckpt_slots;
  localparam int NUM_Q = 5;
  localparam int CYCLES = 30000;
  localparam int HANG_LIMIT = 200;

  // Micro-op kinds of the RN2 stream
  localparam int K_OTHER = 0;
  localparam int K_LOAD = 1;
  localparam int K_STORE = 2;
  localparam int K_CKPT = 3;

  typedef struct {
    int kind;
    int slot;
    bit restorable;
    longint after[2];
  } fired_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  ren_uop_t [DEC_WIDTH-1:0] rat_all_group_rn2;
  logic arb_rat_stall_rn2;
  logic [DEC_WIDTH-1:0][LQ_W-1:0] dsp_arb_lq_rn2;
  logic [DEC_WIDTH-1:0][SQ_W-1:0] dsp_arb_sq_rn2;
  logic [LQ_W:0] dsp_rat_lq_free_rn1;
  logic [SQ_W:0] dsp_rat_sq_free_rn1;
  credit_t lsu_dsp_credit_rt;
  commit_t rob_dsp_commit_rt;
  ren_uop_t [DEC_WIDTH-1:0] arb_dsp_group_rr;
  logic [DEC_WIDTH-1:0][NUM_SRC-1:0][XLEN-1:0] prf_dsp_int_value_rr;
  logic [DEC_WIDTH-1:0][NUM_SRC-1:0][XLEN-1:0] prf_dsp_fp_value_rr;
  logic [DEC_WIDTH-1:0][NUM_SRC-1:0] arb_dsp_load_rr;
  logic [DEC_WIDTH-1:0][NUM_SRC-1:0][XLEN-1:0] byp_dsp_value_rr;
  logic dsp_arb_stall_rr;
  opnd_t [DEC_WIDTH-1:0][NUM_SRC-1:0] rdy_dsp_opnd_ds;
  logic [DEC_WIDTH-1:0] dsp_all_adv_ds;
  iq_write_t [NUM_QUEUES-1:0][MAX_IQ_WRITES-1:0] dsp_iq_write_ds;
  logic [NUM_QUEUES-1:0][IQ_OCC_W-1:0] iq_dsp_count_ds;
  logic [LQ_W-1:0] dsp_rcv_lq_tail_rs;
  logic [SQ_W-1:0] dsp_rcv_sq_tail_rs;
  restore_t rcv_all_restore_rs;

  spk_dispatch #(
      .CFG(CFG)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rat_all_group_rn2   (rat_all_group_rn2),
      .arb_rat_stall_rn2   (arb_rat_stall_rn2),
      .dsp_arb_lq_rn2      (dsp_arb_lq_rn2),
      .dsp_arb_sq_rn2      (dsp_arb_sq_rn2),
      .dsp_rat_lq_free_rn1 (dsp_rat_lq_free_rn1),
      .dsp_rat_sq_free_rn1 (dsp_rat_sq_free_rn1),
      .lsu_dsp_credit_rt   (lsu_dsp_credit_rt),
      .rob_dsp_commit_rt   (rob_dsp_commit_rt),
      .arb_dsp_group_rr    (arb_dsp_group_rr),
      .arb_dsp_load_rr     (arb_dsp_load_rr),
      .prf_dsp_int_value_rr(prf_dsp_int_value_rr),
      .prf_dsp_fp_value_rr (prf_dsp_fp_value_rr),
      .byp_dsp_value_rr    (byp_dsp_value_rr),
      .dsp_arb_stall_rr    (dsp_arb_stall_rr),
      .rdy_dsp_opnd_ds     (rdy_dsp_opnd_ds),
      .dsp_all_adv_ds      (dsp_all_adv_ds),
      .dsp_iq_write_ds     (dsp_iq_write_ds),
      .iq_dsp_count_ds     (iq_dsp_count_ds),
      .dsp_rcv_lq_tail_rs  (dsp_rcv_lq_tail_rs),
      .dsp_rcv_sq_tail_rs  (dsp_rcv_sq_tail_rs),
      .rcv_all_restore_rs  (rcv_all_restore_rs)
  );

  always #5 clk = ~clk;

  int cycle_count;
  bit verbose;
  int error_count;
  int written_count;
  int restore_count;
  int close_count;
  int stall_cycles;
  int wait_cycles;

  // DS model
  bit ds_valid[DEC_WIDTH];
  ren_uop_t ds_uop[DEC_WIDTH];
  logic [XLEN-1:0] ds_value[DEC_WIDTH][NUM_SRC];
  logic [XLEN-1:0] rr_value[DEC_WIDTH][NUM_SRC];
  bit rr_new;
  int occupancy[NUM_Q];
  int drain_percent[NUM_Q];
  bit occupancy_frozen;
  int alu_percent;
  int heavy_percent;
  bit rr_off;
  uclass_e directed_group[$];
  bit last_adv[DEC_WIDTH];
  int last_target[DEC_WIDTH];
  int directed_count;
  int jump_percent;
  int full_writes[NUM_Q];
  int partial_count;
  int ib_first_count;
  int tie_count;
  int elim_percent;
  int const_percent;
  int elim_passed;
  int const_written;
  bit directed_elim[$];

  // Load-store model: allocation, retire and return counts per queue
  int entries[2];
  longint alloc_count[2];
  longint retired_count[2];
  longint returned_count[2];
  int credit_pending[2];
  int credit_stage[2];
  bit committed_restorable;
  fired_t fired_q[$];
  int committed_slot;
  longint committed_after[2];
  bit retired_past_commit;
  int next_slot;
  int last_slot;
  bit want_rr;
  bit want_rn2;
  bit clear_rn2;

  task automatic fail(string message);
    error_count++;
    $display("ERROR cycle %0d: %s", cycle_count, message);
    if (error_count > 20) begin
      $display("TEST FAILED: too many mismatches");
      $fatal(1, "tb_spk_dispatch failed");
    end
  endtask

  // Queues IA, IB, LD, FP and ST with their sizes and write limits, from the microarchitecture
  // guide
  localparam int Q_ENTRIES[NUM_Q] = '{32, 32, 32, 32, 16};
  localparam int Q_WRITES[NUM_Q] = '{4, 4, 4, 4, 2};
  localparam string Q_NAME[NUM_Q] = '{"IA", "IB", "LD", "FP", "ST"};

  // Constant registers from the interface guide, whose tags lie just above each file's
  // physical registers
  localparam logic [XLEN-1:0] INT_CONSTANTS[3] = '{64'h0, 64'h1, 64'hFFFF_FFFF_FFFF_FFFF};
  localparam logic [XLEN-1:0] FP_CONSTANTS[2] = '{64'h0, 64'hFFFF_FFFF_0000_0000};

  function automatic int file_registers(rclass_e rclass);
    return (rclass == RC_FP) ? int'(CFG.fp_pregs) : int'(CFG.int_pregs);
  endfunction

  function automatic int file_constants(rclass_e rclass);
    return (rclass == RC_FP) ? 2 : 3;
  endfunction

  function automatic bit names_constant(ptag_t tag);
    return tag.rclass != RC_NONE && int'(tag.idx) >= file_registers(tag.rclass);
  endfunction

  function automatic logic [XLEN-1:0] constant_of(ptag_t tag);
    int k;
    k = int'(tag.idx) - file_registers(tag.rclass);
    return (tag.rclass == RC_FP) ? FP_CONSTANTS[k] : INT_CONSTANTS[k];
  endfunction

  function automatic ptag_t random_constant();
    ptag_t tag;
    tag.rclass = $urandom_range(0, 1) ? RC_FP : RC_INT;
    tag.idx =
        PREG_W'(file_registers(tag.rclass) + $urandom_range(0, file_constants(tag.rclass) - 1));
    return tag;
  endfunction

  // Queue of a class that has one, or -1 for ALU micro-ops and classes with no queue
  function automatic int class_queue(uclass_e uclass);
    case (uclass)
      UC_BRANCH, UC_JAL, UC_JALR, UC_SYS: return 0;
      UC_MUL, UC_DIV, UC_F2I: return 1;
      UC_LOAD: return 2;
      UC_FPU, UC_FDIV: return 3;
      UC_STORE: return 4;
      default: return -1;
    endcase
  endfunction

  // Expected queue entry of a DS slot
  function automatic iq_uop_t expect_entry(int s);
    iq_uop_t entry;
    entry.ctl.uclass = ds_uop[s].uclass;
    entry.ctl.func = ds_uop[s].func;
    entry.ctl.imm = ds_uop[s].imm;
    entry.ctl.ftag = ds_uop[s].ftag;
    entry.ctl.rob = ds_uop[s].rob;
    entry.ctl.dst = ds_uop[s].dst;
    entry.ctl.lq = ds_uop[s].lq;
    entry.ctl.sq = ds_uop[s].sq;
    entry.ctl.bound = ds_uop[s].uclass inside {UC_BRANCH, UC_JALR} && !ds_uop[s].ckpt_valid;
    entry.ctl.bound_pt = entry.ctl.bound ? ds_uop[s].bound_pt : '0;
    for (int i = 0; i < NUM_SRC; i++) begin
      ren_src_t src;
      src = ds_uop[s].src[i];
      if (src.zero || src.tag.rclass == RC_NONE) begin
        entry.opnd[i] = '{
            tag: '{rclass: RC_NONE, idx: '0},
            ready: 1'b1,
            captured: 1'b1,
            ldep: '0,
            value: '0
        };
      end else if (names_constant(src.tag)) begin
        entry.opnd[i] = '{
            tag: '{rclass: RC_NONE, idx: '0},
            ready: 1'b1,
            captured: 1'b1,
            ldep: '0,
            value: constant_of(src.tag)
        };
      end else if (src.ready) begin
        entry.opnd[i] = '{
            tag: src.tag,
            ready: 1'b1,
            captured: 1'b1,
            ldep: '0,
            value: ds_value[s][i]
        };
      end else begin
        entry.opnd[i] = rdy_dsp_opnd_ds[s][i];
      end
    end
    return entry;
  endfunction

  // Steer the DS group. ALU micro-ops alternate between IA and IB, the first one of the
  // group to the queue with fewer entries (IA on a tie). While IA or IB has no free entry,
  // every ALU micro-op goes to the emptier one. Each queue takes its arrivals in
  // slot order up to its write limit and its free entries, and the first micro-op that does
  // not fit waits with every younger one.
  task automatic expect_dispatch(output bit adv[DEC_WIDTH], output int target[DEC_WIDTH]);
    int arrivals  [NUM_Q];
    int emptier;
    int alu_seen;
    bit older_ok;
    bit alternate;
    foreach (arrivals[q]) arrivals[q] = 0;
    emptier   = occupancy[1] < occupancy[0] ? 1 : 0;
    alternate = occupancy[0] < Q_ENTRIES[0] && occupancy[1] < Q_ENTRIES[1];
    alu_seen  = 0;
    older_ok  = 1;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      bit queued;
      bit fit;
      queued = ds_valid[s] && !ds_uop[s].exc_valid && !ds_uop[s].elim && ds_uop[s].uclass != UC_NOP;
      target[s] = -1;
      if (queued && ds_uop[s].uclass == UC_ALU) begin
        target[s] = (alu_seen % 2 == 0 || !alternate) ? emptier : 1 - emptier;
        alu_seen++;
      end else if (queued) begin
        target[s] = class_queue(ds_uop[s].uclass);
      end
      fit = 1;
      if (target[s] >= 0) begin
        fit = arrivals[target[s]] < Q_WRITES[target[s]] &&
            occupancy[target[s]] + arrivals[target[s]] < Q_ENTRIES[target[s]];
        arrivals[target[s]]++;
      end
      older_ok = older_ok && fit;
      adv[s]   = ds_valid[s] && older_ok;
    end
  endtask

  // Random RR group with holes, or the next directed group
  function automatic void make_rr_group();
    bit directed;
    uclass_e heavy;
    uclass_e heavy_classes[6] = '{UC_ALU, UC_LOAD, UC_STORE, UC_FPU, UC_BRANCH, UC_MUL};
    directed = directed_group.size() > 0;
    heavy = heavy_classes[$urandom_range(0, 5)];
    for (int s = 0; s < DEC_WIDTH; s++) begin
      ren_uop_t uop;
      int roll;
      uop = '0;
      uop.valid = $urandom_range(0, 99) < 80;
      roll = $urandom_range(0, 99);
      uop.uclass = roll < alu_percent ? UC_ALU : roll < alu_percent + 6 ? UC_NOP :
          uclass_e'($urandom_range(1, 12));
      if ($urandom_range(0, 99) < heavy_percent) uop.uclass = heavy;
      uop.exc_valid = $urandom_range(0, 99) < 4;
      if (directed) begin
        uop.valid = s < directed_group.size();
        uop.uclass = uop.valid ? directed_group[s] : UC_NOP;
        uop.exc_valid = 1'b0;
      end

      // Eliminate some micro-ops that decode could mark, never a load, store or checkpoint
      if (directed) begin
        uop.elim = s < directed_elim.size() && directed_elim[s];
      end else begin
        uop.elim = !uop.exc_valid && uop.uclass inside {UC_ALU, UC_FPU} &&
            $urandom_range(0, 99) < elim_percent;
      end
      uop.func = FUNC_W'($urandom());
      uop.imm = $urandom();
      uop.ftag = {$urandom(), $urandom()};
      uop.exc_cause = CAUSE_W'($urandom());
      for (int i = 0; i < NUM_SRC; i++) begin
        uop.src[i].tag.rclass = rclass_e'($urandom_range(0, 2));
        uop.src[i].tag.idx = PREG_W'($urandom_range(0, file_registers(uop.src[i].tag.rclass) - 1));
        uop.src[i].zero = $urandom_range(0, 99) < 10;
        uop.src[i].ready = $urandom_range(0, 99) < 50;

        // A source renamed to a constant is ready at rename and reads no bank
        if (!uop.src[i].zero && $urandom_range(0, 99) < const_percent) begin
          uop.src[i].tag   = random_constant();
          uop.src[i].ready = 1'b1;
        end
      end
      uop.dst.rclass = rclass_e'($urandom_range(0, 2));
      uop.dst.idx = PREG_W'($urandom_range(0, file_registers(uop.dst.rclass) - 1));
      if (uop.elim) begin
        uop.dst  = random_constant();
        uop.prev = $urandom_range(0, 1) ? random_constant().idx : PREG_W'($urandom());
      end
      uop.rob = '{wrap: 1'($urandom()), idx: ROB_W'($urandom_range(0, 223))};
      uop.lq = LQ_W'($urandom_range(0, 47));
      uop.sq = SQ_W'($urandom_range(0, 31));

      // Bind half the branches, and give every micro-op a restore point as rename does
      uop.ckpt_valid = uop.uclass inside {UC_BRANCH, UC_JALR} && $urandom_range(0, 1);
      uop.bound_pt = '{
          committed: 1'($urandom()),
          rob: '{wrap: 1'($urandom()), idx: ROB_W'($urandom_range(0, 223))},
          at: 1'($urandom()),
          ftag: {$urandom(), $urandom()}
      };
      arb_dsp_group_rr[s] = uop;
      for (int i = 0; i < NUM_SRC; i++) begin
        logic [XLEN-1:0] value;
        bit from_history;
        value = {$urandom(), $urandom()};
        from_history = $urandom_range(0, 99) < 30;
        prf_dsp_int_value_rr[s][i] = '0;
        prf_dsp_fp_value_rr[s][i] = '0;
        byp_dsp_value_rr[s][i] = '0;
        arb_dsp_load_rr[s][i] = uop.valid && uop.src[i].ready && !uop.src[i].zero &&
            uop.src[i].tag.rclass != RC_NONE && !names_constant(uop.src[i].tag);
        if (arb_dsp_load_rr[s][i]) begin
          if (from_history) byp_dsp_value_rr[s][i] = value;
          else if (uop.src[i].tag.rclass == RC_FP) prf_dsp_fp_value_rr[s][i] = value;
          else prf_dsp_int_value_rr[s][i] = value;
        end
        rr_value[s][i] = value;
      end
    end
    rr_new = 1;
    directed_group.delete();
    directed_elim.delete();
  endfunction

  function automatic longint free_model(int q);
    return longint'(entries[q]) - (alloc_count[q] - returned_count[q]);
  endfunction

  // Random RN2 group, limited by the free entries and checkpoint slots of the model
  function automatic void make_rn2_group();
    longint room[2];
    int ckpts;
    int live;
    int count;
    rat_all_group_rn2 = '0;
    room[0] = free_model(0);
    room[1] = free_model(1);
    ckpts = 0;
    live = 0;
    foreach (fired_q[i]) if (fired_q[i].kind == K_CKPT) live++;
    count = $urandom_range(1, DEC_WIDTH);
    for (int s = 0; s < count; s++) begin
      int roll;
      ren_uop_t uop;
      uop = '0;
      uop.valid = 1'b1;
      uop.bound = CKPT_W'(last_slot);
      roll = $urandom_range(0, 99);
      uop.uclass = roll < 30 ? UC_LOAD : roll < 50 ? UC_STORE : roll < 65 ? UC_BRANCH : UC_ALU;
      uop.elim = uop.uclass == UC_ALU && $urandom_range(0, 99) < elim_percent;
      if (uop.uclass == UC_LOAD) begin
        if (room[0] == 0) uop.uclass = UC_ALU;
        else room[0]--;
      end
      if (uop.uclass == UC_STORE) begin
        if (room[1] == 0) uop.uclass = UC_ALU;
        else room[1]--;
      end
      if (uop.uclass == UC_BRANCH) begin
        if (ckpts == MAX_CKPT_PER_GROUP || live + ckpts >= SLOTS - 3) begin
          uop.uclass = UC_ALU;
        end else begin
          uop.ckpt_valid = 1'b1;
          uop.ckpt = CKPT_W'(next_slot);
          last_slot = next_slot;
          next_slot = (next_slot + 1) % SLOTS;
          ckpts++;
        end
      end
      rat_all_group_rn2[s] = uop;
    end
  endfunction

  // Check the indices of a firing RN2 group and record it
  task automatic fire_rn2();
    longint count[2];
    count[0] = alloc_count[0];
    count[1] = alloc_count[1];
    foreach (fired_q[i]) fired_q[i].restorable = 1;
    committed_restorable = 1;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      fired_t item;
      if (!rat_all_group_rn2[s].valid) continue;
      item.slot = -1;
      item.restorable = 1;
      case (rat_all_group_rn2[s].uclass)
        UC_LOAD: begin
          if (dsp_arb_lq_rn2[s] != LQ_W'(count[0] % entries[0])) begin
            fail($sformatf("LQ index %0d, expected %0d", dsp_arb_lq_rn2[s], count[0] % entries[0]));
          end
          count[0]++;
          item.kind = K_LOAD;
        end
        UC_STORE: begin
          if (dsp_arb_sq_rn2[s] != SQ_W'(count[1] % entries[1])) begin
            fail($sformatf("SQ index %0d, expected %0d", dsp_arb_sq_rn2[s], count[1] % entries[1]));
          end
          count[1]++;
          item.kind = K_STORE;
        end
        default: item.kind = rat_all_group_rn2[s].ckpt_valid ? K_CKPT : K_OTHER;
      endcase
      item.after[0] = count[0];
      item.after[1] = count[1];
      if (item.kind == K_CKPT) item.slot = int'(rat_all_group_rn2[s].ckpt);
      fired_q.push_back(item);
    end
    alloc_count[0] = count[0];
    alloc_count[1] = count[1];
  endtask

  // Retire from the oldest fired micro-op, up to six
  task automatic retire_model();
    int count;
    rob_dsp_commit_rt = '0;
    count = $urandom_range(0, DEC_WIDTH);
    for (int n = 0; n < count && fired_q.size() > 0; n++) begin
      fired_t item;
      item = fired_q.pop_front();
      rob_dsp_commit_rt.retired = rob_dsp_commit_rt.retired + 1'b1;
      if (item.kind == K_LOAD) begin
        rob_dsp_commit_rt.loads = rob_dsp_commit_rt.loads + 1'b1;
        retired_count[0]++;
      end
      if (item.kind == K_STORE) begin
        rob_dsp_commit_rt.stores = rob_dsp_commit_rt.stores + 1'b1;
        retired_count[1]++;
      end
      if (item.kind == K_CKPT) begin
        committed_slot = item.slot;
        committed_after[0] = item.after[0];
        committed_after[1] = item.after[1];
        committed_restorable = item.restorable;
        retired_past_commit = 0;
      end else begin
        retired_past_commit = 1;
      end
    end
  endtask

  // Pick a restore consistent with the model and apply it to the model
  task automatic make_restore();
    int roll;
    int ckpts[$];
    rcv_all_restore_rs = '0;
    rcv_all_restore_rs.valid = 1'b1;
    foreach (fired_q[i]) if (fired_q[i].kind == K_CKPT && fired_q[i].restorable) ckpts.push_back(i);
    roll = $urandom_range(0, 99);
    if (roll < 60 && ckpts.size() > 0) begin
      int index;
      index = ckpts[$urandom_range(0, ckpts.size()-1)];
      rcv_all_restore_rs.kind = $urandom_range(0, 1) ? RK_MISPREDICT : RK_REPLAY;
      rcv_all_restore_rs.slot = CKPT_W'(fired_q[index].slot);
      alloc_count[0] = fired_q[index].after[0];
      alloc_count[1] = fired_q[index].after[1];
      last_slot = fired_q[index].slot;
      while (fired_q.size() > index + 1) void'(fired_q.pop_back());
    end else if (roll < 75 && !retired_past_commit && committed_restorable) begin
      rcv_all_restore_rs.kind = RK_REPLAY;
      rcv_all_restore_rs.slot = CKPT_W'(committed_slot);
      alloc_count[0] = committed_after[0];
      alloc_count[1] = committed_after[1];
      last_slot = committed_slot;
      fired_q.delete();
    end else begin
      rkind_e kinds[4] = '{RK_EXCEPTION, RK_INTERRUPT, RK_SERIAL, RK_TRAP};
      rcv_all_restore_rs.kind = kinds[$urandom_range(0, 3)];
      rcv_all_restore_rs.retire_map = rcv_all_restore_rs.kind == RK_TRAP || $urandom_range(0, 1);
      rcv_all_restore_rs.slot = CKPT_W'(committed_slot);
      alloc_count[0] = retired_count[0];
      alloc_count[1] = retired_count[1];
      last_slot = committed_slot;
      fired_q.delete();
    end
    next_slot = (last_slot + 1) % SLOTS;
    restore_count++;
    if (verbose) begin
      $display("cycle %0d: restore %s slot %0d retire_map %0b, tails %0d/%0d", cycle_count,
               rcv_all_restore_rs.kind.name(), rcv_all_restore_rs.slot,
               rcv_all_restore_rs.retire_map, alloc_count[0] % entries[0],
               alloc_count[1] % entries[1]);
    end
  endtask

  // One clock cycle
  task automatic step(bit allow_restore);
    bit adv[DEC_WIDTH];
    int target[DEC_WIDTH];
    bit stall;
    bit any_rr;
    bit fire;
    bit restore;
    int writes[NUM_Q];
    longint expect_free[2];

    @(posedge clk);
    #1;
    cycle_count++;

    // Move the queue counts anywhere in range, often close to full
    for (int q = 0; q < NUM_Q; q++) begin
      if ($urandom_range(0, 99) < jump_percent) begin
        occupancy[q] = $urandom_range(0, 1) ? $urandom_range(0, Q_ENTRIES[q]) :
            $urandom_range(Q_ENTRIES[q] - 4, Q_ENTRIES[q]);
      end
    end

    // Drive this cycle
    for (int q = 0; q < NUM_Q; q++) iq_dsp_count_ds[q] = IQ_OCC_W'(occupancy[q]);
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        rdy_dsp_opnd_ds[s][i] = '{
            tag: '{rclass: rclass_e'($urandom_range(1, 2)), idx: PREG_W'($urandom())},
            ready: 1'($urandom()),
            captured: 1'($urandom()),
            ldep: ldep_t'($urandom()),
            value: {$urandom(), $urandom()}
        };
      end
    end
    // Show garbage and no route while RR is held, as the banks and the history do
    rr_new = 0;
    if (rr_off) arb_dsp_group_rr = '0;
    else if (want_rr) make_rr_group();
    if (!rr_new) begin
      arb_dsp_load_rr = '0;
      for (int s = 0; s < DEC_WIDTH; s++) begin
        for (int i = 0; i < NUM_SRC; i++) begin
          prf_dsp_int_value_rr[s][i] = {$urandom(), $urandom()};
          prf_dsp_fp_value_rr[s][i]  = {$urandom(), $urandom()};
          byp_dsp_value_rr[s][i]     = {$urandom(), $urandom()};
        end
      end
    end
    if (want_rn2) make_rn2_group();
    if (clear_rn2) rat_all_group_rn2 = '0;
    clear_rn2 = 0;
    want_rr = 0;
    want_rn2 = 0;
    arb_rat_stall_rn2 = $urandom_range(0, 99) < 20;
    restore = allow_restore && $urandom_range(0, 99) < 2;
    rcv_all_restore_rs = '0;
    if (restore) make_restore();
    lsu_dsp_credit_rt = '0;
    for (int q = 0; q < 2; q++) begin
      longint owed;
      int give;
      owed = retired_count[q] - returned_count[q] - credit_stage[q] - credit_pending[q];
      give = (owed > 0 && $urandom_range(0, 99) < 50) ? $urandom_range(1, owed > 6 ? 6 : owed) : 0;
      if (q == 0) lsu_dsp_credit_rt.lq = COUNT_W'(give);
      else lsu_dsp_credit_rt.sq = COUNT_W'(give);
      credit_pending[q] += give;
    end
    if (!restore) retire_model();
    else rob_dsp_commit_rt = '0;
    #1;

    // Check dispatch against the steering model
    expect_dispatch(adv, target);
    stall  = 0;
    any_rr = 0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (ds_valid[s] && !adv[s]) stall = 1;
      if (arb_dsp_group_rr[s].valid) any_rr = 1;
    end
    if (dsp_arb_stall_rr !== stall)
      fail($sformatf("stall %0b, expected %0b", dsp_arb_stall_rr, stall));
    foreach (writes[p]) writes[p] = 0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      bit moved;
      moved = adv[s] && !restore;
      if (dsp_all_adv_ds[s] !== moved) begin
        fail($sformatf("slot %0d advance %0b, expected %0b", s, dsp_all_adv_ds[s], moved));
      end
      if (moved && target[s] >= 0) begin
        iq_write_t write;
        write = dsp_iq_write_ds[target[s]][writes[target[s]]];
        if (!write.valid || write.uop !== expect_entry(s)) begin
          fail($sformatf(
               "slot %0d (%s): write %0d of %s missing or different",
               s,
               ds_uop[s].uclass.name(),
               writes[target[s]],
               Q_NAME[target[s]]
               ));
        end
        writes[target[s]]++;
        written_count++;
        for (int i = 0; i < NUM_SRC; i++) const_written += names_constant(ds_uop[s].src[i].tag);
      end
      if (moved && ds_uop[s].elim) elim_passed++;
    end
    for (int q = 0; q < NUM_Q; q++) begin
      for (int w = writes[q]; w < MAX_IQ_WRITES; w++) begin
        if (dsp_iq_write_ds[q][w].valid)
          fail($sformatf("unexpected write %0d to %s", w, Q_NAME[q]));
      end
    end
    last_adv = adv;
    last_target = target;

    // Count the cases the run reached
    for (int q = 0; q < NUM_Q; q++) if (writes[q] == Q_WRITES[q]) full_writes[q]++;
    if (stall && adv[0] && !restore) partial_count++;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (target[s] >= 0 && ds_uop[s].uclass == UC_ALU && adv[s] && !restore) begin
        if (occupancy[1] < occupancy[0]) ib_first_count++;
        if (occupancy[1] == occupancy[0]) tie_count++;
      end
    end

    // Check the load-store side
    for (int q = 0; q < 2; q++) begin
      int group;
      group = 0;
      for (int s = 0; s < DEC_WIDTH; s++) begin
        if (rat_all_group_rn2[s].valid &&
            rat_all_group_rn2[s].uclass == (q == 0 ? UC_LOAD : UC_STORE)) begin
          group++;
        end
      end
      expect_free[q] = free_model(q) - group;
    end
    if (!restore) begin
      if (dsp_rat_lq_free_rn1 != (LQ_W + 1)'(expect_free[0]) ||
          dsp_rat_sq_free_rn1 != (SQ_W + 1)'(expect_free[1])) begin
        fail($sformatf(
             "free %0d/%0d, expected %0d/%0d",
             dsp_rat_lq_free_rn1,
             dsp_rat_sq_free_rn1,
             expect_free[0],
             expect_free[1]
             ));
      end
    end
    if (dsp_rcv_lq_tail_rs != LQ_W'(alloc_count[0] % entries[0]) && !restore) begin
      fail($sformatf("LQ tail %0d, expected %0d", dsp_rcv_lq_tail_rs, alloc_count[0] % entries[0]));
    end
    if (dsp_rcv_sq_tail_rs != SQ_W'(alloc_count[1] % entries[1]) && !restore) begin
      fail($sformatf("SQ tail %0d, expected %0d", dsp_rcv_sq_tail_rs, alloc_count[1] % entries[1]));
    end

    // Advance the models
    fire = !restore && !arb_rat_stall_rn2 && rat_all_group_rn2[0].valid;
    if (fire) fire_rn2();
    for (int q = 0; q < 2; q++) begin
      returned_count[q] += credit_stage[q];
      credit_stage[q]   = credit_pending[q];
      credit_pending[q] = 0;
    end
    for (int s = 0; s < DEC_WIDTH; s++) if (adv[s] && !restore) ds_valid[s] = 0;
    if (restore) begin
      foreach (ds_valid[s]) ds_valid[s] = 0;
      want_rr = 1;
    end else if (!any_rr) begin
      want_rr = 1;
    end else if (!stall) begin
      for (int s = 0; s < DEC_WIDTH; s++) begin
        ds_valid[s] = arb_dsp_group_rr[s].valid;
        ds_uop[s]   = arb_dsp_group_rr[s];
        for (int i = 0; i < NUM_SRC; i++) ds_value[s][i] = rr_value[s][i];
      end
      want_rr = 1;
    end
    if (stall) stall_cycles++;
    wait_cycles = stall ? wait_cycles + 1 : 0;
    if (wait_cycles > HANG_LIMIT) fail("DS made no progress");
    for (int q = 0; q < NUM_Q && !occupancy_frozen; q++) begin
      occupancy[q] += writes[q];
      if (occupancy[q] > 0 && $urandom_range(0, 99) < drain_percent[q]) begin
        occupancy[q] -= $urandom_range(1, occupancy[q] > 2 ? 2 : occupancy[q]);
      end
    end

    // Offer a new RN2 group, or take a checkpoint while rename is idle
    if (fire || restore || !rat_all_group_rn2[0].valid) begin
      // Close a region only on a youngest micro-op that is not a checkpoint already
      if (!restore && fired_q.size() > 0 && fired_q[$].kind != K_CKPT && $urandom_range(
              0, 99
          ) < 5) begin
        fired_t item;
        item.kind = K_CKPT;
        item.restorable = 0;
        item.slot = next_slot;
        item.after[0] = alloc_count[0];
        item.after[1] = alloc_count[1];
        fired_q.push_back(item);
        last_slot = next_slot;
        next_slot = (next_slot + 1) % SLOTS;
        close_count++;
        want_rn2  = 0;
        clear_rn2 = 1;
      end else begin
        want_rn2 = 1;
      end
    end
  endtask

  localparam int IA = 0;
  localparam int IB = 1;
  localparam int LD = 2;
  localparam int FP = 3;
  localparam int ST = 4;
  localparam int NONE = -1;

  // Compare the last cycle with a hand-worked expectation, slot by slot
  task automatic expect_cycle(string name, int queues[DEC_WIDTH], bit adv[DEC_WIDTH]);
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (last_target[s] != queues[s] || last_adv[s] != adv[s] ||
          dsp_all_adv_ds[s] !== adv[s]) begin
        fail($sformatf(
             "%s: slot %0d to %s advance %0b, expected %s advance %0b",
             name,
             s,
             last_target[s] < 0 ? "none" : Q_NAME[last_target[s]],
             dsp_all_adv_ds[s],
             queues[s] < 0 ? "none" : Q_NAME[queues[s]],
             adv[s]
             ));
      end
    end
    directed_count++;
  endtask

  // Empty DS, then load a group of the given classes
  task automatic load_group(uclass_e classes[$]);
    int waited;
    rr_off = 1;
    occupancy_frozen = 0;
    foreach (occupancy[q]) occupancy[q] = 0;
    waited = 0;
    while (waited < 20) begin
      bit busy;
      busy = 0;
      foreach (ds_valid[s]) busy |= ds_valid[s];
      if (!busy) break;
      step(1'b0);
      waited++;
    end
    if (waited == 20) fail("DS did not drain before a directed group");
    directed_group = classes;
    want_rr = 1;
    rr_off = 0;
    step(1'b0);
    rr_off = 1;
  endtask

  // Hold the queue counts at the given values for the next cycles
  task automatic hold_counts(int ia, int ib, int ld, int fp, int st);
    occupancy = '{ia, ib, ld, fp, st};
    occupancy_frozen = 1;
  endtask

  task automatic directed_cases();
    $display("phase 5: directed steering cases");

    // Uneven IA and IB: the first ALU micro-op goes to the emptier queue and they alternate
    load_group('{UC_ALU, UC_ALU, UC_ALU, UC_ALU});
    hold_counts(30, 4, 0, 0, 0);
    step(1'b0);
    expect_cycle("IA 30 IB 4, four ALU", '{IB, IA, IB, IA, NONE, NONE}, '{1, 1, 1, 1, 0, 0});

    load_group('{UC_ALU, UC_ALU, UC_ALU, UC_ALU});
    hold_counts(4, 30, 0, 0, 0);
    step(1'b0);
    expect_cycle("IA 4 IB 30, four ALU", '{IA, IB, IA, IB, NONE, NONE}, '{1, 1, 1, 1, 0, 0});

    // Six ALU micro-ops against two free IA entries: the third one for IA waits, and alone
    // in DS it is the first of its group and takes IB
    load_group('{UC_ALU, UC_ALU, UC_ALU, UC_ALU, UC_ALU, UC_ALU});
    hold_counts(30, 4, 0, 0, 0);
    step(1'b0);
    expect_cycle("IA 30 IB 4, six ALU", '{IB, IA, IB, IA, IB, IA}, '{1, 1, 1, 1, 1, 0});
    step(1'b0);
    expect_cycle("IA 30 IB 4, last ALU", '{NONE, NONE, NONE, NONE, NONE, IB}, '{0, 0, 0, 0, 0, 1});

    // Both full: nothing moves, every ALU micro-op waits for IA on the tie, then one entry
    // frees in IB and one in IA
    load_group('{UC_ALU, UC_ALU, UC_ALU, UC_ALU});
    hold_counts(32, 32, 0, 0, 0);
    step(1'b0);
    expect_cycle("both full", '{IA, IA, IA, IA, NONE, NONE}, '{0, 0, 0, 0, 0, 0});
    step(1'b0);
    expect_cycle("both full, held", '{IA, IA, IA, IA, NONE, NONE}, '{0, 0, 0, 0, 0, 0});
    hold_counts(32, 31, 0, 0, 0);
    step(1'b0);
    expect_cycle("IA full, IB 31", '{IB, IB, IB, IB, NONE, NONE}, '{1, 0, 0, 0, 0, 0});
    hold_counts(31, 32, 0, 0, 0);
    step(1'b0);
    expect_cycle("IA 31, IB full", '{NONE, IA, IA, IA, NONE, NONE}, '{0, 1, 0, 0, 0, 0});

    // A full IA sends all six ALU micro-ops to IB, four this cycle and two the next
    load_group('{UC_ALU, UC_ALU, UC_ALU, UC_ALU, UC_ALU, UC_ALU});
    hold_counts(32, 4, 0, 0, 0);
    step(1'b0);
    expect_cycle("IA full, six ALU", '{IB, IB, IB, IB, IB, IB}, '{1, 1, 1, 1, 0, 0});
    hold_counts(32, 8, 0, 0, 0);
    step(1'b0);
    expect_cycle("IA full, last two ALU", '{NONE, NONE, NONE, NONE, IB, IB}, '{0, 0, 0, 0, 1, 1});

    // ST takes two writes a cycle and stops at its 16 entries
    load_group('{UC_STORE, UC_STORE, UC_STORE, UC_STORE, UC_STORE});
    hold_counts(0, 0, 0, 0, 0);
    step(1'b0);
    expect_cycle("five stores", '{ST, ST, ST, ST, ST, NONE}, '{1, 1, 0, 0, 0, 0});
    hold_counts(0, 0, 0, 0, 15);
    step(1'b0);
    expect_cycle("stores, ST 15", '{NONE, NONE, ST, ST, ST, NONE}, '{0, 0, 1, 0, 0, 0});
    hold_counts(0, 0, 0, 0, 0);
    step(1'b0);
    expect_cycle("stores, ST empty", '{NONE, NONE, NONE, ST, ST, NONE}, '{0, 0, 0, 1, 1, 0});

    // Branches and ALU micro-ops overflow the four IA writes
    load_group('{UC_BRANCH, UC_ALU, UC_JAL, UC_ALU, UC_JALR, UC_ALU});
    hold_counts(10, 10, 0, 0, 0);
    step(1'b0);
    expect_cycle("branches and ALU over four IA writes", '{IA, IA, IA, IB, IA, IA},
                 '{1, 1, 1, 1, 1, 0});
    step(1'b0);
    expect_cycle("last ALU after the IA overflow", '{NONE, NONE, NONE, NONE, NONE, IA},
                 '{0, 0, 0, 0, 0, 1});

    load_group('{UC_BRANCH, UC_BRANCH, UC_BRANCH, UC_BRANCH, UC_BRANCH, UC_ALU});
    hold_counts(10, 10, 0, 0, 0);
    step(1'b0);
    expect_cycle("five branches", '{IA, IA, IA, IA, IA, IA}, '{1, 1, 1, 1, 0, 0});

    load_group('{UC_BRANCH, UC_SYS, UC_MUL, UC_ALU, UC_ALU, UC_F2I});
    hold_counts(20, 20, 0, 0, 0);
    step(1'b0);
    expect_cycle("branch, SYS, MUL, two ALU, F2I", '{IA, IA, IB, IA, IB, IB}, '{1, 1, 1, 1, 1, 1});

    // A full queue holds its micro-op and every younger one, older ones leave
    load_group('{UC_ALU, UC_ALU, UC_LOAD, UC_ALU, UC_STORE, UC_FPU});
    hold_counts(0, 0, 32, 0, 0);
    step(1'b0);
    expect_cycle("LD full", '{IA, IB, LD, IA, ST, FP}, '{1, 1, 0, 0, 0, 0});
    hold_counts(0, 0, 31, 0, 0);
    step(1'b0);
    expect_cycle("LD 31", '{NONE, NONE, LD, IA, ST, FP}, '{0, 0, 1, 1, 1, 1});

    load_group('{UC_FDIV, UC_DIV, UC_LOAD, UC_LOAD, UC_LOAD, UC_LOAD});
    hold_counts(0, 0, 29, 32, 0);
    step(1'b0);
    expect_cycle("FP full", '{FP, IB, LD, LD, LD, LD}, '{0, 0, 0, 0, 0, 0});
    hold_counts(0, 0, 29, 0, 0);
    step(1'b0);
    expect_cycle("FP free, LD 29", '{FP, IB, LD, LD, LD, LD}, '{1, 1, 1, 1, 1, 0});

    // Micro-ops with no queue take no write slot and do not count in the alternation
    load_group('{UC_NOP, UC_ALU, UC_NOP, UC_ALU, UC_ALU, UC_NOP});
    hold_counts(5, 3, 0, 0, 0);
    step(1'b0);
    expect_cycle("ALU between NOPs", '{NONE, IB, NONE, IA, IB, NONE}, '{1, 1, 1, 1, 1, 1});

    // Eliminated micro-ops take no queue either, and pass DS with their group
    directed_elim = '{0, 1, 0, 1, 0, 1};
    load_group('{UC_ALU, UC_ALU, UC_ALU, UC_FPU, UC_ALU, UC_ALU});
    hold_counts(5, 3, 0, 32, 0);
    step(1'b0);
    expect_cycle("eliminated between ALU", '{IB, NONE, IA, NONE, IB, NONE}, '{1, 1, 1, 1, 1, 1});

    directed_elim = '{1, 1, 0, 1, 0, 0};
    load_group('{UC_ALU, UC_ALU, UC_ALU, UC_ALU, UC_NOP, UC_NOP});
    hold_counts(32, 32, 0, 0, 0);
    step(1'b0);
    expect_cycle("eliminated ahead of a full IA", '{NONE, NONE, IA, NONE, NONE, NONE},
                 '{1, 1, 0, 0, 0, 0});
    hold_counts(31, 32, 0, 0, 0);
    step(1'b0);
    expect_cycle("eliminated behind the ALU", '{NONE, NONE, IA, NONE, NONE, NONE},
                 '{0, 0, 1, 1, 1, 1});

    occupancy_frozen = 0;
    rr_off = 0;
    want_rr = 1;
    $display("cycle %0d: %0d directed cycles, %0d errors", cycle_count, directed_count,
             error_count);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    verbose = $test$plusargs("VERBOSE");
    void'($urandom(seed));
    $display("tb_spk_dispatch: seed %0d", seed);

    entries[0] = CFG.lq_entries;
    entries[1] = CFG.sq_entries;
    foreach (alloc_count[q]) begin
      alloc_count[q] = 0;
      retired_count[q] = 0;
      returned_count[q] = 0;
      credit_pending[q] = 0;
      credit_stage[q] = 0;
      committed_after[q] = 0;
    end
    committed_slot = 0;
    last_slot = 0;
    next_slot = 1;
    retired_past_commit = 0;
    committed_restorable = 1;
    foreach (ds_valid[s]) ds_valid[s] = 0;
    foreach (occupancy[q]) occupancy[q] = 0;
    foreach (full_writes[q]) full_writes[q] = 0;
    occupancy_frozen = 0;
    alu_percent = 40;
    heavy_percent = 0;
    elim_percent = 10;
    const_percent = 8;
    jump_percent = 0;
    rr_off = 0;
    rat_all_group_rn2 = '0;
    arb_rat_stall_rn2 = 1'b0;
    lsu_dsp_credit_rt = '0;
    rob_dsp_commit_rt = '0;
    rcv_all_restore_rs = '0;
    iq_dsp_count_ds = '0;
    rdy_dsp_opnd_ds = '0;
    arb_dsp_group_rr = '0;
    prf_dsp_int_value_rr = '0;
    prf_dsp_fp_value_rr = '0;
    arb_dsp_load_rr = '0;
    byp_dsp_value_rr = '0;
    want_rr = 1;
    want_rn2 = 1;
    clear_rn2 = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Uneven drain: queues fill at different rates, DS must keep moving
    $display("phase 1: uneven queue occupancy");
    foreach (drain_percent[q]) drain_percent[q] = 10 + 15 * q;
    for (int n = 0; n < CYCLES / 4; n++) step(1'b0);
    $display("cycle %0d: %0d written, %0d stall cycles, %0d errors", cycle_count, written_count,
             stall_cycles, error_count);

    // Slow queues and restores
    $display("phase 2: slow queues with restores");
    foreach (drain_percent[q]) drain_percent[q] = $urandom_range(10, 60);
    for (int n = 0; n < CYCLES / 4; n++) step(1'b1);
    $display("cycle %0d: %0d written, %0d restores, %0d closes, %0d errors", cycle_count,
             written_count, restore_count, close_count, error_count);

    // Fast queues and restores
    $display("phase 3: fast queues with restores");
    foreach (drain_percent[q]) drain_percent[q] = 90;
    for (int n = 0; n < CYCLES / 4; n++) step(1'b1);
    $display("cycle %0d: %0d written, %0d restores, %0d closes, %0d errors", cycle_count,
             written_count, restore_count, close_count, error_count);

    // Groups heavy in one class, with queue counts that jump, often near full and near a tie
    $display("phase 4: groups heavy in one class, counts anywhere in range");
    heavy_percent = 70;
    jump_percent  = 30;
    for (int n = 0; n < CYCLES / 4; n++) step(1'b1);
    jump_percent  = 0;
    heavy_percent = 0;
    $display("cycle %0d: %0d written, %0d partial advances, %0d errors", cycle_count,
             written_count, partial_count, error_count);

    directed_cases();
    for (int n = 0; n < 200; n++) step(1'b1);

    $display("full write cycles IA %0d IB %0d LD %0d FP %0d ST %0d", full_writes[0],
             full_writes[1], full_writes[2], full_writes[3], full_writes[4]);
    $display("ALU micro-ops to IB as the emptier queue %0d, on a tie %0d", ib_first_count,
             tie_count);
    $display("eliminated micro-ops through DS %0d, constant operands written %0d", elim_passed,
             const_written);
    if (elim_passed == 0 || const_written == 0) fail("no eliminated micro-op or constant operand");
    if (written_count == 0 || restore_count == 0 || close_count == 0 || partial_count == 0 ||
        ib_first_count == 0 || tie_count == 0 || directed_count == 0) begin
      fail("run did not exercise writes, restores, closes, partial advances or both ALU choices");
    end
    foreach (full_writes[q])
    if (full_writes[q] == 0) fail($sformatf("%s never took its full writes", Q_NAME[q]));
    if (error_count != 0) begin
      $display("TEST FAILED: %0d mismatches", error_count);
      $fatal(1, "tb_spk_dispatch failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
