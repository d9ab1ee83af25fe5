// Rename cover points

module fl_rename_cover
  import fl_pkg::*;
#(
    parameter int SUBSET_SIZE = SUBSET_SIZE_DEFAULT,
    localparam int FREE_COUNT_W = PREG_IDX_W + 1
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                i_group_valid,
    input count_t      [NUM_CLUSTERS-1:0]                      i_group_writers,
    input logic                                                o_group_ready,
    input logic                                                o_dispatch_valid,
    input logic        [RENAME_WIDTH-1:0]                      o_dispatch_slot_valid,
    input uop_t        [RENAME_WIDTH-1:0]                      o_dispatch_uop,
    input commit_reg_t [COMMIT_WIDTH-1:0]                      i_commit,
    input branch_bcast_t                                       i_branch,
    input logic                                                o_restore_valid,
    input logic        [NUM_CLUSTERS-1:0][FREE_COUNT_W-1:0]    free_count,
    input logic                                                pick
);

  // Classify the dispatched micro-ops
  logic [NUM_CLUSTERS-1:0] group_clusters;
  logic swap_taken;
  logic swap_refused;
  logic fixed_same_subset;
  logic commute_same_subset;
  logic full_group;

  always_comb begin
    group_clusters = '0;
    swap_taken = 1'b0;
    swap_refused = 1'b0;
    fixed_same_subset = 1'b0;
    commute_same_subset = 1'b0;
    full_group = o_dispatch_valid && &o_dispatch_slot_valid;
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      if (o_dispatch_valid && o_dispatch_slot_valid[slot]) begin
        group_clusters[o_dispatch_uop[slot].cluster] = 1'b1;
        if (o_dispatch_uop[slot].swap) swap_taken = 1'b1;
        if (o_dispatch_uop[slot].src1_valid && o_dispatch_uop[slot].src2_valid) begin
          if (o_dispatch_uop[slot].psrc1.subset == o_dispatch_uop[slot].psrc2.subset) begin
            if (o_dispatch_uop[slot].form == FORM_FIXED) fixed_same_subset = 1'b1;
            if (o_dispatch_uop[slot].form == FORM_COMMUTE) commute_same_subset = 1'b1;
          end
          // A swap would have read the sources on the other lanes
          if (o_dispatch_uop[slot].form == FORM_FIXED &&
              {o_dispatch_uop[slot].psrc2.subset[1], o_dispatch_uop[slot].psrc1.subset[0]} !=
              o_dispatch_uop[slot].cluster) begin
            swap_refused = 1'b1;
          end
        end
      end
    end
  end

  // Find a group that waits in R for registers
  logic register_stall;

  always_comb begin
    register_stall = 1'b0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (i_group_valid && !o_group_ready && FREE_COUNT_W'(i_group_writers[c]) > free_count[c]) begin
        register_stall = 1'b1;
      end
    end
  end

  // Count the releases of each subset in a cycle
  logic [NUM_CLUSTERS-1:0][3:0] releases;

  always_comb begin
    releases = '0;
    for (int slot = 0; slot < COMMIT_WIDTH; slot++) begin
      if (i_commit[slot].valid && i_commit[slot].rd_valid && i_commit[slot].rd != '0) begin
        releases[i_commit[slot].old_prd.subset] += 4'd1;
      end
    end
  end

  // Track the subset of every register committed since reset
  cluster_t [ARCH_REGS-1:1] committed_subset;
  logic [ARCH_REGS-1:1] committed;
  logic all_one_subset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed <= '0;
      committed_subset <= '0;
    end else begin
      for (int slot = 0; slot < COMMIT_WIDTH; slot++) begin
        if (i_commit[slot].valid && i_commit[slot].rd_valid && i_commit[slot].rd != '0) begin
          committed[i_commit[slot].rd] <= 1'b1;
          committed_subset[i_commit[slot].rd] <= i_commit[slot].prd.subset;
        end
      end
    end
  end

  always_comb begin
    all_one_subset = &committed;
    for (int r = 2; r < ARCH_REGS; r++) begin
      if (committed_subset[r] != committed_subset[1]) all_one_subset = 1'b0;
    end
  end

  // Keep the pick and the restore of the previous cycles
  logic pick_r;
  logic [1:0] restore_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_r <= 1'b0;
      restore_age <= '0;
    end else begin
      pick_r <= pick;
      if (o_restore_valid) restore_age <= 2'd1;
      else if (restore_age != '0) restore_age <= restore_age + 2'd1;
    end
  end

  corner_all_registers_one_subset :
  cover property (@(posedge clk) disable iff (!rst_n) all_one_subset);

  corner_kill_during_exact_pick :
  cover property (@(posedge clk) disable iff (!rst_n) i_branch.kill && (pick || pick_r));

  corner_fixed_pair_one_subset :
  cover property (@(posedge clk) disable iff (!rst_n) fixed_same_subset);

  wsrs_commutative_pair_one_subset :
  cover property (@(posedge clk) disable iff (!rst_n) commute_same_subset);

  wsrs_group_on_all_clusters :
  cover property (@(posedge clk) disable iff (!rst_n) group_clusters == '1);

  wsrs_swap_taken :
  cover property (@(posedge clk) disable iff (!rst_n) swap_taken);

  wsrs_swap_refused :
  cover property (@(posedge clk) disable iff (!rst_n) swap_refused);

  wsrs_subset_exhaustion_stall :
  cover property (@(posedge clk) disable iff (!rst_n) register_stall);

  review_eight_releases_odd_ring :
  cover property (@(posedge clk) disable iff (!rst_n)
    SUBSET_SIZE % 8 != 0 && (releases[0] == 4'd8 || releases[1] == 4'd8 || releases[2] == 4'd8 ||
    releases[3] == 4'd8));

  review_group_renamed_after_restore :
  cover property (@(posedge clk) disable iff (!rst_n)
    restore_age inside {2'd1, 2'd2} && i_group_valid && o_group_ready);

  review_full_group_steered :
  cover property (@(posedge clk) disable iff (!rst_n) full_group);

endmodule

bind fl_rename fl_rename_cover #(.SUBSET_SIZE(SUBSET_SIZE)) u_rename_cover (.*);
