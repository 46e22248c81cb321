// Register bank test harness

module spk_prf_bank_harness
  import spk_pkg::*;
#(
    parameter string NAME = "int",
    parameter int DEPTH = 28,
    parameter int WRITERS = NUM_INT_BUSES,
    parameter int FIRST_VARIABLE = 4,
    parameter int SEED = 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int WQ = 8;
  localparam int SELECTS = NUM_PORTS;
  localparam int RING = 16;
  localparam int MAX_LATENCY = 4;
  localparam logic [WRITERS-1:0] VARIABLE_RANKS = ~WRITERS'((1 << (FIRST_VARIABLE - 1)) - 1);

  typedef enum int {
    MODE_IDLE,
    MODE_RANDOM,
    MODE_PRESSURE,
    MODE_DEEP
  } mode_e;

  // Device under test
  logic rst_n;
  logic [BANK_READ_PORTS-1:0][ROW_W-1:0] read_row;
  logic [BANK_READ_PORTS-1:0][XLEN-1:0] read_value;
  logic [WRITERS-1:0] write_valid;
  logic [WRITERS-1:0][ROW_W-1:0] write_row;
  logic [WRITERS-1:0][XLEN-1:0] write_value;
  logic [SELECTS-1:0] select_valid;
  logic [SELECTS-1:0][2:0] select_latency;
  logic [ROOM_W-1:0] room;

  logic [$clog2(WQ + 1)-1:0] queued;
  logic [$clog2(WRITERS + 1)-1:0] written;

  spk_prf_bank #(
      .DEPTH     (DEPTH),
      .WRITERS   (WRITERS),
      .WQ_ENTRIES(WQ)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .prf_bank_read_row_rr   (read_row),
      .bank_prf_read_value_rr (read_value),
      .prf_bank_write_valid_wb(write_valid),
      .prf_bank_write_row_wb  (write_row),
      .prf_bank_write_value_wb(write_value),
      .bank_room_queued_wb    (queued),
      .bank_room_written_wb   (written)
  );

  spk_prf_room #(
      .WRITERS       (WRITERS),
      .WQ_ENTRIES    (WQ),
      .SELECTS       (SELECTS),
      .VARIABLE_RANKS(VARIABLE_RANKS)
  ) dut_room (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .bank_room_queued_wb       (queued),
      .bank_room_written_wb      (written),
      .prf_room_select_valid_is  (select_valid),
      .prf_room_select_latency_is(select_latency),
      .room_prf_count_wb         (room)
  );

  // Reference model: contents in arrival order, queue rows, room
  logic [XLEN-1:0] mem_model[DEPTH];
  bit known[DEPTH];
  int queue_rows[$];
  int expected_room;
  int cycle;

  // Planned arrivals by cycle and writer
  bit plan_valid[RING][WRITERS];
  bit plan_fixed[RING][WRITERS];
  bit plan_drop[RING][WRITERS];
  int plan_row[RING][WRITERS];
  int plan_fixed_due[RING];

  // Directed selects: cycle, writer, latency and row
  int directed_at[$];
  int directed_writer[$];
  int directed_latency[$];
  int directed_row[$];
  bit release_reset;

  // Statistics
  int stat_writes;
  int stat_reads_checked;
  int stat_forwarded;
  int stat_rewrite_queued;
  int stat_same_row_ports;
  int stat_burst_no_room;
  int stat_burst_deep;
  int max_queue;

  function automatic int slot_of(int at);
    return at % RING;
  endfunction

  function automatic bit writer_free(int at, int writer);
    return !plan_valid[slot_of(at)][writer];
  endfunction

  // Highest queue occupancy the planned arrivals lead to, with extra ones at a cycle
  function automatic int future_peak(int extra_at, int extra);
    int queued = queue_rows.size();
    int peak = queued;
    for (int c = cycle; c < cycle + RING; c++) begin
      int n = (c == extra_at) ? extra : 0;
      for (int w = 0; w < WRITERS; w++) begin
        if (plan_valid[slot_of(c)][w] && !plan_drop[slot_of(c)][w]) n++;
      end
      queued = (queued + n > 2) ? queued + n - 2 : 0;
      if (queued > peak) peak = queued;
    end
    return peak;
  endfunction

  function automatic void fail(string what);
    errors++;
    $display("[%s] ERROR cycle %0d: %s", NAME, cycle, what);
  endfunction

  // Plan one fixed-latency write selected this cycle
  function automatic bit plan_select(int writer, int latency, int row, bit drop);
    int at = cycle + latency + 2;
    if (!writer_free(at, writer) || select_valid[writer]) return 0;
    plan_valid[slot_of(at)][writer] = 1;
    plan_fixed[slot_of(at)][writer] = 1;
    plan_drop[slot_of(at)][writer]  = drop;
    plan_row[slot_of(at)][writer]   = row;
    plan_fixed_due[slot_of(at)]++;
    select_valid[writer]   = 1'b1;
    select_latency[writer] = 3'(latency);
    return 1;
  endfunction

  // Plan one variable-latency write presented this cycle
  function automatic bit plan_variable(int writer, int row);
    int at = cycle + 1;
    if (!writer_free(at, writer)) return 0;
    plan_valid[slot_of(at)][writer] = 1;
    plan_fixed[slot_of(at)][writer] = 0;
    plan_drop[slot_of(at)][writer]  = 0;
    plan_row[slot_of(at)][writer]   = row;
    return 1;
  endfunction

  function automatic void clear_plans();
    for (int c = 0; c < RING; c++) begin
      plan_fixed_due[c] = 0;
      for (int w = 0; w < WRITERS; w++) begin
        plan_valid[c][w] = 0;
        plan_fixed[c][w] = 0;
        plan_drop[c][w]  = 0;
        plan_row[c][w]   = -1;
      end
    end
  endfunction

  function automatic int pick_row(bit hot);
    if (hot) return $urandom_range(3, 0);
    return $urandom_range(DEPTH - 1, 0);
  endfunction

  // Commit writes for this cycle under the mode
  // MODE_DEEP selects on every writer with latency 1, past the room threshold,
  // so that bursts pile up. It still keeps the planned queue peak within WQ.
  function automatic void plan_commitments(mode_e mode, int percent);
    int room_now = int'(room);
    if (mode == MODE_DEEP) begin
      for (int w = 0; w < WRITERS; w++) begin
        if ($urandom_range(
                99, 0
            ) < percent && writer_free(
                cycle + 3, w
            ) && future_peak(
                cycle + 3, 1
            ) <= WQ) begin
          void'(plan_select(w, 1, -1, 0));
        end
      end
      return;
    end
    for (int rank = 1; rank <= FIRST_VARIABLE; rank++) begin
      if (room_now >= rank && ($urandom_range(99, 0) < percent)) begin
        void'(plan_select(
            rank - 1,
            $urandom_range(
                MAX_LATENCY, 1
            ),
            -1,
            (mode == MODE_RANDOM) && ($urandom_range(
                9, 0) == 0)
        ));
      end
    end
    for (int rank = 1; rank <= WRITERS; rank++) begin
      if (VARIABLE_RANKS[rank-1] && room_now >= rank && ($urandom_range(99, 0) < percent)) begin
        void'(plan_variable(rank - 1, -1));
      end
    end
  endfunction

  // Drive this cycle's arrivals and reads, check reads
  task automatic drive_cycle(mode_e mode, int percent, bit hot);
    bit used[DEPTH];
    int arrivals = 0;
    int queued_before = queue_rows.size();

    for (int r = 0; r < DEPTH; r++) used[r] = 0;
    select_valid = '0;
    select_latency = '0;
    write_valid = '0;
    write_row = '0;
    write_value = '0;

    // Check the registered room
    if (int'(room) != expected_room) begin
      fail($sformatf("room %0d, expected %0d", room, expected_room));
    end

    // Present planned arrivals, rows distinct within the cycle
    for (int w = 0; w < WRITERS; w++) begin
      int s = slot_of(cycle);
      if (plan_valid[s][w] && !plan_drop[s][w]) begin
        int row = plan_row[s][w];
        if (row < 0 || used[row]) begin
          int tries = 0;
          do begin
            row = pick_row(hot && tries < 4);
            tries++;
          end while (used[row]);
        end
        used[row] = 1;
        write_valid[w] = 1'b1;
        write_row[w] = ROW_W'(row);
        write_value[w] = {$urandom, $urandom};
        arrivals++;
      end
    end

    if (release_reset) begin
      rst_n = 1'b1;
      release_reset = 0;
    end

    // Directed selects first, then the mode's own
    foreach (directed_at[i]) begin
      if (directed_at[i] == cycle) begin
        if (!plan_select(directed_writer[i], directed_latency[i], directed_row[i], 0)) begin
          fail("directed select collides with a planned write");
        end
      end
    end
    if (mode != MODE_IDLE) plan_commitments(mode, percent);

    // Read two rows, mostly recently written ones
    for (int p = 0; p < BANK_READ_PORTS; p++) begin
      read_row[p] = ROW_W'(($urandom_range(1, 0) == 0 && queue_rows.size() > 0) ?
                           queue_rows[$urandom_range(queue_rows.size()-1, 0)] : pick_row(hot));
    end

    #1;
    for (int p = 0; p < BANK_READ_PORTS; p++) begin
      int row = int'(read_row[p]);
      if (known[row]) begin
        stat_reads_checked++;
        if (row inside {queue_rows}) stat_forwarded++;
        if (read_value[p] !== mem_model[row]) begin
          fail($sformatf(
               "read row %0d port %0d: %h, expected %h", row, p, read_value[p], mem_model[row]));
        end
      end
    end

    // Track the events the directed cases are after
    if (arrivals >= 3 && expected_room == 0) stat_burst_no_room++;
    if (arrivals >= 3 && queued_before + arrivals - 2 == WQ) stat_burst_deep++;
  endtask

  // Apply this cycle's writes to the model after the clock edge
  function automatic void model_update(int room_seen);
    int ports_left;
    int variable_allowed = 0;
    int selected_now;
    int excess;
    int due_now[RING];
    int arrivals[$];
    int drained[$];

    for (int w = 0; w < WRITERS; w++) begin
      if (write_valid[w]) arrivals.push_back(int'(write_row[w]));
    end

    // Queue rows: oldest two drain, new results take free ports, rest queue
    ports_left = BANK_WRITE_PORTS;
    while (ports_left > 0 && queue_rows.size() > 0) begin
      drained.push_back(queue_rows.pop_front());
      ports_left--;
    end
    foreach (arrivals[i]) begin
      if (arrivals[i] inside {queue_rows}) stat_rewrite_queued++;
      if (ports_left > 0) begin
        if (arrivals[i] inside {drained}) stat_same_row_ports++;
        ports_left--;
      end else begin
        queue_rows.push_back(arrivals[i]);
      end
    end
    if (queue_rows.size() > WQ) fail($sformatf("model queue holds %0d", queue_rows.size()));
    if (queue_rows.size() > max_queue) max_queue = queue_rows.size();

    // Contents in arrival order
    for (int w = 0; w < WRITERS; w++) begin
      if (write_valid[w]) begin
        mem_model[write_row[w]] = write_value[w];
        known[write_row[w]] = 1;
        stat_writes++;
      end
    end

    // Retire this cycle's plan
    for (int w = 0; w < WRITERS; w++) begin
      plan_valid[slot_of(cycle)][w] = 0;
      plan_drop[slot_of(cycle)][w]  = 0;
      plan_row[slot_of(cycle)][w]   = -1;
    end
    plan_fixed_due[slot_of(cycle)] = 0;

    // Room for the next cycle: arrivals past the two write ports of their own cycle, with the
    // variable ranks the room let through in the first one, and this cycle's selects in full.
    // A room that reaches the first variable rank is one less, because that rank also selects.
    for (int rank = 1; rank <= WRITERS; rank++) begin
      if (VARIABLE_RANKS[rank-1] && room_seen >= rank) variable_allowed++;
    end
    selected_now = 0;
    for (int c = 0; c < RING; c++) due_now[c] = 0;
    for (int p = 0; p < SELECTS; p++) begin
      if (select_valid[p]) begin
        selected_now++;
        due_now[slot_of(cycle+int'(select_latency[p])+2)]++;
      end
    end
    excess = 0;
    for (int c = cycle + 1; c < cycle + RING; c++) begin
      int due = plan_fixed_due[slot_of(c)] - due_now[slot_of(c)];
      if (c == cycle + 1) due += variable_allowed;
      if (due > BANK_WRITE_PORTS) excess += due - BANK_WRITE_PORTS;
    end
    expected_room = WQ - queue_rows.size() - excess - selected_now;
    if (expected_room < 0) expected_room = 0;
    if (expected_room >= FIRST_VARIABLE) expected_room--;
  endfunction

  task automatic run_cycle(mode_e mode, int percent, bit hot);
    int room_seen;
    @(negedge clk);
    room_seen = int'(room);
    drive_cycle(mode, percent, hot);
    @(posedge clk);
    #1;
    model_update(room_seen);
    if (int'(dut.wq_count_q) != queue_rows.size()) begin
      fail($sformatf("queue holds %0d, model %0d", dut.wq_count_q, queue_rows.size()));
    end
    cycle++;
  endtask

  task automatic reset_model();
    queue_rows.delete();
    clear_plans();
    expected_room = (WQ >= FIRST_VARIABLE) ? WQ - 1 : WQ;
    for (int r = 0; r < DEPTH; r++) known[r] = 0;
  endtask

  // Reset for a few cycles, released together with the next cycle's traffic
  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    write_valid = '0;
    select_valid = '0;
    repeat (cycles) @(posedge clk);
    reset_model();
    release_reset = 1;
  endtask

  // Drain the queue, then read every row from the array
  task automatic drain_and_sweep();
    repeat (12) run_cycle(MODE_IDLE, 0, 0);
    for (int row = 0; row < DEPTH; row += BANK_READ_PORTS) begin
      @(negedge clk);
      read_row[0]  = ROW_W'(row);
      read_row[1]  = ROW_W'((row + 1 < DEPTH) ? row + 1 : row);
      write_valid  = '0;
      select_valid = '0;
      #1;
      for (int p = 0; p < BANK_READ_PORTS; p++) begin
        if (known[read_row[p]] && read_value[p] !== mem_model[read_row[p]]) begin
          fail($sformatf(
               "sweep row %0d: %h, expected %h", read_row[p], read_value[p], mem_model[read_row[p]]
               ));
        end
      end
      @(posedge clk);
      cycle++;
    end
  endtask

  function automatic void directed_select(int at, int writer, int latency, int row);
    directed_at.push_back(at);
    directed_writer.push_back(writer);
    directed_latency.push_back(latency);
    directed_row.push_back(row);
  endfunction

  // Directed: fill the queue, rewrite queued rows, same row on both ports
  task automatic directed_queue();
    int bursts = (WQ + WRITERS - 3) / (WRITERS - 2);
    int base;
    int last;
    repeat (12) run_cycle(MODE_IDLE, 0, 0);
    base = cycle;

    // Full bursts fill the queue, each adds WRITERS-2 entries
    for (int k = 0; k < bursts; k++) begin
      for (int w = 0; w < WRITERS; w++) directed_select(base + k, w, 1, k * WRITERS + w);
    end

    // Rewrite rows of the last burst while the queue stays full, twice
    last = (bursts - 1) * WRITERS;
    directed_select(base + bursts, 0, 1, last + 1);
    directed_select(base + bursts, 1, 1, last + 3);
    directed_select(base + bursts + 1, 0, 1, last + 1);
    directed_select(base + bursts + 1, 1, 1, last + 2);
    repeat (14) run_cycle(MODE_IDLE, 0, 0);

    // One queued entry and its rewrite leave on both ports in one cycle
    base = cycle;
    for (int w = 0; w < 3; w++) directed_select(base, w, 1, 10 + w);
    directed_select(base + 1, 0, 1, 12);
    repeat (8) run_cycle(MODE_IDLE, 0, 0);
    directed_at.delete();
    directed_writer.delete();
    directed_latency.delete();
    directed_row.delete();
    drain_and_sweep();
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    cycle = 0;
    max_queue = 0;
    stat_writes = 0;
    stat_reads_checked = 0;
    stat_forwarded = 0;
    stat_rewrite_queued = 0;
    stat_same_row_ports = 0;
    stat_burst_no_room = 0;
    stat_burst_deep = 0;
    read_row = '0;
    write_valid = '0;
    write_row = '0;
    write_value = '0;
    select_valid = '0;
    select_latency = '0;
    rst_n = 1'b0;
    release_reset = 0;
    reset_model();
    repeat (3) @(posedge clk);
    release_reset = 1;

    $display("[%s] phase 1: random traffic under the room rule", NAME);
    for (int i = 0; i < 4000; i++) begin
      run_cycle(MODE_RANDOM, 40, $urandom_range(1, 0));
      if (i % 1000 == 999)
        $display(
            "[%s]   %0d cycles, %0d writes, max queue %0d", NAME, i + 1, stat_writes, max_queue
        );
    end
    drain_and_sweep();

    $display("[%s] phase 2: every rank commits whenever the room allows", NAME);
    for (int i = 0; i < 3000; i++) run_cycle(MODE_PRESSURE, 100, 1);
    $display("[%s]   max queue %0d, bursts of three or more at zero room %0d", NAME, max_queue,
             stat_burst_no_room);
    drain_and_sweep();

    $display("[%s] phase 3: deep queue, selects past the room threshold", NAME);
    for (int i = 0; i < 3000; i++) run_cycle(MODE_DEEP, 90, 1);
    $display("[%s]   max queue %0d, bursts of three or more that fill the queue %0d", NAME,
             max_queue, stat_burst_deep);
    drain_and_sweep();

    $display("[%s] phase 4: directed full queue and queued rewrites", NAME);
    directed_queue();

    $display("[%s] phase 5: reset in mid-traffic, access right after", NAME);
    for (int k = 0; k < 3; k++) begin
      for (int i = 0; i < 300; i++) run_cycle(MODE_RANDOM, 60, 1);
      apply_reset(2);
      run_cycle(MODE_RANDOM, 100, 1);
      for (int i = 0; i < 50; i++) run_cycle(MODE_RANDOM, 60, 1);
    end
    drain_and_sweep();

    $display("[%s] %0d writes, %0d reads checked (%0d from the queue), %0d rewrites of queued rows",
             NAME, stat_writes, stat_reads_checked, stat_forwarded, stat_rewrite_queued);
    $display("[%s] max queue %0d, bursts at zero room %0d, bursts that fill the queue %0d, %0d %s",
             NAME, max_queue, stat_burst_no_room, stat_burst_deep, stat_same_row_ports,
             "queued entries written with their rewrite");
    if (stat_rewrite_queued == 0) fail("no rewrite of a queued row was exercised");
    if (stat_forwarded == 0) fail("no read was forwarded from the queue");
    if (max_queue < WQ) fail($sformatf("queue never filled (max %0d)", max_queue));
    if (stat_burst_no_room == 0) fail("no burst of three or more writes at zero room");
    if (stat_burst_deep == 0) fail("no burst of three or more writes that fills the queue");
    if (stat_same_row_ports == 0) fail("no queued entry and its rewrite shared a write cycle");
    done = 1'b1;
  end

endmodule
