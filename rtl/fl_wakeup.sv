// Scheduler wakeup comparators

module fl_wakeup
  import fl_pkg::*;
#(
    parameter cluster_t CLUSTER_ID = '0,
    parameter int       ENTRIES    = SCHED_DEPTH_DEFAULT,
    parameter int       OWN_SETS   = 1
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  preg_t   [            ENTRIES-1:0]                          i_src1,
    input  preg_t   [            ENTRIES-1:0]                          i_src2,
    input  wakeup_t [           OWN_SETS-1:0][RESULTS_PER_CLUSTER-1:0] i_own,
    input  wakeup_t [RESULTS_PER_CLUSTER-1:0]                          i_lane1,
    input  wakeup_t [RESULTS_PER_CLUSTER-1:0]                          i_lane2,
    output logic    [            ENTRIES-1:0]                          o_match1,
    output logic    [            ENTRIES-1:0]                          o_match2
);

  localparam cluster_t LANE1_NEIGHBOR = CLUSTER_ID ^ cluster_t'(1);
  localparam cluster_t LANE2_NEIGHBOR = CLUSTER_ID ^ cluster_t'(2);

  // Compare indexes only
  // A first-operand source lives in subset c or c^1, so the subset bit that differs
  // between them picks the tag group and the remaining bits need no comparator.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      o_match1[i] = 1'b0;
      o_match2[i] = 1'b0;
      for (int k = 0; k < RESULTS_PER_CLUSTER; k++) begin
        if (i_src1[i].subset[0] == CLUSTER_ID[0]) begin
          for (int s = 0; s < OWN_SETS; s++) begin
            o_match1[i] |= i_own[s][k].valid && (i_own[s][k].tag.index == i_src1[i].index);
          end
        end else begin
          o_match1[i] |= i_lane1[k].valid && (i_lane1[k].tag.index == i_src1[i].index);
        end
        if (i_src2[i].subset[1] == CLUSTER_ID[1]) begin
          for (int s = 0; s < OWN_SETS; s++) begin
            o_match2[i] |= i_own[s][k].valid && (i_own[s][k].tag.index == i_src2[i].index);
          end
        end else begin
          o_match2[i] |= i_lane2[k].valid && (i_lane2[k].tag.index == i_src2[i].index);
        end
      end
    end
  end

  // Tag sources and uniqueness
  for (genvar k = 0; k < RESULTS_PER_CLUSTER; k++) begin : g_tag_check
    for (genvar s = 0; s < OWN_SETS; s++) begin : g_own
      assert property (@(posedge clk) disable iff (!rst_n)
          i_own[s][k].valid |-> i_own[s][k].tag.subset == CLUSTER_ID)
      else $error("own tag %0d of set %0d outside subset %0d", k, s, CLUSTER_ID);
      for (genvar m = k + 1; m < RESULTS_PER_CLUSTER; m++) begin : g_pair
        assert property (@(posedge clk) disable iff (!rst_n)
            i_own[s][k].valid && i_own[s][m].valid |-> i_own[s][k].tag != i_own[s][m].tag)
        else $error("own tags %0d and %0d of set %0d repeat a register", k, m, s);
      end
    end
    assert property (@(posedge clk) disable iff (!rst_n)
        i_lane1[k].valid |-> i_lane1[k].tag.subset == LANE1_NEIGHBOR)
    else $error("lane 1 tag %0d outside subset %0d", k, LANE1_NEIGHBOR);
    assert property (@(posedge clk) disable iff (!rst_n)
        i_lane2[k].valid |-> i_lane2[k].tag.subset == LANE2_NEIGHBOR)
    else $error("lane 2 tag %0d outside subset %0d", k, LANE2_NEIGHBOR);
  end

endmodule
