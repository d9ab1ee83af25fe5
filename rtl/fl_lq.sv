// Load queue

module fl_lq
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter int DEPTH = LQ_DEPTH_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Allocation in R and fields from DS
    output lq_id_t                        o_tail,
    output lsq_count_t                    o_free,
    input  logic                          i_alloc_valid,
    input  count_t                        i_alloc_count,
    input  logic                          i_dispatch_valid,
    input  logic       [RENAME_WIDTH-1:0] i_dispatch_slot_valid,
    input  uop_t       [RENAME_WIDTH-1:0] i_dispatch_uop,

    // Search results from the pipes
    input lq_update_t [PIPES-1:0] i_update,

    // Ordering checks: store addresses in the search stage, and load requests taken
    input probe_t  [PIPES-1:0]    i_store_check,
    input accept_t [DC_LANES-1:0] i_accepted,

    // Cache responses
    input owned_resp_t [DC_LANES-1:0] i_resp,

    // Requests sent again after a rejection
    output resend_t o_resend,
    output lanes_t  o_resend_fill,

    // Searches started again
    output pipe_op_t o_retry,
    input  logic     i_retry_taken,
    input  logic     i_store_event,
    input  logic     i_hold_active,
    input  rob_id_t  i_rob_head,

    // Results for the load ports
    input  logic       [NUM_CLUSTERS-1:0]                i_pick_block,
    output pick_t      [NUM_CLUSTERS-1:0]                o_pick,
    input  logic       [NUM_CLUSTERS-1:0][LSQ_IDX_W-1:0] i_read_index,
    output lane_data_t [NUM_CLUSTERS-1:0]                o_read_data,

    // Completions sent, and marks of loads that already completed
    input  logic      [NUM_CLUSTERS-1:0]                i_sent_valid,
    input  logic      [NUM_CLUSTERS-1:0][LSQ_IDX_W-1:0] i_sent_index,
    output logic      [NUM_CLUSTERS-1:0]                o_sent_replay,
    output complete_t                                   o_replay,
    input  logic                                        i_replay_taken,

    input count_t        i_commit_count,
    input branch_bcast_t i_branch,
    input logic          i_flush
);

  localparam int IDX_W = LSQ_IDX_W;

  typedef logic [IDX_W-1:0] index_t;

  // Find the first request at or after start, else the first from index 0
  function automatic logic first_from(input logic [DEPTH-1:0] request, input index_t start,
                                      output index_t first);
    logic found;
    found = 1'b0;
    first = '0;
    for (int e = DEPTH - 1; e >= 0; e--) begin
      if (request[e] && (index_t'(e) >= start)) begin
        found = 1'b1;
        first = index_t'(e);
      end
    end
    if (!found) begin
      for (int e = DEPTH - 1; e >= 0; e--) begin
        if (request[e]) begin
          found = 1'b1;
          first = index_t'(e);
        end
      end
    end
    return found;
  endfunction

  // Entry fields
  rob_id_t    [DEPTH-1:0]             rob_id_r;
  logic       [DEPTH-1:0]             rd_valid_r;
  preg_t      [DEPTH-1:0]             prd_r;
  mem_size_e  [DEPTH-1:0]             size_r;
  logic       [DEPTH-1:0]             unsigned_r;
  logic       [DEPTH-1:0]             lr_r;
  sq_id_t     [DEPTH-1:0]             bound_r;
  xlen_t      [DEPTH-1:0]             vaddr_r;
  footprint_t [DEPTH-1:0]             footprint_r;
  lanes_t     [DEPTH-1:0]             forward_r;

  // Entry state
  logic       [DEPTH-1:0]             retry_r;
  logic       [DEPTH-1:0]             wait_store_r;
  logic       [DEPTH-1:0]             hold_r;
  logic       [DEPTH-1:0]             passed_r;
  logic       [DEPTH-1:0]             fault_r;
  logic       [DEPTH-1:0]             fault_second_r;
  cause_t     [DEPTH-1:0]             cause_r;
  logic       [DEPTH-1:0][HALVES-1:0] need_r;
  logic       [DEPTH-1:0][HALVES-1:0] sent_r;
  logic       [DEPTH-1:0][HALVES-1:0] got_r;
  logic       [DEPTH-1:0]             done_r;
  logic       [DEPTH-1:0]             sent_done_r;
  logic       [DEPTH-1:0]             replay_r;
  logic       [DEPTH-1:0]             replay_sent_r;

  // Pointers
  lq_id_t                             head;
  lq_id_t                             tail;
  lsq_count_t                         free_count;
  lq_id_t                             flush_tail;

  logic       [DEPTH-1:0]             live;
  logic       [DEPTH-1:0]             allocate;
  lq_id_t     [DEPTH-1:0]             id;

  // Drop every uncommitted load on a flush
  assign flush_tail = lsq_advance(head, i_commit_count, DEPTH);

  fl_lsu_ring #(
      .DEPTH(DEPTH)
  ) u_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_alloc_valid(i_alloc_valid),
      .i_alloc_count(i_alloc_count),
      .i_head_step  (i_commit_count),
      .i_kill       (i_branch.kill),
      .i_kill_tail  (i_branch.lq_tail),
      .i_flush      (i_flush),
      .i_flush_tail (flush_tail),
      .o_head       (head),
      .o_tail       (tail),
      .o_free       (free_count),
      .o_id         (id),
      .o_live       (live),
      .o_allocate   (allocate)
  );

  assign o_tail = tail;
  assign o_free = free_count;

  // Order checks
  // Each check marks only the oldest younger load that overlaps it, because the replay flush
  // discards every younger entry anyway. Store checks also see the loads in the search
  // stage of every pipe in the same cycle, which did not yet see the store's address.
  order_check_t [PIPES-1:0] store_check;
  order_check_t [DC_LANES-1:0] load_check;
  order_key_t [DEPTH-1:0] entry_key;
  logic [PIPES-1:0] update_valid;
  logic [PIPES-1:0][IDX_W-1:0] update_index;
  order_key_t [PIPES-1:0] update_key;
  logic [DEPTH-1:0] open;
  logic [DEPTH-1:0] store_ready;
  logic [DEPTH-1:0] load_ready;
  logic [PIPES-1:0][DEPTH-1:0] store_mark;
  logic [DC_LANES-1:0][DEPTH-1:0] load_mark;
  logic [DEPTH-1:0] mark;
  accept_t [DC_LANES-1:0] accepted_r;
  logic [DEPTH-1:0] accepted_now_r;

  always_ff @(posedge clk) begin
    accepted_r <= i_accepted;
    accepted_now_r <= '0;
    for (int l = 0; l < DC_LANES; l++) begin
      if (i_accepted[l].valid) begin
        accepted_now_r[i_accepted[l].id.index] <= 1'b1;
      end
    end
    if (!rst_n) begin
      for (int l = 0; l < DC_LANES; l++) begin
        accepted_r[l].valid <= 1'b0;
      end
    end
  end

  // Build the compare keys
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      entry_key[e] = order_key(footprint_r[e]);
    end
    open = live & ~lr_r;
    store_ready = passed_r;
    load_ready = passed_r & ~accepted_now_r;
    for (int p = 0; p < PIPES; p++) begin
      store_check[p].valid = i_store_check[p].valid;
      store_check[p].bound = i_store_check[p].bound;
      store_check[p].key = order_key(i_store_check[p].footprint);
      update_valid[p] = i_update[p].valid;
      update_index[p] = i_update[p].index;
      update_key[p] = order_key(i_update[p].footprint);
    end
    for (int l = 0; l < DC_LANES; l++) begin
      load_check[l] = '0;
      load_check[l].valid = accepted_r[l].valid;
      load_check[l].bound = lsq_advance(accepted_r[l].id, count_t'(1), DEPTH);
      load_check[l].key.dword = accepted_r[l].dword;
      load_check[l].key.lanes[0] = accepted_r[l].lanes;
    end
  end

  // Run each check in its own instance, one layout unit each
  for (genvar p = 0; p < PIPES; p++) begin : g_store_order
    fl_lq_order #(
        .DEPTH (DEPTH),
        .CHECKS(1)
    ) u_order (
        .i_head        (head),
        .i_id          (id),
        .i_open        (open),
        .i_ready       (store_ready),
        .i_key         (entry_key),
        .i_update_valid(update_valid),
        .i_update_index(update_index),
        .i_update_key  (update_key),
        .i_check       (store_check[p]),
        .o_mark        (store_mark[p])
    );
  end

  for (genvar l = 0; l < DC_LANES; l++) begin : g_load_order
    fl_lq_order #(
        .DEPTH (DEPTH),
        .CHECKS(1)
    ) u_order (
        .i_head        (head),
        .i_id          (id),
        .i_open        (open),
        .i_ready       (load_ready),
        .i_key         (entry_key),
        .i_update_valid('0),
        .i_update_index(update_index),
        .i_update_key  (update_key),
        .i_check       (load_check[l]),
        .o_mark        (load_mark[l])
    );
  end

  always_comb begin
    mark = '0;
    for (int p = 0; p < PIPES; p++) begin
      mark |= store_mark[p];
    end
    for (int l = 0; l < DC_LANES; l++) begin
      mark |= load_mark[l];
    end
  end


  // Pick the oldest rejected request to send again
  always_comb begin
    logic [DEPTH-1:0] unsent;
    logic found;
    index_t pick;
    logic half;
    for (int e = 0; e < DEPTH; e++) begin
      unsent[e] = live[e] && passed_r[e] && (!fault_r[e] || fault_second_r[e]) &&
          (|(need_r[e] & ~sent_r[e]));
    end
    found = first_from(unsent, head.index, pick);
    half = !(need_r[pick][0] && !sent_r[pick][0]);

    o_resend = '0;
    o_resend.valid = found;
    o_resend.id = id[pick];
    o_resend.half = half;
    o_resend.req.op = DC_LOAD;
    o_resend.req.paddr = {footprint_r[pick].dword[half], half ? 3'b000 : vaddr_r[pick][2:0]};
    o_resend.req.size = size_r[pick];
    o_resend.req.mask = footprint_r[pick].lanes[half];
    o_resend.req.amo = AMO_SWAP;
    o_resend_fill = footprint_r[pick].lanes[half] & ~forward_r[pick];
  end

  // Pick a load to search again
  index_t retry_index;
  always_comb begin
    logic found;
    found = 1'b0;
    retry_index = '0;
    for (int e = DEPTH - 1; e >= 0; e--) begin
      if (live[e] && retry_r[e]) begin
        found = 1'b1;
        retry_index = index_t'(e);
      end
    end
    o_retry = '0;
    o_retry.valid = found;
    o_retry.from_queue = 1'b1;
    o_retry.cls = lr_r[retry_index] ? UC_LR : UC_LOAD;
    o_retry.op = lr_r[retry_index] ? OP_LR : OP_LOAD;
    o_retry.size = size_r[retry_index];
    o_retry.is_unsigned = unsigned_r[retry_index];
    o_retry.vaddr = vaddr_r[retry_index];
    o_retry.rd_valid = rd_valid_r[retry_index];
    o_retry.prd = prd_r[retry_index];
    o_retry.rob_id = rob_id_r[retry_index];
    o_retry.lq_id = id[retry_index];
    o_retry.sq_id = bound_r[retry_index];
    o_retry.footprint = footprint_r[retry_index];
  end

  // Pick a finished load for each cluster
  logic [DEPTH-1:0] finished;
  index_t [NUM_CLUSTERS-1:0] pick_index;

  // Hold a fault of the second part until the first part has answered, because an error on
  // the first part takes precedence for tval. The first part is still resent meanwhile.
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      finished[e] = live[e] && !done_r[e] &&
          ((fault_r[e] && !(fault_second_r[e] && need_r[e][0] && !got_r[e][0])) ||
           (passed_r[e] && ((need_r[e] & ~got_r[e]) == '0)));
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      logic found;
      found = 1'b0;
      pick_index[c] = '0;
      for (int e = DEPTH - 1; e >= 0; e--) begin
        if (finished[e] && (prd_r[e].subset == cluster_t'(c))) begin
          found = 1'b1;
          pick_index[c] = index_t'(e);
        end
      end
      o_pick[c] = '0;
      o_pick[c].valid = found && !i_pick_block[c];
      o_pick[c].id = id[pick_index[c]];
      o_pick[c].rob_id = rob_id_r[pick_index[c]];
      o_pick[c].rd_valid = rd_valid_r[pick_index[c]];
      o_pick[c].prd = prd_r[pick_index[c]];
      o_pick[c].size = size_r[pick_index[c]];
      o_pick[c].is_unsigned = unsigned_r[pick_index[c]];
      o_pick[c].fault = fault_r[pick_index[c]];
      o_pick[c].fault_second = fault_second_r[pick_index[c]];
      o_pick[c].cause = cause_r[pick_index[c]];
      o_pick[c].vaddr = vaddr_r[pick_index[c]];
      o_sent_replay[c] = replay_r[i_sent_index[c]] || mark[i_sent_index[c]];
    end
  end

  // Pick a replay mark to send on its own
  // Send the oldest waiting mark first. A store's completion can take another port in the
  // cycle its mark waits here, and only a mark at or before its victim stops that load from
  // committing with the early value.
  index_t replay_index;
  always_comb begin
    logic [DEPTH-1:0] waiting;
    logic found;
    for (int e = 0; e < DEPTH; e++) begin
      waiting[e] = live[e] && sent_done_r[e] && replay_r[e] && !replay_sent_r[e];
    end

    // Take the first mark at or after the head
    found = first_from(waiting, head.index, replay_index);
    o_replay = '0;
    o_replay.valid = found;
    o_replay.rob_id = rob_id_r[replay_index];
    o_replay.replay = 1'b1;
  end

  // Write the entry fields
  always_ff @(posedge clk) begin
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      if (i_dispatch_valid && i_dispatch_slot_valid[s] &&
          (i_dispatch_uop[s].cls inside {UC_LOAD, UC_LR})) begin
        rob_id_r[i_dispatch_uop[s].lq_id.index] <= i_dispatch_uop[s].rob_id;
        rd_valid_r[i_dispatch_uop[s].lq_id.index] <= i_dispatch_uop[s].rd_valid;
        prd_r[i_dispatch_uop[s].lq_id.index] <= i_dispatch_uop[s].prd;
        size_r[i_dispatch_uop[s].lq_id.index] <= i_dispatch_uop[s].mem_size;
        unsigned_r[i_dispatch_uop[s].lq_id.index] <= i_dispatch_uop[s].mem_unsigned;
        lr_r[i_dispatch_uop[s].lq_id.index] <= i_dispatch_uop[s].cls == UC_LR;
        bound_r[i_dispatch_uop[s].lq_id.index] <= i_dispatch_uop[s].sq_id;
      end
    end
    for (int p = 0; p < PIPES; p++) begin
      if (i_update[p].valid) begin
        vaddr_r[i_update[p].index] <= i_update[p].vaddr;
        footprint_r[i_update[p].index] <= i_update[p].footprint;
        if (i_update[p].pass == PASS_DONE) begin
          forward_r[i_update[p].index] <= i_update[p].forward_lanes;
        end
      end
    end
  end

  // Place the data writes
  // A response writes its cache bytes and the bytes that its load forwarded, on the port of
  // its lane. A fully forwarded load takes a port that no response uses, and searches again
  // if none is left. A load whose forwarded bytes did not go out with an accepted request
  // searches again too, because only the tag slot of that request holds them.
  logic       [DC_LANES-1:0] write_valid;
  index_t     [DC_LANES-1:0] write_index;
  lanes_t     [DC_LANES-1:0] write_lanes;
  lane_data_t [DC_LANES-1:0] write_data;
  logic       [   PIPES-1:0] update_lost;

  always_comb begin
    for (int l = 0; l < DC_LANES; l++) begin
      write_valid[l] = i_resp[l].valid && !i_resp[l].store && !i_resp[l].atomic;
      write_index[l] = i_resp[l].index;
      write_lanes[l] = i_resp[l].write;
      write_data[l]  = i_resp[l].data;
    end
    for (int p = 0; p < PIPES; p++) begin
      logic accepted;
      logic placed;
      accepted = 1'b0;
      placed   = 1'b0;
      for (int l = 0; l < DC_LANES; l++) begin
        if (i_accepted[l].valid && (i_accepted[l].id.index == i_update[p].index)) begin
          accepted = 1'b1;
        end
      end
      update_lost[p] = 1'b0;
      if (i_update[p].valid && (i_update[p].pass == PASS_DONE)) begin
        if (i_update[p].need == '0) begin
          for (int l = 0; l < DC_LANES; l++) begin
            if (!placed && !write_valid[l]) begin
              placed = 1'b1;
              write_valid[l] = 1'b1;
              write_index[l] = i_update[p].index;
              write_lanes[l] = i_update[p].forward_lanes;
              write_data[l] = i_update[p].forward_data;
            end
          end
          update_lost[p] = !placed;
        end else begin
          update_lost[p] = (i_update[p].forward_lanes != '0) && !accepted;
        end
      end
    end
  end

  fl_lq_data #(
      .DEPTH(DEPTH)
  ) u_data (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_write_valid(write_valid),
      .i_write_index(write_index),
      .i_write_lanes(write_lanes),
      .i_write_data (write_data),
      .i_read_index (i_read_index),
      .o_read_data  (o_read_data)
  );

  // Step the entry state
  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (i_store_event && wait_store_r[e]) begin
        wait_store_r[e] <= 1'b0;
        retry_r[e] <= 1'b1;
      end
      if ((!i_hold_active || (rob_id_r[e] == i_rob_head)) && hold_r[e]) begin
        hold_r[e]  <= 1'b0;
        retry_r[e] <= 1'b1;
      end
      if (mark[e]) begin
        replay_r[e] <= 1'b1;
      end
    end
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      if (i_dispatch_valid && i_dispatch_slot_valid[s] && (i_dispatch_uop[s].cls == UC_LR)) begin
        done_r[i_dispatch_uop[s].lq_id.index] <= 1'b1;
        sent_done_r[i_dispatch_uop[s].lq_id.index] <= 1'b1;
      end
    end
    if (i_retry_taken) begin
      retry_r[retry_index] <= 1'b0;
    end
    for (int p = 0; p < PIPES; p++) begin
      if (i_update[p].valid) begin
        unique case (i_update[p].pass)
          PASS_RETRY: retry_r[i_update[p].index] <= 1'b1;
          PASS_WAIT_STORE: begin
            wait_store_r[i_update[p].index] <= !i_store_event;
            retry_r[i_update[p].index] <= i_store_event;
          end
          PASS_HOLD: begin
            hold_r[i_update[p].index] <= i_hold_active &&
                (rob_id_r[i_update[p].index] != i_rob_head);
            retry_r[i_update[p].index] <= !i_hold_active ||
                (rob_id_r[i_update[p].index] == i_rob_head);
          end
          PASS_FAULT: begin
            fault_r[i_update[p].index] <= !lr_r[i_update[p].index];
            cause_r[i_update[p].index] <= i_update[p].cause;
          end
          default: begin
            if (update_lost[p]) begin
              retry_r[i_update[p].index] <= 1'b1;
            end else begin
              passed_r[i_update[p].index] <= !lr_r[i_update[p].index];
              need_r[i_update[p].index]   <= i_update[p].need;
            end
          end
        endcase
      end
    end
    for (int l = 0; l < DC_LANES; l++) begin
      if (i_accepted[l].valid) begin
        sent_r[i_accepted[l].id.index][i_accepted[l].half] <= 1'b1;
      end
      if (i_resp[l].valid && !i_resp[l].store && !i_resp[l].atomic) begin
        got_r[i_resp[l].index][i_resp[l].half] <= 1'b1;
        if (i_resp[l].error) begin
          fault_r[i_resp[l].index] <= 1'b1;
          cause_r[i_resp[l].index] <= CAUSE_LOAD_ACCESS;
          if (i_resp[l].half && !fault_r[i_resp[l].index]) begin
            fault_second_r[i_resp[l].index] <= 1'b1;
          end
        end
      end
    end

    // Let an error on the first part win over one on the second
    for (int l = 0; l < DC_LANES; l++) begin
      if (i_resp[l].valid && !i_resp[l].store && !i_resp[l].atomic && i_resp[l].error &&
          !i_resp[l].half) begin
        fault_second_r[i_resp[l].index] <= 1'b0;
      end
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (o_pick[c].valid) begin
        done_r[pick_index[c]] <= 1'b1;
      end
      if (i_sent_valid[c]) begin
        sent_done_r[i_sent_index[c]]   <= 1'b1;
        replay_sent_r[i_sent_index[c]] <= o_sent_replay[c];
      end
    end
    if (i_replay_taken) begin
      replay_sent_r[replay_index] <= 1'b1;
    end

    // Clear new entries last, over any stale update of the entry they replace
    for (int e = 0; e < DEPTH; e++) begin
      if (allocate[e]) begin
        retry_r[e] <= 1'b0;
        wait_store_r[e] <= 1'b0;
        hold_r[e] <= 1'b0;
        passed_r[e] <= 1'b0;
        fault_r[e] <= 1'b0;
        fault_second_r[e] <= 1'b0;
        need_r[e] <= '0;
        sent_r[e] <= '0;
        got_r[e] <= '0;
        done_r[e] <= 1'b0;
        sent_done_r[e] <= 1'b0;
        replay_r[e] <= 1'b0;
        replay_sent_r[e] <= 1'b0;
      end
    end
    if (!rst_n) begin
      retry_r <= '0;
      wait_store_r <= '0;
      hold_r <= '0;
      passed_r <= '0;
      fault_r <= '0;
      fault_second_r <= '0;
      need_r <= '0;
      sent_r <= '0;
      got_r <= '0;
      done_r <= '0;
      sent_done_r <= '0;
      replay_r <= '0;
      replay_sent_r <= '0;
    end
  end

  // Check the handshakes
  assert property (@(posedge clk) disable iff (!rst_n) i_retry_taken |-> o_retry.valid)
  else $error("lq: retry taken with none offered");
  assert property (@(posedge clk) disable iff (!rst_n) i_replay_taken |-> o_replay.valid)
  else $error("lq: replay mark taken with none offered");
  for (genvar l = 0; l < DC_LANES; l++) begin : g_resp_check
    assert property (@(posedge clk) disable iff (!rst_n)
        i_resp[l].valid && !i_resp[l].store && !i_resp[l].atomic |->
        live[i_resp[l].index] && sent_r[i_resp[l].index][i_resp[l].half] &&
        !got_r[i_resp[l].index][i_resp[l].half])
    else
      $error(
          "lq: response for entry %0d half %0d that is not outstanding",
          i_resp[l].index,
          i_resp[l].half
      );
  end

endmodule
