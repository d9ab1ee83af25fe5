// Store queue window read

module fl_sq_window
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter  int DEPTH = SQ_DEPTH_DEFAULT,
    parameter  int WIDTH = XLEN,
    localparam int IDX_W = LSQ_IDX_W
) (
    input logic clk,
    input logic rst_n,

    input  logic [      DEPTH-1:0][WIDTH-1:0] i_entry,
    input  logic [DRAIN_WIDTH-1:0][IDX_W-1:0] i_index,
    output logic [DRAIN_WIDTH-1:0][WIDTH-1:0] o_window
);

  // Read each bank once
  // The window holds consecutive entries, so at a depth that is a multiple of its width each of
  // them falls in a different bank of the entries equal modulo the width. At any other depth
  // every window entry is read from all entries.
  localparam int BANK_W = $clog2(DRAIN_WIDTH);
  localparam bit BANKED = ((DEPTH % DRAIN_WIDTH) == 0) && (DRAIN_WIDTH == 2 ** BANK_W);

  if (BANKED) begin : g_banked
    logic [DRAIN_WIDTH-1:0][WIDTH-1:0] bank_read;

    always_comb begin
      for (int b = 0; b < DRAIN_WIDTH; b++) begin
        logic [BANK_W-1:0] slot;
        slot = BANK_W'(b) - i_index[0][BANK_W-1:0];
        bank_read[b] = i_entry[{i_index[slot][IDX_W-1:BANK_W], BANK_W'(b)}];
      end
      for (int w = 0; w < DRAIN_WIDTH; w++) begin
        o_window[w] = bank_read[i_index[w][BANK_W-1:0]];
      end
    end
  end else begin : g_direct
    always_comb begin
      for (int w = 0; w < DRAIN_WIDTH; w++) begin
        o_window[w] = i_entry[i_index[w]];
      end
    end
  end

  // Check that the window is consecutive
  for (genvar w = 1; w < DRAIN_WIDTH; w++) begin : g_window_check
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(i_index[w]) == (int'(i_index[w-1]) + 1) % DEPTH)
    else $error("sq window: entries %0d and %0d are not consecutive", i_index[w-1], i_index[w]);
  end

endmodule
