// Dataflow bound of a micro-op stream

class spk_tb_ideal;
  // Cycles from entering RN2 to the first EX cycle with every source ready
  localparam int RENAME_TO_EXECUTE = 6;

  // Cycles from the last EX cycle (result bus) to the retire slots
  localparam int EXECUTE_TO_RETIRE = 3;

  // Cycles from a retire to the rename of the micro-op that reuses its entry. RN1 can take
  // an entry in the cycle that it retires, so the reuser enters RN2 one cycle later.
  localparam int WINDOW_REUSE = 1;

  localparam int WIDTH = DEC_WIDTH;
  localparam int HIST = ROB_ENTRIES + WIDTH;

  // A rate cap of zero leaves rename at six a cycle
  real rate_cap;
  int warmup;

  // Per logical register, the last EX cycle and latency of its youngest writer
  longint prod_execute[64];
  longint prod_result[64];
  int prod_lat[64];

  // Rename and retire cycles of the last HIST micro-ops
  longint rename_at[HIST];
  longint retire_at[HIST];
  longint count;
  longint first_rename;
  longint last_rename;
  longint last_retire;
  longint first_retire;

  // Stage times by micro-op class
  longint class_count[16];
  longint class_rename_execute[16];
  longint class_done_retire[16];

  // Ready share at rename
  longint src_total;
  longint src_ready;

  function new(real cap, int warmup_uops);
    rate_cap = cap;
    warmup   = warmup_uops;
    foreach (prod_execute[i]) begin
      prod_execute[i] = -100;
      prod_result[i]  = -100;
      prod_lat[i]     = 1;
    end
    count = 0;
    src_total = 0;
    src_ready = 0;
  endfunction

  // Take one micro-op of the stream, in program order
  function void add(dec_uop_t u, int lat);
    longint r;
    longint e;
    longint c;
    longint t;
    int slot;

    slot = int'(count % HIST);

    // Rename in order, six a cycle, behind the retire of the entry it reuses
    r = 0;
    if (count > 0) r = rename_at[(count-1)%HIST];
    if (count >= WIDTH) r = max2(r, rename_at[(count-WIDTH)%HIST] + 1);
    if (count >= ROB_ENTRIES) r = max2(r, retire_at[(count-ROB_ENTRIES)%HIST] + WINDOW_REUSE);
    if (rate_cap > 0.0) r = max2(r, longint'($floor(real'(count) / rate_cap)));

    // Execute when every source's producer allows it
    e = r + RENAME_TO_EXECUTE;
    for (int i = 0; i < NUM_SRC; i++) begin
      areg_t s;
      int key;
      s = u.src[i];
      if (s.rclass == RC_NONE || (s.rclass == RC_INT && s.idx == '0)) continue;
      key = reg_key(s);
      e   = max2(e, prod_execute[key] + longint'(prod_lat[key]));
      if (count >= warmup) begin
        src_total++;
        if (prod_result[key] <= r - 2) src_ready++;
      end
    end

    // Complete, then retire in order, six a cycle. A micro-op without
    // execution is done at allocation, as if its result came in RN1.
    if (class_no_exec(u.uclass) || u.exc_valid) c = r - 1;
    else c = e + longint'(lat) - 1;
    t = c + EXECUTE_TO_RETIRE;
    if (count > 0) t = max2(t, retire_at[(count-1)%HIST]);
    if (count >= WIDTH) t = max2(t, retire_at[(count-WIDTH)%HIST] + 1);

    // Record the destination
    if (u.dst.rclass == RC_FP || (u.dst.rclass == RC_INT && u.dst.idx != '0)) begin
      prod_execute[reg_key(u.dst)] = e;
      prod_result[reg_key(u.dst)] = c;
      prod_lat[reg_key(u.dst)] = lat;
    end

    if (count >= warmup) begin
      class_count[u.uclass]++;
      class_rename_execute[u.uclass] += e - r;
      class_done_retire[u.uclass] += t - c;
    end
    rename_at[slot] = r;
    retire_at[slot] = t;
    if (count == longint'(warmup)) begin
      first_rename = r;
      first_retire = t;
    end
    last_rename = r;
    last_retire = t;
    count++;
  endfunction

  function longint max2(longint a, longint b);
    return a > b ? a : b;
  endfunction

  // Micro-ops a cycle through rename over the micro-ops after the warmup
  function real rename_rate();
    if (count <= longint'(warmup) + 1 || last_rename == first_rename) return 0.0;
    return real'(count - longint'(warmup) - 1) / real'(last_rename - first_rename);
  endfunction

  function real retire_rate();
    if (count <= longint'(warmup) + 1 || last_retire == first_retire) return 0.0;
    return real'(count - longint'(warmup) - 1) / real'(last_retire - first_retire);
  endfunction

  function real ready_share();
    return src_total > 0 ? 100.0 * real'(src_ready) / real'(src_total) : 0.0;
  endfunction

  function void print_classes(string name);
    for (int c = 0; c < 16; c++)
    if (class_count[c] > 0)
      $display(
          "RESULT   %s %-9s %7d micro-ops, rename to execute %6.2f, completion to retire %6.2f",
          name,
          class_label(
              c
          ),
          class_count[c],
          real'(class_rename_execute[c]) / real'(class_count[c]),
          real'(class_done_retire[c]) / real'(class_count[c])
      );
  endfunction
endclass
