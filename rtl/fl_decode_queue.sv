// Decode queue

module fl_decode_queue
  import fl_pkg::*;
#(
    parameter  int WRITE_WIDTH   = 2 * FETCH_WIDTH,
    localparam int WRITE_COUNT_W = $clog2(WRITE_WIDTH + 1)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic   [WRITE_COUNT_W-1:0] i_write_count,
    input  uop_t   [  WRITE_WIDTH-1:0] i_write_uop,
    output logic                       o_room,
    output logic   [ RENAME_WIDTH-1:0] o_head_valid,
    output uop_t   [ RENAME_WIDTH-1:0] o_head_uop,
    input  count_t                     i_pop_count,
    input  logic                       i_flush
);

  // The queue is banked by position so that a write of consecutive
  // micro-ops and a read of the head each touch one row per bank.
  localparam int BANKS = RENAME_WIDTH;
  localparam int ROWS = DQ_DEPTH / BANKS;
  localparam int PORTS = WRITE_WIDTH / BANKS;
  localparam int BANK_W = $clog2(BANKS);
  localparam int ROW_W = $clog2(ROWS);
  localparam int PTR_W = BANK_W + ROW_W;
  localparam int QUEUE_COUNT_W = $clog2(DQ_DEPTH + 1);

  // Check the sizes that the banking relies on
  if (ROWS * BANKS != DQ_DEPTH || (1 << PTR_W) != DQ_DEPTH || PORTS * BANKS != WRITE_WIDTH ||
      ROWS < PORTS || DQ_DEPTH < WRITE_WIDTH) begin : g_size_error
    $error(
        "fl_decode_queue: DQ_DEPTH %0d and WRITE_WIDTH %0d do not fit the banks",
        DQ_DEPTH,
        WRITE_WIDTH
    );
  end

  // Fields that decode fills
  typedef struct packed {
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
  } entry_t;

  // The steering and rename fields are zero when written, so they are not
  // stored. An assertion below checks that nothing is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_t to_entry(uop_t uop);
    entry_t entry;
    entry.pc = uop.pc;
    entry.word = uop.word;
    entry.compressed = uop.compressed;
    entry.pred_npc = uop.pred_npc;
    entry.cls = uop.cls;
    entry.op = uop.op;
    entry.mem_size = uop.mem_size;
    entry.mem_unsigned = uop.mem_unsigned;
    entry.aq = uop.aq;
    entry.rl = uop.rl;
    entry.form = uop.form;
    entry.src1_valid = uop.src1_valid;
    entry.src1 = uop.src1;
    entry.src1_dist = uop.src1_dist;
    entry.src2_valid = uop.src2_valid;
    entry.src2 = uop.src2;
    entry.src2_dist = uop.src2_dist;
    entry.use_imm = uop.use_imm;
    entry.imm = uop.imm;
    entry.rd_valid = uop.rd_valid;
    entry.rd = uop.rd;
    entry.first = uop.first;
    entry.last = uop.last;
    entry.must_be_oldest = uop.must_be_oldest;
    entry.needs_ckpt = uop.needs_ckpt;
    entry.exc_valid = uop.exc_valid;
    entry.exc_cause = uop.exc_cause;
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic uop_t to_uop(entry_t entry);
    uop_t uop;
    uop = '0;
    uop.pc = entry.pc;
    uop.word = entry.word;
    uop.compressed = entry.compressed;
    uop.pred_npc = entry.pred_npc;
    uop.cls = entry.cls;
    uop.op = entry.op;
    uop.mem_size = entry.mem_size;
    uop.mem_unsigned = entry.mem_unsigned;
    uop.aq = entry.aq;
    uop.rl = entry.rl;
    uop.form = entry.form;
    uop.src1_valid = entry.src1_valid;
    uop.src1 = entry.src1;
    uop.src1_dist = entry.src1_dist;
    uop.src2_valid = entry.src2_valid;
    uop.src2 = entry.src2;
    uop.src2_dist = entry.src2_dist;
    uop.use_imm = entry.use_imm;
    uop.imm = entry.imm;
    uop.rd_valid = entry.rd_valid;
    uop.rd = entry.rd;
    uop.first = entry.first;
    uop.last = entry.last;
    uop.must_be_oldest = entry.must_be_oldest;
    uop.needs_ckpt = entry.needs_ckpt;
    uop.exc_valid = entry.exc_valid;
    uop.exc_cause = entry.exc_cause;
    return uop;
  endfunction

  // Pointers and occupancy
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [QUEUE_COUNT_W-1:0] count_r;
  logic [PTR_W-1:0] head_nxt;
  logic [PTR_W-1:0] tail_nxt;
  logic [QUEUE_COUNT_W-1:0] count_nxt;

  always_comb begin
    head_nxt  = head_r + PTR_W'(i_pop_count);
    tail_nxt  = tail_r + PTR_W'(i_write_count);
    count_nxt = count_r + QUEUE_COUNT_W'(i_write_count) - QUEUE_COUNT_W'(i_pop_count);
    if (i_flush) begin
      head_nxt  = '0;
      tail_nxt  = '0;
      count_nxt = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_nxt;
      tail_r  <= tail_nxt;
      count_r <= count_nxt;
    end
  end

  assign o_room = count_r <= QUEUE_COUNT_W'(DQ_DEPTH - WRITE_WIDTH);

  // Route the written micro-ops to their banks
  logic [BANKS-1:0][PORTS-1:0] bank_write_enable;
  logic [BANKS-1:0][PORTS-1:0][ROW_W-1:0] bank_write_row;
  entry_t [BANKS-1:0][PORTS-1:0] bank_write_entry;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int q = 0; q < PORTS; q++) begin
        logic [BANK_W-1:0] offset;
        logic [WRITE_COUNT_W-1:0] lane;
        offset = BANK_W'(b) - tail_r[BANK_W-1:0];
        lane = WRITE_COUNT_W'(offset) + WRITE_COUNT_W'(q * BANKS);
        bank_write_enable[b][q] = lane < i_write_count;
        bank_write_row[b][q] = tail_r[PTR_W-1:BANK_W] + ROW_W'(q) +
            ROW_W'(BANK_W'(b) < tail_r[BANK_W-1:0]);
        bank_write_entry[b][q] = to_entry(i_write_uop[lane]);
      end
    end
  end

  // Storage
  entry_t [ROWS-1:0][BANKS-1:0] entry_r;

  always_ff @(posedge clk) begin
    for (int r = 0; r < ROWS; r++) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int q = 0; q < PORTS; q++) begin
          if (bank_write_enable[b][q] && bank_write_row[b][q] == ROW_W'(r)) begin
            entry_r[r][b] <= bank_write_entry[b][q];
          end
        end
      end
    end
  end

  // Read one row per bank, then rotate into head order
  entry_t [BANKS-1:0] bank_read_entry;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [ROW_W-1:0] row;
      row = head_r[PTR_W-1:BANK_W] + ROW_W'(BANK_W'(b) < head_r[BANK_W-1:0]);
      bank_read_entry[b] = entry_r[row][b];
    end
    for (int j = 0; j < RENAME_WIDTH; j++) begin
      // Zero the empty slots so that stale or never written entries stay out of steering
      o_head_valid[j] = count_r > QUEUE_COUNT_W'(j);
      o_head_uop[j]   = '0;
      if (o_head_valid[j]) begin
        o_head_uop[j] = to_uop(bank_read_entry[head_r[BANK_W-1:0]+BANK_W'(j)]);
      end
    end
  end

  // Queue checks
  logic [QUEUE_COUNT_W-1:0] head_count;
  logic [  WRITE_WIDTH-1:0] write_lossless;

  assign head_count = count_r < QUEUE_COUNT_W'(RENAME_WIDTH) ? count_r :
      QUEUE_COUNT_W'(RENAME_WIDTH);

  always_comb begin
    for (int k = 0; k < WRITE_WIDTH; k++) begin
      write_lossless[k] = WRITE_COUNT_W'(k) >= i_write_count ||
          to_uop(to_entry(i_write_uop[k])) == i_write_uop[k];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) QUEUE_COUNT_W'(i_pop_count) <= head_count);
  assert property (@(posedge clk) disable iff (!rst_n) i_write_count == '0 || (o_room && !i_flush));
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_write_count <= WRITE_COUNT_W'(WRITE_WIDTH));
  assert property (@(posedge clk) disable iff (!rst_n) count_r <= QUEUE_COUNT_W'(DQ_DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n)
                   QUEUE_COUNT_W'(PTR_W'(tail_r - head_r)) == count_r ||
                   count_r == QUEUE_COUNT_W'(DQ_DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n)
                   (o_head_valid & (o_head_valid + 1'b1)) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) &write_lossless);
  assert property (@(posedge clk) disable iff (!rst_n) !$past(i_flush) || count_r == '0);

endmodule
