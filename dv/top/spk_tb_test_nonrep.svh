// Device reads, held-back store violations and precise mode

  // Knobs of the device-read and precise-mode tests
  function void configure_nonrep(string test);
    case (test)
      "nonrep_store": begin
        k.addr_model    = 1;
        k.allow_replay  = 1;
        k.allow_exc     = 1;
        k.allow_irq     = 1;
        k.device_cycles = 20;
      end
      "nonrep_random": begin
        k.cycles = 20000;
        k.full_width = 0;
        k.gap_pct = 5;
        k.sp_pct = 0;
        k.mp_pm = 150;
        k.wp_mp_pm = 250;
        k.w_sys = 3;
        k.port_bp_pct = 10;
        k.commit_bp_pct = 15;
        k.credit_hold_pct = 20;
        k.throwaway = 1;
        k.replay_pm = 60;
        k.precise_pct = 20;
        k.dec_fault_pm = 3;
        k.exec_fault_pm = 6;
        k.irq_gap = 600;
        k.device_pm = 40;
        k.device_cycles = 16;
        k.nonrep_viol_pct = 60;
        k.device_store_wait = 1;
        k.store_lat_max = 24;
      end
      "nonrep_rerun_branch": begin
        k.allow_exc = 1;
        k.device_cycles = 8;
        k.load_miss_pm = 0;
      end
      default: ;
    endcase
  endfunction

  function spk_tb_uop live_mark(int mark);
    foreach (marked[i]) if (marked[i].mark == mark && !marked[i].squashed) return marked[i];
    return null;
  endfunction

  // Find the flush presented in a cycle
  function int flush_in(longint at);
    foreach (flush_cycle_log[j]) if (flush_cycle_log[j] == at) return j;
    return -1;
  endfunction

  // Check every device read and every store held back during one. Each read is performed
  // exactly once and retires. Each held violation is reported once the input is low. It flushes
  // its load two cycles later, or, where the model puts the load on the committed checkpoint in
  // precise mode, from the ROB head once the load is the oldest micro-op. Returns the number of
  // loads restored at the head
  function int check_device_reads(int min_holds);
    int retired;
    int replays;
    int head_replays;
    int head_others;
    int by_kind[8];
    int squashed_before;
    retired = 0;
    replays = 0;
    head_replays = 0;
    head_others = 0;
    squashed_before = 0;
    foreach (by_kind[i]) by_kind[i] = 0;
    foreach (exec.device_pos_access[pos])
    if (exec.device_pos_access[pos] != 1)
      log.fail($sformatf(
               "device read at stream position %0h performed %0d times",
               pos,
               exec.device_pos_access[pos]
               ));
    foreach (exec.device_started[i]) begin
      spk_tb_uop u;
      u = exec.device_started[i];
      if (u.squashed)
        log.fail($sformatf(
                 "device read %s flushed at %0d after its access started", u.name(), u.squash_cycle
                 ));
      else if (!u.retired) log.fail($sformatf("device read %s did not retire", u.name()));
      else retired++;
    end
    if (exec.nonrep_store_q.size() > 0)
      log.fail($sformatf(
               "%0d stores held back during a device read were never reported",
               exec.nonrep_store_q.size()
               ));
    foreach (exec.nonrep_replayed[i]) begin
      spk_tb_uop load;
      longint at;
      int hit;
      load = exec.nonrep_replayed[i];
      at = exec.nonrep_replay_cycle[i];

      // A restore in the cycle of the report can squash the load first, and the report is then
      // ignored
      if (load.squashed && load.squash_cycle == at + 1) begin
        squashed_before++;
        continue;
      end

      // Expect a marked load to leave by a restore at the ROB head. Only the replay of the load
      // itself or a request that flushes everything from the head can remove it
      if (exec.nonrep_marks[i]) begin
        hit = load.squashed ? flush_in(load.squash_cycle) : -1;
        if (load.retired || load.rtl_retired)
          log.fail($sformatf("%s retired after a held-back violation at %0d marked it", load.name(),
                             at));
        else if (hit < 0)
          log.fail($sformatf("%s, marked by a held-back violation at %0d, was never restored",
                             load.name(), at));
        else if (flush_kind_log[hit] == RK_REPLAY && flush_first_log[hit] == load &&
                 flush_head_log[hit])
          head_replays++;
        else if (flush_head_log[hit] &&
                 flush_kind_log[hit] inside {RK_REPLAY, RK_INTERRUPT, RK_TRAP, RK_SERIAL})
          head_others++;
        else
          log.fail($sformatf(
                   {"%s, marked by a held-back violation at %0d, flushed at %0d by %s %s, expected ",
                    "an RK_REPLAY flush naming it at the ROB head"},
                   load.name(),
                   at,
                   load.squash_cycle,
                   flush_kind_log[hit].name(),
                   flush_head_log[hit] ? "from the head" : "behind the head"
                   ));
        continue;
      end

      // Expect a load bound to a live checkpoint, or any load outside precise mode, to be
      // flushed two cycles after the report
      hit = flush_in(at + 2);
      if (hit < 0 || !load.squashed || load.squash_cycle != at + 2)
        log.fail($sformatf(
                 "held-back violation on %s reported at %0d did not flush the load two cycles later",
                 load.name(),
                 at
                 ));
      else begin
        replays++;
        by_kind[flush_kind_log[hit]]++;
      end
    end
    $display(
        "RESULT device reads %0d started, %0d retired, %0d flushed after the start, %0d interrupts blocked by the input",
        exec.device_started.size(), retired, exec.device_flushed, nonrep_blocked_irq);
    $display(
        "RESULT stores held back %0d, violations reported after the hold and replayed %0d (load flushed before the report %0d, in its restore cycle %0d), flushes replay %0d, interrupt %0d, trap %0d, exception %0d",
        exec.nonrep_holds, replays, exec.nonrep_dropped, squashed_before, by_kind[RK_REPLAY],
        by_kind[RK_INTERRUPT], by_kind[RK_TRAP], by_kind[RK_EXCEPTION]);
    $display(
        "RESULT marked loads restored at the ROB head %0d, flushed at the head by an older request %0d",
        head_replays, head_others);
    if (exec.device_started.size() == 0) log.fail("coverage: no device read started");
    if (exec.nonrep_holds < min_holds)
      log.fail($sformatf(
               "coverage: %0d stores held back during a device read, at least %0d expected",
               exec.nonrep_holds,
               min_holds
               ));
    if (replays + head_replays == 0)
      log.fail("coverage: no held-back violation was reported and replayed");
    return head_replays;
  endfunction

  // A store younger than a device read finds a violation on a load bound to the committed
  // checkpoint while the access is in progress. Odd rounds also raise an interrupt at the start
  // of the access
  task test_nonrep_store();
    int rounds;
    int reached;
    int head_replays;
    int round_marks[7] = '{2400, 2500, 2000, 2100, 2200, 2600, 2300};
    rounds  = 8;
    reached = 0;
    log.note({"nonrep_store: a store finds a violation during a device read, on a load bound to ",
              "the committed checkpoint"});
    stream.script_only = 1;
    stream.simple_wrong_path = 1;

    // Retire the prologue first, so the device read's region is the oldest when it asks
    begin
      spk_tb_item it;
      it = item(UC_BRANCH, xr(2), xr(2), none(), 1999);
      it.end_group = 1;
      stream.script.push_back(it);
      wait_retired(1999, 3000);
      run_cycles(20);
    end

    for (int r = 0; r < rounds && !aborted; r++) begin
      longint unsigned addr;
      spk_tb_item it;
      longint holds;
      int rises;
      int waited;
      addr  = 64'h5000 + 64'(r) * 64;
      holds = exec.nonrep_holds;
      rises = exec.nonrep_rise.size();
      k.irq_on_access = r % 2 != 0;
      exec.hold_mark[2100+r] = 1;
      stream.script.push_back(item(UC_BRANCH, xr(2), xr(2), none(), 2400 + r));
      stream.script.push_back(item(UC_ALU, xr(2), none(), xr(12), 2500 + r));
      it = item(UC_LOAD, xr(11), none(), xr(15), 2000 + r);
      it.device = 1;
      stream.script.push_back(it);
      stream.script.push_back(mem(UC_STORE, xr(10), xr(7), none(), addr, 2100 + r));
      stream.script.push_back(mem(UC_LOAD, xr(11), none(), xr(8), addr, 2200 + r));
      stream.script.push_back(item(UC_ALU, xr(8), xr(15), xr(16), 2600 + r));
      it = item(UC_BRANCH, xr(2), xr(16), none(), 2300 + r);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);

      // Let the store complete once the access is under way and its load has run, or once the
      // access is over
      waited = 0;
      while (!aborted && waited < 3000 && !mark_retired(2300 + r)) begin
        spk_tb_uop load;
        tick();
        waited++;
        load = live_mark(2200 + r);
        if (trace)
          log.note($sformatf(
                   "room int %h, port ready %b", vif.spk_exe_int_room_wb, vif.exe_spk_ready_is));
        if (exec.hold_mark.exists(2100 + r) && exec.nonrep_rise.size() > rises &&
            (!exec.nonrep || load != null && load.ran)) begin
          exec.hold_mark.delete(2100 + r);
          if (trace)
            log.note($sformatf(
                     {"round %0d: store released, access %s, load %s ran %0d issued %0d, in RN2 ",
                      "at %0d, queue write at %0d, port %0d, room int %h fp %h"},
                     r,
                     exec.nonrep ? string'("in progress") : string'("over"),
                     load == null ? string'("none") : load.name(),
                     load != null && load.ran,
                     load != null ? load.issue_cycle : -1,
                     load != null ? load.rn2_cycle : -1,
                     load != null ? load.iq_cycle : -1,
                     load != null ? load.port : -1,
                     vif.spk_exe_int_room_wb,
                     vif.spk_exe_fp_room_wb
                     ));
        end
      end
      if (!mark_retired(2300 + r)) log.fail($sformatf("round %0d did not retire", r));
      exec.hold_mark.delete(2100 + r);
      if (exec.nonrep_holds > holds) reached++;
      log.note($sformatf(
               "round %0d%s: %0d stores held back during the device read",
               r,
               k.irq_on_access ? string'(" (interrupt pending)") : "",
               exec.nonrep_holds - holds
               ));
      run_cycles(20);
    end

    // Keep micro-ops in flight after the last access, because an interrupt is taken only while
    // the ROB is not empty
    for (int n = 0; n < 24; n++) begin
      spk_tb_item it;
      it = item(UC_ALU, xr(2), none(), xr(17), n == 23 ? 2390 : 0);
      it.gap_after = 4;
      stream.script.push_back(it);
    end
    wait_retired(2390, 3000);
    drain(3000);

    // Check each round's read, its commits and the interrupts around it
    for (int r = 0; r < rounds; r++) begin
      int count;
      count = exec.device_access.exists(2000 + r) ? exec.device_access[2000+r] : 0;
      if (count != 1)
        log.fail($sformatf("round %0d: device read performed %0d times, expected once", r, count));
      foreach (round_marks[m])
      need_once(round_marks[m] + r, $sformatf("round %0d micro-op", r));
    end
    foreach (exec.nonrep_rise[i]) begin
      longint fall;
      fall = i < exec.nonrep_fall.size() ? exec.nonrep_fall[i] : cycle;
      foreach (irq_trap_cycles[j])
      if (irq_trap_cycles[j] >= exec.nonrep_rise[i] + 2 && irq_trap_cycles[j] < fall)
        log.fail($sformatf(
                 "interrupt trap at %0d while lsu_spk_nonrep_rt was high from %0d to %0d",
                 irq_trap_cycles[j],
                 exec.nonrep_rise[i],
                 fall - 1
                 ));
    end
    $display("RESULT nonrep_store: %0d of %0d rounds held a store back, %0d interrupts taken",
             reached, rounds, interrupt_cycles.size());
    if (reached != rounds)
      log.fail($sformatf("only %0d of %0d rounds held a store back", reached, rounds));
    if (interrupt_cycles.size() < rounds / 2)
      log.fail($sformatf(
               "%0d interrupts taken, expected one after each of the %0d accesses with one pending",
               interrupt_cycles.size(),
               rounds / 2
               ));
    head_replays = check_device_reads(rounds);
    if (head_replays < rounds / 2)
      log.fail($sformatf(
               "%0d marked loads restored at the ROB head, expected one in each of the %0d rounds without an interrupt",
               head_replays,
               rounds / 2
               ));
  endtask

  // Random traffic with device reads, and stores that report violations on loads bound to the
  // committed checkpoint while a read is in progress
  localparam int NONREP_MIN_HOLDS = 20;

  task test_nonrep_random();
    log.note("nonrep_random: device reads among mispredicts, replays, exceptions and interrupts");
    // Run on in steps of 5000 cycles, at most four more, until 20 stores were held back
    for (int i = 0; i < k.cycles + 20000 && !aborted; i += 5000) begin
      if (i >= k.cycles && exec.nonrep_holds >= NONREP_MIN_HOLDS) break;
      run_cycles(5000);
      log.note($sformatf(
               "progress: %0d retired, %0d flushes, %0d device reads, %0d stores held back",
               model.retired_count,
               flush_count(),
               exec.device_started.size(),
               exec.nonrep_holds
               ));
    end
    drain(8000);
    print_recovery();
    void'(check_device_reads(NONREP_MIN_HOLDS));
  endtask

  // Precise-mode entry and exit as the interface guide states them. Even rounds ask for precise
  // mode while an older region waits on a held divide, so the committed checkpoint must be
  // restored only after that region retired, and precise mode must then last until the first
  // checkpoint taken after the entry retires. Odd rounds retire the first of two writers of x5
  // alone in precise mode and take an interrupt before the second, so the retirement map must
  // hold the first writer's value. Their divides are held only once precise mode is on, because
  // the entry waits for every micro-op older than the device read.
  task test_precise_entry();
    int rounds;
    int at_once;
    int exits;
    int mid_region;
    int handler_reads;
    bit precise_at[longint];
    rounds = 8;
    at_once = 0;
    exits = 0;
    mid_region = 0;
    handler_reads = 0;
    log.note("precise_entry: precise requests behind a held region, an exit at a checkpoint, an interrupt between two writers");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      bit exit_round;
      int last_mark;
      spk_tb_item it;
      int flushes;
      longint start;
      longint entry;
      longint exit_retire;
      longint irq_raise;
      longint irq_flush;
      spk_tb_uop first_writer;
      exit_round = r % 2 == 0;
      last_mark = exit_round ? 3450 + r : 3400 + r;
      start = cycle;
      flushes = flush_cycle_log.size();
      entry = -1;
      exit_retire = -1;
      irq_raise = -1;
      irq_flush = -1;
      first_writer = null;

      // Commit a checkpoint, then build the round behind it
      it = item(UC_BRANCH, xr(2), xr(2), none(), 0);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);
      if (exit_round) begin
        exec.hold_mark[3000+r] = 1;
        stream.script.push_back(item(UC_DIV, xr(2), xr(2), xr(20), 3000 + r));
        stream.script.push_back(item(UC_BRANCH, xr(2), xr(2), none(), 3050 + r));
        stream.script.push_back(item(UC_ALU, xr(2), none(), xr(21), 0));
      end else begin
        stream.script.push_back(item(UC_DIV, xr(2), xr(2), xr(5), 3100 + r));
        stream.script.push_back(item(UC_DIV, xr(5), xr(2), xr(5), 3200 + r));
        stream.script.push_back(item(UC_ALU, xr(5), none(), xr(6), 0));
      end
      it = item(UC_LOAD, xr(11), none(), xr(15), 3300 + r);
      it.device = 1;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_ALU, xr(15), none(), xr(16), 0));
      it = item(UC_BRANCH, xr(2), xr(16), none(), 3400 + r);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);
      if (exit_round) begin
        stream.script.push_back(item(UC_ALU, xr(2), none(), xr(22), 0));
        it = item(UC_BRANCH, xr(2), xr(22), none(), 3450 + r);
        it.end_group = 1;
        it.gap_after = 20;
        stream.script.push_back(it);
      end

      for (int waited = 0; waited < 4000 && !aborted && !mark_retired(last_mark); waited++) begin
        spk_tb_uop u;
        tick();
        precise_at[cycle] = vif.spk_lsu_precise_rt;

        // Find the first entry of the round and check what it flushed
        for (; flushes < flush_cycle_log.size(); flushes++) begin
          if (flush_kind_log[flushes] == RK_EXCEPTION && entry < 0) begin
            entry = flush_cycle_log[flushes];
            if (exit_round) begin
              spk_tb_uop held;
              held = null;
              foreach (marked[i]) if (marked[i].mark == 3000 + r) held = marked[i];
              if (held != null && held.rtl_retired && !held.squashed) begin
                at_once++;
                log.note($sformatf("round %0d: entry at %0d after the older region of %s retired",
                                   r, entry, held.name()));
              end else
                log.fail($sformatf("round %0d: entry at %0d before the older held region retired",
                                   r, entry));
            end else begin
              exec.hold_mark[3100+r] = 1;
              exec.hold_mark[3200+r] = 1;
            end
          end
          if (flush_kind_log[flushes] == RK_INTERRUPT && irq_raise >= 0 && irq_flush < 0)
            irq_flush = flush_cycle_log[flushes];
        end
        if (entry >= 0 && cycle == entry + 1 && !vif.spk_lsu_precise_rt)
          log.fail($sformatf(
                   "round %0d: precise mode is off in the cycle after its entry at %0d", r, entry));

        if (exit_round) begin
          // Release the older region after the device read has asked, then watch the first
          // checkpoint after the entry retire
          if (exec.hold_mark.exists(3000 + r) && cycle > start + 200)
            exec.hold_mark.delete(3000 + r);
          u = live_mark(3400 + r);
          if (entry >= 0 && exit_retire < 0 && u != null && u.rtl_retired && u.accept_cycle > entry)
            exit_retire = cycle;
        end else begin
          // Let the first writer run once the second is renamed in precise mode
          u = live_mark(3200 + r);
          if (entry >= 0 && exec.hold_mark.exists(3100 + r) && u != null && u.rn2_cycle >= 0 &&
              u.accept_cycle > entry && cycle > u.rn2_cycle + 4)
            exec.hold_mark.delete(3100 + r);
          if (first_writer == null) begin
            spk_tb_uop w;
            w = live_mark(3100 + r);
            if (entry >= 0 && w != null && w.accept_cycle > entry && w.rtl_retired)
              first_writer = w;
          end

          // Raise the interrupt after the first writer retired and before the second completes
          if (first_writer != null && irq_raise < 0 && u != null && !u.completed) begin
            exec.irq = 1'b1;
            irq_raise = cycle;
            if (first_writer.region_end)
              log.fail($sformatf("round %0d: the first writer ends a region", r));
          end
          if (irq_flush >= 0 && exec.hold_mark.exists(3200 + r)) begin
            exec.hold_mark.delete(3200 + r);
            mid_region++;
          end
          if (irq_raise >= 0 && irq_flush < 0 && cycle > irq_raise + 4 && exec.irq)
            log.fail($sformatf(
                     "round %0d: interrupt raised at %0d in precise mode not taken by %0d", r,
                     irq_raise, cycle));
          if (irq_raise < 0 && cycle > start + 1500) begin
            exec.hold_mark.delete(3100 + r);
            exec.hold_mark.delete(3200 + r);
          end
        end
      end
      exec.hold_mark.delete(3000 + r);
      exec.hold_mark.delete(3100 + r);
      exec.hold_mark.delete(3200 + r);
      exec.irq = 1'b0;
      if (!mark_retired(last_mark)) log.fail($sformatf("round %0d did not retire", r));
      if (entry < 0) log.fail($sformatf("round %0d: precise mode was never entered", r));

      // Precise mode lasts from the entry until the first checkpoint after it retires
      if (exit_round && entry >= 0) begin
        longint low;
        low = -1;
        if (exit_retire < 0) log.fail($sformatf("round %0d: the checkpoint after the entry never retired", r));
        else begin
          for (longint c = entry + 1; c <= exit_retire; c++)
          if (precise_at.exists(c) && !precise_at[c] && low < 0) low = c;
          if (low >= 0)
            log.fail($sformatf(
                     "round %0d: precise mode off at %0d, before the checkpoint after the entry at %0d retired at %0d",
                     r, low, entry, exit_retire));
          else if (precise_at[exit_retire+1] && precise_at[exit_retire+2])
            log.fail($sformatf(
                     "round %0d: precise mode still on two cycles after the checkpoint retired at %0d",
                     r, exit_retire));
          else exits++;
        end
      end

      // The handler's second writer reads x5 from the first, through the retirement map
      if (!exit_round) begin
        if (irq_flush < 0)
          log.fail($sformatf("round %0d: no interrupt between the two writers", r));
        foreach (marked[i])
        if (marked[i].mark == 3200 + r && marked[i].issued && irq_flush >= 0 &&
            marked[i].issue_cycle > irq_flush) begin
          if (marked[i].prod[0] == null || marked[i].prod[0].mark != 3100 + r ||
              !marked[i].prod[0].retired)
            log.fail($sformatf("round %0d: %s does not read x5 from the retired first writer", r,
                               marked[i].name()));
          else handler_reads++;
        end
      end
      log.note($sformatf(
               "round %0d (%s): entry at %0d, checkpoint retired at %0d, interrupt raised at %0d and taken at %0d",
               r, exit_round ? string'("exit") : string'("interrupt"), entry, exit_retire,
               irq_raise, irq_flush));
      run_cycles(20);
    end
    drain(3000);
    $display(
        "RESULT precise_entry: %0d entries after an older held region retired, %0d exits at the checkpoint, %0d interrupts between two writers, %0d handler reads of the first writer",
        at_once, exits, mid_region, handler_reads);
    if (at_once != rounds / 2)
      log.fail($sformatf("%0d of %0d entries waited for the older region", at_once, rounds / 2));
    if (exits != rounds / 2) log.fail($sformatf("%0d of %0d exits checked", exits, rounds / 2));
    if (handler_reads < rounds / 2)
      log.fail($sformatf(
               "%0d of %0d handler reads of the first writer", handler_reads, rounds / 2));
  endtask

  // Cycles that odd rounds of nonrep_rerun_branch wait after precise mode falls before the
  // load-store unit reports the held read again
  localparam int RERUN_REPORT_DELAY = 12;

  // Branches behind a held FP divide take every checkpoint slot, so branch X of the device
  // read's region binds on the first pass. The read D asks for precise mode, and on the rerun X
  // takes a slot, so its retire ends precise mode before D is the oldest micro-op. The
  // load-store unit then reports D again, in the first cycle with precise mode off in even
  // rounds and RERUN_REPORT_DELAY cycles later in odd rounds.
  task test_nonrep_rerun_branch();
    int rounds;
    int falls;
    int takers;
    rounds = 6;
    falls = 0;
    takers = int'(CFG_SERVER.ckpt_slots) - 1;
    log.note("nonrep_rerun_branch: precise mode ends on the rerun before a held device read starts");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    prc_retire_prologue(46999);

    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_uop first_x;
      spk_tb_uop rerun_x;
      string what;
      int base;
      int first_flush;
      int first_req;
      int read_index;
      bit delayed;
      bit was_precise;
      longint start;
      longint fall_seen;
      longint entry;
      longint fall;
      longint rise;
      base = 46000 + r * 100;
      delayed = r % 2 != 0;
      what = $sformatf("nonrep_rerun_branch round %0d", r);
      first_flush = flush_cycle_log.size();
      start = cycle + 1;
      prc_watch[base+30] = 1;

      // Hold an FP divide at the head and take every slot behind it
      it = item(UC_FDIV, fr(9), fr(9), fr(9), base + 1);
      it.end_group = 1;
      stream.script.push_back(it);
      exec.hold_mark[base+1] = 1;
      for (int n = 0; n < takers; n++) begin
        it = branch_item(xr(2), 0);
        it.end_group = n % 3 == 2 || n == takers - 1;
        stream.script.push_back(it);
      end

      // Build the read's region: a chain of writers, X, D, D's consumer and the branch E
      stream.script.push_back(item(UC_ALU, xr(2), none(), xr(20), base + 10));
      for (int n = 0; n < 4; n++)
      stream.script.push_back(item(UC_ALU, xr(20 + n), none(), xr(21 + n), 0));
      stream.script.push_back(item(UC_BRANCH, xr(24), xr(2), none(), base + 20));
      it = item(UC_LOAD, xr(11), none(), xr(15), base + 30);
      it.device = 1;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_ALU, xr(15), xr(24), xr(16), base + 40));
      it = item(UC_BRANCH, xr(2), xr(16), none(), base + 50);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);

      fall_seen = -1;
      was_precise = 0;
      for (int waited = 0; waited < 4000 && !aborted && !mark_retired(base + 50); waited++) begin
        spk_tb_uop x;
        prc_tick();

        // Release the divide once X is renamed and D has asked for precise mode
        x = live_mark(base + 20);
        if (exec.hold_mark.exists(base + 1) && x != null && x.rn2_cycle >= 0 &&
            prc_reported(base + 30, start) >= 0)
          exec.hold_mark.delete(base + 1);

        // Hold back the report after the fall in odd rounds
        if (delayed && fall_seen < 0 && vif.spk_lsu_precise_rt) exec.ask_hold[base+30] = 1;
        if (fall_seen < 0 && was_precise && !vif.spk_lsu_precise_rt) fall_seen = cycle;
        if (fall_seen >= 0 && cycle >= fall_seen + RERUN_REPORT_DELAY - 1)
          exec.ask_hold.delete(base + 30);
        was_precise = vif.spk_lsu_precise_rt;
      end
      exec.hold_mark.delete(base + 1);
      exec.ask_hold.delete(base + 30);
      if (!mark_retired(base + 50)) log.fail($sformatf("%s did not retire", what));
      prc_settle(what);

      // Check the first entry, from D's first request
      entry = -1;
      first_req = prc_reported(base + 30, start);
      if (first_req < 0) log.fail($sformatf("%s: D never asked for precise mode", what));
      else entry = prc_entry(prc_report_uop[first_req], start, prc_report_cycle[first_req], what);

      // Expect X bound on the first pass and given a slot on the rerun
      first_x = null;
      rerun_x = null;
      foreach (marked[i])
      if (marked[i].mark == base + 20 && marked[i].accept_cycle >= start) begin
        if (first_x == null) first_x = marked[i];
        if (marked[i].retired) rerun_x = marked[i];
      end
      if (first_x == null || !first_x.bound)
        log.fail($sformatf("%s: X took a checkpoint on the first pass", what));
      if (rerun_x == null || rerun_x == first_x || rerun_x.bound || !rerun_x.region_end)
        log.fail($sformatf("%s: X did not take a checkpoint on the rerun", what));

      // Find where precise mode fell after the entry and where the read started
      fall = -1;
      if (entry >= 0)
        for (longint c = entry + 1; c <= cycle; c++)
        if (prc_precise_at.exists(c) && !prc_precise_at[c]) begin
          fall = c;
          break;
        end
      read_index = -1;
      foreach (exec.device_started[i]) if (exec.device_started[i].mark == base + 30) read_index = i;
      rise = read_index >= 0 ? exec.nonrep_rise[read_index] : -1;
      if (rise < 0) log.fail($sformatf("%s: the device read never started", what));

      // Expect D reported again after the fall, and that report to enter precise mode again
      if (fall >= 0 && rise > fall) begin
        int again_req;
        longint second;
        longint delay;
        falls++;
        again_req = prc_reported(base + 30, fall);
        if (again_req < 0 || prc_report_cycle[again_req] >= rise)
          log.fail($sformatf("%s: D was not reported again after precise mode fell at %0d", what,
                             fall));
        else begin
          second = prc_entry(prc_report_uop[again_req], fall, prc_report_cycle[again_req], what);
          prc_access(base + 30, second, what);
          delay = prc_report_cycle[again_req] - fall;
          if (!delayed && delay == 0) prc_count("report in the first cycle after the fall");
          else if (delayed && delay == RERUN_REPORT_DELAY) prc_count("report after a delay");
          else log.note($sformatf("%s: D reported again %0d cycles after the fall", what, delay));
          log.note($sformatf(
                   "%s: request at %0d, entry at %0d, precise mode off at %0d, report again at %0d, entry at %0d, read from %0d",
                   what, prc_report_cycle[first_req], entry - 1, fall,
                   prc_report_cycle[again_req], second - 1, rise));
        end
      end else begin
        log.note($sformatf("%s: precise mode did not fall before the read (entry at %0d, fall at %0d, read at %0d)",
                           what, entry - 1, fall, rise));
        prc_access(base + 30, entry, what);
      end
      prc_no_replay(first_flush, what);
      prc_once('{base + 1, base + 10, base + 20, base + 30, base + 40, base + 50}, what);
    end
    drain(3000);
    $display("RESULT nonrep_rerun_branch: precise mode fell before the device read in %0d of %0d rounds",
             falls, rounds);
    if (falls == 0) log.fail("precise mode never fell before a held device read started");
    if (model.src_unchecked != 0)
      log.fail($sformatf("%0d operands were not checked", model.src_unchecked));
    prc_report("nonrep_rerun_branch", '{"report in the first cycle after the fall",
                                        "report after a delay"});
  endtask
