// Decode unit testbench

module tb_decode;
  import fl_pkg::*;

  localparam int HISTORY = (1 << DIST_W) - 1;
  localparam int PARTS = 2 * FETCH_WIDTH;
  localparam int HALF_PERIOD = 5;
  localparam int RANDOM_CYCLES = 12000;
  localparam int MIN_RULE_HITS = 20;
  localparam int MAX_REPORTS = 20;

  typedef fetch_slot_t [FETCH_WIDTH-1:0] bundle_t;

  // Design under test
  logic clk;
  logic rst_n;
  logic bundle_valid;
  logic bundle_ready;
  bundle_t bundle_slot;
  logic [RENAME_WIDTH-1:0] head_valid;
  logic [RENAME_WIDTH-1:0][UOP_DECODED_W-1:0] head_data;
  uop_t [RENAME_WIDTH-1:0] head_uop;
  count_t pop_count;
  logic flush;

  fl_decode u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_bundle_valid(bundle_valid),
      .o_bundle_ready(bundle_ready),
      .i_bundle_slot (bundle_slot),
      .o_head_valid  (head_valid),
      .o_head_data   (head_data),
      .i_pop_count   (pop_count),
      .i_flush       (flush)
  );

  // Compare whole micro-ops, with the steering and rename fields as zero
  always_comb begin
    for (int j = 0; j < RENAME_WIDTH; j++) begin
      head_uop[j] = {head_data[j], ($bits(uop_t) - UOP_DECODED_W)'(0)};
    end
  end

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // Reference encodings, as mask and match pairs of the ISA manuals. The
  // format tells which register fields are read or written and where the
  // immediate comes from.
  typedef enum {
    FMT_R,
    FMT_UNARY,
    FMT_I,
    FMT_SHIFT,
    FMT_SHIFT_W,
    FMT_LOAD,
    FMT_STORE,
    FMT_BRANCH,
    FMT_U,
    FMT_J,
    FMT_CSR,
    FMT_CSR_IMM,
    FMT_FENCE,
    FMT_PLAIN,
    FMT_SFENCE,
    FMT_LR,
    FMT_AMO
  } fmt_e;

  // Lint reports these class members as unused, and the model takes whole
  // words and slots of which it reads only some bits.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */
  class rule_c;
    string name;
    bit [31:0] mask;
    bit [31:0] match;
    uop_class_e cls;
    op_e op;
    fmt_e fmt;
    bit commute;
    mem_size_e size;
    bit zero_extend;
    int hits;
  endclass

  class decode_test;
    rule_c rules[$];

    function void rule(string name, bit [31:0] mask, bit [31:0] match, uop_class_e cls, op_e op,
                       fmt_e fmt, bit commute = 1'b0, mem_size_e size = SIZE_B,
                       bit zero_extend = 1'b0);
      rule_c r = new();
      r.name = name;
      r.mask = mask;
      r.match = match;
      r.cls = cls;
      r.op = op;
      r.fmt = fmt;
      r.commute = commute;
      r.size = size;
      r.zero_extend = zero_extend;
      r.hits = 0;
      rules.push_back(r);
    endfunction

    function void build_rules();
      // RV64I
      rule("lui", 32'h0000007f, 32'h00000037, UC_ALU, OP_ADD, FMT_U);
      rule("auipc", 32'h0000007f, 32'h00000017, UC_ALU, OP_AUIPC, FMT_U);
      rule("jal", 32'h0000007f, 32'h0000006f, UC_JUMP, OP_JAL, FMT_J);
      rule("jalr", 32'h0000707f, 32'h00000067, UC_JUMP, OP_JALR, FMT_I);
      rule("beq", 32'h0000707f, 32'h00000063, UC_BRANCH, OP_BEQ, FMT_BRANCH, 1);
      rule("bne", 32'h0000707f, 32'h00001063, UC_BRANCH, OP_BNE, FMT_BRANCH, 1);
      rule("blt", 32'h0000707f, 32'h00004063, UC_BRANCH, OP_BLT, FMT_BRANCH);
      rule("bge", 32'h0000707f, 32'h00005063, UC_BRANCH, OP_BGE, FMT_BRANCH);
      rule("bltu", 32'h0000707f, 32'h00006063, UC_BRANCH, OP_BLTU, FMT_BRANCH);
      rule("bgeu", 32'h0000707f, 32'h00007063, UC_BRANCH, OP_BGEU, FMT_BRANCH);
      rule("lb", 32'h0000707f, 32'h00000003, UC_LOAD, OP_LOAD, FMT_LOAD, 0, SIZE_B);
      rule("lh", 32'h0000707f, 32'h00001003, UC_LOAD, OP_LOAD, FMT_LOAD, 0, SIZE_H);
      rule("lw", 32'h0000707f, 32'h00002003, UC_LOAD, OP_LOAD, FMT_LOAD, 0, SIZE_W);
      rule("ld", 32'h0000707f, 32'h00003003, UC_LOAD, OP_LOAD, FMT_LOAD, 0, SIZE_D);
      rule("lbu", 32'h0000707f, 32'h00004003, UC_LOAD, OP_LOAD, FMT_LOAD, 0, SIZE_B, 1);
      rule("lhu", 32'h0000707f, 32'h00005003, UC_LOAD, OP_LOAD, FMT_LOAD, 0, SIZE_H, 1);
      rule("lwu", 32'h0000707f, 32'h00006003, UC_LOAD, OP_LOAD, FMT_LOAD, 0, SIZE_W, 1);
      rule("sb", 32'h0000707f, 32'h00000023, UC_STORE, OP_STORE, FMT_STORE, 0, SIZE_B);
      rule("sh", 32'h0000707f, 32'h00001023, UC_STORE, OP_STORE, FMT_STORE, 0, SIZE_H);
      rule("sw", 32'h0000707f, 32'h00002023, UC_STORE, OP_STORE, FMT_STORE, 0, SIZE_W);
      rule("sd", 32'h0000707f, 32'h00003023, UC_STORE, OP_STORE, FMT_STORE, 0, SIZE_D);
      rule("addi", 32'h0000707f, 32'h00000013, UC_ALU, OP_ADD, FMT_I);
      rule("slti", 32'h0000707f, 32'h00002013, UC_ALU, OP_SLT, FMT_I);
      rule("sltiu", 32'h0000707f, 32'h00003013, UC_ALU, OP_SLTU, FMT_I);
      rule("xori", 32'h0000707f, 32'h00004013, UC_ALU, OP_XOR, FMT_I);
      rule("ori", 32'h0000707f, 32'h00006013, UC_ALU, OP_OR, FMT_I);
      rule("andi", 32'h0000707f, 32'h00007013, UC_ALU, OP_AND, FMT_I);
      rule("slli", 32'hfc00707f, 32'h00001013, UC_ALU, OP_SLL, FMT_SHIFT);
      rule("srli", 32'hfc00707f, 32'h00005013, UC_ALU, OP_SRL, FMT_SHIFT);
      rule("srai", 32'hfc00707f, 32'h40005013, UC_ALU, OP_SRA, FMT_SHIFT);
      rule("addiw", 32'h0000707f, 32'h0000001b, UC_ALU, OP_ADDW, FMT_I);
      rule("slliw", 32'hfe00707f, 32'h0000101b, UC_ALU, OP_SLLW, FMT_SHIFT_W);
      rule("srliw", 32'hfe00707f, 32'h0000501b, UC_ALU, OP_SRLW, FMT_SHIFT_W);
      rule("sraiw", 32'hfe00707f, 32'h4000501b, UC_ALU, OP_SRAW, FMT_SHIFT_W);
      rule("add", 32'hfe00707f, 32'h00000033, UC_ALU, OP_ADD, FMT_R, 1);
      rule("sub", 32'hfe00707f, 32'h40000033, UC_ALU, OP_SUB, FMT_R);
      rule("sll", 32'hfe00707f, 32'h00001033, UC_ALU, OP_SLL, FMT_R);
      rule("slt", 32'hfe00707f, 32'h00002033, UC_ALU, OP_SLT, FMT_R);
      rule("sltu", 32'hfe00707f, 32'h00003033, UC_ALU, OP_SLTU, FMT_R);
      rule("xor", 32'hfe00707f, 32'h00004033, UC_ALU, OP_XOR, FMT_R, 1);
      rule("srl", 32'hfe00707f, 32'h00005033, UC_ALU, OP_SRL, FMT_R);
      rule("sra", 32'hfe00707f, 32'h40005033, UC_ALU, OP_SRA, FMT_R);
      rule("or", 32'hfe00707f, 32'h00006033, UC_ALU, OP_OR, FMT_R, 1);
      rule("and", 32'hfe00707f, 32'h00007033, UC_ALU, OP_AND, FMT_R, 1);
      rule("addw", 32'hfe00707f, 32'h0000003b, UC_ALU, OP_ADDW, FMT_R, 1);
      rule("subw", 32'hfe00707f, 32'h4000003b, UC_ALU, OP_SUBW, FMT_R);
      rule("sllw", 32'hfe00707f, 32'h0000103b, UC_ALU, OP_SLLW, FMT_R);
      rule("srlw", 32'hfe00707f, 32'h0000503b, UC_ALU, OP_SRLW, FMT_R);
      rule("sraw", 32'hfe00707f, 32'h4000503b, UC_ALU, OP_SRAW, FMT_R);
      rule("fence", 32'h0000707f, 32'h0000000f, UC_SYSTEM, OP_FENCE, FMT_FENCE);
      rule("fence.i", 32'h0000707f, 32'h0000100f, UC_SYSTEM, OP_FENCE_I, FMT_FENCE);
      rule("ecall", 32'hffffffff, 32'h00000073, UC_SYSTEM, OP_ECALL, FMT_PLAIN);
      rule("ebreak", 32'hffffffff, 32'h00100073, UC_SYSTEM, OP_EBREAK, FMT_PLAIN);

      // Privileged
      rule("sret", 32'hffffffff, 32'h10200073, UC_SYSTEM, OP_SRET, FMT_PLAIN);
      rule("mret", 32'hffffffff, 32'h30200073, UC_SYSTEM, OP_MRET, FMT_PLAIN);
      rule("wfi", 32'hffffffff, 32'h10500073, UC_SYSTEM, OP_WFI, FMT_PLAIN);
      rule("sfence.vma", 32'hfe007fff, 32'h12000073, UC_SYSTEM, OP_SFENCE_VMA, FMT_SFENCE);

      // M
      rule("mul", 32'hfe00707f, 32'h02000033, UC_MUL, OP_MUL, FMT_R, 1);
      rule("mulh", 32'hfe00707f, 32'h02001033, UC_MUL, OP_MULH, FMT_R, 1);
      rule("mulhsu", 32'hfe00707f, 32'h02002033, UC_MUL, OP_MULHSU, FMT_R);
      rule("mulhu", 32'hfe00707f, 32'h02003033, UC_MUL, OP_MULHU, FMT_R, 1);
      rule("div", 32'hfe00707f, 32'h02004033, UC_DIV, OP_DIV, FMT_R);
      rule("divu", 32'hfe00707f, 32'h02005033, UC_DIV, OP_DIVU, FMT_R);
      rule("rem", 32'hfe00707f, 32'h02006033, UC_DIV, OP_REM, FMT_R);
      rule("remu", 32'hfe00707f, 32'h02007033, UC_DIV, OP_REMU, FMT_R);
      rule("mulw", 32'hfe00707f, 32'h0200003b, UC_MUL, OP_MULW, FMT_R, 1);
      rule("divw", 32'hfe00707f, 32'h0200403b, UC_DIV, OP_DIVW, FMT_R);
      rule("divuw", 32'hfe00707f, 32'h0200503b, UC_DIV, OP_DIVUW, FMT_R);
      rule("remw", 32'hfe00707f, 32'h0200603b, UC_DIV, OP_REMW, FMT_R);
      rule("remuw", 32'hfe00707f, 32'h0200703b, UC_DIV, OP_REMUW, FMT_R);

      // A
      rule("lr.w", 32'hf9f0707f, 32'h1000202f, UC_LR, OP_LR, FMT_LR, 0, SIZE_W);
      rule("lr.d", 32'hf9f0707f, 32'h1000302f, UC_LR, OP_LR, FMT_LR, 0, SIZE_D);
      rule("sc.w", 32'hf800707f, 32'h1800202f, UC_SC, OP_SC, FMT_AMO, 0, SIZE_W);
      rule("sc.d", 32'hf800707f, 32'h1800302f, UC_SC, OP_SC, FMT_AMO, 0, SIZE_D);
      rule("amoswap.w", 32'hf800707f, 32'h0800202f, UC_AMO, OP_AMOSWAP, FMT_AMO, 0, SIZE_W);
      rule("amoadd.w", 32'hf800707f, 32'h0000202f, UC_AMO, OP_AMOADD, FMT_AMO, 0, SIZE_W);
      rule("amoxor.w", 32'hf800707f, 32'h2000202f, UC_AMO, OP_AMOXOR, FMT_AMO, 0, SIZE_W);
      rule("amoand.w", 32'hf800707f, 32'h6000202f, UC_AMO, OP_AMOAND, FMT_AMO, 0, SIZE_W);
      rule("amoor.w", 32'hf800707f, 32'h4000202f, UC_AMO, OP_AMOOR, FMT_AMO, 0, SIZE_W);
      rule("amomin.w", 32'hf800707f, 32'h8000202f, UC_AMO, OP_AMOMIN, FMT_AMO, 0, SIZE_W);
      rule("amomax.w", 32'hf800707f, 32'ha000202f, UC_AMO, OP_AMOMAX, FMT_AMO, 0, SIZE_W);
      rule("amominu.w", 32'hf800707f, 32'hc000202f, UC_AMO, OP_AMOMINU, FMT_AMO, 0, SIZE_W);
      rule("amomaxu.w", 32'hf800707f, 32'he000202f, UC_AMO, OP_AMOMAXU, FMT_AMO, 0, SIZE_W);
      rule("amoswap.d", 32'hf800707f, 32'h0800302f, UC_AMO, OP_AMOSWAP, FMT_AMO, 0, SIZE_D);
      rule("amoadd.d", 32'hf800707f, 32'h0000302f, UC_AMO, OP_AMOADD, FMT_AMO, 0, SIZE_D);
      rule("amoxor.d", 32'hf800707f, 32'h2000302f, UC_AMO, OP_AMOXOR, FMT_AMO, 0, SIZE_D);
      rule("amoand.d", 32'hf800707f, 32'h6000302f, UC_AMO, OP_AMOAND, FMT_AMO, 0, SIZE_D);
      rule("amoor.d", 32'hf800707f, 32'h4000302f, UC_AMO, OP_AMOOR, FMT_AMO, 0, SIZE_D);
      rule("amomin.d", 32'hf800707f, 32'h8000302f, UC_AMO, OP_AMOMIN, FMT_AMO, 0, SIZE_D);
      rule("amomax.d", 32'hf800707f, 32'ha000302f, UC_AMO, OP_AMOMAX, FMT_AMO, 0, SIZE_D);
      rule("amominu.d", 32'hf800707f, 32'hc000302f, UC_AMO, OP_AMOMINU, FMT_AMO, 0, SIZE_D);
      rule("amomaxu.d", 32'hf800707f, 32'he000302f, UC_AMO, OP_AMOMAXU, FMT_AMO, 0, SIZE_D);

      // Zicsr
      rule("csrrw", 32'h0000707f, 32'h00001073, UC_CSR, OP_CSRRW, FMT_CSR);
      rule("csrrs", 32'h0000707f, 32'h00002073, UC_CSR, OP_CSRRS, FMT_CSR);
      rule("csrrc", 32'h0000707f, 32'h00003073, UC_CSR, OP_CSRRC, FMT_CSR);
      rule("csrrwi", 32'h0000707f, 32'h00005073, UC_CSR, OP_CSRRWI, FMT_CSR_IMM);
      rule("csrrsi", 32'h0000707f, 32'h00006073, UC_CSR, OP_CSRRSI, FMT_CSR_IMM);
      rule("csrrci", 32'h0000707f, 32'h00007073, UC_CSR, OP_CSRRCI, FMT_CSR_IMM);

      // Zba
      rule("add.uw", 32'hfe00707f, 32'h0800003b, UC_ALU, OP_ADD_UW, FMT_R);
      rule("sh1add", 32'hfe00707f, 32'h20002033, UC_ALU, OP_SH1ADD, FMT_R);
      rule("sh2add", 32'hfe00707f, 32'h20004033, UC_ALU, OP_SH2ADD, FMT_R);
      rule("sh3add", 32'hfe00707f, 32'h20006033, UC_ALU, OP_SH3ADD, FMT_R);
      rule("sh1add.uw", 32'hfe00707f, 32'h2000203b, UC_ALU, OP_SH1ADD_UW, FMT_R);
      rule("sh2add.uw", 32'hfe00707f, 32'h2000403b, UC_ALU, OP_SH2ADD_UW, FMT_R);
      rule("sh3add.uw", 32'hfe00707f, 32'h2000603b, UC_ALU, OP_SH3ADD_UW, FMT_R);
      rule("slli.uw", 32'hfc00707f, 32'h0800101b, UC_ALU, OP_SLLI_UW, FMT_SHIFT);

      // Zbb
      rule("andn", 32'hfe00707f, 32'h40007033, UC_ALU, OP_ANDN, FMT_R);
      rule("orn", 32'hfe00707f, 32'h40006033, UC_ALU, OP_ORN, FMT_R);
      rule("xnor", 32'hfe00707f, 32'h40004033, UC_ALU, OP_XNOR, FMT_R, 1);
      rule("clz", 32'hfff0707f, 32'h60001013, UC_ALU, OP_CLZ, FMT_UNARY);
      rule("ctz", 32'hfff0707f, 32'h60101013, UC_ALU, OP_CTZ, FMT_UNARY);
      rule("cpop", 32'hfff0707f, 32'h60201013, UC_ALU, OP_CPOP, FMT_UNARY);
      rule("clzw", 32'hfff0707f, 32'h6000101b, UC_ALU, OP_CLZW, FMT_UNARY);
      rule("ctzw", 32'hfff0707f, 32'h6010101b, UC_ALU, OP_CTZW, FMT_UNARY);
      rule("cpopw", 32'hfff0707f, 32'h6020101b, UC_ALU, OP_CPOPW, FMT_UNARY);
      rule("max", 32'hfe00707f, 32'h0a006033, UC_ALU, OP_MAX, FMT_R, 1);
      rule("maxu", 32'hfe00707f, 32'h0a007033, UC_ALU, OP_MAXU, FMT_R, 1);
      rule("min", 32'hfe00707f, 32'h0a004033, UC_ALU, OP_MIN, FMT_R, 1);
      rule("minu", 32'hfe00707f, 32'h0a005033, UC_ALU, OP_MINU, FMT_R, 1);
      rule("sext.b", 32'hfff0707f, 32'h60401013, UC_ALU, OP_SEXT_B, FMT_UNARY);
      rule("sext.h", 32'hfff0707f, 32'h60501013, UC_ALU, OP_SEXT_H, FMT_UNARY);
      rule("zext.h", 32'hfff0707f, 32'h0800403b, UC_ALU, OP_ZEXT_H, FMT_UNARY);
      rule("rol", 32'hfe00707f, 32'h60001033, UC_ALU, OP_ROL, FMT_R);
      rule("ror", 32'hfe00707f, 32'h60005033, UC_ALU, OP_ROR, FMT_R);
      rule("rolw", 32'hfe00707f, 32'h6000103b, UC_ALU, OP_ROLW, FMT_R);
      rule("rorw", 32'hfe00707f, 32'h6000503b, UC_ALU, OP_RORW, FMT_R);
      rule("rori", 32'hfc00707f, 32'h60005013, UC_ALU, OP_ROR, FMT_SHIFT);
      rule("roriw", 32'hfe00707f, 32'h6000501b, UC_ALU, OP_RORW, FMT_SHIFT_W);
      rule("orc.b", 32'hfff0707f, 32'h28705013, UC_ALU, OP_ORC_B, FMT_UNARY);
      rule("rev8", 32'hfff0707f, 32'h6b805013, UC_ALU, OP_REV8, FMT_UNARY);
    endfunction


    // Checks and coverage
    int passed;
    int failed;

    function void check(bit ok, string what);
      if (ok) begin
        passed++;
      end else begin
        fail(what);
      end
    endfunction

    function void fail(string what);
      failed++;
      if (failed <= MAX_REPORTS) $display("decode: FAIL at %0t: %s", $time, what);
    endfunction

    int cover_dist[2][HISTORY+1];
    int cover_dist_across;
    int cover_form[4];
    int cover_illegal;
    int cover_fault;
    int cover_crack;
    int cover_full;
    int cover_ready_low;
    int cover_flush_busy;
    int cover_reset_busy;
    int cover_reset_bundle;
    int cover_sixteen;
    int cover_max_pop;

    // Reference decoder
    function int find_rule(bit [31:0] word);
      int found = -1;
      foreach (rules[i]) begin
        if ((word & rules[i].mask) == rules[i].match) begin
          if (found >= 0)
            $fatal(1, "decode: rules %s and %s overlap", rules[found].name, rules[i].name);
          found = i;
        end
      end
      return found;
    endfunction

    function bit [31:0] model_imm(fmt_e fmt, bit [31:0] w);
      case (fmt)
        FMT_I, FMT_LOAD, FMT_FENCE: return {{20{w[31]}}, w[31:20]};
        FMT_SHIFT: return 32'(w[25:20]);
        FMT_SHIFT_W: return 32'(w[24:20]);
        FMT_STORE: return {{20{w[31]}}, w[31:25], w[11:7]};
        FMT_BRANCH: return {{19{w[31]}}, w[31], w[7], w[30:25], w[11:8], 1'b0};
        FMT_U: return {w[31:12], 12'h000};
        FMT_J: return {{11{w[31]}}, w[31], w[19:12], w[20], w[30:21], 1'b0};
        FMT_CSR, FMT_CSR_IMM: return {15'h0, w[19:15], w[31:20]};
        default: return '0;
      endcase
    endfunction

    function form_e model_form(bit src1_valid, bit src2_valid, bit commute);
      if (src1_valid && src2_valid) return commute ? FORM_COMMUTE : FORM_FIXED;
      if (src1_valid || src2_valid) return FORM_ONE;
      return FORM_NONE;
    endfunction

    // Expected micro-ops of one slot, in queue order
    function int model_decode(fetch_slot_t slot, output uop_t part[2]);
      uop_t u;
      int index;
      rule_c r;
      bit [31:0] w;
      bit reads_rs1;
      bit reads_rs2;
      bit writes_rd;

      u = '0;
      w = slot.word;
      u.pc = slot.pc;
      u.word = slot.word;
      u.compressed = slot.compressed;
      u.pred_npc = slot.pred_npc;
      u.first = 1'b1;
      u.last = 1'b1;
      part[0] = u;
      part[1] = u;

      if (slot.fault) begin
        part[0].cls = UC_SYSTEM;
        part[0].op = OP_FETCH_FAULT;
        part[0].exc_valid = 1'b1;
        part[0].exc_cause = slot.fault_cause;
        return 1;
      end

      index = find_rule(w);
      if (index < 0) begin
        part[0].cls = UC_SYSTEM;
        part[0].op = OP_ILLEGAL;
        part[0].exc_valid = 1'b1;
        part[0].exc_cause = CAUSE_ILLEGAL_INSN;
        return 1;
      end
      r = rules[index];

      // A multiply or divide to x0 is a no-op
      if (r.cls inside {UC_MUL, UC_DIV} && w[11:7] == 0) begin
        part[0].cls = UC_SYSTEM;
        part[0].op = OP_NOP;
        return 1;
      end

      reads_rs1 = r.fmt inside {FMT_R, FMT_UNARY, FMT_I, FMT_SHIFT, FMT_SHIFT_W, FMT_LOAD,
        FMT_STORE, FMT_BRANCH, FMT_CSR, FMT_SFENCE, FMT_LR, FMT_AMO};
      reads_rs2 = r.fmt inside {FMT_R, FMT_STORE, FMT_BRANCH, FMT_SFENCE, FMT_AMO};
      writes_rd = r.fmt inside {FMT_R, FMT_UNARY, FMT_I, FMT_SHIFT, FMT_SHIFT_W, FMT_LOAD, FMT_U,
        FMT_J, FMT_CSR, FMT_CSR_IMM, FMT_LR, FMT_AMO};

      u.cls = r.cls;
      u.op = r.op;
      if (r.cls inside {UC_LOAD, UC_STORE, UC_LR, UC_SC, UC_AMO}) begin
        u.mem_size = r.size;
        u.mem_unsigned = r.zero_extend;
      end
      if (r.fmt inside {FMT_LR, FMT_AMO}) begin
        u.aq = w[26];
        u.rl = w[25];
      end
      u.src1_valid = reads_rs1 && w[19:15] != 0;
      u.src1 = u.src1_valid ? w[19:15] : 5'd0;
      u.src2_valid = reads_rs2 && w[24:20] != 0;
      u.src2 = u.src2_valid ? w[24:20] : 5'd0;
      u.rd_valid = writes_rd && w[11:7] != 0;
      u.rd = u.rd_valid ? w[11:7] : 5'd0;
      u.use_imm = r.fmt inside {FMT_I, FMT_SHIFT, FMT_SHIFT_W, FMT_LOAD, FMT_U, FMT_J};
      u.imm = model_imm(r.fmt, w);
      u.form = model_form(u.src1_valid, u.src2_valid, r.commute);
      u.needs_ckpt = r.cls inside {UC_BRANCH, UC_JUMP} || r.op == OP_AUIPC;
      u.must_be_oldest = r.cls inside {UC_CSR, UC_AMO, UC_LR, UC_SC} ||
        r.op inside {OP_FENCE, OP_FENCE_I, OP_MRET, OP_SRET, OP_WFI, OP_SFENCE_VMA};

      if (r.fmt != FMT_AMO) begin
        part[0] = u;
        return 1;
      end

      // Data part reads rs2, address part reads rs1 and writes rd
      part[0] = u;
      part[0].cls = UC_STDATA;
      part[0].op = OP_STDATA;
      part[0].src1_valid = 1'b0;
      part[0].src1 = '0;
      part[0].rd_valid = 1'b0;
      part[0].rd = '0;
      part[0].form = model_form(1'b0, u.src2_valid, 1'b0);
      part[0].last = 1'b0;
      part[1] = u;
      part[1].src2_valid = 1'b0;
      part[1].src2 = '0;
      part[1].form = model_form(u.src1_valid, 1'b0, 1'b0);
      part[1].first = 1'b0;
      return 2;
    endfunction

    // Decode queue model
    uop_t model_queue[$];
    logic [AREG_W:0] writer_rd[$];
    int writer_bundle[$];
    int bundle_number;

    function dist_t model_dist(bit valid, areg_t src, output bit across);
      across = 1'b0;
      if (!valid) return '0;
      for (int d = 1; d <= HISTORY && d <= writer_rd.size(); d++) begin
        if (writer_rd[writer_rd.size()-d] == {1'b1, src}) begin
          across = writer_bundle[writer_rd.size()-d] != bundle_number;
          return dist_t'(d);
        end
      end
      return '0;
    endfunction

    function void model_forget();
      model_queue.delete();
      writer_rd.delete();
      writer_bundle.delete();
    endfunction

    function void model_push(bundle_t slots);
      uop_t part[2];
      int count;
      int index;
      bit across;
      bundle_number++;
      for (int s = 0; s < FETCH_WIDTH; s++) begin
        if (!slots[s].valid) continue;
        count = model_decode(slots[s], part);
        index = slots[s].fault ? -1 : find_rule(slots[s].word);
        if (index >= 0) rules[index].hits++;
        if (count == 2) cover_crack++;
        if (part[0].op == OP_ILLEGAL) cover_illegal++;
        if (part[0].op == OP_FETCH_FAULT) cover_fault++;
        for (int p = 0; p < count; p++) begin
          part[p].src1_dist = model_dist(part[p].src1_valid, part[p].src1, across);
          cover_dist[0][part[p].src1_dist]++;
          if (across) cover_dist_across++;
          part[p].src2_dist = model_dist(part[p].src2_valid, part[p].src2, across);
          cover_dist[1][part[p].src2_dist]++;
          if (across) cover_dist_across++;
          cover_form[part[p].form]++;
          model_queue.push_back(part[p]);
          writer_rd.push_back({part[p].rd_valid, part[p].rd});
          writer_bundle.push_back(bundle_number);
          if (writer_rd.size() > HISTORY) begin
            void'(writer_rd.pop_front());
            void'(writer_bundle.pop_front());
          end
        end
      end
    endfunction

    function int bundle_parts(bundle_t slots);
      uop_t part[2];
      int total = 0;
      for (int s = 0; s < FETCH_WIDTH; s++) begin
        if (slots[s].valid) total += model_decode(slots[s], part);
      end
      return total;
    endfunction

    function string describe(uop_t u);
      return $sformatf(
          "pc=%h word=%h c=%0d npc=%h %s %s size=%0d u=%0d aq=%0d rl=%0d %s s1=%0d/x%0d/%0d s2=%0d/x%0d/%0d imm=%0d/%h rd=%0d/x%0d f=%0d l=%0d old=%0d ckpt=%0d exc=%0d/%0d rest=%0d",
          u.pc,
          u.word,
          u.compressed,
          u.pred_npc,
          u.cls.name(),
          u.op.name(),
          u.mem_size,
          u.mem_unsigned,
          u.aq,
          u.rl,
          u.form.name(),
          u.src1_valid,
          u.src1,
          u.src1_dist,
          u.src2_valid,
          u.src2,
          u.src2_dist,
          u.use_imm,
          u.imm,
          u.rd_valid,
          u.rd,
          u.first,
          u.last,
          u.must_be_oldest,
          u.needs_ckpt,
          u.exc_valid,
          u.exc_cause,
          {u.cluster, u.swap, u.psrc1, u.psrc2, u.src1_ready, u.src2_ready, u.prd, u.old_prd,
         u.rob_id, u.bmask, u.ckpt, u.lq_id, u.sq_id} != 0
      );
    endfunction

    // Stimulus
    int valid_percent;
    int illegal_percent;
    int fault_percent;
    int atomic_percent;
    int amo_rules[$];

    function areg_t pick_register(bit [4:0] current);
      int roll = $urandom_range(99);
      if (roll < 25) return 5'd0;
      if (roll < 65) return 5'($urandom_range(1, 4));
      return current;
    endfunction

    function bit [31:0] rule_word(int index);
      bit [31:0] w;
      w = rules[index].match | ($urandom & ~rules[index].mask);
      // Crowd the register fields so that x0 and near producers are common
      if (rules[index].mask[11:7] == 0) w[11:7] = pick_register(w[11:7]);
      if (rules[index].mask[19:15] == 0) w[19:15] = pick_register(w[19:15]);
      if (rules[index].mask[24:20] == 0) w[24:20] = pick_register(w[24:20]);
      return w;
    endfunction

    function bit [31:0] random_word();
      int roll = $urandom_range(99);
      bit [31:0] w;
      if (roll < atomic_percent) return rule_word(amo_rules[$urandom_range(amo_rules.size()-1)]);
      if (roll >= 100 - illegal_percent) begin
        int kind = $urandom_range(2);
        case (kind)
          0: begin
            bit [4:0] bit_index = 5'($urandom_range(31));
            w = rule_word($urandom_range(rules.size() - 1));
            w[bit_index] = !w[bit_index];
            bit_index = 5'($urandom_range(31));
            if ($urandom_range(1) != 0) w[bit_index] = !w[bit_index];
          end
          1: begin
            w = $urandom;
            w[6:0] = rules[$urandom_range(rules.size()-1)].match[6:0];
          end
          default: w = $urandom;
        endcase
        return w;
      end
      return rule_word($urandom_range(rules.size() - 1));
    endfunction

    function fetch_slot_t random_slot(bit force_valid);
      fetch_slot_t slot;
      slot.valid = force_valid || $urandom_range(99) < valid_percent;
      slot.pc = {$urandom, $urandom};
      slot.pc[0] = 1'b0;
      slot.word = random_word();
      slot.compressed = 1'($urandom_range(1));
      slot.pred_npc = {$urandom, $urandom};
      slot.fault = $urandom_range(99) < fault_percent;
      slot.fault_cause = 6'($urandom);
      return slot;
    endfunction

    function bundle_t random_bundle();
      bundle_t slots;
      for (int s = 0; s < FETCH_WIDTH; s++) slots[s] = random_slot(1'b0);
      return slots;
    endfunction

    function bundle_t word_bundle(bit [31:0] word, int position);
      bundle_t slots;
      for (int s = 0; s < FETCH_WIDTH; s++) begin
        slots[s] = random_slot(1'b0);
        slots[s].valid = s == position;
        slots[s].fault = 1'b0;
        slots[s].word = word;
      end
      return slots;
    endfunction

    // One clock cycle: check the state, apply the inputs, update the model
    bit model_known;

    task cycle(bit reset, bit flush_now, bit valid, bundle_t slots, int pop);
      bit expect_ready;
      int head_size;
      @(negedge clk);

      if (model_known) begin
        head_size = model_queue.size() < RENAME_WIDTH ? model_queue.size() : RENAME_WIDTH;
        for (int j = 0; j < RENAME_WIDTH; j++) begin
          if (head_valid[j] !== (j < head_size)) begin
            fail($sformatf("head_valid[%0d] = %b, expected %b", j, head_valid[j], j < head_size));
          end else if (j < head_size && head_uop[j] !== model_queue[j]) begin
            fail($sformatf(
                 "head_uop[%0d]\n  got      %s\n  expected %s",
                 j,
                 describe(
                     head_uop[j]
                 ),
                 describe(
                     model_queue[j]
                 )
                 ));
          end else begin
            passed++;
          end
        end
      end

      rst_n = !reset;
      flush = flush_now;
      bundle_valid = valid;
      bundle_slot = slots;
      pop_count = count_t'(pop);
      #1;

      expect_ready = !reset && !flush_now && model_queue.size() <= DQ_DEPTH - PARTS;
      if ((model_known || reset) && bundle_ready !== expect_ready) begin
        fail($sformatf(
             "ready = %b, expected %b (queue %0d, reset %0d, flush %0d)",
             bundle_ready,
             expect_ready,
             model_queue.size(),
             reset,
             flush_now
             ));
      end else begin
        passed++;
      end
      if (!reset && !flush_now && model_queue.size() > DQ_DEPTH - PARTS) cover_ready_low++;
      if (pop == RENAME_WIDTH && !reset && !flush_now) cover_max_pop++;

      if (reset) begin
        if (model_queue.size() != 0) cover_reset_busy++;
        model_forget();
        model_known = 1'b1;
      end else if (flush_now) begin
        if (model_queue.size() != 0) cover_flush_busy++;
        model_forget();
      end else begin
        for (int i = 0; i < pop; i++) void'(model_queue.pop_front());
        if (valid && expect_ready) begin
          if (bundle_parts(slots) == PARTS) cover_sixteen++;
          model_push(slots);
        end
        if (model_queue.size() == DQ_DEPTH) cover_full++;
      end
    endtask

    // Steering stand-in: pop a random legal count
    int pop_mode;

    function int random_pop();
      int limit = model_queue.size() < RENAME_WIDTH ? model_queue.size() : RENAME_WIDTH;
      case (pop_mode)
        0: return limit;
        1: return $urandom_range(limit);
        2: return $urandom_range(99) < 10 ? $urandom_range(limit) : 0;
        default: return $urandom_range(limit, limit / 2);
      endcase
    endfunction

    task traffic_cycle(int flush_permille, int reset_permille);
      bundle_t slots = random_bundle();
      bit valid = $urandom_range(99) < 85;
      if ($urandom_range(999) < reset_permille) begin
        // Reset in mid-traffic, then a full bundle in the first cycle after it
        repeat ($urandom_range(3, 1)) cycle(1'b1, 1'($urandom_range(1)), 1'b1, random_bundle(), 0);
        for (int s = 0; s < FETCH_WIDTH; s++) slots[s].valid = 1'b1;
        check(model_queue.size() == 0, "model empty after reset");
        cycle(1'b0, 1'b0, 1'b1, slots, 0);
        cover_reset_bundle++;
        return;
      end
      cycle(1'b0, $urandom_range(999) < flush_permille, valid, slots, random_pop());
    endtask

    // Directed decode vectors from the assembler, checked against the model
    task check_vector(bit [31:0] word, int part_index, uop_class_e cls, op_e op, form_e form,
                      int src1, int src2, int rd, bit [31:0] imm);
      fetch_slot_t slot;
      uop_t part[2];
      int count;
      slot = random_slot(1'b1);
      slot.fault = 1'b0;
      slot.word = word;
      count = model_decode(slot, part);
      if (part_index < count && part[part_index].cls == cls && part[part_index].op == op &&
        part[part_index].form == form && part[part_index].src1 == 5'(src1) &&
        part[part_index].src1_valid == (src1 != 0) && part[part_index].src2 == 5'(src2) &&
        part[part_index].src2_valid == (src2 != 0) && part[part_index].rd == 5'(rd) &&
        part[part_index].rd_valid == (rd != 0) && part[part_index].imm == imm) begin
        passed++;
      end else begin
        fail($sformatf(
             "vector %h part %0d decodes as %s", word, part_index, describe(part[part_index])));
      end
      for (int position = 0; position < FETCH_WIDTH; position += 3) begin
        cycle(1'b0, 1'b0, 1'b1, word_bundle(word, position), random_pop());
      end
    endtask

    task run_vectors();
      check_vector(32'hfe208ee3, 0, UC_BRANCH, OP_BEQ, FORM_COMMUTE, 1, 2, 0, -32'sd4);
      check_vector(32'h7fefffe3, 0, UC_BRANCH, OP_BGEU, FORM_FIXED, 31, 30, 0, 32'd4094);
      check_vector(32'h7fe000ef, 0, UC_JUMP, OP_JAL, FORM_NONE, 0, 0, 1, 32'h7fe);
      check_vector(32'h8000006f, 0, UC_JUMP, OP_JAL, FORM_NONE, 0, 0, 0, -32'sd1048576);
      check_vector(32'h800302e7, 0, UC_JUMP, OP_JALR, FORM_ONE, 6, 0, 5, -32'sd2048);
      check_vector(32'hfe513c23, 0, UC_STORE, OP_STORE, FORM_FIXED, 2, 5, 0, -32'sd8);
      check_vector(32'h7ff08fa3, 0, UC_STORE, OP_STORE, FORM_FIXED, 1, 31, 0, 32'd2047);
      check_vector(32'hfffff1b7, 0, UC_ALU, OP_ADD, FORM_NONE, 0, 0, 3, 32'hfffff000);
      check_vector(32'h80000217, 0, UC_ALU, OP_AUIPC, FORM_NONE, 0, 0, 4, 32'h80000000);
      check_vector(32'hfff40393, 0, UC_ALU, OP_ADD, FORM_ONE, 8, 0, 7, 32'hffffffff);
      check_vector(32'h30046073, 0, UC_CSR, OP_CSRRSI, FORM_NONE, 0, 0, 0, 32'h8300);
      check_vector(32'h7ff514f3, 0, UC_CSR, OP_CSRRW, FORM_ONE, 10, 0, 9, 32'ha7ff);
      check_vector(32'h43f35293, 0, UC_ALU, OP_SRA, FORM_ONE, 6, 0, 5, 32'd63);
      check_vector(32'h41f3529b, 0, UC_ALU, OP_SRAW, FORM_ONE, 6, 0, 5, 32'd31);
      check_vector(32'h61f1509b, 0, UC_ALU, OP_RORW, FORM_ONE, 2, 0, 1, 32'd31);
      check_vector(32'h62115093, 0, UC_ALU, OP_ROR, FORM_ONE, 2, 0, 1, 32'd33);
      check_vector(32'h0a82119b, 0, UC_ALU, OP_SLLI_UW, FORM_ONE, 4, 0, 3, 32'd40);
      check_vector(32'h12208073, 0, UC_SYSTEM, OP_SFENCE_VMA, FORM_FIXED, 1, 2, 0, 32'd0);
      check_vector(32'h0e63b2af, 0, UC_STDATA, OP_STDATA, FORM_ONE, 0, 6, 0, 32'd0);
      check_vector(32'h0e63b2af, 1, UC_AMO, OP_AMOSWAP, FORM_ONE, 7, 0, 5, 32'd0);
      check_vector(32'h1a95242f, 0, UC_STDATA, OP_STDATA, FORM_ONE, 0, 9, 0, 32'd0);
      check_vector(32'h1a95242f, 1, UC_SC, OP_SC, FORM_ONE, 10, 0, 8, 32'd0);
      check_vector(32'h140635af, 0, UC_LR, OP_LR, FORM_ONE, 12, 0, 11, 32'd0);
      check_vector(32'h080140bb, 0, UC_ALU, OP_ZEXT_H, FORM_ONE, 2, 0, 1, 32'd0);
      check_vector(32'h6b825193, 0, UC_ALU, OP_REV8, FORM_ONE, 4, 0, 3, 32'd0);
      check_vector(32'h28735293, 0, UC_ALU, OP_ORC_B, FORM_ONE, 6, 0, 5, 32'd0);
      check_vector(32'h0310000f, 0, UC_SYSTEM, OP_FENCE, FORM_NONE, 0, 0, 0, 32'h031);
      check_vector(32'h0000100f, 0, UC_SYSTEM, OP_FENCE_I, FORM_NONE, 0, 0, 0, 32'd0);
      check_vector(32'h00000000, 0, UC_SYSTEM, OP_ILLEGAL, FORM_NONE, 0, 0, 0, 32'd0);
      check_vector(32'hffffffff, 0, UC_SYSTEM, OP_ILLEGAL, FORM_NONE, 0, 0, 0, 32'd0);
      check_vector(32'h00000013, 0, UC_ALU, OP_ADD, FORM_NONE, 0, 0, 0, 32'd0);
      check_vector(32'h00100033, 0, UC_ALU, OP_ADD, FORM_ONE, 0, 1, 0, 32'd0);
      // Reserved encodings next to legal ones
      check_vector(32'h0800403b | (32'd1 << 20), 0, UC_SYSTEM, OP_ILLEGAL, FORM_NONE, 0, 0, 0, 0);
      check_vector(32'h08004033, 0, UC_SYSTEM, OP_ILLEGAL, FORM_NONE, 0, 0, 0, 0);
      check_vector(32'h1010202f, 0, UC_SYSTEM, OP_ILLEGAL, FORM_NONE, 0, 0, 0, 0);
      check_vector(32'h0000402f, 0, UC_SYSTEM, OP_ILLEGAL, FORM_NONE, 0, 0, 0, 0);
      check_vector(32'h6b005013, 0, UC_SYSTEM, OP_ILLEGAL, FORM_NONE, 0, 0, 0, 0);
      check_vector(32'h04001013, 0, UC_SYSTEM, OP_ILLEGAL, FORM_NONE, 0, 0, 0, 0);
      check_vector(32'h0200101b, 0, UC_SYSTEM, OP_ILLEGAL, FORM_NONE, 0, 0, 0, 0);
      check_vector(32'h12008ff3, 0, UC_SYSTEM, OP_ILLEGAL, FORM_NONE, 0, 0, 0, 0);
      check_vector(32'h00004073, 0, UC_SYSTEM, OP_ILLEGAL, FORM_NONE, 0, 0, 0, 0);
      check_vector(32'h00200073, 0, UC_SYSTEM, OP_ILLEGAL, FORM_NONE, 0, 0, 0, 0);
      check_vector(32'h00007003, 0, UC_SYSTEM, OP_ILLEGAL, FORM_NONE, 0, 0, 0, 0);
      check_vector(32'h00004023, 0, UC_SYSTEM, OP_ILLEGAL, FORM_NONE, 0, 0, 0, 0);
      check_vector(32'h00002063, 0, UC_SYSTEM, OP_ILLEGAL, FORM_NONE, 0, 0, 0, 0);
      check_vector(32'h00001067, 0, UC_SYSTEM, OP_ILLEGAL, FORM_NONE, 0, 0, 0, 0);
      check_vector(32'h0000200f, 0, UC_SYSTEM, OP_ILLEGAL, FORM_NONE, 0, 0, 0, 0);
      check_vector(32'h00000012, 0, UC_SYSTEM, OP_ILLEGAL, FORM_NONE, 0, 0, 0, 0);
    endtask

    // Producer distances across a bundle boundary: x1 written in one bundle
    // and read at each distance in the next
    task run_distance_chain();
      bundle_t slots;
      for (int gap = 0; gap < RENAME_WIDTH; gap++) begin
        slots = random_bundle();
        for (int s = 0; s < FETCH_WIDTH; s++) begin
          slots[s].valid = 1'b1;
          slots[s].fault = 1'b0;
          // Write x1 at the chosen slot and x2 everywhere else
          slots[s].word  = s == FETCH_WIDTH - 1 - gap ? 32'h00000093 : 32'h00000113;
        end
        cycle(1'b0, 1'b0, 1'b1, slots, random_pop());
        for (int s = 0; s < FETCH_WIDTH; s++) begin
          slots[s].valid = 1'b1;
          slots[s].fault = 1'b0;
          // Read both with add x3, x1, x2
          slots[s].word  = 32'h002081b3;
        end
        cycle(1'b0, 1'b0, 1'b1, slots, random_pop());
        while (model_queue.size() != 0) cycle(1'b0, 1'b0, 1'b0, slots, random_pop());
      end
    endtask

    // Fill the queue with cracked instructions until it refuses a bundle
    task run_fill();
      bundle_t slots;
      atomic_percent  = 100;
      valid_percent   = 100;
      illegal_percent = 0;
      fault_percent   = 0;
      for (int i = 0; i < 6; i++) cycle(1'b0, 1'b0, 1'b1, random_bundle(), 0);
      check(model_queue.size() == DQ_DEPTH, "queue fills with two cracked bundles");
      for (int i = 0; i < 4; i++) begin
        slots = random_bundle();
        slots[0].valid = 1'b0;
        cycle(1'b0, 1'b0, 1'b1, slots, i == 3 ? RENAME_WIDTH : 0);
      end
      pop_mode = 1;
      for (int i = 0; i < 200; i++) cycle(1'b0, 1'b0, 1'b1, random_bundle(), random_pop());
      while (model_queue.size() != 0) cycle(1'b0, 1'b0, 1'b0, slots, random_pop());
    endtask

    task random_phase(string name, int cycles, int valid, int illegal, int fault, int atomic,
                      int flush_permille, int reset_permille);
      $display("decode: %s, %0d cycles", name, cycles);
      valid_percent   = valid;
      illegal_percent = illegal;
      fault_percent   = fault;
      atomic_percent  = atomic;
      for (int i = 0; i < cycles; i++) begin
        if (i % 64 == 0) pop_mode = $urandom_range(3);
        traffic_cycle(flush_permille, reset_permille);
      end
    endtask

    // Test sequence
    task run();
      bundle_t idle;
      idle = '0;
      model_known = 1'b0;
      bundle_number = 0;
      pop_mode = 0;
      valid_percent = 100;
      illegal_percent = 0;
      fault_percent = 0;
      atomic_percent = 0;

      build_rules();
      foreach (rules[i]) begin
        if (rules[i].fmt == FMT_AMO) amo_rules.push_back(i);
        void'(find_rule(rules[i].match));
      end
      $display("decode: %0d reference encodings, seed check %08h", rules.size(), $urandom);

      $display("decode: reset with a bundle offered");
      cycle(1'b1, 1'b0, 1'b1, random_bundle(), 0);
      cycle(1'b1, 1'b0, 1'b1, random_bundle(), 0);
      cycle(1'b0, 1'b0, 1'b1, random_bundle(), 0);
      cover_reset_bundle++;

      $display("decode: directed vectors");
      run_vectors();

      $display("decode: every encoding in every slot");
      foreach (rules[i]) begin
        bundle_t slots;
        slots = '0;
        for (int s = 0; s < FETCH_WIDTH; s++) begin
          slots[s] = random_slot(1'b1);
          slots[s].fault = 1'b0;
          slots[s].word = rule_word(i);
        end
        cycle(1'b0, 1'b0, 1'b1, slots, random_pop());
        while (model_queue.size() > DQ_DEPTH - PARTS) cycle(1'b0, 1'b0, 1'b0, idle, random_pop());
      end

      $display("decode: producer distances across bundles");
      run_distance_chain();

      $display("decode: queue full");
      run_fill();

      random_phase("legal traffic", RANDOM_CYCLES, 70, 0, 0, 5, 0, 0);
      random_phase("illegal and faulting words", RANDOM_CYCLES / 4, 70, 40, 10, 5, 0, 0);
      random_phase("cracked traffic", RANDOM_CYCLES / 4, 80, 5, 2, 60, 0, 0);
      random_phase("flush in traffic", RANDOM_CYCLES / 2, 75, 10, 3, 15, 20, 0);
      random_phase("reset in traffic", RANDOM_CYCLES / 2, 75, 10, 3, 15, 10, 8);

      $display("decode: drain");
      pop_mode = 0;
      while (model_queue.size() != 0) cycle(1'b0, 1'b0, 1'b0, idle, random_pop());
      cycle(1'b0, 1'b0, 1'b0, idle, 0);

      // Coverage goals
      foreach (rules[i]) begin
        check(rules[i].hits >= MIN_RULE_HITS, $sformatf(
              "encoding %s decoded %0d times", rules[i].name, rules[i].hits));
      end
      for (int d = 0; d <= HISTORY; d++) begin
        check(cover_dist[0][d] > 0, $sformatf("src1 distance %0d seen", d));
        check(cover_dist[1][d] > 0, $sformatf("src2 distance %0d seen", d));
      end
      for (int f = 0; f < 4; f++) check(cover_form[f] > 0, $sformatf("form %0d seen", f));
      check(cover_dist_across > 0, "distance across a bundle boundary seen");
      check(cover_illegal > 100, "illegal words seen");
      check(cover_fault > 100, "fetch faults seen");
      check(cover_crack > 100, "cracked instructions seen");
      check(cover_full > 0, "queue full seen");
      check(cover_ready_low > 0, "ready low for room seen");
      check(cover_flush_busy > 0, "flush with a busy queue seen");
      check(cover_reset_busy > 0, "reset with a busy queue seen");
      check(cover_reset_bundle > 1, "bundle in the first cycle after reset seen");
      check(cover_sixteen > 0, "sixteen micro-ops in one bundle seen");
      check(cover_max_pop > 0, "pop of eight seen");

      $display("decode: %0d bundles, %0d cracked, %0d illegal, %0d faults, %0d full, %0d flushes",
               bundle_number, cover_crack, cover_illegal, cover_fault, cover_full,
               cover_flush_busy);
      $display("decode: %0d passed, %0d failed", passed, failed);
    endtask

  endclass

  initial begin
    decode_test test;
    rst_n = 1'b0;
    flush = 1'b0;
    bundle_valid = 1'b0;
    bundle_slot = '0;
    pop_count = '0;
    test = new();
    test.run();
    if (test.failed != 0) $fatal(1, "decode: test failed");
    $finish;
  end

endmodule
