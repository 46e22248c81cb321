// Paired-queue tests

  //--------------------------------------------------------------------------
  // Cycle record of the paired-queue tests
  //--------------------------------------------------------------------------

  logic [NUM_BANKS-1:0][ROOM_W-1:0] pair_int_room[longint];
  logic [NUM_BANKS-1:0][ROOM_W-1:0] pair_fp_room[longint];
  logic [NUM_PORTS-1:0] pair_valid[longint];

  // Write-queue fills of wq_full_burst, per bank of each file
  int wave_queue[2][NUM_BANKS];
  int wave_count[2][NUM_BANKS];
  longint wave_last[2][NUM_BANKS];
  bit wave_filled[2][NUM_BANKS];
  int wave_fills[$];
  int wave_fill_bank[$];
  longint wave_fill_cycle[$];

  // Queue of a port: IA, IB, LD, ST, FP
  function int queue_of(int port);
    case (port)
      int'(PORT_I0), int'(PORT_I1): return 0;
      int'(PORT_I2), int'(PORT_I3): return 1;
      int'(PORT_L0), int'(PORT_L1): return 2;
      int'(PORT_S0):                return 4;
      default:                      return 3;
    endcase
  endfunction

  function string queue_name(int index);
    case (index)
      0:       return "IA";
      1:       return "IB";
      2:       return "LD";
      3:       return "FP";
      default: return "ST";
    endcase
  endfunction

  // Step one cycle and keep what the pair checks look back on
  task pair_tick();
    tick();
    pair_int_room[cycle] = vif.spk_exe_int_room_wb;
    pair_fp_room[cycle]  = vif.spk_exe_fp_room_wb;
    pair_valid[cycle]    = vif.spk_exe_valid_ex;

    // Check that the two ports of a pair never present one micro-op together
    for (int p = 0; p < NUM_PORTS; p++)
    for (int q = p + 1; q < NUM_PORTS; q++)
    if (vif.spk_exe_valid_ex[p] && vif.spk_exe_valid_ex[q] &&
        vif.spk_exe_uop_ex[p].ctl.ftag == vif.spk_exe_uop_ex[q].ctl.ftag)
      log.fail($sformatf(
               "ports %0d and %0d present ftag %0d in one cycle", p, q, vif.spk_exe_uop_ex[p].ctl.ftag
               ));
    wave_step();
  endtask

  task pair_cycles(int n);
    for (int i = 0; i < n && !aborted; i++) pair_tick();
  endtask

  // Check whether the destination bank of a micro-op had room for a port of the given rank in
  // the cycles in which select could have taken it for presentation in cycle c
  function bit room_allowed(spk_tb_uop u, longint c, int rank);
    int bank;
    if (u.ptag.rclass == RC_NONE) return 1'b1;
    bank = int'(preg_bank(u.ptag.idx));
    for (longint s = c - 3; s <= c - 2; s++) begin
      if (u.ptag.rclass == RC_INT) begin
        if (!pair_int_room.exists(s) || int'(pair_int_room[s][bank]) < rank) return 1'b0;
      end else if (!pair_fp_room.exists(s) || int'(pair_fp_room[s][bank]) < rank) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Check whether a marked micro-op waited, ready, in its queue for presentation in cycle c.
  // Its sources are ready at rename, and an entry written at DS in cycle w can be selected in
  // w+1 and presented in w+3; one more cycle is allowed for the queue write to settle
  function bit waiting_at(spk_tb_uop u, longint c);
    return u.issued && u.iq_cycle >= 0 && u.iq_cycle <= c - 4 && u.issue_cycle >= c;
  endfunction

  // Wait until every micro-op with a mark has been written to its queue
  task wait_queued(int mark, int count, int limit, output bit done);
    int queued;
    done = 0;
    for (int waited = 0; waited < limit && !aborted && !done; waited++) begin
      pair_tick();
      queued = 0;
      foreach (marked[i]) if (marked[i].mark == mark && marked[i].iq_cycle >= 0) queued++;
      done = queued == count;
    end
  endtask

  // Wait until every micro-op with a mark has issued
  task wait_issued(int mark, int count, int limit, output int issued);
    for (int waited = 0; waited < limit && !aborted; waited++) begin
      issued = 0;
      foreach (marked[i]) if (marked[i].mark == mark && marked[i].issued) issued++;
      if (issued == count) break;
      pair_tick();
    end
  endtask

  //--------------------------------------------------------------------------
  // Write-queue waves
  //--------------------------------------------------------------------------

  // Follow each bank's write queue from the kept writes in WB. A fill is the first burst of
  // three or more writes that leaves the queue at 8 since the queue was last empty, so two fills
  // of one bank are separated by an empty queue. A wave is a run of cycles with writes to the
  // bank, and the waves that built each fill are printed
  function void wave_step();
    int arrive[2][NUM_BANKS];
    foreach (arrive[f, b]) arrive[f][b] = 0;
    for (int b = 0; b < NUM_INT_BUSES; b++)
    if (vif.probe_int_wb[b].valid && vif.probe_int_wb[b].dst.rclass == RC_INT &&
        vif.probe_int_wb[b].dst.idx != '0 && vif.probe_int_keep_wb[b])
      arrive[0][preg_bank(vif.probe_int_wb[b].dst.idx)]++;
    for (int b = 0; b < NUM_FP_BUSES; b++)
    if (vif.probe_fp_wb[b].valid && vif.probe_fp_wb[b].dst.rclass == RC_FP &&
        vif.probe_fp_keep_wb[b])
      arrive[1][preg_bank(vif.probe_fp_wb[b].dst.idx)]++;

    // Queued entries take the two write ports first, new results what is left
    for (int f = 0; f < 2; f++)
    for (int b = 0; b < NUM_BANKS; b++) begin
      int after;
      if (arrive[f][b] > 0 && wave_last[f][b] != cycle - 1) wave_count[f][b]++;
      if (arrive[f][b] > 0) wave_last[f][b] = cycle;
      after = wave_queue[f][b] + arrive[f][b] - BANK_WRITE_PORTS;
      if (after < 0) after = 0;
      if (after == 8 && arrive[f][b] >= 3 && !wave_filled[f][b]) begin
        wave_filled[f][b] = 1;
        wave_fills.push_back(wave_count[f][b]);
        wave_fill_bank.push_back(f * NUM_BANKS + b);
        wave_fill_cycle.push_back(cycle);
        log.note($sformatf(
                 "%s bank %0d write queue filled to 8, %0d waves of writes since it was empty",
                 f == 0 ? string'("integer") : string'("FP"),
                 b,
                 wave_count[f][b]
                 ));
      end
      wave_queue[f][b] = after;
      if (after == 0) wave_filled[f][b] = 0;
      if (after == 0 && arrive[f][b] == 0) wave_count[f][b] = 0;
    end
  endfunction

  //--------------------------------------------------------------------------
  // Tests
  //--------------------------------------------------------------------------

  // Multiplies and ALU micro-ops share I3 and int bus 3. With I2 held off, every ALU micro-op of
  // IB goes to I3, so a multiply presented in cycle t and the oldest waiting ALU micro-op in t+2
  // would meet on the bus unless I3 reserves it. The execution model fails on any meeting
  task test_pair_bus();
    int muls;
    int skips;
    int next_cycle;
    int alu_on_i3;
    log.note("pair_bus: multiplies and ALU micro-ops through I3, with I2 held off in even rounds");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < 6 && !aborted; r++) begin
      int issued;
      int mul_count;
      mul_count = 0;
      exec.block_ports = r % 2 == 0 ? 9'b0_0000_0100 : '0;
      for (int n = 0; n < 160; n++) begin
        spk_tb_item it;
        bit mul;
        mul = $urandom % 3 == 0;
        if (mul) mul_count++;
        it = item(mul ? UC_MUL : UC_ALU, xr(2), xr(3), xr(10 + n % 8), mul ? 600 + r : 620 + r);
        it.end_group = n % 4 == 3;
        stream.script.push_back(it);
      end
      wait_issued(600 + r, mul_count, 800, issued);
      wait_issued(620 + r, 160 - mul_count, 800, issued);
      if (issued != 160 - mul_count)
        log.fail($sformatf(
                 "round %0d: %0d of %0d ALU micro-ops issued", r, issued, 160 - mul_count));
      exec.block_ports = '0;
      pair_cycles(60);
      log.note($sformatf(
               "round %0d: %0d multiplies and %0d ALU micro-ops issued",
               r,
               count_issued(600 + r),
               count_issued(620 + r)
               ));
    end
    drain(4000);

    // Count the multiplies on I3 after which an older ALU micro-op of IB waited through the
    // cycle that the multiply's result holds on int bus 3
    muls = 0;
    skips = 0;
    next_cycle = 0;
    alu_on_i3 = 0;
    foreach (marked[i]) begin
      spk_tb_uop m;
      spk_tb_uop took;
      longint clash;
      bit passed;
      m = marked[i];
      if (m.mark >= 620 && m.issued && m.port == int'(PORT_I3)) alu_on_i3++;
      if (m.mark < 600 || m.mark >= 620 || !m.issued || m.port != int'(PORT_I3)) continue;
      muls++;
      clash = m.issue_cycle + longint'(class_latency(CFG_SERVER, UC_MUL)) - 1;
      took = null;
      passed = 0;
      foreach (marked[j])
      if (marked[j].issued && marked[j].port == int'(PORT_I3) && marked[j].issue_cycle == clash)
        took = marked[j];
      foreach (marked[j])
      if (marked[j].mark >= 620 && marked[j].port == int'(PORT_I3) && waiting_at(
              marked[j], clash
          ) && marked[j].issue_cycle > clash && (took == null || marked[j].kseq < took.kseq) &&
          room_allowed(
              marked[j], clash, 4
          ))
        passed = 1;
      if (passed) skips++;
      foreach (marked[j])
      if (marked[j].mark >= 620 && marked[j].issued && marked[j].port == int'(PORT_I3) &&
          marked[j].issue_cycle == m.issue_cycle + 1)
        next_cycle++;
    end
    $display(
        "RESULT pair_bus: %0d multiplies and %0d ALU micro-ops on I3, %0d ALU in the cycle after a multiply, %0d with an older ALU micro-op held off the reserved cycle, %0d bus clashes",
        muls, alu_on_i3, next_cycle, skips, exec.bus_clashes);
    need(longint'(skips), "older ALU micro-op held off I3 in a cycle reserved by a multiply");
    need(longint'(next_cycle), "ALU micro-op on I3 in the cycle after a multiply");
  endtask

  function int count_issued(int mark);
    int n;
    n = 0;
    foreach (marked[i]) if (marked[i].mark == mark && marked[i].issued) n++;
    return n;
  endfunction

  // Divides back to back on I3 and F1 while ALU micro-ops fill IB and FP micro-ops fill the FP
  // queue. Whenever two or more ready ALU micro-ops wait in IB, I2 must present one, busy divider
  // or not, and likewise F0 for the FP queue
  task test_pair_div();
    int checked[2];
    int busy_checked[2];
    int gaps[2][5];
    int divides[2];
    int div_gap[2][4];
    int div_waited[2];
    log.note("pair_div: divides on I3 and F1 behind a busy divider, with ALU and FP traffic");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < 4 && !aborted; r++) begin
      int issued;
      for (int n = 0; n < 8; n++) begin
        spk_tb_item it;
        stream.script.push_back(item(UC_DIV, xr(2), xr(3), xr(20 + n % 4), 700));
        stream.script.push_back(item(UC_FDIV, fr(1), fr(2), fr(20 + n % 4), 701));
        stream.script.push_back(item(UC_ALU, xr(2), xr(3), xr(10 + n % 8), 702));
        stream.script.push_back(item(UC_ALU, xr(3), xr(2), xr(11 + n % 7), 702));
        stream.script.push_back(item(UC_FPU, fr(1), fr(2), fr(10 + n % 8), 703));
        it = item(UC_FPU, fr(2), fr(1), fr(11 + n % 7), 703);
        it.end_group = 1;
        stream.script.push_back(it);
      end
      for (int n = 0; n < 240; n++) begin
        spk_tb_item it;
        bit fp;
        fp = (n / 40) % 2 != 0;
        it = fp ? item(UC_FPU, fr(1 + n % 3), fr(2), fr(10 + n % 8), 703) :
            item(UC_ALU, xr(2 + n % 3), xr(3), xr(10 + n % 8), 702);
        it.end_group = n % 6 == 5;
        stream.script.push_back(it);
      end
      wait_issued(700, 8 * (r + 1), 1500, issued);
      wait_issued(701, 8 * (r + 1), 1500, issued);
      wait_issued(702, 136 * (r + 1), 1500, issued);
      wait_issued(703, 136 * (r + 1), 1500, issued);
      log.note($sformatf(
               "round %0d: %0d divides and %0d FP divides issued so far",
               r,
               count_issued(700),
               count_issued(701)
               ));
    end
    drain(4000);

    // Walk the cycles: with two or more ready ALU (FP) micro-ops waiting, I2 (F0) must present
    foreach (checked[q]) begin
      checked[q] = 0;
      busy_checked[q] = 0;
      divides[q] = 0;
      foreach (gaps[q][i]) gaps[q][i] = 0;
      foreach (div_gap[q][i]) div_gap[q][i] = 0;
      div_waited[q] = 0;
    end
    foreach (pair_valid[c]) begin
      for (int q = 0; q < 2; q++) begin
        int port;
        int waiting;
        bit busy;
        port = q == 0 ? int'(PORT_I2) : int'(PORT_F0);
        waiting = 0;
        busy = 0;
        foreach (marked[i]) begin
          spk_tb_uop u;
          u = marked[i];
          if (u.mark == (q == 0 ? 702 : 703) && queue_of(u.port) == queue_of(port) &&
              waiting_at(u, c) && room_allowed(u, c, q == 0 ? 3 : 2))
            waiting++;
          if (u.mark == 700 + q && u.issued && u.issue_cycle < c && u.result_cycle >= c) busy = 1;
        end
        if (waiting < 2) continue;
        checked[q]++;
        if (busy) busy_checked[q]++;
        if (!pair_valid[c][port])
          log.fail($sformatf(
                   "port %0d presented nothing in cycle %0d while %0d ready micro-ops waited in %s%s",
                   port,
                   c,
                   waiting,
                   queue_name(queue_of(port)),
                   busy ? string'(" and the divider was busy") : ""
                   ));
      end
    end

    // Print the gaps between issues on I2 and F0, and from each divide's result to the next
    foreach (marked[i]) begin
      spk_tb_uop u;
      u = marked[i];
      if (!u.issued) continue;
      if (u.mark == 700 || u.mark == 701) begin
        spk_tb_uop next;
        next = null;
        divides[u.mark-700]++;
        foreach (marked[j])
        if (marked[j].mark == u.mark && marked[j].issued && marked[j].issue_cycle > u.issue_cycle &&
            (next == null || marked[j].issue_cycle < next.issue_cycle))
          next = marked[j];
        if (next != null) begin
          longint gap;
          gap = next.issue_cycle - u.result_cycle;
          div_gap[u.mark-700][gap>=7?3 : gap<4?0 : int'(gap)-4]++;
          if (next.iq_cycle >= 0 && next.iq_cycle < u.result_cycle) div_waited[u.mark-700]++;
        end
      end
    end
    for (int q = 0; q < 2; q++) begin
      longint last;
      int port;
      port = q == 0 ? int'(PORT_I2) : int'(PORT_F0);
      last = -1;
      foreach (pair_valid[c])
      if (pair_valid[c][port]) begin
        if (last >= 0) gaps[q][c-last>=5?4 : int'(c-last)]++;
        last = c;
      end
    end
    $display(
        "RESULT pair_div: I2 issue gaps 1: %0d, 2: %0d, 3: %0d, more: %0d; F0 issue gaps 1: %0d, 2: %0d, 3: %0d, more: %0d",
        gaps[0][1], gaps[0][2], gaps[0][3], gaps[0][4], gaps[1][1], gaps[1][2], gaps[1][3],
        gaps[1][4]);
    $display(
        "RESULT pair_div: %0d cycles checked on I2 (%0d with the I3 divider busy), %0d on F0 (%0d with the F1 divider busy)",
        checked[0], busy_checked[0], checked[1], busy_checked[1]);
    $display(
        "RESULT pair_div: %0d divides, next divide at most 4, 5, 6, 7 or more cycles after a result: %0d, %0d, %0d, %0d (%0d queued before it); %0d FP divides: %0d, %0d, %0d, %0d (%0d queued before it)",
        divides[0], div_gap[0][0], div_gap[0][1], div_gap[0][2], div_gap[0][3], div_waited[0],
        divides[1], div_gap[1][0], div_gap[1][1], div_gap[1][2], div_gap[1][3], div_waited[1]);
    need(longint'(busy_checked[0]), "cycle with ready ALU micro-ops in IB and the I3 divider busy");
    need(longint'(busy_checked[1]), "cycle with ready FP micro-ops and the F1 divider busy");
    need(longint'(div_waited[0]), "divide on I3 queued before the result of the one ahead of it");
    need(longint'(div_waited[1]), "FP divide on F1 queued before the result of the one ahead of it");
  endtask

  // Independent ALU and FP micro-ops, all ready, so that both ports of a pair can take the
  // oldest entry. Both must present in every cycle with two or more waiting, and take the
  // oldest ones
  task test_pair_pick();
    int both[4];
    int checked[4];
    log.note("pair_pick: ready ALU and FP micro-ops, two picks a pair in every cycle");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < 4 && !aborted; r++) begin
      int issued;
      for (int n = 0; n < 240; n++) begin
        spk_tb_item it;
        bit fp;
        fp = r % 2 != 0 && n % 2 == 0;
        it = fp ? item(UC_FPU, fr(1), fr(2 + n % 2), fr(10 + n % 8), 800 + r) :
            item(UC_ALU, xr(2 + n % 2), xr(3), xr(10 + n % 8), 800 + r);
        it.end_group = n % 6 == 5;
        stream.script.push_back(it);
      end
      wait_issued(800 + r, 240, 1000, issued);
      if (issued != 240) log.fail($sformatf("round %0d: %0d of 240 issued", r, issued));
      log.note($sformatf("round %0d: %0d of 240 issued", r, issued));
    end
    drain(3000);

    foreach (both[q]) begin
      both[q] = 0;
      checked[q] = 0;
    end
    foreach (pair_valid[c])
    for (int q = 0; q < 4; q++) begin
      int ports[2];
      spk_tb_uop wait_q[$];
      spk_tb_uop took[$];
      if (q == 2) continue;
      wait_q.delete();
      took.delete();
      ports[0] = q == 0 ? int'(PORT_I0) : q == 1 ? int'(PORT_I2) : int'(PORT_F0);
      ports[1] = ports[0] + 1;
      foreach (marked[i]) begin
        spk_tb_uop u;
        u = marked[i];
        if (u.mark < 800 || !u.issued || queue_of(u.port) != q) continue;
        if (waiting_at(u, c) && room_allowed(u, c, q == 3 ? 2 : 4)) wait_q.push_back(u);
        if (u.issue_cycle == c) took.push_back(u);
      end
      if (pair_valid[c][ports[0]] && pair_valid[c][ports[1]]) both[q]++;
      if (wait_q.size() < 2) continue;
      checked[q]++;
      if (!pair_valid[c][ports[0]] || !pair_valid[c][ports[1]])
        log.fail($sformatf(
                 "%s: %0d ready micro-ops waited in cycle %0d, ports %0d and %0d presented %0d and %0d",
                 queue_name(q),
                 wait_q.size(),
                 c,
                 ports[0],
                 ports[1],
                 pair_valid[c][ports[0]],
                 pair_valid[c][ports[1]]
                 ));

      // Check that what was taken is older than everything left waiting
      foreach (took[t])
      foreach (wait_q[w])
      if (wait_q[w].issue_cycle > c && wait_q[w].kseq < took[t].kseq)
        log.fail($sformatf(
                 "%s: port %0d took %s in cycle %0d while the older %s waited",
                 queue_name(q),
                 took[t].port,
                 took[t].name(),
                 c,
                 wait_q[w].name()
                 ));
    end
    $display(
        "RESULT pair_pick: cycles with both ports presenting IA %0d, IB %0d, FP %0d; cycles checked with two or more waiting IA %0d, IB %0d, FP %0d",
        both[0], both[1], both[3], checked[0], checked[1], checked[3]);
    need(longint'(checked[0]), "IA cycle with two or more ready micro-ops waiting");
    need(longint'(checked[1]), "IB cycle with two or more ready micro-ops waiting");
    need(longint'(checked[3]), "FP cycle with two or more ready micro-ops waiting");
  endtask
