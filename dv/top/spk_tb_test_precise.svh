// Precise requests outside precise mode

  // Precise requests, traps, precise mode and retire as these tests see them
  longint prc_report_cycle[$];
  spk_tb_uop prc_report_uop[$];
  bit prc_report_busy[$];
  bit prc_report_irq[$];
  longint prc_trap_cycle[$];
  bit prc_trap_interrupt[$];
  bit prc_precise_at[longint];
  longint prc_slot_retire[longint unsigned];
  longint prc_ready_from[longint unsigned];
  bit prc_watch[int];
  int prc_cases[string];

  function void configure_precise(string test);
    k.allow_replay  = 1;
    k.allow_exc     = 1;
    k.device_cycles = 8;
    if (test == "precise_irq") begin
      k.allow_irq     = 1;
      k.irq_on_access = 1;
    end
  endfunction

  task prc_tick();
    tick();
    prc_observe();
  endtask

  task prc_run(int n);
    for (int i = 0; i < n && !aborted; i++) prc_tick();
  endtask

  // Record the ports of this cycle
  function void prc_observe();
    if (vif.spk_fe_trap_rs.valid) begin
      prc_trap_cycle.push_back(cycle);
      prc_trap_interrupt.push_back(vif.spk_fe_trap_rs.interrupt);
    end
    prc_precise_at[cycle] = vif.spk_lsu_precise_rt;
    if (exec.violation_now != null && exec.violation_precise) begin
      prc_report_cycle.push_back(cycle);
      prc_report_uop.push_back(exec.violation_now);
      prc_report_busy.push_back(model.partway && !vif.spk_lsu_precise_rt);
      prc_report_irq.push_back(vif.irq_spk_pending);
      if (trace)
        log.note($sformatf("precise request for %s, region part-way %0d, interrupt pending %0d",
                           exec.violation_now.name(), model.partway, vif.irq_spk_pending));
    end

    // Note the retire slots, and when each watched micro-op became the first that can stop retire
    for (int i = 0; i < model.rtl_retired; i++)
    if (!prc_slot_retire.exists(model.kept[i].ftag)) prc_slot_retire[model.kept[i].ftag] = cycle;
    foreach (model.kept[i]) begin
      spk_tb_uop u;
      u = model.kept[i];
      if (prc_watch.exists(u.mark) && !prc_ready_from.exists(u.ftag) && prc_ready(u))
        prc_ready_from[u.ftag] = cycle;
    end
  endfunction

  // Check whether a micro-op's region is the oldest and every older micro-op has completed
  function bit prc_ready(spk_tb_uop u);
    int index;
    if (u.squashed) return 1'b0;
    index = model.index_of(u);
    if (index < model.rtl_retired) return 1'b0;
    for (int i = model.rtl_retired; i < index; i++)
    if (model.kept[i].region_end || !model.kept[i].completed) return 1'b0;
    return 1'b1;
  endfunction

  // Check for a trap output that belongs to the flush of a cycle
  function bit prc_trap_at(longint at);
    foreach (prc_trap_cycle[i]) begin
      if (prc_trap_cycle[i] == at) return 1'b1;
      if ((prc_trap_cycle[i] == at - 1 || prc_trap_cycle[i] == at + 1) && flush_in(
              prc_trap_cycle[i]
          ) < 0)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Find the first precise request for a mark presented at or after a cycle
  function int prc_reported(int mark, longint after);
    foreach (prc_report_cycle[i])
    if (prc_report_cycle[i] >= after && prc_report_uop[i].mark == mark) return i;
    return -1;
  endfunction

  // Find the last precise request for a mark presented before a cycle
  function int prc_reported_before(int mark, longint limit);
    int found;
    found = -1;
    foreach (prc_report_cycle[i])
    if (prc_report_cycle[i] < limit && prc_report_uop[i].mark == mark) found = i;
    return found;
  endfunction

  // Find the instance of a mark that was in flight in a cycle
  function spk_tb_uop prc_instance(int mark, longint at);
    foreach (marked[i])
    if (marked[i].mark == mark && marked[i].accept_cycle <= at &&
        (!marked[i].squashed || marked[i].squash_cycle > at) && !marked[i].retired)
      return marked[i];
    return null;
  endfunction

  function bit prc_held(int mark);
    foreach (exec.held_q[i]) if (exec.held_q[i].mark == mark && !exec.held_q[i].squashed) return 1'b1;
    return 1'b0;
  endfunction

  // Check the restore that a precise request or an exception of target leads to. It must flush
  // from the ROB head with kind RK_EXCEPTION, be decided after the request (presented at known)
  // and after target's region became the oldest with every older micro-op completed, present no
  // trap, and start precise mode, which stays off from since until then. Returns the flush cycle
  function longint prc_entry(spk_tb_uop target, longint since, longint known, string what);
    int hit;
    longint at;
    if (target == null) begin
      log.fail($sformatf("%s: nothing to restore", what));
      return -1;
    end
    if (!target.squashed) begin
      log.fail($sformatf("%s: %s was never restored (%s)", what, target.name(),
                         target.retired ? string'("it retired") : string'("still in flight")));
      return -1;
    end
    at  = target.squash_cycle;
    hit = flush_in(at);
    if (hit < 0) begin
      log.fail($sformatf("%s: no flush in cycle %0d, where %s was squashed", what, at,
                         target.name()));
      return -1;
    end
    if (flush_kind_log[hit] != RK_EXCEPTION || !flush_head_log[hit])
      log.fail($sformatf(
               "%s: %s flushed at %0d by %s %s (first flushed %s), expected RK_EXCEPTION from the ROB head",
               what,
               target.name(),
               at,
               flush_kind_log[hit].name(),
               flush_head_log[hit] ? string'("from the head") : string'("behind the head"),
               flush_first_log[hit] == null ? string'("none") : flush_first_log[hit].name()
               ));
    if (known > at - 2)
      log.fail($sformatf("%s: restore at %0d for %s, whose request or exception came at %0d", what,
                         at - 1, target.name(), known));
    if (!prc_ready_from.exists(target.ftag))
      log.fail($sformatf(
               "%s: restore at %0d while the region of %s was not the oldest or an older micro-op had not completed",
               what,
               at - 1,
               target.name()
               ));
    else if (prc_ready_from[target.ftag] > at - 2)
      log.fail($sformatf(
               "%s: restore at %0d, before the region of %s was the oldest with every older micro-op completed (at %0d)",
               what,
               at - 1,
               target.name(),
               prc_ready_from[target.ftag]
               ));
    if (prc_trap_at(at))
      log.fail($sformatf("%s: a trap was presented with the restore for %s at %0d", what,
                         target.name(), at));
    for (longint c = since; c <= at - 2; c++)
    if (prc_precise_at.exists(c) && prc_precise_at[c]) begin
      log.fail($sformatf("%s: precise mode on at %0d, before the restore for %s at %0d", what, c,
                         target.name(), at - 1));
      break;
    end
    if (!prc_precise_at.exists(at + 1) || !prc_precise_at[at+1])
      log.fail($sformatf("%s: precise mode off in the cycle after the restore at %0d", what, at - 1));
    return at;
  endfunction

  // Check that a device read was performed exactly once, after the restore of entry, and that its
  // load retired
  function void prc_access(int mark, longint entry, string what);
    int count;
    count = exec.device_access.exists(mark) ? exec.device_access[mark] : 0;
    if (count != 1)
      log.fail($sformatf("%s: device read (mark %0d) performed %0d times, expected once", what,
                         mark, count));
    foreach (exec.device_started[i]) begin
      spk_tb_uop u;
      u = exec.device_started[i];
      if (u.mark != mark) continue;
      if (entry >= 0 && exec.nonrep_rise[i] <= entry)
        log.fail($sformatf("%s: device read of %s started at %0d, before the restore at %0d", what,
                           u.name(), exec.nonrep_rise[i], entry - 1));
      if (u.squashed)
        log.fail($sformatf("%s: %s flushed at %0d after its access started", what, u.name(),
                           u.squash_cycle));
      else if (!u.retired) log.fail($sformatf("%s: %s did not retire", what, u.name()));
    end
  endfunction

  // No plain violation is reported in these tests, so no flush of kind RK_REPLAY may occur
  function void prc_no_replay(int first_flush, string what);
    for (int i = first_flush; i < flush_cycle_log.size(); i++)
    if (flush_kind_log[i] == RK_REPLAY)
      log.fail($sformatf("%s: RK_REPLAY flush at %0d (first flushed %s) without a plain violation",
                         what, flush_cycle_log[i],
                         flush_first_log[i] == null ? string'("none") : flush_first_log[i].name()));
  endfunction

  function void prc_once(int marks[$], string what);
    foreach (marks[i]) need_once(marks[i], what);
  endfunction

  function void prc_count(string name);
    if (prc_cases.exists(name)) prc_cases[name]++;
    else prc_cases[name] = 1;
  endfunction

  function void prc_report(string test, string cases[$]);
    string line;
    line = "";
    foreach (cases[i]) begin
      if (i > 0) line = {line, ", "};
      line = {line, $sformatf("%s %0d", cases[i], prc_cases.exists(cases[i]) ? prc_cases[cases[i]] : 0)};
    end
    $display("RESULT %s: %s", test, line);
    $display("RESULT %s: %0d precise requests, flushes exception %0d, interrupt %0d, trap %0d, replay %0d, %0d operands checked",
             test, prc_report_cycle.size(), flush_kind_count[RK_EXCEPTION],
             flush_kind_count[RK_INTERRUPT], flush_kind_count[RK_TRAP], flush_kind_count[RK_REPLAY],
             model.checked_operands);
    foreach (cases[i]) if (!prc_cases.exists(cases[i])) log.fail($sformatf("coverage: no %s", cases[i]));
    if (model.checked_operands == 0) log.fail("no operand was checked");
  endfunction

  // Run until a marked micro-op retires
  task prc_wait_mark(int mark, int limit, string what);
    for (int waited = 0; waited < limit && !aborted && !mark_retired(mark); waited++) prc_tick();
    if (!aborted && !mark_retired(mark))
      log.fail($sformatf("%s: mark %0d did not retire in %0d cycles", what, mark, limit));
  endtask

  // Wait until the block is empty and out of precise mode
  task prc_settle(string what);
    int waited;
    waited = 0;
    prc_run(20);
    while (!aborted && waited < 1000 && (model.kept.size() > 0 || vif.spk_lsu_precise_rt)) begin
      prc_tick();
      waited++;
    end
    if (waited >= 1000) log.fail($sformatf("%s: the block did not settle", what));
  endtask

  task prc_retire_prologue(int mark);
    spk_tb_item it;
    it = item(UC_BRANCH, xr(2), xr(2), none(), mark);
    it.end_group = 1;
    stream.script.push_back(it);
    prc_wait_mark(mark, 3000, "prologue");
    prc_settle("prologue");
  endtask

  // Push a region that waits on a held divide, then a completed region of 21 micro-ops. Releasing
  // the divide with the commit port held leaves the second region part-way through retire. The
  // held region also keeps retire off the open region, so no close splits the regions behind it
  function void prc_push_busy(int base);
    spk_tb_item it;
    exec.hold_mark[base+1] = 1;
    stream.script.push_back(item(UC_DIV, xr(2), xr(2), xr(19), base + 1));
    stream.script.push_back(item(UC_BRANCH, xr(2), xr(2), none(), base + 2));
    for (int n = 0; n < 20; n++)
    stream.script.push_back(item(UC_ALU, xr(2), none(), xr(20 + n % 4), 0));
    stream.script.push_back(item(UC_BRANCH, xr(2), xr(2), none(), base + 3));
  endfunction

  // Wait until the loads of the marks are held in the load-store model and the last mark is
  // renamed
  task prc_wait_held(int loads[$], int last, string what, output bit ok);
    ok = 1'b0;
    for (int waited = 0; waited < 400 && !aborted; waited++) begin
      spk_tb_uop u;
      bit all;
      all = 1'b1;
      foreach (loads[i]) if (!prc_held(loads[i])) all = 1'b0;
      u = live_mark(last);
      if (all && u != null && u.rn2_cycle >= 0) begin
        ok = 1'b1;
        break;
      end
      prc_tick();
    end
    if (!ok) log.fail($sformatf("%s: the device loads were not held in time", what));
  endtask

  // Hold the commit port, release the divide of prc_push_busy and wait until retire has stopped
  // part-way through the region of 21
  task prc_hold_partway(int base, string what, output bit ok);
    int still;
    ok = 1'b0;
    k.commit_bp_pct = 100;
    exec.hold_mark.delete(base + 1);
    still = 0;
    for (int waited = 0; waited < 300 && !aborted; waited++) begin
      prc_tick();
      still = vif.probe_retire_rt[0].valid ? 0 : still + 1;
      if (model.partway && still >= 3 && model.rtl_retired > 2) begin
        ok = 1'b1;
        break;
      end
    end
    if (!ok) log.fail($sformatf("%s: the older region did not stop part-way through retire", what));
  endtask

  // Check the first precise request of a mark at or after a cycle. Returns its index
  function int prc_request(int mark, longint after, bit busy, string what);
    int i;
    i = prc_reported(mark, after);
    if (i < 0) log.fail($sformatf("%s: no precise request for mark %0d", what, mark));
    else if (busy && !prc_report_busy[i])
      log.fail($sformatf("%s: the older region was not part-way through retire at the request at %0d",
                         what, prc_report_cycle[i]));
    return i;
  endfunction

  //--------------------------------------------------------------------------
  // precise_busy
  //--------------------------------------------------------------------------

  // A device read asks for precise mode while an older region is part-way through retire. Odd
  // rounds put a held divide ahead of the load in its own region, released once the older
  // region has retired
  task test_precise_busy();
    int rounds;
    rounds = 6;
    log.note("precise_busy: a precise request while an older region is part-way through retire");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    prc_retire_prologue(41999);

    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      string what;
      int base;
      int first_flush;
      int req;
      bit held_div;
      bit ok;
      longint asked;
      longint entry;
      base = 41000 + r * 100;
      held_div = r % 2 != 0;
      what = $sformatf("precise_busy round %0d", r);
      first_flush = flush_cycle_log.size();
      prc_watch[base+10] = 1;
      exec.ask_hold[base+10] = 1;

      // Build the round
      prc_push_busy(base);
      if (held_div) begin
        exec.hold_mark[base+5] = 1;
        stream.script.push_back(item(UC_DIV, xr(2), xr(2), xr(18), base + 5));
        stream.script.push_back(item(UC_ALU, xr(18), none(), xr(17), base + 6));
      end
      it = item(UC_LOAD, xr(11), none(), xr(15), base + 10);
      it.device = 1;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_ALU, xr(15), xr(2), xr(16), base + 20));
      it = item(UC_BRANCH, xr(2), xr(16), none(), base + 30);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);

      // Let the load ask while the older region is part-way, then let that region retire
      prc_wait_held('{base + 10}, base + 30, what, ok);
      if (ok) prc_hold_partway(base, what, ok);
      asked = cycle + 1;
      exec.ask_hold.delete(base + 10);
      prc_run(30);
      k.commit_bp_pct = 0;
      if (held_div) begin
        prc_run(30);
        exec.hold_mark.delete(base + 5);
      end
      prc_wait_mark(base + 30, 3000, what);
      exec.hold_mark.delete(base + 1);
      exec.hold_mark.delete(base + 5);
      k.commit_bp_pct = 0;
      prc_settle(what);

      // Judge the round
      req = prc_request(base + 10, asked, 1'b1, what);
      entry = -1;
      if (req >= 0)
        entry = prc_entry(prc_report_uop[req], asked, prc_report_cycle[req], what);
      prc_access(base + 10, entry, what);
      prc_no_replay(first_flush, what);
      prc_once('{base + 1, base + 2, base + 3, base + 10, base + 20, base + 30}, what);
      if (held_div) prc_once('{base + 5, base + 6}, what);
      if (entry >= 0) begin
        prc_count(held_div ? "entry behind a held divide" : "entry at the region start");
        log.note($sformatf("%s: request at %0d, restore at %0d", what, prc_report_cycle[req],
                           entry - 1));
      end
    end
    drain(3000);
    prc_report("precise_busy", '{"entry at the region start", "entry behind a held divide"});
  endtask

  //--------------------------------------------------------------------------
  // precise_after_exc
  //--------------------------------------------------------------------------

  // A device read asks for precise mode behind an older micro-op E with an exception. Rounds
  // take three forms: E has a decode fault behind a held divide in the load's region, E is a
  // store whose fault is reported after the request, or E has a decode fault in an older region
  // behind a held divide
  task test_precise_after_exc();
    int rounds;
    rounds = 6;
    log.note("precise_after_exc: a precise request behind an older micro-op with an exception");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    prc_retire_prologue(42999);

    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_uop fault;
      string what;
      string form;
      int base;
      int kind;
      int first_flush;
      int req;
      int hold;
      int trap_hit;
      bit ok;
      longint asked;
      longint entry;
      longint trap_at;
      longint known;
      base = 42000 + r * 100;
      kind = r % 3;
      form = kind == 0 ? "decode fault in the load's region" :
          kind == 1 ? "store fault reported after the request" : "decode fault in an older region";
      what = $sformatf("precise_after_exc round %0d", r);
      first_flush = flush_cycle_log.size();
      prc_watch[base+8] = 1;
      prc_watch[base+10] = 1;
      exec.ask_hold[base+10] = 1;

      // Build the round
      hold = kind == 1 ? base + 8 : base + 5;
      exec.hold_mark[hold] = 1;
      if (kind != 1) stream.script.push_back(item(UC_DIV, xr(2), xr(2), xr(18), base + 5));
      if (kind == 1) begin
        it = mem(UC_STORE, xr(10), xr(7), none(), 0, base + 8);
        it.exec_fault = 1;
        it.cause = CAUSE_W'(5 + r);
      end else begin
        it = item(UC_ALU, xr(2), none(), xr(17), base + 8);
        it.uop.exc_valid = 1'b1;
        it.uop.exc_cause = CAUSE_W'(2 + r);
      end
      stream.script.push_back(it);
      if (kind == 2) begin
        stream.script.push_back(item(UC_ALU, xr(2), none(), xr(21), base + 9));
        stream.script.push_back(item(UC_BRANCH, xr(2), xr(21), none(), base + 7));
      end
      it = item(UC_LOAD, xr(11), none(), xr(15), base + 10);
      it.device = 1;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_ALU, xr(15), xr(2), xr(16), base + 20));
      it = item(UC_BRANCH, xr(2), xr(16), none(), base + 30);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);

      // Let the load ask while E's exception cannot be taken, then release what holds it
      prc_wait_held('{base + 10}, base + 30, what, ok);
      asked = cycle + 1;
      exec.ask_hold.delete(base + 10);
      prc_run(12);
      exec.hold_mark.delete(hold);
      prc_wait_mark(base + 30, 3000, what);
      exec.hold_mark.delete(hold);
      prc_settle(what);

      // The first restore is E's: RK_EXCEPTION from the head, after E's exception is known and
      // its region is the oldest
      req = prc_request(base + 10, asked, 1'b0, what);
      fault = prc_instance(base + 8, asked);
      entry = -1;
      trap_at = -1;
      if (fault == null) log.fail($sformatf("%s: E was not in flight at the request", what));
      else begin
        known = fault.dec.exc_valid ? fault.accept_cycle : fault.result_cycle;
        if (!fault.dec.exc_valid && !fault.fault_reported) begin
          log.fail($sformatf("%s: %s was restored at %0d before its exception was reported", what,
                             fault.name(), fault.squash_cycle - 1));
          known = -1;
        end
        entry = prc_entry(fault, asked, known, what);
      end

      // E then traps at the head in precise mode, and its trap is presented
      if (entry >= 0) begin
        spk_tb_uop again;
        again = prc_instance(base + 8, entry + 1);
        foreach (marked[i])
        if (again == null && marked[i].mark == base + 8 && marked[i].accept_cycle > entry)
          again = marked[i];
        trap_hit = again != null && again.squashed ? flush_in(again.squash_cycle) : -1;
        if (trap_hit < 0)
          log.fail($sformatf("%s: E was not flushed again after the restore at %0d", what,
                             entry - 1));
        else if (flush_kind_log[trap_hit] != RK_TRAP || flush_first_log[trap_hit] != again)
          log.fail($sformatf("%s: E flushed at %0d by %s, expected RK_TRAP naming it", what,
                             again.squash_cycle, flush_kind_log[trap_hit].name()));
        else begin
          trap_at = again.squash_cycle;
          if (!prc_trap_at(trap_at))
            log.fail($sformatf("%s: no trap presented with the RK_TRAP flush at %0d", what, trap_at));
        end
      end

      // The load asks again after the trap, enters precise mode and is read once after it
      if (trap_at >= 0) begin
        int again_req;
        longint entry2;
        again_req = prc_reported(base + 10, trap_at + 1);
        if (again_req < 0)
          log.fail($sformatf("%s: the load did not ask again after the trap at %0d", what, trap_at));
        else begin
          entry2 = prc_entry(prc_report_uop[again_req], prc_report_cycle[again_req],
                             prc_report_cycle[again_req], what);
          prc_access(base + 10, entry2, what);
          if (entry2 >= 0) prc_count(form);
        end
      end else prc_access(base + 10, trap_at, what);
      prc_no_replay(first_flush, what);
      if (commits_of(base + 8) != 0)
        log.fail($sformatf("%s: E committed %0d times", what, commits_of(base + 8)));
      prc_once('{base + 10, base + 20, base + 30}, what);
      if (kind != 1) prc_once('{base + 5}, what);
      if (kind == 2) prc_once('{base + 7, base + 9}, what);
      log.note($sformatf("%s (%s): request at %0d, restore at %0d, trap at %0d", what, form,
                         req >= 0 ? prc_report_cycle[req] : -1, entry - 1, trap_at));
    end
    drain(3000);
    prc_report("precise_after_exc", '{"decode fault in the load's region",
                                      "store fault reported after the request",
                                      "decode fault in an older region"});
  endtask

  //--------------------------------------------------------------------------
  // precise_two
  //--------------------------------------------------------------------------

  // Two device reads of one region ask for precise mode. The violation input carries one report
  // a cycle, so the two requests come in consecutive cycles, the younger load's first in even
  // rounds. Rounds 0 to 3 ask while an older region is part-way through retire, rounds 4 to 7
  // while the loads' region is the oldest
  task test_precise_two();
    int rounds;
    rounds = 8;
    log.note("precise_two: two precise requests on loads of one region in consecutive cycles");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    prc_retire_prologue(43999);

    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_uop older;
      spk_tb_uop younger;
      string what;
      string form;
      int base;
      int first_flush;
      int first_mark;
      int second_mark;
      int older_req;
      int younger_req;
      bit busy;
      bit younger_first;
      bit ok;
      longint asked;
      longint entry;
      base = 43000 + r * 100;
      busy = r < 4;
      younger_first = r % 2 == 0;
      form = {younger_first ? "younger first" : "older first",
              busy ? ", older region part-way" : ", region the oldest"};
      what = $sformatf("precise_two round %0d", r);
      first_flush = flush_cycle_log.size();
      prc_watch[base+10] = 1;
      prc_watch[base+14] = 1;
      exec.ask_hold[base+10] = 1;
      exec.ask_hold[base+14] = 1;

      // Build the round
      if (busy) prc_push_busy(base);
      it = item(UC_LOAD, xr(11), none(), xr(15), base + 10);
      it.device = 1;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_ALU, xr(15), xr(2), xr(16), base + 12));
      it = item(UC_LOAD, xr(11), none(), xr(14), base + 14);
      it.device = 1;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_ALU, xr(14), xr(16), xr(17), base + 20));
      it = item(UC_BRANCH, xr(2), xr(17), none(), base + 30);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);

      // Let the two loads ask in consecutive cycles
      prc_wait_held('{base + 10, base + 14}, base + 30, what, ok);
      if (ok && busy) prc_hold_partway(base, what, ok);
      first_mark  = younger_first ? base + 14 : base + 10;
      second_mark = younger_first ? base + 10 : base + 14;
      asked = cycle + 1;
      exec.ask_hold.delete(first_mark);
      prc_tick();
      exec.ask_hold.delete(second_mark);
      prc_run(30);
      k.commit_bp_pct = 0;
      prc_wait_mark(base + 30, 3000, what);
      exec.hold_mark.delete(base + 1);
      k.commit_bp_pct = 0;
      prc_settle(what);

      // Judge the round: one restore for the older load flushes both
      older_req = prc_request(base + 10, asked, busy, what);
      younger_req = prc_request(base + 14, asked, busy, what);
      entry = -1;
      if (older_req >= 0 && younger_req >= 0) begin
        longint first_at;
        longint second_at;
        first_at  = younger_first ? prc_report_cycle[younger_req] : prc_report_cycle[older_req];
        second_at = younger_first ? prc_report_cycle[older_req] : prc_report_cycle[younger_req];
        if (first_at != asked || second_at != asked + 1)
          log.fail($sformatf("%s: requests at %0d and %0d, expected %0d and %0d", what, first_at,
                             second_at, asked, asked + 1));
        older   = prc_report_uop[older_req];
        younger = prc_report_uop[younger_req];
        entry   = prc_entry(older, asked, prc_report_cycle[older_req], what);
        if (entry >= 0 && (!younger.squashed || younger.squash_cycle != entry))
          log.fail($sformatf("%s: %s was not flushed by the restore at %0d", what, younger.name(),
                             entry - 1));
      end
      prc_access(base + 10, entry, what);
      prc_access(base + 14, entry, what);
      prc_no_replay(first_flush, what);
      prc_once('{base + 10, base + 12, base + 14, base + 20, base + 30}, what);
      if (busy) prc_once('{base + 1, base + 2, base + 3}, what);
      if (entry >= 0) prc_count(form);
      log.note($sformatf("%s (%s): requests from %0d, restore at %0d, %0d entries", what, form,
                         asked, entry - 1, flush_kind_count[RK_EXCEPTION]));
    end
    drain(3000);
    prc_report("precise_two", '{"younger first, older region part-way",
                                "older first, older region part-way",
                                "younger first, region the oldest",
                                "older first, region the oldest"});
  endtask

  //--------------------------------------------------------------------------
  // precise_irq
  //--------------------------------------------------------------------------

  // A device read asks for precise mode while an interrupt is pending. In rounds of form 0 the
  // interrupt rises with the request and the loads' region is the oldest, in form 1 it rises
  // with the request while an older region is part-way through retire, and in form 2 five cycles
  // after such a request. Every read raises the interrupt again when it starts
  task test_precise_irq();
    int rounds;
    rounds = 6;
    log.note("precise_irq: a precise request while an interrupt is pending");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    prc_retire_prologue(44999);

    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_uop load;
      string what;
      string form;
      int base;
      int kind;
      int first_flush;
      int first_trap;
      int req;
      int hit;
      int last_req;
      int rise_index;
      bit busy;
      bit ok;
      longint asked;
      longint first_at;
      longint entry;
      longint rise;
      longint fall;
      longint after_fall;
      base = 44000 + r * 100;
      kind = r % 3;
      busy = kind != 0;
      form = kind == 0 ? "interrupt with the request" :
          kind == 1 ? "interrupt with the request, older region part-way" :
          "interrupt after the request, older region part-way";
      what = $sformatf("precise_irq round %0d", r);
      first_flush = flush_cycle_log.size();
      first_trap = prc_trap_cycle.size();
      prc_watch[base+10] = 1;
      exec.ask_hold[base+10] = 1;

      // Build the round, with micro-ops behind it so the ROB is not empty after the read
      if (busy) prc_push_busy(base);
      it = item(UC_LOAD, xr(11), none(), xr(15), base + 10);
      it.device = 1;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_ALU, xr(15), xr(2), xr(16), base + 20));
      it = item(UC_BRANCH, xr(2), xr(16), none(), base + 30);
      it.end_group = 1;
      it.gap_after = 4;
      stream.script.push_back(it);
      for (int n = 0; n < 16; n++) begin
        it = item(UC_ALU, xr(2), none(), xr(21), n == 15 ? base + 60 : 0);
        it.end_group = 1;
        it.gap_after = 4;
        stream.script.push_back(it);
      end

      // Raise the interrupt with or after the request
      prc_wait_held('{base + 10}, base + 30, what, ok);
      if (ok && busy) prc_hold_partway(base, what, ok);
      asked = cycle + 1;
      exec.ask_hold.delete(base + 10);
      if (kind != 2) exec.irq = 1'b1;
      else begin
        prc_run(5);
        exec.irq = 1'b1;
      end
      if (busy) begin
        prc_run(30);
        k.commit_bp_pct = 0;
      end
      prc_wait_mark(base + 60, 3000, what);
      for (int waited = 0; waited < 400 && !aborted && exec.irq; waited++) prc_tick();
      exec.hold_mark.delete(base + 1);
      k.commit_bp_pct = 0;
      prc_settle(what);
      if (exec.irq) begin
        log.fail($sformatf("%s: the interrupt is still pending at the end of the round", what));
        exec.irq = 1'b0;
      end

      // The first restore that flushes the load is the interrupt. Behind a part-way region it
      // may also be the load's own entry, and either waits until that region has retired
      req = prc_request(base + 10, asked, busy, what);
      first_at = -1;
      if (req >= 0) begin
        load = prc_report_uop[req];
        if (kind != 2 && !prc_report_irq[req])
          log.fail($sformatf("%s: no interrupt pending at the request at %0d", what,
                             prc_report_cycle[req]));
        hit = load.squashed ? flush_in(load.squash_cycle) : -1;
        if (hit < 0) log.fail($sformatf("%s: %s was never flushed", what, load.name()));
        else begin
          first_at = load.squash_cycle;
          if (busy) begin
            spk_tb_uop region_end;
            region_end = null;
            foreach (marked[i]) if (marked[i].mark == base + 3 && !marked[i].squashed) region_end = marked[i];
            if (region_end == null || !prc_slot_retire.exists(region_end.ftag) ||
                prc_slot_retire[region_end.ftag] > first_at - 2)
              log.fail($sformatf("%s: flush at %0d before the older region had retired", what,
                                 first_at));
          end
          if (flush_kind_log[hit] == RK_EXCEPTION && busy) begin
            if (prc_entry(load, asked, prc_report_cycle[req], what) >= 0) prc_count(form);
            prc_count("entry before the interrupt");
          end else if (flush_kind_log[hit] != RK_INTERRUPT || !flush_head_log[hit])
            log.fail($sformatf("%s: %s flushed at %0d by %s, expected RK_INTERRUPT from the ROB head%s",
                               what, load.name(), first_at, flush_kind_log[hit].name(),
                               busy ? string'(" or RK_EXCEPTION") : ""));
          else prc_count(form);
        end
      end

      // The read follows the last request before it, once, and holds the interrupt off
      rise_index = -1;
      foreach (exec.device_started[i]) if (exec.device_started[i].mark == base + 10) rise_index = i;
      entry = -1;
      rise = -1;
      fall = -1;
      if (rise_index < 0) log.fail($sformatf("%s: the device read never started", what));
      else begin
        rise = exec.nonrep_rise[rise_index];
        fall = rise_index < exec.nonrep_fall.size() ? exec.nonrep_fall[rise_index] : cycle;
        last_req = prc_reported_before(base + 10, rise);
        if (last_req < 0) log.fail($sformatf("%s: no request before the read at %0d", what, rise));
        else
          entry = prc_entry(prc_report_uop[last_req], prc_report_cycle[last_req],
                            prc_report_cycle[last_req], what);
      end
      prc_access(base + 10, entry, what);
      after_fall = -1;
      for (int i = first_flush; i < flush_cycle_log.size(); i++) begin
        if (flush_kind_log[i] != RK_INTERRUPT) continue;
        if (rise >= 0 && flush_cycle_log[i] - 2 >= rise && flush_cycle_log[i] - 2 < fall)
          log.fail($sformatf("%s: interrupt flush at %0d while lsu_spk_nonrep_rt was high from %0d to %0d",
                             what, flush_cycle_log[i], rise, fall - 1));
        if (rise >= 0 && after_fall < 0 && flush_cycle_log[i] - 2 >= fall)
          after_fall = flush_cycle_log[i];
      end
      if (rise >= 0 && after_fall < 0)
        log.fail($sformatf("%s: the interrupt raised when the read started at %0d was not taken",
                           what, rise));
      for (int i = first_trap; i < prc_trap_cycle.size(); i++) begin
        hit = flush_in(prc_trap_cycle[i]);
        if (!prc_trap_interrupt[i] || hit < 0 || flush_kind_log[hit] != RK_INTERRUPT)
          log.fail($sformatf("%s: trap at %0d is not an interrupt with its flush", what,
                             prc_trap_cycle[i]));
      end
      prc_no_replay(first_flush, what);
      prc_once('{base + 10, base + 20, base + 30, base + 60}, what);
      if (busy) prc_once('{base + 1, base + 2, base + 3}, what);
      log.note($sformatf("%s (%s): request at %0d, first flush at %0d, read from %0d to %0d, interrupt after it at %0d",
                         what, form, req >= 0 ? prc_report_cycle[req] : -1, first_at, rise,
                         fall - 1, after_fall));
    end
    drain(3000);
    prc_report("precise_irq", '{"interrupt with the request",
                                "interrupt with the request, older region part-way",
                                "interrupt after the request, older region part-way"});
    $display("RESULT precise_irq: %0d restores before the interrupt", prc_cases.exists("entry before the interrupt") ? prc_cases["entry before the interrupt"] : 0);
  endtask
