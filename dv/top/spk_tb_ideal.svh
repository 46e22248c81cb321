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
  localparam int WIDE_RETIRE = 8;
  localparam int HIST = ROB_ENTRIES + WIDE_RETIRE;

  // Limits of the block that can be added to the frame, one bit each. The old and the new
  // checkpoint group and queue organization are separate limits, the next two bits widen
  // the store queue of the paired queues and the region ends of a retire cycle, and the next
  // one lets a branch bind instead of waiting for a slot. The next five are candidates that
  // shorten or widen the retire loop or widen the paired queues. The last one delays every
  // first select by a cycle, which prices a cycle from RN2 to the port.
  localparam int LIMIT_SLOTS = 1;
  localparam int LIMIT_GROUP_TWO = 2;
  localparam int LIMIT_REGION = 4;
  localparam int LIMIT_PORT_QUEUES = 8;
  localparam int LIMIT_GROUP_THREE = 16;
  localparam int LIMIT_PAIR_QUEUES = 32;
  localparam int LIMIT_STORE_24 = 64;
  localparam int LIMIT_THREE_ENDS = 128;
  localparam int LIMIT_BIND = 256;
  localparam int LIMIT_EARLY_RETIRE = 512;
  localparam int LIMIT_WIDE_RETIRE = 1024;
  localparam int LIMIT_SHORT_REGION = 2048;
  localparam int LIMIT_STORE_FOUR = 4096;
  localparam int LIMIT_WIDE_QUEUES = 8192;
  localparam int LIMIT_SLOW_SELECT = 16384;

  // Old and new rules with every limit
  localparam int LIMIT_BEFORE = LIMIT_SLOTS | LIMIT_GROUP_TWO | LIMIT_REGION | LIMIT_PORT_QUEUES;
  localparam int LIMIT_AFTER = LIMIT_SLOTS | LIMIT_GROUP_THREE | LIMIT_REGION | LIMIT_PAIR_QUEUES;

  // Checkpoint and region rules
  localparam int CKPT_SLOTS = 33;
  localparam int CKPT_RING = 64;
  localparam int REGION_MAX = 32;
  localparam int SHORT_REGION_MAX = 16;
  localparam int MAX_REGION_ENDS = 3;

  // Ports in port order (I0 to I3, L0, L1, S0, F0, F1), and at most one queue a port
  localparam int PORTS = 9;
  localparam int PORT_S0 = 6;

  // One queue a port
  localparam int PORT_QUEUE_ENTRIES = 16;
  localparam int PORT_QUEUE_WRITES = 2;

  // Paired queues, numbered in port order (IA, IB, LD, ST, FP)
  localparam int PAIR_QUEUES = 5;
  localparam int QUEUE_IA = 0;
  localparam int QUEUE_IB = 1;
  localparam int QUEUE_LD = 2;
  localparam int QUEUE_ST = 3;
  localparam int QUEUE_FP = 4;
  localparam int PAIR_ENTRIES = 32;
  localparam int PAIR_ENTRIES_WIDE = 48;
  localparam int PAIR_WRITES = 4;
  localparam int STORE_ENTRIES = 16;
  localparam int STORE_ENTRIES_WIDE = 24;
  localparam int STORE_WRITES = 2;

  // Select cycles taken on a port are kept for this many cycles ahead
  localparam int PORT_SPAN = 4096;

  // A rate cap of zero leaves rename at six a cycle
  real rate_cap;
  int warmup;
  int limits;

  // Retire loop, at the block's values unless a candidate changes them
  int retire_delay;
  int retire_width;
  int region_max;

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

  // Checkpoints a rename group and region ends a retire cycle
  int group_ckpts;
  int retire_ends;

  // Checkpoints taken and retired, with their rename and retire cycles
  longint ckpt_count;
  longint ckpt_retired;
  longint ckpt_rename[CKPT_RING];
  longint ckpt_retire[CKPT_RING];
  longint forced_ckpts;
  int region_length;

  // Branches that took no slot, and those of them stopped by the group limit
  longint branches;
  longint bound_branches;
  longint bound_in_group;

  // Region being completed, and the retire cycles of the last region ends
  longint region_first;
  longint region_done;
  longint region_ends;
  longint end_retire[MAX_REGION_ENDS];

  // Queue organization. Each queue lists its ports with the port that takes the fewest
  // classes first, so that an entry any port of the pair can take leaves the other port free.
  int queue_count;
  int queue_entries[PORTS];
  int queue_writes[PORTS];
  int queue_ports[PORTS][$];

  // Select cycles of the entries in each queue, and the select cycles taken on each port
  longint resident[PORTS][$];
  longint port_busy[PORTS][PORT_SPAN];
  longint dispatch_stalls;

  // DS waits charged to the queue of the micro-op that did not fit, and the most entries held
  longint queue_waits[PORTS];
  int queue_peak[PORTS];

  // Steering state of one DS cycle
  int live[PORTS];
  int ranked[PORTS];
  int given[PORTS];
  int free_slots[PORTS];
  int target[$];
  int order[$];

  // Stage times by micro-op class
  longint class_count[16];
  longint class_rename_execute[16];
  longint class_done_retire[16];

  // Stage times of the micro-ops that execute, as the block's account times them
  longint timed;
  longint timed_retired;
  longint stay_issue;
  longint stay_execute;
  longint stay_retire;
  longint least_issue;
  longint least_retire;

  // Regions after the warmup, their micro-ops, and the cycles to the retire of each end from
  // the region's own last result and from the last result of it and every older region
  longint regions;
  longint region_uops;
  longint region_wait;
  longint frontier_wait;
  longint frontier;

  // The same waits by region length (1 to 8, 9 to 16, 17 to 24, 25 to 32) and by the kind of
  // completion that came last in the region
  localparam int LENGTH_BINS = 4;
  localparam int LENGTH_BIN_SIZE = 8;
  localparam int DONE_BUS = 0;
  localparam int DONE_STORE = 1;
  localparam int DONE_DS = 2;
  localparam int DONE_KINDS = 3;
  longint split_regions[LENGTH_BINS][DONE_KINDS];
  longint split_region_wait[LENGTH_BINS][DONE_KINDS];
  longint split_frontier_wait[LENGTH_BINS][DONE_KINDS];
  longint split_prompt[LENGTH_BINS][DONE_KINDS];
  int region_kind;

  // Retire cycles after the warmup by the micro-ops they retire (zero not counted)
  longint retire_width_hist[WIDE_RETIRE+1];
  longint retire_run_cycle;
  int retire_run;

  // Issue delay beyond dataflow by micro-op class, split by cause in the columns of the
  // block's account: held before DS, waiting in DS, a capable port of another queue idle, bank
  // room, every capable port of its queue taken by an older micro-op, divider, and the rest
  localparam int DELAY_HELD_AR = 0;
  localparam int DELAY_HELD_DS = 1;
  localparam int DELAY_STEER = 2;
  localparam int DELAY_ROOM = 3;
  localparam int DELAY_OLDER = 4;
  localparam int DELAY_DIVIDER = 5;
  localparam int DELAY_REST = 6;
  localparam int DELAY_KINDS = 7;
  bit delay_split;
  longint delay_sum[16][DELAY_KINDS];
  longint delay_count[16];
  longint delay_total;

  // Cycles lost behind a taken port, charged once no younger micro-op can still take a port
  // in that cycle
  int wait_class[$];
  int wait_port[$];
  longint wait_cycle[$];

  // First DS cycle of the group being written
  longint group_ds;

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
    branches = 0;
    bound_branches = 0;
    bound_in_group = 0;
    region_first = 0;
    region_done = -100;
    region_ends = 0;
    dispatch_stalls = 0;
    src_total = 0;
    src_ready = 0;
    sys_count = 0;
    group_ckpts = has(LIMIT_GROUP_TWO) ? 2 : (has(LIMIT_GROUP_THREE) ? 3 : 0);
    retire_ends = has(LIMIT_THREE_ENDS) ? 3 : 2;
    retire_delay = has(LIMIT_EARLY_RETIRE) ? EXECUTE_TO_RETIRE - 1 : EXECUTE_TO_RETIRE;
    retire_width = has(LIMIT_WIDE_RETIRE) ? WIDE_RETIRE : WIDTH;
    region_max = has(LIMIT_SHORT_REGION) ? SHORT_REGION_MAX : REGION_MAX;
    timed = 0;
    timed_retired = 0;
    stay_issue = 0;
    stay_execute = 0;
    stay_retire = 0;
    least_issue = -1;
    least_retire = -1;
    regions = 0;
    region_uops = 0;
    region_wait = 0;
    frontier_wait = 0;
    frontier = -100;
    region_kind = DONE_DS;
    foreach (retire_width_hist[w]) retire_width_hist[w] = 0;
    retire_run_cycle = -1;
    retire_run = 0;
    delay_split = 0;
    delay_total = 0;
    foreach (delay_count[c]) delay_count[c] = 0;
    foreach (delay_sum[c, k]) delay_sum[c][k] = 0;
    group_ds = -100;
    foreach (split_regions[b, k]) begin
      split_regions[b][k] = 0;
      split_region_wait[b][k] = 0;
      split_frontier_wait[b][k] = 0;
      split_prompt[b][k] = 0;
    end
    organize_queues();
  endfunction

  function bit has(int limit);
    return (limits & limit) != 0;
  endfunction

  function bit has_queues();
    return has(LIMIT_PORT_QUEUES) || has(LIMIT_PAIR_QUEUES);
  endfunction

  // Set up one queue a port, or the paired queues when they are chosen
  function void organize_queues();
    if (has(LIMIT_PAIR_QUEUES)) begin
      queue_count = PAIR_QUEUES;
      foreach (queue_entries[q]) begin
        queue_entries[q] = has(LIMIT_WIDE_QUEUES) ? PAIR_ENTRIES_WIDE : PAIR_ENTRIES;
        queue_writes[q]  = PAIR_WRITES;
      end
      queue_entries[QUEUE_ST] = has(LIMIT_STORE_24) ? STORE_ENTRIES_WIDE : STORE_ENTRIES;
      queue_writes[QUEUE_ST]  = has(LIMIT_STORE_FOUR) ? PAIR_WRITES : STORE_WRITES;
    end else begin
      queue_count = PORTS;
      foreach (queue_entries[q]) begin
        queue_entries[q] = PORT_QUEUE_ENTRIES;
        queue_writes[q]  = PORT_QUEUE_WRITES;
      end
    end

    // List each queue's ports, fewest classes first and lower port first on a tie
    for (int p = 0; p < PORTS; p++) begin
      int q;
      int at;
      q  = queue_of_port(p);
      at = queue_ports[q].size();
      for (int i = 0; i < queue_ports[q].size(); i++)
      if (class_count_of(p) < class_count_of(queue_ports[q][i])) begin
        at = i;
        break;
      end
      queue_ports[q].insert(at, p);
    end
  endfunction

  function int queue_of_port(int p);
    if (!has(LIMIT_PAIR_QUEUES)) return p;
    if (p <= 1) return QUEUE_IA;
    if (p <= 3) return QUEUE_IB;
    if (p <= 5) return QUEUE_LD;
    if (p == PORT_S0) return QUEUE_ST;
    return QUEUE_FP;
  endfunction

  function int class_count_of(int p);
    int classes;
    classes = 0;
    for (int c = 0; c < 16; c++) if (capable(p, uclass_e'(c))) classes++;
    return classes;
  endfunction

  // Take one micro-op of the stream, in program order
  function void add(dec_uop_t u, int lat);
    longint r;
    int slot;
    bit ckpt;

    slot = int'(count % HIST);

    // Close the region on a checkpoint-taking micro-op, or when it reaches its length limit.
    // The close before a UC_SYS micro-op and the close that retire requests are not
    // modelled. The first needs a UC_SYS micro-op (counted and printed), and the second
    // fires only when rename runs dry, which the ideal machine's rename never does.
    ckpt = u.uclass inside {UC_BRANCH, UC_JALR, UC_SYS} || region_length + 1 >= region_max;
    if (ckpt && !(u.uclass inside {UC_BRANCH, UC_JALR, UC_SYS})) forced_ckpts++;
    if (u.uclass == UC_SYS) sys_count++;

    // Rename in order, six a cycle, behind the retire of the entry it reuses
    r = 0;
    if (count > 0) r = rename_at[(count-1)%HIST];
    if (count >= WIDTH) r = max2(r, rename_at[(count-WIDTH)%HIST] + 1);
    if (count >= ROB_ENTRIES) r = max2(r, retire_of(count - ROB_ENTRIES) + WINDOW_REUSE);
    if (rate_cap > 0.0) r = max2(r, longint'($floor(real'(count) / rate_cap)));

    // Bind a branch that finds no slot or a full group, and rename it in the same cycle
    if (u.uclass inside {UC_BRANCH, UC_JALR}) branches++;
    if (ckpt && has(LIMIT_BIND) && u.uclass inside {UC_BRANCH, UC_JALR} &&
        region_length + 1 < region_max) begin
      bit full_group;
      bit no_slot;
      full_group = group_ckpts > 0 && ckpt_count >= group_ckpts &&
          ckpt_rename[(ckpt_count-group_ckpts)%CKPT_RING] >= r;
      no_slot = has(LIMIT_SLOTS) && ckpt_count >= CKPT_SLOTS - 1 &&
          slot_retire(ckpt_count - (CKPT_SLOTS - 1)) + WINDOW_REUSE > r;
      if (full_group || no_slot) begin
        ckpt = 0;
        bound_branches++;
        if (full_group) bound_in_group++;
      end
    end

    // Move a checkpoint past the group limit to the next group
    if (ckpt && group_ckpts > 0 && ckpt_count >= group_ckpts)
      r = max2(r, ckpt_rename[(ckpt_count-group_ckpts)%CKPT_RING] + 1);

    // Wait for a free checkpoint slot, which checkpoint j finds once checkpoint j-32 has
    // retired and become the committed one. Take the freed slot to be free for rename as soon
    // as a freed ROB entry is, the earliest that the rename cycle allows.
    if (ckpt && has(LIMIT_SLOTS) && ckpt_count >= CKPT_SLOTS - 1)
      r = max2(r, slot_retire(ckpt_count - (CKPT_SLOTS - 1)) + WINDOW_REUSE);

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

  // Retire cycle of checkpoint j, which must be settled by the time a later one needs its slot
  function longint slot_retire(longint j);
    if (ckpt_retired <= j)
      $fatal(
          1,
          "ideal machine (%s): checkpoint %0d is needed retired at micro-op %0d",
          limit_label(),
          j,
          count
      );
    return ckpt_retire[j%CKPT_RING];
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
    if (!has_queues()) begin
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
    int taken[PORTS];
    longint d;
    int written;

    for (longint n = group_first; n < group_first + group_size; n++) waiting.push_back(n);
    group_ds = ds;
    settle_waits(ds + 1);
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
          if (taken[target[k]] >= free_slots[target[k]]) begin
            queue_waits[target[k]]++;
            break;
          end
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
    count_entries(d);
    if (has(LIMIT_PAIR_QUEUES)) steer_pairs(waiting);
    else steer_ports(waiting);
  endfunction

  // Count entries that are still in each queue, and those that the old ranks still see
  function void count_entries(longint d);
    for (int q = 0; q < queue_count; q++) begin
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
      if (live[q] > queue_peak[q]) queue_peak[q] = live[q];
      free_slots[q] = live[q] >= queue_entries[q] ? 0 : (queue_entries[q] - live[q] >=
          queue_writes[q] ? queue_writes[q] : queue_entries[q] - live[q]);
    end
  endfunction

  // Send ALU micro-ops to IA or IB by their entries at the start of the cycle, IA on a tie,
  // alternating within the group, and every other class to its own queue
  function void steer_pairs(ref longint waiting[$]);
    int alu_first;
    int alu_seen;
    alu_first = live[QUEUE_IA] <= live[QUEUE_IB] ? QUEUE_IA : QUEUE_IB;
    alu_seen  = 0;
    target.delete();
    foreach (waiting[k]) begin
      uclass_e uc;
      uc = uop_at[waiting[k]%HIST].uclass;
      target.push_back(-1);
      if (class_no_exec(uc) || uop_at[waiting[k]%HIST].exc_valid) continue;
      case (uc)
        UC_ALU: begin
          target[k] = alu_seen % 2 == 0 ? alu_first : QUEUE_IA + QUEUE_IB - alu_first;
          alu_seen++;
        end
        UC_BRANCH, UC_JAL, UC_JALR, UC_SYS: target[k] = QUEUE_IA;
        UC_MUL, UC_DIV, UC_F2I: target[k] = QUEUE_IB;
        UC_LOAD: target[k] = QUEUE_LD;
        UC_STORE: target[k] = QUEUE_ST;
        UC_FPU, UC_FDIV: target[k] = QUEUE_FP;
        default: $fatal(1, "ideal machine (%s): no queue for class %s", limit_label(), uc.name());
      endcase
    end
  endfunction

  // Steer by the old rule of one queue a port
  function void steer_ports(ref longint waiting[$]);
    int seen[16];
    int offered[$];
    int alone[$];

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
    for (int q = 0; q < queue_count; q++) begin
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
    full_a = live[a] >= queue_entries[a];
    full_b = live[b] >= queue_entries[b];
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

  // Select the micro-op written in cycle d in the first cycle, once its sources allow, in
  // which a port of its queue that can take it is free
  function void issue(longint n, int q, longint d);
    uclass_e uc;
    longint s;
    int port;
    longint ready;
    uc = uop_at[n%HIST].uclass;
    ready = operands_ready(n);
    s  = max2(d + 1 + (has(LIMIT_SLOW_SELECT) ? 1 : 0), ready - SELECT_TO_EXECUTE);
    if (!queue_takes(q, uc))
      $fatal(1, "ideal machine (%s): queue %0d has no port for %s", limit_label(), q, uc.name());
    for (port = free_port(q, uc, s); port < 0; port = free_port(q, uc, s)) s++;
    if (s - d >= PORT_SPAN) $fatal(1, "ideal machine: select %0d cycles after dispatch", s - d);
    port_busy[port][s%PORT_SPAN] = s;
    if (delay_split && n >= longint'(warmup)) split_delay(n, port, d, ready, s);
    resident[q].push_back(s);
    finish(n, s + SELECT_TO_EXECUTE);
  endfunction

  function bit queue_takes(int q, uclass_e uc);
    foreach (queue_ports[q][i]) if (capable(queue_ports[q][i], uc)) return 1;
    return 0;
  endfunction

  // First port of queue q in its list that can take class uc and is free in cycle s
  function int free_port(int q, uclass_e uc, longint s);
    foreach (queue_ports[q][i]) begin
      int p;
      p = queue_ports[q][i];
      if (capable(p, uc) && port_busy[p][s%PORT_SPAN] != s) return p;
    end
    return -1;
  endfunction

  // Charge every select cycle between the earliest that the pipeline depth and the producers
  // allow and the one taken. A cycle behind a taken port waits until it is settled.
  function void split_delay(longint n, int port, longint d, longint ready, longint s);
    uclass_e uc;
    longint earliest;
    uc = uop_at[n%HIST].uclass;
    earliest = max2(rename_at[n%HIST] + RENAME_TO_EXECUTE, ready);
    delay_count[uc]++;
    delay_total += s + SELECT_TO_EXECUTE - earliest;
    for (longint x = earliest - SELECT_TO_EXECUTE; x < s; x++) begin
      if (x < group_ds) delay_sum[uc][DELAY_HELD_AR]++;
      else if (x <= d) delay_sum[uc][DELAY_HELD_DS]++;
      else if (port_busy[port][x%PORT_SPAN] != x) delay_sum[uc][DELAY_REST]++;
      else begin
        wait_class.push_back(int'(uc));
        wait_port.push_back(port);
        wait_cycle.push_back(x);
      end
    end
  endfunction

  // Charge the waits of cycles before upto, which no younger micro-op can select in: to
  // steering when a port of another queue that executes the class was idle, and to older
  // micro-ops otherwise
  function void settle_waits(longint upto);
    for (int i = wait_cycle.size() - 1; i >= 0; i--) begin
      bit idle;
      longint x;
      if (wait_cycle[i] >= upto) continue;
      x = wait_cycle[i];
      idle = 0;
      for (int p = 0; p < PORTS; p++)
      if (p != wait_port[i] && capable(p, uclass_e'(wait_class[i])) &&
          port_busy[p][x%PORT_SPAN] != x)
        idle = 1;
      delay_sum[wait_class[i]][idle ? DELAY_STEER : DELAY_OLDER]++;
      wait_class.delete(i);
      wait_port.delete(i);
      wait_cycle.delete(i);
    end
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
      if (executes(slot)) begin
        timed++;
        stay_issue += e - r;
        stay_execute += c - e;
        if (least_issue < 0 || e - r < least_issue) least_issue = e - r;
      end
    end

    if (!has(LIMIT_REGION)) begin
      retire(n, c + longint'(retire_delay));
      return;
    end

    // Retire a region once its last micro-op has completed. The younger micro-op wins a tie
    // for the last completion.
    if (c >= region_done) region_kind = done_kind(u.uclass, !executes(slot));
    region_done = max2(region_done, c);
    if (!ckpt_at[slot]) return;
    for (longint m = region_first; m <= n; m++) retire(m, region_done + longint'(retire_delay));
    frontier = max2(frontier, region_done);
    if (region_first >= longint'(warmup)) begin
      int bin;
      regions++;
      region_uops += n + 1 - region_first;
      region_wait += retire_at[slot] - region_done;
      frontier_wait += retire_at[slot] - frontier;
      bin = length_bin(n + 1 - region_first);
      split_regions[bin][region_kind]++;
      split_region_wait[bin][region_kind] += retire_at[slot] - region_done;
      split_frontier_wait[bin][region_kind] += retire_at[slot] - frontier;
      if (retire_at[slot] - frontier <= longint'(EXECUTE_TO_RETIRE))
        split_prompt[bin][region_kind]++;
    end
    region_first = n + 1;
    region_done  = -100;
  endfunction

  // Kind of a completion: a result bus, a store report, or done at DS without execution
  static function int done_kind(uclass_e uc, bit at_dispatch);
    if (at_dispatch) return DONE_DS;
    return uc == UC_STORE ? DONE_STORE : DONE_BUS;
  endfunction

  static function int length_bin(longint length);
    if (length < 1) return 0;
    if (length > longint'(LENGTH_BINS * LENGTH_BIN_SIZE)) return LENGTH_BINS - 1;
    return int'((length - 1) / LENGTH_BIN_SIZE);
  endfunction

  function bit executes(int slot);
    return !class_no_exec(uop_at[slot].uclass) && !uop_at[slot].exc_valid;
  endfunction

  // Retire in order, six or eight a cycle, and with region retire two or three region ends a
  // cycle
  function void retire(longint n, longint t);
    int slot;
    slot = int'(n % HIST);
    if (n > 0) t = max2(t, retire_at[(n-1)%HIST]);
    if (n >= retire_width) t = max2(t, retire_at[(n-retire_width)%HIST] + 1);
    if (has(LIMIT_REGION) && ckpt_at[slot]) begin
      t = max2(t, end_retire[region_ends%retire_ends] + 1);
      end_retire[region_ends%retire_ends] = t;
      region_ends++;
    end
    if (ckpt_at[slot]) begin
      ckpt_retire[ckpt_retired%CKPT_RING] = t;
      ckpt_retired++;
    end
    retire_at[slot] = t;
    if (n >= longint'(warmup)) class_done_retire[uop_at[slot].uclass] += t - complete_at[slot];
    if (n >= longint'(warmup) && executes(slot)) begin
      timed_retired++;
      stay_retire += t - complete_at[slot];
      if (least_retire < 0 || t - complete_at[slot] < least_retire)
        least_retire = t - complete_at[slot];
    end
    if (n == longint'(warmup)) first_retire = t;
    if (n >= longint'(warmup)) begin
      if (t != retire_run_cycle) begin
        if (retire_run > 0) retire_width_hist[retire_run]++;
        retire_run_cycle = t;
        retire_run = 0;
      end
      retire_run++;
    end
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
      LIMIT_GROUP_TWO: return "two checkpoints a group";
      LIMIT_GROUP_THREE: return "three checkpoints a group";
      LIMIT_REGION: return "region retire";
      LIMIT_PORT_QUEUES: return "one queue a port";
      LIMIT_PAIR_QUEUES: return "paired queues";
      LIMIT_BEFORE: return "all, old rules";
      LIMIT_AFTER: return "all, new rules";
      LIMIT_AFTER | LIMIT_STORE_24: return "new rules, ST of 24";
      LIMIT_AFTER | LIMIT_THREE_ENDS: return "new rules, three ends";
      LIMIT_AFTER | LIMIT_STORE_24 | LIMIT_THREE_ENDS: return "new rules, both";
      LIMIT_SLOTS | LIMIT_BIND: return "33 slots, branches bind";
      LIMIT_GROUP_THREE | LIMIT_BIND: return "three a group, branches bind";
      LIMIT_AFTER | LIMIT_BIND: return "all, new rules, branches bind";
      LIMIT_AFTER | LIMIT_BIND | LIMIT_EARLY_RETIRE: return "bind, retire a cycle sooner";
      LIMIT_AFTER | LIMIT_BIND | LIMIT_THREE_ENDS: return "bind, three ends";
      LIMIT_AFTER | LIMIT_BIND | LIMIT_WIDE_RETIRE: return "bind, retire eight";
      LIMIT_AFTER | LIMIT_BIND | LIMIT_SHORT_REGION: return "bind, regions of 16";
      LIMIT_AFTER | LIMIT_BIND | LIMIT_STORE_FOUR: return "bind, ST four writes";
      LIMIT_AFTER | LIMIT_BIND | LIMIT_WIDE_QUEUES: return "bind, queues of 48";
      LIMIT_AFTER | LIMIT_BIND | LIMIT_SLOW_SELECT: return "bind, select a cycle later";
      (LIMIT_AFTER | LIMIT_BIND) & ~LIMIT_REGION: return "bind, no region retire";
      (LIMIT_AFTER | LIMIT_BIND) & ~LIMIT_PAIR_QUEUES: return "bind, no issue queues";
      default: return $sformatf("set %0d", limits);
    endcase
  endfunction

  // Average cycles a micro-op that executes stays in each stage
  function real stay(longint cycles, longint micro_ops);
    return micro_ops > 0 ? real'(cycles) / real'(micro_ops) : 0.0;
  endfunction

  function void print_queues();
    string by_queue;
    by_queue = "";
    for (int q = 0; q < queue_count; q++)
    by_queue = {
      by_queue, $sformatf(" %s %0d (peak %0d)", queue_label(q), queue_waits[q], queue_peak[q])
    };
    $display("RESULT   %s DS waits by queue%s", limit_label(), by_queue);
  endfunction

  function string queue_label(int q);
    port_e port;
    if (has(LIMIT_PAIR_QUEUES))
      case (q)
        QUEUE_IA: return "IA";
        QUEUE_IB: return "IB";
        QUEUE_LD: return "LD";
        QUEUE_ST: return "ST";
        default:  return "FP";
      endcase
    port = port_e'(q);
    return port.name();
  endfunction

  // Print the issue delay split in the columns of the block's
  function void print_delay_split();
    longint count;
    longint sum[DELAY_KINDS];
    settle_waits(last_rename + PORT_SPAN);
    count = 0;
    foreach (sum[k]) sum[k] = 0;
    for (int c = 0; c < 16; c++) begin
      count += delay_count[c];
      for (int k = 0; k < DELAY_KINDS; k++) sum[k] += delay_sum[c][k];
    end
    if (count == 0) return;
    $display("RESULT ideal machine issue delay split, %s, cycles a micro-op (%0d micro-ops)",
             limit_label(), count);
    $display("RESULT   %-9s %7s %7s %7s %7s %7s %7s %7s %7s", "class", "RN2-RR", "DS", "steer",
             "room", "older", "divider", "rest", "total");
    for (int c = -1; c < 16; c++) begin
      longint n;
      longint row[DELAY_KINDS];
      longint total;
      if (c >= 0 && delay_count[c] == 0) continue;
      n = c < 0 ? count : delay_count[c];
      total = 0;
      for (int k = 0; k < DELAY_KINDS; k++) begin
        row[k] = c < 0 ? sum[k] : delay_sum[c][k];
        total += row[k];
      end
      $display("RESULT   %-9s %7.3f %7.3f %7.3f %7.3f %7.3f %7.3f %7.3f %7.3f",
               c < 0 ? "all" : class_label(c), real'(row[DELAY_HELD_AR]) / real'(n),
               real'(row[DELAY_HELD_DS]) / real'(n), real'(row[DELAY_STEER]) / real'(n),
               real'(row[DELAY_ROOM]) / real'(n), real'(row[DELAY_OLDER]) / real'(n),
               real'(row[DELAY_DIVIDER]) / real'(n), real'(row[DELAY_REST]) / real'(n),
               real'(total) / real'(n));
    end
    $display("RESULT ideal machine issue delay beyond dataflow  %0.2f cycles on average, %s",
             real'(delay_total) / real'(count), limit_label());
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
