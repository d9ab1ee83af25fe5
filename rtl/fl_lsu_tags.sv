// Cache tag pool

module fl_lsu_tags
  import fl_pkg::*;
  import fl_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free tag offered on each lane, and the lanes taken
    output logic       [DC_LANES-1:0] o_lane_free,
    output dc_tag_t    [DC_LANES-1:0] o_lane_tag,
    input  logic       [DC_LANES-1:0] i_take,
    input  tag_owner_t [DC_LANES-1:0] i_owner,

    // Responses, with their owners and without dropped ones
    input  logic        [DC_LANES-1:0] i_resp_valid,
    input  dc_resp_t    [DC_LANES-1:0] i_resp,
    output owned_resp_t [DC_LANES-1:0] o_resp,

    // LQ fault flags, read at each load owner's entry
    input logic [2**LSQ_IDX_W-1:0] i_load_fault,

    input branch_bcast_t i_branch,
    input logic          i_flush
);

  logic          [ DC_TAGS-1:0] busy_r;
  logic          [ DC_TAGS-1:0] drop_r;
  logic          [ DC_TAGS-1:0] fresh_r;
  tag_owner_t    [ DC_TAGS-1:0] owner_r;
  branch_bcast_t                branch_r;
  logic                         flush_r;
  logic          [ DC_TAGS-1:0] arrived;
  logic          [ DC_TAGS-1:0] killed;
  logic          [ DC_TAGS-1:0] dead;

  // Ignore the neighbors' responses in the first cycle after reset
  logic                         started_r;
  logic          [DC_LANES-1:0] resp_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_r <= 1'b0;
    end else begin
      started_r <= 1'b1;
    end
  end

  assign resp_valid = i_resp_valid & {DC_LANES{started_r}};

  // Offer the lowest free tags, one per lane in lane order
  logic [DC_LANES-1:0][DC_TAGS-1:0] lane_grant;

  always_comb begin
    int taken;
    taken = 0;
    o_lane_free = '0;
    o_lane_tag = '0;
    lane_grant = '0;
    for (int t = 0; t < DC_TAGS; t++) begin
      for (int l = 0; l < DC_LANES; l++) begin
        if (!busy_r[t] && (taken == l)) begin
          o_lane_free[l]   = 1'b1;
          o_lane_tag[l]    = dc_tag_t'(t);
          lane_grant[l][t] = 1'b1;
        end
      end
      if (!busy_r[t]) begin
        taken++;
      end
    end
  end

  // Drop the responses of killed loads
  // Committed stores survive every kill and flush. An AMO or SC in flight is at the ROB head,
  // so only a flush can remove it.
  function automatic logic owner_killed(tag_owner_t owner, branch_bcast_t branch, logic flush);
    if (owner.store && !owner.atomic) begin
      return 1'b0;
    end
    if (owner.store) begin
      return flush;
    end
    return load_removed(owner.id, branch, flush);
  endfunction

  // Judge a request taken in the cycle of a kill one cycle later, against the registered kill.
  // Judging it at the take put the lane choice and the kill compare in series before drop_r.
  always_comb begin
    for (int t = 0; t < DC_TAGS; t++) begin
      killed[t] = owner_killed(owner_r[t], i_branch, i_flush) ||
          (fresh_r[t] && owner_killed(owner_r[t], branch_r, flush_r));
      dead[t] = drop_r[t] || (fresh_r[t] && owner_killed(owner_r[t], branch_r, flush_r));
    end
  end

  // Read the fault flag of each owner's entry
  // The flag is read per tag from registers and then picked by the response tag, which keeps the
  // LQ read off the path from the response tag to the result buffers.
  logic [DC_TAGS-1:0] owner_faulted;

  always_comb begin
    for (int t = 0; t < DC_TAGS; t++) begin
      owner_faulted[t] = i_load_fault[owner_r[t].id.index];
    end
  end

  // Find the owners of the responses and merge the forwarded bytes
  always_comb begin
    arrived = '0;
    for (int l = 0; l < DC_LANES; l++) begin
      o_resp[l] = '0;
      o_resp[l].valid = resp_valid[l] && !dead[i_resp[l].tag];
      o_resp[l].store = owner_r[i_resp[l].tag].store;
      o_resp[l].atomic = owner_r[i_resp[l].tag].atomic;
      o_resp[l].half = owner_r[i_resp[l].tag].half;
      o_resp[l].index = owner_r[i_resp[l].tag].id.index;
      o_resp[l].error = i_resp[l].error;
      o_resp[l].write = owner_r[i_resp[l].tag].fill | owner_r[i_resp[l].tag].forward_lanes;
      o_resp[l].forwarded = owner_r[i_resp[l].tag].forward_lanes != '0;
      o_resp[l].faulted = owner_faulted[i_resp[l].tag];
      o_resp[l].dest = owner_r[i_resp[l].tag].dest;
      o_resp[l].offset = owner_r[i_resp[l].tag].offset;
      for (int b = 0; b < DC_BYTES; b++) begin
        o_resp[l].data[8*b+:8] = owner_r[i_resp[l].tag].forward_lanes[b] ?
            owner_r[i_resp[l].tag].forward_data[b] : i_resp[l].data[8*b+:8];
      end
      if (resp_valid[l]) begin
        arrived[i_resp[l].tag] = 1'b1;
      end
    end
  end

  // Step the tags
  logic [DC_TAGS-1:0] take_tag;
  tag_owner_t [DC_TAGS-1:0] take_owner;

  always_comb begin
    take_tag   = '0;
    take_owner = '0;
    for (int t = 0; t < DC_TAGS; t++) begin
      for (int l = 0; l < DC_LANES; l++) begin
        if (i_take[l] && lane_grant[l][t]) begin
          take_tag[t] = 1'b1;
          take_owner[t] |= i_owner[l];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    branch_r <= i_branch;
    flush_r  <= i_flush;
    fresh_r  <= take_tag;
    for (int t = 0; t < DC_TAGS; t++) begin
      if (take_tag[t]) begin
        busy_r[t]  <= 1'b1;
        drop_r[t]  <= 1'b0;
        owner_r[t] <= take_owner[t];
      end else if (arrived[t]) begin
        busy_r[t] <= 1'b0;
        drop_r[t] <= 1'b0;
      end else if (busy_r[t] && killed[t]) begin
        drop_r[t] <= 1'b1;
      end
    end
    if (!rst_n) begin
      busy_r        <= '0;
      drop_r        <= '0;
      fresh_r       <= '0;
      branch_r.kill <= 1'b0;
      flush_r       <= 1'b0;
    end
  end

  // Check tags and responses
  for (genvar l = 0; l < DC_LANES; l++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n) i_take[l] |-> o_lane_free[l])
    else $error("lsu tags: lane %0d taken without a free tag", l);
    assert property (@(posedge clk) disable iff (!rst_n) resp_valid[l] |-> busy_r[i_resp[l].tag])
    else $error("lsu tags: response with tag %0d, which is not outstanding", i_resp[l].tag);
    for (genvar m = 0; m < l; m++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          resp_valid[l] && resp_valid[m] |-> i_resp[l].tag != i_resp[m].tag)
      else $error("lsu tags: two responses with tag %0d", i_resp[l].tag);
    end
  end

endmodule
