// Reorder buffer commit order proof top

module fv_rob_proof
  import fl_pkg::*;
  import fv_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input rob_choice_t i_choice
);

  logic [ROB_CHECKS-1:0] hold;

  fv_rob u_wrapper (
      .clk     (clk),
      .rst_n   (rst_n),
      .i_choice(i_choice),
      .o_hold  (hold)
  );

  // Start in reset. The initial value marks the first step of every trace, which the
  // formal tools allow and the proof needs.
  /* verilator lint_off PROCASSINIT */
  logic first_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      assume (!rst_n);
    end
  end

  // Prove every check of the wrapper out of reset
  always_comb begin
    for (int k = 0; k < ROB_CHECKS; k++) begin
      if (rst_n) begin
        assert (hold[k]);
      end
    end
  end

endmodule
