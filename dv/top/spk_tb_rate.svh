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
  endfunction

  // Charge the slots that RN1 did not take this cycle to the first reason
  function void sample (longint cycle);
    int take;
    int slot;
    int ckpts;
    int loads;
    int stores;
    loss_e why;

    sample_room();
    take = int'(vif.probe_take_rn1);
    cycles++;
    taken += take;
    if (take == DEC_WIDTH) return;

    why = LOSS_OTHER;
    if (!vif.probe_open_rn1) begin
      if (vif.probe_stall_rn2) why = vif.probe_conflict_ar ? LOSS_BANK : LOSS_DISPATCH;
    end else begin
      slot   = take;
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
      else if (int'(vif.probe_rob_free_rn1) < slot + 1) why = LOSS_ROB;
      else if (ckpts > int'(vif.probe_ckpt_limit_rn1)) why = LOSS_CKPT;
      else if (!vif.probe_fl_avail_rn1[slot]) why = LOSS_FREE_REG;
      else if (loads > int'(vif.probe_lq_free_rn1) || stores > int'(vif.probe_sq_free_rn1))
        why = LOSS_LSQ;
    end
    lost[why] += longint'(DEC_WIDTH - take);
  endfunction

  function void before_retire();
    retired_before = model.rtl_retired;
  endfunction

  // Time the micro-ops that the retire slots named this cycle
  function void after_retire(longint cycle, bit counted);
    if (!counted) return;
    for (int i = retired_before; i < model.rtl_retired && i < model.kept.size(); i++) begin
      spk_tb_uop u;
      u = model.kept[i];
      if (u.rn2_cycle < 0 || u.issue_cycle < 0 || u.result_cycle < 0) continue;
      timed++;
      note_late(u);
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
    if (timed == 0) return;
    $display(
        "RESULT cycles rename to issue      %0.2f on average, %0d at least (RN2 entry to the port)",
        real'(rename_issue) / real'(timed), min_rename_issue);
    $display("RESULT cycles issue to completion  %0.2f on average (port to result bus)",
             real'(issue_done) / real'(timed));
    $display(
        "RESULT cycles completion to retire %0.2f on average, %0d at least (result bus to retire slot)",
        real'(done_retire) / real'(timed), min_done_retire);
    $display(
        "RESULT issue delay beyond dataflow  %0.2f cycles on average (after the pipeline depth and the producers' latencies)",
        real'(late_total) / real'(timed));
    if (!$test$plusargs("RATE_DETAIL")) return;
    print_room();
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
endclass
