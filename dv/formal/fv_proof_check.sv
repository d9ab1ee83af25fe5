// Proof checks out of reset

module fv_proof_check #(
    parameter int CHECKS = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic [CHECKS-1:0] i_hold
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
  // Give each check its own labelled assertion, so that a failing proof names its bit in the log.
  for (genvar k = 0; k < CHECKS; k++) begin : g_check
    always_comb begin
      if (rst_n) begin
        check_hold : assert (i_hold[k]);
      end
    end
  end

endmodule
