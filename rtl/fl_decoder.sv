// Instruction word decoder

module fl_decoder
  import fl_pkg::*;
(
    input  fetch_slot_t       i_slot,
    output logic        [1:0] o_part_valid,
    output uop_t              o_uop
);

  // Major opcodes
  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC = 7'b0010111;
  localparam logic [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_AMO = 7'b0101111;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_OP_32 = 7'b0111011;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  // Function codes that select an extension
  localparam logic [6:0] F7_BASE = 7'b0000000;
  localparam logic [6:0] F7_ALT = 7'b0100000;
  localparam logic [6:0] F7_MULDIV = 7'b0000001;
  localparam logic [6:0] F7_MINMAX = 7'b0000101;
  localparam logic [6:0] F7_SHADD = 7'b0010000;
  localparam logic [6:0] F7_ROTATE = 7'b0110000;
  localparam logic [6:0] F7_UW = 7'b0000100;
  localparam logic [6:0] F7_SFENCE_VMA = 7'b0001001;

  localparam logic [5:0] F6_BASE = 6'b000000;
  localparam logic [5:0] F6_SRA = 6'b010000;
  localparam logic [5:0] F6_ROR = 6'b011000;
  localparam logic [5:0] F6_SLLI_UW = 6'b000010;

  localparam logic [11:0] F12_CLZ = 12'h600;
  localparam logic [11:0] F12_CTZ = 12'h601;
  localparam logic [11:0] F12_CPOP = 12'h602;
  localparam logic [11:0] F12_SEXT_B = 12'h604;
  localparam logic [11:0] F12_SEXT_H = 12'h605;
  localparam logic [11:0] F12_ORC_B = 12'h287;
  localparam logic [11:0] F12_REV8 = 12'h6b8;

  localparam logic [4:0] F5_AMOADD = 5'b00000;
  localparam logic [4:0] F5_AMOSWAP = 5'b00001;
  localparam logic [4:0] F5_LR = 5'b00010;
  localparam logic [4:0] F5_SC = 5'b00011;
  localparam logic [4:0] F5_AMOXOR = 5'b00100;
  localparam logic [4:0] F5_AMOOR = 5'b01000;
  localparam logic [4:0] F5_AMOAND = 5'b01100;
  localparam logic [4:0] F5_AMOMIN = 5'b10000;
  localparam logic [4:0] F5_AMOMAX = 5'b10100;
  localparam logic [4:0] F5_AMOMINU = 5'b11000;
  localparam logic [4:0] F5_AMOMAXU = 5'b11100;

  localparam insn_t WORD_ECALL = 32'h0000_0073;
  localparam insn_t WORD_EBREAK = 32'h0010_0073;
  localparam insn_t WORD_SRET = 32'h1020_0073;
  localparam insn_t WORD_MRET = 32'h3020_0073;
  localparam insn_t WORD_WFI = 32'h1050_0073;

  localparam int IMM_W = 32;

  // Instruction fields
  insn_t word;
  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [4:0] funct5;
  logic [5:0] funct6;
  logic [6:0] funct7;
  logic [11:0] funct12;
  logic [9:0] funct10;
  areg_t rd_field;
  areg_t rs1_field;
  areg_t rs2_field;

  assign word = i_slot.word;
  assign opcode = word[6:0];
  assign rd_field = word[11:7];
  assign funct3 = word[14:12];
  assign rs1_field = word[19:15];
  assign rs2_field = word[24:20];
  assign funct5 = word[31:27];
  assign funct6 = word[31:26];
  assign funct7 = word[31:25];
  assign funct12 = word[31:20];
  assign funct10 = {funct7, funct3};

  // Immediate formats
  logic [IMM_W-1:0] imm_i;
  logic [IMM_W-1:0] imm_s;
  logic [IMM_W-1:0] imm_b;
  logic [IMM_W-1:0] imm_u;
  logic [IMM_W-1:0] imm_j;
  logic [IMM_W-1:0] imm_shamt;
  logic [IMM_W-1:0] imm_shamt_word;
  logic [IMM_W-1:0] imm_csr;

  assign imm_i = {{20{word[31]}}, word[31:20]};
  assign imm_s = {{20{word[31]}}, word[31:25], word[11:7]};
  assign imm_b = {{20{word[31]}}, word[7], word[30:25], word[11:8], 1'b0};
  assign imm_u = {word[31:12], 12'b0};
  assign imm_j = {{12{word[31]}}, word[19:12], word[20], word[30:21], 1'b0};
  assign imm_shamt = {26'b0, word[25:20]};
  assign imm_shamt_word = {27'b0, word[24:20]};
  assign imm_csr = {15'b0, word[19:15], word[31:20]};

  // Operation decode
  logic legal;
  uop_class_e cls;
  op_e op;
  logic reads_rs1;
  logic reads_rs2;
  logic writes_rd;
  logic commutative;
  logic use_imm;
  logic [IMM_W-1:0] imm;
  mem_size_e mem_size;
  logic mem_unsigned;
  logic atomic;
  logic crack;
  logic serialize;

  always_comb begin
    legal = 1'b0;
    cls = UC_ALU;
    op = OP_ADD;
    reads_rs1 = 1'b0;
    reads_rs2 = 1'b0;
    writes_rd = 1'b0;
    use_imm = 1'b0;
    imm = '0;
    mem_size = SIZE_B;
    mem_unsigned = 1'b0;
    atomic = 1'b0;
    crack = 1'b0;
    serialize = 1'b0;

    unique case (opcode)
      OPC_LUI: begin
        legal = 1'b1;
        writes_rd = 1'b1;
        use_imm = 1'b1;
        imm = imm_u;
      end

      OPC_AUIPC: begin
        legal = 1'b1;
        op = OP_AUIPC;
        writes_rd = 1'b1;
        use_imm = 1'b1;
        imm = imm_u;
      end

      OPC_JAL: begin
        legal = 1'b1;
        cls = UC_JUMP;
        op = OP_JAL;
        writes_rd = 1'b1;
        use_imm = 1'b1;
        imm = imm_j;
      end

      OPC_JALR: begin
        legal = funct3 == 3'b000;
        cls = UC_JUMP;
        op = OP_JALR;
        reads_rs1 = 1'b1;
        writes_rd = 1'b1;
        use_imm = 1'b1;
        imm = imm_i;
      end

      OPC_BRANCH: begin
        legal = 1'b1;
        cls = UC_BRANCH;
        reads_rs1 = 1'b1;
        reads_rs2 = 1'b1;
        imm = imm_b;
        unique case (funct3)
          3'b000:  op = OP_BEQ;
          3'b001:  op = OP_BNE;
          3'b100:  op = OP_BLT;
          3'b101:  op = OP_BGE;
          3'b110:  op = OP_BLTU;
          3'b111:  op = OP_BGEU;
          default: legal = 1'b0;
        endcase
      end

      OPC_LOAD: begin
        legal = funct3 != 3'b111;
        cls = UC_LOAD;
        op = OP_LOAD;
        reads_rs1 = 1'b1;
        writes_rd = 1'b1;
        use_imm = 1'b1;
        imm = imm_i;
        mem_size = mem_size_e'(funct3[1:0]);
        mem_unsigned = funct3[2];
      end

      OPC_STORE: begin
        legal = !funct3[2];
        cls = UC_STORE;
        op = OP_STORE;
        reads_rs1 = 1'b1;
        reads_rs2 = 1'b1;
        imm = imm_s;
        mem_size = mem_size_e'(funct3[1:0]);
      end

      OPC_OP_IMM: begin
        legal = 1'b1;
        reads_rs1 = 1'b1;
        writes_rd = 1'b1;
        use_imm = 1'b1;
        imm = imm_i;
        unique case (funct3)
          3'b000:  op = OP_ADD;
          3'b010:  op = OP_SLT;
          3'b011:  op = OP_SLTU;
          3'b100:  op = OP_XOR;
          3'b110:  op = OP_OR;
          3'b111:  op = OP_AND;
          3'b001: begin
            if (funct6 == F6_BASE) begin
              op  = OP_SLL;
              imm = imm_shamt;
            end else begin
              use_imm = 1'b0;
              imm = '0;
              unique case (funct12)
                F12_CLZ: op = OP_CLZ;
                F12_CTZ: op = OP_CTZ;
                F12_CPOP: op = OP_CPOP;
                F12_SEXT_B: op = OP_SEXT_B;
                F12_SEXT_H: op = OP_SEXT_H;
                default: legal = 1'b0;
              endcase
            end
          end
          3'b101: begin
            imm = imm_shamt;
            unique case (funct6)
              F6_BASE: op = OP_SRL;
              F6_SRA:  op = OP_SRA;
              F6_ROR:  op = OP_ROR;
              default: begin
                use_imm = 1'b0;
                imm = '0;
                unique case (funct12)
                  F12_ORC_B: op = OP_ORC_B;
                  F12_REV8:  op = OP_REV8;
                  default:   legal = 1'b0;
                endcase
              end
            endcase
          end
          default: legal = 1'b0;
        endcase
      end

      OPC_OP_IMM_32: begin
        legal = 1'b1;
        reads_rs1 = 1'b1;
        writes_rd = 1'b1;
        use_imm = 1'b1;
        imm = imm_shamt_word;
        unique case (funct3)
          3'b000: begin
            op  = OP_ADDW;
            imm = imm_i;
          end
          3'b001: begin
            if (funct7 == F7_BASE) begin
              op = OP_SLLW;
            end else if (funct6 == F6_SLLI_UW) begin
              op  = OP_SLLI_UW;
              imm = imm_shamt;
            end else begin
              use_imm = 1'b0;
              imm = '0;
              unique case (funct12)
                F12_CLZ:  op = OP_CLZW;
                F12_CTZ:  op = OP_CTZW;
                F12_CPOP: op = OP_CPOPW;
                default:  legal = 1'b0;
              endcase
            end
          end
          3'b101: begin
            unique case (funct7)
              F7_BASE: op = OP_SRLW;
              F7_ALT: op = OP_SRAW;
              F7_ROTATE: op = OP_RORW;
              default: legal = 1'b0;
            endcase
          end
          default: legal = 1'b0;
        endcase
      end

      OPC_OP: begin
        legal = 1'b1;
        reads_rs1 = 1'b1;
        reads_rs2 = 1'b1;
        writes_rd = 1'b1;
        unique case (funct10)
          {F7_BASE, 3'b000} : op = OP_ADD;
          {F7_ALT, 3'b000} : op = OP_SUB;
          {F7_BASE, 3'b001} : op = OP_SLL;
          {F7_BASE, 3'b010} : op = OP_SLT;
          {F7_BASE, 3'b011} : op = OP_SLTU;
          {F7_BASE, 3'b100} : op = OP_XOR;
          {F7_BASE, 3'b101} : op = OP_SRL;
          {F7_ALT, 3'b101} : op = OP_SRA;
          {F7_BASE, 3'b110} : op = OP_OR;
          {F7_BASE, 3'b111} : op = OP_AND;
          {F7_MULDIV, 3'b000} : op = OP_MUL;
          {F7_MULDIV, 3'b001} : op = OP_MULH;
          {F7_MULDIV, 3'b010} : op = OP_MULHSU;
          {F7_MULDIV, 3'b011} : op = OP_MULHU;
          {F7_MULDIV, 3'b100} : op = OP_DIV;
          {F7_MULDIV, 3'b101} : op = OP_DIVU;
          {F7_MULDIV, 3'b110} : op = OP_REM;
          {F7_MULDIV, 3'b111} : op = OP_REMU;
          {F7_SHADD, 3'b010} : op = OP_SH1ADD;
          {F7_SHADD, 3'b100} : op = OP_SH2ADD;
          {F7_SHADD, 3'b110} : op = OP_SH3ADD;
          {F7_ALT, 3'b111} : op = OP_ANDN;
          {F7_ALT, 3'b110} : op = OP_ORN;
          {F7_ALT, 3'b100} : op = OP_XNOR;
          {F7_MINMAX, 3'b100} : op = OP_MIN;
          {F7_MINMAX, 3'b101} : op = OP_MINU;
          {F7_MINMAX, 3'b110} : op = OP_MAX;
          {F7_MINMAX, 3'b111} : op = OP_MAXU;
          {F7_ROTATE, 3'b001} : op = OP_ROL;
          {F7_ROTATE, 3'b101} : op = OP_ROR;
          default: legal = 1'b0;
        endcase
      end

      OPC_OP_32: begin
        legal = 1'b1;
        reads_rs1 = 1'b1;
        reads_rs2 = 1'b1;
        writes_rd = 1'b1;
        unique case (funct10)
          {F7_BASE, 3'b000} : op = OP_ADDW;
          {F7_ALT, 3'b000} : op = OP_SUBW;
          {F7_BASE, 3'b001} : op = OP_SLLW;
          {F7_BASE, 3'b101} : op = OP_SRLW;
          {F7_ALT, 3'b101} : op = OP_SRAW;
          {F7_MULDIV, 3'b000} : op = OP_MULW;
          {F7_MULDIV, 3'b100} : op = OP_DIVW;
          {F7_MULDIV, 3'b101} : op = OP_DIVUW;
          {F7_MULDIV, 3'b110} : op = OP_REMW;
          {F7_MULDIV, 3'b111} : op = OP_REMUW;
          {F7_UW, 3'b000} : op = OP_ADD_UW;
          {F7_UW, 3'b100} : op = OP_ZEXT_H;
          {F7_SHADD, 3'b010} : op = OP_SH1ADD_UW;
          {F7_SHADD, 3'b100} : op = OP_SH2ADD_UW;
          {F7_SHADD, 3'b110} : op = OP_SH3ADD_UW;
          {F7_ROTATE, 3'b001} : op = OP_ROLW;
          {F7_ROTATE, 3'b101} : op = OP_RORW;
          default: legal = 1'b0;
        endcase

        // Take zext.h from the pack encoding with rs2 = x0 only
        if (op == OP_ZEXT_H) begin
          legal = rs2_field == '0;
          reads_rs2 = 1'b0;
        end
      end

      OPC_MISC_MEM: begin
        cls = UC_SYSTEM;
        imm = imm_i;
        serialize = 1'b1;
        unique case (funct3)
          3'b000: begin
            legal = 1'b1;
            op = OP_FENCE;
          end
          3'b001: begin
            legal = 1'b1;
            op = OP_FENCE_I;
          end
          default: legal = 1'b0;
        endcase
      end

      OPC_AMO: begin
        legal = funct3 == 3'b010 || funct3 == 3'b011;
        cls = UC_AMO;
        reads_rs1 = 1'b1;
        reads_rs2 = 1'b1;
        writes_rd = 1'b1;
        mem_size = funct3[0] ? SIZE_D : SIZE_W;
        atomic = 1'b1;
        crack = 1'b1;
        serialize = 1'b1;
        unique case (funct5)
          F5_LR: begin
            legal = legal && rs2_field == '0;
            cls = UC_LR;
            op = OP_LR;
            reads_rs2 = 1'b0;
            crack = 1'b0;
          end
          F5_SC: begin
            cls = UC_SC;
            op  = OP_SC;
          end
          F5_AMOSWAP: op = OP_AMOSWAP;
          F5_AMOADD: op = OP_AMOADD;
          F5_AMOXOR: op = OP_AMOXOR;
          F5_AMOAND: op = OP_AMOAND;
          F5_AMOOR: op = OP_AMOOR;
          F5_AMOMIN: op = OP_AMOMIN;
          F5_AMOMAX: op = OP_AMOMAX;
          F5_AMOMINU: op = OP_AMOMINU;
          F5_AMOMAXU: op = OP_AMOMAXU;
          default: legal = 1'b0;
        endcase
      end

      OPC_SYSTEM: begin
        legal = 1'b1;
        cls = UC_CSR;
        reads_rs1 = !funct3[2];
        writes_rd = 1'b1;
        imm = imm_csr;
        serialize = 1'b1;
        unique case (funct3)
          3'b001:  op = OP_CSRRW;
          3'b010:  op = OP_CSRRS;
          3'b011:  op = OP_CSRRC;
          3'b101:  op = OP_CSRRWI;
          3'b110:  op = OP_CSRRSI;
          3'b111:  op = OP_CSRRCI;
          3'b000: begin
            cls = UC_SYSTEM;
            reads_rs1 = 1'b0;
            writes_rd = 1'b0;
            imm = '0;
            serialize = 1'b0;
            if (word == WORD_ECALL) begin
              op = OP_ECALL;
            end else if (word == WORD_EBREAK) begin
              op = OP_EBREAK;
            end else if (word == WORD_MRET) begin
              op = OP_MRET;
              serialize = 1'b1;
            end else if (word == WORD_SRET) begin
              op = OP_SRET;
              serialize = 1'b1;
            end else if (word == WORD_WFI) begin
              op = OP_WFI;
              serialize = 1'b1;
            end else if (funct7 == F7_SFENCE_VMA && rd_field == '0) begin
              op = OP_SFENCE_VMA;
              reads_rs1 = 1'b1;
              reads_rs2 = 1'b1;
              serialize = 1'b1;
            end else begin
              legal = 1'b0;
            end
          end
          default: legal = 1'b0;
        endcase
      end

      default: legal = 1'b0;
    endcase

    // Route multiply and divide to their units
    if (op inside {OP_MUL, OP_MULH, OP_MULHSU, OP_MULHU, OP_MULW}) begin
      cls = UC_MUL;
    end
    if (op inside {OP_DIV, OP_DIVU, OP_REM, OP_REMU, OP_DIVW, OP_DIVUW, OP_REMW, OP_REMUW}) begin
      cls = UC_DIV;
    end
  end

  // Operations whose two sources may be exchanged
  assign commutative = op inside {OP_ADD, OP_ADDW, OP_AND, OP_OR, OP_XOR, OP_XNOR, OP_MUL, OP_MULH,
      OP_MULHU, OP_MULW, OP_MIN, OP_MAX, OP_MINU, OP_MAXU, OP_BEQ, OP_BNE};

  // Micro-op fields
  logic src1_valid;
  logic src2_valid;
  logic rd_valid;

  assign src1_valid = reads_rs1 && rs1_field != '0;
  assign src2_valid = reads_rs2 && rs2_field != '0;
  assign rd_valid   = writes_rd && rd_field != '0;

  always_comb begin
    o_uop = '0;
    o_uop.pc = i_slot.pc;
    o_uop.word = i_slot.word;
    o_uop.compressed = i_slot.compressed;
    o_uop.pred_npc = i_slot.pred_npc;
    o_uop.first = 1'b1;
    o_uop.last = 1'b1;

    // Report a fetch fault ahead of the word, which is not valid then
    if (i_slot.fault) begin
      o_uop.cls = UC_SYSTEM;
      o_uop.op = OP_FETCH_FAULT;
      o_uop.exc_valid = 1'b1;
      o_uop.exc_cause = i_slot.fault_cause;
    end else if (!legal) begin
      o_uop.cls = UC_SYSTEM;
      o_uop.op = OP_ILLEGAL;
      o_uop.exc_valid = 1'b1;
      o_uop.exc_cause = CAUSE_ILLEGAL_INSN;
    end else if ((cls == UC_MUL || cls == UC_DIV) && !rd_valid) begin
      // Drop a multiply or divide to x0, which has no effect. The divider
      // relies on it, because its writeback slot is claimed by tag.
      o_uop.cls = UC_SYSTEM;
      o_uop.op  = OP_NOP;
    end else begin
      o_uop.cls = cls;
      o_uop.op = op;
      o_uop.mem_size = mem_size;
      o_uop.mem_unsigned = mem_unsigned;
      o_uop.aq = atomic && word[26];
      o_uop.rl = atomic && word[25];
      o_uop.src1_valid = src1_valid;
      o_uop.src1 = src1_valid ? rs1_field : '0;
      o_uop.src2_valid = src2_valid;
      o_uop.src2 = src2_valid ? rs2_field : '0;
      o_uop.use_imm = use_imm;
      o_uop.imm = imm;
      o_uop.rd_valid = rd_valid;
      o_uop.rd = rd_valid ? rd_field : '0;
      o_uop.must_be_oldest = serialize;
      // Give AUIPC a checkpoint as well, because its PC is kept only in the checkpoint's PC
      // table entry and ALU 0 frees the checkpoint as it resolves the AUIPC's fall-through.
      o_uop.needs_ckpt = cls == UC_BRANCH || cls == UC_JUMP || op == OP_AUIPC;

      if (src1_valid && src2_valid) begin
        o_uop.form = commutative ? FORM_COMMUTE : FORM_FIXED;
      end else if (src1_valid || src2_valid) begin
        o_uop.form = FORM_ONE;
      end else begin
        o_uop.form = FORM_NONE;
      end
    end
  end

  // Split into a data part and an address part
  assign o_part_valid[0] = i_slot.valid;
  assign o_part_valid[1] = i_slot.valid && !i_slot.fault && legal && crack;

endmodule
