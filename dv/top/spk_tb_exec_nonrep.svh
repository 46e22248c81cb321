// Device reads and the stores held back during them

  // Stores held back while lsu_spk_nonrep_rt is high, with the loads they must replay. The block
  // no longer needs the hold, so only the two tests that measure it turn it on
  bit device_hold;
  spk_tb_uop nonrep_store_q[$];
  spk_tb_uop nonrep_target_q[$];
  bit nonrep_precise_q[$];

  // Device reads by stream position, and the violations reported after a hold
  spk_tb_uop device_started[$];
  int device_pos_access[longint unsigned];
  spk_tb_uop nonrep_replayed[$];
  longint nonrep_replay_cycle[$];
  bit nonrep_marks[$];
  longint nonrep_holds;
  longint nonrep_reported;
  longint nonrep_dropped;
  longint device_flushed;

  // Check whether a replay of the load restores the committed checkpoint, that is, whether the
  // load has not retired and no region end lies between the oldest unretired micro-op and the
  // load. A load that the retire slots have shown, and no commit record has named yet, is left
  // out. Outside precise mode its region has retired, so the committed checkpoint is the one
  // that ends that region, younger than the load. In precise mode it lies behind the ROB head,
  // where every restore of the retirement map restarts
  function bit bound_to_committed(spk_tb_uop load);
    int index;
    index = model.index_of(load);
    if (index < model.rtl_retired || load.squashed) return 1'b0;
    for (int i = index - 1; i >= model.rtl_retired; i--) if (model.kept[i].region_end) return 1'b0;
    return 1'b1;
  endfunction

  // Keep a store waiting while an older device read has not started, where the test asks for it
  function bit behind_device(spk_tb_uop s);
    if (!k.device_store_wait) return 1'b0;
    foreach (held_q[i])
    if (held_q[i].device && !held_q[i].squashed && held_q[i].kseq < s.kseq) return 1'b1;
    return 1'b0;
  endfunction

  // Pick a younger load that ran and is bound to the committed checkpoint
  function spk_tb_uop committed_target(spk_tb_uop s);
    spk_tb_uop pick[$];
    foreach (loads_live[j])
    if (!loads_live[j].squashed && loads_live[j].ran && loads_live[j].kseq > s.kseq &&
        bound_to_committed(loads_live[j]))
      pick.push_back(loads_live[j]);
    if (pick.size() == 0) return null;
    return pick[$urandom%pick.size()];
  endfunction

  // Start a device read in precise mode once the commit port has named every older micro-op.
  // The retire slots run ahead of the commit port, and the retire of the first checkpoint after
  // the entry ends precise mode, so a read started on the slots could run outside it. The start
  // comes before the stores of the cycle, because the input is high from the cycle it starts
  function void start_device(longint cycle);
    if (device_uop != null || device_done != null || !vif.spk_lsu_precise_rt) return;
    foreach (held_q[i]) begin
      spk_tb_uop u;
      u = held_q[i];
      if (u.squashed || !u.device || model.index_of(u) != 0) continue;
      if (device_pos_access.exists(u.pos))
        log.fail($sformatf("device read %s started a second time", u.name()));
      u.ran = 1'b1;
      device_uop = u;
      device_end = cycle + longint'(k.device_cycles);
      nonrep = 1'b1;
      nonrep_rise.push_back(cycle);
      if (k.irq_on_access) irq = 1'b1;
      if (device_access.exists(u.mark)) device_access[u.mark]++;
      else device_access[u.mark] = 1;
      if (device_pos_access.exists(u.pos)) device_pos_access[u.pos]++;
      else device_pos_access[u.pos] = 1;
      device_started.push_back(u);
      held_q.delete(i);
      return;
    end
  endfunction

  // Present a store's completion, and the violation it found
  function void complete_store(spk_tb_uop s, spk_tb_uop target, bit precise, longint cycle,
                               inout report_t [NUM_REPORTS-1:0] rep, inout violation_t vio);
    rep[2] = '{
        valid: 1'b1,
        rob: s.rob,
        complete: 1'b1,
        exc_valid: s.exec_fault,
        exc_cause: s.exec_cause
    };
    s.completed = 1'b1;
    s.result_cycle = cycle;
    if (s.exec_fault) begin
      s.fault_reported = 1'b1;
      exec_faults++;
    end
    if (target == null) return;
    violation_now = target;
    violation_precise = precise;
    vio = '{valid: 1'b1, rob: target.rob, precise: precise};
    violations++;
    if (precise) precise_violations++;
    if (violations_at.exists(target.mark)) violations_at[target.mark]++;
    else violations_at[target.mark] = 1;
  endfunction

  // Hold back a store whose violation names a load bound to the committed checkpoint while the
  // input is high, where the test asks for it. Otherwise count the report, which the block must
  // defer until the load reaches the ROB head
  function bit hold_store(spk_tb_uop s, spk_tb_uop target, bit precise, longint cycle);
    if (!nonrep || target == null || !bound_to_committed(target)) return 1'b0;
    if (!device_hold) begin
      nonrep_reported++;
      return 1'b0;
    end
    nonrep_store_q.push_back(s);
    nonrep_target_q.push_back(target);
    nonrep_precise_q.push_back(precise);
    nonrep_holds++;
    if (model.trace)
      log.note($sformatf("hold %s with its violation on %s during a device read", s.name(),
                         target.name()));
    return 1'b1;
  endfunction

  // Report the oldest held store and its violation once the input is low
  function bit release_store(longint cycle, inout report_t [NUM_REPORTS-1:0] rep,
                             inout violation_t vio);
    spk_tb_uop s;
    spk_tb_uop target;
    bit precise;
    if (nonrep || nonrep_store_q.size() == 0) return 1'b0;
    s = nonrep_store_q.pop_front();
    target = nonrep_target_q.pop_front();
    precise = nonrep_precise_q.pop_front();
    if (target.squashed) begin
      nonrep_dropped++;
      target = null;
    end else begin
      nonrep_replayed.push_back(target);
      nonrep_replay_cycle.push_back(cycle);
      nonrep_marks.push_back(model.precise_mode && bound_to_committed(target));
    end
    complete_store(s, target, precise, cycle, rep, vio);
    return 1'b1;
  endfunction

  // Forget held stores that a flush squashed
  function void drop_held_stores();
    for (int i = nonrep_store_q.size() - 1; i >= 0; i--)
    if (nonrep_store_q[i].squashed) begin
      nonrep_store_q.delete(i);
      nonrep_target_q.delete(i);
      nonrep_precise_q.delete(i);
    end
  endfunction
