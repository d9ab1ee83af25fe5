// Memory pipe feed and fence barrier

module fl_lsu_feed
  import fl_pkg::*;
  import fl_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Dispatch, commit and the ROB head
    input  logic                           i_dispatch_valid,
    input  logic        [RENAME_WIDTH-1:0] i_dispatch_slot_valid,
    input  uop_t        [RENAME_WIDTH-1:0] i_dispatch_uop,
    input  commit_reg_t [COMMIT_WIDTH-1:0] i_commit,
    input  rob_id_t                        i_rob_head,
    output count_t                         o_commit_loads,
    output count_t                         o_commit_stores,

    // Barrier state
    output logic o_barrier_active,
    output logic o_barrier_at_head,

    // Cluster micro-ops and queue retries into the pipes
    input  agu_t      [NUM_CLUSTERS-1:0] i_agu,
    input  pipe_op_t                     i_lq_retry,
    input  sq_retry_t                    i_sq_retry,
    output logic                         o_lq_retry_taken,
    output logic                         o_sq_retry_taken,
    output pipe_op_t  [       PIPES-1:0] o_pipe_in,

    input logic    i_kill,
    input rob_id_t i_kill_rob_id,
    input logic    i_flush
);

  // Count committed loads and stores
  always_comb begin
    o_commit_loads  = '0;
    o_commit_stores = '0;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      o_commit_loads  = o_commit_loads + count_t'(i_commit[k].valid && i_commit[k].load);
      o_commit_stores = o_commit_stores + count_t'(i_commit[k].valid && i_commit[k].store);
    end
  end

  // Track fences and acquires
  // Loads younger than the oldest pending FENCE, SFENCE.VMA or acquiring atomic wait before
  // their search until the youngest of them has left the ROB. Once the oldest has left, the
  // barrier follows the ROB head, because the ones between are not kept. The load at the head
  // never waits, which keeps a load between two barriers from waiting on the younger one.
  // A kill that removes only the younger ones keeps the barrier up to the killing branch.
  logic    barrier_active_r;
  rob_id_t barrier_first_r;
  rob_id_t barrier_last_r;
  logic    barrier_found;
  rob_id_t barrier_first;
  rob_id_t barrier_last;

  always_comb begin
    barrier_found = 1'b0;
    barrier_first = '0;
    barrier_last  = '0;
    for (int s = RENAME_WIDTH - 1; s >= 0; s--) begin
      if (i_dispatch_valid && i_dispatch_slot_valid[s] &&
          (((i_dispatch_uop[s].cls == UC_SYSTEM) &&
            (i_dispatch_uop[s].op inside {OP_FENCE, OP_FENCE_I, OP_SFENCE_VMA})) ||
           ((i_dispatch_uop[s].cls inside {UC_AMO, UC_LR, UC_SC}) && i_dispatch_uop[s].aq))) begin
        if (!barrier_found) begin
          barrier_last = i_dispatch_uop[s].rob_id;
        end
        barrier_found = 1'b1;
        barrier_first = i_dispatch_uop[s].rob_id;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      barrier_active_r <= 1'b0;
    end else if (i_kill) begin
      if (rob_older(i_kill_rob_id, barrier_first_r)) begin
        barrier_active_r <= 1'b0;
      end else if (rob_older(i_kill_rob_id, barrier_last_r)) begin
        barrier_last_r <= i_kill_rob_id;
      end
    end else if (barrier_found) begin
      if (!barrier_active_r) begin
        barrier_first_r <= barrier_first;
      end
      barrier_active_r <= 1'b1;
      barrier_last_r   <= barrier_last;
    end else if (barrier_active_r && rob_older(barrier_last_r, i_rob_head)) begin
      barrier_active_r <= 1'b0;
    end else if (barrier_active_r && rob_older(barrier_first_r, i_rob_head)) begin
      barrier_first_r <= i_rob_head;
    end
  end

  assign o_barrier_active  = barrier_active_r;
  assign o_barrier_at_head = barrier_active_r && (barrier_first_r == i_rob_head);

  function automatic logic held(uop_class_e cls, rob_id_t rob_id);
    return (cls == UC_LOAD) && barrier_active_r && rob_older(barrier_first_r, rob_id);
  endfunction

  // Widen the store to translate again into a pipe micro-op
  pipe_op_t sq_retry;

  always_comb begin
    sq_retry = '0;
    sq_retry.valid = i_sq_retry.valid;
    sq_retry.from_queue = 1'b1;
    sq_retry.cls = i_sq_retry.cls;
    sq_retry.op = i_sq_retry.op;
    sq_retry.size = i_sq_retry.size;
    sq_retry.vaddr = i_sq_retry.vaddr;
    sq_retry.rd_valid = i_sq_retry.rd_valid;
    sq_retry.prd = i_sq_retry.prd;
    sq_retry.rob_id = i_sq_retry.rob_id;
    sq_retry.lq_id = i_sq_retry.lq_id;
    sq_retry.sq_id = i_sq_retry.sq_id;
    sq_retry.footprint = i_sq_retry.footprint;
  end

  // Feed the pipes: the cluster's micro-op, else a queue entry to search again
  always_comb begin
    logic lq_placed;
    logic sq_placed;
    lq_placed = 1'b0;
    sq_placed = 1'b0;
    o_lq_retry_taken = 1'b0;
    o_sq_retry_taken = 1'b0;
    for (int c = 0; c < PIPES; c++) begin
      o_pipe_in[c] = '0;
      if (i_agu[c].valid) begin
        o_pipe_in[c].valid = 1'b1;
        o_pipe_in[c].cls = i_agu[c].cls;
        o_pipe_in[c].op = i_agu[c].op;
        o_pipe_in[c].size = i_agu[c].mem_size;
        o_pipe_in[c].is_unsigned = i_agu[c].mem_unsigned;
        o_pipe_in[c].vaddr = i_agu[c].vaddr;
        o_pipe_in[c].data = i_agu[c].data;
        o_pipe_in[c].rd_valid = i_agu[c].rd_valid;
        o_pipe_in[c].prd = i_agu[c].prd;
        o_pipe_in[c].rob_id = i_agu[c].rob_id;
        o_pipe_in[c].lq_id = i_agu[c].lq_id;
        o_pipe_in[c].sq_id = i_agu[c].sq_id;
      end else if (i_lq_retry.valid && !lq_placed) begin
        o_pipe_in[c] = i_lq_retry;
        lq_placed = 1'b1;
        o_lq_retry_taken = 1'b1;
      end else if (i_sq_retry.valid && !sq_placed) begin
        o_pipe_in[c] = sq_retry;
        sq_placed = 1'b1;
        o_sq_retry_taken = 1'b1;
      end
      o_pipe_in[c].hold = held(o_pipe_in[c].cls, o_pipe_in[c].rob_id);
    end
  end

endmodule
