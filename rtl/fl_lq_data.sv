// Load queue data slice

module fl_lq_data
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter  int DEPTH = LQ_DEPTH_DEFAULT,
    parameter  int BYTES = DC_BYTES,
    localparam int IDX_W = LSQ_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // Merged cache responses and fully forwarded loads, one port per lane
    input logic [DC_LANES-1:0]                 i_write_valid,
    input logic [DC_LANES-1:0][IDX_W-1:0]      i_write_index,
    input logic [DC_LANES-1:0][BYTES-1:0]      i_write_lanes,
    input logic [DC_LANES-1:0][BYTES-1:0][7:0] i_write_data,

    // Values read for the load ports
    input  logic [NUM_CLUSTERS-1:0][IDX_W-1:0]      i_read_index,
    output logic [NUM_CLUSTERS-1:0][BYTES-1:0][7:0] o_read_data
);

  logic [DEPTH-1:0][BYTES-1:0][7:0] data_r;

  // Write the bytes of each port
  always_ff @(posedge clk) begin
    for (int w = 0; w < DC_LANES; w++) begin
      if (i_write_valid[w]) begin
        for (int b = 0; b < BYTES; b++) begin
          if (i_write_lanes[w][b]) begin
            data_r[i_write_index[w]][b] <= i_write_data[w][b];
          end
        end
      end
    end
  end

  // Read the picked loads
  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      o_read_data[c] = data_r[i_read_index[c]];
    end
  end

  // Check that no two ports write one byte
  for (genvar w = 0; w < DC_LANES; w++) begin : g_write_check
    for (genvar v = 0; v < w; v++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          i_write_valid[w] && i_write_valid[v] && (i_write_index[w] == i_write_index[v]) |->
          !(|(i_write_lanes[w] & i_write_lanes[v])))
      else $error("lq data: ports %0d and %0d write one byte of entry %0d", v, w, i_write_index[w]);
    end
  end

endmodule
