// ALU unit testbench

module tb_alu;
  import fl_pkg::*;

  localparam int RANDOM_PAIRS = 1500;

  logic               clk;
  logic               rst_n;
  logic               valid;
  op_e                op;
  xlen_t              pc;
  xlen_t              rs1;
  xlen_t              rs2;
  logic               use_imm;
  logic  [WORD_W-1:0] imm;
  xlen_t              result;
  logic               branch_valid;
  xlen_t              pred_npc;
  logic               compressed;
  xlen_t              next_pc;
  logic               mispredict;
  xlen_t              link;

  int                 passed;
  int                 failed;
  xlen_t              edges        [$];

  fl_alu dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_valid  (valid),
      .i_op     (op),
      .i_pc     (pc),
      .i_rs1    (rs1),
      .i_rs2    (rs2),
      .i_use_imm(use_imm),
      .i_imm    (imm),
      .o_result (result)
  );

  fl_bru bru (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_valid     (branch_valid),
      .i_op        (op),
      .i_pc        (pc),
      .i_pred_npc  (pred_npc),
      .i_compressed(compressed),
      .i_imm       (imm),
      .i_rs1       (rs1),
      .i_rs2       (rs2),
      .o_next_pc   (next_pc),
      .o_mispredict(mispredict),
      .o_link      (link)
  );

  // Sign-extend a word
  function automatic xlen_t sext32(logic [31:0] word);
    return {{32{word[31]}}, word};
  endfunction

  // Count leading zeros from bit top down
  function automatic xlen_t leading_zeros(xlen_t value, int top);
    int count = 0;
    for (int i = top; i >= 0; i--) begin
      if (value[i]) break;
      count++;
    end
    return xlen_t'(count);
  endfunction

  // Count trailing zeros below bit width
  function automatic xlen_t trailing_zeros(xlen_t value, int width);
    int count = 0;
    for (int i = 0; i < width; i++) begin
      if (value[i]) break;
      count++;
    end
    return xlen_t'(count);
  endfunction

  // Count ones below bit width
  function automatic xlen_t ones(xlen_t value, int width);
    int count = 0;
    for (int i = 0; i < width; i++) begin
      count += int'(value[i]);
    end
    return xlen_t'(count);
  endfunction

  // Reference result on architectural rs1 and rs2
  function automatic xlen_t reference(op_e kind, xlen_t a, xlen_t b, xlen_t at_pc);
    logic [31:0] aw;
    logic [31:0] word;
    int s6;
    int s5;
    xlen_t value;
    aw = a[31:0];
    s6 = int'(b[5:0]);
    s5 = int'(b[4:0]);
    case (kind)
      OP_ADD: return a + b;
      OP_SUB: return a - b;
      OP_SLL: return a << s6;
      OP_SLT: return xlen_t'($signed(a) < $signed(b));
      OP_SLTU: return xlen_t'(a < b);
      OP_XOR: return a ^ b;
      OP_SRL: return a >> s6;
      OP_SRA: return xlen_t'($signed(a) >>> s6);
      OP_OR: return a | b;
      OP_AND: return a & b;
      OP_ADDW: return sext32(aw + b[31:0]);
      OP_SUBW: return sext32(aw - b[31:0]);
      OP_SLLW: return sext32(aw << s5);
      OP_SRLW: return sext32(aw >> s5);
      OP_SRAW: return sext32($signed(aw) >>> s5);
      OP_AUIPC: return at_pc + b;
      OP_SH1ADD: return (a << 1) + b;
      OP_SH2ADD: return (a << 2) + b;
      OP_SH3ADD: return (a << 3) + b;
      OP_ADD_UW: return {32'b0, aw} + b;
      OP_SH1ADD_UW: return ({32'b0, aw} << 1) + b;
      OP_SH2ADD_UW: return ({32'b0, aw} << 2) + b;
      OP_SH3ADD_UW: return ({32'b0, aw} << 3) + b;
      OP_SLLI_UW: return {32'b0, aw} << s6;
      OP_ANDN: return a & ~b;
      OP_ORN: return a | ~b;
      OP_XNOR: return ~(a ^ b);
      OP_CLZ: return leading_zeros(a, 63);
      OP_CLZW: return leading_zeros({32'b0, aw}, 31);
      OP_CTZ: return trailing_zeros(a, 64);
      OP_CTZW: return trailing_zeros(a, 32);
      OP_CPOP: return ones(a, 64);
      OP_CPOPW: return ones(a, 32);
      OP_MAX: return ($signed(a) > $signed(b)) ? a : b;
      OP_MAXU: return (a > b) ? a : b;
      OP_MIN: return ($signed(a) < $signed(b)) ? a : b;
      OP_MINU: return (a < b) ? a : b;
      OP_SEXT_B: return {{56{a[7]}}, a[7:0]};
      OP_SEXT_H: return {{48{a[15]}}, a[15:0]};
      OP_ZEXT_H: return {48'b0, a[15:0]};
      OP_ROL: return (s6 == 0) ? a : (a << s6) | (a >> (64 - s6));
      OP_ROLW: begin
        word = (s5 == 0) ? aw : (aw << s5) | (aw >> (32 - s5));
        return sext32(word);
      end
      OP_ROR: return (s6 == 0) ? a : (a >> s6) | (a << (64 - s6));
      OP_RORW: begin
        word = (s5 == 0) ? aw : (aw >> s5) | (aw << (32 - s5));
        return sext32(word);
      end
      OP_ORC_B: begin
        for (int i = 0; i < 8; i++) value[8*i+:8] = (a[8*i+:8] != 0) ? 8'hff : 8'h00;
        return value;
      end
      OP_REV8: begin
        for (int i = 0; i < 8; i++) value[8*i+:8] = a[8*(7-i)+:8];
        return value;
      end
      default: begin
        $fatal(1, "no reference for %s", kind.name());
        return '0;
      end
    endcase
  endfunction

  // Random 64-bit value
  function automatic xlen_t random_value();
    return {$urandom(), $urandom()};
  endfunction

  // Apply one operand form and compare
  // With an immediate the second register carries noise that must not reach the result.
  task automatic check(op_e kind, xlen_t a, xlen_t b, logic immediate);
    xlen_t expected;
    @(negedge clk);
    op      = kind;
    pc      = random_value() & ~64'h1;
    use_imm = immediate;
    if (immediate) begin
      imm = b[31:0];
      b   = sext32(b[31:0]);
    end else begin
      imm = $urandom();
    end
    rs1 = a;
    rs2 = immediate ? random_value() : b;
    #1;
    expected = reference(kind, a, b, pc);
    if (result === expected) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("alu: FAIL %s rs1=%h rs2=%h imm=%0b pc=%h: got %h expected %h", kind.name(), a, b,
                 immediate, pc, result, expected);
      end
    end
  endtask

  // Reference next PC of a branch or jump
  function automatic xlen_t reference_next(op_e kind, xlen_t a, xlen_t b, xlen_t at_pc,
                                           logic [31:0] offset, logic short_insn);
    logic  taken;
    xlen_t fall;
    fall = at_pc + (short_insn ? 2 : 4);
    case (kind)
      OP_BEQ:  taken = (a == b);
      OP_BNE:  taken = (a != b);
      OP_BLT:  taken = ($signed(a) < $signed(b));
      OP_BGE:  taken = ($signed(a) >= $signed(b));
      OP_BLTU: taken = (a < b);
      OP_BGEU: taken = (a >= b);
      OP_JAL:  taken = 1'b1;
      OP_JALR: return (a + sext32(offset)) & ~64'h1;
      default: $fatal(1, "no branch reference for %s", kind.name());
    endcase
    return taken ? at_pc + sext32(offset) : fall;
  endfunction

  // Apply one branch and compare next PC, mispredict and link
  task automatic check_branch(op_e kind, xlen_t a, xlen_t b);
    xlen_t expected_next;
    xlen_t expected_link;
    @(negedge clk);
    op         = kind;
    pc         = random_value() & ~64'h1;
    imm        = $urandom() & ~32'h1;
    compressed = 1'(($urandom() % 2));
    use_imm    = 1'b0;
    rs1        = a;
    rs2        = b;
    if ($urandom() % 8 == 0) begin
      imm = $urandom() % 4 == 0 ? 32'h8000_0000 : 32'h7fff_fffe;
    end
    expected_next = reference_next(kind, a, b, pc, imm, compressed);
    expected_link = pc + (compressed ? 2 : 4);
    case ($urandom() % 6)
      0, 1: pred_npc = expected_next;
      2: pred_npc = expected_next ^ (64'h1 << ($urandom() % 64));
      3: pred_npc = expected_next | 64'h1;
      4: pred_npc = (expected_next == expected_link) ? pc + sext32(imm) : expected_link;
      default: pred_npc = random_value();
    endcase
    #1;
    if (next_pc === expected_next && mispredict === (pred_npc != expected_next) &&
        link === expected_link) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display(
            "alu: FAIL branch %s rs1=%h rs2=%h pc=%h imm=%h pred=%h: next %h mispredict %0b link %h",
            kind.name(), a, b, pc, imm, pred_npc, next_pc, mispredict, link);
      end
    end
  endtask

  // Both forms of one pair
  task automatic check_forms(op_e kind, xlen_t a, xlen_t b);
    check(kind, a, b, 1'b0);
    check(kind, a, b, 1'b1);
  endtask

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    int start;
    passed = 0;
    failed = 0;
    valid = 1'b0;
    op = OP_ADD;
    pc = '0;
    rs1 = '0;
    rs2 = '0;
    use_imm = 1'b0;
    imm = '0;
    pred_npc = '0;
    compressed = 1'b0;
    branch_valid = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    valid = 1'b1;

    // Build the edge values
    edges = '{
        64'h0,
        64'h1,
        64'hffff_ffff_ffff_ffff,
        64'h8000_0000_0000_0000,
        64'h7fff_ffff_ffff_ffff,
        64'h0000_0000_8000_0000,
        64'h0000_0000_7fff_ffff,
        64'h0000_0000_ffff_ffff,
        64'hffff_ffff_8000_0000,
        64'h0000_0001_0000_0000,
        64'h0000_0000_0000_003f,
        64'h0000_0000_0000_0020,
        64'h0000_0000_0000_00ff,
        64'h0000_0000_0000_8000,
        64'h0000_0000_0000_0080,
        64'h0102_0304_0506_0708
    };
    for (int bit_index = 0; bit_index < XLEN; bit_index += 3) begin
      edges.push_back(64'h1 << bit_index);
      edges.push_back(~(64'h1 << bit_index));
    end
    $display("alu: %0d edge values, %0d random pairs per operation", edges.size(), RANDOM_PAIRS);

    // Run every operation
    for (op_e kind = OP_ADD; kind <= OP_REV8; kind = kind.next()) begin
      start = passed + failed;
      foreach (edges[i]) begin
        foreach (edges[j]) begin
          check_forms(kind, edges[i], edges[j]);
        end
      end
      for (int n = 0; n < RANDOM_PAIRS; n++) begin
        check_forms(kind, random_value(), random_value());
      end
      for (int n = 0; n < RANDOM_PAIRS / 4; n++) begin
        check_forms(kind, random_value() >> ($urandom() % 64), xlen_t'($urandom() % 80));
      end
      $display("alu: %-12s %0d vectors", kind.name(), passed + failed - start);
      if (kind == OP_REV8) break;
    end

    // Run every branch and jump on the branch unit
    @(negedge clk);
    valid = 1'b0;
    op = OP_BEQ;
    branch_valid = 1'b1;
    for (op_e kind = OP_BEQ; kind <= OP_JALR; kind = kind.next()) begin
      start = passed + failed;
      foreach (edges[i]) begin
        foreach (edges[j]) begin
          check_branch(kind, edges[i], edges[j]);
        end
      end
      for (int n = 0; n < 4 * RANDOM_PAIRS; n++) begin
        check_branch(kind, random_value(), random_value());
        check_branch(kind, edges[$urandom()%edges.size()], random_value());
      end
      $display("alu: branch %-8s %0d vectors", kind.name(), passed + failed - start);
      if (kind == OP_JALR) break;
    end

    if (failed != 0) begin
      $fatal(1, "alu: %0d passed, %0d failed", passed, failed);
    end
    $display("alu: %0d passed, 0 failed", passed);
    $finish;
  end

endmodule
