// Bank arbiter testbench

module tb_spk_arb;
  import spk_pkg::*;

  localparam int INT_REGS = CFG_SERVER.int_pregs;
  localparam int FP_REGS = CFG_SERVER.fp_pregs;
  localparam int INIT_BUSES = 4;
  localparam int HIST = CFG_SERVER.hist_depth;
  localparam int WRITE_DELAY = 2;
  localparam int RANDOM_WRITES = 2;
  localparam int INT_CONSTS = 3;
  localparam int FP_CONSTS = 2;

  typedef enum int {
    REGS_UNIFORM,
    REGS_HOT,
    REGS_NARROW
  } regs_e;

  logic clk;
  logic rst_n;

  // Arbiter ports
  ren_uop_t [DEC_WIDTH-1:0] group_rn2;
  rob_id_t [DEC_WIDTH-1:0] rob_rn2;
  logic [DEC_WIDTH-1:0][LQ_W-1:0] lq_rn2;
  logic [DEC_WIDTH-1:0][SQ_W-1:0] sq_rn2;
  logic stall_rn2;
  logic [DEC_WIDTH-1:0] adv_ar;
  logic conflict_ar;
  bank_read_t [NUM_BANKS-1:0][BANK_READ_PORTS-1:0] int_read_rr;
  bank_read_t [NUM_BANKS-1:0][BANK_READ_PORTS-1:0] fp_read_rr;
  read_route_t [DEC_WIDTH-1:0][NUM_SRC-1:0] route_rr;
  hist_route_t [DEC_WIDTH-1:0][NUM_SRC-1:0] hist_route_rr;
  logic [DEC_WIDTH-1:0][NUM_SRC-1:0] load_rr;
  ren_uop_t [DEC_WIDTH-1:0] group_rr;
  logic dsp_stall_rr;
  restore_t restore_rs;

  // Register file and history ports
  logic [DEC_WIDTH-1:0][NUM_SRC-1:0][XLEN-1:0] int_value_rr;
  logic [DEC_WIDTH-1:0][NUM_SRC-1:0][XLEN-1:0] fp_value_rr;
  logic [DEC_WIDTH-1:0][NUM_SRC-1:0][XLEN-1:0] hist_value_rr;
  result_t [NUM_INT_BUSES-1:0] int_result_ex;
  result_t [NUM_FP_BUSES-1:0] fp_result_ex;
  result_t [NUM_INT_BUSES-1:0] int_result_wb;
  result_t [NUM_FP_BUSES-1:0] fp_result_wb;
  hist_tag_t [MAX_HIST_DEPTH-1:0][NUM_BUSES-1:0] hist_rn2;
  logic [NUM_PORTS-1:0] issue_valid_ex;
  iss_uop_t [NUM_PORTS-1:0] issue_uop_ex;
  logic [NUM_LOAD_PORTS-1:0] cancel_is;
  logic [NUM_PORTS-1:0] kill_ex;
  select_t [NUM_PORTS-1:0] select_is;
  logic [NUM_BANKS-1:0][ROOM_W-1:0] int_room_wb;
  logic [NUM_BANKS-1:0][ROOM_W-1:0] fp_room_wb;

  spk_arb #(
      .CFG(CFG_SERVER)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rat_all_group_rn2   (group_rn2),
      .rob_arb_id_rn2      (rob_rn2),
      .dsp_arb_lq_rn2      (lq_rn2),
      .dsp_arb_sq_rn2      (sq_rn2),
      .arb_rat_stall_rn2   (stall_rn2),
      .byp_arb_hist_rn2    (hist_rn2),
      .arb_all_adv_ar      (adv_ar),
      .arb_perf_conflict_ar(conflict_ar),
      .arb_prf_int_read_rr (int_read_rr),
      .arb_prf_fp_read_rr  (fp_read_rr),
      .arb_prf_route_rr    (route_rr),
      .arb_byp_route_rr    (hist_route_rr),
      .arb_dsp_load_rr     (load_rr),
      .arb_dsp_group_rr    (group_rr),
      .dsp_arb_stall_rr    (dsp_stall_rr),
      .rcv_all_restore_rs  (restore_rs)
  );

  spk_prf #(
      .CFG       (CFG_SERVER),
      .FILE_CLASS(RC_INT),
      .ENTRIES   (INT_REGS),
      .WRITERS   (NUM_INT_BUSES)
  ) u_prf_int (
      .clk              (clk),
      .rst_n            (rst_n),
      .arb_prf_read_rr  (int_read_rr),
      .arb_prf_route_rr (route_rr),
      .prf_dsp_value_rr (int_value_rr),
      .byp_prf_result_wb(int_result_wb),
      .live_prf_keep_wb ('1),
      .iq_prf_select_is (select_is),
      .prf_all_room_wb  (int_room_wb)
  );

  spk_prf #(
      .CFG       (CFG_SERVER),
      .FILE_CLASS(RC_FP),
      .ENTRIES   (FP_REGS),
      .WRITERS   (NUM_FP_BUSES)
  ) u_prf_fp (
      .clk              (clk),
      .rst_n            (rst_n),
      .arb_prf_read_rr  (fp_read_rr),
      .arb_prf_route_rr (route_rr),
      .prf_dsp_value_rr (fp_value_rr),
      .byp_prf_result_wb(fp_result_wb),
      .live_prf_keep_wb ('1),
      .iq_prf_select_is (select_is),
      .prf_all_room_wb  (fp_room_wb)
  );

  spk_bypass #(
      .CFG(CFG_SERVER)
  ) u_bypass (
      .clk               (clk),
      .rst_n             (rst_n),
      .exe_byp_int_result(int_result_ex),
      .exe_byp_fp_result (fp_result_ex),
      .byp_all_int_wb    (int_result_wb),
      .byp_all_fp_wb     (fp_result_wb),
      .byp_arb_hist_rn2  (hist_rn2),
      .arb_byp_route_rr  (hist_route_rr),
      .byp_dsp_value_rr  (hist_value_rr),
      .iq_byp_uop_pl     ('0),
      .byp_exe_valid_ex  (issue_valid_ex),
      .byp_exe_uop_ex    (issue_uop_ex),
      .lsu_byp_cancel_ex ('0),
      .byp_all_cancel_is (cancel_is),
      .byp_exe_kill_ex   (kill_ex),
      .rcv_all_restore_rs(restore_rs)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reference model state
  logic [XLEN-1:0] int_value_model[INT_REGS];
  logic [XLEN-1:0] fp_value_model[FP_REGS];
  ren_uop_t [DEC_WIDTH-1:0] model_ar;
  bit model_ar_valid[DEC_WIDTH];
  bit model_ar_early[DEC_WIDTH];
  ren_uop_t [DEC_WIDTH-1:0] model_rr;
  bit model_rr_valid[DEC_WIDTH];
  bit model_adv[DEC_WIDTH];
  int model_split;
  bit model_conflict;
  bit model_stall;
  bit model_rr_accept;

  // History model: the WB cycle of each register's last kept write, the
  // fire cycle of each AR slot, and the operands RR loads in its next cycle
  typedef struct {
    int slot;
    int src;
    bit forward;
    int key;
  } rr_load_t;

  typedef struct {
    int bus_cycle;
    bit fp;
    int idx;
    int bus;
    logic [XLEN-1:0] value;
  } write_t;

  int last_wb[int];
  int write_busy[int];
  int model_ar_fire[DEC_WIDTH];
  int last_cut_at_fire[DEC_WIDTH];
  int last_cut;
  bit last_restore;
  rr_load_t model_loads[$];
  rr_load_t next_loads[$];
  write_t writes[$];
  int writes_per_cycle;

  // Stimulus state
  ren_uop_t [DEC_WIDTH-1:0] next_group;
  bit group_pending;
  bit release_reset;
  int errors;
  int cycle;

  // Statistics
  int stat_cycles;
  int stat_slots_in;
  int stat_slots_adv;
  int stat_conflicts;
  int stat_splits;
  int stat_shared;
  int stat_values;
  int stat_restores;
  int stat_forwards;
  int stat_aged;
  int stat_consts;

  function automatic void fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $fatal(1, "tb_spk_arb failed");
    end
  endfunction

  // Register name across both files
  function automatic int reg_key(ren_src_t source);
    return (source.tag.rclass == RC_FP ? 1000 : 0) + int'(source.tag.idx);
  endfunction

  function automatic int reg_bank(ren_src_t source);
    return (source.tag.rclass == RC_FP ? NUM_BANKS : 0) + int'(source.tag.idx % NUM_BANKS);
  endfunction

  // A constant register lies above the physical registers of its file
  function automatic bit is_constant(ren_src_t source);
    if (source.tag.rclass == RC_INT) return int'(source.tag.idx) >= INT_REGS;
    if (source.tag.rclass == RC_FP) return int'(source.tag.idx) >= FP_REGS;
    return 0;
  endfunction

  function automatic ren_src_t constant_src(rclass_e rclass, int k);
    ren_src_t source;
    source = '0;
    source.tag.rclass = rclass;
    source.tag.idx = PREG_W'(((rclass == RC_FP) ? FP_REGS : INT_REGS) + k);
    source.ready = 1'b1;
    return source;
  endfunction

  // A constant, like x0, is ready and reads no bank
  function automatic bit wants_read(ren_src_t source);
    return source.ready && !source.zero && source.tag.rclass inside {RC_INT, RC_FP} &&
        !is_constant(source);
  endfunction

  // A source found in the history takes no bank port. Its result must have
  // left the WB registers by the fire cycle, survive every restore since its
  // write, and still be held in the RR cycle.
  function automatic bit history_hit(int slot, int src);
    ren_src_t source = model_ar[slot].src[src];
    int w;
    if (!wants_read(source) || !last_wb.exists(reg_key(source))) return 0;
    w = last_wb[reg_key(source)];
    return w > last_cut_at_fire[slot] && model_ar_fire[slot] - w >= 1 && cycle + 1 - w <= HIST;
  endfunction

  function automatic bit history_aged(int slot, int src);
    ren_src_t source = model_ar[slot].src[src];
    int w;
    if (!wants_read(source) || !last_wb.exists(reg_key(source))) return 0;
    w = last_wb[reg_key(source)];
    return w > last_cut_at_fire[slot] && model_ar_fire[slot] - w >= 1 &&
        model_ar_fire[slot] + 2 - w <= HIST && cycle + 1 - w > HIST;
  endfunction

  // Oldest-first grant with read sharing and two ports per bank
  // Slots are tried in order. A slot advances when the distinct registers of
  // it and every older advancing slot fit in two ports per bank. The first
  // slot that does not fit stops the scan. When that slot is the oldest one
  // in AR it needs three registers in one bank, and reads them over two cycles.
  function automatic void model_arbitrate();
    int bank_regs[2*NUM_BANKS][$];
    bit older_valid = 0;

    model_split = -1;
    model_conflict = 0;
    next_loads.delete();
    for (int s = 0; s < DEC_WIDTH; s++) model_adv[s] = 0;
    if (!model_rr_accept) return;

    for (int s = 0; s < DEC_WIDTH; s++) begin
      int trial[2*NUM_BANKS][$];
      bit fits = 1;
      if (!model_ar_valid[s]) continue;
      trial = bank_regs;
      for (int i = 0; i < NUM_SRC; i++) begin
        ren_src_t source = model_ar[s].src[i];
        if (!wants_read(source) || (model_ar_early[s] && i < 2) || history_hit(s, i)) continue;
        if (!(reg_key(source) inside {trial[reg_bank(source)]})) begin
          trial[reg_bank(source)].push_back(reg_key(source));
          if (trial[reg_bank(source)].size() > BANK_READ_PORTS) fits = 0;
        end
      end
      if (!fits) begin
        model_conflict = 1;
        if (!older_valid) model_split = s;
        break;
      end
      bank_regs = trial;
      model_adv[s] = 1;
      older_valid = 1;
    end

    // Note what RR loads in the next cycle
    next_loads.delete();
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        bit early = model_ar_early[s] && i < 2;
        if (!model_ar_valid[s] || !wants_read(model_ar[s].src[i])) continue;
        if ((model_adv[s] && !early) || (model_split == s && i < 2)) begin
          next_loads.push_back('{s, i, history_hit(s, i), reg_key(model_ar[s].src[i])});
          if (history_hit(s, i)) stat_forwards++;
          if (history_aged(s, i)) stat_aged++;
        end
      end
    end
  endfunction

  function automatic void model_clock(bit fire, bit restore);
    model_loads = next_loads;
    if (restore) begin
      for (int s = 0; s < DEC_WIDTH; s++) begin
        model_ar_valid[s] = 0;
        model_ar_early[s] = 0;
        model_rr_valid[s] = 0;
      end
      model_loads.delete();
      return;
    end
    if (model_rr_accept) begin
      for (int s = 0; s < DEC_WIDTH; s++) begin
        model_rr_valid[s] = model_adv[s];
        if (model_adv[s]) model_rr[s] = model_ar[s];
      end
    end
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (model_adv[s]) begin
        model_ar_valid[s] = 0;
        model_ar_early[s] = 0;
      end
    end
    if (model_split >= 0) model_ar_early[model_split] = 1;
    if (fire) begin
      for (int s = 0; s < DEC_WIDTH; s++) begin
        model_ar_fire[s] = cycle;
        last_cut_at_fire[s] = last_cut;
        model_ar[s] = group_rn2[s];
        model_ar[s].rob = rob_rn2[s];
        model_ar[s].lq = lq_rn2[s];
        model_ar[s].sq = sq_rn2[s];
        model_ar_valid[s] = group_rn2[s].valid;
        model_ar_early[s] = 0;
      end
    end
  endfunction

  // Random source in the chosen register pattern
  function automatic ren_src_t random_source(regs_e regs, int ready_percent);
    ren_src_t source;
    int pick = $urandom_range(99, 0);
    source = '0;
    source.tag.rclass = (pick < 55) ? RC_INT : (pick < 85) ? RC_FP : RC_NONE;
    unique case (regs)
      REGS_HOT: source.tag.idx = PREG_W'($urandom_range(5, 1) * 9);
      REGS_NARROW:
      source.tag.idx = PREG_W'($urandom_range(3, 0) * NUM_BANKS + $urandom_range(1, 0));
      default:
      source.tag.idx = PREG_W'(source.tag.rclass == RC_FP ? $urandom_range(FP_REGS - 1, 0) :
                               $urandom_range(INT_REGS - 1, 0));
    endcase
    if (writes_per_cycle > 0 && source.tag.rclass != RC_NONE && $urandom_range(99, 0) < 40)
      source.tag.idx = PREG_W'(recent_register(source.tag.rclass == RC_FP, source.tag.idx));
    if (source.tag.rclass == RC_INT && $urandom_range(19, 0) == 0) begin
      source.tag.idx = '0;
      source.zero = 1'b1;
    end
    source.ready = $urandom_range(99, 0) < ready_percent;
    if (write_busy.exists(reg_key(source)) && write_busy[reg_key(source)] > cycle)
      source.ready = 1'b0;
    if (source.tag.rclass == RC_INT && !source.zero && $urandom_range(99, 0) < 8)
      source = constant_src(RC_INT, $urandom_range(INT_CONSTS - 1, 0));
    if (source.tag.rclass == RC_FP && $urandom_range(99, 0) < 8)
      source = constant_src(RC_FP, $urandom_range(FP_CONSTS - 1, 0));
    return source;
  endfunction

  // A register written in the last few cycles, or the given one
  function automatic int recent_register(bit fp, int fallback);
    int picks[$];
    foreach (last_wb[key]) begin
      if ((key >= 1000) == fp && cycle - last_wb[key] < HIST + 2) picks.push_back(key % 1000);
    end
    if (picks.size() == 0) return fallback;
    return picks[$urandom_range(picks.size()-1, 0)];
  endfunction

  function automatic ren_uop_t random_uop(regs_e regs, int ready_percent);
    ren_uop_t uop;
    uop = '0;
    uop.valid = 1'b1;
    uop.uclass = uclass_e'($urandom_range(11, 1));
    uop.func = FUNC_W'($urandom);
    uop.imm = IMM_W'($urandom);
    uop.ftag = {8'($urandom), 32'($urandom)};
    uop.dst = '{rclass: RC_INT, idx: PREG_W'($urandom_range(INT_REGS - 1, 0))};
    uop.ckpt = CKPT_W'($urandom);
    uop.bound = CKPT_W'($urandom);
    for (int i = 0; i < NUM_SRC; i++) uop.src[i] = random_source(regs, ready_percent);
    return uop;
  endfunction

  function automatic void random_group(regs_e regs, int ready_percent);
    int count = $urandom_range(DEC_WIDTH, 1);
    bit holes = $urandom_range(9, 0) == 0;
    next_group = '0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (s < count && !(holes && $urandom_range(2, 0) == 0)) begin
        next_group[s] = random_uop(regs, ready_percent);
      end
    end
    group_pending = 1;
  endfunction

  // Compare the arbiter and the register read with the model
  function automatic void check_outputs();
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (adv_ar[s] !== model_adv[s]) begin
        fail($sformatf("advance mask %b, slot %0d expected %0d", adv_ar, s, model_adv[s]));
        break;
      end
    end
    if (stall_rn2 !== model_stall)
      fail($sformatf("stall %0d, expected %0d", stall_rn2, model_stall));
    if (conflict_ar !== model_conflict) begin
      fail($sformatf("conflict %0d, expected %0d", conflict_ar, model_conflict));
    end

    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (group_rr[s].valid !== model_rr_valid[s]) begin
        fail($sformatf(
             "RR slot %0d valid %0d, expected %0d", s, group_rr[s].valid, model_rr_valid[s]));
      end else if (model_rr_valid[s]) begin
        if (group_rr[s] !== model_rr[s]) fail($sformatf("RR slot %0d micro-op differs", s));
      end
    end
    check_loads();
  endfunction

  // Compare the operands RR loads this cycle, and find no other route
  function automatic void check_loads();
    bit loaded[DEC_WIDTH][NUM_SRC];
    foreach (model_loads[n]) begin
      rr_load_t load = model_loads[n];
      bit fp = load.key >= 1000;
      int idx = load.key % 1000;
      logic [XLEN-1:0] value;
      logic [XLEN-1:0] expected;
      loaded[load.slot][load.src] = 1;
      if (hist_route_rr[load.slot][load.src].valid !== load.forward ||
          route_rr[load.slot][load.src].valid !== !load.forward) begin
        fail($sformatf(
             "RR slot %0d source %0d: bank route %0d, history %0d, expected history %0d",
             load.slot,
             load.src,
             route_rr[load.slot][load.src].valid,
             hist_route_rr[load.slot][load.src].valid,
             load.forward
             ));
        continue;
      end
      value = load.forward ? hist_value_rr[load.slot][load.src] :
          fp ? fp_value_rr[load.slot][load.src] : int_value_rr[load.slot][load.src];
      expected = fp ? fp_value_model[idx] : int_value_model[idx];
      stat_values++;
      if (value !== expected) begin
        fail($sformatf(
             "RR slot %0d source %0d (p%0d %s, %s): %h, expected %h",
             load.slot,
             load.src,
             idx,
             fp ? "FP" : "INT",
             load.forward ? "history" : "bank",
             value,
             expected
             ));
      end
    end
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        if (!loaded[s][i] && (route_rr[s][i].valid || hist_route_rr[s][i].valid || load_rr[s][i]))
          fail($sformatf("RR slot %0d source %0d: read routed without a load", s, i));
        if (loaded[s][i] && !load_rr[s][i])
          fail($sformatf("RR slot %0d source %0d: load not marked", s, i));
      end
    end
  endfunction

  // Drive this cycle's writes on the result buses, and select new ones
  // A write is kept unless a restore falls in its bus cycle or the one before.
  // The register is busy from its select until its WB cycle.
  function automatic void drive_writes(bit restore);
    write_t kept[$];
    int_result_ex = '0;
    fp_result_ex = '0;
    select_is = '0;
    foreach (writes[n]) begin
      write_t wr = writes[n];
      int key = (wr.fp ? 1000 : 0) + wr.idx;
      if (wr.bus_cycle != cycle) begin
        kept.push_back(wr);
        continue;
      end
      if (wr.fp) begin
        fp_result_ex[wr.bus].valid = 1'b1;
        fp_result_ex[wr.bus].dst   = '{rclass: RC_FP, idx: PREG_W'(wr.idx)};
        fp_result_ex[wr.bus].value = wr.value;
      end else begin
        int_result_ex[wr.bus].valid = 1'b1;
        int_result_ex[wr.bus].dst   = '{rclass: RC_INT, idx: PREG_W'(wr.idx)};
        int_result_ex[wr.bus].value = wr.value;
      end
      if (!restore && !last_restore) begin
        last_wb[key] = cycle + 1;
        if (wr.fp) fp_value_model[wr.idx] = wr.value;
        else int_value_model[wr.idx] = wr.value;
      end
    end
    writes = kept;

    for (int f = 0; f < 2; f++) begin
      int banks[$];
      for (int n = 0; n < writes_per_cycle; n++) begin
        int idx = $urandom_range(f ? FP_REGS - 1 : INT_REGS - 1, 0);
        int key = (f ? 1000 : 0) + idx;
        if (register_in_use(key) || (idx % NUM_BANKS) inside {banks}) continue;
        if (write_busy.exists(key) && write_busy[key] + HIST + 2 > cycle) continue;
        banks.push_back(idx % NUM_BANKS);
        write_busy[key] = cycle + WRITE_DELAY + 1;
        writes.push_back('{cycle + WRITE_DELAY, f, idx, n, {$urandom, $urandom}});
        select_is[f?INIT_BUSES+n : n] = '{
            valid: 1'b1,
            dst: '{rclass: f ? RC_FP : RC_INT, idx: PREG_W'(idx)},
            latency: 3'd1
        };
      end
    end
  endfunction

  // A register named by a ready source of the offered group, AR or RR
  function automatic bit register_in_use(int key);
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        if (group_pending && next_group[s].valid && reg_key(next_group[s].src[i]) == key) return 1;
        if (model_ar_valid[s] && reg_key(model_ar[s].src[i]) == key) return 1;
        if (model_rr_valid[s] && reg_key(model_rr[s].src[i]) == key) return 1;
      end
    end
    return 0;
  endfunction

  // One cycle: drive, compare, clock the model
  task automatic run_cycle(int stall_percent, bit restore);
    bit fire;
    @(negedge clk);
    if (release_reset) begin
      rst_n = 1'b1;
      release_reset = 0;
    end
    group_rn2 = group_pending ? next_group : '0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      rob_rn2[s] = '{
          wrap: 1'($urandom),
          idx: ROB_W'($urandom_range(CFG_SERVER.rob_entries - 1, 0))
      };
      lq_rn2[s] = LQ_W'($urandom);
      sq_rn2[s] = SQ_W'($urandom);
    end
    dsp_stall_rr = $urandom_range(99, 0) < stall_percent;
    restore_rs = '0;
    restore_rs.valid = restore;
    restore_rs.slot = CKPT_W'($urandom);
    drive_writes(restore);

    // Arbitrate in the model
    model_rr_accept = 1;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (model_rr_valid[s] && dsp_stall_rr) model_rr_accept = 0;
    end
    if (restore) model_rr_accept = 0;
    model_arbitrate();
    model_stall = 0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (model_ar_valid[s] && !model_adv[s]) model_stall = 1;
    end

    #1;
    check_outputs();
    fire = group_pending && !model_stall && !restore;

    // Statistics
    stat_cycles++;
    if (model_conflict) stat_conflicts++;
    if (model_split >= 0) stat_splits++;
    if (restore) stat_restores++;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (model_adv[s]) stat_slots_adv++;
      if (fire && group_rn2[s].valid) stat_slots_in++;
      for (int i = 0; i < NUM_SRC; i++) begin
        if (model_adv[s] && is_constant(model_ar[s].src[i])) stat_consts++;
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < BANK_READ_PORTS; p++) begin
        int readers = 0;
        for (int s = 0; s < DEC_WIDTH; s++) begin
          for (int i = 0; i < NUM_SRC; i++) begin
            if (route_rr[s][i].valid && route_rr[s][i].bank == BANK_W'(b) &&
                route_rr[s][i].port == 1'(p) && route_rr[s][i].rclass == RC_INT)
              readers++;
          end
        end
        if (readers > 1) stat_shared++;
      end
    end

    @(posedge clk);
    model_clock(fire, restore);
    if (fire) group_pending = 0;
    if (restore) last_cut = cycle;
    last_restore = restore;
    cycle++;
  endtask

  // Random traffic for a number of cycles
  task automatic run_random(int cycles, regs_e regs, int ready_percent, int stall_percent,
                            int restore_per_mille);
    for (int c = 0; c < cycles; c++) begin
      if (!group_pending && $urandom_range(9, 0) != 0) random_group(regs, ready_percent);
      run_cycle(stall_percent, $urandom_range(999, 0) < restore_per_mille);
    end
  endtask

  // Let the pipeline empty
  task automatic drain();
    for (int c = 0; c < 12; c++) run_cycle(0, 0);
  endtask

  // Source helpers for directed groups
  function automatic ren_src_t ready_src(rclass_e rclass, int idx);
    ren_src_t source;
    source = '0;
    source.tag.rclass = rclass;
    source.tag.idx = PREG_W'(idx);
    source.ready = 1'b1;
    return source;
  endfunction

  function automatic ren_uop_t uop_reading(ren_src_t a, ren_src_t b, ren_src_t c);
    ren_uop_t uop = random_uop(REGS_UNIFORM, 0);
    uop.src[0] = a;
    uop.src[1] = b;
    uop.src[2] = c;
    return uop;
  endfunction

  // Check a directed advance mask on top of the model comparison
  function automatic void expect_adv(logic [DEC_WIDTH-1:0] expected, string what);
    if (adv_ar !== expected) fail($sformatf("%s: advance %b, expected %b", what, adv_ar, expected));
  endfunction

  task automatic directed_cycle(logic [DEC_WIDTH-1:0] expected, string what);
    fork
      run_cycle(0, 0);
      begin
        @(negedge clk);
        #2;
        expect_adv(expected, what);
      end
    join
  endtask

  // Every slot reads one register: one port, no stall
  task automatic directed_same_register();
    int stalls = 0;
    for (int g = 0; g < 20; g++) begin
      ren_src_t same = ready_src((g % 2 == 0) ? RC_INT : RC_FP, 3 + 8 * (g % 5));
      next_group = '0;
      for (int s = 0; s < DEC_WIDTH; s++)
      next_group[s] = uop_reading(same, same, ready_src(RC_NONE, 0));
      group_pending = 1;
      run_cycle(0, 0);
      if (stall_rn2 || conflict_ar) stalls++;
    end
    drain();
    if (stalls != 0) fail($sformatf("same-register groups stalled in %0d cycles", stalls));
  endtask

  // Slot 3 brings a third register into bank 2 and waits one cycle with 4 and 5
  task automatic directed_conflict_slot3();
    ren_src_t none = ready_src(RC_NONE, 0);
    next_group = '0;
    next_group[0] = uop_reading(ready_src(RC_INT, 2), ready_src(RC_INT, 13), none);
    next_group[1] = uop_reading(ready_src(RC_INT, 10), ready_src(RC_FP, 2), none);
    next_group[2] = uop_reading(ready_src(RC_INT, 2), ready_src(RC_INT, 10), none);
    next_group[3] = uop_reading(ready_src(RC_INT, 18), none, none);
    next_group[4] = uop_reading(ready_src(RC_INT, 5), none, none);
    next_group[5] = uop_reading(ready_src(RC_FP, 10), ready_src(RC_INT, 13), none);
    group_pending = 1;
    run_cycle(0, 0);
    directed_cycle(6'b000111, "conflict in slot 3, first cycle");
    if (!conflict_ar) fail("conflict in slot 3 not counted");
    directed_cycle(6'b111000, "conflict in slot 3, second cycle");
    drain();
  endtask

  // FMA with three FP registers in one bank, at slot 0 and behind two others
  task automatic directed_fma();
    ren_src_t none = ready_src(RC_NONE, 0);
    next_group = '0;
    next_group[0] = uop_reading(ready_src(RC_FP, 4), ready_src(RC_FP, 12), ready_src(RC_FP, 20));
    next_group[1] = uop_reading(ready_src(RC_FP, 4), ready_src(RC_INT, 7), none);
    group_pending = 1;
    run_cycle(0, 0);
    directed_cycle(6'b000000, "FMA in slot 0, first cycle");
    if (!conflict_ar) fail("FMA split not counted as a conflict");
    directed_cycle(6'b000011, "FMA in slot 0, second cycle");
    drain();

    next_group = '0;
    next_group[0] = uop_reading(ready_src(RC_INT, 1), ready_src(RC_FP, 9), none);
    next_group[1] = uop_reading(ready_src(RC_FP, 17), none, none);
    next_group[2] = uop_reading(ready_src(RC_FP, 1), ready_src(RC_FP, 9), ready_src(RC_FP, 25));
    next_group[3] = uop_reading(ready_src(RC_FP, 1), ready_src(RC_FP, 9), ready_src(RC_FP, 25));
    group_pending = 1;
    run_cycle(0, 0);
    directed_cycle(6'b000011, "FMA in slot 2, older slots");
    directed_cycle(6'b000000, "FMA in slot 2, early read");
    directed_cycle(6'b000100, "FMA in slot 2, last read");
    directed_cycle(6'b000000, "FMA in slot 3, early read");
    directed_cycle(6'b001000, "FMA in slot 3, last read");
    drain();
  endtask

  // Constants in banks whose two ports are taken: without their own port every slot advances
  task automatic directed_constants();
    next_group = '0;
    next_group[0] =
        uop_reading(ready_src(RC_INT, 8), ready_src(RC_INT, 16), constant_src(RC_INT, 0));
    next_group[1] =
        uop_reading(ready_src(RC_INT, 9), ready_src(RC_INT, 17), constant_src(RC_INT, 1));
    next_group[2] =
        uop_reading(ready_src(RC_INT, 10), ready_src(RC_INT, 18), constant_src(RC_INT, 2));
    next_group[3] = uop_reading(ready_src(RC_FP, 8), ready_src(RC_FP, 16), constant_src(RC_FP, 0));
    next_group[4] = uop_reading(ready_src(RC_FP, 9), ready_src(RC_FP, 17), constant_src(RC_FP, 1));
    next_group[5] =
        uop_reading(constant_src(RC_INT, 0), constant_src(RC_FP, 0), constant_src(RC_INT, 2));
    group_pending = 1;
    run_cycle(0, 0);
    directed_cycle(6'b111111, "constants beside two reads of their bank");
    if (conflict_ar) fail("constant sources counted in a bank conflict");
    drain();
  endtask

  // Restore while AR holds a stalled group and while an FMA is half read
  task automatic directed_restore();
    ren_src_t none = ready_src(RC_NONE, 0);
    next_group = '0;
    next_group[0] = uop_reading(ready_src(RC_INT, 3), ready_src(RC_INT, 11), none);
    next_group[1] = uop_reading(ready_src(RC_INT, 19), none, none);
    group_pending = 1;
    run_cycle(0, 0);
    run_cycle(0, 1);
    next_group[0] = uop_reading(ready_src(RC_INT, 6), none, none);
    next_group[1] = '0;
    group_pending = 1;
    directed_cycle(6'b000000, "group loading after restore");
    directed_cycle(6'b000001, "group after restore");
    drain();

    next_group = '0;
    next_group[0] = uop_reading(ready_src(RC_FP, 5), ready_src(RC_FP, 13), ready_src(RC_FP, 21));
    group_pending = 1;
    run_cycle(0, 0);
    run_cycle(0, 0);
    run_cycle(0, 1);
    next_group[0] = uop_reading(ready_src(RC_FP, 5), ready_src(RC_FP, 13), ready_src(RC_FP, 21));
    group_pending = 1;
    run_cycle(0, 0);
    directed_cycle(6'b000000, "FMA after restore, early read");
    directed_cycle(6'b000001, "FMA after restore, last read");
    drain();
  endtask

  // Write every register once through the result buses
  task automatic load_registers();
    int total = INT_REGS > FP_REGS ? INT_REGS : FP_REGS;
    for (int base = 0; base < total + 3 * INIT_BUSES; base += INIT_BUSES) begin
      @(negedge clk);
      select_is = '0;
      int_result_ex = '0;
      fp_result_ex = '0;
      for (int b = 0; b < INIT_BUSES; b++) begin
        int idx = base + b;
        int done = idx - WRITE_DELAY * INIT_BUSES;
        if (idx < INT_REGS) begin
          select_is[b] = '{
              valid: 1'b1,
              dst: '{rclass: RC_INT, idx: PREG_W'(idx)},
              latency: 3'd1
          };
        end
        if (idx < FP_REGS) begin
          select_is[INIT_BUSES+b] = '{
              valid: 1'b1,
              dst: '{rclass: RC_FP, idx: PREG_W'(idx)},
              latency: 3'd1
          };
        end
        if (done >= 0 && done < INT_REGS) begin
          int_value_model[done]  = {$urandom, $urandom};
          int_result_ex[b].valid = 1'b1;
          int_result_ex[b].dst   = '{rclass: RC_INT, idx: PREG_W'(done)};
          int_result_ex[b].value = int_value_model[done];
        end
        if (done >= 0 && done < FP_REGS) begin
          fp_value_model[done]  = {$urandom, $urandom};
          fp_result_ex[b].valid = 1'b1;
          fp_result_ex[b].dst   = '{rclass: RC_FP, idx: PREG_W'(done)};
          fp_result_ex[b].value = fp_value_model[done];
        end
      end
    end
    @(negedge clk);
    select_is = '0;
    int_result_ex = '0;
    fp_result_ex = '0;
    repeat (12) @(negedge clk);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_spk_arb: seed %0d", seed);

    errors = 0;
    cycle = 0;
    group_pending = 0;
    release_reset = 0;
    group_rn2 = '0;
    rob_rn2 = '0;
    lq_rn2 = '0;
    sq_rn2 = '0;
    dsp_stall_rr = 1'b0;
    restore_rs = '0;
    select_is = '0;
    int_result_ex = '0;
    fp_result_ex = '0;
    writes_per_cycle = 0;
    last_cut = 0;
    last_restore = 0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      model_ar_valid[s] = 0;
      model_ar_early[s] = 0;
      model_rr_valid[s] = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    $display("loading %0d integer and %0d FP registers", INT_REGS, FP_REGS);
    load_registers();

    $display("directed: every slot reads one register");
    directed_same_register();
    $display("directed: conflict in slot 3");
    directed_conflict_slot3();
    $display("directed: FMA with three registers in one bank");
    directed_fma();
    $display("directed: restore in mid-stall");
    directed_restore();
    $display("directed: constant sources take no bank port");
    directed_constants();

    $display("random: uniform registers, %0d writes a cycle in each file", RANDOM_WRITES);
    writes_per_cycle = RANDOM_WRITES;
    run_random(3000, REGS_UNIFORM, 60, 20, 5);
    $display("  %0d cycles, %0d slots in, %0d conflicts, %0d splits", stat_cycles, stat_slots_in,
             stat_conflicts, stat_splits);
    $display("random: hot registers, read sharing");
    run_random(3000, REGS_HOT, 80, 20, 5);
    $display("  %0d cycles, %0d slots in, %0d conflicts, %0d splits", stat_cycles, stat_slots_in,
             stat_conflicts, stat_splits);
    $display("random: narrow banks, many conflicts");
    run_random(3000, REGS_NARROW, 80, 30, 10);
    $display("  %0d cycles, %0d slots in, %0d conflicts, %0d splits", stat_cycles, stat_slots_in,
             stat_conflicts, stat_splits);
    writes_per_cycle = 0;
    drain();
    $display("  %0d sources forwarded from the history, %0d aged out in AR", stat_forwards,
             stat_aged);

    $display("reset in mid-traffic");
    for (int k = 0; k < 3; k++) begin
      run_random(50 + 7 * k, REGS_NARROW, 80, 30, 0);
      @(negedge clk);
      rst_n = 1'b0;
      group_rn2 = '0;
      dsp_stall_rr = 1'b0;
      @(posedge clk);
      for (int s = 0; s < DEC_WIDTH; s++) begin
        model_ar_valid[s] = 0;
        model_ar_early[s] = 0;
        model_rr_valid[s] = 0;
      end
      model_loads.delete();
      last_cut = cycle;

      // Offer a group in the first cycle after reset
      if (!group_pending) random_group(REGS_NARROW, 80);
      release_reset = 1;
      run_random(200, REGS_UNIFORM, 60, 20, 5);
    end
    drain();

    $display("%0d cycles, %0d slots advanced, %0d values checked, %0d shared ports, %0d restores",
             stat_cycles, stat_slots_adv, stat_values, stat_shared, stat_restores);
    if (stat_splits == 0) fail("no split read exercised");
    if (stat_shared == 0) fail("no read sharing exercised");
    if (stat_conflicts == 0) fail("no conflict exercised");
    if (stat_forwards == 0) fail("no history forward exercised");
    if (stat_aged == 0) fail("no history hit aged out in AR");
    $display("%0d constant sources advanced without a read", stat_consts);
    if (stat_consts == 0) fail("no constant source exercised");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_spk_arb failed");
    end
  end

  initial begin
    #10_000_000;
    $display("TEST FAILED: timeout");
    $fatal(1, "tb_spk_arb timeout");
  end

endmodule
