// Dispatch unit testbench

module tb_spk_dispatch;
  import spk_pkg::*;

  localparam cfg_t CFG = CFG_SERVER;
  localparam int SLOTS = CFG.ckpt_slots;
  localparam int IQ_SIZE = CFG.iq_entries;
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
  logic dsp_arb_stall_rr;
  opnd_t [DEC_WIDTH-1:0][NUM_SRC-1:0] rdy_dsp_opnd_ds;
  logic [DEC_WIDTH-1:0] dsp_all_adv_ds;
  iq_write_t [NUM_PORTS-1:0][IQ_WRITES-1:0] dsp_iq_write_ds;
  logic [NUM_PORTS-1:0][4:0] iq_dsp_count_ds;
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
      .prf_dsp_int_value_rr(prf_dsp_int_value_rr),
      .prf_dsp_fp_value_rr (prf_dsp_fp_value_rr),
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
  int occupancy[NUM_PORTS];
  int rank_occupancy[NUM_PORTS];
  int drain_percent[NUM_PORTS];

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

  // Capable queues of a class, from the interface guide
  function automatic void capable(uclass_e uclass, ref int ports[$]);
    ports.delete();
    case (uclass)
      UC_ALU: ports = '{0, 1, 2, 3};
      UC_BRANCH, UC_JAL, UC_JALR: ports = '{0, 1};
      UC_SYS: ports = '{0};
      UC_MUL, UC_DIV, UC_F2I: ports = '{3};
      UC_LOAD: ports = '{4, 5};
      UC_STORE: ports = '{6};
      UC_FPU: ports = '{7, 8};
      UC_FDIV: ports = '{8};
      default: ;
    endcase
  endfunction

  function automatic int steer_group(uclass_e uclass);
    case (uclass)
      UC_BRANCH, UC_JAL, UC_JALR: return 1;
      UC_MUL, UC_DIV, UC_F2I: return 3;
      default: return int'(uclass) + 10;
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

  // Steer the DS group. Queues are sorted by the occupancy seen a cycle earlier plus the writes
  // of that cycle, and room comes from the occupancy now. A class with few queues also sorts the
  // queues that are full now last, and sends its k-th micro-op to rank k modulo the queues that
  // are not full. ALU and FP micro-ops fill the write slots left over: one slot of every queue in
  // rank order, then the second slots in rank order. A filling micro-op with no spare slot left
  // takes the free slot it would get alone, dealt the same way.
  function automatic bit fills(uclass_e uclass);
    return uclass inside {UC_ALU, UC_FPU};
  endfunction

  task automatic expect_dispatch(output bit adv[DEC_WIDTH], output int target[DEC_WIDTH]);
    int order[int];
    int room[NUM_PORTS];
    int used[NUM_PORTS];
    int arrivals[NUM_PORTS];
    bit queued[DEC_WIDTH];
    bit older_ok;
    foreach (room[p]) begin
      room[p] = IQ_SIZE - occupancy[p] < 2 ? IQ_SIZE - occupancy[p] : 2;
      used[p] = 0;
      arrivals[p] = 0;
    end

    // Classes with few queues first
    for (int s = 0; s < DEC_WIDTH; s++) begin
      target[s] = -1;
      queued[s] = ds_valid[s] && !ds_uop[s].exc_valid && ds_uop[s].uclass != UC_NOP;
      if (queued[s] && !fills(ds_uop[s].uclass)) begin
        int ports [$];
        int group;
        int k;
        int rank;
        int open;
        capable(ds_uop[s].uclass, ports);
        ports.sort() with ((occupancy[item] >= IQ_SIZE) * 1024 + rank_occupancy[item] * 16 + item);
        group = steer_group(ds_uop[s].uclass);
        k = order.exists(group) ? order[group] : 0;
        order[group] = k + 1;
        open = 0;
        foreach (ports[r]) if (occupancy[ports[r]] < IQ_SIZE) open++;
        rank = open > 1 ? k % open : 0;
        target[s] = ports[rank];
        used[target[s]]++;
      end
    end

    // Filling classes take the k-th spare write slot in rank order
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (queued[s] && fills(ds_uop[s].uclass)) begin
        int ports [$];
        int group;
        int k;
        int seen;
        capable(ds_uop[s].uclass, ports);
        ports.sort() with (rank_occupancy[item] * 16 + item);
        group = steer_group(ds_uop[s].uclass);
        k = order.exists(group) ? order[group] : 0;
        order[group] = k + 1;
        seen = 0;
        for (int pass = 1; pass <= 2; pass++) begin
          foreach (ports[r]) begin
            int spare;
            spare = room[ports[r]] - used[ports[r]];
            if (spare >= pass) begin
              if (target[s] < 0 && k == seen) target[s] = ports[r];
              seen++;
            end
          end
        end

        // Without a spare slot, take the free slot it would get with no other class
        if (k >= seen) begin
          target[s] = -1;
          seen = 0;
          for (int pass = 1; pass <= 2; pass++) begin
            foreach (ports[r]) begin
              if (room[ports[r]] >= pass) begin
                if (target[s] < 0 && k == seen) target[s] = ports[r];
                seen++;
              end
            end
          end
        end
      end
    end

    // Advance the prefix that fits
    older_ok = 1;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      bit fit;
      fit = !queued[s];
      if (queued[s] && target[s] >= 0) begin
        fit = arrivals[target[s]] < room[target[s]];
        arrivals[target[s]]++;
      end
      older_ok = older_ok && fit;
      adv[s]   = ds_valid[s] && older_ok;
    end
  endtask

  // Random RR group with holes
  function automatic void make_rr_group();
    for (int s = 0; s < DEC_WIDTH; s++) begin
      ren_uop_t uop;
      int roll;
      uop = '0;
      uop.valid = $urandom_range(0, 99) < 80;
      roll = $urandom_range(0, 99);
      uop.uclass = roll < 40 ? UC_ALU : roll < 46 ? UC_NOP : uclass_e'($urandom_range(1, 12));
      uop.func = FUNC_W'($urandom());
      uop.imm = $urandom();
      uop.ftag = {$urandom(), $urandom()};
      uop.exc_valid = $urandom_range(0, 99) < 4;
      uop.exc_cause = CAUSE_W'($urandom());
      for (int i = 0; i < NUM_SRC; i++) begin
        uop.src[i].tag.rclass = rclass_e'($urandom_range(0, 2));
        uop.src[i].tag.idx = PREG_W'($urandom());
        uop.src[i].zero = $urandom_range(0, 99) < 10;
        uop.src[i].ready = $urandom_range(0, 99) < 50;
      end
      uop.dst = '{rclass: rclass_e'($urandom_range(0, 2)), idx: PREG_W'($urandom())};
      uop.rob = '{wrap: 1'($urandom()), idx: ROB_W'($urandom_range(0, 223))};
      uop.lq = LQ_W'($urandom_range(0, 47));
      uop.sq = SQ_W'($urandom_range(0, 31));
      arb_dsp_group_rr[s] = uop;
      for (int i = 0; i < NUM_SRC; i++) begin
        prf_dsp_int_value_rr[s][i] = {$urandom(), $urandom()};
        prf_dsp_fp_value_rr[s][i]  = {$urandom(), $urandom()};
      end
    end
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
    int writes[NUM_PORTS];
    longint expect_free[2];

    @(posedge clk);
    #1;
    cycle_count++;

    // Drive this cycle
    for (int p = 0; p < NUM_PORTS; p++) iq_dsp_count_ds[p] = 5'(occupancy[p]);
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
    if (want_rr) make_rr_group();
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
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (ds_valid[s]) begin
        int ports[$];
        bit room;
        capable(ds_uop[s].uclass, ports);
        room = ds_uop[s].exc_valid || ports.size() == 0;
        foreach (ports[i]) if (occupancy[ports[i]] < IQ_SIZE) room = 1;
        if (room && !adv[s]) fail($sformatf("oldest slot %0d held with room in a queue", s));
        break;
      end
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
          fail($sformatf("slot %0d: write %0d of queue %0d differs", s, writes[target[s]], target[s]
               ));
        end
        writes[target[s]]++;
        written_count++;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int w = writes[p]; w < IQ_WRITES; w++) begin
        if (dsp_iq_write_ds[p][w].valid) fail($sformatf("unexpected write %0d to queue %0d", w, p));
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
        for (int i = 0; i < NUM_SRC; i++) begin
          ds_value[s][i] = arb_dsp_group_rr[s].src[i].tag.rclass == RC_FP ?
              prf_dsp_fp_value_rr[s][i] : prf_dsp_int_value_rr[s][i];
        end
      end
      want_rr = 1;
    end
    if (stall) stall_cycles++;
    wait_cycles = stall ? wait_cycles + 1 : 0;
    if (wait_cycles > HANG_LIMIT) fail("DS made no progress");
    for (int p = 0; p < NUM_PORTS; p++) begin
      occupancy[p] += writes[p];
      rank_occupancy[p] = occupancy[p];
      if (occupancy[p] > 0 && $urandom_range(0, 99) < drain_percent[p]) begin
        occupancy[p] -= $urandom_range(1, occupancy[p] > 2 ? 2 : occupancy[p]);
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
    foreach (occupancy[p]) occupancy[p] = 0;
    foreach (rank_occupancy[p]) rank_occupancy[p] = 0;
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
    want_rr = 1;
    want_rn2 = 1;
    clear_rn2 = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Uneven drain: queues fill at different rates, DS must keep moving
    $display("phase 1: uneven queue occupancy");
    foreach (drain_percent[p]) drain_percent[p] = 10 + 10 * p;
    for (int n = 0; n < CYCLES / 3; n++) step(1'b0);
    $display("cycle %0d: %0d written, %0d stall cycles, %0d errors", cycle_count, written_count,
             stall_cycles, error_count);

    // Slow queues and restores
    $display("phase 2: slow queues with restores");
    foreach (drain_percent[p]) drain_percent[p] = $urandom_range(10, 60);
    for (int n = 0; n < CYCLES / 3; n++) step(1'b1);
    $display("cycle %0d: %0d written, %0d restores, %0d closes, %0d errors", cycle_count,
             written_count, restore_count, close_count, error_count);

    // Fast queues and restores
    $display("phase 3: fast queues with restores");
    foreach (drain_percent[p]) drain_percent[p] = 90;
    for (int n = 0; n < CYCLES / 3; n++) step(1'b1);
    $display("cycle %0d: %0d written, %0d restores, %0d closes, %0d errors", cycle_count,
             written_count, restore_count, close_count, error_count);

    if (written_count == 0 || restore_count == 0 || close_count == 0) begin
      fail("run did not exercise writes, restores and closes");
    end
    if (error_count != 0) begin
      $display("TEST FAILED: %0d mismatches", error_count);
      $fatal(1, "tb_spk_dispatch failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
