// One-read one-write RAM

module fl_ram_1r1w #(
    parameter  int DEPTH  = 32,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              i_write_enable,
    input  logic [ADDR_W-1:0] i_write_address,
    input  logic [ WIDTH-1:0] i_write_data,
    input  logic              i_read_enable,
    input  logic [ADDR_W-1:0] i_read_address,
    output logic [ WIDTH-1:0] o_read_data
);

  // Synchronous read: the row addressed at an edge with i_read_enable is on o_read_data in the next
  // cycle and holds until the next read. A read of the row written at that same edge returns the new data.

  logic [WIDTH-1:0] memory_r   [DEPTH];
  logic [WIDTH-1:0] read_data_r;

  // Write port
  always_ff @(posedge clk) begin
    if (i_write_enable) begin
      memory_r[i_write_address] <= i_write_data;
    end
  end

  // Read port, write-first
  always_ff @(posedge clk) begin
    if (i_read_enable) begin
      if (i_write_enable && (i_write_address == i_read_address)) begin
        read_data_r <= i_write_data;
      end else begin
        read_data_r <= memory_r[i_read_address];
      end
    end
  end

  assign o_read_data = read_data_r;

  // Addresses within the array
  assert property (@(posedge clk) !i_write_enable || (int'(i_write_address) < DEPTH))
  else $error("fl_ram_1r1w: write address %0d beyond depth %0d", i_write_address, DEPTH);

  assert property (@(posedge clk) !i_read_enable || (int'(i_read_address) < DEPTH))
  else $error("fl_ram_1r1w: read address %0d beyond depth %0d", i_read_address, DEPTH);

endmodule
