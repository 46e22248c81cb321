// Spantik-PRF issue queue and bypass testbench

`timescale 1ns / 1ps

module tb_spk_iq;
  import spk_pkg::*;

  localparam int RING = 4096;
  localparam int WIN = 64;
  localparam int NEVER = 32'h3fff_ffff;
  localparam int PAIR_ENTRIES = 32;
  localparam int STORE_ENTRIES = 16;
  localparam int PEND_MAX = 8;
  localparam int WINDOW_MAX = 190;
  localparam int RECENT_MAX = 12;
  localparam int PHASE_CYCLES = 1500;
  localparam int DRAIN_CYCLES = 400;
  localparam int REPORT_CYCLES = 2000;
  localparam int MAX_ERRORS = 10;
  localparam int REPLAY_PCT = 40;
  localparam int ORDER_MIN = 20;
  localparam int ORDER_SPAN = 120;
  localparam int DIV_CYCLES = 20;
  localparam int DIV_LOW_PER_MILLE = 3;
  localparam int DIV_LOW_MIN = 40;
  localparam int DIV_LOW_SPAN = 160;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design signals, by queue and by port
  iq_write_t [    NUM_QUEUES-1:0][MAX_IQ_WRITES-1:0] dsp_iq_write_ds;
  logic      [    NUM_QUEUES-1:0][     IQ_OCC_W-1:0] iq_dsp_count_ds;
  logic      [    NUM_QUEUES-1:0]                    iq_serial_issued_is;
  wake_t     [     NUM_BUSES-1:0]                    iq_all_wake_is;
  wake_t     [     NUM_PORTS-1:0]                    iq_wake_is;
  select_t   [     NUM_PORTS-1:0]                    iq_prf_select_is;
  pl_uop_t   [     NUM_PORTS-1:0]                    iq_byp_uop_pl;
  logic      [     NUM_PORTS-1:0]                    exe_iq_ready_is;
  logic      [     NUM_PORTS-1:0]                    exe_iq_div_ready_is;
  logic      [     NUM_BANKS-1:0][       ROOM_W-1:0] int_room_wb;
  logic      [     NUM_BANKS-1:0][       ROOM_W-1:0] fp_room_wb;
  rob_id_t                                           rob_all_head_rt;
  rob_id_t                                           rob_all_scan_rt;
  logic                                              rcv_iq_order_rt;
  restore_t                                          rcv_all_restore_rs;
  result_t   [ NUM_INT_BUSES-1:0]                    exe_int_result;
  result_t   [  NUM_FP_BUSES-1:0]                    exe_fp_result;
  result_t   [ NUM_INT_BUSES-1:0]                    byp_all_int_wb;
  result_t   [  NUM_FP_BUSES-1:0]                    byp_all_fp_wb;
  logic      [     NUM_PORTS-1:0]                    byp_exe_valid_ex;
  iss_uop_t  [     NUM_PORTS-1:0]                    byp_exe_uop_ex;
  cancel_t   [NUM_LOAD_PORTS-1:0]                    lsu_cancel_ex;
  logic      [NUM_LOAD_PORTS-1:0]                    byp_all_cancel_is;
  logic      [     NUM_PORTS-1:0]                    byp_exe_kill_ex;

  // Five queues, wired to their ports as in the top level
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_iq
    localparam queue_e QUEUE = queue_e'(queue);
    localparam int PICKS = int'(queue_picks(QUEUE));
    localparam int WRITES = int'(queue_writes(QUEUE));

    logic    [PICKS-1:0] ready_is;
    logic    [PICKS-1:0] div_ready_is;
    wake_t   [PICKS-1:0] wake_is;
    select_t [PICKS-1:0] select_is;
    pl_uop_t [PICKS-1:0] uop_pl;

    for (genvar pick = 0; pick < PICKS; pick++) begin : g_pick
      localparam port_e PORT = queue_port(QUEUE, pick);
      assign ready_is[pick]         = exe_iq_ready_is[PORT];
      assign div_ready_is[pick]     = exe_iq_div_ready_is[PORT];
      assign iq_wake_is[PORT]       = wake_is[pick];
      assign iq_prf_select_is[PORT] = select_is[pick];
      assign iq_byp_uop_pl[PORT]    = uop_pl[pick];
    end

    spk_iq #(
        .CFG  (CFG_SERVER),
        .QUEUE(QUEUE)
    ) u_iq (
        .clk                (clk),
        .rst_n              (rst_n),
        .dsp_iq_write_ds    (dsp_iq_write_ds[queue][WRITES-1:0]),
        .iq_dsp_count_ds    (iq_dsp_count_ds[queue]),
        .iq_all_wake_is     (iq_all_wake_is),
        .iq_wake_is         (wake_is),
        .byp_all_int_wb     (byp_all_int_wb),
        .byp_all_fp_wb      (byp_all_fp_wb),
        .byp_all_cancel_is  (byp_all_cancel_is),
        .exe_iq_ready_is    (ready_is),
        .exe_iq_div_ready_is(div_ready_is),
        .prf_iq_int_room_wb (int_room_wb),
        .prf_iq_fp_room_wb  (fp_room_wb),
        .rob_all_head_rt    (rob_all_head_rt),
        .rob_iq_drained_rt  (1'b1),
        .rob_all_scan_rt    (rob_all_scan_rt),
        .rcv_iq_order_rt    (rcv_iq_order_rt),
        .iq_prf_select_is   (select_is),
        .iq_byp_uop_pl      (uop_pl),
        .iq_serial_issued_is(iq_serial_issued_is[queue]),
        .rcv_all_restore_rs (rcv_all_restore_rs)
    );
  end

  // Broadcasts by bus, wired as in the top level
  always_comb begin
    iq_all_wake_is = '0;
    iq_all_wake_is[0] = iq_wake_is[PORT_I0];
    iq_all_wake_is[1] = iq_wake_is[PORT_I1];
    iq_all_wake_is[2] = iq_wake_is[PORT_I2];
    iq_all_wake_is[3] = iq_wake_is[PORT_I3];
    iq_all_wake_is[NUM_INT_BUSES+0] = iq_wake_is[PORT_F0];
    iq_all_wake_is[NUM_INT_BUSES+1] = iq_wake_is[PORT_F1];
    for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
      if (iq_wake_is[int'(PORT_L0)+l].tag.rclass == RC_FP) begin
        iq_all_wake_is[NUM_INT_BUSES+2+l] = iq_wake_is[int'(PORT_L0)+l];
      end else begin
        iq_all_wake_is[4+l] = iq_wake_is[int'(PORT_L0)+l];
      end
    end
  end

  // History outputs of the bypass, which no queue reads
  hist_tag_t [MAX_HIST_DEPTH-1:0][NUM_BUSES-1:0] byp_hist_rn2;
  logic [DEC_WIDTH-1:0][NUM_SRC-1:0][XLEN-1:0] byp_hist_value_rr;

  spk_bypass #(
      .CFG(CFG_SERVER)
  ) u_bypass (
      .clk               (clk),
      .rst_n             (rst_n),
      .exe_byp_int_result(exe_int_result),
      .exe_byp_fp_result (exe_fp_result),
      .byp_all_int_wb    (byp_all_int_wb),
      .byp_all_fp_wb     (byp_all_fp_wb),
      .byp_arb_hist_rn2  (byp_hist_rn2),
      .arb_byp_route_rr  ('0),
      .byp_dsp_value_rr  (byp_hist_value_rr),
      .iq_byp_uop_pl     (iq_byp_uop_pl),
      .byp_exe_valid_ex  (byp_exe_valid_ex),
      .byp_exe_uop_ex    (byp_exe_uop_ex),
      .lsu_byp_cancel_ex (lsu_cancel_ex),
      .byp_all_cancel_is (byp_all_cancel_is),
      .byp_exe_kill_ex   (byp_exe_kill_ex),
      .rcv_all_restore_rs(rcv_all_restore_rs)
  );

  // Micro-op records of the model, indexed by sequence number in a ring
  typedef struct {
    int seq;
    rob_id_t rob;
    uclass_e uclass;
    int queue;
    int port;
    ptag_t dst;
    logic [FUNC_W-1:0] func;
    logic [IMM_W-1:0] imm;
    logic [FTAG_W-1:0] ftag;
    logic [LQ_W-1:0] lq;
    logic [SQ_W-1:0] sq;
    ptag_t src_tag[NUM_SRC];
    int src_prod[NUM_SRC];
    logic [XLEN-1:0] src_value[NUM_SRC];
    bit src_captured[NUM_SRC];
    logic [XLEN-1:0] result;
    logic [FFLAGS_W-1:0] fflags;
    int lat;
    int bus;
    int write_cycle;
    int sel_cycle;
    int bus_cycle;
    int flush_cycle;
    int var_ready;
    bit miss;
    int ev_cycle;
    bit [5:0] ev_roots;
    int ev_poison;
    bit held;
    int hold_until;
    int hold_poison;
    bit was_killed;
    bit flushed;
    bit completed;
    bit in_recent;
    bit holds_refs;
    int refs;
  } rec_t;

  rec_t rec[RING];

  // Model state
  int cycle;
  int errors;
  int next_seq;
  rob_id_t next_rob;
  int inflight[$];
  int pend[$];
  int queue[NUM_QUEUES][$];
  int var_pend[$];
  int recent_int[$];
  int recent_fp[$];
  int int_owner[256];
  int fp_owner[256];
  int int_free[$];
  int fp_free[$];

  bit exe_ready_prev[NUM_PORTS];
  bit exe_ready_now[NUM_PORTS];
  int count_start[NUM_QUEUES];
  int sel_now[NUM_PORTS];
  int sel_prev[NUM_PORTS];
  int bus_seq[NUM_BUSES][WIN];
  int bus_cyc[NUM_BUSES][WIN];
  int bus_release[NUM_BUSES][WIN];
  bit bus_dead[NUM_BUSES][WIN];
  int issue_seq[NUM_PORTS][WIN];
  int issue_cyc[NUM_PORTS][WIN];
  bit issue_kill[NUM_PORTS][WIN];
  int wake_seq[NUM_PORTS][WIN];
  int wake_cyc[NUM_PORTS][WIN];
  bit [5:0] wake_roots[NUM_PORTS][WIN];
  int miss_cyc[NUM_LOAD_PORTS][WIN];
  int cancel_seq[NUM_LOAD_PORTS][WIN];
  int cancel_cyc[NUM_LOAD_PORTS][WIN];
  int live_seq[NUM_BUSES];
  bit live_zombie[NUM_BUSES];
  int held_seq[NUM_BUSES];
  int div_unit_seq[NUM_PORTS];
  int div_low_until[NUM_PORTS];
  int div_sel_cycle[NUM_PORTS];
  bit div_ready_prev[NUM_PORTS];
  int fair_limit[NUM_PORTS];
  int fair_next[NUM_PORTS];
  int fair_stalled[NUM_PORTS][$];
  int write_queue[$];
  int write_seq[$];
  bit restore_now;
  int restore_seq;
  bit order_now;
  bit order_prev;
  int order_until;
  rob_id_t scan_prev;

  // Stimulus mode
  int mode;
  int ready_pct;
  int room_low_pct;
  int dispatch_pct;
  int dep_pct;
  int restore_per_mille;
  int miss_pct;
  int stall_queue;
  bit draining;

  // Coverage counts
  int cov_b2b;
  int cov_live;
  int cov_held;
  int cov_capture_is;
  int cov_payload;
  int cov_snoop;
  int cov_write1;
  int cov_write2;
  int cov_room_block;
  int cov_bus_block;
  int cov_ready_block;
  int cov_serial;
  int cov_serial_wait;
  int cov_restore;
  int cov_restore_kept;
  int cov_zombie;
  int cov_full[NUM_QUEUES];
  int cov_load_to_use;
  int cov_cancel_waiting;
  int cov_cancel_snoop;
  int cov_kill;
  int cov_kill_grandchild;
  int cov_reissue;
  int cov_shadow_leave;
  int cov_cancel_restore;
  int cov_cancel_squashed;
  int cov_cancel_sent;
  int cov_order_wait;
  int cov_order_load;
  int cov_order_other;
  int cov_both_picks;
  int cov_second_pick;
  int cov_rank_split;
  int cov_divider_wait;
  int cov_divider_flush;
  int cov_divider_kill;
  int cov_divide_window;
  int cov_divide_low;
  int cov_fair_hold;
  int cov_fair_served;
  int cov_four_writes;
  int selected_total;
  int issued_total;

  function automatic int rnd(int n);
    return int'($urandom % n);
  endfunction

  function automatic logic [XLEN-1:0] rnd64();
    return {$urandom, $urandom};
  endfunction

  function automatic int slot(int seq);
    return seq % RING;
  endfunction

  // Writer ranks, port classes and queues from the architecture tables
  function automatic int int_rank(int port);
    case (port)
      PORT_I0: return 1;
      PORT_I1: return 2;
      PORT_I2: return 3;
      PORT_I3: return 4;
      PORT_L0: return 5;
      PORT_L1: return 6;
      default: return 0;
    endcase
  endfunction

  function automatic int fp_rank(int port);
    case (port)
      PORT_F0: return 1;
      PORT_F1: return 2;
      PORT_L0: return 3;
      PORT_L1: return 4;
      default: return 0;
    endcase
  endfunction

  function automatic bit executes(int port, uclass_e uclass);
    case (port)
      PORT_I0: return uclass inside {UC_ALU, UC_BRANCH, UC_JAL, UC_JALR, UC_SYS};
      PORT_I1: return uclass inside {UC_ALU, UC_BRANCH, UC_JAL, UC_JALR};
      PORT_I2: return uclass == UC_ALU;
      PORT_I3: return uclass inside {UC_ALU, UC_MUL, UC_DIV, UC_F2I};
      PORT_L0, PORT_L1: return uclass == UC_LOAD;
      PORT_S0: return uclass == UC_STORE;
      PORT_F0: return uclass == UC_FPU;
      PORT_F1: return uclass inside {UC_FPU, UC_FDIV};
      default: return 1'b0;
    endcase
  endfunction

  function automatic int picks_of(int q);
    return (q == Q_ST) ? 1 : 2;
  endfunction

  function automatic int port_of(int q, int pick);
    case (q)
      Q_IA: return (pick == 0) ? PORT_I0 : PORT_I1;
      Q_IB: return (pick == 0) ? PORT_I2 : PORT_I3;
      Q_LD: return (pick == 0) ? PORT_L0 : PORT_L1;
      Q_FP: return (pick == 0) ? PORT_F0 : PORT_F1;
      default: return PORT_S0;
    endcase
  endfunction

  function automatic int entries_of(int q);
    return (q == Q_ST) ? STORE_ENTRIES : PAIR_ENTRIES;
  endfunction

  function automatic int writes_of(int q);
    return (q == Q_ST) ? 2 : 4;
  endfunction

  // Fixed latency from the interface class table, zero for variable
  function automatic int latency_of(uclass_e uclass);
    case (uclass)
      UC_ALU, UC_BRANCH, UC_JAL, UC_JALR, UC_SYS: return 1;
      UC_MUL: return 3;
      UC_F2I: return 2;
      UC_FPU: return 4;
      UC_LOAD: return 3;
      default: return 0;
    endcase
  endfunction

  function automatic bit broadcasts(int port);
    return port != PORT_S0;
  endfunction

  function automatic bit is_divide(uclass_e uclass);
    return uclass inside {UC_DIV, UC_FDIV};
  endfunction

  // Result bus of a micro-op: integer buses 0 to 5, FP buses at 6 to 9
  function automatic int bus_of(int port, ptag_t dst, uclass_e uclass);
    if (uclass == UC_STORE) return -1;
    case (port)
      PORT_I0, PORT_I1, PORT_I2, PORT_I3: return port;
      PORT_L0: return (dst.rclass == RC_FP) ? NUM_INT_BUSES + 2 : 4;
      PORT_L1: return (dst.rclass == RC_FP) ? NUM_INT_BUSES + 3 : 5;
      PORT_F0: return NUM_INT_BUSES + 0;
      PORT_F1: return NUM_INT_BUSES + 1;
      default: return -1;
    endcase
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED: %0d errors, first shown above", errors);
      $fatal(1, "tb_spk_iq failed");
    end
  endfunction

  // Pick a class and the queue that takes it
  function automatic uclass_e pick_class();
    int roll = rnd(100);

    // Feed the stalled queue so that it fills
    if (stall_queue >= 0 && rnd(100) < 25) begin
      case (stall_queue)
        Q_IA: return UC_BRANCH;
        Q_IB: return UC_MUL;
        Q_LD: return UC_LOAD;
        Q_FP: return UC_FPU;
        default: return UC_STORE;
      endcase
    end
    if (mode == 3) begin
      if (roll < 70) return UC_ALU;
      if (roll < 80) return UC_MUL;
      if (roll < 90) return UC_F2I;
      return UC_FPU;
    end
    if (mode == 4) begin
      if (roll < 45) return UC_ALU;
      if (roll < 70) return UC_LOAD;
      if (roll < 76) return UC_MUL;
      if (roll < 82) return UC_F2I;
      if (roll < 88) return UC_STORE;
      if (roll < 92) return UC_BRANCH;
      return UC_FPU;
    end
    if (mode == 5) begin
      if (roll < 30) return UC_ALU;
      if (roll < 45) return UC_DIV;
      if (roll < 50) return UC_MUL;
      if (roll < 60) return UC_FDIV;
      if (roll < 75) return UC_FPU;
      return UC_LOAD;
    end
    if (roll < 38) return UC_ALU;
    if (roll < 43) return UC_BRANCH;
    if (roll < 45) return UC_JAL;
    if (roll < 46) return UC_JALR;
    if (roll < 48) return UC_SYS;
    if (roll < 54) return UC_MUL;
    if (roll < 56) return UC_DIV;
    if (roll < 60) return UC_F2I;
    if (roll < 71) return UC_LOAD;
    if (roll < 77) return UC_STORE;
    if (roll < 94) return UC_FPU;
    return UC_FDIV;
  endfunction

  function automatic int pick_queue(uclass_e uclass);
    case (uclass)
      UC_ALU: return (rnd(2) == 0) ? Q_IA : Q_IB;
      UC_BRANCH, UC_JAL, UC_JALR, UC_SYS: return Q_IA;
      UC_MUL, UC_DIV, UC_F2I: return Q_IB;
      UC_LOAD: return Q_LD;
      UC_STORE: return Q_ST;
      default: return Q_FP;
    endcase
  endfunction

  // Class of destination and of each source
  function automatic rclass_e dst_class(uclass_e uclass);
    case (uclass)
      UC_ALU: return (rnd(10) == 0) ? RC_NONE : RC_INT;
      UC_BRANCH, UC_STORE: return RC_NONE;
      UC_SYS: return (rnd(2) == 0) ? RC_NONE : RC_INT;
      UC_LOAD: return (rnd(10) < 3) ? RC_FP : RC_INT;
      UC_FPU, UC_FDIV: return RC_FP;
      default: return RC_INT;
    endcase
  endfunction

  function automatic rclass_e src_class(uclass_e uclass, int k);
    case (uclass)
      UC_ALU: return (k == 0) ? RC_INT : (k == 1 && rnd(10) < 7) ? RC_INT : RC_NONE;
      UC_BRANCH, UC_MUL, UC_DIV: return (k < 2) ? RC_INT : RC_NONE;
      UC_JAL: return RC_NONE;
      UC_JALR, UC_SYS, UC_LOAD: return (k == 0) ? RC_INT : RC_NONE;
      UC_F2I: return (k == 0 || (k == 1 && rnd(2) == 0)) ? RC_FP : RC_NONE;
      UC_STORE: return (k == 0) ? RC_INT : (k == 1) ? ((rnd(2) == 0) ? RC_FP : RC_INT) : RC_NONE;
      UC_FPU: begin
        if (k == 0) return (rnd(10) == 0) ? RC_INT : RC_FP;
        if (k == 1) return RC_FP;
        return (rnd(10) < 3) ? RC_FP : RC_NONE;
      end
      UC_FDIV: return (k < 2) ? RC_FP : RC_NONE;
      default: return RC_NONE;
    endcase
  endfunction

  // Create the next micro-op in program order
  function automatic bit create_uop();
    int s;
    rec_t r;
    rclass_e dclass;
    r.seq = next_seq;
    r.rob = next_rob;
    r.uclass = pick_class();
    r.queue = pick_queue(r.uclass);
    r.port = -1;
    r.func = FUNC_W'($urandom);
    r.imm = $urandom;
    r.ftag = {$urandom, $urandom};
    r.lq = LQ_W'($urandom);
    r.sq = SQ_W'($urandom);
    r.result = rnd64();
    r.fflags = FFLAGS_W'($urandom);

    dclass = dst_class(r.uclass);
    r.dst = '{rclass: RC_NONE, idx: '0};
    if (dclass == RC_INT) begin
      if (int_free.size() == 0) return 1'b0;
      r.dst = '{rclass: RC_INT, idx: PREG_W'(int_free[0])};
    end else if (dclass == RC_FP) begin
      if (fp_free.size() == 0) return 1'b0;
      r.dst = '{rclass: RC_FP, idx: PREG_W'(fp_free[0])};
    end

    for (int k = 0; k < NUM_SRC; k++) begin
      rclass_e sclass = src_class(r.uclass, k);
      r.src_prod[k] = -1;
      r.src_captured[k] = 1'b1;
      if (sclass == RC_NONE) begin
        r.src_tag[k]   = '{rclass: RC_NONE, idx: '0};
        r.src_value[k] = '0;
      end else begin
        int pool_size = (sclass == RC_INT) ? recent_int.size() : recent_fp.size();
        if (pool_size > 0 && rnd(100) < dep_pct) begin
          int pick = (rnd(2) == 0) ? pool_size - 1 : rnd(pool_size);
          int prod = (sclass == RC_INT) ? recent_int[pick] : recent_fp[pick];
          r.src_prod[k]  = prod;
          r.src_tag[k]   = rec[slot(prod)].dst;
          r.src_value[k] = rec[slot(prod)].result;
          rec[slot(prod)].refs++;
        end else begin
          r.src_tag[k]   = '{rclass: sclass, idx: PREG_W'($urandom % 192)};
          r.src_value[k] = rnd64();
        end
      end
    end
    r.holds_refs = 1'b1;

    r.lat = latency_of(r.uclass);
    r.bus = -1;
    r.write_cycle = NEVER;
    r.sel_cycle = NEVER;
    r.bus_cycle = NEVER;
    r.flush_cycle = NEVER;
    r.var_ready = NEVER;
    r.miss = 1'b0;
    r.ev_cycle = NEVER;
    r.ev_roots = '0;
    r.ev_poison = NEVER;
    r.held = 1'b0;
    r.hold_until = NEVER;
    r.hold_poison = NEVER;
    r.was_killed = 1'b0;
    r.flushed = 1'b0;
    r.completed = 1'b0;
    r.in_recent = 1'b0;
    r.refs = 0;

    s = slot(next_seq);
    if (rec[s].refs != 0 || rec[s].in_recent) fail("record ring overrun");

    if (dclass == RC_INT) begin
      int_owner[int_free[0]] = next_seq;
      void'(int_free.pop_front());
      recent_int.push_back(next_seq);
      r.in_recent = 1'b1;
    end else if (dclass == RC_FP) begin
      fp_owner[fp_free[0]] = next_seq;
      void'(fp_free.pop_front());
      recent_fp.push_back(next_seq);
      r.in_recent = 1'b1;
    end

    rec[s] = r;
    if (recent_int.size() > RECENT_MAX) begin
      rec[slot(recent_int[0])].in_recent = 1'b0;
      void'(recent_int.pop_front());
    end
    if (recent_fp.size() > RECENT_MAX) begin
      rec[slot(recent_fp[0])].in_recent = 1'b0;
      void'(recent_fp.pop_front());
    end

    pend.push_back(next_seq);
    inflight.push_back(next_seq);
    next_seq++;
    next_rob = rob_add(next_rob, 1, CFG_SERVER.rob_entries);
    return 1'b1;
  endfunction

  // Load dependence of a broadcast: bit l*3+a is the load on port l that
  // broadcast a cycles before the event
  function automatic bit root_missed(int l, int when);
    return when >= 0 && miss_cyc[l][when%WIN] == when;
  endfunction

  function automatic int roots_poison(bit [5:0] roots, int base);
    int poison = NEVER;
    for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
      for (int a = 0; a < LDEP_AGES; a++) begin
        if (roots[l*LDEP_AGES+a] && root_missed(l, base - a) && base - a + 3 < poison) begin
          poison = base - a + 3;
        end
      end
    end
    return poison;
  endfunction

  // Move a root set from one base cycle to a later one, dropping roots older than two cycles
  function automatic bit [5:0] roots_move(bit [5:0] roots, int from, int to);
    bit [5:0] moved = '0;
    for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
      for (int a = 0; a < LDEP_AGES; a++) begin
        int b = a + to - from;
        if (roots[l*LDEP_AGES+a] && b >= 0 && b < LDEP_AGES) moved[l*LDEP_AGES+b] = 1'b1;
      end
    end
    return moved;
  endfunction

  function automatic bit source_captured(int prod, int c);
    return rec[slot(prod)].bus_cycle != NEVER && rec[slot(prod)].bus_cycle + 1 <= c - 1;
  endfunction

  // Source readiness for select in cycle c
  function automatic bit source_ready(int prod, int c);
    rec_t r;
    if (prod < 0) return 1'b1;
    r = rec[slot(prod)];
    if (source_captured(prod, c)) return 1'b1;
    return r.ev_cycle <= c - 1 && c < r.ev_poison;
  endfunction

  function automatic bit all_ready(int seq, int c);
    for (int k = 0; k < NUM_SRC; k++) begin
      if (!source_ready(rec[slot(seq)].src_prod[k], c)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit room_ok(int seq, int port);
    rec_t r = rec[slot(seq)];
    if (r.lat == 0 || r.dst.rclass == RC_NONE) return 1'b1;
    if (r.dst.rclass == RC_FP) return int'(fp_room_wb[r.dst.idx%8]) >= fp_rank(port);
    return int'(int_room_wb[r.dst.idx%8]) >= int_rank(port);
  endfunction

  function automatic bit bus_free(int seq, int port, int c);
    rec_t r = rec[slot(seq)];
    int   when = c + r.lat + 1;
    int   bus = bus_of(port, r.dst, r.uclass);
    if (r.lat == 0) return 1'b1;
    return bus_cyc[bus][when%WIN] != when || c > bus_release[bus][when%WIN];
  endfunction

  function automatic rob_id_t head_rob();
    while (inflight.size() > 0 && rec[slot(inflight[0])].completed) void'(inflight.pop_front());
    if (inflight.size() == 0) return next_rob;
    return rec[slot(inflight[0])].rob;
  endfunction

  // Why an entry could not be selected on a port, zero when it can
  typedef enum int {
    WHY_NONE,
    WHY_WAIT,
    WHY_PORT,
    WHY_READY,
    WHY_SERIAL,
    WHY_ROOM,
    WHY_BUS,
    WHY_FAIR,
    WHY_WINDOW,
    WHY_DIVIDER,
    WHY_ORDER
  } why_e;

  // A class that no other port of the queue executes
  function automatic bit port_only(int q, int port, uclass_e uclass);
    for (int pick = 0; pick < picks_of(q); pick++) begin
      if (port_of(q, pick) != port && executes(port_of(q, pick), uclass)) return 1'b0;
    end
    return executes(port, uclass);
  endfunction

  function automatic why_e blocked(int seq, int port, int c, rob_id_t head);
    rec_t r = rec[slot(seq)];
    if (r.held || r.write_cycle > c - 1 || !all_ready(seq, c)) return WHY_WAIT;
    if (!executes(port, r.uclass)) return WHY_PORT;
    if (!exe_ready_prev[port]) return WHY_READY;
    if (r.uclass == UC_SYS && r.rob != head) return WHY_SERIAL;
    if (!room_ok(seq, port)) return WHY_ROOM;
    if (!bus_free(seq, port, c)) return WHY_BUS;

    // Hold longer latencies for a cycle after a port-only micro-op was kept off by a booking
    if (r.lat > fair_limit[port]) return WHY_FAIR;

    // Close divides for two cycles after a divide select, then follow last cycle's divide ready
    if (is_divide(r.uclass) && c <= div_sel_cycle[port] + 2) return WHY_WINDOW;
    if (is_divide(r.uclass) && !div_ready_prev[port]) return WHY_DIVIDER;

    // Hold back a load in order mode unless it is the oldest incomplete micro-op
    if (order_now && r.uclass == UC_LOAD && r.rob != head) return WHY_ORDER;
    return WHY_NONE;
  endfunction

  // Predict the selects of one queue in cycle c: each port takes its oldest
  // entry, and the second port never the one that the first took
  function automatic void predict_select(int q, int c, rob_id_t head);
    int first[2];
    for (int pick = 0; pick < picks_of(q); pick++) begin
      int port = port_of(q, pick);
      bit [WHY_ORDER:0] seen = '0;
      bit passed = 1'b0;
      first[pick] = -1;
      fair_next[port] = NEVER;
      foreach (queue[q][n]) begin
        int   seq = queue[q][n];
        why_e why;
        why = blocked(seq, port, c, head);

        // Note the shortest latency that only a booking keeps off this port
        if (why == WHY_BUS && port_only(q, port, rec[slot(seq)].uclass)) begin
          if (rec[slot(seq)].lat < fair_next[port]) fair_next[port] = rec[slot(seq)].lat;
          if (!(seq inside {fair_stalled[port]})) fair_stalled[port].push_back(seq);
        end
        if (pick == 1 && seq == sel_now[port_of(q, 0)]) begin
          if (first[1] < 0 && why == WHY_NONE) passed = 1'b1;
          continue;
        end
        if (why == WHY_NONE) begin
          if (first[pick] < 0) begin
            sel_now[port] = seq;
            first[pick]   = seq;
            if (passed) cov_second_pick++;
            if (order_now && rec[slot(seq)].uclass == UC_LOAD) cov_order_load++;
            if (order_now && rec[slot(seq)].uclass != UC_LOAD && rec[slot(seq)].rob != head)
              cov_order_other++;
          end
          if (pick == 0 && picks_of(
                  q
              ) > 1 && !room_ok(
                  seq, port_of(q, 1)
              ) && rec[slot(
                  seq
              )].lat != 0 && executes(
                  port_of(q, 1), rec[slot(seq)].uclass
              ))
            cov_rank_split++;
        end else if (first[pick] < 0) begin
          seen[why] = 1'b1;
        end
      end
      if (seen[WHY_ROOM]) cov_room_block++;
      if (seen[WHY_BUS]) cov_bus_block++;
      if (seen[WHY_SERIAL]) cov_serial_wait++;
      if (seen[WHY_ORDER]) cov_order_wait++;
      if (seen[WHY_READY] && first[pick] < 0) cov_ready_block++;
      if (seen[WHY_DIVIDER]) cov_divider_wait++;
      if (seen[WHY_WINDOW]) cov_divide_window++;
      if (seen[WHY_FAIR]) cov_fair_hold++;
    end
    if (picks_of(q) > 1 && first[0] >= 0 && first[1] >= 0) cov_both_picks++;
  endfunction

  // Record the effects of a select
  function automatic void take_select(int q, int p, int seq, int c);
    rec_t r = rec[slot(seq)];
    int n;
    int poison;
    int hold_until;
    bit killed;
    bit held;
    bit grandchild;
    bit [5:0] roots;

    // Gather the load dependence of the sources, bit l*3+a for the load broadcast in c-1-a
    roots = '0;
    grandchild = 1'b0;
    for (int k = 0; k < NUM_SRC; k++) begin
      int prod = r.src_prod[k];
      if (prod < 0 || source_captured(prod, c)) continue;
      roots |= roots_move(rec[slot(prod)].ev_roots, rec[slot(prod)].ev_cycle, c - 1);
      if (rec[slot(prod)].uclass != UC_LOAD && rec[slot(prod)].ev_poison != NEVER)
        grandchild = 1'b1;
    end
    poison = roots_poison(roots, c - 1);
    if (poison <= c) fail($sformatf("model selected seq %0d after its cancel", seq));
    killed = poison != NEVER;
    held = 1'b0;
    hold_until = NEVER;
    for (int a = LDEP_AGES - 2; a >= 0; a--) begin
      for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
        if (roots[l*LDEP_AGES+a]) begin
          held = 1'b1;
          hold_until = c - 1 - a + 3;
        end
      end
    end

    r.port = p;
    r.bus = bus_of(p, r.dst, r.uclass);
    r.sel_cycle = c;
    if (r.uclass == UC_LOAD) begin
      r.miss = !killed && rnd(100) < miss_pct;
      if (r.miss) miss_cyc[p-int'(PORT_L0)][(c+2)%WIN] = c + 2;
    end
    if (r.lat != 0) begin
      int when = c + r.lat + 1;
      if (bus_cyc[r.bus][when%WIN] == when && c <= bus_release[r.bus][when%WIN])
        fail($sformatf("model bus collision on bus %0d", r.bus));
      bus_seq[r.bus][when%WIN] = seq;
      bus_cyc[r.bus][when%WIN] = when;
      bus_release[r.bus][when%WIN] = poison;
      bus_dead[r.bus][when%WIN] = killed || r.miss;
      if (!killed && !r.miss) r.bus_cycle = when;

      // Broadcast unless the cancel drops it first
      if (broadcasts(p) && r.dst.rclass != RC_NONE) begin
        int bcast = c + r.lat - 1;
        bit [5:0] ev = roots_move(roots, c - 1, bcast);
        if (r.uclass == UC_LOAD) ev[(p-int'(PORT_L0))*LDEP_AGES] = 1'b1;
        if (!(killed && poison <= bcast)) begin
          r.ev_cycle  = bcast;
          r.ev_roots  = ev;
          r.ev_poison = roots_poison(ev, bcast);
          if (killed && r.ev_poison != poison) fail($sformatf("model poison of seq %0d", seq));
          wake_seq[p][bcast%WIN]   = seq;
          wake_cyc[p][bcast%WIN]   = bcast;
          wake_roots[p][bcast%WIN] = ev;
        end
      end
    end

    // Open the divide window of the port, whatever becomes of the divide
    if (is_divide(r.uclass)) div_sel_cycle[p] = c;
    foreach (fair_stalled[p][n]) begin
      if (fair_stalled[p][n] == seq) begin
        cov_fair_served++;
        fair_stalled[p].delete(n);
        break;
      end
    end

    issue_seq[p][(c+2)%WIN]  = seq;
    issue_cyc[p][(c+2)%WIN]  = c + 2;
    issue_kill[p][(c+2)%WIN] = killed;
    if (r.holds_refs && !held) begin
      for (int k = 0; k < NUM_SRC; k++) begin
        if (r.src_prod[k] >= 0) rec[slot(r.src_prod[k])].refs--;
      end
      r.holds_refs = 1'b0;
    end
    if (r.uclass == UC_SYS) cov_serial++;
    if (killed && grandchild) cov_kill_grandchild++;
    if (killed && is_divide(r.uclass)) cov_divider_kill++;
    if (r.was_killed && !killed) cov_reissue++;
    r.was_killed = r.was_killed || killed;
    for (int k = 0; k < NUM_SRC; k++) begin
      if (r.src_prod[k] >= 0) begin
        rec_t prod = rec[slot(r.src_prod[k])];
        if (prod.lat == 1 && prod.sel_cycle + 1 == c) cov_b2b++;
        if (prod.uclass == UC_LOAD && !prod.miss && prod.ev_cycle + 1 == c) cov_load_to_use++;
        if (prod.ev_cycle != NEVER && r.write_cycle == prod.ev_cycle + 1
            && c == prod.ev_cycle + 2) begin
          cov_write1++;
        end
        if (prod.ev_cycle != NEVER && r.write_cycle == prod.ev_cycle + 2
            && c == prod.ev_cycle + 3) begin
          cov_write2++;
        end
      end
    end

    // Keep an entry selected in a load shadow until the shadow has passed
    r.held = held;
    r.hold_until = hold_until;
    r.hold_poison = poison;
    rec[slot(seq)] = r;
    if (!held) begin
      n = -1;
      foreach (queue[q][i]) if (queue[q][i] == seq) n = i;
      queue[q].delete(n);
    end
    selected_total++;
  endfunction

  // Build a queue write with the snoop of this cycle merged
  function automatic iq_write_t build_write(int seq, int c);
    iq_write_t w;
    rec_t r = rec[slot(seq)];
    w = '0;
    w.valid = 1'b1;
    w.uop.ctl.uclass = r.uclass;
    w.uop.ctl.func = r.func;
    w.uop.ctl.imm = r.imm;
    w.uop.ctl.ftag = r.ftag;
    w.uop.ctl.rob = r.rob;
    w.uop.ctl.dst = r.dst;
    w.uop.ctl.lq = r.lq;
    w.uop.ctl.sq = r.sq;
    for (int k = 0; k < NUM_SRC; k++) begin
      w.uop.opnd[k].tag = r.src_tag[k];
      if (r.src_prod[k] < 0) begin
        w.uop.opnd[k].ready = 1'b1;
        w.uop.opnd[k].captured = 1'b1;
        w.uop.opnd[k].value = r.src_value[k];
      end else begin
        rec_t prod = rec[slot(r.src_prod[k])];
        bit   captured = prod.bus_cycle != NEVER && prod.bus_cycle + 1 <= c;
        bit   woken = prod.ev_cycle <= c && c < prod.ev_poison;
        w.uop.opnd[k].captured = captured;
        w.uop.opnd[k].ready = captured || woken;
        if (woken && !captured) begin
          w.uop.opnd[k].ldep = ldep_t'(roots_move(prod.ev_roots, prod.ev_cycle, c));
          if (prod.ev_poison != NEVER) cov_cancel_snoop++;
        end
        w.uop.opnd[k].value = captured ? r.src_value[k] : rnd64();
        r.src_captured[k]   = captured;
      end
    end
    r.write_cycle  = c;
    rec[slot(seq)] = r;
    return w;
  endfunction

  // Choose the stimulus mode of a phase, and stall the ports of each queue
  // in turn in every second phase
  function automatic void choose_mode(int phase);
    mode = rnd(6);
    ready_pct = 95;
    room_low_pct = 10;
    dispatch_pct = 90;
    dep_pct = 60;
    restore_per_mille = 4;
    miss_pct = 10;
    stall_queue = (phase % 2 == 1) ? (phase / 2) % NUM_QUEUES : -1;
    case (mode)
      1: begin
        ready_pct = 60;
        room_low_pct = 50;
      end
      2: restore_per_mille = 30;
      3: dep_pct = 90;
      4: begin
        dep_pct = 85;
        miss_pct = 35;
        restore_per_mille = 10;
      end
      5: begin
        dep_pct = 70;
        miss_pct = 30;
        restore_per_mille = 8;
      end
      default: ;
    endcase
    $display(
        "[%0d] phase: mode %0d, ready %0d%%, low room %0d%%, dependences %0d%%, misses %0d%%, stalled queue %0d",
        cycle, mode, ready_pct, room_low_pct, dep_pct, miss_pct, stall_queue);
  endfunction

  // Drive the inputs of cycle c and predict its outputs
  task automatic plan_cycle(int c);
    rob_id_t head = head_rob();
    int writes_queue[NUM_QUEUES];
    int total;
    bit cancel_due;

    for (int q = 0; q < NUM_QUEUES; q++) count_start[q] = queue[q].size();

    // Choose port ready, room and restore
    for (int p = 0; p < NUM_PORTS; p++) begin
      int pct = ready_pct;
      if (stall_queue >= 0 && (port_of(stall_queue, 0) == p || port_of(stall_queue, 1) == p)) begin
        pct = 5;
      end
      exe_ready_now[p] = draining || rnd(100) < pct;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      int_room_wb[b] = (!draining && rnd(100) < room_low_pct) ? ROOM_W'(rnd(9)) : ROOM_W'(8);
      fp_room_wb[b]  = (!draining && rnd(100) < room_low_pct) ? ROOM_W'(rnd(9)) : ROOM_W'(8);
    end
    restore_now = 1'b0;
    cancel_due  = 1'b0;
    for (int l = 0; l < NUM_LOAD_PORTS; l++) cancel_due |= cancel_cyc[l][c%WIN] == c;
    if (!draining && inflight.size() > 0 && (rnd(
            1000
        ) < restore_per_mille || (cancel_due && rnd(
            100
        ) < 8))) begin
      restore_now = 1'b1;
      restore_seq = inflight[rnd(inflight.size())];
    end
    rob_all_head_rt = head;

    // Drive order mode and the scan pointer, which is the oldest incomplete micro-op
    order_now = !draining && c <= order_until;
    rcv_iq_order_rt = order_now;
    rob_all_scan_rt = head;

    exe_iq_ready_is = '0;
    for (int p = 0; p < NUM_PORTS; p++) exe_iq_ready_is[p] = exe_ready_now[p];
    rcv_all_restore_rs = '0;
    rcv_all_restore_rs.kind = RK_MISPREDICT;
    if (restore_now) begin
      rcv_all_restore_rs.valid = 1'b1;
      rcv_all_restore_rs.flush_rob = rec[slot(restore_seq)].rob;
    end

    // Treat some restores as memory-order replays, which turn order mode on from the next cycle
    if (restore_now && rnd(100) < REPLAY_PCT) begin
      rcv_all_restore_rs.kind = RK_REPLAY;
      order_until = c + ORDER_MIN + rnd(ORDER_SPAN);
    end

    // Predict the selects of both picks of each queue, then record them
    for (int p = 0; p < NUM_PORTS; p++) sel_now[p] = -1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      predict_select(q, c, head);
      for (int pick = 0; pick < picks_of(q); pick++) begin
        int p = port_of(q, pick);
        if (sel_now[p] >= 0) take_select(q, p, sel_now[p], c);
      end
    end

    // Hand issued micro-ops to the execution models
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (issue_cyc[p][c%WIN] == c) begin
        int seq = issue_seq[p][c%WIN];
        if (!rec[slot(seq)].flushed && !issue_kill[p][c%WIN]) begin
          if (rec[slot(seq)].uclass == UC_STORE) begin
            rec[slot(seq)].completed = 1'b1;
          end else if (rec[slot(seq)].uclass == UC_LOAD && rec[slot(seq)].miss) begin
            cancel_seq[p-int'(PORT_L0)][(c+2)%WIN] = seq;
            cancel_cyc[p-int'(PORT_L0)][(c+2)%WIN] = c + 2;
            rec[slot(seq)].var_ready = c + 3 + rnd(8);
            var_pend.push_back(seq);
          end else if (is_divide(rec[slot(seq)].uclass)) begin
            if (div_unit_seq[p] >= 0) begin
              fail($sformatf("port %0d presented divide seq %0d while its divide unit holds seq %0d",
                             p, seq, div_unit_seq[p]));
            end
            div_unit_seq[p] = seq;
            rec[slot(seq)].var_ready = c + DIV_CYCLES;
            var_pend.push_back(seq);
          end else if (rec[slot(seq)].lat == 0) begin
            rec[slot(seq)].var_ready = c + 1 + rnd(16);
            var_pend.push_back(seq);
          end
        end
      end
    end

    // Report misses two cycles after the load, and sometimes for a squashed load
    lsu_cancel_ex = '0;
    for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
      if (cancel_cyc[l][c%WIN] == c) begin
        int seq = cancel_seq[l][c%WIN];
        if (!rec[slot(seq)].flushed || rnd(2) == 0) begin
          lsu_cancel_ex[l].valid = 1'b1;
          lsu_cancel_ex[l].rob   = rec[slot(seq)].rob;
          cov_cancel_sent++;
          if (rec[slot(seq)].flushed) cov_cancel_squashed++;
          if (restore_now) cov_cancel_restore++;
        end
      end
    end

    // Drive the result buses
    for (int b = 0; b < NUM_BUSES; b++) begin
      live_seq[b] = -1;
      live_zombie[b] = 1'b0;
      if (bus_cyc[b][c%WIN] == c && !bus_dead[b][c%WIN]) begin
        int   seq = bus_seq[b][c%WIN];
        rec_t r = rec[slot(seq)];
        if (!r.flushed) begin
          live_seq[b] = seq;
        end else if (r.flush_cycle == c - 1 && r.sel_cycle + 2 <= r.flush_cycle && rnd(
                2
            ) == 0) begin
          live_seq[b] = seq;
          live_zombie[b] = 1'b1;
        end
      end
      if ((bus_cyc[b][c%WIN] != c || bus_dead[b][c%WIN]) && (draining || rnd(4) != 0)) begin
        foreach (var_pend[n]) begin
          if (rec[slot(var_pend[n])].bus == b && rec[slot(var_pend[n])].var_ready <= c) begin
            live_seq[b] = var_pend[n];
            var_pend.delete(n);
            break;
          end
        end
      end
      if (live_seq[b] >= 0 && !live_zombie[b]) begin
        rec[slot(live_seq[b])].bus_cycle = c;
        rec[slot(live_seq[b])].completed = 1'b1;
      end
    end

    // Drive divide ready from the unit on I3 and F1, free from the cycle of its result
    exe_iq_div_ready_is = '1;
    foreach (div_unit_seq[p]) begin
      if (div_unit_seq[p] >= 0 && rec[slot(div_unit_seq[p])].completed) div_unit_seq[p] = -1;
      if (!draining && div_low_until[p] < c && rnd(1000) < DIV_LOW_PER_MILLE) begin
        div_low_until[p] = c + DIV_LOW_MIN + rnd(DIV_LOW_SPAN);
        cov_divide_low++;
      end
      exe_iq_div_ready_is[p] = div_unit_seq[p] < 0 && c > div_low_until[p];
    end
    exe_int_result = '0;
    exe_fp_result  = '0;
    for (int b = 0; b < NUM_BUSES; b++) begin
      result_t res;
      res = '0;
      if (live_seq[b] >= 0) begin
        rec_t r = rec[slot(live_seq[b])];
        res.valid = 1'b1;
        res.rob = r.rob;
        res.dst = r.dst;
        res.value = r.result;
        res.fflags = r.fflags;
      end
      if (b < NUM_INT_BUSES) exe_int_result[b] = res;
      else exe_fp_result[b-NUM_INT_BUSES] = res;
    end

    // Write the queues in program order with the snoop merged, within the
    // free entries that the registered count shows
    dsp_iq_write_ds = '0;
    write_queue.delete();
    write_seq.delete();
    for (int q = 0; q < NUM_QUEUES; q++) writes_queue[q] = 0;
    total = 0;
    while (pend.size() > 0 && total < DEC_WIDTH && rnd(
        100
    ) < dispatch_pct + (draining ? 100 : 0)) begin
      int seq = pend[0];
      int q = rec[slot(seq)].queue;
      if (writes_queue[q] == writes_of(q) || count_start[q] + writes_queue[q] >= entries_of(q))
        break;
      dsp_iq_write_ds[q][writes_queue[q]] = build_write(seq, c);
      writes_queue[q]++;
      total++;
      write_queue.push_back(q);
      write_seq.push_back(seq);
      void'(pend.pop_front());
    end
    for (int q = 0; q < NUM_QUEUES; q++) if (writes_queue[q] == 4) cov_four_writes++;
  endtask

  // Compare the outputs of cycle c with the model
  task automatic check_cycle(int c);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      bit expect_serial;
      if (int'(iq_dsp_count_ds[q]) != count_start[q]) begin
        fail($sformatf("queue %0d count %0d, expected %0d", q, iq_dsp_count_ds[q], count_start[q]));
      end
      if (count_start[q] == entries_of(q)) cov_full[q]++;

      expect_serial = q == Q_IA && sel_now[PORT_I0] >= 0 &&
          rec[slot(sel_now[PORT_I0])].uclass == UC_SYS;
      if (iq_serial_issued_is[q] != expect_serial) begin
        fail($sformatf(
             "queue %0d serial issue %0b, expected %0b", q, iq_serial_issued_is[q], expect_serial));
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      int seq;
      bit expect_valid;
      bit expect_kill;

      // PL micro-op from the select of the previous cycle
      seq = sel_prev[p];
      expect_valid = seq >= 0 && !rec[slot(seq)].flushed;
      if (iq_byp_uop_pl[p].valid != expect_valid) begin
        fail($sformatf(
             "port %0d PL valid %0b, expected %0b (seq %0d)",
             p,
             iq_byp_uop_pl[p].valid,
             expect_valid,
             seq
             ));
      end else if (expect_valid) begin
        rec_t r = rec[slot(seq)];
        if (iq_byp_uop_pl[p].uop.ctl.rob != r.rob || iq_byp_uop_pl[p].uop.ctl.uclass != r.uclass
            || iq_byp_uop_pl[p].uop.ctl.dst != r.dst || iq_byp_uop_pl[p].uop.ctl.imm != r.imm) begin
          fail($sformatf(
               "port %0d PL micro-op rob %0h, expected seq %0d rob %0h",
               p,
               iq_byp_uop_pl[p].uop.ctl.rob,
               seq,
               r.rob
               ));
        end
      end

      // Check that a load selected in order mode was at the scan pointer
      if (iq_byp_uop_pl[p].valid && order_prev && iq_byp_uop_pl[p].uop.ctl.uclass == UC_LOAD
          && iq_byp_uop_pl[p].uop.ctl.rob != scan_prev) begin
        fail($sformatf(
             "port %0d load rob %0h selected in order mode, scan at %0h",
             p,
             iq_byp_uop_pl[p].uop.ctl.rob,
             scan_prev
             ));
      end

      // Select report and broadcast of this cycle
      seq = sel_now[p];
      expect_valid = seq >= 0 && rec[slot(seq)].lat != 0 && rec[slot(seq)].dst.rclass != RC_NONE;
      if (iq_prf_select_is[p].valid != expect_valid) begin
        fail($sformatf(
             "port %0d select report %0b, expected %0b (seq %0d)",
             p,
             iq_prf_select_is[p].valid,
             expect_valid,
             seq
             ));
      end else if (expect_valid && (iq_prf_select_is[p].dst != rec[slot(
              seq
          )].dst || int'(iq_prf_select_is[p].latency) != rec[slot(
              seq
          )].lat)) begin
        fail($sformatf("port %0d select report fields", p));
      end

      expect_valid = 1'b0;
      seq = -1;
      if (wake_cyc[p][c%WIN] == c) begin
        seq = wake_seq[p][c%WIN];
        expect_valid = rec[slot(seq)].lat == 1 || !rec[slot(seq)].flushed;
      end
      if (iq_wake_is[p].valid != expect_valid) begin
        fail($sformatf(
             "port %0d broadcast %0b, expected %0b (seq %0d)",
             p,
             iq_wake_is[p].valid,
             expect_valid,
             seq
             ));
      end else if (expect_valid && iq_wake_is[p].tag != rec[slot(seq)].dst) begin
        fail($sformatf("port %0d broadcast tag", p));
      end else if (expect_valid && iq_wake_is[p].ldep != ldep_t'(wake_roots[p][c%WIN])) begin
        fail($sformatf(
             "port %0d broadcast load dependence %b, expected %b (seq %0d)",
             p,
             iq_wake_is[p].ldep,
             wake_roots[p][c%WIN],
             seq
             ));
      end

      // Issue port and kill
      expect_valid = 1'b0;
      expect_kill = 1'b0;
      seq = -1;
      if (issue_cyc[p][c%WIN] == c) begin
        seq = issue_seq[p][c%WIN];
        expect_valid = !rec[slot(seq)].flushed;
        expect_kill = expect_valid && issue_kill[p][c%WIN];
      end
      if (byp_exe_kill_ex[p] != expect_kill) begin
        fail($sformatf(
             "port %0d kill %0b, expected %0b (seq %0d)", p, byp_exe_kill_ex[p], expect_kill, seq));
      end
      if (expect_kill) cov_kill++;
      if (byp_exe_valid_ex[p] != expect_valid) begin
        fail($sformatf(
             "port %0d issue valid %0b, expected %0b (seq %0d)",
             p,
             byp_exe_valid_ex[p],
             expect_valid,
             seq
             ));
      end else if (expect_valid) begin
        rec_t r = rec[slot(seq)];
        issued_total++;
        if (byp_exe_uop_ex[p].ctl.rob != r.rob || byp_exe_uop_ex[p].ctl.uclass != r.uclass
            || byp_exe_uop_ex[p].ctl.dst != r.dst || byp_exe_uop_ex[p].ctl.func != r.func
            || byp_exe_uop_ex[p].ctl.imm != r.imm || byp_exe_uop_ex[p].ctl.ftag != r.ftag
            || byp_exe_uop_ex[p].ctl.lq != r.lq || byp_exe_uop_ex[p].ctl.sq != r.sq) begin
          fail($sformatf("port %0d issued fields differ for seq %0d", p, seq));
        end
        for (int k = 0; k < NUM_SRC && !expect_kill; k++) begin
          if (byp_exe_uop_ex[p].opnd[k] != r.src_value[k]) begin
            fail($sformatf(
                 "port %0d seq %0d operand %0d = %h, expected %h (producer %0d)",
                 p,
                 seq,
                 k,
                 byp_exe_uop_ex[p].opnd[k],
                 r.src_value[k],
                 r.src_prod[k]
                 ));
          end
          if (r.src_prod[k] >= 0) begin
            int bus = rec[slot(r.src_prod[k])].bus_cycle;
            if (r.src_captured[k]) cov_snoop++;
            else if (bus == r.sel_cycle + 1) cov_live++;
            else if (bus + 1 == r.sel_cycle + 1) cov_held++;
            else if (bus + 1 == r.sel_cycle) cov_capture_is++;
            else cov_payload++;
          end
        end
      end
    end

    // Result registers hold last cycle's buses, less flushed results
    for (int b = 0; b < NUM_BUSES; b++) begin
      result_t held = (b < NUM_INT_BUSES) ? byp_all_int_wb[b] : byp_all_fp_wb[b-NUM_INT_BUSES];
      bit expect_valid = held_seq[b] >= 0;
      if (held.valid != expect_valid) begin
        fail($sformatf("result register %0d valid %0b, expected %0b", b, held.valid, expect_valid));
      end else if (expect_valid) begin
        rec_t r = rec[slot(held_seq[b])];
        if (held.rob != r.rob || held.dst != r.dst || held.value != r.result) begin
          fail($sformatf("result register %0d contents", b));
        end
      end
    end
  endtask

  // Flush every micro-op from a sequence number on
  function automatic void apply_restore(int first, int c);
    int kept = 0;
    for (int seq = first; seq < next_seq; seq++) begin
      rec_t r = rec[slot(seq)];
      if (r.flushed) continue;
      r.flushed = 1'b1;
      r.flush_cycle = c;
      r.in_recent = 1'b0;
      if (r.holds_refs) begin
        for (int k = 0; k < NUM_SRC; k++) begin
          if (r.src_prod[k] >= 0) rec[slot(r.src_prod[k])].refs--;
        end
        r.holds_refs = 1'b0;
      end
      rec[slot(seq)] = r;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int n = queue[q].size() - 1; n >= 0; n--) begin
        if (queue[q][n] >= first) queue[q].delete(n);
      end
      kept += queue[q].size();
    end

    // Let each divide unit drop a flushed divide
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (div_unit_seq[p] >= first) begin
        div_unit_seq[p] = -1;
        cov_divider_flush++;
      end
      for (int n = fair_stalled[p].size() - 1; n >= 0; n--) begin
        if (fair_stalled[p][n] >= first) fair_stalled[p].delete(n);
      end
    end
    for (int n = pend.size() - 1; n >= 0; n--) if (pend[n] >= first) pend.delete(n);
    for (int n = var_pend.size() - 1; n >= 0; n--) if (var_pend[n] >= first) var_pend.delete(n);
    for (int n = inflight.size() - 1; n >= 0; n--) if (inflight[n] >= first) inflight.delete(n);
    for (int n = recent_int.size() - 1; n >= 0; n--)
    if (recent_int[n] >= first) recent_int.delete(n);
    for (int n = recent_fp.size() - 1; n >= 0; n--) if (recent_fp[n] >= first) recent_fp.delete(n);
    next_rob = rec[slot(first)].rob;
    cov_restore++;
    if (kept > 0) cov_restore_kept++;
  endfunction

  // Return destination tags whose producer and consumers are done
  function automatic void free_tags(int c);
    for (int t = 0; t < 256; t++) begin
      for (int f = 0; f < 2; f++) begin
        int   owner = (f == 0) ? int_owner[t] : fp_owner[t];
        rec_t r;
        if (owner < 0) continue;
        r = rec[slot(owner)];
        if (r.refs != 0 || r.in_recent) continue;
        if (!r.flushed && !(r.bus_cycle != NEVER && c > r.bus_cycle + 1)) continue;
        if (f == 0) begin
          int_owner[t] = -1;
          int_free.push_back(t);
        end else begin
          fp_owner[t] = -1;
          fp_free.push_back(t);
        end
      end
    end
  endfunction

  // Apply the end of cycle c to the model
  function automatic void commit_cycle(int c);
    foreach (write_seq[n]) queue[write_queue[n]].push_back(write_seq[n]);
    if (restore_now) apply_restore(restore_seq, c);

    // Return cancelled entries to waiting and release those whose shadow passed
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int n = queue[q].size() - 1; n >= 0; n--) begin
        rec_t r = rec[slot(queue[q][n])];
        if (r.held && r.hold_poison == c) begin
          rec[slot(queue[q][n])].held = 1'b0;
        end else if (r.held && r.hold_until == c) begin
          if (r.holds_refs) begin
            for (int k = 0; k < NUM_SRC; k++) begin
              if (r.src_prod[k] >= 0) rec[slot(r.src_prod[k])].refs--;
            end
            rec[slot(queue[q][n])].holds_refs = 1'b0;
          end
          rec[slot(queue[q][n])].held = 1'b0;
          queue[q].delete(n);
          cov_shadow_leave++;
        end else if (!r.held && r.write_cycle < c) begin
          for (int k = 0; k < NUM_SRC; k++) begin
            int prod = r.src_prod[k];
            if (prod >= 0 && !source_captured(
                    prod, c
                ) && rec[slot(
                    prod
                )].ev_cycle <= c - 1 && rec[slot(
                    prod
                )].ev_poison == c) begin
              cov_cancel_waiting++;
            end
          end
        end
      end
    end

    for (int b = 0; b < NUM_BUSES; b++) begin
      held_seq[b] = -1;
      if (live_seq[b] >= 0) begin
        rec_t r = rec[slot(live_seq[b])];
        if (!(r.flushed && (r.flush_cycle == c || r.flush_cycle == c - 1)))
          held_seq[b] = live_seq[b];
        else if (live_zombie[b]) cov_zombie++;
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      exe_ready_prev[p] = exe_ready_now[p];
      div_ready_prev[p] = exe_iq_div_ready_is[p];
      fair_limit[p] = fair_next[p];
      sel_prev[p] = sel_now[p];
    end
    order_prev = order_now;
    scan_prev  = rob_all_scan_rt;

    free_tags(c);
    if (!draining) begin
      while (pend.size() < PEND_MAX
             && (inflight.size() == 0 || next_seq - inflight[0] < WINDOW_MAX)) begin
        if (!create_uop()) break;
      end
    end
  endfunction

  function automatic void report_progress();
    $display(
        "[%0d] selected %0d issued %0d restores %0d | b2b %0d live %0d held %0d capture-in-IS %0d payload %0d snoop %0d | room-block %0d bus-block %0d ready-block %0d serial %0d",
        cycle, selected_total, issued_total, cov_restore, cov_b2b, cov_live, cov_held,
        cov_capture_is, cov_payload, cov_snoop, cov_room_block, cov_bus_block, cov_ready_block,
        cov_serial);
    $display(
        "[%0d] load-to-use %0d cancels %0d killed %0d grandchild %0d reissued %0d waiting %0d snoop-cancel %0d shadow-leave %0d restore-cancel %0d squashed-cancel %0d",
        cycle, cov_load_to_use, cov_cancel_sent, cov_kill, cov_kill_grandchild, cov_reissue,
        cov_cancel_waiting, cov_cancel_snoop, cov_shadow_leave, cov_cancel_restore,
        cov_cancel_squashed);
    $display(
        "[%0d] pairs: both picks %0d second pick %0d rank split %0d four writes %0d | full IA %0d IB %0d LD %0d FP %0d ST %0d",
        cycle, cov_both_picks, cov_second_pick, cov_rank_split, cov_four_writes, cov_full[Q_IA],
        cov_full[Q_IB], cov_full[Q_LD], cov_full[Q_FP], cov_full[Q_ST]);
    $display(
        "[%0d] divides: ready low %0d window %0d long low %0d flushed in unit %0d killed %0d | fairness hold %0d served %0d",
        cycle, cov_divider_wait, cov_divide_window, cov_divide_low, cov_divider_flush,
        cov_divider_kill, cov_fair_hold, cov_fair_served);
    $display("[%0d] order mode: load waiting %0d, load at scan %0d, younger non-load %0d", cycle,
             cov_order_wait, cov_order_load, cov_order_other);
  endfunction

  function automatic void require(string name, int count);
    if (count == 0) fail($sformatf("case never reached: %s", name));
  endfunction

  // Directed cases
  // Each case starts from reset, drives the queues alone (no model) and
  // checks the picks against the rule it names. The expected robs below
  // follow from the rules, cycle by cycle.
  int directed_errors;
  int dcycle;
  bit d_unit_on;
  int d_unit_free[NUM_PORTS];

  function automatic void dfail(string name, string msg);
    directed_errors++;
    errors++;
    $display("[directed %s, cycle %0d] ERROR: %s", name, dcycle, msg);
  endfunction

  task automatic d_reset();
    rst_n = 1'b0;
    dsp_iq_write_ds = '0;
    exe_iq_ready_is = '1;
    exe_iq_div_ready_is = '1;
    int_room_wb = {NUM_BANKS{ROOM_W'(8)}};
    fp_room_wb = {NUM_BANKS{ROOM_W'(8)}};
    rob_all_head_rt = '0;
    rob_all_scan_rt = '0;
    rcv_iq_order_rt = 1'b0;
    rcv_all_restore_rs = '0;
    exe_int_result = '0;
    exe_fp_result = '0;
    lsu_cancel_ex = '0;
    d_unit_on = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) d_unit_free[p] = 0;
    repeat (2) @(posedge clk);
    #2 rst_n = 1'b1;
    dcycle = 0;
  endtask

  // Take a divide presented on I3 or F1 into its unit, which keeps divide ready low for
  // DIV_CYCLES from that cycle when the case runs the unit
  function automatic void d_units();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (d_unit_on && byp_exe_valid_ex[p] && !byp_exe_kill_ex[p]
          && is_divide(uclass_e'(byp_exe_uop_ex[p].ctl.uclass))) begin
        if (dcycle < d_unit_free[p]) dfail("divide unit", $sformatf("divide on busy port %0d", p));
        d_unit_free[p] = dcycle + DIV_CYCLES;
      end
      if (d_unit_on) exe_iq_div_ready_is[p] = dcycle >= d_unit_free[p];
    end
  endfunction

  // Move to the next cycle, with the one-cycle inputs idle
  task automatic d_next();
    @(posedge clk);
    #1;
    dcycle++;
    dsp_iq_write_ds = '0;
    exe_int_result = '0;
    exe_fp_result = '0;
    lsu_cancel_ex = '0;
    rcv_all_restore_rs = '0;
    d_units();
  endtask

  function automatic rob_id_t d_rob(int n);
    rob_id_t rob;
    rob.wrap = 1'b0;
    rob.idx  = ROB_W'(n);
    return rob;
  endfunction

  // A micro-op with every source ready, or with source 0 waiting on tag 250
  function automatic iq_write_t d_uop(uclass_e uclass, int n, bit ready = 1'b1, int bank = 0);
    iq_write_t w = '0;
    w.valid = 1'b1;
    w.uop.ctl.uclass = uclass;
    w.uop.ctl.rob = d_rob(n);
    w.uop.ctl.imm = IMM_W'(n);
    if (uclass inside {UC_FPU, UC_FDIV}) begin
      w.uop.ctl.dst = '{rclass: RC_FP, idx: PREG_W'(n * 8 + bank)};
    end else if (uclass inside {UC_ALU, UC_MUL, UC_DIV, UC_F2I, UC_LOAD, UC_SYS}) begin
      w.uop.ctl.dst = '{rclass: RC_INT, idx: PREG_W'(n * 8 + bank)};
    end
    for (int k = 0; k < NUM_SRC; k++) begin
      w.uop.opnd[k].ready = 1'b1;
      w.uop.opnd[k].captured = 1'b1;
      w.uop.opnd[k].value = XLEN'(n * 16 + k);
    end
    if (!ready) begin
      w.uop.opnd[0].tag = '{rclass: RC_INT, idx: PREG_W'(250)};
      w.uop.opnd[0].ready = 1'b0;
      w.uop.opnd[0].captured = 1'b0;
    end
    return w;
  endfunction

  // Check the PL register of a port, which shows the select of the previous cycle
  function automatic void d_expect_pl(string name, int port, int n);
    bit valid = iq_byp_uop_pl[port].valid;
    int got = int'(iq_byp_uop_pl[port].uop.ctl.rob.idx);
    if (n < 0 && valid)
      dfail(name, $sformatf("port %0d selected rob %0d, expected none", port, got));
    if (n >= 0 && !valid)
      dfail(name, $sformatf("port %0d selected none, expected rob %0d", port, n));
    if (n >= 0 && valid && got != n) begin
      dfail(name, $sformatf("port %0d selected rob %0d, expected rob %0d", port, got, n));
    end
  endfunction

  function automatic void d_expect_count(string name, int q, int n);
    if (int'(iq_dsp_count_ds[q]) != n) begin
      dfail(name, $sformatf("queue %0d count %0d, expected %0d", q, iq_dsp_count_ds[q], n));
    end
  endfunction

  // Both picks in one cycle, one entry to one port, and the second-oldest pick
  task automatic d_pair_picks();
    string name = "pair picks";
    d_reset();
    dsp_iq_write_ds[Q_IA][0] = d_uop(UC_ALU, 1);
    d_next();
    d_next();
    d_expect_pl(name, PORT_I0, 1);
    d_expect_pl(name, PORT_I1, -1);
    d_expect_count(name, Q_IA, 0);

    dsp_iq_write_ds[Q_IA][0] = d_uop(UC_ALU, 2);
    dsp_iq_write_ds[Q_IA][1] = d_uop(UC_ALU, 3);
    dsp_iq_write_ds[Q_IA][2] = d_uop(UC_ALU, 4);
    d_next();
    d_expect_count(name, Q_IA, 3);
    d_next();
    d_expect_pl(name, PORT_I0, 2);
    d_expect_pl(name, PORT_I1, 3);
    d_expect_count(name, Q_IA, 1);
    d_next();
    d_expect_pl(name, PORT_I0, 4);
    d_expect_pl(name, PORT_I1, -1);
    d_expect_count(name, Q_IA, 0);
    $display("directed: %s done", name);
  endtask

  // Micro-ops for one port of a pair only, behind ALU micro-ops
  task automatic d_port_only();
    string name = "port-only classes";
    d_reset();
    dsp_iq_write_ds[Q_IB][0] = d_uop(UC_ALU, 1);
    dsp_iq_write_ds[Q_IB][1] = d_uop(UC_MUL, 2);
    dsp_iq_write_ds[Q_IB][2] = d_uop(UC_ALU, 3);
    dsp_iq_write_ds[Q_IB][3] = d_uop(UC_ALU, 4);
    dsp_iq_write_ds[Q_IA][0] = d_uop(UC_ALU, 5);
    dsp_iq_write_ds[Q_IA][1] = d_uop(UC_SYS, 6);
    dsp_iq_write_ds[Q_IA][2] = d_uop(UC_ALU, 7);
    rob_all_head_rt = d_rob(6);
    d_next();
    d_next();

    // I3 takes the multiply behind the ALU micro-op that I2 took
    d_expect_pl(name, PORT_I2, 1);
    d_expect_pl(name, PORT_I3, 2);
    d_expect_pl(name, PORT_I0, 5);
    d_expect_pl(name, PORT_I1, 7);
    d_next();
    d_expect_pl(name, PORT_I2, 3);
    d_expect_pl(name, PORT_I3, 4);
    d_expect_pl(name, PORT_I0, 6);
    d_expect_pl(name, PORT_I1, -1);
    d_next();
    for (int p = PORT_I0; p <= PORT_I3; p++) d_expect_pl(name, p, -1);

    // A serializing micro-op waits for I0 even with I1 idle
    dsp_iq_write_ds[Q_IA][0] = d_uop(UC_ALU, 8);
    dsp_iq_write_ds[Q_IA][1] = d_uop(UC_SYS, 9);
    rob_all_head_rt = d_rob(9);
    d_next();
    if (iq_serial_issued_is[Q_IA]) dfail(name, "serial issue beside an older ALU micro-op");
    d_next();
    if (!iq_serial_issued_is[Q_IA]) dfail(name, "no serial issue in the cycle after the ALU");
    d_expect_pl(name, PORT_I0, 8);
    d_expect_pl(name, PORT_I1, -1);
    d_next();
    d_expect_pl(name, PORT_I0, 9);
    d_expect_pl(name, PORT_I1, -1);
    $display("directed: %s done", name);
  endtask

  // A cancel that hits one pick of a pair leaves the other issued
  task automatic d_pick_cancel();
    string name = "cancel on one pick";
    iq_write_t load;
    iq_write_t x;
    iq_write_t y;
    d_reset();
    load = d_uop(UC_LOAD, 0);
    load.uop.ctl.dst = '{rclass: RC_INT, idx: PREG_W'(240)};
    dsp_iq_write_ds[Q_LD][0] = load;
    d_next();
    d_next();
    d_expect_pl(name, PORT_L0, 0);
    d_next();
    if (!byp_exe_valid_ex[PORT_L0]) dfail(name, "load not on L0");
    d_next();

    // Rob 1 arrives woken by the L0 load, and rob 2 by an L1 load a cycle later
    x = d_uop(UC_ALU, 1);
    x.uop.opnd[0].tag = load.uop.ctl.dst;
    x.uop.opnd[0].captured = 1'b0;
    x.uop.opnd[0].ldep[0][1] = 1'b1;
    y = d_uop(UC_ALU, 2);
    y.uop.opnd[0].tag = '{rclass: RC_INT, idx: PREG_W'(241)};
    y.uop.opnd[0].captured = 1'b0;
    y.uop.opnd[0].ldep[1][0] = 1'b1;
    dsp_iq_write_ds[Q_IA][0] = x;
    dsp_iq_write_ds[Q_IA][1] = y;
    d_next();

    // Both picks inside the load shadows, then the L0 load misses and the L1 load hits
    lsu_cancel_ex[0].valid = 1'b1;
    lsu_cancel_ex[0].rob   = load.uop.ctl.rob;
    d_next();
    d_expect_pl(name, PORT_I0, 1);
    d_expect_pl(name, PORT_I1, 2);
    d_expect_count(name, Q_IA, 2);
    exe_int_result[5] = '{
        valid: 1'b1,
        rob: d_rob(30),
        dst: y.uop.opnd[0].tag,
        value: 64'h77,
        fflags: '0
    };
    d_next();

    // Rob 1 is back to waiting, and rob 2 stays issued until its shadow passes
    d_expect_pl(name, PORT_I0, -1);
    d_expect_pl(name, PORT_I1, -1);
    d_expect_count(name, Q_IA, 2);
    if (byp_exe_kill_ex[PORT_I0] !== 1'b1) dfail(name, "I0 micro-op not killed");
    if (byp_exe_kill_ex[PORT_I1] !== 1'b0) dfail(name, "I1 micro-op killed");
    d_next();
    d_expect_pl(name, PORT_I0, -1);
    d_expect_pl(name, PORT_I1, -1);
    d_expect_count(name, Q_IA, 1);
    exe_int_result[4] = '{
        valid: 1'b1,
        rob: load.uop.ctl.rob,
        dst: load.uop.ctl.dst,
        value: 64'h5a,
        fflags: '0
    };
    for (int n = 0; n < 4; n++) begin
      d_next();
      d_expect_pl(name, PORT_I1, -1);
      d_expect_pl(name, PORT_I0, (n == 2) ? 1 : -1);
    end
    d_expect_count(name, Q_IA, 0);
    $display("directed: %s done", name);
  endtask

  // Divides every third cycle on I3 and F1 with divide ready high, while I2 and F0 keep issuing
  task automatic d_divide_window();
    string name = "divide window";
    int i3[9] = '{-1, -1, 1, 6, 8, 2, 11, -1, 3};
    int i2[9] = '{-1, -1, 4, 5, 7, 9, 10, 12, -1};
    d_reset();
    for (int c = 0; c < 3; c++) begin
      for (int w = 0; w < 4; w++) begin
        int n = 1 + c * 4 + w;
        dsp_iq_write_ds[Q_IB][w] = d_uop(n <= 3 ? UC_DIV : UC_ALU, n);
        dsp_iq_write_ds[Q_FP][w] = d_uop(n <= 3 ? UC_FDIV : UC_FPU, 20 + n);
      end
      d_next();
    end

    // Compare the PL registers from cycle 3 on
    for (int t = 3; t < 9; t++) begin
      d_expect_pl(name, PORT_I3, i3[t]);
      d_expect_pl(name, PORT_I2, i2[t]);
      d_expect_pl(name, PORT_F1, i3[t] < 0 ? -1 : 20 + i3[t]);
      d_expect_pl(name, PORT_F0, i2[t] < 0 ? -1 : 20 + i2[t]);
      d_next();
    end
    d_expect_count(name, Q_IB, 0);
    d_expect_count(name, Q_FP, 0);
    $display("directed: %s done", name);
  endtask

  // Divides behind a 20-cycle unit on I3 and F1, with I2 and F0 issuing beside the busy units
  task automatic d_divide_unit();
    string name = "divide unit";
    int divides = 3;
    int presented[2][$];
    int busy_cycles[2];
    int n = 30;
    d_reset();
    d_unit_on = 1'b1;
    for (int k = 0; k < divides; k++) begin
      dsp_iq_write_ds[Q_IB][k] = d_uop(UC_DIV, 1 + k);
      dsp_iq_write_ds[Q_FP][k] = d_uop(UC_FDIV, 11 + k);
    end
    d_next();
    busy_cycles = '{0, 0};

    // Keep two ready ALU and two ready FP micro-ops arriving every cycle
    for (int t = 1; t < divides * (DIV_CYCLES + 3) + 6; t++) begin
      for (int w = 0; w < 2; w++) begin
        dsp_iq_write_ds[Q_IB][w] = d_uop(UC_ALU, n);
        dsp_iq_write_ds[Q_FP][w] = d_uop(UC_FPU, n);
        n++;
      end
      d_next();
      for (int u = 0; u < 2; u++) begin
        int port = (u == 0) ? PORT_I3 : PORT_F1;
        int pair = (u == 0) ? PORT_I2 : PORT_F0;
        if (byp_exe_valid_ex[port] && is_divide(uclass_e'(byp_exe_uop_ex[port].ctl.uclass)))
          presented[u].push_back(dcycle);
        if (dcycle >= 3 && !iq_byp_uop_pl[pair].valid)
          dfail(name, $sformatf("port %0d selected nothing with ready micro-ops waiting", pair));
        if (dcycle >= 3 && dcycle < d_unit_free[port] && iq_byp_uop_pl[pair].valid) busy_cycles[u]++;
      end
    end

    // Each divide goes on its port three cycles after the unit raises divide ready
    for (int u = 0; u < 2; u++) begin
      if (presented[u].size() != divides) begin
        dfail(name, $sformatf("unit %0d took %0d divides, expected %0d", u, presented[u].size(),
                              divides));
      end
      for (int k = 1; k < presented[u].size(); k++) begin
        if (presented[u][k] != presented[u][k-1] + DIV_CYCLES + 3) begin
          dfail(name, $sformatf("unit %0d divide %0d presented at %0d, expected %0d", u, k,
                                presented[u][k], presented[u][k-1] + DIV_CYCLES + 3));
        end
      end
      if (busy_cycles[u] < 40)
        dfail(name, $sformatf("only %0d cycles of issue beside busy unit %0d", busy_cycles[u], u));
    end
    $display("directed: %s done, %0d and %0d cycles of I2 and F0 issue beside a busy unit", name,
             busy_cycles[0], busy_cycles[1]);
  endtask

  // Divide ready low for many cycles, then the divides go in the second cycle after it rises
  task automatic d_divide_low();
    string name = "divide ready low";
    int low = 120;
    d_reset();
    exe_iq_div_ready_is[PORT_I3] = 1'b0;
    exe_iq_div_ready_is[PORT_F1] = 1'b0;
    dsp_iq_write_ds[Q_IB][0] = d_uop(UC_DIV, 1);
    dsp_iq_write_ds[Q_FP][0] = d_uop(UC_FDIV, 2);
    d_next();
    while (dcycle < low) begin
      d_expect_pl(name, PORT_I3, -1);
      d_expect_pl(name, PORT_F1, -1);
      d_next();
    end
    exe_iq_div_ready_is[PORT_I3] = 1'b1;
    exe_iq_div_ready_is[PORT_F1] = 1'b1;
    d_next();
    d_expect_pl(name, PORT_I3, -1);
    d_expect_pl(name, PORT_F1, -1);
    d_next();
    d_expect_pl(name, PORT_I3, 1);
    d_expect_pl(name, PORT_F1, 2);
    $display("directed: %s done", name);
  endtask

  // A divide killed in its load shadow still closes divides for two cycles
  task automatic d_divide_cancel();
    string name = "divide cancelled in the load shadow";
    iq_write_t load;
    iq_write_t first;
    d_reset();
    d_unit_on = 1'b1;
    load = d_uop(UC_LOAD, 0);
    load.uop.ctl.dst = '{rclass: RC_INT, idx: PREG_W'(240)};
    dsp_iq_write_ds[Q_LD][0] = load;
    repeat (4) d_next();

    // Rob 1 is woken by the load and selected in its shadow in cycle 5, and rob 2 is ready
    first = d_uop(UC_DIV, 1);
    first.uop.opnd[0].tag = load.uop.ctl.dst;
    first.uop.opnd[0].captured = 1'b0;
    first.uop.opnd[0].ldep[0][1] = 1'b1;
    dsp_iq_write_ds[Q_IB][0] = first;
    dsp_iq_write_ds[Q_IB][1] = d_uop(UC_DIV, 2);
    d_next();
    lsu_cancel_ex[0].valid = 1'b1;
    lsu_cancel_ex[0].rob   = load.uop.ctl.rob;
    d_next();
    d_expect_pl(name, PORT_I3, 1);
    d_next();
    d_expect_pl(name, PORT_I3, -1);
    if (byp_exe_kill_ex[PORT_I3] !== 1'b1) dfail(name, "divide in the load shadow not killed");
    d_next();
    d_expect_pl(name, PORT_I3, -1);
    d_next();
    d_expect_pl(name, PORT_I3, 2);
    $display("directed: %s done", name);
  endtask

  // A divide flushed in PL still closes divides for two cycles
  task automatic d_divide_flush();
    string name = "divide flushed in PL";
    d_reset();
    d_unit_on = 1'b1;

    // Rob 1 is older and becomes ready in cycle 2, after rob 2 was selected in cycle 1
    dsp_iq_write_ds[Q_IB][0] = d_uop(UC_DIV, 1, 1'b0);
    dsp_iq_write_ds[Q_IB][1] = d_uop(UC_DIV, 2);
    exe_int_result[0] = '{
        valid: 1'b1,
        rob: d_rob(30),
        dst: '{rclass: RC_INT, idx: PREG_W'(250)},
        value: 64'h3,
        fflags: '0
    };
    d_next();
    d_next();
    d_expect_pl(name, PORT_I3, 2);
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.flush_rob = d_rob(2);
    d_next();
    d_expect_pl(name, PORT_I3, -1);
    if (byp_exe_valid_ex[PORT_I3]) dfail(name, "flushed divide presented");
    d_next();
    d_expect_pl(name, PORT_I3, -1);
    d_next();
    d_expect_pl(name, PORT_I3, 1);
    $display("directed: %s done", name);
  endtask

  // An FP-to-integer micro-op kept off I3 by multiply bookings is selected two cycles after
  // the first such cycle, behind older multiplies and then ahead of younger ones
  task automatic d_f2i_fair();
    string name = "FP-to-integer behind multiplies";
    int n;
    d_reset();
    dsp_iq_write_ds[Q_IB][0] = d_uop(UC_MUL, 1);
    dsp_iq_write_ds[Q_IB][1] = d_uop(UC_MUL, 2);
    dsp_iq_write_ds[Q_IB][2] = d_uop(UC_F2I, 3);
    dsp_iq_write_ds[Q_IB][3] = d_uop(UC_MUL, 4);
    d_next();
    for (int w = 0; w < 4; w++) dsp_iq_write_ds[Q_IB][w] = d_uop(UC_MUL, 5 + w);
    d_next();
    d_expect_pl(name, PORT_I3, 1);
    d_next();
    d_expect_pl(name, PORT_I3, 2);
    d_next();
    d_expect_pl(name, PORT_I3, -1);
    d_next();
    d_expect_pl(name, PORT_I3, 3);
    for (int k = 4; k <= 8; k++) begin
      d_next();
      d_expect_pl(name, PORT_I3, k);
    end

    // The same with only younger multiplies, after the micro-op is woken in cycle 8
    d_reset();
    n = 11;
    dsp_iq_write_ds[Q_IB][0] = d_uop(UC_F2I, 10, 1'b0);
    for (int c = 0; c < 4; c++) begin
      for (int w = (c == 0) ? 1 : 0; w < 4; w++) dsp_iq_write_ds[Q_IB][w] = d_uop(UC_MUL, n++);
      d_next();
    end
    while (dcycle < 6) d_next();
    exe_int_result[0] = '{
        valid: 1'b1,
        rob: d_rob(30),
        dst: '{rclass: RC_INT, idx: PREG_W'(250)},
        value: 64'h3,
        fflags: '0
    };
    for (int t = 7; t <= 12; t++) begin
      d_next();
      d_expect_pl(name, PORT_I3, (t == 10) ? -1 : (t == 11) ? 10 : (t < 10) ? 10 + t - 1 : 19);
    end
    $display("directed: %s done", name);
  endtask

  // A multiply and a one-cycle micro-op on I3 that would meet on int bus 3
  task automatic d_bus_meet(bit i2_ready);
    string name = i2_ready ? "bus reservation of I3, I2 free" : "bus reservation of I3";
    d_reset();
    exe_iq_ready_is[PORT_I2] = i2_ready;
    dsp_iq_write_ds[Q_IB][0] = d_uop(UC_MUL, 1);
    d_next();
    d_next();
    d_expect_pl(name, PORT_I3, 1);
    dsp_iq_write_ds[Q_IB][0] = d_uop(UC_ALU, 2);
    d_next();

    // In this cycle the ALU micro-op would reach bus 3 with the multiply
    d_next();
    d_expect_pl(name, PORT_I3, -1);
    d_expect_pl(name, PORT_I2, i2_ready ? 2 : -1);
    if (!i2_ready) begin
      d_next();
      d_expect_pl(name, PORT_I3, 2);
    end
    d_expect_count(name, Q_IB, 0);
    $display("directed: %s done", name);
  endtask

  // Four writes and two picks in one cycle, a full queue, and three free entries
  task automatic d_writes();
    string name = "writes and count";
    int n = 100;
    d_reset();
    exe_iq_ready_is[PORT_I0] = 1'b0;
    exe_iq_ready_is[PORT_I1] = 1'b0;
    for (int k = 0; k < 6; k++) begin
      for (int w = 0; w < 4; w++) dsp_iq_write_ds[Q_IA][w] = d_uop(UC_ALU, n++, 1'b0);
      d_next();
    end
    dsp_iq_write_ds[Q_IA][0] = d_uop(UC_ALU, n++, 1'b0);
    dsp_iq_write_ds[Q_IA][1] = d_uop(UC_ALU, n++, 1'b0);
    dsp_iq_write_ds[Q_IA][2] = d_uop(UC_ALU, 1);
    dsp_iq_write_ds[Q_IA][3] = d_uop(UC_ALU, 2);
    exe_iq_ready_is[PORT_I0] = 1'b1;
    exe_iq_ready_is[PORT_I1] = 1'b1;
    d_next();

    // 28 entries: four writes while both ports pick
    d_expect_count(name, Q_IA, 28);
    for (int w = 0; w < 4; w++) dsp_iq_write_ds[Q_IA][w] = d_uop(UC_ALU, 3 + w);
    exe_iq_ready_is[PORT_I0] = 1'b0;
    exe_iq_ready_is[PORT_I1] = 1'b0;
    d_next();
    d_expect_pl(name, PORT_I0, 1);
    d_expect_pl(name, PORT_I1, 2);
    d_expect_count(name, Q_IA, 30);
    dsp_iq_write_ds[Q_IA][0] = d_uop(UC_ALU, 7);
    dsp_iq_write_ds[Q_IA][1] = d_uop(UC_ALU, 8);
    exe_iq_ready_is[PORT_I0] = 1'b1;
    exe_iq_ready_is[PORT_I1] = 1'b1;
    d_next();

    // Full, both picks, and the four writes leave in write order
    d_expect_pl(name, PORT_I0, -1);
    d_expect_count(name, Q_IA, 32);
    d_next();
    d_expect_pl(name, PORT_I0, 3);
    d_expect_pl(name, PORT_I1, 4);
    d_expect_count(name, Q_IA, 30);
    exe_iq_ready_is[PORT_I1] = 1'b0;
    dsp_iq_write_ds[Q_IA][0] = d_uop(UC_ALU, 9);
    d_next();
    d_expect_pl(name, PORT_I0, 5);
    d_expect_pl(name, PORT_I1, 6);
    d_expect_count(name, Q_IA, 29);

    // Three free entries take three writes and no more
    for (int w = 0; w < 3; w++) dsp_iq_write_ds[Q_IA][w] = d_uop(UC_ALU, 10 + w, 1'b0);
    exe_iq_ready_is[PORT_I0] = 1'b0;
    d_next();
    d_expect_pl(name, PORT_I0, 7);
    d_expect_pl(name, PORT_I1, -1);
    d_expect_count(name, Q_IA, 31);
    d_next();
    d_expect_count(name, Q_IA, 31);
    d_next();
    d_expect_pl(name, PORT_I0, -1);
    d_expect_count(name, Q_IA, 31);
    $display("directed: %s done", name);
  endtask

  // Bank room that lets the port of rank 1 through and holds the one of rank 2
  task automatic d_room_rank();
    string name = "room by rank";
    d_reset();
    int_room_wb[0] = ROOM_W'(1);
    fp_room_wb[0] = ROOM_W'(1);
    dsp_iq_write_ds[Q_IA][0] = d_uop(UC_ALU, 1, 1'b1, 0);
    dsp_iq_write_ds[Q_IA][1] = d_uop(UC_ALU, 2, 1'b1, 0);
    dsp_iq_write_ds[Q_IA][2] = d_uop(UC_ALU, 3, 1'b1, 1);
    dsp_iq_write_ds[Q_FP][0] = d_uop(UC_FPU, 4, 1'b1, 0);
    dsp_iq_write_ds[Q_FP][1] = d_uop(UC_FPU, 5, 1'b1, 0);
    d_next();
    d_next();
    d_expect_pl(name, PORT_I0, 1);
    d_expect_pl(name, PORT_I1, 3);
    d_expect_pl(name, PORT_F0, 4);
    d_expect_pl(name, PORT_F1, -1);
    d_next();
    d_expect_pl(name, PORT_I0, 2);
    d_expect_pl(name, PORT_I1, -1);
    d_expect_pl(name, PORT_F0, 5);
    d_expect_pl(name, PORT_F1, -1);

    // With room 2 the second port of each pair takes the bank again
    int_room_wb[0] = ROOM_W'(2);
    fp_room_wb[0] = ROOM_W'(2);
    dsp_iq_write_ds[Q_IA][0] = d_uop(UC_ALU, 6, 1'b1, 0);
    dsp_iq_write_ds[Q_IA][1] = d_uop(UC_ALU, 7, 1'b1, 0);
    dsp_iq_write_ds[Q_FP][0] = d_uop(UC_FPU, 8, 1'b1, 0);
    dsp_iq_write_ds[Q_FP][1] = d_uop(UC_FPU, 9, 1'b1, 0);
    d_next();
    d_next();
    d_expect_pl(name, PORT_I0, 6);
    d_expect_pl(name, PORT_I1, 7);
    d_expect_pl(name, PORT_F0, 8);
    d_expect_pl(name, PORT_F1, 9);
    $display("directed: %s done", name);
  endtask

  // Check the PL register of a port against a whole ROB id, wrap bit included
  function automatic void d_expect_pl_id(string name, int port, rob_id_t rob);
    if (!iq_byp_uop_pl[port].valid) begin
      dfail(name, $sformatf("port %0d selected none, expected rob %0d/%0d", port, rob.wrap,
                            rob.idx));
    end else if (iq_byp_uop_pl[port].uop.ctl.rob != rob) begin
      dfail(name, $sformatf("port %0d selected rob %0d/%0d, expected rob %0d/%0d", port,
                            iq_byp_uop_pl[port].uop.ctl.rob.wrap,
                            iq_byp_uop_pl[port].uop.ctl.rob.idx, rob.wrap, rob.idx));
    end
  endfunction

  function automatic void d_expect_result(string name, result_t held, int bus, bit valid,
                                          rob_id_t rob);
    if (held.valid !== valid) begin
      dfail(name, $sformatf("result register %0d valid %0b, expected %0b", bus, held.valid, valid));
    end else if (valid && held.rob != rob) begin
      dfail(name, $sformatf("result register %0d holds rob %0d/%0d, expected %0d/%0d", bus,
                            held.rob.wrap, held.rob.idx, rob.wrap, rob.idx));
    end
  endfunction

  function automatic void d_restore(rob_id_t flush);
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.kind = RK_MISPREDICT;
    rcv_all_restore_rs.flush_rob = flush;
  endfunction

  // A full ROB whose youngest branch mispredicts. The flush id is then the head's index with
  // the other wrap bit, a whole ROB ahead of the head, and nothing of the head may be lost.
  task automatic d_full_rob_flush();
    string name;
    rob_id_t head;
    rob_id_t flush;
    rob_id_t near_tail;
    iq_write_t w;
    for (int wrap = 0; wrap < 2; wrap++) begin
      head = '{wrap: 1'(wrap), idx: ROB_W'(37)};
      flush = '{wrap: ~head.wrap, idx: head.idx};
      near_tail = '{wrap: ~head.wrap, idx: head.idx - ROB_W'(2)};

      // Head entry waiting for its ports through the restore, then selected
      name = $sformatf("full ROB, waiting head entry, wrap %0d", wrap);
      d_reset();
      rob_all_head_rt = head;
      rob_all_scan_rt = head;
      exe_iq_ready_is[PORT_I0] = 1'b0;
      exe_iq_ready_is[PORT_I1] = 1'b0;
      w = d_uop(UC_ALU, 1);
      w.uop.ctl.rob = head;
      dsp_iq_write_ds[Q_IA][0] = w;
      w = d_uop(UC_ALU, 2);
      w.uop.ctl.rob = near_tail;
      dsp_iq_write_ds[Q_IA][1] = w;
      d_next();
      d_restore(flush);
      d_next();
      d_expect_count(name, Q_IA, 2);
      exe_iq_ready_is[PORT_I0] = 1'b1;
      exe_iq_ready_is[PORT_I1] = 1'b1;
      d_next();
      d_next();
      d_expect_pl_id(name, PORT_I0, head);
      d_expect_pl_id(name, PORT_I1, near_tail);
      d_next();
      if (!byp_exe_valid_ex[PORT_I0] || byp_exe_uop_ex[PORT_I0].ctl.rob != head)
        dfail(name, "head not presented on I0");
      d_expect_count(name, Q_IA, 0);

      // Head multiply in PL in the restore cycle, still presented and still broadcast
      name = $sformatf("full ROB, head in PL, wrap %0d", wrap);
      d_reset();
      rob_all_head_rt = head;
      rob_all_scan_rt = head;
      w = d_uop(UC_MUL, 3);
      w.uop.ctl.rob = head;
      dsp_iq_write_ds[Q_IB][0] = w;
      d_next();
      d_next();
      d_expect_pl_id(name, PORT_I3, head);
      d_restore(flush);
      d_next();
      if (!byp_exe_valid_ex[PORT_I3] || byp_exe_uop_ex[PORT_I3].ctl.rob != head)
        dfail(name, "head multiply not presented on I3");
      if (!iq_wake_is[PORT_I3].valid || iq_wake_is[PORT_I3].tag != w.uop.ctl.dst)
        dfail(name, "head multiply not broadcast");

      // Writes in the restore cycle: the head's id stays, the flush id goes
      name = $sformatf("full ROB, writes in the restore cycle, wrap %0d", wrap);
      d_reset();
      rob_all_head_rt = head;
      rob_all_scan_rt = head;
      w = d_uop(UC_ALU, 4);
      w.uop.ctl.rob = head;
      dsp_iq_write_ds[Q_IA][0] = w;
      w = d_uop(UC_ALU, 5);
      w.uop.ctl.rob = flush;
      dsp_iq_write_ds[Q_IA][1] = w;
      d_restore(flush);
      d_next();
      d_expect_count(name, Q_IA, 1);
      d_next();
      d_expect_pl_id(name, PORT_I0, head);
      d_expect_pl(name, PORT_I1, -1);

      // Results of the head in the restore cycle and in the flush cycle reach the result
      // registers, and one with the flush id does not
      for (int late = 0; late < 2; late++) begin
        name = $sformatf("full ROB, head results in the restore cycle, wrap %0d", wrap);
        if (late) name = $sformatf("full ROB, head results in the flush cycle, wrap %0d", wrap);
        d_reset();
        rob_all_head_rt = head;
        rob_all_scan_rt = head;
        d_restore(flush);
        if (late) d_next();
        exe_int_result[2] = '{
            valid: 1'b1,
            rob: head,
            dst: '{rclass: RC_INT, idx: PREG_W'(200)},
            value: 64'h11,
            fflags: '0
        };
        exe_fp_result[1] = '{
            valid: 1'b1,
            rob: head,
            dst: '{rclass: RC_FP, idx: PREG_W'(201)},
            value: 64'h22,
            fflags: '0
        };
        exe_int_result[3] = '{
            valid: 1'b1,
            rob: flush,
            dst: '{rclass: RC_INT, idx: PREG_W'(202)},
            value: 64'h33,
            fflags: '0
        };
        d_next();
        d_expect_result(name, byp_all_int_wb[2], 2, 1'b1, head);
        d_expect_result(name, byp_all_fp_wb[1], NUM_INT_BUSES + 1, 1'b1, head);
        d_expect_result(name, byp_all_int_wb[3], 3, 1'b0, flush);
      end
    end
    $display("directed: full ROB flush done");
  endtask

  task automatic run_directed();
    directed_errors = 0;
    d_pair_picks();
    d_port_only();
    d_pick_cancel();
    d_divide_window();
    d_divide_unit();
    d_divide_low();
    d_divide_cancel();
    d_divide_flush();
    d_f2i_fair();
    d_bus_meet(1'b0);
    d_bus_meet(1'b1);
    d_writes();
    d_room_rank();
    d_full_rob_flush();
    $display("directed: %0d errors", directed_errors);
  endtask

  initial begin
    int seed;
    int cycles;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    $display("tb_spk_iq: seed %0d, %0d cycles", seed, cycles);

    run_directed();

    // Reset the model
    cycle = -1;
    next_seq = 0;
    next_rob = '0;
    for (int t = 0; t < 256; t++) begin
      int_owner[t] = -1;
      fp_owner[t]  = -1;
    end
    for (int t = 0; t < CFG_SERVER.int_pregs; t++) int_free.push_back(t);
    for (int t = 0; t < CFG_SERVER.fp_pregs; t++) fp_free.push_back(t);
    for (int i = 0; i < RING; i++) begin
      rec[i].refs = 0;
      rec[i].in_recent = 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      exe_ready_prev[p] = 1'b0;
      sel_prev[p] = -1;
      div_unit_seq[p] = -1;
      div_low_until[p] = -1;
      div_sel_cycle[p] = -NEVER;
      div_ready_prev[p] = 1'b0;
      fair_limit[p] = NEVER;
      fair_next[p] = NEVER;
      for (int w = 0; w < WIN; w++) begin
        issue_cyc[p][w]  = -1;
        issue_kill[p][w] = 1'b0;
        wake_cyc[p][w]   = -1;
      end
    end
    for (int b = 0; b < NUM_BUSES; b++) begin
      held_seq[b] = -1;
      for (int w = 0; w < WIN; w++) begin
        bus_cyc[b][w] = -1;
        bus_release[b][w] = NEVER;
        bus_dead[b][w] = 1'b0;
      end
    end
    for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
      for (int w = 0; w < WIN; w++) begin
        miss_cyc[l][w]   = -1;
        cancel_cyc[l][w] = -1;
      end
    end
    draining = 1'b0;
    choose_mode(0);

    // Hold reset with idle inputs
    rst_n = 1'b0;
    dsp_iq_write_ds = '0;
    exe_iq_ready_is = '0;
    exe_iq_div_ready_is = '0;
    int_room_wb = '0;
    fp_room_wb = '0;
    rob_all_head_rt = '0;
    rob_all_scan_rt = '0;
    rcv_iq_order_rt = 1'b0;
    order_now = 1'b0;
    order_prev = 1'b0;
    order_until = -1;
    scan_prev = '0;
    rcv_all_restore_rs = '0;
    exe_int_result = '0;
    exe_fp_result = '0;
    lsu_cancel_ex = '0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    void'(create_uop());

    for (cycle = 0; cycle < cycles + DRAIN_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      if (cycle == cycles) begin
        draining = 1'b1;
        $display("[%0d] draining", cycle);
      end else if (cycle > 0 && cycle % PHASE_CYCLES == 0 && !draining) begin
        choose_mode(cycle / PHASE_CYCLES);
      end
      plan_cycle(cycle);
      #1;
      check_cycle(cycle);
      commit_cycle(cycle);
      if (cycle % REPORT_CYCLES == 0) report_progress();
    end

    report_progress();

    // Everything drains
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (queue[q].size() != 0 || iq_dsp_count_ds[q] != 0) begin
        fail($sformatf(
             "queue %0d did not drain: model %0d, count %0d", q, queue[q].size(), iq_dsp_count_ds[q]
             ));
      end
    end
    if (pend.size() != 0) fail("dispatch did not drain");

    require("dependent single-cycle micro-ops in consecutive cycles", cov_b2b);
    require("operand from the live bus", cov_live);
    require("operand from the result register", cov_held);
    require("operand captured in the select cycle", cov_capture_is);
    require("operand from the payload", cov_payload);
    require("operand captured by the snoop", cov_snoop);
    require("consumer written one cycle after the broadcast", cov_write1);
    require("consumer written two cycles after the broadcast", cov_write2);
    require("select withheld for bank room", cov_room_block);
    require("select withheld for a port's bus reservation", cov_bus_block);
    require("select withheld for port ready", cov_ready_block);
    require("serializing micro-op waiting for the ROB head", cov_serial_wait);
    require("serializing micro-op selected", cov_serial);
    require("restore keeping older entries", cov_restore_kept);
    require("flushed result dropped a cycle after its restore", cov_zombie);
    require("full pair queue", cov_full[Q_IA] + cov_full[Q_IB] + cov_full[Q_LD] + cov_full[Q_FP]);
    require("full store queue", cov_full[Q_ST]);
    require("load consumer selected in the cycle after the load's wakeup", cov_load_to_use);
    require("cancel of a woken source that was not selected", cov_cancel_waiting);
    require("cancel of a source woken before its queue write", cov_cancel_snoop);
    require("micro-op killed on its port", cov_kill);
    require("grandchild killed through its parent's wakeup", cov_kill_grandchild);
    require("killed micro-op selected again", cov_reissue);
    require("entry released when its load shadow passed", cov_shadow_leave);
    require("cancel in a restore cycle", cov_cancel_restore);
    require("cancel of a squashed load", cov_cancel_squashed);
    require("load held back in order mode", cov_order_wait);
    require("load at the scan pointer selected in order mode", cov_order_load);
    require("non-load younger than the scan pointer selected in order mode", cov_order_other);
    require("both picks of a pair in one cycle", cov_both_picks);
    require("second pick past the first pick's entry", cov_second_pick);
    require("room for the first port of a pair only", cov_rank_split);
    require("four writes to one queue in a cycle", cov_four_writes);
    require("divide withheld by divide ready", cov_divider_wait);
    require("divide withheld in the two cycles after a divide", cov_divide_window);
    require("divide ready held low for a long stretch", cov_divide_low);
    require("flushed divide dropped by its unit", cov_divider_flush);
    require("divide killed by a load cancel", cov_divider_kill);
    require("longer latency held for a micro-op kept off by a booking", cov_fair_hold);
    require("micro-op selected after a booking kept it off", cov_fair_served);

    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_spk_iq failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
