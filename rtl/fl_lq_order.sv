// Load queue order checks

module fl_lq_order
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter int DEPTH  = LQ_DEPTH_DEFAULT,
    parameter int CHECKS = 1
) (
    // Ring positions
    input lq_id_t             i_head,
    input lq_id_t [DEPTH-1:0] i_id,

    // Entries that a check may mark, and those whose stored address takes part
    input logic       [DEPTH-1:0] i_open,
    input logic       [DEPTH-1:0] i_ready,
    input order_key_t [DEPTH-1:0] i_key,

    // Loads written by the pipes in this cycle
    input logic       [PIPES-1:0]                i_update_valid,
    input logic       [PIPES-1:0][LSQ_IDX_W-1:0] i_update_index,
    input order_key_t [PIPES-1:0]                i_update_key,

    input  order_check_t [CHECKS-1:0] i_check,
    output logic         [ DEPTH-1:0] o_mark
);

  // Compare the entries in slices of one shape, so that synthesis maps the compare once
  localparam int SLICE_ENTRIES = 16;
  localparam int SLICES = (DEPTH + SLICE_ENTRIES - 1) / SLICE_ENTRIES;
  localparam int PADDED = SLICES * SLICE_ENTRIES;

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
  entry_side_t [PIPES-1:0] update;
  logic [PIPES-1:0][DEPTH-1:0] update_select;
  logic [DEPTH-1:0] from_head;
  lq_id_t [PADDED-1:0] padded_id;
  logic [PADDED-1:0] padded_open;
  logic [PADDED-1:0] padded_ready;
  order_key_t [PADDED-1:0] padded_key;

  always_comb begin
    padded_id = '0;
    padded_open = '0;
    padded_ready = '0;
    padded_key = '0;
    for (int e = 0; e < DEPTH; e++) begin
      from_head[e] = LSQ_IDX_W'(e) >= i_head.index;
      padded_id[e] = i_id[e];
      padded_open[e] = i_open[e];
      padded_ready[e] = i_ready[e];
      padded_key[e] = i_key[e];
    end
    for (int u = 0; u < PIPES; u++) begin
      update[u] = entry_side(i_update_key[u]);
      update_select[u] = '0;
      update_select[u][i_update_index[u]] = i_update_valid[u];
    end
  end

  // Mark the oldest younger load that overlaps each check
  // Every candidate lies at or after the check's bound, so the first one from the head is
  // also the first one from the bound.
  logic [CHECKS-1:0][DEPTH-1:0] mark_one;

  for (genvar k = 0; k < CHECKS; k++) begin : g_check
    check_side_t check;
    logic [PADDED-1:0] younger;
    logic [PADDED-1:0] hit;
    logic [DEPTH-1:0] update_match;
    logic [DEPTH-1:0] candidate;
    logic [DEPTH-1:0] after_head;

    assign check = check_side(i_check[k].key);

    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      localparam int LOW = s * SLICE_ENTRIES;

      fl_lq_order_slice #(
          .ENTRIES(SLICE_ENTRIES)
      ) u_slice (
          .i_valid  (i_check[k].valid),
          .i_bound  (i_check[k].bound),
          .i_check  (check),
          .i_id     (padded_id[LOW+:SLICE_ENTRIES]),
          .i_open   (padded_open[LOW+:SLICE_ENTRIES]),
          .i_ready  (padded_ready[LOW+:SLICE_ENTRIES]),
          .i_key    (padded_key[LOW+:SLICE_ENTRIES]),
          .o_younger(younger[LOW+:SLICE_ENTRIES]),
          .o_hit    (hit[LOW+:SLICE_ENTRIES])
      );
    end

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
