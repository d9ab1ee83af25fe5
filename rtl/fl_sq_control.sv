// Store queue entry control

module fl_sq_control
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter  int DEPTH = SQ_DEPTH_DEFAULT,
    localparam int IDX_W = LSQ_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // Fields from DS
    input logic                    i_dispatch_valid,
    input logic [RENAME_WIDTH-1:0] i_dispatch_slot_valid,
    input uop_t [RENAME_WIDTH-1:0] i_dispatch_uop,

    // Passes and data parts from the pipes
    input sq_update_t [PIPES-1:0] i_update,
    input pipe_op_t   [PIPES-1:0] i_stdata,

    // Ring
    input  sq_id_t             i_head,
    input  sq_id_t             i_tail,
    input  logic   [DEPTH-1:0] i_live,
    input  logic   [DEPTH-1:0] i_allocate,
    input  logic   [DEPTH-1:0] i_split,
    output count_t             o_head_step,
    output sq_id_t             o_commit,

    // Entry state
    output mem_size_e [DEPTH-1:0]             o_size,
    output logic      [DEPTH-1:0]             o_searchable,
    output logic      [DEPTH-1:0][HALVES-1:0] o_accepted,

    // Data writes
    output logic  [PIPES-1:0]            o_data_write_valid,
    output logic  [PIPES-1:0][IDX_W-1:0] o_data_write_index,
    output xlen_t [PIPES-1:0]            o_data_write,

    // Forwarding answers
    input  logic [PIPES-1:0][DEPTH-1:0] i_forward_select,
    input  logic [PIPES-1:0]            i_forward_conflict,
    output logic [PIPES-1:0]            o_forward_wait,

    // Drain window and atomic data
    input  logic        [DRAIN_WIDTH-1:0][IDX_W-1:0] i_window_index,
    input  xlen_t                                    i_window_data,
    output mem_size_e   [DRAIN_WIDTH-1:0]            o_window_size,
    output logic        [DRAIN_WIDTH-1:0]            o_window_atomic,
    output xlen_t                                    o_atomic_data,
    input  sq_id_t                                   i_drain_pointer,
    input  resend_t     [DRAIN_WIDTH-1:0]            i_drain,
    input  logic        [DRAIN_WIDTH-1:0]            i_drain_accept,
    input  logic                                     i_atomic_accept,
    input  logic        [      IDX_W-1:0]            i_atomic_index,
    input  owned_resp_t [   DC_LANES-1:0]            i_resp,

    // Retry and completion
    output logic      [PIPES-1:0] o_retry_wait_valid,
    input  logic      [IDX_W-1:0] i_retry_index,
    output mem_size_e             o_retry_size,
    output sq_id_t                o_retry_id,
    output logic      [IDX_W-1:0] o_done_index,
    input  rob_id_t               i_done_rob_id,
    input  xlen_t                 i_done_vaddr,
    output complete_t             o_done,
    input  logic                  i_done_taken,

    // Commit and status
    input  count_t i_commit_count,
    output logic   o_store_drained,
    output logic   o_event,

    input branch_bcast_t i_branch,
    input logic          i_flush
);

  typedef logic [IDX_W-1:0] index_t;

  // Entry fields
  logic      [DEPTH-1:0]             atomic_r;
  mem_size_e [DEPTH-1:0]             size_r;

  // Entry state
  logic      [DEPTH-1:0]             addr_valid_r;
  logic      [DEPTH-1:0]             done_pending_r;
  logic      [DEPTH-1:0]             stdata_pending_r;
  rob_id_t   [DEPTH-1:0]             stdata_rob_r;
  logic      [DEPTH-1:0]             fault_r;
  cause_t    [DEPTH-1:0]             cause_r;
  logic      [DEPTH-1:0][HALVES-1:0] accepted_r;
  logic      [DEPTH-1:0][HALVES-1:0] written_r;

  sq_id_t                            commit_r;
  sq_id_t                            commit_nxt;

  // Delay the data parts of AMO and SC to the cycle their pipe has no address write
  // The slot behind a data part in its pipe is always empty, so each pipe then writes at most one
  // entry of the data array per cycle. Only the fields read here are kept.
  logic      [PIPES-1:0]             stdata_valid_r;
  index_t    [PIPES-1:0]             stdata_index_r;
  rob_id_t   [PIPES-1:0]             stdata_rob_id_r;
  xlen_t     [PIPES-1:0]             stdata_data_r;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      stdata_valid_r[p] <= i_stdata[p].valid && !store_removed(
          entry_id(i_stdata[p].sq_id.index, i_head), i_branch, i_flush
      );
      stdata_index_r[p] <= i_stdata[p].sq_id.index;
      stdata_rob_id_r[p] <= i_stdata[p].rob_id;
      stdata_data_r[p] <= i_stdata[p].data;
    end
    if (!rst_n) begin
      stdata_valid_r <= '0;
    end
  end

  // Write a store's data on its first pass only
  // A retried store goes through the pipe again without its data, so the later pass must not
  // write over it.
  logic [DEPTH-1:0] data_written_r;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      o_data_write_valid[p] = (i_update[p].valid && !i_update[p].atomic &&
          !data_written_r[i_update[p].index]) || stdata_valid_r[p];
      o_data_write_index[p] = stdata_valid_r[p] ? stdata_index_r[p] : i_update[p].index;
      o_data_write[p] = stdata_valid_r[p] ? stdata_data_r[p] : i_update[p].data;
    end
  end

  // Flag a wait on a picked AMO or SC
  // An AMO or SC has no data until the cache has performed it, so a load that picks one waits.
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      o_forward_wait[p] = i_forward_conflict[p] || |(i_forward_select[p] & atomic_r);
    end
  end

  // Pass the atomic's data through a data part written in this cycle
  // The window is empty once no committed store is left, so the first read is at the drain
  // pointer, which holds the atomic. The LSU registers this value before it sends the atomic.
  always_comb begin
    o_atomic_data = i_window_data;
    for (int p = 0; p < PIPES; p++) begin
      if (stdata_valid_r[p] && (stdata_index_r[p] == i_window_index[0])) begin
        o_atomic_data = stdata_data_r[p];
      end
    end
  end

  // Read the window fields
  always_comb begin
    for (int w = 0; w < DRAIN_WIDTH; w++) begin
      o_window_size[w]   = size_r[i_window_index[w]];
      o_window_atomic[w] = atomic_r[i_window_index[w]];
    end
  end

  // Free written stores from the head, up to one per lane each cycle
  always_comb begin
    logic       counting;
    index_t     position;
    lsq_count_t waiting;
    counting    = 1'b1;
    waiting     = lsq_distance(i_head, commit_r, DEPTH);
    o_head_step = '0;
    for (int k = 0; k < DRAIN_WIDTH; k++) begin
      position = lsq_advance(i_head, count_t'(k), DEPTH).index;
      if (counting && (LSQ_COUNT_W'(k) < waiting) && written_r[position][0] &&
          (written_r[position][1] || !i_split[position])) begin
        o_head_step = o_head_step + 1'b1;
      end else begin
        counting = 1'b0;
      end
    end
  end

  // Move the commit pointer
  always_comb begin
    commit_nxt = lsq_advance(commit_r, i_commit_count, DEPTH);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_r <= '0;
    end else begin
      commit_r <= commit_nxt;
    end
  end

  // Register the store event before it reaches the LQ
  logic event_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_r <= 1'b0;
    end else begin
      event_r <= (|i_drain_accept) || i_atomic_accept;
    end
  end

  // Count a store in its commit record as not drained, because commit_r takes it only a cycle
  // later and a FENCE, SFENCE.VMA or atomic behind it at the ROB head must wait for it
  assign o_store_drained = (i_head == commit_r) && (i_commit_count == '0);
  assign o_event = event_r;
  assign o_commit = commit_nxt;
  assign o_size = size_r;
  assign o_searchable = i_live & addr_valid_r;
  assign o_accepted = accepted_r;

  // Hold back store completions for a cycle
  // The store marks younger loads in the stage after its address is written, and the marks
  // must reach the ROB no later than the store's own completion.
  logic   [PIPES-1:0] done_delay_r;
  index_t [PIPES-1:0] done_delay_index_r;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      done_delay_r[p] <= i_update[p].valid && !i_update[p].atomic &&
          (i_update[p].pass inside {PASS_DONE, PASS_FAULT}) &&
          !store_removed(
          entry_id(i_update[p].index, i_head), i_branch, i_flush
      );
      done_delay_index_r[p] <= i_update[p].index;
    end
    if (!rst_n) begin
      done_delay_r <= '0;
    end
  end

  // Mark the passes that must translate again
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      o_retry_wait_valid[p] = i_update[p].valid &&
          !(i_update[p].pass inside {PASS_DONE, PASS_FAULT});
    end
  end

  // Read the retry entry's size and queue position
  always_comb begin
    o_retry_size = size_r[i_retry_index];
    o_retry_id   = entry_id(i_retry_index, i_head);
  end

  // Pick a completion to send
  logic done_found;

  always_comb begin
    o_done_index = '0;
    done_found   = 1'b0;
    for (int e = DEPTH - 1; e >= 0; e--) begin
      if (i_live[e] && (done_pending_r[e] || stdata_pending_r[e])) begin
        o_done_index = index_t'(e);
        done_found   = 1'b1;
      end
    end

    // Send the data part's completion ahead of the address part's
    o_done = '0;
    o_done.valid = done_found;
    o_done.rob_id = stdata_pending_r[o_done_index] ? stdata_rob_r[o_done_index] : i_done_rob_id;
    o_done.exc_valid = fault_r[o_done_index] && !stdata_pending_r[o_done_index];
    o_done.exc_cause = cause_r[o_done_index];
    o_done.tval = i_done_vaddr;
  end

  // Write the entries
  always_ff @(posedge clk) begin
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      if (i_dispatch_valid && i_dispatch_slot_valid[s] &&
          (i_dispatch_uop[s].cls inside {UC_STORE, UC_AMO, UC_SC})) begin
        atomic_r[i_dispatch_uop[s].sq_id.index] <= i_dispatch_uop[s].cls != UC_STORE;
        size_r[i_dispatch_uop[s].sq_id.index]   <= i_dispatch_uop[s].mem_size;
      end
    end
    for (int p = 0; p < PIPES; p++) begin
      if (stdata_valid_r[p]) begin
        stdata_rob_r[stdata_index_r[p]] <= stdata_rob_id_r[p];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      if (i_update[p].valid) begin
        data_written_r[i_update[p].index] <= !i_update[p].atomic;
        unique case (i_update[p].pass)
          PASS_DONE: addr_valid_r[i_update[p].index] <= 1'b1;
          PASS_FAULT: begin
            fault_r[i_update[p].index] <= 1'b1;
            cause_r[i_update[p].index] <= i_update[p].cause;
          end
          default:   ;
        endcase
      end
    end
    for (int p = 0; p < PIPES; p++) begin
      if (done_delay_r[p]) begin
        done_pending_r[done_delay_index_r[p]] <= 1'b1;
      end
    end
    for (int p = 0; p < PIPES; p++) begin
      if (stdata_valid_r[p]) begin
        stdata_pending_r[stdata_index_r[p]] <= 1'b1;
      end
    end
    if (i_done_taken && stdata_pending_r[o_done_index]) begin
      stdata_pending_r[o_done_index] <= 1'b0;
    end else if (i_done_taken) begin
      done_pending_r[o_done_index] <= 1'b0;
    end
    for (int k = 0; k < DRAIN_WIDTH; k++) begin
      if (i_drain[k].valid && i_drain_accept[k]) begin
        accepted_r[i_drain[k].id.index][i_drain[k].half] <= 1'b1;
      end
    end
    if (i_atomic_accept) begin
      accepted_r[i_atomic_index][0] <= 1'b1;
    end
    for (int l = 0; l < DC_LANES; l++) begin
      if (i_resp[l].valid && i_resp[l].store) begin
        written_r[i_resp[l].index][i_resp[l].half] <= 1'b1;
      end
    end

    // Clear new entries last, over any stale update of the entry they replace
    for (int e = 0; e < DEPTH; e++) begin
      if (i_allocate[e]) begin
        addr_valid_r[e] <= 1'b0;
        done_pending_r[e] <= 1'b0;
        stdata_pending_r[e] <= 1'b0;
        fault_r[e] <= 1'b0;
        accepted_r[e] <= '0;
        written_r[e] <= '0;
        data_written_r[e] <= 1'b0;
      end
    end
    if (!rst_n) begin
      addr_valid_r <= '0;
      done_pending_r <= '0;
      stdata_pending_r <= '0;
      accepted_r <= '0;
      written_r <= '0;
      data_written_r <= '0;
    end
  end

  // Check the pointers, data parts and responses
  assert property (@(posedge clk) disable iff (!rst_n) lsq_distance(
      i_head, commit_r, DEPTH
  ) <= lsq_distance(
      i_head, i_tail, DEPTH
  ))
  else $error("sq: commit pointer outside the queue");
  assert property (@(posedge clk) disable iff (!rst_n) LSQ_COUNT_W'(i_commit_count) <= lsq_distance(
      commit_r, i_tail, DEPTH
  ))
  else $error("sq: commit of a store that was not allocated");
  assert property (@(posedge clk) disable iff (!rst_n) lsq_distance(
      i_head, i_drain_pointer, DEPTH
  ) <= lsq_distance(
      i_head, commit_r, DEPTH
  ))
  else $error("sq: drain pointer outside the committed stores");
  for (genvar p = 0; p < PIPES; p++) begin : g_stdata_check
    assert property (@(posedge clk) disable iff (!rst_n) !(stdata_valid_r[p] && i_update[p].valid))
    else $error("sq: pipe %0d writes a data part and an address in one cycle", p);
    assert property (@(posedge clk) disable iff (!rst_n)
        stdata_valid_r[p] |-> i_live[stdata_index_r[p]])
    else
      $error(
          "sq: pipe %0d writes a data part into entry %0d, which is not allocated",
          p,
          stdata_index_r[p]
      );
    assert property (@(posedge clk) disable iff (!rst_n)
        stdata_valid_r[p] |-> atomic_r[stdata_index_r[p]])
    else
      $error(
          "sq: pipe %0d writes a data part into entry %0d, which holds no AMO or SC",
          p,
          stdata_index_r[p]
      );
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      i_atomic_accept |-> i_atomic_index == i_drain_pointer.index)
  else
    $error("sq: atomic sent from entry %0d while the drain pointer is elsewhere", i_atomic_index);
  assert property (@(posedge clk) disable iff (!rst_n) i_done_taken |-> o_done.valid)
  else $error("sq: completion taken with none offered");
  for (genvar l = 0; l < DC_LANES; l++) begin : g_resp_check
    assert property (@(posedge clk) disable iff (!rst_n) i_resp[l].valid && i_resp[l].store |->
        accepted_r[i_resp[l].index][i_resp[l].half] && !written_r[i_resp[l].index][i_resp[l].half])
    else
      $error(
          "sq: response for entry %0d half %0d that is not outstanding",
          i_resp[l].index,
          i_resp[l].half
      );
  end

endmodule
