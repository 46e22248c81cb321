// Move elimination tests

  // Renamed form of each micro-op in its first RN2 cycle, and whether the move rule eliminates it
  ren_uop_t move_ren[longint unsigned];
  spk_tb_uop move_ren_uop[longint unsigned];
  bit move_elim_of[longint unsigned];
  bit move_exec_of[longint unsigned];

  // Cases reached, by name
  longint move_count[string];

  // Names of each register in the retirement map, from the retire slots, with the cycle of
  // its last free and the allocations that rename made
  int move_names[2][MAX_PREGS];
  longint move_freed_at[2][MAX_PREGS];
  int move_alloc[2][MAX_PREGS];
  longint move_last_free;
  longint move_last_move_retire;
  longint move_last_plain_retire;

  // Restores seen, loads whose write must be kept, and moves counted from the RN2 groups
  longint move_restores[$];
  bit move_restore_map[longint];
  spk_tb_uop move_keep_watch[$];
  longint move_elim_total;
  longint move_exec_total;

  function void configure_move(string test);
    case (test)
      "move_share": begin
        k.allow_mp  = 1;
        k.allow_exc = 1;
      end
      "move_precise": begin
        k.allow_mp  = 1;
        k.allow_exc = 1;
        k.allow_irq = 1;
      end
      default: ;
    endcase
  endfunction

  //--------------------------------------------------------------------------
  // Scripted micro-ops
  //--------------------------------------------------------------------------

  // ADDI with 0 for integer, FSGNJ.D with equal sources for FP
  function spk_tb_item move_copy(rclass_e rclass, int src, int dst, int mark);
    spk_tb_item it;
    if (rclass == RC_FP) it = item(UC_FPU, fr(src), fr(src), fr(dst), mark);
    else begin
      it = item(UC_ALU, xr(src), none(), xr(dst), mark);
      it.uop.imm = '0;
    end
    return idiom(it, ID_MOVE, 0);
  endfunction

  // ADD or OR with x0 in source 1
  function spk_tb_item move_add(int src, int dst, int mark);
    return idiom(item(UC_ALU, xr(src), xr(0), xr(dst), mark), ID_MOVE, 0);
  endfunction

  // ADDI x0 with an immediate that no constant holds
  function spk_tb_item move_li(int dst, int value, int mark);
    spk_tb_item it;
    it = item(UC_ALU, xr(0), none(), xr(dst), mark);
    it.uop.imm = IMM_W'(value);
    return it;
  endfunction

  //--------------------------------------------------------------------------
  // Checks at the probe points and the issue ports
  //--------------------------------------------------------------------------

  function void move_bump(string what);
    if (move_count.exists(what)) move_count[what]++;
    else move_count[what] = 1;
  endfunction

  function longint move_seen(string what);
    return move_count.exists(what) ? move_count[what] : 0;
  endfunction

  function int move_file(rclass_e rclass);
    return rclass == RC_FP ? 1 : 0;
  endfunction

  function bit move_is_register(rclass_e rclass, int idx);
    if (rclass == RC_INT) return idx < INT_PREGS;
    if (rclass == RC_FP) return idx < FP_PREGS;
    return 1'b0;
  endfunction

  // Renamed record of the current instance of a micro-op
  function bit move_record(spk_tb_uop u, output ren_uop_t ren);
    ren = '0;
    if (u == null) return 1'b0;
    if (u.reset_state) return 1'b0;
    if (!move_ren.exists(u.ftag)) return 1'b0;
    if (move_ren_uop[u.ftag] != u) return 1'b0;
    ren = move_ren[u.ftag];
    return 1'b1;
  endfunction

  function bit move_eliminated(spk_tb_uop u);
    if (u == null) return 1'b0;
    if (!move_elim_of.exists(u.ftag)) return 1'b0;
    if (move_ren_uop[u.ftag] != u) return 1'b0;
    return move_elim_of[u.ftag];
  endfunction

  // Check whether an eliminated move names a register rather than a constant
  function bit move_shares(spk_tb_uop u);
    if (!move_eliminated(u)) return 1'b0;
    return !is_constant_tag(move_ren[u.ftag].dst);
  endfunction

  // Tag that a reader of a producer must get: the constant, or the producer's renamed
  // destination, which for an eliminated move is the register of its own source
  function bit move_expected_tag(spk_tb_uop p, output ptag_t tag);
    ren_uop_t ren;
    tag = '0;
    if (p == null) return 1'b0;
    if (p.reset_state) begin
      tag = '{rclass: p.dec.dst.rclass, idx: PREG_W'(p.dec.dst.idx)};
      return 1'b1;
    end
    if (idiom_constant(p.dec) >= 0) begin
      tag = constant_tag(p.dec.dst.rclass, idiom_constant(p.dec));
      return 1'b1;
    end
    if (!move_record(p, ren)) return 1'b0;
    tag = ren.dst;
    return 1'b1;
  endfunction

  // Writer whose value an eliminated move passes on, past earlier eliminated moves
  function spk_tb_uop move_origin(spk_tb_uop p);
    spk_tb_uop q;
    q = p;
    for (int depth = 0; depth < 64 && move_eliminated(q); depth++) q = q.prod[0];
    return q;
  endfunction

  // Check whether a value was in the register file well before a cycle (at)
  function bit move_long_ready(spk_tb_uop q, longint at);
    if (q == null) return 1'b1;
    if (q.reset_state) return 1'b1;
    if (idiom_constant(q.dec) >= 0) return 1'b1;
    if (q.retired) return 1'b1;
    return q.has_result && q.result_cycle + 10 < at;
  endfunction

  // Check every micro-op in its first RN2 cycle against the move rule, and its sources and
  // previous mapping against the records of their writers
  function void move_check_rn2();
    dec_uop_t older[$];
    for (int s = 0; s < DEC_WIDTH; s++) begin
      spk_tb_uop u;
      ren_uop_t ren;
      spk_tb_uop pred;
      ptag_t tag;
      bit elim;
      bit exec_move;
      if (!vif.probe_group_rn2[s].valid) continue;
      u = uop_of_ftag(vif.probe_group_rn2[s].ftag);
      if (u == null) continue;
      if (u.rn2_cycle != cycle) continue;
      ren = vif.probe_group_rn2[s];

      // Decide from the marks and logical indices of the group
      elim = move_candidate(u.dec) && !move_blocked(u.dec, older);
      exec_move = move_candidate(u.dec) && !elim;
      older.push_back(u.dec);
      move_ren[u.ftag] = ren;
      move_ren_uop[u.ftag] = u;
      move_elim_of[u.ftag] = elim;
      move_exec_of[u.ftag] = exec_move;
      if (elim) move_elim_total++;
      if (exec_move) move_exec_total++;

      // Destination of a move: the tag of its source 0, or a register of its own
      if (elim) begin
        if (!ren.elim || ren.move != !is_constant_tag(ren.dst))
          log.fail($sformatf("%s entered RN2 with elim %0d move %0d to p%0d, the move rule eliminates it",
                             u.name(), ren.elim, ren.move, ren.dst.idx));
        else if (move_expected_tag(u.prod[0], tag) && ren.dst != tag)
          log.fail($sformatf(
                   "eliminated %s renamed to %s p%0d, its source %s names p%0d",
                   u.name(),
                   ren.dst.rclass.name(),
                   ren.dst.idx,
                   u.prod[0].name(),
                   tag.idx
                   ));
        else if (is_constant_tag(ren.dst)) move_bump("move renamed to a constant");
        else move_bump("move renamed to a register");
      end else begin
        if (ren.move) log.fail($sformatf("%s entered RN2 as an eliminated move", u.name()));
        if (exec_move) move_bump("move executed by the group rule");
        if (idiom_constant(u.dec) >= 0) begin
          tag = constant_tag(u.dec.dst.rclass, idiom_constant(u.dec));
          if (!ren.elim || ren.dst != tag)
            log.fail($sformatf("%s entered RN2 with elim %0d and p%0d, expected constant p%0d",
                               u.name(), ren.elim, ren.dst.idx, tag.idx));
          else if (u.dec.idiom.kind == ID_MOVE) move_bump("move of x0 renamed to constant 0");
        end else if (ren.elim) log.fail($sformatf("%s entered RN2 eliminated", u.name()));
      end

      // Allocation: a register that no retired name holds, offered two cycles after its free
      if (!ren.elim && u.writes_reg() && move_is_register(ren.dst.rclass, int'(ren.dst.idx))) begin
        int f;
        int p;
        f = move_file(ren.dst.rclass);
        p = int'(ren.dst.idx);
        move_alloc[f][p]++;
        if (move_names[f][p] > 0)
          log.fail($sformatf("%s was given %s p%0d, which %0d retired names still hold",
                             u.name(), ren.dst.rclass.name(), p, move_names[f][p]));
        else if (move_freed_at[f][p] > cycle - 3)
          log.fail($sformatf("%s was given %s p%0d in RN1 at %0d, freed by the retire of %0d",
                             u.name(), ren.dst.rclass.name(), p, cycle - 1, move_freed_at[f][p]));
      end

      // Sources, except those of eliminated micro-ops, which leave rename unused
      if (!ren.elim)
        for (int i = 0; i < NUM_SRC; i++) begin
          spk_tb_uop p;
          p = u.prod[i];
          if (p == null) continue;
          if (!move_expected_tag(p, tag)) continue;
          if (ren.src[i].tag != tag) begin
            log.fail($sformatf(
                     "%s source %0d renamed to %s p%0d, expected p%0d of %s",
                     u.name(),
                     i,
                     ren.src[i].tag.rclass.name(),
                     ren.src[i].tag.idx,
                     tag.idx,
                     p.reset_state ? string'("the reset map") : p.name()
                     ));
            continue;
          end
          if (!move_eliminated(p)) continue;
          if (move_long_ready(move_origin(p), cycle) && !ren.src[i].ready)
            log.fail($sformatf(
                     "%s source %0d through eliminated %s is not ready, its value was written long before",
                     u.name(),
                     i,
                     p.name()
                     ));
          else if (p.rn2_cycle == u.rn2_cycle) move_bump("reader in the move's group");
          else if (u.rn2_cycle == p.rn2_last + 1) move_bump("reader in the group behind the move");
          else move_bump("reader of the map");
        end

      // Previous mapping: the register of the writer before, moves included
      pred = idiom_writer_before(u);
      if (pred == null) continue;
      if (!move_expected_tag(pred, tag)) continue;
      if (ren.prev != tag.idx)
        log.fail($sformatf("%s entered RN2 with previous mapping p%0d, expected p%0d of %s",
                           u.name(), ren.prev, tag.idx,
                           pred.reset_state ? string'("the reset map") : pred.name()));
      else if (move_eliminated(pred)) move_bump("previous mapping from an eliminated move");
    end
  endfunction

  // Keep eliminated moves off the ports
  function void move_check_ports();
    for (int p = 0; p < NUM_PORTS; p++) begin
      spk_tb_uop u;
      if (!vif.spk_exe_valid_ex[p]) continue;
      u = uop_of_ftag(vif.spk_exe_uop_ex[p].ctl.ftag);
      if (u == null) continue;
      if (u.squashed) continue;
      if (move_eliminated(u)) log.fail($sformatf("eliminated %s presented on port %0d", u.name(), p));
    end
  endfunction

  // Check the move bit of each retire slot and follow the names of the retirement map
  function void move_check_retire(spk_tb_uop retiring[$]);
    int dropped[$];
    bit any_move;
    bit any_plain;
    any_move  = 0;
    any_plain = 0;
    for (int n = 0; n < RET_WIDTH && n < retiring.size(); n++) begin
      retire_t slot;
      spk_tb_uop u;
      int f;
      slot = vif.probe_retire_rt[n];
      if (!slot.valid) break;
      u = retiring[n];
      if (slot.move !== move_shares(u))
        log.fail($sformatf("%s retired with move %0d, the move rule gives %0d", u.name(), slot.move,
                           move_shares(u)));
      if (move_eliminated(u)) any_move = 1;
      else if (u.writes_reg() && idiom_constant(u.dec) < 0) any_plain = 1;
      if (slot.dst.rclass == RC_NONE) continue;
      f = move_file(slot.dst.rclass);
      if (move_is_register(slot.dst.rclass, int'(slot.dst.idx))) move_names[f][slot.dst.idx]++;
      if (move_is_register(slot.dst.rclass, int'(slot.prev))) begin
        move_names[f][slot.prev]--;
        dropped.push_back(f * MAX_PREGS + int'(slot.prev));
      end
    end

    // A register whose last name retired is freed by this retire
    foreach (dropped[i]) begin
      int f;
      int p;
      f = dropped[i] / MAX_PREGS;
      p = dropped[i] % MAX_PREGS;
      if (move_names[f][p] < 0) begin
        log.fail($sformatf("%s p%0d retired as a previous mapping more often than it was named",
                           f ? string'("FP") : string'("INT"), p));
        move_names[f][p] = 0;
      end
      if (move_names[f][p] == 0 && !(f == 0 && p == 0)) begin
        move_freed_at[f][p] = cycle;
        move_last_free = cycle;
      end
    end
    if (any_move) move_last_move_retire = cycle;
    if (any_plain) move_last_plain_retire = cycle;
  endfunction

  // Count restores in the cycle after a retire that freed registers or retired a move
  function void move_check_restore();
    restore_t rs;
    rs = vif.probe_restore_rs;
    if (!rs.valid) return;
    move_restores.push_back(cycle);
    move_restore_map[cycle] = rs.retire_map;
    if (move_last_free == cycle - 1)
      move_bump(rs.retire_map ? string'("retirement-map restore after a free decision") :
                                string'("checkpoint restore after a free decision"));
    if (rs.retire_map && move_last_move_retire == cycle - 1 && move_last_plain_retire == cycle - 1)
      move_bump("retirement-map restore after a move and a writer retired");
  endfunction

  // A write of a watched load must never be filtered
  function void move_check_keep();
    for (int b = 0; b < NUM_INT_BUSES; b++) begin
      result_t wb;
      wb = vif.probe_int_wb[b];
      if (!wb.valid) continue;
      foreach (move_keep_watch[i]) begin
        spk_tb_uop u;
        u = move_keep_watch[i];
        if (u.squashed || wb.rob != u.rob || wb.dst != u.ptag) continue;
        if (!vif.probe_int_keep_wb[b])
          log.fail($sformatf("write of %s to p%0d was filtered, a moved name still holds it",
                             u.name(), wb.dst.idx));
        else move_bump("load write kept after its name was moved and overwritten");
      end
    end
  endfunction

  function void move_observe(spk_tb_uop retiring[$]);
    move_check_restore();
    move_check_rn2();
    move_check_ports();
    move_check_retire(retiring);
    move_check_keep();
  endfunction

  task move_tick();
    spk_tb_uop retiring[$];
    for (int i = model.rtl_retired; i < model.kept.size() && retiring.size() < RET_WIDTH; i++)
    retiring.push_back(model.kept[i]);
    tick();
    move_observe(retiring);
  endtask

  task move_run(int n);
    for (int i = 0; i < n && !aborted; i++) move_tick();
  endtask

  task move_wait(int mark, int limit);
    int waited;
    waited = 0;
    while (!aborted && waited < limit && !mark_retired(mark)) begin
      move_tick();
      waited++;
    end
    if (!aborted && !mark_retired(mark))
      log.fail($sformatf("marked micro-op %0d did not retire in %0d cycles", mark, limit));
  endtask

  // Start every count from the reset map, which names register i for logical register i
  function void move_start(string test);
    foreach (move_names[f, p]) begin
      move_names[f][p] = 0;
      move_freed_at[f][p] = -100;
      move_alloc[f][p] = 0;
    end
    for (int p = 1; p < 32; p++) move_names[0][p] = 1;
    for (int p = 0; p < 32; p++) move_names[1][p] = 1;
    move_last_free = -100;
    move_last_move_retire = -100;
    move_last_plain_retire = -100;
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
  endfunction

  // Check that the marked moves of a round executed or not as the move rule decided
  function void move_check_round(int first, int last);
    foreach (marked[i]) begin
      spk_tb_uop u;
      u = marked[i];
      if (u.mark < first || u.mark > last || !u.retired) continue;
      if (!move_ren.exists(u.ftag)) begin
        log.fail($sformatf("%s retired without being seen in RN2", u.name()));
        continue;
      end
      if ((move_eliminated(u) || idiom_constant(u.dec) >= 0) && (u.issued || u.kills > 0))
        log.fail($sformatf("eliminated %s was presented on a port", u.name()));
      if (!move_eliminated(u) && idiom_constant(u.dec) < 0 && !u.no_exec() && !u.issued)
        log.fail($sformatf("%s retired without executing", u.name()));
    end
  endfunction

  function spk_tb_uop move_kept(int mark);
    spk_tb_uop found;
    found = null;
    foreach (marked[i]) if (marked[i].mark == mark && marked[i].retired) found = marked[i];
    return found;
  endfunction

  function spk_tb_uop move_live(int mark);
    spk_tb_uop found;
    found = null;
    foreach (marked[i]) if (marked[i].mark == mark && !marked[i].squashed) found = marked[i];
    return found;
  endfunction

  // Fill one file behind a held divide at the ROB head
  // The lowest free row of each bank goes first, so a short window never reaches the high rows.
  // Holding the head keeps every writer in flight until the freelist runs dry.
  task move_fill(rclass_e rclass, int mark);
    spk_tb_item group[$];
    spk_tb_item head;
    int file;
    int writers;
    int given;
    int quiet;
    longint last_total;
    file = move_file(rclass);
    writers = (rclass == RC_FP ? FP_PREGS : INT_PREGS) - 32 + 12;

    // Queue the held head and the writers
    head = item(UC_DIV, xr(2), xr(3), xr(1), mark);
    exec.hold_mark[mark] = 1;
    group.push_back(head);
    push_group(group);
    for (int n = 0; n < writers; n += 6) begin
      group.delete();
      for (int i = 0; i < 6 && n + i < writers; i++) begin
        int lreg;
        lreg = (n + i) % 31 + 1;
        if (rclass == RC_FP) group.push_back(item(UC_FPU, fr(1), none(), fr((n + i) % 32), 0));
        else group.push_back(item(UC_ALU, xr(2), none(), xr(lreg), 0));
      end
      push_group(group);
    end

    // Hold until rename stops taking writers
    given = 0;
    foreach (move_alloc[file][p]) given += move_alloc[file][p];
    last_total = given;
    quiet = 0;
    for (int waited = 0; waited < 1200 && quiet < 40 && !aborted; waited++) begin
      longint total;
      move_tick();
      total = 0;
      foreach (move_alloc[file][p]) total += move_alloc[file][p];
      if (total == last_total) quiet++;
      else quiet = 0;
      last_total = total;
    end
    exec.hold_mark.delete(mark);
    log.note($sformatf("%s fill: %0d registers given while the head was held", rclass.name(),
                       int'(last_total) - given));
    move_wait(mark, 1000);
    move_run(40);
  endtask

  // Fill each file twice, so that every register free at the start and every register mapped
  // at the start is handed out again
  task move_reuse(string test);
    int start_alloc[2][MAX_PREGS];
    int missing;
    int phase;
    string left;
    start_alloc = move_alloc;
    missing = 1;
    for (phase = 0; phase < 6 && missing > 0 && !aborted; phase++) begin
      move_fill(phase % 2 ? RC_FP : RC_INT, 79000 + phase);
      missing = 0;
      left = "";
      for (int p = 1; p < INT_PREGS; p++)
      if (start_alloc[0][p] > 0 && move_alloc[0][p] == start_alloc[0][p]) begin
        missing++;
        left = {left, $sformatf(" INT p%0d", p)};
      end
      for (int p = 0; p < FP_PREGS; p++)
      if (start_alloc[1][p] > 0 && move_alloc[1][p] == start_alloc[1][p]) begin
        missing++;
        left = {left, $sformatf(" FP p%0d", p)};
      end
      log.note($sformatf("%s: filler phase %0d, %0d registers still to be handed out again", test,
                         phase, missing));
    end
    stream.enabled = 0;
    for (int waited = 0; waited < 3000 && !aborted && model.kept.size() > 0; waited++) move_tick();
    drain(3000);
    if (missing > 0)
      log.fail($sformatf("%s: %0d registers not handed out again by rename:%s", test, missing, left));
    else log.note($sformatf("%s: every register handed out again, %0d filler phases", test, phase));
  endtask

  // Print every count and fail on the cases a test needs
  function void move_report(string test, string needed[$]);
    string line;
    line = "";
    foreach (move_count[what]) line = {line, $sformatf("; %s %0d", what, move_count[what])};
    $display("RESULT %s: %0d moves eliminated, %0d executed by the group rule%s", test,
             move_elim_total, move_exec_total, line);
    foreach (needed[i]) need(move_seen(needed[i]), needed[i]);
  endfunction

  // Read a counter through the port while the checks follow every cycle
  task move_counter_read(int index, output longint unsigned data);
    int tag;
    tag = perf.read(spk_tb_perf::counter_addr(index));
    for (int waited = 0; waited < 100 && !perf.done(tag); waited++) move_tick();
    if (!perf.result.exists(tag)) begin
      log.fail($sformatf("read of %s got no response", spk_tb_perf::counter_name(index)));
      data = 0;
    end else data = perf.result[tag];
  endtask

  //--------------------------------------------------------------------------
  // move_x0
  //--------------------------------------------------------------------------

  // ADD, OR and ADDI copies of x0 marked as moves and as constants, with readers in their own
  // group and the next. A move of the copy's destination in the same group executes when the
  // copy is move-marked, and takes constant 0 otherwise
  task test_move_x0();
    string forms[3];
    string needed[$];
    forms = '{"ADD", "OR", "ADDI"};
    log.note("move_x0: copies of x0 marked as moves and as constants");
    move_start("move_x0");
    for (int r = 0; r < 12 && !aborted; r++) begin
      spk_tb_item group[$];
      spk_tb_item it;
      int form;
      bit as_move;
      int base;
      form = r % 3;
      as_move = (r / 3) % 2 == 1;
      base = 70000 + 100 * r;

      // Copy, readers and a move of the copy in one group
      if (form == 2) begin
        it = item(UC_ALU, xr(0), none(), xr(5), base + 1);
        it.uop.imm = '0;
      end else it = item(UC_ALU, xr(0), xr(0), xr(5), base + 1);
      group.push_back(idiom(it, as_move ? ID_MOVE : ID_CONST, 0));
      group.push_back(item(UC_ALU, xr(5), xr(5), xr(6), base + 2));
      group.push_back(move_copy(RC_INT, 5, 7, base + 3));
      group.push_back(item(UC_ALU, xr(7), xr(5), xr(8), base + 4));
      it = item(UC_FPU, xr(0), none(), fr(5), base + 5);
      group.push_back(idiom(it, as_move ? ID_MOVE : ID_CONST, 0));
      group.push_back(item(UC_FPU, fr(5), fr(5), fr(6), base + 6));
      push_group(group);

      // Readers and moves in the next group
      group.delete();
      group.push_back(item(UC_ALU, xr(5), xr(7), xr(9), base + 10));
      group.push_back(move_add(5, 10, base + 11));
      group.push_back(item(UC_MUL, xr(10), xr(5), xr(11), base + 12));
      group.push_back(move_copy(RC_FP, 5, 7, base + 13));
      group.push_back(item(UC_FPU, fr(7), fr(6), fr(8), base + 14));
      group.push_back(item(UC_BRANCH, xr(5), xr(10), none(), base + 20));
      push_group(group, 4);

      move_wait(base + 20, 3000);
      move_check_round(base, base + 99);
      log.note($sformatf("round %0d: %s copy of x0 marked as %s, %0d operands checked so far", r,
                         forms[form], as_move ? string'("a move") : string'("a constant"),
                         model.checked_operands));
    end
    move_reuse("move_x0");
    needed.push_back("move of x0 renamed to constant 0");
    needed.push_back("move renamed to a constant");
    needed.push_back("move executed by the group rule");
    needed.push_back("reader in the move's group");
    needed.push_back("reader in the group behind the move");
    move_report("move_x0", needed);
  endtask

  //--------------------------------------------------------------------------
  // move_read
  //--------------------------------------------------------------------------

  // Readers of an eliminated move in its group and the next, with the move's source written
  // long before, around the move's RN1 cycle, while the group is held in RN2 by a bank
  // conflict, or by a load that misses
  task test_move_read();
    int regs[3];
    string needed[$];
    log.note("move_read: readers of eliminated moves with their sources written at every stage");
    move_start("move_read");
    corner_on = 1;
    move_run(120);
    if (!same_bank_regs(regs)) begin
      log.fail("no three retired registers share a bank after the prologue");
      return;
    end
    for (int r = 0; r < 40 && !aborted; r++) begin
      spk_tb_item group[$];
      spk_tb_item it;
      spk_tb_uop producer;
      spk_tb_uop move;
      int variant;
      int delay;
      int base;
      variant = r % 4;
      delay = (r / 4) % 10;
      base = 71000 + 100 * r;

      // Source of the move: long ready, an ALU writer some cycles ahead, or a load that misses
      group.delete();
      case (variant)
        0: begin
          group.push_back(item(UC_ALU, xr(2), xr(3), xr(24), base + 1));
          group.push_back(item(UC_FPU, fr(1), fr(2), fr(12), base + 2));
          push_group(group, 24);
        end
        1, 2: begin
          group.push_back(item(UC_ALU, xr(2), xr(3), xr(24), base + 1));
          push_group(group, delay);
        end
        default: begin
          it = item(UC_LOAD, xr(2), none(), xr(24), base + 1);
          exec.miss_mark[base+1] = 1;
          group.push_back(it);
          push_group(group, delay);
        end
      endcase

      // The move and its readers, behind two conflicting reads when RN2 must be held
      group.delete();
      if (variant == 2) begin
        group.push_back(item(UC_ALU, xr(regs[0]), xr(regs[1]), xr(20), 0));
        group.push_back(item(UC_ALU, xr(regs[2]), xr(regs[0]), xr(21), 0));
      end
      group.push_back(move_copy(RC_INT, 24, 25, base + 3));
      group.push_back(item(UC_ALU, xr(25), xr(25), xr(26), base + 4));
      if (variant == 0) begin
        group.push_back(move_copy(RC_FP, 12, 13, base + 5));
        group.push_back(item(UC_FPU, fr(13), fr(12), fr(14), base + 6));
      end
      push_group(group);
      group.delete();
      group.push_back(item(UC_ALU, xr(25), xr(2), xr(27), base + 7));
      group.push_back(item(UC_STORE, xr(2), xr(25), none(), base + 8));
      if (variant == 0) group.push_back(item(UC_FPU, fr(13), fr(13), fr(15), base + 9));
      group.push_back(item(UC_BRANCH, xr(27), xr(25), none(), base + 20));
      push_group(group, 6);

      move_wait(base + 20, 3000);
      move_check_round(base, base + 99);

      // Place the source's write against the move's rename stages
      producer = null;
      foreach (marked[i]) if (marked[i].mark == base + 1 && marked[i].retired) producer = marked[i];
      move = move_kept(base + 3);
      if (producer != null && move != null && move_eliminated(move) && move.rn2_cycle >= 0) begin
        if (variant == 0) move_bump("source written long before the move");
        else if (variant == 3 && producer.cancel_cycle >= 0) move_bump("source from a cancelled load");
        else if (producer.result_cycle == move.rn2_cycle - 1) move_bump("source written in the move's RN1 cycle");
        else if (move.rn2_last > move.rn2_cycle && producer.result_cycle >= move.rn2_cycle &&
                 producer.result_cycle <= move.rn2_last)
          move_bump("source written while the move is held in RN2");
      end
      log.note($sformatf("round %0d: variant %0d delay %0d, %0d operands checked so far", r,
                         variant, delay, model.checked_operands));
    end
    move_reuse("move_read");
    needed.push_back("source written long before the move");
    needed.push_back("source written in the move's RN1 cycle");
    needed.push_back("source written while the move is held in RN2");
    needed.push_back("source from a cancelled load");
    needed.push_back("reader in the move's group");
    needed.push_back("reader in the group behind the move");
    move_report("move_read", needed);
  endtask

  //--------------------------------------------------------------------------
  // move_filter
  //--------------------------------------------------------------------------

  // ld x1 misses, then mv x2, x1 in slot 0 and li x1, 5 in slot 1, with a branch in slot 2 in
  // odd rounds. The load's write must be kept, and add x3, x2, x2 reads the loaded value
  task test_move_filter();
    string needed[$];
    log.note("move_filter: a missing load's register moved and overwritten in one group");
    move_start("move_filter");
    for (int r = 0; r < 16 && !aborted; r++) begin
      spk_tb_item group[$];
      spk_tb_uop load;
      spk_tb_uop reader;
      bit with_branch;
      int base;
      with_branch = r % 2 == 1;
      base = 72000 + 100 * r;

      group.push_back(item(UC_LOAD, xr(4), none(), xr(1), base + 1));
      exec.miss_mark[base+1] = 1;
      push_group(group);
      group.delete();
      group.push_back(move_copy(RC_INT, 1, 2, base + 2));
      group.push_back(move_li(1, 5, base + 3));
      if (with_branch) group.push_back(item(UC_BRANCH, xr(4), xr(4), none(), base + 4));
      push_group(group);
      group.delete();
      group.push_back(item(UC_ALU, xr(2), xr(2), xr(3), base + 5));
      group.push_back(item(UC_BRANCH, xr(3), xr(1), none(), base + 20));
      push_group(group, 4);

      // Watch the load's write once rename has given it a register
      for (int waited = 0; waited < 3000 && !aborted && !mark_retired(base + 20); waited++) begin
        move_tick();
        load = move_live(base + 1);
        if (load != null && load.rn2_cycle >= 0 && move_keep_watch.size() == 0) begin
          ren_uop_t ren;
          if (move_record(load, ren)) begin
            load.ptag = ren.dst;
            move_keep_watch.push_back(load);
          end
        end
      end
      move_keep_watch.delete();
      if (!mark_retired(base + 20)) log.fail($sformatf("round %0d did not retire", r));
      move_check_round(base, base + 99);

      load = move_kept(base + 1);
      reader = move_kept(base + 5);
      if (load == null || reader == null || !load.retired) log.fail($sformatf("round %0d: load or reader lost", r));
      else if (load.cancel_cycle < 0) log.fail($sformatf("round %0d: the load did not miss", r));
      else if (!idiom_read_from(reader, move_kept(base + 2), 1'b0))
        log.fail($sformatf("round %0d: the reader does not read the move", r));
      else move_bump(with_branch ? string'("moved load read, branch in slot 2") :
                                   string'("moved load read, no branch"));
      log.note($sformatf("round %0d: %s, %0d operands checked so far", r,
                         with_branch ? string'("branch in slot 2") : string'("no branch"),
                         model.checked_operands));
    end
    move_reuse("move_filter");
    needed.push_back("moved load read, branch in slot 2");
    needed.push_back("moved load read, no branch");
    needed.push_back("load write kept after its name was moved and overwritten");
    needed.push_back("move renamed to a register");
    move_report("move_filter", needed);
  endtask

  //--------------------------------------------------------------------------
  // move_chain
  //--------------------------------------------------------------------------

  // Three moves in a chain, in one group and across two, in both files. The counters must
  // count what the group rule predicts for the script
  task test_move_chain();
    localparam int ROUNDS = 12;
    longint unsigned elim_first;
    longint unsigned elim_last;
    longint unsigned exec_first;
    longint unsigned exec_last;
    int elim_expected;
    int exec_expected;
    string needed[$];
    log.note("move_chain: chains of three moves in one group and across two");
    move_start("move_chain");
    elim_expected = 0;
    exec_expected = 0;
    move_run(20);
    move_counter_read(PC_ELIM_MOVE, elim_first);
    move_counter_read(PC_MOVE_EXEC, exec_first);
    for (int r = 0; r < ROUNDS && !aborted; r++) begin
      spk_tb_item group[$];
      rclass_e rclass;
      bit split;
      int base;
      rclass = r % 4 >= 2 ? RC_FP : RC_INT;
      split = r % 2 == 1;
      base = 73000 + 100 * r;

      // Write the chain's source, then move it three times
      group.push_back(rclass == RC_FP ? item(UC_FPU, fr(2), fr(3), fr(1), base + 1) :
                                        item(UC_ALU, xr(2), xr(3), xr(1), base + 1));
      push_group(group, 2);
      group.delete();
      group.push_back(move_copy(rclass, 1, 5, base + 2));
      if (split) begin
        push_group(group);
        group.delete();
      end
      group.push_back(move_copy(rclass, 5, 6, base + 3));
      group.push_back(move_copy(rclass, 6, 7, base + 4));
      if (rclass == RC_FP) group.push_back(item(UC_FPU, fr(7), fr(6), fr(8), base + 5));
      else group.push_back(item(UC_ALU, xr(7), xr(6), xr(8), base + 5));
      push_group(group);
      group.delete();
      if (rclass == RC_FP) group.push_back(item(UC_F2I, fr(7), fr(5), xr(9), base + 6));
      else group.push_back(item(UC_ALU, xr(7), xr(5), xr(9), base + 6));
      group.push_back(item(UC_BRANCH, xr(9), xr(2), none(), base + 20));
      push_group(group, 4);
      elim_expected += split ? 2 : 1;
      exec_expected += split ? 1 : 2;

      move_wait(base + 20, 3000);
      move_check_round(base, base + 99);
      foreach (marked[i]) begin
        spk_tb_uop u;
        u = marked[i];
        if (u.mark < base + 2 || u.mark > base + 4 || !u.retired) continue;
        if (u.mark == base + 2 || u.mark == base + 3 && split) begin
          if (!move_eliminated(u)) log.fail($sformatf("round %0d: %s of the chain was not eliminated", r, u.name()));
        end else if (move_eliminated(u) || !u.issued)
          log.fail($sformatf("round %0d: %s of the chain did not execute", r, u.name()));
        else move_bump(split ? string'("chain across two groups") : string'("chain in one group"));
      end
    end

    // Read the counters after the last round has renamed
    move_run(10);
    move_counter_read(PC_ELIM_MOVE, elim_last);
    move_counter_read(PC_MOVE_EXEC, exec_last);
    if (elim_last - elim_first != longint'(elim_expected) || exec_last - exec_first != longint'(exec_expected))
      log.fail($sformatf("ELIM_MOVE counted %0d and MOVE_EXEC %0d, the script has %0d and %0d",
                         elim_last - elim_first, exec_last - exec_first, elim_expected, exec_expected));
    else log.note($sformatf("ELIM_MOVE counted %0d and MOVE_EXEC %0d as scripted", elim_expected,
                            exec_expected));
    move_reuse("move_chain");
    needed.push_back("chain in one group");
    needed.push_back("chain across two groups");
    move_report("move_chain", needed);
  endtask

  //--------------------------------------------------------------------------
  // move_precise
  //--------------------------------------------------------------------------

  // Live instance of a marked micro-op that waits only for the release of its result
  function spk_tb_uop move_held(int mark);
    spk_tb_uop u;
    u = move_live(mark);
    if (u == null || !u.issued || u.has_result || u.due >= cycle) return null;
    return u;
  endfunction

  // A held divide writes x6 ahead of a move of x5 to x7. In trap and interrupt rounds a faulting
  // load follows, whose first exception starts precise mode. On the rerun the divide is held
  // again, and once released it retires in one group with the move. Interrupt rounds raise the
  // interrupt a swept number of cycles after that release, and trap rounds release the load a
  // swept number of cycles around it. Mispredict rounds stay outside precise mode. A branch of
  // the next region reads a load that misses, and the load is released a swept number of cycles
  // around the divide, to move the branch's checkpoint restore against the retire of the region.
  // The divide goes ahead of the move because precise retire stops at the first micro-op that
  // has not completed, and the move, complete when renamed, would otherwise retire alone.
  task test_move_precise();
    string needed[$];
    log.note("move_precise: restores in the cycle after retires of moves and frees");
    move_start("move_precise");
    for (int r = 0; r < 48 && !aborted; r++) begin
      spk_tb_item group[$];
      spk_tb_item it;
      bit trap_round;
      bit irq_round;
      bit mp_round;
      int delay;
      int base;
      int flushes;
      bit armed;
      int load_mark;
      longint armed_cycle;
      longint start_cycle;
      longint release_cycle;
      longint raise_cycle;
      longint divide_at;
      string first_restore;
      trap_round = r % 3 == 0;
      irq_round = r % 3 == 1;
      mp_round = r % 3 == 2;
      delay = (r / 3) % 8;
      base = 74000 + 100 * r;

      // Commit a checkpoint that maps x5, x6 and x7
      group.push_back(item(UC_ALU, xr(2), none(), xr(5), 0));
      group.push_back(item(UC_ALU, xr(2), none(), xr(6), 0));
      group.push_back(item(UC_ALU, xr(2), none(), xr(7), 0));
      group.push_back(item(UC_BRANCH, xr(2), xr(5), none(), 0));
      push_group(group, 20);

      // Queue the divide and the move, then the faulting load or the next region
      group.delete();
      group.push_back(item(UC_DIV, xr(6), xr(2), xr(6), base + 2));
      group.push_back(move_copy(RC_INT, 5, 7, base + 1));
      if (!mp_round) begin
        it = item(UC_LOAD, xr(11), none(), xr(9), base + 3);
        it.exec_fault = 1;
        it.cause = CAUSE_W'(5);
        if (trap_round) exec.miss_mark[base+3] = 1;
      end else begin
        group.push_back(item(UC_BRANCH, xr(2), xr(2), none(), 0));
        push_group(group);
        group.delete();
        group.push_back(item(UC_LOAD, xr(2), none(), xr(15), base + 4));
        exec.miss_mark[base+4] = 1;
        exec.hold_mark[base+4] = 1;
        exec.hold_mark[base+2] = 1;
        it = item(UC_BRANCH, xr(15), xr(2), none(), base + 3);
        it.force_mp = 1;
        it.wrong_path.push_back(move_copy(RC_INT, 7, 10, base + 5));
        it.wrong_path.push_back(item(UC_ALU, xr(10), xr(2), xr(11), 0));
        it.wrong_path[1].end_group = 1;
      end
      group.push_back(it);
      push_group(group);

      // Queue readers after the restore
      group.delete();
      group.push_back(item(UC_ALU, xr(7), xr(6), xr(12), base + 10));
      group.push_back(move_copy(RC_INT, 7, 13, base + 11));
      group.push_back(item(UC_ALU, xr(13), xr(5), xr(14), base + 12));
      group.push_back(item(UC_BRANCH, xr(14), xr(2), none(), base + 20));
      push_group(group, 20);

      // Hold the divide, on the rerun in precise mode, until it waits only for its release
      load_mark = trap_round ? base + 3 : base + 4;
      flushes = flush_cycle_log.size();
      armed = mp_round;
      armed_cycle = cycle;
      start_cycle = -1;
      release_cycle = -1;
      raise_cycle = -1;
      divide_at = -1;
      first_restore = "no restore";
      for (int waited = 0; waited < 3000 && !aborted && !mark_retired(base + 20); waited++) begin
        spk_tb_uop div;
        move_tick();
        for (; flushes < flush_cycle_log.size(); flushes++)
        if (!armed && flush_kind_log[flushes] == RK_EXCEPTION) begin
          armed = 1;
          armed_cycle = cycle;
          exec.hold_mark[base+2] = 1;
          if (trap_round) exec.hold_mark[base+3] = 1;
        end

        // Note the first restore after the release against the retire of the move
        if (release_cycle >= 0 && first_restore == "no restore" && vif.probe_restore_rs.valid)
          first_restore = move_last_move_retire >= release_cycle ?
              $sformatf("%s restore at the move's retire + %0d",
                        vif.probe_restore_rs.kind.name(), cycle - move_last_move_retire) :
              $sformatf("%s restore before the move retired", vif.probe_restore_rs.kind.name());

        // Start once the divide and the load wait only for their release
        div = move_held(base + 2);
        if (armed && start_cycle < 0 && div != null && div.accept_cycle > armed_cycle &&
            (irq_round || move_held(load_mark) != null)) begin
          start_cycle = cycle + 1;
          divide_at = irq_round ? start_cycle : start_cycle + 3;
        end

        // Release the divide, the load and the interrupt at their offsets from the start
        if (start_cycle >= 0 && release_cycle < 0 && cycle + 1 >= divide_at) begin
          exec.hold_mark.delete(base + 2);
          release_cycle = cycle + 1;
        end
        if (start_cycle >= 0 && !irq_round && cycle + 1 >= start_cycle + delay)
          exec.hold_mark.delete(load_mark);
        if (irq_round && release_cycle >= 0 && raise_cycle < 0 &&
            cycle + 1 >= release_cycle + delay) begin
          exec.irq = 1'b1;
          raise_cycle = cycle + 1;
        end
        if (waited > 600) begin
          exec.hold_mark.delete(base + 2);
          exec.hold_mark.delete(load_mark);
        end
      end
      exec.irq = 1'b0;
      exec.hold_mark.delete(base + 2);
      exec.hold_mark.delete(base + 3);
      exec.hold_mark.delete(base + 4);
      if (!mark_retired(base + 20)) log.fail($sformatf("round %0d did not retire", r));
      move_check_round(base, base + 99);
      log.note($sformatf(
               "round %0d: %s delay %0d, divide released at %0d, %s, %0d retirement-map and %0d checkpoint restores after a free",
               r,
               trap_round ? string'("trap") : irq_round ? string'("interrupt") : string'("mispredict"),
               delay,
               release_cycle,
               first_restore,
               move_seen("retirement-map restore after a free decision"),
               move_seen("checkpoint restore after a free decision")
               ));
    end
    move_reuse("move_precise");
    needed.push_back("retirement-map restore after a move and a writer retired");
    needed.push_back("retirement-map restore after a free decision");
    needed.push_back("checkpoint restore after a free decision");
    needed.push_back("move renamed to a register");
    move_report("move_precise", needed);
  endtask

  //--------------------------------------------------------------------------
  // move_share
  //--------------------------------------------------------------------------

  // Check that a register named by one or more retired names stays out of rename until its
  // last name retires, and is handed out again after that
  function void move_expect_shared(int f, int p, int names, string what);
    if (move_names[f][p] != names)
      log.fail($sformatf("%s: p%0d has %0d retired names, expected %0d", what, p, move_names[f][p],
                         names));
  endfunction

  // One register named by x1 to x31 through moves and then overwritten name by name, both names
  // of a register overwritten in one retire group, a squashed move, a trap right after a retired
  // move, and a move of a missing load
  task test_move_share();
    string needed[$];
    int freed_regs[$];
    int freed_alloc[$];
    log.note("move_share: registers with many names, freed after their last");
    move_start("move_share");
    for (int r = 0; r < 4 && !aborted; r++) begin
      spk_tb_item group[$];
      spk_tb_item it;
      spk_tb_uop writer;
      ren_uop_t ren;
      int base;
      int shared;
      int alloc_before;
      base = 75000 + 1000 * r;

      // Name one register by x1 to x31
      group.push_back(item(UC_ALU, xr(2), xr(3), xr(1), base + 1));
      push_group(group, 4);
      for (int g = 0; g < 5; g++) begin
        group.delete();
        for (int n = 0; n < 6; n++) group.push_back(move_copy(RC_INT, 1, 2 + 6 * g + n, base + 2));
        push_group(group);
      end
      group.delete();
      group.push_back(item(UC_ALU, xr(31), xr(17), xr(5), base + 3));
      group.push_back(item(UC_BRANCH, xr(2), xr(30), none(), base + 4));
      push_group(group, 8);
      move_wait(base + 4, 3000);
      writer = move_kept(base + 1);
      if (writer == null || !move_record(writer, ren)) begin
        log.fail($sformatf("round %0d: the writer of x1 was not seen", r));
        continue;
      end
      shared = int'(ren.dst.idx);

      // Overwrite the names one by one. The reader above has already rewritten x5
      alloc_before = move_alloc[0][shared];
      for (int lreg = 1; lreg < 32 && !aborted; lreg++) begin
        if (lreg == 5) continue;
        group.delete();
        group.push_back(item(UC_ALU, xr(lreg % 31 + 1), xr(2), xr(lreg), base + 10 + lreg));
        push_group(group);
        move_wait(base + 10 + lreg, 1000);
        if (lreg < 31 && move_alloc[0][shared] != alloc_before)
          log.fail($sformatf("round %0d: p%0d handed out while %0d names remain", r, shared,
                             move_names[0][shared]));
      end
      move_run(4);
      move_expect_shared(0, shared, 0, $sformatf("round %0d after the last overwrite", r));
      if (move_freed_at[0][shared] < 0) log.fail($sformatf("round %0d: p%0d was never freed", r, shared));
      freed_regs.push_back(shared);
      freed_alloc.push_back(move_alloc[0][shared]);

      // Both names of one register overwritten in one retire group
      group.delete();
      group.push_back(item(UC_ALU, xr(2), xr(3), xr(4), base + 100));
      push_group(group, 4);
      group.delete();
      group.push_back(move_copy(RC_INT, 4, 5, base + 101));
      group.push_back(move_copy(RC_FP, 3, 4, base + 102));
      push_group(group, 10);
      group.delete();
      group.push_back(item(UC_ALU, xr(2), none(), xr(4), base + 103));
      group.push_back(item(UC_ALU, xr(2), none(), xr(5), base + 104));
      group.push_back(item(UC_FPU, fr(2), none(), fr(4), base + 105));
      group.push_back(item(UC_FPU, fr(2), none(), fr(3), base + 106));
      push_group(group, 10);
      move_wait(base + 106, 2000);
      writer = move_kept(base + 100);
      if (writer != null && move_record(writer, ren)) begin
        move_run(4);
        if (move_freed_at[0][ren.dst.idx] > 0 && move_names[0][ren.dst.idx] == 0)
          move_bump("both names overwritten in one retire group");
      end

      // A move squashed by a mispredict before it retires, then reads of its source
      group.delete();
      exec.hold_mark[base+200] = 1;
      group.push_back(item(UC_DIV, xr(2), xr(3), xr(21), base + 200));
      push_group(group);
      group.delete();
      it = item(UC_BRANCH, xr(21), xr(2), none(), base + 201);
      it.force_mp = 1;
      it.wrong_path.push_back(move_copy(RC_INT, 4, 22, base + 210));
      it.wrong_path.push_back(move_copy(RC_INT, 22, 23, 0));
      it.wrong_path.push_back(item(UC_ALU, xr(2), none(), xr(4), 0));
      it.wrong_path[2].end_group = 1;
      group.push_back(it);
      push_group(group);
      group.delete();
      group.push_back(item(UC_ALU, xr(4), xr(22), xr(24), base + 202));
      group.push_back(move_copy(RC_INT, 4, 25, base + 203));
      group.push_back(item(UC_BRANCH, xr(25), xr(24), none(), base + 204));
      push_group(group, 6);
      for (int waited = 0; waited < 3000 && !aborted && !mark_retired(base + 204); waited++) begin
        move_tick();
        if (waited == 30) exec.hold_mark.delete(base + 200);
      end
      exec.hold_mark.delete(base + 200);
      if (!mark_retired(base + 204)) log.fail($sformatf("round %0d: the squash round did not retire", r));
      else foreach (marked[i])
      if (marked[i].mark == base + 210 && marked[i].squashed && move_eliminated(marked[i]))
        move_bump("eliminated move squashed by a restore");

      // A trap in precise mode right after a retired move
      group.delete();
      group.push_back(item(UC_ALU, xr(2), none(), xr(26), 0));
      group.push_back(item(UC_BRANCH, xr(2), xr(26), none(), 0));
      push_group(group, 20);
      // Put a divide ahead of the move so that the load has faulted before the move retires
      group.delete();
      group.push_back(item(UC_DIV, xr(2), xr(3), xr(20), base + 299));
      group.push_back(move_copy(RC_INT, 26, 27, base + 300));
      it = item(UC_LOAD, xr(11), none(), xr(28), base + 301);
      it.exec_fault = 1;
      it.cause = CAUSE_W'(5);
      group.push_back(it);
      push_group(group);
      group.delete();
      group.push_back(item(UC_ALU, xr(27), xr(26), xr(29), base + 302));
      group.push_back(item(UC_BRANCH, xr(29), xr(27), none(), base + 303));
      push_group(group, 10);
      move_wait(base + 303, 3000);
      foreach (move_restores[i])
      if (move_restore_map[move_restores[i]] && move_restores[i] - move_last_move_retire <= 4 &&
          move_restores[i] > move_last_move_retire)
        move_bump("trap in precise mode right after a retired move");

      // A move of a missing load that is cancelled
      group.delete();
      group.push_back(item(UC_LOAD, xr(2), none(), xr(16), base + 400));
      exec.miss_mark[base+400] = 1;
      group.push_back(move_copy(RC_INT, 16, 17, base + 401));
      group.push_back(item(UC_ALU, xr(17), xr(17), xr(18), base + 402));
      push_group(group);
      group.delete();
      group.push_back(item(UC_ALU, xr(17), xr(16), xr(19), base + 403));
      group.push_back(item(UC_BRANCH, xr(19), xr(18), none(), base + 404));
      push_group(group, 6);
      move_wait(base + 404, 3000);
      writer = move_kept(base + 400);
      if (writer != null && writer.cancel_cycle >= 0 && move_eliminated(move_kept(base + 401)))
        move_bump("move of a cancelled load");
      move_check_round(base, base + 999);
      log.note($sformatf("round %0d: p%0d named by 31 logical registers and freed at %0d", r,
                         shared, move_freed_at[0][shared]));
    end
    move_reuse("move_share");
    foreach (freed_regs[i])
    if (move_alloc[0][freed_regs[i]] == freed_alloc[i])
      log.fail($sformatf("p%0d was not handed out again after its last name retired", freed_regs[i]));
    else move_bump("register of 31 names handed out again");
    needed.push_back("register of 31 names handed out again");
    needed.push_back("both names overwritten in one retire group");
    needed.push_back("eliminated move squashed by a restore");
    needed.push_back("trap in precise mode right after a retired move");
    needed.push_back("move of a cancelled load");
    needed.push_back("previous mapping from an eliminated move");
    move_report("move_share", needed);
  endtask

