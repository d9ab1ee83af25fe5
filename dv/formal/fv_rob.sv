// Reorder buffer commit order wrapper

module fv_rob
  import fl_pkg::*;
  import fv_pkg::*;
#(
    parameter int PROGRESS_BOUND = 2,
    parameter logic [ROB_CHECKS-1:0] CHECKS = '1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  rob_choice_t                  i_choice,
    output logic        [ROB_CHECKS-1:0] o_hold
);

  localparam int COMPLETE_PORTS = NUM_CLUSTERS * (ALU_PORTS + 1);
  localparam int GENERATION_W = 4;
  localparam int WAIT_W = $clog2(PROGRESS_BOUND + 2);

  typedef logic [GENERATION_W-1:0] generation_t;
  typedef logic [ROB_COUNT_W-1:0] rob_count_t;

  // Unit ports
  logic                                              alloc_valid;
  count_t                                            alloc_count;
  rob_id_t                                           tail;
  rob_count_t                                        free;
  logic                                              dispatch_valid;
  logic          [  RENAME_WIDTH-1:0]                dispatch_slot_valid;
  uop_t          [  RENAME_WIDTH-1:0]                dispatch_uop;
  complete_t     [  NUM_CLUSTERS-1:0][ALU_PORTS-1:0] complete_alu;
  complete_t     [  NUM_CLUSTERS-1:0]                complete_mem;
  complete_t     [COMPLETE_PORTS-1:0]                complete;
  commit_reg_t   [  COMMIT_WIDTH-1:0]                commit;
  trace_commit_t [  COMMIT_WIDTH-1:0]                trace;
  count_t                                            retired;
  branch_bcast_t                                     branch;
  logic                                              flush;

  /* verilator lint_off PINCONNECTEMPTY */
  fl_rob u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .i_alloc_valid        (alloc_valid),
      .i_alloc_count        (alloc_count),
      .o_tail               (tail),
      .o_free               (free),
      .i_dispatch_valid     (dispatch_valid),
      .i_dispatch_slot_valid(dispatch_slot_valid),
      .i_dispatch_uop       (dispatch_uop),
      .i_complete_alu       (complete_alu),
      .i_complete_mem       (complete_mem),
      .o_head               (),
      .o_commit             (commit),
      .o_trace              (trace),
      .o_retired            (retired),
      .o_trap_valid         (),
      .o_trap_irq           (),
      .o_trap_cause         (),
      .o_trap_pc            (),
      .o_trap_tval          (),
      .o_commit_redirect    (),
      .o_commit_csr         (),
      .o_commit_mret        (),
      .o_commit_sret        (),
      .o_commit_sfence      (),
      .o_head_closed        (),
      .i_store_drained      (1'b1),
      .i_head_sent          (1'b0),
      .i_irq_valid          (1'b0),
      .i_irq_cause          ('0),
      .i_wfi_wake           (1'b0),
      .i_priv               (PRIV_M),
      .i_mret_illegal       (1'b0),
      .i_sret_illegal       (1'b0),
      .i_wfi_illegal        (1'b0),
      .i_sfence_illegal     (1'b0),
      .i_branch             (branch),
      .i_flush              (flush)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Live entries as the rest of the core sees them, from the oldest to the youngest
  rob_id_t                          shadow_head_r;
  rob_id_t                          shadow_tail_r;

  // Group allocated last cycle, dispatched in this one
  logic                             pending_r;
  rob_id_t                          pending_base_r;
  count_t                           pending_count_r;
  logic        [  RENAME_WIDTH-1:0] pending_oldest_r;
  logic        [  RENAME_WIDTH-1:0] pending_track_r;

  // One tracked entry, marked by bit 0 of its PC and told from earlier ones by the bits above
  logic                             tracked_r;
  rob_id_t                          tracked_id_r;
  logic                             tracked_complete_r;
  generation_t                      generation_r;
  logic        [        WAIT_W-1:0] wait_r;

  rob_count_t                       shadow_count;
  rob_count_t                       written_count;
  rob_count_t                       tracked_place;
  count_t                           committed;
  logic                             track_fire;
  logic                             tracked_commit;
  logic                             tracked_killed;
  rob_id_t                          kill_id;
  logic                             kill_ok;
  rob_id_t     [COMPLETE_PORTS-1:0] complete_id;
  logic        [COMPLETE_PORTS-1:0] complete_ok;

  // Entry a number of places after another
  function automatic rob_id_t rob_step(rob_id_t base, logic [ROB_IDX_W-1:0] offset);
    logic [ROB_IDX_W:0] position;
    rob_id_t result;
    position = {1'b0, base.index} + (ROB_IDX_W + 1)'(offset);
    result.wrap = base.wrap;
    if (position >= (ROB_IDX_W + 1)'(ROB_DEPTH)) begin
      position = position - (ROB_IDX_W + 1)'(ROB_DEPTH);
      result.wrap = !base.wrap;
    end
    result.index = position[ROB_IDX_W-1:0];
    return result;
  endfunction

  // Count the live entries, and those already written by dispatch
  assign shadow_count  = rob_distance(shadow_head_r, shadow_tail_r);
  assign written_count = shadow_count - (pending_r ? rob_count_t'(pending_count_r) : '0);
  assign tracked_place = rob_distance(shadow_head_r, tracked_id_r);

  always_comb begin
    committed = '0;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      committed = committed + count_t'(trace[k].valid);
    end
  end

  // Allocate a group when the ROB has room, tracking one of its micro-ops when none is tracked
  always_comb begin
    alloc_count = count_t'(i_choice.alloc_last) + count_t'(1);
    alloc_valid = i_choice.alloc && (rob_count_t'(alloc_count) <= free);
    track_fire = alloc_valid && !kill_ok && !flush && i_choice.track && !tracked_r &&
        (count_t'(i_choice.track_slot) < alloc_count);
  end

  // Dispatch last cycle's group as ALU micro-ops
  always_comb begin
    dispatch_valid = pending_r;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      dispatch_slot_valid[s] = count_t'(s) < pending_count_r;
      dispatch_uop[s] = '0;
      dispatch_uop[s].cls = UC_ALU;
      dispatch_uop[s].op = OP_ADD;
      dispatch_uop[s].first = 1'b1;
      dispatch_uop[s].last = 1'b1;
      dispatch_uop[s].must_be_oldest = pending_oldest_r[s];
      dispatch_uop[s].rob_id = rob_step(pending_base_r, ROB_IDX_W'(s));
      dispatch_uop[s].pc = pending_track_r[s] ? xlen_t'({generation_r, 1'b1}) : '0;
    end
  end

  // Kill after a written entry that has not committed, and flush at any time
  always_comb begin
    kill_id = rob_step(shadow_head_r, i_choice.kill_offset);
    kill_ok = i_choice.kill && (rob_count_t'(i_choice.kill_offset) >= rob_count_t'(committed)) &&
        (rob_count_t'(i_choice.kill_offset) < written_count);
    branch = '0;
    branch.kill = kill_ok;
    branch.rob_id = kill_id;
    flush = i_choice.flush;
    tracked_killed = tracked_r && (flush || (kill_ok && (tracked_place > rob_count_t'(i_choice.kill_offset))));
  end

  // Complete written entries that have not retired, in any order. The entries shown on the trace
  // retired in the cycle before, so they are past the head of the unit already.
  always_comb begin
    for (int p = 0; p < COMPLETE_PORTS; p++) begin
      complete_id[p] = rob_step(shadow_head_r, i_choice.complete_offset[p]);
      complete_ok[p] = i_choice.complete[p] &&
          (rob_count_t'(i_choice.complete_offset[p]) >= rob_count_t'(committed)) &&
          (rob_count_t'(i_choice.complete_offset[p]) < written_count);
      complete[p] = '0;
      complete[p].valid = complete_ok[p];
      complete[p].rob_id = complete_id[p];
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int a = 0; a < ALU_PORTS; a++) begin
        complete_alu[c][a] = complete[c*ALU_PORTS+a];
      end
      complete_mem[c] = complete[NUM_CLUSTERS*ALU_PORTS+c];
    end
  end

  // Follow the live window and the tracked entry
  always_ff @(posedge clk) begin
    shadow_head_r <= rob_advance(shadow_head_r, committed);
    pending_r <= 1'b0;
    if (flush) begin
      shadow_head_r <= shadow_tail_r;
    end else if (kill_ok) begin
      shadow_tail_r <= rob_step(kill_id, ROB_IDX_W'(1));
    end else if (alloc_valid) begin
      shadow_tail_r <= rob_advance(shadow_tail_r, alloc_count);
      pending_r <= 1'b1;
      pending_base_r <= shadow_tail_r;
      pending_count_r <= alloc_count;
      pending_oldest_r <= i_choice.must_be_oldest;
    end

    pending_track_r <= '0;
    if (tracked_commit || tracked_killed) begin
      tracked_r <= 1'b0;
    end
    for (int p = 0; p < COMPLETE_PORTS; p++) begin
      if (complete_ok[p] && (complete_id[p] == tracked_id_r)) begin
        tracked_complete_r <= 1'b1;
      end
    end
    if (track_fire) begin
      tracked_r <= 1'b1;
      tracked_id_r <= rob_step(shadow_tail_r, ROB_IDX_W'(i_choice.track_slot));
      tracked_complete_r <= 1'b0;
      generation_r <= generation_r + 1'b1;
      pending_track_r[i_choice.track_slot] <= 1'b1;
    end

    // Count the cycles that the tracked entry waits at the head once completed
    if (tracked_r && tracked_complete_r && (tracked_place == '0) && !tracked_commit && !flush && !kill_ok) begin
      wait_r <= wait_r + 1'b1;
    end else begin
      wait_r <= '0;
    end

    if (!rst_n) begin
      shadow_head_r <= '0;
      shadow_tail_r <= '0;
      pending_r <= 1'b0;
      pending_track_r <= '0;
      tracked_r <= 1'b0;
      generation_r <= '0;
      wait_r <= '0;
    end
  end

  // Evaluate the checks
  logic order_ok;
  logic tail_ok;
  logic retired_ok;
  logic progress_ok;

  always_comb begin
    tracked_commit = 1'b0;
    order_ok = rob_count_t'(committed) <= written_count;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      if (trace[k].valid && trace[k].pc[0]) begin
        tracked_commit = 1'b1;
        order_ok = order_ok && tracked_r && (trace[k].pc[GENERATION_W:1] == generation_r) &&
            (tracked_place == rob_count_t'(k)) && tracked_complete_r;
      end
      order_ok = order_ok && (trace[k].valid == commit[k].valid) && !trace[k].trap;
      if (k > 0) begin
        order_ok = order_ok && (!trace[k].valid || trace[k-1].valid);
      end
    end
    tail_ok = (tail == shadow_tail_r);
    retired_ok = (retired == committed);
    progress_ok = (wait_r <= WAIT_W'(PROGRESS_BOUND));
  end

  // Results
  always_comb begin
    o_hold = '1;
    o_hold[ROB_ORDER] = order_ok;
    o_hold[ROB_TAIL] = tail_ok;
    o_hold[ROB_RETIRED] = retired_ok;
    o_hold[ROB_PROGRESS] = progress_ok;
    o_hold = o_hold | ~CHECKS;
  end

  // Concurrent forms of the checks for simulation
  for (genvar k = 0; k < COMMIT_WIDTH; k++) begin : g_slot_check
    assert property (@(posedge clk) disable iff (!rst_n)
        trace[k].valid && trace[k].pc[0] |-> tracked_r && (tracked_place == rob_count_t'(k)))
    else $error("fv_rob: slot %0d commits the tracked entry out of program order", k);
  end

  assert property (@(posedge clk) disable iff (!rst_n) order_ok)
  else $error("fv_rob: commit of an entry that is killed, incomplete or already committed");

  assert property (@(posedge clk) disable iff (!rst_n) tail_ok)
  else $error("fv_rob: tail %0d differs from the entries allocated", tail);

  assert property (@(posedge clk) disable iff (!rst_n) retired_ok)
  else $error("fv_rob: %0d instructions retired in a cycle that commits %0d", retired, committed);

  assert property (@(posedge clk) disable iff (!rst_n) progress_ok)
  else $error("fv_rob: completed oldest entry waits more than %0d cycles", PROGRESS_BOUND);

endmodule
