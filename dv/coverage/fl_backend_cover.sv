// Top-level cover points

module fl_backend_cover
  import fl_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input trace_commit_t [COMMIT_WIDTH-1:0] o_trace_commit
);

  // Track the subset of every register written since reset
  cluster_t [ARCH_REGS-1:1] written_subset;
  logic [ARCH_REGS-1:1] written;
  logic all_one_subset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else begin
      for (int slot = 0; slot < COMMIT_WIDTH; slot++) begin
        if (o_trace_commit[slot].valid && !o_trace_commit[slot].trap && o_trace_commit[slot].rd_valid &&
            o_trace_commit[slot].rd != '0) begin
          written[o_trace_commit[slot].rd] <= 1'b1;
          written_subset[o_trace_commit[slot].rd] <= o_trace_commit[slot].prd.subset;
        end
      end
    end
  end

  // Compare every mapping with that of x1
  always_comb begin
    all_one_subset = &written;
    for (int r = 2; r < ARCH_REGS; r++) begin
      if (written_subset[r] != written_subset[1]) all_one_subset = 1'b0;
    end
  end

  corner_all_registers_one_subset :
  cover property (@(posedge clk) disable iff (!rst_n) all_one_subset);

endmodule

bind fl_backend fl_backend_cover u_backend_cover (.*);
