// Store queue address slice

module fl_sq_address
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter int DEPTH = SQ_DEPTH_DEFAULT,
    parameter int WIDTH = PAGE_W,
    parameter int READS = 1,
    parameter int SHARED_W = WIDTH,
    localparam int IDX_W = LSQ_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // One write per pipe
    input logic [PIPES-1:0]            i_write_valid,
    input logic [PIPES-1:0][IDX_W-1:0] i_write_index,
    input logic [PIPES-1:0][WIDTH-1:0] i_write_data,

    // Every entry, for the searches
    output logic [DEPTH-1:0][SHARED_W-1:0] o_entry,

    // Drain window, and the retry and completion reads
    input  logic [DRAIN_WIDTH-1:0][   IDX_W-1:0] i_window_index,
    output logic [DRAIN_WIDTH-1:0][SHARED_W-1:0] o_window,
    input  logic [      READS-1:0][   IDX_W-1:0] i_read_index,
    output logic [      READS-1:0][   WIDTH-1:0] o_read
);

  logic [DEPTH-1:0][WIDTH-1:0] entry_r;
  logic [DEPTH-1:0]            write_entry;
  logic [DEPTH-1:0][WIDTH-1:0] write_data;

  // Pick the pipe that writes each entry
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      write_entry[e] = 1'b0;
      write_data[e]  = '0;
      for (int p = 0; p < PIPES; p++) begin
        if (i_write_valid[p] && (i_write_index[p] == IDX_W'(e))) begin
          write_entry[e] = 1'b1;
          write_data[e] |= i_write_data[p];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (write_entry[e]) begin
        entry_r[e] <= write_data[e];
      end
    end
  end

  // Read every entry and the indexed entries
  // Only the low SHARED_W bits go to the searches and the window, and the rest is read by index.
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      o_entry[e] = entry_r[e][SHARED_W-1:0];
    end
    for (int r = 0; r < READS; r++) begin
      o_read[r] = entry_r[i_read_index[r]];
    end
  end

  // Read the drain window
  fl_sq_window #(
      .DEPTH(DEPTH),
      .WIDTH(SHARED_W)
  ) u_window (
      .clk     (clk),
      .rst_n   (rst_n),
      .i_entry (o_entry),
      .i_index (i_window_index),
      .o_window(o_window)
  );

  // Check the writes
  for (genvar p = 0; p < PIPES; p++) begin : g_write_check
    for (genvar q = p + 1; q < PIPES; q++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n) !(i_write_valid[p] && i_write_valid[q] &&
          (i_write_index[p] == i_write_index[q])))
      else $error("sq address: pipes %0d and %0d write entry %0d together", p, q, i_write_index[p]);
    end
  end

endmodule
