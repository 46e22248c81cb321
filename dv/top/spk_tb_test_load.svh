// Load-miss and load-to-use tests

  // Counts of the load-miss cases, by name
  longint load_case[string];

  function spk_tb_uop uop_at_ftag(logic [FTAG_W-1:0] ftag);
    if (!model.by_ftag.exists(tag_t'(ftag))) return null;
    return model.by_ftag[tag_t'(ftag)];
  endfunction

  // Follow every micro-op through RN1, RN2, RR and its queue write, and check that the result
  // registers hold only results that were presented in the previous cycle
  function void note_stages();
    for (int s = 0; s < DEC_WIDTH; s++) begin
      spk_tb_uop u;
      if (vif.probe_head_valid_rn1[s]) begin
        u = uop_at_ftag(vif.probe_head_ftag_rn1[s]);
        if (u != null) begin
          if (u.rn1_first < 0) u.rn1_first = cycle;
          u.rn1_last = cycle;
        end
      end
      if (vif.probe_group_rn2[s].valid) begin
        u = uop_at_ftag(vif.probe_group_rn2[s].ftag);
        if (u != null) u.rn2_last = cycle;
      end
      if (vif.probe_group_valid_rr[s]) begin
        u = uop_at_ftag(vif.probe_group_ftag_rr[s]);
        if (u != null) begin
          if (u.rr_first < 0) u.rr_first = cycle;
          u.rr_last = cycle;
        end
      end
    end
    for (int w = 0; w < NUM_QUEUES * MAX_IQ_WRITES; w++)
    if (vif.probe_write_valid_ds[w]) begin
      spk_tb_uop u;
      u = uop_at_ftag(vif.probe_write_ftag_ds[w]);
      if (u != null && u.iq_cycle < 0) u.iq_cycle = cycle;
    end

    for (int b = 0; b < NUM_INT_BUSES; b++)
    if (vif.probe_int_wb[b].valid) check_result_owner(vif.probe_int_wb[b], "int", b);
    for (int b = 0; b < NUM_FP_BUSES; b++)
    if (vif.probe_fp_wb[b].valid) check_result_owner(vif.probe_fp_wb[b], "FP", b);
  endfunction

  function void check_result_owner(result_t r, string file, int bus);
    int cut;
    spk_tb_uop u;
    cut = model.cut_of(r.rob);
    if (cut >= model.kept.size()) return;
    u = model.kept[cut];
    if (u.result_cycle != cycle - 1)
      log.fail($sformatf(
               "%s result register %0d holds a result for %s, which presented none in cycle %0d%s",
               file,
               bus,
               u.name(),
               cycle - 1,
               u.kills > 0 ? $sformatf(
                   " (killed at %0d)", u.kill_cycle
               ) : string'("")
               ));
  endfunction

  // Stage of a micro-op in a given cycle, from the cycles seen at the probe points
  function string stage_at(spk_tb_uop u, longint c);
    if (u.squashed && u.squash_cycle <= c) return "squashed";
    if (u.rn1_first >= 0 && c >= u.rn1_first && c <= u.rn1_last) return "RN1";
    if (u.rn2_cycle >= 0 && c >= u.rn2_cycle && c <= u.rn2_last) return "RN2";
    if (u.rn2_last >= 0 && u.rr_first >= 0 && c > u.rn2_last && c < u.rr_first) return "AR";
    if (u.rr_first >= 0 && c >= u.rr_first && c <= u.rr_last) return "RR";
    if (u.rr_last >= 0 && u.iq_cycle >= 0 && c > u.rr_last && c <= u.iq_cycle) return "DS";
    if (u.iq_cycle >= 0 && c > u.iq_cycle) return "IQ";
    if (u.rn1_first < 0 || c < u.rn1_first) return "DQ";
    return "unknown";
  endfunction

  function void count_case(string name);
    if (load_case.exists(name)) load_case[name]++;
    else load_case[name] = 1;
  endfunction

  function longint case_count(string name);
    return load_case.exists(name) ? load_case[name] : 0;
  endfunction

  // Push one scripted micro-op, closing the decode group when asked
  function void push(spk_tb_item it, bit last = 0);
    it.end_group = last;
    stream.script.push_back(it);
  endfunction

  function spk_tb_item miss_load(areg_t base, areg_t dst, int mark);
    exec.miss_mark[mark] = 1;
    return item(UC_LOAD, base, none(), dst, mark);
  endfunction

  function spk_tb_uop find_mark(int mark);
    spk_tb_uop found;
    found = null;
    foreach (marked[i]) if (marked[i].mark == mark) found = marked[i];
    return found;
  endfunction

  // Missing load followed by a steady stream of dependents, so that at the cancel some wait in
  // the queues behind older ones and others are in every stage from RN1 to DS
  task miss_stages(int base);
    push(miss_load(xr(2), xr(8), base), 1);
    for (int g = 0; g < 14; g++) begin
      push(item(UC_ALU, xr(8), xr(2), xr(20 + (2 * g) % 8), base + 1));
      push(item(UC_ALU, xr(8), none(), xr(20 + (2 * g + 1) % 8), base + 1), 1);
    end
    push(item(UC_ALU, xr(2), none(), xr(28), base + 9), 1);
    wait_retired(base + 9, 3000);
  endtask

  // Missing load whose integer dependents are held off their ports by a low ready, with a store
  // on the unblocked store port as the witness that the load woke its dependents
  task miss_held(int base);
    spk_tb_uop load;
    int waited;
    exec.block_ports = 9'b0_0000_1111;
    push(miss_load(xr(2), xr(8), base));
    push(item(UC_ALU, xr(8), none(), xr(20), base + 1));
    push(item(UC_ALU, xr(8), xr(2), xr(21), base + 1));
    push(item(UC_STORE, xr(2), xr(8), none(), base + 2), 1);
    push(item(UC_ALU, xr(2), none(), xr(28), base + 9), 1);

    // Release the ports in the cycle after the cancel
    waited = 0;
    load   = null;
    while (!aborted && waited < 400 && (load == null || load.cancel_cycle < 0 ||
                                         cycle <= load.cancel_cycle)) begin
      tick();
      waited++;
      if (load == null) load = find_mark(base);
    end
    exec.block_ports = '0;
    if (load == null || load.cancel_cycle < 0)
      log.fail($sformatf("held round at mark %0d: the load did not miss in 400 cycles", base));
    else count_case("held_round");
    wait_retired(base + 9, 3000);
  endtask

  // Missing load with a child and grandchild, a load that takes its address from it, and an
  // FP load with an FP dependent
  task miss_shadow(int base);
    push(miss_load(xr(2), xr(8), base));
    push(item(UC_ALU, xr(8), none(), xr(20), base + 1));
    push(item(UC_ALU, xr(20), xr(2), xr(21), base + 3));
    push(item(UC_LOAD, xr(8), none(), xr(9), base + 4));
    push(item(UC_ALU, xr(9), none(), xr(22), base + 5), 1);
    push(miss_load(xr(2), fr(3), base + 6));
    push(item(UC_FPU, fr(3), fr(3), fr(4), base + 7), 1);
    push(item(UC_ALU, xr(2), none(), xr(28), base + 9), 1);
    wait_retired(base + 9, 3000);
  endtask

  // Four missing loads in one group, two to each load queue, so both ports miss in one cycle
  task miss_pair(int base);
    push(miss_load(xr(2), xr(8), base));
    push(miss_load(xr(2), fr(3), base + 1));
    push(miss_load(xr(2), xr(9), base + 2));
    push(miss_load(xr(2), fr(4), base + 3), 1);
    push(item(UC_ALU, xr(8), xr(9), xr(20), base + 4));
    push(item(UC_FPU, fr(3), fr(4), fr(5), base + 5), 1);
    push(item(UC_ALU, xr(2), none(), xr(28), base + 9), 1);
    wait_retired(base + 9, 3000);
  endtask

  // Wrong-path load that issues one cycle before its mispredicting branch, so that its cancel
  // comes in the restore cycle. A held divide lets everything reach the queues first
  task miss_restore(int base);
    spk_tb_item branch;
    spk_tb_uop load;
    int waited;
    exec.hold_mark[base+5] = 1;
    push(item(UC_DIV, xr(2), xr(2), xr(19), base + 5));
    push(item(UC_ALU, xr(19), none(), xr(20), base + 6));
    push(item(UC_ALU, xr(20), xr(2), xr(21), base + 7));
    branch = item(UC_BRANCH, xr(21), xr(2), none(), base + 8);
    branch.force_mp = 1;
    branch.wrong_path.push_back(miss_load(xr(20), xr(8), base));
    branch.wrong_path.push_back(item(UC_ALU, xr(8), none(), xr(22), base + 1));
    push(branch, 1);
    push(item(UC_ALU, xr(2), none(), xr(28), base + 9), 1);

    // Release the divide once the wrong-path load is queued
    waited = 0;
    load   = null;
    while (!aborted && waited < 400 && (load == null || load.iq_cycle < 0)) begin
      tick();
      waited++;
      if (load == null) load = find_mark(base);
    end
    exec.hold_mark.delete(base + 5);
    if (load == null || load.iq_cycle < 0)
      log.fail($sformatf("restore round at mark %0d: the wrong-path load was not queued", base));
    wait_retired(base + 9, 3000);
  endtask

  // Pairs of loads on both ports with random outcomes, feeding micro-ops that read a hit and a
  // miss together, and back-to-back misses on one port
  task miss_mixed(int base);
    for (int n = 0; n < 6; n++) begin
      if ($urandom % 2 != 0) exec.miss_mark[base+2*n] = 1;
      if ($urandom % 2 != 0) exec.miss_mark[base+2*n+1] = 1;
      push(item(UC_LOAD, xr(2), none(), xr(8), base + 2 * n));
      push(item(UC_LOAD, xr(2), none(), xr(9), base + 2 * n + 1));
      push(item(UC_ALU, xr(8), xr(9), xr(20), base + 50));
      push(item(UC_ALU, xr(20), xr(8), xr(21), base + 51));
      push(item(UC_STORE, xr(9), xr(20), none(), base + 52), n % 2 == 1);
    end
    push(item(UC_ALU, xr(2), none(), xr(28), base + 99), 1);
    wait_retired(base + 99, 3000);
  endtask

  // Classify what each cancel met
  function void tally_load_miss();
    longint pairs;
    foreach (marked[i]) begin
      spk_tb_uop d;
      d = marked[i];
      for (int s = 0; s < NUM_SRC; s++) begin
        spk_tb_uop load;
        longint t;
        string stage;
        load = d.prod[s];
        if (load == null || !load.is_load() || load.cancel_cycle < 0) continue;
        t = load.issue_cycle;
        stage = stage_at(d, load.cancel_cycle);
        count_case({"stage ", stage});

        // In the queue at the load's wakeup broadcast. A killed sibling shows that the load woke
        // its dependents, so a dependent that was neither killed nor issued early was held off
        if (d.iq_cycle >= 0 && d.iq_cycle < t && !d.squashed) begin
          if (d.kills > 0) count_case("selected in the shadow and killed");
          else if (d.issued && sibling_killed(load, d)) begin
            if (load.mark >= 4000 && load.mark < 5000 && d.port <= int'(PORT_I3))
              count_case("woken, held off by ready low");
            else if (load.mark < 4000 || load.mark >= 5000)
              count_case("woken, held off by an older micro-op");
          end
        end

        // Grandchild woken through a child selected in the shadow
        if (d.kills > 0)
          foreach (marked[j]) begin
            spk_tb_uop g;
            g = marked[j];
            for (int gs = 0; gs < NUM_SRC; gs++)
            if (g.prod[gs] == d && g.iq_cycle >= 0 && g.iq_cycle < d.kill_cycle - 2) begin
              count_case("grandchild in the queue when its child was selected in the shadow");
              if (g.kills > 0) count_case("grandchild killed");
            end
          end

        // Load whose address comes from the missing load
        if (d.is_load() && s == 0 && d.kills > 0)
          count_case("load address from a missing load, killed");
      end

      // A hit and a miss presented within a cycle of each other, read by one micro-op
      if (!d.squashed)
        for (int a = 0; a < NUM_SRC; a++)
        for (int b = 0; b < NUM_SRC; b++) begin
          spk_tb_uop hit;
          spk_tb_uop miss;
          hit  = d.prod[a];
          miss = d.prod[b];
          if (hit != null && miss != null && hit.is_load() && miss.is_load() && hit.issued &&
              miss.issued && hit.cancel_cycle < 0 && miss.cancel_cycle >= 0 &&
              hit.issue_cycle - miss.issue_cycle <= 1 && miss.issue_cycle - hit.issue_cycle <= 1)
            count_case("one micro-op reading a hit and a miss of the same shadow");
        end

      // Misses on one port in consecutive cycles
      if (d.is_load() && d.cancel_cycle >= 0 && d.issued)
        foreach (marked[j])
        if (marked[j].is_load() && marked[j].cancel_cycle >= 0 && marked[j].issued &&
            marked[j].port == d.port && marked[j].issue_cycle == d.issue_cycle + 1)
          count_case("misses on one port in consecutive cycles");

      // Cancel in the restore cycle of a mispredict that squashes the load
      if (d.is_load() && d.cancel_cycle >= 0 && d.squashed)
        foreach (marked[j])
        if (marked[j].mispredict && marked[j].resolved && marked[j].kseq < d.kseq &&
            marked[j].resolve_cycle + 1 == d.cancel_cycle && d.squash_cycle > d.cancel_cycle)
          count_case("cancel in the restore cycle of a mispredict that squashes the load");
    end
  endfunction

  // Another dependent of the same load was selected in its shadow
  function bit sibling_killed(spk_tb_uop load, spk_tb_uop self);
    foreach (marked[i])
    if (marked[i] != self && marked[i].kills > 0)
      for (int s = 0; s < NUM_SRC; s++) if (marked[i].prod[s] == load) return 1'b1;
    return 1'b0;
  endfunction

  // Redirect traffic with three loads in ten missing, and hits that take no account of bank room
  function void configure_load_stress();
    k.cycles = 30000;
    k.full_width = 0;
    k.gap_pct = 5;
    k.sp_pct = 0;
    k.mp_pm = 150;
    k.wp_mp_pm = 250;
    k.w_sys = 3;
    k.w_load = 260;
    k.port_bp_pct = 10;
    k.commit_bp_pct = 15;
    k.credit_hold_pct = 20;
    k.throwaway = 1;
    k.load_miss_pm = 300;
    k.load_hit_room = 0;
  endfunction

  task test_load_miss();
    string needed[$];
    int rounds;
    rounds = 6;
    log.note(
        "load_miss: missing loads with dependents in every stage, held off, in the shadow, two deep, as an address, on both ports and in a restore cycle");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      miss_stages(3000 + 10 * r);
      miss_held(4000 + 10 * r);
      miss_shadow(5000 + 10 * r);
      miss_pair(6000 + 10 * r);
      miss_restore(7000 + 10 * r);
      miss_mixed(20000 + 100 * r);
      log.note($sformatf(
               "round %0d: %0d cancels, %0d kills, %0d operands checked",
               r,
               exec.cancels,
               model.killed_count,
               model.checked_operands
               ));
    end
    drain(3000);
    tally_load_miss();
    load_case["cancels on both load ports in one cycle"] = exec.cancel_pairs;
    needed = '{
        "stage RN1",
        "stage RN2",
        "stage AR",
        "stage RR",
        "stage DS",
        "woken, held off by ready low",
        "woken, held off by an older micro-op",
        "selected in the shadow and killed",
        "grandchild in the queue when its child was selected in the shadow",
        "load address from a missing load, killed",
        "cancels on both load ports in one cycle",
        "cancel in the restore cycle of a mispredict that squashes the load",
        "one micro-op reading a hit and a miss of the same shadow",
        "misses on one port in consecutive cycles"
    };
    foreach (load_case[name]) $display("RESULT load_miss case %-70s %0d", name, load_case[name]);
    foreach (needed[i])
      if (case_count(needed[i]) == 0)
        log.fail($sformatf("load_miss case not reached: %s", needed[i]));
  endtask

  // Chains in which every hitting load feeds an ALU, a store, a load or an FP micro-op
  task test_load_to_use();
    int hist  [8];
    int links;
    int bad;
    int lat;
    lat = int'(CFG_SERVER.lat_load);
    log.note($sformatf(
             "load_to_use: dependents of hitting loads, expected %0d cycles after the load", lat));
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int b = 0; b < 60; b++) begin
      push(item(UC_LOAD, xr(5), none(), xr(6), 1));
      push(item(UC_STORE, xr(2), xr(6), none(), 1));
      push(item(UC_ALU, xr(6), none(), xr(5), 1));
      push(item(UC_LOAD, xr(5), none(), xr(5), 1));
      push(item(UC_LOAD, xr(5), none(), xr(7), 1));
      push(item(UC_LOAD, xr(7), none(), fr(3), 1));
      push(item(UC_FPU, fr(3), none(), fr(4), 1));
      push(item(UC_F2I, fr(4), none(), xr(5), 1));
    end
    push(item(UC_ALU, xr(2), none(), xr(28), 2), 1);
    wait_retired(2, 8000);
    drain(3000);

    links = 0;
    bad   = 0;
    foreach (hist[i]) hist[i] = 0;
    foreach (marked[i]) begin
      spk_tb_uop c;
      c = marked[i];
      if (!c.issued) continue;
      for (int s = 0; s < NUM_SRC; s++) begin
        spk_tb_uop p;
        bit others_early;
        longint gap;
        p = c.prod[s];
        if (p == null || !p.is_load() || !p.issued || p.cancel_cycle >= 0) continue;
        if (c.iq_cycle < 0 || c.iq_cycle + 3 > p.issue_cycle) continue;
        others_early = 1'b1;
        for (int o = 0; o < NUM_SRC; o++)
        if (o != s && c.prod[o] != null && !c.prod[o].reset_state &&
            !(c.prod[o].has_result && c.prod[o].result_cycle <= p.issue_cycle))
          others_early = 1'b0;
        if (!others_early) continue;
        gap = c.issue_cycle - p.issue_cycle;
        links++;
        hist[gap>=7?7 : int'(gap)]++;
        if (gap != longint'(lat)) begin
          bad++;
          if (bad <= 5)
            log.fail(
                $sformatf(
                "%s issued %0d cycles after its load %s, expected %0d", c.name(), gap, p.name(), lat
                ));
        end
      end
    end
    $display(
        "RESULT load-to-use pairs measured %0d, gap 3: %0d, gap 4: %0d, gap 5: %0d, gap 6: %0d, more: %0d, less: %0d",
        links, hist[3], hist[4], hist[5], hist[6], hist[7], hist[0] + hist[1] + hist[2]);
    if (bad > 5) log.fail($sformatf("%0d dependents in all missed the load-to-use latency", bad));
    if (links < 200) log.fail($sformatf("only %0d load-to-use pairs could be measured", links));
    if (exec.cancels != 0 || model.killed_count != 0)
      log.fail($sformatf(
               "%0d cancels and %0d kills in a test where every load hits",
               exec.cancels,
               model.killed_count
               ));
  endtask

  // Print the load figures of every test and check that every killed micro-op came back
  function void report_loads();
    int lost;
    lost = 0;
    foreach (model.killed_log[i]) begin
      spk_tb_uop u;
      u = model.killed_log[i];
      if (!u.issued && !u.squashed) begin
        lost++;
        if (lost <= 5)
          log.fail($sformatf("%s was killed at %0d and never issued again", u.name(), u.kill_cycle
                   ));
      end
    end
    $display(
        "RESULT loads %0d hit, %0d missed (%0d for want of bank room), %0d cancels (%0d cycles with both ports), %0d kills (%0d with every operand valid)",
        exec.load_hits, exec.load_misses, exec.hits_without_room, exec.cancels, exec.cancel_pairs,
        model.killed_count, model.kills_with_valid_operands);
    if (k.load_miss_pm >= 50 && exec.load_hits + exec.load_misses >= 200 && exec.cancels == 0)
      log.fail("coverage: no load-miss cancel in this run");
  endfunction
