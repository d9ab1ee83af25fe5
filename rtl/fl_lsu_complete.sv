// Load write-back stages and completions

module fl_lsu_complete
  import fl_pkg::*;
  import fl_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Result picked by each cluster's buffer, and the buffers that wait
    input  arrival_t [NUM_CLUSTERS-1:0] i_buffer_pick,
    output logic     [NUM_CLUSTERS-1:0] o_buffer_hold,

    // Atomic result (W)
    input atomic_result_t i_atomic,

    // Completions sent and their replay marks
    output logic [NUM_CLUSTERS-1:0]                o_sent_valid,
    output logic [NUM_CLUSTERS-1:0][LSQ_IDX_W-1:0] o_sent_index,
    input  logic [NUM_CLUSTERS-1:0]                i_sent_replay,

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

  // Result on its way to a load port. An atomic keeps its value in data, or the tval when it faults.
  typedef struct packed {
    logic       valid;
    logic       atomic;
    lq_id_t     id;
    rob_id_t    rob_id;
    logic       rd_valid;
    preg_t      prd;
    mem_size_e  size;
    logic       is_unsigned;
    logic [2:0] offset;
    logic       fault;
    cause_t     cause;
    xlen_t      data;
  } stage_t;

  function automatic logic stage_removed(stage_t stage, branch_bcast_t branch, logic flush);
    return stage.atomic ? flush : load_removed(stage.id, branch, flush);
  endfunction

  // Choose the result of each cluster (W)
  // A kill or flush removes a micro-op at the end of its cycle, so each stage still sends in
  // that cycle and only the stage registers drop what it removed.
  stage_t [NUM_CLUSTERS-1:0] w_stage;
  stage_t [NUM_CLUSTERS-1:0] r_stage_r;
  stage_t [NUM_CLUSTERS-1:0] v_stage_r;

  logic   [NUM_CLUSTERS-1:0] atomic_here;
  logic   [NUM_CLUSTERS-1:0] side_hold;

  // Keep port 0 free two cycles on while the LQ's replay mark or fault (side 0) waits for a port
  always_comb begin
    side_hold = '0;
    side_hold[0] = i_side[0].valid;
  end

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      atomic_here[c]   = i_atomic.valid && (i_atomic.prd.subset == cluster_t'(c));
      o_buffer_hold[c] = atomic_here[c] || side_hold[c];
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      w_stage[c] = '0;
      if (atomic_here[c]) begin
        w_stage[c].valid = 1'b1;
        w_stage[c].atomic = 1'b1;
        w_stage[c].rob_id = i_atomic.rob_id;
        w_stage[c].rd_valid = i_atomic.rd_valid;
        w_stage[c].prd = i_atomic.prd;
        w_stage[c].fault = i_atomic.fault;
        w_stage[c].cause = i_atomic.cause;
        w_stage[c].data = i_atomic.fault ? i_atomic.tval : i_atomic.value;
      end else begin
        w_stage[c].valid = i_buffer_pick[c].valid;
        w_stage[c].id = i_buffer_pick[c].id;
        w_stage[c].rob_id = i_buffer_pick[c].rob_id;
        w_stage[c].rd_valid = i_buffer_pick[c].rd_valid;
        w_stage[c].prd = i_buffer_pick[c].prd;
        w_stage[c].size = i_buffer_pick[c].size;
        w_stage[c].is_unsigned = i_buffer_pick[c].is_unsigned;
        w_stage[c].offset = i_buffer_pick[c].offset;
        w_stage[c].data = i_buffer_pick[c].data;
      end

      o_load_wakeup[c].valid = w_stage[c].valid && w_stage[c].rd_valid && !w_stage[c].fault;
      o_load_wakeup[c].tag   = w_stage[c].prd;
    end
  end

  // Align and extend the value (W+1)
  stage_t [NUM_CLUSTERS-1:0] r_stage;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      r_stage[c] = r_stage_r[c];
      if (!r_stage_r[c].atomic) begin
        r_stage[c].data = load_extend(
          from_lanes(
            r_stage_r[c].data, r_stage_r[c].offset
          ),
          r_stage_r[c].size,
          r_stage_r[c].is_unsigned
        );
      end
    end
  end

  // Send the value (W+2)
  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      o_load_result[c].valid = v_stage_r[c].valid && v_stage_r[c].rd_valid && !v_stage_r[c].fault;
      o_load_result[c].prd   = v_stage_r[c].prd;
      o_load_result[c].value = v_stage_r[c].data;
    end
  end

  always_ff @(posedge clk) begin
    r_stage_r <= w_stage;
    v_stage_r <= r_stage;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      r_stage_r[c].valid <= w_stage[c].valid && !stage_removed(w_stage[c], i_branch, i_flush);
      v_stage_r[c].valid <= r_stage_r[c].valid && !stage_removed(r_stage_r[c], i_branch, i_flush);
    end
    if (!rst_n) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        r_stage_r[c].valid <= 1'b0;
        v_stage_r[c].valid <= 1'b0;
      end
    end
  end

  // Fill the ports that no load completion uses
  // A load's replay mark is read as its completion is registered, and a later mark goes out
  // on its own, so a mark never reaches the ROB ahead of the completion.
  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      o_sent_valid[c] = v_stage_r[c].valid && !v_stage_r[c].atomic;
      o_sent_index[c] = v_stage_r[c].id.index;
    end
  end

  complete_t [NUM_CLUSTERS-1:0] complete_nxt;
  complete_t [NUM_CLUSTERS-1:0] complete_r;

  always_comb begin
    logic [2:0] placed;
    logic assigned;
    placed = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      complete_nxt[c] = '0;
      assigned = 1'b0;
      if (v_stage_r[c].valid) begin
        complete_nxt[c].valid = 1'b1;
        complete_nxt[c].rob_id = v_stage_r[c].rob_id;
        complete_nxt[c].exc_valid = v_stage_r[c].fault;
        complete_nxt[c].exc_cause = v_stage_r[c].cause;
        complete_nxt[c].tval = v_stage_r[c].fault ? v_stage_r[c].data : '0;
        complete_nxt[c].replay = !v_stage_r[c].atomic && i_sent_replay[c];
      end else begin
        for (int k = 0; k < 3; k++) begin
          if (!assigned && i_side[k].valid && !placed[k]) begin
            complete_nxt[c] = i_side[k];
            placed[k] = 1'b1;
            assigned = 1'b1;
          end
        end
      end
    end
    o_side_taken = placed;
  end

  // Register the completions (W+3)
  // The queues' picks and order marks end here, off the ROB's own paths. A completion whose
  // micro-op is killed or flushed in the cycle it is registered is dropped, because the ROB
  // entry can be given to a younger micro-op in the next cycle.
  always_ff @(posedge clk) begin
    complete_r <= complete_nxt;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      complete_r[c].valid <= complete_nxt[c].valid && !i_flush &&
          !(i_branch.kill && rob_older(i_branch.rob_id, complete_nxt[c].rob_id));
    end
    if (!rst_n) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        complete_r[c].valid <= 1'b0;
      end
    end
  end

  assign o_complete = complete_r;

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
