// Cache tag pool proof top

module fv_lsu_tags_proof
  import fl_pkg::*;
  import fv_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input tags_choice_t i_choice
);

  logic [TAGS_CHECKS-1:0] hold;

  fv_lsu_tags u_wrapper (
      .clk     (clk),
      .rst_n   (rst_n),
      .i_choice(i_choice),
      .o_hold  (hold)
  );

  fv_proof_check #(
      .CHECKS(TAGS_CHECKS)
  ) u_check (
      .clk   (clk),
      .rst_n (rst_n),
      .i_hold(hold)
  );

endmodule
