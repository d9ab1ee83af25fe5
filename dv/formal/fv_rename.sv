// Rename conservation wrapper

module fv_rename
  import fl_pkg::*;
  import fv_pkg::*;
#(
    parameter int SUBSET_SIZE = SUBSET_SIZE_MIN,
    parameter int ROB_ENTRIES = 40,
    parameter int SCHED_DEPTH = SCHED_DEPTH_MIN,
    parameter logic [RENAME_CHECKS-1:0] CHECKS = '1,
    parameter bit FOCUS_FIXED = 1'b0,
    parameter cluster_t FOCUS_SUBSET = '0
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  rename_choice_t                     i_choice,
    input  preg_t                              i_focus,
    input  areg_t                              i_focus_areg,
    output logic           [RENAME_CHECKS-1:0] o_hold
);

  localparam int RING_SLOTS = ring_slots(SUBSET_SIZE);
  localparam int RING_PTR_W = PREG_IDX_W + 1;
  localparam int FREE_COUNT_W = PREG_IDX_W + 1;
  localparam int ENTRY_W = $clog2(ROB_ENTRIES + 1);

  typedef logic [RING_PTR_W-1:0] ring_ptr_t;
  typedef logic [PREG_IDX_W-1:0] ring_pos_t;
  typedef logic [FREE_COUNT_W-1:0] free_count_t;
  typedef logic [ENTRY_W-1:0] entry_count_t;
  typedef logic [CLUSTER_GROUP_LIMIT-1:0][PREG_IDX_W-1:0] index_window_t;

  // Slots from one ring pointer to another
  function automatic free_count_t ring_distance(ring_ptr_t from, ring_ptr_t to);
    free_count_t span;
    span = {1'b0, to[PREG_IDX_W-1:0]} - {1'b0, from[PREG_IDX_W-1:0]};
    if (from[PREG_IDX_W] != to[PREG_IDX_W]) begin
      span = span + free_count_t'(RING_SLOTS);
    end
    return span;
  endfunction

  // Positions from a pointer forward to a slot, ignoring the lap bit
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic free_count_t ring_offset(ring_ptr_t from, ring_pos_t position);
    free_count_t span;
    span = {1'b0, position} - {1'b0, from[PREG_IDX_W-1:0]};
    if (position < from[PREG_IDX_W-1:0]) begin
      span = span + free_count_t'(RING_SLOTS);
    end
    return span;
  endfunction

  // Slot a number of positions further on
  function automatic ring_pos_t ring_slot(ring_ptr_t from, free_count_t step);
    logic [PREG_IDX_W:0] position;
    position = {1'b0, from[PREG_IDX_W-1:0]} + (PREG_IDX_W + 1)'(step);
    if (position >= (PREG_IDX_W + 1)'(RING_SLOTS)) begin
      position = position - (PREG_IDX_W + 1)'(RING_SLOTS);
    end
    return position[PREG_IDX_W-1:0];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Pointer a number of slots further on
  function automatic ring_ptr_t ring_step(ring_ptr_t from, free_count_t step);
    logic [PREG_IDX_W:0] position;
    ring_ptr_t result;
    position = {1'b0, from[PREG_IDX_W-1:0]} + (PREG_IDX_W + 1)'(step);
    result   = from;
    if (position >= (PREG_IDX_W + 1)'(RING_SLOTS)) begin
      position = position - (PREG_IDX_W + 1)'(RING_SLOTS);
      result[PREG_IDX_W] = !from[PREG_IDX_W];
    end
    result[PREG_IDX_W-1:0] = position[PREG_IDX_W-1:0];
    return result;
  endfunction

  // Focus register, with the subset fixed when a proof covers one subset at a time
  preg_t focus;

  assign focus = FOCUS_FIXED ? {FOCUS_SUBSET, i_focus.index} : i_focus;

  // Unit ports
  /* verilator lint_off UNUSEDSIGNAL */
  logic rob_alloc_valid;
  count_t rob_alloc_count;
  logic restore_valid;
  areg_mask_t restore_bit1;
  areg_mask_t restore_bit0;
  count_t lq_alloc_count;
  count_t sq_alloc_count;
  lq_id_t ckpt_lq_tail;
  sq_id_t ckpt_sq_tail;
  /* verilator lint_on UNUSEDSIGNAL */
  logic group_valid;
  logic [RENAME_WIDTH-1:0] group_slot_valid;
  uop_t [RENAME_WIDTH-1:0] group_uop;
  count_t [NUM_CLUSTERS-1:0] group_writers;
  count_t [NUM_CLUSTERS-1:0] group_need;
  logic group_ready;
  count_t group_placed;
  logic [ROB_COUNT_W-1:0] rob_free;
  logic [NUM_CLUSTERS-1:0][SCHED_COUNT_W-1:0] sched_freed;
  logic [NUM_CLUSTERS-1:0][SCHED_COUNT_W-1:0] fired_need_r;
  logic dispatch_valid;
  logic [RENAME_WIDTH-1:0] dispatch_slot_valid;
  uop_t [RENAME_WIDTH-1:0] dispatch_uop;
  commit_reg_t [COMMIT_WIDTH-1:0] commit;
  logic flush;
  logic ckpt_save_valid;
  ckpt_id_t ckpt_save_id;
  preg_t [ARCH_REGS-1:1] ckpt_map;
  logic [NUM_CLUSTERS-1:0][RING_PTR_W-1:0] ckpt_head;
  bmask_t ckpt_mask;
  logic ckpt_restore_valid;
  branch_bcast_t branch;

  // Free list rings as the unit holds them
  ring_ptr_t [NUM_CLUSTERS-1:0] head;
  ring_ptr_t [NUM_CLUSTERS-1:0] committed_head;
  ring_ptr_t [NUM_CLUSTERS-1:0] tail;
  free_count_t [NUM_CLUSTERS-1:0] free_count;
  index_window_t [NUM_CLUSTERS-1:0] window;
  logic [NUM_CLUSTERS-1:0][RING_SLOTS-1:0] slot_hit;
  ring_pos_t [NUM_CLUSTERS-1:0][RING_SLOTS-1:0] slot;
  ring_ptr_t focus_head;
  ring_ptr_t focus_committed;
  ring_ptr_t focus_tail;
  free_count_t focus_count;
  logic [RING_SLOTS-1:0] focus_hit;
  logic [(1<<PREG_IDX_W)-1:0] focus_hit_wide;

  // Environment state
  logic [ROB_ENTRIES-1:0][AREG_W-1:0] rob_rd_r;
  preg_t [ROB_ENTRIES-1:0] rob_prd_r;
  entry_count_t rob_count_r;
  preg_t [ARCH_REGS-1:0] retired_r;
  logic fired_r;
  logic [RENAME_WIDTH-1:0] fired_slot_valid_r;
  logic [RENAME_WIDTH-1:0] fired_writer_r;
  logic [RENAME_WIDTH-1:0][AREG_W-1:0] fired_rd_r;
  cluster_t [RENAME_WIDTH-1:0] fired_cluster_r;
  logic ckpt_valid_r;
  entry_count_t ckpt_position_r;
  preg_t [ARCH_REGS-1:1] ckpt_map_r;
  logic [NUM_CLUSTERS-1:0][RING_PTR_W-1:0] ckpt_head_r;
  ckpt_id_t ckpt_id_r;
  bmask_t ckpt_mask_r;
  logic [NUM_CLUSTERS-1:0][SCHED_COUNT_W-1:0] sched_used_r;
  ring_pos_t [ROB_ENTRIES-1:0] rob_slot_r;
  free_count_t [NUM_CLUSTERS-1:0] rob_subset_r;
  free_count_t [NUM_CLUSTERS-1:0] ckpt_subset_r;
  free_count_t [NUM_CLUSTERS-1:0] retired_subset_r;

  fl_rename #(
      .SUBSET_SIZE(SUBSET_SIZE),
      .SCHED_DEPTH(SCHED_DEPTH)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .i_group_valid        (group_valid),
      .i_group_slot_valid   (group_slot_valid),
      .i_group_uop          (group_uop),
      .i_group_writers      (group_writers),
      .o_group_ready        (group_ready),
      .o_group_placed       (group_placed),
      .i_rob_free           (rob_free),
      .i_rob_tail           ('0),
      .o_rob_alloc_valid    (rob_alloc_valid),
      .o_rob_alloc_count    (rob_alloc_count),
      .i_lq_free            (lsq_count_t'(LQ_DEPTH_DEFAULT)),
      .i_sq_free            (lsq_count_t'(SQ_DEPTH_DEFAULT)),
      .i_lq_tail            ('0),
      .i_sq_tail            ('0),
      .o_lq_alloc_count     (lq_alloc_count),
      .o_sq_alloc_count     (sq_alloc_count),
      .i_sched_occupancy    (sched_used_r),
      .o_dispatch_valid     (dispatch_valid),
      .o_dispatch_slot_valid(dispatch_slot_valid),
      .o_dispatch_uop       (dispatch_uop),
      .i_wakeup             ('0),
      .i_commit             (commit),
      .i_flush              (flush),
      .i_branch             (branch),
      .o_restore_valid      (restore_valid),
      .o_restore_bit1       (restore_bit1),
      .o_restore_bit0       (restore_bit0),
      .o_ckpt_save_valid    (ckpt_save_valid),
      .o_ckpt_save_id       (ckpt_save_id),
      .o_ckpt_map           (ckpt_map),
      .o_ckpt_head          (ckpt_head),
      .o_ckpt_lq_tail       (ckpt_lq_tail),
      .o_ckpt_sq_tail       (ckpt_sq_tail),
      .o_ckpt_mask          (ckpt_mask),
      .i_ckpt_restore_map   (ckpt_map_r),
      .i_ckpt_restore_head  (ckpt_head_r),
      .i_ckpt_restore_mask  (ckpt_mask_r)
  );

  // Build a group as steering would: a prefix, at most four micro-ops a cluster, a checkpoint last
  always_comb begin
    count_t [NUM_CLUSTERS-1:0] taken;
    logic open;
    taken = '0;
    open = i_choice.group_valid;
    group_writers = '0;
    group_need = '0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      open = open && (SLOT_W'(s) <= i_choice.group_last) &&
          (taken[i_choice.cluster[s]] < count_t'(CLUSTER_GROUP_LIMIT));
      group_slot_valid[s] = open;
      group_uop[s] = '0;
      group_uop[s].cls = i_choice.system[s] ? UC_SYSTEM : UC_ALU;
      group_uop[s].op = OP_ADD;
      group_uop[s].rd_valid = i_choice.rd_valid[s] && (i_choice.rd[s] != '0);
      group_uop[s].rd = i_choice.rd[s];
      group_uop[s].first = 1'b1;
      group_uop[s].last = 1'b1;
      group_uop[s].cluster = i_choice.cluster[s];
      if (open) begin
        taken[i_choice.cluster[s]] = taken[i_choice.cluster[s]] + 1'b1;
        group_writers[i_choice.cluster[s]] = group_writers[i_choice.cluster[s]] +
            count_t'(group_uop[s].rd_valid);
      end
    end
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      if (i_choice.checkpoint && group_slot_valid[s] &&
          ((s == RENAME_WIDTH - 1) || !group_slot_valid[(s+1)%RENAME_WIDTH])) begin
        group_uop[s].needs_ckpt = 1'b1;
        group_uop[s].cls = UC_BRANCH;
        group_uop[s].op = OP_BEQ;
      end
      if (group_slot_valid[s] && (group_uop[s].cls != UC_SYSTEM)) begin
        group_need[group_uop[s].cluster] = group_need[group_uop[s].cluster] + 1'b1;
      end
    end
    group_valid = i_choice.group_valid;
  end

  // Count the writers waiting in DS
  logic [RENAME_WIDTH-1:0] ds_writer;
  entry_count_t ds_writer_count;

  always_comb begin
    ds_writer_count = '0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      ds_writer[s] = fired_r && fired_slot_valid_r[s] && fired_writer_r[s];
      ds_writer_count = ds_writer_count + entry_count_t'(ds_writer[s]);
    end
  end

  // Offer ROB space that the shadow can hold
  always_comb begin
    logic [ROB_COUNT_W-1:0] space;
    space = ROB_COUNT_W'(ROB_ENTRIES) - ROB_COUNT_W'(rob_count_r) - ROB_COUNT_W'(ds_writer_count);
    rob_free = (i_choice.rob_free <= space) ? i_choice.rob_free : space;
  end

  // Free scheduler entries that were written
  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      sched_freed[c] = (SCHED_COUNT_W'(i_choice.sched_freed[c]) <= sched_used_r[c]) ?
          SCHED_COUNT_W'(i_choice.sched_freed[c]) : sched_used_r[c];
    end
  end

  // Commit the oldest writers in order, holding back at a live checkpoint
  entry_count_t commit_limit;
  entry_count_t commit_count;
  logic [COMMIT_WIDTH-1:0] commit_taken;
  free_count_t [NUM_CLUSTERS-1:0] committed_subset;
  free_count_t [NUM_CLUSTERS-1:0] released_subset;

  always_comb begin
    commit_limit = ckpt_valid_r ? ckpt_position_r : rob_count_r;
    commit_count = '0;
    committed_subset = '0;
    released_subset = '0;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      commit[i] = i_choice.commit_filler[i];
      commit[i].rd_valid = 1'b0;
      commit_taken[i] = i_choice.commit_take[i] && (commit_count < commit_limit);
      if (commit_taken[i]) begin
        commit[i].valid = 1'b1;
        commit[i].rd_valid = 1'b1;
        commit[i].rd = rob_rd_r[commit_count];
        commit[i].prd = rob_prd_r[commit_count];
        commit[i].old_prd = retired_r[rob_rd_r[commit_count]];
        for (int j = 0; j < i; j++) begin
          if (commit_taken[j] && (commit[j].rd == commit[i].rd)) begin
            commit[i].old_prd = commit[j].prd;
          end
        end
        commit_count = commit_count + 1'b1;
        committed_subset[commit[i].prd.subset] = committed_subset[commit[i].prd.subset] + 1'b1;
        released_subset[commit[i].old_prd.subset] = released_subset[commit[i].old_prd.subset] + 1'b1;
      end
    end
  end

  assign flush = i_choice.flush;
  assign ckpt_restore_valid = i_choice.restore && ckpt_valid_r;

  // Kill the kept checkpoint on request, and resolve every other live one at once
  always_comb begin
    branch = '0;
    branch.kill = ckpt_restore_valid;
    branch.kill_id = ckpt_id_r;
    branch.clear = u_dut.u_group.branch_mask_r;
    if (ckpt_valid_r) begin
      branch.clear[ckpt_id_r] = 1'b0;
    end
    if (ckpt_save_valid && i_choice.save) begin
      branch.clear[ckpt_save_id] = 1'b0;
    end
  end

  // Apply the commits to the retirement map
  preg_t [ARCH_REGS-1:0] retired_nxt;

  always_comb begin
    retired_nxt = retired_r;
    for (int a = 1; a < ARCH_REGS; a++) begin
      for (int i = 0; i < COMMIT_WIDTH; i++) begin
        if (commit_taken[i] && (commit[i].rd == areg_t'(a))) begin
          retired_nxt[a] = commit[i].prd;
        end
      end
    end
  end

  // Replay the ROB for the focus register and the focus architectural register
  // Copies of the focus register are flagged once seen and again when seen twice, rather than
  // counted, because adder chains over the ROB make the proof grow too fast with depth.
  logic  focus_rob_seen;
  logic  focus_rob_twice;
  logic  focus_rob_placed;
  preg_t spec_focus;
  preg_t ckpt_focus;
  logic  rob_range_ok;

  always_comb begin
    focus_rob_seen = 1'b0;
    focus_rob_twice = 1'b0;
    focus_rob_placed = 1'b1;
    rob_range_ok = 1'b1;
    spec_focus = retired_r[i_focus_areg];
    ckpt_focus = retired_r[i_focus_areg];
    for (int i = 0; i < ROB_ENTRIES; i++) begin
      if (entry_count_t'(i) < rob_count_r) begin
        rob_range_ok = rob_range_ok && (rob_rd_r[i] != '0) &&
            ((rob_prd_r[i].subset != focus.subset) || (rob_prd_r[i].index < PREG_IDX_W'(SUBSET_SIZE)));
        if (rob_prd_r[i] == focus) begin
          focus_rob_twice  = focus_rob_twice || focus_rob_seen;
          focus_rob_seen   = 1'b1;
          focus_rob_placed = focus_rob_placed && focus_hit_wide[rob_slot_r[i]];
        end
        if (rob_rd_r[i] == i_focus_areg) begin
          spec_focus = rob_prd_r[i];
        end
      end
      if (ckpt_valid_r && (entry_count_t'(i) < ckpt_position_r)) begin
        if (rob_rd_r[i] == i_focus_areg) begin
          ckpt_focus = rob_prd_r[i];
        end
      end
    end
  end

  // Check the group in DS
  free_count_t [NUM_CLUSTERS-1:0] ds_subset;
  free_count_t [NUM_CLUSTERS-1:0] inflight_count;
  ring_pos_t [RENAME_WIDTH-1:0] ds_slot;
  logic focus_ds_seen;
  logic focus_ds_twice;
  logic focus_ds_placed;
  logic focus_retired_seen;
  logic focus_retired_twice;
  preg_t spec_all_focus;
  logic range_ok;
  logic old_prd_ok;
  logic dispatch_ok;
  logic retired_ok;
  logic retired_range_ok;

  always_comb begin
    ds_subset = '0;
    focus_ds_seen = 1'b0;
    focus_ds_twice = 1'b0;
    focus_ds_placed = 1'b1;
    spec_all_focus = spec_focus;
    range_ok = 1'b1;
    old_prd_ok = 1'b1;
    dispatch_ok = ((ROB_COUNT_W'(rob_count_r) + ROB_COUNT_W'(ds_writer_count)) <=
        ROB_COUNT_W'(ROB_ENTRIES)) && (dispatch_valid == fired_r) &&
        (dispatch_slot_valid == (fired_r ? fired_slot_valid_r : '0));
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      ds_slot[s] = ring_slot(
        committed_head[fired_cluster_r[s]],
        rob_subset_r[fired_cluster_r[s]] + ds_subset[fired_cluster_r[s]]
      );
      if (fired_r && fired_slot_valid_r[s]) begin
        dispatch_ok = dispatch_ok && (dispatch_uop[s].rd_valid == fired_writer_r[s]) &&
            (!fired_writer_r[s] || ((dispatch_uop[s].rd == fired_rd_r[s]) && (fired_rd_r[s] != '0)));
      end
      if (ds_writer[s]) begin
        range_ok = range_ok && (dispatch_uop[s].prd.subset == fired_cluster_r[s]) &&
            ((dispatch_uop[s].prd.subset != focus.subset) ||
             (dispatch_uop[s].prd.index < PREG_IDX_W'(SUBSET_SIZE)));
        if (dispatch_uop[s].prd == focus) begin
          focus_ds_twice  = focus_ds_twice || focus_ds_seen;
          focus_ds_seen   = 1'b1;
          focus_ds_placed = focus_ds_placed && focus_hit_wide[ds_slot[s]];
        end
        if (fired_rd_r[s] == i_focus_areg) begin
          old_prd_ok = old_prd_ok && (dispatch_uop[s].old_prd == spec_all_focus);
          spec_all_focus = dispatch_uop[s].prd;
        end
        ds_subset[fired_cluster_r[s]] = ds_subset[fired_cluster_r[s]] + 1'b1;
      end
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      inflight_count[c] = rob_subset_r[c] + ds_subset[c];
    end
    focus_retired_seen = 1'b0;
    focus_retired_twice = 1'b0;
    retired_ok = 1'b1;
    retired_range_ok = 1'b1;
    for (int a = 1; a < ARCH_REGS; a++) begin
      if (retired_r[a] == focus) begin
        focus_retired_twice = focus_retired_twice || focus_retired_seen;
        focus_retired_seen  = 1'b1;
      end
      retired_ok = retired_ok && (u_dut.retired_map[a] == retired_r[a]);
      retired_range_ok = retired_range_ok &&
          ((retired_r[a].subset != focus.subset) || (retired_r[a].index < PREG_IDX_W'(SUBSET_SIZE)));
    end
  end

  // Compare the pointers and counts of every subset
  logic [NUM_CLUSTERS-1:0] count_ok;
  logic [NUM_CLUSTERS-1:0] span_ok;


  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_subset
    assign head[c] = u_dut.head[c];
    assign committed_head[c] = u_dut.committed_head[c];
    assign tail[c] = u_dut.g_list[c].u_freelist.tail_r;
    assign free_count[c] = u_dut.free_count[c];
    assign window[c] = u_dut.window[c];

    // Find the focus index in the ring
    for (genvar q = 0; q < RING_SLOTS; q++) begin : g_slot
      assign slot[c][q] = u_dut.g_list[c].u_freelist.bank_contents[q%RENAME_WIDTH][q/RENAME_WIDTH];
      assign slot_hit[c][q] = (slot[c][q] == focus.index);
    end

    always_comb begin
      count_ok[c] = (free_count[c] == ring_distance(head[c], tail[c])) &&
          ((FREE_COUNT_W + 2)'(free_count[c]) + (FREE_COUNT_W + 2)'(inflight_count[c]) +
           (FREE_COUNT_W + 2)'(retired_subset_r[c]) == (FREE_COUNT_W + 2)'(SUBSET_SIZE));
      span_ok[c] = (head[c][PREG_IDX_W-1:0] < ring_pos_t'(RING_SLOTS)) &&
          (committed_head[c][PREG_IDX_W-1:0] < ring_pos_t'(RING_SLOTS)) &&
          (tail[c][PREG_IDX_W-1:0] < ring_pos_t'(RING_SLOTS));
      span_ok[c] = span_ok[c] &&
          (ring_distance(committed_head[c], tail[c]) <= free_count_t'(SUBSET_SIZE)) &&
          (ring_distance(committed_head[c], head[c]) + ring_distance(head[c], tail[c]) ==
           ring_distance(committed_head[c], tail[c]));
      span_ok[c] = span_ok[c] && (inflight_count[c] == ring_distance(committed_head[c], head[c]));
      span_ok[c] = span_ok[c] &&
          (!ckpt_valid_r || (ckpt_head_r[c] == ring_step(committed_head[c], ckpt_subset_r[c])));
    end
  end

  // Locate the focus register in its own ring
  logic focus_free_seen;
  logic focus_free_twice;
  logic focus_inflight_seen;
  logic focus_inflight_twice;
  logic focus_owned;
  logic focus_owned_twice;
  logic slot_range_ok;
  logic window_range_ok;
  logic owner_ok;
  logic handout_ok;
  logic order_ok;
  logic window_ok;

  always_comb begin
    focus_head = head[focus.subset];
    focus_committed = committed_head[focus.subset];
    focus_tail = tail[focus.subset];
    focus_count = free_count[focus.subset];
    focus_hit = slot_hit[focus.subset];
    focus_hit_wide = '0;
    focus_hit_wide[RING_SLOTS-1:0] = focus_hit;
    focus_free_seen = 1'b0;
    focus_free_twice = 1'b0;
    focus_inflight_seen = 1'b0;
    focus_inflight_twice = 1'b0;
    slot_range_ok = 1'b1;
    window_range_ok = 1'b1;
    for (int q = 0; q < RING_SLOTS; q++) begin
      if (ring_offset(
              focus_committed, ring_pos_t'(q)
          ) < ring_distance(
              focus_committed, focus_tail
          )) begin
        slot_range_ok = slot_range_ok && (slot[focus.subset][q] < PREG_IDX_W'(SUBSET_SIZE));
      end
      if (focus_hit[q] && (ring_offset(
              focus_head, ring_pos_t'(q)
          ) < ring_distance(
              focus_head, focus_tail
          ))) begin
        focus_free_twice = focus_free_twice || focus_free_seen;
        focus_free_seen  = 1'b1;
      end
      if (focus_hit[q] && (ring_offset(
              focus_committed, ring_pos_t'(q)
          ) < ring_distance(
              focus_committed, focus_head
          ))) begin
        focus_inflight_twice = focus_inflight_twice || focus_inflight_seen;
        focus_inflight_seen  = 1'b1;
      end
    end

    // Exactly one of free, in flight, retired
    focus_owned = focus_free_seen || focus_rob_seen || focus_ds_seen || focus_retired_seen;
    focus_owned_twice = focus_free_twice || focus_rob_twice || focus_ds_twice ||
        focus_retired_twice || (focus_free_seen && (focus_rob_seen || focus_ds_seen ||
        focus_retired_seen)) || (focus_rob_seen && (focus_ds_seen || focus_retired_seen)) ||
        (focus_ds_seen && focus_retired_seen);
    owner_ok = (focus.index >= PREG_IDX_W'(SUBSET_SIZE)) || (focus_owned && !focus_owned_twice &&
        !focus_inflight_twice && (focus_inflight_seen == (focus_rob_seen || focus_ds_seen)));

    // A register picked for DS was owned by nothing else
    handout_ok = range_ok && (!focus_ds_seen ||
        (!focus_ds_twice && !focus_rob_seen && !focus_retired_seen));

    // An in-flight register sits at its age rank after the committed head
    order_ok = rob_range_ok && retired_range_ok && slot_range_ok && focus_rob_placed &&
        focus_ds_placed;

    // The window shows the ring from the head
    window_ok = 1'b1;
    for (int k = 0; k < CLUSTER_GROUP_LIMIT; k++) begin
      if (free_count_t'(k) < focus_count) begin
        window_range_ok = window_range_ok && (window[focus.subset][k] < PREG_IDX_W'(SUBSET_SIZE));
        window_ok = window_ok && ((window[focus.subset][k] == focus.index) ==
                                  focus_hit_wide[ring_slot(focus_head, free_count_t'(k))]);
      end
    end
    window_ok = window_ok && window_range_ok;
  end

  // Check every writer in flight against the ring slot of its age rank
  // This check and the recount run in simulation only. With them, k-induction of depth 1 over
  // the count set gave no answer within 15 minutes, even with an 8-entry shadow ROB.
  logic recount_ok;
  logic ring_ok;
  ring_pos_t [(1<<PREG_IDX_W)-1:0] focus_ring;

  always_comb begin
    free_count_t rank;
    focus_ring = '0;
    focus_ring[RING_SLOTS-1:0] = slot[focus.subset];
    rank = '0;
    ring_ok = recount_ok;
    for (int i = 0; i < ROB_ENTRIES; i++) begin
      if (entry_count_t'(i) < rob_count_r) begin
        ring_ok = ring_ok && (rob_rd_r[i] != '0);
        if (rob_prd_r[i].subset == focus.subset) begin
          ring_ok = ring_ok && (rob_slot_r[i] == ring_slot(focus_committed, rank)) &&
              (focus_ring[rob_slot_r[i]] == rob_prd_r[i].index);
          rank = rank + 1'b1;
        end
      end
    end
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      if (ds_writer[s]) begin
        ring_ok = ring_ok && (dispatch_uop[s].prd.subset == fired_cluster_r[s]) &&
            ((fired_cluster_r[s] != focus.subset) ||
             (focus_ring[ds_slot[s]] == dispatch_uop[s].prd.index));
      end
    end
  end

  // Compare the maps for the focus architectural register
  logic map_ok;
  logic ckpt_ok;

  always_comb begin
    map_ok = (i_focus_areg == '0) || ((ckpt_map[i_focus_areg] == spec_all_focus) &&
                                      (!ckpt_valid_r || (ckpt_map_r[i_focus_areg] == ckpt_focus)));
    ckpt_ok = !ckpt_valid_r || (ckpt_position_r <= rob_count_r);
  end

  // Compact the DS writers
  logic [RENAME_WIDTH-1:0][AREG_W-1:0] append_rd;
  preg_t [RENAME_WIDTH-1:0] append_prd;
  ring_pos_t [RENAME_WIDTH-1:0] append_slot;

  always_comb begin
    logic [SLOT_W:0] rank;
    rank = '0;
    append_rd = '0;
    append_prd = '0;
    append_slot = '0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        if (ds_writer[s] && (rank == (SLOT_W + 1)'(k))) begin
          append_rd[k]   = fired_rd_r[s];
          append_prd[k]  = dispatch_uop[s].prd;
          append_slot[k] = ds_slot[s];
        end
      end
      rank = rank + (SLOT_W + 1)'(ds_writer[s]);
    end
  end

  // Shift out the commits and append DS behind the survivors
  logic [ROB_ENTRIES-1:0][AREG_W-1:0] rob_rd_nxt;
  preg_t [ROB_ENTRIES-1:0] rob_prd_nxt;
  ring_pos_t [ROB_ENTRIES-1:0] rob_slot_nxt;
  entry_count_t rob_kept;
  entry_count_t rob_count_nxt;

  always_comb begin
    rob_kept = rob_count_r - commit_count;
    for (int i = 0; i < ROB_ENTRIES; i++) begin
      entry_count_t offset;
      rob_rd_nxt[i]   = rob_rd_r[i];
      rob_prd_nxt[i]  = rob_prd_r[i];
      rob_slot_nxt[i] = rob_slot_r[i];
      for (int m = 1; m <= COMMIT_WIDTH; m++) begin
        if ((commit_count == entry_count_t'(m)) && (i + m < ROB_ENTRIES)) begin
          rob_rd_nxt[i]   = rob_rd_r[(i+m)%ROB_ENTRIES];
          rob_prd_nxt[i]  = rob_prd_r[(i+m)%ROB_ENTRIES];
          rob_slot_nxt[i] = rob_slot_r[(i+m)%ROB_ENTRIES];
        end
      end
      offset = entry_count_t'(i) - rob_kept;
      if ((entry_count_t'(i) >= rob_kept) && (offset < entry_count_t'(RENAME_WIDTH))) begin
        rob_rd_nxt[i]   = append_rd[offset[SLOT_W-1:0]];
        rob_prd_nxt[i]  = append_prd[offset[SLOT_W-1:0]];
        rob_slot_nxt[i] = append_slot[offset[SLOT_W-1:0]];
      end
    end
    if (flush) begin
      rob_count_nxt = '0;
    end else if (ckpt_restore_valid) begin
      rob_count_nxt = ckpt_position_r - commit_count;
    end else begin
      rob_count_nxt = rob_kept + ds_writer_count;
    end
  end

  always_ff @(posedge clk) begin
    rob_rd_r   <= rob_rd_nxt;
    rob_prd_r  <= rob_prd_nxt;
    rob_slot_r <= rob_slot_nxt;
  end

  // Count the registers of each subset in the ROB and the retirement map as they move
  free_count_t [NUM_CLUSTERS-1:0] rob_subset_nxt;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (flush) begin
        rob_subset_nxt[c] = '0;
      end else if (ckpt_restore_valid) begin
        rob_subset_nxt[c] = ckpt_subset_r[c] - committed_subset[c];
      end else begin
        rob_subset_nxt[c] = inflight_count[c] - committed_subset[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rob_subset_r <= '0;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        retired_subset_r[c] <= free_count_t'(reset_first_free(cluster_t'(c)));
      end
    end else begin
      rob_subset_r <= rob_subset_nxt;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        retired_subset_r[c] <= retired_subset_r[c] + committed_subset[c] - released_subset[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ckpt_save_valid && i_choice.save) begin
      ckpt_subset_r <= rob_subset_nxt;
    end else begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        ckpt_subset_r[c] <= ckpt_subset_r[c] - committed_subset[c];
      end
    end
  end

  // Keep one checkpoint: save a new one on request, drop it when its branch resolves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ckpt_valid_r <= 1'b0;
    end else if (flush || ckpt_restore_valid) begin
      ckpt_valid_r <= 1'b0;
    end else if (ckpt_save_valid && i_choice.save) begin
      ckpt_valid_r <= 1'b1;
    end else if (i_choice.resolve) begin
      ckpt_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ckpt_save_valid && i_choice.save) begin
      ckpt_position_r <= rob_count_nxt;
      ckpt_map_r <= ckpt_map;
      ckpt_head_r <= ckpt_head;
      ckpt_id_r <= ckpt_save_id;
    end else begin
      ckpt_position_r <= ckpt_position_r - commit_count;
    end
  end

  always_ff @(posedge clk) begin
    if (ckpt_save_valid && i_choice.save) begin
      ckpt_mask_r <= ckpt_mask & ~branch.clear;
    end else begin
      ckpt_mask_r <= ckpt_mask_r & ~branch.clear;
    end
  end

  // Remember the group taken, for DS
  always_ff @(posedge clk) begin
    if (group_ready) begin
      fired_slot_valid_r <= group_slot_valid;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        fired_need_r[c] <= SCHED_COUNT_W'(group_need[c]);
      end
      for (int s = 0; s < RENAME_WIDTH; s++) begin
        fired_writer_r[s]  <= group_slot_valid[s] && group_uop[s].rd_valid;
        fired_rd_r[s]      <= group_uop[s].rd;
        fired_cluster_r[s] <= group_uop[s].cluster;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rob_count_r <= '0;
      fired_r <= 1'b0;
      for (int a = 0; a < ARCH_REGS; a++) begin
        retired_r[a] <= reset_preg(areg_t'(a));
      end
      sched_used_r <= '0;
    end else begin
      rob_count_r <= rob_count_nxt;
      fired_r <= group_ready;
      retired_r <= retired_nxt;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        sched_used_r[c] <= flush ? '0 : sched_used_r[c] - sched_freed[c] +
            (fired_r ? fired_need_r[c] : '0);
      end
    end
  end

  // Results
  always_comb begin
    o_hold = '1;
    o_hold[RENAME_HANDOUT] = handout_ok;
    o_hold[RENAME_OWNER] = owner_ok;
    o_hold[RENAME_COUNT] = &count_ok;
    o_hold[RENAME_ORDER] = order_ok;
    o_hold[RENAME_WINDOW] = window_ok;
    o_hold[RENAME_MAP] = map_ok;
    o_hold[RENAME_RETIRED] = retired_ok;
    o_hold[RENAME_OLD_PRD] = old_prd_ok;
    o_hold[RENAME_DISPATCH] = dispatch_ok;
    o_hold[RENAME_CHECKPOINT] = ckpt_ok;
    o_hold[RENAME_SPAN] = &span_ok;
    o_hold[RENAME_RING] = ring_ok;
    o_hold = o_hold | ~CHECKS;
  end

  // Recount the subsets in full
  // Only the simulation runs compare these counts with the kept ones. The proofs read this file
  // with its assertions ignored and drop the recount, which they would not get through.
  free_count_t [NUM_CLUSTERS-1:0] rob_recount;
  free_count_t [NUM_CLUSTERS-1:0] ckpt_recount;
  free_count_t [NUM_CLUSTERS-1:0] retired_recount;

  always_comb begin
    rob_recount = '0;
    ckpt_recount = '0;
    retired_recount = '0;
    for (int i = 0; i < ROB_ENTRIES; i++) begin
      if (entry_count_t'(i) < rob_count_r) begin
        rob_recount[rob_prd_r[i].subset] = rob_recount[rob_prd_r[i].subset] + 1'b1;
      end
      if (entry_count_t'(i) < ckpt_position_r) begin
        ckpt_recount[rob_prd_r[i].subset] = ckpt_recount[rob_prd_r[i].subset] + 1'b1;
      end
    end
    for (int a = 1; a < ARCH_REGS; a++) begin
      retired_recount[retired_r[a].subset] = retired_recount[retired_r[a].subset] + 1'b1;
    end
    recount_ok = (rob_recount == rob_subset_r) && (retired_recount == retired_subset_r) &&
        (!ckpt_valid_r || (ckpt_recount == ckpt_subset_r));
  end

  // Concurrent forms of the checks for simulation
  assert property (@(posedge clk) disable iff (!rst_n) recount_ok)
  else $error("fv_rename: kept subset counts differ from a recount of the ROB and retirement map");

  assert property (@(posedge clk) disable iff (!rst_n) ring_ok)
  else $error("fv_rename: an in-flight register is not in the ring slot of its age rank");

  assert property (@(posedge clk) disable iff (!rst_n) dispatch_valid |-> handout_ok)
  else $error("fv_rename: DS group holds a register that is already owned");

  assert property (@(posedge clk) disable iff (!rst_n) owner_ok)
  else $error("fv_rename: a register is not in exactly one of ring and retirement map");

  assert property (@(posedge clk) disable iff (!rst_n) &count_ok)
  else $error("fv_rename: free count differs from the registers outside the list");

  assert property (@(posedge clk) disable iff (!rst_n) order_ok)
  else $error("fv_rename: in-flight registers are not in age order after the committed head");

  assert property (@(posedge clk) disable iff (!rst_n) &span_ok)
  else $error("fv_rename: ring pointers differ from the registers in flight");

  assert property (@(posedge clk) disable iff (!rst_n) window_ok)
  else $error("fv_rename: head window differs from the ring");

  assert property (@(posedge clk) disable iff (!rst_n) map_ok)
  else $error("fv_rename: map table differs from the replayed ROB");

  assert property (@(posedge clk) disable iff (!rst_n) retired_ok)
  else $error("fv_rename: retirement map differs from the commits");

  assert property (@(posedge clk) disable iff (!rst_n) dispatch_valid |-> old_prd_ok)
  else $error("fv_rename: old_prd is not the previous mapping");

  assert property (@(posedge clk) disable iff (!rst_n) dispatch_ok)
  else $error("fv_rename: DS group differs from the group taken");

  assert property (@(posedge clk) disable iff (!rst_n) ckpt_valid_r |-> ckpt_ok)
  else $error("fv_rename: saved checkpoint differs from the ROB it covers");

endmodule
