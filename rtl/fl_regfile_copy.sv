// Register-file copy

module fl_regfile_copy
  import fl_pkg::*;
#(
    parameter int SUBSET_SIZE = SUBSET_SIZE_DEFAULT,
    parameter int WRITE_PORTS = RESULTS_PER_CLUSTER,
    parameter int READ_PORTS  = READ_LANES
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic  [WRITE_PORTS-1:0]                 i_write_dest_valid,
    input  logic  [WRITE_PORTS-1:0][PREG_IDX_W-1:0] i_write_dest_index,
    input  logic  [WRITE_PORTS-1:0]                 i_write_valid,
    input  logic  [WRITE_PORTS-1:0][PREG_IDX_W-1:0] i_write_index,
    input  xlen_t [WRITE_PORTS-1:0]                 i_write_data,
    input  logic  [ READ_PORTS-1:0][PREG_IDX_W-1:0] i_read_index,
    output xlen_t [ READ_PORTS-1:0]                 o_read_data
);

  localparam int SLICES = XLEN / REGFILE_SLICE_W;

  // Build the copy from bit slices
  // Every slice decodes its own rows, so that the copy holds only connections and each
  // slice is laid out alone.
  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    localparam int LOW = s * REGFILE_SLICE_W;

    logic [WRITE_PORTS-1:0][REGFILE_SLICE_W-1:0] write_data;
    logic [ READ_PORTS-1:0][REGFILE_SLICE_W-1:0] read_data;

    for (genvar k = 0; k < WRITE_PORTS; k++) begin : g_write
      assign write_data[k] = i_write_data[k][LOW+:REGFILE_SLICE_W];
    end

    for (genvar p = 0; p < READ_PORTS; p++) begin : g_read
      assign o_read_data[p][LOW+:REGFILE_SLICE_W] = read_data[p];
    end

    fl_regfile_slice #(
        .SUBSET_SIZE(SUBSET_SIZE),
        .WRITE_PORTS(WRITE_PORTS),
        .READ_PORTS (READ_PORTS),
        .WIDTH      (REGFILE_SLICE_W)
    ) u_slice (
        .clk               (clk),
        .i_write_dest_valid(i_write_dest_valid),
        .i_write_dest_index(i_write_dest_index),
        .i_write_valid     (i_write_valid),
        .i_write_index     (i_write_index),
        .i_write_data      (write_data),
        .i_read_index      (i_read_index),
        .o_read_data       (read_data)
    );
  end

  // Check the slice width
  if (XLEN % REGFILE_SLICE_W != 0) begin : g_width_check
    $error("fl_regfile_copy: XLEN is not a multiple of REGFILE_SLICE_W");
  end

  // Check destination indexes and collisions
  for (genvar k = 0; k < WRITE_PORTS; k++) begin : g_write_check
    assert property (@(posedge clk) disable iff (!rst_n)
        i_write_dest_valid[k] |-> int'(i_write_dest_index[k]) < SUBSET_SIZE)
    else $error("write port %0d destination %0d outside the copy", k, i_write_dest_index[k]);
    for (genvar m = k + 1; m < WRITE_PORTS; m++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          i_write_dest_valid[k] && i_write_dest_valid[m] |->
          i_write_dest_index[k] != i_write_dest_index[m])
      else $error("write ports %0d and %0d collide on row %0d", k, m, i_write_dest_index[k]);
    end

    // Check that every write found its row open
    assert property (@(posedge clk) disable iff (!rst_n) i_write_valid[k] |-> $past(
        i_write_dest_valid[k]
    ) && ($past(
        i_write_dest_index[k]
    ) == i_write_index[k]))
    else $error("write port %0d writes row %0d without its destination", k, i_write_index[k]);
  end

endmodule
