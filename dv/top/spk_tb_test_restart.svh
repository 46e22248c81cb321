// Decode restarts from resolutions, and violations during device reads

  function void configure_restart(string test);
    case (test)
      "restart_next_cycle", "restart_own_bound": begin
        k.allow_mp = 1;
        k.load_miss_pm = 0;
      end
      "restart_replay": begin
        k.allow_mp = 1;
        k.addr_model = 1;
        k.allow_replay = 1;
        k.load_miss_pm = 0;
      end
      "restart_head_replay": begin
        k.addr_model = 1;
        k.allow_replay = 1;
        k.allow_exc = 1;
        k.device_cycles = 4;
        k.load_miss_pm = 0;
      end
      "nonrep_late_viol": begin
        k.addr_model = 1;
        k.allow_replay = 1;
        k.allow_exc = 1;
        k.device_cycles = 20;
        k.load_miss_pm = 0;
      end
      default: ;
    endcase
  endfunction

  // Divide that every branch of a round reads through x8, held until the test releases it
  function void push_hold_divide(int mark);
    spk_tb_item it;
    it = item(UC_DIV, xr(2), xr(3), xr(8), mark);
    it.end_group = 1;
    it.gap_after = 4;
    stream.script.push_back(it);
    exec.hold_mark[mark] = 1;
  endfunction

  function spk_tb_item mispredict_item(areg_t s0, int mark, bit end_group);
    spk_tb_item it;
    it = item(UC_BRANCH, s0, xr(2), none(), mark);
    it.force_mp = 1;
    it.end_group = end_group;
    return it;
  endfunction

  // Correct path that ends a round
  function void push_round_end(int base);
    spk_tb_item it;
    stream.script.push_back(item(UC_ALU, xr(2), none(), xr(21), base + 50));
    it = item(UC_BRANCH, xr(2), xr(2), none(), base + 60);
    it.end_group = 1;
    it.gap_after = 10;
    stream.script.push_back(it);
  endfunction

  // First resolved instance of a marked branch
  function spk_tb_uop first_resolved(int mark);
    foreach (marked[i]) if (marked[i].mark == mark && marked[i].resolved) return marked[i];
    return null;
  endfunction

  // Check that a marked branch entered RN2 bound to the slot of a marked taker
  function bit check_bound_to(string what, spk_tb_uop branch, spk_tb_uop taker);
    if (branch == null || taker == null || !branch.bound || slot_of(taker) < 0 ||
        ckpt_bound[branch.ftag] != slot_of(taker)) begin
      log.fail($sformatf("%s: %s is not bound to the slot of %s", what,
                         branch == null ? string'("the branch") : branch.name(),
                         taker == null ? string'("its taker") : taker.name()));
      return 0;
    end
    return 1;
  endfunction

  task restart_abandon(string what, int hold);
    log.fail($sformatf("%s: the round never reached RN2", what));
    exec.hold_mark.delete(hold);
    exec.resolve_order = 0;
    drain(3000);
  endtask

  //--------------------------------------------------------------------------
  // restart_next_cycle
  //--------------------------------------------------------------------------

  // A younger bound branch Bb resolves in t and an older bound branch Ba in t+1. Bb reads x8 and
  // Ba reads an ALU result of x8, so Ba issues one cycle later. Mode 0: both bound to the third
  // taker of one group, so Bb's restore squashes Ba and Ba is not followed. Mode 1: Ba bound to
  // an older checkpoint than Bb, so both restores happen and decode follows both.
  task test_restart_next_cycle();
    int rounds;
    rounds = 12;
    log.note("restart_next_cycle: bound mispredicts in consecutive cycles, the older one second");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item ba_item;
      spk_tb_uop taker;
      spk_tb_uop wrong_taker;
      spk_tb_uop writer;
      spk_tb_uop ba;
      spk_tb_uop bb;
      string what;
      int mode;
      int base;
      longint t;
      mode = r % 2;
      base = 32000 + r * 100;
      what = $sformatf("restart_next_cycle round %0d", r);

      // Build the round
      push_quiet(base + 99);
      push_hold_divide(base + 1);
      push_takers(base + 10);
      stream.script.push_back(item(UC_ALU, xr(8), xr(2), xr(10), base + 20));
      ba_item = mispredict_item(xr(10), base + 30, mode == 1);
      if (mode == 1)
        for (int n = 0; n < 3; n++) ba_item.wrong_path.push_back(branch_item(xr(2), base + 13 + n));
      ba_item.wrong_path.push_back(mispredict_item(xr(8), base + 40, 0));
      ba_item.wrong_path.push_back(item(UC_ALU, xr(2), none(), xr(9), base + 41));
      stream.script.push_back(ba_item);
      push_round_end(base);

      // Wait until both branches are in RN2 and check what they are bound to
      bound_wait_rn2(base + 40, 600, bb);
      ba = live_mark(base + 30);
      taker = live_mark(base + 12);
      wrong_taker = live_mark(base + 15);
      writer = live_mark(base + 20);
      if (bb == null || ba == null || ba.rn2_cycle < 0 || writer == null) begin
        restart_abandon(what, base + 1);
        continue;
      end
      void'(check_bound_to({what, " Ba"}, ba, taker));
      void'(check_bound_to({what, " Bb"}, bb, mode == 0 ? taker : wrong_taker));

      // Fetch Ba on its correct path next time, as a predictor would after its mispredict, then
      // release the divide and judge the two resolutions
      stream.correct(ba.pos);
      exec.hold_mark.delete(base + 1);
      bound_wait_resolved(base + 30, 600, ba);
      bound_run(4);
      bb = first_resolved(base + 40);
      if (ba == null || bb == null || ba.resolve_cycle != bb.resolve_cycle + 1) begin
        log.note($sformatf("%s: Bb and Ba did not resolve in consecutive cycles", what));
      end else begin
        t = bb.resolve_cycle;
        if (mode == 0) begin
          if (expect_flush({what, " Bb"}, t, RK_BOUND, writer.kseq, slot_of(taker), 0)) begin
            if (!no_flush_at(t + 3))
              log.fail($sformatf("%s: Ba, squashed by Bb's restore, caused a flush in cycle %0d",
                                 what, t + 3));
            else bound_count("older branch of one checkpoint in the next cycle");
          end
        end else begin
          if (expect_flush({what, " Bb"}, t, RK_BOUND, bb.kseq, slot_of(wrong_taker), 0) &&
              expect_flush({what, " Ba"}, t + 1, RK_BOUND, writer.kseq, slot_of(taker), 0))
            bound_count("older branch of an older checkpoint in the next cycle");
        end
      end

      // Check that the correct path committed once and the wrong path never
      bound_settle(base + 60, 3000);
      for (int n = 0; n < 3; n++) need_commits(base + 10 + n, 1, {what, " taker"});
      need_commits(base + 20, 1, {what, " writer of x10"});
      need_commits(base + 30, 1, {what, " Ba"});
      need_commits(base + 40, 0, {what, " Bb"});
      need_commits(base + 41, 0, {what, " wrong-path writer"});
      if (mode == 1)
        for (int n = 0; n < 3; n++) need_commits(base + 13 + n, 0, {what, " wrong-path taker"});
      need_commits(base + 50, 1, {what, " writer of x21"});
      need_commits(base + 60, 1, {what, " last branch"});
      marked.delete();
    end
    drain(3000);
    restart_report("restart_next_cycle", '{
                   "older branch of one checkpoint in the next cycle",
                   "older branch of an older checkpoint in the next cycle"
                   });
  endtask

  //--------------------------------------------------------------------------
  // restart_replay
  //--------------------------------------------------------------------------

  // A bound mispredict of Bb and a violation on load L in one cycle. Mode 0: L is older and
  // bound to an older checkpoint, so the replay wins and decode must restart from the flush,
  // not from the resolution it saw. Mode 1: L is on Bb's wrong path, bound to a younger
  // checkpoint, so the branch wins. Mode 2: L is older and bound to Bb's checkpoint, so the
  // replay wins as the older micro-op.
  task test_restart_replay();
    int rounds;
    rounds = 12;
    log.note("restart_replay: a bound mispredict and a violation in one cycle");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_uop taker;
      spk_tb_uop branch;
      spk_tb_uop load;
      spk_tb_uop load_taker;
      longint unsigned addr;
      longint ties;
      string what;
      int mode;
      int base;
      int mark;
      longint t;
      mode = r % 3;
      base = 33000 + r * 100;
      mark = 31100 + r;
      addr = 64'hd000 + 64'(r) * 64;
      what = $sformatf("restart_replay round %0d", r);

      // Build the round. The store carries mark-100 and the load mark+100, as the tie model asks
      push_quiet(base + 99);
      push_hold_divide(base + 1);
      stream.script.push_back(mem(UC_STORE, xr(10), xr(7), none(), addr, mark - 100));
      exec.hold_mark[mark-100] = 1;
      push_takers(base + 10);
      case (mode)
        0: begin
          it = mem(UC_LOAD, xr(11), none(), xr(9), addr, mark + 100);
          it.end_group = 1;
          stream.script.push_back(it);
          for (int n = 0; n < 3; n++) stream.script.push_back(branch_item(xr(2), base + 13 + n));
          stream.script.push_back(mispredict_item(xr(8), mark, 0));
        end
        1: begin
          it = mispredict_item(xr(8), mark, 1);
          it.wrong_path.push_back(branch_item(xr(2), base + 16));
          it.wrong_path.push_back(mem(UC_LOAD, xr(11), none(), xr(9), addr, mark + 100));
          it.wrong_path.push_back(item(UC_ALU, xr(2), none(), xr(12), base + 41));
          stream.script.push_back(it);
        end
        default: begin
          stream.script.push_back(mem(UC_LOAD, xr(11), none(), xr(9), addr, mark + 100));
          stream.script.push_back(mispredict_item(xr(8), mark, 0));
        end
      endcase
      push_round_end(base);

      // Wait until the branch is in RN2 and the load has run
      branch = null;
      load = null;
      for (int waited = 0; waited < 600 && !aborted; waited++) begin
        bound_tick();
        branch = live_mark(mark);
        load = live_mark(mark + 100);
        if (branch != null && branch.rn2_cycle >= 0 && load != null && load.ran) break;
      end
      if (branch == null || branch.rn2_cycle < 0 || load == null || !load.ran) begin
        restart_abandon(what, base + 1);
        exec.hold_mark.delete(mark - 100);
        continue;
      end
      taker = live_mark(mode == 0 ? base + 15 : base + 12);
      load_taker = live_mark(mode == 1 ? base + 16 : base + 12);
      void'(check_bound_to(what, branch, taker));

      // Release the divide, and meet the resolution with the violation once only
      ties = exec.tie_cycles.size();
      exec.tie_mark = mark;
      exec.hold_mark.delete(base + 1);
      for (int waited = 0; waited < 600 && !aborted && exec.tie_cycles.size() == ties; waited++)
        bound_tick();
      exec.tie_mark = -1;
      exec.hold_mark.delete(mark - 100);
      bound_run(4);
      branch = first_resolved(mark);
      if (exec.tie_cycles.size() == ties || branch == null) begin
        log.note($sformatf("%s: the violation did not meet the resolution", what));
      end else begin
        t = exec.tie_cycles[$];
        case (mode)
          0:
          if (expect_flush(what, t, RK_REPLAY, load.kseq, slot_of(load_taker), 0))
            bound_count("replay bound to an older checkpoint wins");
          1:
          if (expect_flush(what, t, RK_BOUND, branch.kseq, slot_of(taker), 0))
            bound_count("branch bound to an older checkpoint wins");
          default:
          if (expect_flush(what, t, RK_REPLAY, load.kseq, slot_of(load_taker), 0))
            bound_count("older replay of the same checkpoint wins");
        endcase
      end

      // Check that nothing between the replay's checkpoint and the branch was skipped
      bound_settle(base + 60, 3000);
      need_commits(mark - 100, 1, {what, " store"});
      for (int n = 0; n < 3; n++) need_commits(base + 10 + n, 1, {what, " taker"});
      need_commits(mark, 1, {what, " bound branch"});
      if (mode == 0) begin
        need_commits(mark + 100, 1, {what, " load"});
        for (int n = 0; n < 3; n++) need_commits(base + 13 + n, 1, {what, " taker after the load"});
      end else if (mode == 1) begin
        need_commits(mark + 100, 0, {what, " wrong-path load"});
        need_commits(base + 16, 0, {what, " wrong-path taker"});
        need_commits(base + 41, 0, {what, " wrong-path writer"});
      end else need_commits(mark + 100, 1, {what, " load"});
      need_commits(base + 50, 1, {what, " writer of x21"});
      need_commits(base + 60, 1, {what, " last branch"});
      marked.delete();
    end
    drain(3000);
    restart_report("restart_replay", '{
                   "replay bound to an older checkpoint wins",
                   "branch bound to an older checkpoint wins",
                   "older replay of the same checkpoint wins"
                   });
  endtask

  //--------------------------------------------------------------------------
  // restart_own_bound
  //--------------------------------------------------------------------------

  // Two mispredicts in one cycle, both reading x8. Modes 0 and 1: the older branch is bound to
  // the third taker of its group and the younger, on its wrong path, takes its own checkpoint,
  // so the bound one wins. Modes 2 and 3: the older branch takes its own checkpoint and the
  // younger, on its wrong path, is bound to a younger checkpoint, so the older one wins. Even
  // modes put the older branch on input 0, odd modes on input 1.
  task test_restart_own_bound();
    int rounds;
    rounds = 16;
    log.note("restart_own_bound: a bound and an own-checkpoint mispredict in one cycle");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_uop older;
      spk_tb_uop younger;
      spk_tb_uop taker;
      string what;
      int mode;
      int base;
      longint t;
      mode = r % 4;
      base = 34000 + r * 100;
      what = $sformatf("restart_own_bound round %0d", r);

      // Build the round
      push_quiet(base + 99);
      push_hold_divide(base + 1);
      if (mode < 2) begin
        push_takers(base + 10);
        it = mispredict_item(xr(8), base + 30, 1);
        it.wrong_path.push_back(mispredict_item(xr(8), base + 40, 0));
        it.wrong_path.push_back(item(UC_ALU, xr(2), none(), xr(9), base + 41));
      end else begin
        for (int n = 0; n < 2; n++) stream.script.push_back(branch_item(xr(2), base + 10 + n));
        it = mispredict_item(xr(8), base + 30, 1);
        for (int n = 0; n < 3; n++) it.wrong_path.push_back(branch_item(xr(2), base + 13 + n));
        it.wrong_path.push_back(mispredict_item(xr(8), base + 40, 0));
        it.wrong_path.push_back(item(UC_ALU, xr(2), none(), xr(9), base + 41));
      end
      stream.script.push_back(it);
      push_round_end(base);

      // Wait until both are in RN2 and check which of them took a checkpoint
      bound_wait_rn2(base + 40, 600, younger);
      older = live_mark(base + 30);
      if (younger == null || older == null || older.rn2_cycle < 0) begin
        restart_abandon(what, base + 1);
        continue;
      end
      if (mode < 2) begin
        taker = live_mark(base + 12);
        void'(check_bound_to({what, " older"}, older, taker));
        if (younger.bound)
          log.fail($sformatf("%s: %s took no checkpoint of its own", what, younger.name()));
      end else begin
        taker = live_mark(base + 15);
        void'(check_bound_to({what, " younger"}, younger, taker));
        if (older.bound)
          log.fail($sformatf("%s: %s took no checkpoint of its own", what, older.name()));
      end

      // Release the divide with the older branch on the input of this mode
      exec.resolve_order = mode % 2 == 0 ? 1 : 2;
      exec.hold_mark.delete(base + 1);
      bound_wait_resolved(base + 30, 600, older);
      bound_run(4);
      exec.resolve_order = 0;
      younger = first_resolved(base + 40);
      if (older == null || younger == null || older.resolve_cycle != younger.resolve_cycle) begin
        log.note($sformatf("%s: the two branches resolved apart", what));
      end else begin
        t = older.resolve_cycle;
        if (mode < 2) begin
          if (expect_flush(what, t, RK_BOUND, older.kseq, slot_of(live_mark(base + 12)), 0))
            bound_count(mode == 0 ? string'("older bound branch on input 0") :
                                    string'("older bound branch on input 1"));
        end else if (expect_flush(what, t, RK_MISPREDICT, older.kseq + 1, -1, 0)) begin
          bound_count(mode == 2 ? string'("older own-checkpoint branch on input 0") :
                                  string'("older own-checkpoint branch on input 1"));
        end
      end

      // Check that the correct path committed once and the wrong path never
      bound_settle(base + 60, 3000);
      need_commits(base + 30, 1, {what, " older branch"});
      need_commits(base + 40, 0, {what, " younger branch"});
      need_commits(base + 41, 0, {what, " wrong-path writer"});
      if (mode >= 2)
        for (int n = 0; n < 3; n++) need_commits(base + 13 + n, 0, {what, " wrong-path taker"});
      need_commits(base + 50, 1, {what, " writer of x21"});
      need_commits(base + 60, 1, {what, " last branch"});
      marked.delete();
    end
    drain(3000);
    restart_report("restart_own_bound", '{
                   "older bound branch on input 0",
                   "older bound branch on input 1",
                   "older own-checkpoint branch on input 0",
                   "older own-checkpoint branch on input 1"
                   });
  endtask

  //--------------------------------------------------------------------------
  // nonrep_late_viol
  //--------------------------------------------------------------------------

  // A device read N waits at the ROB head in precise mode behind a held divide X. A younger store
  // S finds a violation on a younger load L bound to the committed checkpoint. Even rounds let S
  // complete before N starts, odd rounds while the access is in progress. The block must mark L
  // and restore at L once it reaches the head, so N is read exactly once.
  task test_nonrep_late_viol();
    int rounds;
    rounds = 8;
    log.note("nonrep_late_viol: violations on a load bound to the committed checkpoint around a device read");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;

    // Retire the prologue, so the device read's region is the oldest when it asks
    begin
      spk_tb_item it;
      it = item(UC_BRANCH, xr(2), xr(2), none(), 35999);
      it.end_group = 1;
      stream.script.push_back(it);
      wait_retired(35999, 3000);
      run_cycles(20);
    end

    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_uop load;
      longint unsigned addr;
      longint restored;
      int rises;
      int reports;
      bit early;
      bit released;
      bit reported_before;
      bit reported_during;
      bit held_divide;
      string what;
      int base;
      base = 35000 + r * 100;
      addr = 64'he000 + 64'(r) * 64;
      early = r % 2 == 0;
      what = $sformatf("nonrep_late_viol round %0d", r);
      restored = viol_marked_restored;
      rises = exec.nonrep_rise.size();
      reports = exec.violations_at.exists(base + 30) ? exec.violations_at[base+30] : 0;

      // Build the round. The divide is held only from the entry into precise mode, because the
      // entry waits for every micro-op older than the device read.
      exec.hold_mark[base+20] = 1;
      stream.script.push_back(item(UC_DIV, xr(2), xr(3), xr(13), base + 5));
      it = item(UC_LOAD, xr(11), none(), xr(15), base + 10);
      it.device = 1;
      stream.script.push_back(it);
      stream.script.push_back(mem(UC_STORE, xr(10), xr(7), none(), addr, base + 20));
      stream.script.push_back(mem(UC_LOAD, xr(11), none(), xr(9), addr, base + 30));
      stream.script.push_back(item(UC_ALU, xr(9), xr(15), xr(16), base + 40));
      it = item(UC_BRANCH, xr(2), xr(16), none(), base + 60);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);

      // Release the store before or during the access, and the divide in front of the read
      released = 0;
      reported_before = 0;
      reported_during = 0;
      held_divide = 0;
      for (int waited = 0; waited < 4000 && !aborted && !mark_retired(base + 60); waited++) begin
        bound_tick();
        if (!held_divide && vif.spk_lsu_precise_rt) begin
          exec.hold_mark[base+5] = 1;
          held_divide = 1;
        end
        load = live_mark(base + 30);
        if (!released && vif.spk_lsu_precise_rt && load != null && load.ran &&
            (early ? exec.nonrep_rise.size() == rises : exec.nonrep)) begin
          exec.hold_mark.delete(base + 20);
          released = 1;
          if (trace) log.note($sformatf("%s: store released", what));
        end
        if (released && exec.violations_at.exists(base + 30) &&
            exec.violations_at[base+30] > reports) begin
          if (exec.nonrep_rise.size() == rises) reported_before = 1;
          else if (exec.nonrep) reported_during = 1;
          reports = exec.violations_at[base+30];
        end
        if (exec.hold_mark.exists(base + 5) && vif.spk_lsu_precise_rt &&
            (!early || reported_before || waited > 400))
          exec.hold_mark.delete(base + 5);
      end
      exec.hold_mark.delete(base + 5);
      exec.hold_mark.delete(base + 20);
      if (!mark_retired(base + 60)) log.fail($sformatf("%s did not retire", what));

      // Judge the round
      if (early && reported_before || !early && reported_during) begin
        if (viol_marked_restored == restored)
          log.fail($sformatf("%s: the marked load was never restored at the ROB head", what));
        else
          bound_count(early ? string'("violation before the access starts") :
                               string'("violation during the access"));
      end else log.note($sformatf("%s: the violation missed its window", what));
      need_commits(base + 10, 1, {what, " device read"});
      need_commits(base + 20, 1, {what, " store"});
      need_commits(base + 30, 1, {what, " load"});
      need_commits(base + 60, 1, {what, " last branch"});
      run_cycles(20);
      marked.delete();
    end
    drain(3000);

    // Check every read
    for (int r = 0; r < rounds; r++) begin
      int count;
      count = exec.device_access.exists(35010 + r * 100) ? exec.device_access[35010+r*100] : 0;
      if (count != 1)
        log.fail($sformatf("nonrep_late_viol round %0d: device read performed %0d times", r, count));
    end
    $display("RESULT nonrep_late_viol: %0d violations marked, %0d restored at the head, %0d reported during a read",
             viol_marked_count, viol_marked_restored, exec.nonrep_reported);
    restart_report("nonrep_late_viol", '{
                   "violation before the access starts",
                   "violation during the access"
                   });
  endtask

  //--------------------------------------------------------------------------
  // restart_head_replay
  //--------------------------------------------------------------------------

  // In precise mode a violation marks load L1, bound to the committed checkpoint, behind a held
  // divide. Younger load L2 is bound to the checkpoint of branch Bk. A violation on L2 is
  // presented in the cycle after the divide is let go, or one or two cycles after everything
  // older than L1 has retired, so over the rounds it comes before, with and after the replay of
  // L1 at the ROB head. The round without a violation
  // measures how many cycles after that retire the head replay restores. A plain replay of L2
  // restored then or later has won over the head replay, which the recovery order forbids.
  task test_restart_head_replay();
    int rounds;
    int lag;
    rounds = 13;
    lag = -1;
    log.note("restart_head_replay: a marked load replayed at the ROB head and a younger violation");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;

    // Retire the prologue, so the precise request restores at once
    begin
      spk_tb_item it;
      it = item(UC_BRANCH, xr(2), xr(2), none(), 36999);
      it.end_group = 1;
      stream.script.push_back(it);
      wait_retired(36999, 3000);
      run_cycles(20);
    end

    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_uop first;
      spk_tb_uop second;
      longint unsigned addr;
      longint retired_at;
      longint present_at;
      longint head_at;
      longint plain_at;
      longint marked_before;
      string what;
      int delay;
      int base;
      base = 36000 + r * 100;
      addr = 64'hf000 + 64'(r) * 64;
      delay = r == 0 ? -1 : (r - 1) % 3;
      what = $sformatf("restart_head_replay round %0d", r);
      marked_before = viol_marked_count;

      // Build the round
      exec.hold_mark[base+15] = 1;
      exec.hold_mark[base+20] = 1;
      exec.hold_mark[base+50] = 1;
      it = item(UC_LOAD, xr(11), none(), xr(15), base + 10);
      it.device = 1;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_DIV, xr(2), xr(3), xr(13), base + 15));
      stream.script.push_back(mem(UC_STORE, xr(10), xr(7), none(), addr, base + 20));
      stream.script.push_back(mem(UC_LOAD, xr(11), none(), xr(9), addr, base + 30));
      stream.script.push_back(item(UC_BRANCH, xr(2), xr(2), none(), base + 40));
      stream.script.push_back(mem(UC_STORE, xr(10), xr(7), none(), addr + 32, base + 50));
      stream.script.push_back(mem(UC_LOAD, xr(11), none(), xr(14), addr + 16, base + 60));
      stream.script.push_back(item(UC_ALU, xr(14), xr(9), xr(16), base + 70));
      it = item(UC_BRANCH, xr(2), xr(16), none(), base + 90);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);

      // Release the first store once both loads have run in precise mode, so it marks L1
      for (int waited = 0; waited < 3000 && !aborted; waited++) begin
        bound_tick();
        first  = live_mark(base + 30);
        second = live_mark(base + 60);
        if (vif.spk_lsu_precise_rt && first != null && first.ran && second != null && second.ran)
          break;
      end
      if (first == null || !first.ran || second == null || !second.ran) begin
        log.fail($sformatf("%s: the loads never ran in precise mode", what));
        exec.hold_mark.delete(base + 15);
        exec.hold_mark.delete(base + 20);
        exec.hold_mark.delete(base + 50);
        drain(3000);
        continue;
      end
      exec.hold_mark.delete(base + 20);
      for (int waited = 0; waited < 200 && !aborted && viol_marked_count == marked_before; waited++)
        bound_tick();
      if (viol_marked_count == marked_before)
        log.fail($sformatf("%s: the violation on %s did not mark it", what, first.name()));
      if (!exec.bound_to_committed(first))
        log.fail($sformatf("%s: %s is not bound to the committed checkpoint", what, first.name()));
      if (exec.bound_to_committed(second))
        log.fail($sformatf("%s: %s is bound to the committed checkpoint", what, second.name()));

      // Let the divide go and wait until everything older than L1 has retired
      exec.hold_mark.delete(base + 15);
      if (delay == 0) begin
        exec.viol_mark = base + 60;
        exec.viol_cycle = cycle + 1;
      end
      present_at = -1;
      head_at = -1;
      plain_at = -1;
      retired_at = -1;
      for (int waited = 0; waited < 3000 && !aborted && !first.squashed; waited++) begin
        bound_tick();
        if (exec.violation_now != null && exec.violation_now == second) present_at = cycle;
        if (vif.probe_restore_rs.valid && vif.probe_restore_rs.kind == RK_REPLAY &&
            !vif.probe_restore_rs.retire_map && plain_at < 0)
          plain_at = cycle;
        if (model.index_of(first) == model.rtl_retired) begin
          retired_at = cycle;
          break;
        end
      end
      if (retired_at < 0) log.fail($sformatf("%s: %s never reached the ROB head", what, first.name()));

      // Present the violation on L2 and follow the restores
      if (delay > 0 && retired_at >= 0) begin
        exec.viol_mark = base + 60;
        exec.viol_cycle = retired_at + longint'(delay);
      end
      for (int waited = 0; waited < 200 && !aborted && head_at < 0 && retired_at >= 0; waited++) begin
        bound_tick();
        if (exec.violation_now != null && exec.violation_now == second) present_at = cycle;
        if (vif.probe_restore_rs.valid && vif.probe_restore_rs.kind == RK_REPLAY) begin
          if (vif.probe_restore_rs.retire_map && vif.probe_restore_rs.flush_rob == first.rob)
            head_at = cycle;
          else if (!vif.probe_restore_rs.retire_map && plain_at < 0) plain_at = cycle;
        end
      end
      exec.viol_cycle = -1;
      exec.viol_mark = 0;

      // Judge the round
      if (head_at < 0) log.fail($sformatf("%s: %s was not replayed at the ROB head", what, first.name()));
      else if (delay < 0) begin
        lag = int'(head_at - retired_at);
        log.note($sformatf("%s: head replay %0d cycles after the last older retire", what, lag));
      end else if (lag >= 0) begin
        if (plain_at >= 0 && plain_at >= retired_at + longint'(lag))
          log.fail($sformatf(
                   "%s: the replay of %s at %0d won over the replay of %s at the ROB head, due at %0d",
                   what, second.name(), plain_at, first.name(), retired_at + longint'(lag)));
        else if (present_at >= 0 && present_at + 1 == head_at)
          bound_count("head replay wins in the cycle of a plain replay");
        else if (plain_at >= 0) bound_count("plain replay ahead of the head replay");
        else bound_count("violation after the head replay");
      end

      // Check that each micro-op of the round commits once
      exec.hold_mark.delete(base + 50);
      bound_settle(base + 90, 3000);
      need_commits(base + 10, 1, {what, " device read"});
      need_commits(base + 20, 1, {what, " first store"});
      need_commits(base + 30, 1, {what, " first load"});
      need_commits(base + 40, 1, {what, " branch"});
      need_commits(base + 50, 1, {what, " second store"});
      need_commits(base + 60, 1, {what, " second load"});
      need_commits(base + 90, 1, {what, " last branch"});
      run_cycles(20);
      marked.delete();
    end
    drain(3000);
    $display("RESULT restart_head_replay: %0d loads marked, %0d replayed at the ROB head, %0d over a plain replay",
             viol_marked_count, viol_marked_restored, viol_head_over_replay);
    restart_report("restart_head_replay", '{
                   "head replay wins in the cycle of a plain replay",
                   "plain replay ahead of the head replay",
                   "violation after the head replay"
                   });
  endtask

  function void restart_report(string test, string cases[$]);
    $display("RESULT %s: decode followed %0d resolutions (%0d bound), left %0d by the restart rule",
             test, follow_count, bound_follow_count, follow_dropped);
    bound_report(test, cases);
  endfunction
