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
    output cause_t   [COMMIT_WIDTH-1:0]            o_head_cause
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
  } payload_t;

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
      write_data[bank].pc       = i_write_uop[bank].pc;
      write_data[bank].word     = i_write_uop[bank].word;
      write_data[bank].rd_valid = i_write_uop[bank].rd_valid;
      write_data[bank].rd       = i_write_uop[bank].rd;
      write_data[bank].prd      = i_write_uop[bank].prd;
      write_data[bank].old_prd  = i_write_uop[bank].old_prd;
      write_data[bank].cluster  = i_write_uop[bank].cluster;
      write_data[bank].first    = i_write_uop[bank].first;
      write_data[bank].last     = i_write_uop[bank].last;
      write_data[bank].trap     = i_write_trap[bank];
      write_data[bank].cause    = i_write_cause[bank];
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
        .DEPTH(ROB_ROWS),
        .WIDTH(PAYLOAD_W)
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

  // Rotate the window into position order
  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      bank_t bank;
      bank               = i_head[BANK_W-1:0] + bank_t'(k);
      o_head_pc[k]       = window_r[bank].pc;
      o_head_word[k]     = window_r[bank].word;
      o_head_rd_valid[k] = window_r[bank].rd_valid;
      o_head_rd[k]       = window_r[bank].rd;
      o_head_prd[k]      = window_r[bank].prd;
      o_head_old_prd[k]  = window_r[bank].old_prd;
      o_head_cluster[k]  = window_r[bank].cluster;
      o_head_first[k]    = window_r[bank].first;
      o_head_last[k]     = window_r[bank].last;
      o_head_trap[k]     = window_r[bank].trap;
      o_head_cause[k]    = window_r[bank].cause;
    end
  end

  // Never write an entry as it retires
  assert property (@(posedge clk) disable iff (!rst_n) (i_retire & write_window) == '0)
  else $error("fl_rob_payload: banks %b written as they retire", i_retire & write_window);

endmodule
