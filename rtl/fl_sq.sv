// Store queue

module fl_sq
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter int DEPTH = SQ_DEPTH_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Allocation in R and fields from DS
    output sq_id_t                        o_tail,
    output lsq_count_t                    o_free,
    input  logic                          i_alloc_valid,
    input  count_t                        i_alloc_count,
    input  logic                          i_dispatch_valid,
    input  logic       [RENAME_WIDTH-1:0] i_dispatch_slot_valid,
    input  uop_t       [RENAME_WIDTH-1:0] i_dispatch_uop,

    // Translated addresses and data from the pipes, and the data parts of AMO and SC
    input sq_update_t [PIPES-1:0] i_update,
    input pipe_op_t   [PIPES-1:0] i_stdata,

    // Load searches in T, answered in S
    input  probe_t   [PIPES-1:0] i_probe,
    output forward_t [PIPES-1:0] o_forward,

    // Store drain, oldest first
    output resend_t [DRAIN_WIDTH-1:0] o_drain,
    input  logic    [DRAIN_WIDTH-1:0] i_drain_accept,
    output logic                      o_drain_force,

    // Atomic address part sent and answered
    output xlen_t                 o_atomic_data,
    input  logic                  i_atomic_accept,
    input  logic  [LSQ_IDX_W-1:0] i_atomic_index,

    // Cache responses
    input owned_resp_t [DC_LANES-1:0] i_resp,

    // Retranslation and completion
    output pipe_op_t  o_retry,
    input  logic      i_retry_taken,
    output complete_t o_done,
    input  logic      i_done_taken,

    // Commit and status
    input  count_t i_commit_count,
    output logic   o_store_drained,
    output logic   o_event,

    input branch_bcast_t i_branch,
    input logic          i_flush
);

  localparam int IDX_W = LSQ_IDX_W;

  typedef logic [IDX_W-1:0] index_t;

  // Entry fields
  logic       [DEPTH-1:0]             atomic_r;
  mem_size_e  [DEPTH-1:0]             size_r;
  footprint_t [DEPTH-1:0]             footprint;

  // Entry state
  logic       [DEPTH-1:0]             addr_valid_r;
  logic       [DEPTH-1:0]             done_pending_r;
  logic       [DEPTH-1:0]             stdata_pending_r;
  rob_id_t    [DEPTH-1:0]             stdata_rob_r;
  logic       [DEPTH-1:0]             fault_r;
  cause_t     [DEPTH-1:0]             cause_r;
  logic       [DEPTH-1:0][HALVES-1:0] accepted_r;
  logic       [DEPTH-1:0][HALVES-1:0] written_r;

  // Pointers
  sq_id_t                             head;
  sq_id_t                             commit_r;
  sq_id_t                             tail;
  sq_id_t                             drain_r;
  lsq_count_t                         free_count;

  sq_id_t                             commit_nxt;
  count_t                             head_step;

  logic       [DEPTH-1:0]             live;
  logic       [DEPTH-1:0]             allocate;
  sq_id_t     [DEPTH-1:0]             id;

  fl_lsu_ring #(
      .DEPTH(DEPTH)
  ) u_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_alloc_valid(i_alloc_valid),
      .i_alloc_count(i_alloc_count),
      .i_head_step  (head_step),
      .i_kill       (i_branch.kill),
      .i_kill_tail  (i_branch.sq_tail),
      .i_flush      (i_flush),
      .i_flush_tail (commit_nxt),
      .o_head       (head),
      .o_tail       (tail),
      .o_free       (free_count),
      .o_id         (id),
      .o_live       (live),
      .o_allocate   (allocate)
  );

  // Delay the data parts of AMO and SC to the cycle their pipe has no address write
  // The slot behind a data part in its pipe is always empty, so each pipe then writes at most one
  // entry of the data array per cycle.
  pipe_op_t [PIPES-1:0] stdata_r;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      stdata_r[p] <= i_stdata[p];
      stdata_r[p].valid <= i_stdata[p].valid && !store_removed(
          entry_id(i_stdata[p].sq_id.index, head), i_branch, i_flush
      );
    end
    if (!rst_n) begin
      for (int p = 0; p < PIPES; p++) begin
        stdata_r[p].valid <= 1'b0;
      end
    end
  end

  // Addresses and micro-op fields
  index_t [DRAIN_WIDTH-1:0] window_index;
  footprint_t [DRAIN_WIDTH-1:0] window_footprint;
  logic [DRAIN_WIDTH-1:0][2:0] window_offset;
  index_t retry_index;
  index_t done_index;
  footprint_t retry_footprint;
  xlen_t retry_vaddr;
  xlen_t done_vaddr;
  uop_class_e retry_cls;
  op_e retry_op;
  rob_id_t retry_rob_id;
  logic retry_rd_valid;
  preg_t retry_prd;
  lq_id_t retry_bound;
  rob_id_t done_rob_id;
  logic [DEPTH-1:0][PAGE_W-1:0] entry_page;
  logic [DEPTH-1:0][PAGE_W-1:0] entry_second;

  fl_sq_footprint #(
      .DEPTH(DEPTH)
  ) u_footprint (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_update          (i_update),
      .i_allocate        (allocate),
      .i_size            (size_r),
      .o_footprint       (footprint),
      .o_page            (entry_page),
      .o_second_page     (entry_second),
      .i_window_index    (window_index),
      .o_window_footprint(window_footprint),
      .o_window_offset   (window_offset),
      .i_retry_index     (retry_index),
      .o_retry_footprint (retry_footprint),
      .o_retry_vaddr     (retry_vaddr),
      .i_done_index      (done_index),
      .o_done_vaddr      (done_vaddr)
  );

  fl_sq_fields #(
      .DEPTH(DEPTH)
  ) u_fields (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_update        (i_update),
      .i_retry_index   (retry_index),
      .o_retry_cls     (retry_cls),
      .o_retry_op      (retry_op),
      .o_retry_rob_id  (retry_rob_id),
      .o_retry_rd_valid(retry_rd_valid),
      .o_retry_prd     (retry_prd),
      .o_retry_bound   (retry_bound),
      .i_done_index    (done_index),
      .o_done_rob_id   (done_rob_id)
  );

  // Search for loads
  logic [DEPTH-1:0] searchable;
  logic [PIPES-1:0][DEPTH-1:0] forward_select;
  lanes_t [PIPES-1:0] forward_lanes;
  logic [PIPES-1:0] forward_conflict;
  xlen_t [PIPES-1:0] forward_data;
  page_offset_t [DEPTH-1:0] search_offset;
  logic [DEPTH-1:0] search_split;
  logic [DEPTH-1:0] search_cross;
  lanes_t [DEPTH-1:0][HALVES-1:0] search_lanes;

  always_comb begin
    searchable = live & addr_valid_r;
    for (int e = 0; e < DEPTH; e++) begin
      search_offset[e] = footprint[e].dword[0][PAGE_DWORD_W-1:0];
      search_split[e]  = footprint[e].split;
      search_cross[e]  = footprint[e].page_cross;
      search_lanes[e]  = footprint[e].lanes;
    end
  end

  for (genvar p = 0; p < PIPES; p++) begin : g_search
    fl_sq_search #(
        .DEPTH(DEPTH)
    ) u_search (
        .clk          (clk),
        .rst_n        (rst_n),
        .i_probe      (i_probe[p]),
        .i_head       (head),
        .i_searchable (searchable),
        .i_accepted   (accepted_r),
        .i_page       (entry_page),
        .i_second_page(entry_second),
        .i_offset     (search_offset),
        .i_split      (search_split),
        .i_page_cross (search_cross),
        .i_lanes      (search_lanes),
        .o_select     (forward_select[p]),
        .o_lanes      (forward_lanes[p]),
        .o_conflict   (forward_conflict[p])
    );
  end

  // Store data
  logic [PIPES-1:0] data_write_valid;
  logic [PIPES-1:0][IDX_W-1:0] data_write_index;
  xlen_t [PIPES-1:0] data_write;
  xlen_t [DRAIN_WIDTH-1:0] drain_data;

  // Write a store's data on its first pass only
  // A retried store goes through the pipe again without its data, so the later pass must not
  // write over it.
  logic [DEPTH-1:0] data_written_r;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      data_write_valid[p] = (i_update[p].valid && !i_update[p].atomic &&
          !data_written_r[i_update[p].index]) || stdata_r[p].valid;
      data_write_index[p] = stdata_r[p].valid ? stdata_r[p].sq_id.index : i_update[p].index;
      data_write[p] = stdata_r[p].valid ? stdata_r[p].data : i_update[p].data;
    end
  end

  // Slice the data array into words
  localparam int SLICES = 2;
  localparam int SLICE_W = XLEN / SLICES;

  for (genvar k = 0; k < SLICES; k++) begin : g_slice
    logic [PIPES-1:0][SLICE_W-1:0] slice_write;
    logic [PIPES-1:0][SLICE_W-1:0] slice_forward;
    logic [DRAIN_WIDTH-1:0][SLICE_W-1:0] slice_drain;

    fl_sq_data #(
        .DEPTH(DEPTH),
        .WIDTH(SLICE_W)
    ) u_data (
        .clk             (clk),
        .rst_n           (rst_n),
        .i_write_valid   (data_write_valid),
        .i_write_index   (data_write_index),
        .i_write_data    (slice_write),
        .i_forward_select(forward_select),
        .o_forward_data  (slice_forward),
        .i_drain_index   (window_index),
        .o_drain_data    (slice_drain)
    );

    for (genvar p = 0; p < PIPES; p++) begin : g_pipe
      assign slice_write[p] = data_write[p][k*SLICE_W+:SLICE_W];
      assign forward_data[p][k*SLICE_W+:SLICE_W] = slice_forward[p];
    end
    for (genvar w = 0; w < DRAIN_WIDTH; w++) begin : g_window
      assign drain_data[w][k*SLICE_W+:SLICE_W] = slice_drain[w];
    end
  end

  // Answer each search
  // An AMO or SC has no data until the cache has performed it, so a load that picks one waits.
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      o_forward[p].lanes = forward_lanes[p];
      o_forward[p].data = forward_data[p];
      o_forward[p].wait_store = forward_conflict[p] || |(forward_select[p] & atomic_r);
    end
  end

  // Pass the atomic's data through a data part written in this cycle
  // The window is empty once no committed store is left, so the first read is at the drain
  // pointer, which holds the atomic. The LSU registers this value before it sends the atomic.
  always_comb begin
    o_atomic_data = drain_data[0];
    for (int p = 0; p < PIPES; p++) begin
      if (stdata_r[p].valid && (stdata_r[p].sq_id.index == window_index[0])) begin
        o_atomic_data = stdata_r[p].data;
      end
    end
  end

  // Drain window
  mem_size_e [DRAIN_WIDTH-1:0] window_size;
  logic [DRAIN_WIDTH-1:0] window_atomic;

  always_comb begin
    for (int w = 0; w < DRAIN_WIDTH; w++) begin
      window_size[w]   = size_r[window_index[w]];
      window_atomic[w] = atomic_r[window_index[w]];
    end
  end

  fl_sq_drain #(
      .DEPTH(DEPTH)
  ) u_drain (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_commit          (commit_nxt),
      .i_free            (free_count),
      .o_window_index    (window_index),
      .i_window_atomic   (window_atomic),
      .i_window_footprint(window_footprint),
      .i_window_offset   (window_offset),
      .i_window_size     (window_size),
      .i_window_data     (drain_data),
      .o_drain           (o_drain),
      .i_drain_accept    (i_drain_accept),
      .o_drain_force     (o_drain_force),
      .o_drain_pointer   (drain_r),
      .i_accepted        (accepted_r)
  );

  // Free written stores from the head, up to one per lane each cycle
  always_comb begin
    logic       counting;
    index_t     position;
    lsq_count_t waiting;
    counting  = 1'b1;
    waiting   = lsq_distance(head, commit_r, DEPTH);
    head_step = '0;
    for (int k = 0; k < DRAIN_WIDTH; k++) begin
      position = lsq_advance(head, count_t'(k), DEPTH).index;
      if (counting && (LSQ_COUNT_W'(k) < waiting) && written_r[position][0] &&
          (written_r[position][1] || !footprint[position].split)) begin
        head_step = head_step + 1'b1;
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

  assign o_tail = tail;
  assign o_free = free_count;
  // Count a store in its commit record as not drained, because commit_r takes it only a cycle
  // later and a FENCE, SFENCE.VMA or atomic behind it at the ROB head must wait for it
  assign o_store_drained = (head == commit_r) && (i_commit_count == '0);
  assign o_event = (|i_drain_accept) || i_atomic_accept;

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
          entry_id(i_update[p].index, head), i_branch, i_flush
      );
      done_delay_index_r[p] <= i_update[p].index;
    end
    if (!rst_n) begin
      done_delay_r <= '0;
    end
  end

  // Entries to translate again
  logic retry_found;
  logic [PIPES-1:0] retry_wait_valid;
  index_t [PIPES-1:0] retry_wait_index;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      retry_wait_valid[p] = i_update[p].valid && !(i_update[p].pass inside {PASS_DONE, PASS_FAULT});
      retry_wait_index[p] = i_update[p].index;
    end
  end

  fl_sq_retry #(
      .DEPTH(DEPTH)
  ) u_retry (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_wait_valid (retry_wait_valid),
      .i_wait_index (retry_wait_index),
      .i_allocate   (allocate),
      .i_live       (live),
      .i_head       (head),
      .i_head_step  (head_step),
      .i_tail       (tail),
      .i_kill       (i_branch.kill || i_flush),
      .i_retry_taken(i_retry_taken),
      .o_index      (retry_index),
      .o_valid      (retry_found)
  );

  // Pick a completion to send
  logic done_found;

  always_comb begin
    done_index = '0;
    done_found = 1'b0;
    for (int e = DEPTH - 1; e >= 0; e--) begin
      if (live[e] && (done_pending_r[e] || stdata_pending_r[e])) begin
        done_index = index_t'(e);
        done_found = 1'b1;
      end
    end

    o_retry = '0;
    o_retry.valid = retry_found;
    o_retry.from_queue = 1'b1;
    o_retry.cls = retry_cls;
    o_retry.op = retry_op;
    o_retry.size = size_r[retry_index];
    o_retry.vaddr = retry_vaddr;
    o_retry.rob_id = retry_rob_id;
    o_retry.rd_valid = retry_rd_valid;
    o_retry.prd = retry_prd;
    o_retry.lq_id = retry_bound;
    o_retry.sq_id = id[retry_index];
    o_retry.footprint = retry_footprint;

    // Send the data part's completion ahead of the address part's
    o_done = '0;
    o_done.valid = done_found;
    o_done.rob_id = stdata_pending_r[done_index] ? stdata_rob_r[done_index] : done_rob_id;
    o_done.exc_valid = fault_r[done_index] && !stdata_pending_r[done_index];
    o_done.exc_cause = cause_r[done_index];
    o_done.tval = done_vaddr;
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
      if (stdata_r[p].valid) begin
        stdata_rob_r[stdata_r[p].sq_id.index] <= stdata_r[p].rob_id;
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
      if (stdata_r[p].valid) begin
        stdata_pending_r[stdata_r[p].sq_id.index] <= 1'b1;
      end
    end
    if (i_done_taken && stdata_pending_r[done_index]) begin
      stdata_pending_r[done_index] <= 1'b0;
    end else if (i_done_taken) begin
      done_pending_r[done_index] <= 1'b0;
    end
    for (int k = 0; k < DRAIN_WIDTH; k++) begin
      if (o_drain[k].valid && i_drain_accept[k]) begin
        accepted_r[o_drain[k].id.index][o_drain[k].half] <= 1'b1;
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
      if (allocate[e]) begin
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

  // Check the pointers and handshakes
  assert property (@(posedge clk) disable iff (!rst_n) lsq_distance(
      head, commit_r, DEPTH
  ) <= lsq_distance(
      head, tail, DEPTH
  ))
  else $error("sq: commit pointer outside the queue");
  assert property (@(posedge clk) disable iff (!rst_n) LSQ_COUNT_W'(i_commit_count) <= lsq_distance(
      commit_r, tail, DEPTH
  ))
  else $error("sq: commit of a store that was not allocated");
  assert property (@(posedge clk) disable iff (!rst_n) lsq_distance(
      head, drain_r, DEPTH
  ) <= lsq_distance(
      head, commit_r, DEPTH
  ))
  else $error("sq: drain pointer outside the committed stores");
  for (genvar p = 0; p < PIPES; p++) begin : g_stdata_check
    assert property (@(posedge clk) disable iff (!rst_n) !(stdata_r[p].valid && i_update[p].valid))
    else $error("sq: pipe %0d writes a data part and an address in one cycle", p);
    assert property (@(posedge clk) disable iff (!rst_n)
        stdata_r[p].valid |-> live[stdata_r[p].sq_id.index])
    else
      $error(
          "sq: pipe %0d writes a data part into entry %0d, which is not allocated",
          p,
          stdata_r[p].sq_id.index
      );
    assert property (@(posedge clk) disable iff (!rst_n)
        stdata_r[p].valid |-> atomic_r[stdata_r[p].sq_id.index])
    else
      $error(
          "sq: pipe %0d writes a data part into entry %0d, which holds no AMO or SC",
          p,
          stdata_r[p].sq_id.index
      );
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      i_atomic_accept |-> i_atomic_index == drain_r.index)
  else
    $error("sq: atomic sent from entry %0d while the drain pointer is elsewhere", i_atomic_index);
  assert property (@(posedge clk) disable iff (!rst_n) i_retry_taken |-> o_retry.valid)
  else $error("sq: retry taken with none offered");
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
