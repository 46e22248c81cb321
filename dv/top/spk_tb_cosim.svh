// Commit-log cosimulation

typedef class spk_tb_cosim_test;

// Fetch blocks of 2^FOFS_W halfwords, one fetch-target queue entry each
localparam int FETCH_BLOCK_SHIFT = FOFS_W + 1;
localparam int FTQ_ENTRIES = 1 << FTQ_W;
localparam longint unsigned PROLOGUE_PC = 64'h0000_1000;
localparam longint unsigned WRONG_PATH_PC = 64'h4000_0000;

// One retired instruction of the commit log and what the testbench derives from it
class spk_tb_commit;
  int line;
  longint unsigned pc;
  logic [31:0] insn;
  bit compressed;
  bit has_write;
  areg_t write_reg;
  logic [XLEN-1:0] write_value;
  bit has_fflags;
  logic [FFLAGS_W-1:0] fflags;
  logic [FFLAGS_W-1:0] fflags_acc;
  logic [FFLAGS_W-1:0] new_fflags;
  bit has_mem;
  longint unsigned mem_addr;
  bit has_store_data;
  int store_bytes;
  logic [XLEN-1:0] store_data;

  dec_uop_t uop;
  int mem_bytes;
  bit src_used[NUM_SRC];
  bit src_known[NUM_SRC];
  logic [XLEN-1:0] src_value[NUM_SRC];
  bit taken;

  function new();
    insn        = '0;
    write_reg   = '0;
    write_value = '0;
    fflags      = '0;
    fflags_acc  = '0;
    new_fflags  = '0;
    store_data  = '0;
    uop         = '0;
    foreach (src_value[i]) src_value[i] = '0;
  endfunction

  function string name();
    return $sformatf("pc %h (%h, log line %0d)", pc, insn, line);
  endfunction
endclass

// RV64GC decode into one micro-op per instruction
class spk_tb_rv_decoder;

  function logic [31:0] enc_i(logic [11:0] imm, logic [4:0] rs1, logic [2:0] f3, logic [4:0] rd,
                              logic [6:0] op);
    return {imm, rs1, f3, rd, op};
  endfunction

  function logic [31:0] enc_s(logic [11:0] imm, logic [4:0] rs2, logic [4:0] rs1, logic [2:0] f3,
                              logic [6:0] op);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], op};
  endfunction

  function logic [31:0] enc_r(logic [6:0] f7, logic [4:0] rs2, logic [4:0] rs1, logic [2:0] f3,
                              logic [4:0] rd, logic [6:0] op);
    return {f7, rs2, rs1, f3, rd, op};
  endfunction

  function logic [31:0] enc_b(logic [12:0] imm, logic [4:0] rs2, logic [4:0] rs1, logic [2:0] f3);
    return {imm[12], imm[10:5], rs2, rs1, f3, imm[4:1], imm[11], 7'h63};
  endfunction

  // Expand a compressed instruction to its 32-bit form
  function bit expand(logic [15:0] c, output logic [31:0] insn);
    logic [ 4:0] rd;
    logic [ 4:0] rs2;
    logic [ 4:0] rd_short;
    logic [ 4:0] rs1_short;
    logic [11:0] imm6;
    logic [11:0] offset_d;
    logic [11:0] offset_w;
    logic [11:0] jump;
    logic [12:0] branch;
    rd = c[11:7];
    rs2 = c[6:2];
    rd_short = {2'b01, c[4:2]};
    rs1_short = {2'b01, c[9:7]};
    imm6 = {{7{c[12]}}, c[6:2]};
    offset_d = {4'b0, c[6:5], c[12:10], 3'b0};
    offset_w = {5'b0, c[5], c[12:10], c[6], 2'b0};
    jump = {c[12], c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0};
    branch = {{4{c[12]}}, c[12], c[6:5], c[2], c[11:10], c[4:3], 1'b0};
    insn = '0;
    case ({
      c[1:0], c[15:13]
    })
      5'b00_000: begin
        if (c[12:5] == '0) return 1'b0;
        insn = enc_i({2'b0, c[10:7], c[12:11], c[5], c[6], 2'b0}, 5'd2, 3'd0, rd_short, 7'h13);
      end
      5'b00_001: insn = enc_i(offset_d, rs1_short, 3'd3, rd_short, 7'h07);
      5'b00_010: insn = enc_i(offset_w, rs1_short, 3'd2, rd_short, 7'h03);
      5'b00_011: insn = enc_i(offset_d, rs1_short, 3'd3, rd_short, 7'h03);
      5'b00_101: insn = enc_s(offset_d, rd_short, rs1_short, 3'd3, 7'h27);
      5'b00_110: insn = enc_s(offset_w, rd_short, rs1_short, 3'd2, 7'h23);
      5'b00_111: insn = enc_s(offset_d, rd_short, rs1_short, 3'd3, 7'h23);
      5'b01_000: insn = enc_i(imm6, rd, 3'd0, rd, 7'h13);
      5'b01_001: insn = enc_i(imm6, rd, 3'd0, rd, 7'h1b);
      5'b01_010: insn = enc_i(imm6, 5'd0, 3'd0, rd, 7'h13);
      5'b01_011:
      if (rd == 5'd2)
        insn = enc_i({{3{c[12]}}, c[4:3], c[5], c[2], c[6], 4'b0}, 5'd2, 3'd0, 5'd2, 7'h13);
      else insn = {{15{c[12]}}, c[6:2], rd, 7'h37};
      5'b01_100:
      case (c[11:10])
        2'b00: insn = enc_i({6'b0, c[12], c[6:2]}, rs1_short, 3'd5, rs1_short, 7'h13);
        2'b01: insn = enc_i({6'b010000, c[12], c[6:2]}, rs1_short, 3'd5, rs1_short, 7'h13);
        2'b10: insn = enc_i(imm6, rs1_short, 3'd7, rs1_short, 7'h13);
        default:
        case ({
          c[12], c[6:5]
        })
          3'b000:  insn = enc_r(7'h20, rd_short, rs1_short, 3'd0, rs1_short, 7'h33);
          3'b001:  insn = enc_r(7'h00, rd_short, rs1_short, 3'd4, rs1_short, 7'h33);
          3'b010:  insn = enc_r(7'h00, rd_short, rs1_short, 3'd6, rs1_short, 7'h33);
          3'b011:  insn = enc_r(7'h00, rd_short, rs1_short, 3'd7, rs1_short, 7'h33);
          3'b100:  insn = enc_r(7'h20, rd_short, rs1_short, 3'd0, rs1_short, 7'h3b);
          3'b101:  insn = enc_r(7'h00, rd_short, rs1_short, 3'd0, rs1_short, 7'h3b);
          default: return 1'b0;
        endcase
      endcase
      5'b01_101: insn = {jump[11], jump[10:1], jump[11], {8{jump[11]}}, 5'd0, 7'h6f};
      5'b01_110: insn = enc_b(branch, 5'd0, rs1_short, 3'd0);
      5'b01_111: insn = enc_b(branch, 5'd0, rs1_short, 3'd1);
      5'b10_000: insn = enc_i({6'b0, c[12], c[6:2]}, rd, 3'd1, rd, 7'h13);
      5'b10_001: insn = enc_i({3'b0, c[4:2], c[12], c[6:5], 3'b0}, 5'd2, 3'd3, rd, 7'h07);
      5'b10_010: insn = enc_i({4'b0, c[3:2], c[12], c[6:4], 2'b0}, 5'd2, 3'd2, rd, 7'h03);
      5'b10_011: insn = enc_i({3'b0, c[4:2], c[12], c[6:5], 3'b0}, 5'd2, 3'd3, rd, 7'h03);
      5'b10_100:
      if (!c[12]) begin
        if (rs2 == '0) insn = enc_i(12'd0, rd, 3'd0, 5'd0, 7'h67);
        else insn = enc_r(7'h00, rs2, 5'd0, 3'd0, rd, 7'h33);
      end else if (rs2 == '0 && rd == '0) insn = 32'h0010_0073;
      else if (rs2 == '0) insn = enc_i(12'd0, rd, 3'd0, 5'd1, 7'h67);
      else insn = enc_r(7'h00, rs2, rd, 3'd0, rd, 7'h33);
      5'b10_101: insn = enc_s({3'b0, c[9:7], c[12:10], 3'b0}, rs2, 5'd2, 3'd3, 7'h27);
      5'b10_110: insn = enc_s({4'b0, c[8:7], c[12:9], 2'b0}, rs2, 5'd2, 3'd2, 7'h23);
      5'b10_111: insn = enc_s({3'b0, c[9:7], c[12:10], 3'b0}, rs2, 5'd2, 3'd3, 7'h23);
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function areg_t xreg(logic [4:0] idx);
    return '{rclass: RC_INT, idx: idx};
  endfunction

  function areg_t freg(logic [4:0] idx);
    return '{rclass: RC_FP, idx: idx};
  endfunction

  // Decode one 32-bit instruction. Returns 0 for an encoding outside RV64GC
  function bit decode(logic [31:0] insn, output dec_uop_t u, output int mem_bytes);
    logic [ 6:0] opcode;
    logic [ 4:0] rd;
    logic [ 4:0] rs1;
    logic [ 4:0] rs2;
    logic [ 2:0] f3;
    logic [ 4:0] f5;
    logic [31:0] imm_i;
    logic [31:0] imm_s;
    logic [31:0] imm_b;
    logic [31:0] imm_j;
    opcode = insn[6:0];
    rd = insn[11:7];
    f3 = insn[14:12];
    rs1 = insn[19:15];
    rs2 = insn[24:20];
    f5 = insn[31:27];
    imm_i = {{20{insn[31]}}, insn[31:20]};
    imm_s = {{20{insn[31]}}, insn[31:25], insn[11:7]};
    imm_b = {{20{insn[31]}}, insn[7], insn[30:25], insn[11:8], 1'b0};
    imm_j = {{12{insn[31]}}, insn[19:12], insn[20], insn[30:21], 1'b0};
    mem_bytes = 0;
    u = '0;
    u.valid = 1'b1;
    u.func = {opcode[6:2], f3};
    case (opcode)
      7'h37, 7'h17: begin
        u.uclass = UC_ALU;
        u.dst = xreg(rd);
        u.imm = {insn[31:12], 12'b0};
      end
      7'h13, 7'h1b: begin
        u.uclass = UC_ALU;
        u.src[0] = xreg(rs1);
        u.dst = xreg(rd);
        u.imm = imm_i;
      end
      7'h33, 7'h3b: begin
        if (insn[31:25] == 7'h01) u.uclass = f3[2] ? UC_DIV : UC_MUL;
        else u.uclass = UC_ALU;
        u.src[0] = xreg(rs1);
        u.src[1] = xreg(rs2);
        u.dst = xreg(rd);
      end
      7'h6f: begin
        u.uclass = UC_JAL;
        u.dst = xreg(rd);
        u.imm = imm_j;
      end
      7'h67: begin
        u.uclass = UC_JALR;
        u.src[0] = xreg(rs1);
        u.dst = xreg(rd);
        u.imm = imm_i;
      end
      7'h63: begin
        u.uclass = UC_BRANCH;
        u.src[0] = xreg(rs1);
        u.src[1] = xreg(rs2);
        u.imm = imm_b;
      end
      7'h03, 7'h07: begin
        u.uclass = UC_LOAD;
        u.src[0] = xreg(rs1);
        u.dst = opcode == 7'h03 ? xreg(rd) : freg(rd);
        u.imm = imm_i;
        mem_bytes = 1 << f3[1:0];
      end
      7'h23, 7'h27: begin
        u.uclass = UC_STORE;
        u.src[0] = xreg(rs1);
        u.src[1] = opcode == 7'h23 ? xreg(rs2) : freg(rs2);
        u.imm = imm_s;
        mem_bytes = 1 << f3[1:0];
      end
      7'h43, 7'h47, 7'h4b, 7'h4f: begin
        u.uclass = UC_FPU;
        u.src[0] = freg(rs1);
        u.src[1] = freg(rs2);
        u.src[2] = freg(insn[31:27]);
        u.dst = freg(rd);
      end
      7'h53: begin
        u.func = {3'b101, f5};
        u.src[0] = freg(rs1);
        u.dst = freg(rd);
        case (f5)
          5'h00, 5'h01, 5'h02, 5'h04, 5'h05: begin
            u.uclass = UC_FPU;
            u.src[1] = freg(rs2);
          end
          5'h03: begin
            u.uclass = UC_FDIV;
            u.src[1] = freg(rs2);
          end
          5'h0b:   u.uclass = UC_FDIV;
          5'h08:   u.uclass = UC_FPU;
          5'h14: begin
            u.uclass = UC_F2I;
            u.src[1] = freg(rs2);
            u.dst = xreg(rd);
          end
          5'h18, 5'h1c: begin
            u.uclass = UC_F2I;
            u.dst = xreg(rd);
          end
          5'h1a, 5'h1e: begin
            u.uclass = UC_FPU;
            u.src[0] = xreg(rs1);
          end
          default: return 1'b0;
        endcase
      end
      7'h0f:   u.uclass = UC_SYS;
      7'h73: begin
        u.uclass = UC_SYS;
        u.imm = imm_i;
        if (f3 != 3'd0) begin
          u.dst = xreg(rd);
          if (!f3[2]) u.src[0] = xreg(rs1);
        end
      end
      7'h2f: begin
        u.uclass = UC_SYS;
        u.src[0] = xreg(rs1);
        if (f5 != 5'h02) u.src[1] = xreg(rs2);
        u.dst = xreg(rd);
      end
      default: return 1'b0;
    endcase

    // Mark the idioms. ADD and OR with x0 put the copied register in source 0
    u.idiom = idiom_of(insn);
    if (u.idiom.kind == ID_MOVE && opcode == 7'h33 && rs1 == '0) begin
      u.src[0] = xreg(rs2);
      u.src[1] = xreg(rs1);
    end

    // An ALU instruction that writes x0 has no effect, so it needs no execution
    if (u.uclass == UC_ALU && rd == '0) begin
      u.uclass = UC_NOP;
      u.src = '0;
      u.dst = '0;
      u.idiom = '0;
    end
    return 1'b1;
  endfunction

  // Idiom mark of an instruction, from the table of the interface guide
  function idiom_t idiom_of(logic [31:0] insn);
    logic [6:0] opcode;
    logic [6:0] f7;
    logic [2:0] f3;
    logic [4:0] rs1;
    logic [4:0] rs2;
    logic [11:0] imm;
    idiom_t constant[3];
    idiom_t move;
    opcode = insn[6:0];
    f7 = insn[31:25];
    f3 = insn[14:12];
    rs1 = insn[19:15];
    rs2 = insn[24:20];
    imm = insn[31:20];
    foreach (constant[i]) constant[i] = '{kind: ID_CONST, const_idx: CONST_IDX_W'(i)};
    move = '{kind: ID_MOVE, const_idx: '0};
    case (opcode)
      7'h13: begin
        if (f3 == 3'd0 && rs1 == '0 && imm == 12'd0) return constant[0];
        if (f3 == 3'd0 && rs1 == '0 && imm == 12'd1) return constant[1];
        if (f3 == 3'd0 && rs1 == '0 && imm == 12'hfff) return constant[2];
        if (f3 == 3'd0 && imm == 12'd0) return move;
        if (f3 == 3'd6 && rs1 == '0 && imm == 12'd0) return constant[0];
      end
      7'h1b: begin
        if (f3 == 3'd0 && rs1 == '0 && imm == 12'd0) return constant[0];
        if (f3 == 3'd0 && rs1 == '0 && imm == 12'd1) return constant[1];
        if (f3 == 3'd0 && rs1 == '0 && imm == 12'hfff) return constant[2];
      end
      7'h33: begin
        if (f7 == 7'h00 && f3 == 3'd4 && rs1 == rs2) return constant[0];
        if (f7 == 7'h20 && f3 == 3'd0 && rs1 == rs2) return constant[0];
        if (f7 == 7'h00 && f3 inside {3'd0, 3'd6} && rs1 == '0 && rs2 == '0) return constant[0];
        if (f7 == 7'h00 && f3 inside {3'd0, 3'd6} && (rs1 == '0 || rs2 == '0)) return move;
      end
      7'h3b: begin
        if (f7 == 7'h20 && f3 == 3'd0 && rs1 == rs2) return constant[0];
        if (f7 == 7'h00 && f3 == 3'd0 && rs1 == '0 && rs2 == '0) return constant[0];
      end

      // FMV.D.X and FMV.W.X from x0, and FSGNJ.D with equal sources
      7'h53: begin
        if (f7 == 7'h79 && f3 == 3'd0 && rs2 == '0 && rs1 == '0) return constant[0];
        if (f7 == 7'h78 && f3 == 3'd0 && rs2 == '0 && rs1 == '0) return constant[1];
        if (f7 == 7'h11 && f3 == 3'd0 && rs1 == rs2) return move;
      end
      default: ;
    endcase
    return '0;
  endfunction
endclass

// Commit log, the values it implies and the execution hook that returns them
class spk_tb_cosim;
  spk_tb_log log;
  spk_tb_rv_decoder decoder;
  spk_tb_commit entries[$];
  int min_retired;
  int mp_pct;

  // Block address of each fetch-target queue entry
  longint unsigned ftq_base[longint unsigned];

  // Figures
  longint operands;
  longint addresses;
  longint store_data;
  longint loads;
  longint marked_mp;
  longint constants;
  longint constant_reads;
  longint moves;
  longint moves_eliminated;
  longint move_reads;

  function new(spk_tb_log log_h, int mp_percent);
    log = log_h;
    decoder = new();
    mp_pct = mp_percent;
    min_retired = -1;
  endfunction

  // Split a line at blanks
  function void split(string line, ref string words[$]);
    int start;
    words.delete();
    start = -1;
    for (int i = 0; i <= line.len(); i++) begin
      bit blank;
      blank = i == line.len() || line.getc(i) inside {" ", "\t", "\n", "\r"};
      if (blank && start >= 0) begin
        words.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (!blank && start < 0) start = i;
    end
  endfunction

  // Read 0x and up to 16 hex digits. Scanning with %h would take x and z as digits
  function bit hex(string word, output logic [XLEN-1:0] value, output int digits);
    value  = '0;
    digits = word.len() - 2;
    if (word.len() < 3 || word.len() > 18 || word.substr(0, 1) != "0x") return 1'b0;
    for (int i = 2; i < word.len(); i++) begin
      int ch;
      ch = int'(word.getc(i));
      if (ch >= int'("0") && ch <= int'("9")) ch -= int'("0");
      else if (ch >= int'("a") && ch <= int'("f")) ch -= int'("a") - 10;
      else if (ch >= int'("A") && ch <= int'("F")) ch -= int'("A") - 10;
      else return 1'b0;
      value = {value[XLEN-5:0], 4'(ch)};
    end
    return 1'b1;
  endfunction

  function bit decimal(string word, output int value);
    value = 0;
    if (word.len() == 0 || word.len() > 2) return 1'b0;
    for (int i = 0; i < word.len(); i++) begin
      if (word.getc(i) < "0" || word.getc(i) > "9") return 1'b0;
      value = value * 10 + int'(word.getc(i)) - int'("0");
    end
    return 1'b1;
  endfunction

  // Read one commit line: core, hart, privilege, pc, encoding, then register, fflags and memory fields
  function bit parse(string line, int number, spk_tb_commit e);
    string words[$];
    logic [XLEN-1:0] value;
    int digits;
    int i;
    split(line, words);
    e.line = number;
    if (words.size() < 5 || words[0] != "core") return 1'b0;
    if (!hex(words[3], value, digits)) return 1'b0;
    e.pc = value;
    if (words[4].len() < 4) return 1'b0;
    if (!hex(words[4].substr(1, words[4].len() - 2), value, digits)) return 1'b0;
    if (digits != 4 && digits != 8) return 1'b0;
    e.insn = value[31:0];
    e.compressed = digits == 4;
    i = 5;
    while (i < words.size()) begin
      string word;
      word = words[i];
      if (word == "mem") begin
        if (i + 1 >= words.size() || !hex(words[i+1], value, digits)) return 1'b0;
        e.has_mem  = 1'b1;
        e.mem_addr = value;
        i += 2;
        if (i < words.size() && words[i].len() > 2 && words[i].substr(0, 1) == "0x") begin
          if (!hex(words[i], value, digits)) return 1'b0;
          e.has_store_data = 1'b1;
          e.store_data = value;
          e.store_bytes = digits / 2;
          i++;
        end
      end else if (word == "c1_fflags") begin
        if (i + 1 >= words.size() || !hex(words[i+1], value, digits)) return 1'b0;
        e.has_fflags = 1'b1;
        e.fflags = value[FFLAGS_W-1:0];
        i += 2;
      end else if (word.len() >= 2 && word.getc(0) inside {"x", "f"}) begin
        int idx;
        if (!decimal(word.substr(1, word.len() - 1), idx) || idx > 31) return 1'b0;
        if (i + 1 >= words.size() || !hex(words[i+1], value, digits)) return 1'b0;
        e.has_write   = 1'b1;
        e.write_reg   = '{rclass: word.getc(0) == "x" ? RC_INT : RC_FP, idx: LREG_W'(idx)};
        e.write_value = value;
        i += 2;
      end else return 1'b0;
    end
    return 1'b1;
  endfunction

  // Read the commit log. Returns 0 after reporting why it cannot be used
  function bit load(string path);
    int fd;
    int number;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      log.fail($sformatf("cannot open commit log %s", path));
      return 1'b0;
    end
    number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      spk_tb_commit e;
      number++;
      if (line.len() > 0 && line.getc(0) == "#") begin
        int count;
        if ($sscanf(line, "# min-retired %d", count) == 1) min_retired = count;
        continue;
      end
      e = new();
      if (!parse(line, number, e)) begin
        log.fail($sformatf("%s line %0d cannot be parsed: %s", path, number, line));
        $fclose(fd);
        return 1'b0;
      end
      entries.push_back(e);
    end
    $fclose(fd);
    log.note($sformatf("read %0d instructions from %s", entries.size(), path));
    if (entries.size() == 0) begin
      log.fail($sformatf("commit log %s is empty", path));
      return 1'b0;
    end
    if (min_retired < 0) begin
      log.fail($sformatf("commit log %s states no expected retire count (min-retired)", path));
      return 1'b0;
    end
    if (entries.size() < min_retired) begin
      log.fail($sformatf(
               "commit log %s holds %0d instructions, the program retires at least %0d",
               path,
               entries.size(),
               min_retired
               ));
      return 1'b0;
    end
    if (entries[$].insn != 32'h0000_0073) begin
      log.fail($sformatf("commit log %s does not end with the exit call", path));
      return 1'b0;
    end
    return prepare();
  endfunction

  // Decode every instruction and follow the register state that the log implies
  function bit prepare();
    logic [XLEN-1:0] state[64];
    bit known[64];
    logic [FFLAGS_W-1:0] acc;
    foreach (known[i]) begin
      known[i] = 1'b0;
      state[i] = '0;
    end
    acc = '0;
    foreach (entries[n]) begin
      spk_tb_commit e;
      logic [31:0] full;
      bit writes;
      e = entries[n];

      // Decode
      full = e.insn;
      if (e.compressed && !decoder.expand(e.insn[15:0], full)) begin
        log.fail($sformatf("%s: not a compressed RV64GC instruction", e.name()));
        return 1'b0;
      end
      if (!decoder.decode(full, e.uop, e.mem_bytes)) begin
        log.fail($sformatf("%s: not an RV64GC instruction", e.name()));
        return 1'b0;
      end

      // Check the log against the decode
      writes = e.uop.dst.rclass == RC_FP || e.uop.dst.rclass == RC_INT && e.uop.dst.idx != '0;
      if (writes != e.has_write || writes && e.write_reg != e.uop.dst) begin
        log.fail($sformatf(
                 "%s: log writes %s, decode names %s %0d",
                 e.name(),
                 e.has_write ? $sformatf(
                     "%s %0d", e.write_reg.rclass.name(), e.write_reg.idx
                 ) : string'("nothing"),
                 e.uop.dst.rclass.name(),
                 e.uop.dst.idx
                 ));
        return 1'b0;
      end
      if ((e.uop.uclass inside {UC_LOAD, UC_STORE}) != e.has_mem ||
          (e.uop.uclass == UC_STORE) != e.has_store_data ||
          e.has_store_data && e.store_bytes != e.mem_bytes) begin
        log.fail($sformatf("%s: memory fields of the log do not match the decode", e.name()));
        return 1'b0;
      end

      // Take source values from the state before the instruction
      for (int i = 0; i < NUM_SRC; i++) begin
        areg_t s;
        s = e.uop.src[i];
        e.src_used[i] = !(s.rclass == RC_NONE || s.rclass == RC_INT && s.idx == '0);
        if (!e.src_used[i]) continue;
        e.src_known[i] = known[reg_key(s)];
        e.src_value[i] = state[reg_key(s)];
      end
      if (e.has_store_data && e.src_known[1] && (e.src_value[1] & mask(
              e.store_bytes
          )) != e.store_data) begin
        log.fail($sformatf(
                 "%s: store data %h in the log, the register holds %h by the log",
                 e.name(),
                 e.store_data,
                 e.src_value[1]
                 ));
        return 1'b0;
      end

      // Split the accumulated flags into the ones each instruction raised
      if (e.has_fflags) begin
        if ((acc & ~e.fflags) != '0) begin
          log.fail($sformatf("%s clears fflags, which the commit port cannot show", e.name()));
          return 1'b0;
        end
        e.new_fflags = e.fflags & ~acc;
        acc = e.fflags;
        if (!(e.uop.uclass inside {UC_FPU, UC_FDIV, UC_F2I})) begin
          log.fail($sformatf("%s raises fflags outside the FP classes", e.name()));
          return 1'b0;
        end
      end
      e.fflags_acc = acc;

      // Apply the write
      if (e.has_write) begin
        state[reg_key(e.write_reg)] = e.write_value;
        known[reg_key(e.write_reg)] = 1'b1;
      end
      if (n + 1 < entries.size()) begin
        e.taken = entries[n+1].pc != e.pc + (e.compressed ? 64'd2 : 64'd4);
        if (!follows(e, entries[n+1].pc)) begin
          log.fail($sformatf(
                   "%s is followed by pc %h, which the instruction cannot reach",
                   e.name(),
                   entries[n+1].pc
                   ));
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Check that the next program counter in the log is one the instruction can reach
  function bit follows(spk_tb_commit e, longint unsigned next);
    longint unsigned fall;
    longint unsigned target;
    fall   = e.pc + (e.compressed ? 64'd2 : 64'd4);
    target = e.pc + {{32{e.uop.imm[31]}}, e.uop.imm};
    case (e.uop.uclass)
      UC_BRANCH: return next == fall || next == target;
      UC_JAL: return next == target;
      UC_JALR: begin
        logic [XLEN-1:0] base;
        if (e.src_used[0] && !e.src_known[0]) return 1'b1;
        base = e.src_used[0] ? e.src_value[0] : '0;
        return next == ((base + {{32{e.uop.imm[31]}}, e.uop.imm}) & ~64'd1);
      end
      default: return next == fall;
    endcase
  endfunction

  function logic [XLEN-1:0] mask(int bytes);
    return bytes >= 8 ? '1 : (XLEN'(1) << (8 * bytes)) - 1;
  endfunction

  // Fetch items of the correct path, with mispredicts drawn on branches and indirect jumps
  function void make_items(ref spk_tb_item items[$]);
    items.delete();
    foreach (entries[n]) begin
      spk_tb_item   it;
      spk_tb_commit e;
      e = entries[n];
      it = new();
      it.uop = e.uop;
      it.end_group = e.taken || n + 1 < entries.size() &&
          entries[n+1].pc >> FETCH_BLOCK_SHIFT != e.pc >> FETCH_BLOCK_SHIFT;
      if (e.uop.uclass inside {UC_BRANCH, UC_JALR} && int'($urandom % 100) < mp_pct) begin
        it.force_mp = 1'b1;
        marked_mp++;
      end
      items.push_back(it);
    end
  endfunction

  // Log entry of a correct-path micro-op, null for the prologue and wrong paths
  function spk_tb_commit entry_of(spk_tb_uop u);
    int index;
    if (u.pos >> 32 != 0 || u.pos < longint'(PROLOGUE_LEN)) return null;
    index = int'(u.pos) - PROLOGUE_LEN;
    return index < entries.size() ? entries[index] : null;
  endfunction

  function bit pc_of_tag(logic [FTAG_W-1:0] ftag, output longint unsigned pc);
    longint unsigned index;
    index = longint'(ftag) >> FOFS_W;
    pc = 0;
    if (!ftq_base.exists(index)) return 1'b0;
    pc = ftq_base[index] + 2 * longint'(ftag[FOFS_W-1:0]);
    return 1'b1;
  endfunction

  // Check an issued correct-path micro-op against the log and give it the log's result
  function void execute(spk_tb_uop u, iss_uop_t iss);
    spk_tb_commit e;
    longint unsigned pc;

    // Keep the prologue's flags out of the commit port, because the program starts with none
    if (u.pos < longint'(PROLOGUE_LEN)) u.fflags = '0;
    e = entry_of(u);
    if (e == null) return;

    if (!pc_of_tag(iss.ctl.ftag, pc) || pc != e.pc)
      log.fail($sformatf(
               "%s issued with fetch tag %h, which maps to pc %h", e.name(), iss.ctl.ftag, pc));

    for (int i = 0; i < NUM_SRC; i++) begin
      if (!e.src_used[i]) continue;
      if (!e.src_known[i]) begin
        log.fail($sformatf(
                 "%s reads %s %0d before the program wrote it",
                 e.name(),
                 e.uop.src[i].rclass.name(),
                 e.uop.src[i].idx
                 ));
        continue;
      end
      operands++;
      if (u.prod[i] != null && u.prod[i].elim) constant_reads++;
      if (u.prod[i] != null && u.prod[i].move) move_reads++;
      if (iss.opnd[i] !== e.src_value[i])
        log.fail($sformatf(
                 "%s source %0d (%s %0d): operand %h, the log implies %h",
                 e.name(),
                 i,
                 e.uop.src[i].rclass.name(),
                 e.uop.src[i].idx,
                 iss.opnd[i],
                 e.src_value[i]
                 ));
    end

    if (e.has_mem) begin
      longint unsigned address;
      address = iss.opnd[0] + {{32{iss.ctl.imm[31]}}, iss.ctl.imm};
      addresses++;
      if (address != e.mem_addr)
        log.fail(
            $sformatf(
            "%s: address %h from base plus immediate, the log has %h", e.name(), address, e.mem_addr
            ));
    end
    if (e.has_store_data) begin
      store_data++;
      if ((iss.opnd[1] & mask(e.store_bytes)) !== e.store_data)
        log.fail($sformatf("%s: store data %h, the log has %h", e.name(), iss.opnd[1], e.store_data
                 ));
    end

    if (e.has_write) u.value = e.write_value;
    if (u.dec.uclass inside {UC_FPU, UC_FDIV, UC_F2I}) u.fflags = e.new_fflags;
    if (u.is_load()) loads++;
    if (u.dec.idiom.kind == ID_MOVE) moves++;
  endfunction

  // Check that an eliminated correct-path move copies its source as the log does
  function void moved(spk_tb_uop u);
    spk_tb_commit e;
    e = entry_of(u);
    if (e == null) return;
    moves_eliminated++;
    if (!e.src_known[0])
      log.fail($sformatf("%s moves %s %0d before the program wrote it", e.name(),
                         e.uop.src[0].rclass.name(), e.uop.src[0].idx));
    else if (!e.has_write || e.write_value !== e.src_value[0])
      log.fail($sformatf(
               "%s is eliminated as a move of %h, the log writes %s",
               e.name(),
               e.src_value[0],
               e.has_write ? $sformatf("%h", e.write_value) : string'("nothing")
               ));
    if (e.new_fflags != '0)
      log.fail($sformatf("%s raises fflags %b, but decode marked it", e.name(), e.new_fflags));
  endfunction

  // Check the constant of an eliminated correct-path micro-op against the log
  function void eliminated(spk_tb_uop u);
    spk_tb_commit e;
    e = entry_of(u);
    if (e == null) return;
    constants++;
    if (!e.has_write || e.write_value !== u.value)
      log.fail($sformatf(
               "%s is renamed to constant %h, the log writes %s",
               e.name(),
               u.value,
               e.has_write ? $sformatf("%h", e.write_value) : string'("nothing")
               ));
    if (e.new_fflags != '0)
      log.fail($sformatf("%s raises fflags %b, but decode marked it", e.name(), e.new_fflags));
  endfunction
endclass

// Decode stream that fetches the commit log on the correct path
class spk_tb_cosim_stream extends spk_tb_stream;
  spk_tb_cosim cosim;
  spk_tb_item items[$];
  longint unsigned wrong_base[longint unsigned];

  // Fetch-target queue: entries named by micro-ops in flight, and entries opened since
  bit live[FTQ_ENTRIES];
  bit fresh[FTQ_ENTRIES];
  int ftq_index;
  int ftq_next;
  longint full_cycles;

  bit have_last;
  longint unsigned last_pos;
  longint unsigned last_pc;
  int last_len;
  bit last_taken;

  function new(spk_tb_knobs knobs, spk_tb_log log_h, spk_tb_cosim cosim_h);
    super.new(knobs, log_h, 1);
    cosim = cosim_h;
    cosim.make_items(items);
  endfunction

  virtual function spk_tb_item item_at(longint unsigned pos);
    if (pos >> 32 == 0 && pos >= longint'(PROLOGUE_LEN)) begin
      int index;
      index = int'(pos) - PROLOGUE_LEN;
      return index < items.size() ? items[index] : null;
    end
    return super.item_at(pos);
  endfunction

  // Mark the queue entries that a micro-op in flight, a squashed one that a port may still
  // present, or an offered group still names. The open entry stays in use, and so does the entry
  // of the last committed micro-op, because a branch bound to the committed checkpoint restarts
  // decode after it
  function void snapshot(spk_tb_model model, spk_tb_uop pending[$]);
    foreach (live[i]) begin
      live[i]  = 1'b0;
      fresh[i] = 1'b0;
    end
    if (model.last_popped != null) live[int'(ftag_key(model.last_popped.ftag)>>FOFS_W)] = 1'b1;
    foreach (model.kept[i]) live[int'(ftag_key(model.kept[i].ftag)>>FOFS_W)] = 1'b1;
    foreach (model.graveyard[i]) live[int'(model.graveyard[i]>>FOFS_W)] = 1'b1;
    foreach (pending[i]) live[int'(ftag_key(pending[i].ftag)>>FOFS_W)] = 1'b1;
    if (offer_valid)
      foreach (offer_uops[i]) live[int'(ftag_key(offer_uops[i].ftag)>>FOFS_W)] = 1'b1;
    if (have_last) live[ftq_index] = 1'b1;
  endfunction

  function int free_entries();
    int count;
    count = 0;
    foreach (live[i]) if (!live[i] && !fresh[i]) count++;
    return count;
  endfunction

  // Program counter of a fetch position. Wrong paths run straight from a random target
  function void locate(longint unsigned pos, output longint unsigned pc, output int len,
                       output bit taken);
    longint unsigned path;
    longint unsigned offset;
    int index;
    path = pos >> 32;
    offset = pos & 64'hffff_ffff;
    len = 4;
    taken = 1'b0;
    index = int'(offset) - PROLOGUE_LEN;
    if (path == 0 && index >= 0 && index < cosim.entries.size()) begin
      spk_tb_commit e;
      e = cosim.entries[index];
      pc = e.pc;
      len = e.compressed ? 2 : 4;
      taken = e.taken;
    end else if (path == 0) begin
      pc = PROLOGUE_PC + 4 * offset;
    end else begin
      if (!wrong_base.exists(path))
        wrong_base[path] = WRONG_PATH_PC + longint'({$urandom % 32'h10_0000, 2'b00});
      pc = wrong_base[path] + 4 * offset;
    end
  endfunction

  // Open a queue entry at every redirect, taken branch and block boundary
  virtual function longint unsigned fetch_tag(longint unsigned pos);
    longint unsigned pc;
    int len;
    bit taken;
    locate(pos, pc, len, taken);
    if (!have_last || need_new_stream && offer_uops.size() == 0 || pos != last_pos + 1 ||
        last_taken || pc != last_pc + longint'(last_len) ||
        pc >> FETCH_BLOCK_SHIFT != last_pc >> FETCH_BLOCK_SHIFT) begin
      int found;
      found = -1;
      for (int i = 0; i < FTQ_ENTRIES && found < 0; i++) begin
        int index;
        index = (ftq_next + i) % FTQ_ENTRIES;
        if (!live[index] && !fresh[index] && !(have_last && index == ftq_index)) found = index;
      end
      if (found < 0) begin
        log.fail("fetch-target queue has no free entry");
        found = ftq_next;
      end
      ftq_index = found;
      ftq_next = (found + 1) % FTQ_ENTRIES;
      fresh[found] = 1'b1;
      cosim.ftq_base[longint'(found)] = pc >> FETCH_BLOCK_SHIFT << FETCH_BLOCK_SHIFT;
    end
    have_last = 1'b1;
    last_pos = pos;
    last_pc = pc;
    last_len = len;
    last_taken = taken;
    return longint'(ftq_index) << FOFS_W | (pc >> 1) % (64'd1 << FOFS_W);
  endfunction
endclass
