// Micro-op stream and decode driver

class spk_tb_stream;
  spk_tb_knobs k;
  spk_tb_log log;

  spk_tb_item content[longint unsigned];
  spk_tb_item script[$];
  bit script_only;
  bit enabled;
  bit simple_wrong_path;
  longint unsigned cursor;
  longint unsigned next_path;
  longint unsigned next_ftag;
  int sp_pct;

  // Offered group
  bit offer_valid;
  bit offer_throwaway;
  dec_group_t offer;
  spk_tb_uop offer_uops[$];
  bit need_new_stream;
  int gap_count;
  longint unsigned throwaway_cursor;

  // Writers of each class by stream position, for dependence distances
  typedef struct {
    longint unsigned seq;
    areg_t dst;
  } writer_t;
  writer_t writers_int[$];
  writer_t writers_fp[$];
  longint unsigned seq;
  int dep_span;
  bit [63:0] rng_state;

  // Branches that the branch unit has resolved, fetched once more on their correct path
  bit corrected[longint unsigned];
  bit hold_corrected;

  // Branches fetched on their corrected path since decode followed a resolution. They stay
  // corrected until the flush shows whether the block kept the restart
  bit hold_followed;
  bit followed_fetch[longint unsigned];

  // Dataflow models fed with the main path in program order
  spk_tb_ideal ideal[$];

  // Destination of the last idiom, which a micro-op a few positions on will read
  bit reader_pending;
  areg_t reader_reg;
  int reader_wait;

  // Register that the next writer of its class takes over, once the idiom's reader is placed
  bit rewrite_pending;
  areg_t rewrite_reg;

  // Micro-ops planned after a move, taken in order ahead of new draws. An entry without valid
  // set stands for one ordinary micro-op between them
  dec_uop_t move_plan[$];
  longint move_chains;
  longint move_overwrites;

  function new(spk_tb_knobs knobs, spk_tb_log log_h, longint unsigned first_ftag);
    k = knobs;
    log = log_h;
    next_path = 1;
    next_ftag = first_ftag;
    cursor = 0;
    sp_pct = k.sp_pct;
    dep_span = k.dep_span;
    rng_state = k.own_stream_rng ? 64'h9e37_79b9_7f4a_7c15 ^ 64'(k.seed) : '0;
    enabled = 1'b1;
  endfunction

  // Draw from the stream's own generator when it has one, so that the stream does not depend
  // on how the block's timing interleaves the other draws of the testbench
  function int unsigned draw();
    if (rng_state == 0) return $urandom;
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function int rand_range(int lo, int hi);
    return lo + int'(draw() % (hi - lo + 1));
  endfunction

  function bit chance_pm(int pm);
    return int'(draw() % 1000) < pm;
  endfunction

  // Pick a source register of one class
  function areg_t pick_src(rclass_e rc);
    areg_t r;
    r.rclass = rc;
    if (rc == RC_INT && k.all_sp) begin
      r.idx = 5'd2;
      return r;
    end
    if (rc == RC_INT && int'(draw() % 100) < sp_pct) begin
      r.idx = 5'd2;
      return r;
    end
    if (dep_span > 0) return pick_by_distance(rc, rand_range(1, dep_span));
    r.idx = LREG_W'(draw());
    return r;
  endfunction

  // Name the destination of the youngest writer of the class at least distance micro-ops back
  function areg_t pick_by_distance(rclass_e rc, int distance);
    areg_t r;
    longint unsigned target;
    target = seq - longint'(distance);
    if (longint'(distance) <= seq && rc == RC_INT) begin
      for (int i = writers_int.size() - 1; i >= 0; i--)
      if (writers_int[i].seq <= target) return writers_int[i].dst;
    end
    if (longint'(distance) <= seq && rc == RC_FP) begin
      for (int i = writers_fp.size() - 1; i >= 0; i--)
      if (writers_fp[i].seq <= target) return writers_fp[i].dst;
    end
    r.rclass = rc;
    r.idx = LREG_W'(draw());
    return r;
  endfunction

  // Pick a destination; the stack pointer is written only by the prologue
  function areg_t pick_dst(rclass_e rc);
    areg_t r;
    r.rclass = rc;
    r.idx = LREG_W'(draw());
    while (rc == RC_INT && r.idx == 5'd2 && (sp_pct > 0 || k.all_sp)) r.idx = LREG_W'(draw());
    if (rc == RC_INT && r.idx != '0) begin
      writers_int.push_back('{seq: seq, dst: r});
      if (writers_int.size() > ROB_ENTRIES) void'(writers_int.pop_front());
    end else if (rc == RC_FP) begin
      writers_fp.push_back('{seq: seq, dst: r});
      if (writers_fp.size() > ROB_ENTRIES) void'(writers_fp.pop_front());
    end
    return r;
  endfunction

  function uclass_e pick_class();
    int total;
    int roll;
    int w[13];
    uclass_e c[13];
    w = '{
        k.w_alu,
        k.w_branch,
        k.w_jal,
        k.w_jalr,
        k.w_mul,
        k.w_div,
        k.w_load,
        k.w_store,
        k.int_only ? 0 : k.w_fpu,
        k.int_only ? 0 : k.w_fdiv,
        k.int_only ? 0 : k.w_f2i,
        k.w_sys,
        k.w_nop
    };
    c = '{
        UC_ALU,
        UC_BRANCH,
        UC_JAL,
        UC_JALR,
        UC_MUL,
        UC_DIV,
        UC_LOAD,
        UC_STORE,
        UC_FPU,
        UC_FDIV,
        UC_F2I,
        UC_SYS,
        UC_NOP
    };
    total = 0;
    foreach (w[i]) total += w[i];
    roll = int'(draw() % total);
    foreach (w[i]) begin
      if (roll < w[i]) return c[i];
      roll -= w[i];
    end
    return UC_ALU;
  endfunction

  // Build a micro-op of a given class with registers from the register model
  function dec_uop_t make_uop(uclass_e uc);
    dec_uop_t u;
    u = '0;
    u.valid = 1'b1;
    u.uclass = uc;
    u.func = FUNC_W'(draw());
    u.imm = IMM_W'(draw());
    case (uc)
      UC_ALU: begin
        u.src[0] = pick_src(RC_INT);
        if (draw() % 2 != 0) u.src[1] = pick_src(RC_INT);
        u.dst = pick_dst(RC_INT);
      end
      UC_BRANCH: begin
        u.src[0] = pick_src(RC_INT);
        u.src[1] = pick_src(RC_INT);
      end
      UC_JAL:  u.dst = pick_dst(RC_INT);
      UC_JALR, UC_SYS: begin
        u.src[0] = pick_src(RC_INT);
        u.dst = pick_dst(RC_INT);
      end
      UC_MUL, UC_DIV: begin
        u.src[0] = pick_src(RC_INT);
        u.src[1] = pick_src(RC_INT);
        u.dst = pick_dst(RC_INT);
      end
      UC_LOAD: begin
        u.src[0] = pick_src(RC_INT);
        u.dst = (!k.int_only && draw() % 100 < 30) ? pick_dst(RC_FP) : pick_dst(RC_INT);
      end
      UC_STORE: begin
        u.src[0] = pick_src(RC_INT);
        u.src[1] = (!k.int_only && draw() % 100 < 40) ? pick_src(RC_FP) : pick_src(RC_INT);
      end
      UC_FPU: begin
        if (draw() % 100 < 10) u.src[0] = pick_src(RC_INT);
        else begin
          u.src[0] = pick_src(RC_FP);
          u.src[1] = pick_src(RC_FP);
          if (draw() % 100 < 30) u.src[2] = pick_src(RC_FP);
        end
        u.dst = pick_dst(RC_FP);
      end
      UC_FDIV: begin
        u.src[0] = pick_src(RC_FP);
        u.src[1] = pick_src(RC_FP);
        u.dst = pick_dst(RC_FP);
      end
      UC_F2I: begin
        u.src[0] = pick_src(RC_FP);
        if (draw() % 2 != 0) u.src[1] = pick_src(RC_FP);
        u.dst = pick_dst(RC_INT);
      end
      default: ;
    endcase
    seq++;
    return u;
  endfunction

  // Simple independent filler for wrong paths of directed tests
  function dec_uop_t make_filler();
    dec_uop_t u;
    u = '0;
    u.valid = 1'b1;
    u.uclass = (draw() % 2 != 0) ? UC_ALU : UC_NOP;
    if (u.uclass == UC_ALU) begin
      u.src[0] = '{rclass: RC_INT, idx: 5'd2};
      u.dst = '{rclass: RC_INT, idx: 5'd9 + LREG_W'(draw() % 8)};
    end

    // Mark some fillers as constants and let others read the filler registers
    if (k.idiom_pm > 0 && u.uclass == UC_ALU)
      case (draw() % 4)
        0: begin
          u.src[0] = '0;
          u.src[0].rclass = RC_INT;
          u.idiom = '{kind: ID_CONST, const_idx: CONST_IDX_W'(draw() % constant_count(RC_INT))};
        end
        1: u.src[0] = '{rclass: RC_INT, idx: 5'd9 + LREG_W'(draw() % 8)};
        default: ;
      endcase
    return u;
  endfunction

  // Micro-op that decode marks as an idiom. Most rename to a constant, and the rest are moves
  // and marks that rename ignores.
  function dec_uop_t make_idiom();
    dec_uop_t u;
    areg_t zero;
    int roll;
    u = '0;
    u.valid = 1'b1;
    u.func = FUNC_W'(draw());
    zero = '{rclass: RC_INT, idx: '0};
    roll = int'(draw() % 100);
    if (roll < 50) begin
      int index;
      int form;

      // Integer constant: ADDI, ORI or ADDIW of x0, XOR, SUB or SUBW of a register with
      // itself, or ADD, OR or ADDW of x0 with x0
      index = int'(draw() % constant_count(RC_INT));
      form = index == 0 ? int'(draw() % 3) : 0;
      u.uclass = UC_ALU;
      u.idiom = '{kind: ID_CONST, const_idx: CONST_IDX_W'(index)};
      u.imm = index == 2 ? '1 : IMM_W'(index);
      u.src[0] = zero;
      if (form == 1) begin
        u.src[0] = pick_src(RC_INT);
        u.src[1] = u.src[0];
      end else if (form == 2) u.src[1] = zero;
      u.dst = pick_dst(RC_INT);
    end else if (roll < 65) begin

      // FMV.D.X or FMV.W.X from x0
      u.uclass = UC_FPU;
      u.idiom = '{kind: ID_CONST, const_idx: CONST_IDX_W'(draw() % constant_count(RC_FP))};
      u.src[0] = zero;
      u.dst = pick_dst(RC_FP);
    end else if (roll < 73) begin

      // Copy of x0 marked as a move, which rename completes as constant 0
      u.uclass = UC_ALU;
      u.idiom.kind = ID_MOVE;
      u.src[0] = zero;
      if (draw() % 2 != 0) u.src[1] = zero;
      u.dst = pick_dst(RC_INT);
    end else if (roll < 87) begin

      // Moves, which execute: FSGNJ.D with equal sources, ADDI with 0, ADD or OR with x0
      u.idiom.kind = ID_MOVE;
      if (draw() % 3 == 0) begin
        u.uclass = UC_FPU;
        u.src[0] = pick_src(RC_FP);
        u.src[1] = u.src[0];
        u.dst = pick_dst(RC_FP);
      end else begin
        u.uclass = UC_ALU;
        u.src[0] = pick_src(RC_INT);
        if (draw() % 2 != 0) u.src[1] = zero;
        u.dst = pick_dst(RC_INT);
      end
      plan_after_move(u);
    end else begin

      // Marks that rename ignores: no renamed destination, or an index outside the table
      u.idiom.kind = ID_CONST;
      u.src[0] = zero;
      u.uclass = UC_ALU;
      case (draw() % 4)
        0: begin
          u.idiom.const_idx = CONST_IDX_W'(draw() % constant_count(RC_INT));
          u.dst = zero;
        end
        1: u.idiom.const_idx = CONST_IDX_W'(draw() % constant_count(RC_INT));
        2: begin
          u.idiom.const_idx = CONST_IDX_W'(constant_count(RC_INT));
          u.dst = pick_dst(RC_INT);
        end
        default: begin
          u.uclass = UC_FPU;
          u.idiom.const_idx = CONST_IDX_W'(constant_count(RC_FP) + int'(draw() % 2));
          u.dst = pick_dst(RC_FP);
        end
      endcase
    end
    seq++;
    return u;
  endfunction

  // Move of one register into another of the same file, as decode marks it
  function dec_uop_t make_move(areg_t from, areg_t to);
    dec_uop_t u;
    u = '0;
    u.valid = 1'b1;
    u.func = FUNC_W'(draw());
    u.idiom.kind = ID_MOVE;
    u.uclass = from.rclass == RC_FP ? UC_FPU : UC_ALU;
    u.src[0] = from;
    if (from.rclass == RC_FP) u.src[1] = from;
    else if (draw() % 2 != 0) u.src[1] = '{rclass: RC_INT, idx: '0};
    u.dst = to;
    return u;
  endfunction

  // Destination of a planned micro-op, never x0 and never the stack pointer
  function areg_t plan_dst(rclass_e rc);
    areg_t r;
    r = pick_dst(rc);
    while (rc == RC_INT && (r.idx == '0 || r.idx == 5'd2)) r.idx = LREG_W'(draw());
    return r;
  endfunction

  // Ordinary micro-op that overwrites a register and reads another
  function dec_uop_t make_overwrite(areg_t target, areg_t reads);
    dec_uop_t u;
    u = make_uop(target.rclass == RC_FP ? UC_FPU : UC_ALU);
    seq--;
    if (target.rclass == RC_FP) begin
      u.src[0] = reads.rclass == RC_FP ? reads : pick_src(RC_FP);
      u.src[1] = pick_src(RC_FP);
    end else u.src[0] = reads.rclass == RC_INT ? reads : pick_src(RC_INT);
    u.dst = target;
    return u;
  endfunction

  // Follow a move with a chain of moves, or with overwrites of its source and destination in
  // either order, near it or a few micro-ops on so that both land in one rename group or
  // in two. Every name of the register is read after the overwrites.
  function void plan_after_move(dec_uop_t move);
    areg_t from;
    areg_t to;
    areg_t next;
    areg_t last;
    int gap;
    from = move.src[0];
    to = move.dst;
    if (move_plan.size() > 0 || from.rclass != to.rclass) return;
    if (to.rclass == RC_INT && (to.idx == '0 || from.idx == '0)) return;
    gap = draw() % 2 != 0 ? 0 : rand_range(2, 8);
    repeat (gap) move_plan.push_back('0);
    case (draw() % 5)
      0, 1: begin
        next = plan_dst(to.rclass);
        move_plan.push_back(make_move(to, next));
        if (draw() % 2 != 0) begin
          last = plan_dst(to.rclass);
          move_plan.push_back(make_move(next, last));
        end else last = next;
        move_plan.push_back(make_overwrite(to, from));
        move_plan.push_back(make_overwrite(plan_dst(to.rclass), last));
        move_chains++;
      end
      2: begin
        move_plan.push_back(make_overwrite(from, to));
        if (draw() % 2 != 0) move_plan.push_back('0);
        move_plan.push_back(make_overwrite(to, from));
        move_plan.push_back(make_overwrite(plan_dst(to.rclass), from));
        move_overwrites++;
      end
      3: begin
        move_plan.push_back(make_overwrite(to, from));
        if (draw() % 2 != 0) move_plan.push_back('0);
        move_plan.push_back(make_overwrite(from, to));
        move_plan.push_back(make_overwrite(plan_dst(to.rclass), to));
        move_overwrites++;
      end
      default: ;
    endcase
  endfunction

  // Let a micro-op a few positions on read the destination of the last idiom. The reader takes
  // a free source slot of its class where it has one, and takes over a source only when it is
  // late, so that the stream keeps most of its bank reads. Load and store addresses are left
  // alone.
  function dec_uop_t with_idiom_reader(dec_uop_t u);
    int slot;
    if (!reader_pending) return u;
    reader_wait--;
    if (reader_wait >= 0) return u;
    slot = -1;
    if (reader_reg.rclass == RC_INT && u.uclass == UC_ALU && u.src[1].rclass == RC_NONE) slot = 1;
    if (reader_reg.rclass == RC_FP && u.uclass == UC_F2I && u.src[1].rclass == RC_NONE) slot = 1;
    if (reader_reg.rclass == RC_FP && u.uclass == UC_FPU && u.src[1].rclass == RC_FP &&
        u.src[2].rclass == RC_NONE)
      slot = 2;
    if (slot < 0 && reader_wait < -8)
      for (int i = NUM_SRC - 1; i >= 0 && slot < 0; i--)
      if (u.src[i].rclass == reader_reg.rclass && !(i == 0 && u.uclass inside {UC_LOAD, UC_STORE}))
        slot = i;
    if (slot < 0) return u;
    u.src[slot] = reader_reg;
    reader_pending = 1'b0;
    rewrite_pending = draw() % 4 != 0;
    rewrite_reg = reader_reg;
    return u;
  endfunction

  // Overwrite most idiom destinations soon after their reader. A constant that stays mapped
  // takes every later read of its register off the banks, and with one micro-op in twelve
  // eliminated that halved the bank conflicts of the recovery tests.
  function dec_uop_t with_idiom_rewrite(dec_uop_t u);
    if (!rewrite_pending || u.dst.rclass != rewrite_reg.rclass) return u;
    if (u.dst.rclass == RC_INT && u.dst.idx == '0) return u;
    u.dst = rewrite_reg;
    rewrite_pending = 1'b0;
    return u;
  endfunction

  // Idiom or reader between the items of a directed script. Constants go to x30, x31, f24 and
  // f25 and readers write x29 and f26, which the scripts of the load tests leave alone.
  function dec_uop_t script_idiom();
    dec_uop_t u;
    areg_t zero;
    areg_t int_const;
    areg_t fp_const;
    u = '0;
    u.valid = 1'b1;
    u.func = FUNC_W'(draw());
    zero = '{rclass: RC_INT, idx: '0};
    int_const = '{rclass: RC_INT, idx: 5'd30 + LREG_W'(draw() % 2)};
    fp_const = '{rclass: RC_FP, idx: 5'd24 + LREG_W'(draw() % 2)};
    case (draw() % 8)
      0, 1: begin
        u.uclass = UC_ALU;
        u.idiom = '{kind: ID_CONST, const_idx: CONST_IDX_W'(draw() % constant_count(RC_INT))};
        u.src[0] = zero;
        u.dst = int_const;
      end
      2: begin
        u.uclass = UC_FPU;
        u.idiom = '{kind: ID_CONST, const_idx: CONST_IDX_W'(draw() % constant_count(RC_FP))};
        u.src[0] = zero;
        u.dst = fp_const;
      end
      3: begin
        u.uclass = UC_ALU;
        u.src[0] = int_const;
        u.src[1] = '{rclass: RC_INT, idx: 5'd30 + LREG_W'(draw() % 2)};
        u.dst = '{rclass: RC_INT, idx: 5'd29};
      end
      4: begin
        u.uclass = UC_FPU;
        u.src[0] = fp_const;
        u.src[1] = '{rclass: RC_FP, idx: 5'd24 + LREG_W'(draw() % 2)};
        u.dst = '{rclass: RC_FP, idx: 5'd26};
      end
      5: begin
        u.uclass = UC_F2I;
        u.src[0] = fp_const;
        u.dst = '{rclass: RC_INT, idx: 5'd29};
      end
      6: begin
        u.uclass = UC_ALU;
        u.idiom = '{kind: ID_CONST, const_idx: CONST_IDX_W'(constant_count(RC_INT))};
        u.src[0] = zero;
        u.dst = '{rclass: RC_INT, idx: 5'd29};
      end
      default: begin
        u.idiom.kind = ID_MOVE;
        if (draw() % 2 != 0) begin
          u.uclass = UC_ALU;
          u.src[0] = int_const;
          u.dst = '{rclass: RC_INT, idx: 5'd29};
        end else begin
          u.uclass = UC_FPU;
          u.src[0] = fp_const;
          u.src[1] = fp_const;
          u.dst = '{rclass: RC_FP, idx: 5'd26};
        end
      end
    endcase
    return u;
  endfunction

  // Static content of a fetch position, made on first use
  virtual function spk_tb_item item_at(longint unsigned pos);
    spk_tb_item it;
    longint unsigned path;
    longint unsigned offset;
    if (content.exists(pos)) return content[pos];
    path = pos >> 32;
    offset = pos & 64'hffff_ffff;
    it = new();
    if (path == 0 && offset < tag_t'(PROLOGUE_LEN)) begin
      it.uop = '0;
      it.uop.valid = 1'b1;
      if (offset < 31) begin
        it.uop.uclass = UC_ALU;
        it.uop.dst = '{rclass: RC_INT, idx: LREG_W'(offset + 1)};
      end else begin
        it.uop.uclass = UC_FPU;
        it.uop.dst = '{rclass: RC_FP, idx: LREG_W'(offset - 31)};
      end
    end else if (path == 0 && script.size() > 0) begin
      if (k.idiom_insert && chance_pm(k.idiom_pm)) it.uop = script_idiom();
      else it = script.pop_front();
    end else if (path == 0 && script_only) begin
      return null;
    end else if (path != 0 && simple_wrong_path) begin
      it.uop = make_filler();
    end else begin
      if (move_plan.size() > 0 && move_plan[0].valid) begin
        it.uop = move_plan.pop_front();
        seq++;
      end else if (k.idiom_pm > 0 && chance_pm(k.idiom_pm)) begin
        if (move_plan.size() > 0) void'(move_plan.pop_front());
        it.uop = make_idiom();
        reader_pending = it.uop.dst.rclass == RC_FP ||
            it.uop.dst.rclass == RC_INT && it.uop.dst.idx != '0;
        reader_reg = it.uop.dst;
        reader_wait = int'(draw() % 8);
      end else begin
        if (move_plan.size() > 0) void'(move_plan.pop_front());
        it.uop = with_idiom_rewrite(with_idiom_reader(make_uop(pick_class())));
      end

      // Decode never marks a micro-op with a decode-time exception
      if (!(it.uop.uclass inside {UC_BRANCH, UC_JALR, UC_SYS, UC_NOP}) &&
          it.uop.idiom.kind == ID_NONE && chance_pm(k.dec_fault_pm)) begin
        it.uop.exc_valid = 1'b1;
        it.uop.exc_cause = CAUSE_W'(draw());
      end else if (it.uop.uclass inside {UC_LOAD, UC_STORE} && chance_pm(k.exec_fault_pm)) begin
        it.exec_fault = 1'b1;
        it.cause = CAUSE_W'(draw());
      end else if (k.device_pm > 0 && path == 0 && it.uop.uclass == UC_LOAD && chance_pm(
              k.device_pm
          )) begin
        add_device_followers(it);
      end
    end
    content[pos] = it;
    if (path == 0) foreach (ideal[i]) ideal[i].add(it.uop, stated_latency(it.uop.uclass));
    return it;
  endfunction

  // Mark a device load, and follow it in half the cases with a store and a load before the next
  // branch, so that the store can find a violation on a load bound to the committed checkpoint
  function void add_device_followers(spk_tb_item it);
    it.device = 1'b1;
    if (chance_pm(500)) begin
      spk_tb_item store;
      spk_tb_item load;
      store = new();
      store.uop = make_uop(UC_STORE);
      load = new();
      load.uop = make_uop(UC_LOAD);
      script.push_front(load);
      script.push_front(store);
    end
  endfunction

  // Number the fetched micro-ops in order
  virtual function longint unsigned fetch_tag(longint unsigned pos);
    return next_ftag++;
  endfunction

  // Build the next group from the cursor
  function void build(bit new_stream);
    int width;
    offer = '0;
    offer.new_stream = new_stream;
    offer_uops.delete();
    width = k.full_width ? DEC_WIDTH : rand_range(1, DEC_WIDTH);
    for (int s = 0; s < width; s++) begin
      spk_tb_item it;
      spk_tb_uop u;
      longint unsigned path;
      it = item_at(cursor);
      if (it == null) break;
      u = new();
      u.ftag = fetch_tag(cursor);
      u.pos = cursor;
      u.dec = it.uop;
      u.dec.valid = 1'b1;
      u.dec.ftag = FTAG_W'(u.ftag);
      u.mark = it.mark;
      u.exec_fault = it.exec_fault;
      u.exec_cause = it.cause;
      u.addr = it.addr;
      u.device = it.device;
      path = cursor >> 32;
      if (u.dec.uclass inside {UC_BRANCH, UC_JALR} && !u.dec.exc_valid)
        u.mispredict = it.force_mp || chance_pm(path == 0 ? k.mp_pm : k.wp_mp_pm);
      if (corrected.exists(cursor)) begin
        u.mispredict = 1'b0;
        if (hold_followed) followed_fetch[cursor] = 1'b1;
        else if (!hold_corrected) corrected.delete(cursor);
      end
      if (u.mispredict) begin
        u.next_pos = (next_path++) << 32;
        foreach (it.wrong_path[i]) content[u.next_pos+longint'(i)] = it.wrong_path[i];
      end else u.next_pos = cursor + 1;
      cursor = u.next_pos;
      offer.uop[s] = u.dec;
      offer_uops.push_back(u);
      if (it.end_group) begin
        gap_count = it.gap_after;
        break;
      end
    end
    offer_valid = offer_uops.size() > 0;
  endfunction

  // Move fetch to a new position; the next group starts a new stream
  function void redirect(longint unsigned pos);
    cursor = pos;
    offer_valid = 1'b0;
    offer_throwaway = 1'b0;
    need_new_stream = 1'b1;
    gap_count = 0;
  endfunction

  // Fetch the branch at a position on its correct path the next time
  function void correct(longint unsigned pos);
    corrected[pos] = 1'b1;
  endfunction

  // Drop the corrections fetched since a followed resolution once the block kept its restart, or
  // keep them for the next fetch when another restore won
  function void release_followed(bit kept);
    if (kept) foreach (followed_fetch[pos]) corrected.delete(pos);
    followed_fetch.delete();
    hold_followed = 1'b0;
  endfunction

  // Offer in the flush cycle a group that the block must discard
  function void offer_throwaway_group();
    longint unsigned keep;
    keep = cursor;
    hold_corrected = 1'b1;
    build(1'b1);
    hold_corrected = 1'b0;
    cursor = keep;
    offer_throwaway = offer_valid;
  endfunction

  // Decide the offer of this cycle
  function void step();
    if (offer_valid) return;
    if (!enabled) return;
    if (gap_count > 0) begin
      gap_count--;
      return;
    end
    if (k.gap_pct > 0 && int'(draw() % 100) < k.gap_pct) return;
    build(need_new_stream);
  endfunction

  // The group was taken at the end of this cycle
  function void taken();
    offer_valid = 1'b0;
    if (!offer_throwaway) need_new_stream = 1'b0;
    offer_throwaway = 1'b0;
  endfunction

  // A throwaway offer is not held past its cycle
  function void end_cycle();
    if (offer_throwaway) begin
      offer_valid = 1'b0;
      offer_throwaway = 1'b0;
    end
  endfunction
endclass
