// Event counter register driver and counts

localparam int PERF_COUNTERS = 23;
localparam int PERF_CTRL = 'h00;
localparam int PERF_BASE = 'h10;
localparam int PERF_FREEZE = 0;
localparam int PERF_CLEAR = 1;
localparam int PERF_LATENCY = 2;

typedef enum int {
  PC_CYCLES          = 0,
  PC_UOPS_RENAMED    = 1,
  PC_UOPS_RETIRED    = 2,
  PC_BANK_CONFLICT   = 3,
  PC_DST_WRITES      = 4,
  PC_FILTERED_WRITES = 5,
  PC_STALL_RN2_HELD  = 6,
  PC_STALL_ROB       = 7,
  PC_STALL_PREG      = 8,
  PC_STALL_CKPT      = 9,
  PC_MISPREDICT      = 10,
  PC_REPLAY          = 11,
  PC_EXCEPTION       = 12,
  PC_TRAP            = 13,
  PC_INTERRUPT       = 14,
  PC_SERIAL          = 15,
  PC_LOAD_CANCEL     = 16,
  PC_PRECISE_CYCLES  = 17,
  PC_STALL_LSQ       = 18,
  PC_STALL_SERIAL    = 19,
  PC_ELIM_CONST      = 20,
  PC_ELIM_MOVE       = 21,
  PC_MOVE_EXEC       = 22
} perf_counter_e;

// Check whether a micro-op is a move that rename eliminates, apart from the group rule
function automatic bit move_candidate(dec_uop_t u);
  bit renamed;
  renamed = u.dst.rclass == RC_FP || u.dst.rclass == RC_INT && u.dst.idx != '0;
  if (!renamed || !(u.uclass inside {UC_ALU, UC_FPU}) || u.idiom.kind != ID_MOVE) return 1'b0;
  if (u.src[0].rclass != u.dst.rclass) return 1'b0;
  if (u.src[0].rclass == RC_INT && u.src[0].idx == '0) return 1'b0;
  return 1'b1;
endfunction

// Check whether an older move-marked slot of the same group writes source 0
function automatic bit move_blocked(dec_uop_t u, dec_uop_t older[$]);
  foreach (older[i])
  if (older[i].valid && older[i].idiom.kind == ID_MOVE && older[i].dst == u.src[0]) return 1'b1;
  return 1'b0;
endfunction

// Stall counter of each lost-cycle reason, in priority order from reason 1
localparam int PERF_STALL_COUNTER[6] = '{
    PC_STALL_RN2_HELD, PC_STALL_ROB, PC_STALL_PREG, PC_STALL_CKPT, PC_STALL_LSQ, PC_STALL_SERIAL
};

// One register access, queued or in flight
typedef struct {
  int tag;
  bit write;
  int addr;
  longint unsigned wdata;
  longint unsigned expected;
  longint presented;
} perf_access_t;

class spk_tb_perf;
  virtual spk_tb_if vif;
  spk_tb_log log;

  // Counter state as the interface guide defines it
  longint unsigned value[PERF_COUNTERS];
  bit freeze;
  bit in_reset;

  // Accesses waiting to be presented, and presented ones waiting for their response
  perf_access_t queue[$];
  perf_access_t flight[$];
  int next_tag;
  longint unsigned result[int];
  bit lost[int];

  // Random accesses of the traffic tests
  int random_pct;
  int event_pct;
  longint unfreeze_at;

  // Checkpoint slots and the open region as rename sees them
  bit slots_known;
  int youngest_slot;
  int open_len;
  bit prev_take;
  bit prev_restore;

  // Checkpoint slots left for the RN1 group of this cycle, at most three
  int free_slots_rn1;

  // Reason of the previous cycle, to show where spk_rat decided otherwise
  int prev_reason;
  string prev_detail;
  longint reason_differs;

  // Cancels driven for loads that miss

  // Figures
  longint unsigned events_seen[PERF_COUNTERS];
  longint reads_checked;
  longint writes_done;
  longint event_accesses;
  longint mismatches;
  longint lost_cycles;
  longint uncounted_lost;

  function new(virtual spk_tb_if vif_h, spk_tb_log log_h);
    vif = vif_h;
    log = log_h;
    in_reset = 1;
    unfreeze_at = -1;
    reset_state();
  endfunction

  static function string counter_name(int index);
    perf_counter_e c;
    c = perf_counter_e'(index);
    return c.name().substr(3, c.name().len() - 1);
  endfunction

  static function int counter_addr(int index);
    return PERF_BASE + index;
  endfunction

  // Name a register number for messages
  static function string addr_name(int addr);
    if (addr == PERF_CTRL) return "CTRL";
    if (addr >= PERF_BASE && addr < PERF_BASE + PERF_COUNTERS)
      return counter_name(addr - PERF_BASE);
    return $sformatf("unmapped 0x%02x", addr);
  endfunction

  // Clear the counters as reset does, and forget every access in flight
  function void reset_state();
    foreach (value[i]) value[i] = 0;
    freeze = 0;
    foreach (queue[i]) lost[queue[i].tag] = 1;
    foreach (flight[i]) lost[flight[i].tag] = 1;
    queue.delete();
    flight.delete();
    slots_known = 0;
    open_len = 0;
    prev_take = 0;
    prev_restore = 0;
    prev_reason = 0;
    prev_detail = "";
    unfreeze_at = -1;
  endfunction

  //--------------------------------------------------------------------------
  // Access queue
  //--------------------------------------------------------------------------

  function int read(int addr);
    perf_access_t a;
    a = '{tag: next_tag++, write: 0, addr: addr, wdata: 0, expected: 0, presented: -1};
    queue.push_back(a);
    return a.tag;
  endfunction

  function int write(int addr, longint unsigned data);
    perf_access_t a;
    a = '{tag: next_tag++, write: 1, addr: addr, wdata: data, expected: 0, presented: -1};
    queue.push_back(a);
    return a.tag;
  endfunction

  function bit done(int tag);
    return result.exists(tag) || lost.exists(tag);
  endfunction

  function bit idle();
    return queue.size() == 0 && flight.size() == 0;
  endfunction

  //--------------------------------------------------------------------------
  // Per-cycle step, called once the inputs of the cycle are driven
  //--------------------------------------------------------------------------

  function void step(longint cycle, spk_tb_model model, bit release_cycle = 0);
    longint unsigned events[PERF_COUNTERS];
    perf_access_t a;
    bit have_access;

    vif.csr_spk_perf_req = '0;
    if (!vif.rst_n) begin
      if (vif.spk_csr_perf_rsp.valid) log.fail("perf: response presented while reset is asserted");
      if (!in_reset) reset_state();
      in_reset = 1;
      return;
    end

    // Count the first cycle after reset when nobody stepped it
    if (in_reset && !release_cycle) begin
      value[PC_CYCLES] = 1;
      events_seen[PC_CYCLES]++;
    end
    in_reset = 0;

    check_response(cycle);
    count_events(cycle, model, events);

    // Present one access, queued first, otherwise a random one
    have_access = 0;
    if (queue.size() > 0) begin
      a = queue.pop_front();
      have_access = 1;
    end else if (random_pct > 0 || event_pct > 0) have_access = random_access(cycle, events, a);
    if (have_access) present(a, cycle);

    // Add the events of this cycle unless frozen
    if (!freeze) foreach (value[i]) value[i] += events[i];
    foreach (events[i]) events_seen[i] += events[i];
  endfunction

  // Compare the response of the access presented two cycles ago
  function void check_response(longint cycle);
    perf_rsp_t rsp;
    rsp = vif.spk_csr_perf_rsp;
    if (flight.size() > 0 && flight[0].presented + PERF_LATENCY < cycle) begin
      log.fail($sformatf(
               "perf: no response to the %s of %s presented at cycle %0d",
               flight[0].write ? string'("write") : string'("read"),
               addr_name(
                   flight[0].addr
               ),
               flight[0].presented
               ));
      lost[flight[0].tag] = 1;
      void'(flight.pop_front());
    end
    if (flight.size() > 0 && flight[0].presented + PERF_LATENCY == cycle) begin
      perf_access_t a;
      a = flight.pop_front();
      if (!rsp.valid) begin
        log.fail($sformatf(
                 "perf: response to the %s of %s presented at cycle %0d is missing",
                 a.write ? string'("write") : string'("read"),
                 addr_name(
                     a.addr
                 ),
                 a.presented
                 ));
        lost[a.tag] = 1;
        return;
      end
      result[a.tag] = rsp.rdata;
      if (!a.write) reads_checked++;
      if (rsp.rdata != a.expected) begin
        mismatches++;
        log.fail($sformatf(
                 "perf: %s of %s presented at cycle %0d returned %0d, expected %0d",
                 a.write ? string'("write") : string'("read"),
                 addr_name(
                     a.addr
                 ),
                 a.presented,
                 rsp.rdata,
                 a.expected
                 ));
      end
    end else if (rsp.valid) log.fail("perf: response without an access two cycles earlier");
  endfunction

  // Drive an access in this cycle and apply it to the counter state ahead of this cycle's events
  function void present(perf_access_t a, longint cycle);
    perf_req_t req;
    int index;
    req = '0;
    req.valid = 1'b1;
    req.write = a.write;
    req.addr = PERF_ADDR_W'(a.addr);
    req.wdata = a.wdata;
    vif.csr_spk_perf_req = req;
    a.presented = cycle;
    index = a.addr - PERF_BASE;
    if (a.write) begin
      a.expected = 0;
      writes_done++;
      if (a.addr == PERF_CTRL) begin
        if (a.wdata[PERF_CLEAR]) foreach (value[i]) value[i] = 0;
        freeze = a.wdata[PERF_FREEZE];
      end else if (index >= 0 && index < PERF_COUNTERS) value[index] = a.wdata;
    end else begin
      if (a.addr == PERF_CTRL) a.expected = longint'(freeze);
      else if (index >= 0 && index < PERF_COUNTERS) a.expected = value[index];
      else a.expected = 0;
    end
    flight.push_back(a);
  endfunction

  //--------------------------------------------------------------------------
  // Events of one cycle, from the ports and the probe points
  //--------------------------------------------------------------------------

  function void count_events(longint cycle, spk_tb_model model,
                             output longint unsigned events[PERF_COUNTERS]);
    flush_t fl;
    dec_uop_t older[$];
    foreach (events[i]) events[i] = 0;
    events[PC_CYCLES] = 1;
    events[PC_UOPS_RENAMED] = longint'(vif.probe_take_rn1);
    for (int s = 0; s < DEC_WIDTH; s++)
    if (s < int'(vif.probe_take_rn1) && vif.probe_head_rn1[s].valid &&
        idiom_constant(vif.probe_head_rn1[s]) >= 0)
      events[PC_ELIM_CONST]++;

    // Split the taken moves by the group rule
    for (int s = 0; s < DEC_WIDTH && s < int'(vif.probe_take_rn1); s++) begin
      if (!vif.probe_head_rn1[s].valid) continue;
      if (move_candidate(vif.probe_head_rn1[s])) begin
        if (move_blocked(vif.probe_head_rn1[s], older)) events[PC_MOVE_EXEC]++;
        else events[PC_ELIM_MOVE]++;
      end
      older.push_back(vif.probe_head_rn1[s]);
    end
    for (int k = 0; k < RET_WIDTH; k++) if (vif.probe_retire_rt[k].valid) events[PC_UOPS_RETIRED]++;
    events[PC_BANK_CONFLICT] = longint'(vif.probe_conflict_ar);

    // Writes with a destination at WB, and the filtered ones among them
    for (int b = 0; b < NUM_INT_BUSES; b++)
    if (vif.probe_int_wb[b].valid && vif.probe_int_wb[b].dst.rclass != RC_NONE) begin
      events[PC_DST_WRITES]++;
      if (!vif.probe_int_keep_wb[b]) events[PC_FILTERED_WRITES]++;
    end
    for (int b = 0; b < NUM_FP_BUSES; b++)
    if (vif.probe_fp_wb[b].valid && vif.probe_fp_wb[b].dst.rclass != RC_NONE) begin
      events[PC_DST_WRITES]++;
      if (!vif.probe_fp_keep_wb[b]) events[PC_FILTERED_WRITES]++;
    end

    // Lost rename cycles by their first reason
    count_stall(events);

    // Flushes by kind
    fl = vif.spk_fe_flush_rs;
    if (fl.valid)
      case (fl.kind)
        RK_MISPREDICT, RK_BOUND: events[PC_MISPREDICT] = 1;
        RK_REPLAY:     events[PC_REPLAY] = 1;
        RK_EXCEPTION:  events[PC_EXCEPTION] = 1;
        RK_TRAP:       events[PC_TRAP] = 1;
        RK_INTERRUPT:  events[PC_INTERRUPT] = 1;
        RK_SERIAL:     events[PC_SERIAL] = 1;
        default:       ;
      endcase

    // Load-miss cancels as presented, and precise mode
    for (int p = 0; p < NUM_LOAD_PORTS; p++)
    if (vif.lsu_spk_cancel_ex[p].valid) events[PC_LOAD_CANCEL]++;
    events[PC_PRECISE_CYCLES] = longint'(vif.spk_lsu_precise_rt);
  endfunction

  // Classify a cycle in which RN1 leaves a decode-queue micro-op behind
  function void count_stall(ref longint unsigned events[PERF_COUNTERS]);
    int reason;
    int design_reason;
    string detail;
    perf_stall_t stall;
    int n;
    bit rn2_valid;
    bit lost_now;
    int need;
    int len;
    int free_slots;
    int loads;
    int stores;
    bit region_open;
    bit must_wait;
    int retiring;
    restore_t rs;
    rs = vif.probe_restore_rs;
    n = int'(vif.probe_take_rn1);
    reason = 0;
    detail = "";

    // Show where the registered reason of spk_rat differs from the testbench's
    stall = vif.probe_stall_reason_rn2;
    design_reason = stall.rn2_held ? 1 : stall.rob ? 2 : stall.preg ? 3 : stall.ckpt ? 4 :
        stall.lsq ? 5 : stall.serial ? 6 : 0;
    if (design_reason != prev_reason) begin
      reason_differs++;
      if (reason_differs <= 10)
        log.note($sformatf(
                 "perf: lost-cycle reason %0d from spk_rat, %0d expected (reasons 1 RN2 held, 2 ROB, 3 registers, 4 checkpoints, 5 LQ or SQ credits, 6 UC_SYS waiting) for the cycle before: %s",
                 design_reason,
                 prev_reason,
                 prev_detail
                 ));
    end

    // Follow the checkpoint slots that RN1 has handed out, including the group in RN2
    if (!slots_known) begin
      youngest_slot = int'(vif.probe_committed_rt);
      slots_known   = 1;
    end
    rn2_valid = 0;
    for (int s = 0; s < DEC_WIDTH; s++) if (vif.probe_group_rn2[s].valid) rn2_valid = 1;

    // Count the slot of a close in RN2 before the slots of its group, which are younger
    if (vif.probe_close_rn2.valid) begin
      youngest_slot = int'(vif.probe_close_rn2.slot);
      open_len = 0;
    end
    if (prev_take && !prev_restore)
      for (int s = 0; s < DEC_WIDTH; s++)
      if (vif.probe_group_rn2[s].valid) begin
        open_len++;
        if (vif.probe_group_rn2[s].ckpt_valid) begin
          youngest_slot = int'(vif.probe_group_rn2[s].ckpt);
          open_len = 0;
        end
      end
    free_slots = int'(CFG_SERVER.ckpt_slots) - 1 -
        (youngest_slot - int'(vif.probe_committed_rt) + int'(CFG_SERVER.ckpt_slots)) %
        int'(CFG_SERVER.ckpt_slots);

    // Add the slots that this cycle's commit returns to rename
    for (int k = 0; k < MAX_REGION_ENDS; k++) free_slots += int'(vif.probe_commit_rt.valid[k]);
    if (free_slots > MAX_CKPT_PER_GROUP) free_slots = MAX_CKPT_PER_GROUP;
    free_slots_rn1 = free_slots;

    // Count the ROB entries that retire this cycle, which rename can take at once
    retiring = 0;
    for (int k = 0; k < RET_WIDTH; k++) retiring += int'(vif.probe_retire_rt[k].valid);

    lost_now = !rs.valid && n < DEC_WIDTH && vif.probe_head_rn1[n].valid;
    if (lost_now) begin
      lost_cycles++;

      // Hand the free slots to slots 0 to n-1 in order. A branch with none left binds and leaves
      // the region open, so only a taker that must wait can hold slot n back.
      need = 0;
      must_wait = 0;
      len  = open_len;
      for (int s = 0; s <= n; s++) begin
        bit takes;
        bit before_sys;
        bit fills;
        takes = class_takes_ckpt(vif.probe_head_rn1[s].uclass);
        before_sys = s + 1 < DEC_WIDTH && vif.probe_head_rn1[s+1].valid &&
            vif.probe_head_rn1[s+1].uclass == UC_SYS;
        len++;
        fills = len == int'(CFG_SERVER.region_max);
        if (s == n) begin
          must_wait = vif.probe_head_rn1[s].uclass == UC_SYS || before_sys || fills ||
              vif.probe_close_req_rt;
        end else if ((takes || before_sys || fills) && need < free_slots) begin
          need++;
          len = 0;
        end
      end

      // Count the loads and stores of slots 0 to n against the credits
      loads  = 0;
      stores = 0;
      for (int s = 0; s <= n; s++) begin
        if (vif.probe_head_rn1[s].uclass == UC_LOAD) loads++;
        if (vif.probe_head_rn1[s].uclass == UC_STORE) stores++;
      end

      // The open region holds micro-ops unless it was closed last cycle or RN2 and the ROB are empty
      region_open = open_len > 0 && !vif.probe_close_rn2.valid &&
          (rn2_valid || int'(vif.probe_rob_free_rn1) != int'(CFG_SERVER.rob_entries));

      if (rn2_valid && vif.probe_stall_rn2) reason = 1;
      else if (int'(vif.probe_rob_free_rn1) + retiring <= n) reason = 2;
      else if (!vif.probe_preg_avail_rn1[n]) reason = 3;
      else if (must_wait && need >= free_slots) reason = 4;
      else if (loads > int'(vif.probe_lq_free_rn1) || stores > int'(vif.probe_sq_free_rn1)) reason = 5;
      else if (n == 0 && vif.probe_head_rn1[0].uclass == UC_SYS && region_open) reason = 6;
      else uncounted_lost++;
      if (reason > 0) events[PERF_STALL_COUNTER[reason-1]] = 1;
      for (int s = 0; s < DEC_WIDTH; s++)
      if (vif.probe_head_rn1[s].valid)
        detail = {
          detail, s == n ? "[" : "", vif.probe_head_rn1[s].uclass.name(), s == n ? "] " : " "
        };
      detail = $sformatf(
          "slot %0d left behind in %s, %0d slots taken ahead of it, %0d free (at most 3), taker that must wait %0d, open region %0d, committed slot %0d, youngest slot %0d, close request %0d, ROB free %0d, %0d loads for %0d LQ credits, %0d stores for %0d SQ credits",
          n,
          detail,
          need,
          free_slots,
          must_wait,
          open_len,
          vif.probe_committed_rt,
          youngest_slot,
          vif.probe_close_req_rt,
          vif.probe_rob_free_rn1,
          loads,
          vif.probe_lq_free_rn1,
          stores,
          vif.probe_sq_free_rn1
      );
    end
    prev_reason = reason;
    prev_detail = detail;

    // Return to the restored slot
    if (rs.valid) begin
      youngest_slot = rs.retire_map ? int'(vif.probe_committed_rt) : int'(rs.slot);
      open_len = 0;
    end
    prev_take = n > 0;
    prev_restore = rs.valid;
  endfunction

  //--------------------------------------------------------------------------
  // Random accesses
  //--------------------------------------------------------------------------

  function bit random_access(longint cycle, longint unsigned events[PERF_COUNTERS],
                             output perf_access_t a);
    int pick;
    int index;
    a = '{tag: next_tag++, write: 0, addr: 0, wdata: 0, expected: 0, presented: -1};

    // Lift a freeze that has run its time
    if (freeze && unfreeze_at >= 0 && cycle >= unfreeze_at) begin
      a.write = 1;
      a.addr = PERF_CTRL;
      unfreeze_at = -1;
      return 1;
    end

    // Meet an event of this cycle with an access to its counter
    if (event_pct > 0 && int'($urandom % 100) < event_pct) begin
      int hits[$];
      for (int i = 1; i < PERF_COUNTERS; i++) if (events[i] != 0) hits.push_back(i);
      if (hits.size() > 0) begin
        index  = hits[$urandom%hits.size()];
        a.addr = counter_addr(index);
        event_accesses++;
        if ($urandom % 2 == 0) begin
          a.write = 1;
          a.wdata = preset_value();
          void'(read(a.addr));
        end
        return 1;
      end
    end

    if (int'($urandom % 100) >= random_pct) return 0;
    index = int'($urandom % PERF_COUNTERS);
    pick  = int'($urandom % 100);
    if (pick < 60) a.addr = counter_addr(index);
    else if (pick < 66) a.addr = PERF_CTRL;
    else if (pick < 70) begin
      a.addr = int'($urandom % 256);
      if (a.addr == PERF_CTRL || a.addr >= PERF_BASE && a.addr < PERF_BASE + PERF_COUNTERS)
        a.addr = 'hff;
      a.write = $urandom % 2;
      a.wdata = {$urandom, $urandom};
    end else if (pick < 86) begin
      // Preset a counter and read it back in the next cycle
      a.write = 1;
      a.addr  = counter_addr(index);
      a.wdata = preset_value();
      void'(read(a.addr));
    end else if (pick < 94) begin
      // Freeze for a while, with the unused control bits set now and then
      a.write = 1;
      a.addr  = PERF_CTRL;
      a.wdata = 64'(1) << PERF_FREEZE;
      if ($urandom % 4 == 0) a.wdata |= {$urandom, $urandom} & ~64'h3;
      unfreeze_at = cycle + longint'(5 + $urandom % 60);
    end else begin
      // Clear, sometimes frozen at once
      a.write = 1;
      a.addr  = PERF_CTRL;
      a.wdata = 64'(1) << PERF_CLEAR;
      if ($urandom % 3 == 0) begin
        a.wdata |= 64'(1) << PERF_FREEZE;
        unfreeze_at = cycle + longint'(5 + $urandom % 60);
      end
      void'(read(counter_addr(index)));
    end
    return 1;
  endfunction

  // Small values, and values just below a carry into bit 32 or past bit 63
  function longint unsigned preset_value();
    case ($urandom % 4)
      0: return longint'($urandom % 1000);
      1: return 64'h0000_0000_ffff_ffff - longint'($urandom % 8);
      2: return 64'hffff_ffff_ffff_ffff - longint'($urandom % 8);
      default: return {$urandom, $urandom};
    endcase
  endfunction

  function void report();
    string line;
    line = "";
    foreach (events_seen[i]) line = {line, $sformatf(" %s %0d", counter_name(i), events_seen[i])};
    $display("RESULT perf events:%s", line);
    $display(
        "RESULT perf accesses: %0d reads checked, %0d writes, %0d met an event, %0d mismatches, %0d lost rename cycles (%0d of no counted reason, %0d with another reason in spk_rat)",
        reads_checked, writes_done, event_accesses, mismatches, lost_cycles, uncounted_lost,
        reason_differs);
  endfunction
endclass
