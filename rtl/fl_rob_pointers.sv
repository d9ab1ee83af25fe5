// Reorder buffer pointers

module fl_rob_pointers
  import fl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pointer moves
    input logic    i_alloc_valid,
    input count_t  i_alloc_count,
    input logic    i_dispatch_valid,
    input count_t  i_commit_count,
    input logic    i_kill,
    input rob_id_t i_kill_rob_id,
    input logic    i_flush,

    // Pointers and the group in DS
    output logic                      o_alloc_fire,
    output rob_id_t                   o_head,
    output rob_id_t                   o_tail,
    output logic    [ROB_COUNT_W-1:0] o_count,
    output logic    [ROB_COUNT_W-1:0] o_free,
    output logic                      o_dispatch_fire,
    output logic    [  ROB_IDX_W-1:0] o_dispatch_base,
    output count_t                    o_dispatch_count
);

  typedef logic [ROB_COUNT_W-1:0] rob_count_t;

  rob_id_t                    head_r;
  rob_id_t                    head_nxt;
  rob_id_t                    tail_r;
  rob_id_t                    tail_nxt;
  rob_count_t                 count_r;
  rob_count_t                 count_nxt;
  rob_count_t                 free_r;
  rob_count_t                 free_nxt;

  // Group allocated last cycle, written this cycle
  logic                       dispatch_pending_r;
  logic       [ROB_IDX_W-1:0] dispatch_base_r;
  count_t                     dispatch_count_r;

  logic                       alloc_fire;
  logic                       dispatch_fire;
  rob_count_t                 branch_offset;

  assign alloc_fire = i_alloc_valid && !i_kill && !i_flush;

  // Drop the group in DS on a kill or flush. The killing branch has already executed, so
  // every micro-op of that group is younger than it.
  assign dispatch_fire = dispatch_pending_r && i_dispatch_valid && !i_kill && !i_flush;

  assign branch_offset = rob_distance(head_r, i_kill_rob_id);

  // Advance the pointers
  always_comb begin
    count_t alloc_step;
    alloc_step = alloc_fire ? i_alloc_count : '0;
    head_nxt   = rob_advance(head_r, i_commit_count);
    if (i_flush) begin
      head_nxt  = tail_r;
      tail_nxt  = tail_r;
      count_nxt = '0;
      free_nxt  = rob_count_t'(ROB_DEPTH);
    end else if (i_kill) begin
      tail_nxt  = rob_advance(i_kill_rob_id, count_t'(1));
      count_nxt = branch_offset + 1'b1 - rob_count_t'(i_commit_count);
      free_nxt  = rob_count_t'(ROB_DEPTH - 1) - branch_offset + rob_count_t'(i_commit_count);
    end else begin
      tail_nxt  = rob_advance(tail_r, alloc_step);
      count_nxt = count_r + rob_count_t'(alloc_step) - rob_count_t'(i_commit_count);
      free_nxt  = free_r - rob_count_t'(alloc_step) + rob_count_t'(i_commit_count);
    end
  end

  // Pointer registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_r             <= '0;
      tail_r             <= '0;
      count_r            <= '0;
      free_r             <= rob_count_t'(ROB_DEPTH);
      dispatch_pending_r <= 1'b0;
      dispatch_base_r    <= '0;
      dispatch_count_r   <= '0;
    end else begin
      head_r             <= head_nxt;
      tail_r             <= tail_nxt;
      count_r            <= count_nxt;
      free_r             <= free_nxt;
      dispatch_pending_r <= alloc_fire;
      dispatch_base_r    <= tail_r.index;
      dispatch_count_r   <= i_alloc_count;
    end
  end

  assign o_alloc_fire     = alloc_fire;
  assign o_head           = head_r;
  assign o_tail           = tail_r;
  assign o_count          = count_r;
  assign o_free           = free_r;
  assign o_dispatch_fire  = dispatch_fire;
  assign o_dispatch_base  = dispatch_base_r;
  assign o_dispatch_count = dispatch_count_r;

  // Checks

  // Assertion support: an allocation dropped by a kill or flush, whose group can still be
  // dispatched a cycle later
  logic dispatch_dropped_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dispatch_dropped_r <= 1'b0;
    end else begin
      dispatch_dropped_r <= i_alloc_valid && !alloc_fire;
    end
  end

  rob_count_t pointer_distance;

  assign pointer_distance = rob_distance(head_r, tail_r);

  // Allocation within free space
  assert property (@(posedge clk) disable iff (!rst_n) !i_alloc_valid ||
      ((i_alloc_count != '0) && (i_alloc_count <= count_t'(RENAME_WIDTH)) &&
       (rob_count_t'(i_alloc_count) <= free_r)))
  else $error("fl_rob_pointers: allocation of %0d with %0d free", i_alloc_count, free_r);

  // Free count consistent with head and tail
  assert property (@(posedge clk) disable iff (!rst_n)
      (free_r + count_r == rob_count_t'(ROB_DEPTH)) && (count_r == pointer_distance))
  else
    $error("fl_rob_pointers: free %0d and count %0d disagree with the pointers", free_r, count_r);

  // Dispatch only after an allocation
  assert property (@(posedge clk) disable iff (!rst_n) !i_dispatch_valid ||
      dispatch_pending_r || dispatch_dropped_r)
  else $error("fl_rob_pointers: dispatch without an allocation");

  // Head advances by the committed entries
  assert property (@(posedge clk) disable iff (!rst_n) i_flush || (head_nxt == rob_advance(
      head_r, i_commit_count
  )))
  else $error("fl_rob_pointers: head does not advance by the committed entries");

endmodule
