// Free list ring wrapper under random stimulus

module fv_freelist_sim
  import fl_pkg::*;
#(
    parameter int SUBSET_SIZE = SUBSET_SIZE_MIN,
    parameter int CYCLES = 5000
);

  localparam int CHECKS = 7;
  localparam int RULES = 4;
  localparam int RING_SLOTS = ring_slots(SUBSET_SIZE);
  localparam cluster_t SUBSET_ID = 1;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = !clk;

  logic rst_n;
  logic pick;
  count_t pick_count;
  commit_reg_t [COMMIT_WIDTH-1:0] commit;
  logic flush;
  logic restore_valid;
  logic [PREG_IDX_W:0] restore_head;
  logic [CHECKS-1:0] hold;
  logic [RULES-1:0] legal;
  logic [PREG_IDX_W:0] count;
  logic [PREG_IDX_W:0] inflight;

  fv_freelist #(
      .SUBSET_SIZE(SUBSET_SIZE)
  ) u_wrapper (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_pick         (pick),
      .i_pick_count   (pick_count),
      .i_commit       (commit),
      .i_flush        (flush),
      .i_restore_valid(restore_valid),
      .i_restore_head (restore_head),
      .o_hold         (hold),
      .o_legal        (legal),
      .o_count        (count),
      .o_inflight     (inflight)
  );

  // Draw one cycle of legal inputs
  // The releases are drawn after the commits have settled, because a register committed in
  // this cycle may be released by a younger commit of the same cycle.
  task automatic draw(input logic drain);
    int commits;
    int retired_count;
    int releasable[$];
    int span;
    int position;

    flush = ($urandom_range(0, 299) == 0);
    restore_valid = 1'b0;
    restore_head = '0;
    pick = ($urandom_range(0, 3) != 0);
    pick_count = count_t'($urandom_range(0, (int'(count) < 4) ? int'(count) : 4));

    // Commit in-flight registers
    commits = $urandom_range(0, drain ? 1 : 8);
    if (commits > int'(inflight)) begin
      commits = int'(inflight);
    end
    commit = '0;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      commit[i].valid = ($urandom_range(0, 1) == 1);
      commit[i].prd.subset = SUBSET_ID + 2'd2;
      commit[i].old_prd.subset = SUBSET_ID + 2'd2;
      commit[i].rd_valid = 1'b1;
      if (i < commits) begin
        commit[i].valid = 1'b1;
        commit[i].prd.subset = SUBSET_ID;
      end
    end
    #1;

    // Release retired registers, enough to keep the retirement map within 31 entries
    retired_count = 0;
    for (int x = 0; x < SUBSET_SIZE; x++) begin
      retired_count = retired_count + int'(u_wrapper.retired_r[x]);
      if (u_wrapper.retired_r[x] || u_wrapper.committing[x]) begin
        releasable.push_back(x);
      end
    end
    releasable.shuffle();
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      if ((releasable.size() > 0) && (($urandom_range(
              0, 2
          ) == 0) || (retired_count + commits > ARCH_REGS - 1 - i))) begin
        commit[i].valid = 1'b1;
        commit[i].rd_valid = 1'b1;
        commit[i].old_prd.subset = SUBSET_ID;
        commit[i].old_prd.index = PREG_IDX_W'(releasable.pop_front());
        retired_count = retired_count - 1;
      end
    end

    // Restore to a head between the committed head and the head
    if (!flush && ($urandom_range(0, 29) == 0)) begin
      span = int'(ring_distance(u_wrapper.committed_nxt, u_wrapper.spec_head_r, RING_SLOTS));
      span = $urandom_range(0, span);
      position = int'(u_wrapper.committed_nxt[PREG_IDX_W-1:0]) + span;
      restore_head = u_wrapper.committed_nxt;
      if (position >= RING_SLOTS) begin
        position = position - RING_SLOTS;
        restore_head[PREG_IDX_W] = !restore_head[PREG_IDX_W];
      end
      restore_head[PREG_IDX_W-1:0] = PREG_IDX_W'(position);
      restore_valid = 1'b1;
    end
  endtask

  // Track how far the list drains
  int unsigned picks;
  int unsigned restores;
  int unsigned flushes;
  int unsigned checks;
  int unsigned least_free;

  always @(posedge clk) begin
    if (rst_n) begin
      picks <= picks + int'(pick && !flush && !restore_valid && (pick_count != '0));
      restores <= restores + int'(restore_valid && !flush);
      flushes <= flushes + int'(flush);
      checks <= checks + 1;
      if (int'(count) < least_free) begin
        least_free <= int'(count);
      end
    end
  end

  initial begin
    logic drain;
    picks = 0;
    restores = 0;
    flushes = 0;
    checks = 0;
    least_free = SUBSET_SIZE;
    drain = 1'b1;
    rst_n = 1'b0;
    pick = 1'b0;
    pick_count = '0;
    commit = '0;
    flush = 1'b0;
    restore_valid = 1'b0;
    restore_head = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("fv_freelist_sim: SUBSET_SIZE %0d, %0d random cycles", SUBSET_SIZE, CYCLES);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Switch between draining and filling, and reset once in mid-traffic
      if ((cycle % 61) == 0) begin
        drain = !drain;
      end
      rst_n = (cycle != CYCLES / 2);
      draw(drain);
      @(negedge clk);
      if ((cycle % 1000) == 999) begin
        $display("fv_freelist_sim: cycle %0d, %0d picks, %0d restores, %0d flushes", cycle + 1,
                 picks, restores, flushes);
      end
    end
    $display("fv_freelist_sim: least free count %0d", least_free);
    if (least_free != 0) begin
      $error("fv_freelist_sim: the list never drained");
    end
    $display("fv_freelist_sim: %0d cycles checked, passed", checks);
    $finish;
  end

  // Check every proved bit and every user rule
  // Each bit is the expression that the proof asserts or assumes, here as a concurrent assertion.
  for (genvar k = 0; k < CHECKS; k++) begin : g_hold
    hold_check :
    assert property (@(posedge clk) disable iff (!rst_n) hold[k])
    else $error("fv_freelist_sim: check %0d failed", k);
  end

  for (genvar r = 0; r < RULES; r++) begin : g_rule
    rule_check :
    assert property (@(posedge clk) disable iff (!rst_n) legal[r])
    else $error("fv_freelist_sim: stimulus broke user rule %0d", r);
  end

endmodule
