// Cluster steering

module fl_steer
  import fl_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic       [RENAME_WIDTH-1:0]                    i_head_valid,
    input  logic       [RENAME_WIDTH-1:0][UOP_DECODED_W-1:0] i_head_data,
    output count_t                                           o_pop_count,
    output logic                                             o_group_valid,
    output logic       [RENAME_WIDTH-1:0]                    o_group_slot_valid,
    output uop_t       [RENAME_WIDTH-1:0]                    o_group_uop,
    output count_t     [NUM_CLUSTERS-1:0]                    o_group_writers,
    input  logic                                             i_group_ready,
    input  count_t                                           i_group_placed,
    input  logic       [NUM_CLUSTERS-1:0][SCHED_COUNT_W-1:0] i_sched_occupancy,
    input  logic                                             i_flush,
    input  logic                                             i_restore_valid,
    input  areg_mask_t                                       i_restore_bit1,
    input  areg_mask_t                                       i_restore_bit0
);

  localparam int PRIOR_W = SLOT_W + 1;

  // Reset mapping of one subset bit
  function automatic logic [ARCH_REGS-1:1] reset_bits(logic high);
    logic [ARCH_REGS-1:1] bits;
    for (int r = 1; r < ARCH_REGS; r++) begin
      cluster_t home;
      home = reset_subset(areg_t'(r));
      bits[r] = high ? home[1] : home[0];
    end
    return bits;
  endfunction

  localparam logic [ARCH_REGS-1:1] RESET_BIT1 = reset_bits(1'b1);
  localparam logic [ARCH_REGS-1:1] RESET_BIT0 = reset_bits(1'b0);

  // Add the steering and rename fields back as zero
  uop_t [RENAME_WIDTH-1:0] head_uop;

  always_comb begin
    for (int j = 0; j < RENAME_WIDTH; j++) begin
      head_uop[j] = {i_head_data[j], ($bits(uop_t) - UOP_DECODED_W)'(0)};
    end
  end

  // Subset-bit vectors, x0 excluded
  logic       [   ARCH_REGS-1:1]                   bit1_r;
  logic       [   ARCH_REGS-1:1]                   bit0_r;
  logic       [   ARCH_REGS-1:1]                   bit1_nxt;
  logic       [   ARCH_REGS-1:1]                   bit0_nxt;
  areg_mask_t                                      bit1_read;
  areg_mask_t                                      bit0_read;

  // Draws from the bias unit
  logic       [RENAME_WIDTH-1:0]                   draw_swap;
  cluster_t   [RENAME_WIDTH-1:0]                   draw_target;
  cluster_t   [NUM_CLUSTERS-1:0]                   load_rank;
  cluster_t   [NUM_CLUSTERS-1:0][NUM_CLUSTERS-1:0] single_pick;

  // Per-slot lanes and choices
  logic       [RENAME_WIDTH-1:0]                   movable;
  logic       [RENAME_WIDTH-1:0]                   drawn_swap;
  logic       [RENAME_WIDTH-1:0]                   pick_swap;
  logic       [RENAME_WIDTH-1:0]                   lane1_valid;
  areg_t      [RENAME_WIDTH-1:0]                   lane1_areg;
  dist_t      [RENAME_WIDTH-1:0]                   lane1_dist;
  logic       [RENAME_WIDTH-1:0]                   lane2_valid;
  areg_t      [RENAME_WIDTH-1:0]                   lane2_areg;
  dist_t      [RENAME_WIDTH-1:0]                   lane2_dist;
  logic       [RENAME_WIDTH-1:0]                   single_outside;
  logic       [RENAME_WIDTH-1:0]                   noadic;
  logic       [RENAME_WIDTH-1:0]                   ranked;
  logic       [RENAME_WIDTH-1:0][      SLOT_W-1:0] noadic_before;
  logic       [RENAME_WIDTH-1:0][      SLOT_W-1:0] sourced_position;
  logic       [RENAME_WIDTH-1:0][      SLOT_W-1:0] rank_position;
  cluster_t   [RENAME_WIDTH-1:0]                   rank_target;
  cluster_t   [RENAME_WIDTH-1:0]                   single_subset;
  cluster_t   [RENAME_WIDTH-1:0]                   single_target;
  logic       [RENAME_WIDTH-1:0]                   single_swap;
  cluster_t   [RENAME_WIDTH-1:0]                   free_target;
  logic       [RENAME_WIDTH-1:0]                   link1;
  logic       [RENAME_WIDTH-1:0]                   link2;
  logic       [RENAME_WIDTH-1:0][RENAME_WIDTH-1:0] origin1;
  logic       [RENAME_WIDTH-1:0][RENAME_WIDTH-1:0] origin2;
  logic       [RENAME_WIDTH-1:0]                   start1;
  logic       [RENAME_WIDTH-1:0]                   start0;
  logic       [RENAME_WIDTH-1:0]                   chosen1;
  logic       [RENAME_WIDTH-1:0]                   chosen0;
  cluster_t   [RENAME_WIDTH-1:0]                   lane1_subset;
  cluster_t   [RENAME_WIDTH-1:0]                   lane2_subset;
  cluster_t   [RENAME_WIDTH-1:0]                   slot_cluster;
  logic       [RENAME_WIDTH-1:0]                   same_subset;
  logic       [RENAME_WIDTH-1:0]                   swap_out;

  // Group cut
  logic       [NUM_CLUSTERS-1:0][RENAME_WIDTH-1:0] cluster_hot;
  logic       [RENAME_WIDTH-1:0]                   fifth;
  logic       [RENAME_WIDTH-1:0]                   pair_cut;
  logic       [RENAME_WIDTH-1:0]                   keep;
  count_t                                          keep_count;
  count_t     [NUM_CLUSTERS-1:0]                   writers;
  uop_t       [RENAME_WIDTH-1:0]                   steered_uop;

  // Handshake and group register
  logic                                            advance;
  logic                                            take;
  logic                                            load_group;
  logic                                            group_valid_r;
  logic                                            group_valid_nxt;
  logic       [RENAME_WIDTH-1:0]                   group_slot_valid_r;
  logic       [RENAME_WIDTH-1:0]                   group_slot_valid_nxt;
  uop_t       [RENAME_WIDTH-1:0]                   group_uop_r;
  count_t     [NUM_CLUSTERS-1:0]                   group_writers_r;
  count_t     [NUM_CLUSTERS-1:0]                   group_writers_nxt;

  // Rest of a group that rename placed in part
  logic                                            partial;
  logic       [RENAME_WIDTH-1:0]                   rest_slot_valid;
  uop_t       [RENAME_WIDTH-1:0]                   rest_uop;
  count_t     [NUM_CLUSTERS-1:0]                   rest_writers;

  assign bit1_read = {bit1_r, 1'b0};
  assign bit0_read = {bit0_r, 1'b0};

  fl_steer_bias u_bias (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_steer_taken    (keep & {RENAME_WIDTH{take}}),
      .i_steer_cluster  (slot_cluster),
      .i_sched_occupancy(i_sched_occupancy),
      .o_swap           (draw_swap),
      .o_target         (draw_target),
      .o_rank           (load_rank),
      .o_single_pick    (single_pick)
  );

  // Find single sources produced outside the group
  always_comb begin
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      areg_t source;
      dist_t distance;
      source = head_uop[slot].src1_valid ? head_uop[slot].src1 : head_uop[slot].src2;
      distance = head_uop[slot].src1_valid ? head_uop[slot].src1_dist : head_uop[slot].src2_dist;
      single_outside[slot] = (head_uop[slot].form == FORM_ONE) &&
          ((distance == '0) || (int'(distance) > slot));
      single_subset[slot] = {bit1_read[source], bit0_read[source]};
    end
  end

  // Rank the free choices. Micro-ops with no source take the clusters in
  // load order, two per rank, and those with one source from outside the
  // group follow on after the last of them.
  // A micro-op with a source counts the older slots that take a rank and the younger ones with
  // no source. No slot has both forms, so this equals all sourceless micro-ops plus the older
  // single sources, and one count replaces two counts and an adder on the path to the pop count.
  always_comb begin
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      noadic[slot] = i_head_valid[slot] && (head_uop[slot].form == FORM_NONE);
      ranked[slot] = noadic[slot] || (i_head_valid[slot] && single_outside[slot]);
    end
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      noadic_before[slot] = '0;
      sourced_position[slot] = '0;
      for (int other = 0; other < RENAME_WIDTH; other++) begin
        if (other < slot) begin
          noadic_before[slot] = noadic_before[slot] + SLOT_W'(noadic[other]);
          sourced_position[slot] = sourced_position[slot] + SLOT_W'(ranked[other]);
        end else if (other > slot) begin
          sourced_position[slot] = sourced_position[slot] + SLOT_W'(noadic[other]);
        end
      end
      if (head_uop[slot].form == FORM_NONE) begin
        rank_position[slot] = noadic_before[slot];
      end else begin
        rank_position[slot] = sourced_position[slot];
      end
      rank_target[slot] = load_rank[rank_position[slot][SLOT_W-1:1]];
    end
  end

  // Look up the ranked cluster fitted to a single source's subset
  always_comb begin
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      cluster_t home;
      cluster_t pick;
      home = single_subset[slot];
      pick = single_pick[rank_position[slot][SLOT_W-1:1]][home];
      single_target[slot] = pick;

      // Put the source on the lane whose subset bit the cluster shares
      if (pick == home) begin
        single_swap[slot] = draw_swap[slot];
      end else begin
        single_swap[slot] = (pick == (home ^ 2'b01)) != head_uop[slot].src1_valid;
      end
    end
  end

  // Place sources on lanes by the drawn form. A single source from outside the
  // group takes its cluster from single_target and not from its lanes, so the
  // chains use the drawn form for every slot to keep the rank logic off them.
  always_comb begin
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      movable[slot] = (head_uop[slot].form == FORM_ONE) || (head_uop[slot].form == FORM_COMMUTE);
      drawn_swap[slot] = draw_swap[slot] && movable[slot];
      pick_swap[slot] = single_outside[slot] ? single_swap[slot] : drawn_swap[slot];
      if (drawn_swap[slot]) begin
        lane1_valid[slot] = head_uop[slot].src2_valid;
        lane1_areg[slot]  = head_uop[slot].src2;
        lane1_dist[slot]  = head_uop[slot].src2_dist;
        lane2_valid[slot] = head_uop[slot].src1_valid;
        lane2_areg[slot]  = head_uop[slot].src1;
        lane2_dist[slot]  = head_uop[slot].src1_dist;
      end else begin
        lane1_valid[slot] = head_uop[slot].src1_valid;
        lane1_areg[slot]  = head_uop[slot].src1;
        lane1_dist[slot]  = head_uop[slot].src1_dist;
        lane2_valid[slot] = head_uop[slot].src2_valid;
        lane2_areg[slot]  = head_uop[slot].src2;
        lane2_dist[slot]  = head_uop[slot].src2_dist;
      end
    end
  end

  // Pick free targets
  always_comb begin
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      if (head_uop[slot].form == FORM_NONE) begin
        free_target[slot] = rank_target[slot];
      end else begin
        free_target[slot] = draw_target[slot];
      end
    end
  end

  // Find the slot whose value each cluster bit copies. Bit 1 follows the lane 1
  // source and bit 0 the lane 2 source, so the two chains never meet.
  // The chains are followed on the producer distances alone, which arrive early, and every
  // bit then takes its value in one AND-OR. A mux per link would put up to seven links
  // behind the rank lookups on the path to the pop count.
  always_comb begin
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      link1[slot] = !single_outside[slot] && lane1_valid[slot] && (lane1_dist[slot] != '0) &&
          (int'(lane1_dist[slot]) <= slot);
      link2[slot] = !single_outside[slot] && lane2_valid[slot] && (lane2_dist[slot] != '0) &&
          (int'(lane2_dist[slot]) <= slot);
      origin1[slot] = '0;
      origin2[slot] = '0;
      for (int older = 0; older < slot; older++) begin
        if (lane1_dist[slot] == DIST_W'(slot - older)) begin
          origin1[slot] = origin1[older];
        end
        if (lane2_dist[slot] == DIST_W'(slot - older)) begin
          origin2[slot] = origin2[older];
        end
      end
      if (!link1[slot]) begin
        origin1[slot] = RENAME_WIDTH'(1) << slot;
      end
      if (!link2[slot]) begin
        origin2[slot] = RENAME_WIDTH'(1) << slot;
      end
    end
  end

  // Take the value of the first slot on each chain
  // A single source from outside the group has its cluster already, which keeps its own
  // subset read off the chain.
  always_comb begin
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      if (single_outside[slot]) begin
        {start1[slot], start0[slot]} = single_target[slot];
      end else begin
        start1[slot] = lane1_valid[slot] ? bit1_read[lane1_areg[slot]] : free_target[slot][1];
        start0[slot] = lane2_valid[slot] ? bit0_read[lane2_areg[slot]] : free_target[slot][0];
      end
    end
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      chosen1[slot] = |(origin1[slot] & start1);
      chosen0[slot] = |(origin2[slot] & start0);
    end
  end

  // Read the lane subsets for the swap
  for (genvar slot = 0; slot < RENAME_WIDTH; slot++) begin : g_chain
    logic lane1_bit1;
    logic lane1_bit0;
    logic lane2_bit1;
    logic lane2_bit0;

    // Read the vectors, then override with an in-group producer
    always_comb begin
      lane1_bit1 = bit1_read[lane1_areg[slot]];
      lane1_bit0 = bit0_read[lane1_areg[slot]];
      lane2_bit1 = bit1_read[lane2_areg[slot]];
      lane2_bit0 = bit0_read[lane2_areg[slot]];
      for (int older = 0; older < slot; older++) begin
        if (lane1_dist[slot] == DIST_W'(slot - older)) begin
          lane1_bit1 = chosen1[older];
          lane1_bit0 = chosen0[older];
        end
        if (lane2_dist[slot] == DIST_W'(slot - older)) begin
          lane2_bit1 = chosen1[older];
          lane2_bit0 = chosen0[older];
        end
      end
    end

    assign lane1_subset[slot] = {lane1_bit1, lane1_bit0};
    assign lane2_subset[slot] = {lane2_bit1, lane2_bit0};
    assign slot_cluster[slot] = {chosen1[slot], chosen0[slot]};
  end

  // Keep the source order when both sources share a subset
  always_comb begin
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      same_subset[slot] = lane1_valid[slot] && lane2_valid[slot]
          && (lane1_subset[slot] == lane2_subset[slot]);
      swap_out[slot] = pick_swap[slot] && !same_subset[slot];
    end
  end

  // Cut the group
  always_comb begin
    logic run;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
        cluster_hot[c][slot] = i_head_valid[slot] && (slot_cluster[slot] == cluster_t'(c));
      end
    end
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      logic [PRIOR_W-1:0] prior;
      prior = '0;
      for (int older = 0; older < slot; older++) begin
        if (cluster_hot[slot_cluster[slot]][older]) begin
          prior = prior + 1'b1;
        end
      end
      fifth[slot] = (slot >= CLUSTER_GROUP_LIMIT) && (prior >= PRIOR_W'(CLUSTER_GROUP_LIMIT));
    end

    // Cut before an AMO or SC data part past the third slot. A data part renamed without its
    // address part could write its SQ entry before that entry is allocated, and only in the first
    // three slots is the address part sure to follow, because it cannot be the fifth micro-op of
    // its cluster there. Testing that fifth directly would lengthen the path to the pop count.
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      pair_cut[slot] = (head_uop[slot].cls == UC_STDATA) && (slot >= CLUSTER_GROUP_LIMIT - 1);
    end

    run = 1'b1;
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      run = run && i_head_valid[slot] && !fifth[slot] && !pair_cut[slot];
      keep[slot] = run;
      run = run && !head_uop[slot].needs_ckpt;
    end
  end

  // Count the kept slots. Keep is a run from slot 0, so each count bit is an OR
  // of run ends and no adder tree is needed.
  always_comb begin
    logic [RENAME_WIDTH:0] run_end;
    run_end = {1'b0, keep};
    keep_count = '0;
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      if (run_end[slot] && !run_end[slot+1]) begin
        keep_count = keep_count | count_t'(slot + 1);
      end
    end
  end

  // Count writers per cluster
  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      writers[c] = '0;
      for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
        if (keep[slot] && head_uop[slot].rd_valid && slot_cluster[slot] == cluster_t'(c)) begin
          writers[c] = writers[c] + 1'b1;
        end
      end
    end
  end

  // Apply swap and cluster
  always_comb begin
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      steered_uop[slot] = head_uop[slot];
      if (swap_out[slot]) begin
        steered_uop[slot].src1_valid = head_uop[slot].src2_valid;
        steered_uop[slot].src1       = head_uop[slot].src2;
        steered_uop[slot].src1_dist  = head_uop[slot].src2_dist;
        steered_uop[slot].src2_valid = head_uop[slot].src1_valid;
        steered_uop[slot].src2       = head_uop[slot].src1;
        steered_uop[slot].src2_dist  = head_uop[slot].src1_dist;
      end
      steered_uop[slot].cluster    = slot_cluster[slot];
      steered_uop[slot].swap       = swap_out[slot];
      steered_uop[slot].psrc1      = '0;
      steered_uop[slot].psrc2      = '0;
      steered_uop[slot].src1_ready = 1'b0;
      steered_uop[slot].src2_ready = 1'b0;
      steered_uop[slot].prd        = '0;
      steered_uop[slot].old_prd    = '0;
      steered_uop[slot].rob_id     = '0;
      steered_uop[slot].bmask      = '0;
      steered_uop[slot].ckpt       = '0;
      steered_uop[slot].lq_id      = '0;
      steered_uop[slot].sq_id      = '0;
    end
  end

  // Pop when the group register frees up. A flush or restore cycle pops
  // nothing, because the vectors are stale until the restore lands, and
  // nothing is popped in reset.
  assign advance = !group_valid_r || i_group_ready;
  assign take = rst_n && advance && !i_flush && !i_restore_valid;
  assign load_group = take && i_head_valid[0];
  assign o_pop_count = take ? keep_count : '0;

  // Move the rest of a partly placed group to the front. The vectors already hold its
  // clusters, and its producer distances stay right, because the placed micro-ops were older.
  assign partial = group_valid_r && !i_group_ready && (i_group_placed != '0);

  always_comb begin
    rest_slot_valid = group_slot_valid_r >> i_group_placed;
    rest_uop = group_uop_r;
    for (int placed = 1; placed < RENAME_WIDTH; placed++) begin
      if (i_group_placed == count_t'(placed)) begin
        for (int slot = 0; slot + placed < RENAME_WIDTH; slot++) begin
          rest_uop[slot] = group_uop_r[slot+placed];
        end
      end
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      rest_writers[c] = '0;
      for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
        if (group_slot_valid_r[slot] && (count_t'(slot) >= i_group_placed) &&
            group_uop_r[slot].rd_valid && (group_uop_r[slot].cluster == cluster_t'(c))) begin
          rest_writers[c] = rest_writers[c] + 1'b1;
        end
      end
    end
  end

  // Update vectors, youngest writer last
  always_comb begin
    bit1_nxt = bit1_r;
    bit0_nxt = bit0_r;
    if (i_restore_valid) begin
      bit1_nxt = i_restore_bit1[ARCH_REGS-1:1];
      bit0_nxt = i_restore_bit0[ARCH_REGS-1:1];
    end else if (take) begin
      for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
        for (int r = 1; r < ARCH_REGS; r++) begin
          if (keep[slot] && head_uop[slot].rd_valid && head_uop[slot].rd == areg_t'(r)) begin
            bit1_nxt[r] = chosen1[slot];
            bit0_nxt[r] = chosen0[slot];
          end
        end
      end
    end
  end

  // Next group register state
  always_comb begin
    group_valid_nxt = group_valid_r;
    group_slot_valid_nxt = group_slot_valid_r;
    group_writers_nxt = group_writers_r;
    if (i_flush) begin
      group_valid_nxt = 1'b0;
      group_slot_valid_nxt = '0;
      group_writers_nxt = '0;
    end else if (advance) begin
      group_valid_nxt = load_group;
      group_slot_valid_nxt = load_group ? keep : '0;
      group_writers_nxt = load_group ? writers : '0;
    end else if (partial) begin
      group_slot_valid_nxt = rest_slot_valid;
      group_writers_nxt = rest_writers;
    end
  end

  // Register vectors and group control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bit1_r <= RESET_BIT1;
      bit0_r <= RESET_BIT0;
      group_valid_r <= 1'b0;
      group_slot_valid_r <= '0;
      group_writers_r <= '0;
    end else begin
      bit1_r <= bit1_nxt;
      bit0_r <= bit0_nxt;
      group_valid_r <= group_valid_nxt;
      group_slot_valid_r <= group_slot_valid_nxt;
      group_writers_r <= group_writers_nxt;
    end
  end

  // Register group payload
  always_ff @(posedge clk) begin
    if (load_group) begin
      group_uop_r <= steered_uop;
    end else if (partial) begin
      group_uop_r <= rest_uop;
    end
  end

  assign o_group_valid = group_valid_r;
  assign o_group_slot_valid = group_slot_valid_r;
  assign o_group_uop = group_uop_r;
  assign o_group_writers = group_writers_r;

  // Assertions
  count_t head_count;
  logic group_held;
  logic [$bits(o_group_slot_valid)+$bits(o_group_uop)+$bits(o_group_writers)-1:0] group_state;
  assign head_count  = count_t'($countones(i_head_valid));
  assign group_state = {o_group_slot_valid, o_group_uop, o_group_writers};
  assign group_held  = o_group_valid && !i_group_ready && (i_group_placed == '0) && !i_flush;

  a_head_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((i_head_valid + 1'b1) & i_head_valid) == '0);

  a_keep_count :
  assert property (@(posedge clk) disable iff (!rst_n) keep_count == count_t'($countones(keep)));

  a_pop_bound :
  assert property (@(posedge clk) disable iff (!rst_n) o_pop_count <= head_count);

  a_pop_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (i_flush || i_restore_valid || !advance) |-> (o_pop_count == '0));

  a_pop_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    (take && i_head_valid[0]) |-> (o_pop_count != '0));

  a_group_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
    (((o_group_slot_valid + 1'b1) & o_group_slot_valid) == '0)
      && (o_group_valid == o_group_slot_valid[0]));

  a_group_hold :
  assert property (@(posedge clk) disable iff (!rst_n) group_held |=> o_group_valid);

  a_group_stable :
  assert property (@(posedge clk) disable iff (!rst_n) group_held |=> $stable(group_state));

  a_partial_rest :
  assert property (@(posedge clk) disable iff (!rst_n)
    (o_group_valid && !i_group_ready && !i_flush) |->
      (count_t'($countones(
      o_group_slot_valid
  )) > i_group_placed));

  a_partial_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!o_group_valid || i_flush) |-> (i_group_placed == '0));

  a_flush_empty :
  assert property (@(posedge clk) disable iff (!rst_n) i_flush |=> !o_group_valid);

  for (genvar slot = 0; slot < RENAME_WIDTH; slot++) begin : g_slot_check
    logic src1_in_group;
    logic src2_in_group;
    assign src1_in_group = (steered_uop[slot].src1_dist != '0) && (int'(steered_uop[slot].src1_dist) <= slot);
    assign src2_in_group = (steered_uop[slot].src2_dist != '0) && (int'(steered_uop[slot].src2_dist) <= slot);

    a_lane1_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      (keep[slot] && steered_uop[slot].src1_valid) |->
        (slot_cluster[slot][1] == (src1_in_group
          ? slot_cluster[SLOT_W'(slot-int'(steered_uop[slot].src1_dist))][1]
          : bit1_read[steered_uop[slot].src1])));

    a_lane2_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      (keep[slot] && steered_uop[slot].src2_valid) |->
        (slot_cluster[slot][0] == (src2_in_group
          ? slot_cluster[SLOT_W'(slot-int'(steered_uop[slot].src2_dist))][0]
          : bit0_read[steered_uop[slot].src2])));

    a_single_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      (keep[slot] && single_outside[slot]) |->
        (slot_cluster[slot] != (single_subset[slot] ^ 2'b11)));

    a_swap_form :
    assert property (@(posedge clk) disable iff (!rst_n)
      (o_group_slot_valid[slot] && o_group_uop[slot].swap) |->
        ((o_group_uop[slot].form == FORM_ONE) || (o_group_uop[slot].form == FORM_COMMUTE)));

    if (slot < RENAME_WIDTH - 1) begin : g_ckpt
      a_ckpt_last :
      assert property (@(posedge clk) disable iff (!rst_n)
        (o_group_slot_valid[slot] && o_group_uop[slot].needs_ckpt) |->
          !o_group_slot_valid[slot+1]);

      a_head_pair :
      assert property (@(posedge clk) disable iff (!rst_n)
        (i_head_valid[slot] && (head_uop[slot].cls == UC_STDATA)) |->
          (i_head_valid[slot+1] && (head_uop[slot+1].cls inside {UC_AMO, UC_SC})));

      a_group_pair :
      assert property (@(posedge clk) disable iff (!rst_n)
        (o_group_slot_valid[slot] && (o_group_uop[slot].cls == UC_STDATA)) |->
          o_group_slot_valid[slot+1]);
    end else begin : g_last
      a_group_pair :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(o_group_slot_valid[slot] && (o_group_uop[slot].cls == UC_STDATA)));
    end
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster_check
    logic [PRIOR_W:0] group_count;
    always_comb begin
      group_count = '0;
      for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
        if (o_group_slot_valid[slot] && o_group_uop[slot].cluster == cluster_t'(c)) begin
          group_count = group_count + 1'b1;
        end
      end
    end

    a_cluster_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
      group_count <= (PRIOR_W + 1)'(CLUSTER_GROUP_LIMIT));

    a_writers_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      o_group_writers[c] <= count_t'(group_count));
  end

endmodule
