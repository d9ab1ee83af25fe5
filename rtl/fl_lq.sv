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

    // Ordering checks: store addresses in the search stage, and load requests taken in the
    // previous cycle
    input probe_t  [PIPES-1:0]    i_store_check,
    input accept_t [DC_LANES-1:0] i_accepted,

    // Cache responses, the load bytes they carry to the result buffers, and the lanes that found
    // room in each buffer
    input  owned_resp_t [    DC_LANES-1:0]               i_resp,
    output arrival_t    [    DC_LANES-1:0]               o_arrival,
    input  logic        [NUM_CLUSTERS-1:0][DC_LANES-1:0] i_kept,
    input  logic        [NUM_CLUSTERS-1:0]               i_result_full,
    output logic        [       PIPES-1:0]               o_update_held,

    // Requests sent again after a rejection, and fault flags for the tag pool
    output resend_t                o_resend,
    output lanes_t                 o_resend_fill,
    output load_dest_t             o_resend_dest,
    output logic       [      2:0] o_resend_offset,
    output logic       [DEPTH-1:0] o_fault,

    // Searches started again
    output pipe_op_t o_retry,
    input  logic     i_retry_taken,
    input  logic     i_store_event,
    input  logic     i_hold_active,
    input  rob_id_t  i_rob_head,

    // Completions sent, marks of loads that already completed, and faults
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

  // Slices of the address fields
  localparam int FOOTPRINT_W = $bits(footprint_t);
  localparam int FOOTPRINT_SLICES = 6;
  localparam int FOOTPRINT_SLICE_W = (FOOTPRINT_W + FOOTPRINT_SLICES - 1) / FOOTPRINT_SLICES;
  localparam int VADDR_SLICES = 8;
  localparam int VADDR_SLICE_W = XLEN / VADDR_SLICES;

  // Reads of the virtual address: the retry and the fault sent on the side port
  localparam int VADDR_RETRY = 0;
  localparam int VADDR_SIDE = 1;
  localparam int VADDR_READS = 2;

  localparam int OFFSET_W = 3;

  typedef logic [IDX_W-1:0] index_t;
  typedef logic [FOOTPRINT_SLICES*FOOTPRINT_SLICE_W-1:0] footprint_bits_t;

  // Pointers
  lq_id_t                 head;
  lq_id_t                 tail;
  lsq_count_t             free_count;
  lq_id_t                 head_next;

  logic       [DEPTH-1:0] live;
  logic       [DEPTH-1:0] allocate;
  lq_id_t     [DEPTH-1:0] id;

  // Keep the ring pointers
  // A flush drops every uncommitted load, so the tail moves to the head's next value, which already
  // steps over the loads that commit in that cycle.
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
      .i_flush_tail (head_next),
      .o_head       (head),
      .o_head_next  (head_next),
      .o_tail       (tail),
      .o_free       (free_count),
      .o_id         (id),
      .o_live       (live),
      .o_allocate   (allocate)
  );

  assign o_tail = tail;
  assign o_free = free_count;

  // Picked entries
  logic retry_valid;
  index_t retry_index;
  logic resend_valid;
  index_t resend_index;
  logic resend_half;
  logic replay_valid;
  index_t replay_index;
  logic fault_valid;
  index_t fault_index;
  index_t side_index;

  // Address fields written by the pipes
  // They are written whatever this cycle's kill, like the entry status. Every read of a field
  // follows a pass of the entry's current load, which writes the field again.
  logic [PIPES-1:0] update_staged;
  logic [PIPES-1:0] forward_write;
  logic [PIPES-1:0][IDX_W-1:0] update_index;
  footprint_bits_t [PIPES-1:0] update_footprint;
  xlen_t [PIPES-1:0] update_vaddr;
  lanes_t [PIPES-1:0] update_forward;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      update_staged[p] = i_update[p].staged;
      update_index[p] = i_update[p].index;
      update_footprint[p] = footprint_bits_t'(i_update[p].footprint);
      update_vaddr[p] = i_update[p].vaddr;
      update_forward[p] = i_update[p].forward_lanes;
    end
  end

  // Fields written at dispatch
  logic [DEPTH-1:0] lr_written;
  logic [DEPTH-1:0] lr;
  cluster_t [DEPTH-1:0] subset;
  logic [DEPTH-1:0] head_match;
  lq_fields_t retry_fields;
  load_dest_t resend_dest;
  rob_id_t side_rob_id;

  fl_lq_fields #(
      .DEPTH(DEPTH)
  ) u_fields (
      .clk                  (clk),
      .rst_n                (rst_n),
      .i_dispatch_valid     (i_dispatch_valid),
      .i_dispatch_slot_valid(i_dispatch_slot_valid),
      .i_dispatch_uop       (i_dispatch_uop),
      .o_lr_written         (lr_written),
      .o_lr                 (lr),
      .o_subset             (subset),
      .i_rob_head           (i_rob_head),
      .o_head_match         (head_match),
      .i_retry_index        (retry_index),
      .o_retry              (retry_fields),
      .i_resend_index       (resend_index),
      .o_resend             (resend_dest),
      .i_side_index         (side_index),
      .o_side_rob_id        (side_rob_id)
  );

  footprint_bits_t [DEPTH-1:0] footprint_entry;
  footprint_bits_t retry_footprint_bits;
  footprint_bits_t resend_footprint_bits;

  for (genvar f = 0; f < FOOTPRINT_SLICES; f++) begin : g_footprint
    localparam int LOW = f * FOOTPRINT_SLICE_W;

    logic [PIPES-1:0][FOOTPRINT_SLICE_W-1:0] slice_write;
    logic [DEPTH-1:0][FOOTPRINT_SLICE_W-1:0] slice_entry;
    logic [1:0][FOOTPRINT_SLICE_W-1:0] slice_read;

    always_comb begin
      for (int p = 0; p < PIPES; p++) begin
        slice_write[p] = update_footprint[p][LOW+:FOOTPRINT_SLICE_W];
      end
    end

    fl_lq_address #(
        .DEPTH(DEPTH),
        .WIDTH(FOOTPRINT_SLICE_W),
        .READS(2)
    ) u_footprint (
        .clk          (clk),
        .rst_n        (rst_n),
        .i_write_valid(update_staged),
        .i_write_index(update_index),
        .i_write_data (slice_write),
        .o_entry      (slice_entry),
        .i_read_index ({resend_index, retry_index}),
        .o_read_data  (slice_read)
    );

    always_comb begin
      for (int e = 0; e < DEPTH; e++) begin
        footprint_entry[e][LOW+:FOOTPRINT_SLICE_W] = slice_entry[e];
      end
    end

    assign retry_footprint_bits[LOW+:FOOTPRINT_SLICE_W]  = slice_read[0];
    assign resend_footprint_bits[LOW+:FOOTPRINT_SLICE_W] = slice_read[1];
  end

  logic [VADDR_READS-1:0][IDX_W-1:0] vaddr_read_index;
  xlen_t [VADDR_READS-1:0] vaddr_read;

  always_comb begin
    vaddr_read_index[VADDR_RETRY] = retry_index;
    vaddr_read_index[VADDR_SIDE]  = side_index;
  end

  for (genvar v = 0; v < VADDR_SLICES; v++) begin : g_vaddr
    localparam int LOW = v * VADDR_SLICE_W;

    logic [PIPES-1:0][VADDR_SLICE_W-1:0] slice_write;
    logic [VADDR_READS-1:0][VADDR_SLICE_W-1:0] slice_read;

    always_comb begin
      for (int p = 0; p < PIPES; p++) begin
        slice_write[p] = update_vaddr[p][LOW+:VADDR_SLICE_W];
      end
    end

    fl_lq_address #(
        .DEPTH(DEPTH),
        .WIDTH(VADDR_SLICE_W),
        .READS(VADDR_READS)
    ) u_vaddr (
        .clk          (clk),
        .rst_n        (rst_n),
        .i_write_valid(update_staged),
        .i_write_index(update_index),
        .i_write_data (slice_write),
        .o_entry      (),
        .i_read_index (vaddr_read_index),
        .o_read_data  (slice_read)
    );

    always_comb begin
      for (int r = 0; r < VADDR_READS; r++) begin
        vaddr_read[r][LOW+:VADDR_SLICE_W] = slice_read[r];
      end
    end
  end

  // Keep the access offset apart for the resend
  // The responses take their offset from the tag slot instead.
  logic [PIPES-1:0][OFFSET_W-1:0] update_offset;
  logic [OFFSET_W-1:0] resend_offset;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      update_offset[p] = update_vaddr[p][OFFSET_W-1:0];
    end
  end

  fl_lq_address #(
      .DEPTH(DEPTH),
      .WIDTH(OFFSET_W),
      .READS(1)
  ) u_offset (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_write_valid(update_staged),
      .i_write_index(update_index),
      .i_write_data (update_offset),
      .o_entry      (),
      .i_read_index (resend_index),
      .o_read_data  (resend_offset)
  );

  // Keep the forwarded lanes of a finished pass only
  lanes_t resend_forward;
  lanes_t [DEPTH-1:0] forward_entry;

  fl_lq_address #(
      .DEPTH(DEPTH),
      .WIDTH(DC_BYTES),
      .READS(1)
  ) u_forward (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_write_valid(forward_write),
      .i_write_index(update_index),
      .i_write_data (update_forward),
      .o_entry      (forward_entry),
      .i_read_index (resend_index),
      .o_read_data  (resend_forward)
  );

  // Order checks
  // Each check marks only the oldest younger load that overlaps it, because the replay flush
  // discards every younger entry anyway. Store checks also see the loads in the search
  // stage of every pipe in the same cycle, which did not yet see the store's address. They
  // see them whatever this cycle's kill, which removes every load younger than a removed one.
  footprint_t [DEPTH-1:0] footprint_full;
  order_check_t [PIPES-1:0] store_check;
  order_check_t [DC_LANES-1:0] load_check;
  order_key_t [DEPTH-1:0] entry_key;
  order_key_t [PIPES-1:0] update_key;
  logic [DEPTH-1:0] open;
  logic [DEPTH-1:0] passed;
  logic [DEPTH-1:0] load_ready;
  logic [PIPES-1:0][DEPTH-1:0] store_mark;
  logic [DC_LANES-1:0][DEPTH-1:0] load_mark;
  logic [DEPTH-1:0] mark;
  logic [DEPTH-1:0] accepted;
  logic [DEPTH-1:0][HALVES-1:0] sent;

  for (genvar e = 0; e < DEPTH; e++) begin : g_footprint_entry
    assign footprint_full[e] = footprint_t'(footprint_entry[e][FOOTPRINT_W-1:0]);
  end

  fl_lq_keys #(
      .DEPTH(DEPTH)
  ) u_keys (
      .i_live       (live),
      .i_lr         (lr),
      .i_passed     (passed),
      .i_sent       (sent),
      .i_footprint  (footprint_full),
      .i_update     (i_update),
      .i_store_check(i_store_check),
      .i_accepted   (i_accepted),
      .o_accepted   (accepted),
      .o_open       (open),
      .o_load_ready (load_ready),
      .o_entry_key  (entry_key),
      .o_update_key (update_key),
      .o_store_check(store_check),
      .o_load_check (load_check),
      .i_store_mark (store_mark),
      .i_load_mark  (load_mark),
      .o_mark       (mark)
  );

  // Run each check in its own instance, one layout unit each
  for (genvar p = 0; p < PIPES; p++) begin : g_store_order
    fl_lq_order #(
        .DEPTH (DEPTH),
        .CHECKS(1)
    ) u_order (
        .i_head        (head),
        .i_id          (id),
        .i_open        (open),
        .i_ready       (passed),
        .i_key         (entry_key),
        .i_update_valid(update_staged),
        .i_update_index(update_index),
        .i_update_key  (update_key),
        .i_check       (store_check[p]),
        .o_mark        (store_mark[p])
    );
  end

  // Leave the loads in the search stage out of the load checks, whose instances ignore them
  for (genvar l = 0; l < DC_LANES; l++) begin : g_load_order
    fl_lq_order #(
        .DEPTH  (DEPTH),
        .CHECKS (1),
        .UPDATES(1'b0)
    ) u_order (
        .i_head        (head),
        .i_id          (id),
        .i_open        (open),
        .i_ready       (load_ready),
        .i_key         (entry_key),
        .i_update_valid(update_staged),
        .i_update_index(update_index),
        .i_update_key  (update_key),
        .i_check       (load_check[l]),
        .o_mark        (load_mark[l])
    );
  end

  // Entry status and the picks
  logic [DEPTH-1:0] fault;
  logic [DEPTH-1:0] fault_second;
  logic [DEPTH-1:0][HALVES-1:0] need;
  logic [DEPTH-1:0][HALVES-1:0] got;
  logic [DEPTH-1:0] done;
  logic [PIPES-1:0] late_lost;
  index_t [PIPES-1:0] late_index;
  index_t [PIPES-1:0] pass_index;
  logic [PIPES-1:0] forward_sent;
  logic [DC_LANES-1:0] resp_kept;
  logic fault_taken;
  logic replay_taken;
  cause_t fault_cause;
  logic fault_replay;

  fl_lq_status #(
      .DEPTH(DEPTH)
  ) u_status (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_head        (head),
      .i_live        (live),
      .i_allocate    (allocate),
      .i_lr_written  (lr_written),
      .i_lr          (lr),
      .i_head_match  (head_match),
      .i_update      (i_update),
      .i_late_lost   (late_lost),
      .i_late_index  (late_index),
      .i_accepted    (i_accepted),
      .i_resp        (i_resp),
      .i_resp_kept   (resp_kept),
      .i_mark        (mark),
      .o_retry_valid (retry_valid),
      .o_retry_index (retry_index),
      .i_retry_taken (i_retry_taken),
      .i_store_event (i_store_event),
      .i_hold_active (i_hold_active),
      .i_fault_taken (fault_taken),
      .i_fault_index (fault_index),
      .o_fault_cause (fault_cause),
      .o_fault_replay(fault_replay),
      .i_sent_valid  (i_sent_valid),
      .i_sent_index  (i_sent_index),
      .o_sent_replay (o_sent_replay),
      .o_replay_valid(replay_valid),
      .o_replay_index(replay_index),
      .i_replay_taken(replay_taken),
      .o_passed      (passed),
      .o_fault       (fault),
      .o_fault_second(fault_second),
      .o_need        (need),
      .o_sent        (sent),
      .o_got         (got),
      .o_done        (done),
      .i_branch      (i_branch),
      .i_flush       (i_flush)
  );

  assign o_fault = fault;

  // Load bytes on the cache lanes
  fl_lq_arrival #(
      .DEPTH(DEPTH)
  ) u_arrival (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_update       (i_update),
      .i_accepted     (accepted),
      .i_head         (head),
      .i_resp         (i_resp),
      .o_arrival      (o_arrival),
      .i_kept         (i_kept),
      .o_resp_kept    (resp_kept),
      .i_live         (live),
      .i_allocate     (allocate),
      .i_fault        (fault),
      .i_need         (need),
      .i_got          (got),
      .i_subset       (subset),
      .i_result_full  (i_result_full),
      .o_update_held  (o_update_held),
      .o_pass_index   (pass_index),
      .o_forward_sent (forward_sent),
      .o_late_lost    (late_lost),
      .o_late_index   (late_index),
      .o_forward_write(forward_write)
  );

  // Rejected requests sent again
  logic [DEPTH-1:0] resend_skip;

  fl_lq_pick #(
      .DEPTH(DEPTH)
  ) u_pick (
      .i_head_index  (head.index),
      .i_live        (live),
      .i_subset      (subset),
      .i_passed      (passed),
      .i_fault       (fault),
      .i_fault_second(fault_second),
      .i_need        (need),
      .i_sent        (sent),
      .i_got         (got),
      .i_done        (done),
      .i_resend_skip (resend_skip),
      .i_forward     (forward_entry),
      .i_result_full (i_result_full),
      .o_resend_valid(resend_valid),
      .o_resend_index(resend_index),
      .o_resend_half (resend_half),
      .o_fault_valid (fault_valid),
      .o_fault_index (fault_index)
  );

  fl_lq_resend #(
      .DEPTH(DEPTH)
  ) u_resend (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_accepted    (accepted),
      .i_forward_sent(forward_sent),
      .i_pass_index  (pass_index),
      .o_skip        (resend_skip),
      .i_pick_valid  (resend_valid),
      .i_pick_index  (resend_index),
      .i_pick_half   (resend_half),
      .i_footprint   (footprint_t'(resend_footprint_bits[FOOTPRINT_W-1:0])),
      .i_offset      (resend_offset),
      .i_forward     (resend_forward),
      .i_dest        (resend_dest),
      .i_head        (head),
      .o_resend      (o_resend),
      .o_fill        (o_resend_fill),
      .o_dest        (o_resend_dest),
      .o_offset      (o_resend_offset),
      .i_branch      (i_branch),
      .i_flush       (i_flush)
  );

  // Retry and side-port records
  fl_lq_side #(
      .DEPTH(DEPTH)
  ) u_side (
      .i_head           (head),
      .i_retry_valid    (retry_valid),
      .i_retry_index    (retry_index),
      .i_retry_fields   (retry_fields),
      .i_retry_vaddr    (vaddr_read[VADDR_RETRY]),
      .i_retry_footprint(footprint_t'(retry_footprint_bits[FOOTPRINT_W-1:0])),
      .o_retry          (o_retry),
      .i_replay_valid   (replay_valid),
      .i_replay_index   (replay_index),
      .i_fault_valid    (fault_valid),
      .i_fault_index    (fault_index),
      .i_fault_replay   (fault_replay),
      .i_fault_cause    (fault_cause),
      .i_fault_second   (fault_second),
      .o_side_index     (side_index),
      .i_side_rob_id    (side_rob_id),
      .i_side_vaddr     (vaddr_read[VADDR_SIDE]),
      .o_replay         (o_replay),
      .i_side_taken     (i_replay_taken),
      .o_replay_taken   (replay_taken),
      .o_fault_taken    (fault_taken)
  );

  // Check that every pick is a live entry
  assert property (@(posedge clk) disable iff (!rst_n) o_resend.valid |-> live[o_resend.id.index])
  else $error("lq: resend of entry %0d outside the queue", o_resend.id.index);
  assert property (@(posedge clk) disable iff (!rst_n)
      o_resend.valid |-> !sent[o_resend.id.index][o_resend.half])
  else
    $error(
        "lq: resend of entry %0d half %0d, which the cache has taken",
        o_resend.id.index,
        o_resend.half
    );
  assert property (@(posedge clk) disable iff (!rst_n) o_retry.valid |-> live[retry_index])
  else $error("lq: retry of entry %0d outside the queue", retry_index);
  assert property (@(posedge clk) disable iff (!rst_n) fault_valid |-> live[fault_index] && fault[fault_index])
  else $error("lq: fault of entry %0d, which is not a live faulting load", fault_index);

endmodule
