// Rename slot and latency account of rand_stream

typedef enum int {
  LOSS_ROB,
  LOSS_CKPT,
  LOSS_FREE_REG,
  LOSS_DQ_EMPTY,
  LOSS_BANK,
  LOSS_DISPATCH,
  LOSS_LSQ,
  LOSS_OTHER,
  LOSS_KINDS
} loss_e;

class spk_tb_rate;
  virtual spk_tb_if vif;
  spk_tb_model model;

  longint cycles;
  longint taken;
  longint lost[LOSS_KINDS];

  // Stage times of retired micro-ops that executed
  longint timed;
  longint rename_issue;
  longint issue_done;
  longint done_retire;
  longint min_rename_issue;
  longint min_done_retire;
  int retired_before;

  // Regions retired in the window, their micro-ops, and the cycles to the retire of each end
  // from the region's own last result and from the last result of it and every older region
  longint region_last_result;
  longint last_result;
  longint region_size;
  longint regions;
  longint region_uops;
  longint region_wait;
  longint frontier_wait;

  // The same by region length and by the kind of completion that came last
  longint split_regions[spk_tb_ideal::LENGTH_BINS][spk_tb_ideal::DONE_KINDS];
  longint split_region_wait[spk_tb_ideal::LENGTH_BINS][spk_tb_ideal::DONE_KINDS];
  longint split_frontier_wait[spk_tb_ideal::LENGTH_BINS][spk_tb_ideal::DONE_KINDS];
  longint split_prompt[spk_tb_ideal::LENGTH_BINS][spk_tb_ideal::DONE_KINDS];
  int region_kind;

  // Issue delay beyond the pipeline depth and the producers' stated latencies, by the class
  // of the producer that set the earliest issue cycle (NUM_CLASSES for none)
  localparam int NUM_CLASSES = 16;
  longint late_count[NUM_CLASSES+1];
  longint late_sum[NUM_CLASSES+1];
  longint late_total;

  // Stage times by micro-op class, printed with +RATE_DETAIL
  longint class_count[16];
  longint class_rename_issue[16];
  longint class_issue_done[16];
  longint class_done_retire[16];

  function new(virtual spk_tb_if vif_h, spk_tb_model model_h);
    vif   = vif_h;
    model = model_h;
    foreach (lost[i]) lost[i] = 0;
    min_rename_issue = -1;
    min_done_retire  = -1;
    region_last_result = -1;
    last_result = -1;
    region_size = 0;
  endfunction

  // Charge the slots that RN1 did not take this cycle to the first reason
  function void sample (longint cycle);
    int take;
    int slot;
    int ckpts;
    int retiring;
    int loads;
    int stores;
    loss_e why;

    sample_room();
    note_retire_width();
    take = int'(vif.probe_take_rn1);
    cycles++;
    taken += take;
    if (take == DEC_WIDTH) begin
      slot_sample(cycle, LOSS_KINDS, 0);
      return;
    end

    why = LOSS_OTHER;
    if (!vif.probe_open_rn1) begin
      if (vif.probe_stall_rn2) why = vif.probe_conflict_ar ? LOSS_BANK : LOSS_DISPATCH;
    end else begin
      slot   = take;
      retiring = 0;
      for (int k = 0; k < RET_WIDTH; k++) retiring += int'(vif.probe_retire_rt[k].valid);
      ckpts  = 0;
      loads  = 0;
      stores = 0;
      for (int s = 0; s < slot; s++) ckpts += int'(vif.probe_ckpt_need_rn1[s]);
      for (int s = 0; s <= slot; s++) begin
        loads += int'(vif.probe_load_rn1[s]);
        stores += int'(vif.probe_store_rn1[s]);
      end
      ckpts += int'(vif.probe_close_req_rt || vif.probe_ckpt_need_rn1[slot]);
      if (!vif.probe_head_valid_rn1[slot]) why = LOSS_DQ_EMPTY;
      else if (int'(vif.probe_rob_free_rn1) + retiring < slot + 1) why = LOSS_ROB;
      else if (ckpts > int'(vif.probe_ckpt_limit_rn1)) why = LOSS_CKPT;
      else if (!vif.probe_fl_avail_rn1[slot]) why = LOSS_FREE_REG;
      else if (loads > int'(vif.probe_lq_free_rn1) || stores > int'(vif.probe_sq_free_rn1))
        why = LOSS_LSQ;
    end
    lost[why] += longint'(DEC_WIDTH - take);
    if (why == LOSS_ROB) note_rob_head(DEC_WIDTH - take);
    slot_sample(cycle, why, why == LOSS_CKPT && vif.probe_close_req_rt &&
                !vif.probe_ckpt_need_rn1[slot] && ckpts == int'(vif.probe_ckpt_limit_rn1) + 1);
  endfunction

  // ROB-full slots by the class and state of the micro-op at the ROB head, printed with
  // +RATE_DETAIL (state 0 waiting to issue, 1 issued without a result, 2 completed)
  longint head_slots[NUM_CLASSES][3];
  longint head_behind_divide;

  function void note_rob_head(int slots);
    spk_tb_uop head;
    int state;
    if (model.rtl_retired >= model.kept.size()) return;
    head = model.kept[model.rtl_retired];
    state = !head.issued ? 0 : !head.has_result ? 1 : 2;
    head_slots[head.dec.uclass][state] += longint'(slots);
    if (state == 0)
      for (int i = 0; i < NUM_SRC; i++)
      if (head.prod[i] != null && head.prod[i].dec.uclass inside {UC_DIV, UC_FDIV} &&
          !head.prod[i].has_result) begin
        head_behind_divide += longint'(slots);
        break;
      end
  endfunction

  function void print_rob_head();
    longint total;
    total = 0;
    foreach (head_slots[c, k]) total += head_slots[c][k];
    if (total == 0) return;
    $display("RESULT   ROB-full slots by the ROB head (%0d slots; waiting to issue, issued, completed), %0d behind an unfinished divide",
             total, head_behind_divide);
    for (int c = 0; c < NUM_CLASSES; c++)
    if (head_slots[c][0] + head_slots[c][1] + head_slots[c][2] > 0)
      $display("RESULT     %-9s %6.2f%% %6.2f%% %6.2f%%", class_label(c),
               100.0 * real'(head_slots[c][0]) / real'(total),
               100.0 * real'(head_slots[c][1]) / real'(total),
               100.0 * real'(head_slots[c][2]) / real'(total));
  endfunction

  // Measured cycles by the micro-ops that the retire slots take
  longint retire_width_hist[RET_WIDTH+1];

  function void note_retire_width();
    int count;
    count = 0;
    for (int k = 0; k < RET_WIDTH; k++) count += int'(vif.probe_retire_rt[k].valid);
    retire_width_hist[count]++;
  endfunction

  function void before_retire();
    retired_before = model.rtl_retired;
  endfunction

  // Time the micro-ops that the retire slots named this cycle
  function void after_retire(longint cycle, bit counted);
    for (int i = retired_before; i < model.rtl_retired && i < model.kept.size(); i++)
      note_region(model.kept[i], cycle, counted);
    if (!counted) return;
    for (int i = retired_before; i < model.rtl_retired && i < model.kept.size(); i++) begin
      spk_tb_uop u;
      u = model.kept[i];
      if (u.rn2_cycle < 0 || u.issue_cycle < 0 || u.result_cycle < 0) continue;
      timed++;
      note_late(u);
      split_issue(u);
      class_count[u.dec.uclass]++;
      class_rename_issue[u.dec.uclass] += u.issue_cycle - u.rn2_cycle;
      class_issue_done[u.dec.uclass] += u.result_cycle - u.issue_cycle;
      class_done_retire[u.dec.uclass] += cycle - u.result_cycle;
      rename_issue += u.issue_cycle - u.rn2_cycle;
      issue_done += u.result_cycle - u.issue_cycle;
      done_retire += cycle - u.result_cycle;
      if (min_rename_issue < 0 || u.issue_cycle - u.rn2_cycle < min_rename_issue)
        min_rename_issue = u.issue_cycle - u.rn2_cycle;
      if (min_done_retire < 0 || cycle - u.result_cycle < min_done_retire)
        min_done_retire = cycle - u.result_cycle;
    end
  endfunction

  // Follow the region of each retired micro-op. A micro-op without a result counts from its
  // RN2 cycle, as the ideal machine counts it.
  function void note_region(spk_tb_uop u, longint cycle, bit counted);
    longint done;
    done = u.result_cycle >= 0 ? u.result_cycle : u.rn2_cycle - 1;
    if (done >= region_last_result)
      region_kind = spk_tb_ideal::done_kind(u.dec.uclass, u.result_cycle < 0);
    if (done > region_last_result) region_last_result = done;
    if (done > last_result) last_result = done;
    region_size++;
    if (!u.region_end) return;
    if (counted) begin
      int bin;
      regions++;
      region_uops += region_size;
      region_wait += cycle - region_last_result;
      frontier_wait += cycle - last_result;
      bin = spk_tb_ideal::length_bin(region_size);
      split_regions[bin][region_kind]++;
      split_region_wait[bin][region_kind] += cycle - region_last_result;
      split_frontier_wait[bin][region_kind] += cycle - last_result;
      if (cycle - last_result <= longint'(spk_tb_ideal::EXECUTE_TO_RETIRE))
        split_prompt[bin][region_kind]++;
    end
    region_last_result = -1;
    region_size = 0;
  endfunction

  // Find the earliest issue cycle that the pipeline and the producers allow
  function void note_late(spk_tb_uop u);
    longint earliest;
    int binding;
    earliest = u.rn2_cycle + longint'(spk_tb_ideal::RENAME_TO_EXECUTE);
    binding  = NUM_CLASSES;
    for (int i = 0; i < NUM_SRC; i++) begin
      spk_tb_uop p;
      longint ready_at;
      p = u.prod[i];
      if (p == null || p.reset_state || p.issue_cycle < 0) continue;
      ready_at = p.issue_cycle + longint'(stated_latency(p.dec.uclass));
      if (ready_at > earliest) begin
        earliest = ready_at;
        binding  = int'(p.dec.uclass);
      end
    end
    late_count[binding]++;
    late_sum[binding] += u.issue_cycle - earliest;
    late_total += u.issue_cycle - earliest;
  endfunction

  // Issue delay split
  //
  // Each cycle that a micro-op could have been selected, by the pipeline depth and the stated
  // latencies of its producers, and was not, is charged to one cause. The ports' selects and
  // the bank room counts are kept for the last SPLIT_RING cycles.
  localparam int SPLIT_RING = 4096;
  localparam int SPLIT_HELD_AR = 0;
  localparam int SPLIT_HELD_DS = 1;
  localparam int SPLIT_STEER = 2;
  localparam int SPLIT_ROOM = 3;
  localparam int SPLIT_OLDER = 4;
  localparam int SPLIT_REST = 5;
  localparam int SPLIT_DIVIDER = 6;
  localparam int SPLIT_KINDS = 7;

  logic [NUM_PORTS-1:0] ring_select[SPLIT_RING];
  logic [NUM_BANKS-1:0][ROOM_W-1:0] ring_int_room[SPLIT_RING];
  logic [NUM_BANKS-1:0][ROOM_W-1:0] ring_fp_room[SPLIT_RING];
  longint ring_cycle[SPLIT_RING];

  // Divide-ready of I3 and F1 low for a select cycle
  bit ring_divider_busy[2][SPLIT_RING];
  longint ring_divider_cycle[SPLIT_RING];
  longint split_sum[NUM_CLASSES][SPLIT_KINDS];
  longint split_count[NUM_CLASSES];
  longint split_unmatched;

  // Keep the selects and room counts of this cycle
  function void note_ports(longint cycle);
    int at;
    at = int'(cycle % SPLIT_RING);
    ring_select[at] = vif.probe_select_is;
    ring_int_room[at] = vif.spk_exe_int_room_wb;
    ring_fp_room[at] = vif.spk_exe_fp_room_wb;
    ring_cycle[at] = cycle;
    note_dividers(cycle);
  endfunction

  // Note for this cycle's select whether the divide-ready input of the cycle before withholds
  // divides on I3 and F1
  function void note_dividers(longint cycle);
    int at;
    at = int'(cycle % SPLIT_RING);
    ring_divider_cycle[at] = cycle;
    ring_divider_busy[0][at] = !vif.exe_spk_div_ready_is[PORT_I3];
    ring_divider_busy[1][at] = !vif.exe_spk_div_ready_is[PORT_F1];
  endfunction

  // Writer rank of a port in each file, as the queues compare it with the room count
  function int room_rank(int port, bit fp);
    if (fp) return port == PORT_F0 ? 1 : port == PORT_F1 ? 2 : port == PORT_L0 ? 3 :
                   port == PORT_L1 ? 4 : 0;
    return port <= PORT_I3 ? port + 1 : port == PORT_L0 ? 5 : port == PORT_L1 ? 6 : 0;
  endfunction

  // Charge each lost select cycle of a retired micro-op
  function void split_issue(spk_tb_uop u);
    longint earliest;
    int kind;
    earliest = u.rn2_cycle + longint'(spk_tb_ideal::RENAME_TO_EXECUTE);
    for (int i = 0; i < NUM_SRC; i++) begin
      spk_tb_uop p;
      p = u.prod[i];
      if (p == null || p.reset_state || p.issue_cycle < 0) continue;
      if (p.issue_cycle + longint'(stated_latency(p.dec.uclass)) > earliest)
        earliest = p.issue_cycle + longint'(stated_latency(p.dec.uclass));
    end
    split_count[u.dec.uclass]++;

    // Check that the select probe lines up with the issue
    if (ring_cycle[int'((u.issue_cycle - 2) % SPLIT_RING)] != u.issue_cycle - 2 ||
        !ring_select[int'((u.issue_cycle - 2) % SPLIT_RING)][u.port])
      split_unmatched++;

    for (longint s = earliest - 2; s < u.issue_cycle - 2; s++) begin
      int at;
      logic [NUM_PORTS-1:0] chosen;
      at = int'(s % SPLIT_RING);
      chosen = ring_select[at];
      if (u.iq_cycle < 0 || ring_cycle[at] != s) begin
        kind = SPLIT_REST;
      end else if (s > u.iq_cycle && u.dec.uclass inside {UC_DIV, UC_FDIV} &&
                   ring_divider_cycle[at] == s &&
                   ring_divider_busy[u.dec.uclass == UC_DIV ? 0 : 1][at]) begin
        kind = SPLIT_DIVIDER;
      end else if (s <= u.iq_cycle) begin
        kind = (u.rr_last >= 0 && s > u.rr_last) ? SPLIT_HELD_DS : SPLIT_HELD_AR;
      end else if (chosen[u.port]) begin
        kind = SPLIT_OLDER;
        for (int q = 0; q < NUM_PORTS; q++)
        if (q != u.port && spec_port_accepts(port_e'(q), u.dec.uclass) && !chosen[q])
          kind = SPLIT_STEER;
      end else begin
        bit fp;
        int bank;
        int rank;
        fp = u.ptag.rclass == RC_FP;
        bank = int'(preg_bank(u.ptag.idx));
        rank = room_rank(u.port, fp);
        kind = SPLIT_REST;
        if (u.ptag.rclass inside {RC_INT, RC_FP} && rank > 0 &&
            (class_latency(CFG_SERVER, u.dec.uclass) != 0 || u.dec.uclass == UC_LOAD) &&
            int'(fp ? ring_fp_room[at][bank] : ring_int_room[at][bank]) < rank)
          kind = SPLIT_ROOM;
      end
      split_sum[u.dec.uclass][kind]++;
    end
  endfunction

  function void print_split();
    longint count;
    longint sum[SPLIT_KINDS];
    count = 0;
    foreach (sum[k]) sum[k] = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      count += split_count[c];
      for (int k = 0; k < SPLIT_KINDS; k++) sum[k] += split_sum[c][k];
    end
    if (count == 0) return;
    $display("RESULT issue delay split, cycles a micro-op (%0d micro-ops, %0d selects off the probe)",
             count, split_unmatched);
    $display("RESULT   %-9s %7s %7s %7s %7s %7s %7s %7s %7s", "class", "RN2-RR", "DS", "steer",
             "room", "older", "divider", "rest", "total");
    for (int c = -1; c < NUM_CLASSES; c++) begin
      longint n;
      longint row[SPLIT_KINDS];
      longint total;
      if (c >= 0 && split_count[c] == 0) continue;
      n = c < 0 ? count : split_count[c];
      total = 0;
      for (int k = 0; k < SPLIT_KINDS; k++) begin
        row[k] = c < 0 ? sum[k] : split_sum[c][k];
        total += row[k];
      end
      $display("RESULT   %-9s %7.3f %7.3f %7.3f %7.3f %7.3f %7.3f %7.3f %7.3f",
               c < 0 ? "all" : class_label(c), real'(row[SPLIT_HELD_AR]) / real'(n),
               real'(row[SPLIT_HELD_DS]) / real'(n), real'(row[SPLIT_STEER]) / real'(n),
               real'(row[SPLIT_ROOM]) / real'(n), real'(row[SPLIT_OLDER]) / real'(n),
               real'(row[SPLIT_DIVIDER]) / real'(n), real'(row[SPLIT_REST]) / real'(n),
               real'(total) / real'(n));
    end
  endfunction

  function string loss_name(loss_e why);
    case (why)
      LOSS_ROB: return "ROB full";
      LOSS_CKPT: return "no checkpoint slot";
      LOSS_FREE_REG: return "no free register";
      LOSS_DQ_EMPTY: return "decode queue empty";
      LOSS_BANK: return "bank conflict";
      LOSS_DISPATCH: return "dispatch backpressure";
      LOSS_LSQ: return "no LSQ credit";
      default: return "other";
    endcase
  endfunction

  function void print();
    longint total;
    total = 0;
    foreach (lost[i]) total += lost[i];
    $display("RESULT lost rename slots          %0d of %0d (%0.1f%%)", total, cycles * DEC_WIDTH,
             cycles > 0 ? 100.0 * real'(total) / real'(cycles * DEC_WIDTH) : 0.0);
    for (int i = 0; i < LOSS_KINDS; i++)
    $display(
        "RESULT   %-22s %6.2f%% of lost slots, %0.3f slots a cycle",
        loss_name(
            loss_e'(i)
        ),
        total > 0 ? 100.0 * real'(lost[i]) / real'(total) : 0.0,
        cycles > 0 ? real'(lost[i]) / real'(cycles) : 0.0
    );
    print_reads();
    if (timed == 0) return;
    $display(
        "RESULT cycles rename to issue      %0.2f on average, %0d at least (RN2 entry to the port)",
        real'(rename_issue) / real'(timed), min_rename_issue);
    $display("RESULT cycles issue to completion  %0.2f on average (port to result bus)",
             real'(issue_done) / real'(timed));
    $display(
        "RESULT cycles completion to retire %0.2f on average, %0d at least (result bus to retire slot)",
        real'(done_retire) / real'(timed), min_done_retire);
    print_ideal_stays();
    print_split();
    $display(
        "RESULT issue delay beyond dataflow  %0.2f cycles on average (after the pipeline depth and the producers' latencies)",
        real'(late_total) / real'(timed));
    if (bounds.size() > 0) bound_of(BIND_ALL).print_delay_split();
    if (!$test$plusargs("RATE_DETAIL")) return;
    print_room();
    print_rob_head();
    for (int c = 0; c <= NUM_CLASSES; c++)
    if (late_count[c] > 0)
      $display(
          "RESULT   issue delay %6.2f over %7d micro-ops whose earliest issue is set by %s",
          real'(late_sum[c]) / real'(late_count[c]),
          late_count[c],
          c == NUM_CLASSES ? "the pipeline depth" : class_label(
              c
          )
      );
    for (int c = 0; c < 16; c++)
    if (class_count[c] > 0)
      $display(
          "RESULT   %-9s %7d micro-ops, rename to issue %6.2f, issue to completion %6.2f, completion to retire %6.2f",
          class_label(
              c
          ),
          class_count[c],
          real'(class_rename_issue[c]) / real'(class_count[c]),
          real'(class_issue_done[c]) / real'(class_count[c]),
          real'(class_done_retire[c]) / real'(class_count[c])
      );
    slot_print();
  endfunction

  // Checkpoint slot account, printed with +RATE_DETAIL

  localparam int SLOT_COUNT = int'(CFG_SERVER.ckpt_slots);
  localparam int ROB_SIZE = int'(CFG_SERVER.rob_entries);
  localparam int ROB_BIN = 16;

  typedef enum int {
    TAKE_CLASS,
    TAKE_BEFORE_SYS,
    TAKE_REGION_FULL,
    TAKE_CLOSE_REQ,
    TAKE_IDLE_CLOSE,
    TAKE_KINDS
  } slot_take_e;

  bit slot_known;
  int slot_committed;
  longint slot_alloc[SLOT_COUNT];
  longint slot_first_bound[SLOT_COUNT];
  longint slot_end_retire[SLOT_COUNT];
  slot_take_e slot_kind[SLOT_COUNT];
  int slot_free_prev;
  int slot_change_prev;
  bit slot_prev_valid;

  longint slot_use_hist[SLOT_COUNT];
  longint slot_stall_use_hist[SLOT_COUNT];
  longint slot_stall_rob_hist[ROB_SIZE/ROB_BIN+1];
  longint slot_stall_cycles;
  longint slot_stall_group_limit;
  longint slot_stall_close_req;
  longint slot_full_rob_cycles;
  longint slot_full_rob_sum;
  longint slot_full_rob_square;
  longint slot_full_rob_ckpt_stall;
  longint slot_takes[TAKE_KINDS];
  longint slot_held_kind[TAKE_KINDS];
  longint slot_freed;
  longint slot_life_sum;
  longint slot_region_life_sum;
  longint slot_head_gap_sum;
  longint slot_committed_sum;
  longint slot_return_checked;
  longint slot_return_late;
  longint slot_short_commits;
  longint slot_short_offered;

  // Follow slot allocation, region retire and release once a cycle
  function void slot_sample(longint cycle, loss_e why, bit close_over);
    int free_now;
    int in_use;
    int rob_used;
    int change;
    ren_uop_t group[DEC_WIDTH];
    restore_t restore;

    free_now = int'(vif.probe_slot_free_rn1);
    in_use = SLOT_COUNT - 1 - free_now;
    rob_used = ROB_SIZE - int'(vif.probe_rob_free_rn1);
    restore = vif.probe_restore_rs;
    for (int s = 0; s < DEC_WIDTH; s++) group[s] = vif.probe_group_next_rn1[s];

    // Check that a commit returns its slots to the free count in the next cycle
    if (slot_prev_valid) begin
      slot_return_checked++;
      if (free_now != slot_free_prev + slot_change_prev) slot_return_late++;
    end

    // Check whether RN1 is offered the slots that a commit frees in the same cycle
    if (!restore.valid && free_now < MAX_CKPT_PER_GROUP && vif.probe_commit_rt.valid != '0) begin
      int room;
      room = free_now;
      for (int k = 0; k < MAX_REGION_ENDS; k++) room += int'(vif.probe_commit_rt.valid[k]);
      if (room > MAX_CKPT_PER_GROUP) room = MAX_CKPT_PER_GROUP;
      slot_short_commits++;
      if (int'(vif.probe_ckpt_limit_rn1) == room) slot_short_offered++;
    end

    // Count slots in use, and in cycles stalled for a slot
    slot_use_hist[in_use]++;
    if (rob_used >= ROB_SIZE) begin
      slot_full_rob_cycles++;
      slot_full_rob_sum += in_use;
      slot_full_rob_square += in_use * in_use;
    end
    if (why == LOSS_CKPT) begin
      int room;
      room = free_now;
      for (int k = 0; k < MAX_REGION_ENDS; k++) room += int'(vif.probe_commit_rt.valid[k]);
      slot_stall_cycles++;
      slot_stall_use_hist[in_use]++;
      slot_stall_rob_hist[rob_used/ROB_BIN]++;
      if (room >= MAX_CKPT_PER_GROUP) slot_stall_group_limit++;
      if (close_over) slot_stall_close_req++;
    end
    for (int c = 0; c < SLOT_COUNT; c++)
    if (slot_known && c != slot_committed && slot_alloc[c] >= 0)
      slot_held_kind[slot_kind[c]]++;

    // Forget the slots on a restore
    if (restore.valid) begin
      slot_known = 0;
      slot_prev_valid = 0;
      return;
    end
    if (!slot_known) begin
      slot_known = 1;
      slot_committed = int'(vif.probe_committed_rt);
      foreach (slot_alloc[c]) begin
        slot_alloc[c] = -1;
        slot_first_bound[c] = -1;
        slot_end_retire[c] = -1;
      end
    end

    // Release the committed slot when a younger region end retires
    change = 0;
    for (int k = 0; k < MAX_REGION_ENDS; k++)
    if (vif.probe_commit_rt.valid[k]) begin
      int old;
      int next;
      old = slot_committed;
      next = int'(vif.probe_commit_rt.slot[k]);
      change++;
      slot_end_retire[next] = cycle;
      if (slot_alloc[old] >= 0 && slot_first_bound[old] >= 0 && slot_end_retire[old] >= 0) begin
        slot_freed++;
        slot_life_sum += cycle - slot_alloc[old];
        slot_region_life_sum += cycle - slot_first_bound[old];
        slot_head_gap_sum += slot_first_bound[old] - slot_alloc[old];
        slot_committed_sum += cycle - slot_end_retire[old];
      end
      slot_alloc[old] = -1;
      slot_committed = next;
    end

    // Note slots taken by an idle close and by RN1
    if (vif.probe_close_rn1) begin
      slot_takes[TAKE_IDLE_CLOSE]++;
      change--;
    end
    if (vif.probe_close_rn2.valid) begin
      int c;
      c = int'(vif.probe_close_rn2.slot);
      slot_alloc[c] = cycle - 1;
      slot_first_bound[c] = -1;
      slot_kind[c] = TAKE_IDLE_CLOSE;
    end
    for (int s = 0; s < DEC_WIDTH; s++)
    if (group[s].valid && group[s].ckpt_valid) begin
      int c;
      slot_take_e kind;
      c = int'(group[s].ckpt);
      if (class_takes_ckpt(vif.probe_head_rn1[s].uclass)) kind = TAKE_CLASS;
      else if (vif.probe_ckpt_forced_rn1[s]) kind = TAKE_REGION_FULL;
      else if (s + 1 < DEC_WIDTH && vif.probe_head_rn1[s+1].valid &&
               vif.probe_head_rn1[s+1].uclass == UC_SYS)
        kind = TAKE_BEFORE_SYS;
      else kind = TAKE_CLOSE_REQ;
      slot_takes[kind]++;
      change--;
      slot_alloc[c] = cycle;
      slot_first_bound[c] = -1;
      slot_kind[c] = kind;
    end
    for (int s = 0; s < DEC_WIDTH; s++)
    if (group[s].valid) begin
      int c;
      c = int'(group[s].bound);
      if (slot_alloc[c] >= 0 && slot_first_bound[c] < 0) slot_first_bound[c] = cycle;
    end

    slot_free_prev = free_now;
    slot_change_prev = change;
    slot_prev_valid = 1;
  endfunction

  function void slot_print();
    real mean;
    real deviation;
    longint cumulative;
    string line;

    $display("RESULT slot account: %0d cycles stalled for a checkpoint slot, %0d of them with %0d or more slots free (the limit a group)",
             slot_stall_cycles, slot_stall_group_limit, MAX_CKPT_PER_GROUP);
    $display("RESULT   stalls where the close request adds the checkpoint over the limit %0d",
             slot_stall_close_req);
    if (slot_full_rob_cycles > 0) begin
      mean = real'(slot_full_rob_sum) / real'(slot_full_rob_cycles);
      deviation = $sqrt(real'(slot_full_rob_square) / real'(slot_full_rob_cycles) - mean * mean);
      $display("RESULT   ROB full in %0d cycles: slots in use %0.1f on average, standard deviation %0.1f",
               slot_full_rob_cycles, mean, deviation);
    end

    // Histograms
    line = "";
    for (int u = 0; u < SLOT_COUNT; u++)
    if (slot_stall_use_hist[u] > 0) line = {line, $sformatf(" %0d:%0d", u, slot_stall_use_hist[u])};
    $display("RESULT   slots in use when stalled for a slot (in use:cycles)%s", line);
    line = "";
    for (int b = 0; b <= ROB_SIZE / ROB_BIN; b++)
    if (slot_stall_rob_hist[b] > 0)
      line = {line, $sformatf(" %0d-%0d:%0d", b * ROB_BIN, b * ROB_BIN + ROB_BIN - 1, slot_stall_rob_hist[b])};
    $display("RESULT   ROB occupancy with RN2 when stalled for a slot (entries:cycles)%s", line);
    line = "";
    mean = 0.0;
    cumulative = 0;
    for (int u = 0; u < SLOT_COUNT; u++) begin
      mean += real'(u) * real'(slot_use_hist[u]);
      cumulative += slot_use_hist[u];
    end
    for (int u = 0; u < SLOT_COUNT; u += 4) begin
      longint bin;
      bin = 0;
      for (int v = u; v < u + 4 && v < SLOT_COUNT; v++) bin += slot_use_hist[v];
      line = {line, $sformatf(" %0d-%0d:%0d", u, u + 3, bin)};
    end
    $display("RESULT   slots in use in every cycle, %0.1f on average (in use:cycles)%s",
             cumulative > 0 ? mean / real'(cumulative) : 0.0, line);

    // Lifetimes
    if (slot_freed > 0) begin
      $display("RESULT   slot lifetime %0.2f cycles on average, from its take to the commit that frees it",
               real'(slot_life_sum) / real'(slot_freed));
      $display("RESULT   bound region %0.2f cycles, from the take of its first bound micro-op to the retire of its end",
               real'(slot_region_life_sum) / real'(slot_freed));
      $display("RESULT   take to first bound micro-op %0.2f cycles, own region end retired to release %0.2f cycles (as committed slot)",
               real'(slot_head_gap_sum) / real'(slot_freed), real'(slot_committed_sum) / real'(slot_freed));
    end
    $display("RESULT   free count off the commit of the cycle before in %0d of %0d cycles",
             slot_return_late, slot_return_checked);
    $display("RESULT   cycles with under %0d slots free and a commit: %0d, %0d of them offering the freed slots to RN1 at once",
             MAX_CKPT_PER_GROUP, slot_short_commits, slot_short_offered);

    // Takes by reason, and slots each reason holds on average
    for (int k = 0; k < TAKE_KINDS; k++)
    $display("RESULT   slots taken %-34s %7d, %0.2f held on average",
             k == TAKE_CLASS ? "by UC_BRANCH, UC_JALR or UC_SYS" :
             k == TAKE_BEFORE_SYS ? "ahead of a UC_SYS" :
             k == TAKE_REGION_FULL ? "at region length 32" :
             k == TAKE_CLOSE_REQ ? "by a close request on a taken slot" : "by an idle close",
             slot_takes[k], cycles > 0 ? real'(slot_held_kind[k]) / real'(cycles) : 0.0);
  endfunction

  // Ideal machines with the block's limits, each alone and with all of them, under the old
  // rules (one queue a port, two checkpoints a group) and the new ones (paired queues, three
  // checkpoints a group), the candidates added to the new rules, the slot limit with
  // branches that bind instead of waiting, and the retire-loop and queue candidates added to
  // binding
  spk_tb_ideal bounds[$];

  localparam int BIND_ALL = spk_tb_ideal::LIMIT_AFTER | spk_tb_ideal::LIMIT_BIND;

  function void make_bounds(int warmup);
    int limit_sets[23];
    limit_sets = '{
        spk_tb_ideal::LIMIT_SLOTS,
        spk_tb_ideal::LIMIT_GROUP_TWO,
        spk_tb_ideal::LIMIT_GROUP_THREE,
        spk_tb_ideal::LIMIT_REGION,
        spk_tb_ideal::LIMIT_PORT_QUEUES,
        spk_tb_ideal::LIMIT_PAIR_QUEUES,
        spk_tb_ideal::LIMIT_BEFORE,
        spk_tb_ideal::LIMIT_AFTER,
        spk_tb_ideal::LIMIT_AFTER | spk_tb_ideal::LIMIT_STORE_24,
        spk_tb_ideal::LIMIT_AFTER | spk_tb_ideal::LIMIT_THREE_ENDS,
        spk_tb_ideal::LIMIT_AFTER | spk_tb_ideal::LIMIT_STORE_24 | spk_tb_ideal::LIMIT_THREE_ENDS,
        spk_tb_ideal::LIMIT_SLOTS | spk_tb_ideal::LIMIT_BIND,
        spk_tb_ideal::LIMIT_GROUP_THREE | spk_tb_ideal::LIMIT_BIND,
        BIND_ALL,
        BIND_ALL | spk_tb_ideal::LIMIT_EARLY_RETIRE,
        BIND_ALL | spk_tb_ideal::LIMIT_THREE_ENDS,
        BIND_ALL | spk_tb_ideal::LIMIT_WIDE_RETIRE,
        BIND_ALL | spk_tb_ideal::LIMIT_SHORT_REGION,
        BIND_ALL | spk_tb_ideal::LIMIT_STORE_FOUR,
        BIND_ALL | spk_tb_ideal::LIMIT_WIDE_QUEUES,
        BIND_ALL | spk_tb_ideal::LIMIT_SLOW_SELECT,
        BIND_ALL & ~spk_tb_ideal::LIMIT_REGION,
        BIND_ALL & ~spk_tb_ideal::LIMIT_PAIR_QUEUES
    };
    bounds.delete();
    foreach (limit_sets[i]) begin
      spk_tb_ideal machine;
      machine = new(0.0, warmup, limit_sets[i]);
      machine.delay_split = limit_sets[i] == BIND_ALL;
      bounds.push_back(machine);
    end
  endfunction

  function spk_tb_ideal bound_of(int limit_set);
    foreach (bounds[i]) if (bounds[i].limits == limit_set) return bounds[i];
    $fatal(1, "no ideal machine with limit set %0d", limit_set);
    return null;
  endfunction

  // Print the bound of each limit alone and of all four, before and after, then the
  // candidates, and under +RATE_DETAIL every instance with its retire rate and DS waits
  function void print_bounds(spk_tb_ideal unlimited);
    spk_tb_ideal old_all;
    spk_tb_ideal new_all;
    old_all = bound_of(spk_tb_ideal::LIMIT_BEFORE);
    new_all = bound_of(spk_tb_ideal::LIMIT_AFTER);
    print_all("old rules", old_all);
    print_all("new rules", new_all);
    print_all("new rules, branches bind", bound_of(spk_tb_ideal::LIMIT_AFTER | spk_tb_ideal::LIMIT_BIND));
    if (new_all.sys_count > 0)
      $display(
          "RESULT   %0d UC_SYS micro-ops took a checkpoint without the close before them",
          new_all.sys_count
      );

    // Each limit alone and all four, old rules against new
    $display("RESULT   %-27s %6s  %6s", "ideal machine bound", "before", "after");
    print_pair("none", unlimited, unlimited);
    print_pair("33 checkpoint slots", bound_of(spk_tb_ideal::LIMIT_SLOTS),
               bound_of(spk_tb_ideal::LIMIT_SLOTS));
    print_pair("checkpoints a group", bound_of(spk_tb_ideal::LIMIT_GROUP_TWO),
               bound_of(spk_tb_ideal::LIMIT_GROUP_THREE));
    print_pair("region retire", bound_of(spk_tb_ideal::LIMIT_REGION),
               bound_of(spk_tb_ideal::LIMIT_REGION));
    print_pair("issue queues", bound_of(spk_tb_ideal::LIMIT_PORT_QUEUES),
               bound_of(spk_tb_ideal::LIMIT_PAIR_QUEUES));
    print_pair("all four", old_all, new_all);

    // Candidates, each on top of the new rules
    $display(
        "RESULT   new rules with all limits   %0.3f, ST of 24 %0.3f, three region ends %0.3f, both %0.3f",
        new_all.rename_rate(),
        bound_of(spk_tb_ideal::LIMIT_AFTER | spk_tb_ideal::LIMIT_STORE_24).rename_rate(),
        bound_of(spk_tb_ideal::LIMIT_AFTER | spk_tb_ideal::LIMIT_THREE_ENDS).rename_rate(),
        bound_of(
            spk_tb_ideal::LIMIT_AFTER | spk_tb_ideal::LIMIT_STORE_24 | spk_tb_ideal::LIMIT_THREE_ENDS
        ).rename_rate());

    // Slot limit with waiting branches against binding ones
    print_slot_rule();

    // Retire-loop and queue candidates and upper bounds, each on top of binding
    print_retire_loop();

    if (!$test$plusargs("RATE_DETAIL")) return;
    $display("RESULT   ideal machine limits       rename  retire  ready  below none  DS waits");
    $display("RESULT   %-26s %6.3f  %6.3f  %4.1f%%", unlimited.limit_label(),
             unlimited.rename_rate(), unlimited.retire_rate(), unlimited.ready_share());
    foreach (bounds[i])
    $display(
        "RESULT   %-26s %6.3f  %6.3f  %4.1f%%  %10.3f  %0d",
        bounds[i].limit_label(),
        bounds[i].rename_rate(),
        bounds[i].retire_rate(),
        bounds[i].ready_share(),
        unlimited.rename_rate() - bounds[i].rename_rate(),
        bounds[i].dispatch_stalls
    );
    foreach (bounds[i]) if (bounds[i].has_queues()) bounds[i].print_queues();
  endfunction

  function void print_slot_rule();
    spk_tb_ideal wait_all;
    spk_tb_ideal bind_all;
    wait_all = bound_of(spk_tb_ideal::LIMIT_AFTER);
    bind_all = bound_of(spk_tb_ideal::LIMIT_AFTER | spk_tb_ideal::LIMIT_BIND);
    $display("RESULT   %-27s %6s  %6s", "branch without a slot", "waits", "binds");
    print_pair("33 checkpoint slots", bound_of(spk_tb_ideal::LIMIT_SLOTS),
               bound_of(spk_tb_ideal::LIMIT_SLOTS | spk_tb_ideal::LIMIT_BIND));
    print_pair("three checkpoints a group", bound_of(spk_tb_ideal::LIMIT_GROUP_THREE),
               bound_of(spk_tb_ideal::LIMIT_GROUP_THREE | spk_tb_ideal::LIMIT_BIND));
    print_pair("all four, new rules", wait_all, bind_all);
    $display(
        "RESULT   with all four and binding, %0d of %0d branches bound (%0.2f%%), %0d of them by the group limit",
        bind_all.bound_branches, bind_all.branches,
        bind_all.branches > 0 ? 100.0 * real'(bind_all.bound_branches) / real'(bind_all.branches) : 0.0,
        bind_all.bound_in_group);
  endfunction

  function void print_retire_loop();
    real base;
    base = bound_of(BIND_ALL).rename_rate();
    $display("RESULT   all four with binding %0.3f, %s, %s, %s, %s (for information)", base,
             candidate($sformatf("result bus to retire in %0d cycles",
                                 spk_tb_ideal::EXECUTE_TO_RETIRE - 1),
                       BIND_ALL | spk_tb_ideal::LIMIT_EARLY_RETIRE, base),
             candidate("three region ends", BIND_ALL | spk_tb_ideal::LIMIT_THREE_ENDS, base),
             candidate("retire eight a cycle", BIND_ALL | spk_tb_ideal::LIMIT_WIDE_RETIRE, base),
             candidate("regions of 16", BIND_ALL | spk_tb_ideal::LIMIT_SHORT_REGION, base));
    $display("RESULT   all four with binding, %s, %s (for information)",
             candidate("ST written four a cycle", BIND_ALL | spk_tb_ideal::LIMIT_STORE_FOUR, base),
             candidate("IA, IB, LD and FP of 48", BIND_ALL | spk_tb_ideal::LIMIT_WIDE_QUEUES, base));
    $display("RESULT   all four with binding, %s (the cost of a cycle from RN2 to the port, for information)",
             candidate("first select a cycle later", BIND_ALL | spk_tb_ideal::LIMIT_SLOW_SELECT, base));
    $display("RESULT   all four with binding, %s, %s (for information)",
             candidate("without region retire", BIND_ALL & ~spk_tb_ideal::LIMIT_REGION, base),
             candidate("without issue queues", BIND_ALL & ~spk_tb_ideal::LIMIT_PAIR_QUEUES, base));
  endfunction

  // Name, bound and gain over base of one limit set
  function string candidate(string name, int limit_set, real base);
    real rate;
    rate = bound_of(limit_set).rename_rate();
    return $sformatf("%s %0.3f (%s)", name, rate, signed_text(rate - base));
  endfunction

  // Print a change that rounds to zero as +0.000
  function string signed_text(real value);
    if (value <= -0.0005) return $sformatf("-%0.3f", -value);
    return $sformatf("+%0.3f", value < 0.0 ? -value : value);
  endfunction

  function void print_all(string rules, spk_tb_ideal all);
    string against_target;
    against_target = "(below 5.4: these limits alone cap the rate)";
    if (all.rename_rate() >= 5.4) against_target = "(above 5.4)";
    $display(
        "RESULT bound with the block's limits %0.3f a cycle through rename, %0.3f through retire, %s %s",
        all.rename_rate(), all.retire_rate(), rules, against_target);
  endfunction

  function void print_pair(string name, spk_tb_ideal old_rules, spk_tb_ideal new_rules);
    $display("RESULT   %-27s %6.3f  %6.3f", name, old_rules.rename_rate(), new_rules.rename_rate());
  endfunction

  // Selects withheld for bank room, by port: port cycles with a candidate
  // whose every candidate waits on the room of its bank
  longint room_wanted[NUM_PORTS];
  longint room_withheld[NUM_PORTS];

  function void sample_room();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (vif.probe_iq_candidate_is[p] == '0) continue;
      room_wanted[p]++;
      if (vif.probe_iq_request_is[p] == '0) room_withheld[p]++;
    end
  endfunction

  // Stage times of the ideal machine with all four limits and binding, against the block's
  function void print_ideal_stays();
    spk_tb_ideal all;
    if (bounds.size() == 0) return;
    all = bound_of(BIND_ALL);
    $display(
        "RESULT   ideal machine, all four with binding: rename to issue %0.2f (%0d at least), issue to completion %0.2f, completion to retire %0.2f (%0d at least)",
        all.stay(all.stay_issue, all.timed), all.least_issue,
        all.stay(all.stay_execute, all.timed), all.stay(all.stay_retire, all.timed_retired),
        all.least_retire);
    $display(
        "RESULT   block over the ideal machine: rename to issue %0.2f, issue to completion %0.2f, completion to retire %0.2f cycles",
        real'(rename_issue) / real'(timed) - all.stay(all.stay_issue, all.timed),
        real'(issue_done) / real'(timed) - all.stay(all.stay_execute, all.timed),
        real'(done_retire) / real'(timed) - all.stay(all.stay_retire, all.timed_retired));
    if (regions == 0 || all.regions == 0) return;
    $display(
        "RESULT   regions: block %0.2f micro-ops, ideal machine %0.2f; cycles to the retire of the end from the region's last result %0.2f and %0.2f, from the last result of it and all older regions %0.2f and %0.2f",
        real'(region_uops) / real'(regions), real'(all.region_uops) / real'(all.regions),
        real'(region_wait) / real'(regions), real'(all.region_wait) / real'(all.regions),
        real'(frontier_wait) / real'(regions), real'(all.frontier_wait) / real'(all.regions));
    if (!$test$plusargs("RATE_DETAIL")) return;
    print_region_split(all);
    print_retire_widths(all);
  endfunction

  // Share of retire cycles by width, over the cycles that retire at least one micro-op
  function void print_retire_widths(spk_tb_ideal all);
    longint block_total;
    longint ideal_total;
    string line;
    block_total = 0;
    ideal_total = 0;
    for (int w = 1; w <= RET_WIDTH; w++) begin
      block_total += retire_width_hist[w];
      ideal_total += all.retire_width_hist[w];
    end
    line = "";
    for (int w = 1; w <= RET_WIDTH; w++)
      line = {line, $sformatf(" %0d: %0.1f%% %0.1f%%", w, share(retire_width_hist[w], block_total),
                              share(all.retire_width_hist[w], ideal_total))};
    $display("RESULT   retire cycles by micro-ops retired, block then ideal machine, %0d cycles without retire in the block:%s",
             retire_width_hist[0], line);
  endfunction

  // Region waits by length and last completion, block against the ideal machine
  function void print_region_split(spk_tb_ideal all);
    $display("RESULT   region end retire by length and last completion, block against ideal machine (all four with binding)");
    $display("RESULT     cycles to the retire of the end from the region's own last result and from the last result of it and every older region; prompt is the share retired %0d cycles after the latter",
             spk_tb_ideal::EXECUTE_TO_RETIRE);
    $display("RESULT     %-6s %-6s %8s %8s %8s %8s %7s %8s %8s %7s %7s %7s", "length", "last",
             "regions", "ideal", "own", "ideal", "extra", "older", "ideal", "extra", "prompt",
             "ideal");
    for (int b = 0; b < spk_tb_ideal::LENGTH_BINS; b++)
    for (int k = -1; k < spk_tb_ideal::DONE_KINDS; k++) begin
      longint count[2];
      longint own[2];
      longint older[2];
      longint prompt[2];
      real own_mean[2];
      real older_mean[2];
      count = '{0, 0};
      own = '{0, 0};
      older = '{0, 0};
      prompt = '{0, 0};
      for (int j = 0; j < spk_tb_ideal::DONE_KINDS; j++)
      if (k < 0 || j == k) begin
        count[0] += split_regions[b][j];
        own[0] += split_region_wait[b][j];
        older[0] += split_frontier_wait[b][j];
        count[1] += all.split_regions[b][j];
        own[1] += all.split_region_wait[b][j];
        older[1] += all.split_frontier_wait[b][j];
        prompt[0] += split_prompt[b][j];
        prompt[1] += all.split_prompt[b][j];
      end
      if (k >= 0 && count[0] + count[1] == 0) continue;
      foreach (count[m]) begin
        own_mean[m] = count[m] > 0 ? real'(own[m]) / real'(count[m]) : 0.0;
        older_mean[m] = count[m] > 0 ? real'(older[m]) / real'(count[m]) : 0.0;
      end
      $display("RESULT     %-6s %-6s %8d %8d %8.2f %8.2f %7.2f %8.2f %8.2f %7.2f %6.1f%% %6.1f%%",
               k < 0 ? $sformatf("%0d-%0d", b * spk_tb_ideal::LENGTH_BIN_SIZE + 1,
                                  (b + 1) * spk_tb_ideal::LENGTH_BIN_SIZE) : "",
               k < 0 ? "all" : done_label(k), count[0], count[1], own_mean[0], own_mean[1],
               own_mean[0] - own_mean[1], older_mean[0], older_mean[1],
               older_mean[0] - older_mean[1], share(prompt[0], count[0]),
               share(prompt[1], count[1]));
    end
  endfunction

  function string done_label(int kind);
    case (kind)
      spk_tb_ideal::DONE_BUS: return "bus";
      spk_tb_ideal::DONE_STORE: return "store";
      default: return "DS";
    endcase
  endfunction

  function void print_room();
    longint wanted;
    longint withheld;
    string by_port;
    port_e port;
    wanted = 0;
    withheld = 0;
    by_port = "";
    for (int p = 0; p < NUM_PORTS; p++) begin
      wanted += room_wanted[p];
      withheld += room_withheld[p];
      port = port_e'(p);
      by_port = {
        by_port,
        $sformatf(
            " %s %0.2f%%",
            port.name(),
            room_wanted[p] > 0 ? 100.0 * real'(room_withheld[p]) / real'(room_wanted[p]) : 0.0
        )
      };
    end
    $display(
        "RESULT   selects withheld for room %0.2f%% of %0d port cycles with a candidate (%0d withheld), by port%s",
        wanted > 0 ? 100.0 * real'(withheld) / real'(wanted) : 0.0, wanted, withheld, by_port);
  endfunction
  // Age of ready reads at AR
  //
  // Age is counted from the cycle a result was on its bus to the first cycle its reader's group
  // is in AR. The AR register is rebuilt from RN2 firing, AR advance and restores, and a group
  // counts as conflicting when a bank conflict holds back one of its slots in any of its cycles.
  localparam int AGE_SPAN = 8;
  localparam int AGE_KINDS = AGE_SPAN + 2;
  localparam int AGE_OLD = AGE_SPAN + 1;
  localparam int HISTORY_MAX = 4;

  longint bus_last[2][1<<PREG_W];
  bit bus_known[2][1<<PREG_W];

  ren_uop_t ar_slot[DEC_WIDTH];
  logic [DEC_WIDTH-1:0] ar_busy;
  ren_uop_t rn2_before[DEC_WIDTH];
  bit fire_before;
  logic [DEC_WIDTH-1:0] adv_before;
  bit restore_before;

  bit group_open;
  bit group_counted;
  bit group_conflict;
  longint group_src[AGE_KINDS];
  longint group_reg[AGE_KINDS];
  bit group_over[HISTORY_MAX+1];

  // Index 0 counts every group, index 1 the groups with a conflict
  longint age_src[2][AGE_KINDS];
  longint age_reg[2][AGE_KINDS];
  longint age_groups[2];
  longint over_groups[2][HISTORY_MAX+1];

  function int age_of(ptag_t tag, longint cycle);
    int file;
    longint age;
    file = tag.rclass == RC_FP ? 1 : 0;
    if (!bus_known[file][tag.idx]) return AGE_OLD;
    age = cycle - bus_last[file][tag.idx];
    if (age < 1) return 0;
    if (age > AGE_SPAN) return AGE_OLD;
    return int'(age);
  endfunction

  // Follow results, the AR register and its conflicts once a cycle
  function void note_reads(longint cycle, bit counted);
    bit any;

    // Note the bus cycle of every result in WB
    for (int b = 0; b < NUM_INT_BUSES + NUM_FP_BUSES; b++) begin
      result_t r;
      r = b < NUM_INT_BUSES ? vif.probe_int_wb[b] : vif.probe_fp_wb[b-NUM_INT_BUSES];
      if (!r.valid || r.dst.rclass == RC_NONE) continue;
      bus_last[r.dst.rclass == RC_FP ? 1 : 0][r.dst.idx] = cycle - 1;
      bus_known[r.dst.rclass == RC_FP ? 1 : 0][r.dst.idx] = 1'b1;
    end

    // Rebuild AR for this cycle
    if (restore_before) begin
      close_group();
      ar_busy = '0;
    end else if (fire_before) begin
      close_group();
      ar_busy = '0;
      for (int s = 0; s < DEC_WIDTH; s++) begin
        ar_slot[s] = rn2_before[s];
        ar_busy[s] = rn2_before[s].valid;
      end
      open_group(cycle, counted);
    end else begin
      ar_busy &= ~adv_before;
      if (ar_busy == '0) close_group();
    end
    if (group_open && vif.probe_conflict_ar) group_conflict = 1'b1;

    // Keep this cycle's probe values for the next
    any = 1'b0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      rn2_before[s] = vif.probe_group_rn2[s];
      any |= vif.probe_group_rn2[s].valid;
    end
    fire_before    = any && !vif.probe_stall_rn2 && !vif.probe_restore_rs.valid;
    adv_before     = vif.probe_adv_ar;
    restore_before = vif.probe_restore_rs.valid;
  endfunction

  // Sort the ready reads of a group entering AR by age
  function void open_group(longint cycle, bit counted);
    ptag_t seen[$];
    int seen_age[$];

    group_open     = 1'b1;
    group_counted  = counted;
    group_conflict = 1'b0;
    foreach (group_src[j]) begin
      group_src[j] = 0;
      group_reg[j] = 0;
    end

    // Count sources, then distinct registers as read sharing merges them
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (!ar_busy[s]) continue;
      for (int i = 0; i < NUM_SRC; i++) begin
        ren_src_t src;
        int age;
        bit shared;
        src = ar_slot[s].src[i];
        if (!src.ready || src.zero || !(src.tag.rclass inside {RC_INT, RC_FP})) continue;
        age = age_of(src.tag, cycle);
        group_src[age]++;
        shared = 1'b0;
        foreach (seen[j]) if (seen[j] == src.tag) shared = 1'b1;
        if (shared) continue;
        seen.push_back(src.tag);
        seen_age.push_back(age);
        group_reg[age]++;
      end
    end

    // Estimate the conflict left when reads of results up to h cycles old leave the banks
    for (int h = 0; h <= HISTORY_MAX; h++) begin
      int per_bank[2][NUM_BANKS];
      foreach (per_bank[f, b]) per_bank[f][b] = 0;
      group_over[h] = 1'b0;
      foreach (seen[j]) begin
        int file;
        int bank;
        if (seen_age[j] >= 1 && seen_age[j] <= h) continue;
        file = seen[j].rclass == RC_FP ? 1 : 0;
        bank = int'(preg_bank(seen[j].idx));
        per_bank[file][bank]++;
        if (per_bank[file][bank] > BANK_READ_PORTS) group_over[h] = 1'b1;
      end
    end
  endfunction

  function void close_group();
    if (!group_open) return;
    group_open = 1'b0;
    if (!group_counted) return;
    for (int kind = 0; kind < 2; kind++) begin
      if (kind == 1 && !group_conflict) continue;
      age_groups[kind]++;
      for (int j = 0; j < AGE_KINDS; j++) begin
        age_src[kind][j] += group_src[j];
        age_reg[kind][j] += group_reg[j];
      end
      for (int h = 0; h <= HISTORY_MAX; h++) over_groups[kind][h] += longint'(group_over[h]);
    end
  endfunction

  function real share(longint part, longint whole);
    return whole > 0 ? 100.0 * real'(part) / real'(whole) : 0.0;
  endfunction

  function void print_reads();
    longint total_src[2];
    longint total_reg[2];
    longint run_src[2];
    longint run_reg[2];
    string line;

    foreach (total_src[kind]) begin
      total_src[kind] = 0;
      total_reg[kind] = 0;
      run_src[kind] = 0;
      run_reg[kind] = 0;
      foreach (age_src[kind][j]) begin
        total_src[kind] += age_src[kind][j];
        total_reg[kind] += age_reg[kind][j];
      end
    end
    $display("RESULT ready reads by cycles from their result bus to AR: %0d groups, %0d of them with a bank conflict",
             age_groups[0], age_groups[1]);
    $display("RESULT   sources: %0d in every group, %0d in conflict groups; registers after read sharing: %0d and %0d",
             total_src[0], total_src[1], total_reg[0], total_reg[1]);
    $display("RESULT   %-8s %16s %16s %16s %16s", "cycles", "sources", "conflict srcs",
             "registers", "conflict regs");
    for (int j = 0; j < AGE_KINDS; j++) begin
      if (j == 0 && age_src[0][0] == 0) continue;
      line = "";
      for (int kind = 0; kind < 2; kind++) begin
        run_src[kind] += age_src[kind][j];
        line = {line, $sformatf(" %6.2f%% %6.2f%%", share(age_src[kind][j], total_src[kind]),
                                share(run_src[kind], total_src[kind]))};
      end
      for (int kind = 0; kind < 2; kind++) begin
        run_reg[kind] += age_reg[kind][j];
        line = {line, $sformatf(" %6.2f%% %6.2f%%", share(age_reg[kind][j], total_reg[kind]),
                                share(run_reg[kind], total_reg[kind]))};
      end
      $display("RESULT   %-8s%s", j == 0 ? "0" : j == AGE_OLD ? $sformatf("over %0d", AGE_SPAN) :
               $sformatf("%0d", j), line);
    end
    line = "";
    for (int h = 1; h <= HISTORY_MAX; h++)
      line = {line, $sformatf(", up to %0d: %0d", h, over_groups[0][h])};
    $display("RESULT   groups with over %0d distinct reads in one bank %0d (%0d of them conflicting), reads of results taken off the banks%s",
             BANK_READ_PORTS, over_groups[0][0], over_groups[1][0], line);
  endfunction
endclass
