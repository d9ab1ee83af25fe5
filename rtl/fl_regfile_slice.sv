// Register-file slice

module fl_regfile_slice
  import fl_pkg::*;
#(
    parameter int SUBSET_SIZE = SUBSET_SIZE_DEFAULT,
    parameter int WRITE_PORTS = RESULTS_PER_CLUSTER,
    parameter int READ_PORTS  = READ_LANES,
    parameter int WIDTH       = REGFILE_SLICE_W
) (
    input  logic                                   clk,
    input  logic [WRITE_PORTS-1:0]                 i_write_dest_valid,
    input  logic [WRITE_PORTS-1:0][PREG_IDX_W-1:0] i_write_dest_index,
    input  logic [WRITE_PORTS-1:0]                 i_write_valid,
    input  logic [WRITE_PORTS-1:0][PREG_IDX_W-1:0] i_write_index,
    input  logic [WRITE_PORTS-1:0][     WIDTH-1:0] i_write_data,
    input  logic [ READ_PORTS-1:0][PREG_IDX_W-1:0] i_read_index,
    output logic [ READ_PORTS-1:0][     WIDTH-1:0] o_read_data
);

  logic [WIDTH-1:0] row_value[SUBSET_SIZE];

  // Write rows in the high phase
  // The destinations arrive a cycle ahead of the data, so each row's gate samples its
  // enable in the low phase before the write cycle and opens the row at that cycle's
  // rising edge. The data from the result flops settle while the row is open, and the
  // row closes at mid-cycle, far from the next data.
  for (genvar r = 0; r < SUBSET_SIZE; r++) begin : g_row
    logic [WRITE_PORTS-1:0] dest_hit;
    logic [WRITE_PORTS-1:0] port_hit;
    logic                   row_clk;
    logic [      WIDTH-1:0] row_data;
    logic [      WIDTH-1:0] value;

    // Decode the row
    always_comb begin
      row_data = '0;
      for (int k = 0; k < WRITE_PORTS; k++) begin
        dest_hit[k] = i_write_dest_valid[k] && (i_write_dest_index[k] == PREG_IDX_W'(r));
        port_hit[k] = i_write_valid[k] && (i_write_index[k] == PREG_IDX_W'(r));
        row_data |= {WIDTH{port_hit[k]}} & i_write_data[k];
      end
    end

    fl_clock_gate u_gate (
        .clk     (clk),
        .i_enable(|dest_hit),
        .o_clk   (row_clk)
    );

    // Hold the row
    always_latch begin
      if (row_clk) begin
        value = row_data;
      end
    end

    assign row_value[r] = value;
  end

  // Read by index
  always_comb begin
    for (int p = 0; p < READ_PORTS; p++) begin
      o_read_data[p] = '0;
      if (int'(i_read_index[p]) < SUBSET_SIZE) begin
        o_read_data[p] = row_value[i_read_index[p]];
      end
    end
  end

endmodule
