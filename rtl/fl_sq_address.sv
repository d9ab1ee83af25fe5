// Store queue address half

module fl_sq_address
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter  int DEPTH = SQ_DEPTH_DEFAULT,
    parameter  int HALF  = 0,
    localparam int IDX_W = LSQ_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // Addresses from the pipes
    input sq_update_t [PIPES-1:0] i_update,

    // Every entry, for the searches
    output dword_t [DEPTH-1:0] o_dword,
    output lanes_t [DEPTH-1:0] o_lanes,

    // Drain window
    input  logic   [DRAIN_WIDTH-1:0][IDX_W-1:0] i_window_index,
    output dword_t [DRAIN_WIDTH-1:0]            o_window_dword,
    output lanes_t [DRAIN_WIDTH-1:0]            o_window_lanes,

    // Entry to translate again
    input  logic   [IDX_W-1:0] i_retry_index,
    output dword_t             o_retry_dword,
    output lanes_t             o_retry_lanes
);

  dword_t [DEPTH-1:0] dword_r;
  lanes_t [DEPTH-1:0] lanes_r;

  // Write the entries
  always_ff @(posedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      if (i_update[p].valid) begin
        dword_r[i_update[p].index] <= i_update[p].footprint.dword[HALF];
        lanes_r[i_update[p].index] <= i_update[p].footprint.lanes[HALF];
      end
    end
  end

  // Read the window and retry entries
  always_comb begin
    o_dword = dword_r;
    o_lanes = lanes_r;
    for (int w = 0; w < DRAIN_WIDTH; w++) begin
      o_window_dword[w] = dword_r[i_window_index[w]];
      o_window_lanes[w] = lanes_r[i_window_index[w]];
    end
    o_retry_dword = dword_r[i_retry_index];
    o_retry_lanes = lanes_r[i_retry_index];
  end

  // Check the writes
  for (genvar p = 0; p < PIPES; p++) begin : g_write_check
    for (genvar q = p + 1; q < PIPES; q++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n) !(i_update[p].valid && i_update[q].valid &&
          (i_update[p].index == i_update[q].index)))
      else $error("sq address: pipes %0d and %0d write entry %0d together", p, q, i_update[p].index);
    end
  end

endmodule
