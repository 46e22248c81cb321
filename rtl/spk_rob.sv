// Spantik-PRF reorder buffer

module spk_rob
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic clk,
    input logic rst_n,

    // Allocation
    input  ren_uop_t [DEC_WIDTH-1:0] rat_all_group_rn2,
    input  logic                     arb_rat_stall_rn2,
    output rob_id_t  [DEC_WIDTH-1:0] rob_arb_id_rn2,
    output logic     [      ROB_W:0] rob_rat_free_rn1,
    input  close_t                   rat_rob_close_rn2,
    output logic                     rob_rat_close_req_rt,
    output logic                     rob_iq_drained_rt,
    output rob_id_t                  rob_all_scan_rt,

    // Completion
    input result_t [NUM_INT_BUSES-1:0] byp_all_int_wb,
    input result_t [ NUM_FP_BUSES-1:0] byp_all_fp_wb,
    input report_t [  NUM_REPORTS-1:0] exe_rob_report_ex,

    // Retire
    output rob_id_t                      rob_all_head_rt,
    output retire_t      [RET_WIDTH-1:0] rob_all_retire_rt,
    output ckpt_commit_t                 rob_all_commit_rt,
    output commit_t                      rob_dsp_commit_rt,
    output logic                         rob_lsu_commit_valid_rt,
    output commit_t                      rob_lsu_commit_rt,
    input  logic                         lsu_rob_commit_ready_rt,

    // Recovery
    input  rob_id_t  [  NUM_BRANCH_PORTS:0]             rcv_rob_lookup_rs,
    output logic     [  NUM_BRANCH_PORTS:0][CKPT_W-1:0] rob_rcv_slot_rs,
    output logic     [NUM_BRANCH_PORTS-1:0]             rob_rcv_bound_rs,
    output rob_id_t  [       MAX_SLOTS-1:0]             rob_rcv_slot_rob_rs,
    output rob_exc_t                                    rob_rcv_exc_rt,
    output logic                                        rob_rcv_serial_rt,
    output logic     [          CKPT_W-1:0]             rob_rcv_serial_slot_rt,
    output rob_id_t                                     rob_rcv_serial_rob_rt,
    output logic                                        rob_rcv_region_busy_rt,
    output logic     [          FTAG_W-1:0]             rob_rcv_head_ftag_rt,
    output logic                                        rob_rcv_empty_rt,
    input  logic                                        rcv_all_precise_rt,
    input  violation_t                                  rcv_rob_mark_rs,
    input  restore_t                                    rcv_all_restore_rs
);

  localparam int unsigned ENTRIES = CFG.rob_entries;
  localparam int unsigned SLOTS = CFG.ckpt_slots;
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_SEL_W = 3;
  localparam int unsigned ROWS = ENTRIES / BANKS;
  localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned DIST_W = ROB_W + 1;
  localparam int unsigned NUM_RESULTS = NUM_INT_BUSES + NUM_FP_BUSES;

  typedef logic [ROW_SEL_W-1:0] row_t;
  typedef logic [BANK_SEL_W-1:0] bank_t;
  typedef logic [DIST_W-1:0] dist_t;

  typedef struct packed {
    row_t  row;
    bank_t bank;
  } place_t;

  typedef enum logic [1:0] {
    KIND_PLAIN  = 2'd0,
    KIND_LOAD   = 2'd1,
    KIND_STORE  = 2'd2,
    KIND_SERIAL = 2'd3
  } kind_e;

  // Fields written once at allocation
  typedef struct packed {
    ptag_t dst;
    logic [LREG_W-1:0] dst_lreg;
    logic [PREG_W-1:0] prev;
    logic move;
    kind_e kind;
    logic [FTAG_W-1:0] ftag;
    logic [CKPT_W-1:0] bound;
    logic own_ckpt;
  } payload_t;

  // Checkpoint taken by an entry (the end of its region)
  typedef struct packed {
    logic valid;
    logic [CKPT_W-1:0] slot;
  } mark_t;

  // Check the configuration
  if (ENTRIES % BANKS != 0 || ENTRIES < 2 * BANKS || ENTRIES > (1 << ROB_W)) begin : g_bad_entries
    $error("spk_rob: rob_entries must be a multiple of 8 between 16 and 256");
  end
  if (SLOTS > MAX_SLOTS) begin : g_bad_slots
    $error("spk_rob: ckpt_slots exceeds MAX_SLOTS");
  end

  // Distance from one id to a younger one, in entries
  function automatic dist_t id_dist(rob_id_t from, rob_id_t to);
    dist_t diff;
    diff = {1'b0, to.idx} - {1'b0, from.idx};
    if (to.wrap != from.wrap) diff = diff + dist_t'(ENTRIES);
    return diff;
  endfunction

  // Entry i sits in bank i mod 8 at row i / 8
  function automatic place_t place_of(logic [ROB_W-1:0] idx);
    place_t place;
    place.row  = row_t'(idx >> BANK_SEL_W);
    place.bank = idx[BANK_SEL_W-1:0];
    return place;
  endfunction

  function automatic row_t row_step(row_t row);
    return (row == row_t'(ROWS - 1)) ? '0 : row + 1'b1;
  endfunction

  function automatic rob_id_t id_prev(rob_id_t id);
    rob_id_t prev;
    if (id.idx == '0) begin
      prev.idx  = ROB_W'(ENTRIES - 1);
      prev.wrap = ~id.wrap;
    end else begin
      prev.idx  = id.idx - 1'b1;
      prev.wrap = id.wrap;
    end
    return prev;
  endfunction

  // Pointers and counters
  rob_id_t head_q;
  rob_id_t tail_q;
  rob_id_t scan_q;
  dist_t scan_dist_q;
  dist_t limit_dist_q;
  dist_t free_q;
  logic serial_hold_q;
  logic busy_q;
  logic close_req_q;
  rob_exc_t exc_report_q;
  report_t [NUM_REPORTS-1:0] report_q;
  logic [1:0] commit_count_q;
  commit_t [1:0] commit_q;
  rob_id_t [MAX_SLOTS-1:0] slot_rob_q;

  // Entry storage, gathered from the per-entry flops
  payload_t payload_view[ROWS][BANKS];
  logic [CKPT_W-1:0] mark_slot_view[ROWS][BANKS];
  logic [CAUSE_W-1:0] cause_view[ROWS][BANKS];
  logic [FFLAGS_W-1:0] fflags_view[ROWS][BANKS];
  logic [ROWS-1:0][BANKS-1:0] mark_valid_view;
  logic [ROWS-1:0][BANKS-1:0] done_view;
  logic [ROWS-1:0][BANKS-1:0] exc_view;
  logic [ROWS-1:0][BANKS-1:0] replay_view;
  logic [ROWS-1:0][BANKS-1:0] serial_view;

  // Occupancy and restore point
  dist_t occupancy;
  dist_t flush_dist;
  logic empty;
  logic full;
  logic restore;

  place_t head_place;
  place_t tail_place;
  place_t scan_place;

  always_comb begin
    head_place = place_of(head_q.idx);
    tail_place = place_of(tail_q.idx);
    scan_place = place_of(scan_q.idx);
    occupancy = id_dist(head_q, tail_q);
    flush_dist = id_dist(head_q, rcv_all_restore_rs.flush_rob);
    empty = (head_q == tail_q);
    full = (free_q == '0);
    restore = rcv_all_restore_rs.valid;
  end

  // Allocation

  logic group_any_rn2;
  logic fire_rn2;
  logic [COUNT_W-1:0] group_count_rn2;
  bank_t [BANKS-1:0] alloc_slot_rn2;
  bank_t [BANKS-1:0] alloc_pick_rn2;
  logic [BANKS-1:0] alloc_bank_we_rn2;
  row_t [BANKS-1:0] alloc_bank_row_rn2;
  payload_t [BANKS-1:0] alloc_payload_rn2;
  mark_t [BANKS-1:0] alloc_mark_rn2;
  logic [BANKS-1:0] alloc_done_rn2;
  logic [BANKS-1:0] alloc_exc_rn2;
  logic [BANKS-1:0][CAUSE_W-1:0] alloc_cause_rn2;
  rob_id_t youngest;
  logic close_apply_rn2;

  // Number the group from the tail
  always_comb begin
    group_any_rn2   = 1'b0;
    group_count_rn2 = '0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      rob_arb_id_rn2[s] = rob_add(tail_q, s, ENTRIES);
      group_any_rn2 = group_any_rn2 | rat_all_group_rn2[s].valid;
      group_count_rn2 = group_count_rn2 + COUNT_W'(rat_all_group_rn2[s].valid);
    end
    fire_rn2 = group_any_rn2 && !arb_rat_stall_rn2 && !restore;
    rob_rat_free_rn1 = free_q - dist_t'(group_count_rn2);
  end

  // Route slot s to bank (tail + s) mod 8, so every bank takes at most one write
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      alloc_slot_rn2[b] = bank_t'(b) - tail_place.bank;
      alloc_bank_row_rn2[b] = (bank_t'(b) < tail_place.bank) ? row_step(tail_place.row) :
          tail_place.row;
      alloc_pick_rn2[b] = (alloc_slot_rn2[b] < bank_t'(DEC_WIDTH)) ? alloc_slot_rn2[b] : '0;
      alloc_bank_we_rn2[b] = fire_rn2 && (alloc_slot_rn2[b] < bank_t'(DEC_WIDTH)) &&
          rat_all_group_rn2[alloc_pick_rn2[b]].valid;
    end
  end

  // Select each bank's micro-op fields
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      alloc_payload_rn2[b].dst = rat_all_group_rn2[alloc_pick_rn2[b]].dst;
      alloc_payload_rn2[b].dst_lreg = rat_all_group_rn2[alloc_pick_rn2[b]].dst_lreg;
      alloc_payload_rn2[b].prev = rat_all_group_rn2[alloc_pick_rn2[b]].prev;
      alloc_payload_rn2[b].move = rat_all_group_rn2[alloc_pick_rn2[b]].move;
      alloc_payload_rn2[b].ftag = rat_all_group_rn2[alloc_pick_rn2[b]].ftag;
      alloc_payload_rn2[b].bound = rat_all_group_rn2[alloc_pick_rn2[b]].bound;
      alloc_payload_rn2[b].own_ckpt = rat_all_group_rn2[alloc_pick_rn2[b]].ckpt_valid;
      unique case (rat_all_group_rn2[alloc_pick_rn2[b]].uclass)
        UC_LOAD:  alloc_payload_rn2[b].kind = KIND_LOAD;
        UC_STORE: alloc_payload_rn2[b].kind = KIND_STORE;
        UC_SYS:   alloc_payload_rn2[b].kind = KIND_SERIAL;
        default:  alloc_payload_rn2[b].kind = KIND_PLAIN;
      endcase
      alloc_mark_rn2[b].valid = rat_all_group_rn2[alloc_pick_rn2[b]].ckpt_valid;
      alloc_mark_rn2[b].slot = rat_all_group_rn2[alloc_pick_rn2[b]].ckpt;
      alloc_done_rn2[b] = class_no_exec(rat_all_group_rn2[alloc_pick_rn2[b]].uclass) ||
          rat_all_group_rn2[alloc_pick_rn2[b]].exc_valid ||
          rat_all_group_rn2[alloc_pick_rn2[b]].elim;
      alloc_exc_rn2[b] = rat_all_group_rn2[alloc_pick_rn2[b]].exc_valid;
      alloc_cause_rn2[b] = rat_all_group_rn2[alloc_pick_rn2[b]].exc_cause;
    end
  end

  // Close the open region on the youngest entry
  always_comb begin
    youngest = id_prev(tail_q);
    close_apply_rn2 = rat_rob_close_rn2.valid && !restore && !empty;
  end

  // Completion

  result_t [NUM_RESULTS-1:0] result_wb;
  logic [NUM_RESULTS-1:0] result_hit_wb;
  logic [NUM_REPORTS-1:0] report_hit_rt;
  logic violation_hit_rs;

  // Register the reports at the boundary
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q <= '0;
    end else begin
      report_q <= exe_rob_report_ex;
    end
  end

  // Drop anything aimed outside the allocated range
  always_comb begin
    result_wb = {byp_all_fp_wb, byp_all_int_wb};
    for (int i = 0; i < NUM_RESULTS; i++) begin
      result_hit_wb[i] = result_wb[i].valid && (id_dist(head_q, result_wb[i].rob) < occupancy);
    end
    for (int j = 0; j < NUM_REPORTS; j++) begin
      report_hit_rt[j] = report_q[j].valid && (id_dist(head_q, report_q[j].rob) < occupancy);
    end
    violation_hit_rs = rcv_rob_mark_rs.valid &&
        (id_dist(head_q, rcv_rob_mark_rs.rob) < occupancy);
  end

  // Entries

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      localparam logic [ROB_W-1:0] INDEX = ROB_W'(row * BANKS + bank);

      payload_t payload_q;
      mark_t mark_q;
      logic done_q;
      logic exc_q;
      logic replay_q;
      logic [CAUSE_W-1:0] cause_q;
      logic [FFLAGS_W-1:0] fflags_q;

      logic alloc_we;
      logic close_we;
      logic mark_en;
      mark_t mark_next;
      logic done_set;
      logic exc_set;
      logic violation_set;
      logic [CAUSE_W-1:0] cause_set;
      logic [FFLAGS_W-1:0] fflags_set;
      logic done_en;
      logic exc_en;
      logic fflags_en;

      // Decode writes aimed at this entry
      always_comb begin
        alloc_we = alloc_bank_we_rn2[bank] && (alloc_bank_row_rn2[bank] == row_t'(row));
        close_we = close_apply_rn2 && (youngest.idx == INDEX);
        done_set = 1'b0;
        exc_set = 1'b0;
        cause_set = '0;
        fflags_set = '0;
        for (int i = 0; i < NUM_RESULTS; i++) begin
          if (result_hit_wb[i] && (result_wb[i].rob.idx == INDEX)) begin
            done_set   = 1'b1;
            fflags_set = fflags_set | result_wb[i].fflags;
          end
        end
        // Walk down so that the lowest report wins the cause
        for (int j = NUM_REPORTS - 1; j >= 0; j--) begin
          if (report_hit_rt[j] && (report_q[j].rob.idx == INDEX)) begin
            if (report_q[j].complete) done_set = 1'b1;
            if (report_q[j].exc_valid) begin
              exc_set   = 1'b1;
              cause_set = report_q[j].exc_cause;
            end
          end
        end
        // A precise-mode violation marks the load like an exception, and a real fault wins
        violation_set = violation_hit_rs && (rcv_rob_mark_rs.rob.idx == INDEX);
        mark_en = alloc_we || close_we;
        mark_next = alloc_we ? alloc_mark_rn2[bank] : mark_t'{
            valid: 1'b1,
            slot: rat_rob_close_rn2.slot
        };
        done_en = alloc_we || done_set;
        exc_en = alloc_we || ((exc_set || violation_set) && !exc_q);
        fflags_en = alloc_we || done_set;
      end

      // Store the allocation payload
      always_ff @(posedge clk) begin
        if (alloc_we) begin
          payload_q <= alloc_payload_rn2[bank];
        end
      end

      // Track the region mark and the completion state
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mark_q.valid <= 1'b0;
          done_q <= 1'b0;
          exc_q <= 1'b0;
        end else begin
          if (mark_en) begin
            mark_q.valid <= mark_next.valid;
          end
          if (done_en) begin
            done_q <= alloc_we ? alloc_done_rn2[bank] : 1'b1;
          end
          if (exc_en) begin
            exc_q <= alloc_we ? alloc_exc_rn2[bank] : 1'b1;
          end
        end
      end

      // Keep the slot, the first cause and the fflags
      always_ff @(posedge clk) begin
        if (mark_en) begin
          mark_q.slot <= mark_next.slot;
        end
        if (exc_en) begin
          cause_q  <= alloc_we ? alloc_cause_rn2[bank] : cause_set;
          replay_q <= !alloc_we && !exc_set;
        end
        if (fflags_en) begin
          fflags_q <= alloc_we ? '0 : (fflags_q | fflags_set);
        end
      end

      assign payload_view[row][bank] = payload_q;
      assign mark_slot_view[row][bank] = mark_q.slot;
      assign mark_valid_view[row][bank] = mark_q.valid;
      assign cause_view[row][bank] = cause_q;
      assign fflags_view[row][bank] = fflags_q;
      assign done_view[row][bank] = done_q;
      assign exc_view[row][bank] = exc_q;
      assign replay_view[row][bank] = replay_q;
      assign serial_view[row][bank] = (payload_q.kind == KIND_SERIAL);
    end
  end

  // Retire limit search
  //
  // Every cycle the whole ROB is searched from the head for the first entry that stops
  // retire: one not done or with an exception, the tail, or the entry after a done
  // serializing micro-op. The limit goes just after the last region end before it. The
  // circular order is split at the head into the upper part (index at or above the head)
  // and the lower part, which follows it. Every step below is a log-depth prefix or an
  // OR tree, so the search runs from the entry flops to the pointer flops in one cycle.
  typedef logic [ENTRIES-1:0] vector_t;

  function automatic vector_t run_up(vector_t bits);
    for (int step = 1; step < ENTRIES; step = step * 2) bits = bits | (bits << step);
    return bits;
  endfunction

  function automatic vector_t run_down(vector_t bits);
    for (int step = 1; step < ENTRIES; step = step * 2) bits = bits | (bits >> step);
    return bits;
  endfunction

  function automatic logic [ROB_W-1:0] one_hot_index(vector_t bits);
    logic [ROB_W-1:0] index;
    index = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (bits[i]) index = index | ROB_W'(i);
    end
    return index;
  endfunction

  vector_t entry_ok;
  vector_t entry_end;
  vector_t entry_serial;
  vector_t upper;
  vector_t head_hit;
  vector_t stop;
  vector_t stop_upper_run;
  vector_t stop_run;
  vector_t pass;
  vector_t first_hit;
  vector_t end_hit;
  vector_t later_upper;
  vector_t later_lower;
  vector_t last_end;
  logic stop_in_upper;
  logic end_in_lower;
  logic first_found;
  logic first_at_tail;
  logic end_found;
  logic [ROB_W-1:0] first_index;
  logic [ROB_W-1:0] last_end_index;
  rob_id_t search_first;
  dist_t search_first_dist;
  dist_t search_limit_dist;

  // Gather the entry state and split the ring at the head
  always_comb begin
    entry_ok = vector_t'(done_view & ~exc_view);
    entry_end = vector_t'(mark_valid_view);
    entry_serial = vector_t'(serial_view);
    for (int i = 0; i < ENTRIES; i++) begin
      logic [ROB_W-1:0] previous;
      previous = (i == 0) ? ROB_W'(ENTRIES - 1) : ROB_W'(i - 1);
      upper[i] = (ROB_W'(i) >= head_q.idx);
      head_hit[i] = (ROB_W'(i) == head_q.idx);
      stop[i] = !entry_ok[i] || (!full && (ROB_W'(i) == tail_q.idx)) ||
          (!head_hit[i] && entry_ok[previous] && entry_serial[previous]);
    end
  end

  // Mark the entries ahead of the first stop, and find that stop
  always_comb begin
    stop_upper_run = run_up(stop & upper);
    stop_run = run_up(stop);
    stop_in_upper = stop_upper_run[ENTRIES-1];
    for (int i = 0; i < ENTRIES; i++) begin
      pass[i] = upper[i] ? !stop_upper_run[i] : (!stop_in_upper && !stop_run[i]);
    end
    for (int i = 0; i < ENTRIES; i++) begin
      logic [ROB_W-1:0] previous;
      previous = (i == 0) ? ROB_W'(ENTRIES - 1) : ROB_W'(i - 1);
      first_hit[i] = !pass[i] && (head_hit[i] || pass[previous]);
    end
    first_found = |first_hit;
    first_at_tail = |(first_hit & (vector_t'(1) << tail_q.idx));
    first_index = one_hot_index(first_hit);
  end

  // Keep the youngest region end ahead of the stop
  always_comb begin
    end_hit = pass & entry_end;
    end_in_lower = |(end_hit & ~upper);
    later_upper = run_down(end_hit & upper) >> 1;
    later_lower = run_down(end_hit & ~upper) >> 1;
    for (int i = 0; i < ENTRIES; i++) begin
      last_end[i] = end_hit[i] && (upper[i] ? !(later_upper[i] || end_in_lower) :
          !later_lower[i]);
    end
    end_found = |end_hit;
    last_end_index = one_hot_index(last_end);
  end

  // Turn the two positions into distances from the head
  always_comb begin
    if (first_found) begin
      search_first.idx = first_index;
      search_first.wrap = stop_in_upper ? head_q.wrap : !head_q.wrap;
      search_first_dist = {1'b0, first_index} - {1'b0, head_q.idx} +
          (stop_in_upper ? dist_t'(0) : dist_t'(ENTRIES));
    end else begin
      search_first = tail_q;
      search_first_dist = dist_t'(ENTRIES);
    end
    if (end_found) begin
      search_limit_dist = {1'b0, last_end_index} - {1'b0, head_q.idx} + 1'b1 +
          (end_in_lower ? dist_t'(ENTRIES) : dist_t'(0));
    end else begin
      search_limit_dist = '0;
    end
  end

  // Retire

  row_t [BANKS-1:0] head_row;
  payload_t [RET_WIDTH-1:0] ret_payload;
  mark_t [RET_WIDTH-1:0] ret_mark;
  logic [RET_WIDTH-1:0][FFLAGS_W-1:0] ret_fflags;
  rob_id_t [RET_WIDTH-1:0] head_plus;
  logic close_hold;
  dist_t ret_bound;
  logic ret_go;
  logic [RET_WIDTH-1:0] ret_valid;
  logic [COUNT_W-1:0] ret_count;
  logic ret_any;
  logic ret_last_end;
  logic ret_stop;
  logic [1:0] ret_ends;
  logic serial_ret;
  logic [CKPT_W-1:0] serial_slot;
  rob_id_t serial_rob;
  ckpt_commit_t commit_list;
  commit_t commit_rec;
  rob_id_t head_next;

  // Read the six entries at the head
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      head_row[b] = (bank_t'(b) < head_place.bank) ? row_step(head_place.row) : head_place.row;
    end
    for (int k = 0; k < RET_WIDTH; k++) begin
      bank_t bank;
      bank = head_place.bank + bank_t'(k);
      ret_payload[k] = payload_view[head_row[bank]][bank];
      ret_mark[k].valid = mark_valid_view[head_row[bank]][bank];
      ret_mark[k].slot = mark_slot_view[head_row[bank]][bank];
      ret_fflags[k] = fflags_view[head_row[bank]][bank];
      head_plus[k] = rob_add(head_q, k, ENTRIES);
    end
  end

  // Take the retirable prefix, up to two region ends and stopping after a serializing micro-op
  //
  // The prefix is found without the restore, which comes late from recovery through the
  // ROB lookups, and the restore then clears the results. A restore cycle retires nothing
  // either way, but the restore no longer runs down the six-entry chain into retire.
  always_comb begin
    // A close in this cycle marks the youngest entry, which must not retire unmarked.
    close_hold = rat_rob_close_rn2.valid && !empty && (scan_dist_q == occupancy);
    ret_bound = rcv_all_precise_rt ? (scan_dist_q - dist_t'(close_hold)) : limit_dist_q;
    ret_go = !serial_hold_q && (commit_count_q != 2'd2);
    ret_stop = !ret_go;
    ret_ends = '0;
    ret_count = '0;
    ret_last_end = 1'b0;
    serial_ret = 1'b0;
    serial_slot = '0;
    serial_rob = head_q;
    commit_list = '0;
    commit_rec = '0;
    for (int k = 0; k < RET_WIDTH; k++) begin
      ret_valid[k] = !ret_stop && (dist_t'(k) < ret_bound);
      if (ret_valid[k]) begin
        ret_count = COUNT_W'(k + 1);
        ret_last_end = ret_mark[k].valid;
        commit_rec.fflags = commit_rec.fflags | ret_fflags[k];
        if (ret_payload[k].kind == KIND_LOAD) commit_rec.loads = commit_rec.loads + 1'b1;
        if (ret_payload[k].kind == KIND_STORE) commit_rec.stores = commit_rec.stores + 1'b1;
        if (ret_mark[k].valid) begin
          commit_list.valid[ret_ends[0]] = 1'b1;
          commit_list.slot[ret_ends[0]] = ret_mark[k].slot;
          ret_ends = ret_ends + 1'b1;
        end
        if (ret_payload[k].kind == KIND_SERIAL) begin
          serial_ret  = 1'b1;
          serial_slot = ret_mark[k].slot;
          serial_rob  = head_plus[k];
        end
        // Stop at a region end in precise mode. Precise mode ends when that region commits,
        // and a younger region retired in the same cycle would be left part-way outside it,
        // under a committed checkpoint that still names the registers it freed.
        if (ret_ends == 2'd2 || ret_payload[k].kind == KIND_SERIAL ||
            (rcv_all_precise_rt && ret_mark[k].valid)) begin
          ret_stop = 1'b1;
        end
      end else begin
        ret_stop = 1'b1;
      end
    end
    commit_rec.retired = ret_count;
    head_next = rob_add(head_q, int'(ret_count), ENTRIES);

    // Retire nothing in a restore cycle
    if (restore) begin
      ret_valid = '0;
      ret_count = '0;
      ret_last_end = 1'b0;
      serial_ret = 1'b0;
      serial_slot = '0;
      serial_rob = head_q;
      commit_list = '0;
      commit_rec = '0;
      head_next = head_q;
    end
    ret_any = ret_valid[0];
  end

  // Drive the retire slots and the commit list
  always_comb begin
    for (int k = 0; k < RET_WIDTH; k++) begin
      rob_all_retire_rt[k].valid = ret_valid[k];
      rob_all_retire_rt[k].dst = ret_payload[k].dst;
      rob_all_retire_rt[k].dst_lreg = ret_payload[k].dst_lreg;
      rob_all_retire_rt[k].prev = ret_payload[k].prev;
      rob_all_retire_rt[k].move = ret_payload[k].move;
    end
    rob_all_commit_rt = commit_list;
    rob_dsp_commit_rt = commit_rec;
    rob_rcv_serial_rt = serial_ret;
    rob_rcv_serial_slot_rt = serial_slot;
    rob_rcv_serial_rob_rt = serial_rob;
  end

  // Queue two commit records for the load-store unit
  //
  // Retire looks only at the registered record count, so the ready input reaches no further
  // than this queue. Retire can therefore run one record ahead of a port that just stalled.
  logic commit_pop;
  logic [1:0] commit_count_next;

  always_comb begin
    commit_pop = (commit_count_q != 2'd0) && lsu_rob_commit_ready_rt;
    commit_count_next = commit_count_q + {1'b0, ret_any} - {1'b0, commit_pop};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_count_q <= '0;
    end else begin
      commit_count_q <= commit_count_next;
    end
  end

  // Reset the commit records, so that the record at the port is known while its valid is low
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= '0;
    end else begin
      if (commit_pop) begin
        commit_q[0] <= (commit_count_q == 2'd2) ? commit_q[1] : commit_rec;
      end else if (ret_any && commit_count_q == 2'd0) begin
        commit_q[0] <= commit_rec;
      end
      if (ret_any && commit_count_q == 2'd1 && !commit_pop) begin
        commit_q[1] <= commit_rec;
      end
    end
  end

  assign rob_lsu_commit_valid_rt = (commit_count_q != 2'd0);
  assign rob_iq_drained_rt = (commit_count_q == 2'd0);

  assign rob_lsu_commit_rt = commit_q[0];

  // Pointer update

  rob_id_t tail_next;
  rob_id_t scan_next;
  dist_t scan_dist_next;
  dist_t limit_dist_next;
  dist_t free_next;
  logic [COUNT_W-1:0] alloc_count;
  logic close_whole;

  always_comb begin
    alloc_count = fire_rn2 ? group_count_rn2 : '0;
    tail_next = rob_add(tail_q, int'(alloc_count), ENTRIES);
    free_next = free_q - dist_t'(alloc_count) + dist_t'(ret_count);

    // Step the search results to the new head
    //
    // Precise mode can retire past the last region end found, and the limit then stays at
    // the head, because no region end is left ahead of the stop.
    scan_next = search_first;
    scan_dist_next = (search_first_dist > dist_t'(ret_count)) ?
        search_first_dist - dist_t'(ret_count) : '0;
    limit_dist_next = (search_limit_dist > dist_t'(ret_count)) ?
        search_limit_dist - dist_t'(ret_count) : '0;

    // Let a close of a completed open region retire in the next cycle
    close_whole = close_apply_rn2 && (full ? !first_found : first_at_tail);
    if (close_whole) begin
      limit_dist_next = occupancy - dist_t'(ret_count);
    end

    // Cut everything back to the restore point (nothing retires in a restore cycle)
    if (restore) begin
      tail_next = rcv_all_restore_rs.flush_rob;
      free_next = dist_t'(ENTRIES) - flush_dist;
      if (flush_dist < search_first_dist) begin
        scan_next = rcv_all_restore_rs.flush_rob;
        scan_dist_next = flush_dist;
      end
      if (flush_dist < search_limit_dist) limit_dist_next = flush_dist;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      scan_q <= '0;
      scan_dist_q <= '0;
      limit_dist_q <= '0;
      free_q <= dist_t'(ENTRIES);
    end else begin
      head_q <= head_next;
      tail_q <= tail_next;
      scan_q <= scan_next;
      scan_dist_q <= scan_dist_next;
      limit_dist_q <= limit_dist_next;
      free_q <= free_next;
    end
  end

  // Keep a copy of the scan point for the issue queues
  rob_id_t scan_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_out_q <= '0;
    end else begin
      scan_out_q <= scan_next;
    end
  end

  assign rob_all_scan_rt = scan_out_q;

  // Recovery state

  rob_exc_t exc_next;
  logic close_req_next;
  rob_id_t [MAX_SLOTS-1:0] slot_rob_next;
  logic [MAX_SLOTS-1:0] slot_rob_en;

  // Offer the oldest exception of the head region once everything older is done
  always_comb begin
    exc_next.rob = scan_q;
    exc_next.cause = cause_view[scan_place.row][scan_place.bank];
    exc_next.ftag = payload_view[scan_place.row][scan_place.bank].ftag;
    exc_next.at_head = (scan_dist_q == '0);
    exc_next.replay = replay_view[scan_place.row][scan_place.bank];
    exc_next.valid = (scan_dist_q < occupancy) && exc_view[scan_place.row][scan_place.bank] &&
        !restore && !serial_hold_q && !serial_ret &&
        (rcv_all_precise_rt ? (scan_dist_q == '0) : (limit_dist_q == '0));
  end

  // Ask for a close while the whole ROB is one completed open region. A cycle that retires
  // raises no request, so the youngest entry is still there when the close arrives. Precise
  // mode retires without regions, so it never asks: a close could land after its entry left.
  always_comb begin
    close_req_next = !empty && (scan_dist_q == occupancy) && (limit_dist_q == '0) &&
        !serial_hold_q &&
        !close_apply_rn2 && !restore && !ret_any && !rcv_all_precise_rt;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exc_report_q <= '0;
      close_req_q <= 1'b0;
      serial_hold_q <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      exc_report_q <= exc_next;
      close_req_q  <= close_req_next;
      if (restore) begin
        serial_hold_q <= 1'b0;
      end else if (serial_ret) begin
        serial_hold_q <= 1'b1;
      end
      // A restore that flushes the head empties the ROB, so no region is left part-way
      if (restore && flush_dist == '0) begin
        busy_q <= 1'b0;
      end else if (ret_any) begin
        busy_q <= !ret_last_end;
      end
    end
  end

  // Record which entry took each checkpoint
  always_comb begin
    for (int c = 0; c < MAX_SLOTS; c++) begin
      slot_rob_en[c]   = 1'b0;
      slot_rob_next[c] = youngest;
      if (c < SLOTS) begin
        if (close_apply_rn2 && (rat_rob_close_rn2.slot == CKPT_W'(c))) begin
          slot_rob_en[c] = 1'b1;
        end
        for (int s = 0; s < DEC_WIDTH; s++) begin
          if (fire_rn2 && rat_all_group_rn2[s].valid && rat_all_group_rn2[s].ckpt_valid &&
              (rat_all_group_rn2[s].ckpt == CKPT_W'(c))) begin
            slot_rob_en[c]   = 1'b1;
            slot_rob_next[c] = rob_arb_id_rn2[s];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_rob_q <= '0;
    end else begin
      for (int c = 0; c < MAX_SLOTS; c++) begin
        if (slot_rob_en[c]) begin
          slot_rob_q[c] <= slot_rob_next[c];
        end
      end
    end
  end

  // Look up the slot a branch took and the slot a load is bound to
  //
  // A branch that took no checkpoint at rename gives its bound slot, even when a close has
  // since marked its entry, because decode restarts after the bound checkpoint for it.
  place_t [NUM_BRANCH_PORTS:0] lookup_place;

  always_comb begin
    for (int k = 0; k <= NUM_BRANCH_PORTS; k++) begin
      lookup_place[k] = place_of(rcv_rob_lookup_rs[k].idx);
    end
    for (int k = 0; k < NUM_BRANCH_PORTS; k++) begin
      rob_rcv_bound_rs[k] = !payload_view[lookup_place[k].row][lookup_place[k].bank].own_ckpt;
      rob_rcv_slot_rs[k] = rob_rcv_bound_rs[k] ?
          payload_view[lookup_place[k].row][lookup_place[k].bank].bound :
          mark_slot_view[lookup_place[k].row][lookup_place[k].bank];
    end
    rob_rcv_slot_rs[NUM_BRANCH_PORTS] = payload_view[lookup_place[NUM_BRANCH_PORTS].row][
        lookup_place[NUM_BRANCH_PORTS].bank].bound;
  end

  // Keep a copy of the head for the other units
  // The copy steps from its own value, so synthesis cannot merge it with head_q and the
  // buffering of head_q inside the ROB stays out of the issue queues' select.
  rob_id_t head_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_out_q <= '0;
    end else begin
      head_out_q <= rob_add(head_out_q, int'(ret_count), ENTRIES);
    end
  end

  assign rob_all_head_rt = head_out_q;
  assign rob_rat_close_req_rt = close_req_q;
  assign rob_rcv_exc_rt = exc_report_q;
  assign rob_rcv_slot_rob_rs = slot_rob_q;
  assign rob_rcv_region_busy_rt = busy_q;
  assign rob_rcv_head_ftag_rt = ret_payload[0].ftag;
  // Take the empty flag for recovery from the free count, which is a flop of its own, so the
  // interrupt request does not wait on the head id.
  assign rob_rcv_empty_rt = (free_q == dist_t'(ENTRIES));

  // Fields the ROB does not use
  logic unused_fields;
  always_comb begin
    unused_fields = ^{rcv_all_restore_rs.kind, rcv_all_restore_rs.retire_map,
        rcv_all_restore_rs.slot, rcv_rob_mark_rs.precise};
    for (int s = 0; s < DEC_WIDTH; s++) begin
      unused_fields = unused_fields ^ (^{rat_all_group_rn2[s].func, rat_all_group_rn2[s].imm,
          rat_all_group_rn2[s].src, rat_all_group_rn2[s].rob, rat_all_group_rn2[s].lq,
          rat_all_group_rn2[s].sq});
    end
    for (int i = 0; i < NUM_RESULTS; i++) begin
      unused_fields = unused_fields ^ (^{result_wb[i].rob.wrap, result_wb[i].dst,
          result_wb[i].value});
    end
    for (int j = 0; j < NUM_REPORTS; j++) begin
      unused_fields = unused_fields ^ report_q[j].rob.wrap;
    end
    for (int k = 0; k <= NUM_BRANCH_PORTS; k++) begin
      unused_fields = unused_fields ^ rcv_rob_lookup_rs[k].wrap;
    end
  end

endmodule
