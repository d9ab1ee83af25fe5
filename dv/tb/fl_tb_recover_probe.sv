// Mispredict restart probe

// The probe reads the back end's own recovery signals, so it is bound into every top-level build
// and stays silent unless a mispredict is recovered or a run asks for one of its counts.
module fl_tb_recover_probe
  import fl_pkg::*;
  import fl_tb_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input branch_bcast_t                                  i_branch,
    input logic                                           i_flush,
    input logic                                           i_redirect_valid,
    input xlen_t                                          i_redirect_pc,
    input preg_t         [   ARCH_REGS-1:1]               i_restore_map,
    input logic          [NUM_CLUSTERS-1:0][PREG_IDX_W:0] i_restore_head,
    input preg_t         [   ARCH_REGS-1:1]               i_map,
    input logic          [NUM_CLUSTERS-1:0][PREG_IDX_W:0] i_head,
    input logic                                           i_group_valid,
    input count_t                                         i_group_placed,
    input uop_t          [RENAME_WIDTH-1:0]               i_group_uop,
    input logic          [    DC_LANES-1:0]               i_tlb_req_valid,
    input tlb_resp_t     [    DC_LANES-1:0]               i_tlb_resp,
    input trace_commit_t [COMMIT_WIDTH-1:0]               i_trace_commit,
    input logic          [    DC_LANES-1:0]               i_dc_req_valid,
    input logic          [    DC_LANES-1:0]               i_dc_req_ready,
    input dc_req_t       [    DC_LANES-1:0]               i_dc_req
);

  // Figures are counted from the cycle in which the branch executes, one before its kill
  localparam int RESTORE_LIMIT = 2;
  localparam int CLEAR_WINDOW = 4;
  localparam int REUSE_WINDOW = 32;

  // Open measurement
  bit waiting_restore;
  bit waiting_rename;
  bit held;
  longint unsigned executed_at;
  xlen_t target_pc;
  preg_t [ARCH_REGS-1:1] expected_map;
  logic [NUM_CLUSTERS-1:0][PREG_IDX_W:0] expected_head;

  // Results
  int kills;
  int restore_samples;
  int restart_samples;
  int restore_min;
  int restore_max;
  int restart_min;
  int restart_max;
  longint restart_sum;
  int held_samples;
  int held_min;
  int held_max;
  bit required;
  int restart_target;

  // Kills that meet checkpoint clears and wrong-path faults
  int kill_clear_min;
  int kill_clear_near_min;
  int killed_fault_min;
  int kill_clears;
  int kill_clears_near;
  int killed_faults;
  longint last_clear;

  // Kills of a checkpoint that a correct branch freed shortly before, so the
  // killing branch took it again while the micro-ops behind the first owner
  // may still wait
  int kill_reused_min;
  int kills_reused;
  longint cleared_at[MAX_CHECKPOINTS];
  bit fault_since_redirect;
  logic [DC_LANES-1:0] looked_up;
  bit kill_report_done;

  // Subsets of the committed mappings, from the commit records since reset
  int one_subset_min;
  int one_subset_cycles;
  logic [ARCH_REGS-1:1] committed;
  cluster_t [ARCH_REGS-1:1] committed_subset;

  // Stores that the cache takes while loads are offered on the other three lanes
  int store_among_loads_min;
  int stores_among_loads;

  initial begin
    kills = 0;
    restore_samples = 0;
    restart_samples = 0;
    restore_min = 0;
    restore_max = 0;
    restart_min = 0;
    restart_max = 0;
    restart_sum = 0;
    held_samples = 0;
    held_min = 0;
    held_max = 0;
    waiting_restore = 0;
    waiting_rename = 0;
    required = plusarg_int("measure_restart", 0) != 0;
    restart_target = plusarg_int("restart_target", 0);
    kill_clear_min = plusarg_int("kill_clear_min", 0);
    kill_clear_near_min = plusarg_int("kill_clear_near_min", 0);
    killed_fault_min = plusarg_int("killed_fault_min", 0);
    kill_clears = 0;
    kill_clears_near = 0;
    killed_faults = 0;
    last_clear = -1;
    kill_reused_min = plusarg_int("kill_reused_min", 0);
    kills_reused = 0;
    foreach (cleared_at[i]) cleared_at[i] = -1;
    fault_since_redirect = 0;
    looked_up = '0;
    kill_report_done = 0;
    one_subset_min = plusarg_int("one_subset_min", 0);
    one_subset_cycles = 0;
    committed = '0;
    store_among_loads_min = plusarg_int("store_among_loads_min", 0);
    stores_among_loads = 0;
  end

  // A store taken on one lane while the other three lanes offer loads
  function automatic bit store_beside_loads();
    int loads;
    bit store;
    loads = 0;
    store = 0;
    for (int lane = 0; lane < DC_LANES; lane++) begin
      if (i_dc_req_valid[lane] && i_dc_req[lane].op == DC_LOAD) loads++;
      if (i_dc_req_valid[lane] && i_dc_req_ready[lane] && i_dc_req[lane].op == DC_STORE) store = 1;
    end
    return store && loads == DC_LANES - 1;
  endfunction

  // Every architectural register has committed since reset, all into one subset
  function automatic bit all_in_one_subset();
    if (committed != '1) return 0;
    for (int r = 2; r < ARCH_REGS; r++) begin
      if (committed_subset[r] != committed_subset[1]) return 0;
    end
    return 1;
  endfunction

  // Report the counts at the exit call and fail a run below its minimums or past its restart
  // target. The programs that ask for them make no other ECALL.
  function automatic void report_counts();
    if (kill_report_done) return;
    kill_report_done = 1;
    if (restart_target > 0 && restart_samples == 0) begin
      fail("no mispredict restart was measured against the restart target");
    end else if (restart_target > 0 && restart_max > restart_target) begin
      fail($sformatf("restart target of %0d cycles missed with %0d", restart_target, restart_max));
    end else if (restart_target > 0) begin
      $display("%s: restart target of %0d cycles met", test_name, restart_target);
    end
    if (one_subset_min > 0) begin
      $display("%s: all 31 registers mapped into one subset in %0d cycles", test_name,
               one_subset_cycles);
      if (one_subset_cycles < one_subset_min) begin
        fail($sformatf(
             "all 31 registers shared one subset in only %0d cycles, %0d wanted",
             one_subset_cycles,
             one_subset_min
             ));
      end
    end
    if (store_among_loads_min > 0) begin
      $display("%s: %0d stores taken beside loads on the other three lanes", test_name,
               stores_among_loads);
      if (stores_among_loads < store_among_loads_min) begin
        fail($sformatf(
             "only %0d stores were taken beside three loads, %0d wanted",
             stores_among_loads,
             store_among_loads_min
             ));
      end
    end
    if (kill_reused_min > 0) begin
      $display("%s: %0d kills of a checkpoint that a correct branch freed within %0d cycles",
               test_name, kills_reused, REUSE_WINDOW);
      if (kills_reused < kill_reused_min) begin
        fail($sformatf(
             "only %0d kills reused a checkpoint freed by a correct branch, %0d wanted",
             kills_reused,
             kill_reused_min
             ));
      end
    end
    if (kill_clear_min == 0 && kill_clear_near_min == 0 && killed_fault_min == 0) return;
    $display("%s: %0d kills in the cycle of a checkpoint clear, %0d within %0d cycles of one",
             test_name, kill_clears, kill_clears_near, CLEAR_WINDOW);
    $display("%s: %0d kills after a page fault answered since the previous redirect", test_name,
             killed_faults);
    if (kill_clears < kill_clear_min) begin
      fail($sformatf(
           "only %0d kills met a clear in their cycle, %0d wanted", kill_clears, kill_clear_min));
    end
    if (kill_clears_near < kill_clear_near_min) begin
      fail($sformatf(
           "only %0d kills came within %0d cycles of a clear, %0d wanted",
           kill_clears_near,
           CLEAR_WINDOW,
           kill_clear_near_min
           ));
    end
    if (killed_faults < killed_fault_min) begin
      fail($sformatf(
           "only %0d kills followed a wrong-path page fault, %0d wanted",
           killed_faults,
           killed_fault_min
           ));
    end
  endfunction

  // Record one figure in its range
  function automatic void note(ref int samples, ref int low, ref int high, input int value);
    if (samples == 0 || value < low) low = value;
    if (samples == 0 || value > high) high = value;
    samples++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_restore <= 0;
      waiting_rename  <= 0;
      looked_up       <= '0;
      fault_since_redirect = 0;
      committed = '0;
      foreach (cleared_at[i]) cleared_at[i] = -1;
    end else begin
      automatic int elapsed = int'(cycle - executed_at);

      // Rename takes groups again once the map and heads match the checkpoint
      if (waiting_restore && !i_branch.kill && !i_flush) begin
        if (i_map == expected_map && i_head == expected_head) begin
          note(restore_samples, restore_min, restore_max, elapsed);
          if (elapsed > RESTORE_LIMIT) begin
            fail($sformatf("rename state restored %0d cycles after the branch executed", elapsed));
          end
          waiting_restore <= 0;
        end
      end

      // First micro-op of the correct path in rename, which may go with only the front of its group.
      // A restart that waited in R for room, such as ROB entries still held by older micro-ops, is
      // counted apart, because the wait is not the restart's.
      if (waiting_rename && i_group_valid && i_group_uop[0].pc == target_pc) begin
        if (i_group_placed != '0 && !held) begin
          note(restart_samples, restart_min, restart_max, elapsed);
          restart_sum += longint'(elapsed);
        end else if (i_group_placed != '0) begin
          note(held_samples, held_min, held_max, elapsed);
        end
        held <= i_group_placed == '0;
        waiting_rename <= i_group_placed == '0;
      end

      // Count kills against clears and against page faults answered since the last redirect
      if (i_branch.kill && !i_flush) begin
        if (i_branch.clear != '0) kill_clears++;
        if (i_branch.clear != '0 || (last_clear >= 0 && longint'(cycle) - last_clear <= CLEAR_WINDOW)) begin
          kill_clears_near++;
        end
        if (fault_since_redirect) killed_faults++;
      end
      if (i_branch.clear != '0) last_clear = longint'(cycle);

      // Count kills of a checkpoint freed by a correct branch, then note the clears
      if (i_branch.kill && !i_flush && cleared_at[i_branch.kill_id] >= 0 &&
          longint'(cycle) - cleared_at[i_branch.kill_id] <= REUSE_WINDOW) begin
        kills_reused++;
      end
      for (int id = 0; id < MAX_CHECKPOINTS; id++) begin
        if (i_branch.clear[id]) cleared_at[id] = longint'(cycle);
      end
      if (i_redirect_valid) begin
        fault_since_redirect = 0;
      end else begin
        for (int lane = 0; lane < DC_LANES; lane++) begin
          if (looked_up[lane] && i_tlb_resp[lane].page_fault && !i_tlb_resp[lane].miss) begin
            fault_since_redirect = 1;
          end
        end
      end
      looked_up <= i_tlb_req_valid;

      // Follow the committed mappings, and report at the first ECALL that commits
      if (all_in_one_subset()) one_subset_cycles++;
      if (store_beside_loads()) stores_among_loads++;
      for (int slot = 0; slot < COMMIT_WIDTH; slot++) begin
        if (i_trace_commit[slot].valid && !i_trace_commit[slot].trap &&
            i_trace_commit[slot].rd_valid && i_trace_commit[slot].rd != '0) begin
          committed[i_trace_commit[slot].rd] = 1'b1;
          committed_subset[i_trace_commit[slot].rd] = i_trace_commit[slot].prd.subset;
        end
        if (i_trace_commit[slot].valid && i_trace_commit[slot].trap && !i_trace_commit[slot].irq &&
            i_trace_commit[slot].word == 32'h0000_0073) begin
          report_counts();
        end
      end

      // A new redirect starts a new measurement and abandons the open one
      if (i_redirect_valid) begin
        waiting_restore <= i_branch.kill && !i_flush;
        waiting_rename  <= i_branch.kill && !i_flush;
        held            <= 0;
        executed_at     <= cycle - 1;
        target_pc       <= i_redirect_pc;
        expected_map    <= i_restore_map;
        expected_head   <= i_restore_head;
        if (i_branch.kill && !i_flush) kills++;
      end
    end
  end

  final begin
    if (kills > 0 || required) begin
      $display("%s: %0d mispredicts recovered", test_name, kills);
      $display("%s: restored rename state after %0d to %0d cycles in %0d mispredicts", test_name,
               restore_min, restore_max, restore_samples);
      $display(
          "%s: first correct-path micro-op renamed after %0d to %0d cycles, mean %0.2f, in %0d mispredicts",
          test_name, restart_min, restart_max,
          (restart_samples == 0) ? 0.0 : real'(restart_sum) / real'(restart_samples),
          restart_samples);
      if (held_samples > 0) begin
        $display("%s: %0d restarts waited in rename for room, after %0d to %0d cycles", test_name,
                 held_samples, held_min, held_max);
      end
    end
  end

endmodule

bind fl_backend fl_tb_recover_probe recover_probe (
    .clk             (clk),
    .rst_n           (rst_n),
    .i_branch        (branch),
    .i_flush         (flush),
    .i_redirect_valid(o_redirect_valid),
    .i_redirect_pc   (o_redirect_pc),
    .i_restore_map   (restore_map),
    .i_restore_head  (restore_head),
    .i_map           (ckpt_map),
    .i_head          (ckpt_head),
    .i_group_valid   (group_valid),
    .i_group_placed  (group_placed),
    .i_group_uop     (group_uop),
    .i_tlb_req_valid (o_tlb_req_valid),
    .i_tlb_resp      (i_tlb_resp),
    .i_trace_commit  (o_trace_commit),
    .i_dc_req_valid  (o_dc_req_valid),
    .i_dc_req_ready  (i_dc_req_ready),
    .i_dc_req        (o_dc_req)
);
