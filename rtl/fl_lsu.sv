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

  // Queues
  pipe_op_t [PIPES-1:0] stdata;
  lq_update_t [PIPES-1:0] lq_update;
  sq_update_t [PIPES-1:0] sq_update;
  probe_t [PIPES-1:0] probe;
  probe_t [PIPES-1:0] store_check;
  forward_t [PIPES-1:0] forward;
  xlen_t atomic_data;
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
  logic [LSQ_IDX_W-1:0] atomic_index;
  pipe_op_t lq_retry;
  sq_retry_t sq_retry;
  logic lq_retry_taken;
  logic sq_retry_taken;
  complete_t sq_done;
  complete_t lq_replay;
  logic [2:0] side_taken;
  logic store_event;
  arrival_t [DC_LANES-1:0] arrival;
  logic [NUM_CLUSTERS-1:0][DC_LANES-1:0] arrival_kept;
  logic [NUM_CLUSTERS-1:0] result_full;
  logic [PIPES-1:0] pipe_held;
  logic [NUM_CLUSTERS-1:0] sent_valid;
  logic [NUM_CLUSTERS-1:0][LSQ_IDX_W-1:0] sent_index;
  logic [NUM_CLUSTERS-1:0] sent_replay;
  count_t commit_loads;
  count_t commit_stores;
  logic barrier_active;
  logic barrier_at_head;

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
      .i_store_event        (store_event),
      .i_hold_active        (barrier_active),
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
      .i_atomic_index       (atomic_index),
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

  // Pipe feed, commit counts and the fence barrier
  pipe_op_t [PIPES-1:0] pipe_in;

  fl_lsu_feed u_feed (
      .clk                  (clk),
      .rst_n                (rst_n),
      .i_dispatch_valid     (i_dispatch_valid),
      .i_dispatch_slot_valid(i_dispatch_slot_valid),
      .i_dispatch_uop       (i_dispatch_uop),
      .i_commit             (i_commit),
      .i_rob_head           (i_rob_head),
      .o_commit_loads       (commit_loads),
      .o_commit_stores      (commit_stores),
      .o_barrier_active     (barrier_active),
      .o_barrier_at_head    (barrier_at_head),
      .i_agu                (i_agu),
      .i_lq_retry           (lq_retry),
      .i_sq_retry           (sq_retry),
      .o_lq_retry_taken     (lq_retry_taken),
      .o_sq_retry_taken     (sq_retry_taken),
      .o_pipe_in            (pipe_in),
      .i_kill               (i_branch.kill),
      .i_kill_rob_id        (i_branch.rob_id),
      .i_flush              (i_flush)
  );

  // Pipes
  pipe_op_t [PIPES-1:0] atomic_in;
  complete_t [PIPES-1:0] atomic_fault;
  logic [PIPES-1:0] pipe_req_valid;
  logic [PIPES-1:0] pipe_req_half;
  lq_id_t [PIPES-1:0] pipe_req_id;
  dc_req_t [PIPES-1:0] pipe_req;
  lanes_t [PIPES-1:0] pipe_forward_lanes;
  lane_data_t [PIPES-1:0] pipe_forward_data;
  load_dest_t [PIPES-1:0] pipe_dest;
  logic [PIPES-1:0][2:0] pipe_offset;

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

    assign pipe_forward_lanes[c]    = lq_update[c].forward_lanes;
    assign pipe_forward_data[c]     = lq_update[c].forward_data;
    assign pipe_dest[c].rob_id      = lq_update[c].rob_id;
    assign pipe_dest[c].rd_valid    = lq_update[c].rd_valid;
    assign pipe_dest[c].prd         = lq_update[c].prd;
    assign pipe_dest[c].size        = lq_update[c].size;
    assign pipe_dest[c].is_unsigned = lq_update[c].is_unsigned;
    assign pipe_offset[c]           = lq_update[c].vaddr[2:0];
  end

  // Atomic at the head
  logic atomic_ready;
  dc_req_t atomic_req;
  tag_owner_t atomic_owner;
  logic atomic_lane_accept;
  logic atomic_wait_stores;
  atomic_result_t atomic_result;
  complete_t misc;

  fl_lsu_atomic u_atomic (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_atomic       (atomic_in),
      .i_fault        (atomic_fault),
      .i_store_drained(o_store_drained),
      .i_atomic_data  (atomic_data),
      .o_sq_accept    (atomic_accept),
      .o_sq_index     (atomic_index),
      .o_req_valid    (atomic_ready),
      .o_req          (atomic_req),
      .o_owner        (atomic_owner),
      .i_lane_accept  (atomic_lane_accept),
      .i_resp         (owned_resp),
      .o_wait_stores  (atomic_wait_stores),
      .i_rob_head     (i_rob_head),
      .i_head_closed  (i_head_closed),
      .o_head_sent    (o_head_sent),
      .o_result       (atomic_result),
      .o_misc         (misc),
      .i_misc_taken   (side_taken[1]),
      .i_flush        (i_flush)
  );

  // Cache lanes
  logic [DC_LANES-1:0] lane_free;
  dc_tag_t [DC_LANES-1:0] lane_tag;
  logic [DC_LANES-1:0] lane_take;
  tag_owner_t [DC_LANES-1:0] lane_owner;

  fl_lsu_lanes u_lanes (
      .clk                 (clk),
      .rst_n               (rst_n),
      .i_atomic_valid      (atomic_ready),
      .i_atomic_req        (atomic_req),
      .i_atomic_owner      (atomic_owner),
      .o_atomic_accept     (atomic_lane_accept),
      .i_drain             (drain),
      .i_drain_force       (drain_force),
      .i_atomic_wait       (atomic_wait_stores),
      .i_barrier_wait      (barrier_at_head),
      .o_drain_accept      (drain_accept),
      .i_resend            (resend),
      .i_resend_fill       (resend_fill),
      .i_resend_dest       (resend_dest),
      .i_resend_offset     (resend_offset),
      .i_pipe_valid        (pipe_req_valid),
      .i_pipe_held         (pipe_held),
      .i_pipe_half         (pipe_req_half),
      .i_pipe_id           (pipe_req_id),
      .i_pipe_req          (pipe_req),
      .i_pipe_forward_lanes(pipe_forward_lanes),
      .i_pipe_forward_data (pipe_forward_data),
      .i_pipe_dest         (pipe_dest),
      .i_pipe_offset       (pipe_offset),
      .i_lane_free         (lane_free),
      .i_lane_tag          (lane_tag),
      .o_dc_req_valid      (o_dc_req_valid),
      .i_dc_req_ready      (i_dc_req_ready),
      .o_dc_req            (o_dc_req),
      .o_take              (lane_take),
      .o_owner             (lane_owner),
      .o_load_accept       (load_accept_r),
      .i_branch            (i_branch),
      .i_flush             (i_flush)
  );

  fl_lsu_tags u_tags (
      .clk         (clk),
      .rst_n       (rst_n),
      .o_lane_free (lane_free),
      .o_lane_tag  (lane_tag),
      .i_take      (lane_take),
      .i_owner     (lane_owner),
      .i_resp_valid(i_dc_resp_valid),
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
      .o_sent_valid (sent_valid),
      .o_sent_index (sent_index),
      .i_sent_replay(sent_replay),
      .i_side       ({sq_done, misc, lq_replay}),
      .o_side_taken (side_taken),
      .o_load_wakeup(o_load_wakeup),
      .o_load_result(o_load_result),
      .o_complete   (o_complete),
      .i_branch     (i_branch),
      .i_flush      (i_flush)
  );

  // Check the atomic's order against the store drain
  assert property (@(posedge clk) disable iff (!rst_n)
      o_dc_req_valid[0] && (o_dc_req[0].op inside {DC_AMO, DC_LR, DC_SC}) |-> o_store_drained)
  else $error("lsu: atomic sent before the older stores were written");

endmodule
