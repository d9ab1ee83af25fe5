// Operand bypass of one read lane

module fl_bypass
  import fl_pkg::*;
#(
    parameter cluster_t CLUSTER_ID  = '0,
    parameter cluster_t NEIGHBOR_ID = '0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              i_own,
    input  logic    [         PREG_IDX_W-1:0] i_index,
    input  xlen_t                             i_regfile_value,
    input  result_t [RESULTS_PER_CLUSTER-1:0] i_write,
    input  result_t [RESULTS_PER_CLUSTER-1:0] i_forward,
    input  result_t [RESULTS_PER_CLUSTER-1:0] i_neighbor_forward,
    output xlen_t                             o_value
);

  logic [RESULTS_PER_CLUSTER-1:0] write_hit;
  logic [RESULTS_PER_CLUSTER-1:0] forward_hit;
  logic [RESULTS_PER_CLUSTER-1:0] neighbor_hit;
  logic                           any_write;
  logic                           any_older;

  // Match register indexes
  // The lane's source sits in the own subset or in the neighbor's, and i_own says which,
  // so only the index is compared. Own and neighbor results of one stage never both match.
  always_comb begin
    for (int k = 0; k < RESULTS_PER_CLUSTER; k++) begin
      write_hit[k] = i_own && i_write[k].valid && (i_write[k].prd.index == i_index);
      forward_hit[k] = i_own && i_forward[k].valid && (i_forward[k].prd.index == i_index);
      neighbor_hit[k] = !i_own && i_neighbor_forward[k].valid &&
          (i_neighbor_forward[k].prd.index == i_index);
    end
    any_write = |write_hit;
    any_older = |forward_hit || |neighbor_hit;
  end

  // Take the youngest match
  always_comb begin
    o_value = (any_write || any_older) ? '0 : i_regfile_value;
    for (int k = 0; k < RESULTS_PER_CLUSTER; k++) begin
      o_value |= {XLEN{write_hit[k]}} & i_write[k].value;
      o_value |= {XLEN{forward_hit[k] && !any_write}} & i_forward[k].value;
      o_value |= {XLEN{neighbor_hit[k]}} & i_neighbor_forward[k].value;
    end
  end

  // Check result subsets and single matches
  for (genvar k = 0; k < RESULTS_PER_CLUSTER; k++) begin : g_source_check
    assert property (@(posedge clk) disable iff (!rst_n)
        i_write[k].valid |-> i_write[k].prd.subset == CLUSTER_ID)
    else $error("own result %0d outside subset %0d", k, CLUSTER_ID);
    assert property (@(posedge clk) disable iff (!rst_n)
        i_forward[k].valid |-> i_forward[k].prd.subset == CLUSTER_ID)
    else $error("own forward %0d outside subset %0d", k, CLUSTER_ID);
    assert property (@(posedge clk) disable iff (!rst_n)
        i_neighbor_forward[k].valid |-> i_neighbor_forward[k].prd.subset == NEIGHBOR_ID)
    else $error("neighbor forward %0d outside subset %0d", k, NEIGHBOR_ID);
  end
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_hit))
  else $error("two own results match one lane");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(forward_hit | neighbor_hit))
  else $error("two forwarded results match one lane");

endmodule
