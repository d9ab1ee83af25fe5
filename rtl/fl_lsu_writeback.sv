// Load results and completions

module fl_lsu_writeback
  import fl_pkg::*;
  import fl_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Load bytes from the response path, and the lanes that found room in each buffer in the
    // previous cycle
    input  arrival_t [    DC_LANES-1:0]               i_arrival,
    output logic     [NUM_CLUSTERS-1:0][DC_LANES-1:0] o_kept,
    output logic     [NUM_CLUSTERS-1:0]               o_full,

    // Atomic result (W)
    input atomic_result_t i_atomic,

    // Completions sent and their replay marks
    output logic [NUM_CLUSTERS-1:0]                o_sent_valid,
    output logic [NUM_CLUSTERS-1:0][LSQ_IDX_W-1:0] o_sent_index,
    input  logic [NUM_CLUSTERS-1:0]                i_sent_replay,

    // Completions without a result, in priority order
    input  complete_t [2:0] i_side,
    output logic      [2:0] o_side_taken,

    // Cluster ports
    output wakeup_t   [NUM_CLUSTERS-1:0] o_load_wakeup,
    output result_t   [NUM_CLUSTERS-1:0] o_load_result,
    output complete_t [NUM_CLUSTERS-1:0] o_complete,

    input branch_bcast_t i_branch,
    input logic          i_flush
);

  // Buffer the results of each cluster
  arrival_t [NUM_CLUSTERS-1:0] buffer_pick;
  logic [NUM_CLUSTERS-1:0] buffer_hold;

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_buffer
    fl_lsu_result #(
        .CLUSTER(cluster_t'(c)),
        .ENTRIES(DC_LANES)
    ) u_result (
        .clk      (clk),
        .rst_n    (rst_n),
        .i_arrival(i_arrival),
        .o_kept   (o_kept[c]),
        .o_full   (o_full[c]),
        .i_hold   (buffer_hold[c]),
        .o_pick   (buffer_pick[c]),
        .i_branch (i_branch),
        .i_flush  (i_flush)
    );
  end

  // Send the results and completions
  fl_lsu_complete u_complete (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_buffer_pick(buffer_pick),
      .o_buffer_hold(buffer_hold),
      .i_atomic     (i_atomic),
      .o_sent_valid (o_sent_valid),
      .o_sent_index (o_sent_index),
      .i_sent_replay(i_sent_replay),
      .i_side       (i_side),
      .o_side_taken (o_side_taken),
      .o_load_wakeup(o_load_wakeup),
      .o_load_result(o_load_result),
      .o_complete   (o_complete),
      .i_branch     (i_branch),
      .i_flush      (i_flush)
  );

endmodule
