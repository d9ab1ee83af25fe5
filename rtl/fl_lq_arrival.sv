// Load queue arrivals

module fl_lq_arrival
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter  int DEPTH = LQ_DEPTH_DEFAULT,
    localparam int IDX_W = LSQ_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // Pipe passes, and the loads whose request the cache took in the previous cycle
    input lq_update_t [PIPES-1:0] i_update,
    input logic       [DEPTH-1:0] i_accepted,
    input lq_id_t                 i_head,

    // Cache responses, the load bytes they carry to the result buffers, and the lanes that found
    // room in each buffer in the previous cycle
    input  owned_resp_t [    DC_LANES-1:0]               i_resp,
    output arrival_t    [    DC_LANES-1:0]               o_arrival,
    input  logic        [NUM_CLUSTERS-1:0][DC_LANES-1:0] i_kept,

    // Outcome of the previous cycle's responses
    output logic [DC_LANES-1:0] o_resp_kept,

    // Entry status
    input logic [DEPTH-1:0]             i_live,
    input logic [DEPTH-1:0]             i_allocate,
    input logic [DEPTH-1:0]             i_fault,
    input logic [DEPTH-1:0][HALVES-1:0] i_need,
    input logic [DEPTH-1:0][HALVES-1:0] i_got,

    // Pipe loads held back because their result buffer is full
    input  cluster_t [       DEPTH-1:0] i_subset,
    input  logic     [NUM_CLUSTERS-1:0] i_result_full,
    output logic     [       PIPES-1:0] o_update_held,

    // Passes of the previous cycle whose forwarded bytes wait for their request's accept
    output logic [PIPES-1:0][IDX_W-1:0] o_pass_index,
    output logic [PIPES-1:0]            o_forward_sent,

    // Passes taken back, found in the previous cycle
    output logic [PIPES-1:0]            o_late_lost,
    output logic [PIPES-1:0][IDX_W-1:0] o_late_index,

    // Finished passes, whose forwarded lanes the LQ keeps
    output logic [PIPES-1:0] o_forward_write
);

  localparam int OFFSET_W = 3;

  typedef logic [IDX_W-1:0] index_t;

  // Register each pipe's fully forwarded pass, with the destination that its micro-op carries
  // Its bytes are placed on a lane in the next cycle, so that the kill, which gates the pass,
  // does not reach the lane choice and the result buffers' answer. The load counts as passed
  // for that cycle and is taken back if its bytes find no room.
  logic [PIPES-1:0] full_r;
  lanes_t [PIPES-1:0] full_lanes_r;
  lane_data_t [PIPES-1:0] full_data_r;
  load_dest_t [PIPES-1:0] full_dest_r;
  logic [PIPES-1:0][OFFSET_W-1:0] full_offset_r;
  index_t [PIPES-1:0] pass_index_r;
  logic [PIPES-1:0] forward_sent_r;
  lq_id_t [PIPES-1:0] full_id;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      full_r[p] <= i_update[p].valid && (i_update[p].pass == PASS_DONE) && (i_update[p].need == '0);
      forward_sent_r[p] <= i_update[p].valid && (i_update[p].pass == PASS_DONE) &&
          (i_update[p].need != '0) && (i_update[p].forward_lanes != '0);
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
      forward_sent_r <= '0;
    end
  end

  assign o_pass_index   = pass_index_r;
  assign o_forward_sent = forward_sent_r;

  // Place the load bytes on the cache lanes
  // A response carries the cache bytes of its half, and also the bytes that its load forwarded
  // when it is the load's first request. A fully forwarded load takes a lane that no response
  // uses. A load whose forwarded bytes did not go out with an accepted request searches again,
  // because only the tag slot of that request holds them.
  index_t [DC_LANES-1:0] resp_index;
  logic [DC_LANES-1:0] slot_resp;
  logic [DC_LANES-1:0] slot_update;
  index_t [DC_LANES-1:0] slot_index;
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
      full_id[p] = entry_id(pass_index_r[p], i_head);
    end
    for (int l = 0; l < DC_LANES; l++) begin
      resp_index[l] = i_resp[l].index;
      slot_resp[l] = i_resp[l].valid && !i_resp[l].store && !i_resp[l].atomic;
      slot_update[l] = 1'b0;
      slot_index[l] = resp_index[l];
      slot_id[l] = entry_id(resp_index[l], i_head);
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
          ((i_need[resp_index[l]] & ~i_got[resp_index[l]] & ~halves) == '0);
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

  // Register what each lane's outcome depends on
  // The result buffers give their answer from a register in the next cycle, when the LQ records
  // the responses, so no LQ flag waits for the buffers in the response's cycle. A joined lane
  // takes the answer of the lane that carried it, and a lane without an arrival counts as kept.
  // A pass taken back is dropped when its entry is allocated in this cycle, because the
  // allocation clears the entry.
  logic [DC_LANES-1:0] carried_r;
  logic [DC_LANES-1:0][DC_LANES-1:0] carrier_r;
  logic [PIPES-1:0] lost_r;
  logic [PIPES-1:0][DC_LANES-1:0] placed_lane_r;
  index_t [PIPES-1:0] late_index_r;
  logic [DC_LANES-1:0][DC_LANES-1:0] carrier;
  logic [PIPES-1:0] lost;

  always_comb begin
    for (int l = 0; l < DC_LANES; l++) begin
      carrier[l] = '0;
      carrier[l][l] = 1'b1;
      for (int m = DC_LANES - 1; m >= 0; m--) begin
        if ((m < l) && slot_pair[l][m]) begin
          carrier[l] = '0;
          carrier[l][m] = 1'b1;
        end
      end
    end

    // Take back a pass whose forwarded bytes did not go out with an accepted request
    // Only the tag slot of that request holds them. The accept is known a cycle after the pass,
    // so the load counts as passed for that cycle and is taken back in the next. A fully
    // forwarded load is taken back the same way when its bytes found no lane or no room.
    for (int p = 0; p < PIPES; p++) begin
      lost[p] = (forward_sent_r[p] && !i_accepted[pass_index_r[p]]) ||
          (full_r[p] && !update_placed[p]);
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < DC_LANES; l++) begin
      carried_r[l] <= o_arrival[l].valid;
    end
    carrier_r <= carrier;
    for (int p = 0; p < PIPES; p++) begin
      lost_r[p] <= lost[p] && !i_allocate[pass_index_r[p]];
      placed_lane_r[p] <= (full_r[p] && !i_allocate[pass_index_r[p]]) ? update_lane[p] : '0;
    end
    late_index_r <= pass_index_r;
    if (!rst_n) begin
      carried_r <= '0;
      carrier_r <= '0;
      lost_r <= '0;
      placed_lane_r <= '0;
    end
  end

  // Merge the lanes that the result buffers kept, and give each lane its outcome
  logic [DC_LANES-1:0] kept;
  logic [DC_LANES-1:0] lane_kept;

  always_comb begin
    kept = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      kept |= i_kept[c];
    end
    lane_kept = ~carried_r | kept;
    for (int l = 0; l < DC_LANES; l++) begin
      o_resp_kept[l] = (carrier_r[l] & lane_kept) != '0;
    end
  end

  // Take back the fully forwarded passes whose bytes found no room
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      o_late_lost[p] = lost_r[p] || ((placed_lane_r[p] & ~lane_kept) != '0);
    end
  end

  assign o_late_index = late_index_r;

  // Find the finished passes, whatever this cycle's kill
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      o_forward_write[p] = i_update[p].staged && (i_update[p].pass == PASS_DONE);
    end
  end

  // Hold back the requests of pipe loads whose result buffer is full
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      o_update_held[p] = i_result_full[i_subset[i_update[p].index]];
    end
  end

  // Check the passes and the lanes against the queue
  for (genvar p = 0; p < PIPES; p++) begin : g_full_check
    assert property (@(posedge clk) disable iff (!rst_n)
        full_r[p] |-> i_live[pass_index_r[p]] && !i_fault[pass_index_r[p]])
    else $error("lq: fully forwarded pass of entry %0d, which is gone or faulted", pass_index_r[p]);
  end
  for (genvar l = 0; l < DC_LANES; l++) begin : g_arrival_check
    assert property (@(posedge clk) disable iff (!rst_n) o_arrival[l].valid |-> i_live[slot_index[l]])
    else $error("lq: lane %0d carries bytes of entry %0d outside the queue", l, slot_index[l]);
  end
  for (genvar l = 0; l < DC_LANES; l++) begin : g_kept_check
    logic [NUM_CLUSTERS-1:0] taker;

    for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
      assign taker[c] = i_kept[c][l];
    end

    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(taker))
    else $error("lq: two result buffers take lane %0d", l);
  end

endmodule
