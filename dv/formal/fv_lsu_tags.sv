// Cache tag pool wrapper

module fv_lsu_tags
  import fl_pkg::*;
  import fl_lsu_pkg::*;
  import fv_pkg::*;
#(
    parameter logic [TAGS_CHECKS-1:0] CHECKS = '1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  tags_choice_t                   i_choice,
    output logic         [TAGS_CHECKS-1:0] o_hold
);

  localparam int FREE_W = $clog2(DC_TAGS + 1);

  // Unit ports
  logic          [DC_LANES-1:0] lane_free;
  dc_tag_t       [DC_LANES-1:0] lane_tag;
  logic          [DC_LANES-1:0] take;
  tag_owner_t    [DC_LANES-1:0] owner;
  logic          [DC_LANES-1:0] resp_valid;
  dc_resp_t      [DC_LANES-1:0] resp;
  owned_resp_t   [DC_LANES-1:0] owned;
  branch_bcast_t                branch;
  logic                         flush;

  fl_lsu_tags u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .o_lane_free (lane_free),
      .o_lane_tag  (lane_tag),
      .i_take      (take),
      .i_owner     (owner),
      .i_resp_valid(resp_valid),
      .i_resp      (resp),
      .o_resp      (owned),
      .i_load_fault(i_choice.load_fault),
      .i_branch    (branch),
      .i_flush     (flush)
  );

  // Requests that the cache holds, as the cache sees them
  logic       [DC_TAGS-1:0] outstanding_r;
  logic       [DC_TAGS-1:0] live_r;
  tag_owner_t [DC_TAGS-1:0] holder_r;

  // A load dies on a flush or on a kill bound at or before it. An AMO or SC dies only on a
  // flush, and a committed store never dies.
  function automatic logic dies(tag_owner_t request, logic kill, lsq_id_t bound, logic flush_now);
    if (request.store) begin
      return request.atomic && flush_now;
    end
    return flush_now || (kill && !before_bound(request.id, bound));
  endfunction

  // Merge the forwarded bytes into a response, as the load sees it
  function automatic xlen_t merged_data(tag_owner_t request, xlen_t data);
    xlen_t merged;
    for (int b = 0; b < DC_BYTES; b++) begin
      merged[8*b+:8] = request.forward_lanes[b] ? request.forward_data[b] : data[8*b+:8];
    end
    return merged;
  endfunction

  // Drive the requests and the kills
  always_comb begin
    branch = '0;
    branch.kill = i_choice.kill;
    branch.lq_tail = i_choice.kill_tail;
    flush = i_choice.flush;
    for (int l = 0; l < DC_LANES; l++) begin
      take[l] = i_choice.take[l] && lane_free[l];

      // Hold the forwarded bytes at zero to keep the proof small
      // The merge of forwarded bytes into a response is checked by the LSU tests.
      owner[l] = '0;
      owner[l].store = i_choice.owner_store[l];
      owner[l].atomic = i_choice.owner_atomic[l];
      owner[l].half = i_choice.owner_half[l];
      owner[l].id = i_choice.owner_id[l];
      owner[l].dest = load_dest_t'(i_choice.owner_dest[l][7:3]);
      owner[l].offset = i_choice.owner_dest[l][2:0];
    end
  end

  // Answer only outstanding tags, each on one lane at most
  always_comb begin
    for (int l = 0; l < DC_LANES; l++) begin
      resp_valid[l] = i_choice.resp_valid[l] && outstanding_r[i_choice.resp_tag[l]];
      for (int m = 0; m < l; m++) begin
        if (resp_valid[m] && (i_choice.resp_tag[m] == i_choice.resp_tag[l])) begin
          resp_valid[l] = 1'b0;
        end
      end
      resp[l].tag   = i_choice.resp_tag[l];
      resp[l].data  = xlen_t'(i_choice.resp_data[l]);
      resp[l].error = i_choice.resp_error[l];
    end
  end

  // Follow every request from its take to its response
  always_ff @(posedge clk) begin
    for (int t = 0; t < DC_TAGS; t++) begin
      if (outstanding_r[t] && dies(holder_r[t], branch.kill, branch.lq_tail, flush)) begin
        live_r[t] <= 1'b0;
      end
    end
    for (int l = 0; l < DC_LANES; l++) begin
      if (resp_valid[l]) begin
        outstanding_r[resp[l].tag] <= 1'b0;
      end
    end
    for (int l = 0; l < DC_LANES; l++) begin
      if (take[l]) begin
        outstanding_r[lane_tag[l]] <= 1'b1;
        live_r[lane_tag[l]] <= !dies(owner[l], branch.kill, branch.lq_tail, flush);
        holder_r[lane_tag[l]] <= owner[l];
      end
    end
    if (!rst_n) begin
      outstanding_r <= '0;
      live_r <= '0;
    end
  end

  // Evaluate the checks
  logic                offer_ok;
  logic                count_ok;
  logic                response_ok;
  logic                state_ok;
  logic [  FREE_W-1:0] idle_tags;
  logic [DC_LANES-1:0] expected_free;

  always_comb begin
    idle_tags = FREE_W'(DC_TAGS - $countones(outstanding_r));
    for (int l = 0; l < DC_LANES; l++) begin
      expected_free[l] = idle_tags > FREE_W'(l);
    end
    count_ok = (lane_free == expected_free);

    offer_ok = 1'b1;
    for (int l = 0; l < DC_LANES; l++) begin
      if (lane_free[l]) begin
        offer_ok = offer_ok && !outstanding_r[lane_tag[l]];
        for (int m = 0; m < l; m++) begin
          offer_ok = offer_ok && (lane_tag[m] != lane_tag[l]);
        end
      end
    end

    response_ok = 1'b1;
    for (int l = 0; l < DC_LANES; l++) begin
      if (resp_valid[l]) begin
        response_ok = response_ok && (owned[l].valid == live_r[resp[l].tag]) &&
            (owned[l].store == holder_r[resp[l].tag].store) &&
            (owned[l].atomic == holder_r[resp[l].tag].atomic) &&
            (owned[l].half == holder_r[resp[l].tag].half) &&
            (owned[l].index == holder_r[resp[l].tag].id.index) &&
            (owned[l].data == merged_data(holder_r[resp[l].tag], resp[l].data)) &&
            (owned[l].write == (holder_r[resp[l].tag].fill | holder_r[resp[l].tag].forward_lanes)) &&
            (owned[l].error == resp[l].error) &&
            (owned[l].dest == holder_r[resp[l].tag].dest) &&
            (owned[l].offset == holder_r[resp[l].tag].offset) &&
            (owned[l].faulted == i_choice.load_fault[holder_r[resp[l].tag].id.index]);
      end else begin
        response_ok = response_ok && !owned[l].valid;
      end
    end

    state_ok = (u_dut.busy_r == outstanding_r);
    for (int t = 0; t < DC_TAGS; t++) begin
      if (outstanding_r[t]) begin
        state_ok = state_ok && (u_dut.dead[t] == !live_r[t]) && (u_dut.owner_r[t] == holder_r[t]);
      end
    end
  end

  // Results
  always_comb begin
    o_hold = '1;
    o_hold[TAGS_OFFER] = offer_ok;
    o_hold[TAGS_COUNT] = count_ok;
    o_hold[TAGS_RESPONSE] = response_ok;
    o_hold[TAGS_STATE] = state_ok;
    o_hold = o_hold | ~CHECKS;
  end

  // Concurrent forms of the checks for simulation
  for (genvar l = 0; l < DC_LANES; l++) begin : g_lane_check
    assert property (@(posedge clk) disable iff (!rst_n) take[l] |-> !outstanding_r[lane_tag[l]])
    else $error("fv_lsu_tags: lane %0d takes tag %0d, which is still held", l, lane_tag[l]);

    assert property (@(posedge clk) disable iff (!rst_n)
        resp_valid[l] |-> owned[l].valid == live_r[resp[l].tag])
    else
      $error(
          "fv_lsu_tags: response on tag %0d delivered %0d for a request that is live %0d",
          resp[l].tag,
          owned[l].valid,
          live_r[resp[l].tag]
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        resp_valid[l] && live_r[resp[l].tag] |-> owned[l].index == holder_r[resp[l].tag].id.index)
    else
      $error(
          "fv_lsu_tags: response on tag %0d reaches entry %0d instead of %0d",
          resp[l].tag,
          owned[l].index,
          holder_r[resp[l].tag].id.index
      );
  end

  assert property (@(posedge clk) disable iff (!rst_n) offer_ok)
  else $error("fv_lsu_tags: a held tag is offered, or one tag on two lanes");

  assert property (@(posedge clk) disable iff (!rst_n) count_ok)
  else $error("fv_lsu_tags: %b lanes offered with %0d tags idle", lane_free, idle_tags);

  assert property (@(posedge clk) disable iff (!rst_n) response_ok)
  else $error("fv_lsu_tags: response fields differ from the request that holds the tag");

  assert property (@(posedge clk) disable iff (!rst_n) state_ok)
  else $error("fv_lsu_tags: tag pool state differs from the requests outstanding");

endmodule
