// Load queue address slice

module fl_lq_address
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter  int DEPTH = LQ_DEPTH_DEFAULT,
    parameter  int WIDTH = XLEN,
    parameter  int READS = 1,
    localparam int IDX_W = LSQ_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // One write per pipe
    input logic [PIPES-1:0]            i_write_valid,
    input logic [PIPES-1:0][IDX_W-1:0] i_write_index,
    input logic [PIPES-1:0][WIDTH-1:0] i_write_data,

    // Every entry, for the order checks
    output logic [DEPTH-1:0][WIDTH-1:0] o_entry,

    // Reads of picked entries
    input  logic [READS-1:0][IDX_W-1:0] i_read_index,
    output logic [READS-1:0][WIDTH-1:0] o_read_data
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

  // Read the entries
  always_comb begin
    o_entry = entry_r;
    for (int r = 0; r < READS; r++) begin
      o_read_data[r] = entry_r[i_read_index[r]];
    end
  end

  // Check the writes
  for (genvar p = 0; p < PIPES; p++) begin : g_write_check
    for (genvar q = p + 1; q < PIPES; q++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n) !(i_write_valid[p] && i_write_valid[q] &&
          (i_write_index[p] == i_write_index[q])))
      else $error("lq address: pipes %0d and %0d write entry %0d together", p, q, i_write_index[p]);
    end
  end

endmodule
