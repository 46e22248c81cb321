// Constant-register and idiom-mark tests

  // Renamed form of each micro-op in its first RN2 cycle, and the writer it renames over
  ren_uop_t idiom_ren[longint unsigned];
  spk_tb_uop idiom_pred[longint unsigned];

  // Cases reached, by name
  longint idiom_count[string];

  // Restores seen, and how often rename handed out each register of each file
  longint idiom_restores[$];
  bit idiom_restore_map[longint];
  int idiom_alloc[2][MAX_PREGS];
  longint idiom_freed[int];

  function void configure_idiom(string test);
    case (test)
      "idiom_mispredict", "idiom_conflict": k.allow_mp = 1;
      "idiom_trap": begin
        k.allow_exc = 1;
        k.allow_irq = 1;
      end
      "idiom_steer": k.allow_exc = 1;
      default: ;
    endcase
  endfunction

  //--------------------------------------------------------------------------
  // Constants and their names
  //--------------------------------------------------------------------------

  function string idiom_label(rclass_e rclass, int index);
    if (rclass == RC_FP) return index == 0 ? string'("FP +0.0") : string'("FP single +0.0");
    case (index)
      0: return "integer 0";
      1: return "integer 1";
      default: return "integer -1";
    endcase
  endfunction

  // Check whether rename must complete a micro-op as a constant
  function bit idiom_elim(spk_tb_uop u);
    if (u == null) return 1'b0;
    return !u.reset_state && idiom_constant(u.dec) >= 0;
  endfunction

  function int idiom_index(spk_tb_uop u);
    return idiom_constant(u.dec);
  endfunction

  function logic [XLEN-1:0] idiom_value(spk_tb_uop u);
    return constant_value(u.dec.dst.rclass, idiom_index(u));
  endfunction

  function string idiom_name(spk_tb_uop u);
    return idiom_label(u.dec.dst.rclass, idiom_index(u));
  endfunction

  function ptag_t idiom_tag(spk_tb_uop u);
    return constant_tag(u.dec.dst.rclass, idiom_index(u));
  endfunction

  // Name of constant c of the five, integer ones first
  function string const_label(int c);
    return c < 3 ? idiom_label(RC_INT, c) : idiom_label(RC_FP, c - 3);
  endfunction

  //--------------------------------------------------------------------------
  // Scripted micro-ops
  //--------------------------------------------------------------------------

  // ADDI x0 with the constant for integer, FMV.D.X or FMV.W.X from x0 for FP
  function spk_tb_item const_write(rclass_e rclass, int index, int dst, int mark);
    spk_tb_item it;
    if (rclass == RC_FP) it = item(UC_FPU, xr(0), none(), fr(dst), mark);
    else begin
      it = item(UC_ALU, xr(0), none(), xr(dst), mark);
      it.uop.imm = IMM_W'(constant_value(RC_INT, index));
    end
    return idiom(it, ID_CONST, index);
  endfunction

  function spk_tb_item fmadd(int a, int b, int c, int dst, int mark);
    spk_tb_item it;
    it = item(UC_FPU, fr(a), fr(b), fr(dst), mark);
    it.uop.src[2] = fr(c);
    return it;
  endfunction

  // Queue one decode group, ending it after its last micro-op
  function void push_group(spk_tb_item group[$], int gap = 0);
    foreach (group[i]) begin
      group[i].end_group = i == group.size() - 1;
      if (i == group.size() - 1) group[i].gap_after = gap;
      stream.script.push_back(group[i]);
    end
  endfunction

  //--------------------------------------------------------------------------
  // Checks at the probe points and the issue ports
  //--------------------------------------------------------------------------

  function void idiom_bump(string what);
    if (idiom_count.exists(what)) idiom_count[what]++;
    else idiom_count[what] = 1;
  endfunction

  function longint idiom_seen(string what);
    return idiom_count.exists(what) ? idiom_count[what] : 0;
  endfunction

  // Writer of the same logical register just before a micro-op, in program order
  function spk_tb_uop idiom_writer_before(spk_tb_uop u);
    int key;
    int at;
    if (!u.writes_reg()) return null;
    key = reg_key(u.dec.dst);
    at  = -1;
    foreach (model.writers[key][i]) if (model.writers[key][i] == u) at = i;
    if (at < 0) return null;
    return at > 0 ? model.writers[key][at-1] : model.arch[key];
  endfunction

  // Check whether a restore came between two RN2 cycles
  function bit idiom_restored_between(longint first, longint last);
    foreach (idiom_restores[i])
    if (idiom_restores[i] > first && idiom_restores[i] < last) return 1'b1;
    return 1'b0;
  endfunction

  // Check the destination, the sources and the previous mapping of each micro-op in its first
  // RN2 cycle
  function void idiom_check_rn2();
    for (int s = 0; s < DEC_WIDTH; s++) begin
      spk_tb_uop u;
      ren_uop_t ren;
      spk_tb_uop pred;
      if (!vif.probe_group_rn2[s].valid) continue;
      u = uop_of_ftag(vif.probe_group_rn2[s].ftag);
      if (u == null) continue;
      if (u.rn2_cycle != cycle || idiom_ren.exists(u.ftag)) continue;
      ren = vif.probe_group_rn2[s];
      idiom_ren[u.ftag] = ren;

      // Destination: the constant tag, or an allocated register below the constants
      if (idiom_elim(u)) begin
        if (!ren.elim || ren.dst != idiom_tag(u))
          log.fail($sformatf(
                   "%s (%s) entered RN2 with elim %0d and destination %s p%0d, expected the constant tag p%0d",
                   u.name(),
                   idiom_name(u),
                   ren.elim,
                   ren.dst.rclass.name(),
                   ren.dst.idx,
                   idiom_tag(u).idx
                   ));
        else idiom_bump({"eliminated ", idiom_name(u)});
      end else begin
        // A move of a register may be eliminated, which the reference model checks
        if (ren.elim && u.dec.idiom.kind != ID_MOVE)
          log.fail($sformatf("%s entered RN2 eliminated, its mark does not allow it", u.name()));
        if (!ren.elim && u.writes_reg() && int'(ren.dst.idx) >= first_constant(u.dec.dst.rclass))
          log.fail($sformatf("%s was given constant tag p%0d as its register", u.name(), ren.dst.idx));
        else if (!ren.elim && u.writes_reg()) begin
          int key;
          key = (u.dec.dst.rclass == RC_FP ? MAX_PREGS : 0) + int'(ren.dst.idx);
          idiom_alloc[u.dec.dst.rclass == RC_FP][ren.dst.idx]++;
          if (idiom_freed.exists(key)) begin
            idiom_bump("register freed by a constant writer handed out again");
            idiom_freed.delete(key);
          end
        end
      end

      // Sources of constants: the constant tag, ready at rename, by the way rename found it
      for (int i = 0; i < NUM_SRC; i++) begin
        spk_tb_uop p;
        p = u.prod[i];
        if (p == null) continue;
        if (p.reset_state) continue;
        if (!idiom_elim(p)) begin
          if (int'(ren.src[i].tag.idx) >= first_constant(u.dec.src[i].rclass))
            log.fail($sformatf(
                     "%s source %0d renamed to constant tag p%0d, its producer %s executes",
                     u.name(),
                     i,
                     ren.src[i].tag.idx,
                     p.name()
                     ));
          continue;
        end
        if (ren.src[i].tag != idiom_tag(p) || !ren.src[i].ready) begin
          log.fail($sformatf(
                   "%s source %0d renamed to %s p%0d ready %0d, expected constant p%0d (%s) of %s ready",
                   u.name(),
                   i,
                   ren.src[i].tag.rclass.name(),
                   ren.src[i].tag.idx,
                   ren.src[i].ready,
                   idiom_tag(p).idx,
                   idiom_name(p),
                   p.name()
                   ));
          continue;
        end
        if (p.rn2_cycle == u.rn2_cycle) idiom_bump({"own group ", idiom_name(p)});
        else if (u.rn2_cycle == p.rn2_last + 1) idiom_bump({"group in RN2 ", idiom_name(p)});
        else if (idiom_restored_between(p.rn2_last, u.rn2_cycle))
          idiom_bump({"restored map ", idiom_name(p)});
        else if (u.rn2_cycle > p.rn2_last + 1) idiom_bump({"map ", idiom_name(p)});
      end

      // Previous mapping: the constant when the writer before was eliminated
      pred = idiom_writer_before(u);
      if (pred == null) continue;
      if (pred.reset_state) continue;
      idiom_pred[u.ftag] = pred;
      if (idiom_elim(pred)) begin
        if (ren.prev != idiom_tag(pred).idx)
          log.fail($sformatf(
                   "%s entered RN2 with previous mapping p%0d, expected constant p%0d (%s) of %s",
                   u.name(),
                   ren.prev,
                   idiom_tag(pred).idx,
                   idiom_name(pred),
                   pred.name()
                   ));
        else idiom_bump({"constant previous mapping in RN2 ", idiom_name(pred)});
      end else if (idiom_ren.exists(pred.ftag) && ren.prev != idiom_ren[pred.ftag].dst.idx)
        log.fail($sformatf(
                 "%s entered RN2 with previous mapping p%0d, expected p%0d of %s",
                 u.name(),
                 ren.prev,
                 idiom_ren[pred.ftag].dst.idx,
                 pred.name()
                 ));
    end
  endfunction

  // A group whose slots in their first RR cycle read only constants, x0 or nothing must take no
  // bank read port at all, because bank reads are made in that cycle only
  function void idiom_check_rr();
    string names[$];
    bit only_constants;
    bit any;
    int reads;
    only_constants = 1;
    any = 0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      spk_tb_uop u;
      if (!vif.probe_group_valid_rr[s]) continue;
      u = uop_of_ftag(vif.probe_group_ftag_rr[s]);
      if (u == null) begin
        only_constants = 0;
        continue;
      end
      if (u.rr_first != cycle) continue;
      any = 1;
      for (int i = 0; i < NUM_SRC; i++) begin
        spk_tb_uop p;
        p = u.prod[i];
        if (p == null) continue;
        if (idiom_elim(p)) names.push_back(idiom_name(p));
        else only_constants = 0;
      end
    end
    if (!any || !only_constants || names.size() == 0) return;
    reads = 0;
    for (int b = 0; b < NUM_BANKS; b++)
    for (int port = 0; port < BANK_READ_PORTS; port++)
    reads += int'(vif.probe_int_read_rr[b][port].valid) + int'(vif.probe_fp_read_rr[b][port].valid);
    if (reads > 0)
      log.fail($sformatf(
               "%0d bank reads in the first RR cycle of a group whose sources are all constants (%s)",
               reads,
               names[0]
               ));
    else foreach (names[i]) idiom_bump({"no bank read ", names[i]});
  endfunction

  // Compare each operand from a constant with the table, and keep eliminated micro-ops off the
  // ports
  function void idiom_check_ports();
    for (int p = 0; p < NUM_PORTS; p++) begin
      iss_uop_t iss;
      spk_tb_uop u;
      if (!vif.spk_exe_valid_ex[p] || vif.spk_exe_kill_ex[p]) continue;
      iss = vif.spk_exe_uop_ex[p];
      u = uop_of_ftag(iss.ctl.ftag);
      if (u == null) continue;
      if (u.squashed) continue;
      if (idiom_elim(u)) log.fail($sformatf("eliminated %s presented on port %0d", u.name(), p));
      for (int i = 0; i < NUM_SRC; i++) begin
        spk_tb_uop w;
        w = u.prod[i];
        if (!idiom_elim(w)) continue;
        if (iss.opnd[i] !== idiom_value(w))
          log.fail($sformatf(
                   "%s source %0d on port %0d: operand %h, expected %s (%h) from %s",
                   u.name(),
                   i,
                   p,
                   iss.opnd[i],
                   idiom_name(w),
                   idiom_value(w),
                   w.name()
                   ));
        else idiom_bump({"value ", idiom_name(w)});
      end
    end
  endfunction

  // Check the destination and previous mapping of each retire slot, for the micro-ops that were
  // next to retire before this cycle
  function void idiom_check_retire(spk_tb_uop retiring[$]);
    for (int n = 0; n < RET_WIDTH && n < retiring.size(); n++) begin
      retire_t slot;
      spk_tb_uop u;
      spk_tb_uop pred;
      slot = vif.probe_retire_rt[n];
      if (!slot.valid) break;
      u = retiring[n];
      if (idiom_elim(u) && slot.dst != idiom_tag(u))
        log.fail($sformatf(
                 "%s retired with destination %s p%0d, expected constant p%0d (%s)",
                 u.name(),
                 slot.dst.rclass.name(),
                 slot.dst.idx,
                 idiom_tag(u).idx,
                 idiom_name(u)
                 ));
      if (!idiom_pred.exists(u.ftag)) continue;
      pred = idiom_pred[u.ftag];

      // Previous mapping of a register, which a constant writer returns for reuse
      if (!idiom_elim(pred)) begin
        if (!idiom_ren.exists(pred.ftag)) continue;
        if (slot.prev != idiom_ren[pred.ftag].dst.idx)
          log.fail($sformatf(
                   "%s retired with previous mapping p%0d, expected p%0d of %s",
                   u.name(),
                   slot.prev,
                   idiom_ren[pred.ftag].dst.idx,
                   pred.name()
                   ));
        else if (idiom_elim(u))
          idiom_freed[(u.dec.dst.rclass == RC_FP ? MAX_PREGS : 0) + int'(slot.prev)] = cycle;
        continue;
      end
      if (slot.prev != idiom_tag(pred).idx)
        log.fail($sformatf(
                 "%s retired with previous mapping p%0d, expected constant p%0d (%s)",
                 u.name(),
                 slot.prev,
                 idiom_tag(pred).idx,
                 idiom_name(pred)
                 ));
      else begin
        idiom_bump({"constant previous mapping at retire ", idiom_name(pred)});
        if (idiom_elim(u)) idiom_bump("constant over constant at retire");
        else idiom_bump("register over constant at retire");
      end
    end
  endfunction

  function void idiom_observe(spk_tb_uop retiring[$]);
    if (vif.probe_restore_rs.valid) begin
      idiom_restores.push_back(cycle);
      idiom_restore_map[cycle] = vif.probe_restore_rs.retire_map;
    end
    idiom_check_rn2();
    idiom_check_rr();
    idiom_check_ports();
    idiom_check_retire(retiring);
  endfunction

  // Step one cycle with the checks. The micro-ops next in line to retire are taken before the
  // step, because a commit record of the same cycle can already remove them from the model
  task idiom_tick();
    spk_tb_uop retiring[$];
    for (int i = model.rtl_retired; i < model.kept.size() && retiring.size() < RET_WIDTH; i++)
    retiring.push_back(model.kept[i]);
    tick();
    idiom_observe(retiring);
  endtask

  task idiom_run(int n);
    for (int i = 0; i < n && !aborted; i++) idiom_tick();
  endtask

  task idiom_wait(int mark, int limit);
    int waited;
    waited = 0;
    while (!aborted && waited < limit && !mark_retired(mark)) begin
      idiom_tick();
      waited++;
    end
    if (!aborted && !mark_retired(mark))
      log.fail($sformatf("marked micro-op %0d did not retire in %0d cycles", mark, limit));
  endtask

  task idiom_drain();
    stream.enabled = 0;
    for (int waited = 0; waited < 3000 && !aborted && model.kept.size() > 0; waited++) idiom_tick();
    drain(3000);
  endtask

  // Check that the marked micro-ops of a round that retired were eliminated or executed as their
  // marks require
  function void idiom_check_round(int first, int last);
    foreach (marked[i]) begin
      spk_tb_uop u;
      u = marked[i];
      if (u.mark < first || u.mark > last || !u.retired) continue;
      if (idiom_elim(u) && (u.issued || u.kills > 0))
        log.fail($sformatf("eliminated %s (%s) was presented on a port", u.name(), idiom_name(u)));
      if (!idiom_elim(u) && !u.move && !u.no_exec() && !u.issued)
        log.fail($sformatf("%s retired without executing", u.name()));
      if (idiom_elim(u) && !idiom_ren.exists(u.ftag))
        log.fail($sformatf("eliminated %s retired without being seen in RN2", u.name()));
    end
  endfunction

  // Check that a reader took source 0 from a writer, eliminated where asked. Each term is tested
  // alone, because Verilator can evaluate the terms of one condition ahead of its null test
  function bit idiom_read_from(spk_tb_uop reader, spk_tb_uop writer, bit eliminated);
    if (reader == null || writer == null) return 1'b0;
    if (!reader.issued) return 1'b0;
    if (reader.prod[0] != writer) return 1'b0;
    if (!eliminated) return 1'b1;
    if (!idiom_ren.exists(writer.ftag)) return 1'b0;
    return idiom_ren[writer.ftag].elim;
  endfunction

  function spk_tb_uop idiom_kept(int mark);
    spk_tb_uop found;
    found = null;
    foreach (marked[i]) if (marked[i].mark == mark && marked[i].retired) found = marked[i];
    return found;
  endfunction

  // Print every count and fail on the cases a test needs
  function void idiom_report(string test, string needed[$]);
    string line;
    line = "";
    foreach (idiom_count[what]) line = {line, $sformatf("; %s %0d", what, idiom_count[what])};
    $display("RESULT %s%s", test, line);
    foreach (needed[i]) need(idiom_seen(needed[i]), needed[i]);
  endfunction

  //--------------------------------------------------------------------------
  // idiom_read
  //--------------------------------------------------------------------------

  // Every constant is written with readers in its own decode group, in the next group, which RN1
  // takes while the writers are in RN2, and in a group after a gap, on every port class
  task test_idiom_read();
    int rounds;
    string needed[$];
    rounds = 12;
    log.note("idiom_read: readers of each constant in its own group, in the group behind it and later");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item group[$];
      int ci;
      int cj;
      int cf;
      int base;
      ci = r % 3;
      cj = (r + 1) % 3;
      cf = r % 2;
      base = 20000 + 100 * r;

      // Write x5, x6 and f5, with readers in the group. In odd rounds the first reader sees the
      // constants of the round before
      if (r % 2 == 1) group.push_back(item(UC_ALU, xr(5), xr(6), xr(10), base + 1));
      group.push_back(const_write(RC_INT, ci, 5, base + 2));
      group.push_back(item(UC_ALU, xr(5), xr(5), xr(11), base + 3));
      group.push_back(const_write(RC_FP, cf, 5, base + 4));
      group.push_back(item(UC_FPU, fr(5), fr(5), fr(10), base + 5));
      group.push_back(const_write(RC_INT, cj, 6, base + 6));
      if (r % 2 == 0) group.push_back(item(UC_ALU, xr(6), xr(5), xr(12), base + 7));
      push_group(group);

      // Read them in the next group on I0 to I3, L0 or L1, S0 and F0 or F1
      group.delete();
      group.push_back(item(UC_ALU, xr(5), xr(6), xr(13), base + 10));
      group.push_back(item(UC_FPU, fr(5), fr(5), fr(11), base + 11));
      group.push_back(item(UC_MUL, xr(6), xr(5), xr(14), base + 12));
      group.push_back(item(UC_STORE, xr(5), fr(5), none(), base + 13));
      group.push_back(item(UC_F2I, fr(5), fr(5), xr(15), base + 14));
      group.push_back(item(UC_BRANCH, xr(5), xr(6), none(), base + 15));
      push_group(group, 8);

      // Read them again from the map
      group.delete();
      group.push_back(item(UC_ALU, xr(6), xr(5), xr(16), base + 20));
      group.push_back(fmadd(5, 5, 5, 12, base + 21));
      group.push_back(item(UC_LOAD, xr(6), none(), fr(13), base + 22));
      group.push_back(item(UC_STORE, xr(6), xr(5), none(), base + 23));
      group.push_back(item(UC_ALU, xr(5), none(), xr(17), base + 24));
      group.push_back(item(UC_BRANCH, xr(6), xr(5), none(), base + 29));
      push_group(group, 4);

      // Read registers, which take bank ports, as a control
      group.delete();
      group.push_back(item(UC_ALU, xr(2), xr(3), xr(18), base + 30));
      group.push_back(item(UC_FPU, fr(2), fr(3), fr(14), base + 31));
      group.push_back(item(UC_BRANCH, xr(2), xr(18), none(), base + 39));
      push_group(group, 4);

      idiom_wait(base + 39, 3000);
      idiom_check_round(base, base + 99);
      log.note($sformatf(
               "round %0d: x5 %s, x6 %s, f5 %s; %0d operands checked so far",
               r,
               idiom_label(RC_INT, ci),
               idiom_label(RC_INT, cj),
               idiom_label(RC_FP, cf),
               model.checked_operands
               ));
    end
    idiom_drain();
    for (int c = 0; c < 5; c++) begin
      needed.push_back({"own group ", const_label(c)});
      needed.push_back({"group in RN2 ", const_label(c)});
      needed.push_back({"map ", const_label(c)});
      needed.push_back({"value ", const_label(c)});
      needed.push_back({"no bank read ", const_label(c)});
    end
    idiom_report("idiom_read", needed);
  endtask

  //--------------------------------------------------------------------------
  // idiom_copy
  //--------------------------------------------------------------------------

  // Copy of x0 by ADD x0, x0, OR x0, x0 or ADDI x0, 0, marked as a constant or as a move
  function spk_tb_item copy_x0(int form, bit as_move, int dst, int mark);
    spk_tb_item it;
    if (form == 2) begin
      it = item(UC_ALU, xr(0), none(), xr(dst), mark);
      it.uop.imm = '0;
    end else it = item(UC_ALU, xr(0), xr(0), xr(dst), mark);
    return idiom(it, as_move ? ID_MOVE : ID_CONST, 0);
  endfunction

  // Each form of copy of x0 is read in its own group and the next (x6 = x5 + x5), among moves of
  // real registers that must execute, and followed by enough writers that rename reuses registers
  task test_idiom_copy();
    int rounds;
    string forms[3];
    string needed[$];
    rounds = 12;
    forms = '{"ADD", "OR", "ADDI"};
    log.note("idiom_copy: ADD, OR and ADDI copies of x0 marked as constants and as moves");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item group[$];
      spk_tb_item it;
      spk_tb_uop copy;
      spk_tb_uop reader;
      spk_tb_uop fp_copy;
      spk_tb_uop fp_reader;
      int form;
      bit as_move;
      bit fp_move;
      int base;
      string what;
      form = r % 3;
      as_move = (r / 3) % 2 == 1;
      fp_move = r % 2 == 1;
      base = 21000 + 100 * r;
      what = $sformatf("%s copy of x0 marked as %s", forms[form],
                       as_move ? string'("a move") : string'("a constant"));

      // Copies of x0 with their readers in the same group
      group.push_back(copy_x0(form, as_move, 5, base + 1));
      group.push_back(item(UC_ALU, xr(5), xr(5), xr(6), base + 2));
      it = item(UC_FPU, xr(0), none(), fr(5), base + 3);
      group.push_back(idiom(it, fp_move ? ID_MOVE : ID_CONST, 0));
      group.push_back(item(UC_FPU, fr(5), fr(5), fr(6), base + 4));
      group.push_back(item(UC_ALU, xr(6), xr(5), xr(7), base + 5));
      group.push_back(item(UC_BRANCH, xr(5), xr(6), none(), base + 6));
      push_group(group);

      // Readers in the next group, and moves of real registers (ADDI x11, x7, 0 and FSGNJ.D)
      group.delete();
      group.push_back(item(UC_ALU, xr(5), xr(5), xr(8), base + 10));
      group.push_back(item(UC_MUL, xr(5), xr(6), xr(9), base + 11));
      group.push_back(item(UC_STORE, xr(2), xr(5), none(), base + 12));
      it = item(UC_ALU, xr(7), none(), xr(11), base + 13);
      it.uop.imm = '0;
      group.push_back(idiom(it, ID_MOVE, 0));
      group.push_back(item(UC_ALU, xr(11), xr(5), xr(12), base + 14));
      group.push_back(idiom(item(UC_FPU, fr(6), fr(6), fr(7), base + 15), ID_MOVE, 0));
      push_group(group, 4);

      // Later readers, then writers, so that rename reuses registers
      group.delete();
      group.push_back(item(UC_FPU, fr(7), fr(5), fr(8), base + 20));
      group.push_back(item(UC_ALU, xr(12), xr(11), xr(13), base + 21));
      group.push_back(idiom(item(UC_ALU, xr(13), xr(0), xr(14), base + 22), ID_MOVE, 0));
      group.push_back(item(UC_ALU, xr(14), xr(5), xr(15), base + 23));
      push_group(group);
      for (int g = 0; g < 4; g++) begin
        group.delete();
        for (int n = 0; n < 6; n++)
        group.push_back(item(UC_ALU, xr(n % 2 == 0 ? 5 : 2), none(), xr(16 + (6 * g + n) % 14), 0));
        push_group(group);
      end
      group.delete();
      group.push_back(item(UC_FPU, fr(5), fr(8), fr(9), base + 30));
      group.push_back(item(UC_BRANCH, xr(2), xr(15), none(), base + 40));
      push_group(group, 6);

      idiom_wait(base + 40, 3000);
      idiom_check_round(base, base + 99);

      // The copy was eliminated and its reader executed with its value
      copy = idiom_kept(base + 1);
      reader = idiom_kept(base + 2);
      fp_copy = idiom_kept(base + 3);
      fp_reader = idiom_kept(base + 4);
      if (!idiom_read_from(reader, copy, 1'b1))
        log.fail($sformatf("round %0d: %s was not eliminated and read", r, what));
      else idiom_bump(what);
      if (!idiom_read_from(fp_reader, fp_copy, 1'b1))
        log.fail($sformatf("round %0d: FP copy of x0 was not eliminated and read", r));
      else idiom_bump(fp_move ? string'("FP move of x0") : string'("FP constant from x0"));
      foreach (marked[i])
      if ((marked[i].mark == base + 13 || marked[i].mark == base + 15) && marked[i].retired &&
          marked[i].move && !marked[i].issued)
        idiom_bump("move of a register eliminated");
      log.note($sformatf("round %0d: %s, %0d operands checked so far", r, what,
                         model.checked_operands));
    end
    idiom_drain();
    foreach (forms[f]) begin
      needed.push_back($sformatf("%s copy of x0 marked as a constant", forms[f]));
      needed.push_back($sformatf("%s copy of x0 marked as a move", forms[f]));
    end
    needed.push_back("FP move of x0");
    needed.push_back("FP constant from x0");
    needed.push_back("move of a register eliminated");
    needed.push_back("value integer 0");
    needed.push_back("value FP +0.0");
    idiom_report("idiom_copy", needed);
  endtask

  //--------------------------------------------------------------------------
  // idiom_prev
  //--------------------------------------------------------------------------

  // Writers of one logical register, as constant indices, or -1 for one that executes
  function void prev_pattern(int r, output int pattern[4][6]);
    int ci;
    int cj;
    int cf;
    ci = r % 3;
    cj = (r + 1) % 3;
    cf = r % 2;
    pattern[0] = '{ci, -1, cj, cj, (cj + 1) % 3, -1};
    pattern[1] = '{-1, ci, (ci + 2) % 3, -1, ci, ci};
    pattern[2] = '{cf, -1, 1 - cf, cf, -1, 1 - cf};
    pattern[3] = '{-1, cf, cf, 1 - cf, -1, -1};
  endfunction

  // Constants overwrite registers, registers overwrite constants and constants overwrite
  // constants on x5, x6, f5 and f6, so that retire returns constant previous mappings, among
  // enough writers that rename hands out the registers of both files again and again
  task test_idiom_prev();
    int rounds;
    int distinct[2];
    int reused[2];
    longint total[2];
    string needed[$];
    rounds = 10;
    log.note("idiom_prev: constants as previous mappings at retire, with registers reused");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item group[$];
      int pattern[4][6];
      int base;
      base = 22000 + 100 * r;
      prev_pattern(r, pattern);

      // Each writer of the pattern followed by a reader of its register
      for (int turn = 0; turn < 6; turn++) begin
        group.delete();
        for (int x = 0; x < 4; x++) begin
          rclass_e rclass;
          int lreg;
          rclass = x < 2 ? RC_INT : RC_FP;
          lreg = 5 + x % 2;
          if (pattern[x][turn] >= 0)
            group.push_back(const_write(rclass, pattern[x][turn], lreg, base + 1));
          else if (rclass == RC_INT) group.push_back(item(UC_ALU, xr(2), xr(lreg), xr(lreg), base + 2));
          else group.push_back(item(UC_FPU, fr(2), fr(lreg), fr(lreg), base + 2));
          if (x % 2 == 1) begin
            push_group(group);
            group.delete();
          end
        end
        group.push_back(item(UC_ALU, xr(5), xr(6), xr(10), base + 3));
        group.push_back(item(UC_FPU, fr(5), fr(6), fr(10), base + 3));
        push_group(group);
      end

      // Churn both files
      for (int g = 0; g < 16; g++) begin
        group.delete();
        for (int n = 0; n < 6; n++) begin
          int dst;
          dst = 11 + (6 * g + n) % 18;
          if (n % 2 == 0) group.push_back(item(UC_ALU, xr(g % 2 == 0 ? 5 : 2), none(), xr(dst), 0));
          else group.push_back(item(UC_FPU, fr(g % 2 == 0 ? 6 : 2), none(), fr(dst), 0));
        end
        push_group(group);
      end
      group.delete();
      group.push_back(item(UC_BRANCH, xr(2), xr(5), none(), base + 40));
      push_group(group, 6);

      idiom_wait(base + 40, 4000);
      idiom_check_round(base, base + 99);
      log.note($sformatf(
               "round %0d: %0d constant previous mappings at retire so far, %0d operands checked",
               r,
               idiom_seen("register over constant at retire") + idiom_seen("constant over constant at retire"),
               model.checked_operands
               ));
    end
    idiom_drain();

    // Count the registers handed out more than once
    foreach (distinct[f]) begin
      distinct[f] = 0;
      reused[f] = 0;
      total[f] = 0;
      foreach (idiom_alloc[f][p]) begin
        total[f] += longint'(idiom_alloc[f][p]);
        if (idiom_alloc[f][p] > 0) distinct[f]++;
        if (idiom_alloc[f][p] > 1) reused[f]++;
      end
    end
    $display(
        "RESULT idiom_prev: integer %0d allocations over %0d registers, %0d reused; FP %0d allocations over %0d registers, %0d reused",
        total[0], distinct[0], reused[0], total[1], distinct[1], reused[1]);
    if (total[0] < 2 * INT_PREGS || total[1] < 2 * FP_PREGS)
      log.fail("rename did not hand out each file's registers twice over");
    need(longint'(reused[0]), "integer register handed out twice");
    need(longint'(reused[1]), "FP register handed out twice");
    for (int c = 0; c < 5; c++) begin
      needed.push_back({"constant previous mapping in RN2 ", const_label(c)});
      needed.push_back({"constant previous mapping at retire ", const_label(c)});
    end
    needed.push_back("register over constant at retire");
    needed.push_back("constant over constant at retire");
    needed.push_back("register freed by a constant writer handed out again");
    idiom_report("idiom_prev", needed);
  endtask

  //--------------------------------------------------------------------------
  // idiom_mispredict
  //--------------------------------------------------------------------------

  // A branch behind a held divide takes a checkpoint that names constants for x5 and f5, written
  // in an earlier group or in its own group. Its wrong path maps x5 and f5 to registers or to
  // other constants, and the correct path reads them after the restore. Every fourth round turns
  // this around: the checkpoint names registers and the wrong path writes constants
  task test_idiom_mispredict();
    int rounds;
    int restores;
    string needed[$];
    rounds = 16;
    restores = 0;
    log.note("idiom_mispredict: mispredicts restoring checkpoints that name constants");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item group[$];
      spk_tb_item branch;
      spk_tb_uop wrong;
      spk_tb_uop reader;
      spk_tb_uop writer;
      int variant;
      int ci;
      int cf;
      int base;
      bit released;
      int flushes;
      bit restored;
      variant = r % 4;
      ci = r % 3;
      cf = (r / 4) % 2;
      base = 23000 + 100 * r;

      // Close the region, then the divide that the branch waits on
      group.push_back(item(UC_BRANCH, xr(2), xr(2), none(), 0));
      push_group(group, 12);
      group.delete();
      exec.hold_mark[base+1] = 1;
      group.push_back(item(UC_DIV, xr(2), xr(3), xr(21), base + 1));
      push_group(group);

      // Writers of x5 and f5 before the branch
      branch = item(UC_BRANCH, xr(21), xr(2), none(), base + 10);
      branch.force_mp = 1;
      group.delete();
      if (variant == 2) begin
        group.push_back(item(UC_ALU, xr(2), none(), xr(5), base + 2));
        group.push_back(item(UC_FPU, fr(2), none(), fr(5), base + 3));
      end else begin
        group.push_back(const_write(RC_INT, ci, 5, base + 2));
        group.push_back(const_write(RC_FP, cf, 5, base + 3));
      end
      if (variant == 0) begin
        push_group(group);
        group.delete();
      end
      group.push_back(item(UC_ALU, xr(2), none(), xr(22), 0));
      group.push_back(branch);
      push_group(group);

      // Wrong path: registers, other constants, or the constants the correct path does not see
      case (variant)
        0, 1: begin
          branch.wrong_path.push_back(item(UC_ALU, xr(2), none(), xr(5), base + 20));
          branch.wrong_path.push_back(item(UC_FPU, fr(2), fr(2), fr(5), base + 21));
        end
        2: begin
          branch.wrong_path.push_back(const_write(RC_INT, ci, 5, base + 20));
          branch.wrong_path.push_back(const_write(RC_FP, cf, 5, base + 21));
        end
        default: begin
          branch.wrong_path.push_back(const_write(RC_INT, (ci + 1) % 3, 5, base + 20));
          branch.wrong_path.push_back(const_write(RC_FP, 1 - cf, 5, base + 21));
        end
      endcase
      branch.wrong_path.push_back(item(UC_ALU, xr(5), xr(5), xr(9), base + 22));
      branch.wrong_path.push_back(item(UC_FPU, fr(5), fr(5), fr(9), base + 23));
      branch.wrong_path[3].end_group = 1;

      // Correct path: read x5 and f5 on several ports
      group.delete();
      group.push_back(item(UC_ALU, xr(5), xr(5), xr(10), base + 30));
      group.push_back(item(UC_FPU, fr(5), fr(5), fr(10), base + 31));
      group.push_back(item(UC_STORE, xr(2), xr(5), none(), base + 32));
      group.push_back(item(UC_F2I, fr(5), none(), xr(11), base + 33));
      group.push_back(item(UC_MUL, xr(5), xr(2), xr(12), base + 34));
      group.push_back(item(UC_FPU, fr(5), none(), fr(11), base + 35));
      push_group(group);
      group.delete();
      group.push_back(item(UC_ALU, xr(5), none(), xr(13), base + 36));
      group.push_back(item(UC_BRANCH, xr(2), xr(13), none(), base + 40));
      push_group(group, 8);

      // Release the divide once the wrong path has renamed its writers
      released = 0;
      restored = 0;
      flushes = flush_cycle_log.size();
      for (int waited = 0; waited < 3000 && !aborted && !mark_retired(base + 40); waited++) begin
        idiom_tick();
        wrong = live_mark(base + 21);
        if (!released && wrong != null) released = wrong.rn2_cycle >= 0;
        if (!released && waited > 400) released = 1;
        if (released) exec.hold_mark.delete(base + 1);
        for (; flushes < flush_cycle_log.size(); flushes++)
        if (flush_kind_log[flushes] == RK_MISPREDICT) restored = 1;
      end
      exec.hold_mark.delete(base + 1);
      if (!mark_retired(base + 40)) log.fail($sformatf("round %0d did not retire", r));
      if (!restored) log.fail($sformatf("round %0d: no mispredict restore", r));
      idiom_check_round(base, base + 99);

      // The correct path read the writers before the branch, whatever the wrong path wrote
      reader = idiom_kept(base + 30);
      writer = idiom_kept(base + 2);
      wrong  = null;
      foreach (marked[i]) if (marked[i].mark == base + 20 && marked[i].squashed) wrong = marked[i];
      if (wrong != null && wrong.rn2_cycle < 0) wrong = null;
      if (!idiom_read_from(reader, writer, 1'b0))
        log.fail($sformatf("round %0d: the correct-path reader does not read the writer before the branch", r));
      else if (wrong == null)
        log.fail($sformatf("round %0d: the wrong path did not rename its writer of x5", r));
      else if (restored) begin
        restores++;
        if (variant == 2) idiom_bump("register restored over a wrong-path constant");
        else if (variant == 3) idiom_bump("constant restored over a wrong-path constant");
        else idiom_bump("constant restored over a wrong-path register");
      end
      log.note($sformatf("round %0d: variant %0d, x5 %s, f5 %s, %0d rounds restored as expected",
                         r, variant, variant == 2 ? string'("a register") : idiom_label(RC_INT, ci),
                         variant == 2 ? string'("a register") : idiom_label(RC_FP, cf), restores));
    end
    idiom_drain();
    for (int c = 0; c < 5; c++) begin
      needed.push_back({"restored map ", const_label(c)});
      needed.push_back({"value ", const_label(c)});
    end
    needed.push_back("register restored over a wrong-path constant");
    needed.push_back("constant restored over a wrong-path constant");
    needed.push_back("constant restored over a wrong-path register");
    idiom_report("idiom_mispredict", needed);
    if (restores != rounds)
      log.fail($sformatf("%0d of %0d rounds restored the checkpoint and read it", restores, rounds));
  endtask

  //--------------------------------------------------------------------------
  // idiom_trap
  //--------------------------------------------------------------------------

  // The committed checkpoint names constants for x6 and f6. A faulting load enters precise mode
  // through it, and on the rerun constant writers of x5 and f5 retire alone before the load traps
  // at the ROB head, so the retirement map that the trap restores names four constants. The
  // handler reads them. Odd rounds also take an interrupt in the handler's first region, which
  // restores the committed checkpoint that the trap rewrote from the retirement map
  task test_idiom_trap();
    int rounds;
    int reached;
    int handler_reads;
    string needed[$];
    rounds = 8;
    reached = 0;
    handler_reads = 0;
    log.note("idiom_trap: traps in precise mode restoring a retirement map that names constants");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item group[$];
      spk_tb_item it;
      int ci;
      int cj;
      int cf;
      int base;
      int flushes;
      bit with_irq;
      longint exc_cycle;
      longint trap_cycle;
      longint irq_cycle;
      ci = r % 3;
      cj = (r + 1) % 3;
      cf = r % 2;
      base = 24000 + 100 * r;
      with_irq = r % 2 == 1;

      // Commit a checkpoint that maps x5 to a register and x6, f6 to constants
      group.push_back(item(UC_ALU, xr(2), none(), xr(5), base + 1));
      group.push_back(const_write(RC_INT, cj, 6, base + 2));
      group.push_back(const_write(RC_FP, cf, 6, base + 3));
      group.push_back(item(UC_BRANCH, xr(2), xr(5), none(), base + 4));
      push_group(group, 20);

      // Constant writers and the faulting load in the next region
      group.delete();
      group.push_back(const_write(RC_INT, ci, 5, base + 10));
      group.push_back(const_write(RC_FP, 1 - cf, 5, base + 11));
      it = item(UC_LOAD, xr(11), none(), xr(9), base + 12);
      it.exec_fault = 1;
      it.cause = CAUSE_W'(5);
      group.push_back(it);
      push_group(group);

      // Handler: read the four, rewrite other registers, read again
      group.delete();
      group.push_back(item(UC_ALU, xr(5), xr(6), xr(12), base + 20));
      group.push_back(item(UC_FPU, fr(5), fr(6), fr(12), base + 21));
      group.push_back(item(UC_STORE, xr(6), xr(5), none(), base + 22));
      group.push_back(item(UC_F2I, fr(6), fr(5), xr(13), base + 23));
      push_group(group);
      for (int g = 0; g < 2; g++) begin
        group.delete();
        for (int n = 0; n < 6; n++) group.push_back(item(UC_ALU, xr(2), none(), xr(14 + 6 * g + n), 0));
        push_group(group);
      end
      group.delete();
      group.push_back(item(UC_ALU, xr(5), xr(2), xr(26), base + 30));
      group.push_back(item(UC_ALU, xr(6), xr(2), xr(27), base + 31));
      group.push_back(item(UC_FPU, fr(5), none(), fr(13), base + 32));
      group.push_back(item(UC_FPU, fr(6), none(), fr(14), base + 33));
      group.push_back(item(UC_BRANCH, xr(2), xr(26), none(), base + 40));
      push_group(group, 20);

      // Follow the exception, the trap and, in odd rounds, the interrupt in the handler
      flushes = flush_cycle_log.size();
      exc_cycle = -1;
      trap_cycle = -1;
      irq_cycle = -1;
      for (int waited = 0; waited < 3000 && !aborted && !mark_retired(base + 40); waited++) begin
        idiom_tick();
        for (; flushes < flush_cycle_log.size(); flushes++) begin
          longint at;
          at = flush_cycle_log[flushes];
          if (flush_kind_log[flushes] == RK_EXCEPTION && exc_cycle < 0) exc_cycle = at;
          else if (flush_kind_log[flushes] == RK_TRAP && exc_cycle >= 0 && trap_cycle < 0) begin
            spk_tb_uop w;
            spk_tb_uop wf;
            trap_cycle = at;
            w  = null;
            wf = null;
            foreach (marked[i]) begin
              if (marked[i].mark == base + 10 && marked[i].accept_cycle > exc_cycle) w = marked[i];
              if (marked[i].mark == base + 11 && marked[i].accept_cycle > exc_cycle) wf = marked[i];
            end
            if (!idiom_restore_map.exists(at - 1) || !idiom_restore_map[at-1])
              log.fail($sformatf("round %0d: the trap at %0d did not restore the retirement map", r, at));
            else if (has_retired(w) && has_retired(wf)) begin
              reached++;
              log.note($sformatf(
                       "round %0d: trap at %0d restores a retirement map with x5 %s and f5 %s from the rerun",
                       r,
                       at,
                       idiom_label(RC_INT, ci),
                       idiom_label(RC_FP, 1 - cf)
                       ));
            end else
              log.fail($sformatf("round %0d: the rerun constant writers had not retired at the trap", r));
          end else if (flush_kind_log[flushes] == RK_INTERRUPT && trap_cycle >= 0 && irq_cycle < 0)
            irq_cycle = at;
        end

        // Raise the interrupt once the handler's first reader is renamed after the trap
        if (with_irq && trap_cycle >= 0 && irq_cycle < 0) begin
          spk_tb_uop h;
          h = live_mark(base + 20);
          if (h != null) exec.irq = h.accept_cycle > trap_cycle && h.rn2_cycle >= 0;
        end
      end
      exec.irq = 1'b0;
      if (!mark_retired(base + 40)) log.fail($sformatf("round %0d did not retire", r));
      if (exc_cycle < 0) log.fail($sformatf("round %0d: the faulting load caused no exception", r));
      if (trap_cycle < 0) log.fail($sformatf("round %0d: no trap in precise mode", r));
      if (with_irq && irq_cycle < 0)
        log.fail($sformatf("round %0d: no interrupt in the handler's first region", r));
      if (irq_cycle >= 0 && (!idiom_restore_map.exists(irq_cycle - 1) || idiom_restore_map[irq_cycle-1]))
        log.fail($sformatf("round %0d: the interrupt did not restore the committed checkpoint", r));
      if (commits_of(base + 12) != 0) log.fail($sformatf("round %0d: the faulting load retired", r));
      idiom_check_round(base, base + 99);

      // The handler must read the constants that the retirement map names
      foreach (marked[i]) begin
        spk_tb_uop h;
        h = marked[i];
        if (h.mark < base + 20 || h.mark > base + 33 || !h.retired || h.accept_cycle < trap_cycle ||
            trap_cycle < 0)
          continue;
        for (int s = 0; s < NUM_SRC; s++) begin
          spk_tb_uop p;
          p = h.prod[s];
          if (p == null || h.dec.src[s].idx == 2) continue;
          handler_reads++;
          if (!idiom_elim(p) || !(p.mark == base + 2 || p.mark == base + 3 || p.mark == base + 10 ||
                                  p.mark == base + 11))
            log.fail($sformatf("round %0d: %s source %0d does not read a constant writer", r,
                               h.name(), s));
          else if (irq_cycle >= 0 && h.accept_cycle > irq_cycle) idiom_bump("read after the interrupt");
          else idiom_bump({"read after the trap ", idiom_name(p)});
        end
      end
    end
    idiom_drain();
    $display("RESULT idiom_trap: %0d of %0d traps restored a retirement map that names constants, %0d handler reads checked",
             reached, rounds, handler_reads);
    if (reached != rounds)
      log.fail($sformatf("%0d of %0d rounds trapped after the rerun constant writers retired", reached, rounds));
    for (int c = 0; c < 5; c++) begin
      needed.push_back({"read after the trap ", const_label(c)});
      needed.push_back({"restored map ", const_label(c)});
    end
    needed.push_back("read after the interrupt");
    idiom_report("idiom_trap", needed);
  endtask

  //--------------------------------------------------------------------------
  // idiom_conflict
  //--------------------------------------------------------------------------

  // Count the cycles in which AR holds a constant writer beside a checkpoint taker of its group
  // while a bank conflict holds slots back
  function void idiom_count_conflict(int first, int last);
    bit constant;
    bit held;
    bit taker;
    if (!vif.probe_conflict_ar) return;
    constant = 0;
    held = 0;
    taker = 0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      spk_tb_uop u;
      u = ar_uop[s];
      if (u == null) continue;
      if (u.mark < first || u.mark > last) continue;
      if (idiom_elim(u)) begin
        constant = 1;
        if (!vif.probe_adv_ar[s]) held = 1;
      end
      if (idiom_ren.exists(u.ftag) && idiom_ren[u.ftag].ckpt_valid) taker = 1;
    end
    if (constant && taker) idiom_bump("constant and checkpoint in AR with a bank conflict");
    if (held && taker) idiom_bump("constant held in AR by a bank conflict");
  endfunction

  // A group reads three registers of one bank in its first two slots, so AR holds its younger
  // slots, among them a constant writer of x5 and a branch whose checkpoint names it. Odd rounds
  // mispredict the branch and read x5 on the correct path
  task test_idiom_conflict();
    int rounds;
    int regs[3];
    string needed[$];
    rounds = 24;
    corner_on = 1;
    log.note("idiom_conflict: constant writers in groups with a checkpoint and a bank conflict");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    idiom_run(120);
    if (!same_bank_regs(regs)) begin
      log.fail("no three retired registers share a bank after the prologue");
      return;
    end
    log.note($sformatf("x%0d, x%0d and x%0d share bank %0d", regs[0], regs[1], regs[2],
                       preg_bank(model.arch[regs[0]].ptag.idx)));
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item group[$];
      spk_tb_item branch;
      spk_tb_uop reader;
      spk_tb_uop writer;
      bit mispredict;
      int ci;
      int cf;
      int base;
      mispredict = r % 2 == 1;
      ci = r % 3;
      cf = (r / 3) % 2;
      base = 25000 + 100 * r;

      // Delay the branch by a chain of one to four
      for (int n = 0; n <= r % 4; n++) group.push_back(item(UC_ALU, xr(23), none(), xr(23), 0));
      push_group(group);

      // Conflicting reads, the constant, the checkpoint and a reader in one group
      branch = item(UC_BRANCH, xr(23), xr(2), none(), base + 2);
      branch.force_mp = mispredict;
      group.delete();
      group.push_back(item(UC_ALU, xr(regs[0]), xr(regs[1]), xr(20), base + 5));
      group.push_back(item(UC_ALU, xr(regs[2]), xr(regs[0]), xr(21), base + 6));
      group.push_back(const_write(RC_INT, ci, 26, base + 1));
      group.push_back(branch);
      group.push_back(item(UC_ALU, xr(26), xr(26), xr(22), base + 3));
      group.push_back(const_write(RC_FP, cf, 5, base + 4));
      push_group(group);
      if (mispredict) begin
        for (int g = 0; g < 3; g++) begin
          conflict_group(regs);
          foreach (group_buf[i]) branch.wrong_path.push_back(group_buf[i]);
        end
        branch.wrong_path.push_back(item(UC_ALU, xr(2), none(), xr(26), 0));
      end

      // Read x26 and f5 after the branch, behind more conflicting groups
      group.delete();
      group.push_back(item(UC_ALU, xr(26), xr(26), xr(24), base + 10));
      group.push_back(item(UC_FPU, fr(5), fr(5), fr(24), base + 11));
      push_group(group);
      conflict_group(regs);
      foreach (group_buf[i]) stream.script.push_back(group_buf[i]);
      group.delete();
      group.push_back(item(UC_ALU, xr(2), none(), xr(25), base + 20));
      push_group(group, 6);

      for (int waited = 0; waited < 2000 && !aborted && !mark_retired(base + 20); waited++) begin
        idiom_tick();
        idiom_count_conflict(base, base + 9);
      end
      if (!mark_retired(base + 20)) log.fail($sformatf("round %0d did not retire", r));
      idiom_check_round(base, base + 99);

      // After a mispredict the reader sees the constant through the checkpoint of the group
      reader = idiom_kept(base + 10);
      writer = idiom_kept(base + 1);
      if (!idiom_read_from(reader, writer, 1'b1))
        log.fail($sformatf("round %0d: the reader after the branch does not read the constant", r));
      else if (mispredict && idiom_restored_between(writer.rn2_last, reader.rn2_cycle))
        idiom_bump("checkpoint of a conflicting group restored and read");
      if (r % 6 == 5)
        log.note($sformatf(
                 "round %0d: %0d cycles with the constant and a checkpoint in AR during a conflict, %0d restored reads",
                 r,
                 idiom_seen("constant and checkpoint in AR with a bank conflict"),
                 idiom_seen("checkpoint of a conflicting group restored and read")
                 ));
    end
    idiom_drain();
    needed.push_back("constant and checkpoint in AR with a bank conflict");
    needed.push_back("constant held in AR by a bank conflict");
    needed.push_back("checkpoint of a conflicting group restored and read");
    for (int c = 0; c < 5; c++) needed.push_back({"value ", const_label(c)});
    idiom_report("idiom_conflict", needed);
  endtask

  //--------------------------------------------------------------------------
  // idiom_ignored
  //--------------------------------------------------------------------------

  // Marks on micro-ops without a renamed destination, with an index outside the file's table,
  // and moves to x0 execute as their class, and their readers get the results. A move of a
  // register, which rename eliminates, is checked beside them
  task test_idiom_ignored();
    int rounds;
    string kinds[int];
    string needed[$];
    rounds = 8;
    kinds[1] = "ALU to x0 marked as a constant";
    kinds[2] = "integer index 3";
    kinds[4] = "FP index 2";
    kinds[6] = "FP index 3";
    kinds[7] = "multiply to x0 marked as a constant";
    kinds[8] = "FP-to-integer to x0 marked as a constant";
    kinds[9] = "UC_NOP marked as a constant";
    kinds[10] = "move of a register to x0";
    kinds[12] = "move of a register, which rename eliminates";
    kinds[13] = "move of x0 to x0";
    log.note("idiom_ignored: marks that rename must ignore");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item group[$];
      int base;
      base = 26000 + 100 * r;

      group.push_back(idiom(item(UC_ALU, xr(2), none(), xr(0), base + 1), ID_CONST, 1));
      group.push_back(idiom(item(UC_ALU, xr(2), xr(3), xr(5), base + 2), ID_CONST, 3));
      group.push_back(item(UC_ALU, xr(5), xr(5), xr(10), base + 3));
      group.push_back(idiom(item(UC_FPU, fr(2), none(), fr(5), base + 4), ID_CONST, 2));
      group.push_back(item(UC_FPU, fr(5), fr(5), fr(10), base + 5));
      group.push_back(idiom(item(UC_FPU, fr(3), none(), fr(6), base + 6), ID_CONST, 3));
      push_group(group);

      group.delete();
      group.push_back(idiom(item(UC_MUL, xr(2), xr(3), xr(0), base + 7), ID_CONST, 0));
      group.push_back(idiom(item(UC_F2I, fr(2), none(), xr(0), base + 8), ID_CONST, 2));
      group.push_back(idiom(item(UC_NOP, none(), none(), none(), base + 9), ID_CONST, 1));
      group.push_back(idiom(item(UC_ALU, xr(7), none(), xr(0), base + 10), ID_MOVE, 0));
      group.push_back(item(UC_FPU, fr(6), fr(5), fr(11), base + 11));
      group.push_back(idiom(item(UC_ALU, xr(2), xr(0), xr(6), base + 12), ID_MOVE, 0));
      push_group(group, 4);

      group.delete();
      group.push_back(idiom(item(UC_ALU, xr(0), none(), xr(0), base + 13), ID_MOVE, 0));
      group.push_back(item(UC_ALU, xr(6), xr(5), xr(12), base + 14));
      group.push_back(item(UC_BRANCH, xr(2), xr(12), none(), base + 20));
      push_group(group, 6);

      idiom_wait(base + 20, 3000);
      idiom_check_round(base, base + 99);

      // Each ignored mark executed once and was left as it was in RN2
      foreach (kinds[offset]) begin
        spk_tb_uop u;
        u = idiom_kept(base + offset);
        if (u == null) log.fail($sformatf("round %0d: %s did not retire", r, kinds[offset]));
        else if (offset == 12) begin
          if (!idiom_ren.exists(u.ftag) || !idiom_ren[u.ftag].elim || !u.move || u.issued)
            log.fail($sformatf("round %0d: %s was not eliminated", r, kinds[offset]));
          else idiom_bump(kinds[offset]);
        end else if (!idiom_ren.exists(u.ftag) || idiom_ren[u.ftag].elim)
          log.fail($sformatf("round %0d: %s was eliminated", r, kinds[offset]));
        else if (u.dec.uclass != UC_NOP && (!u.issued || !u.has_result))
          log.fail($sformatf("round %0d: %s did not execute", r, kinds[offset]));
        else idiom_bump(kinds[offset]);
      end
      log.note($sformatf("round %0d: %0d operands checked so far", r, model.checked_operands));
    end
    idiom_drain();
    foreach (kinds[offset]) needed.push_back(kinds[offset]);
    idiom_report("idiom_ignored", needed);
  endtask

  //--------------------------------------------------------------------------
  // idiom_steer
  //--------------------------------------------------------------------------

  // Queue each steered micro-op is expected in (0 IA, 1 IB, -1 none), by mark
  int steer_expected[int];
  string steer_state[int];
  string steer_case[int];

  // First queue write of each mark, and every queue write of a mark that expects none
  spk_tb_uop steer_first[int];
  int steer_first_queue[int];
  int steer_stray[int];

  // Integer queue counts of the model, and the entries that cannot leave them
  int steer_count[2];
  int steer_held[2];
  bit steer_ports_held[2];

  // Slot kinds of a scripted group
  typedef enum int {
    SK_ALU,
    SK_CONST,
    SK_FP_CONST,
    SK_NOP,
    SK_EXC
  } steer_kind_e;

  // Record the queue that each marked micro-op is written to at DS
  function void steer_observe();
    for (int w = 0; w < NUM_QUEUES * MAX_IQ_WRITES; w++) begin
      spk_tb_uop u;
      int queue;
      if (!vif.probe_write_valid_ds[w]) continue;
      u = uop_of_ftag(vif.probe_write_ftag_ds[w]);
      if (u == null || !steer_expected.exists(u.mark)) continue;
      queue = w / MAX_IQ_WRITES;
      if (steer_expected[u.mark] < 0) begin
        if (steer_stray.exists(u.mark)) steer_stray[u.mark]++;
        else steer_stray[u.mark] = 1;
      end else if (!steer_first.exists(u.mark)) begin
        steer_first[u.mark] = u;
        steer_first_queue[u.mark] = queue;
      end
    end
  endfunction

  task steer_tick();
    idiom_tick();
    steer_observe();
  endtask

  task steer_cycles(int n);
    for (int i = 0; i < n && !aborted; i++) steer_tick();
  endtask

  // Predict the queue of each slot of one DS group from the model counts, then count the ALU
  // micro-ops into their queues
  function void steer_predict(steer_kind_e kinds[$], int base, string state, string what);
    int emptier;
    bit alternate;
    int seen;
    emptier = steer_count[1] < steer_count[0] ? 1 : 0;
    alternate = steer_count[0] < int'(CFG_SERVER.iq_pair_entries) &&
        steer_count[1] < int'(CFG_SERVER.iq_pair_entries);
    seen = 0;
    foreach (kinds[s]) begin
      int queue;
      queue = -1;
      if (kinds[s] == SK_ALU) begin
        queue = (seen % 2 == 0 || !alternate) ? emptier : 1 - emptier;
        seen++;
      end
      steer_expected[base + s] = queue;
      steer_state[base + s] = state;
      steer_case[base + s] = {state, ", ", what};
    end
    foreach (kinds[s]) begin
      int queue;
      queue = steer_expected[base + s];
      if (queue < 0) continue;
      steer_count[queue]++;
      if (steer_ports_held[queue]) steer_held[queue]++;
    end
  endfunction

  // Build one group from its slot kinds, predict it and run it through with a gap in which the
  // queue that issues drains
  task steer_group(steer_kind_e kinds[$], int base, string state, string what);
    spk_tb_item group[$];
    foreach (kinds[s]) begin
      spk_tb_item it;
      case (kinds[s])
        SK_ALU:      it = item(UC_ALU, xr(2), none(), xr(10 + s), base + s);
        SK_CONST:    it = const_write(RC_INT, s % 3, 5 + s % 4, base + s);
        SK_FP_CONST: it = const_write(RC_FP, s % 2, 5 + s % 4, base + s);
        SK_NOP:      it = item(UC_NOP, none(), none(), none(), base + s);
        default: begin
          it = item(UC_ALU, xr(2), none(), xr(10 + s), base + s);
          it.uop.exc_valid = 1'b1;
          it.uop.exc_cause = CAUSE_W'(2);
        end
      endcase
      group.push_back(it);
    end
    steer_predict(kinds, base, state, what);
    push_group(group, 12);
    steer_cycles(24);

    // Entries of a queue whose ports run have left it by now
    steer_count = steer_held;
  endtask

  // Hold the integer ports given and fill the queues behind them with blocked work
  task steer_hold(logic [NUM_PORTS-1:0] ports);
    exec.block_ports = ports;
    steer_ports_held[0] = ports[PORT_I0] && ports[PORT_I1];
    steer_ports_held[1] = ports[PORT_I2] && ports[PORT_I3];
  endtask

  // Release the ports and let every queue drain
  task steer_release(int settle);
    steer_hold('0);
    steer_cycles(settle);
    steer_held = '{0, 0};
    steer_count = '{0, 0};
  endtask

  // The same groups at each queue state, with eliminated micro-ops, a UC_NOP and a decode-time
  // exception at varying slots
  task steer_set(int base, string state);
    steer_group('{SK_ALU, SK_CONST, SK_ALU}, base, state, "ALU, constant, ALU");
    steer_group('{SK_CONST, SK_ALU, SK_ALU, SK_ALU}, base + 10, state, "constant first");
    steer_group('{SK_ALU, SK_CONST, SK_CONST, SK_ALU, SK_ALU}, base + 20, state,
                "two constants between ALU micro-ops");
    steer_group('{SK_CONST, SK_FP_CONST, SK_CONST, SK_CONST, SK_FP_CONST, SK_CONST}, base + 30,
                state, "whole group eliminated");
    steer_group('{SK_ALU, SK_FP_CONST, SK_ALU, SK_NOP, SK_ALU, SK_CONST}, base + 40, state,
                "FP constant and UC_NOP between ALU micro-ops");
    steer_group('{SK_NOP, SK_CONST, SK_ALU, SK_CONST, SK_ALU}, base + 50, state,
                "UC_NOP and constant ahead");
    steer_group('{SK_CONST, SK_ALU}, base + 60, state, "one ALU micro-op behind a constant");
  endtask

  // A decode-time exception takes no write and leaves the alternation as it was. The younger
  // micro-ops of its group are flushed by the exception, so each is judged by its queue write
  task steer_exception(int base, string state);
    steer_group('{SK_ALU, SK_EXC, SK_ALU, SK_CONST, SK_ALU}, base, state, "decode-time exception");
    idiom_wait(base, 3000);
    steer_cycles(60);
    steer_count = steer_held;
  endtask

  // Fill both queues with 64 ALU micro-ops behind held ports, then free the ports of one queue
  // so that it drains and the other one stays full
  task steer_fill(int keep, int mark);
    spk_tb_item group[$];
    int issued;
    steer_hold(9'b0_0000_1111);
    for (int g = 0; g < 16; g++) begin
      group.delete();
      for (int n = 0; n < 4; n++) group.push_back(item(UC_ALU, xr(2), none(), xr(18 + n), mark));
      push_group(group);
    end
    steer_cycles(200);
    steer_hold(keep == 0 ? 9'b0_0000_0011 : 9'b0_0000_1100);
    steer_cycles(60);
    issued = count_issued(mark);
    if (issued != 32)
      log.fail($sformatf("%0d of 64 fill micro-ops left the queues, expected the 32 of %s", issued,
                         queue_name(1 - keep)));
    steer_held = '{0, 0};
    steer_held[keep] = 64 - issued;
    steer_count = steer_held;
    log.note($sformatf("idiom_steer: %s holds %0d entries, %s is empty", queue_name(keep),
                       steer_held[keep], queue_name(1 - keep)));
  endtask

  // Judge every steered micro-op by its queue write and by the port it issued on
  function void steer_judge(output int judged, output int wrong);
    judged = 0;
    wrong = 0;
    foreach (steer_expected[mark]) begin
      int expected;
      string error;
      expected = steer_expected[mark];
      error = "";
      if (expected < 0) begin
        if (steer_stray.exists(mark))
          error = $sformatf("mark %0d takes no queue write, %0d seen", mark, steer_stray[mark]);
        else if (steer_first.exists(mark)) error = $sformatf("mark %0d was written to a queue", mark);
      end else if (!steer_first.exists(mark)) error = $sformatf("mark %0d was never written to a queue", mark);
      else begin
        spk_tb_uop u;
        u = steer_first[mark];
        if (steer_first_queue[mark] != expected)
          error = $sformatf("%s was written to %s, the rule sends it to %s", u.name(),
                            queue_name(steer_first_queue[mark]), queue_name(expected));
        else if (u.issued && queue_of(u.port) != expected)
          error = $sformatf("%s issued on port %0d (%s), the rule sends it to %s", u.name(), u.port,
                            queue_name(queue_of(u.port)), queue_name(expected));
        else if (u.issued) idiom_bump("steered ALU micro-op issued from its queue");
        else idiom_bump("steered ALU micro-op flushed in its queue");
      end
      judged++;
      if (error == "") begin
        if (expected < 0) idiom_bump("slot without a queue write");
        else idiom_bump($sformatf("%s: ALU micro-op steered to %s", steer_state[mark],
                                  queue_name(expected)));
        continue;
      end
      wrong++;
      log.fail({steer_case[mark], ": ", error});
    end
  endfunction

  // DS groups that mix ALU micro-ops with constant writers, a UC_NOP and a decode-time exception,
  // with both queues empty, with IA or IB holding more entries and with one of them full
  task test_idiom_steer();
    int judged;
    int wrong;
    string needed[$];
    log.note("idiom_steer: IA and IB steering around micro-ops that take no queue write");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    steer_cycles(60);
    steer_held = '{0, 0};
    steer_count = '{0, 0};
    steer_ports_held = '{0, 0};

    // Both queues empty: IA first
    log.note("idiom_steer: both queues empty");
    steer_set(27000, "both empty");
    steer_exception(27100, "both empty");

    // IA holds twelve JAL micro-ops with I0 and I1 held, so IB has fewer
    log.note("idiom_steer: IA holds blocked work");
    steer_hold(9'b0_0000_0011);
    for (int g = 0; g < 3; g++) begin
      spk_tb_item group[$];
      for (int n = 0; n < 4; n++) group.push_back(item(UC_JAL, none(), none(), xr(24 + n), 27190));
      push_group(group);
    end
    steer_cycles(30);
    steer_held = '{12, 0};
    steer_count = steer_held;
    steer_set(27200, "IA fuller");
    steer_release(120);

    // IB holds twelve multiplies with I3 held, so IA has fewer
    log.note("idiom_steer: IB holds blocked work");
    steer_hold(9'b0_0000_1000);
    for (int g = 0; g < 3; g++) begin
      spk_tb_item group[$];
      for (int n = 0; n < 4; n++) group.push_back(item(UC_MUL, xr(2), xr(3), xr(24 + n), 27290));
      push_group(group);
    end
    steer_cycles(30);
    steer_held = '{0, 12};
    steer_count = steer_held;
    steer_set(27300, "IB fuller");
    steer_release(120);

    // One queue full: every ALU micro-op goes to the other
    log.note("idiom_steer: IA full");
    steer_fill(0, 27390);
    steer_set(27400, "IA full");
    steer_release(120);
    log.note("idiom_steer: IB full");
    steer_fill(1, 27490);
    steer_set(27500, "IB full");
    steer_release(120);

    idiom_drain();
    idiom_check_round(27000, 27599);
    steer_judge(judged, wrong);
    $display("RESULT idiom_steer: %0d slots judged, %0d in the wrong queue", judged, wrong);
    needed.push_back("both empty: ALU micro-op steered to IA");
    needed.push_back("both empty: ALU micro-op steered to IB");
    needed.push_back("IA fuller: ALU micro-op steered to IA");
    needed.push_back("IA fuller: ALU micro-op steered to IB");
    needed.push_back("IB fuller: ALU micro-op steered to IA");
    needed.push_back("IB fuller: ALU micro-op steered to IB");
    needed.push_back("IA full: ALU micro-op steered to IB");
    needed.push_back("IB full: ALU micro-op steered to IA");
    needed.push_back("slot without a queue write");
    needed.push_back("steered ALU micro-op issued from its queue");
    idiom_report("idiom_steer", needed);
  endtask
