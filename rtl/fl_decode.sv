// Decode and decode queue

module fl_decode
  import fl_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              i_bundle_valid,
    output logic                                              o_bundle_ready,
    input  fetch_slot_t [ FETCH_WIDTH-1:0]                    i_bundle_slot,
    output logic        [RENAME_WIDTH-1:0]                    o_head_valid,
    output logic        [RENAME_WIDTH-1:0][UOP_DECODED_W-1:0] o_head_data,
    input  count_t                                            i_pop_count,
    input  logic                                              i_flush
);

  localparam int PARTS = 2 * FETCH_WIDTH;
  localparam int PART_COUNT_W = $clog2(PARTS + 1);

  // Word decoders
  logic [FETCH_WIDTH-1:0][1:0] decoded_part_valid;
  uop_t [FETCH_WIDTH-1:0] decoded_uop;

  for (genvar s = 0; s < FETCH_WIDTH; s++) begin : g_decoder
    fl_decoder u_decoder (
        .i_slot      (i_bundle_slot[s]),
        .o_part_valid(decoded_part_valid[s]),
        .o_uop       (decoded_uop[s])
    );
  end

  // Crack, compact, find producer distances and accept the bundle
  localparam int QUEUE_SLICES = 3;
  localparam int SLICE_W = (UOP_DECODED_W + QUEUE_SLICES - 1) / QUEUE_SLICES;

  logic [PART_COUNT_W-1:0] write_count;
  logic [PARTS-1:0][UOP_DECODED_W-1:0] write_data;
  logic [QUEUE_SLICES-1:0] slice_room;
  logic [QUEUE_SLICES-1:0][RENAME_WIDTH-1:0] slice_head_valid;

  fl_decode_crack u_crack (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_bundle_valid(i_bundle_valid),
      .o_bundle_ready(o_bundle_ready),
      .i_part_valid  (decoded_part_valid),
      .i_uop         (decoded_uop),
      .i_room        (slice_room[0]),
      .o_write_count (write_count),
      .o_write_data  (write_data),
      .i_flush       (i_flush)
  );

  // Decode queue
  // Split the queue into bit slices with their own pointers, so that each slice can be laid out
  // alone. Every slice sees the same writes and pops, so their pointers always agree.
  for (genvar slice = 0; slice < QUEUE_SLICES; slice++) begin : g_queue
    localparam int LOW = slice * SLICE_W;
    localparam int WIDTH = (UOP_DECODED_W - LOW < SLICE_W) ? UOP_DECODED_W - LOW : SLICE_W;

    logic [PARTS-1:0][WIDTH-1:0] slice_write;
    logic [RENAME_WIDTH-1:0][WIDTH-1:0] slice_head;

    for (genvar k = 0; k < PARTS; k++) begin : g_lane
      assign slice_write[k] = write_data[k][LOW+:WIDTH];
    end

    fl_decode_queue #(
        .WRITE_WIDTH(PARTS),
        .DATA_W     (WIDTH)
    ) u_queue (
        .clk          (clk),
        .rst_n        (rst_n),
        .i_write_count(write_count),
        .i_write_data (slice_write),
        .o_room       (slice_room[slice]),
        .o_head_valid (slice_head_valid[slice]),
        .o_head_data  (slice_head),
        .i_pop_count  (i_pop_count),
        .i_flush      (i_flush)
    );

    for (genvar j = 0; j < RENAME_WIDTH; j++) begin : g_head
      assign o_head_data[j][LOW+:WIDTH] = slice_head[j];
    end
  end

  assign o_head_valid = slice_head_valid[0];

  // Head checks
  assert property (@(posedge clk) disable iff (!rst_n)
                   (o_head_valid & (o_head_valid + 1'b1)) == '0);

  // Queue slice checks
  for (genvar slice = 1; slice < QUEUE_SLICES; slice++) begin : g_slice_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     slice_room[slice] == slice_room[0] &&
                     slice_head_valid[slice] == slice_head_valid[0]);
  end

  // Register invariants of each word decoder
  for (genvar s = 0; s < FETCH_WIDTH; s++) begin : g_decoder_check
    logic canonical;
    assign canonical = uop_decoded(decoded_uop[s]) == decoded_uop[s];

    assert property (@(posedge clk) disable iff (!rst_n)
                     !decoded_uop[s].src1_valid || decoded_uop[s].src1 != '0);
    assert property (@(posedge clk) disable iff (!rst_n)
                     !decoded_uop[s].src2_valid || decoded_uop[s].src2 != '0);
    assert property (@(posedge clk) disable iff (!rst_n)
                     !decoded_uop[s].rd_valid || decoded_uop[s].rd != '0);
    assert property (@(posedge clk) disable iff (!rst_n)
                     !decoded_part_valid[s][1] || decoded_part_valid[s][0]);
    assert property (@(posedge clk) disable iff (!rst_n)
                     !decoded_uop[s].exc_valid || decoded_uop[s].cls == UC_SYSTEM);
    assert property (@(posedge clk) disable iff (!rst_n) canonical);
  end

endmodule
