// Rename conservation proof top

module fv_rename_proof
  import fl_pkg::*;
  import fv_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input rename_choice_t i_choice
);

  logic [RENAME_CHECKS-1:0] hold;

  // Hold one register and one architectural register for the whole trace. They start
  // from any value and have no reset, so the proof covers every choice.
  preg_t focus_r;
  areg_t focus_areg_r;

  always_ff @(posedge clk) begin
    focus_r <= focus_r;
    focus_areg_r <= focus_areg_r;
  end

  fv_rename u_wrapper (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_choice    (i_choice),
      .i_focus     (focus_r),
      .i_focus_areg(focus_areg_r),
      .o_hold      (hold)
  );

  fv_proof_check #(
      .CHECKS(RENAME_CHECKS)
  ) u_check (
      .clk   (clk),
      .rst_n (rst_n),
      .i_hold(hold)
  );

endmodule
