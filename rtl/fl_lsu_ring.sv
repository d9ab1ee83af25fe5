// Load or store queue ring

module fl_lsu_ring
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter int DEPTH = SQ_DEPTH_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Pointer moves
    input logic    i_alloc_valid,
    input count_t  i_alloc_count,
    input count_t  i_head_step,
    input logic    i_kill,
    input lsq_id_t i_kill_tail,
    input logic    i_flush,
    input lsq_id_t i_flush_tail,

    // Pointers and entry classes
    output lsq_id_t                o_head,
    output lsq_id_t                o_head_next,
    output lsq_id_t                o_tail,
    output lsq_count_t             o_free,
    output lsq_id_t    [DEPTH-1:0] o_id,
    output logic       [DEPTH-1:0] o_live,
    output logic       [DEPTH-1:0] o_allocate
);

  typedef logic [LSQ_IDX_W-1:0] index_t;

  lsq_id_t    head_r;
  lsq_id_t    tail_r;
  lsq_count_t free_r;
  lsq_id_t    head_nxt;
  lsq_id_t    tail_nxt;

  // Classify the entries
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      o_id[e] = entry_id(index_t'(e), head_r);
      o_live[e] = in_window(index_t'(e), head_r, tail_r);
      o_allocate[e] = 1'b0;
    end
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (i_alloc_valid && (count_t'(k) < i_alloc_count)) begin
        o_allocate[lsq_advance(tail_r, count_t'(k), DEPTH).index] = 1'b1;
      end
    end
  end

  // Move the pointers
  always_comb begin
    head_nxt = lsq_advance(head_r, i_head_step, DEPTH);
    tail_nxt = tail_r;
    if (i_flush) begin
      tail_nxt = i_flush_tail;
    end else if (i_kill) begin
      tail_nxt = i_kill_tail;
    end else if (i_alloc_valid) begin
      tail_nxt = lsq_advance(tail_r, i_alloc_count, DEPTH);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      free_r <= LSQ_COUNT_W'(DEPTH);
    end else begin
      head_r <= head_nxt;
      tail_r <= tail_nxt;
      free_r <= LSQ_COUNT_W'(DEPTH) - lsq_distance(head_nxt, tail_nxt, DEPTH);
    end
  end

  assign o_head = head_r;
  assign o_head_next = head_nxt;
  assign o_tail = tail_r;
  assign o_free = free_r;

  // Check the occupancy and allocation
  assert property (@(posedge clk) disable iff (!rst_n) lsq_distance(
      head_r, tail_r, DEPTH
  ) <= LSQ_COUNT_W'(DEPTH))
  else $error("ring: more than %0d entries", DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n)
      i_alloc_valid && !i_flush && !i_kill |-> LSQ_COUNT_W'(i_alloc_count) <= free_r)
  else $error("ring: allocation beyond the free entries");
  assert property (@(posedge clk) disable iff (!rst_n) LSQ_COUNT_W'(i_head_step) <= lsq_distance(
      head_r, tail_r, DEPTH
  ))
  else $error("ring: head stepped past the tail");

endmodule
