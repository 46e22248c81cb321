// Corner-case tests and the recovery storm counts

  //--------------------------------------------------------------------------
  // Stage view at the probe points
  //--------------------------------------------------------------------------

  bit corner_on;

  // AR register rebuilt from RN2 firing, AR advance and restores
  spk_tb_uop ar_uop[DEC_WIDTH];

  // Probe values of the previous cycle
  spk_tb_uop rn2_last[DEC_WIDTH];
  bit rn2_fire_last;
  bit rn2_ckpt_last;
  bit conflict_last;
  logic [DEC_WIDTH-1:0] adv_last;
  restore_t restore_last;
  logic [CKPT_W-1:0] committed_last;
  int lq_owed_last;
  int sq_owed_last;

  // Held producer of a directed case, released when its consumer reaches a stage
  int hold_producer;
  int hold_consumer;
  string hold_stage;
  longint hold_release_cycle;

  // Destination of each micro-op as RN2 showed it, for the writer banks of wq_full_burst
  ptag_t rn2_dst[longint unsigned];
  logic [PREG_W-1:0] rn2_prev[longint unsigned];

  // Modelled write-queue occupancy per bank
  int wq_int[NUM_BANKS];
  int wq_fp[NUM_BANKS];
  int wq_peak;

  // Corner-case counts
  longint wb_in_ar;
  longint wb_in_rr;
  longint mp_ckpt_conflict;
  longint mp_ckpt_conflict_held;
  longint replay_committed_probe;
  longint filter_same_cycle;
  longint filter_next_cycle;
  longint burst_to_full;
  longint burst_at_zero_room;
  longint burst_any;

  // Restores won by each event kind, and the backpressure seen
  longint storm_wins[string];
  longint port_bp_cycles;
  longint commit_bp_cycles;
  longint credit_hold_cycles;

  function spk_tb_uop uop_of_ftag(logic [FTAG_W-1:0] ftag);
    if (model.by_ftag.exists(tag_t'(ftag))) return model.by_ftag[tag_t'(ftag)];
    return null;
  endfunction

  function spk_tb_uop uop_of_rob(rob_id_t rob);
    int i;
    i = model.cut_of(rob);
    if (i < model.kept.size() && model.kept[i].rob == rob) return model.kept[i];
    return null;
  endfunction

  function bit consumes(spk_tb_uop c, spk_tb_uop p);
    if (c == null || p == null) return 1'b0;
    foreach (c.prod[i]) if (c.prod[i] == p) return 1'b1;
    return 1'b0;
  endfunction

  function bit rn2_fires();
    bit any;
    any = 0;
    for (int s = 0; s < DEC_WIDTH; s++) if (vif.probe_group_rn2[s].valid) any = 1;
    return any && !vif.probe_stall_rn2 && !vif.probe_restore_rs.valid;
  endfunction

  function bit rn2_has_ckpt();
    for (int s = 0; s < DEC_WIDTH; s++)
    if (vif.probe_group_rn2[s].valid && vif.probe_group_rn2[s].ckpt_valid) return 1'b1;
    return 1'b0;
  endfunction

  // Follow the stages, count the corner cases and release held producers. Runs every cycle
  // before the execution models drive, so a release puts the result on its bus this cycle
  function void corner_observe();
    spk_tb_uop rn2_now[DEC_WIDTH];
    spk_tb_uop rr_now [DEC_WIDTH];
    if (!corner_on) return;

    // Check that the slots AR passed on last cycle are in the RR register now
    for (int s = 0; s < DEC_WIDTH; s++)
    if (!restore_last.valid && adv_last[s] && ar_uop[s] != null) begin
      if (!vif.probe_group_rr[s].valid || tag_t'(vif.probe_group_rr[s].ftag) != ftag_key(
              ar_uop[s].ftag
          ))
        log.fail($sformatf(
                 "%s advanced from AR slot %0d but is not in RR slot %0d", ar_uop[s].name(), s, s));
    end

    // Rebuild AR for this cycle
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (restore_last.valid) ar_uop[s] = null;
      else if (rn2_fire_last) begin
        if (ar_uop[s] != null && !adv_last[s])
          log.fail($sformatf("RN2 fired into AR while %s stayed in AR slot %0d", ar_uop[s].name(), s
                   ));
        ar_uop[s] = rn2_last[s];
      end else if (adv_last[s]) ar_uop[s] = null;
    end

    // Look up the micro-ops in RN2 and RR
    for (int s = 0; s < DEC_WIDTH; s++) begin
      rn2_now[s] = vif.probe_group_rn2[s].valid ? uop_of_ftag(vif.probe_group_rn2[s].ftag) : null;
      rr_now[s]  = vif.probe_group_rr[s].valid ? uop_of_ftag(vif.probe_group_rr[s].ftag) : null;
    end

    if (k.test == "wq_full_burst")
      for (int s = 0; s < DEC_WIDTH; s++)
      if (rn2_now[s] != null && rn2_now[s].mark != 0) begin
        rn2_dst[rn2_now[s].kseq]  = vif.probe_group_rn2[s].dst;
        rn2_prev[rn2_now[s].kseq] = vif.probe_group_rn2[s].prev;
      end

    count_wb_stage(rr_now);
    count_mp_stall();
    count_filter_ckpt(rn2_now);
    count_write_bursts();
    count_backpressure();
    release_held(rn2_now);

    // Keep this cycle's probe values for the next
    for (int s = 0; s < DEC_WIDTH; s++) rn2_last[s] = rn2_now[s];
    rn2_fire_last  = rn2_fires();
    rn2_ckpt_last  = rn2_has_ckpt();
    conflict_last  = vif.probe_conflict_ar;
    adv_last       = vif.probe_adv_ar;
    restore_last   = vif.probe_restore_rs;
    committed_last = vif.probe_committed_rt;
    lq_owed_last   = exec.lq_credit_owed;
    sq_owed_last   = exec.sq_credit_owed;
  endfunction

  // Producer in WB while its consumer is in AR or in the RR register
  function void count_wb_stage(spk_tb_uop rr_now[DEC_WIDTH]);
    for (int b = 0; b < NUM_BUSES; b++) begin
      result_t   r;
      spk_tb_uop p;
      r = b < NUM_INT_BUSES ? vif.probe_int_wb[b] : vif.probe_fp_wb[b-NUM_INT_BUSES];
      if (!r.valid) continue;
      p = uop_of_rob(r.rob);
      if (p == null) continue;
      for (int s = 0; s < DEC_WIDTH; s++) begin
        if (consumes(ar_uop[s], p)) begin
          wb_in_ar++;
          if (trace) log.note($sformatf("%s in WB, consumer %s in AR", p.name(), ar_uop[s].name()));
        end
        if (consumes(rr_now[s], p)) begin
          wb_in_rr++;
          if (trace) log.note($sformatf("%s in WB, consumer %s in RR", p.name(), rr_now[s].name()));
        end
      end
    end
  endfunction

  // Mispredict presented last cycle, while RN2 held a checkpoint and AR a bank conflict, and
  // expected to win the restore of this cycle
  function void count_mp_stall();
    if (mp_prev.size() == 0 || mp_prev_cycle != cycle - 1) return;
    if (!(mp_winner != null && mp_expect_cycle == cycle + 1)) return;
    if (!(rn2_ckpt_last && conflict_last)) return;
    mp_ckpt_conflict++;
    if (rn2_has_ckpt() && vif.probe_conflict_ar) mp_ckpt_conflict_held++;
    if (trace)
      log.note($sformatf(
               "mispredict of %s met an RN2 checkpoint and a bank conflict", mp_winner.name()));
  endfunction

  // A write whose register is named, at the end of the cycle, only by a checkpoint of RN2. The
  // writer is the held producer of filter_ckpt, and no region end lies between it and the
  // checkpoint
  function void count_filter_ckpt(spk_tb_uop rn2_now[DEC_WIDTH]);
    spk_tb_uop w;
    spk_tb_uop ckpt;
    int bus;
    bit same;
    if (k.test != "filter_ckpt" || hold_producer <= 0) return;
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
    if (w == null) return;
    ckpt = rn2_fires() ? ckpt_naming(rn2_now, w) : null;
    same = ckpt != null;
    if (!same && rn2_fire_last) ckpt = ckpt_naming(rn2_last, w);
    if (ckpt == null || !region_free(w, ckpt)) return;
    if (same) filter_same_cycle++;
    else filter_next_cycle++;
    log.note($sformatf(
             "%s writes p%0d in WB, named only by the checkpoint of %s taken %s, keep %0d",
             w.name(),
             w.ptag.idx,
             ckpt.name(),
             same ? "this cycle" : "last cycle",
             vif.probe_int_keep_wb[bus]
             ));
    if (!vif.probe_int_keep_wb[bus])
      log.fail($sformatf(
               "write of %s to p%0d filtered although the checkpoint of %s, taken %s, names it",
               w.name(),
               w.ptag.idx,
               ckpt.name(),
               same ? "in the same cycle" : "last cycle"
               ));
  endfunction

  // Find in a firing RN2 group a checkpoint younger than the writer, followed in the group by a
  // new mapping of the writer's logical register
  function spk_tb_uop ckpt_naming(spk_tb_uop group[DEC_WIDTH], spk_tb_uop w);
    spk_tb_uop ckpt;
    ckpt = null;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      spk_tb_uop u;
      u = group[s];
      if (u == null || u.kseq <= w.kseq) continue;
      if (ckpt != null && u.writes_reg() && u.dec.dst == w.dec.dst) return ckpt;
      if (ckpt == null && u.takes_ckpt()) ckpt = u;
    end
    return null;
  endfunction

  // Check that no region ends from the writer up to the checkpoint
  function bit region_free(spk_tb_uop w, spk_tb_uop ckpt);
    for (int i = model.index_of(w); i >= 0 && i < model.kept.size(); i++) begin
      if (model.kept[i] == ckpt) return 1'b1;
      if (model.kept[i].region_end) return 1'b0;
    end
    return 1'b0;
  endfunction

  // Model each write queue from the kept writes in WB and count bursts of three or more
  function void count_write_bursts();
    int arrive_int[NUM_BANKS];
    int arrive_fp [NUM_BANKS];
    foreach (arrive_int[b]) begin
      arrive_int[b] = 0;
      arrive_fp[b]  = 0;
    end
    for (int b = 0; b < NUM_INT_BUSES; b++)
    if (vif.probe_int_wb[b].valid && vif.probe_int_wb[b].dst.rclass == RC_INT &&
        vif.probe_int_keep_wb[b])
      arrive_int[preg_bank(vif.probe_int_wb[b].dst.idx)]++;
    for (int b = 0; b < NUM_FP_BUSES; b++)
    if (vif.probe_fp_wb[b].valid && vif.probe_fp_wb[b].dst.rclass == RC_FP &&
        vif.probe_fp_keep_wb[b])
      arrive_fp[preg_bank(vif.probe_fp_wb[b].dst.idx)]++;
    for (int b = 0; b < NUM_BANKS; b++) begin
      count_bank_burst("integer", b, arrive_int[b], int'(vif.spk_exe_int_room_wb[b]), wq_int[b]);
      count_bank_burst("FP", b, arrive_fp[b], int'(vif.spk_exe_fp_room_wb[b]), wq_fp[b]);
    end
  endfunction

  // Queued entries take the two write ports first, new results what is left, the rest queue
  function void count_bank_burst(string file, int bank, int arrivals, int room, inout int queued);
    int after;

    // The registered room never counts more than the entries left after last cycle's writes
    if (room > 8 - queued)
      log.fail($sformatf(
               "%s bank %0d: room %0d with %0d entries queued after the last cycle",
               file,
               bank,
               room,
               queued
               ));

    after = queued + arrivals - BANK_WRITE_PORTS;
    if (after < 0) after = 0;
    if (arrivals >= 3) begin
      burst_any++;
      if (after == 8) burst_to_full++;
      if (room == 0) burst_at_zero_room++;
      if (trace || after == 8)
        log.note($sformatf(
                 "%0d writes to %s bank %0d with %0d queued, %0d after, room %0d",
                 arrivals,
                 file,
                 bank,
                 queued,
                 after,
                 room
                 ));
    end
    if (after > 8)
      log.fail($sformatf(
               "%s bank %0d: %0d writes with %0d queued leave %0d, past the 8 entries",
               file,
               bank,
               arrivals,
               queued,
               after
               ));
    queued = after;
    if (queued > wq_peak) wq_peak = queued;
  endfunction

  function void count_backpressure();
    if (vif.exe_spk_ready_is != '1) port_bp_cycles++;
    if (vif.spk_lsu_commit_valid_rt && !vif.lsu_spk_commit_ready_rt) commit_bp_cycles++;
    if ((lq_owed_last > 0 || sq_owed_last > 0) && vif.lsu_spk_credit_rt == '0) credit_hold_cycles++;
  endfunction

  // Release the held producer when its consumer is about to enter the chosen stage
  function void release_held(spk_tb_uop rn2_now[DEC_WIDTH]);
    bit go;
    if (hold_producer <= 0 || !exec.hold_mark.exists(hold_producer)) return;
    go = 0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      spk_tb_uop head;
      head = null;
      if (s < int'(vif.probe_take_rn1) && vif.probe_head_rn1[s].valid)
        head = uop_of_ftag(vif.probe_head_rn1[s].ftag);

      // Consumer in RN2 enters AR next cycle, or fires from RN2 this cycle
      if ((hold_stage == "AR" || hold_stage == "RN2") && rn2_now[s] != null &&
          rn2_now[s].mark == hold_consumer && rn2_fires())
        go = 1;

      // Consumer in AR enters RR next cycle
      if (hold_stage == "RR" && ar_uop[s] != null && ar_uop[s].mark == hold_consumer &&
          vif.probe_adv_ar[s] && !vif.probe_restore_rs.valid)
        go = 1;

      // Consumer in RN1 enters RN2 next cycle
      if (hold_stage == "RN1" && head != null && head.mark == hold_consumer &&
          !vif.probe_restore_rs.valid)
        go = 1;
    end
    if (!go) return;
    exec.hold_mark.delete(hold_producer);
    hold_release_cycle = cycle;
    if (trace) log.note($sformatf("released mark %0d for stage %s", hold_producer, hold_stage));
  endfunction

  // Classify each flush by the event that won its restore
  function void storm_count_flush(flush_t fl, int cut);
    string kind;
    bit viol_here;
    bit to_committed;
    int settled;

    // The restore was decided in the cycle before, so leave out what retires in this cycle
    settled = model.rtl_retired;
    for (int i = 0; i < RET_WIDTH; i++) if (vif.probe_retire_rt[i].valid) settled--;
    to_committed = cut <= settled;
    viol_here = viol_live != null && viol_expect_cycle == cycle && !head_replay;
    case (fl.kind)
      RK_MISPREDICT: kind = "mispredict";
      RK_BOUND: kind = "mispredict of a branch without a checkpoint";
      RK_REPLAY:
      if (viol_here && viol_live_precise) kind = "precise report replayed in precise mode";
      else if (to_committed) kind = "replay to the committed checkpoint";
      else kind = "replay to a live checkpoint";
      RK_EXCEPTION:
      if (exception_cause(cut) != null && exception_cause(cut).precise_marked)
        kind = "precise report restoring the committed checkpoint";
      else kind = "exception";
      RK_TRAP: kind = "trap in precise mode";
      RK_INTERRUPT: kind = "interrupt";
      RK_SERIAL: kind = "serializing micro-op";
      default: kind = "unknown";
    endcase
    if (storm_wins.exists(kind)) storm_wins[kind]++;
    else storm_wins[kind] = 1;

    // Check that a replay to the committed checkpoint restored that slot
    if (fl.kind == RK_REPLAY && to_committed && corner_on) begin
      if (!restore_last.valid || restore_last.kind != RK_REPLAY)
        log.fail("replay flush without a replay restore in the cycle before");
      else if (!restore_last.retire_map && restore_last.slot != committed_last)
        log.fail($sformatf(
                 "replay to the committed checkpoint restored slot %0d, committed %0d",
                 restore_last.slot,
                 committed_last
                 ));
      else replay_committed_probe++;
    end
  endfunction

  // Restore kinds that the storm must see won, in report order
  function void storm_kinds(output string kinds[10]);
    kinds = '{
        "mispredict",
        "mispredict of a branch without a checkpoint",
        "replay to a live checkpoint",
        "replay to the committed checkpoint",
        "precise report restoring the committed checkpoint",
        "precise report replayed in precise mode",
        "exception",
        "trap in precise mode",
        "interrupt",
        "serializing micro-op"
    };
  endfunction

  function longint storm_won(string kind);
    return storm_wins.exists(kind) ? storm_wins[kind] : 0;
  endfunction

  // Run extra windows that favour each restore kind not won yet. The random
  // storm leaves a rare kind unwon at some seeds, so each window raises the
  // rates of the events that lead to the missing kinds and is repeated until
  // every kind has been won or the rounds run out.
  task storm_make_up();
    string kinds[10];
    int rounds;
    int window;
    int saved[9];
    int mix[5];
    longint dense_groups;
    longint dense_rn2;
    longint dense_slots;
    longint dense_restores;
    rounds = 8;
    window = 3000;
    storm_kinds(kinds);

    // Run two branch-dense windows at full width first, where most decode groups carry three or
    // more checkpoint takers, and count them as decode takes them and as RN2 fires them. Divides
    // behind the busy divider hold retire, so the slots run out and branches bind
    mix = '{k.w_branch, k.w_jalr, k.full_width, k.gap_pct, k.w_div};
    dense_groups = 0;
    dense_rn2 = 0;
    dense_slots = bound_by_slots;
    dense_restores = bound_restores;
    for (int dense = 1; dense <= 2 && !aborted; dense++) begin
      log.note($sformatf("storm: branch-dense window %0d of %0d cycles", dense, window));
      k.w_branch = 700;
      k.w_jalr = 60;
      k.full_width = 1;
      k.gap_pct = 2;
      k.w_div = 40;
      for (int n = 0; n < window && !aborted; n++) begin
        int takers;
        int ckpts;
        tick();
        takers = 0;
        ckpts = 0;
        for (int s = 0; s < DEC_WIDTH; s++) begin
          if (vif.dec_spk_group_dq.uop[s].valid &&
              class_takes_ckpt(vif.dec_spk_group_dq.uop[s].uclass))
            takers++;
          if (vif.probe_group_rn2[s].valid && vif.probe_group_rn2[s].ckpt_valid) ckpts++;
        end
        if (vif.dec_spk_valid_dq && vif.spk_dec_ready_dq && takers >= 3) dense_groups++;
        if (rn2_fires() && ckpts >= 3) dense_rn2++;
      end
      k.w_branch = mix[0];
      k.w_jalr = mix[1];
      k.full_width = mix[2];
      k.gap_pct = mix[3];
      k.w_div = mix[4];
    end
    dense_slots = bound_by_slots - dense_slots;
    dense_restores = bound_restores - dense_restores;
    $display(
        "RESULT storm branch-dense windows: %0d decode groups with three or more takers taken, %0d RN2 groups fired with three checkpoints",
        dense_groups, dense_rn2);
    $display(
        "RESULT storm branch-dense windows: %0d branches bound for want of a slot, %0d mispredicts restored from a bound checkpoint",
        dense_slots, dense_restores);
    need(dense_groups, "decode group with three or more checkpoint takers");
    if (MAX_CKPT_PER_GROUP >= 3) need(dense_rn2, "RN2 group firing three checkpoints");
    need(dense_slots, "branch bound for want of a slot in a branch-dense window");
    need(dense_restores, "mispredict restored from a bound checkpoint in a branch-dense window");
    saved = '{k.mp_pm, k.replay_pm, k.precise_pct, k.dec_fault_pm, k.exec_fault_pm, k.irq_gap,
              k.w_sys, k.w_branch, k.w_div};
    for (int round = 1; round <= rounds && !aborted; round++) begin
      string missing;
      missing = "";
      foreach (kinds[i])
      if (storm_won(kinds[i]) == 0) missing = {missing, missing == "" ? "" : ", ", kinds[i]};
      if (missing == "") break;
      log.note($sformatf("storm: window %0d of %0d cycles for %s", round, window, missing));

      // Raise the rates that lead to each missing kind
      foreach (kinds[i])
      if (storm_won(kinds[i]) == 0)
        case (i)
          0: k.mp_pm = 300;
          1: begin
            k.mp_pm = 300;
            k.w_branch = 700;
            k.w_div = 40;
          end
          2, 3: k.replay_pm = 200;
          4, 5: begin
            k.replay_pm   = 200;
            k.precise_pct = 100;
          end
          6: begin
            k.dec_fault_pm  = 10;
            k.exec_fault_pm = 20;
          end
          7: begin
            k.exec_fault_pm = 20;
            k.replay_pm     = 200;
            k.precise_pct   = 100;
          end
          8: begin
            k.irq_gap = 150;
            if (exec.irq_next < 0 || exec.irq_next > cycle + 150) exec.irq_next = cycle + 150;
          end
          9: k.w_sys = 12;
          default: ;
        endcase
      run_cycles(window);
      k.mp_pm = saved[0];
      k.replay_pm = saved[1];
      k.precise_pct = saved[2];
      k.dec_fault_pm = saved[3];
      k.exec_fault_pm = saved[4];
      k.irq_gap = saved[5];
      k.w_sys = saved[6];
      k.w_branch = saved[7];
      k.w_div = saved[8];
    end
  endtask

  function void storm_report();
    string kinds[10];
    storm_kinds(kinds);
    foreach (kinds[i]) begin
      longint n;
      n = storm_wins.exists(kinds[i]) ? storm_wins[kinds[i]] : 0;
      $display("RESULT restores won by %-50s %0d", kinds[i], n);
      need(n, {"restore won by ", kinds[i]});
    end
    if (storm_wins.exists("unknown")) log.fail("flush of an unknown kind");
    $display(
        "RESULT branches without a checkpoint: %0d bound by the group limit, %0d for want of a slot; %0d restored from their bound checkpoint, %0d of them the committed checkpoint or the retirement map",
        bound_by_group, bound_by_slots, bound_restores, bound_to_committed);
    $display(
        "RESULT backpressure cycles: port %0d, commit %0d, credit hold %0d; variable-latency results %0d",
        port_bp_cycles, commit_bp_cycles, credit_hold_cycles, exec.var_results);
    need(port_bp_cycles, "port backpressure");
    need(commit_bp_cycles, "commit backpressure");
    need(credit_hold_cycles, "credit hold");
  endfunction

  //--------------------------------------------------------------------------
  // Directed corner cases
  //--------------------------------------------------------------------------

  // Wait until a marked micro-op has retired
  task settle(int mark, int limit);
    int waited;
    waited = 0;
    while (!aborted && waited < limit && !mark_retired(
        mark
    )) begin
      tick();
      waited++;
    end
    if (!aborted && !mark_retired(mark))
      log.fail($sformatf("marked micro-op %0d did not retire in %0d cycles", mark, limit));
  endtask

  // Producer in WB while its consumer is in AR, then while it is in RR
  task test_wb_ar_rr();
    int rounds;
    longint ar_before;
    longint rr_before;
    int ar_rounds;
    int rr_rounds;
    rounds = 32;
    ar_rounds = 0;
    rr_rounds = 0;
    corner_on = 1;
    log.note("wb_ar_rr: a held divide released as its consumer enters AR or RR");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      bit fp;
      fp = r % 4 >= 2;
      hold_producer = 2000 + r;
      hold_consumer = 2100 + r;
      hold_stage = r % 2 == 0 ? "AR" : "RR";
      hold_release_cycle = -1;
      exec.hold_mark[hold_producer] = 1;
      ar_before = wb_in_ar;
      rr_before = wb_in_rr;

      // Divide first, then its consumer once the divide waits only for its release
      it = fp ? item(UC_FDIV, fr(1), fr(2), fr(5), hold_producer) :
          item(UC_DIV, xr(3), xr(4), xr(5), hold_producer);
      it.end_group = 1;
      it.gap_after = 40;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_ALU, xr(3), none(), xr(7), 0));
      it = fp ? item(UC_FPU, fr(5), fr(1), fr(6), hold_consumer) :
          item(UC_ALU, xr(5), xr(3), xr(6), hold_consumer);
      stream.script.push_back(it);
      it = item(UC_ALU, xr(4), none(), xr(8), 0);
      it.end_group = 1;
      stream.script.push_back(it);

      for (int waited = 0; waited < 400 && !aborted && hold_release_cycle < 0; waited++) tick();
      if (hold_release_cycle < 0) begin
        log.fail($sformatf("round %0d: the consumer never reached %s", r, hold_stage));
        exec.hold_mark.delete(hold_producer);
      end
      settle(hold_consumer, 2000);
      if (wb_in_ar > ar_before) ar_rounds++;
      if (wb_in_rr > rr_before) rr_rounds++;
      log.note($sformatf(
               "round %0d (%s, %s): released at %0d, WB with consumer in AR %0d, in RR %0d",
               r,
               fp ? string'("FP") : string'("integer"),
               hold_stage,
               hold_release_cycle,
               wb_in_ar - ar_before,
               wb_in_rr - rr_before
               ));
    end
    hold_producer = 0;
    drain(3000);
    $display(
        "RESULT wb_ar_rr: producer in WB with its consumer in AR %0d times (%0d rounds), in RR %0d times (%0d rounds)",
        wb_in_ar, ar_rounds, wb_in_rr, rr_rounds);
    need(wb_in_ar, "producer write-back with its consumer in AR");
    need(wb_in_rr, "producer write-back with its consumer in RR");
  endtask

  // Three registers of one bank, mapped by retired micro-ops, for reads that conflict in AR
  function bit same_bank_regs(output int regs[3]);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      int n;
      n = 0;
      for (int x = 3; x < 20 && n < 3; x++) begin
        spk_tb_uop a;
        a = model.arch[x];
        if (model.writers[x].size() != 0 || a.reset_state || !a.issued) continue;
        if (preg_bank(a.ptag.idx) == BANK_W'(bank)) begin
          regs[n] = x;
          n++;
        end
      end
      if (n == 3) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Group whose second slot conflicts with the first in one bank, with a branch behind it
  spk_tb_item group_buf[$];

  function void conflict_group(int regs[3]);
    spk_tb_item it;
    group_buf.delete();
    group_buf.push_back(item(UC_ALU, xr(regs[0]), xr(regs[1]), xr(20), 0));
    group_buf.push_back(item(UC_ALU, xr(regs[2]), xr(regs[0]), xr(21), 0));
    group_buf.push_back(item(UC_BRANCH, xr(2), xr(2), none(), 0));
    it = item(UC_ALU, xr(2), none(), xr(22), 0);
    it.end_group = 1;
    group_buf.push_back(it);
  endfunction

  // Mispredict presented while RN2 holds a checkpoint and AR a bank conflict
  task test_mp_ckpt_stall();
    int rounds;
    int regs[3];
    rounds = 60;
    corner_on = 1;
    log.note(
        "mp_ckpt_stall: mispredicts behind groups that conflict in one bank and take checkpoints");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    run_cycles(120);
    if (!same_bank_regs(regs)) begin
      log.fail("no three retired registers share a bank after the prologue");
      return;
    end
    log.note($sformatf(
             "x%0d, x%0d and x%0d share bank %0d",
             regs[0],
             regs[1],
             regs[2],
             preg_bank(
                 model.arch[regs[0]].ptag.idx
             )
             ));
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item branch;
      spk_tb_item it;
      int delay;
      delay = r % 4;

      // Delay the branch by a short chain, so it resolves at varying points of the conflict
      for (int n = 0; n < delay; n++)
      stream.script.push_back(item(UC_ALU, xr(23), none(), xr(23), 0));
      conflict_group(regs);
      foreach (group_buf[i]) stream.script.push_back(group_buf[i]);
      branch = item(UC_BRANCH, xr(23), xr(2), none(), 2200 + r);
      branch.force_mp = 1;
      for (int g = 0; g < 6; g++) begin
        conflict_group(regs);
        foreach (group_buf[i]) branch.wrong_path.push_back(group_buf[i]);
      end
      stream.script.push_back(branch);
      for (int g = 0; g < 3; g++) begin
        conflict_group(regs);
        foreach (group_buf[i]) stream.script.push_back(group_buf[i]);
      end
      it = item(UC_ALU, xr(2), none(), xr(24), 2300 + r);
      it.end_group = 1;
      it.gap_after = 6;
      stream.script.push_back(it);
      settle(2300 + r, 2000);
      if (r % 10 == 9)
        log.note($sformatf(
                 "round %0d: %0d mispredicts met a checkpoint in RN2 and a bank conflict",
                 r,
                 mp_ckpt_conflict
                 ));
    end
    drain(3000);
    $display(
        "RESULT mp_ckpt_stall: %0d winning mispredicts arrived with a checkpoint in RN2 and a bank conflict in AR, %0d of them still so in the restore cycle, %0d conflict cycles",
        mp_ckpt_conflict, mp_ckpt_conflict_held, all_conflict);
    need(mp_ckpt_conflict, "mispredict arriving with a checkpoint in RN2 and a bank conflict");
  endtask

  // Replay of a load whose bound checkpoint has become the committed checkpoint
  task test_replay_committed();
    int rounds;
    int committed;
    int live;
    rounds = 24;
    committed = 0;
    live = 0;
    corner_on = 1;
    log.note("replay_committed: a store held until the branch before its load has retired");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      longint unsigned addr;
      spk_tb_item it;
      spk_tb_uop branch;
      spk_tb_uop load;
      longint before_committed;
      longint before_live;
      int mode;
      bit released;
      mode = r % 3;
      addr = 64'h5000 + 64'(r) * 64;
      before_committed = storm_wins.exists("replay to the committed checkpoint") ?
          storm_wins["replay to the committed checkpoint"] : 0;
      before_live = storm_wins.exists("replay to a live checkpoint") ?
          storm_wins["replay to a live checkpoint"] : 0;

      // Branch closing the previous region, then a store, its load and a consumer
      it = item(UC_BRANCH, xr(2), xr(2), none(), 2400 + r);
      it.end_group = mode != 2;
      it.gap_after = mode == 0 ? 12 : 0;
      stream.script.push_back(it);
      stream.script.push_back(mem(UC_STORE, xr(10), xr(7), none(), addr, 2500 + r));
      exec.hold_mark[2500+r] = 1;
      stream.script.push_back(mem(UC_LOAD, xr(11), none(), xr(8), addr, 2600 + r));
      it = item(UC_ALU, xr(8), xr(2), xr(12), 2700 + r);
      it.end_group = 1;
      stream.script.push_back(it);

      // Release the store once the load ran: after the branch retired, at once, or as it retires
      released = 0;
      for (int waited = 0; waited < 1500 && !aborted && !released; waited++) begin
        tick();
        branch = null;
        load   = null;
        foreach (marked[i]) begin
          if (marked[i].mark == 2400 + r && !marked[i].squashed) branch = marked[i];
          if (marked[i].mark == 2600 + r && !marked[i].squashed) load = marked[i];
        end
        if (load == null || !load.ran || branch == null) continue;
        if (mode == 0 && !branch.retired) continue;
        if (mode == 2 && !(branch.rtl_retired || branch.retired)) continue;
        exec.hold_mark.delete(2500 + r);
        released = 1;
      end
      if (!released) begin
        log.fail($sformatf("round %0d: the load never ran", r));
        exec.hold_mark.delete(2500 + r);
      end
      settle(2700 + r, 2000);
      if (storm_wins.exists(
              "replay to the committed checkpoint"
          ) && storm_wins["replay to the committed checkpoint"] > before_committed)
        committed++;
      if (storm_wins.exists(
              "replay to a live checkpoint"
          ) && storm_wins["replay to a live checkpoint"] > before_live)
        live++;
      log.note($sformatf(
               "round %0d (release %s): %0d replays to the committed checkpoint so far",
               r,
               mode == 0 ? "after the branch retired" :
                         mode == 1 ? "once the load ran" : "as the branch retires",
               replay_committed_probe
               ));
    end
    drain(3000);
    $display(
        "RESULT replay_committed: %0d rounds replayed to the committed checkpoint (%0d confirmed at the restore probe), %0d to a live checkpoint",
        committed, replay_committed_probe, live);
    need(longint'(committed), "replay bound to the committed checkpoint");
    need(replay_committed_probe, "replay restore of the committed slot");
  endtask

  // Write whose register only a checkpoint taken in its WB cycle (or the cycle before) names
  task test_filter_ckpt();
    int rounds;
    rounds = 24;
    corner_on = 1;
    log.note(
        "filter_ckpt: a held divide written as the checkpoint that names its register is taken");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_item branch;
      hold_producer = 2800 + r;
      hold_consumer = 2900 + r;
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

      // The branch takes a checkpoint naming the divide's register, and its wrong path maps x5 anew
      branch = item(UC_BRANCH, xr(2), xr(3), none(), hold_consumer);
      branch.force_mp = 1;
      it = item(UC_ALU, xr(3), none(), xr(5), 0);
      branch.wrong_path.push_back(it);
      it = item(UC_ALU, xr(5), none(), xr(6), 0);
      it.end_group = 1;
      branch.wrong_path.push_back(it);
      stream.script.push_back(branch);

      // The correct path reads x5 from the file after the restore
      it = item(UC_ALU, xr(5), xr(2), xr(12), 3000 + r);
      it.end_group = 1;
      it.gap_after = 10;
      stream.script.push_back(it);

      for (int waited = 0; waited < 400 && !aborted && hold_release_cycle < 0; waited++) tick();
      if (hold_release_cycle < 0) begin
        log.fail($sformatf("round %0d: the branch never reached %s", r, hold_stage));
        exec.hold_mark.delete(hold_producer);
      end
      settle(3000 + r, 2000);
    end
    hold_producer = 0;
    drain(3000);
    $display(
        "RESULT filter_ckpt: %0d writes named only by a checkpoint of the same cycle, %0d by one of the cycle before",
        filter_same_cycle, filter_next_cycle);
    need(filter_same_cycle, "write named only by a checkpoint taken in its WB cycle");
    need(filter_next_cycle, "write named only by a checkpoint taken in the cycle before");
  endtask

  // Bank of the register that the speculative map names for a logical integer register
  function int map_bank(int x);
    spk_tb_uop u;
    if (model.writers[x].size() == 0) begin
      u = model.arch[x];
      if (u.reset_state) return x % NUM_BANKS;
      return int'(preg_bank(u.ptag.idx));
    end
    u = model.writers[x][$];
    if (rn2_dst.exists(u.kseq)) return int'(preg_bank(rn2_dst[u.kseq].idx));
    return -1;
  endfunction

  // Ports on which the ALU writers issued
  function string writer_ports(int mark);
    string hist;
    hist = "";
    for (int p = 0; p < int'(PORT_L0); p++) begin
      int n;
      n = 0;
      foreach (marked[i])
      if (marked[i].mark == mark && marked[i].issued && marked[i].port == p) n++;
      hist = {hist, $sformatf(" %0d", n)};
    end
    return hist;
  endfunction

  // Writer banks, as RN2 showed them
  function string writer_banks(int mark);
    string hist;
    hist = "";
    for (int b = 0; b < NUM_BANKS; b++) begin
      int n;
      n = 0;
      foreach (marked[i])
      if (marked[i].mark == mark && rn2_dst.exists(
              marked[i].kseq
          ) && preg_bank(
              rn2_dst[marked[i].kseq].idx
          ) == BANK_W'(b))
        n++;
      hist = {hist, $sformatf(" %0d", n)};
    end
    return hist;
  endfunction

  // Writers of one bank in two waves, each woken by its own held load, so that the queue of the
  // bank fills to 8 once in each of several rounds, emptying in between. Rename allocates in the bank with the fewest mapped
  // registers. A new mapping of x20 moves one mapping out of its old bank, which then has the
  // fewest, so a register mapped in that bank is written next: every later writer of it replaces
  // a mapping of its own bank and stays there
  task test_wq_full_burst();
    int rounds;
    int multi;
    rounds = 16;
    corner_on = 1;
    log.note("wq_full_burst: writers of one bank, one a group, woken in two waves by two loads");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_uop step;
      int old_bank;
      int target;
      int first;
      int second;
      int gap;
      bit queued;
      string hist;

      // Hold two loads that miss, one for each wave
      for (int w = 0; w < 2; w++) begin
        exec.hold_mark[3100+2*r+w] = 1;
        exec.miss_mark[3100+2*r+w] = 1;
        it = item(UC_LOAD, xr(3), none(), xr(21 + 2 * w), 3100 + 2 * r + w);
        it.end_group = 1;
        stream.script.push_back(it);
      end

      // Map x20 anew and find the bank it left
      it = item(UC_ALU, xr(2), none(), xr(20), 3150 + r);
      it.end_group = 1;
      stream.script.push_back(it);
      step = null;
      for (int waited = 0; waited < 200 && !aborted && step == null; waited++) begin
        pair_tick();
        foreach (marked[i])
        if (marked[i].mark == 3150 + r && rn2_prev.exists(marked[i].kseq)) step = marked[i];
      end
      if (step == null) begin
        log.fail($sformatf("round %0d: the new mapping of x20 never reached RN2", r));
        break;
      end
      old_bank = int'(preg_bank(rn2_prev[step.kseq]));
      target   = 20;
      for (int x = 19; x >= 3; x--) if (map_bank(x) == old_bank) target = x;

      // Rename one writer a group, the first wave on x21 and the second on x23. A branch behind
      // each writer names its register, so the write is kept
      first  = 8 + 2 * ((r / 2) % 2);
      second = 12;
      for (int n = 0; n < first + second; n++) begin
        stream.script.push_back(item(UC_ALU, n < first ? xr(21) : xr(23), xr(2), xr(target),
                                     n < first ? 3200 + r : 3250 + r));
        it = item(UC_BRANCH, xr(2), xr(2), none(), 0);
        it.end_group = 1;
        it.gap_after = 2;
        stream.script.push_back(it);
      end
      wait_queued(3200 + r, first, 300, queued);
      if (queued) wait_queued(3250 + r, second, 300, queued);
      if (!queued) log.fail($sformatf("round %0d: the writers were not all queued", r));
      hist = writer_banks(3200 + r);

      // Release the first wave, then the second up to two cycles later
      gap = r % 3;
      exec.hold_mark.delete(3100 + 2 * r);
      if (gap > 0) pair_cycles(gap);
      exec.hold_mark.delete(3100 + 2 * r + 1);
      pair_cycles(80);
      log.note($sformatf(
               "round %0d: x%0d written from bank %0d, %0d and %0d writers released %0d cycles apart, first wave per bank%s; %0d fills to 8 so far",
               r,
               target,
               old_bank,
               first,
               second,
               gap,
               hist,
               wave_fills.size()
               ));
    end
    pair_cycles(50);
    drain(3000);

    // Count the separate bursts that filled a queue
    multi = 0;
    foreach (wave_fills[i]) if (wave_fills[i] >= 2) multi++;
    $display(
        "RESULT wq_full_burst: %0d separate bursts filled a write queue to 8 (%0d after two or more waves of writes); %0d cycles of three or more writes to one bank, %0d at room 0, queue peak %0d",
        wave_fills.size(), multi, burst_any, burst_at_zero_room, wq_peak);
    if (wave_fills.size() < 2)
      log.fail($sformatf(
               "%0d separate bursts filled a write queue to 8, expected at least 2",
               wave_fills.size()
               ));
  endtask
