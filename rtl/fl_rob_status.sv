// Reorder buffer status flags

module fl_rob_status
  import fl_pkg::*;
#(
    localparam int BANK_W = $clog2(ROB_BANKS),
    localparam int ROW_W = ROB_IDX_W - BANK_W,
    localparam int COMPLETE_PORTS = NUM_CLUSTERS * (ALU_PORTS + 1)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      i_alloc_valid,
    input  logic      [     ROB_IDX_W-1:0]            i_alloc_base,
    input  count_t                                    i_alloc_count,
    input  logic      [     ROB_BANKS-1:0]            i_write_valid,
    input  logic      [     ROB_BANKS-1:0][ROW_W-1:0] i_write_row,
    input  uop_t      [     ROB_BANKS-1:0]            i_write_uop,
    input  logic      [     ROB_BANKS-1:0]            i_write_trap,
    input  complete_t [COMPLETE_PORTS-1:0]            i_complete,
    input  logic      [     ROB_IDX_W-1:0]            i_head,
    input  logic      [     ROB_BANKS-1:0]            i_retire,
    output logic      [  COMMIT_WIDTH-1:0]            o_head_valid,
    output logic      [  COMMIT_WIDTH-1:0]            o_head_complete,
    output logic      [  COMMIT_WIDTH-1:0]            o_head_exception,
    output logic      [  COMMIT_WIDTH-1:0]            o_head_must_be_oldest,
    output logic      [  COMMIT_WIDTH-1:0]            o_head_replay,
    input  logic                                      i_flush
);

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [ROB_IDX_W-1:0] index_t;

  logic [ROB_DEPTH-1:0] valid_r;
  logic [ROB_DEPTH-1:0] complete_r;
  logic [ROB_DEPTH-1:0] exception_r;
  logic [ROB_DEPTH-1:0] must_be_oldest_r;
  logic [ROB_DEPTH-1:0] replay_r;

  logic [ROB_BANKS-1:0] alloc_bank_valid;
  row_t [ROB_BANKS-1:0] alloc_bank_row;
  row_t [ROB_BANKS-1:0] head_bank_row;
  logic [ROB_DEPTH-1:0] complete_set;
  logic [ROB_DEPTH-1:0] exception_set;
  logic [ROB_DEPTH-1:0] replay_set;
  logic [ROB_BANKS-1:0] write_complete;

  // Decode allocation and head rows per bank
  always_comb begin
    for (int b = 0; b < ROB_BANKS; b++) begin
      bank_t slot;
      slot                = bank_t'(b) - i_alloc_base[BANK_W-1:0];
      alloc_bank_valid[b] = i_alloc_valid && (count_t'(slot) < i_alloc_count);
      alloc_bank_row[b]   = rob_bank_row(i_alloc_base, bank_t'(b));
      head_bank_row[b]    = rob_bank_row(i_head, bank_t'(b));
    end
  end

  // Decode completions
  always_comb begin
    complete_set  = '0;
    exception_set = '0;
    replay_set    = '0;
    for (int p = 0; p < COMPLETE_PORTS; p++) begin
      if (i_complete[p].valid && (i_complete[p].rob_id.index < index_t'(ROB_DEPTH))) begin
        complete_set[i_complete[p].rob_id.index] = 1'b1;
        if (i_complete[p].exc_valid) begin
          exception_set[i_complete[p].rob_id.index] = 1'b1;
        end
        if (i_complete[p].replay) begin
          replay_set[i_complete[p].rob_id.index] = 1'b1;
        end
      end
    end
  end

  // System micro-ops never issue, so they are complete at dispatch
  always_comb begin
    for (int b = 0; b < ROB_BANKS; b++) begin
      write_complete[b] = (i_write_uop[b].cls == UC_SYSTEM);
    end
  end

  // Track liveness. A kill leaves the flags of the removed entries as they are, because the
  // tail alone bounds the live entries and allocation clears a flag before reuse.
  always_ff @(posedge clk) begin
    for (int row = 0; row < ROB_ROWS; row++) begin
      for (int bank = 0; bank < ROB_BANKS; bank++) begin
        if (!rst_n || i_flush) begin
          valid_r[row*ROB_BANKS+bank] <= 1'b0;
        end else if (i_write_valid[bank] && (i_write_row[bank] == row_t'(row))) begin
          valid_r[row*ROB_BANKS+bank] <= 1'b1;
        end else if ((alloc_bank_valid[bank] && (alloc_bank_row[bank] == row_t'(row))) ||
                     (i_retire[bank] && (head_bank_row[bank] == row_t'(row)))) begin
          valid_r[row*ROB_BANKS+bank] <= 1'b0;
        end
      end
    end
  end

  // Record dispatch and completion
  always_ff @(posedge clk) begin
    for (int row = 0; row < ROB_ROWS; row++) begin
      for (int bank = 0; bank < ROB_BANKS; bank++) begin
        if (i_write_valid[bank] && (i_write_row[bank] == row_t'(row))) begin
          complete_r[row*ROB_BANKS+bank]       <= write_complete[bank];
          exception_r[row*ROB_BANKS+bank]      <= i_write_trap[bank];
          must_be_oldest_r[row*ROB_BANKS+bank] <= i_write_uop[bank].must_be_oldest;
          replay_r[row*ROB_BANKS+bank]         <= 1'b0;
        end else begin
          complete_r[row*ROB_BANKS+bank] <= complete_r[row*ROB_BANKS+bank] ||
              complete_set[row*ROB_BANKS+bank];
          exception_r[row*ROB_BANKS+bank] <= exception_r[row*ROB_BANKS+bank] ||
              exception_set[row*ROB_BANKS+bank];
          replay_r[row*ROB_BANKS+bank] <= replay_r[row*ROB_BANKS+bank] ||
              replay_set[row*ROB_BANKS+bank];
        end
      end
    end
  end

  // Read the head entries in position order
  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      bank_t  bank;
      index_t entry;
      bank                     = i_head[BANK_W-1:0] + bank_t'(k);
      entry                    = {head_bank_row[bank], bank};
      o_head_valid[k]          = valid_r[entry];
      o_head_complete[k]       = complete_r[entry];
      o_head_exception[k]      = exception_r[entry];
      o_head_must_be_oldest[k] = must_be_oldest_r[entry];
      o_head_replay[k]         = replay_r[entry];
    end
  end

  // Checks on every entry touched this cycle
  logic [COMPLETE_PORTS-1:0] complete_dead;
  logic [     ROB_BANKS-1:0] retire_unready;
  logic [     ROB_BANKS-1:0] write_live;
  logic [     ROB_BANKS-1:0] write_allocated;

  always_comb begin
    for (int p = 0; p < COMPLETE_PORTS; p++) begin
      complete_dead[p] = i_complete[p].valid &&
          ((i_complete[p].rob_id.index >= index_t'(ROB_DEPTH)) || !valid_r[i_complete[p].rob_id.index]);
    end
    for (int b = 0; b < ROB_BANKS; b++) begin
      retire_unready[b] = i_retire[b] &&
          !(valid_r[{head_bank_row[b], bank_t'(b)}] && complete_r[{head_bank_row[b], bank_t'(b)}] &&
            !replay_r[{head_bank_row[b], bank_t'(b)}]);
      write_live[b] = i_write_valid[b] && valid_r[{i_write_row[b], bank_t'(b)}];
      write_allocated[b] = i_write_valid[b] && alloc_bank_valid[b] &&
          (i_write_row[b] == alloc_bank_row[b]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) complete_dead == '0)
  else $error("fl_rob_status: completion of an entry that is not live (ports %b)", complete_dead);

  assert property (@(posedge clk) disable iff (!rst_n) retire_unready == '0)
  else
    $error("fl_rob_status: commit of an incomplete or replayed entry (banks %b)", retire_unready);

  assert property (@(posedge clk) disable iff (!rst_n) write_live == '0)
  else $error("fl_rob_status: dispatch over a live entry (banks %b)", write_live);

  assert property (@(posedge clk) disable iff (!rst_n) write_allocated == '0)
  else $error("fl_rob_status: allocation and dispatch of one entry in one cycle");

endmodule
