// Internal event probe

// The probe counts cases that the ports cannot show and leaves the counts in fl_tb_pkg, where
// the checker reports them at the end of the run and holds them against the run's minimums.
module fl_tb_event_probe
  import fl_pkg::*;
  import fl_lsu_pkg::*;
  import fl_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input branch_bcast_t i_branch,
    input logic i_flush,
    input resolve_t [NUM_CLUSTERS-1:0] i_resolve,
    input logic i_retry_found,
    input logic i_retry_offered,
    input owned_resp_t [DC_LANES-1:0] i_resp,
    input logic [DC_LANES-1:0] i_resp_kept,
    input logic [ROB_COUNT_W-1:0] i_rob_count,
    input count_t i_rob_commit_count,
    input logic i_rob_write,
    input issue_t [NUM_CLUSTERS-1:0][RESULTS_PER_CLUSTER-1:0] i_issue,
    input trace_write_t [NUM_CLUSTERS*RESULTS_PER_CLUSTER-1:0] i_write
);

  localparam int REFILL_LIMIT = 3;
  localparam int ROWS = 2 ** PREG_IDX_W;
  localparam int REUSE_LIMIT = 16;

  // Open cases
  bit retry_pick_open;
  int since_drain;

  // Load answers of the previous cycle, whose kept answer comes a cycle later
  owned_resp_t [DC_LANES-1:0] resp_before;

  // Branch mask of each register's latest issued writer, and the cycle of a killed write to it
  bmask_t writer_mask[NUM_CLUSTERS][ROWS];
  longint unsigned killed_write_cycle[NUM_CLUSTERS][ROWS];
  longint unsigned now;

  initial begin
    event_probe_bound = 1;
    retry_pick_open = 0;
    since_drain = 0;
    resp_before = '0;
    now = 0;
    foreach (writer_mask[s, r]) begin
      writer_mask[s][r] = '0;
      killed_write_cycle[s][r] = 0;
    end
  end

  // Mispredicts resolved on two or more clusters in one cycle
  function automatic int mispredicts();
    int count;
    count = 0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (i_resolve[c].valid && i_resolve[c].mispredict) count++;
    end
    return count;
  endfunction

  // Dropped load answers that carried forwarded bytes
  function automatic int dropped_with_forwarded();
    int count;
    count = 0;
    for (int lane = 0; lane < DC_LANES; lane++) begin
      if (resp_before[lane].valid && !resp_before[lane].store && !resp_before[lane].atomic &&
          !i_resp_kept[lane] && resp_before[lane].forwarded) begin
        count++;
      end
    end
    return count;
  endfunction

  // Count killed ALU writes in their kill cycle, and the next writes of their registers. A
  // cluster that resolves a mispredict in the kill cycle executed a branch beside the writer.
  function automatic void count_killed_writes();
    for (int port = 0; port < NUM_CLUSTERS * RESULTS_PER_CLUSTER; port++) begin
      automatic int cluster = port / RESULTS_PER_CLUSTER;
      automatic preg_t prd = i_write[port].prd;
      automatic longint unsigned killed_at;
      if (!i_write[port].valid) continue;
      killed_at = killed_write_cycle[prd.subset][prd.index];
      if (killed_at != 0) begin
        if (now - killed_at <= REUSE_LIMIT) killed_writes_reused++;
        killed_write_cycle[prd.subset][prd.index] = 0;
      end
      if (i_branch.kill && port % RESULTS_PER_CLUSTER < ALU_PORTS &&
          writer_mask[prd.subset][prd.index][i_branch.kill_id]) begin
        killed_writes++;
        if (!(i_resolve[cluster].valid && i_resolve[cluster].mispredict)) killed_writes_beside++;
        killed_write_cycle[prd.subset][prd.index] = now;
      end
    end
  endfunction

  // Note the mask of every issued writer, and drop the checkpoints that resolve
  function automatic void track_writer_masks();
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int p = 0; p < RESULTS_PER_CLUSTER; p++) begin
        if (i_issue[c][p].valid && i_issue[c][p].rd_valid) begin
          writer_mask[i_issue[c][p].prd.subset][i_issue[c][p].prd.index] = i_issue[c][p].bmask;
        end
      end
    end
    if (i_branch.clear != '0) begin
      foreach (writer_mask[s, r]) writer_mask[s][r] &= ~i_branch.clear;
    end
  endfunction

  always @(posedge clk) begin
    now++;
    if (!rst_n) begin
      retry_pick_open = 0;
      since_drain = 0;
      resp_before = '0;
      foreach (killed_write_cycle[s, r]) killed_write_cycle[s][r] = 0;
    end else begin
      automatic bit redirect = i_branch.kill || i_flush;

      // Count mispredict pairs
      if (mispredicts() >= 2) mispredict_pairs++;

      // Count retry picks in a kill or flush cycle, and those that it removed
      if (retry_pick_open && !i_retry_offered) retry_picks_dropped++;
      retry_pick_open = i_retry_found && redirect;
      if (retry_pick_open) retry_picks_at_kill++;

      // Count forwarded drops
      forwarded_drops += longint'(dropped_with_forwarded());
      resp_before = i_resp;

      // Measure the refill distance after a drain
      if (since_drain > 0) begin
        if (redirect) begin
          since_drain = 0;
        end else if (i_rob_write) begin
          if (since_drain <= REFILL_LIMIT) rob_refills[since_drain]++;
          since_drain = 0;
        end else if (since_drain <= REFILL_LIMIT) begin
          since_drain++;
        end
      end

      // Open a drain when the last live entries commit
      if (i_rob_count != '0 && i_rob_count == ROB_COUNT_W'(i_rob_commit_count) && !redirect) begin
        since_drain = 1;
      end

      // Follow killed writes
      count_killed_writes();
      track_writer_masks();
    end
  end

endmodule

// Each event's signals are named here once, by their path inside fl_backend
bind fl_backend fl_tb_event_probe event_probe (
    .clk               (clk),
    .rst_n             (rst_n),
    .i_branch          (branch),
    .i_flush           (flush),
    // Mispredict pairs
    .i_resolve         (resolve),
    // Retry picks in a kill or flush cycle
    .i_retry_found     (u_lsu.u_lq.u_status.retry_found_nxt),
    .i_retry_offered   (u_lsu.u_lq.u_status.o_retry_valid),
    // Dropped answers with forwarded bytes
    .i_resp            (u_lsu.u_lq.u_status.i_resp),
    .i_resp_kept       (u_lsu.u_lq.u_status.i_resp_kept),
    // ROB drains and refills
    .i_rob_count       (u_rob.count),
    .i_rob_commit_count(u_rob.commit_count),
    .i_rob_write       (u_rob.dispatch_fire),
    // Killed writes in the kill cycle
    .i_issue           (issue),
    .i_write           (o_trace_write)
);
