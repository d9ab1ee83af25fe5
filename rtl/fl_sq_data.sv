// Store queue data

module fl_sq_data
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter  int DEPTH = SQ_DEPTH_DEFAULT,
    parameter  int WIDTH = XLEN,
    localparam int IDX_W = LSQ_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // One write per pipe
    input logic [PIPES-1:0]            i_write_valid,
    input logic [PIPES-1:0][IDX_W-1:0] i_write_index,
    input logic [PIPES-1:0][WIDTH-1:0] i_write_data,

    // Forwarding reads by one-hot select
    input  logic [PIPES-1:0][DEPTH-1:0] i_forward_select,
    output logic [PIPES-1:0][WIDTH-1:0] o_forward_data,

    // Drain window reads
    input  logic [DRAIN_WIDTH-1:0][IDX_W-1:0] i_drain_index,
    output logic [DRAIN_WIDTH-1:0][WIDTH-1:0] o_drain_data
);

  logic [DEPTH-1:0][WIDTH-1:0] data_r;

  // Write the entries
  always_ff @(posedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      if (i_write_valid[p]) begin
        data_r[i_write_index[p]] <= i_write_data[p];
      end
    end
  end

  // Read the forwarded stores
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      o_forward_data[p] = '0;
      for (int e = 0; e < DEPTH; e++) begin
        o_forward_data[p] |= data_r[e] & {WIDTH{i_forward_select[p][e]}};
      end
    end
  end

  // Read the window
  // The window holds consecutive entries, so at a depth that is a multiple of its width each of
  // them falls in a different bank of the entries equal modulo the width, and each bank is read
  // once. At any other depth every window entry is read from all entries.
  localparam int BANK_W = $clog2(DRAIN_WIDTH);
  localparam bit BANKED = ((DEPTH % DRAIN_WIDTH) == 0) && (DRAIN_WIDTH == 2 ** BANK_W);

  if (BANKED) begin : g_banked
    logic [DRAIN_WIDTH-1:0][WIDTH-1:0] bank_read;

    always_comb begin
      for (int b = 0; b < DRAIN_WIDTH; b++) begin
        logic [BANK_W-1:0] slot;
        slot = BANK_W'(b) - i_drain_index[0][BANK_W-1:0];
        bank_read[b] = data_r[{i_drain_index[slot][IDX_W-1:BANK_W], BANK_W'(b)}];
      end
      for (int w = 0; w < DRAIN_WIDTH; w++) begin
        o_drain_data[w] = bank_read[i_drain_index[w][BANK_W-1:0]];
      end
    end
  end else begin : g_direct
    always_comb begin
      for (int w = 0; w < DRAIN_WIDTH; w++) begin
        o_drain_data[w] = data_r[i_drain_index[w]];
      end
    end
  end

  // Check the writes and the window
  for (genvar p = 0; p < PIPES; p++) begin : g_write_check
    for (genvar q = p + 1; q < PIPES; q++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n) !(i_write_valid[p] && i_write_valid[q] &&
          (i_write_index[p] == i_write_index[q])))
      else $error("sq data: pipes %0d and %0d write entry %0d together", p, q, i_write_index[p]);
    end
  end
  for (genvar w = 1; w < DRAIN_WIDTH; w++) begin : g_window_check
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(i_drain_index[w]) == (int'(i_drain_index[w-1]) + 1) % DEPTH)
    else
      $error(
          "sq data: window entries %0d and %0d are not consecutive",
          i_drain_index[w-1],
          i_drain_index[w]
      );
  end

endmodule
