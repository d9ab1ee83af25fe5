// Reorder buffer commit order wrapper under random stimulus

module fv_rob_sim
  import fl_pkg::*;
  import fv_pkg::*;
#(
    parameter int CYCLES = 5000
);

  localparam int CHOICE_W = $bits(rob_choice_t);
  localparam int DRAW_WORDS = (CHOICE_W + 31) / 32;
  localparam int COMPLETE_PORTS = NUM_CLUSTERS * (ALU_PORTS + 1);

  logic clk;

  initial clk = 1'b0;
  always #5 clk = !clk;

  logic rst_n;
  rob_choice_t choice;
  logic [ROB_CHECKS-1:0] hold;

  fv_rob u_wrapper (
      .clk     (clk),
      .rst_n   (rst_n),
      .i_choice(choice),
      .o_hold  (hold)
  );

  // Draw one cycle of choices. Completions aim at the oldest entries, so that commits keep
  // going. In the fill phase they are held back, so that the ROB fills up and waits for room.
  task automatic draw(input logic fill);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [32*DRAW_WORDS-1:0] bits;
    /* verilator lint_on UNUSEDSIGNAL */
    int span;
    for (int w = 0; w < DRAW_WORDS; w++) begin
      bits[32*w+:32] = $urandom;
    end
    choice = rob_choice_t'(bits[CHOICE_W-1:0]);
    span   = fill ? 255 : 47;
    for (int p = 0; p < COMPLETE_PORTS; p++) begin
      choice.complete_offset[p] = ROB_IDX_W'($urandom_range(0, span));
      choice.complete[p] = fill ? ($urandom_range(0, 9) == 0) : ($urandom_range(0, 1) == 0);
    end
    choice.kill_offset = ROB_IDX_W'($urandom_range(0, 63));
    choice.kill = ($urandom_range(0, 39) == 0);
    choice.flush = ($urandom_range(0, 299) == 0);
    choice.must_be_oldest = choice.must_be_oldest & RENAME_WIDTH'($urandom) & RENAME_WIDTH'($urandom);
  endtask

  // Count commits, tracked commits, kills and cycles with a full ROB
  int unsigned commits;
  int unsigned tracked;
  int unsigned kills;
  int unsigned full;
  int unsigned checks;

  always @(posedge clk) begin
    if (rst_n) begin
      checks  <= checks + 1;
      commits <= commits + int'(u_wrapper.committed);
      tracked <= tracked + int'(u_wrapper.tracked_commit);
      kills   <= kills + int'(u_wrapper.kill_ok);
      if (u_wrapper.free < ROB_COUNT_W'(RENAME_WIDTH)) begin
        full <= full + 1;
      end
    end
  end

  initial begin
    commits = 0;
    tracked = 0;
    kills = 0;
    full = 0;
    checks = 0;
    rst_n = 1'b0;
    draw(1'b0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("fv_rob_sim: %0d entries, %0d random cycles", ROB_DEPTH, CYCLES);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Reset once in mid-traffic
      rst_n = (cycle != CYCLES / 2);
      draw((cycle % 500) < 100);
      @(negedge clk);
      if ((cycle % 1000) == 999) begin
        $display(
            "fv_rob_sim: cycle %0d, %0d committed, %0d tracked, %0d kills, %0d cycles nearly full",
            cycle + 1, commits, tracked, kills, full);
      end
    end
    if ((commits < CYCLES / 2) || (tracked < 50) || (kills == 0) || (full == 0)) begin
      $error(
          "fv_rob_sim: stimulus too weak (%0d committed, %0d tracked, %0d kills, %0d cycles nearly full)",
          commits, tracked, kills, full);
    end
    $display("fv_rob_sim: %0d cycles checked, passed", checks);
    $finish;
  end

  // Check every proved bit
  // Each bit is the expression that the proof asserts, so the proof and this run check the same
  // property, here as a concurrent assertion.
  for (genvar k = 0; k < ROB_CHECKS; k++) begin : g_hold
    hold_check :
    assert property (@(posedge clk) disable iff (!rst_n) hold[k])
    else $error("fv_rob_sim: check %0d failed", k);
  end

endmodule
