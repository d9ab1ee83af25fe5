// Free list proof top

module fv_freelist_proof
  import fl_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           i_pick,
    input count_t                         i_pick_count,
    input commit_reg_t [COMMIT_WIDTH-1:0] i_commit,
    input logic                           i_flush,
    input logic                           i_restore_valid,
    input logic        [    PREG_IDX_W:0] i_restore_head
);

  localparam int CHECKS = 7;
  localparam int RULES = 4;

  logic [CHECKS-1:0] hold;
  logic [RULES-1:0] legal;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PREG_IDX_W:0] count;
  logic [PREG_IDX_W:0] inflight;
  /* verilator lint_on UNUSEDSIGNAL */

  fv_freelist u_wrapper (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_pick         (i_pick),
      .i_pick_count   (i_pick_count),
      .i_commit       (i_commit),
      .i_flush        (i_flush),
      .i_restore_valid(i_restore_valid),
      .i_restore_head (i_restore_head),
      .o_hold         (hold),
      .o_legal        (legal),
      .o_count        (count),
      .o_inflight     (inflight)
  );

  // Drive the inputs only as the users of the list may
  for (genvar r = 0; r < RULES; r++) begin : g_rule
    always_comb begin
      if (rst_n) begin
        rule_hold : assume (legal[r]);
      end
    end
  end

  fv_proof_check #(
      .CHECKS(CHECKS)
  ) u_check (
      .clk   (clk),
      .rst_n (rst_n),
      .i_hold(hold)
  );

endmodule
