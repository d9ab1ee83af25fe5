// Load results and completions

module fl_lsu_writeback
  import fl_pkg::*;
  import fl_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Picked loads and the atomic result (W)
    input  pick_t      [NUM_CLUSTERS-1:0]                i_pick,
    input  pick_t                                        i_atomic,
    input  xlen_t                                        i_atomic_value,
    output logic       [NUM_CLUSTERS-1:0][LSQ_IDX_W-1:0] o_read_index,
    input  lane_data_t [NUM_CLUSTERS-1:0]                i_read_data,
    output logic       [NUM_CLUSTERS-1:0]                o_sent_valid,
    output logic       [NUM_CLUSTERS-1:0][LSQ_IDX_W-1:0] o_sent_index,
    input  logic       [NUM_CLUSTERS-1:0]                i_sent_replay,

    // Completions without a result, in priority order
    input  complete_t [2:0] i_side,
    output logic      [2:0] o_side_taken,

    // Cluster ports
    output wakeup_t   [NUM_CLUSTERS-1:0] o_load_wakeup,
    output result_t   [NUM_CLUSTERS-1:0] o_load_result,
    output complete_t [NUM_CLUSTERS-1:0] o_complete,

    input branch_bcast_t i_branch,
    input logic          i_flush
);

  typedef struct packed {
    pick_t pick;
    logic  atomic;
    xlen_t value;
  } stage_t;

  function automatic logic stage_removed(stage_t stage, branch_bcast_t branch, logic flush);
    return flush || (!stage.atomic && branch.kill && !before_bound(stage.pick.id, branch.lq_tail));
  endfunction

  // Choose the result of each cluster (W)
  // A kill or flush removes a micro-op at the end of its cycle, so each stage still sends in
  // that cycle and only the stage registers drop what it removed.
  stage_t [NUM_CLUSTERS-1:0] w_stage;
  stage_t [NUM_CLUSTERS-1:0] r_stage_r;
  stage_t [NUM_CLUSTERS-1:0] v_stage_r;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      w_stage[c] = '0;
      if (i_atomic.valid && (i_atomic.prd.subset == cluster_t'(c))) begin
        w_stage[c].pick   = i_atomic;
        w_stage[c].atomic = 1'b1;
        w_stage[c].value  = i_atomic_value;
      end else begin
        w_stage[c].pick = i_pick[c];
      end

      o_load_wakeup[c].valid = w_stage[c].pick.valid && w_stage[c].pick.rd_valid &&
          !w_stage[c].pick.fault;
      o_load_wakeup[c].tag = w_stage[c].pick.prd;
    end
  end

  // Read and align the value (W+1)
  stage_t [NUM_CLUSTERS-1:0] r_stage;
  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      o_read_index[c] = r_stage_r[c].pick.id.index;
      r_stage[c] = r_stage_r[c];
      if (r_stage_r[c].pick.fault_second) begin
        r_stage[c].pick.vaddr = {r_stage_r[c].pick.vaddr[XLEN-1:3] + 1'b1, 3'b000};
      end
      if (!r_stage_r[c].atomic) begin
        r_stage[c].value = load_extend(
          from_lanes(
            i_read_data[c], r_stage_r[c].pick.vaddr[2:0]
          ),
          r_stage_r[c].pick.size,
          r_stage_r[c].pick.is_unsigned
        );
      end
    end
  end

  // Send the value and the completion (W+2)
  // The ROB commits from its registered status, so its commit record still follows the
  // register write that the cluster makes a cycle after the value.
  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      o_load_result[c].valid = v_stage_r[c].pick.valid && v_stage_r[c].pick.rd_valid &&
          !v_stage_r[c].pick.fault;
      o_load_result[c].prd = v_stage_r[c].pick.prd;
      o_load_result[c].value = v_stage_r[c].value;
    end
  end

  always_ff @(posedge clk) begin
    r_stage_r <= w_stage;
    v_stage_r <= r_stage;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      r_stage_r[c].pick.valid <= w_stage[c].pick.valid && !stage_removed(
          w_stage[c], i_branch, i_flush
      );
      v_stage_r[c].pick.valid <= r_stage_r[c].pick.valid && !stage_removed(
          r_stage_r[c], i_branch, i_flush
      );
    end
    if (!rst_n) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        r_stage_r[c].pick.valid <= 1'b0;
        v_stage_r[c].pick.valid <= 1'b0;
      end
    end
  end

  // Fill the ports that no load completion uses
  // A load's replay mark is read as its completion leaves, and a later mark goes out on its
  // own, so a mark never reaches the ROB ahead of the completion.
  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      o_sent_valid[c] = v_stage_r[c].pick.valid && !v_stage_r[c].atomic;
      o_sent_index[c] = v_stage_r[c].pick.id.index;
    end
  end

  always_comb begin
    logic [2:0] placed;
    logic assigned;
    placed = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      o_complete[c] = '0;
      assigned = 1'b0;
      if (v_stage_r[c].pick.valid) begin
        o_complete[c].valid = 1'b1;
        o_complete[c].rob_id = v_stage_r[c].pick.rob_id;
        o_complete[c].exc_valid = v_stage_r[c].pick.fault;
        o_complete[c].exc_cause = v_stage_r[c].pick.cause;
        o_complete[c].tval = v_stage_r[c].pick.vaddr;
        o_complete[c].replay = !v_stage_r[c].atomic && i_sent_replay[c];
      end else begin
        for (int k = 0; k < 3; k++) begin
          if (!assigned && i_side[k].valid && !placed[k]) begin
            o_complete[c] = i_side[k];
            placed[k] = 1'b1;
            assigned = 1'b1;
          end
        end
      end
    end
    o_side_taken = placed;
  end

  // Check the ports
  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n)
        o_load_wakeup[c].valid |-> o_load_wakeup[c].tag.subset == cluster_t'(c))
    else
      $error(
          "lsu writeback: cluster %0d wakes a register of subset %0d",
          c,
          o_load_wakeup[c].tag.subset
      );
    assert property (@(posedge clk) disable iff (!rst_n) o_load_result[c].valid |-> $past(
        o_load_wakeup[c].valid, 2
    ) && ($past(
        o_load_wakeup[c].tag, 2
    ) == o_load_result[c].prd))
    else $error("lsu writeback: cluster %0d value without its tag two cycles earlier", c);
  end

endmodule
