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

    input branch_bcast_t i_branch,
    input logic          i_flush
);

  logic       [DC_TAGS-1:0] busy_r;
  logic       [DC_TAGS-1:0] drop_r;
  tag_owner_t [DC_TAGS-1:0] owner_r;
  logic       [DC_TAGS-1:0] arrived;
  logic       [DC_TAGS-1:0] killed;

  // Offer the lowest free tags, one per lane in lane order
  always_comb begin
    int taken;
    taken = 0;
    o_lane_free = '0;
    o_lane_tag = '0;
    for (int t = 0; t < DC_TAGS; t++) begin
      for (int l = 0; l < DC_LANES; l++) begin
        if (!busy_r[t] && (taken == l)) begin
          o_lane_free[l] = 1'b1;
          o_lane_tag[l]  = dc_tag_t'(t);
        end
      end
      if (!busy_r[t]) begin
        taken++;
      end
    end
  end

  // Find the owners of the responses and merge the forwarded bytes
  always_comb begin
    arrived = '0;
    for (int l = 0; l < DC_LANES; l++) begin
      o_resp[l] = '0;
      o_resp[l].valid = i_resp_valid[l] && !drop_r[i_resp[l].tag];
      o_resp[l].store = owner_r[i_resp[l].tag].store;
      o_resp[l].atomic = owner_r[i_resp[l].tag].atomic;
      o_resp[l].half = owner_r[i_resp[l].tag].half;
      o_resp[l].index = owner_r[i_resp[l].tag].id.index;
      o_resp[l].error = i_resp[l].error;
      o_resp[l].write = owner_r[i_resp[l].tag].fill | owner_r[i_resp[l].tag].forward_lanes;
      for (int b = 0; b < DC_BYTES; b++) begin
        o_resp[l].data[8*b+:8] = owner_r[i_resp[l].tag].forward_lanes[b] ?
            owner_r[i_resp[l].tag].forward_data[b] : i_resp[l].data[8*b+:8];
      end
      if (i_resp_valid[l]) begin
        arrived[i_resp[l].tag] = 1'b1;
      end
    end
  end

  // Drop the responses of killed loads
  // Committed stores survive every kill and flush. An AMO or SC in flight is at the ROB head,
  // so only a flush can remove it. A request taken in the cycle of its kill is dropped too.
  function automatic logic owner_killed(tag_owner_t owner, branch_bcast_t branch, logic flush);
    if (owner.store && !owner.atomic) begin
      return 1'b0;
    end
    if (owner.store) begin
      return flush;
    end
    return flush || (branch.kill && !before_bound(owner.id, branch.lq_tail));
  endfunction

  always_comb begin
    for (int t = 0; t < DC_TAGS; t++) begin
      killed[t] = owner_killed(owner_r[t], i_branch, i_flush);
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < DC_TAGS; t++) begin
      if (arrived[t]) begin
        busy_r[t] <= 1'b0;
        drop_r[t] <= 1'b0;
      end else if (busy_r[t] && killed[t]) begin
        drop_r[t] <= 1'b1;
      end
    end
    for (int l = 0; l < DC_LANES; l++) begin
      if (i_take[l]) begin
        busy_r[o_lane_tag[l]]  <= 1'b1;
        drop_r[o_lane_tag[l]]  <= owner_killed(i_owner[l], i_branch, i_flush);
        owner_r[o_lane_tag[l]] <= i_owner[l];
      end
    end
    if (!rst_n) begin
      busy_r <= '0;
      drop_r <= '0;
    end
  end

  // Check tags and responses
  for (genvar l = 0; l < DC_LANES; l++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n) i_take[l] |-> o_lane_free[l])
    else $error("lsu tags: lane %0d taken without a free tag", l);
    assert property (@(posedge clk) disable iff (!rst_n) i_resp_valid[l] |-> busy_r[i_resp[l].tag])
    else $error("lsu tags: response with tag %0d, which is not outstanding", i_resp[l].tag);
    for (genvar m = 0; m < l; m++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          i_resp_valid[l] && i_resp_valid[m] |-> i_resp[l].tag != i_resp[m].tag)
      else $error("lsu tags: two responses with tag %0d", i_resp[l].tag);
    end
  end

endmodule
