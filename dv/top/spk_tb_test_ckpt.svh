// Three checkpoints a group and precise-mode retire

  // Checkpoint of each micro-op as its RN2 group fired, by fetch tag
  int ckpt_slot[longint unsigned];
  int ckpt_bound[longint unsigned];
  int ckpt_rank[longint unsigned];
  int ckpt_takers[longint unsigned];
  spk_tb_uop ckpt_rn2_last[DEC_WIDTH];
  bit ckpt_fire_last;
  longint ckpt_groups3;

  // Knobs of the checkpoint and precise-retire tests
  function void configure_ckpt(string test);
    case (test)
      "ckpt3_mispredict", "ckpt3_filter": k.allow_mp = 1;
      "ckpt3_replay", "ckpt3_committed": begin
        k.addr_model   = 1;
        k.allow_replay = 1;
        k.load_miss_pm = 0;
      end
      "precise_retired_trap": begin
        k.allow_exc = 1;
      end
      "precise_retired_replay": begin
        k.addr_model    = 1;
        k.allow_replay  = 1;
        k.allow_exc     = 1;
        k.device_cycles = 4;
        k.load_miss_pm  = 0;
      end
      "irq_region_retire": begin
        k.allow_irq = 1;
        k.load_miss_pm = 0;
      end
      default: ;
    endcase
  endfunction

  // Record the checkpoints of the RN2 group that fires this cycle
  function void ckpt_observe();
    spk_tb_uop now[DEC_WIDTH];
    int takers;
    int rank;
    bit fires;
    fires  = rn2_fires();
    takers = 0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      now[s] = vif.probe_group_rn2[s].valid ? uop_of_ftag(vif.probe_group_rn2[s].ftag) : null;
      if (vif.probe_group_rn2[s].valid && vif.probe_group_rn2[s].ckpt_valid) takers++;
    end
    if (fires) begin
      rank = 0;
      for (int s = 0; s < DEC_WIDTH; s++)
      if (now[s] != null) begin
        ckpt_bound[now[s].ftag] = int'(vif.probe_group_rn2[s].bound);
        ckpt_takers[now[s].ftag] = takers;
        ckpt_rank[now[s].ftag] = 0;
        if (vif.probe_group_rn2[s].ckpt_valid) begin
          rank++;
          ckpt_rank[now[s].ftag] = rank;
          ckpt_slot[now[s].ftag] = int'(vif.probe_group_rn2[s].ckpt);
        end
      end
      if (takers >= 3) ckpt_groups3++;
    end
    for (int s = 0; s < DEC_WIDTH; s++) ckpt_rn2_last[s] = now[s];
    ckpt_fire_last = fires;
  endfunction

  task ckpt_tick();
    tick();
    ckpt_observe();
  endtask

  task ckpt_run(int n);
    for (int i = 0; i < n && !aborted; i++) ckpt_tick();
  endtask

  function spk_tb_uop newest_mark(int mark);
    spk_tb_uop found;
    found = null;
    foreach (marked[i]) if (marked[i].mark == mark) found = marked[i];
    return found;
  endfunction

  // Count the instances of a marked micro-op that a commit record named
  function int commits_of(int mark);
    int n;
    n = 0;
    foreach (marked[i]) if (marked[i].mark == mark && marked[i].retired) n++;
    return n;
  endfunction

  function void need_once(int mark, string what);
    int n;
    n = commits_of(mark);
    if (n != 1) log.fail($sformatf("%s (mark %0d) committed %0d times, expected once", what, mark, n));
  endfunction

  // Check that a micro-op has retired, by the retire slots or a commit record
  function bit has_retired(spk_tb_uop u);
    return u != null && !u.squashed && (u.rtl_retired || u.retired);
  endfunction

  // Count the checkpoint takers that RN1 takes from the decode-queue head this cycle
  function int rn1_takers();
    int n;
    n = 0;
    for (int s = 0; s < DEC_WIDTH; s++)
    if (s < int'(vif.probe_take_rn1) && vif.probe_head_rn1[s].valid &&
        class_takes_ckpt(vif.probe_head_rn1[s].uclass))
      n++;
    return n;
  endfunction

  function spk_tb_item branch_item(areg_t s0, int mark);
    return item(UC_BRANCH, s0, xr(2), none(), mark);
  endfunction

  // Three branches, each followed by a writer of x20, x21 or x22
  function void dense_group(output spk_tb_item group[6]);
    group[0] = branch_item(xr(2), 0);
    group[1] = item(UC_ALU, xr(2), none(), xr(20), 0);
    group[2] = branch_item(xr(2), 0);
    group[3] = item(UC_ALU, xr(20), none(), xr(21), 0);
    group[4] = branch_item(xr(2), 0);
    group[5] = item(UC_ALU, xr(21), none(), xr(22), 0);
    group[5].end_group = 1;
  endfunction

  //--------------------------------------------------------------------------
  // ckpt3_mispredict
  //--------------------------------------------------------------------------

  // A branch of a group that takes three checkpoints mispredicts while RN2 holds the next
  // group's checkpoint and AR a bank conflict. The branch is the first, second or third taker.
  // The restore cycle is counted apart, because RN2 and AR are emptied in it
  task test_ckpt3_mispredict();
    int rounds;
    int regs[3];
    longint restored3;
    longint arrive_hits;
    longint restore_hits;
    longint by_rank[4];
    rounds = 60;
    restored3 = 0;
    arrive_hits = 0;
    restore_hits = 0;
    foreach (by_rank[i]) by_rank[i] = 0;
    corner_on = 1;
    log.note("ckpt3_mispredict: a taker of a three-checkpoint group mispredicts behind conflicting groups");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    ckpt_run(120);
    if (!same_bank_regs(regs)) begin
      log.fail("no three retired registers share a bank after the prologue");
      return;
    end
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item group[6];
      spk_tb_item it;
      spk_tb_item branch;
      spk_tb_uop b;
      int delay;
      int rank;
      int at;
      bit presented;
      bit restored;
      delay = r % 4;
      rank  = (r / 4) % 3;
      at    = 2 * rank;

      // Delay the branch by a chain ending its own decode group
      for (int n = 0; n <= delay; n++) begin
        it = item(UC_ALU, xr(23), none(), xr(23), 0);
        it.end_group = n == delay;
        stream.script.push_back(it);
      end

      // The dense group up to the mispredicting taker; its wrong path holds the rest of the
      // group and conflicting groups with a branch each
      dense_group(group);
      branch = group[at];
      branch.uop.src[0] = xr(23);
      branch.mark = 10000 + r;
      branch.force_mp = 1;
      for (int s = 0; s < at; s++) stream.script.push_back(group[s]);
      stream.script.push_back(branch);
      dense_group(group);
      for (int s = at + 1; s < 6; s++) branch.wrong_path.push_back(group[s]);
      for (int g = 0; g < 6; g++) begin
        conflict_group(regs);
        foreach (group_buf[i]) branch.wrong_path.push_back(group_buf[i]);
      end

      // The correct path reads the registers that the restored checkpoint names
      stream.script.push_back(item(UC_ALU, xr(20), xr(21), xr(24), 10100 + r));
      it = item(UC_ALU, xr(22), xr(23), xr(25), 10200 + r);
      it.end_group = 1;
      stream.script.push_back(it);
      for (int g = 0; g < 3; g++) begin
        conflict_group(regs);
        foreach (group_buf[i]) stream.script.push_back(group_buf[i]);
      end
      it = item(UC_ALU, xr(2), none(), xr(26), 10300 + r);
      it.end_group = 1;
      it.gap_after = 6;
      stream.script.push_back(it);

      presented = 0;
      restored = 0;
      for (int waited = 0; waited < 2000 && !aborted && !mark_retired(10300 + r); waited++) begin
        ckpt_tick();
        b = newest_mark(10000 + r);
        if (b == null || b.squashed || !ckpt_slot.exists(b.ftag)) continue;

        // Mispredict arriving while RN2 holds a checkpoint and AR a conflict
        if (!presented && b.resolved && b.resolve_cycle == cycle) begin
          presented = 1;
          if (ckpt_takers[b.ftag] >= 3 && rn2_has_ckpt() && vif.probe_conflict_ar) arrive_hits++;
        end

        // The restore cycle names the taker's own slot
        if (!restored && presented && vif.probe_restore_rs.valid) begin
          restored = 1;
          if (vif.probe_restore_rs.kind != RK_MISPREDICT || vif.probe_restore_rs.retire_map ||
              int'(vif.probe_restore_rs.slot) != ckpt_slot[b.ftag])
            log.fail($sformatf(
                     "round %0d: restore %s of slot %0d (retirement map %0d), expected the mispredict of slot %0d taken by %s",
                     r,
                     vif.probe_restore_rs.kind.name(),
                     vif.probe_restore_rs.slot,
                     vif.probe_restore_rs.retire_map,
                     ckpt_slot[b.ftag],
                     b.name()
                     ));
          else if (ckpt_takers[b.ftag] >= 3) begin
            restored3++;
            by_rank[ckpt_rank[b.ftag]]++;
            if (rn2_has_ckpt() && vif.probe_conflict_ar) restore_hits++;
          end
        end
      end
      if (!mark_retired(10300 + r)) log.fail($sformatf("round %0d did not retire", r));
      b = newest_mark(10000 + r);
      log.note($sformatf(
               "round %0d: taker %0d of %0d in its RN2 group, delay %0d; %0d restores of a three-checkpoint taker, %0d arrivals and %0d restores met a checkpoint in RN2 and a bank conflict",
               r,
               b != null && ckpt_rank.exists(b.ftag) ? ckpt_rank[b.ftag] : 0,
               b != null && ckpt_takers.exists(b.ftag) ? ckpt_takers[b.ftag] : 0,
               delay,
               restored3,
               arrive_hits,
               restore_hits
               ));
    end
    ckpt_run(40);
    drain(3000);
    $display(
        "RESULT ckpt3_mispredict: %0d groups fired with three checkpoints, %0d restores of a taker of such a group (first %0d, second %0d, third %0d), %0d mispredicts arrived and %0d restored with a checkpoint in RN2 and a bank conflict",
        ckpt_groups3, restored3, by_rank[1], by_rank[2], by_rank[3], arrive_hits, restore_hits);
    need(restored3, "mispredict restore of a taker of a three-checkpoint group");
    need(by_rank[3], "mispredict restore of the third checkpoint of a group");
    need(arrive_hits, "three-checkpoint mispredict arriving with a checkpoint in RN2 and a bank conflict");
  endtask

  //--------------------------------------------------------------------------
  // ckpt3_filter
  //--------------------------------------------------------------------------

  // Find the third taker of a fired group that is younger than the writer, with a new mapping of
  // the writer's register behind it in the same group
  function spk_tb_uop third_naming(spk_tb_uop group[DEC_WIDTH], spk_tb_uop w);
    spk_tb_uop third;
    spk_tb_uop first;
    int takers;
    third  = null;
    first  = null;
    takers = 0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      spk_tb_uop u;
      u = group[s];
      if (u == null) continue;
      if (u.takes_ckpt()) begin
        if (u.kseq < w.kseq) return null;
        takers++;
        if (takers == 1) first = u;
        if (takers == 3) third = u;
      end
      if (third != null && u != third && u.writes_reg() && u.dec.dst == w.dec.dst) begin
        if (!region_free(w, first)) return null;
        return third;
      end
    end
    return null;
  endfunction

  // A held divide writes x5 as the group that takes three checkpoints fires, or one cycle
  // later. The group maps x5 anew behind its third taker, so only its checkpoints name the
  // register. The third taker mispredicts and the correct path reads x5 from the file
  task test_ckpt3_filter();
    int rounds;
    longint same_cycle;
    longint next_cycle;
    longint reads;
    rounds = 24;
    same_cycle = 0;
    next_cycle = 0;
    reads = 0;
    corner_on = 1;
    log.note("ckpt3_filter: a held divide written as the third checkpoint of a group names its register");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_item third;
      bit seen;
      hold_producer = 10400 + r;
      hold_consumer = 10500 + r;
      hold_stage = r % 2 == 0 ? "RN1" : "RN2";
      hold_release_cycle = -1;
      exec.hold_mark[hold_producer] = 1;

      // Close the region before the divide
      it = item(UC_BRANCH, xr(2), xr(2), none(), 0);
      it.end_group = 1;
      it.gap_after = 12;
      stream.script.push_back(it);
      it = item(UC_DIV, xr(3), xr(4), xr(5), hold_producer);
      it.end_group = 1;
      it.gap_after = 40;
      stream.script.push_back(it);

      // Three takers, the third mispredicting, and x5 mapped anew on its wrong path
      stream.script.push_back(item(UC_BRANCH, xr(2), xr(3), none(), hold_consumer));
      stream.script.push_back(item(UC_BRANCH, xr(2), xr(3), none(), 0));
      third = item(UC_BRANCH, xr(2), xr(3), none(), 10600 + r);
      third.force_mp = 1;
      third.wrong_path.push_back(item(UC_ALU, xr(3), none(), xr(5), 0));
      it = item(UC_ALU, xr(5), none(), xr(6), 0);
      it.end_group = 1;
      third.wrong_path.push_back(it);
      stream.script.push_back(third);

      // The correct path reads x5 once the divide has been written
      it = item(UC_ALU, xr(5), xr(2), xr(12), 10700 + r);
      it.end_group = 1;
      it.gap_after = 10;
      stream.script.push_back(it);

      seen = 0;
      for (int waited = 0; waited < 2000 && !aborted && !mark_retired(10700 + r); waited++) begin
        spk_tb_uop w;
        spk_tb_uop named;
        spk_tb_uop group[DEC_WIDTH];
        int bus;
        bit same;
        bit fired_last;
        fired_last = ckpt_fire_last;
        for (int s = 0; s < DEC_WIDTH; s++) group[s] = ckpt_rn2_last[s];
        tick();

        // Find the divide's write in WB, then the group whose checkpoints name its register
        w   = null;
        bus = -1;
        for (int b = 0; b < NUM_INT_BUSES; b++)
        if (vif.probe_int_wb[b].valid) begin
          spk_tb_uop p;
          p = uop_of_rob(vif.probe_int_wb[b].rob);
          if (p != null && p.mark == hold_producer) begin
            w   = p;
            bus = b;
          end
        end
        named = null;
        same  = 0;
        if (w != null && rn2_fires()) begin
          spk_tb_uop now[DEC_WIDTH];
          for (int s = 0; s < DEC_WIDTH; s++)
          now[s] = vif.probe_group_rn2[s].valid ? uop_of_ftag(vif.probe_group_rn2[s].ftag) : null;
          named = third_naming(now, w);
          same  = named != null;
        end
        if (w != null && named == null && fired_last) named = third_naming(group, w);
        ckpt_observe();
        if (w == null || named == null || seen) continue;
        seen = 1;
        if (same) same_cycle++;
        else next_cycle++;
        log.note($sformatf(
                 "round %0d: %s writes p%0d in WB, named by the third checkpoint of %s taken %s, keep %0d",
                 r,
                 w.name(),
                 w.ptag.idx,
                 named.name(),
                 same ? "this cycle" : "last cycle",
                 vif.probe_int_keep_wb[bus]
                 ));
        if (!vif.probe_int_keep_wb[bus])
          log.fail($sformatf(
                   "write of %s to p%0d filtered although the third checkpoint, of %s, names it",
                   w.name(),
                   w.ptag.idx,
                   named.name()
                   ));
      end
      if (hold_release_cycle < 0) begin
        log.fail($sformatf("round %0d: the first taker never reached %s", r, hold_stage));
        exec.hold_mark.delete(hold_producer);
      end
      if (!mark_retired(10700 + r)) log.fail($sformatf("round %0d did not retire", r));
      begin
        spk_tb_uop reader;
        reader = newest_mark(10700 + r);
        if (reader != null && reader.retired && reader.prod[0] != null &&
            reader.prod[0].mark == hold_producer)
          reads++;
      end
    end
    hold_producer = 0;
    drain(3000);
    $display(
        "RESULT ckpt3_filter: %0d groups fired with three checkpoints, %0d writes named by the third checkpoint of the same cycle, %0d of the cycle before, %0d correct-path reads of the divide",
        ckpt_groups3, same_cycle, next_cycle, reads);
    need(same_cycle, "write named by the third checkpoint of a group taken in its WB cycle");
    need(next_cycle, "write named by the third checkpoint of a group taken in the cycle before");
    need(reads, "correct-path read of the written register after the restore");
  endtask

  //--------------------------------------------------------------------------
  // ckpt3_replay and ckpt3_committed
  //--------------------------------------------------------------------------

  // Follow a violation presented last cycle to its restore in this cycle. The restore must name
  // the slot the load is bound to: the checkpoint of its nearest older taker, or the committed
  // checkpoint when no region end lies between the ROB head and the load
  function void check_replay_restore(spk_tb_uop load, bit to_committed, spk_tb_uop taker);
    restore_t rs;
    logic [CKPT_W-1:0] committed;
    rs = vif.probe_restore_rs;
    committed = vif.probe_committed_rt;
    if (!rs.valid) begin
      log.fail($sformatf("violation on %s restored nothing in the next cycle", load.name()));
      return;
    end
    if (rs.kind != RK_REPLAY) return;
    if (to_committed) begin
      if (rs.retire_map || rs.slot != committed)
        log.fail($sformatf(
                 "replay of %s restored slot %0d (retirement map %0d), expected the committed slot %0d",
                 load.name(),
                 rs.slot,
                 rs.retire_map,
                 committed
                 ));
    end else if (taker == null || !ckpt_slot.exists(taker.ftag)) begin
      log.fail($sformatf("replay of %s has no older taker in the testbench", load.name()));
    end else if (rs.retire_map || int'(rs.slot) != ckpt_slot[taker.ftag]) begin
      log.fail($sformatf(
               "replay of %s restored slot %0d (retirement map %0d), expected slot %0d of %s",
               load.name(),
               rs.slot,
               rs.retire_map,
               ckpt_slot[taker.ftag],
               taker.name()
               ));
    end
  endfunction

  // Nearest older micro-op that ends a region, among those not yet retired
  function spk_tb_uop bound_taker(spk_tb_uop load);
    for (int i = model.index_of(load) - 1; i >= model.rtl_retired; i--)
    if (model.kept[i].region_end) return model.kept[i];
    return null;
  endfunction

  // A store held until its load ran reports the violation. The load sits behind the three
  // takers of one group, in that group or in the next
  task test_ckpt3_replay();
    int rounds;
    longint hits;
    longint replays;
    rounds = 24;
    hits = 0;
    replays = 0;
    corner_on = 1;
    log.note("ckpt3_replay: a replay of a load bound to the third checkpoint of a group");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      longint unsigned addr;
      spk_tb_item it;
      bit in_group;
      bit released;
      bit pending;
      spk_tb_uop load;
      spk_tb_uop taker;
      bit to_committed;
      in_group = r % 2 == 0;
      addr = 64'h6000 + 64'(r) * 64;

      // Retire the previous region, then the store, then the dense group and the load
      it = item(UC_BRANCH, xr(2), xr(2), none(), 0);
      it.end_group = 1;
      it.gap_after = 12;
      stream.script.push_back(it);
      it = mem(UC_STORE, xr(10), xr(7), none(), addr, 10800 + r);
      it.end_group = 1;
      exec.hold_mark[10800+r] = 1;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_BRANCH, xr(2), xr(2), none(), 0));
      stream.script.push_back(item(UC_BRANCH, xr(2), xr(2), none(), 0));
      it = item(UC_BRANCH, xr(2), xr(2), none(), 10900 + r);
      it.end_group = !in_group;
      stream.script.push_back(it);
      stream.script.push_back(mem(UC_LOAD, xr(11), none(), xr(8), addr, 11000 + r));
      stream.script.push_back(item(UC_ALU, xr(8), xr(2), xr(12), 0));
      it = item(UC_ALU, xr(2), none(), xr(13), 0);
      it.end_group = 1;
      stream.script.push_back(it);
      it = item(UC_BRANCH, xr(2), xr(12), none(), 11100 + r);
      it.end_group = 1;
      it.gap_after = 10;
      stream.script.push_back(it);

      released = 0;
      pending = 0;
      load = null;
      taker = null;
      to_committed = 0;
      for (int waited = 0; waited < 2000 && !aborted && !mark_retired(11100 + r); waited++) begin
        ckpt_tick();

        // Check the restore of the violation presented last cycle
        if (pending) begin
          pending = 0;
          check_replay_restore(load, to_committed, taker);
          if (vif.probe_restore_rs.valid && vif.probe_restore_rs.kind == RK_REPLAY) begin
            replays++;
            if (!to_committed && taker != null && taker.mark == 10900 + r &&
                ckpt_rank.exists(taker.ftag) && ckpt_rank[taker.ftag] == 3 &&
                ckpt_bound.exists(load.ftag) && ckpt_bound[load.ftag] == ckpt_slot[taker.ftag]) begin
              hits++;
              log.note($sformatf(
                       "round %0d: replay of %s restored slot %0d, the third checkpoint of its group (%s)",
                       r,
                       load.name(),
                       vif.probe_restore_rs.slot,
                       in_group ? "load in that group" : "load in the next group"
                       ));
            end
          end
        end

        // Note the violation presented this cycle
        if (exec.violation_now != null && exec.violation_now.mark == 11000 + r) begin
          load = exec.violation_now;
          taker = bound_taker(load);
          to_committed = taker == null;
          pending = 1;
          if (ckpt_bound.exists(load.ftag) && taker != null && ckpt_slot.exists(taker.ftag) &&
              ckpt_bound[load.ftag] != ckpt_slot[taker.ftag])
            log.fail($sformatf(
                     "%s entered RN2 bound to slot %0d, its nearest older taker %s took slot %0d",
                     load.name(),
                     ckpt_bound[load.ftag],
                     taker.name(),
                     ckpt_slot[taker.ftag]
                     ));
        end

        // Let the store go once the load has run
        if (!released) begin
          spk_tb_uop l;
          l = live_mark(11000 + r);
          if (l != null && l.ran) begin
            exec.hold_mark.delete(10800 + r);
            released = 1;
          end
        end
      end
      if (!released) exec.hold_mark.delete(10800 + r);
      if (!mark_retired(11100 + r)) log.fail($sformatf("round %0d did not retire", r));
      need_once(10800 + r, $sformatf("round %0d store", r));
    end
    drain(3000);
    $display(
        "RESULT ckpt3_replay: %0d groups fired with three checkpoints, %0d replays, %0d restored the third checkpoint of a group",
        ckpt_groups3, replays, hits);
    need(hits, "replay bound to the third checkpoint of a group");
  endtask

  // A load bound to the committed checkpoint is replayed in the cycle that RN2 fires a group
  // taking three checkpoints, or in the cycle before its restore. Branch-dense groups follow the
  // load, and the store is let go when RN1 takes a group with three takers
  task test_ckpt3_committed();
    int rounds;
    longint fired_hits;
    longint restore_hits;
    longint committed_replays;
    rounds = 32;
    fired_hits = 0;
    restore_hits = 0;
    committed_replays = 0;
    corner_on = 1;
    log.note("ckpt3_committed: a replay bound to the committed checkpoint while a group takes three checkpoints");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      longint unsigned addr;
      spk_tb_item it;
      spk_tb_item group[6];
      bit released;
      bit pending;
      int waited_ran;
      spk_tb_uop load;
      spk_tb_uop taker;
      bit to_committed;
      bit fired3;
      addr = 64'h7000 + 64'(r) * 64;

      // Retire a region end, then the store and its load in one open region
      it = item(UC_BRANCH, xr(2), xr(2), none(), 11200 + r);
      it.end_group = 1;
      it.gap_after = 16;
      stream.script.push_back(it);
      it = mem(UC_STORE, xr(10), xr(7), none(), addr, 11300 + r);
      exec.hold_mark[11300+r] = 1;
      stream.script.push_back(it);
      stream.script.push_back(mem(UC_LOAD, xr(11), none(), xr(8), addr, 11400 + r));
      it = item(UC_ALU, xr(8), xr(2), xr(12), 0);
      it.end_group = 1;
      stream.script.push_back(it);

      // Branch-dense groups behind the load
      for (int g = 0; g < 9; g++) begin
        dense_group(group);
        foreach (group[s]) stream.script.push_back(group[s]);
      end
      it = item(UC_ALU, xr(2), none(), xr(14), 11500 + r);
      it.end_group = 1;
      it.gap_after = 10;
      stream.script.push_back(it);

      released = 0;
      pending = 0;
      waited_ran = 0;
      load = null;
      taker = null;
      to_committed = 0;
      fired3 = 0;
      for (int waited = 0; waited < 3000 && !aborted && !mark_retired(11500 + r); waited++) begin
        ckpt_tick();

        // Check the restore of the violation presented last cycle
        if (pending) begin
          pending = 0;
          check_replay_restore(load, to_committed, taker);
          if (to_committed && vif.probe_restore_rs.valid &&
              vif.probe_restore_rs.kind == RK_REPLAY) begin
            committed_replays++;
            if (fired3) fired_hits++;
            if (rn2_has_ckpt() && ckpt_count_rn2() >= 3) restore_hits++;
            log.note($sformatf(
                     "round %0d: replay of %s restored the committed slot %0d, three checkpoints taken in the report cycle %0d, held in RN2 in the restore cycle %0d",
                     r,
                     load.name(),
                     vif.probe_restore_rs.slot,
                     fired3,
                     ckpt_count_rn2() >= 3
                     ));
          end
        end

        // Note the violation presented this cycle
        if (exec.violation_now != null && exec.violation_now.mark == 11400 + r) begin
          load = exec.violation_now;
          taker = bound_taker(load);
          to_committed = taker == null && exec.bound_to_committed(load);
          fired3 = rn2_fires() && ckpt_count_rn2() >= 3;
          pending = 1;
          if (!to_committed)
            log.note($sformatf("round %0d: %s is bound to a live checkpoint", r, load.name()));
        end

        // Let the store go when RN1 takes three takers, so RN2 fires them as the report arrives
        if (!released) begin
          spk_tb_uop l;
          spk_tb_uop b;
          l = live_mark(11400 + r);
          b = newest_mark(11200 + r);
          if (l != null && l.ran && has_retired(b)) begin
            waited_ran++;
            if (rn1_takers() >= 3 || waited_ran > 40) begin
              exec.hold_mark.delete(11300 + r);
              released = 1;
            end
          end
        end
      end
      if (!released) exec.hold_mark.delete(11300 + r);
      if (!mark_retired(11500 + r)) log.fail($sformatf("round %0d did not retire", r));
      need_once(11300 + r, $sformatf("round %0d store", r));
    end
    drain(3000);
    $display(
        "RESULT ckpt3_committed: %0d groups fired with three checkpoints, %0d replays restored the committed checkpoint, %0d of them reported as RN2 fired three checkpoints, %0d with three held in RN2 in the restore cycle",
        ckpt_groups3, committed_replays, fired_hits, restore_hits);
    need(committed_replays, "replay bound to the committed checkpoint");
    need(fired_hits, "replay to the committed checkpoint reported as RN2 takes three checkpoints");
  endtask

  function int ckpt_count_rn2();
    int n;
    n = 0;
    for (int s = 0; s < DEC_WIDTH; s++)
    if (vif.probe_group_rn2[s].valid && vif.probe_group_rn2[s].ckpt_valid) n++;
    return n;
  endfunction

  //--------------------------------------------------------------------------
  // precise_retired_trap
  //--------------------------------------------------------------------------

  // A faulting load enters precise mode through the committed checkpoint. Its rerun retires one
  // or two writers alone in the region before it traps at the head, so the retirement map names
  // registers that the committed checkpoint's allocation vector holds. The handler rewrites many
  // registers, so a register wrongly freed by the trap is handed out again while still mapped
  task test_precise_retired_trap();
    int rounds;
    int reached;
    int handler_reads;
    rounds = 12;
    reached = 0;
    handler_reads = 0;
    log.note("precise_retired_trap: a trap in precise mode after writers retired since the committed checkpoint");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      bit two;
      int flushes;
      longint exc_cycle;
      longint trap_cycle;
      two = r % 2 == 1;

      // Commit a checkpoint that maps x5 and x6
      stream.script.push_back(item(UC_ALU, xr(2), none(), xr(5), 0));
      stream.script.push_back(item(UC_ALU, xr(2), none(), xr(6), 0));
      it = item(UC_BRANCH, xr(2), xr(5), none(), 0);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);

      // Writers and the faulting load in the next region
      stream.script.push_back(item(UC_ALU, xr(10), xr(2), xr(5), 11600 + r));
      if (two) stream.script.push_back(item(UC_ALU, xr(5), none(), xr(6), 11700 + r));
      it = item(UC_LOAD, xr(11), none(), xr(9), 11800 + r);
      it.exec_fault = 1;
      it.cause = CAUSE_W'(5);
      it.end_group = 1;
      stream.script.push_back(it);

      // Handler: read both, rewrite many registers, read again
      it = item(UC_ALU, xr(5), xr(6), xr(12), 11900 + r);
      it.end_group = 1;
      stream.script.push_back(it);
      for (int n = 0; n < 18; n++) begin
        it = item(UC_ALU, xr(2), none(), xr(14 + n % 14), 0);
        it.end_group = n % 6 == 5;
        stream.script.push_back(it);
      end
      stream.script.push_back(item(UC_ALU, xr(5), xr(2), xr(13), 12000 + r));
      stream.script.push_back(item(UC_ALU, xr(6), xr(2), xr(29), 12000 + r));
      it = item(UC_BRANCH, xr(2), xr(13), none(), 12100 + r);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);

      flushes = flush_cycle_log.size();
      exc_cycle = -1;
      trap_cycle = -1;
      for (int waited = 0; waited < 3000 && !aborted && !mark_retired(12100 + r); waited++) begin
        tick();
        for (; flushes < flush_cycle_log.size(); flushes++) begin
          if (flush_kind_log[flushes] == RK_EXCEPTION && exc_cycle < 0)
            exc_cycle = flush_cycle_log[flushes];
          if (flush_kind_log[flushes] == RK_TRAP && exc_cycle >= 0 && trap_cycle < 0) begin
            spk_tb_uop writer;
            spk_tb_uop second;
            trap_cycle = flush_cycle_log[flushes];
            writer = null;
            second = null;
            foreach (marked[i]) begin
              if (marked[i].mark == 11600 + r && marked[i].accept_cycle > exc_cycle) writer = marked[i];
              if (marked[i].mark == 11700 + r && marked[i].accept_cycle > exc_cycle) second = marked[i];
            end

            // The rerun writer retired in precise mode, and its region had not ended
            if (has_retired(writer) && !writer.region_end && (!two || has_retired(second))) begin
              reached++;
              log.note($sformatf(
                       "round %0d: trap at %0d after %0d writers retired since the committed checkpoint",
                       r,
                       trap_cycle,
                       two ? 2 : 1
                       ));
            end else
              log.note($sformatf(
                       "round %0d: trap at %0d with the rerun writer %s",
                       r,
                       trap_cycle,
                       writer == null ? "missing" : has_retired(writer) ? "retired" : "not retired"
                       ));
          end
        end
      end
      if (!mark_retired(12100 + r)) log.fail($sformatf("round %0d did not retire", r));
      if (exc_cycle < 0) log.fail($sformatf("round %0d: the faulting load caused no exception", r));
      if (trap_cycle < 0) log.fail($sformatf("round %0d: no trap in precise mode", r));
      need_once(11600 + r, $sformatf("round %0d writer", r));
      if (two) need_once(11700 + r, $sformatf("round %0d second writer", r));
      if (commits_of(11800 + r) != 0) log.fail($sformatf("round %0d: the faulting load retired", r));

      // The handler must read the rerun writers' values
      foreach (marked[i])
      if ((marked[i].mark == 11900 + r || marked[i].mark == 12000 + r) && marked[i].retired) begin
        spk_tb_uop p;
        p = marked[i].prod[0];
        handler_reads++;
        if (p == null || !(p.mark == 11600 + r || p.mark == 11700 + r || !two && p.mark == 0))
          log.fail($sformatf("round %0d: %s does not read the rerun writer", r, marked[i].name()));
      end
    end
    drain(3000);
    $display(
        "RESULT precise_retired_trap: %0d of %0d traps came after a retire since the committed checkpoint, %0d handler reads checked",
        reached, rounds, handler_reads);
    need(longint'(reached), "trap in precise mode after a retire since the committed checkpoint");
  endtask

  //--------------------------------------------------------------------------
  // precise_retired_replay
  //--------------------------------------------------------------------------

  // A device read enters precise mode. The read and a writer retire, then a store
  // finds a violation on a younger load of the same region, bound to the committed checkpoint.
  // The violation marks the load, and once the load is the oldest micro-op the retirement map
  // is restored from it. The restore must rewrite the committed checkpoint, because the writer
  // retired after that checkpoint
  task test_precise_retired_replay();
    int rounds;
    int reached;
    rounds = 10;
    reached = 0;
    log.note("precise_retired_replay: a replay to the committed checkpoint after retires in precise mode");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      longint unsigned addr;
      spk_tb_item it;
      bit released;
      bit pending;
      spk_tb_uop load;
      int retired_ahead;
      longint report;
      addr = 64'h8000 + 64'(r) * 64;

      // Commit a checkpoint, then the device read, a writer, the store and the load
      it = item(UC_BRANCH, xr(2), xr(2), none(), 0);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);
      it = item(UC_LOAD, xr(11), none(), xr(15), 12200 + r);
      it.device = 1;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_ALU, xr(10), xr(2), xr(5), 12300 + r));
      it = mem(UC_STORE, xr(10), xr(7), none(), addr, 12400 + r);
      exec.hold_mark[12400+r] = 1;
      stream.script.push_back(it);
      stream.script.push_back(mem(UC_LOAD, xr(11), none(), xr(8), addr, 12500 + r));
      it = item(UC_ALU, xr(8), xr(5), xr(12), 12600 + r);
      it.end_group = 1;
      stream.script.push_back(it);
      it = item(UC_BRANCH, xr(2), xr(12), none(), 12700 + r);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);

      released = 0;
      pending = 0;
      load = null;
      retired_ahead = 0;
      report = -1;
      for (int waited = 0; waited < 3000 && !aborted && !mark_retired(12700 + r); waited++) begin
        tick();

        // Check the first restore after the report. It must wait for the load to reach the ROB
        // head and then restore the retirement map from the load
        if (pending && vif.probe_restore_rs.valid) begin
          pending = 0;
          if (vif.probe_restore_rs.kind != RK_REPLAY)
            log.fail($sformatf("round %0d: violation on %s in precise mode restored as %s", r,
                               load.name(), vif.probe_restore_rs.kind.name()));
          else if (!vif.probe_restore_rs.retire_map)
            log.fail($sformatf(
                     "round %0d: replay of %s in precise mode restored slot %0d, not the retirement map",
                     r,
                     load.name(),
                     vif.probe_restore_rs.slot
                     ));
          else if (vif.probe_restore_rs.flush_rob != load.rob || load.squashed ||
                   model.index_of(load) != model.rtl_retired)
            log.fail($sformatf(
                     "round %0d: replay in precise mode flushes from rob %0d.%0d, expected %s at the ROB head (%0d micro-ops ahead of it unretired)",
                     r,
                     vif.probe_restore_rs.flush_rob.wrap,
                     vif.probe_restore_rs.flush_rob.idx,
                     load.name(),
                     model.index_of(load) - model.rtl_retired
                     ));
          else begin
            if (retired_ahead > 0) reached++;
            log.note($sformatf(
                     "round %0d: violation on %s at %0d, %0d micro-ops retired since the committed checkpoint, retirement map restored at the ROB head at %0d",
                     r,
                     load.name(),
                     report,
                     retired_ahead,
                     cycle
                     ));
          end
        end
        if (pending && has_retired(load))
          log.fail($sformatf("round %0d: %s retired after the violation marked it", r, load.name()));

        // Note the violation, and the micro-ops of the region retired ahead of it
        if (exec.violation_now != null && exec.violation_now.mark == 12500 + r &&
            !exec.violation_precise && model.precise_mode) begin
          spk_tb_uop writer;
          load = exec.violation_now;
          writer = live_mark(12300 + r);
          if (!exec.bound_to_committed(load))
            log.fail($sformatf("round %0d: %s is not bound to the committed checkpoint", r,
                               load.name()));
          retired_ahead = has_retired(writer) && !writer.region_end ? 1 : 0;
          report = cycle;
          pending = 1;
        end

        // Let the store go once the writer has retired in precise mode and the load has run
        if (!released) begin
          spk_tb_uop l;
          spk_tb_uop w;
          l = live_mark(12500 + r);
          w = live_mark(12300 + r);
          if (l != null && l.ran && has_retired(w) && model.precise_mode) begin
            exec.hold_mark.delete(12400 + r);
            released = 1;
          end
        end
      end
      if (!released) begin
        log.fail($sformatf("round %0d: the writer never retired in precise mode behind a run load", r));
        exec.hold_mark.delete(12400 + r);
      end
      if (report < 0) log.fail($sformatf("round %0d: no violation on the load in precise mode", r));
      else if (pending)
        log.fail($sformatf("round %0d: the violation at %0d was never restored", r, report));
      if (!mark_retired(12700 + r)) log.fail($sformatf("round %0d did not retire", r));
      need_once(12200 + r, $sformatf("round %0d device read", r));
      need_once(12300 + r, $sformatf("round %0d writer", r));
      need_once(12400 + r, $sformatf("round %0d store", r));
      need_once(12500 + r, $sformatf("round %0d load", r));
      need_once(12600 + r, $sformatf("round %0d reader", r));
      if (!exec.device_access.exists(12200 + r) || exec.device_access[12200+r] != 1)
        log.fail($sformatf(
                 "round %0d: device read performed %0d times",
                 r,
                 exec.device_access.exists(12200 + r) ? exec.device_access[12200+r] : 0
                 ));
    end
    drain(3000);
    $display(
        "RESULT precise_retired_replay: %0d of %0d marked loads restored the retirement map at the ROB head after a retire in precise mode",
        reached, rounds);
    if (reached != rounds)
      log.fail($sformatf(
               "%0d of %0d rounds restored a marked load at the ROB head after a retire in precise mode",
               reached,
               rounds
               ));
  endtask

  //--------------------------------------------------------------------------
  // irq_region_retire
  //--------------------------------------------------------------------------

  // Latest result or report among the micro-ops from the ROB head up to the first region end,
  // or -1 when one has not completed
  function longint head_region_done(output int size, output string waiting);
    longint last;
    last = -1;
    size = 0;
    waiting = "no region end in the ROB";
    for (int i = model.rtl_retired; i < model.kept.size(); i++) begin
      spk_tb_uop u;
      u = model.kept[i];
      size++;
      if (!u.completed || u.result_cycle < 0) begin
        waiting = {"waiting on ", u.name()};
        return -1;
      end
      if (u.result_cycle > last) last = u.result_cycle;
      if (u.region_end) return last;
    end
    return -1;
  endfunction

  // Latest completion from one kept micro-op to another, or -1 while one has not completed
  function longint range_done(spk_tb_uop first, spk_tb_uop last);
    longint done;
    int from;
    int to;
    from = model.index_of(first);
    to   = model.index_of(last);
    if (from < 0 || to < from || to >= model.kept.size()) return -1;
    done = -1;
    for (int i = from; i <= to; i++) begin
      if (!model.kept[i].completed || model.kept[i].result_cycle < 0) return -1;
      if (model.kept[i].result_cycle > done) done = model.kept[i].result_cycle;
    end
    return done;
  endfunction

  // A region with a store waits on a held divide. Calibration rounds measure how soon a
  // completed region retires. The other rounds raise the interrupt a swept number of cycles after
  // the release, so that it is accepted as the region becomes ready to retire
  task test_irq_region_retire();
    int rounds;
    int calibrate;
    longint ready_latency;
    longint reached;
    longint taken;
    rounds = 40;
    calibrate = 4;
    ready_latency = -1;
    reached = 0;
    taken = 0;
    log.note("irq_region_retire: an interrupt accepted as a complete region with a store is ready to retire");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      longint unsigned addr;
      spk_tb_item it;
      spk_tb_uop div;
      longint release_cycle;
      longint raise_cycle;
      longint done_cycle;
      int delay;
      bit irq_round;
      bit calibrated;
      irq_round = r >= calibrate;
      delay = (r - calibrate) % 12;
      addr = 64'h9000 + 64'(r) * 64;

      // Close the previous region, then the held region with its store, then a second region
      it = item(UC_BRANCH, xr(2), xr(2), none(), 0);
      it.end_group = 1;
      it.gap_after = 12;
      stream.script.push_back(it);
      exec.hold_mark[12800+r] = 1;
      stream.script.push_back(item(UC_DIV, xr(3), xr(4), xr(5), 12800 + r));
      stream.script.push_back(mem(UC_STORE, xr(10), xr(7), none(), addr, 12900 + r));
      stream.script.push_back(item(UC_ALU, xr(5), xr(2), xr(6), 0));
      it = item(UC_BRANCH, xr(2), xr(2), none(), 13000 + r);
      it.end_group = 1;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_ALU, xr(2), none(), xr(7), 0));
      stream.script.push_back(mem(UC_STORE, xr(10), xr(7), none(), addr + 8, 13100 + r));
      it = item(UC_BRANCH, xr(2), xr(7), none(), 13200 + r);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);

      // Wait until the store has completed and the divide waits only for its release, so that
      // its result follows the release by one cycle
      div = null;
      for (int waited = 0; waited < 400 && !aborted && div == null; waited++) begin
        spk_tb_uop d;
        spk_tb_uop s;
        tick();
        d = live_mark(12800 + r);
        s = live_mark(12900 + r);
        if (d != null && d.issued && d.due < cycle && s != null && s.completed) div = d;
      end
      if (div == null) begin
        log.fail($sformatf("round %0d: the held divide or its store never issued", r));
        exec.hold_mark.delete(12800 + r);
        continue;
      end
      run_cycles(4);
      exec.hold_mark.delete(12800 + r);
      release_cycle = cycle + 1;
      raise_cycle = -1;
      done_cycle = -1;
      calibrated = 0;
      for (int waited = 0; waited < 3000 && !aborted && !mark_retired(13200 + r); waited++) begin
        int size;
        longint done;
        string waiting;
        if (irq_round && raise_cycle < 0 && cycle + 1 >= release_cycle + longint'(delay)) begin
          exec.irq = 1'b1;
          raise_cycle = cycle + 1;
        end
        tick();

        // Measure the earliest retire of a completed region in the calibration rounds. The
        // completion is taken before the retire, because the commit record can name the
        // region in its retire cycle
        if (!irq_round && !calibrated) begin
          spk_tb_uop b;
          b = live_mark(13000 + r);
          if (b != null && has_retired(b)) begin
            calibrated = 1;
            if (done_cycle < 0) log.fail($sformatf("round %0d: region retired before it completed", r));
            else begin
              if (ready_latency < 0 || cycle - done_cycle < ready_latency)
                ready_latency = cycle - done_cycle;
              log.note($sformatf("round %0d: region completed at %0d retired at %0d", r,
                                 done_cycle, cycle));
            end
          end else if (b != null) done_cycle = range_done(div, b);
        end

        // Retire stops in every restore cycle
        if (vif.probe_restore_rs.valid && retire_slots() > 0)
          log.fail($sformatf("round %0d: micro-ops retire in a %s restore cycle", r,
                             vif.probe_restore_rs.kind.name()));

        // An interrupt restore while the head region is complete and due to retire
        if (vif.probe_restore_rs.valid && vif.probe_restore_rs.kind == RK_INTERRUPT) begin
          taken++;
          done = head_region_done(size, waiting);
          if (done >= 0 && ready_latency >= 0 && cycle >= done + ready_latency) begin
            reached++;
            log.note($sformatf(
                     "round %0d: interrupt restore at %0d, the head region of %0d micro-ops completed at %0d and was due to retire",
                     r,
                     cycle,
                     size,
                     done
                     ));
          end else
            log.note($sformatf(
                     "round %0d: interrupt raised at %0d, %0d cycles after the release, restored at %0d, head region %s",
                     r,
                     raise_cycle,
                     raise_cycle - release_cycle,
                     cycle,
                     done < 0 ? waiting : $sformatf("completed at %0d, not yet due", done)
                     ));
        end
      end
      exec.irq = 1'b0;
      if (!mark_retired(13200 + r)) log.fail($sformatf("round %0d did not retire", r));
      need_once(12900 + r, $sformatf("round %0d first store", r));
      need_once(13100 + r, $sformatf("round %0d second store", r));
      need_once(13000 + r, $sformatf("round %0d region end", r));
    end
    drain(3000);
    $display(
        "RESULT irq_region_retire: completed regions retired %0d cycles after their last result at the earliest, %0d interrupt restores, %0d with a complete head region due to retire",
        ready_latency, taken, reached);
    if (ready_latency < 0) log.fail("no calibration round measured the retire of a completed region");
    need(reached, "interrupt accepted as a complete region is due to retire");
  endtask
