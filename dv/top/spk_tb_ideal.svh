// Dataflow bound of a micro-op stream

class spk_tb_ideal;
  // Cycles from entering RN2 to DS, and from select (IS) to EX
  localparam int RENAME_TO_DISPATCH = 3;
  localparam int SELECT_TO_EXECUTE = 2;

  // Cycles from entering RN2 to the first EX cycle with every source ready
  localparam int RENAME_TO_EXECUTE = RENAME_TO_DISPATCH + 1 + SELECT_TO_EXECUTE;

  // Cycles from the last EX cycle (result bus) to the retire slots
  localparam int EXECUTE_TO_RETIRE = 3;

  // Cycles from a retire to the rename of the micro-op that reuses its entry. RN1 can take
  // an entry in the cycle that it retires, so the reuser enters RN2 one cycle later.
  localparam int WINDOW_REUSE = 1;

  localparam int WIDTH = DEC_WIDTH;
  localparam int HIST = ROB_ENTRIES + WIDTH;

  // Limits of the block that can be added to the frame, one bit each
  localparam int LIMIT_SLOTS = 1;
  localparam int LIMIT_GROUP = 2;
  localparam int LIMIT_REGION = 4;
  localparam int LIMIT_QUEUES = 8;
  localparam int LIMIT_ALL = 15;

  // Checkpoint and region rules
  localparam int CKPT_SLOTS = 33;
  localparam int CKPT_RING = 64;
  localparam int GROUP_CKPTS = 2;
  localparam int REGION_MAX = 32;
  localparam int RETIRE_REGION_ENDS = 2;

  // Issue queues, one per port in port order (I0 to I3, L0, L1, S0, F0, F1)
  localparam int QUEUES = 9;
  localparam int QUEUE_ENTRIES = 16;
  localparam int QUEUE_WRITES = 2;

  // Select cycles taken on a port are kept for this many cycles ahead
  localparam int PORT_SPAN = 4096;

  // A rate cap of zero leaves rename at six a cycle
  real rate_cap;
  int warmup;
  int limits;

  // Per logical register, the last EX cycle and latency of its youngest writer
  longint prod_execute[64];
  longint prod_result[64];
  int prod_lat[64];

  // The last HIST micro-ops. A retire cycle below zero is not known yet.
  dec_uop_t uop_at[HIST];
  int lat_at[HIST];
  bit ckpt_at[HIST];
  longint rename_at[HIST];
  longint complete_at[HIST];
  longint retire_at[HIST];
  longint count;
  longint retired;
  longint first_rename;
  longint last_rename;
  longint last_retire;
  longint first_retire;

  // Open rename group
  longint group_first;
  int group_size;
  longint group_rename;
  longint group_floor;

  // Pipeline cycles of the last group that left RN2
  longint last_rr;
  longint last_ds_start;
  longint last_ds_end;

  // Checkpoints taken and retired, with their rename and retire cycles
  longint ckpt_count;
  longint ckpt_retired;
  longint ckpt_rename[CKPT_RING];
  longint ckpt_retire[CKPT_RING];
  longint forced_ckpts;
  int region_length;

  // Region being completed, and the retire cycles of the last region ends
  longint region_first;
  longint region_done;
  longint region_ends;
  longint end_retire[RETIRE_REGION_ENDS];

  // Select cycles of the entries in each queue, and the select cycles taken on each port
  longint resident[QUEUES][$];
  longint port_busy[QUEUES][PORT_SPAN];
  longint dispatch_stalls;

  // Steering state of one DS cycle
  int live[QUEUES];
  int ranked[QUEUES];
  int given[QUEUES];
  int free_slots[QUEUES];
  int target[$];
  int order[$];

  // Stage times by micro-op class
  longint class_count[16];
  longint class_rename_execute[16];
  longint class_done_retire[16];

  // Ready share at rename
  longint src_total;
  longint src_ready;
  longint sys_count;

  function new(real cap, int warmup_uops, int limit_set = 0);
    rate_cap = cap;
    warmup   = warmup_uops;
    limits   = limit_set;
    foreach (prod_execute[i]) begin
      prod_execute[i] = -100;
      prod_result[i]  = -100;
      prod_lat[i]     = 1;
    end
    foreach (port_busy[q, x]) port_busy[q][x] = -1;
    foreach (end_retire[i]) end_retire[i] = -100;
    count = 0;
    retired = 0;
    group_size = 0;
    group_floor = 0;
    last_rr = -100;
    last_ds_start = -100;
    last_ds_end = -100;
    ckpt_count = 0;
    ckpt_retired = 0;
    forced_ckpts = 0;
    region_length = 0;
    region_first = 0;
    region_done = -100;
    region_ends = 0;
    dispatch_stalls = 0;
    src_total = 0;
    src_ready = 0;
    sys_count = 0;
  endfunction

  function bit has(int limit);
    return (limits & limit) != 0;
  endfunction

  // Take one micro-op of the stream, in program order
  function void add(dec_uop_t u, int lat);
    longint r;
    int slot;
    bit ckpt;

    slot = int'(count % HIST);

    // Close the region on a checkpoint-taking micro-op, or when it reaches REGION_MAX.
    // The close before a UC_SYS micro-op and the close that retire requests are not
    // modelled. The first needs a UC_SYS micro-op (counted and printed), and the second
    // fires only when rename runs dry, which the ideal machine's rename never does.
    ckpt = u.uclass inside {UC_BRANCH, UC_JALR, UC_SYS} || region_length + 1 >= REGION_MAX;
    if (ckpt && !(u.uclass inside {UC_BRANCH, UC_JALR, UC_SYS})) forced_ckpts++;
    if (u.uclass == UC_SYS) sys_count++;

    // Rename in order, six a cycle, behind the retire of the entry it reuses
    r = 0;
    if (count > 0) r = rename_at[(count-1)%HIST];
    if (count >= WIDTH) r = max2(r, rename_at[(count-WIDTH)%HIST] + 1);
    if (count >= ROB_ENTRIES) r = max2(r, retire_of(count - ROB_ENTRIES) + WINDOW_REUSE);
    if (rate_cap > 0.0) r = max2(r, longint'($floor(real'(count) / rate_cap)));

    // Wait for the third checkpoint of a group to move to the next group
    if (ckpt && has(LIMIT_GROUP) && ckpt_count >= GROUP_CKPTS)
      r = max2(r, ckpt_rename[(ckpt_count-GROUP_CKPTS)%CKPT_RING] + 1);

    // Wait for a free checkpoint slot, which checkpoint j finds once checkpoint j-32 has
    // retired and become the committed one. Take the freed slot to be free for rename as soon
    // as a freed ROB entry is, the earliest that the rename cycle allows.
    if (ckpt && has(LIMIT_SLOTS) && ckpt_count >= CKPT_SLOTS - 1) begin
      if (ckpt_retired <= ckpt_count - (CKPT_SLOTS - 1))
        $fatal(
            1,
            "ideal machine (%s): checkpoint %0d is needed retired at micro-op %0d",
            limit_label(),
            ckpt_count - (CKPT_SLOTS - 1),
            count
        );
      r = max2(r, ckpt_retire[(ckpt_count-(CKPT_SLOTS-1))%CKPT_RING] + WINDOW_REUSE);
    end

    // Start a new group behind the one before it
    if (group_size > 0 && r > group_rename) begin
      close_group();
      r = max2(r, group_floor);
    end
    if (group_size == 0) begin
      group_first  = count;
      group_rename = r;
    end
    group_size++;

    // Record the micro-op
    uop_at[slot] = u;
    lat_at[slot] = lat;
    ckpt_at[slot] = ckpt;
    rename_at[slot] = r;
    retire_at[slot] = -1;
    if (ckpt) begin
      ckpt_rename[ckpt_count%CKPT_RING] = r;
      ckpt_count++;
      region_length = 0;
    end else region_length++;
    if (count == longint'(warmup)) first_rename = r;
    last_rename = r;
    count++;
  endfunction

  function longint retire_of(longint n);
    if (retire_at[n%HIST] < 0)
      $fatal(
          1,
          "ideal machine (%s): micro-op %0d is needed retired at micro-op %0d",
          limit_label(),
          n,
          count
      );
    return retire_at[n%HIST];
  endfunction

  // Move the open group through RN2, AR, RR and DS, and schedule its micro-ops
  function void close_group();
    longint ar;
    longint rr;
    longint ds;
    if (!has(LIMIT_QUEUES)) begin
      for (longint n = group_first; n < group_first + group_size; n++)
      finish(n, max2(rename_at[n%HIST] + RENAME_TO_EXECUTE, operands_ready(n)));
      group_size = 0;
      return;
    end

    // Take each stage when the group before has left it whole
    ar = max2(group_rename + 1, last_rr);
    rr = max2(ar + 1, last_ds_start);
    ds = max2(rr + 1, last_ds_end + 1);
    dispatch(ds);
    last_rr = rr;
    last_ds_start = ds;
    group_floor = ar;
    group_size = 0;
  endfunction

  // Write the group to the queues from cycle ds on, a prefix a cycle
  function void dispatch(longint ds);
    longint waiting[$];
    int taken[QUEUES];
    longint d;
    int written;

    for (longint n = group_first; n < group_first + group_size; n++) waiting.push_back(n);
    d = ds;
    forever begin
      steer(d, waiting);

      // Write in slot order up to the first micro-op that does not fit
      foreach (taken[q]) taken[q] = 0;
      written = 0;
      foreach (waiting[k]) begin
        longint n;
        n = waiting[k];
        if (target[k] >= 0) begin
          if (taken[target[k]] >= free_slots[target[k]]) break;
          taken[target[k]]++;
          issue(n, target[k], d);
        end else finish(n, max2(rename_at[n%HIST] + RENAME_TO_EXECUTE, operands_ready(n)));
        written++;
      end
      repeat (written) void'(waiting.pop_front());
      if (waiting.size() == 0) break;
      dispatch_stalls++;
      d++;
    end
    last_ds_end = d;
  endfunction

  // Steer the micro-ops in DS in cycle d to their queues (-1 for none)
  function void steer(longint d, ref longint waiting[$]);
    int seen[16];
    int offered[$];
    int alone[$];

    // Count entries that are still in each queue, and those that the ranks still see
    foreach (resident[q]) begin
      live[q]   = 0;
      ranked[q] = 0;
      given[q]  = 0;
      for (int j = resident[q].size() - 1; j >= 0; j--) begin
        if (resident[q][j] < d - 1) resident[q].delete(j);
        else begin
          ranked[q]++;
          if (resident[q][j] >= d) live[q]++;
        end
      end
      free_slots[q] = live[q] >= QUEUE_ENTRIES ? 0 : (QUEUE_ENTRIES - live[q] >= QUEUE_WRITES ?
          QUEUE_WRITES : QUEUE_ENTRIES - live[q]);
    end

    // Send the k-th micro-op of a fixed class to the queue of rank k/2
    target.delete();
    foreach (seen[c]) seen[c] = 0;
    foreach (waiting[k]) begin
      uclass_e uc;
      int key;
      int rank;
      uc = uop_at[waiting[k]%HIST].uclass;
      target.push_back(-1);
      if (class_no_exec(uc) || uop_at[waiting[k]%HIST].exc_valid) continue;
      if (uc inside {UC_ALU, UC_FPU}) continue;
      key = uc inside {UC_JAL, UC_JALR} ? int'(UC_BRANCH) : int'(uc);
      rank_queues(uc);
      rank = seen[key] / 2;
      if (rank >= order.size()) rank = order.size() - 1;
      target[k] = order[rank];
      given[target[k]]++;
      seen[key]++;
    end

    // Give ALU and FP arithmetic micro-ops the write slots that are left, in rank order
    foreach (seen[c]) seen[c] = 0;
    foreach (waiting[k]) begin
      uclass_e uc;
      int kth;
      uc = uop_at[waiting[k]%HIST].uclass;
      if (!(uc inside {UC_ALU, UC_FPU}) || uop_at[waiting[k]%HIST].exc_valid) continue;
      rank_queues(uc);
      offered.delete();
      alone.delete();
      foreach (order[i]) begin
        int q;
        q = order[i];
        for (int w = 0; w < free_slots[q] - given[q]; w++) offered.push_back(q);
        for (int w = 0; w < free_slots[q]; w++) alone.push_back(q);
      end
      kth = seen[uc];
      if (kth < offered.size()) target[k] = offered[kth];
      else if (kth < alone.size()) target[k] = alone[kth];
      else target[k] = order[order.size()-1];
      seen[uc]++;
    end
  endfunction

  // Rank the capable queues of a class by the occupancy the ranks see, lower port first on a
  // tie, with the queues that are full now placed last
  function void rank_queues(uclass_e uc);
    order.delete();
    for (int q = 0; q < QUEUES; q++) begin
      int at;
      if (!capable(q, uc)) continue;
      at = order.size();
      for (int i = 0; i < order.size(); i++)
      if (rank_before(q, order[i])) begin
        at = i;
        break;
      end
      order.insert(at, q);
    end
  endfunction

  function bit rank_before(int a, int b);
    bit full_a;
    bit full_b;
    full_a = live[a] >= QUEUE_ENTRIES;
    full_b = live[b] >= QUEUE_ENTRIES;
    if (full_a != full_b) return full_b;
    if (ranked[a] != ranked[b]) return ranked[a] < ranked[b];
    return a < b;
  endfunction

  // Ports of each class, in port order I0 to I3, L0, L1, S0, F0, F1
  function bit capable(int q, uclass_e uc);
    case (uc)
      UC_ALU: return q <= 3;
      UC_BRANCH, UC_JAL, UC_JALR: return q <= 1;
      UC_SYS: return q == 0;
      UC_MUL, UC_DIV, UC_F2I: return q == 3;
      UC_LOAD: return q == 4 || q == 5;
      UC_STORE: return q == 6;
      UC_FPU: return q == 7 || q == 8;
      UC_FDIV: return q == 8;
      default: return 0;
    endcase
  endfunction

  // Select the micro-op written in cycle d in the first free port cycle once its sources allow
  function void issue(longint n, int q, longint d);
    longint s;
    s = max2(d + 1, operands_ready(n) - SELECT_TO_EXECUTE);
    while (port_busy[q][s%PORT_SPAN] == s) s++;
    if (s - d >= PORT_SPAN) $fatal(1, "ideal machine: select %0d cycles after dispatch", s - d);
    port_busy[q][s%PORT_SPAN] = s;
    resident[q].push_back(s);
    finish(n, s + SELECT_TO_EXECUTE);
  endfunction

  // First EX cycle that every source's producer allows
  function longint operands_ready(longint n);
    dec_uop_t u;
    longint   r;
    longint   e;
    u = uop_at[n%HIST];
    r = rename_at[n%HIST];
    e = 0;
    for (int i = 0; i < NUM_SRC; i++) begin
      areg_t s;
      int key;
      s = u.src[i];
      if (s.rclass == RC_NONE || (s.rclass == RC_INT && s.idx == '0)) continue;
      key = reg_key(s);
      e   = max2(e, prod_execute[key] + longint'(prod_lat[key]));
      if (n >= longint'(warmup)) begin
        src_total++;
        if (prod_result[key] <= r - 2) src_ready++;
      end
    end
    return e;
  endfunction

  // Complete a micro-op that executes from cycle e, and retire it or its region
  function void finish(longint n, longint e);
    dec_uop_t u;
    longint r;
    longint c;
    int slot;
    slot = int'(n % HIST);
    u = uop_at[slot];
    r = rename_at[slot];

    // A micro-op without execution is done at allocation, as if its result came in RN1
    if (class_no_exec(u.uclass) || u.exc_valid) c = r - 1;
    else c = e + longint'(lat_at[slot]) - 1;
    complete_at[slot] = c;

    // Record the destination
    if (u.dst.rclass == RC_FP || (u.dst.rclass == RC_INT && u.dst.idx != '0)) begin
      prod_execute[reg_key(u.dst)] = e;
      prod_result[reg_key(u.dst)] = c;
      prod_lat[reg_key(u.dst)] = lat_at[slot];
    end
    if (n >= longint'(warmup)) begin
      class_count[u.uclass]++;
      class_rename_execute[u.uclass] += e - r;
    end

    if (!has(LIMIT_REGION)) begin
      retire(n, c + EXECUTE_TO_RETIRE);
      return;
    end

    // Retire a region once its last micro-op has completed
    region_done = max2(region_done, c);
    if (!ckpt_at[slot]) return;
    for (longint m = region_first; m <= n; m++) retire(m, region_done + EXECUTE_TO_RETIRE);
    region_first = n + 1;
    region_done  = -100;
  endfunction

  // Retire in order, six a cycle, and with region retire two region ends a cycle
  function void retire(longint n, longint t);
    int slot;
    slot = int'(n % HIST);
    if (n > 0) t = max2(t, retire_at[(n-1)%HIST]);
    if (n >= WIDTH) t = max2(t, retire_at[(n-WIDTH)%HIST] + 1);
    if (ckpt_at[slot]) begin
      ckpt_retire[ckpt_retired%CKPT_RING] = t;
      ckpt_retired++;
    end
    if (has(LIMIT_REGION) && ckpt_at[slot]) begin
      t = max2(t, end_retire[region_ends%RETIRE_REGION_ENDS] + 1);
      end_retire[region_ends%RETIRE_REGION_ENDS] = t;
      region_ends++;
    end
    retire_at[slot] = t;
    if (n >= longint'(warmup)) class_done_retire[uop_at[slot].uclass] += t - complete_at[slot];
    if (n == longint'(warmup)) first_retire = t;
    last_retire = t;
    retired++;
  endfunction

  function longint max2(longint a, longint b);
    return a > b ? a : b;
  endfunction

  // Micro-ops a cycle through rename over the micro-ops after the warmup
  function real rename_rate();
    if (count <= longint'(warmup) + 1 || last_rename == first_rename) return 0.0;
    return real'(count - longint'(warmup) - 1) / real'(last_rename - first_rename);
  endfunction

  function real retire_rate();
    if (retired <= longint'(warmup) + 1 || last_retire == first_retire) return 0.0;
    return real'(retired - longint'(warmup) - 1) / real'(last_retire - first_retire);
  endfunction

  function real ready_share();
    return src_total > 0 ? 100.0 * real'(src_ready) / real'(src_total) : 0.0;
  endfunction

  function string limit_label();
    case (limits)
      0: return "none";
      LIMIT_SLOTS: return "33 checkpoint slots";
      LIMIT_GROUP: return "two checkpoints a group";
      LIMIT_REGION: return "region retire";
      LIMIT_QUEUES: return "issue queues";
      LIMIT_ALL: return "all of them";
      default: return $sformatf("set %0d", limits);
    endcase
  endfunction

  function void print_classes(string name);
    for (int c = 0; c < 16; c++)
    if (class_count[c] > 0)
      $display(
          "RESULT   %s %-9s %7d micro-ops, rename to execute %6.2f, completion to retire %6.2f",
          name,
          class_label(
              c
          ),
          class_count[c],
          real'(class_rename_execute[c]) / real'(class_count[c]),
          real'(class_done_retire[c]) / real'(class_count[c])
      );
  endfunction
endclass
