// Execution, load-store and event models

class spk_tb_exec;
  virtual spk_tb_if vif;
  spk_tb_knobs k;
  spk_tb_log log;
  spk_tb_model model;
  spk_tb_cosim cosim;

  // Fixed-latency results by bus and cycle
  spk_tb_uop fixed_int[NUM_INT_BUSES][longint];
  spk_tb_uop fixed_fp[NUM_FP_BUSES][longint];
  spk_tb_uop var_q[$];
  spk_tb_uop store_q[$];

  // Unpipelined dividers of I3 and F1, their divide-ready history (newest first) and the
  // results driven on each bus this cycle
  spk_tb_uop div_q[2][$];
  logic [NUM_PORTS-1:0] div_ready_hist[4];
  logic [NUM_PORTS-1:0] div_block_ports;
  spk_tb_uop bus_int_now[NUM_INT_BUSES];
  spk_tb_uop bus_fp_now[NUM_FP_BUSES];
  spk_tb_uop loads_live[$];
  spk_tb_uop resolve_now[NUM_BRANCH_PORTS];
  uop_ctl_t resolve_ctl[NUM_BRANCH_PORTS];
  bit hold_mark[int];

  // Input of the older of two resolutions in one cycle: 0 for the issue port, 1 for input 0,
  // 2 for input 1
  int resolve_order;

  // Load misses by load port and cancel cycle, and loads that must miss
  spk_tb_uop cancel_at[NUM_LOAD_PORTS][longint];
  bit miss_mark[int];

  // Port readiness of the last cycles, newest first
  logic [NUM_PORTS-1:0] ready_hist[4];
  logic [NUM_PORTS-1:0] block_ports;
  bit commit_ready;
  int lq_credit_owed;
  int sq_credit_owed;
  int lq_returned;
  int sq_returned;

  // Requests presented this cycle
  spk_tb_uop mp_now[$];
  spk_tb_uop violation_now;
  bit violation_precise;
  bit irq;
  longint irq_next;

  // Load-store model of the directed tests
  spk_tb_uop held_q[$];
  spk_tb_uop device_uop;
  spk_tb_uop device_done;
  longint device_end;
  bit nonrep;
  int device_access[int];
  int violations_at[int];
  longint nonrep_rise[$];
  longint nonrep_fall[$];
  int tie_mark;
  bit committed_viol_now;

  // Held loads by mark whose precise request a test holds back until it lets them ask
  bit ask_hold[int];

  // Marked load that a test replays in the issue cycle of another marked micro-op
  int viol_mark;
  int viol_trigger;
  longint viol_cycle;
  longint tie_cycles[$];

  // Held load that a test reports with precise set in the resolution cycle of a marked branch
  int precise_branch_mark;
  int precise_load_mark;
  longint precise_report_cycle;
  longint precise_asks;
  longint drain_holds;

  // Figures
  longint results;
  longint var_results;
  longint violations;
  longint precise_violations;
  longint mispredicts;
  longint resolutions;
  longint exec_faults;
  longint load_hits;
  longint load_misses;
  longint hits_without_room;
  longint cancels;
  longint cancel_pairs;
  longint last_cancel_cycle[$];
  longint divides[2];
  longint div_waits[2];
  longint bus_clashes;
  longint div_clashes;

  function new(virtual spk_tb_if vif_h, spk_tb_knobs knobs, spk_tb_log log_h, spk_tb_model model_h);
    vif = vif_h;
    k = knobs;
    log = log_h;
    model = model_h;
    foreach (ready_hist[i]) ready_hist[i] = '1;
    foreach (div_ready_hist[i]) div_ready_hist[i] = '1;
    block_ports = '0;
    div_block_ports = '0;
    irq_next = k.irq_gap > 0 ? longint'(k.irq_gap) : -1;
    tie_mark = -1;
    viol_cycle = -1;
    precise_report_cycle = -1;
    void'($value$plusargs("LOAD_HIT_ROOM=%d", k.load_hit_room));
    void'($value$plusargs("LOAD_MISS_PM=%d", k.load_miss_pm));
    device_hold = k.test inside {"nonrep_store", "nonrep_random"};
  endfunction

  function int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // Check for an older store that has issued and not yet completed, which may still find a
  // violation on the load
  function bit store_before(spk_tb_uop load);
    foreach (store_q[i])
    if (!store_q[i].squashed && !store_q[i].completed && store_q[i].kseq < load.kseq) return 1'b1;
    return 1'b0;
  endfunction

  // Accept a micro-op presented on a port and schedule its outcome
  function void issue(spk_tb_uop u, int port, iss_uop_t iss, longint cycle);
    int lat;
    u.value  = {$urandom, $urandom};
    u.fflags = u.dec.uclass inside {UC_FPU, UC_FDIV, UC_F2I} ? FFLAGS_W'($urandom) : '0;
    u.ptag   = iss.ctl.dst;

    // Keep the promise of a mark that rename ignored: a move copies source 0, and no marked
    // micro-op raises a flag
    if (u.dec.idiom.kind == ID_MOVE) u.value = iss.opnd[0];
    if (u.dec.idiom.kind != ID_NONE) u.fflags = '0;
    if (viol_trigger != 0 && u.mark == viol_trigger) viol_cycle = cycle;
    if (cosim != null) cosim.execute(u, iss);
    if (port <= int'(PORT_I3)) begin
      u.bus_fp = 1'b0;
      u.bus = port;
    end else if (port == int'(PORT_L0) || port == int'(PORT_L1)) begin
      u.bus_fp = iss.ctl.dst.rclass == RC_FP;
      u.bus = u.bus_fp ? port - int'(PORT_L0) + 2 : port;
    end else begin
      u.bus_fp = 1'b1;
      u.bus = port - int'(PORT_F0);
    end

    if (u.dec.uclass inside {UC_BRANCH, UC_JALR}) begin
      if (port >= NUM_BRANCH_PORTS) log.fail($sformatf("%s issued on port %0d", u.name(), port));
      else begin
        resolve_now[port] = u;
        resolve_ctl[port] = iss.ctl;
      end
    end

    lat = int'(class_latency(CFG_SERVER, u.dec.uclass));
    if (u.is_load()) begin
      issue_load(u, cycle);
      return;
    end
    if (u.is_store()) begin
      u.due = cycle + longint'(k.stated_lat ? STORE_LATENCY - 1 : rand_range(0, k.store_lat_max));
      store_q.push_back(u);
    end else if (lat != 0) begin
      u.due = cycle + longint'(lat) - 1;
      place_fixed(u);
    end else if (divider_of(port, u.dec.uclass) >= 0) begin
      int unit;
      unit = divider_of(port, u.dec.uclass);
      divides[unit]++;
      if (k.div_always_ready) begin
        u.due = cycle + longint'(stated_latency(u.dec.uclass)) - 1;
        var_q.push_back(u);
      end else begin
        div_q[unit].push_back(u);
        if (div_q[unit].size() == 1) start_divide(unit, cycle);
        else div_waits[unit]++;
      end
    end else begin
      lat = rand_range(10, 30);
      if (k.stated_lat) lat = stated_latency(u.dec.uclass);
      u.due = cycle + longint'(lat) - 1;
      var_q.push_back(u);
    end
  endfunction

  // Divider of a port and class: 0 for integer divides on I3, 1 for FP divides on F1
  function int divider_of(int port, uclass_e uclass);
    if (port == int'(PORT_I3) && uclass == UC_DIV) return 0;
    if (port == int'(PORT_F1) && uclass == UC_FDIV) return 1;
    return -1;
  endfunction

  // Start the divide at the head of a divider
  function void start_divide(int unit, longint cycle);
    spk_tb_uop u;
    u = div_q[unit][0];
    u.due = cycle + longint'(stated_latency(u.dec.uclass)) - 1;
    var_q.push_back(u);
  endfunction

  // Free each divider whose divide presented its result, and start the next one waiting
  function void advance_dividers(longint cycle);
    for (int unit = 0; unit < 2; unit++) begin
      bit head_gone;
      head_gone = 0;
      while (div_q[unit].size() > 0 && (div_q[unit][0].has_result || div_q[unit][0].squashed)) begin
        void'(div_q[unit].pop_front());
        head_gone = 1;
      end
      if (head_gone && div_q[unit].size() > 0) start_divide(unit, cycle + 1);
    end
  endfunction

  // Check each divide on I3 and F1 against the divide-ready input three cycles before, and
  // check that the divider holds no other divide when it takes one. A killed or squashed
  // presentation never reaches the divider, so only the input applies to it.
  function void check_dividers(longint cycle);
    for (int unit = 0; unit < 2; unit++) begin
      int port;
      spk_tb_uop u;
      spk_tb_uop busy;
      port = unit == 0 ? int'(PORT_I3) : int'(PORT_F1);
      if (!vif.spk_exe_valid_ex[port]) continue;
      if (divider_of(port, uclass_e'(vif.spk_exe_uop_ex[port].ctl.uclass)) < 0) continue;
      u = model.by_ftag.exists(tag_t'(vif.spk_exe_uop_ex[port].ctl.ftag)) ?
          model.by_ftag[tag_t'(vif.spk_exe_uop_ex[port].ctl.ftag)] : null;

      // Check the input
      if (!div_ready_hist[2][port]) begin
        div_clashes++;
        log.fail($sformatf(
                 "port %0d presented %s three cycles after divide-ready was low",
                 port,
                 u == null ? string'("a divide") : u.name()
                 ));
      end
      if (k.div_always_ready || vif.spk_exe_kill_ex[port] || u == null || u.squashed) continue;

      // Check the divider
      busy = null;
      foreach (div_q[unit][i])
      if (busy == null && div_q[unit][i] != u && !div_q[unit][i].squashed &&
          !div_q[unit][i].has_result)
        busy = div_q[unit][i];
      if (busy != null) begin
        div_clashes++;
        log.fail($sformatf(
                 "port %0d presented %s while its divider still holds %s (presented at %0d)",
                 port,
                 u.name(),
                 busy.name(),
                 busy.issue_cycle
                 ));
      end
    end
  endfunction

  // Drive one result on its bus, and fail when the bus already carries one this cycle
  function void present(spk_tb_uop u, longint cycle, inout result_t [NUM_INT_BUSES-1:0] int_res,
                        inout result_t [NUM_FP_BUSES-1:0] fp_res);
    spk_tb_uop other;
    other = u.bus_fp ? bus_fp_now[u.bus] : bus_int_now[u.bus];
    if (other != null) begin
      bus_clashes++;
      log.fail($sformatf(
               "%s bus %0d carries %s and %s in cycle %0d",
               u.bus_fp ? string'("FP") : string'("int"),
               u.bus,
               other.name(),
               u.name(),
               cycle
               ));
    end
    if (u.bus_fp) begin
      bus_fp_now[u.bus] = u;
      fp_res[u.bus] = make_result(u, cycle);
    end else begin
      bus_int_now[u.bus] = u;
      int_res[u.bus] = make_result(u, cycle);
    end
  endfunction

  // Book a fixed-latency result on its bus
  function void place_fixed(spk_tb_uop u);
    if (u.bus_fp ? fixed_fp[u.bus].exists(u.due) : fixed_int[u.bus].exists(u.due)) begin
      bus_clashes++;
      log.fail($sformatf(
               "%s and %s, both of fixed latency, meet on %s bus %0d in cycle %0d",
               u.name(),
               u.bus_fp ? fixed_fp[u.bus][u.due].name() : fixed_int[u.bus][u.due].name(),
               u.bus_fp ? string'("FP") : string'("int"),
               u.bus,
               u.due
               ));
    end
    if (u.bus_fp) fixed_fp[u.bus][u.due] = u;
    else fixed_int[u.bus][u.due] = u;
  endfunction

  // Hit at the load latency, or report the miss in that cycle and return the data later. A load
  // that the load-store unit must hold (a device read, or one behind a store of its address)
  // always misses, because its data cannot come at the hit latency
  function void issue_load(spk_tb_uop u, longint cycle);
    longint hit_cycle;
    bit held;
    bit miss;
    hit_cycle = cycle + longint'(CFG_SERVER.lat_load) - 1;
    held = u.device || k.drain_wait && u.addr != 0;
    miss = held || miss_mark.exists(u.mark) || int'($urandom % 1000) < k.load_miss_pm;
    if (!miss) begin
      u.ran = 1'b1;
      u.due = hit_cycle;
      place_fixed(u);
      loads_live.push_back(u);
      load_hits++;
      return;
    end
    if (cancel_at[u.port-int'(PORT_L0)].exists(hit_cycle))
      log.fail($sformatf("two misses reported on load port %0d in cycle %0d", u.port, hit_cycle));
    cancel_at[u.port-int'(PORT_L0)][hit_cycle] = u;
    u.cancel_cycle = hit_cycle;
    load_misses++;
    if (held) begin
      held_q.push_back(u);
      return;
    end
    u.ran = 1'b1;
    u.due = cycle + longint'(rand_range(12, 40));
    var_q.push_back(u);
    loads_live.push_back(u);
  endfunction

  // Drop work of squashed micro-ops
  function void drop_squashed();
    foreach (fixed_int[b]) begin
      longint keys[$];
      foreach (fixed_int[b][c]) if (fixed_int[b][c].squashed) keys.push_back(c);
      foreach (keys[i]) fixed_int[b].delete(keys[i]);
    end
    foreach (fixed_fp[b]) begin
      longint keys[$];
      foreach (fixed_fp[b][c]) if (fixed_fp[b][c].squashed) keys.push_back(c);
      foreach (keys[i]) fixed_fp[b].delete(keys[i]);
    end
    var_q = var_q.find(x) with (!x.squashed);
    for (int unit = 0; unit < 2; unit++) begin
      spk_tb_uop left[$];
      bit head_gone;
      head_gone = div_q[unit].size() > 0 && div_q[unit][0].squashed;
      left.delete();
      foreach (div_q[unit][i]) if (!div_q[unit][i].squashed) left.push_back(div_q[unit][i]);
      div_q[unit] = left;
      if (head_gone && div_q[unit].size() > 0) start_divide(unit, log.cycle + 1);
    end
    store_q = store_q.find(x) with (!x.squashed);
    loads_live = loads_live.find(x) with (!x.squashed && !x.retired);
    held_q = held_q.find(x) with (!x.squashed);
    drop_held_stores();
    foreach (cancel_at[p]) begin
      longint keys[$];
      foreach (cancel_at[p][c]) if (cancel_at[p][c].squashed) keys.push_back(c);
      foreach (keys[i]) cancel_at[p].delete(keys[i]);
    end
    foreach (resolve_now[p])
    if (resolve_now[p] != null && resolve_now[p].squashed) resolve_now[p] = null;
  endfunction

  function result_t make_result(spk_tb_uop u, longint cycle);
    result_t r;
    r = '0;
    r.valid = 1'b1;
    r.rob = u.rob;
    r.dst = u.ptag;
    r.value = u.value;
    r.fflags = u.fflags;
    if (!u.issued)
      log.fail($sformatf("result presented for %s, which has no issue that was not killed", u.name()
               ));
    u.has_result = 1'b1;
    u.completed = 1'b1;
    u.result_cycle = cycle;
    results++;
    return r;
  endfunction

  // Drive every event input for this cycle
  function void drive(longint cycle);
    result_t [NUM_INT_BUSES-1:0] int_res;
    result_t [NUM_FP_BUSES-1:0] fp_res;
    report_t [NUM_REPORTS-1:0] rep;
    resolve_t [NUM_BRANCH_PORTS-1:0] res;
    violation_t vio;
    cancel_t [NUM_LOAD_PORTS-1:0] cancel;
    credit_t credit;
    logic [NUM_PORTS-1:0] ready;
    logic [NUM_PORTS-1:0] div_ready;
    spk_tb_uop keep_q[$];

    int_res = '0;
    fp_res = '0;
    rep = '0;
    res = '0;
    vio = '0;
    cancel = '0;
    mp_now.delete();
    violation_now = null;
    foreach (bus_int_now[b]) bus_int_now[b] = null;
    foreach (bus_fp_now[b]) bus_fp_now[b] = null;
    check_dividers(cycle);

    // Lower the non-repeatable flag once the commit port has named the device load
    if (device_done != null && (device_done.squashed || model.index_of(device_done) < 0)) begin
      if (device_done.squashed) device_flushed++;
      device_done = null;
      nonrep = 1'b0;
      nonrep_fall.push_back(cycle);
    end

    // Complete the device access, keeping the non-repeatable flag until its commit
    if (device_uop != null && cycle >= device_end) begin
      spk_tb_uop u;
      u = device_uop;
      if (u.squashed) begin
        device_flushed++;
        device_uop = null;
        nonrep = 1'b0;
        nonrep_fall.push_back(cycle);
      end else if (room_for(
              u
          ) && !(u.bus_fp ? fixed_fp[u.bus].exists(
              cycle
          ) : fixed_int[u.bus].exists(
              cycle
          ))) begin
        present(u, cycle, int_res, fp_res);
        var_results++;
        device_done = device_uop;
        device_uop  = null;
      end
    end

    // Present fixed-latency results, with the exception report of a load that hit
    for (int b = 0; b < NUM_INT_BUSES; b++)
    if (fixed_int[b].exists(cycle)) begin
      if (!hit_refused(fixed_int[b][cycle], cycle)) begin
        present(fixed_int[b][cycle], cycle, int_res, fp_res);
        report_load_fault(fixed_int[b][cycle], rep);
      end
      fixed_int[b].delete(cycle);
    end
    for (int b = 0; b < NUM_FP_BUSES; b++)
    if (fixed_fp[b].exists(cycle)) begin
      if (!hit_refused(fixed_fp[b][cycle], cycle)) begin
        present(fixed_fp[b][cycle], cycle, int_res, fp_res);
        report_load_fault(fixed_fp[b][cycle], rep);
      end
      fixed_fp[b].delete(cycle);
    end

    // Report load misses
    for (int p = 0; p < NUM_LOAD_PORTS; p++)
    if (cancel_at[p].exists(cycle)) begin
      cancel[p] = '{valid: 1'b1, rob: cancel_at[p][cycle].rob};
      cancel_at[p].delete(cycle);
      cancels++;
    end
    if (cancel[0].valid && cancel[1].valid) cancel_pairs++;
    if (cancel[0].valid || cancel[1].valid) begin
      last_cancel_cycle.push_back(cycle);
      if (last_cancel_cycle.size() > 2) void'(last_cancel_cycle.pop_front());
    end

    // Present variable-latency results where the bus is free and the bank has room
    foreach (var_q[i]) begin
      spk_tb_uop u;
      bit free;
      int rank;
      int room;
      int report_port;
      u = var_q[i];
      free = u.bus_fp ? !fp_res[u.bus].valid : !int_res[u.bus].valid;
      rank = u.bus + 1;
      room = 8;
      if (u.ptag.rclass == RC_INT) room = int'(vif.spk_exe_int_room_wb[u.ptag.idx[BANK_W-1:0]]);
      if (u.ptag.rclass == RC_FP) room = int'(vif.spk_exe_fp_room_wb[u.ptag.idx[BANK_W-1:0]]);
      report_port = u.port - int'(PORT_L0);
      if (u.due > cycle || !free || room < rank || hold_mark.exists(
              u.mark
          ) || (u.exec_fault && rep[report_port].valid)) begin
        keep_q.push_back(u);
        continue;
      end
      present(u, cycle, int_res, fp_res);
      var_results++;
      if (u.is_load()) u.ran = 1'b1;
      if (u.exec_fault) begin
        rep[report_port] = '{
            valid: 1'b1,
            rob: u.rob,
            complete: 1'b0,
            exc_valid: 1'b1,
            exc_cause: u.exec_cause
        };
        u.fault_reported = 1'b1;
        exec_faults++;
      end
    end
    var_q = keep_q;
    advance_dividers(cycle);

    // Start a device read, then complete one store a cycle and maybe report a younger load that
    // must replay. A store held back during a device read goes first once the input is low
    start_device(cycle);
    if (!release_store(cycle, rep, vio))
      foreach (store_q[i]) begin
        spk_tb_uop s;
        spk_tb_uop target;
        bit precise;
        s = store_q[i];
        if (s.due > cycle || hold_mark.exists(s.mark) || behind_device(s)) continue;
        store_q.delete(i);
        target  = null;
        precise = 1'b0;
        if (k.addr_model && s.addr != 0) begin
          foreach (loads_live[j])
          if (!loads_live[j].squashed && loads_live[j].ran && loads_live[j].addr == s.addr &&
              loads_live[j].kseq > s.kseq && (target == null || loads_live[j].kseq < target.kseq))
            target = loads_live[j];
        end
        if (k.replay_pm > 0 && int'($urandom % 1000) < k.replay_pm) begin
          spk_tb_uop younger[$];
          loads_live = loads_live.find(x) with (!x.squashed && !x.retired);
          younger = loads_live.find(x) with (x.kseq > s.kseq);
          if (younger.size() > 0) begin
            target  = younger[$urandom%younger.size()];
            precise = int'($urandom % 100) < k.precise_pct;
          end
        end
        if (k.nonrep_viol_pct > 0 && nonrep && int'($urandom % 100) < k.nonrep_viol_pct) begin
          spk_tb_uop bound;
          bound = committed_target(s);
          if (bound != null) begin
            target  = bound;
            precise = 1'b0;
          end
        end
        if (!hold_store(s, target, precise, cycle))
          complete_store(s, target, precise, cycle, rep, vio);
        break;
      end

    // Replay the marked load in the cycle that the test asks for
    if (viol_cycle == cycle && !vio.valid)
      foreach (loads_live[j])
      if (!loads_live[j].squashed && loads_live[j].ran && loads_live[j].mark == viol_mark &&
          store_before(loads_live[j])) begin
        violation_now = loads_live[j];
        violation_precise = 1'b0;
        vio = '{valid: 1'b1, rob: loads_live[j].rob, precise: 1'b0};
        violations++;
        break;
      end

    // Replay a load bound to the committed checkpoint where the test asks for it this cycle
    if (committed_viol_now && !vio.valid) begin
      spk_tb_uop pick[$];
      foreach (loads_live[j])
      if (!loads_live[j].squashed && loads_live[j].ran && bound_to_committed(loads_live[j]) &&
          model.index_of(loads_live[j]) >= model.rtl_retired && store_before(loads_live[j]))
        pick.push_back(loads_live[j]);
      if (pick.size() > 0) begin
        violation_now = pick[$urandom%pick.size()];
        violation_precise = 1'b0;
        vio = '{valid: 1'b1, rob: violation_now.rob, precise: 1'b0};
        violations++;
      end
    end

    // Resolve branches issued this cycle, the older one on the input the test asks for
    if (resolve_order != 0 && resolve_now[0] != null && resolve_now[1] != null &&
        (resolve_now[0].kseq < resolve_now[1].kseq) != (resolve_order == 1)) begin
      spk_tb_uop swap;
      uop_ctl_t swap_ctl;
      swap = resolve_now[0];
      resolve_now[0] = resolve_now[1];
      resolve_now[1] = swap;
      swap_ctl = resolve_ctl[0];
      resolve_ctl[0] = resolve_ctl[1];
      resolve_ctl[1] = swap_ctl;
    end
    for (int p = 0; p < NUM_BRANCH_PORTS; p++)
    if (resolve_now[p] != null) begin
      spk_tb_uop b;
      b = resolve_now[p];
      res[p] = '{valid: 1'b1, rob: b.rob, ftag: FTAG_W'(b.ftag), mispredict: b.mispredict,
                bound: resolve_ctl[p].bound, bound_pt: resolve_ctl[p].bound_pt};
      b.resolved = 1'b1;
      b.resolve_cycle = cycle;
      resolutions++;
      // Meet the mispredict with a violation on a load of its wrong path, and let the store go
      if (tie_mark > 0 && b.mark >= tie_mark && b.mark < tie_mark + 100 && b.mispredict) begin
        spk_tb_uop hit;
        hit = null;
        foreach (loads_live[j])
        if (!loads_live[j].squashed && loads_live[j].mark == b.mark + 100) hit = loads_live[j];
        if (hit != null && !vio.valid) begin
          violation_now = hit;
          violation_precise = 1'b0;
          vio = '{valid: 1'b1, rob: hit.rob, precise: 1'b0};
          violations++;
          tie_cycles.push_back(cycle);
        end
        hold_mark.delete(b.mark - 100);
      end

      // Ask for precise mode on the named load while it is still held at its result
      if (precise_branch_mark != 0 && b.mark == precise_branch_mark && !vio.valid)
        foreach (loads_live[j])
        if (!loads_live[j].squashed && !loads_live[j].completed &&
            loads_live[j].mark == precise_load_mark) begin
          violation_now = loads_live[j];
          violation_precise = 1'b1;
          vio = '{valid: 1'b1, rob: loads_live[j].rob, precise: 1'b1};
          violations++;
          precise_violations++;
          precise_report_cycle = cycle;
          break;
        end
      if (b.mispredict) begin
        mp_now.push_back(b);
        mispredicts++;
      end
      resolve_now[p] = null;
    end

    // Start held loads when they may run, and ask for precise mode otherwise
    serve_held(cycle, vio);

    // Return LSQ entries named by commit records
    credit = '0;
    if (!(k.credit_hold_pct > 0 && int'($urandom % 100) < k.credit_hold_pct)) begin
      int n;
      n = lq_credit_owed < DEC_WIDTH ? lq_credit_owed : DEC_WIDTH;
      credit.lq = COUNT_W'(n);
      lq_credit_owed -= n;
      lq_returned += n;
      n = sq_credit_owed < DEC_WIDTH ? sq_credit_owed : DEC_WIDTH;
      credit.sq = COUNT_W'(n);
      sq_credit_owed -= n;
      sq_returned += n;
    end

    // Port backpressure
    for (int p = 0; p < NUM_PORTS; p++)
    ready[p] = !block_ports[p] &&
                 !(k.bp_mask[p] && k.port_bp_pct > 0 && int'($urandom % 100) < k.port_bp_pct);
    for (int i = 3; i > 0; i--) ready_hist[i] = ready_hist[i-1];
    ready_hist[0] = ready;

    // Divide-ready, low from the presentation of a divide until the divider is free
    div_ready = ~div_block_ports;
    div_ready[PORT_I3] &= k.div_always_ready || div_q[0].size() == 0;
    div_ready[PORT_F1] &= k.div_always_ready || div_q[1].size() == 0;
    for (int i = 3; i > 0; i--) div_ready_hist[i] = div_ready_hist[i-1];
    div_ready_hist[0] = div_ready;

    // Interrupt request, held until taken
    if (!irq && irq_next >= 0 && cycle >= irq_next) irq = 1'b1;

    vif.exe_spk_int_result_ex = int_res;
    vif.exe_spk_fp_result_ex = fp_res;
    vif.exe_spk_report_ex = rep;
    vif.bru_spk_resolve_ex = res;
    vif.lsu_spk_violation_ex = vio;
    vif.lsu_spk_cancel_ex = cancel;
    vif.lsu_spk_credit_rt = credit;
    vif.exe_spk_ready_is = ready;
    vif.exe_spk_div_ready_is = div_ready;
    vif.irq_spk_pending = irq;
    vif.lsu_spk_nonrep_rt = nonrep;
  endfunction

  // Check whether a cancel was presented one or two cycles before
  function bit cancel_before(longint cycle);
    foreach (last_cancel_cycle[i])
    if (last_cancel_cycle[i] == cycle - 1 || last_cancel_cycle[i] == cycle - 2) return 1'b1;
    return 1'b0;
  endfunction

  // Turn a hit into a miss when its bank has no room and hits must wait for room. The data is
  // ready, so it returns as soon as the room allows
  function bit hit_refused(spk_tb_uop u, longint cycle);
    if (!u.is_load() || !k.load_hit_room || room_for(u)) return 1'b0;
    cancel_at[u.port-int'(PORT_L0)][cycle] = u;
    u.cancel_cycle = cycle;
    u.due = cycle + 1;
    var_q.push_back(u);
    load_hits--;
    load_misses++;
    hits_without_room++;
    return 1'b1;
  endfunction

  function void report_load_fault(spk_tb_uop u, inout report_t [NUM_REPORTS-1:0] rep);
    if (!u.is_load() || !u.exec_fault) return;
    rep[u.port-int'(PORT_L0)] = '{
        valid: 1'b1,
        rob: u.rob,
        complete: 1'b0,
        exc_valid: 1'b1,
        exc_cause: u.exec_cause
    };
    u.fault_reported = 1'b1;
    exec_faults++;
  endfunction

  function bit room_for(spk_tb_uop u);
    int room;
    room = 8;
    if (u.ptag.rclass == RC_INT) room = int'(vif.spk_exe_int_room_wb[u.ptag.idx[BANK_W-1:0]]);
    if (u.ptag.rclass == RC_FP) room = int'(vif.spk_exe_fp_room_wb[u.ptag.idx[BANK_W-1:0]]);
    return room >= u.bus + 1;
  endfunction

  // Check whether an older store to the load's address has not been named on the commit port
  function bit store_pending(spk_tb_uop u);
    foreach (model.kept[i]) begin
      if (model.kept[i].kseq >= u.kseq) break;
      if (model.kept[i].is_store() && model.kept[i].addr == u.addr && !model.kept[i].retired)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Start or hold the waiting loads. A load behind a store of its address runs only after the
  // store was named on the commit port, and a device load only as start_device allows. Either
  // asks for precise mode while it is off
  function void serve_held(longint cycle, inout violation_t vio);
    spk_tb_uop keep_q[$];
    foreach (held_q[i]) begin
      spk_tb_uop u;
      bit start;
      u = held_q[i];
      if (u.squashed) continue;
      start = !u.device && !store_pending(u);
      if (start) begin
        u.ran = 1'b1;
        u.due = cycle + 3;
        var_q.push_back(u);
        loads_live.push_back(u);
        continue;
      end
      if (!vio.valid && !vif.spk_lsu_precise_rt && !ask_hold.exists(u.mark) &&
          (u.ask_cycle < 0 || cycle - u.ask_cycle > 16)) begin
        u.ask_cycle = cycle;
        violation_now = u;
        violation_precise = 1'b1;
        vio = '{valid: 1'b1, rob: u.rob, precise: 1'b1};
        violations++;
        precise_violations++;
        precise_asks++;
        if (!u.device) drain_holds++;
      end
      keep_q.push_back(u);
    end
    held_q = keep_q;
  endfunction

  function void interrupt_taken(longint cycle);
    int wait_cycles;
    irq = 1'b0;
    wait_cycles = k.irq_gap / 2 + int'($urandom % 1000) * k.irq_gap / 1000;
    irq_next = k.irq_gap > 0 ? cycle + longint'(wait_cycles) : -1;
  endfunction

  function bit idle();
    int fixed;
    fixed = 0;
    foreach (fixed_int[b]) fixed += fixed_int[b].size();
    foreach (fixed_fp[b]) fixed += fixed_fp[b].size();
    foreach (cancel_at[p]) fixed += cancel_at[p].size();
    return fixed == 0 && var_q.size() == 0 && div_q[0].size() == 0 && div_q[1].size() == 0 &&
        store_q.size() == 0 && held_q.size() == 0 &&
        device_uop == null && nonrep_store_q.size() == 0;
  endfunction

  `include "spk_tb_exec_nonrep.svh"
endclass
