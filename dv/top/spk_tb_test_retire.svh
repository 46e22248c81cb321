// Whole-ROB retire limit

  // Stores taken on the commit port since the test began
  longint retire_port_stores;

  function void configure_retire(string test);
    case (test)
      "retire_sys_younger": begin
        k.w_sys = 1;
        k.load_miss_pm = 0;
      end
      "retire_irq_two": begin
        k.allow_irq = 1;
        k.load_miss_pm = 0;
      end
      "retire_full_rob":    k.load_miss_pm = 0;
      default: ;
    endcase
  endfunction

  task retire_tick();
    tick();
    if (vif.spk_lsu_commit_valid_rt && exec.commit_ready)
      retire_port_stores += longint'(vif.spk_lsu_commit_rt.stores);
  endtask

  task retire_run(int n);
    for (int i = 0; i < n && !aborted; i++) retire_tick();
  endtask

  // Wait for a marked divide to issue and be held at its result, with every other marked
  // micro-op of the list completed
  task retire_wait_held(int div_mark, int done_marks[$], int limit, output spk_tb_uop div);
    div = null;
    for (int waited = 0; waited < limit && !aborted && div == null; waited++) begin
      spk_tb_uop d;
      bit others;
      retire_tick();
      d = live_mark(div_mark);
      others = 1'b1;
      foreach (done_marks[i]) begin
        spk_tb_uop u;
        u = live_mark(done_marks[i]);
        if (u == null || !u.completed) others = 1'b0;
      end
      if (d != null && d.issued && d.due < cycle && others) div = d;
    end
  endtask

  function int serial_flushes();
    return int'(flush_kind_count[RK_SERIAL]);
  endfunction

  //--------------------------------------------------------------------------
  // retire_sys_younger
  //--------------------------------------------------------------------------

  // A held divide keeps a UC_SYS from issuing while the region behind it (two FP adds, the
  // second reading the first, and a branch) completes. Released, the divide's region retires,
  // the UC_SYS issues and completes as the younger region has long been done. The UC_SYS must
  // retire alone with its restore, and the younger region must retire only as the copy fetched
  // after that restore.
  task test_retire_sys_younger();
    int rounds;
    int reached;
    rounds = 12;
    reached = 0;
    retire_port_stores = 0;
    log.note("retire_sys_younger: a UC_SYS whose younger region completed first");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_uop div;
      spk_tb_uop sys;
      spk_tb_uop first_end;
      spk_tb_uop first_add;
      int serial_before;
      longint serial_cycle;
      int marks[$];

      // Close the previous region, then the held region, the UC_SYS and the younger region
      it = item(UC_BRANCH, xr(2), xr(2), none(), 0);
      it.end_group = 1;
      it.gap_after = 10;
      stream.script.push_back(it);
      exec.hold_mark[31000+r] = 1;
      stream.script.push_back(item(UC_DIV, xr(3), xr(4), xr(5), 31000 + r));
      it = item(UC_BRANCH, xr(2), xr(2), none(), 31100 + r);
      stream.script.push_back(it);
      stream.script.push_back(item(UC_SYS, xr(16), none(), xr(17), 31200 + r));
      stream.script.push_back(item(UC_FPU, fr(1), fr(2), fr(3), 31300 + r));
      stream.script.push_back(item(UC_FPU, fr(3), fr(4), fr(5), 31400 + r));
      it = item(UC_BRANCH, xr(2), xr(2), none(), 31500 + r);
      it.end_group = 1;
      it.gap_after = 4;
      stream.script.push_back(it);

      // Read the UC_SYS result and the FP adds after the restart
      stream.script.push_back(item(UC_ALU, xr(17), xr(5), xr(6), 31600 + r));
      stream.script.push_back(item(UC_FPU, fr(5), fr(3), fr(7), 31700 + r));
      it = item(UC_BRANCH, xr(6), xr(2), none(), 31800 + r);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);

      // Hold the divide until the younger region has completed, and a few cycles more
      marks = '{31300 + r, 31400 + r, 31500 + r};
      retire_wait_held(31000 + r, marks, 400, div);
      if (div == null) begin
        log.fail($sformatf("round %0d: the held divide never issued, or the younger region never completed", r));
        exec.hold_mark.delete(31000 + r);
        continue;
      end
      sys = live_mark(31200 + r);
      first_end = live_mark(31500 + r);
      first_add = live_mark(31300 + r);
      if (sys == null || sys.issued)
        log.fail($sformatf("round %0d: the UC_SYS issued behind a held divide", r));
      retire_run(2 + r % 4);
      exec.hold_mark.delete(31000 + r);
      log.note($sformatf("round %0d: divide released at %0d, younger region completed at %0d",
                         r, cycle + 1, first_end.result_cycle));

      // Follow the UC_SYS to its retire and its restore
      serial_before = serial_flushes();
      serial_cycle = -1;
      for (int waited = 0; waited < 2000 && !aborted && !mark_retired(31800 + r); waited++) begin
        retire_tick();
        if (serial_cycle < 0 && serial_flushes() > serial_before) serial_cycle = cycle;
        if (first_end.rtl_retired || first_end.retired)
          log.fail($sformatf("round %0d: %s retired, fetched before the UC_SYS restore", r,
                             first_end.name()));
      end
      if (!mark_retired(31800 + r)) begin
        log.fail($sformatf("round %0d did not retire", r));
        continue;
      end
      if (serial_cycle < 0) begin
        log.fail($sformatf("round %0d: the UC_SYS retired without a serializing restore", r));
        continue;
      end

      // The younger region finished before the UC_SYS, and its first copy was squashed
      if (sys.result_cycle >= 0 && first_end.result_cycle >= 0 &&
          first_end.result_cycle < sys.result_cycle && first_end.squashed && first_add.squashed)
        reached++;
      else
        log.note($sformatf("round %0d: UC_SYS completed at %0d, younger region end at %0d, squashed %0d",
                           r, sys.result_cycle, first_end.result_cycle, first_end.squashed));

      // The retired copies of the younger region issued after the restore
      foreach (marked[i]) begin
        spk_tb_uop u;
        u = marked[i];
        if (u.mark < 31300 + r || u.mark > 31500 + r || u.mark % 100 != r || !u.retired) continue;
        if (u.issue_cycle <= serial_cycle)
          log.fail($sformatf("round %0d: %s retired with an issue at %0d, before the serializing restore at %0d",
                             r, u.name(), u.issue_cycle, serial_cycle));
      end
      need_once(31200 + r, $sformatf("round %0d UC_SYS", r));
      need_once(31300 + r, $sformatf("round %0d first FP add", r));
      need_once(31400 + r, $sformatf("round %0d second FP add", r));
      need_once(31500 + r, $sformatf("round %0d younger region end", r));
    end
    drain(3000);
    $display("RESULT retire_sys_younger: %0d of %0d rounds had the younger region done before the UC_SYS and re-executed after its restore, %0d serializing restores",
             reached, rounds, serial_flushes());
    if (reached != rounds)
      log.fail($sformatf("coverage: %0d of %0d rounds reached a younger region done first", reached, rounds));
  endtask

  //--------------------------------------------------------------------------
  // retire_irq_two
  //--------------------------------------------------------------------------

  // Number of complete regions from the ROB head, and the latest completion among them. A
  // completed micro-op without a result (done at DS) counts from its RN2 cycle.
  function int head_done_regions(output longint done);
    int count;
    done = -1;
    count = 0;
    for (int i = model.rtl_retired; i < model.kept.size(); i++) begin
      spk_tb_uop u;
      u = model.kept[i];
      if (!u.completed) return count;
      if (u.result_cycle > done) done = u.result_cycle;
      if (u.region_end) count++;
    end
    return count;
  endfunction

  // Two regions with a store each complete together when a held divide returns. Calibration
  // rounds measure how soon they retire. The other rounds raise the interrupt a swept number
  // of cycles after the release, so that it is accepted as the limit moves past both.
  task test_retire_irq_two();
    int rounds;
    int calibrate;
    int stores;
    longint ready_latency;
    longint reached;
    longint taken;
    rounds = 36;
    calibrate = 4;
    stores = 0;
    ready_latency = -1;
    reached = 0;
    taken = 0;
    retire_port_stores = 0;
    log.note("retire_irq_two: an interrupt accepted with two done regions at the ROB head");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      longint unsigned addr;
      spk_tb_item it;
      spk_tb_uop div;
      longint release_cycle;
      longint raise_cycle;
      int delay;
      bit irq_round;
      bit calibrated;
      int marks[$];
      irq_round = r >= calibrate;
      delay = (r - calibrate) % 8;
      addr = 64'ha000 + 64'(r) * 64;

      // Close the previous region, then two regions with a store each behind one divide
      it = item(UC_BRANCH, xr(2), xr(2), none(), 0);
      it.end_group = 1;
      it.gap_after = 12;
      stream.script.push_back(it);
      exec.hold_mark[32000+r] = 1;
      stream.script.push_back(item(UC_DIV, xr(3), xr(4), xr(5), 32000 + r));
      stream.script.push_back(mem(UC_STORE, xr(10), xr(7), none(), addr, 32100 + r));
      stream.script.push_back(item(UC_BRANCH, xr(2), xr(2), none(), 32200 + r));
      stream.script.push_back(item(UC_ALU, xr(2), none(), xr(8), 0));
      stream.script.push_back(mem(UC_STORE, xr(10), xr(8), none(), addr + 8, 32300 + r));
      it = item(UC_BRANCH, xr(2), xr(8), none(), 32400 + r);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);
      stores += 2;

      // Release the divide once both stores and the second region have completed
      marks = '{32100 + r, 32300 + r, 32400 + r};
      retire_wait_held(32000 + r, marks, 400, div);
      if (div == null) begin
        log.fail($sformatf("round %0d: the held divide or a store never completed", r));
        exec.hold_mark.delete(32000 + r);
        continue;
      end
      retire_run(4);
      exec.hold_mark.delete(32000 + r);
      release_cycle = cycle + 1;
      raise_cycle = -1;
      calibrated = 0;
      for (int waited = 0; waited < 3000 && !aborted && !mark_retired(32400 + r); waited++) begin
        int regions;
        longint done;
        if (irq_round && raise_cycle < 0 && cycle + 1 >= release_cycle + longint'(delay)) begin
          exec.irq = 1'b1;
          raise_cycle = cycle + 1;
        end
        retire_tick();

        // Measure in the calibration rounds how soon the two regions retire once done
        if (!irq_round && !calibrated) begin
          spk_tb_uop b;
          b = live_mark(32400 + r);
          if (b != null && has_retired(b)) begin
            calibrated = 1;
            if (div.result_cycle < 0) log.fail($sformatf("round %0d: regions retired before the divide returned", r));
            else if (ready_latency < 0 || cycle - div.result_cycle < ready_latency)
              ready_latency = cycle - div.result_cycle;
          end
        end

        // Retire stops in every restore cycle
        if (vif.probe_restore_rs.valid && retire_slots() > 0)
          log.fail($sformatf("round %0d: micro-ops retire in a %s restore cycle", r,
                             vif.probe_restore_rs.kind.name()));

        // An interrupt restore with both regions done and due to retire
        if (vif.probe_restore_rs.valid && vif.probe_restore_rs.kind == RK_INTERRUPT) begin
          taken++;
          regions = head_done_regions(done);
          if (regions >= 2 && ready_latency >= 0 && cycle >= done + ready_latency) reached++;
          log.note($sformatf("round %0d: interrupt raised at %0d, restored at %0d with %0d done regions at the head, last result %0d",
                             r, raise_cycle, cycle, regions, done));
        end
      end
      exec.irq = 1'b0;
      if (!mark_retired(32400 + r)) log.fail($sformatf("round %0d did not retire", r));
      need_once(32100 + r, $sformatf("round %0d first store", r));
      need_once(32300 + r, $sformatf("round %0d second store", r));
      need_once(32200 + r, $sformatf("round %0d first region end", r));
      need_once(32400 + r, $sformatf("round %0d second region end", r));
    end
    drain(3000);
    $display("RESULT retire_irq_two: regions retired %0d cycles after the divide result at the earliest, %0d interrupt restores, %0d with two done regions due to retire, %0d stores on the commit port for %0d in the stream",
             ready_latency, taken, reached, retire_port_stores, stores);
    if (retire_port_stores != longint'(stores))
      log.fail($sformatf("%0d stores committed on the commit port, expected %0d", retire_port_stores, stores));
    if (ready_latency < 0) log.fail("no calibration round measured the retire of the two regions");
    need(reached, "interrupt accepted with two done regions due to retire");
  endtask

  //--------------------------------------------------------------------------
  // retire_full_rob
  //--------------------------------------------------------------------------

  // A held divide at the head keeps the rest of a full ROB from retiring while every other
  // entry completes. The stream ends with a branch, so the open region is empty when rename
  // stops. Released, the divide makes the whole ROB one run of done regions, which must retire.
  task test_retire_full_rob();
    int rounds;
    int reached;
    rounds = 4;
    reached = 0;
    log.note("retire_full_rob: a full ROB of done regions with an empty open region");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_uop div;
      bit full_done;
      int length;
      int entries;
      int marks[$];

      // Fill the ROB exactly: the divide, then regions of 8 to 11 ending in a branch, with int
      // and FP writers alternating so that neither register file runs out. Regions of 8 or
      // more need at most 28 checkpoint slots, so no branch binds.
      length = 8 + r;
      entries = 0;
      it = item(UC_BRANCH, xr(2), xr(2), none(), 0);
      it.end_group = 1;
      it.gap_after = 12;
      stream.script.push_back(it);
      exec.hold_mark[33000+r] = 1;
      stream.script.push_back(item(UC_DIV, xr(3), xr(4), xr(5), 33000 + r));
      entries++;
      while (entries < ROB_ENTRIES) begin
        for (int i = 0; i < length - 1 && entries < ROB_ENTRIES - 1; i++) begin
          if (i % 2 == 0) stream.script.push_back(item(UC_ALU, xr(2), xr(6), xr(9 + i), 0));
          else stream.script.push_back(item(UC_FPU, fr(1), fr(2), fr(9 + i), 0));
          entries++;
        end
        stream.script.push_back(item(UC_BRANCH, xr(2), xr(2), none(),
                                     entries == ROB_ENTRIES - 1 ? 33100 + r : 0));
        entries++;
      end
      it = item(UC_ALU, xr(5), xr(2), xr(6), 33200 + r);
      it.end_group = 1;
      it.gap_after = 40;
      stream.script.push_back(it);
      it = item(UC_BRANCH, xr(6), xr(2), none(), 33300 + r);
      it.end_group = 1;
      it.gap_after = 10;
      stream.script.push_back(it);

      // Wait for a full ROB with every entry but the divide done
      marks = '{33100 + r};
      retire_wait_held(33000 + r, marks, 1500, div);
      full_done = 0;
      for (int waited = 0; waited < 200 && !aborted && div != null && !full_done; waited++) begin
        full_done = int'(vif.probe_rob_free_rn1) == 0 &&
            model.kept.size() - model.rtl_retired >= ROB_ENTRIES;
        for (int i = model.rtl_retired + 1; i < model.rtl_retired + ROB_ENTRIES && full_done; i++)
        if (!model.kept[i].completed) full_done = 0;
        if (!full_done) retire_tick();
      end
      if (div == null || !full_done) begin
        log.fail($sformatf("round %0d: no full ROB of done entries behind the held divide (%0d in flight)",
                           r, model.kept.size() - model.rtl_retired));
        exec.hold_mark.delete(33000 + r);
        wait_retired(33300 + r, 3000);
        continue;
      end
      if (model.kept[model.rtl_retired].mark != 33000 + r ||
          model.kept[model.rtl_retired+ROB_ENTRIES-1].mark != 33100 + r)
        log.fail($sformatf("round %0d: the full ROB runs from %s to %s, expected the divide to the last branch",
                           r, model.kept[model.rtl_retired].name(),
                           model.kept[model.rtl_retired+ROB_ENTRIES-1].name()));
      reached++;
      log.note($sformatf("round %0d: ROB full with %0d entries behind the held divide, regions of %0d",
                         r, ROB_ENTRIES - 1, length));

      // Release the divide: the whole ROB must retire
      exec.hold_mark.delete(33000 + r);
      for (int waited = 0; waited < 400 && !aborted && !mark_retired(33100 + r); waited++)
        retire_tick();
      if (!mark_retired(33100 + r))
        log.fail($sformatf("round %0d: the full ROB of done regions did not retire in 400 cycles after the release (%0d in flight)",
                           r, model.kept.size()));
      else log.note($sformatf("round %0d: full ROB retired by %0d", r, cycle));
      wait_retired(33300 + r, 1000);
    end
    drain(3000);
    $display("RESULT retire_full_rob: %0d of %0d rounds filled the ROB with done regions behind a held divide",
             reached, rounds);
    if (reached != rounds)
      log.fail($sformatf("coverage: %0d of %0d rounds reached a full ROB of done regions", reached, rounds));
  endtask
