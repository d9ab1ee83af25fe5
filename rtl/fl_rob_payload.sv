// Reorder buffer payload banks

module fl_rob_payload
  import fl_pkg::*;
#(
    localparam int BANK_W = $clog2(ROB_BANKS),
    localparam int ROW_W  = ROB_IDX_W - BANK_W
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic     [   ROB_BANKS-1:0]            i_write_valid,
    input  logic     [   ROB_BANKS-1:0][ROW_W-1:0] i_write_row,
    input  uop_t     [   ROB_BANKS-1:0]            i_write_uop,
    input  logic     [   ROB_BANKS-1:0]            i_write_trap,
    input  cause_t   [   ROB_BANKS-1:0]            i_write_cause,
    input  logic     [   ROB_IDX_W-1:0]            i_head,
    input  logic     [   ROB_BANKS-1:0]            i_retire,
    output xlen_t    [COMMIT_WIDTH-1:0]            o_head_pc,
    output insn_t    [COMMIT_WIDTH-1:0]            o_head_word,
    output logic     [COMMIT_WIDTH-1:0]            o_head_rd_valid,
    output areg_t    [COMMIT_WIDTH-1:0]            o_head_rd,
    output preg_t    [COMMIT_WIDTH-1:0]            o_head_prd,
    output preg_t    [COMMIT_WIDTH-1:0]            o_head_old_prd,
    output cluster_t [COMMIT_WIDTH-1:0]            o_head_cluster,
    output logic     [COMMIT_WIDTH-1:0]            o_head_first,
    output logic     [COMMIT_WIDTH-1:0]            o_head_last,
    output logic     [COMMIT_WIDTH-1:0]            o_head_trap,
    output cause_t                                 o_head_cause,
    output logic     [COMMIT_WIDTH-1:0]            o_head_compressed,
    output logic     [COMMIT_WIDTH-1:0]            o_head_load,
    output logic     [COMMIT_WIDTH-1:0]            o_head_store,
    output logic     [COMMIT_WIDTH-1:0]            o_head_atomic,
    output logic     [COMMIT_WIDTH-1:0]            o_head_serialize,
    output logic     [COMMIT_WIDTH-1:0]            o_head_refetch,
    output logic     [COMMIT_WIDTH-1:0]            o_head_drain,
    output logic                                   o_head_csr,
    output logic                                   o_head_mret,
    output logic                                   o_head_sret,
    output logic     [COMMIT_WIDTH-1:0]            o_head_wfi,
    output logic                                   o_head_sfence
);

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;

  typedef struct packed {
    xlen_t    pc;
    insn_t    word;
    logic     rd_valid;
    areg_t    rd;
    preg_t    prd;
    preg_t    old_prd;
    cluster_t cluster;
    logic     first;
    logic     last;
    logic     trap;
    cause_t   cause;
    logic     compressed;
    logic     load;
    logic     store;
    logic     atomic;
    logic     serialize;
    logic     refetch;
    logic     drain;
    logic     csr;
    logic     mret;
    logic     sret;
    logic     wfi;
    logic     sfence;
  } payload_t;

  // A CSR access writes unless its source is x0 or its immediate is zero
  function automatic logic csr_writes(op_e op, logic source_valid, logic [AREG_W-1:0] uimm);
    case (op)
      OP_CSRRW, OP_CSRRWI: return 1'b1;
      OP_CSRRS, OP_CSRRC: return source_valid;
      OP_CSRRSI, OP_CSRRCI: return uimm != '0;
      default: return 1'b0;
    endcase
  endfunction

  localparam int PAYLOAD_W = $bits(payload_t);

  // The window holds each bank's entry among the eight at the head, and the bank RAM's read
  // register the entry one row behind it, so a retiring slot refills without a RAM read in C1.
  payload_t [ROB_BANKS-1:0] window_r;
  payload_t [ROB_BANKS-1:0] behind;
  payload_t [ROB_BANKS-1:0] write_data;
  logic     [ROB_BANKS-1:0] write_window;

  for (genvar bank = 0; bank < ROB_BANKS; bank++) begin : g_bank
    row_t window_row;
    row_t read_row;
    logic write_enable;
    logic write_behind;

    // Pack the dispatched micro-op
    always_comb begin
      write_data[bank].pc = i_write_uop[bank].pc;
      write_data[bank].word = i_write_uop[bank].word;
      write_data[bank].rd_valid = i_write_uop[bank].rd_valid;
      write_data[bank].rd = i_write_uop[bank].rd;
      write_data[bank].prd = i_write_uop[bank].prd;
      write_data[bank].old_prd = i_write_uop[bank].old_prd;
      write_data[bank].cluster = i_write_uop[bank].cluster;
      write_data[bank].first = i_write_uop[bank].first;
      write_data[bank].last = i_write_uop[bank].last;
      write_data[bank].trap = i_write_trap[bank];
      write_data[bank].cause = i_write_cause[bank];
      write_data[bank].compressed = i_write_uop[bank].compressed;
      write_data[bank].load = i_write_uop[bank].cls inside {UC_LOAD, UC_LR};
      write_data[bank].store = i_write_uop[bank].cls inside {UC_STORE, UC_AMO, UC_SC};
      write_data[bank].atomic = i_write_uop[bank].cls inside {UC_AMO, UC_LR, UC_SC};
      write_data[bank].csr = i_write_uop[bank].cls == UC_CSR;
      write_data[bank].mret = i_write_uop[bank].op == OP_MRET;
      write_data[bank].sret = i_write_uop[bank].op == OP_SRET;
      write_data[bank].wfi = i_write_uop[bank].op == OP_WFI;
      write_data[bank].sfence = i_write_uop[bank].op == OP_SFENCE_VMA;
      write_data[bank].drain = i_write_uop[bank].op inside {OP_FENCE, OP_FENCE_I, OP_SFENCE_VMA};
      write_data[bank].refetch = (write_data[bank].csr && csr_writes(
        i_write_uop[bank].op,
        i_write_uop[bank].src1_valid || i_write_uop[bank].src2_valid,
        i_write_uop[bank].imm[CSR_ADDR_W+:AREG_W]
      )) || (i_write_uop[bank].op inside {OP_FENCE_I, OP_SFENCE_VMA});
      write_data[bank].serialize = write_data[bank].refetch || write_data[bank].mret ||
          write_data[bank].sret;
    end

    assign write_enable = rst_n && i_write_valid[bank];
    assign window_row = rob_bank_row(i_head, bank_t'(bank));
    assign write_window[bank] = write_enable && (i_write_row[bank] == window_row);
    assign write_behind = write_enable && (i_write_row[bank] == rob_next_row(window_row));

    // Read the row behind the next window row. A flush or reset leaves the ROB empty for two
    // cycles, which is long enough for this read to follow the new head without a restart path.
    always_comb begin
      if (i_retire[bank]) begin
        read_row = rob_next_row(rob_next_row(window_row));
      end else begin
        read_row = rob_next_row(window_row);
      end
    end

    fl_ram_1r1w #(
        .DEPTH     (ROB_ROWS),
        .WIDTH     (PAYLOAD_W),
        .ARRAY_BITS(ROB_BANKS * ROB_ROWS * PAYLOAD_W)
    ) u_ram (
        .clk            (clk),
        .i_write_enable (write_enable),
        .i_write_address(i_write_row[bank]),
        .i_write_data   (write_data[bank]),
        .i_read_enable  (rst_n),
        .i_read_address (read_row),
        .o_read_data    (behind[bank])
    );

    // Refill a retiring slot from the row behind it. The read register shows that row as it was
    // at the last edge, so a write to it in this cycle is forwarded here.
    always_ff @(posedge clk) begin
      if (i_retire[bank]) begin
        window_r[bank] <= write_behind ? write_data[bank] : behind[bank];
      end else if (write_window[bank]) begin
        window_r[bank] <= write_data[bank];
      end
    end
  end

  // Fields read only at the oldest entry
  assign o_head_cause = window_r[i_head[BANK_W-1:0]].cause;
  assign o_head_csr    = window_r[i_head[BANK_W-1:0]].csr;
  assign o_head_mret   = window_r[i_head[BANK_W-1:0]].mret;
  assign o_head_sret   = window_r[i_head[BANK_W-1:0]].sret;
  assign o_head_sfence = window_r[i_head[BANK_W-1:0]].sfence;

  // Rotate the window into position order
  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      bank_t bank;
      bank                 = i_head[BANK_W-1:0] + bank_t'(k);
      o_head_pc[k]         = window_r[bank].pc;
      o_head_word[k]       = window_r[bank].word;
      o_head_rd_valid[k]   = window_r[bank].rd_valid;
      o_head_rd[k]         = window_r[bank].rd;
      o_head_prd[k]        = window_r[bank].prd;
      o_head_old_prd[k]    = window_r[bank].old_prd;
      o_head_cluster[k]    = window_r[bank].cluster;
      o_head_first[k]      = window_r[bank].first;
      o_head_last[k]       = window_r[bank].last;
      o_head_trap[k]       = window_r[bank].trap;
      o_head_compressed[k] = window_r[bank].compressed;
      o_head_load[k]       = window_r[bank].load;
      o_head_store[k]      = window_r[bank].store;
      o_head_atomic[k]     = window_r[bank].atomic;
      o_head_serialize[k]  = window_r[bank].serialize;
      o_head_refetch[k]    = window_r[bank].refetch;
      o_head_drain[k]      = window_r[bank].drain;
      o_head_wfi[k]        = window_r[bank].wfi;
    end
  end

  // Never write an entry as it retires
  assert property (@(posedge clk) disable iff (!rst_n) (i_retire & write_window) == '0)
  else $error("fl_rob_payload: banks %b written as they retire", i_retire & write_window);

endmodule
