// Scheduler progress proof top

module fv_sched_proof
  import fl_pkg::*;
  import fv_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input sched_choice_t i_choice
);

  logic [SCHED_CHECKS-1:0] hold;

  fv_sched u_wrapper (
      .clk     (clk),
      .rst_n   (rst_n),
      .i_choice(i_choice),
      .o_hold  (hold)
  );

  fv_proof_check #(
      .CHECKS(SCHED_CHECKS)
  ) u_check (
      .clk   (clk),
      .rst_n (rst_n),
      .i_hold(hold)
  );

endmodule
