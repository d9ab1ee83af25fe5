// Load queue order checks

module fl_lq_order
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter int DEPTH   = LQ_DEPTH_DEFAULT,
    parameter int CHECKS  = 1,
    parameter bit UPDATES = 1'b1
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

  // Pad the entries to whole slices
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
      padded_id[e] = i_id[e];
      padded_open[e] = i_open[e];
      padded_ready[e] = i_ready[e];
      padded_key[e] = i_key[e];
    end
  end

  // Compare each check with the entries
  order_key_t [CHECKS-1:0] check_key;
  check_side_t [CHECKS-1:0] check;
  logic [CHECKS-1:0][DEPTH-1:0] check_younger;
  logic [CHECKS-1:0][DEPTH-1:0] check_hit;

  for (genvar k = 0; k < CHECKS; k++) begin : g_check
    logic [PADDED-1:0] younger;
    logic [PADDED-1:0] hit;

    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      localparam int LOW = s * SLICE_ENTRIES;

      fl_lq_order_slice #(
          .ENTRIES(SLICE_ENTRIES)
      ) u_slice (
          .i_valid  (i_check[k].valid),
          .i_bound  (i_check[k].bound),
          .i_check  (check[k]),
          .i_id     (padded_id[LOW+:SLICE_ENTRIES]),
          .i_open   (padded_open[LOW+:SLICE_ENTRIES]),
          .i_ready  (padded_ready[LOW+:SLICE_ENTRIES]),
          .i_key    (padded_key[LOW+:SLICE_ENTRIES]),
          .o_younger(younger[LOW+:SLICE_ENTRIES]),
          .o_hit    (hit[LOW+:SLICE_ENTRIES])
      );
    end

    assign check_key[k] = i_check[k].key;
    assign check_younger[k] = younger[DEPTH-1:0];
    assign check_hit[k] = hit[DEPTH-1:0];
  end

  // Mark the oldest younger load of each check
  fl_lq_order_mark #(
      .DEPTH  (DEPTH),
      .CHECKS (CHECKS),
      .UPDATES(UPDATES)
  ) u_mark (
      .i_head        (i_head),
      .i_update_valid(i_update_valid),
      .i_update_index(i_update_index),
      .i_update_key  (i_update_key),
      .i_check_key   (check_key),
      .o_check       (check),
      .i_younger     (check_younger),
      .i_hit         (check_hit),
      .o_mark        (o_mark)
  );

endmodule
