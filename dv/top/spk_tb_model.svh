// Reference model of rename, dataflow and retire

class spk_tb_model;
  spk_tb_log log;

  // Kept stream in program order, oldest not yet named by a commit record first
  spk_tb_uop kept[$];
  spk_tb_uop writers[64][$];
  spk_tb_uop arch[64];
  spk_tb_uop holder_int[MAX_PREGS];
  spk_tb_uop holder_fp[MAX_PREGS];
  spk_tb_uop by_ftag[longint unsigned];
  spk_tb_uop last_popped;
  spk_tb_uop retire_log[$];
  longint unsigned graveyard[$];
  longint graveyard_cycle[$];

  rob_id_t next_rob;
  int next_lq;
  int next_sq;
  longint unsigned next_kseq;
  int taken_now;

  // Micro-ops the retire probe has shown that no taken commit record names yet
  int rtl_retired;
  bit partway;
  bit trace;

  // Precise mode as the flushes and retires imply it. An exception restore starts it, and the
  // retire of the first region end after that restore ends it
  bit precise_mode;

  // Figures
  longint src_total;
  longint src_ready;
  longint src_unchecked;
  longint checked_operands;
  longint issued_count;
  longint retired_count;
  longint squashed_count;
  longint kept_count;
  longint dropped_at_flush;
  longint killed_count;
  longint kills_with_valid_operands;
  spk_tb_uop killed_log[$];

  // Idioms: micro-ops renamed to a constant, operands issued from one, and marked micro-ops
  // that execute
  longint elim_count;
  longint elim_retired;
  longint const_operands;
  longint marked_executed;
  longint moves_executed;

  // Moves that rename eliminates, those retired, and operands read through one
  longint move_count;
  longint move_retired;
  longint move_operands;

  function new(spk_tb_log log_h);
    log = log_h;
    for (int key = 0; key < 64; key++) begin
      spk_tb_uop r;
      r = new();
      r.reset_state = 1'b1;
      r.kept = 1'b1;
      r.retired = 1'b1;
      r.completed = 1'b1;
      r.dec.dst.rclass = key < 32 ? RC_INT : RC_FP;
      r.dec.dst.idx = LREG_W'(key % 32);
      r.rn_dst = '{rclass: r.dec.dst.rclass, idx: PREG_W'(key % 32)};
      arch[key] = r;
    end
    for (int p = 0; p < 32; p++) begin
      holder_int[p] = arch[p];
      holder_fp[p]  = arch[32+p];
    end
    next_rob  = '0;
    next_lq   = 0;
    next_sq   = 0;
    next_kseq = 1;
  endfunction

  // Distance from the oldest kept micro-op to a ROB id
  function int cut_of(rob_id_t r);
    rob_id_t base;
    base = kept.size() > 0 ? kept[0].rob : next_rob;
    return (rob_linear(r) - rob_linear(base) + 2 * ROB_ENTRIES) % (2 * ROB_ENTRIES);
  endfunction

  function int index_of(spk_tb_uop u);
    if (kept.size() == 0) return -1;
    return int'(u.kseq - kept[0].kseq);
  endfunction

  function longint unsigned base_kseq();
    return kept.size() > 0 ? kept[0].kseq : next_kseq;
  endfunction

  // Follow the retire slots of this cycle
  function void note_retire(retire_t [RET_WIDTH-1:0] slots, bit precise);
    for (int k = 0; k < RET_WIDTH; k++) begin
      spk_tb_uop u;
      if (!slots[k].valid) break;
      if (rtl_retired >= kept.size()) begin
        log.fail("retire slots name more micro-ops than are in flight");
        break;
      end
      u = kept[rtl_retired];
      if (!u.completed) log.fail($sformatf("%s retired before it completed", u.name()));
      if (u.precise_marked)
        log.fail($sformatf("%s retired while marked by a precise report", u.name()));
      if (u.writes_reg() && (slots[k].dst != u.ptag || slots[k].dst_lreg != u.dec.dst.idx))
        log.fail($sformatf(
                 "%s retired with destination %s p%0d (x%0d), expected p%0d",
                 u.name(),
                 slots[k].dst.rclass.name(),
                 slots[k].dst.idx,
                 slots[k].dst_lreg,
                 u.ptag.idx
                 ));
      if (slots[k].move !== (u.move && !is_constant_tag(u.ptag)))
        log.fail($sformatf("%s retired with move %b, the model %s it", u.name(), slots[k].move,
                           u.move ? string'("eliminates") : string'("does not eliminate")));
      u.rtl_retired = 1'b1;
      rtl_retired++;
      if (trace)
        log.note($sformatf("retire %s, region end %0d, precise %0d", u.name(), u.region_end, precise
                 ));
      partway = !u.region_end && !precise;
      if (u.region_end) precise_mode = 1'b0;
    end
  endfunction

  // First micro-op that a replay of a load restores, as a sequence number
  function longint unsigned replay_start(spk_tb_uop load);
    int start;
    start = 0;
    for (int i = index_of(load) - 1; i >= 0; i--)
    if (kept[i].region_end) begin
      start = i + 1;
      break;
    end
    if (start < rtl_retired) start = rtl_retired;
    return base_kseq() + longint'(start);
  endfunction

  // Enter one kept micro-op as rename sees it
  function void enter(spk_tb_uop u, longint accept_cycle, bit measure);
    u.kept = 1'b1;
    u.kseq = next_kseq++;
    u.accept_cycle = accept_cycle;
    u.rob = next_rob;
    next_rob = rob_add(next_rob, 1, ROB_ENTRIES);
    if (u.is_load()) begin
      u.lq = LQ_W'(next_lq);
      next_lq = (next_lq + 1) % LQ_ENTRIES;
    end
    if (u.is_store()) begin
      u.sq = SQ_W'(next_sq);
      next_sq = (next_sq + 1) % SQ_ENTRIES;
    end

    // Resolve sources to their youngest older producers
    for (int i = 0; i < NUM_SRC; i++) begin
      areg_t s;
      s = u.dec.src[i];
      u.prod[i] = null;
      if (s.rclass == RC_NONE || (s.rclass == RC_INT && s.idx == '0)) continue;
      if (writers[reg_key(s)].size() > 0) u.prod[i] = writers[reg_key(s)][$];
      else u.prod[i] = arch[reg_key(s)];
      if (measure && !u.prod[i].reset_state) begin
        src_total++;
        if (u.prod[i].retired || (u.prod[i].has_result && u.prod[i].result_cycle <= accept_cycle))
          src_ready++;
      end
    end

    // Record the new writer
    if (u.writes_reg()) begin
      spk_tb_uop prev;
      int key;
      key = reg_key(u.dec.dst);
      prev = writers[key].size() > 0 ? writers[key][$] : arch[key];
      prev.next_writer = u;
      writers[key].push_back(u);
    end

    if (u.no_exec()) begin
      u.completed = 1'b1;
      u.result_cycle = accept_cycle;
    end

    // Complete an eliminated micro-op with its constant, as if its result came at rename
    if (idiom_constant(u.dec) >= 0) begin
      u.elim = 1'b1;
      u.ptag = constant_tag(u.dec.dst.rclass, idiom_constant(u.dec));
      u.value = constant_value(u.dec.dst.rclass, idiom_constant(u.dec));
      u.fflags = '0;
      u.has_result = 1'b1;
      u.completed = 1'b1;
      u.result_cycle = accept_cycle;
      elim_count++;
    end
    by_ftag[ftag_key(u.ftag)] = u;
    kept.push_back(u);
    kept_count++;
  endfunction

  // Check whether rename may eliminate a move from its own decode fields
  function bit movable(dec_uop_t d);
    bit renamed;
    renamed = d.dst.rclass == RC_FP || d.dst.rclass == RC_INT && d.dst.idx != '0;
    if (!renamed || !(d.uclass inside {UC_ALU, UC_FPU}) || d.idiom.kind != ID_MOVE) return 1'b0;
    if (d.src[0].rclass != d.dst.rclass) return 1'b0;
    return !(d.src[0].rclass == RC_INT && d.src[0].idx == '0);
  endfunction

  // Producer whose result a source reads, past any eliminated moves
  function spk_tb_uop source_of(spk_tb_uop p);
    while (p != null && p.move) p = p.prod[0];
    return p;
  endfunction

  // Tag that a producer's destination holds at rename of its readers
  function ptag_t tag_of(spk_tb_uop p);
    if (p.elim || p.move) return p.ptag;
    if (!p.reset_state && p.rn2_cycle < 0)
      log.fail($sformatf("model has no rename tag for %s", p.name()));
    return p.rn_dst;
  endfunction

  // Decide the moves of one rename group, oldest slot first. A move executes when an older
  // move-marked slot of its group writes its source 0, whether or not that slot was eliminated
  function void rename_group(spk_tb_uop group[$], longint rn1_cycle);
    for (int s = 0; s < group.size(); s++) begin
      spk_tb_uop u;
      spk_tb_uop root;
      bit blocked;
      u = group[s];
      if (!movable(u.dec) || u.squashed) continue;
      blocked = 1'b0;
      for (int o = 0; o < s; o++)
      if (group[o].dec.idiom.kind == ID_MOVE && group[o].dec.dst == u.dec.src[0]) blocked = 1'b1;
      if (blocked) continue;

      // Complete the move at rename with the tag of its source
      u.move = 1'b1;
      u.ptag = tag_of(u.prod[0]);
      u.fflags = '0;
      u.completed = 1'b1;
      u.result_cycle = rn1_cycle;
      move_count++;

      // Keep the register of the source held while the move names it
      root = source_of(u.prod[0]);
      if (!root.elim) root.sharers.push_back(u);
    end
  endfunction

  // Remove the youngest kept micro-op
  function void squash_youngest(longint cycle);
    spk_tb_uop u;
    u = kept.pop_back();
    u.squashed = 1'b1;
    u.squash_cycle = cycle;
    squashed_count++;
    if (u.writes_reg()) begin
      int key;
      spk_tb_uop w;
      key = reg_key(u.dec.dst);
      w   = writers[key].pop_back();
      if (w != u) log.fail($sformatf("model writer list out of order at %s", u.name()));
      if (writers[key].size() > 0) writers[key][$].next_writer = null;
      else arch[key].next_writer = null;
    end
    if (u.is_load()) next_lq = int'(u.lq);
    if (u.is_store()) next_sq = int'(u.sq);
    next_rob  = u.rob;
    next_kseq = u.kseq;
    graveyard.push_back(ftag_key(u.ftag));
    graveyard_cycle.push_back(cycle);
  endfunction

  // Forget squashed records once no port can present them
  function void bury(longint cycle);
    while (graveyard.size() > 0 && graveyard_cycle[0] + 4 < cycle) begin
      by_ftag.delete(graveyard[0]);
      void'(graveyard.pop_front());
      void'(graveyard_cycle.pop_front());
    end
  endfunction

  // Check whether an older owner has given up its physical register
  function bit released(spk_tb_uop h);
    spk_tb_uop nw;
    if (h == null || h.squashed) return 1'b1;
    nw = h.next_writer;
    if (nw == null) return 1'b0;
    if (nw.retired) return 1'b1;
    if (!nw.squashed && nw.rtl_retired) return 1'b1;
    return 1'b0;
  endfunction

  // Check that every name of a register is gone: its writer's and those of its moves
  function bit all_released(spk_tb_uop h, output spk_tb_uop holder);
    holder = h;
    if (!released(h)) return 1'b0;
    if (h == null) return 1'b1;
    foreach (h.sharers[i])
    if (!released(h.sharers[i])) begin
      holder = h.sharers[i];
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Check an issued micro-op against the model. A killed micro-op is checked like any other
  // except for its operands, and it must be presented again without the kill exactly once
  function spk_tb_uop check_issue(int port, iss_uop_t iss, longint cycle, bit kill);
    spk_tb_uop u;
    bit operands_valid;
    if (!by_ftag.exists(tag_t'(iss.ctl.ftag))) begin
      log.fail($sformatf("port %0d issued unknown ftag %0d", port, iss.ctl.ftag));
      return null;
    end
    u = by_ftag[tag_t'(iss.ctl.ftag)];
    if (u.squashed) begin
      if (u.squash_cycle != cycle)
        log.fail($sformatf(
                 "port %0d issued %s, squashed at cycle %0d", port, u.name(), u.squash_cycle));
      dropped_at_flush++;
      return null;
    end
    if (u.elim || u.move) begin
      log.fail($sformatf(
               "port %0d %s %s, which rename completes as %s p%0d",
               port,
               kill ? string'("presented and killed") : string'("issued"),
               u.name(),
               u.move ? string'("a move to") : string'("constant"),
               u.ptag.idx
               ));
      return null;
    end
    if (u.issued) begin
      log.fail($sformatf(
               "port %0d %s %s a second time (first at %0d)",
               port,
               kill ? string'("presented and killed") : string'("issued"),
               u.name(),
               u.issue_cycle
               ));
      return null;
    end
    if (!spec_port_accepts(port_e'(port), u.dec.uclass))
      log.fail($sformatf("port %0d cannot execute %s", port, u.name()));
    if (iss.ctl.uclass != u.dec.uclass || iss.ctl.func != u.dec.func || iss.ctl.imm != u.dec.imm)
      log.fail($sformatf("port %0d: class, function or immediate of %s changed", port, u.name()));
    if (iss.ctl.rob != u.rob)
      log.fail($sformatf(
               "port %0d: %s carries rob %0d.%0d", port, u.name(), iss.ctl.rob.wrap, iss.ctl.rob.idx
               ));
    if (u.is_load() && iss.ctl.lq != u.lq)
      log.fail($sformatf("%s carries LQ %0d, expected %0d", u.name(), iss.ctl.lq, u.lq));
    if (u.is_store() && iss.ctl.sq != u.sq)
      log.fail($sformatf("%s carries SQ %0d, expected %0d", u.name(), iss.ctl.sq, u.sq));

    // Compare operands with their producers, except on a killed presentation
    operands_valid = 1'b1;
    for (int i = 0; i < NUM_SRC; i++) begin
      spk_tb_uop p;
      logic [XLEN-1:0] expected;
      p = source_of(u.prod[i]);
      if (p == null) expected = '0;
      else if (p.reset_state) begin
        if (!kill) src_unchecked++;
        continue;
      end else if (!p.has_result || p.result_cycle >= cycle) begin
        operands_valid = 1'b0;
        if (kill) continue;
        if (p.cancel_cycle >= 0 && p.cancel_cycle < cycle)
          log.fail($sformatf(
                   "%s issued without a kill, source %0d from %s whose miss was reported at %0d",
                   u.name(),
                   i,
                   p.name(),
                   p.cancel_cycle
                   ));
        else if (p.kills > 0)
          log.fail($sformatf(
                   "%s issued without a kill, source %0d from %s, killed at %0d and not issued again",
                   u.name(),
                   i,
                   p.name(),
                   p.kill_cycle
                   ));
        else
          log.fail($sformatf(
                   "%s source %0d issued before its producer %s presented a result",
                   u.name(),
                   i,
                   p.name()
                   ));
        continue;
      end else expected = p.value;
      if (kill) begin
        if (iss.opnd[i] !== expected) operands_valid = 1'b0;
        continue;
      end
      checked_operands++;
      if (p != null && p.elim) const_operands++;
      if (u.prod[i] != null && u.prod[i].move) move_operands++;
      if (iss.opnd[i] !== expected)
        log.fail($sformatf(
                 "%s source %0d (%s %0d): operand %h, expected %h from %s",
                 u.name(),
                 i,
                 u.dec.src[i].rclass.name(),
                 u.dec.src[i].idx,
                 iss.opnd[i],
                 expected,
                 p == null ? string'("zero") : p.name()
                 ));
    end

    // Check the destination and register ownership
    if (!u.writes_reg()) begin
      if (iss.ctl.dst.rclass != RC_NONE)
        log.fail($sformatf("%s without a destination carries a destination tag", u.name()));
    end else if (iss.ctl.dst.rclass != u.dec.dst.rclass) begin
      log.fail($sformatf("%s destination class %s", u.name(), iss.ctl.dst.rclass.name()));
    end else if (is_constant_tag(iss.ctl.dst)) begin
      log.fail($sformatf("%s executes with the constant p%0d as its destination", u.name(),
                         iss.ctl.dst.idx));
    end else if (iss.ctl.dst.rclass == RC_INT && int'(iss.ctl.dst.idx) >= INT_PREGS ||
                 iss.ctl.dst.rclass == RC_FP && int'(iss.ctl.dst.idx) >= FP_PREGS) begin
      log.fail($sformatf("%s destination p%0d is out of range", u.name(), iss.ctl.dst.idx));
    end else begin
      spk_tb_uop h;
      spk_tb_uop name;
      h = iss.ctl.dst.rclass == RC_INT ? holder_int[iss.ctl.dst.idx] : holder_fp[iss.ctl.dst.idx];
      if (h != null && h != u && !all_released(h, name))
        log.fail($sformatf(
                 "%s got %s p%0d, still held by %s",
                 u.name(),
                 iss.ctl.dst.rclass.name(),
                 iss.ctl.dst.idx,
                 name.reset_state ? string'("the reset map") :
                 name.move ? {"the move ", name.name()} : name.name()
                 ));
      if (iss.ctl.dst.rclass == RC_INT) holder_int[iss.ctl.dst.idx] = u;
      else holder_fp[iss.ctl.dst.idx] = u;
    end
    u.ptag = iss.ctl.dst;

    // Record a kill and wait for the micro-op again
    if (kill) begin
      if (u.kills == 0) killed_log.push_back(u);
      u.kills++;
      u.kill_cycle = cycle;
      u.port = port;
      killed_count++;
      if (operands_valid) kills_with_valid_operands++;
      return null;
    end

    // Serializing micro-ops issue only as the oldest, after every older commit record was taken
    if (u.dec.uclass == UC_SYS && index_of(u) + taken_now > 0)
      log.fail($sformatf(
               "%s issued with %0d older micro-ops not named by a taken commit record",
               u.name(),
               index_of(
                   u
               ) + taken_now
               ));

    u.issued = 1'b1;
    u.issue_cycle = cycle;
    u.port = port;
    issued_count++;
    if (u.dec.idiom.kind != ID_NONE) marked_executed++;
    if (u.dec.idiom.kind == ID_MOVE) moves_executed++;
    return u;
  endfunction

  // Retire the micro-ops named by one commit record
  function void retire(commit_t c, longint cycle);
    int loads;
    int stores;
    logic [FFLAGS_W-1:0] fflags;
    loads  = 0;
    stores = 0;
    fflags = '0;
    if (c.retired == 0 || int'(c.retired) > RET_WIDTH)
      log.fail($sformatf("commit record retires %0d micro-ops", c.retired));
    if (int'(c.retired) > rtl_retired)
      log.fail(
          $sformatf(
          "commit record names %0d micro-ops, the retire slots showed %0d", c.retired, rtl_retired
          ));
    taken_now += int'(c.retired);
    for (int k = 0; k < int'(c.retired); k++) begin
      spk_tb_uop u;
      if (kept.size() == 0) begin
        log.fail("commit record names more micro-ops than are in flight");
        break;
      end
      u = kept.pop_front();
      if (rtl_retired > 0) rtl_retired--;
      if (!u.completed || u.result_cycle >= cycle)
        log.fail($sformatf("%s retired before it completed", u.name()));
      if (u.dec.exc_valid || u.fault_reported)
        log.fail($sformatf("%s retired although it has an exception", u.name()));
      if (u.is_load()) loads++;
      if (u.is_store()) stores++;
      fflags |= u.fflags;
      if (u.writes_reg()) begin
        int key;
        spk_tb_uop w;
        key = reg_key(u.dec.dst);
        w   = writers[key].pop_front();
        if (w != u) log.fail($sformatf("model writer list out of order at %s", u.name()));
        arch[key] = u;
      end
      u.retired = 1'b1;
      retired_count++;
      if (u.elim) elim_retired++;
      if (u.move) move_retired++;
      by_ftag.delete(ftag_key(u.ftag));
      last_popped = u;
      retire_log.push_front(u);
      if (retire_log.size() > RET_WIDTH) void'(retire_log.pop_back());
    end
    if (int'(c.loads) != loads || int'(c.stores) != stores)
      log.fail($sformatf(
               "commit record counts %0d loads and %0d stores, expected %0d and %0d",
               c.loads,
               c.stores,
               loads,
               stores
               ));
    if (c.fflags != fflags) begin
      string ops;
      ops = "";
      for (int k = int'(c.retired) - 1; k >= 0; k--)
      if (retire_log.size() > k)
        ops = {
          ops,
          $sformatf(
              " %s fflags %b result at %0d;",
              retire_log[k].name(),
              retire_log[k].fflags,
              retire_log[k].result_cycle
          )
        };
      log.fail($sformatf("commit record fflags %b, expected %b from%s", c.fflags, fflags, ops));
    end
  endfunction
endclass
