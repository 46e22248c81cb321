// Recovery unit testbench

module tb_spk_recover;
  import spk_pkg::*;

  localparam cfg_t CFG = CFG_SERVER;
  localparam int SLOTS = CFG.ckpt_slots;
  localparam int ROB_SIZE = CFG.rob_entries;
  localparam int RANDOM_CYCLES = 40000;

  // Micro-op kinds of the ROB model
  localparam int K_OTHER = 0;
  localparam int K_BRANCH = 1;
  localparam int K_LOAD = 2;
  localparam int K_SYS = 3;
  localparam int K_BOUND = 4;

  typedef struct {
    longint seq;
    int kind;
    int slot;
    int bound;
    logic [FTAG_W-1:0] ftag;
    int pinned;
    bit committed;
    longint owner_seq;
    bit marked;
  } entry_t;

  typedef struct {
    bit valid;
    rkind_e kind;
    bit retire_map;
    int slot;
    longint flush_seq;
    longint key;
    bit point_committed;
    longint point;
    longint age;
    longint branch_seq;
    logic [FTAG_W-1:0] branch_ftag;
    bit enter_precise;
    bit trap;
    bit interrupt;
    logic [CAUSE_W-1:0] cause;
    logic [FTAG_W-1:0] ftag;
    bit head_replay;
  } cand_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  resolve_t [NUM_BRANCH_PORTS-1:0] bru_rcv_resolve_ex;
  violation_t lsu_rcv_violation_ex;
  logic irq_rcv_pending;
  rob_id_t rob_all_head_rt;
  rob_id_t [NUM_BRANCH_PORTS:0] rcv_rob_lookup_rs;
  logic [NUM_BRANCH_PORTS:0][CKPT_W-1:0] rob_rcv_slot_rs;
  logic [NUM_BRANCH_PORTS-1:0] rob_rcv_bound_rs;
  rob_id_t [MAX_SLOTS-1:0] rob_rcv_slot_rob_rs;
  rob_exc_t rob_rcv_exc_rt;
  logic rob_rcv_serial_rt;
  logic [CKPT_W-1:0] rob_rcv_serial_slot_rt;
  rob_id_t rob_rcv_serial_rob_rt;
  logic rob_rcv_region_busy_rt;
  logic [FTAG_W-1:0] rob_rcv_head_ftag_rt;
  logic rob_rcv_empty_rt;
  ckpt_commit_t rob_all_commit_rt;
  logic [CKPT_W-1:0] rat_rcv_committed_rt;
  logic iq_rcv_serial_issued_is;
  logic [LQ_W-1:0] dsp_rcv_lq_tail_rs;
  logic [SQ_W-1:0] dsp_rcv_sq_tail_rs;
  restore_t rcv_all_restore_rs;
  logic rcv_all_precise_rt;
  logic rcv_iq_order_rt;
  flush_t rcv_fe_flush_rs;
  trap_t rcv_fe_trap_rs;
  logic rcv_lsu_precise_rt;
  violation_t rcv_rob_mark_rs;

  spk_recover #(
      .CFG(CFG)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .bru_rcv_resolve_ex     (bru_rcv_resolve_ex),
      .lsu_rcv_violation_ex   (lsu_rcv_violation_ex),
      .irq_rcv_pending        (irq_rcv_pending),
      .lsu_rcv_nonrep_rt      (1'b0),
      .rob_all_head_rt        (rob_all_head_rt),
      .rcv_rob_lookup_rs      (rcv_rob_lookup_rs),
      .rob_rcv_slot_rs        (rob_rcv_slot_rs),
      .rob_rcv_bound_rs       (rob_rcv_bound_rs),
      .rob_rcv_slot_rob_rs    (rob_rcv_slot_rob_rs),
      .rob_rcv_exc_rt         (rob_rcv_exc_rt),
      .rob_rcv_serial_rt      (rob_rcv_serial_rt),
      .rob_rcv_serial_slot_rt (rob_rcv_serial_slot_rt),
      .rob_rcv_serial_rob_rt  (rob_rcv_serial_rob_rt),
      .rob_rcv_region_busy_rt (rob_rcv_region_busy_rt),
      .rob_rcv_head_ftag_rt   (rob_rcv_head_ftag_rt),
      .rob_rcv_empty_rt       (rob_rcv_empty_rt),
      .rob_all_commit_rt      (rob_all_commit_rt),
      .rat_rcv_committed_rt   (rat_rcv_committed_rt),
      .iq_rcv_serial_issued_is(iq_rcv_serial_issued_is),
      .dsp_rcv_lq_tail_rs     (dsp_rcv_lq_tail_rs),
      .dsp_rcv_sq_tail_rs     (dsp_rcv_sq_tail_rs),
      .rcv_all_restore_rs     (rcv_all_restore_rs),
      .rcv_all_precise_rt     (rcv_all_precise_rt),
      .rcv_rob_mark_rs        (rcv_rob_mark_rs),
      .rcv_iq_order_rt        (rcv_iq_order_rt),
      .rcv_fe_flush_rs        (rcv_fe_flush_rs),
      .rcv_fe_trap_rs         (rcv_fe_trap_rs),
      .rcv_lsu_precise_rt     (rcv_lsu_precise_rt)
  );

  always #5 clk = ~clk;

  // ROB model: entries in program order, identified by a sequence number
  entry_t rob_q[$];
  longint tail_seq;
  int committed_slot;
  int next_slot;
  int last_slot;
  longint slot_seq[SLOTS];
  int cycle_count;
  int error_count;
  int count_order;
  int count_order_end;
  int restore_count;
  int kind_count[7];
  int count_mark;
  int count_mark_outside;
  int count_head_replay;
  int count_marked_exception;
  bit m_mark;
  longint m_mark_seq;

  // Events presented in the current cycle
  resolve_t [NUM_BRANCH_PORTS-1:0] ev_resolve;
  violation_t ev_violation;
  bit ev_irq;
  rob_exc_t ev_exc;
  bit ev_busy;
  bit ev_issue;
  int ev_retire;
  longint ev_resolve_seq[NUM_BRANCH_PORTS];
  longint ev_violation_seq;
  longint retired_serial_seq;
  int since_restore;

  // Model of the registered requests and the mode state
  typedef struct {
    bit valid;
    bit flag;
    longint seq;
    logic [FTAG_W-1:0] ftag;
  } mreq_t;

  mreq_t m_resolve[NUM_BRANCH_PORTS];
  mreq_t m_violation;
  bit m_irq;
  bit m_serial;
  longint m_serial_seq;
  int m_serial_slot;
  bit m_inflight;
  bit m_precise;
  int m_precise_slot;
  bit m_order;
  int m_order_slot;
  bit m_prev_valid;
  longint m_prev_flush;
  cand_t m_expect_flush;
  cand_t m_expect_trap;
  logic [LQ_W-1:0] m_lq_tail;
  logic [SQ_W-1:0] m_sq_tail;
  cand_t last_win;

  function automatic rob_id_t id_of(longint seq);
    rob_id_t id;
    id.idx  = ROB_W'(seq % ROB_SIZE);
    id.wrap = 1'((seq / ROB_SIZE) % 2);
    return id;
  endfunction

  function automatic int find_seq(longint seq);
    foreach (rob_q[i]) if (rob_q[i].seq == seq) return i;
    return -1;
  endfunction

  function automatic int find_id(rob_id_t id);
    foreach (rob_q[i]) if (id_of(rob_q[i].seq) == id) return i;
    return -1;
  endfunction

  function automatic longint head_seq();
    return (rob_q.size() > 0) ? rob_q[0].seq : tail_seq;
  endfunction

  function automatic int live_slots();
    int count;
    count = 0;
    foreach (rob_q[i]) if (rob_q[i].kind inside {K_BRANCH, K_SYS}) count++;
    return count;
  endfunction

  // Append one micro-op at the tail
  function automatic longint alloc(int kind);
    entry_t entry;
    entry.seq = tail_seq;
    entry.kind = kind;
    entry.bound = last_slot;
    entry.slot = -1;
    entry.ftag = {$urandom(), $urandom()};
    entry.pinned = 0;
    entry.committed = last_slot == committed_slot;
    entry.owner_seq = slot_seq[last_slot];
    entry.marked = 0;
    if (kind inside {K_BRANCH, K_SYS}) begin
      entry.slot = next_slot;
      slot_seq[next_slot] = tail_seq;
      last_slot = next_slot;
      next_slot = (next_slot + 1) % SLOTS;
    end
    rob_q.push_back(entry);
    tail_seq++;
    return entry.seq;
  endfunction

  // Fetch tag of the last resolution made for a micro-op, which may since have been flushed
  logic [FTAG_W-1:0] resolved_ftag[longint];

  function automatic logic [FTAG_W-1:0] ev_ftag_of(longint seq);
    return resolved_ftag.exists(seq) ? resolved_ftag[seq] : '0;
  endfunction

  // Resolution of a micro-op in the ROB model, with its fetch tag
  function automatic resolve_t resolution(longint seq, bit mispredict);
    resolve_t res;
    res.valid = 1'b1;
    res.rob = id_of(seq);
    res.ftag = rob_q[find_seq(seq)].ftag;
    res.mispredict = mispredict;
    res.bound = rob_q[find_seq(seq)].slot < 0;
    res.bound_pt = '0;
    if (res.bound) begin
      res.bound_pt.committed = rob_q[find_seq(seq)].committed;
      res.bound_pt.rob = id_of(rob_q[find_seq(seq)].owner_seq);
      res.bound_pt.at = rob_q[find_seq(seq)].committed;
      res.bound_pt.ftag = {$urandom(), $urandom()};
    end
    resolved_ftag[seq] = res.ftag;
    return res;
  endfunction

  function automatic void reset_world();
    rob_q.delete();
    tail_seq = longint'($urandom_range(0, 4 * ROB_SIZE));
    committed_slot = 0;
    next_slot = 1;
    last_slot = 0;
    foreach (slot_seq[c]) slot_seq[c] = tail_seq - 1;
  endfunction

  function automatic void clear_events();
    ev_resolve = '0;
    ev_violation = '0;
    ev_exc = '0;
    ev_issue = 1'b0;
    ev_retire = 0;
  endfunction

  // Drive the ROB state and answer the lookups
  task automatic drive_state();
    rob_all_head_rt = id_of(head_seq());
    rob_rcv_head_ftag_rt = (rob_q.size() > 0) ? rob_q[0].ftag : '0;
    rob_rcv_empty_rt = rob_q.size() == 0;
    rat_rcv_committed_rt = CKPT_W'(committed_slot);
    for (int c = 0; c < MAX_SLOTS; c++) begin
      rob_rcv_slot_rob_rs[c] = (c < SLOTS) ? id_of(slot_seq[c]) : '0;
    end
    for (int l = 0; l <= NUM_BRANCH_PORTS; l++) begin
      int index;
      index = find_id(rcv_rob_lookup_rs[l]);
      rob_rcv_slot_rs[l] = '0;
      if (l < NUM_BRANCH_PORTS) rob_rcv_bound_rs[l] = 1'b0;
      if (index >= 0) begin
        if (l < NUM_BRANCH_PORTS && rob_q[index].slot >= 0) begin
          rob_rcv_slot_rs[l] = CKPT_W'(rob_q[index].slot);
        end else begin
          rob_rcv_slot_rs[l] = CKPT_W'(rob_q[index].bound);
          if (l < NUM_BRANCH_PORTS) rob_rcv_bound_rs[l] = 1'b1;
        end
      end
    end
    dsp_rcv_lq_tail_rs = LQ_W'($urandom_range(0, CFG.lq_entries - 1));
    dsp_rcv_sq_tail_rs = SQ_W'($urandom_range(0, CFG.sq_entries - 1));
  endtask

  task automatic drive_events();
    for (int b = 0; b < NUM_BRANCH_PORTS; b++) begin
      ev_resolve_seq[b] = ev_resolve[b].valid ? rob_q[find_id(ev_resolve[b].rob)].seq : 0;
    end
    ev_violation_seq = ev_violation.valid ? rob_q[find_id(ev_violation.rob)].seq : 0;
    bru_rcv_resolve_ex = ev_resolve;
    lsu_rcv_violation_ex = ev_violation;
    irq_rcv_pending = ev_irq;
    rob_rcv_exc_rt = ev_exc;
    rob_rcv_region_busy_rt = ev_busy;
    iq_rcv_serial_issued_is = ev_issue;
    rob_rcv_serial_rt = 1'b0;
    rob_rcv_serial_slot_rt = '0;
    rob_rcv_serial_rob_rt = '0;
    rob_all_commit_rt = '0;
  endtask

  function automatic bit flushed(longint seq);
    return m_prev_valid && seq >= m_prev_flush;
  endfunction

  // Restore point of a branch before that of another, the committed checkpoint first
  function automatic bit point_before(cand_t a, cand_t b);
    if (a.point_committed || b.point_committed) return a.point_committed && !b.point_committed;
    return a.point < b.point;
  endfunction

  function automatic bit point_same(cand_t a, cand_t b);
    if (a.point_committed || b.point_committed) return a.point_committed && b.point_committed;
    return a.point == b.point;
  endfunction

  // Aim a request at its bound slot, or at the ROB head when that is the committed slot
  function automatic void restore_bound(ref cand_t cand, input int slot, input longint head);
    cand.slot = slot;
    if (slot == committed_slot) begin
      cand.key = -1;
      cand.point_committed = 1;
      cand.flush_seq = head;
      cand.retire_map = m_precise;
    end else begin
      cand.key = slot_seq[slot];
      cand.flush_seq = slot_seq[slot] + 1;
    end
  endfunction

  // Choose the expected restore from the pair order of the interface guide. A serializing
  // retire, an interrupt and a request at the head of the ROB come first. Two branches are
  // ordered by the restore points they carry and then by age, a branch and a replay by age,
  // and an exception loses only to an older request on the committed checkpoint. A violation
  // with precise set outside precise mode, or one on the committed checkpoint in precise mode,
  // restores nothing and marks its load.
  function automatic cand_t expect_restore();
    cand_t  best;
    cand_t  cand;
    cand_t  exc;
    cand_t  replay;
    cand_t  branch;
    cand_t  aged;
    longint head;
    best = '{kind: RK_MISPREDICT, default: 0};
    exc = best;
    replay = best;
    branch = best;
    head = head_seq();
    m_mark = 0;

    if (m_serial) begin
      cand = '{kind: RK_MISPREDICT, default: 0};
      cand.valid = 1;
      cand.kind = RK_SERIAL;
      cand.retire_map = m_precise;
      cand.slot = m_serial_slot;
      cand.flush_seq = m_serial_seq + 1;
      cand.key = -1;
      return cand;
    end

    if (m_irq && (m_precise || !ev_busy) && !m_inflight && rob_q.size() > 0 && !flushed(head)) begin
      cand = '{kind: RK_MISPREDICT, default: 0};
      cand.valid = 1;
      cand.kind = RK_INTERRUPT;
      cand.retire_map = m_precise;
      cand.slot = committed_slot;
      cand.flush_seq = head;
      cand.key = -1;
      cand.trap = 1;
      cand.interrupt = 1;
      cand.ftag = rob_q[0].ftag;
      return cand;
    end

    if (ev_exc.valid) begin
      int index;
      index = find_id(ev_exc.rob);
      if (index >= 0 && !flushed(rob_q[index].seq)) begin
        cand = '{kind: RK_MISPREDICT, default: 0};
        cand.valid = 1;
        cand.slot = committed_slot;
        cand.flush_seq = head;
        cand.key = -1;
        cand.age = rob_q[index].seq;
        if (m_precise && ev_exc.at_head && ev_exc.replay) begin
          cand.kind = RK_REPLAY;
          cand.retire_map = 1;
          cand.head_replay = 1;
          return cand;
        end else if (m_precise && ev_exc.at_head) begin
          cand.kind = RK_TRAP;
          cand.retire_map = 1;
          cand.trap = 1;
          cand.cause = ev_exc.cause;
          cand.ftag = ev_exc.ftag;
          return cand;
        end else if (!m_precise) begin
          cand.kind = RK_EXCEPTION;
          cand.enter_precise = 1;
          exc = cand;
        end
      end
    end

    if (m_violation.valid && !flushed(m_violation.seq)) begin
      int index;
      index = find_seq(m_violation.seq);
      cand = '{kind: RK_MISPREDICT, default: 0};
      cand.valid = 1;
      cand.age = m_violation.seq;
      if (m_precise ? rob_q[index].bound == committed_slot : m_violation.flag) begin
        m_mark = 1;
        m_mark_seq = m_violation.seq;
      end else begin
        cand.kind = RK_REPLAY;
        restore_bound(cand, rob_q[index].bound, head);
        replay = cand;
      end
    end

    for (int b = 0; b < NUM_BRANCH_PORTS; b++) begin
      if (m_resolve[b].valid && m_resolve[b].flag && !flushed(m_resolve[b].seq)) begin
        int index;
        index = find_seq(m_resolve[b].seq);
        cand = '{kind: RK_MISPREDICT, default: 0};
        cand.valid = 1;
        cand.age = m_resolve[b].seq;
        if (rob_q[index].slot >= 0) begin
          cand.kind = RK_MISPREDICT;
          cand.slot = rob_q[index].slot;
          cand.key = m_resolve[b].seq;
          cand.point = m_resolve[b].seq;
          cand.flush_seq = m_resolve[b].seq + 1;
        end else begin
          cand.kind = RK_BOUND;
          cand.branch_seq = m_resolve[b].seq;
          cand.branch_ftag = m_resolve[b].ftag;
          cand.slot = rob_q[index].bound;
          cand.point_committed = rob_q[index].committed;
          cand.point = rob_q[index].owner_seq;
          if (cand.point_committed) begin
            cand.key = -1;
            cand.flush_seq = head;
            cand.retire_map = m_precise;
          end else begin
            cand.key = cand.point;
            cand.flush_seq = cand.point + 1;
          end
        end
        if (replay.valid && cand.age < replay.age) replay.valid = 0;
        if (!branch.valid || point_before(cand, branch) ||
            (point_same(cand, branch) && cand.age < branch.age)) begin
          branch = cand;
        end
      end
    end

    aged = replay.valid ? replay : branch;
    if (exc.valid && !(aged.valid && aged.point_committed && aged.age < exc.age)) begin
      best = exc;
    end else begin
      best = aged;
    end

    if (m_mark && best.valid && m_mark_seq >= best.flush_seq) m_mark = 0;
    return best;
  endfunction

  task automatic fail(string message);
    error_count++;
    $display("ERROR cycle %0d: %s", cycle_count, message);
  endtask

  // Compare the outputs with the model
  task automatic check_outputs(cand_t win);
    if (rcv_all_restore_rs.valid !== win.valid) begin
      fail($sformatf("restore valid %0b, expected %0b", rcv_all_restore_rs.valid, win.valid));
    end else if (win.valid) begin
      if (rcv_all_restore_rs.kind !== win.kind) begin
        fail($sformatf(
             "restore kind %s, expected %s", rcv_all_restore_rs.kind.name(), win.kind.name()));
      end
      if (rcv_all_restore_rs.retire_map !== win.retire_map) begin
        fail($sformatf("retire_map %0b, expected %0b", rcv_all_restore_rs.retire_map, win.retire_map
             ));
      end
      if (!win.retire_map && rcv_all_restore_rs.slot !== CKPT_W'(win.slot)) begin
        fail($sformatf("restore slot %0d, expected %0d", rcv_all_restore_rs.slot, win.slot));
      end
      if (rcv_all_restore_rs.flush_rob !== id_of(win.flush_seq)) begin
        fail($sformatf(
             "flush_rob %0d/%0d, expected %0d/%0d",
             rcv_all_restore_rs.flush_rob.wrap,
             rcv_all_restore_rs.flush_rob.idx,
             id_of(
                 win.flush_seq
             ).wrap,
             id_of(
                 win.flush_seq
             ).idx
             ));
      end
    end

    if (rcv_fe_flush_rs.valid !== m_expect_flush.valid) begin
      fail($sformatf("flush valid %0b, expected %0b", rcv_fe_flush_rs.valid, m_expect_flush.valid));
    end else if (m_expect_flush.valid) begin
      if (rcv_fe_flush_rs.kind !== m_expect_flush.kind || rcv_fe_flush_rs.rob !== id_of(
              m_expect_flush.flush_seq
          ) || rcv_fe_flush_rs.lq_tail !== dsp_rcv_lq_tail_rs ||
              rcv_fe_flush_rs.sq_tail !== dsp_rcv_sq_tail_rs) begin
        fail("flush output fields differ from the restore");
      end
    end
    if (m_expect_flush.valid && m_expect_flush.kind == RK_BOUND) begin
      if (rcv_fe_flush_rs.branch_rob !== id_of(m_expect_flush.branch_seq) ||
          rcv_fe_flush_rs.branch_ftag !== m_expect_flush.branch_ftag) begin
        fail($sformatf("bound flush names rob %0d ftag %0h, expected %0d ftag %0h",
                       rcv_fe_flush_rs.branch_rob.idx, rcv_fe_flush_rs.branch_ftag,
                       id_of(m_expect_flush.branch_seq).idx, m_expect_flush.branch_ftag));
      end
    end else if (rcv_fe_flush_rs.branch_rob !== '0 || rcv_fe_flush_rs.branch_ftag !== '0) begin
      fail("flush names a branch outside a bound-branch flush");
    end

    if (rcv_fe_trap_rs.valid !== m_expect_trap.trap) begin
      fail($sformatf("trap valid %0b, expected %0b", rcv_fe_trap_rs.valid, m_expect_trap.trap));
    end else if (m_expect_trap.trap) begin
      if (rcv_fe_trap_rs.interrupt !== m_expect_trap.interrupt ||
          rcv_fe_trap_rs.ftag !== m_expect_trap.ftag ||
          (!m_expect_trap.interrupt && rcv_fe_trap_rs.cause !== m_expect_trap.cause)) begin
        fail("trap output fields differ from the model");
      end
    end

    if (rcv_rob_mark_rs.valid !== m_mark ||
        (m_mark && rcv_rob_mark_rs.rob !== id_of(m_mark_seq))) begin
      fail($sformatf("mark valid %0b rob %0d, expected %0b rob %0d", rcv_rob_mark_rs.valid,
                     rcv_rob_mark_rs.rob.idx, m_mark, id_of(m_mark_seq).idx));
    end

    if (rcv_all_precise_rt !== m_precise || rcv_lsu_precise_rt !== m_precise) begin
      fail($sformatf("precise %0b, expected %0b", rcv_all_precise_rt, m_precise));
    end
    if (rcv_iq_order_rt !== m_order) begin
      fail($sformatf("load order mode %0b, expected %0b", rcv_iq_order_rt, m_order));
    end
  endtask

  // Retire micro-ops from the head, stopping at pinned entries and at a checkpoint limit
  task automatic retire(int count, bit allow_serial);
    int commits;
    commits = 0;
    for (int n = 0; n < count && rob_q.size() > 0; n++) begin
      if (rob_q[0].pinned > cycle_count || rob_q[0].marked) break;
      if (rob_q[0].kind == K_SYS) begin
        if (!allow_serial || n > 0) break;
        rob_rcv_serial_rt = 1'b1;
        rob_rcv_serial_slot_rt = CKPT_W'(rob_q[0].slot);
        rob_rcv_serial_rob_rt = id_of(rob_q[0].seq);
        retired_serial_seq = rob_q[0].seq;
      end
      if (rob_q[0].kind inside {K_BRANCH, K_SYS}) begin
        if (commits == MAX_REGION_ENDS) break;
        rob_all_commit_rt.valid[commits] = 1'b1;
        rob_all_commit_rt.slot[commits] = CKPT_W'(rob_q[0].slot);
        committed_slot = rob_q[0].slot;
        commits++;
      end
      void'(rob_q.pop_front());
      if (rob_rcv_serial_rt) break;
    end
  endtask

  // Advance the model state and the ROB model to the next cycle
  task automatic update_model(cand_t win);
    bit commit_hit;
    commit_hit = 0;
    for (int k = 0; k < MAX_REGION_ENDS; k++) begin
      if (rob_all_commit_rt.valid[k] && int'(rob_all_commit_rt.slot[k]) == m_precise_slot) begin
        commit_hit = 1;
      end
    end

    // Order loads from a replay until the region after its restore point retires
    begin
      bit order_hit;
      order_hit = 0;
      for (int k = 0; k < MAX_REGION_ENDS; k++) begin
        if (rob_all_commit_rt.valid[k] && int'(rob_all_commit_rt.slot[k]) == m_order_slot) begin
          order_hit = 1;
        end
      end
      if (win.valid && win.kind == RK_REPLAY && !win.head_replay) begin
        m_order = 1;
        m_order_slot = (win.slot + 1) % SLOTS;
        count_order++;
      end else if (m_order && order_hit) begin
        m_order = 0;
        count_order_end++;
      end
    end

    if (win.valid && win.enter_precise) begin
      m_precise = 1;
      m_precise_slot = (committed_slot + 1) % SLOTS;
    end else if (m_precise && ((win.valid && win.trap) || commit_hit)) begin
      m_precise = 0;
    end

    if (win.valid && win.flush_seq == head_seq()) m_inflight = 0;
    else if (ev_issue) m_inflight = 1;
    else if (rob_rcv_serial_rt) m_inflight = 0;

    m_expect_flush = win;
    m_expect_trap = win;
    m_expect_trap.trap = win.valid && win.trap;
    m_prev_valid = win.valid;
    m_prev_flush = win.flush_seq;

    for (int b = 0; b < NUM_BRANCH_PORTS; b++) begin
      m_resolve[b].valid = ev_resolve[b].valid;
      m_resolve[b].flag  = ev_resolve[b].mispredict;
      m_resolve[b].seq   = ev_resolve_seq[b];
      m_resolve[b].ftag  = ev_resolve[b].ftag;
    end
    m_violation.valid = ev_violation.valid;
    m_violation.flag = ev_violation.precise;
    m_violation.seq = ev_violation_seq;
    m_irq = ev_irq;
    m_serial = rob_rcv_serial_rt;
    if (rob_rcv_serial_rt) begin
      m_serial_slot = int'(rob_rcv_serial_slot_rt);
      m_serial_seq  = retired_serial_seq;
    end

    // Cut the ROB model at the flush point, then mark a load that the restore left in place
    if (win.valid) begin
      while (rob_q.size() > 0 && rob_q[$].seq >= win.flush_seq) void'(rob_q.pop_back());
      tail_seq = win.flush_seq;
      if (win.key >= 0) begin
        last_slot = win.slot;
      end else begin
        last_slot = committed_slot;
      end
      next_slot = (last_slot + 1) % SLOTS;
      restore_count++;
      kind_count[int'(win.kind)]++;
      if (win.head_replay) count_head_replay++;
      if (win.kind == RK_EXCEPTION && ev_exc.valid && ev_exc.replay) count_marked_exception++;
      since_restore = 0;
    end else begin
      since_restore++;
    end
    if (m_mark) begin
      rob_q[find_seq(m_mark_seq)].marked = 1;
      count_mark++;
      if (!m_precise) count_mark_outside++;
    end
  endtask

  // Run one clock cycle: drive, check, retire and update
  task automatic step(bit allow_retire = 0, bit allow_serial = 0);
    cand_t win;
    @(posedge clk);
    #1;
    cycle_count++;
    drive_events();
    drive_state();
    #1;
    win = expect_restore();
    check_outputs(win);
    if (!win.valid && allow_retire) retire(ev_retire, allow_serial);
    update_model(win);
    last_win = win;
    clear_events();
  endtask

  // Run one cycle and require a restore of the given kind
  task automatic step_expect(string name, bit expect_valid, rkind_e kind = RK_MISPREDICT,
                             int slot = -1);
    step();
    if (last_win.valid !== expect_valid || (expect_valid && last_win.kind !== kind) ||
        (expect_valid && slot >= 0 && last_win.slot != slot)) begin
      fail($sformatf(
           "%s: model chose valid %0b kind %s slot %0d",
           name,
           last_win.valid,
           last_win.kind.name(),
           last_win.slot
           ));
    end
  endtask

  task automatic settle(int cycles);
    for (int n = 0; n < cycles; n++) step();
  endtask

  // Directed: two mispredicts in one cycle, the older branch wins
  task automatic test_two_mispredicts();
    longint older;
    longint younger;
    int older_slot;
    $display("directed: two mispredicts in one cycle");
    void'(alloc(K_OTHER));
    older = alloc(K_BRANCH);
    older_slot = last_slot;
    void'(alloc(K_LOAD));
    younger = alloc(K_BRANCH);
    void'(alloc(K_OTHER));
    ev_resolve[0] = resolution(younger, 1'b1);
    ev_resolve[1] = resolution(older, 1'b1);
    step();
    step_expect("two mispredicts", 1'b1, RK_MISPREDICT, older_slot);
    if (rcv_all_restore_rs.slot != CKPT_W'(older_slot)) fail("older branch did not win");
    settle(2);

    older = alloc(K_BRANCH);
    older_slot = last_slot;
    younger = alloc(K_BRANCH);
    ev_resolve[0] = resolution(older, 1'b1);
    ev_resolve[1] = resolution(younger, 1'b1);
    step();
    step_expect("two mispredicts swapped", 1'b1, RK_MISPREDICT, older_slot);
    settle(2);
  endtask

  // Directed: mispredict and replay restore the same checkpoint, the mispredict wins
  task automatic test_same_checkpoint();
    longint branch;
    longint load;
    int slot;
    $display("directed: mispredict and replay on one checkpoint");
    branch = alloc(K_BRANCH);
    slot   = last_slot;
    void'(alloc(K_OTHER));
    load = alloc(K_LOAD);
    ev_resolve[1] = resolution(branch, 1'b1);
    ev_violation = '{valid: 1'b1, rob: id_of(load), precise: 1'b0};
    step();
    step_expect("same checkpoint", 1'b1, RK_MISPREDICT, slot);
    if (rcv_all_restore_rs.flush_rob != id_of(branch + 1)) fail("mispredict flush id wrong");
    settle(2);

    // A replay bound to an older checkpoint beats a younger mispredict
    void'(alloc(K_BRANCH));
    slot = last_slot;
    load = alloc(K_LOAD);
    branch = alloc(K_BRANCH);
    ev_resolve[0] = resolution(branch, 1'b1);
    ev_violation = '{valid: 1'b1, rob: id_of(load), precise: 1'b0};
    step();
    step_expect("older replay", 1'b1, RK_REPLAY, slot);
    settle(2);

    // A replay bound to the committed checkpoint flushes from the head
    settle(1);
    rob_q.delete();
    tail_seq = tail_seq + 3;
    last_slot = committed_slot;
    next_slot = (committed_slot + 1) % SLOTS;
    load = alloc(K_LOAD);
    branch = alloc(K_BRANCH);
    ev_resolve[0] = resolution(branch, 1'b1);
    ev_violation = '{valid: 1'b1, rob: id_of(load), precise: 1'b0};
    step();
    step_expect("committed replay", 1'b1, RK_REPLAY, committed_slot);
    if (rcv_all_restore_rs.flush_rob != id_of(load)) fail("committed replay must flush the head");
    settle(2);
  endtask

  // Directed: requests of micro-ops flushed by the previous restore are ignored
  task automatic test_flushed_ignored();
    longint first;
    longint second;
    longint load;
    $display("directed: requests of flushed micro-ops");
    first = alloc(K_BRANCH);
    second = alloc(K_BRANCH);
    load = alloc(K_LOAD);
    ev_resolve[0] = resolution(first, 1'b1);
    step();
    ev_resolve[1] = resolution(second, 1'b1);
    ev_violation  = '{valid: 1'b1, rob: id_of(load), precise: 1'b0};
    step_expect("first restore", 1'b1, RK_MISPREDICT);
    step_expect("flushed requests", 1'b0);
    if (rcv_all_restore_rs.valid) fail("restore for a flushed micro-op");
    settle(2);
  endtask

  // Directed: interrupts wait for the region and for a serializing micro-op
  task automatic test_interrupt_gates();
    longint sys;
    $display("directed: interrupt gating");
    rob_q.delete();
    tail_seq = tail_seq + 5;
    last_slot = committed_slot;
    next_slot = (committed_slot + 1) % SLOTS;

    // Empty ROB holds the interrupt
    ev_irq = 1'b1;
    ev_busy = 1'b0;
    step();
    step_expect("empty ROB", 1'b0);

    // Busy region holds the interrupt
    void'(alloc(K_OTHER));
    ev_busy = 1'b1;
    for (int n = 0; n < 4; n++) step_expect("busy region", 1'b0);

    // Serializing micro-op between issue and retire holds it
    rob_q.delete();
    tail_seq = tail_seq + 2;
    sys = alloc(K_SYS);
    void'(alloc(K_OTHER));
    void'(alloc(K_OTHER));
    ev_busy  = 1'b0;
    ev_issue = 1'b1;
    step_expect("serial issue", 1'b1, RK_INTERRUPT);

    // The interrupt above flushed it, so issue again with the interrupt held off
    ev_irq = 1'b0;
    settle(3);
    sys = alloc(K_SYS);
    void'(alloc(K_OTHER));
    ev_issue = 1'b1;
    step();
    ev_irq = 1'b1;
    for (int n = 0; n < 5; n++) step_expect("serial in flight", 1'b0);

    // Retire it: the serial flush comes first, the interrupt after it
    ev_retire = 1;
    step(1'b1, 1'b1);
    if (rob_rcv_serial_rt !== 1'b1) fail("serial micro-op did not retire");
    step_expect("serial restore", 1'b1, RK_SERIAL);
    if (rcv_all_restore_rs.flush_rob != id_of(sys + 1)) fail("serial flush id wrong");
    step_expect("empty after serial", 1'b0);
    void'(alloc(K_OTHER));
    step_expect("interrupt taken", 1'b1, RK_INTERRUPT);
    step();
    if (!rcv_fe_trap_rs.valid || !rcv_fe_trap_rs.interrupt) fail("interrupt trap missing");
    ev_irq = 1'b0;
    settle(2);
  endtask

  // Directed: exception, precise mode, trap through the retirement map
  task automatic test_precise_trap();
    longint fault;
    logic [FTAG_W-1:0] ftag;
    $display("directed: exception, precise mode and trap");
    rob_q.delete();
    tail_seq  = tail_seq + 7;
    last_slot = committed_slot;
    next_slot = (committed_slot + 1) % SLOTS;
    void'(alloc(K_OTHER));
    fault = alloc(K_OTHER);
    void'(alloc(K_BRANCH));
    ev_exc = '{valid: 1'b1, rob: id_of(fault), cause: 6'd5, ftag: 40'h12345, at_head: 1'b0, replay: 1'b0};
    step_expect("exception", 1'b1, RK_EXCEPTION, committed_slot);
    step();
    if (!rcv_all_precise_rt || !rcv_lsu_precise_rt) fail("precise mode not entered");

    // Refetched micro-ops retire one by one up to the faulting one
    void'(alloc(K_OTHER));
    fault = alloc(K_OTHER);
    void'(alloc(K_BRANCH));
    step();
    ev_retire = 1;
    step(1'b1);
    ev_exc = '{valid: 1'b1, rob: id_of(fault), cause: 6'd13, ftag: 40'hABCDE, at_head: 1'b0, replay: 1'b0};
    step_expect("exception not at head", 1'b0);
    ftag   = 40'hABCDE;
    ev_exc = '{valid: 1'b1, rob: id_of(fault), cause: 6'd13, ftag: ftag, at_head: 1'b1, replay: 1'b0};
    step_expect("trap", 1'b1, RK_TRAP);
    if (!rcv_all_restore_rs.retire_map) fail("trap must restore the retirement map");
    step();
    if (!rcv_fe_trap_rs.valid || rcv_fe_trap_rs.cause != 6'd13 || rcv_fe_trap_rs.ftag != ftag)
      fail("trap output wrong");
    if (rcv_all_precise_rt) fail("precise mode not left after the trap");

    // Precise mode also ends when its first checkpoint commits
    void'(alloc(K_OTHER));
    fault = alloc(K_OTHER);
    void'(alloc(K_BRANCH));
    void'(alloc(K_OTHER));
    ev_exc = '{valid: 1'b1, rob: id_of(fault), cause: 6'd2, ftag: 40'h1, at_head: 1'b0, replay: 1'b0};
    step_expect("second exception", 1'b1, RK_EXCEPTION);
    void'(alloc(K_OTHER));
    void'(alloc(K_BRANCH));
    void'(alloc(K_OTHER));
    step();
    if (!rcv_all_precise_rt) fail("precise mode not entered again");
    ev_retire = 2;
    step(1'b1);
    step();
    if (rcv_all_precise_rt) fail("precise mode not left at the first checkpoint commit");
    settle(2);
  endtask

  // Start from an empty ROB whose open region is bound to the committed checkpoint
  task automatic empty_rob(int gap);
    rob_q.delete();
    tail_seq  = tail_seq + gap;
    last_slot = committed_slot;
    next_slot = (committed_slot + 1) % SLOTS;
  endtask

  // Check the branch named by the flush output of the last restore
  task automatic expect_flush_branch(string name, longint branch, logic [FTAG_W-1:0] ftag);
    step();
    if (!rcv_fe_flush_rs.valid || rcv_fe_flush_rs.kind != RK_BOUND ||
        rcv_fe_flush_rs.branch_rob != id_of(branch) || rcv_fe_flush_rs.branch_ftag != ftag) begin
      fail($sformatf("%s: flush does not name the bound branch", name));
    end
  endtask

  // Directed: a checkpoint's own branch and a younger branch bound to that checkpoint
  task automatic test_bound_own_checkpoint();
    longint own;
    longint bound;
    longint older;
    int slot;
    int older_slot;
    $display("directed: own-checkpoint branch against a bound branch on its slot");
    for (int order = 0; order < 2; order++) begin
      void'(alloc(K_OTHER));
      own  = alloc(K_BRANCH);
      slot = last_slot;
      void'(alloc(K_OTHER));
      bound = alloc(K_BOUND);
      void'(alloc(K_OTHER));
      ev_resolve[order] = resolution(own, 1'b1);
      ev_resolve[1-order] = resolution(bound, 1'b1);
      step();
      step_expect($sformatf("own branch on port %0d", order), 1'b1, RK_MISPREDICT, slot);
      if (rcv_all_restore_rs.flush_rob != id_of(own + 1)) fail("own branch flush id wrong");
      settle(2);
    end

    // A bound branch older than a checkpoint's branch restores its own bound slot
    void'(alloc(K_BRANCH));
    older_slot = last_slot;
    void'(alloc(K_OTHER));
    older = alloc(K_BOUND);
    own = alloc(K_BRANCH);
    ev_resolve[0] = resolution(own, 1'b1);
    ev_resolve[1] = resolution(older, 1'b1);
    step();
    step_expect("older bound branch", 1'b1, RK_BOUND, older_slot);
    if (rcv_all_restore_rs.flush_rob != id_of(slot_seq[older_slot] + 1))
      fail("bound branch must flush after its bound checkpoint");
    expect_flush_branch("older bound branch", older, ev_ftag_of(older));
    settle(2);
  endtask

  // Check the restore of the last step against values worked out by hand
  task automatic expect_restore_is(string name, rkind_e kind, int slot, longint flush_seq,
                                   bit retire_map = 0);
    if (!rcv_all_restore_rs.valid || rcv_all_restore_rs.kind != kind ||
        rcv_all_restore_rs.retire_map != retire_map ||
        (!retire_map && rcv_all_restore_rs.slot != CKPT_W'(slot)) ||
        rcv_all_restore_rs.flush_rob != id_of(flush_seq)) begin
      fail($sformatf("%s: restore valid %0b kind %s slot %0d flush %0d, expected %s slot %0d flush %0d",
                     name, rcv_all_restore_rs.valid, rcv_all_restore_rs.kind.name(),
                     rcv_all_restore_rs.slot, rcv_all_restore_rs.flush_rob.idx, kind.name(), slot,
                     id_of(flush_seq).idx));
    end
  endtask

  // Directed: two resolutions in one cycle, ordered by restore point and then by age
  task automatic test_rule_pairs();
    longint own;
    longint mid;
    longint bound;
    longint older;
    longint younger;
    int own_slot;
    int mid_slot;
    $display("directed: restore-point order of two resolutions in one cycle");
    for (int order = 0; order < 2; order++) begin
      // Own branch older than a bound branch on a younger checkpoint
      empty_rob(3);
      own = alloc(K_BRANCH);
      own_slot = last_slot;
      mid = alloc(K_BRANCH);
      bound = alloc(K_BOUND);
      ev_resolve[order] = resolution(own, 1'b1);
      ev_resolve[1-order] = resolution(bound, 1'b1);
      step();
      step();
      expect_restore_is($sformatf("older own branch, port %0d", order), RK_MISPREDICT, own_slot,
                        own + 1);
      settle(2);

      // Bound branch older than an own branch
      empty_rob(3);
      mid = alloc(K_BRANCH);
      mid_slot = last_slot;
      bound = alloc(K_BOUND);
      own = alloc(K_BRANCH);
      ev_resolve[order] = resolution(own, 1'b1);
      ev_resolve[1-order] = resolution(bound, 1'b1);
      step();
      step();
      expect_restore_is($sformatf("older bound branch, port %0d", order), RK_BOUND, mid_slot,
                        mid + 1);
      expect_flush_branch($sformatf("older bound branch, port %0d", order), bound,
                          ev_ftag_of(bound));
      settle(2);

      // Two bound branches on one checkpoint: the older wins
      empty_rob(3);
      mid = alloc(K_BRANCH);
      mid_slot = last_slot;
      older = alloc(K_BOUND);
      void'(alloc(K_OTHER));
      younger = alloc(K_BOUND);
      ev_resolve[order] = resolution(younger, 1'b1);
      ev_resolve[1-order] = resolution(older, 1'b1);
      step();
      step();
      expect_restore_is($sformatf("same point, port %0d", order), RK_BOUND, mid_slot, mid + 1);
      expect_flush_branch($sformatf("same point, port %0d", order), older, ev_ftag_of(older));
      settle(2);

      // Committed checkpoint against a live one: the committed point wins
      empty_rob(3);
      older = alloc(K_BOUND);
      mid = alloc(K_BRANCH);
      younger = alloc(K_BOUND);
      ev_resolve[order] = resolution(younger, 1'b1);
      ev_resolve[1-order] = resolution(older, 1'b1);
      step();
      step();
      expect_restore_is($sformatf("committed point, port %0d", order), RK_BOUND, committed_slot,
                        older);
      expect_flush_branch($sformatf("committed point, port %0d", order), older,
                          ev_ftag_of(older));
      settle(2);

      // The owner of an older branch's checkpoint has retired since its rename, and a younger
      // branch was bound to the same checkpoint as the committed one. The carried points decide,
      // so the younger branch wins.
      empty_rob(3);
      mid = alloc(K_BRANCH);
      mid_slot = last_slot;
      older = alloc(K_BOUND);
      ev_retire = 1;
      step(1'b1);
      if (committed_slot != mid_slot) fail("checkpoint owner did not retire");
      younger = alloc(K_BOUND);
      ev_resolve[order] = resolution(younger, 1'b1);
      ev_resolve[1-order] = resolution(older, 1'b1);
      step();
      step();
      expect_restore_is($sformatf("committed mark over retired owner, port %0d", order), RK_BOUND,
                        mid_slot, older);
      expect_flush_branch($sformatf("committed mark over retired owner, port %0d", order),
                          younger, ev_ftag_of(younger));
      settle(2);
    end
  endtask

  // Directed: a resolution in the cycle after a restore counts only if that restore left it
  task automatic test_next_cycle();
    longint first;
    longint second;
    longint owner;
    longint inner;
    int owner_slot;
    $display("directed: resolutions in the cycle after a followed one");

    // Ba is older but on the checkpoint that Bb restores, so Bb's restore squashes it
    empty_rob(3);
    owner = alloc(K_BRANCH);
    owner_slot = last_slot;
    first = alloc(K_BOUND);
    void'(alloc(K_OTHER));
    second = alloc(K_BOUND);
    ev_resolve[0] = resolution(second, 1'b1);
    step();
    ev_resolve[1] = resolution(first, 1'b1);
    step();
    expect_restore_is("younger bound branch first", RK_BOUND, owner_slot, owner + 1);
    step();
    if (rcv_all_restore_rs.valid) fail("restore for a branch that the previous restore squashed");
    if (rcv_fe_flush_rs.branch_rob != id_of(second)) fail("flush does not name the first branch");
    settle(2);

    // Ba is older than the owner of Bb's checkpoint, so it restores in the next cycle
    empty_rob(3);
    owner = alloc(K_BRANCH);
    owner_slot = last_slot;
    first = alloc(K_BOUND);
    inner = alloc(K_BRANCH);
    second = alloc(K_BOUND);
    ev_resolve[1] = resolution(second, 1'b1);
    step();
    ev_resolve[0] = resolution(first, 1'b1);
    step();
    expect_restore_is("younger bound branch first", RK_BOUND, owner_slot + 1, inner + 1);
    step();
    expect_restore_is("older bound branch next", RK_BOUND, owner_slot, owner + 1);
    expect_flush_branch("older bound branch next", first, ev_ftag_of(first));
    settle(2);

    // An own branch older than the oldest micro-op a bound restore squashes
    empty_rob(3);
    owner = alloc(K_BRANCH);
    owner_slot = last_slot;
    inner = alloc(K_BRANCH);
    second = alloc(K_BOUND);
    ev_resolve[0] = resolution(second, 1'b1);
    step();
    ev_resolve[0] = resolution(owner, 1'b1);
    ev_resolve[1] = resolution(inner, 1'b1);
    step();
    expect_restore_is("bound branch first", RK_BOUND, owner_slot + 1, inner + 1);
    step();
    expect_restore_is("own branch next", RK_MISPREDICT, owner_slot, owner + 1);
    settle(2);
  endtask

  // Directed: in precise mode a violation on the committed checkpoint marks the load, which is
  // replayed from the retirement map once it reaches the head
  task automatic test_precise_mark();
    longint fault;
    longint load;
    longint branch;
    longint late;
    int branch_slot;
    $display("directed: precise-mode violation marks the load");
    empty_rob(4);
    fault = alloc(K_OTHER);
    ev_exc = '{valid: 1'b1, rob: id_of(fault), cause: 6'd7, ftag: 40'h5, at_head: 1'b0, replay: 1'b0};
    step_expect("exception for precise mode", 1'b1, RK_EXCEPTION);
    step();
    if (!rcv_all_precise_rt) fail("precise mode not entered");

    void'(alloc(K_OTHER));
    load = alloc(K_LOAD);
    void'(alloc(K_OTHER));
    branch = alloc(K_BRANCH);
    branch_slot = last_slot;
    late = alloc(K_LOAD);
    ev_violation = '{valid: 1'b1, rob: id_of(load), precise: 1'b0};
    step();
    step();
    if (rcv_all_restore_rs.valid) fail("precise-mode violation on the committed checkpoint restored");
    if (!rcv_rob_mark_rs.valid || rcv_rob_mark_rs.rob != id_of(load)) fail("load not marked");

    // A violation on a live checkpoint still replays at once, behind the marked load
    ev_violation = '{valid: 1'b1, rob: id_of(late), precise: 1'b1};
    step();
    step();
    expect_restore_is("live replay in precise mode", RK_REPLAY, branch_slot, branch + 1);
    if (rcv_rob_mark_rs.valid) fail("mark with a live replay");
    settle(2);

    // The marked load cannot retire, and its offer at the head restores the retirement map
    ev_retire = 3;
    step(1'b1);
    if (rob_q[0].seq != load) fail("marked load is not at the head");
    ev_exc = '{valid: 1'b1, rob: id_of(load), cause: '0, ftag: rob_q[0].ftag, at_head: 1'b1,
               replay: 1'b1};
    step();
    expect_restore_is("head replay", RK_REPLAY, committed_slot, load, 1'b1);
    step();
    if (!rcv_fe_flush_rs.valid || rcv_fe_flush_rs.kind != RK_REPLAY ||
        rcv_fe_flush_rs.rob != id_of(load)) begin
      fail("head replay flush does not name the load");
    end
    if (rcv_fe_trap_rs.valid) fail("trap after a head replay");
    if (!rcv_all_precise_rt) fail("precise mode left by a head replay");

    // An interrupt in the cycle of the violation flushes the load, so nothing is marked
    void'(alloc(K_OTHER));
    load = alloc(K_LOAD);
    ev_violation = '{valid: 1'b1, rob: id_of(load), precise: 1'b0};
    ev_irq = 1'b1;
    step();
    ev_irq = 1'b0;
    step();
    expect_restore_is("interrupt over mark", RK_INTERRUPT, committed_slot, load - 1, 1'b1);
    if (rcv_rob_mark_rs.valid) fail("mark beside an interrupt");
    settle(3);
    if (rcv_all_precise_rt) fail("precise mode not left by the interrupt");
  endtask

  // Directed: outside precise mode a precise report marks its load, and the ROB's offer of the
  // marked load restores the committed checkpoint and starts precise mode
  task automatic test_precise_report();
    longint own;
    longint load;
    longint mid;
    longint bound;
    longint fault;
    int own_slot;
    $display("directed: precise report outside precise mode");

    // Mark, whatever the load is bound to and whether or not a region is part-way retired
    for (int busy = 0; busy < 2; busy++) begin
      empty_rob(4);
      void'(alloc(K_OTHER));
      load = alloc(K_LOAD);
      own = alloc(K_BRANCH);
      mid = alloc(K_LOAD);
      void'(alloc(K_OTHER));
      ev_busy = 1'(busy);
      ev_violation = '{valid: 1'b1, rob: id_of(load), precise: 1'b1};
      step();
      step();
      if (rcv_all_restore_rs.valid) fail($sformatf("precise report restored, busy %0d", busy));
      if (!rcv_rob_mark_rs.valid || rcv_rob_mark_rs.rob != id_of(load) ||
          !rcv_rob_mark_rs.precise) begin
        fail($sformatf("committed-bound load not marked, busy %0d", busy));
      end
      ev_violation = '{valid: 1'b1, rob: id_of(mid), precise: 1'b1};
      step();
      step();
      if (rcv_all_restore_rs.valid) fail("precise report on a live-bound load restored");
      if (!rcv_rob_mark_rs.valid || rcv_rob_mark_rs.rob != id_of(mid)) begin
        fail("live-bound load not marked");
      end
      ev_busy = 1'b0;
      settle(2);
      if (rcv_all_precise_rt) fail("precise mode entered by a mark");

      // The offer at the scan pointer, not at the head, restores as an exception
      ev_exc = '{valid: 1'b1, rob: id_of(load), cause: '0, ftag: 40'h9, at_head: 1'b0,
                 replay: 1'b1};
      step();
      expect_restore_is("marked offer", RK_EXCEPTION, committed_slot, load - 1);
      if (rcv_all_restore_rs.retire_map) fail("marked offer restored the retirement map");
      step();
      if (!rcv_all_precise_rt) fail("precise mode not entered by the marked offer");
      if (rcv_fe_trap_rs.valid) fail("trap presented for a marked offer");
      if (!rcv_fe_flush_rs.valid || rcv_fe_flush_rs.kind != RK_EXCEPTION) begin
        fail("marked offer flush is not an exception flush");
      end

      // Leave precise mode through a trap at the head
      empty_rob(2);
      fault = alloc(K_OTHER);
      ev_exc = '{valid: 1'b1, rob: id_of(fault), cause: 6'd3, ftag: 40'h3, at_head: 1'b1,
                 replay: 1'b0};
      step_expect("trap after a marked offer", 1'b1, RK_TRAP);
      settle(2);
    end

    // An older mispredict in the cycle of the mark flushes the load
    empty_rob(4);
    own = alloc(K_BRANCH);
    own_slot = last_slot;
    load = alloc(K_LOAD);
    ev_resolve[0] = resolution(own, 1'b1);
    ev_violation = '{valid: 1'b1, rob: id_of(load), precise: 1'b1};
    step();
    step();
    expect_restore_is("older mispredict over mark", RK_MISPREDICT, own_slot, own + 1);
    if (rcv_rob_mark_rs.valid) fail("mark of a load that an older mispredict flushes");
    settle(2);

    // A younger branch bound to the load's own checkpoint also flushes it
    empty_rob(4);
    own = alloc(K_BRANCH);
    own_slot = last_slot;
    load = alloc(K_LOAD);
    bound = alloc(K_BOUND);
    ev_resolve[1] = resolution(bound, 1'b1);
    ev_violation = '{valid: 1'b1, rob: id_of(load), precise: 1'b1};
    step();
    step();
    expect_restore_is("younger bound branch over mark", RK_BOUND, own_slot, own + 1);
    if (rcv_rob_mark_rs.valid) fail("mark of a load that a younger bound branch flushes");
    settle(2);

    // A younger branch with its own checkpoint leaves the load, which is marked
    empty_rob(4);
    load = alloc(K_LOAD);
    own = alloc(K_BRANCH);
    own_slot = last_slot;
    ev_resolve[0] = resolution(own, 1'b1);
    ev_violation = '{valid: 1'b1, rob: id_of(load), precise: 1'b1};
    step();
    step();
    expect_restore_is("younger mispredict beside mark", RK_MISPREDICT, own_slot, own + 1);
    if (!rcv_rob_mark_rs.valid || rcv_rob_mark_rs.rob != id_of(load)) begin
      fail("load not marked beside a younger mispredict");
    end
    settle(2);

    // An exception offer of a younger entry in the cycle of the mark flushes from the head
    empty_rob(4);
    load = alloc(K_LOAD);
    fault = alloc(K_OTHER);
    ev_violation = '{valid: 1'b1, rob: id_of(load), precise: 1'b1};
    step();
    ev_exc = '{valid: 1'b1, rob: id_of(fault), cause: 6'd5, ftag: 40'h55, at_head: 1'b0,
               replay: 1'b0};
    step();
    expect_restore_is("exception over mark", RK_EXCEPTION, committed_slot, load);
    if (rcv_rob_mark_rs.valid) fail("mark beside an exception restore");
    step();
    if (!rcv_all_precise_rt) fail("precise mode not entered by the exception");
    empty_rob(2);
    fault = alloc(K_OTHER);
    ev_exc = '{valid: 1'b1, rob: id_of(fault), cause: 6'd3, ftag: 40'h3, at_head: 1'b1,
               replay: 1'b0};
    step_expect("trap after the exception", 1'b1, RK_TRAP);
    settle(2);

    // An interrupt in the cycle of the mark flushes the load
    empty_rob(4);
    void'(alloc(K_OTHER));
    load = alloc(K_LOAD);
    ev_violation = '{valid: 1'b1, rob: id_of(load), precise: 1'b1};
    ev_irq = 1'b1;
    step();
    ev_irq = 1'b0;
    step();
    expect_restore_is("interrupt over mark", RK_INTERRUPT, committed_slot, load - 1);
    if (rcv_rob_mark_rs.valid) fail("mark beside an interrupt");
    settle(3);
  endtask

  // Directed: a bound branch and a replay bound to the same checkpoint, in both age orders
  task automatic test_bound_replay();
    longint bound;
    longint load;
    int slot;
    $display("directed: bound branch against a replay on the same checkpoint");
    void'(alloc(K_BRANCH));
    slot = last_slot;
    load = alloc(K_LOAD);
    bound = alloc(K_BOUND);
    ev_resolve[1] = resolution(bound, 1'b1);
    ev_violation = '{valid: 1'b1, rob: id_of(load), precise: 1'b0};
    step();
    step_expect("older load", 1'b1, RK_REPLAY, slot);
    settle(2);

    void'(alloc(K_BRANCH));
    slot = last_slot;
    bound = alloc(K_BOUND);
    load = alloc(K_LOAD);
    ev_resolve[0] = resolution(bound, 1'b1);
    ev_violation = '{valid: 1'b1, rob: id_of(load), precise: 1'b0};
    step();
    step_expect("older bound branch", 1'b1, RK_BOUND, slot);
    if (rcv_all_restore_rs.flush_rob != id_of(slot_seq[slot] + 1))
      fail("bound branch flush id wrong");
    expect_flush_branch("bound branch over replay", bound, ev_ftag_of(bound));
    settle(2);
  endtask

  // Directed: a bound branch on the committed checkpoint, out of and in precise mode
  task automatic test_bound_committed();
    longint bound;
    longint fault;
    longint own;
    $display("directed: bound branch on the committed checkpoint");
    empty_rob(3);
    void'(alloc(K_OTHER));
    bound = alloc(K_BOUND);
    void'(alloc(K_OTHER));
    ev_resolve[1] = resolution(bound, 1'b1);
    step();
    step_expect("committed, normal mode", 1'b1, RK_BOUND, committed_slot);
    if (rcv_all_restore_rs.retire_map) fail("retirement map restored outside precise mode");
    if (rcv_all_restore_rs.flush_rob != rob_all_head_rt) fail("committed bound flush not at head");
    expect_flush_branch("committed, normal mode", bound, ev_ftag_of(bound));
    settle(2);

    // Enter precise mode, then retire one micro-op ahead of the bound branch
    empty_rob(4);
    void'(alloc(K_OTHER));
    fault = alloc(K_OTHER);
    ev_exc = '{valid: 1'b1, rob: id_of(fault), cause: 6'd7, ftag: 40'h777, at_head: 1'b0, replay: 1'b0};
    step_expect("exception for precise mode", 1'b1, RK_EXCEPTION);
    step();
    if (!rcv_all_precise_rt) fail("precise mode not entered");
    void'(alloc(K_OTHER));
    bound = alloc(K_BOUND);
    own = alloc(K_BRANCH);
    step();
    ev_retire = 1;
    step(1'b1);
    ev_resolve[0] = resolution(own, 1'b1);
    ev_resolve[1] = resolution(bound, 1'b1);
    step();
    step_expect("committed, precise mode", 1'b1, RK_BOUND);
    if (!rcv_all_restore_rs.retire_map) fail("precise bound restore must use the retirement map");
    if (rcv_all_restore_rs.flush_rob != id_of(bound)) fail("precise bound flush not at the head");
    expect_flush_branch("committed, precise mode", bound, ev_ftag_of(bound));
    if (!rcv_all_precise_rt) fail("precise mode left by a bound-branch restore");

    // Leave precise mode through a trap at the head
    empty_rob(2);
    fault = alloc(K_OTHER);
    ev_exc = '{valid: 1'b1, rob: id_of(fault), cause: 6'd3, ftag: 40'h3, at_head: 1'b1, replay: 1'b0};
    step_expect("trap", 1'b1, RK_TRAP);
    settle(2);
    if (rcv_all_precise_rt) fail("precise mode not left");
  endtask

  // Directed: a bound branch on the committed checkpoint against an exception
  task automatic test_bound_exception();
    longint bound;
    longint fault;
    longint load;
    $display("directed: bound branch against an exception");

    // Older branch squashes the exception on its wrong path
    empty_rob(5);
    void'(alloc(K_OTHER));
    bound = alloc(K_BOUND);
    fault = alloc(K_OTHER);
    ev_resolve[0] = resolution(bound, 1'b1);
    step();
    ev_exc = '{valid: 1'b1, rob: id_of(fault), cause: 6'd4, ftag: 40'h44, at_head: 1'b0, replay: 1'b0};
    step_expect("older bound branch", 1'b1, RK_BOUND, committed_slot);
    if (rcv_all_precise_rt) fail("precise mode entered for a squashed exception");
    settle(2);
    if (rcv_all_precise_rt) fail("precise mode entered for a squashed exception");

    // Older exception wins and enters precise mode
    empty_rob(5);
    fault = alloc(K_OTHER);
    bound = alloc(K_BOUND);
    ev_resolve[1] = resolution(bound, 1'b1);
    step();
    ev_exc = '{valid: 1'b1, rob: id_of(fault), cause: 6'd4, ftag: 40'h45, at_head: 1'b0, replay: 1'b0};
    step_expect("older exception", 1'b1, RK_EXCEPTION, committed_slot);
    step();
    if (!rcv_all_precise_rt) fail("precise mode not entered");
    empty_rob(2);
    fault = alloc(K_OTHER);
    ev_exc = '{valid: 1'b1, rob: id_of(fault), cause: 6'd3, ftag: 40'h3, at_head: 1'b1, replay: 1'b0};
    step_expect("trap after exception", 1'b1, RK_TRAP);
    settle(2);

    // A bound branch on a live checkpoint loses to a younger exception
    empty_rob(5);
    void'(alloc(K_BRANCH));
    bound = alloc(K_BOUND);
    fault = alloc(K_OTHER);
    ev_resolve[0] = resolution(bound, 1'b1);
    step();
    ev_exc = '{valid: 1'b1, rob: id_of(fault), cause: 6'd4, ftag: 40'h46, at_head: 1'b0, replay: 1'b0};
    step_expect("live bound branch", 1'b1, RK_EXCEPTION, committed_slot);
    step();
    empty_rob(2);
    fault = alloc(K_OTHER);
    ev_exc = '{valid: 1'b1, rob: id_of(fault), cause: 6'd3, ftag: 40'h3, at_head: 1'b1, replay: 1'b0};
    step_expect("trap after exception", 1'b1, RK_TRAP);
    settle(2);

    // A replay on the committed checkpoint follows the same rule
    empty_rob(5);
    load = alloc(K_LOAD);
    fault = alloc(K_OTHER);
    ev_violation = '{valid: 1'b1, rob: id_of(load), precise: 1'b0};
    step();
    ev_exc = '{valid: 1'b1, rob: id_of(fault), cause: 6'd4, ftag: 40'h47, at_head: 1'b0, replay: 1'b0};
    step_expect("older committed replay", 1'b1, RK_REPLAY, committed_slot);
    settle(2);
  endtask

  // Fill the ROB model to its size with loads and plain micro-ops, the youngest of the given kind
  function automatic longint fill_rob(int youngest_kind);
    while (rob_q.size() < ROB_SIZE - 1) begin
      void'(alloc($urandom_range(0, 3) == 0 ? K_LOAD : K_OTHER));
    end
    return alloc(youngest_kind);
  endfunction

  // Directed: a full ROB whose youngest branch mispredicts. Its flush id is the head's index
  // with the other wrap bit, so in the flush cycle a request of the head is still taken and
  // the head is not flushed.
  task automatic test_full_rob();
    string name;
    longint head;
    longint youngest;
    int head_kind;
    int head_slot;
    int youngest_slot;
    rob_id_t flush;
    $display("directed: requests of the head after a full-ROB mispredict");
    ev_busy = 1'b0;
    for (int c = 0; c < 4; c++) begin
      name = c == 0 ? "head branch" : c == 1 ? "head violation" : c == 2 ? "head exception" :
          "interrupt";
      head_kind = c == 0 ? K_BRANCH : c == 1 ? K_LOAD : K_OTHER;

      // Fill the ROB, the youngest entry a branch with its own checkpoint
      if (rcv_all_precise_rt) fail({name, ": precise mode still on from an earlier case"});
      empty_rob(3 + c);
      head = alloc(head_kind);
      head_slot = last_slot;
      youngest = fill_rob(K_BRANCH);
      youngest_slot = last_slot;
      flush = id_of(head);
      flush.wrap = ~flush.wrap;

      // Resolve the youngest branch, then present the head's request in the restore cycle
      ev_resolve[0] = resolution(youngest, 1'b1);
      step();
      if (c == 0) ev_resolve[1] = resolution(head, 1'b1);
      if (c == 1) ev_violation = '{valid: 1'b1, rob: id_of(head), precise: 1'b0};
      if (c == 3) ev_irq = 1'b1;
      step();
      expect_restore_is({name, ", full-ROB mispredict"}, RK_MISPREDICT, youngest_slot,
                        youngest + 1);
      if (rcv_all_restore_rs.flush_rob != flush) fail({name, ": flush id is not a ROB ahead"});

      // Flush cycle: the head's request restores and the head is not taken as flushed
      if (c == 2) begin
        ev_exc = '{valid: 1'b1, rob: id_of(head), cause: 6'd5, ftag: 40'h224, at_head: 1'b1,
                   replay: 1'b0};
      end
      step();
      ev_irq = 1'b0;
      if (u_dut.head_flushed_rs) fail({name, ": head taken as flushed"});
      case (c)
        0: expect_restore_is(name, RK_MISPREDICT, head_slot, head + 1);
        1: expect_restore_is(name, RK_REPLAY, committed_slot, head);
        2: expect_restore_is(name, RK_EXCEPTION, committed_slot, head);
        default: expect_restore_is(name, RK_INTERRUPT, committed_slot, head);
      endcase
      settle(2);

      // Leave precise mode through a trap at the head
      if (c == 2) begin
        if (!rcv_all_precise_rt) fail({name, ": precise mode not entered"});
        empty_rob(2);
        head = alloc(K_OTHER);
        ev_exc = '{valid: 1'b1, rob: id_of(head), cause: 6'd3, ftag: 40'h3, at_head: 1'b1,
                   replay: 1'b0};
        step_expect("trap after the head exception", 1'b1, RK_TRAP);
        settle(2);
      end
    end
  endtask

  // Directed: a bound branch whose checkpoint owner retired after the branch was renamed, in a
  // full ROB. The owner is one behind the head, so its id has the index of the youngest micro-op
  // and the other wrap bit, and rob_older() orders the two in neither direction.
  task automatic test_full_rob_retired_point();
    string name;
    longint owner;
    longint head;
    longint bound;
    longint youngest;
    int owner_slot;
    rob_id_t point;
    rob_id_t last;
    int port;
    $display("directed: retired bound point a full ROB behind the youngest micro-op");
    ev_busy = 1'b0;
    for (int c = 0; c < 4; c++) begin
      port = c < 2 ? 1 - c : c - 2;
      name = c < 2 ? $sformatf("youngest branch on port %0d, bound branch on port %0d", 1 - port,
                               port) :
          $sformatf("precise report on the youngest load, bound branch on port %0d", port);
      if (rcv_all_precise_rt) fail({name, ": precise mode still on from an earlier case"});

      // Place the owner at index 9 with wrap 0, so the head is 0/10 once it retires
      empty_rob(3);
      tail_seq += (2 * ROB_SIZE + 9 - tail_seq % (2 * ROB_SIZE)) % (2 * ROB_SIZE);
      owner = alloc(K_BRANCH);
      owner_slot = last_slot;
      head = alloc(K_OTHER);
      void'(alloc(K_OTHER));
      bound = alloc(K_BOUND);

      // Retire the owner, which makes its slot the committed one
      ev_retire = 1;
      step(1'b1);
      if (committed_slot != owner_slot || rob_q[0].seq != head) begin
        fail({name, ": checkpoint owner did not retire"});
      end

      // Fill the ROB behind the bound branch
      youngest = fill_rob(c < 2 ? K_BRANCH : K_LOAD);
      point = id_of(owner);
      last = id_of(youngest);
      if (rob_q.size() != ROB_SIZE || point != rob_id_t'{wrap: 1'b0, idx: ROB_W'(9)} ||
          last != rob_id_t'{wrap: 1'b1, idx: ROB_W'(9)}) begin
        fail({name, ": ROB model is not full from 0/10 to 1/9"});
      end

      // Check that the report alone marks the load
      if (c >= 2) begin
        ev_violation = '{valid: 1'b1, rob: last, precise: 1'b1};
        step();
        step();
        if (rcv_all_restore_rs.valid) fail({name, ": precise report alone restored"});
        if (!rcv_rob_mark_rs.valid || rcv_rob_mark_rs.rob != last) begin
          fail({name, ": precise report alone did not mark the load"});
        end
        settle(1);
      end

      // Present the bound branch with the youngest branch or with the report on the youngest load
      ev_resolve[port] = resolution(bound, 1'b1);
      if (c < 2) begin
        ev_resolve[1-port] = resolution(youngest, 1'b1);
      end else begin
        ev_violation = '{valid: 1'b1, rob: last, precise: 1'b1};
      end
      if (!ev_resolve[port].bound || ev_resolve[port].bound_pt.committed ||
          ev_resolve[port].bound_pt.rob != point) begin
        fail({name, ": bound branch does not carry the retired owner"});
      end
      step();
      step();
      expect_restore_is(name, RK_BOUND, owner_slot, head);
      if (rcv_rob_mark_rs.valid) fail({name, ": mark of a load that the bound restore flushes"});
      expect_flush_branch(name, bound, ev_ftag_of(bound));
      settle(2);
    end
  endtask

  // Random traffic against the model
  task automatic random_traffic(int cycles);
    for (int n = 0; n < cycles; n++) begin
      // Allocate, except right after a restore
      if (since_restore >= 2 && rob_q.size() < 64) begin
        int count;
        count = $urandom_range(0, 4);
        for (int a = 0; a < count; a++) begin
          int roll;
          int kind;
          roll = $urandom_range(0, 99);
          kind = roll < 13 ? K_BRANCH : roll < 18 ? K_BOUND : roll < 40 ? K_LOAD :
              roll < 42 ? K_SYS : K_OTHER;
          if (kind == K_BRANCH && live_slots() >= SLOTS - 3) kind = K_BOUND;
          if (kind == K_SYS && live_slots() >= SLOTS - 3) kind = K_OTHER;
          void'(alloc(kind));
        end
      end

      // Present events for micro-ops in the ROB model, pinned so they do not retire early
      if (rob_q.size() > 0) begin
        for (int b = 0; b < NUM_BRANCH_PORTS; b++) begin
          int index;
          index = $urandom_range(0, rob_q.size() - 1);
          // A branch presents one resolution, so the ports never name the same one
          if (rob_q[index].kind inside {K_BRANCH, K_BOUND} && $urandom_range(0, 99) < 25 &&
              !(b == 1 && ev_resolve[0].valid && ev_resolve[0].rob == id_of(rob_q[index].seq))) begin
            ev_resolve[b] = resolution(rob_q[index].seq, 1'($urandom_range(0, 99) < 40));
            rob_q[index].pinned = cycle_count + 3;
          end
        end
        begin
          int index;
          index = $urandom_range(0, rob_q.size() - 1);
          if (rob_q[index].kind == K_LOAD && $urandom_range(0, 99) < 10) begin
            ev_violation = '{
                valid: 1'b1,
                rob: id_of(rob_q[index].seq),
                precise: 1'($urandom_range(0, 99) < 20) && !(m_precise && index == 0)
            };
            rob_q[index].pinned = cycle_count + 3;
          end
        end
        if ($urandom_range(0, 99) < 3) begin
          int index;
          index = $urandom_range(0, rob_q.size() > 4 ? 4 : rob_q.size() - 1);
          ev_exc = '{
              valid: 1'b1,
              rob: id_of(rob_q[index].seq),
              cause: CAUSE_W'($urandom()),
              ftag: {$urandom(), $urandom()},
              at_head: index == 0,
              replay: rob_q[index].marked
          };
        end

        // Offer a marked load at the head, as the ROB does in either mode
        if (rob_q[0].marked && $urandom_range(0, 99) < 50) begin
          ev_exc = '{
              valid: 1'b1,
              rob: id_of(rob_q[0].seq),
              cause: '0,
              ftag: rob_q[0].ftag,
              at_head: 1'b1,
              replay: 1'b1
          };
        end
        if (rob_q[0].kind == K_SYS && !m_inflight && $urandom_range(0, 99) < 30) begin
          ev_issue = 1'b1;
        end
      end
      if (ev_irq ? $urandom_range(0, 99) < 30 : $urandom_range(0, 999) < 5) ev_irq = ~ev_irq;
      ev_busy   = $urandom_range(0, 99) < 30;
      ev_retire = $urandom_range(0, 3);
      step(1'b1, m_inflight);
      if (cycle_count % 10000 == 0) begin
        $display("cycle %0d: %0d restores, %0d errors", cycle_count, restore_count, error_count);
      end
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_spk_recover: seed %0d", seed);

    reset_world();
    clear_events();
    ev_irq = 0;
    ev_busy = 0;
    m_resolve = '{default: '{default: 0}};
    m_violation = '{default: 0};
    m_irq = 0;
    m_serial = 0;
    m_inflight = 0;
    m_precise = 0;
    m_order = 0;
    m_order_slot = 0;
    m_prev_valid = 0;
    since_restore = 2;
    m_expect_flush = '{kind: RK_MISPREDICT, default: 0};
    m_expect_trap = '{kind: RK_MISPREDICT, default: 0};
    last_win = '{kind: RK_MISPREDICT, default: 0};
    drive_events();
    drive_state();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    test_two_mispredicts();
    test_same_checkpoint();
    test_flushed_ignored();
    test_interrupt_gates();
    test_precise_trap();
    test_bound_own_checkpoint();
    test_bound_replay();
    test_bound_committed();
    test_bound_exception();
    test_rule_pairs();
    test_next_cycle();
    test_precise_mark();
    test_precise_report();
    test_full_rob();
    test_full_rob_retired_point();
    $display("directed tests done at cycle %0d, %0d errors", cycle_count, error_count);

    random_traffic(RANDOM_CYCLES);
    $display("restores by kind: mispredict %0d bound %0d replay %0d exception %0d",
             kind_count[RK_MISPREDICT], kind_count[RK_BOUND], kind_count[RK_REPLAY],
             kind_count[RK_EXCEPTION]);
    $display("restores by kind: interrupt %0d serial %0d trap %0d", kind_count[RK_INTERRUPT],
             kind_count[RK_SERIAL], kind_count[RK_TRAP]);

    foreach (kind_count[k]) begin
      if (kind_count[k] == 0) fail($sformatf("no restore of kind %0d in the run", k));
    end
    $display("load order mode: %0d replays set it, %0d region commits ended it", count_order,
             count_order_end);
    if (count_order == 0 || count_order_end == 0) fail("load order mode never set or never ended");
    $display("precise mode: %0d loads marked, %0d replayed at the head", count_mark,
             count_head_replay);
    if (count_mark == 0 || count_head_replay == 0) fail("no load marked or replayed at the head");
    $display("precise reports: %0d loads marked outside precise mode, %0d offers restored",
             count_mark_outside, count_marked_exception);
    if (count_mark_outside == 0 || count_marked_exception == 0) begin
      fail("no precise report marked a load or no marked offer restored");
    end
    if (error_count != 0) begin
      $display("TEST FAILED: %0d mismatches", error_count);
      $fatal(1, "tb_spk_recover failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
