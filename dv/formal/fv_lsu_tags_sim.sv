// Cache tag pool wrapper under random stimulus

module fv_lsu_tags_sim
  import fl_pkg::*;
  import fv_pkg::*;
#(
    parameter int CYCLES = 5000
);

  localparam int CHOICE_W = $bits(tags_choice_t);
  localparam int DRAW_WORDS = (CHOICE_W + 31) / 32;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = !clk;

  logic rst_n;
  tags_choice_t choice;
  logic [TAGS_CHECKS-1:0] hold;

  fv_lsu_tags u_wrapper (
      .clk     (clk),
      .rst_n   (rst_n),
      .i_choice(choice),
      .o_hold  (hold)
  );

  // Draw one cycle of choices. Responses are held back in the first phase, so that the pool
  // runs out of tags, and kills stay rare, so that most responses are delivered.
  task automatic draw(input logic fill);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [32*DRAW_WORDS-1:0] bits;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int w = 0; w < DRAW_WORDS; w++) begin
      bits[32*w+:32] = $urandom;
    end
    choice = tags_choice_t'(bits[CHOICE_W-1:0]);
    if (fill) begin
      choice.resp_valid = choice.resp_valid & DC_LANES'($urandom) & DC_LANES'($urandom);
    end
    choice.kill  = ($urandom_range(0, 9) == 0);
    choice.flush = ($urandom_range(0, 99) == 0);
  endtask

  // Count requests, dropped responses, and cycles with every tag held
  int unsigned taken;
  int unsigned dropped;
  int unsigned full;
  int unsigned checks;

  always @(posedge clk) begin
    if (rst_n) begin
      checks <= checks + 1;
      taken  <= taken + $countones(u_wrapper.take);
      for (int l = 0; l < DC_LANES; l++) begin
        if (u_wrapper.resp_valid[l] && !u_wrapper.owned[l].valid) begin
          dropped <= dropped + 1;
        end
      end
      if (&u_wrapper.outstanding_r) begin
        full <= full + 1;
      end
    end
  end

  initial begin
    taken = 0;
    dropped = 0;
    full = 0;
    checks = 0;
    rst_n = 1'b0;
    draw(1'b0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("fv_lsu_tags_sim: %0d tags, %0d lanes, %0d random cycles", DC_TAGS, DC_LANES, CYCLES);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Reset once in mid-traffic
      rst_n = (cycle != CYCLES / 2);
      draw((cycle % 200) < 50);
      @(negedge clk);
      if ((cycle % 1000) == 999) begin
        $display("fv_lsu_tags_sim: cycle %0d, %0d taken, %0d dropped, %0d cycles full", cycle + 1,
                 taken, dropped, full);
      end
    end
    if ((dropped == 0) || (full == 0) || (taken < CYCLES)) begin
      $error("fv_lsu_tags_sim: stimulus too weak (%0d dropped, %0d full, %0d taken)", dropped,
             full, taken);
    end
    $display("fv_lsu_tags_sim: %0d cycles checked, passed", checks);
    $finish;
  end

  // Check every proved bit
  // Each bit is the expression that the proof asserts, so the proof and this run check the same
  // property, here as a concurrent assertion.
  for (genvar k = 0; k < TAGS_CHECKS; k++) begin : g_hold
    hold_check :
    assert property (@(posedge clk) disable iff (!rst_n) hold[k])
    else $error("fv_lsu_tags_sim: check %0d failed", k);
  end

endmodule
