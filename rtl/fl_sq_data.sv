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

  // Read the drain window
  fl_sq_window #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_window (
      .clk     (clk),
      .rst_n   (rst_n),
      .i_entry (data_r),
      .i_index (i_drain_index),
      .o_window(o_drain_data)
  );

  // Check the writes
  for (genvar p = 0; p < PIPES; p++) begin : g_write_check
    for (genvar q = p + 1; q < PIPES; q++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n) !(i_write_valid[p] && i_write_valid[q] &&
          (i_write_index[p] == i_write_index[q])))
      else $error("sq data: pipes %0d and %0d write entry %0d together", p, q, i_write_index[p]);
    end
  end

endmodule
