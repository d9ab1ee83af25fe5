// Scheduler progress wrapper under random stimulus

module fv_sched_sim
  import fl_pkg::*;
  import fv_pkg::*;
#(
    parameter int CYCLES = 5000
);

  localparam int CHOICE_W = $bits(sched_choice_t);
  localparam int DRAW_WORDS = (CHOICE_W + 31) / 32;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = !clk;

  logic rst_n;
  sched_choice_t choice;
  logic [SCHED_CHECKS-1:0] hold;

  fv_sched u_wrapper (
      .clk     (clk),
      .rst_n   (rst_n),
      .i_choice(choice),
      .o_hold  (hold)
  );

  // Draw one cycle of choices. Register indexes stay small so that tags meet sources, and
  // flushes and kills stay rare so that entries live long enough to wait.
  task automatic draw();
    /* verilator lint_off UNUSEDSIGNAL */
    logic [32*DRAW_WORDS-1:0] bits;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int w = 0; w < DRAW_WORDS; w++) begin
      bits[32*w+:32] = $urandom;
    end
    choice = sched_choice_t'(bits[CHOICE_W-1:0]);
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      choice.src1_index[s] = PREG_IDX_W'($urandom_range(0, 7));
      choice.src2_index[s] = PREG_IDX_W'($urandom_range(0, 7));
      choice.src1_ready[s] = ($urandom_range(0, 1) == 0);
      choice.src2_ready[s] = ($urandom_range(0, 1) == 0);
    end
    for (int k = 0; k < RESULTS_PER_CLUSTER; k++) begin
      choice.lane1_index[k] = PREG_IDX_W'($urandom_range(0, 7));
      choice.lane2_index[k] = PREG_IDX_W'($urandom_range(0, 7));
      choice.lane1_valid[k] = ($urandom_range(0, 2) == 0);
      choice.lane2_valid[k] = ($urandom_range(0, 2) == 0);
    end
    choice.load_index = PREG_IDX_W'($urandom_range(0, 7));
    choice.load_valid = ($urandom_range(0, 2) == 0);
    choice.flush = ($urandom_range(0, 199) == 0);
    choice.branch_valid = ($urandom_range(0, 15) == 0);
    choice.branch_kill = ($urandom_range(0, 3) == 0);
    choice.track = 1'b1;
  endtask

  // Count tracked micro-ops and the longest wait
  int unsigned tracked;
  int unsigned issued;
  int unsigned longest;
  int unsigned checks;

  always @(posedge clk) begin
    if (rst_n) begin
      checks  <= checks + 1;
      tracked <= tracked + int'(u_wrapper.tracked_enter);
      issued  <= issued + int'(u_wrapper.tracked_issue);
      if (int'(u_wrapper.wait_r) > longest) begin
        longest <= int'(u_wrapper.wait_r);
      end
    end
  end

  initial begin
    tracked = 0;
    issued  = 0;
    longest = 0;
    checks  = 0;
    rst_n   = 1'b0;
    draw();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("fv_sched_sim: SCHED_DEPTH %0d, %0d random cycles", SCHED_DEPTH_MIN, CYCLES);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Reset once in mid-traffic
      rst_n = (cycle != CYCLES / 2);
      draw();
      @(negedge clk);
      if ((cycle % 1000) == 999) begin
        $display("fv_sched_sim: cycle %0d, %0d tracked, %0d issued, longest wait %0d", cycle + 1,
                 tracked, issued, longest);
      end
    end
    if (issued == 0) begin
      $error("fv_sched_sim: no tracked micro-op was issued");
    end
    $display("fv_sched_sim: %0d cycles checked, passed", checks);
    $finish;
  end

  // Check every proved bit
  // Each bit is the expression that the proof asserts, so the proof and this run check the same
  // property, here as a concurrent assertion.
  for (genvar k = 0; k < SCHED_CHECKS; k++) begin : g_hold
    hold_check :
    assert property (@(posedge clk) disable iff (!rst_n) hold[k])
    else $error("fv_sched_sim: check %0d failed", k);
  end

endmodule
