// Spantik-PRF shared definitions

package spk_pkg;

  // Field widths (fixed at server size so reduced configurations fit the same structs)
  localparam int XLEN = 64;
  localparam int LREG_W = 5;
  localparam int PREG_W = 8;
  localparam int ROB_W = 8;
  localparam int CKPT_W = 6;
  localparam int LQ_W = 6;
  localparam int SQ_W = 6;
  localparam int BANK_W = 3;
  localparam int ROW_W = 5;
  localparam int ROOM_W = 4;
  localparam int IMM_W = 32;
  localparam int FUNC_W = 8;
  localparam int FTQ_W = 6;
  localparam int FOFS_W = 5;
  localparam int FTAG_W = FTQ_W + FOFS_W;
  localparam int CAUSE_W = 6;
  localparam int FFLAGS_W = 5;
  localparam int COUNT_W = 3;

  // Fixed widths of the pipeline
  localparam int DEC_WIDTH = 6;
  localparam int RET_WIDTH = 6;
  localparam int NUM_SRC = 3;
  localparam int NUM_BANKS = 8;
  localparam int BANK_READ_PORTS = 2;
  localparam int BANK_WRITE_PORTS = 2;
  localparam int NUM_PORTS = 9;
  localparam int NUM_INT_BUSES = 6;
  localparam int NUM_FP_BUSES = 4;
  localparam int NUM_BUSES = NUM_INT_BUSES + NUM_FP_BUSES;
  localparam int NUM_BRANCH_PORTS = 2;
  localparam int NUM_REPORTS = 4;
  localparam int NUM_LOAD_PORTS = 2;
  localparam int LDEP_AGES = 3;
  localparam int PERF_ADDR_W = 8;
  localparam int PERF_DATA_W = 64;
  localparam int NUM_QUEUES = 5;
  localparam int MAX_PICKS = 2;
  localparam int MAX_IQ_WRITES = 4;
  localparam int IQ_OCC_W = 6;
  localparam int MAX_CKPT_PER_GROUP = 3;
  localparam int MAX_REGION_ENDS = 2;
  localparam int MAX_PREGS = 256;

  // Share count of a register and the names that one bank can hold
  localparam int SHARE_W = 5;
  localparam int BANK_NAMES_W = LREG_W + 1;
  localparam int MAX_SLOTS = 33;
  localparam int MAX_HIST_DEPTH = 4;

  // RN1 finds a source ready once its result is in the WB registers, so in RR
  // the result of a ready source is at least three levels into the history
  localparam int HIST_FIRST_LEVEL = 3;

  // Configuration
  typedef struct packed {
    int unsigned int_pregs;
    int unsigned fp_pregs;
    int unsigned lregs;
    int unsigned banks;
    int unsigned ckpt_slots;
    int unsigned rob_entries;
    int unsigned dq_entries;
    int unsigned iq_pair_entries;
    int unsigned iq_store_entries;
    int unsigned wq_entries;
    int unsigned lq_entries;
    int unsigned sq_entries;
    int unsigned region_max;
    int unsigned lat_alu;
    int unsigned lat_mul;
    int unsigned lat_f2i;
    int unsigned lat_fpu;
    int unsigned lat_load;
    int unsigned hist_depth;
  } cfg_t;

  localparam cfg_t CFG_SERVER = '{
      int_pregs: 224,
      fp_pregs: 192,
      lregs: 32,
      banks: 8,
      ckpt_slots: 33,
      rob_entries: 224,
      dq_entries: 18,
      iq_pair_entries: 32,
      iq_store_entries: 16,
      wq_entries: 8,
      lq_entries: 64,
      sq_entries: 48,
      region_max: 32,
      lat_alu: 1,
      lat_mul: 3,
      lat_f2i: 2,
      lat_fpu: 4,
      lat_load: 3,
      hist_depth: 4
  };

  // Reduced size for formal harnesses of single units
  localparam cfg_t CFG_FORMAL = '{
      int_pregs: 16,
      fp_pregs: 16,
      lregs: 8,
      banks: 8,
      ckpt_slots: 5,
      rob_entries: 16,
      dq_entries: 18,
      iq_pair_entries: 4,
      iq_store_entries: 4,
      wq_entries: 2,
      lq_entries: 4,
      sq_entries: 4,
      region_max: 8,
      lat_alu: 1,
      lat_mul: 3,
      lat_f2i: 2,
      lat_fpu: 4,
      lat_load: 3,
      hist_depth: 4
  };

  // Register classes and micro-op classes
  typedef enum logic [1:0] {
    RC_NONE = 2'd0,
    RC_INT  = 2'd1,
    RC_FP   = 2'd2
  } rclass_e;

  typedef enum logic [3:0] {
    UC_NOP    = 4'd0,
    UC_ALU    = 4'd1,
    UC_BRANCH = 4'd2,
    UC_JAL    = 4'd3,
    UC_JALR   = 4'd4,
    UC_MUL    = 4'd5,
    UC_DIV    = 4'd6,
    UC_LOAD   = 4'd7,
    UC_STORE  = 4'd8,
    UC_FPU    = 4'd9,
    UC_FDIV   = 4'd10,
    UC_F2I    = 4'd11,
    UC_SYS    = 4'd12
  } uclass_e;

  typedef enum logic [3:0] {
    PORT_I0 = 4'd0,
    PORT_I1 = 4'd1,
    PORT_I2 = 4'd2,
    PORT_I3 = 4'd3,
    PORT_L0 = 4'd4,
    PORT_L1 = 4'd5,
    PORT_S0 = 4'd6,
    PORT_F0 = 4'd7,
    PORT_F1 = 4'd8
  } port_e;

  // Issue queues, each serving one port or a pair of ports
  typedef enum logic [2:0] {
    Q_IA = 3'd0,
    Q_IB = 3'd1,
    Q_LD = 3'd2,
    Q_FP = 3'd3,
    Q_ST = 3'd4
  } queue_e;

  typedef enum logic [2:0] {
    RK_MISPREDICT = 3'd0,
    RK_REPLAY     = 3'd1,
    RK_EXCEPTION  = 3'd2,
    RK_INTERRUPT  = 3'd3,
    RK_SERIAL     = 3'd4,
    RK_TRAP       = 3'd5,
    RK_BOUND      = 3'd6
  } rkind_e;

  // Register names
  typedef struct packed {
    rclass_e rclass;
    logic [LREG_W-1:0] idx;
  } areg_t;

  typedef struct packed {
    rclass_e rclass;
    logic [PREG_W-1:0] idx;
  } ptag_t;

  // ROB index with a wrap bit; age order is decided by rob_older()
  typedef struct packed {
    logic wrap;
    logic [ROB_W-1:0] idx;
  } rob_id_t;

  // Idiom mark of a decoded micro-op
  typedef enum logic [1:0] {
    ID_NONE  = 2'd0,
    ID_CONST = 2'd1,
    ID_MOVE  = 2'd2
  } idiom_e;

  localparam int CONST_IDX_W = 2;

  typedef struct packed {
    idiom_e kind;
    logic [CONST_IDX_W-1:0] const_idx;
  } idiom_t;

  // Decode port
  typedef struct packed {
    logic valid;
    uclass_e uclass;
    logic [FUNC_W-1:0] func;
    areg_t [NUM_SRC-1:0] src;
    areg_t dst;
    logic [IMM_W-1:0] imm;
    logic [FTAG_W-1:0] ftag;
    logic exc_valid;
    logic [CAUSE_W-1:0] exc_cause;
    idiom_t idiom;
  } dec_uop_t;

  typedef struct packed {
    logic new_stream;
    dec_uop_t [DEC_WIDTH-1:0] uop;
  } dec_group_t;

  // Renamed source: zero marks x0, ready marks a value computed at rename
  typedef struct packed {
    ptag_t tag;
    logic  zero;
    logic  ready;
  } ren_src_t;

  // Restore point of a branch bound to an older checkpoint: the position of that
  // checkpoint (the ROB index of the micro-op that took it, or the committed
  // checkpoint) and its restart point. Decode restarts after the micro-op with
  // fetch tag ftag, or at it when at is set (a committed checkpoint written by
  // reset, a trap, an interrupt or a retirement-map restore).
  typedef struct packed {
    logic committed;
    rob_id_t rob;
    logic at;
    logic [FTAG_W-1:0] ftag;
  } bound_pt_t;

  // Renamed micro-op, carried from RN1 to DS with the same slot position in every stage
  // elim marks a micro-op completed at rename: it takes no register, queue entry or port.
  // move marks an eliminated move, whose destination names the register of its source
  // 0, and move_ready keeps that source's ready bit at rename for the RN2 snoop.
  typedef struct packed {
    logic valid;
    logic elim;
    logic move;
    logic move_ready;
    uclass_e uclass;
    logic [FUNC_W-1:0] func;
    logic [IMM_W-1:0] imm;
    logic [FTAG_W-1:0] ftag;
    logic exc_valid;
    logic [CAUSE_W-1:0] exc_cause;
    ren_src_t [NUM_SRC-1:0] src;
    ptag_t dst;
    logic [LREG_W-1:0] dst_lreg;
    logic [PREG_W-1:0] prev;
    logic ckpt_valid;
    logic [CKPT_W-1:0] ckpt;
    logic [CKPT_W-1:0] bound;
    bound_pt_t bound_pt;
    rob_id_t rob;
    logic [LQ_W-1:0] lq;
    logic [SQ_W-1:0] sq;
  } ren_uop_t;

  // Load dependence of a speculatively woken value
  // Bit [l][k] is set when the value rests on the hit of the load whose wakeup
  // left port L<l> k+1 cycles before the cycle in which the bits are held.
  typedef logic [NUM_LOAD_PORTS-1:0][LDEP_AGES-1:0] ldep_t;

  // Operand state in the snoop, the issue queues and the issue registers
  typedef struct packed {
    ptag_t tag;
    logic ready;
    logic captured;
    ldep_t ldep;
    logic [XLEN-1:0] value;
  } opnd_t;

  // Fields of a micro-op that pass unchanged from the queue write to the issue port
  typedef struct packed {
    uclass_e uclass;
    logic [FUNC_W-1:0] func;
    logic [IMM_W-1:0] imm;
    logic [FTAG_W-1:0] ftag;
    rob_id_t rob;
    ptag_t dst;
    logic [LQ_W-1:0] lq;
    logic [SQ_W-1:0] sq;
    logic bound;
    bound_pt_t bound_pt;
  } uop_ctl_t;

  // Issue-queue entry and PL-stage micro-op
  typedef struct packed {
    uop_ctl_t ctl;
    opnd_t [NUM_SRC-1:0] opnd;
  } iq_uop_t;

  typedef struct packed {
    logic valid;
    iq_uop_t uop;
  } iq_write_t;

  // Issue port
  typedef struct packed {
    uop_ctl_t ctl;
    logic [NUM_SRC-1:0][XLEN-1:0] opnd;
  } iss_uop_t;

  // Result bus
  typedef struct packed {
    logic valid;
    rob_id_t rob;
    ptag_t dst;
    logic [XLEN-1:0] value;
    logic [FFLAGS_W-1:0] fflags;
  } result_t;

  // Tag broadcast for the wakeup of fixed-latency consumers
  // ldep is the load dependence that a woken source holds from the next cycle.
  typedef struct packed {
    logic  valid;
    ptag_t tag;
    ldep_t ldep;
  } wake_t;

  // Events
  typedef struct packed {
    logic valid;
    rob_id_t rob;
    logic [FTAG_W-1:0] ftag;
    logic mispredict;
    logic bound;
    bound_pt_t bound_pt;
  } resolve_t;

  typedef struct packed {
    logic valid;
    rob_id_t rob;
    logic precise;
  } violation_t;

  typedef struct packed {
    logic valid;
    rob_id_t rob;
    logic complete;
    logic exc_valid;
    logic [CAUSE_W-1:0] exc_cause;
  } report_t;

  // Load miss, reported in the cycle in which the load's hit result would be on its bus
  typedef struct packed {
    logic valid;
    rob_id_t rob;
  } cancel_t;

  typedef struct packed {
    logic [COUNT_W-1:0] lq;
    logic [COUNT_W-1:0] sq;
  } credit_t;

  // Commit port
  typedef struct packed {
    logic [COUNT_W-1:0]  retired;
    logic [COUNT_W-1:0]  loads;
    logic [COUNT_W-1:0]  stores;
    logic [FFLAGS_W-1:0] fflags;
  } commit_t;

  // Event counter register port
  typedef struct packed {
    logic valid;
    logic write;
    logic [PERF_ADDR_W-1:0] addr;
    logic [PERF_DATA_W-1:0] wdata;
  } perf_req_t;

  typedef struct packed {
    logic valid;
    logic [PERF_DATA_W-1:0] rdata;
  } perf_rsp_t;

  // Reason that RN1 left an offered micro-op behind, at most one bit set
  typedef struct packed {
    logic rn2_held;
    logic rob;
    logic preg;
    logic ckpt;
    logic lsq;
    logic serial;
  } perf_stall_t;

  // Redirect outputs
  typedef struct packed {
    logic valid;
    rkind_e kind;
    rob_id_t rob;
    logic [LQ_W-1:0] lq_tail;
    logic [SQ_W-1:0] sq_tail;
    rob_id_t branch_rob;
    logic [FTAG_W-1:0] branch_ftag;
  } flush_t;

  typedef struct packed {
    logic valid;
    logic interrupt;
    logic [CAUSE_W-1:0] cause;
    logic [FTAG_W-1:0] ftag;
  } trap_t;

  // Restore command, decided and applied in the restore cycle
  typedef struct packed {
    logic valid;
    rkind_e kind;
    logic retire_map;
    logic [CKPT_W-1:0] slot;
    rob_id_t flush_rob;
  } restore_t;

  // Checkpoint on the youngest renamed micro-op, taken while rename is idle
  typedef struct packed {
    logic valid;
    logic [CKPT_W-1:0] slot;
  } close_t;

  // Select of a fixed-latency writer, for the room count of its bank
  typedef struct packed {
    logic valid;
    ptag_t dst;
    logic [2:0] latency;
  } select_t;

  // PL-stage micro-op from a queue to its issue register
  typedef struct packed {
    logic valid;
    iq_uop_t uop;
  } pl_uop_t;

  // Bank read request and the route of one source to a bank read port
  typedef struct packed {
    logic valid;
    logic [ROW_W-1:0] row;
  } bank_read_t;

  typedef struct packed {
    logic valid;
    rclass_e rclass;
    logic [BANK_W-1:0] bank;
    logic port;
  } read_route_t;

  // Result tag of one bus in the history
  typedef struct packed {
    logic  valid;
    ptag_t tag;
  } hist_tag_t;

  // History entry that one source takes in RR
  // Bit k-1 of level names the WB registers of k cycles before. Buses are numbered
  // integer first, then FP.
  typedef struct packed {
    logic valid;
    logic [MAX_HIST_DEPTH-1:0] level;
    logic [NUM_BUSES-1:0] bus;
  } hist_route_t;

  // Exception at the head region, as the ROB reports it to recovery
  typedef struct packed {
    logic valid;
    rob_id_t rob;
    logic [CAUSE_W-1:0] cause;
    logic [FTAG_W-1:0] ftag;
    logic at_head;
    logic replay;
  } rob_exc_t;

  // Retire slot and checkpoint commit
  typedef struct packed {
    logic valid;
    logic move;
    ptag_t dst;
    logic [LREG_W-1:0] dst_lreg;
    logic [PREG_W-1:0] prev;
  } retire_t;

  typedef struct packed {
    logic [MAX_REGION_ENDS-1:0] valid;
    logic [MAX_REGION_ENDS-1:0][CKPT_W-1:0] slot;
  } ckpt_commit_t;

  // Constant registers, above the physical registers of each file
  localparam int NUM_INT_CONSTS = 3;
  localparam int NUM_FP_CONSTS = 2;

  localparam logic [NUM_INT_CONSTS-1:0][XLEN-1:0] INT_CONST_VALUE = {
    64'hFFFF_FFFF_FFFF_FFFF, 64'h0000_0000_0000_0001, 64'h0000_0000_0000_0000
  };

  // Index 1 is single-precision +0.0 NaN-boxed in a 64-bit register
  localparam logic [NUM_FP_CONSTS-1:0][XLEN-1:0] FP_CONST_VALUE = {
    64'hFFFF_FFFF_0000_0000, 64'h0000_0000_0000_0000
  };

  // Physical registers of a file, which is also the tag of its first constant
  function automatic int unsigned file_pregs(cfg_t cfg, rclass_e rclass);
    return (rclass == RC_FP) ? cfg.fp_pregs : cfg.int_pregs;
  endfunction

  function automatic logic const_idx_valid(rclass_e rclass, logic [CONST_IDX_W-1:0] idx);
    if (rclass == RC_INT) return int'(idx) < NUM_INT_CONSTS;
    if (rclass == RC_FP) return int'(idx) < NUM_FP_CONSTS;
    return 1'b0;
  endfunction

  function automatic logic [PREG_W-1:0] const_preg(cfg_t cfg, rclass_e rclass,
                                                   logic [CONST_IDX_W-1:0] idx);
    return PREG_W'(file_pregs(cfg, rclass)) + PREG_W'(idx);
  endfunction

  // A register number at or above the file's physical registers names a constant
  function automatic logic preg_is_const(cfg_t cfg, rclass_e rclass, logic [PREG_W-1:0] preg);
    if (rclass == RC_INT) return int'(preg) >= int'(cfg.int_pregs);
    if (rclass == RC_FP) return int'(preg) >= int'(cfg.fp_pregs);
    return 1'b0;
  endfunction

  function automatic logic tag_is_const(cfg_t cfg, ptag_t tag);
    return preg_is_const(cfg, tag.rclass, tag.idx);
  endfunction

  function automatic logic [XLEN-1:0] const_value(cfg_t cfg, ptag_t tag);
    logic [PREG_W-1:0] offset;
    offset = tag.idx - PREG_W'(file_pregs(cfg, tag.rclass));
    if (tag.rclass == RC_FP) return (int'(offset) < NUM_FP_CONSTS) ? FP_CONST_VALUE[offset] : '0;
    return (int'(offset) < NUM_INT_CONSTS) ? INT_CONST_VALUE[offset] : '0;
  endfunction

  // Age order of two ROB ids that are fewer than rob_entries apart
  function automatic logic rob_older(rob_id_t a, rob_id_t b);
    if (a.wrap == b.wrap) return a.idx < b.idx;
    return a.idx > b.idx;
  endfunction

  // The id after a full ROB has the head's index and the other wrap bit, a
  // whole ROB ahead, where rob_older() holds neither way. Test it for equality
  // first, so that the head of a full ROB is never taken for the flush point.
  function automatic logic rob_at_or_after(rob_id_t id, rob_id_t point);
    return (id == point) || rob_older(point, id);
  endfunction

  function automatic rob_id_t rob_add(rob_id_t a, int unsigned n, int unsigned entries);
    rob_id_t result;
    logic [ROB_W:0] sum;
    sum = {1'b0, a.idx} + (ROB_W + 1)'(n);
    if (sum >= (ROB_W + 1)'(entries)) begin
      result.idx  = ROB_W'(sum - (ROB_W + 1)'(entries));
      result.wrap = ~a.wrap;
    end else begin
      result.idx  = sum[ROB_W-1:0];
      result.wrap = a.wrap;
    end
    return result;
  endfunction

  // Bank of a physical register and its row in the bank
  function automatic logic [BANK_W-1:0] preg_bank(logic [PREG_W-1:0] preg);
    return preg[BANK_W-1:0];
  endfunction

  function automatic logic [ROW_W-1:0] preg_row(logic [PREG_W-1:0] preg);
    return preg[PREG_W-1:BANK_W];
  endfunction

  // Classes each port executes
  function automatic logic port_accepts(port_e port, uclass_e uclass);
    unique case (port)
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

  // Queue of each port, and the port of each pick of a queue
  localparam logic [NUM_PORTS-1:0][2:0] PORT_QUEUE = {
    Q_FP, Q_FP, Q_ST, Q_LD, Q_LD, Q_IB, Q_IB, Q_IA, Q_IA
  };

  localparam logic [NUM_QUEUES-1:0][MAX_PICKS-1:0][3:0] QUEUE_PORT = {
    {PORT_S0, PORT_S0},
    {PORT_F1, PORT_F0},
    {PORT_L1, PORT_L0},
    {PORT_I3, PORT_I2},
    {PORT_I1, PORT_I0}
  };

  function automatic queue_e port_queue(port_e port);
    return queue_e'(PORT_QUEUE[port]);
  endfunction

  function automatic port_e queue_port(queue_e queue, int unsigned pick);
    return port_e'(QUEUE_PORT[queue][pick]);
  endfunction

  function automatic int unsigned queue_picks(queue_e queue);
    return (queue == Q_ST) ? 1 : 2;
  endfunction

  function automatic int unsigned queue_writes(queue_e queue);
    return (queue == Q_ST) ? 2 : 4;
  endfunction

  function automatic int unsigned queue_entries(cfg_t cfg, queue_e queue);
    return (queue == Q_ST) ? cfg.iq_store_entries : cfg.iq_pair_entries;
  endfunction

  // Writer rank of every port in each register file, zero where the port writes no register
  // of that file. Select and the bank room count both read this one table.
  localparam int PORT_RANK_W = 3;
  localparam int NUM_INT_RANKS = 6;
  localparam int NUM_FP_RANKS = 4;

  localparam logic [NUM_PORTS-1:0][PORT_RANK_W-1:0] PORT_INT_RANK = {
    3'd0, 3'd0, 3'd0, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1
  };

  localparam logic [NUM_PORTS-1:0][PORT_RANK_W-1:0] PORT_FP_RANK = {
    3'd2, 3'd1, 3'd0, 3'd4, 3'd3, 3'd0, 3'd0, 3'd0, 3'd0
  };

  function automatic int unsigned port_rank(rclass_e rclass, port_e port);
    if (rclass == RC_FP) return int'(PORT_FP_RANK[port]);
    if (rclass == RC_INT) return int'(PORT_INT_RANK[port]);
    return 0;
  endfunction

  // Port that writes a file with a given rank, from the same table
  function automatic port_e rank_port(rclass_e rclass, int unsigned rank);
    port_e result = PORT_I0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rank != 0 && port_rank(rclass, port_e'(p)) == rank) result = port_e'(p);
    end
    return result;
  endfunction

  // Fixed latency of a class in cycles, zero for variable latency
  function automatic int unsigned class_latency(cfg_t cfg, uclass_e uclass);
    unique case (uclass)
      UC_ALU, UC_BRANCH, UC_JAL, UC_JALR, UC_SYS: return cfg.lat_alu;
      UC_MUL: return cfg.lat_mul;
      UC_F2I: return cfg.lat_f2i;
      UC_FPU: return cfg.lat_fpu;
      default: return 0;
    endcase
  endfunction

  // Load dependence one cycle later, with the loads resolved this cycle dropped
  function automatic ldep_t ldep_age(ldep_t ldep);
    ldep_t result;
    for (int l = 0; l < NUM_LOAD_PORTS; l++) begin
      result[l] = {ldep[l][LDEP_AGES-2:0], 1'b0};
    end
    return result;
  endfunction

  // A load dependence that the registered cancel of this cycle hits
  function automatic logic ldep_cancelled(ldep_t ldep, logic [NUM_LOAD_PORTS-1:0] cancel);
    logic hit = 1'b0;
    for (int l = 0; l < NUM_LOAD_PORTS; l++) hit |= ldep[l][LDEP_AGES-1] && cancel[l];
    return hit;
  endfunction

  // Micro-ops that take a checkpoint of their own
  function automatic logic class_takes_ckpt(uclass_e uclass);
    return uclass inside {UC_BRANCH, UC_JALR, UC_SYS};
  endfunction

  // Micro-ops that complete without execution
  function automatic logic class_no_exec(uclass_e uclass);
    return uclass == UC_NOP;
  endfunction

endpackage
