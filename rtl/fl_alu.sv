// Integer ALU

module fl_alu
  import fl_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               i_valid,
    input  op_e                i_op,
    input  xlen_t              i_pc,
    input  xlen_t              i_rs1,
    input  xlen_t              i_rs2,
    input  logic               i_use_imm,
    input  logic  [WORD_W-1:0] i_imm,
    output xlen_t              o_result
);

  localparam int BYTE_W = 8;
  localparam int HALF_W = 16;
  localparam int BYTES = XLEN / BYTE_W;
  localparam int SHAMT_W = $clog2(XLEN);
  localparam int WORD_SHAMT_W = $clog2(WORD_W);
  localparam int SHIFT_W = SHAMT_W + 1;
  localparam int BIT_COUNT_W = $clog2(XLEN) + 1;
  localparam int PRE_SHIFT_W = 2;
  localparam xlen_t WORD_STOP = xlen_t'(1) << WORD_W;

  // Result groups
  typedef enum logic [3:0] {
    GROUP_NONE,
    GROUP_ADD,
    GROUP_LESS,
    GROUP_SHIFT,
    GROUP_AND,
    GROUP_OR,
    GROUP_XOR,
    GROUP_COUNT,
    GROUP_MIN,
    GROUP_MAX,
    GROUP_SEXT_B,
    GROUP_SEXT_H,
    GROUP_ZEXT_H,
    GROUP_ORC_B,
    GROUP_REV8
  } group_e;

  typedef enum logic [1:0] {
    COUNT_POP,
    COUNT_TRAILING,
    COUNT_LEADING
  } count_e;

  typedef struct packed {
    group_e group;
    logic word;
    logic subtract;
    logic signed_less;
    logic use_pc;
    logic zero_upper;
    logic [PRE_SHIFT_W-1:0] pre_shift;
    logic invert;
    logic shift_left;
    logic shift_arith;
    logic rotate;
    count_e count;
  } control_t;

  control_t control;
  xlen_t    rs2;

  // Take the immediate as the second operand
  assign rs2 = i_use_imm ? sext_word(xlen_t'(i_imm)) : i_rs2;

  // Decode the operation
  always_comb begin
    control = '{group: GROUP_NONE, count: COUNT_POP, pre_shift: '0, default: 1'b0};
    unique case (i_op)
      OP_ADD: control.group = GROUP_ADD;
      OP_SUB: begin
        control.group = GROUP_ADD;
        control.subtract = 1'b1;
      end
      OP_ADDW: begin
        control.group = GROUP_ADD;
        control.word  = 1'b1;
      end
      OP_SUBW: begin
        control.group = GROUP_ADD;
        control.subtract = 1'b1;
        control.word = 1'b1;
      end
      OP_AUIPC: begin
        control.group  = GROUP_ADD;
        control.use_pc = 1'b1;
      end
      OP_SH1ADD, OP_SH2ADD, OP_SH3ADD: begin
        control.group = GROUP_ADD;
        control.pre_shift = (i_op == OP_SH1ADD) ? PRE_SHIFT_W'(1) :
            (i_op == OP_SH2ADD) ? PRE_SHIFT_W'(2) : PRE_SHIFT_W'(3);
      end
      OP_ADD_UW: begin
        control.group = GROUP_ADD;
        control.zero_upper = 1'b1;
      end
      OP_SH1ADD_UW, OP_SH2ADD_UW, OP_SH3ADD_UW: begin
        control.group = GROUP_ADD;
        control.zero_upper = 1'b1;
        control.pre_shift = (i_op == OP_SH1ADD_UW) ? PRE_SHIFT_W'(1) :
            (i_op == OP_SH2ADD_UW) ? PRE_SHIFT_W'(2) : PRE_SHIFT_W'(3);
      end
      OP_SLT, OP_SLTU: begin
        control.group = GROUP_LESS;
        control.subtract = 1'b1;
        control.signed_less = (i_op == OP_SLT);
      end
      OP_MIN, OP_MINU: begin
        control.group = GROUP_MIN;
        control.subtract = 1'b1;
        control.signed_less = (i_op == OP_MIN);
      end
      OP_MAX, OP_MAXU: begin
        control.group = GROUP_MAX;
        control.subtract = 1'b1;
        control.signed_less = (i_op == OP_MAX);
      end
      OP_SLL, OP_SLLW: begin
        control.group = GROUP_SHIFT;
        control.shift_left = 1'b1;
        control.word = (i_op == OP_SLLW);
      end
      OP_SLLI_UW: begin
        control.group = GROUP_SHIFT;
        control.shift_left = 1'b1;
        control.zero_upper = 1'b1;
      end
      OP_SRL, OP_SRLW: begin
        control.group = GROUP_SHIFT;
        control.word  = (i_op == OP_SRLW);
      end
      OP_SRA, OP_SRAW: begin
        control.group = GROUP_SHIFT;
        control.shift_arith = 1'b1;
        control.word = (i_op == OP_SRAW);
      end
      OP_ROL, OP_ROLW: begin
        control.group = GROUP_SHIFT;
        control.shift_left = 1'b1;
        control.rotate = 1'b1;
        control.word = (i_op == OP_ROLW);
      end
      OP_ROR, OP_RORW: begin
        control.group  = GROUP_SHIFT;
        control.rotate = 1'b1;
        control.word   = (i_op == OP_RORW);
      end
      OP_AND: control.group = GROUP_AND;
      OP_OR: control.group = GROUP_OR;
      OP_XOR: control.group = GROUP_XOR;
      OP_ANDN: begin
        control.group  = GROUP_AND;
        control.invert = 1'b1;
      end
      OP_ORN: begin
        control.group  = GROUP_OR;
        control.invert = 1'b1;
      end
      OP_XNOR: begin
        control.group  = GROUP_XOR;
        control.invert = 1'b1;
      end
      OP_CLZ, OP_CLZW: begin
        control.group = GROUP_COUNT;
        control.count = COUNT_LEADING;
        control.word  = (i_op == OP_CLZW);
      end
      OP_CTZ, OP_CTZW: begin
        control.group = GROUP_COUNT;
        control.count = COUNT_TRAILING;
        control.word  = (i_op == OP_CTZW);
      end
      OP_CPOP, OP_CPOPW: begin
        control.group = GROUP_COUNT;
        control.count = COUNT_POP;
        control.word  = (i_op == OP_CPOPW);
      end
      OP_SEXT_B: control.group = GROUP_SEXT_B;
      OP_SEXT_H: control.group = GROUP_SEXT_H;
      OP_ZEXT_H: control.group = GROUP_ZEXT_H;
      OP_ORC_B: control.group = GROUP_ORC_B;
      OP_REV8: control.group = GROUP_REV8;
      default: control.group = GROUP_NONE;
    endcase
  end

  // Add with a shifted or zero-extended first operand
  xlen_t add_base;
  xlen_t add_a;
  xlen_t add_b;
  logic [XLEN:0] add_sum;
  xlen_t add_result;
  logic less;

  always_comb begin
    add_base = control.zero_upper ? zext_word(i_rs1) : i_rs1;
    add_a = control.use_pc ? i_pc : add_base << control.pre_shift;
    add_b = control.subtract ? ~rs2 : rs2;
    add_sum = {1'b0, add_a} + {1'b0, add_b} + (XLEN + 1)'(control.subtract);
    add_result = control.word ? sext_word(add_sum[XLEN-1:0]) : add_sum[XLEN-1:0];
  end

  // Compare from the subtraction
  always_comb begin
    if (control.signed_less && (i_rs1[XLEN-1] != rs2[XLEN-1])) begin
      less = i_rs1[XLEN-1];
    end else if (control.signed_less) begin
      less = add_sum[XLEN-1];
    end else begin
      less = !add_sum[XLEN];
    end
  end

  // Shift and rotate through one funnel
  // Every shift and rotate is a right shift of {high, low}. A left shift by s is the
  // right shift of {x, 0} by 64 - s, and the word rotates use the doubled low word.
  xlen_t shift_high;
  xlen_t shift_low;
  logic [SHIFT_W-1:0] shift_amount;
  logic [SHIFT_W-1:0] shift_count;
  xlen_t shift_window;
  xlen_t shift_result;

  always_comb begin
    shift_count = control.word ? SHIFT_W'(rs2[WORD_SHAMT_W-1:0]) : SHIFT_W'(rs2[SHAMT_W-1:0]);
    shift_high  = '0;
    shift_low   = i_rs1;
    if (control.word && control.rotate) begin
      shift_low = {(XLEN / WORD_W) {i_rs1[WORD_W-1:0]}};
    end else if (control.word && control.shift_arith) begin
      shift_high = {XLEN{i_rs1[WORD_W-1]}};
      shift_low  = sext_word(i_rs1);
    end else if (control.word && !control.shift_left) begin
      shift_low = zext_word(i_rs1);
    end else if (control.zero_upper) begin
      shift_high = zext_word(i_rs1);
      shift_low  = '0;
    end else if (control.rotate) begin
      shift_high = i_rs1;
    end else if (control.shift_left) begin
      shift_high = i_rs1;
      shift_low  = '0;
    end else if (control.shift_arith) begin
      shift_high = {XLEN{i_rs1[XLEN-1]}};
    end

    if (control.shift_left && control.word && control.rotate) begin
      shift_amount = SHIFT_W'(WORD_W) - shift_count;
    end else if (control.shift_left) begin
      shift_amount = SHIFT_W'(XLEN) - shift_count;
    end else begin
      shift_amount = shift_count;
    end

    shift_window = xlen_t'({shift_high, shift_low} >> shift_amount);
    shift_result = control.word ? sext_word(shift_window) : shift_window;
  end

  // Count bits
  // Leading zeros count the trailing zeros of the reversed operand. The word forms put
  // a stop bit just above the word so that a zero word counts 32.
  xlen_t count_source;
  xlen_t count_reversed;
  logic [WORD_W-1:0] count_word_reversed;
  xlen_t count_seen;
  xlen_t count_input;
  logic [BIT_COUNT_W-1:0] count_result;

  assign count_reversed = {<<{i_rs1}};
  assign count_word_reversed = {<<{i_rs1[WORD_W-1:0]}};

  always_comb begin
    count_source = i_rs1;
    if (control.count == COUNT_LEADING) begin
      count_source = count_reversed;
      if (control.word) begin
        count_source = WORD_STOP | xlen_t'(count_word_reversed);
      end
    end else if (control.word) begin
      count_source = WORD_STOP | zext_word(i_rs1);
    end

    // Mark every bit at or above the lowest set bit
    count_seen = count_source;
    for (int step = 1; step < XLEN; step = step * 2) begin
      count_seen = count_seen | (count_seen << step);
    end

    if (control.count != COUNT_POP) begin
      count_input = ~count_seen;
    end else if (control.word) begin
      count_input = zext_word(i_rs1);
    end else begin
      count_input = i_rs1;
    end
  end

  // Add up the ones in a tree
  always_comb begin
    logic [BIT_COUNT_W-1:0] partial[XLEN];
    for (int i = 0; i < XLEN; i++) begin
      partial[i] = BIT_COUNT_W'(count_input[i]);
    end
    for (int width = XLEN / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        partial[i] = partial[2*i] + partial[2*i+1];
      end
    end
    count_result = partial[0];
  end

  // Combine bytes
  xlen_t orc_result;
  xlen_t rev_result;

  always_comb begin
    for (int b = 0; b < BYTES; b++) begin
      orc_result[BYTE_W*b+:BYTE_W] = {BYTE_W{|i_rs1[BYTE_W*b+:BYTE_W]}};
      rev_result[BYTE_W*b+:BYTE_W] = i_rs1[BYTE_W*(BYTES-1-b)+:BYTE_W];
    end
  end

  // Select the result
  xlen_t logic_b;

  always_comb begin
    logic_b = control.invert ? ~rs2 : rs2;
    unique case (control.group)
      GROUP_ADD: o_result = add_result;
      GROUP_LESS: o_result = xlen_t'(less);
      GROUP_SHIFT: o_result = shift_result;
      GROUP_AND: o_result = i_rs1 & logic_b;
      GROUP_OR: o_result = i_rs1 | logic_b;
      GROUP_XOR: o_result = i_rs1 ^ logic_b;
      GROUP_COUNT: o_result = xlen_t'(count_result);
      GROUP_MIN: o_result = less ? i_rs1 : rs2;
      GROUP_MAX: o_result = less ? rs2 : i_rs1;
      GROUP_SEXT_B: o_result = {{(XLEN - BYTE_W) {i_rs1[BYTE_W-1]}}, i_rs1[BYTE_W-1:0]};
      GROUP_SEXT_H: o_result = {{(XLEN - HALF_W) {i_rs1[HALF_W-1]}}, i_rs1[HALF_W-1:0]};
      GROUP_ZEXT_H: o_result = xlen_t'(i_rs1[HALF_W-1:0]);
      GROUP_ORC_B: o_result = orc_result;
      GROUP_REV8: o_result = rev_result;
      default: o_result = '0;
    endcase
  end

  // Check operations
  assert property (@(posedge clk) disable iff (!rst_n) i_valid |-> control.group != GROUP_NONE)
  else $error("ALU given operation %s", i_op.name());

endmodule
