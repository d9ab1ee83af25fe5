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

    // Cache responses, and the load bytes they carry to the result buffers
    input  owned_resp_t [    DC_LANES-1:0] i_resp,
    output arrival_t    [    DC_LANES-1:0] o_arrival,
    input  logic        [    DC_LANES-1:0] i_kept,
    input  logic        [NUM_CLUSTERS-1:0] i_result_full,
    output logic        [       PIPES-1:0] o_update_held,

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
  lq_id_t                 flush_tail;

  logic       [DEPTH-1:0] live;
  logic       [DEPTH-1:0] allocate;
  lq_id_t     [DEPTH-1:0] id;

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
  index_t [DC_LANES-1:0] slot_index;

  // Address fields written by the pipes
  logic [PIPES-1:0] update_valid;
  logic [PIPES-1:0] update_staged;
  logic [PIPES-1:0] forward_valid;
  logic [PIPES-1:0][IDX_W-1:0] update_index;
  footprint_bits_t [PIPES-1:0] update_footprint;
  xlen_t [PIPES-1:0] update_vaddr;
  lanes_t [PIPES-1:0] update_forward;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      update_valid[p] = i_update[p].valid;
      update_staged[p] = i_update[p].staged;
      forward_valid[p] = i_update[p].valid && (i_update[p].pass == PASS_DONE);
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
  index_t [DC_LANES-1:0] resp_index;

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

  always_comb begin
    for (int l = 0; l < DC_LANES; l++) begin
      resp_index[l] = i_resp[l].index;
    end
  end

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
        .i_write_valid(update_valid),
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
        .i_write_valid(update_valid),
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
      .i_write_valid(update_valid),
      .i_write_index(update_index),
      .i_write_data (update_offset),
      .o_entry      (),
      .i_read_index (resend_index),
      .o_read_data  (resend_offset)
  );

  // Keep the forwarded lanes of a finished pass only
  lanes_t resend_forward;
  lanes_t [DEPTH-1:0] forward_entry;
  logic [DEPTH-1:0] forwarded;

  fl_lq_address #(
      .DEPTH(DEPTH),
      .WIDTH(DC_BYTES),
      .READS(1)
  ) u_forward (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_write_valid(forward_valid),
      .i_write_index(update_index),
      .i_write_data (update_forward),
      .o_entry      (forward_entry),
      .i_read_index (resend_index),
      .o_read_data  (resend_forward)
  );

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      forwarded[e] = forward_entry[e] != '0;
    end
  end

  // Order checks
  // Each check marks only the oldest younger load that overlaps it, because the replay flush
  // discards every younger entry anyway. Store checks also see the loads in the search
  // stage of every pipe in the same cycle, which did not yet see the store's address. They
  // see them whatever this cycle's kill, which removes every load younger than a removed one.
  order_check_t [PIPES-1:0] store_check;
  order_check_t [DC_LANES-1:0] load_check;
  order_key_t [DEPTH-1:0] entry_key;
  order_key_t [PIPES-1:0] update_key;
  logic [DEPTH-1:0] open;
  logic [DEPTH-1:0] passed;
  logic [DEPTH-1:0] store_ready;
  logic [DEPTH-1:0] load_ready;
  logic [PIPES-1:0][DEPTH-1:0] store_mark;
  logic [DC_LANES-1:0][DEPTH-1:0] load_mark;
  logic [DEPTH-1:0] mark;
  logic [DEPTH-1:0] accepted;
  logic [DEPTH-1:0][HALVES-1:0] sent;

  // Decode the loads taken in the previous cycle
  always_comb begin
    accepted = '0;
    for (int l = 0; l < DC_LANES; l++) begin
      if (i_accepted[l].valid) begin
        accepted[i_accepted[l].id.index] = 1'b1;
      end
    end
  end

  // Build the compare keys
  // A load check leaves out the loads whose first request was taken in the same cycle,
  // because they read the same memory. A load with an earlier half already taken, or whose
  // resend is taken in the check's own cycle, is still marked.
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      entry_key[e] = order_key(footprint_t'(footprint_entry[e][FOOTPRINT_W-1:0]));
    end
    open = live & ~lr;
    store_ready = passed;
    for (int e = 0; e < DEPTH; e++) begin
      load_ready[e] = passed[e] && !(accepted[e] && (sent[e] == '0));
    end
    for (int p = 0; p < PIPES; p++) begin
      store_check[p].valid = i_store_check[p].valid;
      store_check[p].bound = i_store_check[p].bound;
      store_check[p].key = order_key(i_store_check[p].footprint);
      update_key[p] = order_key(i_update[p].footprint);
    end
    for (int l = 0; l < DC_LANES; l++) begin
      load_check[l] = '0;
      load_check[l].valid = i_accepted[l].valid;
      load_check[l].bound = lsq_advance(i_accepted[l].id, count_t'(1), DEPTH);
      load_check[l].key.dword = i_accepted[l].dword;
      load_check[l].key.lanes[0] = i_accepted[l].lanes;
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
        .i_update_valid(update_staged),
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

  // Entry status
  logic [DEPTH-1:0] fault;
  logic [DEPTH-1:0] fault_second;
  logic [DEPTH-1:0][HALVES-1:0] need;
  logic [DEPTH-1:0][HALVES-1:0] got;
  logic [DEPTH-1:0] done;

  // Register each pipe's fully forwarded pass, with the destination that its micro-op carries
  // Its bytes are placed on a lane in the next cycle, so that the kill, which gates the pass,
  // does not reach the lane choice and the result buffers' answer. The load counts as passed
  // for that cycle and is taken back if its bytes find no room.
  logic [PIPES-1:0] full_r;
  lanes_t [PIPES-1:0] full_lanes_r;
  lane_data_t [PIPES-1:0] full_data_r;
  load_dest_t [PIPES-1:0] full_dest_r;
  logic [PIPES-1:0][OFFSET_W-1:0] full_offset_r;
  lq_id_t [PIPES-1:0] full_id;
  index_t [PIPES-1:0] pass_index_r;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      full_r[p] <= i_update[p].valid && (i_update[p].pass == PASS_DONE) && (i_update[p].need == '0);
      full_lanes_r[p] <= i_update[p].forward_lanes;
      full_data_r[p] <= i_update[p].forward_data;
      full_dest_r[p].rob_id <= i_update[p].rob_id;
      full_dest_r[p].rd_valid <= i_update[p].rd_valid;
      full_dest_r[p].prd <= i_update[p].prd;
      full_dest_r[p].size <= i_update[p].size;
      full_dest_r[p].is_unsigned <= i_update[p].is_unsigned;
      full_offset_r[p] <= i_update[p].vaddr[OFFSET_W-1:0];
      pass_index_r[p] <= i_update[p].index;
    end
    if (!rst_n) begin
      full_r <= '0;
    end
  end

  // Place the load bytes on the cache lanes
  // A response carries the cache bytes of its half, and also the bytes that its load forwarded
  // when it is the load's first request. A fully forwarded load takes a lane that no response
  // uses. A load whose forwarded bytes did not go out with an accepted request searches again,
  // because only the tag slot of that request holds them.
  logic [DC_LANES-1:0] slot_resp;
  logic [DC_LANES-1:0] slot_update;
  logic [DC_LANES-1:0][HALVES-1:0] slot_half;
  lanes_t [DC_LANES-1:0] slot_lanes;
  lane_data_t [DC_LANES-1:0] slot_data;
  logic [DC_LANES-1:0] slot_error;
  lq_id_t [DC_LANES-1:0] slot_id;
  logic [PIPES-1:0] update_placed;
  logic [PIPES-1:0][DC_LANES-1:0] update_lane;
  logic [DC_LANES-1:0][PIPES-1:0] lane_pipe;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      full_id[p] = entry_id(pass_index_r[p], head);
    end
    for (int l = 0; l < DC_LANES; l++) begin
      slot_resp[l] = i_resp[l].valid && !i_resp[l].store && !i_resp[l].atomic;
      slot_update[l] = 1'b0;
      slot_index[l] = resp_index[l];
      slot_id[l] = entry_id(resp_index[l], head);
      slot_half[l] = '0;
      slot_half[l][i_resp[l].half] = 1'b1;
      slot_lanes[l] = i_resp[l].write;
      slot_data[l] = i_resp[l].data;
      slot_error[l] = i_resp[l].error;
      lane_pipe[l] = '0;
    end
    for (int p = 0; p < PIPES; p++) begin
      update_placed[p] = 1'b0;
      update_lane[p]   = '0;
      if (full_r[p]) begin
        for (int l = 0; l < DC_LANES; l++) begin
          if (!update_placed[p] && !slot_resp[l] && !slot_update[l]) begin
            update_placed[p] = 1'b1;
            update_lane[p][l] = 1'b1;
            lane_pipe[l][p] = 1'b1;
            slot_update[l] = 1'b1;
            slot_index[l] = pass_index_r[p];
            slot_id[l] = full_id[p];
            slot_half[l] = '0;
            slot_lanes[l] = full_lanes_r[p];
            slot_data[l] = full_data_r[p];
            slot_error[l] = 1'b0;
          end
        end
      end
    end
  end

  // Join the two halves of a split load that answer in one cycle on the lower lane
  // A response of a load that has already faulted goes no further, and an error takes the
  // buffered half of its load out again. The fault flag and the destination come with the
  // response from its tag slot.
  logic [DC_LANES-1:0][DC_LANES-1:0] slot_pair;
  logic [DC_LANES-1:0] slot_joined;
  logic [DC_LANES-1:0] slot_kept;
  logic [DC_LANES-1:0] resp_kept;

  always_comb begin
    for (int l = 0; l < DC_LANES; l++) begin
      logic [HALVES-1:0] halves;
      logic error;
      lanes_t lanes;
      lane_data_t data;
      halves = slot_half[l];
      error = slot_error[l];
      lanes = slot_lanes[l];
      data = slot_data[l];
      slot_joined[l] = 1'b0;
      for (int m = 0; m < DC_LANES; m++) begin
        slot_pair[l][m] = (m != l) && slot_resp[l] && slot_resp[m] &&
            (resp_index[l] == resp_index[m]);
        if (slot_pair[l][m]) begin
          slot_joined[l] = slot_joined[l] || (m < l);
          halves |= slot_half[m];
          error |= slot_error[m];
          lanes |= slot_lanes[m];
          for (int b = 0; b < DC_BYTES; b++) begin
            if (slot_lanes[m][b]) begin
              data[b] = slot_data[m][b];
            end
          end
        end
      end

      // Take the fields of a response from its tag slot, and those of a pass from its register
      o_arrival[l] = '0;
      o_arrival[l].valid = slot_update[l] ||
          (slot_resp[l] && !slot_joined[l] && (error || !i_resp[l].faulted));
      o_arrival[l].discard = error;
      o_arrival[l].last = slot_update[l] ||
          ((need[resp_index[l]] & ~got[resp_index[l]] & ~halves) == '0);
      o_arrival[l].id = slot_id[l];
      o_arrival[l].lanes = lanes;
      o_arrival[l].data = data;
      o_arrival[l].rob_id = i_resp[l].dest.rob_id;
      o_arrival[l].rd_valid = i_resp[l].dest.rd_valid;
      o_arrival[l].prd = i_resp[l].dest.prd;
      o_arrival[l].size = i_resp[l].dest.size;
      o_arrival[l].is_unsigned = i_resp[l].dest.is_unsigned;
      o_arrival[l].offset = i_resp[l].offset;
      for (int p = 0; p < PIPES; p++) begin
        if (lane_pipe[l][p]) begin
          o_arrival[l].rob_id = full_dest_r[p].rob_id;
          o_arrival[l].rd_valid = full_dest_r[p].rd_valid;
          o_arrival[l].prd = full_dest_r[p].prd;
          o_arrival[l].size = full_dest_r[p].size;
          o_arrival[l].is_unsigned = full_dest_r[p].is_unsigned;
          o_arrival[l].offset = full_offset_r[p];
        end
      end
    end
  end

  // Give a joined lane the outcome of the lane that carried it
  always_comb begin
    for (int l = 0; l < DC_LANES; l++) begin
      slot_kept[l] = !o_arrival[l].valid || i_kept[l];
    end
    for (int l = 0; l < DC_LANES; l++) begin
      resp_kept[l] = slot_kept[l];
      for (int m = DC_LANES - 1; m >= 0; m--) begin
        if ((m < l) && slot_pair[l][m]) begin
          resp_kept[l] = slot_kept[m];
        end
      end
    end
  end

  // Hold back the requests of pipe loads whose result buffer is full
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      o_update_held[p] = i_result_full[subset[i_update[p].index]];
    end
  end

  // Search again a load whose forwarded bytes did not go out with an accepted request
  // Only the tag slot of that request holds them. The accept is known a cycle after the
  // pass, so the load counts as passed for that cycle and is taken back in the next. A fully
  // forwarded load is taken back the same way when its bytes found no lane or no room.
  logic [PIPES-1:0] forward_sent_r;
  logic [PIPES-1:0] late_lost;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      forward_sent_r[p] <= i_update[p].valid && (i_update[p].pass == PASS_DONE) &&
          (i_update[p].need != '0) && (i_update[p].forward_lanes != '0);
    end
    if (!rst_n) begin
      forward_sent_r <= '0;
    end
  end

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      late_lost[p] = (forward_sent_r[p] && !accepted[pass_index_r[p]]) ||
          (full_r[p] && (!update_placed[p] || ((update_lane[p] & ~slot_kept) != '0)));
    end
  end

  // Entry status and the picks
  logic   fault_taken;
  cause_t fault_cause;
  logic   fault_replay;

  assign fault_taken = i_replay_taken && !replay_valid;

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
      .i_late_index  (pass_index_r),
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
      .i_replay_taken(i_replay_taken && replay_valid),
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

  // Skip the entry on offer, the loads taken last cycle and those taken back
  // The status shows a request as sent only a cycle after it is taken, and the registered
  // candidate is offered a cycle after it is picked, so each of these would go out twice.
  logic [DEPTH-1:0] resend_skip;
  resend_t resend_r;
  lanes_t resend_fill_r;

  always_comb begin
    resend_skip = accepted;
    if (resend_r.valid) begin
      resend_skip[resend_r.id.index] = 1'b1;
    end
    for (int p = 0; p < PIPES; p++) begin
      if (forward_sent_r[p]) begin
        resend_skip[pass_index_r[p]] = 1'b1;
      end
    end
  end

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
      .i_forwarded   (forwarded),
      .i_result_full (i_result_full),
      .o_resend_valid(resend_valid),
      .o_resend_index(resend_index),
      .o_resend_half (resend_half),
      .o_fault_valid (fault_valid),
      .o_fault_index (fault_index)
  );

  // Register the oldest rejected request for the next cycle
  footprint_t resend_footprint;
  resend_t resend_nxt;
  lanes_t resend_fill_nxt;
  load_dest_t resend_dest_r;
  logic [OFFSET_W-1:0] resend_offset_r;

  always_comb begin
    resend_footprint = footprint_t'(resend_footprint_bits[FOOTPRINT_W-1:0]);
    resend_nxt = '0;
    resend_nxt.valid = resend_valid &&
        !load_removed(entry_id(resend_index, head), i_branch, i_flush);
    resend_nxt.id = entry_id(resend_index, head);
    resend_nxt.half = resend_half;
    resend_nxt.req.op = DC_LOAD;
    resend_nxt.req.paddr = {
      resend_footprint.dword[resend_half], resend_half ? 3'b000 : resend_offset
    };
    resend_nxt.req.size = resend_dest.size;
    resend_nxt.req.mask = resend_footprint.lanes[resend_half];
    resend_nxt.req.amo = AMO_SWAP;
    resend_fill_nxt = resend_footprint.lanes[resend_half] & ~resend_forward;
  end

  always_ff @(posedge clk) begin
    resend_r <= resend_nxt;
    resend_fill_r <= resend_fill_nxt;
    resend_dest_r <= resend_dest;
    resend_offset_r <= resend_offset;
    if (!rst_n) begin
      resend_r.valid <= 1'b0;
    end
  end

  assign o_resend = resend_r;
  assign o_resend_fill = resend_fill_r;
  assign o_resend_dest = resend_dest_r;
  assign o_resend_offset = resend_offset_r;
  assign o_fault = fault;

  // Search a load again
  always_comb begin
    o_retry = '0;
    o_retry.valid = retry_valid;
    o_retry.from_queue = 1'b1;
    o_retry.cls = retry_fields.lr ? UC_LR : UC_LOAD;
    o_retry.op = retry_fields.lr ? OP_LR : OP_LOAD;
    o_retry.size = retry_fields.dest.size;
    o_retry.is_unsigned = retry_fields.dest.is_unsigned;
    o_retry.vaddr = vaddr_read[VADDR_RETRY];
    o_retry.rd_valid = retry_fields.dest.rd_valid;
    o_retry.prd = retry_fields.dest.prd;
    o_retry.rob_id = retry_fields.dest.rob_id;
    o_retry.lq_id = entry_id(retry_index, head);
    o_retry.sq_id = retry_fields.bound;
    o_retry.footprint = footprint_t'(retry_footprint_bits[FOOTPRINT_W-1:0]);
  end

  // Send a replay mark, else a fault, on the side port
  // A cache error on the second part of a split load reports the first byte of that part.
  assign side_index = replay_valid ? replay_index : fault_index;

  always_comb begin
    o_replay = '0;
    o_replay.valid = replay_valid || fault_valid;
    o_replay.rob_id = side_rob_id;
    o_replay.replay = replay_valid || fault_replay;
    o_replay.exc_valid = !replay_valid;
    o_replay.exc_cause = fault_cause;
    o_replay.tval = vaddr_read[VADDR_SIDE];
    if (fault_second[fault_index]) begin
      o_replay.tval = {vaddr_read[VADDR_SIDE][XLEN-1:3] + 1'b1, 3'b000};
    end
  end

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
  for (genvar p = 0; p < PIPES; p++) begin : g_full_check
    assert property (@(posedge clk) disable iff (!rst_n)
        full_r[p] |-> live[pass_index_r[p]] && !fault[pass_index_r[p]])
    else $error("lq: fully forwarded pass of entry %0d, which is gone or faulted", pass_index_r[p]);
  end
  for (genvar l = 0; l < DC_LANES; l++) begin : g_arrival_check
    assert property (@(posedge clk) disable iff (!rst_n) o_arrival[l].valid |-> live[slot_index[l]])
    else $error("lq: lane %0d carries bytes of entry %0d outside the queue", l, slot_index[l]);
  end

endmodule
