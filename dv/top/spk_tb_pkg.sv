// Top-level testbench classes

package spk_tb_pkg;
  import spk_pkg::*;

  localparam int INT_PREGS = CFG_SERVER.int_pregs;
  localparam int FP_PREGS = CFG_SERVER.fp_pregs;
  localparam int ROB_ENTRIES = CFG_SERVER.rob_entries;
  localparam int LQ_ENTRIES = CFG_SERVER.lq_entries;
  localparam int SQ_ENTRIES = CFG_SERVER.sq_entries;
  localparam int PROLOGUE_LEN = 63;
  localparam int WATCHDOG_CYCLES = 2000;

  // Idiom marks of the recovery tests, per mille of random micro-ops. About two thirds of the
  // marks rename to a constant, so one micro-op in twelve is eliminated.
  localparam int IDIOM_PM = 120;

  // Execution latencies of rand_stream, where every unit returns at its stated latency. Loads
  // hit at the load hit latency of the configuration, and divides, which have no latency in the
  // configuration, return at a fixed midpoint of the range that the other tests draw from.
  localparam int LOAD_HIT_LATENCY = int'(CFG_SERVER.lat_load);
  localparam int DIV_LATENCY = 20;
  localparam int FDIV_LATENCY = 20;
  localparam int STORE_LATENCY = 1;

  // Dependence distances of rand_stream, uniform from 1 to DEP_SPAN micro-ops. The span was
  // calibrated on the block at seed 11 for 40% of sources ready at rename.
  localparam int DEP_SPAN = 175;

  typedef longint unsigned tag_t;

  function automatic string class_label(int c);
    uclass_e uclass;
    uclass = uclass_e'(c);
    return uclass.name();
  endfunction

  // Latency of a micro-op class with every unit returning at its stated latency
  function automatic int stated_latency(uclass_e uclass);
    case (uclass)
      UC_LOAD:  return LOAD_HIT_LATENCY;
      UC_DIV:   return DIV_LATENCY;
      UC_FDIV:  return FDIV_LATENCY;
      UC_STORE: return STORE_LATENCY;
      default:  return int'(class_latency(CFG_SERVER, uclass));
    endcase
  endfunction

  // Ports of each class, from the class table of the interface guide
  function automatic bit spec_port_accepts(port_e port, uclass_e uclass);
    case (uclass)
      UC_ALU:                       return port inside {PORT_I0, PORT_I1, PORT_I2, PORT_I3};
      UC_BRANCH, UC_JAL, UC_JALR:   return port inside {PORT_I0, PORT_I1};
      UC_SYS:                       return port == PORT_I0;
      UC_MUL, UC_DIV, UC_F2I:       return port == PORT_I3;
      UC_LOAD:                      return port inside {PORT_L0, PORT_L1};
      UC_STORE:                     return port == PORT_S0;
      UC_FPU:                       return port inside {PORT_F0, PORT_F1};
      UC_FDIV:                      return port == PORT_F1;
      default:                      return 1'b0;
    endcase
  endfunction

  // Constant registers as the interface guide lists them, kept apart from the table in spk_pkg.
  // Their tags follow the physical registers of each file.
  localparam logic [XLEN-1:0] INT_CONSTANTS[3] = '{64'h0, 64'h1, 64'hFFFF_FFFF_FFFF_FFFF};
  localparam logic [XLEN-1:0] FP_CONSTANTS[2] = '{64'h0, 64'hFFFF_FFFF_0000_0000};

  function automatic int constant_count(rclass_e rclass);
    return rclass == RC_FP ? $size(FP_CONSTANTS) : $size(INT_CONSTANTS);
  endfunction

  function automatic int first_constant(rclass_e rclass);
    return rclass == RC_FP ? FP_PREGS : INT_PREGS;
  endfunction

  function automatic bit zero_or_none(areg_t a);
    return a.rclass == RC_NONE || a.rclass == RC_INT && a.idx == '0;
  endfunction

  // Constant that rename gives a marked micro-op, or -1 when the micro-op executes. Marks
  // count on ALU and FP arithmetic micro-ops only, and a move of x0 is constant 0 of the
  // destination's file when no other source names a register.
  function automatic int idiom_constant(dec_uop_t u);
    bit renamed;
    renamed = u.dst.rclass == RC_FP || u.dst.rclass == RC_INT && u.dst.idx != '0;
    if (!renamed || !(u.uclass inside {UC_ALU, UC_FPU})) return -1;
    if (u.idiom.kind == ID_CONST && int'(u.idiom.const_idx) < constant_count(u.dst.rclass))
      return int'(u.idiom.const_idx);
    if (u.idiom.kind == ID_MOVE && u.src[0].rclass == RC_INT && u.src[0].idx == '0 &&
        zero_or_none(u.src[1]) && zero_or_none(u.src[2]))
      return 0;
    return -1;
  endfunction

  function automatic ptag_t constant_tag(rclass_e rclass, int index);
    return '{rclass: rclass, idx: PREG_W'(first_constant(rclass) + index)};
  endfunction

  function automatic logic [XLEN-1:0] constant_value(rclass_e rclass, int index);
    return rclass == RC_FP ? FP_CONSTANTS[index] : INT_CONSTANTS[index];
  endfunction

  // Check whether a tag names a constant register
  function automatic bit is_constant_tag(ptag_t tag);
    int offset;
    offset = int'(tag.idx) - first_constant(tag.rclass);
    return tag.rclass != RC_NONE && offset >= 0 && offset < constant_count(tag.rclass);
  endfunction

  `include "spk_tb_base.svh"
  `include "spk_tb_model.svh"
  `include "spk_tb_ideal.svh"
  `include "spk_tb_stream.svh"
  `include "spk_tb_cosim.svh"
  `include "spk_tb_rate.svh"
  `include "spk_tb_exec.svh"
  `include "spk_tb_filter.svh"
  `include "spk_tb_perf.svh"
  `include "spk_tb_env.svh"
  `include "spk_tb_cosim_test.svh"

endpackage
