// Fleecy-OoO shared types

package fl_pkg;

  // Fixed widths
  localparam int XLEN = 64;
  localparam int WORD_W = 32;
  localparam int PADDR_W = 56;
  localparam int INSN_W = 32;
  localparam int FETCH_WIDTH = 8;
  localparam int RENAME_WIDTH = 8;
  localparam int COMMIT_WIDTH = 8;
  localparam int NUM_CLUSTERS = 4;
  localparam int CLUSTER_W = 2;
  localparam int ARCH_REGS = 32;
  localparam int AREG_W = 5;
  localparam int SLOT_W = 3;
  localparam int COUNT_W = 4;
  localparam int CLUSTER_GROUP_LIMIT = 4;
  localparam int RESULTS_PER_CLUSTER = 3;
  localparam int ALU_PORTS = 2;
  localparam int READ_LANES = 4;
  localparam int DIST_W = 3;
  localparam int CAUSE_W = 6;
  localparam int CSR_ADDR_W = 12;
  localparam int MUL_STAGES = 3;
  localparam int REGFILE_SLICE_W = 16;

  // Sizes with their defaults and tested ranges
  localparam int SUBSET_SIZE_DEFAULT = 88;
  localparam int SUBSET_SIZE_MIN = 40;
  localparam int SUBSET_SIZE_MAX = 128;
  localparam int PREG_IDX_W = 7;
  localparam int PREG_W = CLUSTER_W + PREG_IDX_W;

  localparam int ROB_DEPTH = 224;
  localparam int ROB_BANKS = 8;
  localparam int ROB_ROWS = ROB_DEPTH / ROB_BANKS;
  localparam int ROB_IDX_W = 8;
  localparam int ROB_COUNT_W = ROB_IDX_W + 1;
  localparam int ROB_BANK_W = $clog2(ROB_BANKS);
  localparam int ROB_ROW_W = ROB_IDX_W - ROB_BANK_W;

  localparam int SCHED_DEPTH_DEFAULT = 28;
  localparam int SCHED_DEPTH_MIN = 8;
  localparam int SCHED_DEPTH_MAX = 32;
  localparam int SCHED_COUNT_W = 6;

  localparam int LSQ_IDX_W = 6;
  localparam int LSQ_COUNT_W = LSQ_IDX_W + 1;

  localparam int LQ_DEPTH_DEFAULT = 64;
  localparam int LQ_DEPTH_MIN = 16;
  localparam int LQ_DEPTH_MAX = 64;
  localparam int LQ_IDX_W = LSQ_IDX_W;

  localparam int SQ_DEPTH_DEFAULT = 48;
  localparam int SQ_DEPTH_MIN = 12;
  localparam int SQ_DEPTH_MAX = 48;
  localparam int SQ_IDX_W = LSQ_IDX_W;

  localparam int NUM_CHECKPOINTS_DEFAULT = 16;
  localparam int NUM_CHECKPOINTS_MIN = 2;
  localparam int MAX_CHECKPOINTS = 16;
  localparam int CKPT_W = 4;

  localparam int DQ_DEPTH = 32;
  localparam int UNBALANCE_WINDOW = 128;

  // Cache and DTLB ports
  localparam int DC_LANES = 4;
  localparam int DC_TAGS = 16;
  localparam int DC_TAG_W = 4;
  localparam int DC_BYTES = 8;
  localparam int ASID_W = 16;
  localparam int ROOT_PPN_W = 44;

  // Result ports of a cluster, in tag order
  localparam int PORT_ALU0 = 0;
  localparam int PORT_ALU1 = 1;
  localparam int PORT_LOAD = 2;

  // Basic types
  typedef logic [XLEN-1:0] xlen_t;
  typedef logic [INSN_W-1:0] insn_t;
  typedef logic [CLUSTER_W-1:0] cluster_t;
  typedef logic [AREG_W-1:0] areg_t;
  typedef logic [ARCH_REGS-1:0] areg_mask_t;
  typedef logic [MAX_CHECKPOINTS-1:0] bmask_t;
  typedef logic [CKPT_W-1:0] ckpt_id_t;
  typedef logic [CAUSE_W-1:0] cause_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [DIST_W-1:0] dist_t;

  typedef struct packed {
    cluster_t subset;
    logic [PREG_IDX_W-1:0] index;
  } preg_t;

  typedef logic [CLUSTER_GROUP_LIMIT-1:0][PREG_IDX_W-1:0] window_t;

  typedef struct packed {
    logic wrap;
    logic [ROB_IDX_W-1:0] index;
  } rob_id_t;

  // Load and store queue positions share one pointer shape
  typedef struct packed {
    logic wrap;
    logic [LSQ_IDX_W-1:0] index;
  } lsq_id_t;

  typedef lsq_id_t lq_id_t;
  typedef lsq_id_t sq_id_t;
  typedef logic [LSQ_COUNT_W-1:0] lsq_count_t;

  // Micro-op class
  typedef enum logic [3:0] {
    UC_ALU,
    UC_BRANCH,
    UC_JUMP,
    UC_MUL,
    UC_DIV,
    UC_LOAD,
    UC_STORE,
    UC_AMO,
    UC_LR,
    UC_SC,
    UC_STDATA,
    UC_CSR,
    UC_SYSTEM
  } uop_class_e;

  // Operation within a class
  typedef enum logic [6:0] {
    // RV64I arithmetic and logic
    OP_ADD,
    OP_SUB,
    OP_SLL,
    OP_SLT,
    OP_SLTU,
    OP_XOR,
    OP_SRL,
    OP_SRA,
    OP_OR,
    OP_AND,
    OP_ADDW,
    OP_SUBW,
    OP_SLLW,
    OP_SRLW,
    OP_SRAW,
    OP_AUIPC,
    // Zba
    OP_SH1ADD,
    OP_SH2ADD,
    OP_SH3ADD,
    OP_ADD_UW,
    OP_SH1ADD_UW,
    OP_SH2ADD_UW,
    OP_SH3ADD_UW,
    OP_SLLI_UW,
    // Zbb
    OP_ANDN,
    OP_ORN,
    OP_XNOR,
    OP_CLZ,
    OP_CLZW,
    OP_CTZ,
    OP_CTZW,
    OP_CPOP,
    OP_CPOPW,
    OP_MAX,
    OP_MAXU,
    OP_MIN,
    OP_MINU,
    OP_SEXT_B,
    OP_SEXT_H,
    OP_ZEXT_H,
    OP_ROL,
    OP_ROLW,
    OP_ROR,
    OP_RORW,
    OP_ORC_B,
    OP_REV8,
    // Branches and jumps
    OP_BEQ,
    OP_BNE,
    OP_BLT,
    OP_BGE,
    OP_BLTU,
    OP_BGEU,
    OP_JAL,
    OP_JALR,
    // Multiply
    OP_MUL,
    OP_MULH,
    OP_MULHSU,
    OP_MULHU,
    OP_MULW,
    // Divide
    OP_DIV,
    OP_DIVU,
    OP_REM,
    OP_REMU,
    OP_DIVW,
    OP_DIVUW,
    OP_REMW,
    OP_REMUW,
    // Memory, with size and sign in mem_size and mem_unsigned
    OP_LOAD,
    OP_STORE,
    OP_LR,
    OP_SC,
    OP_STDATA,
    OP_AMOSWAP,
    OP_AMOADD,
    OP_AMOXOR,
    OP_AMOAND,
    OP_AMOOR,
    OP_AMOMIN,
    OP_AMOMAX,
    OP_AMOMINU,
    OP_AMOMAXU,
    // Zicsr
    OP_CSRRW,
    OP_CSRRS,
    OP_CSRRC,
    OP_CSRRWI,
    OP_CSRRSI,
    OP_CSRRCI,
    // System
    OP_ECALL,
    OP_EBREAK,
    OP_MRET,
    OP_SRET,
    OP_WFI,
    OP_FENCE,
    OP_FENCE_I,
    OP_SFENCE_VMA,
    OP_ILLEGAL,
    OP_FETCH_FAULT,
    OP_NOP
  } op_e;

  // Source arrangement, fixed by decode
  typedef enum logic [1:0] {
    FORM_NONE,
    FORM_ONE,
    FORM_COMMUTE,
    FORM_FIXED
  } form_e;

  // Access size
  typedef enum logic [1:0] {
    SIZE_B,
    SIZE_H,
    SIZE_W,
    SIZE_D
  } mem_size_e;

  // Exception causes
  localparam cause_t CAUSE_MISALIGNED_FETCH = 6'd0;
  localparam cause_t CAUSE_FETCH_ACCESS = 6'd1;
  localparam cause_t CAUSE_ILLEGAL_INSN = 6'd2;
  localparam cause_t CAUSE_BREAKPOINT = 6'd3;
  localparam cause_t CAUSE_LOAD_MISALIGNED = 6'd4;
  localparam cause_t CAUSE_LOAD_ACCESS = 6'd5;
  localparam cause_t CAUSE_STORE_MISALIGNED = 6'd6;
  localparam cause_t CAUSE_STORE_ACCESS = 6'd7;
  localparam cause_t CAUSE_ECALL_U = 6'd8;
  localparam cause_t CAUSE_ECALL_S = 6'd9;
  localparam cause_t CAUSE_ECALL_M = 6'd11;
  localparam cause_t CAUSE_FETCH_PAGE = 6'd12;
  localparam cause_t CAUSE_LOAD_PAGE = 6'd13;
  localparam cause_t CAUSE_STORE_PAGE = 6'd15;

  // Micro-op, filled in stage by stage. After steering, src1 is read on
  // the first-operand lanes and src2 on the second-operand lanes, and swap
  // tells execute to exchange them back into rs1 and rs2 order.
  typedef struct packed {
    // Fetch and decode
    xlen_t pc;
    insn_t word;
    logic compressed;
    xlen_t pred_npc;
    uop_class_e cls;
    op_e op;
    mem_size_e mem_size;
    logic mem_unsigned;
    logic aq;
    logic rl;
    form_e form;
    logic src1_valid;
    areg_t src1;
    dist_t src1_dist;
    logic src2_valid;
    areg_t src2;
    dist_t src2_dist;
    logic use_imm;
    logic [31:0] imm;
    logic rd_valid;
    areg_t rd;
    logic first;
    logic last;
    logic must_be_oldest;
    logic needs_ckpt;
    logic exc_valid;
    cause_t exc_cause;
    // Steering
    cluster_t cluster;
    logic swap;
    // Rename
    preg_t psrc1;
    preg_t psrc2;
    logic src1_ready;
    logic src2_ready;
    preg_t prd;
    preg_t old_prd;
    rob_id_t rob_id;
    bmask_t bmask;
    ckpt_id_t ckpt;
    lq_id_t lq_id;
    sq_id_t sq_id;
  } uop_t;

  // Count the leading micro-op bits, up to exc_cause, that decode fills
  function automatic int uop_decoded_width();
    uop_t probe;
    probe = '0;
    probe.exc_cause = '1;
    for (int b = 0; b < $bits(uop_t); b++) begin
      if (probe[b]) begin
        return $bits(uop_t) - b;
      end
    end
    return $bits(uop_t);
  endfunction

  localparam int UOP_DECODED_W = uop_decoded_width();

  // Keep the fields that decode fills and clear the steering and rename fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic uop_t uop_decoded(uop_t uop);
    return {uop[$bits(uop_t)-1-:UOP_DECODED_W], ($bits(uop_t) - UOP_DECODED_W)'(0)};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Bundle slot from the front end
  typedef struct packed {
    logic   valid;
    xlen_t  pc;
    insn_t  word;
    logic   compressed;
    xlen_t  pred_npc;
    logic   fault;
    cause_t fault_cause;
  } fetch_slot_t;

  // Redirect kinds
  typedef enum logic [2:0] {
    REDIRECT_MISPREDICT,
    REDIRECT_TRAP,
    REDIRECT_XRET,
    REDIRECT_REPLAY,
    REDIRECT_SERIALIZE
  } redirect_kind_e;

  // Wakeup tag broadcast
  typedef struct packed {
    logic  valid;
    preg_t tag;
  } wakeup_t;

  // Register write, also the bypass source
  typedef struct packed {
    logic  valid;
    preg_t prd;
    xlen_t value;
  } result_t;

  // Register write destination, sent one cycle ahead of its result
  typedef struct packed {
    logic  valid;
    preg_t prd;
  } write_dest_t;

  // Completion of a micro-op towards the ROB. A replay marks an entry, complete or
  // not, that must be fetched again when it reaches commit.
  typedef struct packed {
    logic valid;
    rob_id_t rob_id;
    logic exc_valid;
    cause_t exc_cause;
    xlen_t tval;
    logic replay;
  } complete_t;

  // Branch resolution from a branch unit
  typedef struct packed {
    logic valid;
    rob_id_t rob_id;
    ckpt_id_t ckpt;
    logic mispredict;
    xlen_t target;
  } resolve_t;

  // Branch broadcast to every queue. Correct branches clear their mask bits
  // everywhere, and a mispredicted one kills every micro-op that carries its
  // bit. The tails are the positions just after the mispredicted branch.
  typedef struct packed {
    bmask_t clear;
    logic kill;
    ckpt_id_t kill_id;
    rob_id_t rob_id;
    lq_id_t lq_tail;
    sq_id_t sq_tail;
  } branch_bcast_t;

  // Redirect decided at commit: trap, xRET, replay or serialization
  typedef struct packed {
    logic valid;
    redirect_kind_e kind;
    xlen_t pc;
  } commit_redirect_t;

  // Committed micro-op towards rename, the free lists and the LSU. Load and
  // store say that the micro-op held an LQ or SQ entry.
  typedef struct packed {
    logic  valid;
    logic  rd_valid;
    areg_t rd;
    preg_t prd;
    preg_t old_prd;
    logic  load;
    logic  store;
  } commit_reg_t;

  // Issued micro-op, as the scheduler hands it to its cluster in RR
  typedef struct packed {
    logic valid;
    uop_class_e cls;
    op_e op;
    mem_size_e mem_size;
    logic mem_unsigned;
    logic swap;
    logic use_imm;
    logic [31:0] imm;
    logic src1_valid;
    preg_t psrc1;
    logic src1_lane;
    logic src2_valid;
    preg_t psrc2;
    logic src2_lane;
    logic rd_valid;
    preg_t prd;
    rob_id_t rob_id;
    bmask_t bmask;
    ckpt_id_t ckpt;
    lq_id_t lq_id;
    sq_id_t sq_id;
  } issue_t;

  // Scheduler entry payload. The PC and predicted next PC are read by checkpoint in RR,
  // and the read lanes come from select.
  typedef struct packed {
    uop_class_e cls;
    op_e op;
    mem_size_e mem_size;
    logic mem_unsigned;
    logic swap;
    logic use_imm;
    logic [31:0] imm;
    logic src1_valid;
    preg_t psrc1;
    logic src2_valid;
    preg_t psrc2;
    logic rd_valid;
    preg_t prd;
    rob_id_t rob_id;
    bmask_t bmask;
    ckpt_id_t ckpt;
    lq_id_t lq_id;
    sq_id_t sq_id;
  } sched_payload_t;

  // Payload bit slices
  // The branch mask has a slice of its own, the only one that clears, and the other fields
  // share equal slices. The checkpoint and queue positions sit below the mask.
  localparam int SCHED_PAYLOAD_W = $bits(sched_payload_t);
  localparam int SCHED_BMASK_W = $bits(bmask_t);
  localparam int SCHED_BMASK_LOW = $bits(ckpt_id_t) + $bits(lq_id_t) + $bits(sq_id_t);
  localparam int SCHED_FIELDS_W = SCHED_PAYLOAD_W - SCHED_BMASK_W;
  localparam int SCHED_FIELD_SLICES = 3;
  localparam int SCHED_FIELD_SLICE_W = SCHED_FIELDS_W / SCHED_FIELD_SLICES;

  // PC of a branch, jump or AUIPC, kept by checkpoint and read by ALU 0 in RR
  typedef struct packed {
    xlen_t pc;
    xlen_t pred_npc;
    logic  compressed;
  } pc_entry_t;

  // Operands handed to the shared multiplier and divider in EX
  typedef struct packed {
    logic valid;
    op_e op;
    xlen_t rs1_value;
    xlen_t rs2_value;
    logic rd_valid;
    preg_t prd;
    rob_id_t rob_id;
    bmask_t bmask;
  } muldiv_req_t;

  // Multiplier or divider result on a cluster's ALU 1 port
  typedef struct packed {
    logic valid;
    logic rd_valid;
    preg_t prd;
    xlen_t value;
    rob_id_t rob_id;
  } muldiv_result_t;

  // Memory micro-op leaving address generation
  typedef struct packed {
    logic valid;
    uop_class_e cls;
    op_e op;
    mem_size_e mem_size;
    logic mem_unsigned;
    xlen_t vaddr;
    xlen_t data;
    logic rd_valid;
    preg_t prd;
    rob_id_t rob_id;
    bmask_t bmask;
    lq_id_t lq_id;
    sq_id_t sq_id;
  } agu_t;

  // Cache request and response
  typedef enum logic [2:0] {
    DC_LOAD,
    DC_STORE,
    DC_AMO,
    DC_LR,
    DC_SC
  } dc_op_e;

  typedef enum logic [3:0] {
    AMO_SWAP,
    AMO_ADD,
    AMO_XOR,
    AMO_AND,
    AMO_OR,
    AMO_MIN,
    AMO_MAX,
    AMO_MINU,
    AMO_MAXU
  } amo_op_e;

  typedef logic [DC_TAG_W-1:0] dc_tag_t;

  typedef struct packed {
    dc_op_e op;
    logic [PADDR_W-1:0] paddr;
    mem_size_e size;
    logic [DC_BYTES-1:0] mask;
    xlen_t data;
    amo_op_e amo;
    dc_tag_t tag;
  } dc_req_t;

  typedef struct packed {
    dc_tag_t tag;
    xlen_t data;
    logic error;
  } dc_resp_t;

  // DTLB lookup
  typedef enum logic [1:0] {
    ACCESS_LOAD,
    ACCESS_STORE,
    ACCESS_AMO
  } access_e;

  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_M = 2'd3
  } priv_e;

  typedef struct packed {
    xlen_t vaddr;
    access_e access;
    priv_e priv;
    logic sum;
    logic mxr;
    logic [3:0] satp_mode;
    logic [ASID_W-1:0] asid;
    logic [ROOT_PPN_W-1:0] root_ppn;
  } tlb_req_t;

  typedef struct packed {
    logic [PADDR_W-1:0] paddr;
    logic miss;
    logic page_fault;
    logic access_fault;
  } tlb_resp_t;

  typedef struct packed {
    logic valid;
    logic all_addr;
    logic all_asid;
    xlen_t vaddr;
    logic [ASID_W-1:0] asid;
  } tlb_flush_t;

  // Translation context of data accesses, MPRV already applied
  typedef struct packed {
    priv_e priv;
    logic sum;
    logic mxr;
    logic [3:0] satp_mode;
    logic [ASID_W-1:0] asid;
    logic [ROOT_PPN_W-1:0] root_ppn;
  } mem_ctx_t;

  // CSR access of a cluster's ALU 0: address in RR, read value in EX, and the
  // write operand from EX, which the CSR unit applies when the access commits
  typedef struct packed {
    logic valid;
    logic [CSR_ADDR_W-1:0] addr;
    op_e op;
    logic writes;
    rob_id_t rob_id;
  } csr_req_t;

  typedef struct packed {
    xlen_t value;
    logic  illegal;
  } csr_resp_t;

  typedef struct packed {
    logic valid;
    logic [CSR_ADDR_W-1:0] addr;
    op_e op;
    logic writes;
    xlen_t operand;
    rob_id_t rob_id;
  } csr_write_t;

  // Interrupt lines
  typedef struct packed {
    logic m_ext;
    logic m_timer;
    logic m_soft;
    logic s_ext;
  } irq_t;

  // Trace of one committed instruction
  typedef struct packed {
    logic valid;
    xlen_t pc;
    insn_t word;
    logic rd_valid;
    areg_t rd;
    preg_t prd;
    cluster_t cluster;
    logic trap;
    logic irq;
    cause_t cause;
  } trace_commit_t;

  // Trace of one register write
  typedef struct packed {
    logic  valid;
    preg_t prd;
    xlen_t value;
  } trace_write_t;

  // Extend the low word of a value
  function automatic xlen_t sext_word(xlen_t value);
    return {{(XLEN - WORD_W) {value[WORD_W-1]}}, value[WORD_W-1:0]};
  endfunction

  function automatic xlen_t zext_word(xlen_t value);
    return {{(XLEN - WORD_W) {1'b0}}, value[WORD_W-1:0]};
  endfunction

  // A branch broadcast or flush kills a micro-op with this mask
  function automatic logic bmask_killed(bmask_t mask, branch_bcast_t branch, logic flush);
    return flush || (branch.kill && mask[branch.kill_id]);
  endfunction

  // Correct branches clear their bits from every mask
  function automatic bmask_t bmask_cleared(bmask_t mask, branch_bcast_t branch);
    return mask & ~branch.clear;
  endfunction

  // Age order of two ROB pointers
  function automatic logic rob_older(rob_id_t a, rob_id_t b);
    return (a.wrap == b.wrap) ? (a.index < b.index) : (a.index > b.index);
  endfunction

  // Step a ROB pointer, flipping the wrap bit past the last entry
  function automatic rob_id_t rob_advance(rob_id_t id, count_t step);
    logic [ROB_IDX_W:0] position;
    rob_id_t result;
    position    = {1'b0, id.index} + (ROB_IDX_W + 1)'(step);
    result.wrap = id.wrap;
    if (position >= (ROB_IDX_W + 1)'(ROB_DEPTH)) begin
      position    = position - (ROB_IDX_W + 1)'(ROB_DEPTH);
      result.wrap = !id.wrap;
    end
    result.index = position[ROB_IDX_W-1:0];
    return result;
  endfunction

  // Count the ROB entries from one pointer to another
  function automatic logic [ROB_COUNT_W-1:0] rob_distance(rob_id_t from, rob_id_t to);
    logic [ROB_COUNT_W-1:0] to_position;
    to_position = {1'b0, to.index};
    if (from.wrap != to.wrap) begin
      to_position = to_position + ROB_COUNT_W'(ROB_DEPTH);
    end
    return to_position - {1'b0, from.index};
  endfunction

  // Step a load or store queue pointer of the given depth
  function automatic lsq_id_t lsq_advance(lsq_id_t id, count_t step, int depth);
    logic [LSQ_IDX_W:0] position;
    lsq_id_t result;
    position    = {1'b0, id.index} + (LSQ_IDX_W + 1)'(step);
    result.wrap = id.wrap;
    if (position >= (LSQ_IDX_W + 1)'(depth)) begin
      position    = position - (LSQ_IDX_W + 1)'(depth);
      result.wrap = !id.wrap;
    end
    result.index = position[LSQ_IDX_W-1:0];
    return result;
  endfunction

  // Count the queue entries from one pointer to another
  function automatic lsq_count_t lsq_distance(lsq_id_t from, lsq_id_t to, int depth);
    lsq_count_t to_position;
    to_position = {1'b0, to.index};
    if (from.wrap != to.wrap) begin
      to_position = to_position + LSQ_COUNT_W'(depth);
    end
    return to_position - {1'b0, from.index};
  endfunction

  // Step a ROB bank row, wrapping after the last
  function automatic logic [ROB_ROW_W-1:0] rob_next_row(logic [ROB_ROW_W-1:0] row);
    return (row == ROB_ROW_W'(ROB_ROWS - 1)) ? '0 : row + 1'b1;
  endfunction

  // Row of a bank's entry among the eight that start at a ROB index
  function automatic logic [ROB_ROW_W-1:0] rob_bank_row(logic [ROB_IDX_W-1:0] base,
                                                        logic [ROB_BANK_W-1:0] bank);
    return (bank < base[ROB_BANK_W-1:0]) ? rob_next_row(base[ROB_IDX_W-1:ROB_BANK_W]) :
        base[ROB_IDX_W-1:ROB_BANK_W];
  endfunction

  // Count the free-list ring slots from one pointer to another. The top bit counts laps, so it
  // tells a full ring from an empty one.
  function automatic logic [PREG_IDX_W:0] ring_distance(logic [PREG_IDX_W:0] from,
                                                        logic [PREG_IDX_W:0] to, int slots);
    int span;
    span = int'(to[PREG_IDX_W-1:0]) - int'(from[PREG_IDX_W-1:0]);
    if (from[PREG_IDX_W] != to[PREG_IDX_W]) begin
      span = span + slots;
    end
    return (PREG_IDX_W + 1)'(span);
  endfunction

  // Free-list ring slots for a subset size
  function automatic int ring_slots(int subset_size);
    return ((subset_size + RENAME_WIDTH - 1) / RENAME_WIDTH) * RENAME_WIDTH;
  endfunction

  // Architectural register's home subset after reset
  function automatic cluster_t reset_subset(areg_t areg);
    return cluster_t'(areg[CLUSTER_W-1:0]);
  endfunction

  // Physical register holding an architectural register after reset. x0
  // has no register, so subset 0 starts its seven residents at index 0.
  function automatic preg_t reset_preg(areg_t areg);
    preg_t preg;
    preg.subset = reset_subset(areg);
    preg.index  = PREG_IDX_W'(areg >> CLUSTER_W);
    if (preg.subset == '0) begin
      preg.index = preg.index - 1'b1;
    end
    return preg;
  endfunction

  // First free index of a subset after reset
  function automatic int reset_first_free(cluster_t subset);
    return (subset == '0) ? (ARCH_REGS / NUM_CLUSTERS) - 1 : ARCH_REGS / NUM_CLUSTERS;
  endfunction

endpackage
