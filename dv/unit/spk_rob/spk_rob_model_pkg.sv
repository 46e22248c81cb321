// Reorder buffer reference model

package spk_rob_model_pkg;
  import spk_pkg::*;

  localparam int NEVER = 32'h3fff_ffff;

  // One micro-op in the ROB, with what the DUT can see of it and the plan for completing it
  typedef struct {
    rob_id_t id;
    ren_uop_t uop;
    bit own_ckpt;
    int done_visible;
    int exc_visible;
    logic [CAUSE_W-1:0] cause;
    bit replay;
    logic [FFLAGS_W-1:0] fflags;
    bit by_report;
    bit plan_exc;
    logic [CAUSE_W-1:0] plan_cause;
    bit exc_with_complete;
    bit never_done;
    int earliest;
    bit exc_sent;
    int exc_cycle;
    bit done_sent;
  } entry_t;

  class rob_model;
    int unsigned entries;
    entry_t rob[$];
    rob_id_t head_id;
    rob_id_t tail_id;
    bit busy;
    bit serial_hold;

    function new(int unsigned entries);
      this.entries = entries;
      reset();
    endfunction

    function void reset();
      rob.delete();
      head_id = '0;
      tail_id = '0;
      busy = 1'b0;
      serial_hold = 1'b0;
    endfunction

    function int size();
      return rob.size();
    endfunction

    function int distance(rob_id_t from, rob_id_t to);
      int diff;
      diff = int'(to.idx) - int'(from.idx);
      if (to.wrap != from.wrap) diff += int'(entries);
      return diff;
    endfunction

    // Position of an id in the ROB, or -1
    function int find(rob_id_t id);
      int pos;
      pos = distance(head_id, id);
      if (pos < 0 || pos >= rob.size()) return -1;
      return pos;
    endfunction

    // Completed without an exception, as seen by the DUT in cycle now
    function bit ok_at(int pos, int now);
      return rob[pos].done_visible <= now && rob[pos].exc_visible > now;
    endfunction

    function int first_not_ok(int now);
      for (int i = 0; i < rob.size(); i++) begin
        if (!ok_at(i, now)) return i;
      end
      return rob.size();
    endfunction

    // Every entry from pos to the end of its region has completed, and the region is closed
    function bit region_ready(int pos, int now);
      for (int i = pos; i < rob.size(); i++) begin
        if (!ok_at(i, now)) return 1'b0;
        if (rob[i].uop.ckpt_valid) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit any_mark_before(int pos);
      for (int i = 0; i < pos; i++) begin
        if (rob[i].uop.ckpt_valid) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit head_can_retire(int now, bit precise);
      if (rob.size() == 0 || serial_hold) return 1'b0;
      return precise ? ok_at(0, now) : region_ready(0, now);
    endfunction

    // Oldest exception in the head region that the DUT may report, or -1
    function int exc_candidate(int now, bit precise);
      int pos;
      pos = first_not_ok(now);
      if (pos >= rob.size() || serial_hold) return -1;
      if (rob[pos].exc_visible > now) return -1;
      if (precise && pos != 0) return -1;
      if (!precise && any_mark_before(pos)) return -1;
      return pos;
    endfunction

    // The whole ROB is one completed open region
    function bit close_wanted(int now);
      if (rob.size() == 0 || serial_hold) return 1'b0;
      if (first_not_ok(now) != rob.size()) return 1'b0;
      return !any_mark_before(rob.size());
    endfunction

    function void push(entry_t entry);
      rob.push_back(entry);
      tail_id = rob_add(tail_id, 1, entries);
    endfunction

    function entry_t pop();
      entry_t entry;
      entry = rob.pop_front();
      head_id = rob_add(head_id, 1, entries);
      busy = !entry.uop.ckpt_valid;
      if (entry.uop.uclass == UC_SYS) serial_hold = 1'b1;
      return entry;
    endfunction

    // Drop every entry at and after the restore point
    function void restore(rob_id_t flush);
      int keep;
      keep = distance(head_id, flush);
      while (rob.size() > keep) void'(rob.pop_back());
      tail_id = flush;
      serial_hold = 1'b0;
      // A flush of the head empties the ROB, so no region is left part-way
      if (keep == 0) busy = 1'b0;
    endfunction
  endclass

endpackage
