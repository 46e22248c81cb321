// Retired bound point behind a full ROB

  function void configure_point(string test);
    k.allow_mp = 1;
    k.load_miss_pm = 0;
  endfunction

  // Push fillers to the script, or to the wrong path of an item, with a region end every 24
  function void point_fill(spk_tb_item owner, int count, int mark);
    for (int n = 0; n < count; n++) begin
      spk_tb_item it;
      if (n % 24 == 23) it = branch_item(xr(2), mark);
      else
        case (n % 3)
          0: it = item(UC_ALU, xr(2), xr(9 + (n + 1) % 8), xr(9 + n % 8), mark);
          1: it = item(UC_FPU, fr(1 + (n + 1) % 8), fr(2), fr(1 + n % 8), mark);
          default: it = item(UC_NOP, none(), none(), none(), mark);
        endcase
      if (owner == null) stream.script.push_back(it);
      else owner.wrong_path.push_back(it);
    end
  endfunction

  function string rob_text(rob_id_t r);
    return $sformatf("%0d.%0d", r.wrap, r.idx);
  endfunction

  // Check the resolution inputs of the decision cycle
  function bit point_inputs(string what, spk_tb_uop owner, spk_tb_uop bound, int bound_input,
                            spk_tb_uop youngest, bit violation);
    resolve_t res[NUM_BRANCH_PORTS];
    violation_t vio;
    int other;
    other = 1 - bound_input;
    for (int p = 0; p < NUM_BRANCH_PORTS; p++) res[p] = vif.bru_spk_resolve_ex[p];
    vio = vif.lsu_spk_violation_ex;
    if (!res[bound_input].valid || res[bound_input].rob != bound.rob ||
        !res[bound_input].mispredict || !res[bound_input].bound ||
        res[bound_input].bound_pt.committed || res[bound_input].bound_pt.rob != owner.rob) begin
      log.fail($sformatf(
               "%s: input %0d carries valid %0d rob %s mispredict %0d bound %0d point %0d/%s, expected %s bound to %s",
               what, bound_input, res[bound_input].valid, rob_text(res[bound_input].rob),
               res[bound_input].mispredict, res[bound_input].bound,
               res[bound_input].bound_pt.committed, rob_text(res[bound_input].bound_pt.rob),
               bound.name(), owner.name()));
      return 0;
    end
    if (!violation && (!res[other].valid || res[other].rob != youngest.rob ||
                       !res[other].mispredict || res[other].bound)) begin
      log.fail($sformatf(
               "%s: input %0d carries valid %0d rob %s mispredict %0d bound %0d, expected %s with its own checkpoint",
               what, other, res[other].valid, rob_text(res[other].rob), res[other].mispredict,
               res[other].bound, youngest.name()));
      return 0;
    end
    if (violation && res[other].valid) begin
      log.fail($sformatf("%s: input %0d carries a resolution for rob %s beside the bound branch",
                         what, other, rob_text(res[other].rob)));
      return 0;
    end
    if (violation && (!vio.valid || !vio.precise || vio.rob != youngest.rob)) begin
      log.fail($sformatf("%s: violation input valid %0d precise %0d rob %s, expected a precise report for %s",
                         what, vio.valid, vio.precise, rob_text(vio.rob), youngest.name()));
      return 0;
    end
    return 1;
  endfunction

  // Check that the ROB runs from the micro-op after the owner to the youngest micro-op
  function bit point_window(string what, spk_tb_uop head, spk_tb_uop youngest, int entries);
    int inflight;
    inflight = model.kept.size() - model.rtl_retired;
    if (model.rtl_retired >= model.kept.size() || model.kept[model.rtl_retired] != head ||
        inflight != entries || model.kept[$] != youngest) begin
      log.fail($sformatf("%s: ROB holds %0d from %s to %s, expected %0d from %s to %s", what,
                         inflight,
                         inflight > 0 ? model.kept[model.rtl_retired].name() : string'("none"),
                         inflight > 0 ? model.kept[$].name() : string'("none"), entries,
                         head.name(), youngest.name()));
      return 0;
    end
    return 1;
  endfunction

  // Check that no violation mark names a load that the restore of this cycle or the last flushes
  function void point_no_mark(string what, spk_tb_uop load);
    if (vif.probe_mark_rs.valid && vif.probe_mark_rs.rob == load.rob)
      log.fail($sformatf("%s: rcv_rob_mark_rs marks %s in cycle %0d, but the bound branch's restore flushes it",
                         what, load.name(), cycle));
  endfunction

  //--------------------------------------------------------------------------
  // bound_point_full
  //--------------------------------------------------------------------------

  // O is the third taker of a group and B1 the fourth branch, bound to O's slot. O retires while
  // B1 waits on a held divide, so B1's point lies one behind the ROB head, and B1's wrong path
  // fills the ROB up to a youngest micro-op that is a whole ROB (or one less) ahead of O. In
  // even rounds the youngest is a branch B0 with its own checkpoint that mispredicts with B1,
  // and in odd rounds a held load that a precise report names in B1's resolution cycle
  task test_bound_point_full();
    int rounds;
    rounds = 16;
    log.note("bound_point_full: a bound branch whose point retired, behind a full ROB");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_item youngest_item;
      spk_tb_uop owner;
      spk_tb_uop divide;
      spk_tb_uop bound;
      spk_tb_uop youngest;
      string what;
      string label;
      bit violation;
      bit swapped;
      bit ready;
      int bound_input;
      int entries;
      int base;
      int slot;
      int flushes;
      longint precise_before;
      longint t;
      flush_t fl;
      violation = r % 2 == 1;
      swapped = (r / 2) % 2 == 1;
      entries = (r / 4) % 2 == 0 ? ROB_ENTRIES : ROB_ENTRIES - 1;
      bound_input = swapped ? 0 : 1;
      base = 27000 + 100 * r;
      what = $sformatf("bound_point_full round %0d", r);
      label = $sformatf("%0d in flight, %s, bound branch on input %0d", entries,
                        violation ? string'("precise report") : string'("youngest branch"),
                        bound_input);

      // Queue three takers, the held divide, a writer of x20 and the bound branch in one group
      push_quiet(base + 90);
      stream.script.push_back(branch_item(xr(2), base + 10));
      stream.script.push_back(branch_item(xr(2), base + 11));
      stream.script.push_back(branch_item(xr(2), base + 12));
      stream.script.push_back(item(UC_DIV, xr(2), xr(3), xr(8), base + 1));
      exec.hold_mark[base+1] = 1;
      stream.script.push_back(item(UC_ALU, xr(2), none(), xr(20), base + 20));
      it = item(UC_BRANCH, xr(8), xr(2), none(), base + 30);
      it.force_mp = 1;
      it.end_group = 1;

      // Fill the ROB on its wrong path, ending in B0 or L
      it.wrong_path.push_back(item(UC_ALU, xr(2), none(), xr(20), base + 41));
      point_fill(it, entries - 5, base + 40);
      if (violation) begin
        youngest_item = mem(UC_LOAD, xr(7), none(), xr(18), 64'hf000 + 64'(r) * 64, base + 45);
        exec.miss_mark[base+45] = 1;
        exec.hold_mark[base+45] = 1;
      end else begin
        youngest_item = item(UC_BRANCH, xr(8), xr(2), none(), base + 45);
        youngest_item.force_mp = 1;
      end
      youngest_item.end_group = 1;
      youngest_item.gap_after = 1000;
      it.wrong_path.push_back(youngest_item);
      stream.script.push_back(it);

      // Read x20 and x8 on the correct path, past the ROB entry of the youngest micro-op
      stream.script.push_back(item(UC_ALU, xr(20), xr(8), xr(21), base + 50));
      point_fill(null, ROB_ENTRIES, base + 60);
      it = item(UC_BRANCH, xr(21), xr(2), none(), base + 80);
      it.end_group = 1;
      it.gap_after = 10;
      stream.script.push_back(it);

      // Check that B1 entered RN2 bound to the third taker's slot
      flushes = flush_cycle_log.size();
      precise_before = precise_cycles;
      bound_wait_rn2(base + 30, 800, bound);
      owner = live_mark(base + 12);
      divide = live_mark(base + 1);
      if (bound == null || owner == null || divide == null) begin
        log.fail($sformatf("%s: the group never reached RN2", what));
        exec.hold_mark.delete(base + 1);
        exec.hold_mark.delete(base + 45);
        drain(3000);
        continue;
      end
      slot = slot_of(owner);
      if (!bound.bound || !owner.region_end || ckpt_takers[bound.ftag] != 3 ||
          ckpt_bound[bound.ftag] != slot)
        log.fail($sformatf("%s: %s entered RN2 %s to slot %0d in a group of %0d takers, the owner %s took slot %0d",
                           what, bound.name(),
                           bound.bound ? string'("bound") : string'("with a checkpoint"),
                           ckpt_bound[bound.ftag], ckpt_takers[bound.ftag], owner.name(), slot));

      // Wait for the owner to retire and the ROB to fill up to the youngest micro-op
      ready = 0;
      youngest = null;
      for (int waited = 0; waited < 1500 && !aborted && !ready; waited++) begin
        bound_tick();
        youngest = live_mark(base + 45);
        ready = has_retired(owner) && youngest != null && youngest.rn2_cycle >= 0 &&
            model.kept.size() - model.rtl_retired == entries &&
            (!violation || youngest.issued);
      end
      if (!ready) begin
        log.fail($sformatf("%s: no ROB of %0d after the retired owner (%0d in flight, owner retired %0d)",
                           what, entries, model.kept.size() - model.rtl_retired,
                           has_retired(owner)));
        exec.hold_mark.delete(base + 1);
        exec.hold_mark.delete(base + 45);
        drain(3000);
        continue;
      end
      bound_run(8);
      if (!point_window(what, divide, youngest, entries)) begin
        exec.hold_mark.delete(base + 1);
        exec.hold_mark.delete(base + 45);
        drain(3000);
        continue;
      end
      if (youngest.rob != rob_add(owner.rob, entries, ROB_ENTRIES))
        log.fail($sformatf("%s: youngest %s, expected %0d entries after the owner %s", what,
                           youngest.name(), entries, owner.name()));
      if (!violation && (youngest.bound || !youngest.region_end))
        log.fail($sformatf("%s: %s took no checkpoint of its own", what, youngest.name()));
      if (violation && youngest.completed)
        log.fail($sformatf("%s: %s completed while held", what, youngest.name()));
      log.note($sformatf("%s: owner %s retired, head %s, bound branch %s, youngest %s",
                         what, rob_text(owner.rob), rob_text(divide.rob), rob_text(bound.rob),
                         rob_text(youngest.rob)));

      // Release the divide with the resolution inputs arranged, and watch the restart
      if (violation) begin
        if (!swapped) exec.block_ports[PORT_I0] = 1'b1;
        exec.precise_branch_mark = base + 30;
        exec.precise_load_mark = base + 45;
      end else exec.resolve_order = swapped ? 1 : 2;
      bound_run(4);
      watch_pos = divide.pos;
      watch_accept = -1;
      exec.hold_mark.delete(base + 1);
      bound_wait_resolved(base + 30, 400, bound);
      if (bound == null) begin
        log.fail($sformatf("%s: the bound branch never resolved", what));
        exec.block_ports = '0;
        exec.resolve_order = 0;
        exec.precise_branch_mark = 0;
        exec.hold_mark.delete(base + 45);
        watch_pos = '1;
        drain(3000);
        continue;
      end
      t = bound.resolve_cycle;

      // Check the decision cycle: both requests, the owner retired and the head right after it
      if (cycle != t) log.fail($sformatf("%s: resolution seen at %0d, presented at %0d", what, cycle, t));
      if (!violation && (!youngest.resolved || youngest.resolve_cycle != t))
        log.fail($sformatf("%s: %s resolved at %0d, the bound branch at %0d", what,
                           youngest.name(), youngest.resolve_cycle, t));
      if (violation && exec.precise_report_cycle != t)
        log.fail($sformatf("%s: precise report at %0d, the bound branch resolved at %0d", what,
                           exec.precise_report_cycle, t));
      void'(point_inputs(what, owner, bound, bound_input, youngest, violation));
      if (int'(vif.probe_rob_free_rn1) != ROB_ENTRIES - entries)
        log.fail($sformatf("%s: rob_rat_free_rn1 is %0d with %0d in flight", what,
                           vif.probe_rob_free_rn1, entries));
      void'(point_window($sformatf("%s, cycle t", what), divide, youngest, entries));
      if (violation) point_no_mark(what, youngest);
      bound_run(1);
      void'(point_window($sformatf("%s, cycle t+1", what), divide, youngest, entries));
      if (violation) point_no_mark(what, youngest);
      exec.block_ports = '0;
      exec.resolve_order = 0;
      exec.precise_branch_mark = 0;

      // Check the flush port and the restore exactly
      bound_run(1);
      if (violation) point_no_mark(what, youngest);
      fl = vif.spk_fe_flush_rs;
      if (!fl.valid || fl.kind != RK_BOUND || fl.rob != rob_add(owner.rob, 1, ROB_ENTRIES) ||
          fl.branch_rob != bound.rob || tag_t'(fl.branch_ftag) != ftag_key(bound.ftag))
        log.fail($sformatf(
                 "%s: flush at %0d valid %0d kind %s rob %s branch %s ftag %0d, expected RK_BOUND rob %s branch %s ftag %0d",
                 what, t + 2, fl.valid, fl.kind.name(), rob_text(fl.rob), rob_text(fl.branch_rob),
                 fl.branch_ftag, rob_text(rob_add(owner.rob, 1, ROB_ENTRIES)),
                 rob_text(bound.rob), ftag_key(bound.ftag)));
      else if (expect_flush(what, t, RK_BOUND, divide.kseq, slot, 0)) begin
        int x;
        x = restore_at(t + 1);
        if (bound_restores_seen[x].kind != RK_BOUND ||
            bound_restores_seen[x].flush_rob != rob_add(owner.rob, 1, ROB_ENTRIES) ||
            int'(bound_committed_seen[x]) != slot)
          log.fail($sformatf("%s: restore %s of slot %0d from rob %s with committed slot %0d, expected RK_BOUND of the owner's slot %0d from %s",
                             what, bound_restores_seen[x].kind.name(), bound_restores_seen[x].slot,
                             rob_text(bound_restores_seen[x].flush_rob), bound_committed_seen[x],
                             slot, rob_text(rob_add(owner.rob, 1, ROB_ENTRIES))));
        else bound_count(label);
      end

      // Check that the restart entered RN1 two cycles after the resolution
      bound_run(4);
      if (watch_accept + 1 - t != 2)
        log.fail($sformatf("%s: the restart at %s entered RN1 %0d cycles after the resolution, expected 2",
                           what, divide.name(), watch_accept < 0 ? -1 : watch_accept + 1 - t));
      watch_pos = '1;

      // Let the correct path retire, with one flush and no precise mode in the round
      exec.hold_mark.delete(base + 45);
      bound_settle(base + 80, 600);
      if (flush_cycle_log.size() != flushes + 1)
        log.fail($sformatf("%s: %0d flushes in the round, expected the one restore of the bound branch",
                           what, flush_cycle_log.size() - flushes));
      if (precise_cycles != precise_before)
        log.fail($sformatf("%s: precise mode was on for %0d cycles", what,
                           precise_cycles - precise_before));
      need_commits(base + 10, 1, $sformatf("%s first taker", what));
      need_commits(base + 11, 1, $sformatf("%s second taker", what));
      need_commits(base + 12, 1, $sformatf("%s owner", what));
      need_commits(base + 1, 1, $sformatf("%s divide", what));
      need_commits(base + 20, 1, $sformatf("%s writer of x20", what));
      need_commits(base + 30, 1, $sformatf("%s bound branch", what));
      need_commits(base + 41, 0, $sformatf("%s wrong-path writer of x20", what));
      need_commits(base + 40, 0, $sformatf("%s wrong-path fill", what));
      need_commits(base + 45, 0, $sformatf("%s youngest micro-op", what));
      need_commits(base + 50, 1, $sformatf("%s reader of x20 and x8", what));
      need_commits(base + 60, ROB_ENTRIES, $sformatf("%s correct-path fill", what));
      need_commits(base + 80, 1, $sformatf("%s last branch", what));
      log.note($sformatf("%s: done at %0d, %0d operands checked", what, cycle,
                         model.checked_operands));
      marked.delete();
    end
    drain(3000);
    bound_report("bound_point_full", '{
                 "224 in flight, youngest branch, bound branch on input 1",
                 "224 in flight, youngest branch, bound branch on input 0",
                 "224 in flight, precise report, bound branch on input 1",
                 "224 in flight, precise report, bound branch on input 0",
                 "223 in flight, youngest branch, bound branch on input 1",
                 "223 in flight, youngest branch, bound branch on input 0",
                 "223 in flight, precise report, bound branch on input 1",
                 "223 in flight, precise report, bound branch on input 0"
                 });
  endtask
