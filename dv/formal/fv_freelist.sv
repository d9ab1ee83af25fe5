// Free list ring wrapper

module fv_freelist
  import fl_pkg::*;
#(
    parameter int SUBSET_SIZE = SUBSET_SIZE_MIN,
    parameter cluster_t SUBSET_ID = 1,
    localparam int RING_PTR_W = PREG_IDX_W + 1,
    localparam int FREE_COUNT_W = PREG_IDX_W + 1,
    localparam int CHECKS = 7,
    localparam int RULES = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           i_pick,
    input  count_t                         i_pick_count,
    input  commit_reg_t [COMMIT_WIDTH-1:0] i_commit,
    input  logic                           i_flush,
    input  logic                           i_restore_valid,
    input  logic        [  RING_PTR_W-1:0] i_restore_head,
    output logic        [      CHECKS-1:0] o_hold,
    output logic        [       RULES-1:0] o_legal,
    output logic        [FREE_COUNT_W-1:0] o_count,
    output logic        [FREE_COUNT_W-1:0] o_inflight
);

  localparam int RING_SLOTS = ring_slots(SUBSET_SIZE);
  localparam int WINDOW = CLUSTER_GROUP_LIMIT;
  localparam int FIRST_FREE = reset_first_free(SUBSET_ID);

  typedef logic [RING_PTR_W-1:0] ring_ptr_t;
  typedef logic [PREG_IDX_W-1:0] index_t;
  typedef logic [FREE_COUNT_W-1:0] free_count_t;

  // Check bits
  localparam int FREELIST_POINTERS = 0;
  localparam int FREELIST_UNIQUE = 1;
  localparam int FREELIST_STATE = 2;
  localparam int FREELIST_PRESENT = 3;
  localparam int FREELIST_WINDOW = 4;
  localparam int FREELIST_PICK = 5;
  localparam int FREELIST_TOTAL = 6;

  // User rule bits
  localparam int RULE_PICK = 0;
  localparam int RULE_COMMIT = 1;
  localparam int RULE_RELEASE = 2;
  localparam int RULE_RESTORE = 3;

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

  // Positions from a pointer forward to a slot, ignoring the lap bit
  function automatic free_count_t ring_offset(ring_ptr_t from, int position);
    free_count_t span;
    span = free_count_t'(position) - {1'b0, from[PREG_IDX_W-1:0]};
    if (position < int'(from[PREG_IDX_W-1:0])) begin
      span = span + free_count_t'(RING_SLOTS);
    end
    return span;
  endfunction

  function automatic free_count_t distance(ring_ptr_t from, ring_ptr_t to);
    return ring_distance(from, to, RING_SLOTS);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  logic [WINDOW-1:0][PREG_IDX_W-1:0] window;
  ring_ptr_t head;
  ring_ptr_t committed_head;
  /* verilator lint_on UNUSEDSIGNAL */
  free_count_t count;
  preg_t [ARCH_REGS-1:1] retired_map;

  fl_freelist #(
      .SUBSET_ID  (SUBSET_ID),
      .SUBSET_SIZE(SUBSET_SIZE)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .o_window        (window),
      .o_count         (count),
      .i_pick          (i_pick),
      .i_pick_count    (i_pick_count),
      .i_commit        (i_commit),
      .i_flush         (i_flush),
      .i_restore_valid (i_restore_valid),
      .i_restore_head  (i_restore_head),
      .i_retired_map   (retired_map),
      .o_head          (head),
      .o_committed_head(committed_head)
  );

  // Read the ring and the tail
  // The unit shows only its heads, so the tail and the slots are read from inside it.
  index_t [RING_SLOTS-1:0] slot;
  ring_ptr_t tail;

  for (genvar p = 0; p < RING_SLOTS; p++) begin : g_slot
    assign slot[p] = u_dut.bank_contents[p%RENAME_WIDTH][p/RENAME_WIDTH];
  end

  assign tail = u_dut.tail_r;

  // Shadow state
  logic [SUBSET_SIZE-1:0] inflight_r;
  logic [SUBSET_SIZE-1:0] retired_r;
  ring_ptr_t spec_head_r;
  ring_ptr_t spec_committed_r;
  ring_ptr_t spec_tail_r;

  // Decode the commits of this subset
  free_count_t commit_count;
  free_count_t release_count;
  logic [COMMIT_WIDTH-1:0] release_valid;

  always_comb begin
    commit_count  = '0;
    release_count = '0;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      release_valid[i] = i_commit[i].valid && i_commit[i].rd_valid &&
          (i_commit[i].old_prd.subset == SUBSET_ID);
      release_count = release_count + free_count_t'(release_valid[i]);
      if (i_commit[i].valid && i_commit[i].rd_valid && (i_commit[i].prd.subset == SUBSET_ID)) begin
        commit_count = commit_count + 1'b1;
      end
    end
  end

  // Mark the registers that commit, leave on a restore and are picked
  logic take_pick;
  ring_ptr_t committed_nxt;
  ring_ptr_t base_head;
  logic [SUBSET_SIZE-1:0] committing;
  logic [SUBSET_SIZE-1:0] returned;
  logic [SUBSET_SIZE-1:0] picked;
  logic [SUBSET_SIZE-1:0] released;

  assign take_pick = i_pick && !i_flush && !i_restore_valid;
  assign committed_nxt = ring_step(spec_committed_r, commit_count);
  assign base_head = i_flush ? committed_nxt : i_restore_valid ? i_restore_head : spec_head_r;

  always_comb begin
    committing = '0;
    returned   = '0;
    for (int p = 0; p < RING_SLOTS; p++) begin
      if (ring_offset(spec_committed_r, p) < commit_count) begin
        committing[slot[p]] = 1'b1;
      end
      if ((i_flush || i_restore_valid) && (ring_offset(
              base_head, p
          ) < distance(
              base_head, spec_head_r
          ))) begin
        returned[slot[p]] = 1'b1;
      end
    end
  end

  always_comb begin
    picked = '0;
    for (int k = 0; k < WINDOW; k++) begin
      if (take_pick && (count_t'(k) < i_pick_count)) begin
        picked[window[k]] = 1'b1;
      end
    end
  end

  always_comb begin
    released = '0;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      if (release_valid[i]) begin
        released[i_commit[i].old_prd.index] = 1'b1;
      end
    end
  end

  // Move the shadow
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int x = 0; x < SUBSET_SIZE; x++) begin
        retired_r[x] <= (x < FIRST_FREE);
      end
      inflight_r <= '0;
      spec_head_r <= '0;
      spec_committed_r <= '0;
      spec_tail_r <= ring_ptr_t'(SUBSET_SIZE - FIRST_FREE);
    end else begin
      retired_r <= (retired_r | committing) & ~released;
      inflight_r <= (inflight_r & ~committing & ~returned) | picked;
      spec_head_r <= take_pick ? ring_step(spec_head_r, free_count_t'(i_pick_count)) : base_head;
      spec_committed_r <= committed_nxt;
      spec_tail_r <= ring_step(spec_tail_r, release_count);
    end
  end

  // Check the user rules
  logic release_ok;

  always_comb begin
    logic [SUBSET_SIZE-1:0] seen;
    seen = '0;
    release_ok = 1'b1;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      if (release_valid[i]) begin
        release_ok = release_ok && (int'(i_commit[i].old_prd.index) < SUBSET_SIZE) &&
            (retired_r[i_commit[i].old_prd.index] || committing[i_commit[i].old_prd.index]) &&
            !seen[i_commit[i].old_prd.index];
        seen[i_commit[i].old_prd.index] = 1'b1;
      end
    end
  end

  // Rename picks from the window and only as many as are free
  assign o_legal[RULE_PICK] = !i_pick ||
      ((i_pick_count <= count_t'(WINDOW)) && (free_count_t'(i_pick_count) <= count));
  // Only picked registers commit, oldest first
  assign o_legal[RULE_COMMIT] = commit_count <= distance(spec_committed_r, spec_head_r);
  // A release names a register of the retirement map, at most once
  assign o_legal[RULE_RELEASE] = release_ok;
  // A restored head was saved by a live branch, so it lies between the committed head and the head
  assign o_legal[RULE_RESTORE] = !i_restore_valid || i_flush ||
      ((int'(i_restore_head[PREG_IDX_W-1:0]) < RING_SLOTS) &&
       (distance(
      committed_nxt, i_restore_head
  ) <= distance(
      committed_nxt, spec_head_r
  )));

  // Check the pointers and the count
  assign o_hold[FREELIST_POINTERS] = (head == spec_head_r) && (committed_head == spec_committed_r) &&
      (tail == spec_tail_r) && (count == distance(
      spec_head_r, spec_tail_r
  )) && (int'(spec_head_r[PREG_IDX_W-1:0]) < RING_SLOTS) &&
      (int'(spec_committed_r[PREG_IDX_W-1:0]) < RING_SLOTS) &&
      (int'(spec_tail_r[PREG_IDX_W-1:0]) < RING_SLOTS) && (distance(
      spec_committed_r, spec_head_r
  ) <= free_count_t'(SUBSET_SIZE)) && (distance(
      spec_head_r, spec_tail_r
  ) <= free_count_t'(SUBSET_SIZE)) && ((distance(
      spec_committed_r, spec_head_r
  ) + distance(
      spec_head_r, spec_tail_r
  )) == distance(
      spec_committed_r, spec_tail_r
  )) && (distance(
      spec_committed_r, spec_tail_r
  ) <= free_count_t'(SUBSET_SIZE));

  // Check that no register is in the ring twice
  logic [RING_SLOTS-1:0] live;
  logic [RING_SLOTS-1:0] free_part;
  logic unique_ok;

  always_comb begin
    for (int p = 0; p < RING_SLOTS; p++) begin
      live[p] = ring_offset(spec_committed_r, p) < distance(spec_committed_r, spec_tail_r);
      free_part[p] = ring_offset(spec_head_r, p) < distance(spec_head_r, spec_tail_r);
    end
    unique_ok = 1'b1;
    for (int p = 0; p < RING_SLOTS; p++) begin
      unique_ok = unique_ok && (!live[p] || (int'(slot[p]) < SUBSET_SIZE));
      for (int q = p + 1; q < RING_SLOTS; q++) begin
        unique_ok = unique_ok && !(live[p] && live[q] && (slot[p] == slot[q]));
      end
    end
  end

  assign o_hold[FREELIST_UNIQUE] = unique_ok;

  // Check that the ring parts hold the in-flight and the free registers
  logic state_ok;
  logic [SUBSET_SIZE-1:0] in_free_part;
  logic [SUBSET_SIZE-1:0] in_flight_part;

  always_comb begin
    state_ok = ((inflight_r & retired_r) == '0);
    in_free_part = '0;
    in_flight_part = '0;
    for (int p = 0; p < RING_SLOTS; p++) begin
      if (live[p] && free_part[p]) begin
        state_ok = state_ok && !inflight_r[slot[p]] && !retired_r[slot[p]];
        in_free_part[slot[p]] = 1'b1;
      end
      if (live[p] && !free_part[p]) begin
        state_ok = state_ok && inflight_r[slot[p]];
        in_flight_part[slot[p]] = 1'b1;
      end
    end
  end

  assign o_hold[FREELIST_STATE]   = state_ok;

  // Check that every register outside the retirement map is in the ring
  assign o_hold[FREELIST_PRESENT] = ((in_flight_part | in_free_part | retired_r) == '1);

  // Check that the window shows the slots at the head
  logic window_ok;

  always_comb begin
    ring_ptr_t at;
    window_ok = 1'b1;
    for (int k = 0; k < WINDOW; k++) begin
      at = ring_step(spec_head_r, free_count_t'(k));
      if (free_count_t'(k) < distance(spec_head_r, spec_tail_r)) begin
        window_ok = window_ok && (window[k] == slot[at[PREG_IDX_W-1:0]]);
      end
    end
  end

  assign o_hold[FREELIST_WINDOW] = window_ok;

  // Check that a pick hands out as many free registers as it asks for
  logic pick_ok;

  always_comb begin
    logic [SUBSET_SIZE-1:0] seen;
    seen = '0;
    pick_ok = 1'b1;
    for (int k = 0; k < WINDOW; k++) begin
      if (take_pick && (count_t'(k) < i_pick_count)) begin
        pick_ok = pick_ok && (int'(window[k]) < SUBSET_SIZE) && !inflight_r[window[k]] &&
            !retired_r[window[k]] && !seen[window[k]];
        seen[window[k]] = 1'b1;
      end
    end
  end

  assign o_hold[FREELIST_PICK] = pick_ok;

  // Check that the ring and the retirement map hold the subset between them
  free_count_t retired_count;

  always_comb begin
    retired_count = '0;
    for (int x = 0; x < SUBSET_SIZE; x++) begin
      retired_count = retired_count + free_count_t'(retired_r[x]);
    end
  end

  assign o_hold[FREELIST_TOTAL] = (distance(
      spec_committed_r, spec_tail_r
  ) + retired_count) == free_count_t'(SUBSET_SIZE);

  // Build a retirement map that holds the retired registers
  always_comb begin
    int a;
    a = 1;
    retired_map = '0;
    for (int a_init = 1; a_init < ARCH_REGS; a_init++) begin
      retired_map[a_init].subset = SUBSET_ID + 1'b1;
    end
    for (int x = 0; x < SUBSET_SIZE; x++) begin
      if (retired_r[x] && (a < ARCH_REGS)) begin
        retired_map[a].subset = SUBSET_ID;
        retired_map[a].index = index_t'(x);
        a = a + 1;
      end
    end
  end

  assign o_count = count;
  assign o_inflight = distance(spec_committed_r, spec_head_r);

  for (genvar k = 0; k < CHECKS; k++) begin : g_hold
    hold_check :
    assert property (@(posedge clk) disable iff (!rst_n) o_hold[k])
    else $error("fv_freelist: check %0d failed", k);
  end

endmodule
