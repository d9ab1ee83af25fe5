// Branch recovery and redirect

module fl_recover
  import fl_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  commit_redirect_t i_rob_redirect,
    input  commit_redirect_t i_trap_redirect,
    output logic             o_flush,
    output branch_bcast_t    o_branch,
    output logic             o_redirect_valid,
    output xlen_t            o_redirect_pc,
    output redirect_kind_e   o_redirect_kind
);

  // Take the redirects decided at commit
  // Both inputs come from registers at the end of commit, so the flush and the redirect leave in the
  // same cycle as the last commits and rename can use the committed state that they produce.
  commit_redirect_t commit_redirect;

  always_comb begin
    commit_redirect = i_rob_redirect;
    if (i_trap_redirect.valid) begin
      commit_redirect = i_trap_redirect;
    end
    commit_redirect.valid = rst_n && (i_rob_redirect.valid || i_trap_redirect.valid);
  end

  assign o_flush = commit_redirect.valid;
  assign o_branch = '0;

  // Drive the redirect port
  assign o_redirect_valid = commit_redirect.valid;
  assign o_redirect_pc = commit_redirect.pc;
  assign o_redirect_kind = commit_redirect.kind;

  // Commit redirects carry their own kinds
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_rob_redirect.valid ||
      (i_rob_redirect.kind inside {REDIRECT_REPLAY, REDIRECT_SERIALIZE}))
  else $error("fl_recover: ROB redirect of kind %s", i_rob_redirect.kind.name());

  assert property (@(posedge clk) disable iff (!rst_n)
      !i_trap_redirect.valid || (i_trap_redirect.kind inside {REDIRECT_TRAP, REDIRECT_XRET}))
  else $error("fl_recover: trap redirect of kind %s", i_trap_redirect.kind.name());

  assert property (@(posedge clk) rst_n || !o_redirect_valid)
  else $error("fl_recover: redirect during reset");

endmodule
