// Branches without a checkpoint of their own

  // Restores at the probe, with the cycle they were applied in
  restore_t bound_restores_seen[$];
  longint bound_restore_cycles[$];
  logic [CKPT_W-1:0] bound_committed_seen[$];

  // Cases reached by the directed tests of this file
  longint bound_reached[string];

  function void configure_bound(string test);
    case (test)
      "bound_group4", "bound_live", "bound_committed", "bound_late": begin
        k.allow_mp = 1;
        k.load_miss_pm = 0;
      end
      "bound_precise": begin
        k.allow_mp = 1;
        k.allow_replay = 1;
        k.allow_exc = 1;
        k.device_cycles = 4;
        k.load_miss_pm = 0;
      end
      "bound_tie": begin
        k.allow_mp = 1;
        k.addr_model = 1;
        k.allow_replay = 1;
        k.load_miss_pm = 0;
      end
      "bound_stale_restart": begin
        k.allow_mp = 1;
        k.addr_model = 1;
        k.allow_replay = 1;
        k.load_miss_pm = 0;
        k.late_redirect = 1;
      end
      "bound_trap": begin
        k.allow_exc = 1;
        k.allow_irq = 1;
        k.addr_model = 1;
        k.allow_replay = 1;
        k.load_miss_pm = 0;
      end
      default: ;
    endcase
  endfunction

  task bound_tick();
    ckpt_tick();
    if (vif.probe_restore_rs.valid) begin
      bound_restores_seen.push_back(vif.probe_restore_rs);
      bound_restore_cycles.push_back(cycle);
      bound_committed_seen.push_back(vif.probe_committed_rt);
    end
  endtask

  function void bound_count(string what);
    log.note($sformatf("reached: %s", what));
    if (bound_reached.exists(what)) bound_reached[what]++;
    else bound_reached[what] = 1;
  endfunction

  function longint bound_count_of(string what);
    return bound_reached.exists(what) ? bound_reached[what] : 0;
  endfunction

  // Run until a marked micro-op has entered RN2
  task bound_wait_rn2(int mark, int limit, output spk_tb_uop u);
    u = null;
    for (int waited = 0; waited < limit && !aborted; waited++) begin
      u = live_mark(mark);
      if (u != null && u.rn2_cycle >= 0) return;
      bound_tick();
    end
    u = null;
  endtask

  // Run until a marked branch has presented its resolution
  task bound_wait_resolved(int mark, int limit, output spk_tb_uop u);
    u = null;
    for (int waited = 0; waited < limit && !aborted; waited++) begin
      foreach (marked[i]) if (marked[i].mark == mark && marked[i].resolved) u = marked[i];
      if (u != null) return;
      bound_tick();
    end
  endtask

  task bound_settle(int mark, int limit);
    for (int waited = 0; waited < limit && !aborted && !mark_retired(mark); waited++) bound_tick();
    if (!aborted && !mark_retired(mark))
      log.fail($sformatf("marked micro-op %0d did not retire in %0d cycles", mark, limit));
  endtask

  // First flush at or after a cycle, as an index into the flush log, or -1
  function int flush_from(longint first_cycle);
    foreach (flush_cycle_log[i]) if (flush_cycle_log[i] >= first_cycle) return i;
    return -1;
  endfunction

  // Restore applied in a cycle, as an index into the restore log, or -1
  function int restore_at(longint at);
    foreach (bound_restore_cycles[i]) if (bound_restore_cycles[i] == at) return i;
    return -1;
  endfunction

  // Check the flush and the restore that a resolution presented in cycle t caused
  function bit expect_flush(string what, longint t, rkind_e kind, longint unsigned first,
                            int slot, bit committed);
    int f;
    int x;
    f = flush_from(t + 2);
    x = restore_at(t + 1);
    if (f < 0 || flush_cycle_log[f] != t + 2) begin
      log.fail($sformatf("%s: no flush in cycle %0d", what, t + 2));
      return 0;
    end
    if (flush_kind_log[f] != kind || flush_kseq_log[f] != first) begin
      log.fail($sformatf(
               "%s: flush %s from sequence %0d, expected %s from %0d",
               what,
               flush_kind_log[f].name(),
               flush_kseq_log[f],
               kind.name(),
               first
               ));
      return 0;
    end
    if (x < 0) begin
      log.fail($sformatf("%s: no restore at the probe in cycle %0d", what, t + 1));
      return 0;
    end
    if (committed && !bound_restores_seen[x].retire_map &&
        bound_restores_seen[x].slot != bound_committed_seen[x]) begin
      log.fail($sformatf(
               "%s: restore of slot %0d, the committed slot is %0d",
               what,
               bound_restores_seen[x].slot,
               bound_committed_seen[x]
               ));
      return 0;
    end
    if (!committed && slot >= 0 &&
        (bound_restores_seen[x].retire_map || int'(bound_restores_seen[x].slot) != slot)) begin
      log.fail($sformatf(
               "%s: restore of slot %0d (retirement map %0d), expected slot %0d",
               what,
               bound_restores_seen[x].slot,
               bound_restores_seen[x].retire_map,
               slot
               ));
      return 0;
    end
    return 1;
  endfunction

  // Check that a marked micro-op committed a given number of times
  function void need_commits(int mark, int times, string what);
    int n;
    n = commits_of(mark);
    if (n != times)
      log.fail($sformatf("%s (mark %0d) committed %0d times, expected %0d", what, mark, n, times));
  endfunction

  function void bound_report(string test, string cases[$]);
    string line;
    line = "";
    foreach (cases[i]) begin
      if (i > 0) line = {line, ", "};
      line = {line, $sformatf("%s %0d", cases[i], bound_count_of(cases[i]))};
    end
    $display("RESULT %s: %s", test, line);
    $display("RESULT %s: %0d restores from a bound checkpoint, %0d of them from the ROB head", test,
             bound_restores, bound_to_committed);
    foreach (cases[i]) need(bound_count_of(cases[i]), cases[i]);
  endfunction

  // Three branches that take the slots of a group
  function void push_takers(int first_mark);
    for (int n = 0; n < 3; n++) stream.script.push_back(branch_item(xr(2), first_mark + n));
  endfunction

  // Let the decode queue and the pipeline empty before a round
  function void push_quiet(int mark);
    spk_tb_item it;
    it = item(UC_ALU, xr(2), none(), xr(30), mark);
    it.end_group = 1;
    it.gap_after = 16;
    stream.script.push_back(it);
  endfunction

  //--------------------------------------------------------------------------
  // bound_group4
  //--------------------------------------------------------------------------

  // A group of four branches. The fourth binds to the third one's slot, and its mispredict
  // restores that slot and flushes from the micro-op after the third branch. In odd rounds a
  // writer of x20 sits between them and must run again
  task test_bound_group4();
    int rounds;
    rounds = 8;
    log.note("bound_group4: the fourth branch of a group mispredicts");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_uop branch;
      spk_tb_uop third;
      spk_tb_uop writer;
      int base;
      bit between;
      base = 20000 + 100 * r;
      between = r % 2 == 1;

      // Held divide, then the group and the correct path
      push_quiet(base + 90);
      it = item(UC_DIV, xr(2), xr(3), xr(8), base + 1);
      it.end_group = 1;
      it.gap_after = 4;
      stream.script.push_back(it);
      exec.hold_mark[base+1] = 1;
      push_takers(base + 10);
      if (between) stream.script.push_back(item(UC_ALU, xr(2), none(), xr(20), base + 20));
      it = item(UC_BRANCH, xr(8), xr(2), none(), base + 30);
      it.force_mp = 1;
      it.wrong_path.push_back(mem(UC_STORE, xr(10), xr(7), none(), 64'h9000, base + 40));
      it.wrong_path.push_back(item(UC_ALU, xr(2), none(), xr(20), base + 41));
      stream.script.push_back(it);
      stream.script.push_back(item(UC_ALU, xr(20), xr(2), xr(21), base + 50));
      it = item(UC_BRANCH, xr(21), xr(2), none(), base + 60);
      it.end_group = 1;
      it.gap_after = 10;
      stream.script.push_back(it);

      // The fourth branch must enter RN2 bound to the third one's slot
      bound_wait_rn2(base + 30, 600, branch);
      third = live_mark(base + 12);
      writer = live_mark(base + 20);
      if (branch == null || third == null) begin
        log.fail($sformatf("round %0d: the group never reached RN2", r));
        exec.hold_mark.delete(base + 1);
        continue;
      end
      if (!branch.bound || !third.region_end || ckpt_takers[branch.ftag] != 3) begin
        log.fail($sformatf(
                 "round %0d: %s entered RN2 %s in a group of %0d takers",
                 r,
                 branch.name(),
                 branch.bound ? string'("bound") : string'("with a checkpoint"),
                 ckpt_takers[branch.ftag]
                 ));
      end else if (ckpt_bound[branch.ftag] != ckpt_slot[third.ftag]) begin
        log.fail($sformatf("round %0d: %s bound to slot %0d, the third branch took slot %0d", r,
                           branch.name(), ckpt_bound[branch.ftag], ckpt_slot[third.ftag]));
      end

      // Release the divide and follow the mispredict
      exec.hold_mark.delete(base + 1);
      bound_wait_resolved(base + 30, 600, branch);
      if (branch == null) begin
        log.fail($sformatf("round %0d: the fourth branch never resolved", r));
        continue;
      end
      bound_run(3);
      if (expect_flush($sformatf("round %0d", r), branch.resolve_cycle, RK_BOUND,
                       between && writer != null ? writer.kseq : branch.kseq,
                       ckpt_slot.exists(third.ftag) ? ckpt_slot[third.ftag] : -1, 0))
        bound_count(between ? string'("restart at a writer before the branch") :
                              string'("restart at the branch"));
      bound_settle(base + 60, 2000);
      need_commits(base + 30, 1, $sformatf("round %0d fourth branch", r));
      need_commits(base + 40, 0, $sformatf("round %0d wrong-path store", r));
      if (between) need_commits(base + 20, 1, $sformatf("round %0d writer", r));
    end
    drain(3000);
    bound_report("bound_group4",
                 '{"restart at the branch", "restart at a writer before the branch"});
  endtask

  task bound_run(int n);
    for (int i = 0; i < n && !aborted; i++) bound_tick();
  endtask

  //--------------------------------------------------------------------------
  // bound_live, bound_committed
  //--------------------------------------------------------------------------

  // An FP divide holds retire while 32 branches take every slot. The branch after them binds
  // to the last one. It mispredicts while that checkpoint is live, or, with committed set,
  // once everything up to it has retired and it is the committed checkpoint
  task test_bound_slots(bit committed);
    int rounds;
    string test;
    rounds = 6;
    test = committed ? string'("bound_committed") : string'("bound_live");
    log.note($sformatf("%s: a branch bound for want of a slot mispredicts", test));
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_uop branch;
      spk_tb_uop last;
      spk_tb_uop writer;
      int base;
      int slot;
      base = (committed ? 22000 : 21000) + 100 * r;

      // Held FP divide at the head
      push_quiet(base + 90);
      it = item(UC_FDIV, fr(9), fr(9), fr(9), base + 1);
      it.end_group = 1;
      stream.script.push_back(it);
      exec.hold_mark[base+1] = 1;

      // Take every slot, three branches a group
      for (int n = 0; n < 32; n++) begin
        it = branch_item(xr(2), n == 31 ? base + 10 : 0);
        it.end_group = n == 31;
        stream.script.push_back(it);
        if (n == 31) break;
        it = item(UC_ALU, xr(2), none(), xr(10 + n % 8), 0);
        it.end_group = n % 3 == 2;
        stream.script.push_back(it);
      end

      // Writer, store, the divide that the bound branch reads, then the correct path
      stream.script.push_back(item(UC_ALU, xr(2), none(), xr(20), base + 20));
      stream.script.push_back(mem(UC_STORE, xr(10), xr(7), none(), 64'ha000, base + 21));
      stream.script.push_back(item(UC_DIV, xr(2), xr(3), xr(8), base + 2));
      exec.hold_mark[base+2] = 1;
      it = item(UC_BRANCH, xr(8), xr(2), none(), base + 30);
      it.force_mp = 1;
      it.wrong_path.push_back(mem(UC_STORE, xr(10), xr(20), none(), 64'ha040, base + 40));
      it.wrong_path.push_back(item(UC_ALU, xr(2), none(), xr(20), base + 41));
      it.end_group = 1;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_ALU, xr(20), xr(2), xr(21), base + 50));
      it = item(UC_BRANCH, xr(21), xr(2), none(), base + 60);
      it.end_group = 1;
      it.gap_after = 10;
      stream.script.push_back(it);

      bound_wait_rn2(base + 30, 1500, branch);
      last = live_mark(base + 10);
      writer = live_mark(base + 20);
      if (branch == null || last == null || writer == null) begin
        log.fail($sformatf("%s round %0d: the bound branch never reached RN2", test, r));
        exec.hold_mark.delete(base + 1);
        exec.hold_mark.delete(base + 2);
        drain(3000);
        continue;
      end
      slot = ckpt_slot.exists(last.ftag) ? ckpt_slot[last.ftag] : -1;
      if (!branch.bound || !last.region_end)
        log.fail($sformatf(
                 "%s round %0d: %s entered RN2 %s, the 32nd branch %s",
                 test,
                 r,
                 branch.name(),
                 branch.bound ? string'("bound") : string'("with a checkpoint"),
                 last.region_end ? string'("took a slot") : string'("took none")
                 ));
      else if (ckpt_bound[branch.ftag] != slot)
        log.fail($sformatf("%s round %0d: %s bound to slot %0d, the 32nd branch took %0d", test, r,
                           branch.name(), ckpt_bound[branch.ftag], slot));

      // Retire up to the bound checkpoint first when it must be the committed one
      if (committed) begin
        exec.hold_mark.delete(base + 1);
        for (int waited = 0; waited < 1500 && !aborted && !has_retired(last); waited++)
          bound_tick();
        if (!has_retired(last))
          log.fail($sformatf("%s round %0d: the 32nd branch did not retire", test, r));
        bound_run(4);
        if (has_retired(writer))
          log.fail($sformatf("%s round %0d: the writer retired before its branch completed", test, r));
      end

      exec.hold_mark.delete(base + 2);
      bound_wait_resolved(base + 30, 800, branch);
      if (branch == null) log.fail($sformatf("%s round %0d: the branch never resolved", test, r));
      else begin
        bound_run(3);
        if (expect_flush($sformatf("%s round %0d", test, r), branch.resolve_cycle, RK_BOUND,
                         writer.kseq, slot, committed))
          bound_count(committed ? string'("restore of the committed checkpoint") :
                                  string'("restore of a live checkpoint"));
      end
      exec.hold_mark.delete(base + 1);
      bound_settle(base + 60, 3000);
      need_commits(base + 20, 1, $sformatf("%s round %0d writer", test, r));
      need_commits(base + 21, 1, $sformatf("%s round %0d store", test, r));
      need_commits(base + 30, 1, $sformatf("%s round %0d branch", test, r));
      need_commits(base + 40, 0, $sformatf("%s round %0d wrong-path store", test, r));
    end
    drain(3000);
    bound_report(test, '{committed ? string'("restore of the committed checkpoint") :
                                     string'("restore of a live checkpoint")});
  endtask

  //--------------------------------------------------------------------------
  // bound_precise
  //--------------------------------------------------------------------------

  // A device read enters precise mode through the committed checkpoint. The read and a writer
  // retire, then the fourth branch of a group mispredicts and restores the third
  // one's slot while precise mode is still on, because the first branch waits on a held divide.
  // Every restore in precise mode after the entry frees every slot, so a bound branch there is
  // always bound to a live checkpoint taken after the entry
  task test_bound_precise();
    int rounds;
    rounds = 6;
    log.note("bound_precise: a bound branch mispredicts in precise mode after retires");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_uop branch;
      spk_tb_uop third;
      spk_tb_uop writer;
      spk_tb_uop read;
      int base;
      int slot;
      base = 23000 + 100 * r;

      // Commit a checkpoint, then the device read, a writer and the branches
      it = item(UC_BRANCH, xr(2), xr(2), none(), 0);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);
      it = mem(UC_LOAD, xr(11), none(), xr(13), 64'hb000 + 64'(r) * 64, base + 1);
      it.device = 1;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_ALU, xr(2), none(), xr(5), base + 2));
      stream.script.push_back(item(UC_DIV, xr(2), xr(3), xr(8), base + 3));
      exec.hold_mark[base+3] = 1;
      it = item(UC_LOAD, xr(11), none(), xr(14), base + 4);
      it.end_group = 1;
      stream.script.push_back(it);
      exec.hold_mark[base+4] = 1;
      exec.miss_mark[base+4] = 1;
      stream.script.push_back(branch_item(xr(8), base + 10));
      stream.script.push_back(branch_item(xr(2), base + 11));
      stream.script.push_back(branch_item(xr(2), base + 12));
      it = item(UC_BRANCH, xr(14), xr(5), none(), base + 30);
      it.force_mp = 1;
      it.wrong_path.push_back(mem(UC_STORE, xr(10), xr(5), none(), 64'hb800, base + 40));
      it.wrong_path.push_back(item(UC_ALU, xr(2), none(), xr(5), base + 41));
      it.end_group = 1;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_ALU, xr(5), xr(13), xr(21), base + 50));
      it = item(UC_BRANCH, xr(21), xr(2), none(), base + 60);
      it.end_group = 1;
      it.gap_after = 10;
      stream.script.push_back(it);

      // Wait until the writer retired in precise mode and the branch sits bound in the window
      writer = null;
      branch = null;
      for (int waited = 0; waited < 2000 && !aborted; waited++) begin
        bound_tick();
        writer = live_mark(base + 2);
        branch = live_mark(base + 30);
        if (has_retired(writer) && branch != null && branch.rn2_cycle >= 0) break;
      end
      read = live_mark(base + 1);
      third = live_mark(base + 12);
      if (!has_retired(writer) || branch == null || branch.rn2_cycle < 0 || third == null) begin
        log.fail($sformatf("bound_precise round %0d: the writer did not retire ahead of the branch", r));
        exec.hold_mark.delete(base + 3);
        exec.hold_mark.delete(base + 4);
        drain(3000);
        continue;
      end
      if (!vif.spk_lsu_precise_rt)
        log.fail($sformatf("bound_precise round %0d: precise mode is off after the writer retired", r));
      if (!branch.bound)
        log.fail($sformatf("bound_precise round %0d: %s took a checkpoint", r, branch.name()));
      slot = ckpt_slot.exists(third.ftag) ? ckpt_slot[third.ftag] : -1;

      // Release the load that the bound branch reads, and the divide of the first branch after
      exec.hold_mark.delete(base + 4);
      bound_wait_resolved(base + 30, 800, branch);
      if (branch == null) log.fail($sformatf("bound_precise round %0d: no resolution", r));
      else begin
        bit precise_at_restore;
        bound_run(1);
        precise_at_restore = vif.spk_lsu_precise_rt;
        bound_run(2);
        if (expect_flush($sformatf("bound_precise round %0d", r), branch.resolve_cycle, RK_BOUND,
                         branch.kseq, slot, 0) && precise_at_restore)
          bound_count("bound restore in precise mode after a retire");
      end
      exec.hold_mark.delete(base + 3);
      bound_settle(base + 60, 3000);
      need_commits(base + 1, 1, $sformatf("bound_precise round %0d device read", r));
      need_commits(base + 2, 1, $sformatf("bound_precise round %0d writer", r));
      need_commits(base + 30, 1, $sformatf("bound_precise round %0d branch", r));
      need_commits(base + 40, 0, $sformatf("bound_precise round %0d wrong-path store", r));
      if (exec.device_access.exists(base + 1) && exec.device_access[base+1] != 1)
        log.fail($sformatf("bound_precise round %0d: the device read was performed %0d times", r,
                           exec.device_access[base+1]));
    end
    drain(3000);
    bound_report("bound_precise", '{"bound restore in precise mode after a retire"});
  endtask

  //--------------------------------------------------------------------------
  // bound_tie
  //--------------------------------------------------------------------------

  // Two requests with one restore point in one cycle, where the oldest micro-op must win.
  // Modes 0 and 1: the third taker of a group and the branch bound to it on its wrong path
  // both mispredict, the older one's resolution on input 0 and then on input 1. Modes 2 and 3:
  // a branch bound to a checkpoint mispredicts as a store finds a violation on a load bound to
  // the same checkpoint, the branch older than the load and then younger
  task test_bound_tie();
    int rounds;
    rounds = 16;
    log.note("bound_tie: requests with the same restore point in one cycle");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    exec.tie_mark = 24100;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_item older;
      spk_tb_uop branch;
      spk_tb_uop young;
      spk_tb_uop third;
      spk_tb_uop load;
      longint unsigned addr;
      int mode;
      int base;
      int slot;
      longint t;
      mode = r % 4;
      base = 24000 + r;
      addr = 64'hc000 + 64'(r) * 64;

      push_quiet(24900 + r);
      if (mode >= 2) begin
        stream.script.push_back(mem(UC_STORE, xr(10), xr(7), none(), addr, base));
        exec.hold_mark[base] = 1;
      end
      it = item(UC_DIV, xr(2), xr(3), xr(8), 24800 + r);
      it.end_group = 1;
      it.gap_after = 4;
      stream.script.push_back(it);
      exec.hold_mark[24800+r] = 1;
      stream.script.push_back(branch_item(xr(2), 24500 + r));
      stream.script.push_back(branch_item(xr(2), 24600 + r));
      case (mode)
        0, 1: begin
          // Third taker, with the fourth branch on its wrong path
          older = item(UC_BRANCH, xr(8), xr(2), none(), 24700 + r);
          older.force_mp = 1;
          it = item(UC_BRANCH, xr(8), xr(3), none(), 24300 + r);
          it.force_mp = 1;
          older.wrong_path.push_back(it);
          older.wrong_path.push_back(item(UC_ALU, xr(2), none(), xr(9), 0));
          stream.script.push_back(older);
          exec.resolve_order = mode == 0 ? 1 : 2;
        end
        2: begin
          stream.script.push_back(branch_item(xr(2), 24700 + r));
          it = item(UC_BRANCH, xr(8), xr(2), none(), base + 100);
          it.force_mp = 1;
          it.wrong_path.push_back(mem(UC_LOAD, xr(11), none(), xr(9), addr, base + 200));
          it.wrong_path.push_back(item(UC_ALU, xr(9), xr(2), xr(12), 0));
          stream.script.push_back(it);
        end
        default: begin
          stream.script.push_back(branch_item(xr(2), 24700 + r));
          stream.script.push_back(mem(UC_LOAD, xr(11), none(), xr(9), addr, base + 200));
          it = item(UC_BRANCH, xr(8), xr(2), none(), base + 100);
          it.force_mp = 1;
          stream.script.push_back(it);
        end
      endcase
      stream.script.push_back(item(UC_ALU, xr(2), none(), xr(20), 0));
      it = item(UC_BRANCH, xr(2), xr(2), none(), 24400 + r);
      it.end_group = 1;
      it.gap_after = 10;
      stream.script.push_back(it);

      // Let the load run, then release the divide that both requests wait on
      third = null;
      for (int waited = 0; waited < 600 && !aborted; waited++) begin
        bound_tick();
        third = live_mark(24700 + r);
        load = live_mark(base + 200);
        young = live_mark(mode < 2 ? 24300 + r : base + 100);
        if (third != null && young != null && young.rn2_cycle >= 0 &&
            (mode < 2 || load != null && load.ran))
          break;
      end
      if (third == null || young == null || young.rn2_cycle < 0) begin
        log.fail($sformatf("bound_tie round %0d: the group never reached RN2", r));
        exec.hold_mark.delete(24800 + r);
        exec.hold_mark.delete(base);
        exec.resolve_order = 0;
        drain(3000);
        continue;
      end
      slot = ckpt_slot.exists(third.ftag) ? ckpt_slot[third.ftag] : -1;
      if (!young.bound || ckpt_bound[young.ftag] != slot)
        log.fail($sformatf("bound_tie round %0d: %s is not bound to slot %0d of %s", r, young.name(),
                           slot, third.name()));
      exec.hold_mark.delete(24800 + r);
      bound_wait_resolved(mode < 2 ? 24700 + r : base + 100, 600, branch);

      // Fetch the branch right after the replay that beats it, or each new instance of the
      // branch would meet the replay of a new instance of the load again
      if (mode == 3 && branch != null) stream.correct(branch.pos);
      bound_run(3);
      exec.resolve_order = 0;
      if (branch == null) begin
        log.fail($sformatf("bound_tie round %0d: the branch never resolved", r));
      end else begin
        t = branch.resolve_cycle;
        case (mode)
          0, 1: begin
            if (!young.resolved || young.resolve_cycle != t)
              log.note($sformatf("bound_tie round %0d: the two branches resolved apart", r));
            else if (expect_flush($sformatf("bound_tie round %0d", r), t, RK_MISPREDICT,
                                  third.kseq + 1, slot, 0))
              bound_count(mode == 0 ? string'("own branch on input 0 against a bound one") :
                                      string'("own branch on input 1 against a bound one"));
          end
          2: begin
            if (exec.tie_cycles.size() == 0 || exec.tie_cycles[$] != t)
              log.note($sformatf("bound_tie round %0d: the load had not run", r));
            else if (expect_flush($sformatf("bound_tie round %0d", r), t, RK_BOUND, branch.kseq,
                                  slot, 0))
              bound_count("bound branch older than the replayed load");
          end
          default: begin
            if (exec.tie_cycles.size() == 0 || exec.tie_cycles[$] != t)
              log.note($sformatf("bound_tie round %0d: the load had not run", r));
            else if (expect_flush($sformatf("bound_tie round %0d", r), t, RK_REPLAY, load.kseq,
                                  slot, 0))
              bound_count("replayed load older than the bound branch");
          end
        endcase
      end
      exec.hold_mark.delete(base);
      bound_settle(24400 + r, 3000);
      if (mode < 2) need_commits(24700 + r, 1, $sformatf("bound_tie round %0d third branch", r));
      if (mode < 2) need_commits(24300 + r, 0, $sformatf("bound_tie round %0d wrong-path branch", r));
      if (mode == 2) need_commits(base + 200, 0, $sformatf("bound_tie round %0d wrong-path load", r));
      if (mode >= 2) need_commits(base, 1, $sformatf("bound_tie round %0d store", r));
    end
    exec.tie_mark = -1;
    drain(3000);
    bound_report("bound_tie", '{
                 "own branch on input 0 against a bound one",
                 "own branch on input 1 against a bound one",
                 "bound branch older than the replayed load",
                 "replayed load older than the bound branch"
                 });
  endtask

  //--------------------------------------------------------------------------
  // bound_late
  //--------------------------------------------------------------------------

  // The fourth branch of a group (a JALR in odd rounds) waits on a held divide while the rest of
  // its region, its own wrong path up to the next checkpoint, completes. Its resolution comes in
  // its completion cycle, and the restore must come before the region can retire
  task test_bound_late();
    int rounds;
    rounds = 12;
    log.note("bound_late: resolution in the completion cycle of a bound branch whose region is otherwise complete");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_uop branch;
      spk_tb_uop wrong[3];
      bit jalr;
      bit complete;
      int base;
      base = 25000 + 100 * r;
      jalr = r % 2 == 1;

      push_quiet(base + 90);
      it = item(UC_DIV, xr(2), xr(3), xr(8), base + 1);
      it.end_group = 1;
      it.gap_after = 4;
      stream.script.push_back(it);
      exec.hold_mark[base+1] = 1;
      push_takers(base + 10);
      it = jalr ? item(UC_JALR, xr(8), none(), xr(12), base + 30) :
          item(UC_BRANCH, xr(8), xr(2), none(), base + 30);
      it.force_mp = 1;
      it.wrong_path.push_back(mem(UC_STORE, xr(10), xr(7), none(), 64'hd000, base + 40));
      it.wrong_path.push_back(item(UC_ALU, xr(2), none(), xr(9), base + 41));
      it.wrong_path.push_back(item(UC_BRANCH, xr(2), xr(9), none(), base + 42));
      it.end_group = 1;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_ALU, jalr ? xr(12) : xr(2), xr(2), xr(21), base + 50));
      it = item(UC_BRANCH, xr(21), xr(2), none(), base + 60);
      it.end_group = 1;
      it.gap_after = 10;
      stream.script.push_back(it);

      // Wait until the wrong path up to its checkpoint has completed
      complete = 0;
      for (int waited = 0; waited < 800 && !aborted && !complete; waited++) begin
        bound_tick();
        branch = live_mark(base + 30);
        complete = branch != null && branch.rn2_cycle >= 0;
        for (int n = 0; n < 3; n++) begin
          wrong[n] = live_mark(base + 40 + n);
          if (wrong[n] == null || !wrong[n].completed) complete = 0;
        end
      end
      if (!complete) begin
        log.fail($sformatf("bound_late round %0d: the wrong path did not complete", r));
        exec.hold_mark.delete(base + 1);
        drain(3000);
        continue;
      end
      if (!branch.bound)
        log.fail($sformatf("bound_late round %0d: %s took a checkpoint", r, branch.name()));
      if (!wrong[2].region_end)
        log.fail($sformatf("bound_late round %0d: the wrong-path branch took no checkpoint", r));

      exec.hold_mark.delete(base + 1);
      bound_wait_resolved(base + 30, 600, branch);
      if (branch == null) begin
        log.fail($sformatf("bound_late round %0d: no resolution", r));
      end else begin
        bound_run(3);
        if (branch.result_cycle != branch.resolve_cycle)
          log.fail($sformatf("bound_late round %0d: resolution at %0d, completion at %0d", r,
                             branch.resolve_cycle, branch.result_cycle));
        if (expect_flush($sformatf("bound_late round %0d", r), branch.resolve_cycle, RK_BOUND,
                         branch.kseq, -1, 0))
          bound_count(jalr ? string'("JALR resolved at its completion") :
                             string'("branch resolved at its completion"));
      end
      bound_settle(base + 60, 3000);
      need_commits(base + 30, 1, $sformatf("bound_late round %0d branch", r));
      for (int n = 0; n < 3; n++)
        need_commits(base + 40 + n, 0, $sformatf("bound_late round %0d wrong-path micro-op", r));
    end
    drain(3000);
    bound_report("bound_late",
                 '{"branch resolved at its completion", "JALR resolved at its completion"});
  endtask

  //--------------------------------------------------------------------------
  // bound_trap
  //--------------------------------------------------------------------------

  // A faulting load enters precise mode. Its writer of x5 runs again and retires alone, and the
  // load traps at the head, so the committed checkpoint is rewritten from the retirement map. In
  // the handler's first region a replay bound to the committed checkpoint, an exception or an
  // interrupt restores it, and the handler must still read x5 from the writer
  task test_bound_trap();
    int rounds;
    rounds = 12;
    log.note("bound_trap: a restore of the committed checkpoint in the first region after a precise-mode trap");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_uop writer;
      spk_tb_uop reader;
      int mode;
      int base;
      int flushes;
      longint trap_cycle;
      longint unsigned addr;
      bit released;
      mode = r % 3;
      base = 26000 + 100 * r;
      addr = 64'he000 + 64'(r) * 64;

      // Commit a checkpoint that maps x5, then the writer and the faulting load
      stream.script.push_back(item(UC_ALU, xr(2), none(), xr(5), 0));
      it = item(UC_BRANCH, xr(2), xr(5), none(), 0);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_ALU, xr(10), xr(2), xr(5), base + 1));
      it = item(UC_LOAD, xr(11), none(), xr(9), base + 2);
      it.exec_fault = 1;
      it.cause = CAUSE_W'(5);
      it.end_group = 1;
      stream.script.push_back(it);

      // Handler: read x5, then the event of the round in the same region
      stream.script.push_back(item(UC_ALU, xr(5), xr(2), xr(12), base + 10));
      case (mode)
        0: begin
          stream.script.push_back(mem(UC_STORE, xr(10), xr(7), none(), addr, base + 20));
          exec.hold_mark[base+20] = 1;
          stream.script.push_back(mem(UC_LOAD, xr(11), none(), xr(13), addr, base + 21));
          stream.script.push_back(item(UC_ALU, xr(13), xr(5), xr(14), base + 22));
        end
        1: begin
          it = item(UC_ALU, xr(5), xr(2), xr(14), base + 20);
          it.uop.exc_valid = 1'b1;
          it.uop.exc_cause = CAUSE_W'(2);
          stream.script.push_back(it);
        end
        default: begin
          stream.script.push_back(item(UC_DIV, xr(5), xr(3), xr(14), base + 20));
          exec.hold_mark[base+20] = 1;
        end
      endcase
      stream.script.push_back(item(UC_ALU, xr(5), xr(14), xr(15), base + 30));
      it = item(UC_BRANCH, xr(15), xr(2), none(), base + 40);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);

      // Wait for the trap and check that the rerun writer retired alone before it
      flushes = flush_cycle_log.size();
      trap_cycle = -1;
      for (int waited = 0; waited < 2000 && !aborted && trap_cycle < 0; waited++) begin
        bound_tick();
        for (; flushes < flush_cycle_log.size(); flushes++)
        if (flush_kind_log[flushes] == RK_TRAP) trap_cycle = flush_cycle_log[flushes];
      end
      writer = live_mark(base + 1);
      if (trap_cycle < 0) begin
        log.fail($sformatf("bound_trap round %0d: no trap in precise mode", r));
        exec.hold_mark.delete(base + 20);
        drain(3000);
        continue;
      end
      if (!has_retired(writer) || writer.region_end)
        log.note($sformatf("bound_trap round %0d: the writer had not retired alone before the trap", r));

      // Raise the event in the handler's first region
      released = 0;
      for (int waited = 0; waited < 1500 && !aborted && flushes == flush_cycle_log.size(); waited++)
      begin
        spk_tb_uop load;
        bound_tick();
        reader = live_mark(base + 10);
        if (mode == 0 && !released) begin
          load = live_mark(base + 21);
          if (load != null && load.ran) begin
            exec.hold_mark.delete(base + 20);
            released = 1;
          end
        end
        if (mode == 2 && !released && reader != null && reader.issued) begin
          exec.irq_next = cycle;
          released = 1;
        end
      end
      exec.hold_mark.delete(base + 20);
      if (flushes == flush_cycle_log.size()) begin
        log.fail($sformatf("bound_trap round %0d: no restore in the handler's first region", r));
      end else begin
        rkind_e want;
        int x;
        want = mode == 0 ? RK_REPLAY : (mode == 1 ? RK_EXCEPTION : RK_INTERRUPT);
        x = restore_at(flush_cycle_log[flushes] - 1);
        if (flush_kind_log[flushes] != want)
          log.fail($sformatf("bound_trap round %0d: flush %s in the handler's first region, expected %s",
                             r, flush_kind_log[flushes].name(), want.name()));
        else if (x < 0 || bound_restores_seen[x].retire_map ||
                 bound_restores_seen[x].slot != bound_committed_seen[x])
          log.fail($sformatf("bound_trap round %0d: %s did not restore the committed slot", r,
                             want.name()));
        else if (has_retired(writer) && !writer.region_end)
          bound_count(mode == 0 ? string'("replay to the committed checkpoint after the trap") :
                      mode == 1 ? string'("exception after the trap") : string'("interrupt after the trap"));
      end
      bound_settle(base + 40, 3000);
      need_commits(base + 1, 1, $sformatf("bound_trap round %0d writer", r));
      need_commits(base + 2, 0, $sformatf("bound_trap round %0d faulting load", r));
      need_commits(base + 10, 1, $sformatf("bound_trap round %0d reader", r));
      if (mode == 0) need_commits(base + 20, 1, $sformatf("bound_trap round %0d store", r));

      // The readers must take x5 from the writer, whatever restored the committed checkpoint
      foreach (marked[i])
      if ((marked[i].mark == base + 10 || marked[i].mark == base + 30) && marked[i].retired &&
          marked[i].prod[0] != writer)
        log.fail($sformatf("bound_trap round %0d: %s does not read x5 from %s", r,
                           marked[i].name(), writer == null ? string'("the writer") : writer.name()));
    end
    drain(3000);
    bound_report("bound_trap", '{
                 "replay to the committed checkpoint after the trap",
                 "exception after the trap",
                 "interrupt after the trap"
                 });
  endtask

  //--------------------------------------------------------------------------
  // bound_stale_restart
  //--------------------------------------------------------------------------

  // Slot of the checkpoint that a marked taker holds, or -1
  function int slot_of(spk_tb_uop u);
    if (u == null || !ckpt_slot.exists(u.ftag)) return -1;
    return ckpt_slot[u.ftag];
  endfunction

  // Check that a stale restart group was offered and taken in a flush cycle
  function bit stale_offered(longint at);
    foreach (stale_taken_cycles[i]) if (stale_taken_cycles[i] == at) return 1'b1;
    return 1'b0;
  endfunction

  // Check that no flush came in a cycle
  function bit no_flush_at(longint at);
    foreach (flush_cycle_log[i]) if (flush_cycle_log[i] == at) return 1'b0;
    return 1'b1;
  endfunction

  // Two requests in consecutive cycles, where decode offers the restart of the first flush in
  // the flush cycle of the second. Mode 0: Ba (bound to ck) resolves at t, then Bb (bound to the
  // older cj) at t+1 and wins. Mode 1: the same with cj younger than ck, so Ba's restore squashes
  // Bb. Mode 2: a replay restores at t and a bound branch older than its restart at t+1. The
  // replay is presented in the issue cycle of the ALU micro-op that the branch reads, so one
  // cycle ahead of the resolution.
  task test_bound_stale_restart();
    int rounds;
    rounds = 14;
    log.note("bound_stale_restart: a restart offered in the flush cycle of an older restore");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_item first;
      spk_tb_item second;
      spk_tb_uop older;
      spk_tb_uop younger;
      spk_tb_uop owner_j;
      spk_tb_uop owner_k;
      spk_tb_uop load;
      spk_tb_uop store;
      longint unsigned addr;
      longint t;
      int mode;
      int base;
      mode = r < 8 ? r % 2 : 2;
      base = 25000 + 100 * r;
      addr = 64'he000 + 64'(r) * 64;

      // Retire a dozen checkpoints first in mode 2, because the load ordering of an earlier replay
      // would otherwise hold the load behind the held store
      stream.enabled = 1;
      if (mode == 2)
        for (int n = 0; n < 12; n++) begin
          it = branch_item(xr(2), 0);
          it.end_group = n % 3 == 2;
          stream.script.push_back(it);
        end

      // Queue the round
      push_quiet(base + 90);
      if (mode == 2) begin
        stream.script.push_back(mem(UC_STORE, xr(10), xr(7), none(), addr + 32, base + 5));
        exec.hold_mark[base+5] = 1;
      end
      it = item(UC_DIV, xr(2), xr(3), xr(8), base + 1);
      it.end_group = 1;
      it.gap_after = 4;
      stream.script.push_back(it);
      exec.hold_mark[base+1] = 1;
      case (mode)
        0: begin
          // Bb follows cj's owner, and Ba follows ck's owner on Bb's wrong path
          stream.script.push_back(item(UC_ALU, xr(8), xr(2), xr(9), base + 2));
          push_takers(base + 10);
          first = item(UC_BRANCH, xr(9), xr(2), none(), base + 30);
          first.force_mp = 1;
          first.end_group = 1;
          for (int n = 0; n < 3; n++) first.wrong_path.push_back(branch_item(xr(2), base + 13 + n));
          second = item(UC_BRANCH, xr(8), xr(2), none(), base + 40);
          second.force_mp = 1;
          second.end_group = 1;
          first.wrong_path.push_back(second);
          stream.script.push_back(first);
        end
        1: begin
          // Ba follows ck's owner, and Bb follows cj's owner on Ba's wrong path
          push_takers(base + 13);
          first = item(UC_BRANCH, xr(8), xr(2), none(), base + 40);
          first.force_mp = 1;
          first.end_group = 1;
          first.wrong_path.push_back(item(UC_ALU, xr(8), xr(2), xr(9), base + 2));
          for (int n = 0; n < 3; n++) first.wrong_path.push_back(branch_item(xr(2), base + 10 + n));
          second = item(UC_BRANCH, xr(9), xr(2), none(), base + 30);
          second.force_mp = 1;
          second.end_group = 1;
          first.wrong_path.push_back(second);
          stream.script.push_back(first);
        end
        default: begin
          // The bound branch follows cj's owner, and the load follows ck's owner on its wrong path
          stream.script.push_back(item(UC_ALU, xr(8), xr(2), xr(9), base + 2));
          push_takers(base + 10);
          first = item(UC_BRANCH, xr(9), xr(2), none(), base + 30);
          first.force_mp = 1;
          first.end_group = 1;
          for (int n = 0; n < 3; n++) first.wrong_path.push_back(branch_item(xr(2), base + 13 + n));
          it = mem(UC_LOAD, xr(11), none(), xr(9), addr, base + 45);
          it.end_group = 1;
          first.wrong_path.push_back(it);
          stream.script.push_back(first);
        end
      endcase
      stream.script.push_back(item(UC_ALU, xr(2), none(), xr(21), base + 50));
      it = item(UC_BRANCH, xr(21), xr(2), none(), base + 60);
      it.end_group = 1;
      it.gap_after = 10;
      stream.script.push_back(it);

      // Wait for the youngest branch in RN2, and for the load to run
      younger = null;
      for (int waited = 0; waited < 800 && !aborted; waited++) begin
        bound_tick();
        younger = live_mark(mode == 2 ? base + 30 : mode == 0 ? base + 40 : base + 30);
        load = live_mark(base + 45);
        if (younger != null && younger.rn2_cycle >= 0 && (mode != 2 || load != null && load.ran))
          break;
      end
      older = live_mark(mode == 1 ? base + 40 : base + 30);
      owner_j = live_mark(base + 12);
      owner_k = live_mark(base + 15);
      if (younger == null || younger.rn2_cycle < 0 || mode == 2 && (load == null || !load.ran)) begin
        log.fail($sformatf("bound_stale_restart round %0d: the round never reached RN2", r));
        exec.hold_mark.delete(base + 1);
        exec.hold_mark.delete(base + 5);
        drain(3000);
        continue;
      end
      if (mode < 2 && (!older.bound || !younger.bound))
        log.fail($sformatf("bound_stale_restart round %0d: %s and %s are not both bound", r,
                           older.name(), younger.name()));
      if (mode == 2 && !older.bound)
        log.fail($sformatf("bound_stale_restart round %0d: %s is not bound", r, older.name()));

      // Release the divide, and in mode 2 replay the load while the store is still held
      exec.hold_mark.delete(base + 1);
      if (mode == 2) begin
        exec.viol_mark = base + 45;
        exec.viol_trigger = base + 2;
      end
      bound_run(40);
      exec.viol_trigger = 0;
      exec.viol_cycle = -1;
      exec.hold_mark.delete(base + 5);
      for (int waited = 0; waited < 200 && !aborted; waited++) begin
        if (first_resolved(mode == 2 ? base + 30 : base + 40) != null) break;
        bound_tick();
      end
      bound_run(6);

      // Judge the two requests
      case (mode)
        0: begin
          spk_tb_uop ba;
          spk_tb_uop bb;
          ba = null;
          bb = null;
          foreach (marked[i]) begin
            if (marked[i].mark == base + 40 && marked[i].resolved) ba = marked[i];
            if (marked[i].mark == base + 30 && marked[i].resolved && bb == null) bb = marked[i];
          end
          if (ba == null || bb == null || bb.resolve_cycle != ba.resolve_cycle + 1)
            log.note($sformatf("bound_stale_restart round %0d: the two branches resolved apart", r));
          else begin
            t = ba.resolve_cycle;
            if (expect_flush($sformatf("round %0d Ba", r), t, RK_BOUND, ba.kseq,
                             slot_of(owner_k), 0) &&
                expect_flush($sformatf("round %0d Bb", r), t + 1, RK_BOUND, bb.kseq,
                             slot_of(owner_j), 0))
              bound_count("stale restart of a younger bound branch");
          end
        end
        1: begin
          spk_tb_uop ba;
          spk_tb_uop bb;
          ba = null;
          bb = null;
          foreach (marked[i]) begin
            if (marked[i].mark == base + 40 && marked[i].resolved && ba == null) ba = marked[i];
            if (marked[i].mark == base + 30 && marked[i].resolved) bb = marked[i];
          end
          if (ba == null || bb == null || bb.resolve_cycle != ba.resolve_cycle + 1)
            log.note($sformatf("bound_stale_restart round %0d: the two branches resolved apart", r));
          else begin
            t = ba.resolve_cycle;
            if (expect_flush($sformatf("round %0d Ba", r), t, RK_BOUND, ba.kseq,
                             slot_of(owner_k), 0)) begin
              if (!no_flush_at(t + 3))
                log.fail($sformatf("round %0d: squashed Bb caused a flush in cycle %0d", r, t + 3));
              else bound_count("younger bound branch squashed in the restore cycle");
            end
          end
        end
        default: begin
          spk_tb_uop branch;
          branch = null;
          foreach (marked[i])
          if (marked[i].mark == base + 30 && marked[i].resolved && branch == null)
            branch = marked[i];
          if (branch == null) log.fail($sformatf("round %0d: the bound branch never resolved", r));
          else if (last_viol == null || last_viol.mark != base + 45 ||
                   last_viol_cycle != branch.resolve_cycle - 1) begin
            log.note($sformatf(
                     "bound_stale_restart round %0d: replay in cycle %0d, resolution in %0d",
                     r, last_viol == null ? -1 : last_viol_cycle, branch.resolve_cycle));
          end else begin
            t = last_viol_cycle;
            if (expect_flush($sformatf("round %0d replay", r), t, RK_REPLAY, load.kseq, -1, 0) &&
                expect_flush($sformatf("round %0d branch", r), t + 1, RK_BOUND, branch.kseq,
                             slot_of(owner_j), 0))
              bound_count("stale replay restart after a bound mispredict");
          end
        end
      endcase

      // Check that the correct path committed once and the wrong paths never
      bound_settle(base + 60, 3000);
      case (mode)
        0: begin
          need_commits(base + 2, 1, $sformatf("round %0d writer of x9", r));
          for (int n = 0; n < 3; n++) need_commits(base + 10 + n, 1, $sformatf("round %0d taker", r));
          need_commits(base + 30, 1, $sformatf("round %0d Bb", r));
          for (int n = 0; n < 3; n++)
            need_commits(base + 13 + n, 0, $sformatf("round %0d wrong-path taker", r));
          need_commits(base + 40, 0, $sformatf("round %0d Ba", r));
        end
        1: begin
          for (int n = 0; n < 3; n++) need_commits(base + 13 + n, 1, $sformatf("round %0d taker", r));
          need_commits(base + 40, 1, $sformatf("round %0d Ba", r));
          need_commits(base + 2, 0, $sformatf("round %0d wrong-path writer of x9", r));
          for (int n = 0; n < 3; n++)
            need_commits(base + 10 + n, 0, $sformatf("round %0d wrong-path taker", r));
          need_commits(base + 30, 0, $sformatf("round %0d Bb", r));
        end
        default: begin
          need_commits(base + 5, 1, $sformatf("round %0d store", r));
          need_commits(base + 2, 1, $sformatf("round %0d writer of x9", r));
          for (int n = 0; n < 3; n++) need_commits(base + 10 + n, 1, $sformatf("round %0d taker", r));
          need_commits(base + 30, 1, $sformatf("round %0d bound branch", r));
          for (int n = 0; n < 3; n++)
            need_commits(base + 13 + n, 0, $sformatf("round %0d wrong-path taker", r));
          need_commits(base + 45, 0, $sformatf("round %0d wrong-path load", r));
        end
      endcase
      need_commits(base + 50, 1, $sformatf("round %0d writer of x21", r));
      need_commits(base + 60, 1, $sformatf("round %0d last branch", r));
      marked.delete();
    end
    drain(3000);
    $display("RESULT bound_stale_restart: %0d stale groups offered in a flush cycle",
             stale_taken_cycles.size());
    bound_report("bound_stale_restart", '{
                 "stale restart of a younger bound branch",
                 "younger bound branch squashed in the restore cycle",
                 "stale replay restart after a bound mispredict"
                 });
  endtask
