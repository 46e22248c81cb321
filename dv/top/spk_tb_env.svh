// Test environment and tests

typedef struct {
  longint cycle;
  bit interrupt;
  bit has_ftag;
  longint unsigned ftag;
  logic [CAUSE_W-1:0] cause;
} spk_tb_trap_t;

class spk_tb_env;
  virtual spk_tb_if vif;
  spk_tb_knobs k;
  spk_tb_log log;
  spk_tb_model model;
  spk_tb_stream stream;
  spk_tb_exec exec;
  spk_tb_perf perf;
  spk_tb_filter filter;
  longint cycle;
  longint unsigned ftag_base;
  bit replay_on;
  bit exc_on;
  bit irq_on;
  bit aborted;
  bit trace;

  // Group taken last cycle, classified once the flush of this cycle is known
  bit pend_valid;
  longint pend_cycle;
  bit pend_new_stream;
  spk_tb_uop pend_uops[$];
  bit discard;
  longint discard_flush_cycle;
  longint discarded;
  bit late_redirect_valid;
  longint unsigned late_restart;
  longint unsigned late_branch_pos;
  bit late_branch_valid;
  longint stale_taken_cycles[$];

  // Decode restart from the resolution ports: offered micro-ops by fetch tag, and the restore
  // point of the resolution followed last
  spk_tb_uop fetched[tag_t];
  spk_tb_uop fetched_full[longint unsigned];
  bit follow_valid;
  longint follow_cycle;
  longint unsigned follow_seq;
  spk_tb_uop ref_mp_win;
  longint unsigned ref_mp_start;
  longint follow_count;
  longint follow_dropped;
  longint bound_follow_count;

  // Loads marked by a violation in precise mode, restored once they reach the ROB head
  spk_tb_uop viol_marked[$];
  longint viol_marked_count;
  longint viol_marked_restored;
  longint viol_head_over_replay;
  bit head_replay;

  // Requests of the previous cycles and the flushes they must cause
  spk_tb_uop mp_prev[$];
  longint mp_prev_cycle;
  spk_tb_uop viol_prev;
  bit viol_prev_precise;
  longint viol_prev_cycle;
  spk_tb_uop mp_winner;
  longint mp_expect_cycle;
  longint unsigned mp_start;
  spk_tb_uop viol_live;
  bit viol_live_precise;
  longint unsigned viol_start;
  spk_tb_uop last_viol;
  longint last_viol_cycle;
  bit last_viol_precise;
  longint viol_expect_cycle;
  spk_tb_trap_t trap_expect[$];
  spk_tb_trap_t trap_seen[$];
  longint last_retire;
  int dec_ready_low_run;

  // Inputs and precise mode of the last cycles, index 0 for the previous cycle
  bit nonrep_hist[3];
  bit precise_hist[3];

  // Flushes of the directed tests
  longint flush_cycle_log[$];
  rkind_e flush_kind_log[$];
  longint unsigned flush_kseq_log[$];
  spk_tb_uop flush_first_log[$];
  bit flush_head_log[$];
  longint interrupt_cycles[$];
  longint irq_trap_cycles[$];
  longint nonrep_blocked_irq;

  // Marked micro-ops of directed tests
  spk_tb_uop marked[$];
  longint unsigned watch_pos;
  longint watch_accept;

  // Measurement window
  bit measure;
  longint m_cycles;
  longint m_renamed;
  longint m_retired;
  longint m_conflict;
  longint m_writes;
  longint m_filtered;
  longint m_src_total;
  longint m_src_ready;
  longint m_src_ready_rtl;
  longint m_entered_rn2;
  longint m_dec_ready_low;
  longint m_inflight;
  longint all_conflict;
  longint elim_taken;
  spk_tb_rate rate;

  // Coverage of the recovery corners
  longint flush_kind_count[8];
  longint cov_two_mp;
  longint cov_mp_ckpt_stall;
  longint cov_flushed_resolution;
  longint cov_flushed_mp_resolution;
  longint cov_replay_committed;

  // Branches renamed without a checkpoint, and the mispredicts restored from their bound one
  longint bound_by_group;
  longint bound_by_slots;
  longint bound_restores;
  longint bound_to_committed;
  logic [CKPT_W-1:0] slot_free_last;
  bit restore_near;
  longint precise_marks;
  longint precise_offers;
  longint precise_as_replay;
  longint precise_cycles;

  function new(virtual spk_tb_if vif_h);
    vif = vif_h;
    log = new();
    k = new();
    ftag_base = 1;
    watch_pos = '1;
    perf = new(vif, log);
    filter = new(vif, log);
  endfunction

  // Start a fresh model of an empty block
  function void fresh_state();
    model = new(log);
    model.trace = trace;
    stream = new(k, log, ftag_base);
    exec = new(vif, k, log, model);
    pend_valid = 0;
    pend_uops.delete();
    discard = 0;
    late_redirect_valid = 0;
    follow_valid = 0;
    fetched.delete();
    viol_marked.delete();
    mp_prev.delete();
    viol_prev = null;
    mp_winner = null;
    viol_live = null;
    trap_expect.delete();
    trap_seen.delete();
    foreach (nonrep_hist[i]) nonrep_hist[i] = 0;
    foreach (precise_hist[i]) precise_hist[i] = 0;
    last_retire = cycle;
    dec_ready_low_run = 0;
  endfunction

  function void drive_idle();
    vif.dec_spk_valid_dq = 1'b0;
    vif.dec_spk_group_dq = '0;
    vif.exe_spk_ready_is = '1;
    vif.exe_spk_div_ready_is = '1;
    vif.exe_spk_int_result_ex = '0;
    vif.exe_spk_fp_result_ex = '0;
    vif.bru_spk_resolve_ex = '0;
    vif.lsu_spk_violation_ex = '0;
    vif.exe_spk_report_ex = '0;
    vif.lsu_spk_credit_rt = '0;
    vif.lsu_spk_commit_ready_rt = 1'b1;
    vif.irq_spk_pending = 1'b0;
    vif.lsu_spk_nonrep_rt = 1'b0;
    vif.lsu_spk_cancel_ex = '0;
    vif.csr_spk_perf_req = '0;
  endfunction

  // Select the knobs of a test
  function bit configure(string test);
    k.test = test;
    case (test)
      "rand_stream": begin
        k.cycles = 50000;
        k.load_miss_pm = 0;
        k.stated_lat = 1;
        k.div_always_ready = 1;
        k.own_stream_rng = 1;
        k.dep_span = DEP_SPAN;
        if ($value$plusargs("DEP_SPAN=%d", k.dep_span))
          log.note($sformatf("dependence distances from 1 to %0d micro-ops", k.dep_span));
      end
      "same_reg": begin
        k.cycles   = 20000;
        k.int_only = 1;
        k.all_sp   = 1;
      end
      "redirect_storm", "redirect_replay", "redirect_exc", "redirect_irq": begin
        k.cycles = 30000;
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
        k.load_miss_pm = 100;
        if (test == "redirect_replay") replay_on = 1;
        if (test == "redirect_exc") exc_on = 1;
        if (test == "redirect_irq") irq_on = 1;
        if (test == "redirect_storm") begin
          replay_on = 1;
          exc_on = 1;
          irq_on = 1;
          corner_on = 1;
        end
        if (replay_on) begin
          k.replay_pm   = 60;
          k.precise_pct = 20;
        end
        if (exc_on) begin
          k.dec_fault_pm  = 3;
          k.exec_fault_pm = 6;
        end
        if (irq_on) k.irq_gap = 600;
      end
      "b2b_alu", "late_consumer", "steer_uneven", "mispredict_latency",
          "mispredict_latency_bound": ;
      "load_stress":                                                    configure_load_stress();
      "load_miss", "load_to_use": begin
        k.load_miss_pm = 0;
        k.allow_mp = test == "load_miss";
      end
      "replay_repeat": begin
        k.addr_model   = 1;
        k.allow_replay = 1;
      end
      "same_ckpt_tie": begin
        k.addr_model   = 1;
        k.allow_replay = 1;
        k.allow_mp     = 1;
      end
      "precise_drain": begin
        k.addr_model   = 1;
        k.drain_wait   = 1;
        k.allow_replay = 1;
        k.allow_exc    = 1;
      end
      "nonrep_irq": begin
        k.allow_replay  = 1;
        k.allow_exc     = 1;
        k.allow_irq     = 1;
        k.irq_on_access = 1;
      end
      "precise_trap_state": begin
        k.addr_model   = 1;
        k.allow_replay = 1;
        k.allow_exc    = 1;
        k.allow_irq    = 1;
      end
      "cosim": begin
        k.wp_mp_pm = 100;
        k.w_sys = 2;
        k.allow_mp = 1;
        k.port_bp_pct = 5;
        k.commit_bp_pct = 5;
      end
      "wb_ar_rr", "wq_full_burst":                                      ;
      "pair_bus", "pair_div", "pair_pick", "pair_f2i":                  ;
      "hist_ds_hold", "hist_filtered", "hist_mixed":                    k.load_miss_pm = 0;
      "hist_realloc", "hist_restore": begin
        k.load_miss_pm = 0;
        k.allow_mp = 1;
      end
      "div_b2b", "div_ready_low":                                       ;
      "mp_ckpt_stall", "filter_ckpt":                                   k.allow_mp = 1;
      "replay_committed": begin
        k.addr_model   = 1;
        k.allow_replay = 1;
      end
      "reset_mid", "reset_first": begin
        k.cycles = 3000;
        k.full_width = 0;
        k.mp_pm = 100;
        k.port_bp_pct = 5;
        k.commit_bp_pct = 5;
      end
      "perf_counters", "perf_reset", "perf_bound_lsq", "perf_move":     perf_configure();
      "ckpt3_mispredict", "ckpt3_filter", "ckpt3_replay", "ckpt3_committed",
          "precise_retired_trap", "precise_retired_replay", "irq_region_retire":
      configure_ckpt(test);
      "nonrep_store", "nonrep_random", "nonrep_rerun_branch":           configure_nonrep(test);
      "bound_group4", "bound_live", "bound_committed", "bound_precise", "bound_tie", "bound_late",
          "bound_trap", "bound_stale_restart":
      configure_bound(test);
      "bound_point_full":                                               configure_point(test);
      "retire_sys_younger", "retire_irq_two", "retire_full_rob":         configure_retire(test);
      "full_rob_flush":                                                 configure_full_rob();
      "restart_next_cycle", "restart_replay", "restart_own_bound", "nonrep_late_viol",
          "restart_head_replay":
      configure_restart(test);
      "precise_entry": begin
        k.allow_replay  = 1;
        k.allow_exc     = 1;
        k.allow_irq     = 1;
        k.device_cycles = 4;
      end
      "precise_busy", "precise_after_exc", "precise_two", "precise_irq": configure_precise(test);
      "idiom_read", "idiom_copy", "idiom_prev", "idiom_mispredict", "idiom_trap", "idiom_conflict",
          "idiom_ignored", "idiom_steer":
      configure_idiom(test);
      "move_x0", "move_read", "move_filter", "move_chain", "move_precise", "move_share":
      configure_move(test);
      "precise_sys_close": begin
        k.allow_replay  = 1;
        k.allow_exc     = 1;
        k.w_sys         = 1;
        k.device_cycles = 4;
      end
      "slot_reuse": begin
        k.cycles = 30000;
        k.mp_pm = 20;
        k.wp_mp_pm = 100;
        k.throwaway = 1;
        k.allow_replay = 1;
        k.irq_gap = 150;
        k.commit_bp_pct = 5;
        k.store_lat_max = 30;
      end
      default:                                                          return 0;
    endcase

    // Give the recovery tests and the wrong paths of cosim a share of idiom marks
    if (test inside {"redirect_storm", "redirect_replay", "redirect_exc", "redirect_irq",
                     "nonrep_random", "load_miss", "cosim"})
      k.idiom_pm = IDIOM_PM;
    k.idiom_insert = test == "load_miss";
    if ($value$plusargs("IDIOM_PM=%d", k.idiom_pm))
      log.note($sformatf("idiom marks on %0d per mille of random micro-ops", k.idiom_pm));
    return 1;
  endfunction

  //--------------------------------------------------------------------------
  // Per-cycle step
  //--------------------------------------------------------------------------

  task tick();
    @(negedge vif.clk);
    cycle++;
    log.cycle = cycle;
    step();
  endtask

  function void step();
    flush_t fl;
    trap_t tr;
    commit_t cm;
    bit cm_valid;
    bit dec_ready;

    fl = vif.spk_fe_flush_rs;
    tr = vif.spk_fe_trap_rs;
    cm = vif.spk_lsu_commit_rt;
    cm_valid = vif.spk_lsu_commit_valid_rt;
    dec_ready = vif.spk_dec_ready_dq;

    // Check that nothing moves in reset
    if (!vif.rst_n) begin
      if (dec_ready || vif.spk_exe_valid_ex != '0 || cm_valid || fl.valid || tr.valid)
        log.fail("a port is active while reset is asserted");
      drive_idle();
      filter.step(cycle);
      perf.step(cycle, model);
      return;
    end
    model.bury(cycle);
    model.taken_now = 0;

    // Follow retire, checkpoints and region closes at the probe points
    if (rate != null) rate.before_retire();
    model.note_retire(vif.probe_retire_rt, vif.probe_precise_rt);
    foreach (viol_marked[i])
    if (viol_marked[i].rtl_retired) begin
      log.fail($sformatf("%s retired after a violation marked it", viol_marked[i].name()));
      viol_marked.delete(i);
      break;
    end
    if (rate != null) rate.after_retire(cycle, measure);
    note_rename();
    check_const_rn1();
    if (rate != null && measure) rate.sample(cycle);
    if (rate != null) rate.note_ports(cycle);
    if (rate != null) rate.note_reads(cycle, measure);

    // Check the range of the bank room counts
    for (int b = 0; b < NUM_BANKS; b++)
    if (vif.spk_exe_int_room_wb[b] > 4'd8 || vif.spk_exe_fp_room_wb[b] > 4'd8)
      log.fail($sformatf("bank %0d room count above 8", b));

    // Apply the flush of the restore in the previous cycle
    if (mp_winner != null && mp_expect_cycle == cycle && !fl.valid)
      log.fail($sformatf(
               "mispredict of %s presented at %0d caused no flush", mp_winner.name(), cycle - 2));
    if (viol_live != null && viol_expect_cycle == cycle && !fl.valid)
      log.fail($sformatf(
               "violation for %s presented at %0d caused no flush", viol_live.name(), cycle - 2));
    if (follow_valid && follow_cycle == cycle - 2 && !fl.valid)
      log.fail($sformatf("decode restarted from a resolution presented at %0d, but no restore followed",
                         cycle - 2));
    if (fl.valid) handle_flush(fl);
    if (mp_expect_cycle <= cycle) mp_winner = null;
    if (viol_expect_cycle <= cycle) viol_live = null;

    // Follow the winning mispredict of the previous cycle from its restore cycle
    switch_decode();

    // Keep or discard the group taken in the previous cycle, then restart decode from the
    // resolutions of the previous cycle
    classify(fl);
    follow_resolution(fl);

    // Match traps with their flushes
    if (tr.valid && tr.interrupt) irq_trap_cycles.push_back(cycle);
    if (tr.valid)
      trap_seen.push_back('{cycle: cycle, interrupt: tr.interrupt, has_ftag: 1'b1,
                          ftag: longint'(tr.ftag), cause: tr.cause});
    match_traps();

    // Take the commit record
    exec.commit_ready = !(k.commit_bp_pct > 0 && int'($urandom % 100) < k.commit_bp_pct);
    vif.lsu_spk_commit_ready_rt = exec.commit_ready;
    if (cm_valid && exec.commit_ready) begin
      model.retire(cm, cycle);
      exec.lq_credit_owed += int'(cm.loads);
      exec.sq_credit_owed += int'(cm.stores);
      last_retire = cycle;
      if (measure) m_retired += longint'(cm.retired);
    end

    // Check and execute issued micro-ops
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!vif.spk_exe_valid_ex[p]) continue;
      if (!exec.ready_hist[2][p])
        log.fail($sformatf("port %0d presented a micro-op three cycles after ready was low", p));
      if (vif.spk_exe_kill_ex[p] && !exec.cancel_before(cycle))
        log.fail($sformatf("port %0d killed a micro-op without a cancel one or two cycles before", p
                 ));
      begin
        spk_tb_uop u;
        u = model.check_issue(p, vif.spk_exe_uop_ex[p], cycle, vif.spk_exe_kill_ex[p]);
        if (trace)
          log.note($sformatf(
                   "port %0d presents ftag %0d%s",
                   p,
                   vif.spk_exe_uop_ex[p].ctl.ftag,
                   vif.spk_exe_kill_ex[p] ? string'(" with a kill") : ""
                   ));
        if (u != null && u.dec.uclass inside {UC_BRANCH, UC_JALR} && u.rn2_cycle >= 0 &&
            vif.spk_exe_uop_ex[p].ctl.bound != u.bound)
          log.fail($sformatf(
                   "%s issued with bound %0d, but it entered RN2 %s",
                   u.name(),
                   vif.spk_exe_uop_ex[p].ctl.bound,
                   u.bound ? string'("without a checkpoint") : string'("with its own checkpoint")
                   ));
        if (u != null) exec.issue(u, p, vif.spk_exe_uop_ex[p], cycle);
      end
    end

    // Drive results, reports, resolutions and credits
    corner_observe();
    slot_observe();
    exec.drive(cycle);
    slot_events();
    if (exec.mp_now.size() > 1) cov_two_mp++;
    if (exec.mp_now.size() > 0 && mp_ckpt_stall()) cov_mp_ckpt_stall++;
    if (mp_prev.size() > 0 && mp_prev_cycle == cycle - 1 && mp_ckpt_stall()) cov_mp_ckpt_stall++;
    mp_prev = exec.mp_now;
    mp_prev_cycle = cycle;
    viol_prev = exec.violation_now;
    viol_prev_precise = exec.violation_precise;
    viol_prev_cycle = cycle;
    if (viol_prev != null) begin
      last_viol = viol_prev;
      last_viol_cycle = cycle;
      last_viol_precise = viol_prev_precise;
    end

    // Offer a decode group
    stream.step();
    vif.dec_spk_valid_dq = stream.offer_valid;
    vif.dec_spk_group_dq = stream.offer;
    if (stream.offer_valid && dec_ready) begin
      pend_valid = 1;
      pend_cycle = cycle;
      pend_new_stream = stream.offer.new_stream;
      pend_uops = stream.offer_uops;
      foreach (pend_uops[i]) fetched[ftag_key(pend_uops[i].ftag)] = pend_uops[i];
      foreach (pend_uops[i]) fetched_full[pend_uops[i].ftag] = pend_uops[i];
      while (fetched_full.size() > 4 << FTAG_W) begin
        longint unsigned oldest;
        void'(fetched_full.first(oldest));
        fetched_full.delete(oldest);
      end
      if (!stream.offer_throwaway)
        foreach (pend_uops[i]) if (pend_uops[i].pos == watch_pos) watch_accept = cycle;
      stream.taken();
    end else begin
      stream.end_cycle();
    end

    // Turn decode to the restart of this cycle's flush once the stale offer is out
    if (late_redirect_valid) begin
      if (pend_valid && pend_cycle == cycle) stale_taken_cycles.push_back(cycle);
      stream.redirect(late_restart);
      if (late_branch_valid) stream.correct(late_branch_pos);
      late_redirect_valid = 0;
      stream.hold_corrected = 0;
    end
    dec_ready_low_run = dec_ready ? 0 : dec_ready_low_run + 1;

    if (measure && !dec_ready) m_dec_ready_low++;
    if (measure) m_inflight += longint'(model.kept.size());

    // Keep the inputs and precise mode of this cycle for the next requests
    for (int i = 2; i > 0; i--) begin
      nonrep_hist[i]  = nonrep_hist[i-1];
      precise_hist[i] = precise_hist[i-1];
    end
    nonrep_hist[0]  = vif.lsu_spk_nonrep_rt;
    precise_hist[0] = vif.probe_precise_rt;

    // Count the measured figures at the probe points
    if (vif.spk_lsu_precise_rt) precise_cycles++;
    if (vif.probe_conflict_ar) all_conflict++;
    if (measure) begin
      m_cycles++;
      if (vif.probe_conflict_ar) m_conflict++;
      for (int b = 0; b < NUM_INT_BUSES; b++)
      if (vif.probe_int_wb[b].valid && vif.probe_int_wb[b].dst.rclass != RC_NONE) begin
        m_writes++;
        if (!vif.probe_int_keep_wb[b]) m_filtered++;
      end
      for (int b = 0; b < NUM_FP_BUSES; b++)
      if (vif.probe_fp_wb[b].valid && vif.probe_fp_wb[b].dst.rclass != RC_NONE) begin
        m_writes++;
        if (!vif.probe_fp_keep_wb[b]) m_filtered++;
      end
    end

    note_stages();
    slot_free_last = vif.probe_slot_free_rn1;
    restore_near = vif.probe_restore_rs.valid || fl.valid;

    // Watchdog
    if (model.kept.size() > 0 && cycle - last_retire > longint'(WATCHDOG_CYCLES)) begin
      log.fail($sformatf(
               "no retire for %0d cycles, oldest in flight %s (issued %0d, completed %0d)",
               WATCHDOG_CYCLES,
               model.kept[0].name(),
               model.kept[0].issued,
               model.kept[0].completed
               ));
      aborted = 1;
    end
    if (log.errors >= log.max_errors) aborted = 1;

    // Check filtered registers and follow the event counters
    filter.step(cycle);
    perf.step(cycle, model);
  endfunction

  // Time rename by the first cycle of each micro-op in RN2, and mark region ends
  function void note_rename();
    spk_tb_uop group[$];
    int slot[$];

    // Gather the group that RN1 took in the previous cycle
    for (int s = 0; s < DEC_WIDTH; s++)
    if (vif.probe_group_rn2[s].valid && model.by_ftag.exists(
            tag_t'(vif.probe_group_rn2[s].ftag)
        )) begin
      spk_tb_uop u;
      u = model.by_ftag[tag_t'(vif.probe_group_rn2[s].ftag)];
      if (u.rn2_cycle < 0) begin
        u.rn2_cycle  = cycle;
        u.rn_dst = vif.probe_group_rn2[s].dst;
        u.region_end = vif.probe_group_rn2[s].ckpt_valid;
        group.push_back(u);
        slot.push_back(s);
      end
    end

    // Decide its moves, then check each micro-op
    model.rename_group(group, cycle - 1);
    foreach (group[g]) begin
      spk_tb_uop u;
      int s;
      u = group[g];
      s = slot[g];
      check_elim(u, vif.probe_group_rn2[s]);
      if (u.move && exec.cosim != null) exec.cosim.moved(u);
      if (u.takes_ckpt() && !u.region_end && !u.squashed) note_bound(u, s);
      if (measure) m_entered_rn2++;
      count_ready(u, vif.probe_group_rn2[s], measure);
      if (trace && u.is_load())
        log.note($sformatf(
                 "%s in RN2, source p%0d ready %b, destination p%0d",
                 u.name(),
                 vif.probe_group_rn2[s].src[0].tag.idx,
                 vif.probe_group_rn2[s].src[0].ready,
                 vif.probe_group_rn2[s].dst.idx
                 ));
    end

    // A close ends the region at the youngest micro-op in the ROB
    if (vif.probe_close_rn2.valid)
      for (int i = model.kept.size() - 1; i >= 0; i--)
      if (model.kept[i].rn2_cycle >= 0 && model.kept[i].rn2_cycle < cycle) begin
        model.kept[i].region_end = 1'b1;
        break;
      end
  endfunction

  // Check the elimination that RN1 decided, and the constant that it gave the destination
  function void check_elim(spk_tb_uop u, ren_uop_t ren);
    if (ren.elim !== (u.elim || u.move))
      log.fail($sformatf(
               "%s entered RN2 with elim %b, the model %s it (idiom %s, index %0d)",
               u.name(),
               ren.elim,
               u.elim || u.move ? string'("eliminates") : string'("executes"),
               u.dec.idiom.kind.name(),
               u.dec.idiom.const_idx
               ));
    else if (u.move && ren.dst !== u.ptag)
      log.fail($sformatf(
               "%s entered RN2 as a move to %s p%0d, its source %s %0d has p%0d",
               u.name(),
               ren.dst.rclass.name(),
               ren.dst.idx,
               u.dec.src[0].rclass.name(),
               u.dec.src[0].idx,
               u.ptag.idx
               ));
    else if (u.move && ren.move !== !is_constant_tag(u.ptag))
      log.fail($sformatf("%s entered RN2 with move %b to %s p%0d", u.name(), ren.move,
                         ren.dst.rclass.name(), ren.dst.idx));
    else if (!u.move && ren.move)
      log.fail($sformatf("%s entered RN2 with move set, the model executes it", u.name()));
    else if (u.elim && ren.dst !== u.ptag)
      log.fail($sformatf(
               "%s entered RN2 with destination %s p%0d, expected constant p%0d",
               u.name(),
               ren.dst.rclass.name(),
               ren.dst.idx,
               u.ptag.idx
               ));
  endfunction

  // Check the eliminations that RN1 shows the counters against the slots that it takes
  function void check_const_rn1();
    logic [DEC_WIDTH-1:0] expected;
    expected = '0;
    for (int s = 0; s < DEC_WIDTH; s++)
    if (s < int'(vif.probe_take_rn1) && idiom_constant(vif.probe_head_rn1[s]) >= 0)
      expected[s] = 1'b1;
    if (vif.probe_const_rn1 !== expected)
      log.fail($sformatf(
               "rat_perf_const_rn1 is %b with %0d slots taken, the decode-queue head makes %b",
               vif.probe_const_rn1,
               vif.probe_take_rn1,
               expected
               ));
    elim_taken += longint'($countones(vif.probe_const_rn1));
  endfunction

  // Only a branch may go without its checkpoint, and only when its group has taken three or
  // when RN1 saw no more free slots than the older takers of its group
  function void note_bound(spk_tb_uop u, int s);
    int older;
    if (u.dec.uclass == UC_SYS) begin
      log.fail($sformatf("%s entered RN2 without a checkpoint", u.name()));
      return;
    end
    u.bound = 1'b1;
    older = 0;
    for (int i = 0; i < s; i++)
    if (vif.probe_group_rn2[i].valid && vif.probe_group_rn2[i].ckpt_valid) older++;
    if (older >= MAX_CKPT_PER_GROUP) bound_by_group++;
    else bound_by_slots++;
    if (older < MAX_CKPT_PER_GROUP && !restore_near && int'(slot_free_last) > older)
      log.fail($sformatf(
               "%s entered RN2 bound to slot %0d with %0d older takers in its group, while RN1 saw %0d free slots",
               u.name(),
               vif.probe_group_rn2[s].bound,
               older,
               slot_free_last
               ));
    if (trace)
      log.note($sformatf("%s bound to slot %0d, %0d older takers in its group", u.name(),
                         vif.probe_group_rn2[s].bound, older));
  endfunction

  // First micro-op that the mispredict of a branch flushes, as a sequence number
  function longint unsigned mispredict_start(spk_tb_uop b);
    if (!b.bound) return b.kseq + 1;
    return model.replay_start(b);
  endfunction

  // A source is ready at rename when its producer's result reached the WB registers by RN1
  function void count_ready(spk_tb_uop u, ren_uop_t ren, bit counted);
    for (int i = 0; i < NUM_SRC; i++) begin
      spk_tb_uop p;
      bit ready;
      p = model.source_of(u.prod[i]);
      if (p == null || p.reset_state) continue;
      ready = p.retired || p.has_result && p.result_cycle <= u.rn2_cycle - 2;
      if (!counted) continue;
      m_src_total++;
      if (ready) m_src_ready++;
      if (ren.src[i].ready) m_src_ready_rtl++;
    end
  endfunction

  // RN2 holds a checkpoint-taking micro-op while a bank conflict holds AR
  function bit mp_ckpt_stall();
    bit ckpt;
    ckpt = 0;
    for (int s = 0; s < DEC_WIDTH; s++)
    if (vif.probe_group_rn2[s].valid && vif.probe_group_rn2[s].ckpt_valid) ckpt = 1;
    return ckpt && vif.probe_conflict_ar;
  endfunction

  // Squash what a flush names and restart decode
  function void handle_flush(flush_t fl);
    int size;
    int cut;
    spk_tb_uop target;
    spk_tb_uop prev;
    longint unsigned restart;
    longint unsigned branch_pos;
    bit branch_known;
    bit allowed;

    size = model.kept.size();
    cut  = model.cut_of(fl.rob);
    flush_kind_count[fl.kind]++;
    flush_cycle_log.push_back(cycle);
    flush_kind_log.push_back(fl.kind);
    flush_kseq_log.push_back(model.base_kseq() + longint'(cut));
    flush_first_log.push_back(cut < size ? model.kept[cut] : null);
    flush_head_log.push_back(cut == model.rtl_retired);
    if (trace)
      log.note($sformatf(
               "flush %s at rob %0d.%0d, %0d of %0d flushed, %0d retired ahead",
               fl.kind.name(),
               fl.rob.wrap,
               fl.rob.idx,
               size - cut,
               size,
               model.rtl_retired
               ));
    if (cut > size) begin
      log.fail($sformatf(
               "flush names rob %0d.%0d, younger than all %0d micro-ops in flight",
               fl.rob.wrap,
               fl.rob.idx,
               size
               ));
      cut = size;
    end
    target = cut < size ? model.kept[cut] : null;
    prev   = cut > 0 ? model.kept[cut-1] : model.last_popped;
    if (stream.hold_followed) stream.release_followed(fl.kind inside {RK_MISPREDICT, RK_BOUND});

    case (fl.kind)
      RK_MISPREDICT, RK_BOUND:
      allowed = k.mp_pm > 0 || k.wp_mp_pm > 0 || k.allow_mp ||
          k.test == "mispredict_latency" || k.test == "mispredict_latency_bound";
      RK_REPLAY: allowed = k.replay_pm > 0 || k.allow_replay;
      RK_EXCEPTION:
      allowed = k.dec_fault_pm > 0 || k.exec_fault_pm > 0 || k.precise_pct > 0 || k.allow_exc;
      RK_TRAP: allowed = k.dec_fault_pm > 0 || k.exec_fault_pm > 0 || k.allow_exc;
      RK_INTERRUPT: allowed = k.irq_gap > 0 || k.allow_irq;
      RK_SERIAL: allowed = k.w_sys > 0;
      default: allowed = 0;
    endcase
    if (!allowed) log.fail($sformatf("unexpected flush of kind %s", fl.kind.name()));
    if (cut < model.rtl_retired)
      log.fail($sformatf(
               "%s flush at rob %0d.%0d undoes %0d retired micro-ops",
               fl.kind.name(),
               fl.rob.wrap,
               fl.rob.idx,
               model.rtl_retired - cut
               ));

    // Find the replay of a marked load at the ROB head. It wins over every request of a younger
    // micro-op in its cycle, so a violation due in the same cycle is squashed, not restored
    head_replay = 0;
    if (fl.kind == RK_REPLAY && cut == model.rtl_retired && target != null)
      foreach (viol_marked[i]) if (viol_marked[i] == target) head_replay = 1;

    // Check the outcome of the violation presented two cycles earlier
    if (viol_live != null && viol_expect_cycle == cycle) begin
      if (head_replay) viol_head_over_replay++;
      else check_violation(fl, cut);
    end
    storm_count_flush(fl, cut);

    // Check the restore point of each kind
    case (fl.kind)
      RK_MISPREDICT: begin
        if (prev == null || !prev.mispredict || prev.resolve_cycle != cycle - 2)
          log.fail($sformatf(
                   "mispredict flush at rob %0d.%0d follows no branch resolved at %0d",
                   fl.rob.wrap,
                   fl.rob.idx,
                   cycle - 2
                   ));
        else if (prev != mp_winner)
          log.fail($sformatf(
                   "mispredict flush restored %s, expected %s",
                   prev.name(),
                   mp_winner == null ? string'("an older replay") : mp_winner.name()
                   ));
        else if (prev.bound)
          log.fail($sformatf("%s holds no checkpoint of its own, expected an RK_BOUND flush",
                             prev.name()));
      end
      RK_BOUND: check_bound_flush(fl, cut);
      RK_REPLAY: begin
        if (head_replay) begin
          viol_marked = viol_marked.find(x) with (x != target);
          viol_marked_restored++;
        end else if (viol_live == null || viol_expect_cycle != cycle)
          log.fail($sformatf(
                   {
                     "replay flush at rob %0d.%0d without a live violation report two ",
                     "cycles earlier (last report at %0d for %s, precise %0d)"
                   },
                   fl.rob.wrap,
                   fl.rob.idx,
                   last_viol_cycle,
                   last_viol == null ? string'("none") : last_viol.name(),
                   last_viol_precise
                   ));
        else if (cut <= model.rtl_retired) cov_replay_committed++;
        if (!head_replay && mp_winner != null && mp_expect_cycle == cycle && viol_live != null &&
            (model.base_kseq() + longint'(cut) > mp_start ||
             model.base_kseq() + longint'(cut) == mp_start && viol_live.kseq > mp_winner.kseq))
          log.fail($sformatf("replay won over the older or equal mispredict of %s", mp_winner.name()
                   ));
      end
      RK_EXCEPTION, RK_INTERRUPT, RK_TRAP: begin
        if (fl.kind == RK_EXCEPTION) check_exception_offer(cut);
        if (cut > model.rtl_retired)
          log.fail($sformatf(
                   "%s flush at rob %0d.%0d leaves %0d older micro-ops unretired",
                   fl.kind.name(),
                   fl.rob.wrap,
                   fl.rob.idx,
                   cut - model.rtl_retired
                   ));
        if (fl.kind == RK_TRAP) begin
          if (target == null || !(target.dec.exc_valid || target.fault_reported))
            log.fail($sformatf(
                     "trap flush at rob %0d.%0d names no faulting micro-op", fl.rob.wrap, fl.rob.idx
                     ));
          else
            trap_expect.push_back(
                '{cycle: cycle, interrupt: 1'b0, has_ftag: 1'b1, ftag: ftag_key(target.ftag),
                cause: target.dec.exc_valid ? target.dec.exc_cause : target.exec_cause});
        end
        if (fl.kind == RK_INTERRUPT) begin
          for (int i = cut; i < size; i++)
          if (model.kept[i].dec.uclass == UC_SYS && model.kept[i].issued)
            log.fail($sformatf("interrupt taken after %s issued", model.kept[i].name()));
          check_interrupt(target);
          trap_expect.push_back('{cycle: cycle, interrupt: 1'b1, has_ftag: target != null,
                                ftag: target != null ? ftag_key(target.ftag) : 0, cause: '0});
          exec.interrupt_taken(cycle);
        end
      end
      RK_SERIAL: begin
        if (cut != model.rtl_retired)
          log.fail($sformatf(
                   "serial flush at rob %0d.%0d with %0d micro-ops retired ahead of it",
                   fl.rob.wrap,
                   fl.rob.idx,
                   model.rtl_retired
                   ));
        if (prev == null || prev.dec.uclass != UC_SYS || !prev.completed)
          log.fail(
              $sformatf(
              "serial flush at rob %0d.%0d follows no completed UC_SYS", fl.rob.wrap, fl.rob.idx));
      end
      default: ;
    endcase

    // Find where decode restarts and which branch it steers
    branch_known = 0;
    if (fl.kind == RK_BOUND && model.by_ftag.exists(ftag_key(tag_t'(fl.branch_ftag)))) begin
      branch_pos = model.by_ftag[ftag_key(tag_t'(fl.branch_ftag))].pos;
      branch_known = 1;
    end
    if (fl.kind == RK_TRAP && target != null) restart = target.pos + 1;
    else if (target != null) restart = target.pos;
    else if (size > 0) restart = model.kept[size-1].next_pos;
    else if (model.last_popped != null) restart = model.last_popped.next_pos;
    else restart = 0;

    // Count resolutions presented in the restore cycle for branches it flushed
    for (int i = cut; i < size; i++)
    if (model.kept[i].resolved && model.kept[i].resolve_cycle == cycle - 1) begin
      cov_flushed_resolution++;
      if (model.kept[i].mispredict) cov_flushed_mp_resolution++;
    end

    // Squash and check the LSQ tails. A flush of everything unretired starts a new region
    while (model.kept.size() > cut) model.squash_youngest(cycle);
    viol_marked = viol_marked.find(x) with (!x.squashed);
    if (cut == model.rtl_retired) model.partway = 0;

    // Follow precise mode in the model. A trap or an interrupt goes to the handler, which runs
    // outside precise mode
    if (fl.kind == RK_EXCEPTION) model.precise_mode = 1'b1;
    else if (fl.kind inside {RK_TRAP, RK_INTERRUPT}) model.precise_mode = 1'b0;

    if (int'(fl.lq_tail) != model.next_lq || int'(fl.sq_tail) != model.next_sq)
      log.fail($sformatf(
               "flush LQ and SQ tails %0d and %0d, expected %0d and %0d",
               fl.lq_tail,
               fl.sq_tail,
               model.next_lq,
               model.next_sq
               ));
    exec.drop_squashed();

    if (fl.kind inside {RK_MISPREDICT, RK_BOUND}) begin
      discard = 0;
      return;
    end

    // Let a decode that registers the flush offer the previous restart in this cycle, and
    // turn it once that offer is out. The block must discard that stale group.
    if (k.late_redirect && discard && discard_flush_cycle == cycle - 1 && stream.enabled) begin
      late_redirect_valid = 1;
      late_restart = restart;
      late_branch_valid = branch_known;
      late_branch_pos = branch_pos;
      discard_flush_cycle = cycle;
      stream.hold_corrected = 1;
      return;
    end
    discard = 1;
    discard_flush_cycle = cycle;
    stream.redirect(restart);
    if (branch_known) stream.correct(branch_pos);

    // Offer nothing real in the flush cycle, because the block discards it
    if (k.throwaway && stream.enabled) stream.offer_throwaway_group();
    else stream.gap_count = 1;
  endfunction

  // Check the restore of a mispredicting branch without a checkpoint. It flushes from the micro-op
  // after its bound checkpoint, or from the ROB head for the committed checkpoint and the
  // retirement map, and names the branch
  function void check_bound_flush(flush_t fl, int cut);
    longint unsigned first;
    first = model.base_kseq() + longint'(cut);
    if (mp_winner == null || mp_expect_cycle != cycle) begin
      log.fail($sformatf("RK_BOUND flush at rob %0d.%0d follows no mispredict resolved at %0d",
                         fl.rob.wrap, fl.rob.idx, cycle - 2));
      return;
    end
    if (!mp_winner.bound)
      log.fail($sformatf("RK_BOUND flush for %s, which holds a checkpoint of its own",
                         mp_winner.name()));
    if (first != mp_start)
      log.fail($sformatf(
               "RK_BOUND flush of %s from sequence %0d, expected %0d (%0d retired ahead)",
               mp_winner.name(),
               first,
               mp_start,
               model.rtl_retired
               ));
    if (fl.branch_rob != mp_winner.rob || tag_t'(fl.branch_ftag) != ftag_key(mp_winner.ftag))
      log.fail($sformatf(
               "RK_BOUND flush names branch rob %0d.%0d ftag %0d, expected %s",
               fl.branch_rob.wrap,
               fl.branch_rob.idx,
               fl.branch_ftag,
               mp_winner.name()
               ));
    bound_restores++;
    if (cut <= model.rtl_retired) bound_to_committed++;
  endfunction

  // Check that an exception restore has a cause in the oldest region: a fault or a load marked by
  // a precise report, with every older micro-op of the region completed
  function spk_tb_uop exception_cause(int cut);
    for (int i = cut; i < model.kept.size(); i++) begin
      spk_tb_uop u;
      u = model.kept[i];
      if (u.precise_marked || u.dec.exc_valid || u.fault_reported) return u;
      if (!u.completed || u.region_end) break;
    end
    return null;
  endfunction

  function void check_exception_offer(int cut);
    spk_tb_uop cause;
    cause = exception_cause(cut);
    if (cause == null)
      log.fail($sformatf(
               "exception restore with no fault or precise mark in the oldest region (%0d retired ahead)",
               model.rtl_retired));
    else if (cause.precise_marked) precise_offers++;
  endfunction

  // Check the restore of a violation, which restores the load's bound checkpoint
  function void check_violation(flush_t fl, int cut);
    longint unsigned first;
    first = model.base_kseq() + longint'(cut);
    if (fl.kind == RK_REPLAY && viol_live_precise) precise_as_replay++;
    if (fl.kind == RK_REPLAY && first != viol_start || fl.kind != RK_REPLAY && first > viol_start)
      log.fail($sformatf(
               "replay of %s: flush %s from sequence %0d, expected the bound checkpoint at %0d",
               viol_live.name(),
               fl.kind.name(),
               first,
               viol_start
               ));
  endfunction

  // Check the conditions of an interrupt. The block decided it in the restore cycle, from the
  // inputs of the cycle before
  function void check_interrupt(spk_tb_uop target);
    interrupt_cycles.push_back(cycle);
    if (target == null || target.rn2_cycle < 0 || target.rn2_cycle > cycle - 2)
      log.fail("interrupt taken while the ROB was empty");
    if (model.partway && !precise_hist[0])
      log.fail("interrupt taken while a region was part-way through retire");
    if (nonrep_hist[1]) begin
      nonrep_blocked_irq++;
      log.fail($sformatf("interrupt taken with lsu_spk_nonrep_rt high since cycle %0d", cycle - 2));
    end
  endfunction

  // Offer the correct successor of the winning mispredict in its restore cycle
  function void switch_decode();
    spk_tb_uop win;
    longint unsigned win_start;
    if (viol_prev != null && viol_prev_cycle == cycle - 1 && !viol_prev.squashed) begin
      viol_live = viol_prev;
      viol_expect_cycle = cycle + 1;
      viol_start = model.replay_start(viol_prev);
      viol_live_precise = viol_prev_precise;

      // Mark the load of a precise report outside precise mode. Its region cannot retire, and
      // the committed checkpoint is restored once that region is the oldest
      if (viol_prev_precise && !vif.probe_precise_rt) begin
        if (!viol_prev.precise_marked) precise_marks++;
        viol_prev.precise_marked = 1'b1;
        viol_live = null;
        if (trace) log.note($sformatf("precise report marks %s", viol_prev.name()));
      end

      // Mark a load bound to the committed checkpoint in precise mode. Its restore waits until it
      // reaches the ROB head
      if (vif.probe_precise_rt &&
          viol_start == model.base_kseq() + longint'(model.rtl_retired)) begin
        viol_marked.push_back(viol_prev);
        viol_marked_count++;
        viol_live = null;
        if (trace) log.note($sformatf("violation marks %s in precise mode", viol_prev.name()));
      end
      if (trace)
        log.note($sformatf(
                 "violation for %s (precise %0d): precise mode %0d, region part-way %0d, %0d retired ahead, restore expected from %0d",
                 viol_prev.name(),
                 viol_prev_precise,
                 vif.probe_precise_rt,
                 model.partway,
                 model.rtl_retired,
                 viol_start
                 ));
    end
    // Take the oldest restore point, and of one restore point the oldest branch
    win = null;
    win_start = 0;
    ref_mp_win = null;
    if (mp_prev_cycle == cycle - 1)
      foreach (mp_prev[i])
      if (!mp_prev[i].squashed) begin
        longint unsigned start;
        start = mispredict_start(mp_prev[i]);
        if (win == null || start < win_start || start == win_start && mp_prev[i].kseq < win.kseq)
        begin
          win = mp_prev[i];
          win_start = start;
        end
      end
    if (win == null) return;
    ref_mp_win = win;
    ref_mp_start = win_start;
    if (viol_live != null && viol_expect_cycle == cycle + 1 &&
        (viol_start < win_start ||
         viol_start == win_start && viol_live.kseq < win.kseq))
      return;
    mp_winner = win;
    mp_expect_cycle = cycle + 1;
    mp_start = win_start;
  endfunction

  // Find the branch of a resolution and the sequence number of its restore point, 0 for the
  // committed checkpoint. Points are ordered by sequence number, not by ROB id, because a bound
  // point that has retired lies a whole ROB behind the youngest micro-op of a full ROB, where
  // rob_older() holds neither way
  function bit point_seq(resolve_t res, output spk_tb_uop branch, output longint unsigned seq);
    spk_tb_uop point;
    seq = 0;
    branch = fetched_uop(tag_t'(res.ftag));
    if (branch == null) begin
      log.fail($sformatf("resolution names ftag %0d, which decode never offered", res.ftag));
      return 0;
    end
    if (!res.bound) begin
      seq = branch.kseq;
      return 1;
    end
    if (res.bound_pt.committed) return 1;
    point = bound_point_uop(branch, tag_t'(res.bound_pt.ftag));
    if (point == null || !point.kept) begin
      log.fail($sformatf("resolution of %s names restart ftag %0d, which was never renamed",
                         branch.name(), res.bound_pt.ftag));
      return 0;
    end
    seq = point.kseq;
    return 1;
  endfunction

  // Find an offered micro-op by fetch tag. Tags in flight and that of the last committed micro-op
  // are unique, so those come first, and the tag counter may have wrapped past an older offer
  function spk_tb_uop fetched_uop(tag_t key);
    if (model.by_ftag.exists(key)) return model.by_ftag[key];
    if (model.last_popped != null && ftag_key(model.last_popped.ftag) == key)
      return model.last_popped;
    return fetched.exists(key) ? fetched[key] : null;
  endfunction

  // Position that decode fetched after a micro-op on the path now in flight. A branch that took
  // a checkpoint and was corrected since has its correct successor behind it, not the one first
  // fetched
  function longint unsigned successor_pos(spk_tb_uop point);
    longint index;
    if (point == model.last_popped)
      return model.kept.size() > 0 ? model.kept[0].pos : point.next_pos;
    index = longint'(point.kseq) - longint'(model.base_kseq());
    if (!point.squashed && index >= 0 && index + 1 < longint'(model.kept.size()) &&
        model.kept[index] == point)
      return model.kept[index+1].pos;
    return point.next_pos;
  endfunction

  // Find the restart point of a bound branch, the latest micro-op fetched up to the branch
  // whose fetch tag has the given key. Fetch tags wrap, so a key can stand for more than one
  // micro-op between the oldest one in flight and the youngest one offered.
  function spk_tb_uop bound_point_uop(spk_tb_uop branch, tag_t key);
    longint unsigned full;
    full = branch.ftag - ((branch.ftag - longint'(key)) & ((longint'(1) << FTAG_W) - 1));
    if (fetched_full.exists(full)) return fetched_full[full];
    return fetched_uop(key);
  endfunction

  // Restart decode from the mispredicting resolutions presented in the previous cycle, seeing
  // only the ports. The oldest restore point wins, and of one restore point the older branch. A
  // resolution in the cycle after a followed one counts only if its branch is not younger than
  // that one's restore point, and none counts for a branch that this cycle's flush squashes
  function void follow_resolution(flush_t fl);
    resolve_t res[NUM_BRANCH_PORTS];
    int pick;
    longint unsigned pick_seq;
    spk_tb_uop branch;
    spk_tb_uop point;
    longint unsigned restart;
    int expect_index;

    pick = -1;
    pick_seq = 0;
    branch = null;
    for (int p = 0; p < NUM_BRANCH_PORTS; p++) begin
      spk_tb_uop candidate;
      longint unsigned seq;
      res[p] = vif.bru_spk_resolve_ex[p];
      if (!res[p].valid || !res[p].mispredict) continue;
      if (fl.valid && at_or_after_flush(res[p].rob, fl.rob)) begin
        follow_dropped++;
        continue;
      end
      if (!point_seq(res[p], candidate, seq)) continue;
      if (follow_valid && follow_cycle == cycle - 2 && candidate.kseq > follow_seq) begin
        follow_dropped++;
        continue;
      end
      if (pick < 0 || seq < pick_seq || seq == pick_seq && candidate.kseq < branch.kseq) begin
        pick = p;
        pick_seq = seq;
        branch = candidate;
      end
    end
    if (pick < 0) return;

    // Find the restart among the offered micro-ops
    if (res[pick].bound) begin
      point = bound_point_uop(branch, tag_t'(res[pick].bound_pt.ftag));
      if (point == null) begin
        log.fail($sformatf("resolution of %s names restart ftag %0d, which decode never offered",
                           branch.name(), res[pick].bound_pt.ftag));
        return;
      end
      restart = res[pick].bound_pt.at ? point.pos : successor_pos(point);
    end else restart = branch.pos + 1;

    // Check the choice and the restart point against the reference model
    expect_index = -1;
    if (ref_mp_start >= model.base_kseq() &&
        ref_mp_start < model.base_kseq() + longint'(model.kept.size()))
      expect_index = int'(ref_mp_start - model.base_kseq());
    if (ref_mp_win != branch)
      log.fail($sformatf("decode follows the resolution of %s, the reference model picks %s",
                         branch.name(), ref_mp_win == null ? string'("none") : ref_mp_win.name()));
    else if (res[pick].bound != branch.bound)
      log.fail($sformatf("resolution of %s has bound %0d", branch.name(), res[pick].bound));
    else if (branch.bound && expect_index >= 0 && model.kept[expect_index].pos != restart)
      log.fail($sformatf(
               "resolution of %s restarts decode %s ftag %0d (%s, position %0d), the bound checkpoint is before %s (position %0d)",
               branch.name(),
               res[pick].bound_pt.at ? string'("at") : string'("after"),
               res[pick].bound_pt.ftag,
               point.name(), point.pos,
               model.kept[expect_index].name(), model.kept[expect_index].pos
               ));
    if (trace)
      log.note($sformatf("decode follows the resolution of %s%s", branch.name(),
                         res[pick].bound ? string'(" from its bound checkpoint") : string'("")));

    // Offer the restart from the restore cycle, with a bound branch steered to its target
    follow_valid = 1;
    follow_cycle = cycle - 1;
    follow_seq = pick_seq;
    follow_count++;
    discard = 0;
    late_redirect_valid = 0;
    stream.hold_corrected = 0;
    stream.redirect(restart);
    if (res[pick].bound) begin
      stream.correct(branch.pos);
      stream.hold_followed = 1;
      bound_follow_count++;
    end
  endfunction

  function void classify(flush_t fl);
    bit keep;
    if (!pend_valid) return;
    if (pend_cycle != cycle - 1) log.fail("testbench lost a decode group");
    if (fl.valid && fl.kind inside {RK_MISPREDICT, RK_BOUND}) keep = 1;
    else if (discard) begin
      keep = pend_cycle > discard_flush_cycle && pend_new_stream;
      if (keep) discard = 0;
    end else keep = 1;
    if (keep) begin
      foreach (pend_uops[i]) begin
        model.enter(pend_uops[i], pend_cycle, measure);
        if (pend_uops[i].elim && exec.cosim != null) exec.cosim.eliminated(pend_uops[i]);
        if (pend_uops[i].mark != 0) marked.push_back(pend_uops[i]);
      end
      if (measure) m_renamed += longint'(pend_uops.size());
    end else begin
      discarded += longint'(pend_uops.size());
    end
    pend_valid = 0;
    pend_uops.delete();
  endfunction

  function void match_traps();
    for (int i = 0; i < trap_seen.size(); i++) begin
      int hit;
      hit = -1;
      foreach (trap_expect[j])
      if (hit < 0 && trap_expect[j].cycle >= trap_seen[i].cycle - 1 &&
            trap_expect[j].cycle <= trap_seen[i].cycle + 1)
        hit = j;
      if (hit < 0) continue;
      if (trap_seen[i].interrupt != trap_expect[hit].interrupt)
        log.fail("trap output interrupt flag does not match its flush");
      if (trap_expect[hit].has_ftag && trap_seen[i].ftag != trap_expect[hit].ftag)
        log.fail($sformatf(
                 "trap names ftag %0d, expected %0d", trap_seen[i].ftag, trap_expect[hit].ftag));
      if (!trap_expect[hit].interrupt && trap_seen[i].cause != trap_expect[hit].cause)
        log.fail($sformatf(
                 "trap cause %0d, expected %0d", trap_seen[i].cause, trap_expect[hit].cause));
      trap_expect.delete(hit);
      trap_seen.delete(i);
      i--;
    end
    if (trap_seen.size() > 0 && trap_seen[0].cycle < cycle - 1) begin
      log.fail("trap output without a trap or interrupt flush");
      void'(trap_seen.pop_front());
    end
    if (trap_expect.size() > 0 && trap_expect[0].cycle < cycle - 1) begin
      log.fail("trap or interrupt flush without a trap output");
      void'(trap_expect.pop_front());
    end
  endfunction

  //--------------------------------------------------------------------------
  // Phases
  //--------------------------------------------------------------------------

  task run_cycles(int n);
    for (int i = 0; i < n && !aborted; i++) tick();
  endtask

  // Stop decode and wait until every kept micro-op has retired
  task drain(int limit);
    int waited;
    stream.enabled = 0;
    stream.offer_valid = 0;
    exec.irq_next = -1;
    waited = 0;
    while (!aborted && waited < limit &&
           (model.kept.size() > 0 || pend_valid || !exec.idle() || exec.lq_credit_owed > 0 ||
            exec.sq_credit_owed > 0)) begin
      tick();
      waited++;
    end
    if (waited >= limit)
      log.fail($sformatf(
               "drain did not finish in %0d cycles, %0d micro-ops in flight, oldest %s",
               limit,
               model.kept.size(),
               model.kept.size() > 0 ? model.kept[0].name() : string'("none")
               ));
    log.note($sformatf("drained after %0d cycles", waited));
  endtask

  task reset_block(int n);
    @(negedge vif.clk);
    cycle++;
    log.cycle = cycle;
    vif.rst_n = 1'b0;
    drive_idle();
    for (int i = 0; i < n; i++) tick();
    @(negedge vif.clk);
    cycle++;
    log.cycle = cycle;
    vif.rst_n = 1'b1;
    ftag_base = stream == null ? 1 : stream.next_ftag;
    fresh_state();
    drive_idle();
    log.note($sformatf("reset released after %0d cycles", n));
  endtask

  //--------------------------------------------------------------------------
  // Directed scripts
  //--------------------------------------------------------------------------

  function spk_tb_item item(uclass_e uc, areg_t s0, areg_t s1, areg_t dst, int mark);
    spk_tb_item it;
    it = new();
    it.uop = '0;
    it.uop.valid = 1'b1;
    it.uop.uclass = uc;
    it.uop.func = FUNC_W'($urandom);
    it.uop.imm = IMM_W'($urandom);
    it.uop.src[0] = s0;
    it.uop.src[1] = s1;
    it.uop.dst = dst;
    it.mark = mark;
    return it;
  endfunction

  // Put an idiom mark on a script item
  function spk_tb_item idiom(spk_tb_item it, idiom_e kind, int const_idx = 0);
    it.uop.idiom.kind = kind;
    it.uop.idiom.const_idx = CONST_IDX_W'(const_idx);
    return it;
  endfunction

  function areg_t xr(int idx);
    return '{rclass: RC_INT, idx: LREG_W'(idx)};
  endfunction

  function areg_t fr(int idx);
    return '{rclass: RC_FP, idx: LREG_W'(idx)};
  endfunction

  function areg_t none();
    return '{rclass: RC_NONE, idx: '0};
  endfunction

  //--------------------------------------------------------------------------
  // Tests
  //--------------------------------------------------------------------------

  task test_rand_stream();
    localparam real TARGET_RATE = 5.4;
    localparam longint TARGET_WINDOW = 50000;
    localparam int IDEAL_WARMUP = 5000;
    real rename_rate;
    real retire_rate;
    real stall_rate;
    real filtered;
    real ready_share;
    bit ready_in_band;
    longint uniform_conflict;
    longint uniform_cycles;
    spk_tb_ideal ideal_free;
    spk_tb_ideal ideal_capped;
    longint serial_renamed;
    longint serial_retired;

    log.note($sformatf(
             "rand_stream: %0d cycles at full width, stack pointer in one integer source in five",
             k.cycles
             ));
    log.note($sformatf(
             "rand_stream: dependence distances 1 to %0d, loads hit in %0d cycles, no misses",
             k.dep_span,
             LOAD_HIT_LATENCY
             ));
    rate = new(vif, model);
    ideal_free = new(0.0, IDEAL_WARMUP);
    ideal_capped = new(TARGET_RATE, IDEAL_WARMUP);
    rate.make_bounds(IDEAL_WARMUP);
    stream.ideal = '{ideal_free, ideal_capped};
    foreach (rate.bounds[i]) stream.ideal.push_back(rate.bounds[i]);
    run_cycles(1000);
    measure = 1;
    perf_window_open();
    for (int i = 1000; i < k.cycles && !aborted; i += 5000) begin
      run_cycles(5000);
      log.note($sformatf(
               "progress: %0d micro-ops renamed, %0d retired, %0d operands checked",
               model.kept_count,
               model.retired_count,
               model.checked_operands
               ));
    end
    measure = 0;
    stream.ideal.delete();
    perf_window_close();
    rename_rate = real'(m_entered_rn2) / real'(m_cycles);
    retire_rate = real'(m_retired) / real'(m_cycles);
    stall_rate = 100.0 * real'(m_conflict) / real'(m_cycles);
    filtered = m_writes > 0 ? 100.0 * real'(m_filtered) / real'(m_writes) : 0.0;
    ready_share = m_src_total > 0 ? 100.0 * real'(m_src_ready) / real'(m_src_total) : 0.0;
    ready_in_band = ready_share >= 38.0 && ready_share <= 42.0;

    // Run one unpipelined divider a port, for information
    log.note("rand_stream: 12000 cycles with one unpipelined divider on I3 and on F1");
    k.div_always_ready = 0;
    run_cycles(2000);
    serial_renamed = model.kept_count;
    serial_retired = model.retired_count;
    run_cycles(10000);
    serial_renamed = model.kept_count - serial_renamed;
    serial_retired = model.retired_count - serial_retired;
    k.div_always_ready = 1;

    // Uniform register choice, for information
    log.note("rand_stream: 10000 cycles with uniform registers and no stack-pointer share");
    stream.sp_pct = 0;
    stream.dep_span = 0;
    uniform_conflict = all_conflict;
    uniform_cycles = cycle;
    run_cycles(10000);
    uniform_conflict = all_conflict - uniform_conflict;
    uniform_cycles   = cycle - uniform_cycles;
    drain(5000);

    $display("RESULT window                     %0d cycles", m_cycles);
    $display("RESULT micro-ops per cycle rename %0.3f (entering RN2) %s", rename_rate, verdict(
             rename_rate >= TARGET_RATE && ready_in_band, "target 5.4 with 38% to 42% ready"));
    $display("RESULT micro-ops per cycle retire %0.3f %s", retire_rate, verdict(
             retire_rate >= TARGET_RATE && ready_in_band, "target 5.4 with 38% to 42% ready"));
    $display(
        "RESULT sources ready at rename    %0.1f%% by the model, %0.1f%% marked ready by RN1 %s",
        ready_share, m_src_total > 0 ? 100.0 * real'(m_src_ready_rtl) / real'(m_src_total) : 0.0,
        ready_in_band ? "(within 38% to 42%)" : "(outside 38% to 42%)");
    $display(
        "RESULT dataflow bound of the stream %0.3f a cycle through rename, %0.3f through retire %s",
        ideal_free.rename_rate(), ideal_free.retire_rate(),
        ideal_free.rename_rate() >= TARGET_RATE ? "(above 5.4)" : "(below 5.4: the stream, not the design, caps the rate)");
    rate.print_bounds(ideal_free);
    $display("RESULT stream renamed at 5.4      %0.1f%% of sources ready at rename in the dataflow model (for information)",
             ideal_capped.ready_share());
    $display("RESULT unpipelined dividers      %0.3f micro-ops a cycle accepted, %0.3f retired, over 10000 cycles (for information)",
             real'(serial_renamed) / 10000.0, real'(serial_retired) / 10000.0);
    $display("RESULT bank-conflict stall rate   %0.3f%% of rename cycles %s", stall_rate, verdict(
             stall_rate < 1.0, "target under 1%"));
    $display("RESULT uniform-register stall rate %0.3f%% of %0d cycles (for information)",
             uniform_cycles > 0 ? 100.0 * real'(uniform_conflict) / real'(uniform_cycles) : 0.0,
             uniform_cycles);
    $display("RESULT filtered writes            %0.2f%% of %0d writes with a destination",
             filtered, m_writes);
    $display("RESULT eliminated micro-ops       %0d renamed to a constant, %0d taken by RN1 by the counter probe, %0d operands read from one",
             model.elim_count, elim_taken, model.const_operands);
    $display(
        "RESULT decode port                %0.3f micro-ops taken per cycle, ready low in %0.2f%% of cycles",
        real'(m_renamed) / real'(m_cycles), 100.0 * real'(m_dec_ready_low) / real'(m_cycles));
    $display("RESULT micro-ops in flight         %0.1f on average, decode queue included",
             real'(m_inflight) / real'(m_cycles));
    $display("RESULT branches without a checkpoint %0d for want of a slot, %0d by the group limit",
             bound_by_slots, bound_by_group);
    rate.print();
    if ($test$plusargs("RATE_DETAIL")) ideal_free.print_classes("ideal");
    perf_window_report();

    // Fail on each missed target
    if (m_cycles < TARGET_WINDOW)
      log.fail($sformatf("rand_stream: measured over %0d cycles, under %0d", m_cycles, TARGET_WINDOW));
    if (rename_rate < TARGET_RATE)
      log.fail($sformatf("rand_stream: rename rate %0.4f micro-ops a cycle, under 5.4", rename_rate));
    if (retire_rate < TARGET_RATE)
      log.fail($sformatf("rand_stream: retire rate %0.4f micro-ops a cycle, under 5.4", retire_rate));
    if (!ready_in_band)
      log.fail($sformatf("rand_stream: %0.2f%% of sources ready at rename, outside 38%% to 42%%",
                         ready_share));
    if (stall_rate >= 1.0)
      log.fail($sformatf("rand_stream: bank-conflict stalls in %0.4f%% of rename cycles, 1%% or more",
                         stall_rate));
  endtask

  task test_same_reg();
    log.note("same_reg: every source names x2");
    for (int i = 0; i < k.cycles && !aborted; i += 5000) begin
      run_cycles(5000);
      log.note(
          $sformatf(
          "progress: %0d micro-ops retired, %0d conflict cycles", model.retired_count, all_conflict
          ));
    end
    drain(5000);
    $display("RESULT bank-conflict stall cycles %0d over %0d cycles", all_conflict, cycle);
    if (all_conflict != 0)
      log.fail($sformatf("%0d bank-conflict stall cycles with every slot reading x2", all_conflict
               ));
  endtask

  task test_redirect();
    log.note($sformatf(
             "%s: mispredicts under backpressure%s%s%s",
             k.test,
             replay_on ? string'(", replays") : "",
             exc_on ? string'(", exceptions") : "",
             irq_on ? string'(", interrupts") : ""
             ));
    for (int i = 0; i < k.cycles && !aborted; i += 5000) begin
      run_cycles(5000);
      log.note($sformatf(
               "progress: %0d retired, %0d squashed, %0d flushes, %0d operands checked",
               model.retired_count,
               model.squashed_count,
               flush_count(),
               model.checked_operands
               ));
    end

    // Run on while no mispredict has met an RN2 checkpoint in a bank stall. Constants take reads
    // off the banks, so with idiom marks the corner comes about half as often.
    for (int extra = 0; extra < 4 && k.idiom_pm > 0 && cov_mp_ckpt_stall == 0 && !aborted; extra++)
    begin
      log.note($sformatf("%s: 5000 more cycles for a mispredict in a bank stall", k.test));
      run_cycles(5000);
    end
    if (k.test == "redirect_storm") storm_make_up();
    drain(8000);
    print_recovery();
    need(cov_two_mp, "two mispredicts presented in one cycle");
    need(cov_mp_ckpt_stall, "mispredict meeting a checkpoint in RN2 and a bank stall");
    need(cov_flushed_mp_resolution, "mispredicting resolution for a branch already flushed");
    need(flush_kind_count[RK_MISPREDICT], "mispredict flush");
    need(flush_kind_count[RK_SERIAL], "serializing flush");
    if (replay_on) begin
      need(flush_kind_count[RK_REPLAY], "replay flush");
      need(exec.precise_violations, "precise replay request");
      need(cov_replay_committed, "replay bound to the committed checkpoint");
    end
    if (exc_on) begin
      need(flush_kind_count[RK_EXCEPTION], "exception flush");
      need(flush_kind_count[RK_TRAP], "trap flush");
    end
    if (irq_on) need(flush_kind_count[RK_INTERRUPT], "interrupt flush");
    if (k.test == "redirect_storm") storm_report();
  endtask

  task test_b2b_alu();
    int links;
    int bad;
    int late;
    int hist[5];
    int kinds[3];
    int on_port[4];
    log.note("b2b_alu: two chains of dependent ALU micro-ops behind a held divide, over IA and IB");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < 8 && !aborted; r++) begin
      spk_tb_item it;
      int lengths[2];
      bit queued;
      int issued;

      // Hold a divide that both chain heads read, so that every link is queued before it wakes
      exec.hold_mark[950+r] = 1;
      it = item(UC_DIV, xr(2), xr(3), xr(21), 950 + r);
      it.end_group = 1;
      it.gap_after = 2;
      stream.script.push_back(it);

      // Interleave chains on x5 and x6 in groups of one to four, so that links cross the queues
      lengths = '{0, 0};
      while (lengths[0] < 24 || lengths[1] < 24) begin
        int size;
        size = 1 + int'($urandom % 4);
        for (int s = 0; s < size && (lengths[0] < 24 || lengths[1] < 24); s++) begin
          int chain;
          chain = lengths[1] >= 24 || lengths[0] < 24 && $urandom % 2 == 0 ? 0 : 1;
          it = item(UC_ALU, lengths[chain] == 0 ? xr(21) : xr(5 + chain), none(), xr(5 + chain),
                    900 + r);
          lengths[chain]++;
          stream.script.push_back(it);
        end
        it.end_group = 1;
      end
      wait_queued(900 + r, 48, 400, queued);
      if (!queued) log.fail($sformatf("round %0d: the chains were not all queued in 400 cycles", r));
      exec.hold_mark.delete(950 + r);
      wait_issued(900 + r, 48, 400, issued);
      if (issued != 48) log.fail($sformatf("round %0d: %0d of 48 chain links issued", r, issued));
      pair_cycles(20);
    end
    drain(3000);

    // Check every link of both chains
    links = 0;
    bad   = 0;
    late  = 0;
    foreach (hist[i]) hist[i] = 0;
    foreach (kinds[i]) kinds[i] = 0;
    foreach (on_port[i]) on_port[i] = 0;
    foreach (marked[i]) begin
      spk_tb_uop p;
      spk_tb_uop c;
      longint gap;
      c = marked[i];
      p = c.prod[0];
      if (c.mark < 900 || c.mark >= 950 || p == null || p.mark != c.mark) continue;
      links++;
      if (!p.issued || !c.issued) begin
        bad++;
        log.fail($sformatf("%s or its producer %s never issued", c.name(), p.name()));
        continue;
      end
      if (c.iq_cycle < 0 || c.iq_cycle > p.issue_cycle - 3) begin
        late++;
        log.fail($sformatf(
                 "%s reached its queue in cycle %0d, too late for its producer %s issued in %0d",
                 c.name(),
                 c.iq_cycle,
                 p.name(),
                 p.issue_cycle
                 ));
      end
      gap = c.issue_cycle - p.issue_cycle;
      hist[gap>=4?4 : gap<0?0 : int'(gap)]++;
      if (c.port < 4) on_port[c.port]++;
      if (c.port == p.port) kinds[0]++;
      else if (queue_of(c.port) == queue_of(p.port)) kinds[1]++;
      else kinds[2]++;
      if (gap != 1) begin
        bad++;
        if (bad <= 5)
          log.fail($sformatf(
                   "%s issued on port %0d %0d cycles after its producer %s on port %0d",
                   c.name(),
                   c.port,
                   gap,
                   p.name(),
                   p.port
                   ));
      end
    end
    $display(
        "RESULT dependent ALU pairs measured %0d, gap 1: %0d, gap 2: %0d, gap 3: %0d, more: %0d",
        links, hist[1], hist[2], hist[3], hist[4]);
    $display(
        "RESULT b2b_alu: consumer on the producer's port %0d, on the other port of its pair %0d, in the other queue %0d; consumers on I0 to I3: %0d %0d %0d %0d",
        kinds[0], kinds[1], kinds[2], on_port[0], on_port[1], on_port[2], on_port[3]);
    if (bad > 0 || late > 0)
      log.fail($sformatf("%0d of %0d dependent pairs not issued in consecutive cycles", bad + late,
                         links));
    if (links != 8 * 46) log.fail($sformatf("%0d dependent pairs measured, expected %0d", links, 8 * 46));
    need(longint'(kinds[1]), "consumer on the other port of its producer's pair");
    need(longint'(kinds[2]), "consumer in the other queue from its producer");
    foreach (on_port[i]) need(longint'(on_port[i]), $sformatf("chain link on port %0d", i));
  endtask

  task test_late_consumer();
    int hist[4];
    log.note(
        "late_consumer: UC_MUL consumers of a JAL delayed by older MULs and port backpressure");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    k.port_bp_pct = 25;
    k.bp_mask = 9'b0_0000_1000;
    for (int n = 0; n < 120; n++) begin
      int older;
      bit split;
      older = int'($urandom % 5);
      split = $urandom % 2 != 0;
      for (int m = 0; m < older; m++) begin
        spk_tb_item it;
        it = item(UC_MUL, xr(2), xr(2), xr(10 + m), 0);
        it.end_group = split && m == older - 1;
        stream.script.push_back(it);
      end
      begin
        spk_tb_item it;
        stream.script.push_back(item(UC_JAL, none(), none(), xr(6), 2));
        it = item(UC_MUL, xr(6), xr(2), xr(7), 3);
        it.end_group = 1;
        it.gap_after = 12;
        stream.script.push_back(it);
      end
    end
    run_cycles(2500);
    drain(3000);
    foreach (hist[i]) hist[i] = 0;
    foreach (marked[i])
      if (marked[i].mark == 3 && marked[i].issued && marked[i].prod[0] != null &&
        marked[i].prod[0].issued) begin
        longint delay;
        delay = marked[i].issue_cycle - marked[i].prod[0].issue_cycle - 1;
        hist[delay>=3?3 : int'(delay)]++;
      end
    $display(
        "RESULT consumer delay after the earliest cycle: 0: %0d, 1: %0d, 2: %0d, 3 or more: %0d",
        hist[0], hist[1], hist[2], hist[3]);
    need(longint'(hist[1]), "consumer selected one cycle after the earliest");
    need(longint'(hist[2]), "consumer selected two cycles after the earliest");
  endtask

  // Steering sends the first ALU micro-op of a group to the queue of IA and IB with fewer
  // entries (IA on a tie) and alternates from there. Each group is renamed alone, after the
  // earlier ones have drained from the queue that issues, so the fuller queue is known
  task steer_groups(int groups, int first_queue, int mark);
    for (int g = 0; g < groups; g++)
    for (int s = 0; s < 4; s++) begin
      spk_tb_item it;
      it = item(UC_ALU, xr(2), none(), xr(10 + (4 * g + s) % 8), mark + ((first_queue + s) % 2));
      it.end_group = s == 3;
      it.gap_after = 12;
      stream.script.push_back(it);
    end
  endtask

  task test_steer_uneven();
    int wrong;
    int judged;
    int issued;
    int full_count[2];
    bit queued;
    longint release_cycle;
    log.note("steer_uneven: groups of four ALU micro-ops beside IA or IB filled with blocked work");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;

    // Both queues empty, once the prologue has issued: IA first
    pair_cycles(40);
    log.note("steer_uneven: both queues empty");
    steer_groups(8, 0, 1100);
    wait_issued(1100, 16, 600, issued);
    wait_issued(1101, 16, 600, issued);
    pair_cycles(20);

    // IA holds twelve JAL micro-ops with I0 and I1 held off, so IB has fewer
    log.note("steer_uneven: IA holds blocked work");
    exec.block_ports = 9'b0_0000_0011;
    for (int n = 0; n < 12; n++) begin
      spk_tb_item it;
      it = item(UC_JAL, none(), none(), xr(24 + n % 4), 1110);
      it.end_group = n % 4 == 3;
      stream.script.push_back(it);
    end
    steer_groups(6, 1, 1120);
    wait_issued(1121, 12, 600, issued);
    pair_cycles(40);
    issued = count_issued(1120);
    if (issued != 0)
      log.fail($sformatf("%0d micro-ops steered to the blocked IA issued while I0 and I1 were held", issued));
    exec.block_ports = '0;
    wait_issued(1120, 12, 400, issued);
    wait_issued(1110, 12, 400, issued);
    pair_cycles(20);

    // IB holds twelve multiplies with I3 held off, so IA has fewer
    log.note("steer_uneven: IB holds blocked work");
    exec.block_ports = 9'b0_0000_1000;
    for (int n = 0; n < 12; n++) begin
      spk_tb_item it;
      it = item(UC_MUL, xr(2), xr(3), xr(24 + n % 4), 1130);
      it.end_group = n % 4 == 3;
      stream.script.push_back(it);
    end
    steer_groups(6, 0, 1140);
    wait_issued(1140, 12, 600, issued);
    wait_issued(1141, 12, 600, issued);
    exec.block_ports = '0;
    wait_issued(1130, 12, 400, issued);
    pair_cycles(20);

    // Both queues full: every integer port held off while 80 ALU micro-ops arrive
    log.note("steer_uneven: IA and IB full");
    exec.block_ports = 9'b0_0000_1111;
    for (int n = 0; n < 80; n++) begin
      spk_tb_item it;
      it = item(UC_ALU, xr(2), none(), xr(10 + n % 8), 1150);
      it.end_group = n % 4 == 3;
      stream.script.push_back(it);
    end
    pair_cycles(150);
    release_cycle = cycle;
    exec.block_ports = '0;
    wait_issued(1150, 80, 400, issued);
    if (issued != 80)
      log.fail($sformatf("%0d of 80 micro-ops issued 400 cycles after the ports were released", issued));
    drain(3000);

    // Judge each marked ALU micro-op by the queue of the port it issued on
    wrong = 0;
    judged = 0;
    full_count = '{0, 0};
    foreach (marked[i]) begin
      spk_tb_uop u;
      int expected;
      u = marked[i];
      if (u.mark == 1150 && u.issued && u.iq_cycle >= 0 && u.iq_cycle < release_cycle)
        full_count[queue_of(u.port)]++;
      if (u.dec.uclass != UC_ALU || u.mark == 1150 || !u.issued) continue;
      expected = u.mark % 2;
      judged++;
      if (queue_of(u.port) != expected) begin
        wrong++;
        if (wrong <= 8)
          log.fail($sformatf(
                   "%s issued on port %0d (%s), steering sends it to %s",
                   u.name(),
                   u.port,
                   queue_name(queue_of(u.port)),
                   queue_name(expected)
                   ));
      end
    end
    $display(
        "RESULT steer_uneven: %0d ALU micro-ops judged, %0d in the wrong queue; %0d in IA and %0d in IB when the ports were released",
        judged, wrong, full_count[0], full_count[1]);
    if (judged != 80) log.fail($sformatf("%0d of 80 steered micro-ops judged", judged));
    if (full_count[0] != 32 || full_count[1] != 32)
      log.fail($sformatf(
               "IA held %0d and IB %0d when the ports were released, expected both full at 32",
               full_count[0],
               full_count[1]
               ));
  endtask

  task test_mispredict_latency(bit bound);
    int fill;
    if (bound)
      log.note("mispredict_latency_bound: full decode queue and a full ROB, then a bound mispredict");
    else log.note("mispredict_latency: full decode queue and a full ROB, then a mispredict");
    if (!$value$plusargs("FILL=%d", fill)) fill = 170;
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < (bound ? 3 : 5) && !aborted; r++) begin
      spk_tb_uop branch;
      longint inflight;
      longint resolve;
      int waited;
      bit released;
      int restart;
      exec.hold_mark[60] = 1;
      exec.hold_mark[61] = 1;

      // Block retire with an FP divide, so the branch's integer divide is the only one in flight.
      // For a bound branch one in four of the last 128 fillers is a branch, so the slots run out
      // just before it. Its wrong path then stops at a forced checkpoint with no slot, so fewer
      // micro-ops are in flight at the release
      stream.script.push_back(item(UC_FDIV, fr(9), fr(9), fr(9), 60));
      for (int n = 0; n < fill; n++) begin
        if (bound && (fill - 1 - n) % 4 == 0 && n >= fill - 128) begin
          stream.script.push_back(item(UC_BRANCH, xr(2), xr(2), none(), 0));
          continue;
        end
        case (n % 3)
          0: stream.script.push_back(item(UC_ALU, xr(2), none(), xr(11 + n % 8), 0));
          1: stream.script.push_back(item(UC_FPU, none(), none(), fr(1 + n % 8), 0));
          default: stream.script.push_back(item(UC_NOP, none(), none(), none(), 0));
        endcase
      end
      stream.script.push_back(item(UC_DIV, xr(2), xr(2), xr(8), 61));
      begin
        spk_tb_item it;
        it = item(UC_BRANCH, xr(8), xr(2), none(), 62);
        it.force_mp = 1;
        stream.script.push_back(it);
      end
      for (int n = 0; n < 30; n++)
      stream.script.push_back(item(UC_ALU, xr(2), none(), xr(11 + n % 8), 63));
      stream.enabled = 1;

      // Hold the branch until decode is full behind a full window
      branch = null;
      released = 0;
      resolve = -1;
      inflight = 0;
      watch_accept = -1;
      waited = 0;
      while (!aborted && waited < 1500 && (resolve < 0 || watch_accept < 0)) begin
        tick();
        waited++;
        if (branch == null)
          foreach (marked[i]) if (marked[i].mark == 62 && !marked[i].squashed) branch = marked[i];
        if (branch != null && !released && dec_ready_low_run >= 4 &&
            model.kept.size() >= (bound ? 205 : 218)) begin
          exec.hold_mark.delete(61);
          released = 1;
          watch_pos = branch.pos + 1;
          watch_accept = -1;

          // A bound branch restarts at the micro-op after its bound checkpoint
          if (bound != branch.bound)
            log.fail($sformatf("round %0d: %s entered RN2 %s", r, branch.name(),
                               branch.bound ? string'("bound") : string'("with a checkpoint")));
          if (branch.bound) begin
            restart = int'(model.replay_start(branch) - model.base_kseq());
            watch_pos = model.kept[restart].pos;
          end
        end
        if (branch != null && branch.resolved && resolve < 0) begin
          resolve  = branch.resolve_cycle;
          inflight = longint'(model.kept.size());
        end
      end
      if (resolve < 0 || watch_accept < 0) begin
        log.fail($sformatf(
                 {
                   "round %0d: the mispredict or its restart never happened (branch %s, ",
                   "divide released %0d, %0d in flight, decode ready low %0d cycles%s)"
                 },
                 r,
                 branch == null ? string'("not renamed") : branch.name(),
                 released,
                 model.kept.size(),
                 dec_ready_low_run,
                 marked_state()
                 ));
      end else begin
        $display(
            "RESULT round %0d: %0d micro-ops in flight, first correct-path micro-op enters RN1 %0d cycles after the resolution of a branch %s (required 2)",
            r, inflight, watch_accept + 1 - resolve,
            bound ? string'("bound for want of a slot") : string'("with its own checkpoint"));
        if (watch_accept + 1 - resolve != 2)
          log.fail($sformatf(
                   "round %0d: restart took %0d cycles, the requirement is 2",
                   r,
                   watch_accept + 1 - resolve
                   ));
        if (inflight < 200)
          log.fail($sformatf(
                   "round %0d: only %0d micro-ops in flight at the mispredict", r, inflight));
      end
      exec.hold_mark.delete(60);
      exec.hold_mark.delete(61);
      watch_pos = '1;

      // Fetch the rest of the round first, because a bound branch restarts well before itself
      for (int n = 0; n < 3000 && !aborted && stream.script.size() > 0; n++) tick();
      drain(3000);
      marked.delete();
    end
  endtask

  task test_reset(bit first);
    for (int phase = 0; phase < 3 && !aborted; phase++) begin
      if (phase > 0) begin
        int hold;
        hold = 2 + int'($urandom % 6);
        log.note($sformatf(
                 "reset asserted in mid-traffic, %0d micro-ops in flight", model.kept.size()));
        reset_block(hold);
      end
      if (first) begin
        // Offer a group in the first cycle after reset
        tick();
        if (!(pend_valid && pend_cycle == cycle))
          log.fail("decode group offered in the first cycle after reset was not taken");
        else log.note("decode group taken in the first cycle after reset");
      end
      run_cycles(k.cycles + int'($urandom % 2000));
      log.note(
          $sformatf(
          "progress: %0d retired, %0d operands checked", model.retired_count, model.checked_operands
          ));
    end
    drain(5000);
  endtask

  // Check whether some instance of a marked micro-op has retired
  function bit mark_retired(int mark);
    foreach (marked[i]) if (marked[i].mark == mark && marked[i].retired) return 1'b1;
    return 1'b0;
  endfunction

  // Run until a marked micro-op retires, reporting progress
  task wait_retired(int mark, int limit);
    int waited;
    waited = 0;
    while (!aborted && waited < limit && !mark_retired(
        mark
    )) begin
      tick();
      waited++;
      if (waited % 1000 == 0)
        log.note($sformatf(
                 "waiting for mark %0d: %0d retired, %0d flushes",
                 mark,
                 model.retired_count,
                 flush_count()
                 ));
    end
    if (!aborted && !mark_retired(mark))
      log.fail($sformatf("marked micro-op %0d did not retire in %0d cycles", mark, limit));
  endtask

  function spk_tb_item mem(uclass_e uc, areg_t base, areg_t data, areg_t dst, longint unsigned addr,
                           int mark);
    spk_tb_item it;
    it = item(uc, base, data, dst, mark);
    it.addr = addr;
    return it;
  endfunction

  task test_replay_repeat();
    int rounds;
    int reached;
    int worst;
    rounds  = 12;
    reached = 0;
    worst   = 0;
    log.note("replay_repeat: a load that runs ahead of a store behind a divide, after a branch");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      longint unsigned addr;
      spk_tb_item it;
      int count;
      addr = 64'h1000 + 64'(r) * 64;
      stream.script.push_back(item(UC_BRANCH, xr(2), xr(2), none(), 0));
      stream.script.push_back(item(UC_DIV, xr(2), xr(2), xr(5), 0));
      stream.script.push_back(item(UC_ALU, xr(10), xr(5), xr(6), 0));
      stream.script.push_back(mem(UC_STORE, xr(6), xr(7), none(), addr, 200 + r));
      stream.script.push_back(mem(UC_LOAD, xr(11), none(), xr(8), addr, 300 + r));
      it = item(UC_ALU, xr(8), xr(2), xr(12), 400 + r);
      it.end_group = 1;
      stream.script.push_back(it);
      wait_retired(400 + r, 3000);
      count = exec.violations_at.exists(300 + r) ? exec.violations_at[300+r] : 0;
      if (count > 0) reached++;
      if (count > worst) worst = count;
      log.note($sformatf("round %0d: %0d violations on the load before it retired", r, count));
      if (count > 2)
        log.fail($sformatf(
                 "round %0d: the same violation repeated %0d times (at most 2 expected)", r, count
                 ));
    end
    drain(3000);
    $display("RESULT replay_repeat: %0d of %0d rounds replayed, at most %0d violations per load",
             reached, rounds, worst);
    if (reached == 0) log.fail("the load never ran ahead of its store, so nothing was replayed");
  endtask

  task test_precise_drain();
    int rounds;
    rounds = 8;
    log.note("precise_drain: a load that needs its region's store to drain asks for precise mode");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      longint unsigned addr;
      spk_tb_item it;
      longint asks;
      asks = exec.drain_holds;
      addr = 64'h2000 + 64'(r) * 64;
      stream.script.push_back(item(UC_BRANCH, xr(2), xr(2), none(), 0));
      stream.script.push_back(item(UC_ALU, xr(3), none(), xr(1), 0));
      stream.script.push_back(mem(UC_STORE, xr(10), xr(1), none(), addr, 500 + r));
      stream.script.push_back(mem(UC_LOAD, xr(10), none(), xr(2), addr, 600 + r));
      it = item(UC_ALU, xr(2), xr(3), xr(14), 700 + r);
      it.end_group = 1;
      stream.script.push_back(it);
      wait_retired(700 + r, 3000);
      log.note($sformatf(
               "round %0d: %0d precise requests, %0d cycles in precise mode so far",
               r,
               exec.drain_holds - asks,
               precise_cycles
               ));
    end
    drain(3000);
    $display(
        "RESULT precise_drain: %0d precise requests, %0d loads marked, %0d marked loads restored the committed checkpoint, %0d replayed, %0d cycles in precise mode",
        exec.drain_holds, precise_marks, precise_offers, precise_as_replay, precise_cycles);
    if (exec.drain_holds == 0) log.fail("no load had to wait for its store");
    if (precise_offers == 0) log.fail("precise mode was never entered from a load request");
  endtask

  task test_nonrep_irq();
    int rounds;
    int taken;
    rounds = 6;
    taken  = 0;
    log.note(
        "nonrep_irq: device loads in precise mode with an interrupt pending during the access");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      stream.script.push_back(item(UC_BRANCH, xr(2), xr(2), none(), 0));
      stream.script.push_back(item(UC_ALU, xr(2), none(), xr(12), 0));
      it = item(UC_LOAD, xr(11), none(), xr(15), 800 + r);
      it.device = 1;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_ALU, xr(15), xr(2), xr(16), 0));
      it = item(UC_BRANCH, xr(2), xr(16), none(), 900 + r);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);
      wait_retired(900 + r, 3000);
      run_cycles(40);
    end

    // Keep micro-ops in flight after the last access, because an interrupt is taken only
    // while the ROB is not empty
    for (int n = 0; n < 24; n++) begin
      spk_tb_item it;
      it = item(UC_ALU, xr(2), none(), xr(17), n == 23 ? 990 : 0);
      it.gap_after = 4;
      stream.script.push_back(it);
    end
    wait_retired(990, 3000);
    drain(3000);

    // Compare every access with the interrupt traps and flushes around it
    foreach (exec.nonrep_rise[i]) begin
      longint rise;
      longint fall;
      longint first;
      rise  = exec.nonrep_rise[i];
      fall  = i < exec.nonrep_fall.size() ? exec.nonrep_fall[i] : cycle;
      first = -1;
      foreach (irq_trap_cycles[j])
      if (irq_trap_cycles[j] >= rise + 2 && irq_trap_cycles[j] < fall)
        log.fail($sformatf(
                 "interrupt trap at %0d while lsu_spk_nonrep_rt was high from %0d to %0d",
                 irq_trap_cycles[j],
                 rise,
                 fall - 1
                 ));
      foreach (interrupt_cycles[j])
      if (first < 0 && interrupt_cycles[j] > rise) first = interrupt_cycles[j];
      if (first >= fall && first <= fall + 300) taken++;
      $display("RESULT access %0d: non-repeatable from %0d to %0d, interrupt flush at %0d", i,
               rise, fall - 1, first);
      if (first < 0 || first > fall + 300)
        log.fail($sformatf("access %0d: interrupt not taken within 300 cycles after it", i));
    end
    for (int r = 0; r < rounds; r++) begin
      int count;
      count = exec.device_access.exists(800 + r) ? exec.device_access[800+r] : 0;
      if (count != 1)
        log.fail($sformatf("round %0d: device load performed %0d times, expected once", r, count));
    end
    $display("RESULT nonrep_irq: %0d accesses, %0d interrupts taken after the access, %0d blocked",
             exec.nonrep_rise.size(), taken, nonrep_blocked_irq);
    if (exec.nonrep_rise.size() < rounds) log.fail("not every device load started its access");
  endtask

  task test_same_ckpt_tie();
    int rounds;
    int ties;
    rounds = 10;
    ties   = 0;
    log.note("same_ckpt_tie: a mispredict and a violation on a load bound to its checkpoint");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    exec.tie_mark = 1100;
    for (int r = 0; r < rounds && !aborted; r++) begin
      longint unsigned addr;
      spk_tb_item it;
      spk_tb_item branch;
      int ties_before;
      ties_before = exec.tie_cycles.size();
      addr = 64'h3000 + 64'(r) * 64;
      stream.script.push_back(item(UC_DIV, xr(2), xr(2), xr(5), 0));
      stream.script.push_back(mem(UC_STORE, xr(5), xr(7), none(), addr, 1000 + r));
      exec.hold_mark[1000+r] = 1;
      branch = item(UC_BRANCH, xr(5), xr(2), none(), 1100 + r);
      branch.force_mp = 1;
      branch.wrong_path.push_back(mem(UC_LOAD, xr(11), none(), xr(8), addr, 1200 + r));
      branch.wrong_path.push_back(item(UC_ALU, xr(8), xr(2), xr(9), 0));
      stream.script.push_back(branch);
      it = item(UC_ALU, xr(2), none(), xr(9), 1300 + r);
      it.end_group = 1;
      it.gap_after = 10;
      stream.script.push_back(it);
      wait_retired(1300 + r, 3000);

      // The flush two cycles after the tie must be the mispredict of the branch
      if (exec.tie_cycles.size() > ties_before) begin
        longint tie;
        spk_tb_uop b;
        int hit;
        tie = exec.tie_cycles[$];
        b   = null;
        foreach (marked[i])
        if (marked[i].mark == 1100 + r && marked[i].resolve_cycle == tie) b = marked[i];
        hit = -1;
        foreach (flush_cycle_log[i]) if (flush_cycle_log[i] == tie + 2) hit = i;
        ties++;
        if (b == null || hit < 0)
          log.fail($sformatf("round %0d: no flush two cycles after the tie at %0d", r, tie));
        else begin
          log.note($sformatf(
                   "round %0d: tie at %0d, flush %s from sequence %0d (branch at %0d)",
                   r,
                   tie,
                   flush_kind_log[hit].name(),
                   flush_kseq_log[hit],
                   b.kseq
                   ));
          if (flush_kind_log[hit] != RK_MISPREDICT || flush_kseq_log[hit] != b.kseq + 1)
            log.fail($sformatf(
                     "round %0d: flush %s from sequence %0d, expected RK_MISPREDICT after %s",
                     r,
                     flush_kind_log[hit].name(),
                     flush_kseq_log[hit],
                     b.name()
                     ));
        end
      end else log.note($sformatf("round %0d: the load had not run when the branch resolved", r));
      if (mark_retired(1200 + r)) log.fail($sformatf("round %0d: the wrong-path load retired", r));
    end
    drain(3000);
    $display("RESULT same_ckpt_tie: %0d of %0d rounds met the mispredict with the violation", ties,
             rounds);
    if (ties == 0) log.fail("the violation never met the mispredict in one cycle");
  endtask

  task test_precise_trap_state();
    int rounds;
    int restores;
    int reads_after_trap;
    int reads_after_restore;
    rounds = 8;
    restores = 0;
    reads_after_trap = 0;
    reads_after_restore = 0;
    log.note("precise_trap_state: a trap behind a write of x5, then a restore in the handler");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      bit by_replay;
      spk_tb_item it;
      longint trap_cycle;
      longint restore_cycle;
      int flushes;
      by_replay = r % 2 == 0;

      // Map x5 in the committed checkpoint
      stream.script.push_back(item(UC_ALU, xr(2), none(), xr(5), 0));
      it = item(UC_BRANCH, xr(2), xr(5), none(), 0);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);

      // Write x5 and fault in the next region
      stream.script.push_back(item(UC_ALU, xr(10), xr(2), xr(5), 1400 + r));
      it = item(UC_LOAD, xr(11), none(), xr(9), 0);
      it.exec_fault = 1;
      it.cause = CAUSE_W'(13);
      it.end_group = 1;
      stream.script.push_back(it);

      // Handler: read x5, then a replay or an interrupt in its first region
      stream.script.push_back(item(UC_ALU, xr(5), xr(2), xr(12), 1500 + r));
      stream.script.push_back(item(UC_DIV, xr(2), xr(2), xr(6), 0));
      if (by_replay) begin
        // Hold the store until the handler's load has run, so that only the handler replays
        stream.script.push_back(mem(UC_STORE, xr(6), xr(7), none(), 64'h4000, 1650 + r));
        exec.hold_mark[1650+r] = 1;
        stream.script.push_back(mem(UC_LOAD, xr(11), none(), xr(13), 64'h4000, 1600 + r));
      end else stream.script.push_back(item(UC_ALU, xr(6), none(), xr(13), 1600 + r));
      it = item(UC_ALU, xr(5), xr(2), xr(14), 1700 + r);
      it.end_group = 1;
      stream.script.push_back(it);
      it = item(UC_BRANCH, xr(2), xr(14), none(), 1800 + r);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);

      // Raise the interrupt or release the store once the handler runs after the trap
      trap_cycle = -1;
      restore_cycle = -1;
      flushes = flush_cycle_log.size();
      for (int waited = 0; waited < 3000 && !aborted && !mark_retired(1800 + r); waited++) begin
        tick();
        for (; flushes < flush_cycle_log.size(); flushes++) begin
          if (flush_kind_log[flushes] == RK_TRAP && trap_cycle < 0)
            trap_cycle = flush_cycle_log[flushes];
          else if (trap_cycle >= 0 && restore_cycle < 0 &&
                   flush_kind_log[flushes] == (by_replay ? RK_REPLAY : RK_INTERRUPT))
            restore_cycle = flush_cycle_log[flushes];
        end
        if (trap_cycle >= 0 && restore_cycle < 0)
          foreach (marked[i]) begin
            if (!by_replay && marked[i].mark == 1500 + r && marked[i].accept_cycle > trap_cycle &&
                !marked[i].squashed)
              exec.irq = 1'b1;
            if (by_replay && marked[i].mark == 1600 + r && marked[i].accept_cycle > trap_cycle &&
                marked[i].ran)
              exec.hold_mark.delete(1650 + r);
          end
      end
      exec.irq = 1'b0;
      exec.hold_mark.delete(1650 + r);
      if (!mark_retired(1800 + r)) log.fail($sformatf("round %0d did not retire", r));
      if (trap_cycle < 0) log.fail($sformatf("round %0d: the faulting load took no trap", r));
      else if (restore_cycle < 0)
        log.fail($sformatf(
                 "round %0d: no %s restore in the handler's first region after the trap at %0d",
                 r,
                 by_replay ? string'("replay") : string'("interrupt"),
                 trap_cycle
                 ));
      else begin
        restores++;

        // The restore must return to the handler's first micro-op, the committed checkpoint
        foreach (flush_cycle_log[i])
        if (flush_cycle_log[i] == restore_cycle)
          foreach (marked[j])
          if (marked[j].mark == 1500 + r && marked[j].accept_cycle > trap_cycle &&
              marked[j].accept_cycle < restore_cycle && flush_kseq_log[i] != marked[j].kseq)
            log.fail($sformatf(
                     "round %0d: restore at %0d flushed from sequence %0d, the handler starts at %0d",
                     r,
                     restore_cycle,
                     flush_kseq_log[i],
                     marked[j].kseq
                     ));
      end

      // Count the reads of x5 after the trap and after the restore, each checked against the add
      foreach (marked[i])
      if ((marked[i].mark == 1500 + r || marked[i].mark == 1700 + r) && marked[i].issued &&
          trap_cycle >= 0 && marked[i].issue_cycle > trap_cycle) begin
        if (marked[i].prod[0] == null || marked[i].prod[0].mark != 1400 + r)
          log.fail($sformatf("round %0d: %s does not read x5 from the add", r, marked[i].name()));
        if (restore_cycle >= 0 && marked[i].issue_cycle > restore_cycle) reads_after_restore++;
        else reads_after_trap++;
      end
      log.note($sformatf(
               "round %0d (%s): trap flush at %0d, restore at %0d",
               r,
               by_replay ? string'("replay") : string'("interrupt"),
               trap_cycle,
               restore_cycle
               ));
    end
    drain(3000);
    $display(
        "RESULT precise_trap_state: %0d rounds, %0d restores in the handler, x5 read %0d times after the trap and %0d after the restore",
        rounds, restores, reads_after_trap, reads_after_restore);
    if (reads_after_trap == 0) log.fail("x5 was never read after a trap");
    if (reads_after_restore == 0) log.fail("x5 was never read after a restore in the handler");
  endtask

  //--------------------------------------------------------------------------
  // Reporting
  //--------------------------------------------------------------------------

  // Describe the marked micro-ops of a directed test
  function string marked_state();
    string text;
    text = "";
    foreach (marked[i])
    if (marked[i].mark >= 60 && marked[i].mark <= 62)
      text = {
        text,
        $sformatf(
            "; %s mark %0d in RN2 at %0d, issued %0d at %0d result %0d at %0d squashed %0d",
            marked[i].name(),
            marked[i].mark,
            marked[i].rn2_cycle,
            marked[i].issued,
            marked[i].issue_cycle,
            marked[i].has_result,
            marked[i].result_cycle,
            marked[i].squashed
        )
      };
    return text;
  endfunction

  function longint flush_count();
    longint n;
    n = 0;
    foreach (flush_kind_count[i]) n += flush_kind_count[i];
    return n;
  endfunction

  function string verdict(bit met, string target);
    if (met) return {"(", target, " met)"};
    return {"MISSED (", target, ")"};
  endfunction

  function void need(longint count, string what);
    if (count == 0) log.fail($sformatf("coverage: no %s in this run", what));
  endfunction

  // Print the idiom figures, and require every kind in a test with idiom marks in its stream
  function void report_idioms();
    $display(
        "RESULT idioms: %0d micro-ops renamed to a constant (%0d retired, %0d taken by RN1 by the counter probe), %0d operands issued from a constant, %0d marked micro-ops executed (%0d moves)",
        model.elim_count, model.elim_retired, elim_taken, model.const_operands,
        model.marked_executed, model.moves_executed);
    $display(
        "RESULT moves: %0d eliminated by the model (%0d retired), %0d operands read through one, %0d moves in chains, %0d overwrites of a move's source or destination",
        model.move_count, model.move_retired, model.move_operands, stream.move_chains,
        stream.move_overwrites);
    if (k.idiom_pm == 0 || k.test == "cosim") return;
    need(model.elim_retired, "micro-op renamed to a constant and retired");
    need(model.const_operands, "operand issued from a constant");
    need(model.marked_executed - model.moves_executed, "constant mark that rename ignores");
    if (k.idiom_insert) return;
    need(model.moves_executed, "move that executes");
    need(model.move_retired, "eliminated move retired");
    need(model.move_operands, "operand read through an eliminated move");
  endfunction

  function void print_recovery();
    $display(
        "RESULT flushes: mispredict %0d, bound mispredict %0d, replay %0d, exception %0d, interrupt %0d, serial %0d, trap %0d",
        flush_kind_count[RK_MISPREDICT], flush_kind_count[RK_BOUND], flush_kind_count[RK_REPLAY],
        flush_kind_count[RK_EXCEPTION], flush_kind_count[RK_INTERRUPT],
        flush_kind_count[RK_SERIAL], flush_kind_count[RK_TRAP]);
    $display(
        "RESULT two mispredicts in a cycle %0d, mispredict with RN2 checkpoint and bank stall %0d",
        cov_two_mp, cov_mp_ckpt_stall);
    $display(
        "RESULT resolutions for flushed branches %0d (mispredicting %0d), replays to the committed checkpoint %0d",
        cov_flushed_resolution, cov_flushed_mp_resolution, cov_replay_committed);
    $display(
        "RESULT violations %0d (precise %0d, %0d loads marked, %0d marked loads restored the committed checkpoint, %0d replayed in precise mode), exceptions reported %0d, cycles in precise mode %0d",
        exec.violations, exec.precise_violations, precise_marks, precise_offers, precise_as_replay,
        exec.exec_faults, precise_cycles);
  endfunction

  `include "spk_tb_test_corner.svh"

  task run();
    string test;
    bit known;
    if (!$value$plusargs("TEST=%s", test)) test = "rand_stream";
    if (!$value$plusargs("SEED=%d", k.seed)) k.seed = 1;
    if (!$value$plusargs("MAXERR=%d", log.max_errors)) log.max_errors = 20;
    replay_on = $test$plusargs("REPLAY");
    exc_on = $test$plusargs("EXC");
    irq_on = $test$plusargs("IRQ");
    trace = $test$plusargs("TRACE");
    process::self().srandom(k.seed);
    known = configure(test);
    if ($value$plusargs("CYCLES=%d", k.cycles))
      log.note($sformatf("stream length %0d cycles", k.cycles));
    $display("tb_top: test %s, seed %0d", test, k.seed);

    // Hold reset for a few cycles from the start
    vif.rst_n = 1'b0;
    drive_idle();
    cycle = 0;
    fresh_state();
    repeat (4) @(negedge vif.clk);
    vif.rst_n = 1'b1;
    fresh_state();

    if (!known) log.fail($sformatf("unknown test %s", test));
    else
      case (test)
        "rand_stream": test_rand_stream();
        "same_reg": test_same_reg();
        "redirect_storm", "redirect_replay", "redirect_exc", "redirect_irq": test_redirect();
        "b2b_alu": test_b2b_alu();
        "late_consumer": test_late_consumer();
        "steer_uneven": test_steer_uneven();
        "mispredict_latency": test_mispredict_latency(0);
        "mispredict_latency_bound": test_mispredict_latency(1);
        "reset_mid": test_reset(0);
        "reset_first": test_reset(1);
        "wb_ar_rr": test_wb_ar_rr();
        "mp_ckpt_stall": test_mp_ckpt_stall();
        "replay_committed": test_replay_committed();
        "filter_ckpt": test_filter_ckpt();
        "wq_full_burst": test_wq_full_burst();
        "replay_repeat": test_replay_repeat();
        "precise_drain": test_precise_drain();
        "nonrep_irq": test_nonrep_irq();
        "same_ckpt_tie": test_same_ckpt_tie();
        "precise_trap_state": test_precise_trap_state();
        "perf_counters": test_perf_counters();
        "perf_reset": test_perf_reset();
        "perf_bound_lsq": test_perf_bound_lsq();
        "cosim": begin
          spk_tb_cosim_test cosim_test;
          cosim_test = new(this);
          cosim_test.run();
        end
        "load_miss": test_load_miss();
        "load_to_use": test_load_to_use();
        "load_stress": test_redirect();
        "nonrep_store": test_nonrep_store();
        "nonrep_random": test_nonrep_random();
        "nonrep_rerun_branch": test_nonrep_rerun_branch();
        "precise_entry": test_precise_entry();
        "precise_sys_close": test_precise_sys_close();
        "slot_reuse": test_slot_reuse();
        "pair_bus": test_pair_bus();
        "pair_div": test_pair_div();
        "pair_pick": test_pair_pick();
        "pair_f2i": test_pair_f2i();
        "hist_ds_hold": test_hist_ds_hold();
        "hist_realloc": test_hist_realloc();
        "hist_filtered": test_hist_filtered();
        "hist_restore": test_hist_restore();
        "hist_mixed": test_hist_mixed();
        "div_b2b": test_div_b2b();
        "div_ready_low": test_div_ready_low();
        "ckpt3_mispredict": test_ckpt3_mispredict();
        "ckpt3_filter": test_ckpt3_filter();
        "ckpt3_replay": test_ckpt3_replay();
        "ckpt3_committed": test_ckpt3_committed();
        "precise_retired_trap": test_precise_retired_trap();
        "precise_retired_replay": test_precise_retired_replay();
        "irq_region_retire": test_irq_region_retire();
        "bound_group4": test_bound_group4();
        "bound_live": test_bound_slots(0);
        "bound_committed": test_bound_slots(1);
        "bound_precise": test_bound_precise();
        "bound_tie": test_bound_tie();
        "bound_late": test_bound_late();
        "bound_trap": test_bound_trap();
        "bound_stale_restart": test_bound_stale_restart();
        "bound_point_full": test_bound_point_full();
        "retire_sys_younger": test_retire_sys_younger();
        "retire_irq_two": test_retire_irq_two();
        "retire_full_rob": test_retire_full_rob();
        "full_rob_flush": test_full_rob_flush();
        "restart_next_cycle": test_restart_next_cycle();
        "restart_replay": test_restart_replay();
        "restart_own_bound": test_restart_own_bound();
        "nonrep_late_viol": test_nonrep_late_viol();
        "restart_head_replay": test_restart_head_replay();
        "precise_busy": test_precise_busy();
        "precise_after_exc": test_precise_after_exc();
        "precise_two": test_precise_two();
        "precise_irq": test_precise_irq();
        "idiom_read": test_idiom_read();
        "idiom_copy": test_idiom_copy();
        "idiom_prev": test_idiom_prev();
        "idiom_mispredict": test_idiom_mispredict();
        "idiom_trap": test_idiom_trap();
        "idiom_conflict": test_idiom_conflict();
        "idiom_ignored": test_idiom_ignored();
        "idiom_steer": test_idiom_steer();
        "move_x0": test_move_x0();
        "move_read": test_move_read();
        "move_filter": test_move_filter();
        "move_chain": test_move_chain();
        "move_precise": test_move_precise();
        "move_share": test_move_share();
        "perf_move": test_perf_move();
        default: ;
      endcase

    // Final accounting
    if (!aborted && model.kept.size() != 0)
      log.fail($sformatf("%0d micro-ops never retired", model.kept.size()));
    report_loads();
    if (k.idiom_pm > 0 || model.elim_count > 0 || model.marked_executed > 0) report_idioms();
    $display(
        "RESULT micro-ops kept %0d, retired %0d, squashed %0d, discarded %0d, operands checked %0d, unchecked %0d",
        model.kept_count, model.retired_count, model.squashed_count, discarded,
        model.checked_operands, model.src_unchecked);
    $display("RESULT %0d cycles, %0d results, %0d resolutions, %0d mispredicts", cycle,
             exec.results, exec.resolutions, exec.mispredicts);
    filter.report();
    perf.report();
    if (log.errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d %s, the first at %s", log.errors,
               log.errors == 1 ? string'("error") : string'("errors"), log.first);
      $fatal(1, "%0d errors", log.errors);
    end
  endtask

  `include "spk_tb_test_perf.svh"
  `include "spk_tb_test_load.svh"
  `include "spk_tb_test_nonrep.svh"
  `include "spk_tb_test_close.svh"
  `include "spk_tb_test_slot.svh"
  `include "spk_tb_test_pair.svh"
  `include "spk_tb_test_f2i.svh"
  `include "spk_tb_test_ckpt.svh"
  `include "spk_tb_test_hist.svh"
  `include "spk_tb_test_bound.svh"
  `include "spk_tb_test_point.svh"
  `include "spk_tb_test_retire.svh"
  `include "spk_tb_test_fullrob.svh"
  `include "spk_tb_test_restart.svh"
  `include "spk_tb_test_precise.svh"
  `include "spk_tb_test_idiom.svh"
  `include "spk_tb_test_move.svh"
endclass
