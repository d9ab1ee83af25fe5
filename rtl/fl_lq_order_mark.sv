// Load queue order mark

module fl_lq_order_mark
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter int DEPTH   = LQ_DEPTH_DEFAULT,
    parameter int CHECKS  = 1,
    parameter bit UPDATES = 1'b1
) (
    input lq_id_t i_head,

    // Loads written by the pipes in this cycle
    input logic       [PIPES-1:0]                i_update_valid,
    input logic       [PIPES-1:0][LSQ_IDX_W-1:0] i_update_index,
    input order_key_t [PIPES-1:0]                i_update_key,

    // Key of each check, and its compare side for the slices
    input  order_key_t  [CHECKS-1:0] i_check_key,
    output check_side_t [CHECKS-1:0] o_check,

    // Open entries younger than each check, and those whose stored address overlaps it
    input logic [CHECKS-1:0][DEPTH-1:0] i_younger,
    input logic [CHECKS-1:0][DEPTH-1:0] i_hit,

    output logic [DEPTH-1:0] o_mark
);

  // Keep the lowest request, with a prefix OR of the requests below each position
  function automatic logic [DEPTH-1:0] lowest(input logic [DEPTH-1:0] request);
    logic [DEPTH-1:0] below;
    below = request << 1;
    for (int shift = 1; shift < DEPTH; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return request & ~below;
  endfunction

  // Prepare the entries and the loads written in this cycle
  // The loads written in this cycle take part only when UPDATES is set, and the instances of the
  // load checks leave it clear.
  entry_side_t [PIPES-1:0] update;
  logic [PIPES-1:0][DEPTH-1:0] update_select;
  logic [DEPTH-1:0] from_head;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      from_head[e] = LSQ_IDX_W'(e) >= i_head.index;
    end
    for (int u = 0; u < PIPES; u++) begin
      update[u] = entry_side(i_update_key[u]);
      update_select[u] = '0;
      update_select[u][i_update_index[u]] = UPDATES && i_update_valid[u];
    end
  end

  // Mark the oldest younger load that overlaps each check
  // Every candidate lies at or after the check's bound, so the first one from the head is
  // also the first one from the bound.
  logic [CHECKS-1:0][DEPTH-1:0] mark_one;

  for (genvar k = 0; k < CHECKS; k++) begin : g_check
    check_side_t check;
    logic [DEPTH-1:0] younger;
    logic [DEPTH-1:0] hit;
    logic [DEPTH-1:0] update_match;
    logic [DEPTH-1:0] candidate;
    logic [DEPTH-1:0] after_head;

    assign check = check_side(i_check_key[k]);
    assign o_check[k] = check;
    assign younger = i_younger[k];
    assign hit = i_hit[k];

    always_comb begin
      update_match = '0;
      for (int u = 0; u < PIPES; u++) begin
        if (order_overlap(update[u], check)) begin
          update_match |= update_select[u];
        end
      end

      candidate   = younger[DEPTH-1:0] & (hit[DEPTH-1:0] | update_match);
      after_head  = candidate & from_head;
      mark_one[k] = (after_head != '0) ? lowest(after_head) : lowest(candidate);
    end
  end

  always_comb begin
    o_mark = '0;
    for (int k = 0; k < CHECKS; k++) begin
      o_mark |= mark_one[k];
    end
  end

endmodule
