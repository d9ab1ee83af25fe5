// Cache lane arbitration

module fl_lsu_lanes
  import fl_pkg::*;
  import fl_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Atomic at the ROB head, for lane 0
    input  logic       i_atomic_valid,
    input  dc_req_t    i_atomic_req,
    input  tag_owner_t i_atomic_owner,
    output logic       o_atomic_accept,

    // Drain offers, and whether the oldest must go out now
    input  resend_t [DRAIN_WIDTH-1:0] i_drain,
    input  logic                      i_drain_force,
    input  logic                      i_atomic_wait,
    input  logic                      i_barrier_wait,
    output logic    [DRAIN_WIDTH-1:0] o_drain_accept,

    // Oldest rejected load
    input resend_t          i_resend,
    input lanes_t           i_resend_fill,
    input load_dest_t       i_resend_dest,
    input logic       [2:0] i_resend_offset,

    // Load in S of each pipe, with the bytes it forwarded and its destination
    input logic       [PIPES-1:0]      i_pipe_valid,
    input logic       [PIPES-1:0]      i_pipe_held,
    input logic       [PIPES-1:0]      i_pipe_half,
    input lq_id_t     [PIPES-1:0]      i_pipe_id,
    input dc_req_t    [PIPES-1:0]      i_pipe_req,
    input lanes_t     [PIPES-1:0]      i_pipe_forward_lanes,
    input lane_data_t [PIPES-1:0]      i_pipe_forward_data,
    input load_dest_t [PIPES-1:0]      i_pipe_dest,
    input logic       [PIPES-1:0][2:0] i_pipe_offset,

    // Free tags and the cache's request port
    input  logic       [DC_LANES-1:0] i_lane_free,
    input  dc_tag_t    [DC_LANES-1:0] i_lane_tag,
    output logic       [DC_LANES-1:0] o_dc_req_valid,
    input  logic       [DC_LANES-1:0] i_dc_req_ready,
    output dc_req_t    [DC_LANES-1:0] o_dc_req,
    output logic       [DC_LANES-1:0] o_take,
    output tag_owner_t [DC_LANES-1:0] o_owner,

    // Loads and LRs taken, registered for the LQ
    output accept_t [DC_LANES-1:0] o_load_accept,

    input branch_bcast_t i_branch,
    input logic          i_flush
);

  logic    [DC_LANES-1:0]                          lane_used;
  logic    [DC_LANES-1:0]                          lane_store;
  logic    [DC_LANES-1:0][$clog2(DRAIN_WIDTH)-1:0] lane_drain;
  logic                                            store_forced;
  accept_t [DC_LANES-1:0]                          load_accept;
  accept_t [DC_LANES-1:0]                          load_accept_r;
  logic    [DC_LANES-1:0]                          lane_take;
  logic    [   PIPES-1:0]                          pipe_offer;

  // Hold back a pipe load whose result buffer is full
  // Its request counts as rejected and is sent again once the buffer has room, so that the
  // dropped responses of a full cluster do not take cache lanes and banks from the resend.
  assign pipe_offer = i_pipe_valid & ~i_pipe_held;

  // Force the drain for a micro-op at the ROB head from the cycle after it starts to wait
  // Both waits follow the ROB head and the commit records, which arrive late, and the forced
  // lane decides the drain accepts that refill the SQ's window.
  logic head_wait_r;

  always_ff @(posedge clk) begin
    head_wait_r <= i_atomic_wait || i_barrier_wait;
    if (!rst_n) begin
      head_wait_r <= 1'b0;
    end
  end

  // Choose the request of each lane
  always_comb begin
    logic [DC_LANES-1:0] lane_idle;
    logic [DC_LANES-1:0] lane_younger;
    logic [DC_LANES-1:0] resend_lane;
    int drain_next;

    store_forced = i_drain[0].valid && (i_drain_force || head_wait_r);
    drain_next = 0;
    lane_used = '0;
    lane_store = '0;
    lane_drain = '0;
    o_dc_req = '0;
    o_owner = '0;
    load_accept = '0;
    o_drain_accept = '0;

    // Give the atomic lane 0 and a forced store the last lane
    if (i_atomic_valid) begin
      lane_used[0] = 1'b1;
      o_dc_req[0]  = i_atomic_req;
      o_owner[0]   = i_atomic_owner;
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
      lane_idle[l] = i_lane_free[l] && !lane_used[l] && !pipe_offer[l];
      lane_younger[l] = i_lane_free[l] && !lane_used[l] && pipe_offer[l] &&
          before_bound(i_resend.id, i_pipe_id[l]);
    end
    resend_lane = (lane_idle != '0) ? (lane_idle & (~lane_idle + 1'b1)) :
        (lane_younger & (~lane_younger + 1'b1));
    for (int l = 0; l < DC_LANES; l++) begin
      if (i_resend.valid && resend_lane[l]) begin
        lane_used[l] = 1'b1;
        o_dc_req[l] = i_resend.req;
        o_owner[l].half = i_resend.half;
        o_owner[l].id = i_resend.id;
        o_owner[l].fill = i_resend_fill;
        o_owner[l].dest = i_resend_dest;
        o_owner[l].offset = i_resend_offset;
      end
    end

    // Give each pipe its own lane for a load
    for (int c = 0; c < PIPES; c++) begin
      if (pipe_offer[c] && !lane_used[c]) begin
        lane_used[c] = 1'b1;
        o_dc_req[c] = i_pipe_req[c];
        o_owner[c].half = i_pipe_half[c];
        o_owner[c].id = i_pipe_id[c];
        o_owner[c].fill = i_pipe_req[c].mask & ~i_pipe_forward_lanes[c];
        o_owner[c].forward_lanes = i_pipe_forward_lanes[c];
        o_owner[c].forward_data = i_pipe_forward_data[c];
        o_owner[c].dest = i_pipe_dest[c];
        o_owner[c].offset = i_pipe_offset[c];
      end
    end

    // Fill the other lanes with the stores, oldest first
    for (int l = 0; l < DC_LANES; l++) begin
      if (!lane_used[l] && (drain_next < DRAIN_WIDTH) && i_drain[drain_next].valid) begin
        lane_used[l]  = 1'b1;
        lane_store[l] = 1'b1;
        lane_drain[l] = drain_next[$clog2(DRAIN_WIDTH)-1:0];
        drain_next++;
      end
    end
    for (int l = 0; l < DC_LANES; l++) begin
      if (lane_store[l]) begin
        o_dc_req[l] = i_drain[lane_drain[l]].req;
        o_owner[l].store = 1'b1;
        o_owner[l].half = i_drain[lane_drain[l]].half;
        o_owner[l].id = i_drain[lane_drain[l]].id;
      end
    end

    for (int l = 0; l < DC_LANES; l++) begin
      o_dc_req[l].tag = i_lane_tag[l];
      o_dc_req_valid[l] = lane_used[l] && i_lane_free[l] && rst_n;
      lane_take[l] = o_dc_req_valid[l] && i_dc_req_ready[l];
      if (lane_take[l] && (o_dc_req[l].op inside {DC_LOAD, DC_LR})) begin
        load_accept[l].valid = 1'b1;
        load_accept[l].id = o_owner[l].id;
        load_accept[l].half = o_owner[l].half;
        load_accept[l].dword = o_dc_req[l].paddr[PADDR_W-1:3];
        load_accept[l].lanes = o_dc_req[l].mask;
      end
      if (lane_store[l] && lane_take[l]) begin
        o_drain_accept[lane_drain[l]] = 1'b1;
      end
    end
    o_atomic_accept = i_atomic_valid && lane_take[0];
  end

  assign o_take = lane_take;

  // Register what the lanes' ready decides before it reaches the LQ
  // A pipe load can be sent in the cycle it is killed, so its accept is dropped here.
  always_ff @(posedge clk) begin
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

  assign o_load_accept = load_accept_r;

  // Check lanes and tags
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

endmodule
