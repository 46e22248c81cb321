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

  typedef longint unsigned tag_t;

  `include "spk_tb_base.svh"
  `include "spk_tb_model.svh"
  `include "spk_tb_stream.svh"
  `include "spk_tb_cosim.svh"
  `include "spk_tb_exec.svh"
  `include "spk_tb_filter.svh"
  `include "spk_tb_perf.svh"
  `include "spk_tb_env.svh"
  `include "spk_tb_cosim_test.svh"

endpackage
