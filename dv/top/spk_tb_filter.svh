// Filtered-register read check

class spk_tb_filter;
  virtual spk_tb_if vif;
  spk_tb_log log;

  // Last write of each register was filtered, with its cycle and ROB id
  bit int_filtered[MAX_PREGS];
  bit fp_filtered[MAX_PREGS];
  longint int_cycle[MAX_PREGS];
  longint fp_cycle[MAX_PREGS];
  rob_id_t int_rob[MAX_PREGS];
  rob_id_t fp_rob[MAX_PREGS];

  // Figures
  longint reads_checked;
  longint filtered_seen;
  longint filtered_reads;

  function new(virtual spk_tb_if vif_h, spk_tb_log log_h);
    vif = vif_h;
    log = log_h;
    clear();
  endfunction

  function void clear();
    foreach (int_filtered[p]) begin
      int_filtered[p] = 0;
      fp_filtered[p]  = 0;
      int_cycle[p]    = -1;
      fp_cycle[p]     = -1;
      int_rob[p]      = '0;
      fp_rob[p]       = '0;
    end
  endfunction

  // Check the bank reads of this cycle, then note the writes in the result registers
  function void step(longint cycle);
    if (!vif.rst_n) begin
      clear();
      return;
    end

    // Check every bank read port
    for (int b = 0; b < NUM_BANKS; b++)
    for (int port = 0; port < BANK_READ_PORTS; port++) begin
      if (vif.probe_int_read_rr[b][port].valid)
        check_read(RC_INT, int'(vif.probe_int_read_rr[b][port].row) * NUM_BANKS + b, b, port);
      if (vif.probe_fp_read_rr[b][port].valid)
        check_read(RC_FP, int'(vif.probe_fp_read_rr[b][port].row) * NUM_BANKS + b, b, port);
    end

    // Note each write at WB as filtered or kept
    for (int bus = 0; bus < NUM_INT_BUSES; bus++)
    note_write(vif.probe_int_wb[bus], vif.probe_int_keep_wb[bus], cycle);
    for (int bus = 0; bus < NUM_FP_BUSES; bus++)
    note_write(vif.probe_fp_wb[bus], vif.probe_fp_keep_wb[bus], cycle);
  endfunction

  function void check_read(rclass_e rclass, int preg, int bank, int port);
    bit filtered;
    longint when;
    rob_id_t rob;
    reads_checked++;
    filtered = rclass == RC_INT ? int_filtered[preg] : fp_filtered[preg];
    if (!filtered) return;
    when = rclass == RC_INT ? int_cycle[preg] : fp_cycle[preg];
    rob  = rclass == RC_INT ? int_rob[preg] : fp_rob[preg];
    filtered_reads++;
    log.fail($sformatf(
             "filtered register read: %s p%0d read on bank %0d port %0d, its write by rob %0d.%0d was filtered at cycle %0d",
             rclass.name(),
             preg,
             bank,
             port,
             rob.wrap,
             rob.idx,
             when
             ));
  endfunction

  function void note_write(result_t wb, logic keep, longint cycle);
    int preg;
    if (!wb.valid || wb.dst.rclass == RC_NONE) return;
    preg = int'(wb.dst.idx);
    if (!keep) filtered_seen++;
    if (wb.dst.rclass == RC_INT) begin
      int_filtered[preg] = !keep;
      int_cycle[preg] = cycle;
      int_rob[preg] = wb.rob;
    end else begin
      fp_filtered[preg] = !keep;
      fp_cycle[preg] = cycle;
      fp_rob[preg] = wb.rob;
    end
  endfunction

  function void report();
    $display(
        "RESULT filter check: %0d bank reads checked, %0d filtered writes, %0d reads of a filtered register",
        reads_checked, filtered_seen, filtered_reads);
    if (reads_checked == 0) log.fail("filter check: no bank read was seen");
  endfunction
endclass
