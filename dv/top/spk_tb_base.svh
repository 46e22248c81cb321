// Testbench log, knobs and micro-op records

class spk_tb_log;
  longint cycle;
  int errors;
  int max_errors = 20;
  string first;

  function void fail(string msg);
    errors++;
    if (errors == 1) first = $sformatf("cycle %0d: %s", cycle, msg);
    if (errors <= max_errors) $display("[%0d] ERROR: %s", cycle, msg);
  endfunction

  function void note(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction
endclass

// Stimulus settings of one test
class spk_tb_knobs;
  string test;
  int seed;
  int cycles = 20000;
  bit full_width = 1;
  int gap_pct = 0;
  int sp_pct = 20;
  int dep_span = 0;
  bit stated_lat = 0;
  bit div_always_ready = 0;
  bit own_stream_rng = 0;
  bit int_only = 0;
  bit all_sp = 0;
  int w_alu = 330;
  int w_branch = 115;
  int w_jal = 10;
  int w_jalr = 10;
  int w_mul = 30;
  int w_div = 4;
  int w_load = 160;
  int w_store = 80;
  int w_fpu = 190;
  int w_fdiv = 4;
  int w_f2i = 30;
  int w_sys = 0;
  int w_nop = 10;
  int mp_pm = 0;
  int wp_mp_pm = 0;
  int dec_fault_pm = 0;
  int exec_fault_pm = 0;
  int port_bp_pct = 0;
  logic [NUM_PORTS-1:0] bp_mask = '1;
  int commit_bp_pct = 0;
  int credit_hold_pct = 0;
  int replay_pm = 0;
  int precise_pct = 0;
  int irq_gap = 0;
  int load_miss_pm = 100;
  // Make a hit wait for bank room too, as a load-store unit that checks room at the hit may
  bit load_hit_room = 0;
  bit throwaway = 0;
  bit late_redirect = 0;
  bit allow_mp = 0;
  bit allow_replay = 0;
  bit allow_exc = 0;
  bit allow_irq = 0;
  bit addr_model = 0;
  bit drain_wait = 0;
  bit irq_on_access = 0;
  int device_cycles = 12;
  int device_pm = 0;
  int nonrep_viol_pct = 0;
  int store_lat_max = 4;
  bit device_store_wait = 0;

  // Idiom marks in the random stream, per mille of micro-ops, and idioms added between the
  // items of a directed script
  int idiom_pm = 0;
  bit idiom_insert = 0;
endclass

// Static micro-op at one fetch position
class spk_tb_item;
  dec_uop_t uop;
  int mark;
  bit end_group;
  int gap_after;
  bit exec_fault;
  logic [CAUSE_W-1:0] cause;
  bit force_mp;
  longint unsigned addr;
  bit device;
  spk_tb_item wrong_path[$];

  function new();
    uop   = '0;
    cause = '0;
  endfunction
endclass

// One fetched micro-op and its state in the reference model
class spk_tb_uop;
  longint unsigned ftag;
  longint unsigned pos;
  longint unsigned next_pos;
  dec_uop_t dec;
  int mark;
  bit mispredict;
  bit exec_fault;
  logic [CAUSE_W-1:0] exec_cause;
  bit reset_state;
  longint unsigned addr;
  bit device;

  longint unsigned kseq;
  bit kept;
  bit squashed;
  bit retired;
  bit issued;
  bit completed;
  bit has_result;
  bit fault_reported;
  bit precise_marked;
  bit resolved;
  bit region_end;
  bit bound;
  bit rtl_retired;
  bit ran;
  bit elim;

  // Eliminated move, the tag that RN2 showed for the destination, and the eliminated moves
  // that name this micro-op's register
  bit move;
  ptag_t rn_dst;
  spk_tb_uop sharers[$];
  longint ask_cycle;
  longint accept_cycle;
  longint issue_cycle;
  longint result_cycle;
  longint squash_cycle;
  longint resolve_cycle;
  longint rn2_cycle;
  longint due;

  // Load miss, kills and the stages seen at the probe points
  longint cancel_cycle;
  int kills;
  longint kill_cycle;
  longint rn1_first;
  longint rn1_last;
  longint rn2_last;
  longint rr_first;
  longint rr_last;
  longint iq_cycle;
  rob_id_t rob;
  logic [LQ_W-1:0] lq;
  logic [SQ_W-1:0] sq;
  spk_tb_uop prod[NUM_SRC];
  logic [XLEN-1:0] value;
  logic [FFLAGS_W-1:0] fflags;
  spk_tb_uop next_writer;
  int port;
  ptag_t ptag;
  bit bus_fp;
  int bus;

  // Clear every four-state field, because class members start as X
  function new();
    dec           = '0;
    value         = '0;
    fflags        = '0;
    exec_cause    = '0;
    rob           = '0;
    lq            = '0;
    sq            = '0;
    ptag          = '0;
    rn_dst        = '0;
    accept_cycle  = -1;
    issue_cycle   = -1;
    result_cycle  = -1;
    squash_cycle  = -1;
    resolve_cycle = -1;
    rn2_cycle     = -1;
    ask_cycle     = -1;
    cancel_cycle  = -1;
    kill_cycle    = -1;
    rn1_first     = -1;
    rn1_last      = -1;
    rn2_last      = -1;
    rr_first      = -1;
    rr_last       = -1;
    iq_cycle      = -1;
  endfunction

  // Check whether the micro-op allocates a destination register
  function bit writes_reg();
    if (dec.dst.rclass == RC_FP) return 1'b1;
    return dec.dst.rclass == RC_INT && dec.dst.idx != '0;
  endfunction

  function bit is_load();
    return dec.uclass == UC_LOAD;
  endfunction

  function bit is_store();
    return dec.uclass == UC_STORE;
  endfunction

  function bit takes_ckpt();
    return class_takes_ckpt(dec.uclass);
  endfunction

  function bit no_exec();
    return class_no_exec(dec.uclass) || dec.exc_valid;
  endfunction

  function string name();
    return $sformatf("ftag %0d (%s rob %0d.%0d)", ftag, dec.uclass.name(), rob.wrap, rob.idx);
  endfunction
endclass

// Map a register name to one of 64 logical slots
// Fetch tag as the port carries it: the low FTAG_W bits of the stream position
function automatic tag_t ftag_key(tag_t ftag);
  return ftag & ((tag_t'(1) << FTAG_W) - 1);
endfunction

function automatic int reg_key(areg_t r);
  return (r.rclass == RC_FP ? 32 : 0) + int'(r.idx);
endfunction

function automatic int rob_linear(rob_id_t r);
  return (r.wrap ? ROB_ENTRIES : 0) + int'(r.idx);
endfunction

// Check whether a micro-op is at or younger than a flush point. The point can lie a whole ROB
// ahead of the head, where rob_older() holds neither way, so the distance decides. An id in
// flight is at or after the point exactly when it lies less than a whole ROB ahead of it.
function automatic bit at_or_after_flush(rob_id_t id, rob_id_t point);
  return (rob_linear(id) - rob_linear(point) + 2 * ROB_ENTRIES) % (2 * ROB_ENTRIES) < ROB_ENTRIES;
endfunction
