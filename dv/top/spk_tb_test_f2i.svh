// FP-to-integer behind multiplies on I3

  // Cycles in which the ROB had no free entry at RN1
  longint f2i_rob_full[$];

  task f2i_tick();
    pair_tick();
    if (vif.probe_rob_free_rn1 == '0) f2i_rob_full.push_back(cycle);
  endtask

  task f2i_wait_issued(int mark, int count, int limit);
    for (int waited = 0; waited < limit && !aborted && count_issued(mark) < count; waited++)
      f2i_tick();
    if (!aborted && count_issued(mark) < count)
      log.fail($sformatf(
               "mark %0d: %0d of %0d issued in %0d cycles", mark, count_issued(mark), count, limit));
  endtask

  // A ready FP-to-integer micro-op reaches IB behind two older multiplies and ahead of a stream
  // of younger ones, all on I3. A multiply presented in cycle t holds int bus 3 in t+2, the bus
  // cycle of an FP-to-integer micro-op presented in t+1. Once a booking keeps the micro-op off
  // I3, the queue selects it within FAIR_CYCLES, so its wait past its earliest presentation is
  // at most the older multiplies plus FAIR_CYCLES. In the long rounds rename stops, on a full
  // ROB (destination x0) or on free registers
  task test_pair_f2i();
    localparam int OLDER = 2;
    localparam int FAIR_CYCLES = 2;
    localparam int ROUNDS = 4;
    int younger[ROUNDS] = '{8, 48, 320, 320};
    bit to_x0[ROUNDS] = '{1'b0, 1'b0, 1'b1, 1'b0};
    int behind_younger;
    int queued_together;
    int max_wait;
    int booked;
    int mul_total;
    longint mul_span;
    log.note("pair_f2i: a ready FP-to-integer micro-op behind a stream of multiplies on I3");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;

    // Let the prologue write every register and retire
    for (int i = 0; i < 80 && !aborted; i++) f2i_tick();

    behind_younger = 0;
    queued_together = 0;
    max_wait = 0;
    booked = 0;
    mul_total = 0;
    mul_span = 0;
    for (int r = 0; r < ROUNDS && !aborted; r++) begin
      int older_mark;
      int f2i_mark;
      int younger_mark;
      int position;
      longint start;
      spk_tb_uop f2i;
      spk_tb_uop on_i3[longint];
      longint queued;
      longint earliest;
      longint wait_cycles;
      int bound;
      int ahead_older;
      int ahead_younger;
      int idle;
      int renamed_before;
      int waiting_younger;
      longint rob_full;
      longint mul_first;
      longint mul_last;
      int mul_count;

      older_mark = 1100 + r;
      f2i_mark = 1110 + r;
      younger_mark = 1120 + r;
      start = cycle;

      // Queue the round in groups of six
      position = 0;
      for (int n = 0; n < OLDER + 1 + younger[r]; n++) begin
        spk_tb_item it;
        if (n < OLDER) it = item(UC_MUL, xr(2), xr(3), xr(18 + n), older_mark);
        else if (n == OLDER) it = item(UC_F2I, fr(1), fr(2), xr(20), f2i_mark);
        else
          it = item(UC_MUL, xr(2 + n % 2), xr(3), to_x0[r] ? xr(0) : xr(10 + n % 8),
                    younger_mark);
        it.end_group = position % 6 == 5;
        position++;
        stream.script.push_back(it);
      end
      f2i_wait_issued(f2i_mark, 1, 3000);
      f2i_wait_issued(younger_mark, younger[r], 3000);
      f2i_wait_issued(older_mark, OLDER, 100);
      for (int i = 0; i < 60 && !aborted; i++) f2i_tick();
      if (aborted) break;

      // Find the FP-to-integer micro-op and check that it was ready at its queue write
      f2i = null;
      foreach (marked[i]) if (marked[i].mark == f2i_mark) f2i = marked[i];
      if (f2i == null || !f2i.issued || f2i.iq_cycle < 0) begin
        log.fail($sformatf("round %0d: the FP-to-integer micro-op was not queued and issued", r));
        continue;
      end
      queued = f2i.iq_cycle;
      foreach (f2i.prod[i])
      if (f2i.prod[i] != null && !f2i.prod[i].reset_state &&
          !(f2i.prod[i].has_result && f2i.prod[i].result_cycle < queued))
        log.fail($sformatf("round %0d: %s was not ready at its queue write", r, f2i.name()));
      if (f2i.port != int'(PORT_I3))
        log.fail($sformatf("round %0d: %s issued on port %0d", r, f2i.name(), f2i.port));

      // Collect what I3 presented in this round
      waiting_younger = 0;
      renamed_before = 0;
      foreach (marked[i]) begin
        spk_tb_uop u;
        u = marked[i];
        if (u.mark != older_mark && u.mark != younger_mark) continue;
        if (u.issued && u.port == int'(PORT_I3)) on_i3[u.issue_cycle] = u;
        if (u.mark == younger_mark && u.iq_cycle >= 0 && u.iq_cycle <= f2i.issue_cycle - 4)
          waiting_younger++;
        if (u.mark == younger_mark && u.rn2_cycle >= 0 && u.rn2_cycle < f2i.issue_cycle)
          renamed_before++;
      end

      // Explain every cycle of the wait. From the cycle after the queue write settles, I3 may
      // keep the FP-to-integer micro-op off only for an older micro-op, or for the bus cycle of
      // a multiply presented in the cycle before
      earliest = queued + 3;
      ahead_older = 0;
      ahead_younger = 0;
      idle = 0;
      for (longint c = earliest; c < f2i.issue_cycle; c++) begin
        bit older_now;
        bit mul_before;
        if (pair_valid.exists(c) && pair_valid[c][PORT_I3] && !on_i3.exists(c))
          log.fail($sformatf("round %0d: I3 presented a micro-op of no round in cycle %0d", r, c));
        older_now = on_i3.exists(c) && on_i3[c].kseq < f2i.kseq;
        mul_before = on_i3.exists(c - 1) && on_i3[c-1].dec.uclass == UC_MUL;
        if (!on_i3.exists(c)) idle++;
        else if (older_now) ahead_older++;
        else ahead_younger++;
        if (!older_now && mul_before) booked++;
        if (c >= earliest + 1 && !older_now && !mul_before)
          log.fail($sformatf(
                   "round %0d: %s waited ready in cycle %0d, with no multiply on I3 in cycle %0d and %s",
                   r,
                   f2i.name(),
                   c,
                   c - 1,
                   on_i3.exists(c) ? {"the younger ", on_i3[c].name(), " on I3"} :
                       string'("I3 idle")
                   ));
      end

      // Check the wait against the multiplies that can come ahead of it
      wait_cycles = f2i.issue_cycle - earliest;
      bound = OLDER + FAIR_CYCLES;
      if (wait_cycles > longint'(bound))
        log.fail($sformatf(
                 "round %0d: %s waited %0d cycles past its earliest presentation, bound %0d",
                 r,
                 f2i.name(),
                 wait_cycles,
                 bound
                 ));

      // Measure the multiply rate of I3 over the round
      mul_first = -1;
      mul_last = -1;
      mul_count = 0;
      foreach (on_i3[c])
      if (on_i3[c].dec.uclass == UC_MUL) begin
        if (mul_first < 0) mul_first = c;
        mul_last = c;
        mul_count++;
      end
      if (mul_count > 1) begin
        mul_total += mul_count;
        mul_span += mul_last - mul_first + 1;
        $display("RESULT pair_f2i round %0d: I3 multiply throughput %0.3f a cycle (%0d in %0d cycles)",
                 r, real'(mul_count) / real'(mul_last - mul_first + 1), mul_count,
                 mul_last - mul_first + 1);
      end

      // Find the first cycle of the round with the ROB full
      rob_full = -1;
      foreach (f2i_rob_full[i])
      if (f2i_rob_full[i] > start && rob_full < 0) rob_full = f2i_rob_full[i];

      if (ahead_younger > 0) behind_younger++;
      if (waiting_younger > 0) queued_together++;
      if (wait_cycles > longint'(max_wait)) max_wait = int'(wait_cycles);
      $display(
          "RESULT pair_f2i round %0d: %0d younger multiplies (%s), FP-to-integer queued at %0d, presented at %0d, waited %0d cycles (bound %0d) behind %0d older and %0d younger multiplies with %0d idle, %0d younger renamed before it, %s",
          r, younger[r], to_x0[r] ? string'("destination x0") : string'("destinations x10 to x17"),
          queued, f2i.issue_cycle, wait_cycles, bound, ahead_older, ahead_younger, idle,
          renamed_before,
          rob_full < 0 ? string'("ROB never full") :
              rob_full < f2i.issue_cycle ?
              $sformatf("ROB full from %0d, %0d cycles before it was presented", rob_full,
                        f2i.issue_cycle - rob_full) :
              $sformatf("ROB full from %0d, after it was presented", rob_full));
    end
    drain(4000);

    $display(
        "RESULT pair_f2i: longest wait %0d cycles, %0d of %0d rounds held behind younger multiplies",
        max_wait, behind_younger, ROUNDS);
    if (mul_span > 0)
      $display("RESULT pair_f2i: I3 multiply throughput %0.3f a cycle (%0d in %0d cycles)",
               real'(mul_total) / real'(mul_span), mul_total, mul_span);
    $display("RESULT pair_f2i: %0d waiting cycles kept off I3 by a multiply's bus booking alone",
             booked);
    need(longint'(queued_together), "younger multiply queued with the FP-to-integer micro-op");
    need(longint'(booked), "waiting cycle of the FP-to-integer micro-op kept off I3 by a booking");
  endtask
