// Load-store unit

module fl_lsu
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter int LQ_DEPTH = LQ_DEPTH_DEFAULT,
    parameter int SQ_DEPTH = SQ_DEPTH_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Allocation and dispatch
    output lq_id_t                        o_lq_tail,
    output sq_id_t                        o_sq_tail,
    output lsq_count_t                    o_lq_free,
    output lsq_count_t                    o_sq_free,
    input  logic                          i_alloc_valid,
    input  count_t                        i_lq_alloc_count,
    input  count_t                        i_sq_alloc_count,
    input  logic                          i_dispatch_valid,
    input  logic       [RENAME_WIDTH-1:0] i_dispatch_slot_valid,
    input  uop_t       [RENAME_WIDTH-1:0] i_dispatch_uop,

    // Memory micro-ops from the clusters
    input agu_t [NUM_CLUSTERS-1:0] i_agu,

    // DTLB
    output logic      [DC_LANES-1:0] o_tlb_req_valid,
    output tlb_req_t  [DC_LANES-1:0] o_tlb_req,
    input  tlb_resp_t [DC_LANES-1:0] i_tlb_resp,

    // Data cache
    output logic     [DC_LANES-1:0] o_dc_req_valid,
    input  logic     [DC_LANES-1:0] i_dc_req_ready,
    output dc_req_t  [DC_LANES-1:0] o_dc_req,
    input  logic     [DC_LANES-1:0] i_dc_resp_valid,
    input  dc_resp_t [DC_LANES-1:0] i_dc_resp,

    // Results and completions
    output wakeup_t   [NUM_CLUSTERS-1:0] o_load_wakeup,
    output result_t   [NUM_CLUSTERS-1:0] o_load_result,
    output complete_t [NUM_CLUSTERS-1:0] o_complete,

    // ROB
    input  rob_id_t                        i_rob_head,
    input  commit_reg_t [COMMIT_WIDTH-1:0] i_commit,
    output logic                           o_store_drained,
    output logic                           o_head_sent,
    input  logic                           i_head_closed,

    input mem_ctx_t      i_mem_ctx,
    input branch_bcast_t i_branch,
    input logic          i_flush
);

  // Atomic at the ROB head
  typedef enum logic [1:0] {
    ATOMIC_IDLE,
    ATOMIC_WAIT,
    ATOMIC_SENT,
    ATOMIC_DONE
  } atomic_state_e;

  // Ignore the neighbors' responses in the first cycle after reset
  logic started_r;

  always_ff @(posedge clk) begin
    started_r <= rst_n;
    if (!rst_n) begin
      started_r <= 1'b0;
    end
  end

  // Count committed loads and stores
  count_t commit_loads;
  count_t commit_stores;

  always_comb begin
    commit_loads  = '0;
    commit_stores = '0;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      commit_loads  = commit_loads + count_t'(i_commit[k].valid && i_commit[k].load);
      commit_stores = commit_stores + count_t'(i_commit[k].valid && i_commit[k].store);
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
    end else if (i_branch.kill) begin
      if (rob_older(i_branch.rob_id, barrier_first_r)) begin
        barrier_active_r <= 1'b0;
      end else if (rob_older(i_branch.rob_id, barrier_last_r)) begin
        barrier_last_r <= i_branch.rob_id;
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

  function automatic logic held(uop_class_e cls, rob_id_t rob_id);
    return (cls == UC_LOAD) && barrier_active_r && rob_older(barrier_first_r, rob_id);
  endfunction

  // Atomic at the head
  atomic_state_e atomic_state_r;
  pipe_op_t atomic_r;

  // Queues
  pipe_op_t [PIPES-1:0] stdata;
  lq_update_t [PIPES-1:0] lq_update;
  sq_update_t [PIPES-1:0] sq_update;
  probe_t [PIPES-1:0] probe;
  probe_t [PIPES-1:0] store_check;
  forward_t [PIPES-1:0] forward;
  xlen_t atomic_data;
  accept_t [DC_LANES-1:0] load_accept;
  accept_t [DC_LANES-1:0] load_accept_r;
  owned_resp_t [DC_LANES-1:0] owned_resp;
  resend_t resend;
  lanes_t resend_fill;
  load_dest_t resend_dest;
  logic [2:0] resend_offset;
  logic [LQ_DEPTH-1:0] load_fault;
  resend_t [DRAIN_WIDTH-1:0] drain;
  logic [DRAIN_WIDTH-1:0] drain_accept;
  logic drain_force;
  logic atomic_accept;
  pipe_op_t lq_retry;
  pipe_op_t sq_retry;
  logic lq_retry_taken;
  logic sq_retry_taken;
  complete_t sq_done;
  complete_t lq_replay;
  logic [2:0] side_taken;
  logic store_event;
  logic store_event_r;
  logic [NUM_CLUSTERS-1:0] result_hold;
  arrival_t [DC_LANES-1:0] arrival;
  logic [DC_LANES-1:0] arrival_kept;
  logic [NUM_CLUSTERS-1:0] result_full;
  logic [PIPES-1:0] pipe_held;
  logic [NUM_CLUSTERS-1:0] sent_valid;
  logic [NUM_CLUSTERS-1:0][LSQ_IDX_W-1:0] sent_index;
  logic [NUM_CLUSTERS-1:0] sent_replay;

  // Register what the lanes' ready decides before it reaches the LQ
  // A pipe load can be sent in the cycle it is killed, so its accept is dropped here.
  always_ff @(posedge clk) begin
    store_event_r <= store_event && rst_n;
    load_accept_r <= load_accept;
    for (int l = 0; l < DC_LANES; l++) begin
      load_accept_r[l].valid <= load_accept[l].valid &&
          !load_removed(load_accept[l].id, i_branch, i_flush);
    end
    if (!rst_n) begin
      for (int l = 0; l < DC_LANES; l++) begin
        load_accept_r[l].valid <= 1'b0;
      end
    end
  end

  fl_lq #(
      .DEPTH(LQ_DEPTH)
  ) u_lq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .o_tail               (o_lq_tail),
      .o_free               (o_lq_free),
      .i_alloc_valid        (i_alloc_valid),
      .i_alloc_count        (i_lq_alloc_count),
      .i_dispatch_valid     (i_dispatch_valid),
      .i_dispatch_slot_valid(i_dispatch_slot_valid),
      .i_dispatch_uop       (i_dispatch_uop),
      .i_update             (lq_update),
      .i_store_check        (store_check),
      .i_accepted           (load_accept_r),
      .i_resp               (owned_resp),
      .o_arrival            (arrival),
      .i_kept               (arrival_kept),
      .i_result_full        (result_full),
      .o_update_held        (pipe_held),
      .o_resend             (resend),
      .o_resend_fill        (resend_fill),
      .o_resend_dest        (resend_dest),
      .o_resend_offset      (resend_offset),
      .o_fault              (load_fault),
      .o_retry              (lq_retry),
      .i_retry_taken        (lq_retry_taken),
      .i_store_event        (store_event_r),
      .i_hold_active        (barrier_active_r),
      .i_rob_head           (i_rob_head),
      .i_sent_valid         (sent_valid),
      .i_sent_index         (sent_index),
      .o_sent_replay        (sent_replay),
      .o_replay             (lq_replay),
      .i_replay_taken       (side_taken[0]),
      .i_commit_count       (commit_loads),
      .i_branch             (i_branch),
      .i_flush              (i_flush)
  );

  fl_sq #(
      .DEPTH(SQ_DEPTH)
  ) u_sq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .o_tail               (o_sq_tail),
      .o_free               (o_sq_free),
      .i_alloc_valid        (i_alloc_valid),
      .i_alloc_count        (i_sq_alloc_count),
      .i_dispatch_valid     (i_dispatch_valid),
      .i_dispatch_slot_valid(i_dispatch_slot_valid),
      .i_dispatch_uop       (i_dispatch_uop),
      .i_update             (sq_update),
      .i_stdata             (stdata),
      .i_probe              (probe),
      .o_forward            (forward),
      .o_drain              (drain),
      .i_drain_accept       (drain_accept),
      .o_drain_force        (drain_force),
      .o_atomic_data        (atomic_data),
      .i_atomic_accept      (atomic_accept),
      .i_atomic_index       (atomic_r.sq_id.index),
      .i_resp               (owned_resp),
      .o_retry              (sq_retry),
      .i_retry_taken        (sq_retry_taken),
      .o_done               (sq_done),
      .i_done_taken         (side_taken[2]),
      .i_commit_count       (commit_stores),
      .o_store_drained      (o_store_drained),
      .o_event              (store_event),
      .i_branch             (i_branch),
      .i_flush              (i_flush)
  );

  // Feed the pipes: the cluster's micro-op, else a queue entry to search again
  pipe_op_t [PIPES-1:0] pipe_in;

  always_comb begin
    logic lq_placed;
    logic sq_placed;
    lq_placed = 1'b0;
    sq_placed = 1'b0;
    lq_retry_taken = 1'b0;
    sq_retry_taken = 1'b0;
    for (int c = 0; c < PIPES; c++) begin
      pipe_in[c] = '0;
      if (i_agu[c].valid) begin
        pipe_in[c].valid = 1'b1;
        pipe_in[c].cls = i_agu[c].cls;
        pipe_in[c].op = i_agu[c].op;
        pipe_in[c].size = i_agu[c].mem_size;
        pipe_in[c].is_unsigned = i_agu[c].mem_unsigned;
        pipe_in[c].vaddr = i_agu[c].vaddr;
        pipe_in[c].data = i_agu[c].data;
        pipe_in[c].rd_valid = i_agu[c].rd_valid;
        pipe_in[c].prd = i_agu[c].prd;
        pipe_in[c].rob_id = i_agu[c].rob_id;
        pipe_in[c].lq_id = i_agu[c].lq_id;
        pipe_in[c].sq_id = i_agu[c].sq_id;
      end else if (lq_retry.valid && !lq_placed) begin
        pipe_in[c] = lq_retry;
        lq_placed = 1'b1;
        lq_retry_taken = 1'b1;
      end else if (sq_retry.valid && !sq_placed) begin
        pipe_in[c] = sq_retry;
        sq_placed = 1'b1;
        sq_retry_taken = 1'b1;
      end
      pipe_in[c].hold = held(pipe_in[c].cls, pipe_in[c].rob_id);
    end
  end

  // Pipes
  pipe_op_t [PIPES-1:0] atomic_in;
  complete_t [PIPES-1:0] atomic_fault;
  logic [PIPES-1:0] pipe_req_valid;
  logic [PIPES-1:0] pipe_offer;
  logic [PIPES-1:0] pipe_req_half;
  lq_id_t [PIPES-1:0] pipe_req_id;
  dc_req_t [PIPES-1:0] pipe_req;

  for (genvar c = 0; c < PIPES; c++) begin : g_pipe
    fl_lsu_pipe u_pipe (
        .clk            (clk),
        .rst_n          (rst_n),
        .i_op           (pipe_in[c]),
        .i_mem_ctx      (i_mem_ctx),
        .o_tlb_req_valid(o_tlb_req_valid[c]),
        .o_tlb_req      (o_tlb_req[c]),
        .o_stdata       (stdata[c]),
        .i_tlb_resp     (i_tlb_resp[c]),
        .o_probe        (probe[c]),
        .o_sq_update    (sq_update[c]),
        .i_forward      (forward[c]),
        .o_lq_update    (lq_update[c]),
        .o_req_valid    (pipe_req_valid[c]),
        .o_req_half     (pipe_req_half[c]),
        .o_req_id       (pipe_req_id[c]),
        .o_req          (pipe_req[c]),
        .o_store_check  (store_check[c]),
        .o_atomic       (atomic_in[c]),
        .o_fault        (atomic_fault[c]),
        .i_branch       (i_branch),
        .i_flush        (i_flush)
    );
  end

  // Atomic at the head
  xlen_t atomic_value_r;
  logic atomic_error_r;
  complete_t misc_r;
  logic atomic_ready;
  logic atomic_lane_accept;
  logic atomic_respond;
  owned_resp_t atomic_resp;

  // Build the atomic's request a cycle ahead, once the older stores are written
  // The SQ reads the atomic's data at the drain pointer, which reaches the atomic's entry at
  // least a cycle before the last older store is answered.
  dc_req_t atomic_req_r;
  logic atomic_req_valid_r;

  always_ff @(posedge clk) begin
    atomic_req_valid_r <= (atomic_state_r == ATOMIC_WAIT) && o_store_drained && !i_flush;
    atomic_req_r <= '0;
    atomic_req_r.op <= (atomic_r.cls == UC_LR) ? DC_LR : (atomic_r.cls == UC_SC) ? DC_SC : DC_AMO;
    atomic_req_r.paddr <= {atomic_r.footprint.dword[0], atomic_r.vaddr[2:0]};
    atomic_req_r.size <= atomic_r.size;
    atomic_req_r.mask <= atomic_r.footprint.lanes[0];
    atomic_req_r.data <= to_lanes(atomic_data, atomic_r.vaddr[2:0]);
    atomic_req_r.amo <= amo_of(atomic_r.op);
    if (!rst_n) begin
      atomic_req_valid_r <= 1'b0;
    end
  end

  always_comb begin
    atomic_ready = (atomic_state_r == ATOMIC_WAIT) && atomic_req_valid_r && o_store_drained &&
        !i_head_closed;
    atomic_respond = 1'b0;
    atomic_resp = '0;
    for (int l = 0; l < DC_LANES; l++) begin
      if (owned_resp[l].valid && owned_resp[l].atomic) begin
        atomic_respond = 1'b1;
        atomic_resp = owned_resp[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < PIPES; c++) begin
      if (atomic_fault[c].valid) begin
        misc_r <= atomic_fault[c];
      end
      if (atomic_in[c].valid) begin
        atomic_r <= atomic_in[c];
        atomic_state_r <= ATOMIC_WAIT;
      end
    end
    if (side_taken[1]) begin
      misc_r.valid <= 1'b0;
    end
    if (atomic_lane_accept) begin
      atomic_state_r <= ATOMIC_SENT;
    end
    if (atomic_respond && (atomic_state_r == ATOMIC_SENT)) begin
      atomic_state_r <= ATOMIC_DONE;
      atomic_error_r <= atomic_resp.error;
      atomic_value_r <= (atomic_r.cls == UC_SC) ? atomic_resp.data : load_extend(
          from_lanes(atomic_resp.data, atomic_r.vaddr[2:0]), atomic_r.size, 1'b0
      );
    end
    if (atomic_state_r == ATOMIC_DONE) begin
      atomic_state_r <= ATOMIC_IDLE;
    end
    if (!rst_n || i_flush) begin
      atomic_state_r <= ATOMIC_IDLE;
      misc_r.valid   <= 1'b0;
    end
  end

  // Keep the sent mark until the atomic leaves the ROB head
  logic head_sent_r;

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      head_sent_r <= 1'b0;
    end else if (atomic_lane_accept) begin
      head_sent_r <= 1'b1;
    end else if (atomic_r.rob_id != i_rob_head) begin
      head_sent_r <= 1'b0;
    end
  end

  assign o_head_sent = head_sent_r && (atomic_r.rob_id == i_rob_head);

  // Hand the atomic result to the writeback
  atomic_result_t atomic_result;

  always_comb begin
    atomic_result = '0;
    atomic_result.valid = atomic_state_r == ATOMIC_DONE;
    atomic_result.rob_id = atomic_r.rob_id;
    atomic_result.rd_valid = atomic_r.rd_valid;
    atomic_result.prd = atomic_r.prd;
    atomic_result.fault = atomic_error_r;
    atomic_result.cause = (atomic_r.cls == UC_LR) ? CAUSE_LOAD_ACCESS : CAUSE_STORE_ACCESS;
    atomic_result.tval = atomic_r.vaddr;
    atomic_result.value = atomic_value_r;

    // Keep port 0 free two cycles on while a replay mark or a fault waits for a port
    result_hold = '0;
    result_hold[0] = lq_replay.valid;
  end

  // Hold back a pipe load whose result buffer is full
  // Its request counts as rejected and is sent again once the buffer has room, so that the
  // dropped responses of a full cluster do not take cache lanes and banks from the resend.
  assign pipe_offer = pipe_req_valid & ~pipe_held;

  // Cache lanes
  logic [DC_LANES-1:0] lane_free;
  dc_tag_t [DC_LANES-1:0] lane_tag;
  logic [DC_LANES-1:0] lane_take;
  tag_owner_t [DC_LANES-1:0] lane_owner;
  logic [DC_LANES-1:0] lane_used;
  logic store_forced;
  logic head_wait;

  logic [DC_LANES-1:0] lane_store;
  logic [DC_LANES-1:0][$clog2(DRAIN_WIDTH)-1:0] lane_drain;

  always_comb begin
    logic [DC_LANES-1:0] lane_idle;
    logic [DC_LANES-1:0] lane_younger;
    logic [DC_LANES-1:0] resend_lane;
    int drain_next;

    head_wait = ((atomic_state_r == ATOMIC_WAIT) && !o_store_drained) ||
        (barrier_active_r && (barrier_first_r == i_rob_head));
    store_forced = drain[0].valid && (drain_force || head_wait);
    drain_next = 0;
    lane_used = '0;
    lane_store = '0;
    lane_drain = '0;
    o_dc_req = '0;
    lane_owner = '0;
    load_accept = '0;
    atomic_accept = 1'b0;
    atomic_lane_accept = 1'b0;
    drain_accept = '0;

    // Give the atomic lane 0 and a forced store the last lane
    if (atomic_ready) begin
      lane_used[0] = 1'b1;
      o_dc_req[0] = atomic_req_r;
      lane_owner[0].store = atomic_r.cls != UC_LR;
      lane_owner[0].atomic = 1'b1;
      lane_owner[0].id = (atomic_r.cls == UC_LR) ? atomic_r.lq_id : atomic_r.sq_id;
    end
    if (store_forced) begin
      lane_used[DC_LANES-1] = 1'b1;
      lane_store[DC_LANES-1] = 1'b1;
      drain_next = 1;
    end

    // Give the oldest rejected load a free lane, else the lane of a younger pipe load
    // A pipe load that loses its lane this way is rejected as if its lane were not ready, and
    // is sent again from its LQ entry.
    for (int l = 0; l < DC_LANES; l++) begin
      lane_idle[l] = lane_free[l] && !lane_used[l] && !pipe_offer[l];
      lane_younger[l] = lane_free[l] && !lane_used[l] && pipe_offer[l] &&
          before_bound(resend.id, pipe_req_id[l]);
    end
    resend_lane = (lane_idle != '0) ? (lane_idle & (~lane_idle + 1'b1)) :
        (lane_younger & (~lane_younger + 1'b1));
    for (int l = 0; l < DC_LANES; l++) begin
      if (resend.valid && resend_lane[l]) begin
        lane_used[l] = 1'b1;
        o_dc_req[l] = resend.req;
        lane_owner[l].half = resend.half;
        lane_owner[l].id = resend.id;
        lane_owner[l].fill = resend_fill;
        lane_owner[l].dest = resend_dest;
        lane_owner[l].offset = resend_offset;
      end
    end

    // Give each pipe its own lane for a load
    for (int c = 0; c < PIPES; c++) begin
      if (pipe_offer[c] && !lane_used[c]) begin
        lane_used[c] = 1'b1;
        o_dc_req[c] = pipe_req[c];
        lane_owner[c].half = pipe_req_half[c];
        lane_owner[c].id = pipe_req_id[c];
        lane_owner[c].fill = pipe_req[c].mask & ~lq_update[c].forward_lanes;
        lane_owner[c].forward_lanes = lq_update[c].forward_lanes;
        lane_owner[c].forward_data = lq_update[c].forward_data;
        lane_owner[c].dest.rob_id = lq_update[c].rob_id;
        lane_owner[c].dest.rd_valid = lq_update[c].rd_valid;
        lane_owner[c].dest.prd = lq_update[c].prd;
        lane_owner[c].dest.size = lq_update[c].size;
        lane_owner[c].dest.is_unsigned = lq_update[c].is_unsigned;
        lane_owner[c].offset = lq_update[c].vaddr[2:0];
      end
    end

    // Fill the other lanes with the stores, oldest first
    for (int l = 0; l < DC_LANES; l++) begin
      if (!lane_used[l] && (drain_next < DRAIN_WIDTH) && drain[drain_next].valid) begin
        lane_used[l]  = 1'b1;
        lane_store[l] = 1'b1;
        lane_drain[l] = drain_next[$clog2(DRAIN_WIDTH)-1:0];
        drain_next++;
      end
    end
    for (int l = 0; l < DC_LANES; l++) begin
      if (lane_store[l]) begin
        o_dc_req[l] = drain[lane_drain[l]].req;
        lane_owner[l].store = 1'b1;
        lane_owner[l].half = drain[lane_drain[l]].half;
        lane_owner[l].id = drain[lane_drain[l]].id;
      end
    end

    for (int l = 0; l < DC_LANES; l++) begin
      o_dc_req[l].tag = lane_tag[l];
      o_dc_req_valid[l] = lane_used[l] && lane_free[l] && rst_n;
      lane_take[l] = o_dc_req_valid[l] && i_dc_req_ready[l];
      if (lane_take[l] && (o_dc_req[l].op inside {DC_LOAD, DC_LR})) begin
        load_accept[l].valid = 1'b1;
        load_accept[l].id = lane_owner[l].id;
        load_accept[l].half = lane_owner[l].half;
        load_accept[l].dword = o_dc_req[l].paddr[PADDR_W-1:3];
        load_accept[l].lanes = o_dc_req[l].mask;
      end
      if (lane_store[l] && lane_take[l]) begin
        drain_accept[lane_drain[l]] = 1'b1;
      end
    end
    atomic_lane_accept = atomic_ready && lane_take[0];
    atomic_accept = atomic_lane_accept && (atomic_r.cls != UC_LR);
  end

  fl_lsu_tags u_tags (
      .clk         (clk),
      .rst_n       (rst_n),
      .o_lane_free (lane_free),
      .o_lane_tag  (lane_tag),
      .i_take      (lane_take),
      .i_owner     (lane_owner),
      .i_resp_valid(i_dc_resp_valid & {DC_LANES{started_r}}),
      .i_resp      (i_dc_resp),
      .o_resp      (owned_resp),
      .i_load_fault((2 ** LSQ_IDX_W)'(load_fault)),
      .i_branch    (i_branch),
      .i_flush     (i_flush)
  );

  // Results and completions
  fl_lsu_writeback u_writeback (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_arrival    (arrival),
      .o_kept       (arrival_kept),
      .o_full       (result_full),
      .i_atomic     (atomic_result),
      .i_hold       (result_hold),
      .o_sent_valid (sent_valid),
      .o_sent_index (sent_index),
      .i_sent_replay(sent_replay),
      .i_side       ({sq_done, misc_r, lq_replay}),
      .o_side_taken (side_taken),
      .o_load_wakeup(o_load_wakeup),
      .o_load_result(o_load_result),
      .o_complete   (o_complete),
      .i_branch     (i_branch),
      .i_flush      (i_flush)
  );

  // Check lanes, tags and the atomic order
  for (genvar l = 0; l < DC_LANES; l++) begin : g_lane_check
    for (genvar m = 0; m < l; m++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          o_dc_req_valid[l] && o_dc_req_valid[m] |-> o_dc_req[l].tag != o_dc_req[m].tag)
      else $error("lsu: lanes %0d and %0d offer tag %0d", m, l, o_dc_req[l].tag);
      assert property (@(posedge clk) disable iff (!rst_n)
          o_dc_req_valid[l] && o_dc_req_valid[m] && (o_dc_req[l].op == DC_STORE) &&
          (o_dc_req[m].op == DC_STORE) && (o_dc_req[l].paddr[PADDR_W-1:3] == o_dc_req[m].paddr[PADDR_W-1:3])
          |-> !(|(o_dc_req[l].mask & o_dc_req[m].mask)))
      else $error("lsu: stores on lanes %0d and %0d share a byte", m, l);
    end
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      o_dc_req_valid[0] && (o_dc_req[0].op inside {DC_AMO, DC_LR, DC_SC}) |-> o_store_drained)
  else $error("lsu: atomic sent before the older stores were written");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {atomic_fault[0].valid, atomic_fault[1].valid, atomic_fault[2].valid, atomic_fault[3].valid}
  ))
  else $error("lsu: two head micro-ops fault in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n)
      (|{atomic_in[0].valid, atomic_in[1].valid, atomic_in[2].valid, atomic_in[3].valid}) |->
      atomic_state_r == ATOMIC_IDLE)
  else $error("lsu: second atomic while one is in flight");
  assert property (@(posedge clk) disable iff (!rst_n) misc_r.valid && !side_taken[1] |=>
      misc_r.valid)
  else $error("lsu: head completion lost");

endmodule
