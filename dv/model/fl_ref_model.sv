// Fleecy-OoO reference model

// The file is named after the class, which is what testbenches use. Decode
// helpers take whole instruction words and doublewords and read only some
// of their bits.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
package fl_ref_pkg;

  typedef logic [63:0] u64_t;
  typedef logic [31:0] u32_t;

  typedef enum logic [1:0] {
    LEVEL_U = 2'd0,
    LEVEL_S = 2'd1,
    LEVEL_M = 2'd3
  } level_e;

  // Exception causes
  localparam u64_t EXC_FETCH_ACCESS = 64'd1;
  localparam u64_t EXC_ILLEGAL = 64'd2;
  localparam u64_t EXC_BREAKPOINT = 64'd3;
  localparam u64_t EXC_LOAD_MISALIGNED = 64'd4;
  localparam u64_t EXC_LOAD_ACCESS = 64'd5;
  localparam u64_t EXC_STORE_MISALIGNED = 64'd6;
  localparam u64_t EXC_STORE_ACCESS = 64'd7;
  localparam u64_t EXC_ECALL_U = 64'd8;
  localparam u64_t EXC_FETCH_PAGE = 64'd12;
  localparam u64_t EXC_LOAD_PAGE = 64'd13;
  localparam u64_t EXC_STORE_PAGE = 64'd15;
  localparam u64_t INTERRUPT_FLAG = 64'h8000_0000_0000_0000;

  // Interrupt numbers
  localparam int IRQ_SSI = 1;
  localparam int IRQ_MSI = 3;
  localparam int IRQ_STI = 5;
  localparam int IRQ_MTI = 7;
  localparam int IRQ_SEI = 9;
  localparam int IRQ_MEI = 11;

  // Major opcodes
  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC = 7'b0010111;
  localparam logic [6:0] OPC_OP_IMM32 = 7'b0011011;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_AMO = 7'b0101111;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_OP32 = 7'b0111011;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  // Supervisor CSRs
  localparam logic [11:0] CSR_SSTATUS = 12'h100;
  localparam logic [11:0] CSR_SIE = 12'h104;
  localparam logic [11:0] CSR_STVEC = 12'h105;
  localparam logic [11:0] CSR_SCOUNTEREN = 12'h106;
  localparam logic [11:0] CSR_SENVCFG = 12'h10A;
  localparam logic [11:0] CSR_SSCRATCH = 12'h140;
  localparam logic [11:0] CSR_SEPC = 12'h141;
  localparam logic [11:0] CSR_SCAUSE = 12'h142;
  localparam logic [11:0] CSR_STVAL = 12'h143;
  localparam logic [11:0] CSR_SIP = 12'h144;
  localparam logic [11:0] CSR_SATP = 12'h180;

  // Machine CSRs
  localparam logic [11:0] CSR_MSTATUS = 12'h300;
  localparam logic [11:0] CSR_MISA = 12'h301;
  localparam logic [11:0] CSR_MEDELEG = 12'h302;
  localparam logic [11:0] CSR_MIDELEG = 12'h303;
  localparam logic [11:0] CSR_MIE = 12'h304;
  localparam logic [11:0] CSR_MTVEC = 12'h305;
  localparam logic [11:0] CSR_MCOUNTEREN = 12'h306;
  localparam logic [11:0] CSR_MENVCFG = 12'h30A;
  localparam logic [11:0] CSR_MCOUNTINHIBIT = 12'h320;
  localparam logic [11:0] CSR_MSCRATCH = 12'h340;
  localparam logic [11:0] CSR_MEPC = 12'h341;
  localparam logic [11:0] CSR_MCAUSE = 12'h342;
  localparam logic [11:0] CSR_MTVAL = 12'h343;
  localparam logic [11:0] CSR_MIP = 12'h344;
  localparam logic [11:0] CSR_MCYCLE = 12'hB00;
  localparam logic [11:0] CSR_MINSTRET = 12'hB02;
  localparam logic [11:0] CSR_CYCLE = 12'hC00;
  localparam logic [11:0] CSR_INSTRET = 12'hC02;
  localparam logic [11:0] CSR_MVENDORID = 12'hF11;
  localparam logic [11:0] CSR_MARCHID = 12'hF12;
  localparam logic [11:0] CSR_MIMPID = 12'hF13;
  localparam logic [11:0] CSR_MHARTID = 12'hF14;
  localparam logic [11:0] CSR_MCONFIGPTR = 12'hF15;

  // mstatus fields
  localparam int MSTATUS_SIE = 1;
  localparam int MSTATUS_MIE = 3;
  localparam int MSTATUS_SPIE = 5;
  localparam int MSTATUS_MPIE = 7;
  localparam int MSTATUS_SPP = 8;
  localparam int MSTATUS_MPP_LO = 11;
  localparam int MSTATUS_MPRV = 17;
  localparam int MSTATUS_TVM = 20;
  localparam int MSTATUS_TW = 21;
  localparam int MSTATUS_TSR = 22;

  localparam int MSTATUS_SUM = 18;
  localparam int MSTATUS_MXR = 19;

  // Writable and visible fields
  localparam u64_t MSTATUS_WRITE_MASK = 64'h0000_0000_007E_19AA;
  localparam u64_t MSTATUS_FIXED = 64'h0000_000A_0000_0000;
  localparam u64_t SSTATUS_READ_MASK = 64'h8000_0003_000D_E762;
  localparam u64_t SSTATUS_WRITE_MASK = 64'h0000_0000_000C_0122;
  localparam u64_t MEDELEG_MASK = 64'h0000_0000_0000_B3FF;
  localparam u64_t MIDELEG_MASK = 64'h0000_0000_0000_0222;
  localparam u64_t MIE_MASK = 64'h0000_0000_0000_0AAA;
  localparam u64_t MIP_SOFT_MASK = 64'h0000_0000_0000_0222;
  localparam u64_t MCOUNTINHIBIT_MASK = 64'h0000_0000_0000_0005;

  // Counter bits of mcountinhibit and the counter enables
  localparam int COUNTER_CY = 0;
  localparam int COUNTER_IR = 2;

  // RV64 with A, C, I, M, S and U
  localparam u64_t MISA_VALUE = 64'h8000_0000_0014_1105;

  // Sv39 page-table entries
  localparam logic [3:0] SATP_MODE_SV39 = 4'd8;
  localparam int PAGE_SHIFT = 12;
  localparam int VPN_W = 9;
  localparam int PTE_V = 0;
  localparam int PTE_R = 1;
  localparam int PTE_W = 2;
  localparam int PTE_X = 3;
  localparam int PTE_U = 4;
  localparam int PTE_A = 6;
  localparam int PTE_D = 7;
  localparam int PTE_PPN_LO = 10;

  // Retired instruction. insn holds the bits in memory (16 for a compressed
  // instruction) and expanded the word the back end decodes, which is insn
  // itself for a reserved compressed encoding. Store data sits in the low
  // bytes and store_mask has one bit per byte counted upward from
  // store_addr, so an access that crosses a doubleword is still one record.
  typedef struct packed {
    u64_t pc;
    u32_t insn;
    u32_t expanded;
    logic compressed;
    logic [4:0] rd;
    u64_t rd_value;
    logic trap;
    u64_t cause;
    u64_t tval;
    logic store;
    u64_t store_addr;
    u64_t store_data;
    logic [7:0] store_mask;
    u64_t next_pc;
  } fl_commit_t;

  // One line of a golden trace: PC, word, rd, value, and the address, data
  // and byte count of a store
  typedef struct {
    u64_t pc;
    u32_t word;
    int   rd;
    u64_t value;
    bit   store;
    u64_t store_addr;
    u64_t store_data;
    int   store_bytes;
  } trace_line_t;

  // Split a golden-trace line into fields and check each one. Fields are
  // counted first, because $sscanf returns -1 for a line shorter than its
  // format.
  function automatic bit parse_trace_line(string line, output trace_line_t entry);
    string fields[$];
    string field;
    u64_t number[7];
    bit decimal;
    byte character;
    entry = '{default: 0};

    // Split on blanks
    field = "";
    for (int i = 0; i < line.len(); i++) begin
      character = line[i];
      if (character inside {" ", "\t", "\n", "\r"}) begin
        if (field.len() != 0) fields.push_back(field);
        field = "";
      end else begin
        field = {field, string'(character)};
      end
    end
    if (field.len() != 0) fields.push_back(field);
    if (fields.size() != 4 && fields.size() != 7) return 0;

    // Every field is a number of at most 16 digits, rd and the byte count decimal
    foreach (fields[i]) begin
      decimal = (i == 2 || i == 6);
      if (fields[i].len() > 16) return 0;
      for (int j = 0; j < fields[i].len(); j++) begin
        character = fields[i][j];
        if (!(character inside {["0" : "9"]}) &&
            (decimal || !(character inside {["a" : "f"], ["A" : "F"]}))) begin
          return 0;
        end
      end
      if (decimal ? $sscanf(
              fields[i], "%d", number[i]
          ) != 1 : $sscanf(
              fields[i], "%h", number[i]
          ) != 1) begin
        return 0;
      end
    end

    entry.pc = number[0];
    entry.word = number[1][31:0];
    entry.rd = int'(number[2]);
    entry.value = number[3];
    entry.store = (fields.size() == 7);
    if (number[1] > 64'hFFFF_FFFF || number[2] > 31) return 0;
    if (entry.store) begin
      entry.store_addr  = number[4];
      entry.store_data  = number[5];
      entry.store_bytes = int'(number[6]);
      if (!(number[6] inside {1, 2, 4, 8})) return 0;
    end
    return 1;
  endfunction

  // Instruction formats
  function automatic u32_t enc_r(logic [6:0] funct7, logic [4:0] rs2, logic [4:0] rs1,
                                 logic [2:0] funct3, logic [4:0] rd, logic [6:0] opcode);
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  function automatic u32_t enc_i(logic [11:0] imm, logic [4:0] rs1, logic [2:0] funct3,
                                 logic [4:0] rd, logic [6:0] opcode);
    return {imm, rs1, funct3, rd, opcode};
  endfunction

  function automatic u32_t enc_s(logic [11:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                 logic [2:0] funct3, logic [6:0] opcode);
    return {imm[11:5], rs2, rs1, funct3, imm[4:0], opcode};
  endfunction

  function automatic u32_t enc_b(logic [12:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                 logic [2:0] funct3);
    return {imm[12], imm[10:5], rs2, rs1, funct3, imm[4:1], imm[11], OPC_BRANCH};
  endfunction

  function automatic u32_t enc_u(logic [19:0] imm, logic [4:0] rd, logic [6:0] opcode);
    return {imm, rd, opcode};
  endfunction

  function automatic u32_t enc_j(logic [20:0] imm, logic [4:0] rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, OPC_JAL};
  endfunction

  // Expand a compressed instruction, zero for a reserved encoding
  function automatic u32_t expand_rvc(logic [15:0] c);
    logic [ 4:0] rd;
    logic [ 4:0] rs2;
    logic [ 4:0] rdp;
    logic [ 4:0] rs2p;
    logic [11:0] imm6;
    logic [11:0] shamt;
    logic [11:0] off_w;
    logic [11:0] off_d;
    logic [11:0] addi4spn;
    logic [11:0] addi16sp;
    logic [12:0] off_b;
    logic [20:0] off_j;
    logic [ 4:0] quadrant_funct3;
    logic [ 2:0] alu_funct;
    quadrant_funct3 = {c[1:0], c[15:13]};
    alu_funct = {c[12], c[6:5]};
    rd = c[11:7];
    rs2 = c[6:2];
    rdp = {2'b01, c[9:7]};
    rs2p = {2'b01, c[4:2]};
    imm6 = {{7{c[12]}}, c[6:2]};
    shamt = {6'd0, c[12], c[6:2]};
    off_w = {5'd0, c[5], c[12:10], c[6], 2'b00};
    off_d = {4'd0, c[6:5], c[12:10], 3'b000};
    addi4spn = {2'd0, c[10:7], c[12:11], c[5], c[6], 2'b00};
    addi16sp = {{3{c[12]}}, c[4:3], c[5], c[2], c[6], 4'b0000};
    off_b = {{5{c[12]}}, c[6:5], c[2], c[11:10], c[4:3], 1'b0};
    off_j = {{10{c[12]}}, c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0};
    case (quadrant_funct3)
      5'b00_000: return (addi4spn == 0) ? 32'd0 : enc_i(addi4spn, 5'd2, 3'b000, rs2p, OPC_OP_IMM);
      5'b00_010: return enc_i(off_w, rdp, 3'b010, rs2p, OPC_LOAD);
      5'b00_011: return enc_i(off_d, rdp, 3'b011, rs2p, OPC_LOAD);
      5'b00_110: return enc_s(off_w, rs2p, rdp, 3'b010, OPC_STORE);
      5'b00_111: return enc_s(off_d, rs2p, rdp, 3'b011, OPC_STORE);
      5'b01_000: return enc_i(imm6, rd, 3'b000, rd, OPC_OP_IMM);
      5'b01_001: return (rd == 0) ? 32'd0 : enc_i(imm6, rd, 3'b000, rd, OPC_OP_IMM32);
      5'b01_010: return enc_i(imm6, 5'd0, 3'b000, rd, OPC_OP_IMM);
      5'b01_011: begin
        if (rd == 5'd2) begin
          return (addi16sp == 0) ? 32'd0 : enc_i(addi16sp, 5'd2, 3'b000, 5'd2, OPC_OP_IMM);
        end
        return (imm6 == 0) ? 32'd0 : enc_u({{8{imm6[11]}}, imm6}, rd, OPC_LUI);
      end
      5'b01_100: begin
        case (c[11:10])
          2'b00: return enc_i(shamt, rdp, 3'b101, rdp, OPC_OP_IMM);
          2'b01: return enc_i(shamt | 12'h400, rdp, 3'b101, rdp, OPC_OP_IMM);
          2'b10: return enc_i(imm6, rdp, 3'b111, rdp, OPC_OP_IMM);
          default: begin
            case (alu_funct)
              3'b000:  return enc_r(7'b0100000, rs2p, rdp, 3'b000, rdp, OPC_OP);
              3'b001:  return enc_r(7'b0000000, rs2p, rdp, 3'b100, rdp, OPC_OP);
              3'b010:  return enc_r(7'b0000000, rs2p, rdp, 3'b110, rdp, OPC_OP);
              3'b011:  return enc_r(7'b0000000, rs2p, rdp, 3'b111, rdp, OPC_OP);
              3'b100:  return enc_r(7'b0100000, rs2p, rdp, 3'b000, rdp, OPC_OP32);
              3'b101:  return enc_r(7'b0000000, rs2p, rdp, 3'b000, rdp, OPC_OP32);
              default: return 32'd0;
            endcase
          end
        endcase
      end
      5'b01_101: return enc_j(off_j, 5'd0);
      5'b01_110: return enc_b(off_b, 5'd0, rdp, 3'b000);
      5'b01_111: return enc_b(off_b, 5'd0, rdp, 3'b001);
      5'b10_000: return enc_i(shamt, rd, 3'b001, rd, OPC_OP_IMM);
      5'b10_010: begin
        return (rd == 0) ? 32'd0 :
            enc_i({4'd0, c[3:2], c[12], c[6:4], 2'b00}, 5'd2, 3'b010, rd, OPC_LOAD);
      end
      5'b10_011: begin
        return (rd == 0) ? 32'd0 :
            enc_i({3'd0, c[4:2], c[12], c[6:5], 3'b000}, 5'd2, 3'b011, rd, OPC_LOAD);
      end
      5'b10_100: begin
        if (!c[12]) begin
          if (rs2 != 0) return enc_r(7'd0, rs2, 5'd0, 3'b000, rd, OPC_OP);
          return (rd == 0) ? 32'd0 : enc_i(12'd0, rd, 3'b000, 5'd0, OPC_JALR);
        end
        if (rs2 != 0) return enc_r(7'd0, rs2, rd, 3'b000, rd, OPC_OP);
        if (rd == 0) return 32'h0010_0073;
        return enc_i(12'd0, rd, 3'b000, 5'd1, OPC_JALR);
      end
      5'b10_110: return enc_s({4'd0, c[8:7], c[12:9], 2'b00}, rs2, 5'd2, 3'b010, OPC_STORE);
      5'b10_111: return enc_s({3'd0, c[9:7], c[12:10], 3'b000}, rs2, 5'd2, 3'b011, OPC_STORE);
      default:   return 32'd0;
    endcase
  endfunction

  // Sign extension
  function automatic u64_t sext_bytes(u64_t value, int unsigned size);
    case (size)
      1: return {{56{value[7]}}, value[7:0]};
      2: return {{48{value[15]}}, value[15:0]};
      4: return {{32{value[31]}}, value[31:0]};
      default: return value;
    endcase
  endfunction

  function automatic u64_t sext32(logic [31:0] value);
    return {{32{value[31]}}, value};
  endfunction

  // Bit counts
  function automatic u64_t count_leading_zeros(u64_t value, int width);
    for (int i = width - 1; i >= 0; i--) begin
      if (value[i]) return u64_t'(unsigned'(width - 1 - i));
    end
    return u64_t'(width);
  endfunction

  function automatic u64_t count_trailing_zeros(u64_t value, int width);
    for (int i = 0; i < width; i++) begin
      if (value[i]) return u64_t'(i);
    end
    return u64_t'(width);
  endfunction

  function automatic u64_t count_ones(u64_t value, int width);
    u64_t count = 0;
    for (int i = 0; i < width; i++) count += u64_t'(value[i]);
    return count;
  endfunction

  // Multiply and divide, funct3 selects the operation
  function automatic u64_t muldiv(logic [2:0] funct3, u64_t a, u64_t b);
    logic [127:0] product;
    logic overflow;
    overflow = (a == 64'h8000_0000_0000_0000) && (b == '1);
    case (funct3)
      3'b000:  return a * b;
      3'b001:  product = {{64{a[63]}}, a} * {{64{b[63]}}, b};
      3'b010:  product = {{64{a[63]}}, a} * {64'd0, b};
      3'b011:  product = {64'd0, a} * {64'd0, b};
      3'b100:  return (b == 0) ? '1 : overflow ? a : u64_t'($signed(a) / $signed(b));
      3'b101:  return (b == 0) ? '1 : a / b;
      3'b110:  return (b == 0) ? a : overflow ? '0 : u64_t'($signed(a) % $signed(b));
      default: return (b == 0) ? a : a % b;
    endcase
    return product[127:64];
  endfunction

  function automatic u64_t muldiv_word(logic [2:0] funct3, u64_t a, u64_t b);
    logic [31:0] a32;
    logic [31:0] b32;
    logic overflow;
    a32 = a[31:0];
    b32 = b[31:0];
    overflow = (a32 == 32'h8000_0000) && (b32 == '1);
    case (funct3)
      3'b000: return sext32(a32 * b32);
      3'b100: return (b32 == 0) ? '1 : overflow ? sext32(a32) : sext32($signed(a32) / $signed(b32));
      3'b101: return (b32 == 0) ? '1 : sext32(a32 / b32);
      3'b110: return (b32 == 0) ? sext32(a32) : overflow ? '0 : sext32($signed(a32) % $signed(b32));
      default: return (b32 == 0) ? sext32(a32) : sext32(a32 % b32);
    endcase
  endfunction

  // Rotates
  function automatic u64_t rotate_left(u64_t value, logic [5:0] amount);
    return (value << amount) | (value >> (7'd64 - {1'b0, amount}));
  endfunction

  function automatic u64_t rotate_left_word(u64_t value, logic [4:0] amount);
    logic [31:0] v32;
    v32 = value[31:0];
    return sext32((v32 << amount) | (v32 >> (6'd32 - {1'b0, amount})));
  endfunction

  // AMO result, operands already sign-extended from the access size
  function automatic u64_t amo_result(logic [4:0] funct5, u64_t memory, u64_t operand);
    case (funct5)
      5'b00001: return operand;
      5'b00000: return memory + operand;
      5'b00100: return memory ^ operand;
      5'b01100: return memory & operand;
      5'b01000: return memory | operand;
      5'b10000: return ($signed(memory) < $signed(operand)) ? memory : operand;
      5'b10100: return ($signed(memory) > $signed(operand)) ? memory : operand;
      5'b11000: return (memory < operand) ? memory : operand;
      default:  return (memory > operand) ? memory : operand;
    endcase
  endfunction

  // Check a PTE read by a walk. Bits 54 to 63 are reserved, because no
  // extension that defines them is implemented.
  function automatic bit pte_invalid(u64_t pte);
    return !pte[PTE_V] || (!pte[PTE_R] && pte[PTE_W]) || pte[63:54] != 0;
  endfunction

  function automatic bit pte_leaf(u64_t pte);
    return pte[PTE_R] || pte[PTE_X];
  endfunction

  // Index into the table of a walk level, 2 for the root
  function automatic u64_t vpn_index(u64_t vaddr, int level);
    return (vaddr >> (PAGE_SHIFT + VPN_W * level)) & ((64'd1 << VPN_W) - 64'd1);
  endfunction

  function automatic u64_t pte_table(u64_t pte);
    return {20'd0, pte[53:PTE_PPN_LO]} << PAGE_SHIFT;
  endfunction

  // Whether a leaf found at a level allows a data access. No walk sets A or
  // D, so a leaf with A clear, or D clear for a store or AMO, faults.
  function automatic bit pte_allows(u64_t pte, int level, bit is_store, level_e mode, bit sum,
                                    bit mxr);
    u64_t superpage_mask;
    superpage_mask = (64'd1 << (VPN_W * level)) - 64'd1;
    if (((pte >> PTE_PPN_LO) & superpage_mask) != 0) return 0;
    if (!pte[PTE_A] || (is_store && !pte[PTE_D])) return 0;
    if (is_store ? !pte[PTE_W] : !(pte[PTE_R] || (mxr && pte[PTE_X]))) return 0;
    if (mode == LEVEL_U) return pte[PTE_U];
    return !pte[PTE_U] || sum;
  endfunction

  // Physical address of a leaf, with the virtual page bits below a superpage
  function automatic u64_t pte_paddr(u64_t pte, int level, u64_t vaddr);
    u64_t superpage_mask;
    u64_t page;
    superpage_mask = (64'd1 << (VPN_W * level)) - 64'd1;
    page = ({20'd0, pte[53:PTE_PPN_LO]} & ~superpage_mask) |
        ((vaddr >> PAGE_SHIFT) & superpage_mask);
    return (page << PAGE_SHIFT) | {52'd0, vaddr[PAGE_SHIFT-1:0]};
  endfunction

  function automatic bit canonical_sv39(u64_t vaddr);
    return vaddr[63:38] == '0 || vaddr[63:38] == '1;
  endfunction

  class fl_ref_model;
    u64_t x[32];
    u64_t pc;
    level_e priv;

    // Trap and counter CSRs
    u64_t mstatus;
    u64_t medeleg;
    u64_t mideleg;
    u64_t mie;
    u64_t mip_soft;
    u64_t mtvec;
    u64_t stvec;
    u64_t mscratch;
    u64_t sscratch;
    u64_t mepc;
    u64_t sepc;
    u64_t mcause;
    u64_t scause;
    u64_t mtval;
    u64_t stval;
    u64_t satp;
    u64_t mcycle;
    u64_t minstret;
    logic [31:0] mcounteren;
    logic [31:0] scounteren;
    logic [31:0] mcountinhibit;

    // Interrupt lines
    bit line_mei;
    bit line_mti;
    bit line_msi;
    bit line_sei;

    // Doublewords keyed by address divided by 8
    protected u64_t mem[u64_t];

    // LR reservation on an aligned doubleword. The data cache holds it, so
    // traps and xRET leave it alone.
    protected bit resv_valid;
    protected u64_t resv_word;

    // Fault armed for the next step
    protected bit fault_armed;
    protected u64_t fault_cause;
    protected bit fault_use_tval;
    protected u64_t fault_tval;

    // Scratch state of the step in progress
    protected bit exc;
    protected u64_t exc_cause;
    protected u64_t exc_tval;
    protected u32_t raw;
    protected u32_t decoded;
    protected bit is_compressed;
    protected u64_t next_pc;
    protected logic [4:0] wb_rd;
    protected u64_t wb_value;
    protected bit st_valid;
    protected u64_t st_addr;
    protected u64_t st_data;
    protected int unsigned st_size;
    protected u64_t access_paddr[8];
    protected u64_t st_paddr[8];
    protected bit cycle_written;
    protected bit instret_written;

    function new();
      reset(64'd0);
    endfunction

    // Put the hart in its reset state, leaving memory alone
    function void reset(u64_t boot_pc);
      foreach (x[i]) x[i] = '0;
      pc = boot_pc;
      priv = LEVEL_M;
      mstatus = '0;
      medeleg = '0;
      mideleg = '0;
      mie = '0;
      mip_soft = '0;
      mtvec = '0;
      stvec = '0;
      mscratch = '0;
      sscratch = '0;
      mepc = '0;
      sepc = '0;
      mcause = '0;
      scause = '0;
      mtval = '0;
      stval = '0;
      satp = '0;
      mcycle = '0;
      minstret = '0;
      mcounteren = '0;
      scounteren = '0;
      mcountinhibit = '0;
      {line_mei, line_mti, line_msi, line_sei} = '0;
      resv_valid = 0;
      fault_armed = 0;
    endfunction

    // Memory access
    function void clear_memory();
      mem.delete();
    endfunction

    function logic [7:0] read_byte(u64_t addr);
      u64_t key;
      key = addr >> 3;
      if (!mem.exists(key)) return 8'h00;
      return mem[key][{addr[2:0], 3'b000}+:8];
    endfunction

    function void write_byte(u64_t addr, logic [7:0] value);
      u64_t key;
      u64_t dword;
      key = addr >> 3;
      dword = mem.exists(key) ? mem[key] : '0;
      dword[{addr[2:0], 3'b000}+:8] = value;
      mem[key] = dword;
    endfunction

    function u64_t read_mem(u64_t addr, int unsigned size);
      u64_t value;
      value = '0;
      for (int unsigned i = 0; i < size; i++) value[i*8+:8] = read_byte(addr + u64_t'(i));
      return value;
    endfunction

    function void write_mem(u64_t addr, int unsigned size, u64_t data);
      for (int unsigned i = 0; i < size; i++) write_byte(addr + u64_t'(i), data[i*8+:8]);
    endfunction

    // Load an image written by elf2hex.py and return its entry point
    function u64_t load_hex(string path);
      int fd;
      string line;
      u64_t index;
      u64_t value;
      u64_t entry;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open image %s", path);
      index = '0;
      entry = '0;
      while ($fgets(
          line, fd
      ) > 0) begin
        if (line.len() > 1 && line.substr(0, 1) == "//") begin
          if ($sscanf(line, "// entry %h", value) == 1) entry = value;
        end else if (line.len() > 0 && line[0] == "@") begin
          if ($sscanf(line, "@%h", value) == 1) index = value;
        end else if ($sscanf(line, "%h", value) == 1) begin
          mem[index] = value;
          index++;
        end
      end
      $fclose(fd);
      return entry;
    endfunction

    // Register and state access for the testbench
    function void set_reg(int unsigned index, u64_t value);
      if (index != 0 && index < 32) x[index] = value;
    endfunction

    function u64_t get_reg(int unsigned index);
      return (index < 32) ? x[index] : '0;
    endfunction

    function void set_irq_lines(bit mei, bit mti, bit msi, bit sei);
      line_mei = mei;
      line_mti = mti;
      line_msi = msi;
      line_sei = sei;
    endfunction

    // Arm a fault for the next step. Fetch causes (1, 12) fault the fetch,
    // load causes (5, 13) a load or LR, and store causes (7, 15) a store, SC
    // or AMO. tval defaults to the access address. The arm is dropped after
    // that step whether or not the instruction made a matching access.
    function void inject_fault(u64_t cause, bit use_tval = 0, u64_t tval = '0);
      fault_armed = 1;
      fault_cause = cause;
      fault_use_tval = use_tval;
      fault_tval = tval;
    endfunction

    function bit reservation_valid();
      return resv_valid;
    endfunction

    // CSR access without privilege checks or side effects on counters
    function u64_t csr_peek(logic [11:0] addr);
      return csr_read(addr);
    endfunction

    function void csr_poke(logic [11:0] addr, u64_t value);
      csr_write(addr, value);
    endfunction

    // CSR state
    protected function u64_t read_mip();
      u64_t value;
      value = mip_soft;
      value[IRQ_MSI] = line_msi;
      value[IRQ_MTI] = line_mti;
      value[IRQ_MEI] = line_mei;
      value[IRQ_SEI] = mip_soft[IRQ_SEI] | line_sei;
      return value;
    endfunction

    protected function void write_mstatus(u64_t value);
      u64_t updated;
      updated = (mstatus & ~MSTATUS_WRITE_MASK) | (value & MSTATUS_WRITE_MASK);

      // Keep MPP when the reserved level 2 is written
      if (updated[MSTATUS_MPP_LO+:2] == 2'b10)
        updated[MSTATUS_MPP_LO+:2] = mstatus[MSTATUS_MPP_LO+:2];
      mstatus = updated;
    endfunction

    protected function bit csr_exists(logic [11:0] addr);
      case (addr) inside
        CSR_SSTATUS, CSR_SIE, CSR_STVEC, CSR_SCOUNTEREN, CSR_SENVCFG, CSR_SSCRATCH, CSR_SEPC,
            CSR_SCAUSE, CSR_STVAL, CSR_SIP, CSR_SATP, CSR_MSTATUS, CSR_MISA, CSR_MEDELEG,
            CSR_MIDELEG, CSR_MIE, CSR_MTVEC, CSR_MCOUNTEREN, CSR_MENVCFG, CSR_MCOUNTINHIBIT,
            CSR_MSCRATCH, CSR_MEPC, CSR_MCAUSE, CSR_MTVAL, CSR_MIP, CSR_MCYCLE, CSR_MINSTRET,
            CSR_CYCLE, CSR_INSTRET, CSR_MVENDORID, CSR_MARCHID, CSR_MIMPID, CSR_MHARTID,
            CSR_MCONFIGPTR, [12'h323 : 12'h33F], [12'hB03 : 12'hB1F], [12'hC03 : 12'hC1F]:
        return 1;
        default: return 0;
      endcase
    endfunction

    protected function bit csr_allowed(logic [11:0] addr, bit writes);
      if (!csr_exists(addr)) return 0;
      if (priv < addr[9:8]) return 0;
      if (writes && addr[11:10] == 2'b11) return 0;
      if (addr == CSR_SATP && priv == LEVEL_S && mstatus[MSTATUS_TVM]) return 0;
      if (addr[11:5] == 7'b1100_000) begin
        if (priv != LEVEL_M && !mcounteren[addr[4:0]]) return 0;
        if (priv == LEVEL_U && !scounteren[addr[4:0]]) return 0;
      end
      return 1;
    endfunction

    protected function u64_t csr_read(logic [11:0] addr);
      case (addr)
        CSR_SSTATUS: return (mstatus | MSTATUS_FIXED) & SSTATUS_READ_MASK;
        CSR_SIE: return mie & mideleg;
        CSR_STVEC: return stvec;
        CSR_SCOUNTEREN: return u64_t'(scounteren);
        CSR_SSCRATCH: return sscratch;
        CSR_SEPC: return sepc;
        CSR_SCAUSE: return scause;
        CSR_STVAL: return stval;
        CSR_SIP: return read_mip() & mideleg;
        CSR_SATP: return satp;
        CSR_MSTATUS: return mstatus | MSTATUS_FIXED;
        CSR_MISA: return MISA_VALUE;
        CSR_MEDELEG: return medeleg;
        CSR_MIDELEG: return mideleg;
        CSR_MIE: return mie;
        CSR_MTVEC: return mtvec;
        CSR_MCOUNTEREN: return u64_t'(mcounteren);
        CSR_MSCRATCH: return mscratch;
        CSR_MEPC: return mepc;
        CSR_MCAUSE: return mcause;
        CSR_MTVAL: return mtval;
        CSR_MIP: return read_mip();
        CSR_MCOUNTINHIBIT: return u64_t'(mcountinhibit);
        CSR_MCYCLE, CSR_CYCLE: return mcycle;
        CSR_MINSTRET, CSR_INSTRET: return minstret;
        default: return '0;
      endcase
    endfunction

    protected function void csr_write(logic [11:0] addr, u64_t value);
      case (addr)
        CSR_SSTATUS: write_mstatus((mstatus & ~SSTATUS_WRITE_MASK) | (value & SSTATUS_WRITE_MASK));
        CSR_SIE: mie = (mie & ~mideleg) | (value & mideleg);
        CSR_STVEC: stvec = value & ~64'h2;
        CSR_SCOUNTEREN: scounteren = value[31:0];
        CSR_SSCRATCH: sscratch = value;
        CSR_SEPC: sepc = value & ~64'h1;
        CSR_SCAUSE: scause = value;
        CSR_STVAL: stval = value;
        CSR_SIP: if (mideleg[IRQ_SSI]) mip_soft[IRQ_SSI] = value[IRQ_SSI];
        CSR_SATP: if (value[63:60] inside {4'd0, 4'd8, 4'd9}) satp = value;
        CSR_MSTATUS: write_mstatus(value);
        CSR_MEDELEG: medeleg = value & MEDELEG_MASK;
        CSR_MIDELEG: mideleg = value & MIDELEG_MASK;
        CSR_MIE: mie = value & MIE_MASK;
        CSR_MTVEC: mtvec = value & ~64'h2;
        CSR_MCOUNTEREN: mcounteren = value[31:0];
        CSR_MSCRATCH: mscratch = value;
        CSR_MEPC: mepc = value & ~64'h1;
        CSR_MCAUSE: mcause = value;
        CSR_MTVAL: mtval = value;
        CSR_MIP: mip_soft = value & MIP_SOFT_MASK;
        CSR_MCOUNTINHIBIT: mcountinhibit = value[31:0] & MCOUNTINHIBIT_MASK[31:0];
        CSR_MCYCLE: begin
          mcycle = value;
          cycle_written = 1;
        end
        CSR_MINSTRET: begin
          minstret = value;
          instret_written = 1;
        end
        default: ;
      endcase
    endfunction

    // Trap entry, with delegation for anything taken below M mode
    protected function void enter_trap(u64_t cause, u64_t tval);
      bit   is_interrupt;
      bit   delegated;
      u64_t vector;
      is_interrupt = cause[63];
      delegated = (priv != LEVEL_M) && (is_interrupt ? mideleg[cause[5:0]] : medeleg[cause[5:0]]);

      if (delegated) begin
        sepc = pc;
        scause = cause;
        stval = tval;
        mstatus[MSTATUS_SPIE] = mstatus[MSTATUS_SIE];
        mstatus[MSTATUS_SIE] = 1'b0;
        mstatus[MSTATUS_SPP] = (priv == LEVEL_S);
        priv = LEVEL_S;
        vector = stvec;
      end else begin
        mepc = pc;
        mcause = cause;
        mtval = tval;
        mstatus[MSTATUS_MPIE] = mstatus[MSTATUS_MIE];
        mstatus[MSTATUS_MIE] = 1'b0;
        mstatus[MSTATUS_MPP_LO+:2] = priv;
        priv = LEVEL_M;
        vector = mtvec;
      end

      // Vectored mode offsets interrupts only
      pc = {vector[63:2], 2'b00};
      if (vector[0] && is_interrupt) pc = pc + {cause[61:0], 2'b00};
    endfunction

    // Number of the highest-priority pending and enabled interrupt, or -1
    function int pending_interrupt();
      u64_t pending;
      u64_t to_machine;
      u64_t to_supervisor;
      u64_t candidates;
      int order[6] = '{IRQ_MEI, IRQ_MSI, IRQ_MTI, IRQ_SEI, IRQ_SSI, IRQ_STI};
      pending = read_mip() & mie;
      to_machine = pending & ~mideleg;
      to_supervisor = pending & mideleg;
      if (priv == LEVEL_M && !mstatus[MSTATUS_MIE]) to_machine = '0;
      if (priv == LEVEL_M || (priv == LEVEL_S && !mstatus[MSTATUS_SIE])) to_supervisor = '0;
      candidates = (to_machine != 0) ? to_machine : to_supervisor;
      foreach (order[i]) begin
        if (candidates[order[i]]) return order[i];
      end
      return -1;
    endfunction

    // Take the highest-priority pending and enabled interrupt, if any
    function bit take_interrupt(output fl_commit_t rec);
      int number;
      rec = '0;
      number = pending_interrupt();
      if (number < 0) return 0;
      rec.pc = pc;
      rec.trap = 1;
      rec.cause = INTERRUPT_FLAG | u64_t'(number);
      enter_trap(rec.cause, '0);
      rec.next_pc = pc;
      return 1;
    endfunction

    // Execution helpers
    protected function void raise(u64_t cause, u64_t tval);
      if (exc) return;
      exc = 1;
      exc_cause = cause;
      exc_tval = tval;
    endfunction

    protected function void illegal();
      raise(EXC_ILLEGAL, u64_t'(raw));
    endfunction

    protected function void write_rd(logic [4:0] rd, u64_t value);
      wb_rd = rd;
      wb_value = value;
    endfunction

    // Queue a store to the bytes that the access in progress has mapped
    protected function void queue_store(int unsigned size, u64_t data);
      st_valid = 1;
      st_paddr = access_paddr;
      st_addr  = access_paddr[0];
      st_size  = size;
      st_data  = (size == 8) ? data : data & ((64'd1 << (size * 8)) - 1);
    endfunction

    // Sv39 translation of one data address, with MPRV applied. The front end
    // fetches without translation, so instruction fetch is never translated.
    protected function bit translate(u64_t vaddr, bit is_store, output u64_t paddr);
      level_e mode;
      u64_t   table_addr;
      u64_t   pte;
      paddr = vaddr;
      mode  = (priv == LEVEL_M && mstatus[MSTATUS_MPRV]) ? level_e'(mstatus[MSTATUS_MPP_LO+:2]) :
          priv;
      if (satp[63:60] != SATP_MODE_SV39 || mode == LEVEL_M) return 1;
      if (!canonical_sv39(vaddr)) return 0;
      table_addr = {20'd0, satp[43:0]} << PAGE_SHIFT;
      for (int level = 2; level >= 0; level--) begin
        pte = read_mem(table_addr + (vpn_index(vaddr, level) << 3), 8);
        if (pte_invalid(pte)) return 0;
        if (pte_leaf(pte)) begin
          if (!pte_allows(pte, level, is_store, mode, mstatus[MSTATUS_SUM], mstatus[MSTATUS_MXR]))
            return 0;
          paddr = pte_paddr(pte, level, vaddr);
          return 1;
        end
        table_addr = pte_table(pte);
      end
      return 0;
    endfunction

    // Translate every byte of a data access into access_paddr, once per page,
    // and raise a page fault at the access address if a page fails
    protected function bit map_access(u64_t vaddr, int unsigned size, bit is_store);
      u64_t byte_vaddr;
      u64_t page_vaddr;
      u64_t page_paddr;
      for (int unsigned i = 0; i < size; i++) begin
        byte_vaddr = vaddr + u64_t'(i);
        if (i == 0 || byte_vaddr[PAGE_SHIFT-1:0] == 0) begin
          page_vaddr = byte_vaddr;
          if (!translate(byte_vaddr, is_store, page_paddr)) begin
            raise(is_store ? EXC_STORE_PAGE : EXC_LOAD_PAGE, vaddr);
            return 0;
          end
        end
        access_paddr[i] = page_paddr + (byte_vaddr - page_vaddr);
      end
      return 1;
    endfunction

    protected function u64_t read_mapped(int unsigned size);
      u64_t value;
      value = '0;
      for (int unsigned i = 0; i < size; i++) value[i*8+:8] = read_byte(access_paddr[i]);
      return value;
    endfunction

    // Raise the armed fault if it matches this access
    protected function bit data_fault(bit is_store, u64_t addr);
      bit match;
      if (!fault_armed) return 0;
      match = is_store ? (fault_cause == EXC_STORE_PAGE || fault_cause == EXC_STORE_ACCESS) :
          (fault_cause == EXC_LOAD_PAGE || fault_cause == EXC_LOAD_ACCESS);
      if (!match) return 0;
      raise(fault_cause, fault_use_tval ? fault_tval : addr);
      return 1;
    endfunction

    // Register-register operations
    protected function void exec_op(u32_t insn, u64_t a, u64_t b);
      logic [4:0] rd;
      logic [5:0] sh;
      logic [9:0] funct;
      rd = insn[11:7];
      sh = b[5:0];
      funct = {insn[31:25], insn[14:12]};
      case (funct)
        {7'b0000000, 3'b000} : write_rd(rd, a + b);
        {7'b0100000, 3'b000} : write_rd(rd, a - b);
        {7'b0000000, 3'b001} : write_rd(rd, a << sh);
        {7'b0000000, 3'b010} : write_rd(rd, u64_t'($signed(a) < $signed(b)));
        {7'b0000000, 3'b011} : write_rd(rd, u64_t'(a < b));
        {7'b0000000, 3'b100} : write_rd(rd, a ^ b);
        {7'b0000000, 3'b101} : write_rd(rd, a >> sh);
        {7'b0100000, 3'b101} : write_rd(rd, u64_t'($signed(a) >>> sh));
        {7'b0000000, 3'b110} : write_rd(rd, a | b);
        {7'b0000000, 3'b111} : write_rd(rd, a & b);
        {7'b0100000, 3'b111} : write_rd(rd, a & ~b);
        {7'b0100000, 3'b110} : write_rd(rd, a | ~b);
        {7'b0100000, 3'b100} : write_rd(rd, ~(a ^ b));
        {7'b0010000, 3'b010} : write_rd(rd, (a << 1) + b);
        {7'b0010000, 3'b100} : write_rd(rd, (a << 2) + b);
        {7'b0010000, 3'b110} : write_rd(rd, (a << 3) + b);
        {7'b0000101, 3'b100} : write_rd(rd, ($signed(a) < $signed(b)) ? a : b);
        {7'b0000101, 3'b101} : write_rd(rd, (a < b) ? a : b);
        {7'b0000101, 3'b110} : write_rd(rd, ($signed(a) > $signed(b)) ? a : b);
        {7'b0000101, 3'b111} : write_rd(rd, (a > b) ? a : b);
        {7'b0110000, 3'b001} : write_rd(rd, rotate_left(a, sh));
        {7'b0110000, 3'b101} : write_rd(rd, rotate_left(a, 6'(7'd64 - {1'b0, sh})));
        default: begin
          if (insn[31:25] == 7'b0000001) write_rd(rd, muldiv(insn[14:12], a, b));
          else illegal();
        end
      endcase
    endfunction

    protected function void exec_op32(u32_t insn, u64_t a, u64_t b);
      logic [4:0] rd;
      logic [4:0] sh;
      u64_t a_uw;
      logic [9:0] funct;
      rd = insn[11:7];
      sh = b[4:0];
      a_uw = {32'd0, a[31:0]};
      funct = {insn[31:25], insn[14:12]};
      case (funct)
        {7'b0000000, 3'b000} : write_rd(rd, sext32(a[31:0] + b[31:0]));
        {7'b0100000, 3'b000} : write_rd(rd, sext32(a[31:0] - b[31:0]));
        {7'b0000000, 3'b001} : write_rd(rd, sext32(a[31:0] << sh));
        {7'b0000000, 3'b101} : write_rd(rd, sext32(a[31:0] >> sh));
        {7'b0100000, 3'b101} : write_rd(rd, sext32($signed(a[31:0]) >>> sh));
        {
          7'b0000001, 3'b000
        }, {
          7'b0000001, 3'b100
        }, {
          7'b0000001, 3'b101
        }, {
          7'b0000001, 3'b110
        }, {
          7'b0000001, 3'b111
        } :
        write_rd(rd, muldiv_word(insn[14:12], a, b));
        {7'b0000100, 3'b000} : write_rd(rd, a_uw + b);
        {7'b0010000, 3'b010} : write_rd(rd, (a_uw << 1) + b);
        {7'b0010000, 3'b100} : write_rd(rd, (a_uw << 2) + b);
        {7'b0010000, 3'b110} : write_rd(rd, (a_uw << 3) + b);
        {7'b0110000, 3'b001} : write_rd(rd, rotate_left_word(a, sh));
        {7'b0110000, 3'b101} : write_rd(rd, rotate_left_word(a, 5'(6'd32 - {1'b0, sh})));
        {
          7'b0000100, 3'b100
        } : begin
          if (insn[24:20] == 0) write_rd(rd, {48'd0, a[15:0]});
          else illegal();
        end
        default: illegal();
      endcase
    endfunction

    // Register-immediate operations
    protected function void exec_op_imm(u32_t insn, u64_t a);
      logic [4:0] rd;
      u64_t imm;
      logic [5:0] sh;
      rd  = insn[11:7];
      imm = {{52{insn[31]}}, insn[31:20]};
      sh  = insn[25:20];
      case (insn[14:12])
        3'b000: write_rd(rd, a + imm);
        3'b010: write_rd(rd, u64_t'($signed(a) < $signed(imm)));
        3'b011: write_rd(rd, u64_t'(a < imm));
        3'b100: write_rd(rd, a ^ imm);
        3'b110: write_rd(rd, a | imm);
        3'b111: write_rd(rd, a & imm);
        3'b001: begin
          if (insn[31:26] == 6'b000000) write_rd(rd, a << sh);
          else begin
            case (insn[31:20])
              12'h600: write_rd(rd, count_leading_zeros(a, 64));
              12'h601: write_rd(rd, count_trailing_zeros(a, 64));
              12'h602: write_rd(rd, count_ones(a, 64));
              12'h604: write_rd(rd, sext_bytes(a, 1));
              12'h605: write_rd(rd, sext_bytes(a, 2));
              default: illegal();
            endcase
          end
        end
        default: begin
          case (insn[31:26])
            6'b000000: write_rd(rd, a >> sh);
            6'b010000: write_rd(rd, u64_t'($signed(a) >>> sh));
            6'b011000: write_rd(rd, rotate_left(a, 6'(7'd64 - {1'b0, sh})));
            default: begin
              if (insn[31:20] == 12'h287) begin
                u64_t combined;
                for (int i = 0; i < 8; i++) combined[i*8+:8] = (a[i*8+:8] != 0) ? 8'hFF : 8'h00;
                write_rd(rd, combined);
              end else if (insn[31:20] == 12'h6B8) begin
                u64_t reversed;
                for (int i = 0; i < 8; i++) reversed[i*8+:8] = a[(7-i)*8+:8];
                write_rd(rd, reversed);
              end else begin
                illegal();
              end
            end
          endcase
        end
      endcase
    endfunction

    protected function void exec_op_imm32(u32_t insn, u64_t a);
      logic [4:0] rd;
      logic [4:0] sh;
      rd = insn[11:7];
      sh = insn[24:20];
      case (insn[14:12])
        3'b000:  write_rd(rd, sext32(a[31:0] + {{20{insn[31]}}, insn[31:20]}));
        3'b001: begin
          if (insn[31:25] == 7'b0000000) write_rd(rd, sext32(a[31:0] << sh));
          else if (insn[31:26] == 6'b000010) write_rd(rd, {32'd0, a[31:0]} << insn[25:20]);
          else if (insn[31:20] == 12'h600) write_rd(rd, count_leading_zeros(a, 32));
          else if (insn[31:20] == 12'h601) write_rd(rd, count_trailing_zeros(a, 32));
          else if (insn[31:20] == 12'h602) write_rd(rd, count_ones(a, 32));
          else illegal();
        end
        3'b101: begin
          case (insn[31:25])
            7'b0000000: write_rd(rd, sext32(a[31:0] >> sh));
            7'b0100000: write_rd(rd, sext32($signed(a[31:0]) >>> sh));
            7'b0110000: write_rd(rd, rotate_left_word(a, 5'(6'd32 - {1'b0, sh})));
            default: illegal();
          endcase
        end
        default: illegal();
      endcase
    endfunction

    // Atomics
    protected function void exec_amo(u32_t insn, u64_t a, u64_t b);
      logic [4:0] funct5;
      int unsigned size;
      u64_t value;
      funct5 = insn[31:27];
      if (insn[14:12] != 3'b010 && insn[14:12] != 3'b011) begin
        illegal();
        return;
      end
      size = insn[12] ? 8 : 4;
      if (!(funct5 inside {5'b00010, 5'b00011, 5'b00001, 5'b00000, 5'b00100, 5'b01100, 5'b01000,
                           5'b10000, 5'b10100, 5'b11000, 5'b11100}) ||
          (funct5 == 5'b00010 && insn[24:20] != 0)) begin
        illegal();
        return;
      end

      // Misaligned atomics trap, unlike plain loads and stores
      if ((a & (u64_t'(size) - 64'd1)) != 0) begin
        raise((funct5 == 5'b00010) ? EXC_LOAD_MISALIGNED : EXC_STORE_MISALIGNED, a);
        return;
      end
      if (data_fault(funct5 != 5'b00010, a)) return;
      if (!map_access(a, size, funct5 != 5'b00010)) return;

      case (funct5)
        5'b00010: begin
          write_rd(insn[11:7], sext_bytes(read_mapped(size), size));
          resv_valid = 1;
          resv_word  = access_paddr[0] >> 3;
        end
        5'b00011: begin
          if (resv_valid && resv_word == access_paddr[0] >> 3) begin
            queue_store(size, b);
            write_rd(insn[11:7], 64'd0);
          end else begin
            write_rd(insn[11:7], 64'd1);
          end
          resv_valid = 0;
        end
        default: begin
          value = sext_bytes(read_mapped(size), size);
          queue_store(size, amo_result(funct5, value, sext_bytes(b, size)));
          write_rd(insn[11:7], value);
        end
      endcase
    endfunction

    // Privileged instructions and CSR access
    protected function void exec_system(u32_t insn, u64_t a);
      logic [11:0] addr;
      logic [2:0] funct3;
      u64_t operand;
      u64_t old;
      u64_t base;
      bit writes;
      funct3 = insn[14:12];
      addr   = insn[31:20];
      if (funct3 == 3'b000) begin
        if (insn == 32'h0000_0073) raise(EXC_ECALL_U + u64_t'(priv), '0);
        else if (insn == 32'h0010_0073) raise(EXC_BREAKPOINT, pc);
        else if (insn == 32'h3020_0073) begin
          if (priv != LEVEL_M) illegal();
          else begin
            priv = level_e'(mstatus[MSTATUS_MPP_LO+:2]);
            mstatus[MSTATUS_MIE] = mstatus[MSTATUS_MPIE];
            mstatus[MSTATUS_MPIE] = 1'b1;
            mstatus[MSTATUS_MPP_LO+:2] = LEVEL_U;
            if (priv != LEVEL_M) mstatus[MSTATUS_MPRV] = 1'b0;
            next_pc = mepc;
          end
        end else if (insn == 32'h1020_0073) begin
          if (priv == LEVEL_U || (priv == LEVEL_S && mstatus[MSTATUS_TSR])) illegal();
          else begin
            priv = mstatus[MSTATUS_SPP] ? LEVEL_S : LEVEL_U;
            mstatus[MSTATUS_SIE] = mstatus[MSTATUS_SPIE];
            mstatus[MSTATUS_SPIE] = 1'b1;
            mstatus[MSTATUS_SPP] = 1'b0;
            mstatus[MSTATUS_MPRV] = 1'b0;
            next_pc = sepc;
          end
        end else if (insn == 32'h1050_0073) begin
          if (priv == LEVEL_U || (priv == LEVEL_S && mstatus[MSTATUS_TW])) illegal();
        end else if (insn[31:25] == 7'b0001001 && insn[11:7] == 0) begin
          if (priv == LEVEL_U || (priv == LEVEL_S && mstatus[MSTATUS_TVM])) illegal();
        end else begin
          illegal();
        end
        return;
      end
      if (funct3 == 3'b100) begin
        illegal();
        return;
      end

      // CSR read, then write unless the form only reads
      operand = funct3[2] ? u64_t'(insn[19:15]) : a;
      writes  = (funct3[1:0] == 2'b01) || (insn[19:15] != 0);
      if (!csr_allowed(addr, writes)) begin
        illegal();
        return;
      end
      old = csr_read(addr);
      base = old;

      // A set or clear of mip works on the software SEIP bit, not the line
      if (addr == CSR_MIP) base[IRQ_SEI] = mip_soft[IRQ_SEI];
      if (writes) begin
        case (funct3[1:0])
          2'b01:   csr_write(addr, operand);
          2'b10:   csr_write(addr, base | operand);
          default: csr_write(addr, base & ~operand);
        endcase
      end
      write_rd(insn[11:7], old);
    endfunction

    // Decode and execute one expanded instruction
    protected function void execute(u32_t insn);
      logic [2:0] funct3;
      logic [4:0] rd;
      u64_t a;
      u64_t b;
      u64_t imm_i;
      u64_t imm_s;
      u64_t imm_b;
      u64_t imm_u;
      u64_t imm_j;
      u64_t addr;
      int unsigned size;
      bit taken;
      funct3 = insn[14:12];
      rd = insn[11:7];
      a = x[insn[19:15]];
      b = x[insn[24:20]];
      imm_i = {{52{insn[31]}}, insn[31:20]};
      imm_s = {{52{insn[31]}}, insn[31:25], insn[11:7]};
      imm_b = {{52{insn[31]}}, insn[7], insn[30:25], insn[11:8], 1'b0};
      imm_u = {{32{insn[31]}}, insn[31:12], 12'd0};
      imm_j = {{44{insn[31]}}, insn[19:12], insn[20], insn[30:21], 1'b0};
      if (insn[1:0] != 2'b11) begin
        illegal();
        return;
      end

      case (insn[6:0])
        OPC_LUI: write_rd(rd, imm_u);
        OPC_AUIPC: write_rd(rd, pc + imm_u);
        OPC_JAL: begin
          write_rd(rd, next_pc);
          next_pc = pc + imm_j;
        end
        OPC_JALR: begin
          if (funct3 != 0) illegal();
          else begin
            write_rd(rd, next_pc);
            next_pc = (a + imm_i) & ~64'h1;
          end
        end
        OPC_BRANCH: begin
          case (funct3)
            3'b000: taken = (a == b);
            3'b001: taken = (a != b);
            3'b100: taken = ($signed(a) < $signed(b));
            3'b101: taken = ($signed(a) >= $signed(b));
            3'b110: taken = (a < b);
            3'b111: taken = (a >= b);
            default: begin
              illegal();
              return;
            end
          endcase
          if (taken) next_pc = pc + imm_b;
        end
        OPC_LOAD: begin
          if (funct3 == 3'b111) begin
            illegal();
            return;
          end
          addr = a + imm_i;
          size = 1 << funct3[1:0];
          if (data_fault(0, addr) || !map_access(addr, size, 0)) return;
          write_rd(rd, funct3[2] ? read_mapped(size) : sext_bytes(read_mapped(size), size));
        end
        OPC_STORE: begin
          if (funct3[2]) begin
            illegal();
            return;
          end
          addr = a + imm_s;
          size = 1 << funct3[1:0];
          if (data_fault(1, addr) || !map_access(addr, size, 1)) return;
          queue_store(size, b);
        end
        OPC_OP_IMM: exec_op_imm(insn, a);
        OPC_OP_IMM32: exec_op_imm32(insn, a);
        OPC_OP: exec_op(insn, a, b);
        OPC_OP32: exec_op32(insn, a, b);
        OPC_AMO: exec_amo(insn, a, b);
        OPC_SYSTEM: exec_system(insn, a);
        OPC_MISC_MEM: if (funct3 != 3'b000 && funct3 != 3'b001) illegal();
        default: illegal();
      endcase
    endfunction

    // Execute one instruction and retire it or take its exception
    function fl_commit_t step();
      fl_commit_t rec;
      u64_t half;
      u64_t fetched;
      logic [31:0] inhibit_before;
      rec = '0;
      rec.pc = pc;

      // A write to mcountinhibit applies from the next instruction on
      inhibit_before = mcountinhibit;
      exc = 0;
      wb_rd = '0;
      wb_value = '0;
      st_valid = 0;
      cycle_written = 0;
      instret_written = 0;
      raw = '0;
      decoded = '0;
      is_compressed = 0;

      // Fetch and expand
      if (fault_armed && (fault_cause == EXC_FETCH_PAGE || fault_cause == EXC_FETCH_ACCESS)) begin
        raise(fault_cause, fault_use_tval ? fault_tval : pc);
      end else begin
        half = read_mem(pc, 2);
        is_compressed = (half[1:0] != 2'b11);
        if (is_compressed) begin
          raw = {16'd0, half[15:0]};
          decoded = expand_rvc(half[15:0]);
          if (decoded == 0) decoded = raw;
          next_pc = pc + 64'd2;
        end else begin
          fetched = read_mem(pc, 4);
          raw = fetched[31:0];
          decoded = raw;
          next_pc = pc + 64'd4;
        end
        execute(decoded);
      end
      fault_armed = 0;
      rec.insn = raw;
      rec.expanded = decoded;
      rec.compressed = is_compressed;

      if (exc) begin
        rec.trap  = 1;
        rec.cause = exc_cause;
        rec.tval  = exc_tval;
        enter_trap(exc_cause, exc_tval);
      end else begin
        if (wb_rd != 0) begin
          x[wb_rd] = wb_value;
          rec.rd = wb_rd;
          rec.rd_value = wb_value;
        end

        // A committed store ends an overlapping reservation
        if (st_valid) begin
          for (int unsigned i = 0; i < st_size; i++) begin
            write_byte(st_paddr[i], st_data[i*8+:8]);
            if (st_paddr[i] >> 3 == resv_word) resv_valid = 0;
          end
          rec.store = 1;
          rec.store_addr = st_addr;
          rec.store_data = st_data;
          rec.store_mask = 8'((32'd1 << st_size) - 32'd1);
        end
        pc = next_pc;
        if (!instret_written && !inhibit_before[COUNTER_IR]) minstret++;
      end
      if (!cycle_written && !inhibit_before[COUNTER_CY]) mcycle++;
      rec.next_pc = pc;
      return rec;
    endfunction

  endclass

endpackage
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
