// One-read one-write RAM

module fl_ram_1r1w #(
    parameter  int DEPTH      = 32,
    parameter  int WIDTH      = 32,
    parameter  int ARRAY_BITS = DEPTH * WIDTH,
    localparam int ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1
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

  // An instance that is one bank of a larger array passes the whole array's size in ARRAY_BITS,
  // because the choice between flops and macros is made for the array, not for each bank.
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACRO = ARRAY_BITS > FLOP_LIMIT_BITS;

  // Macro shapes, smallest first, with their Liberty areas in thousandths of a square micron
  localparam int SHAPES = 3;
  localparam int SHAPE_W = $clog2(SHAPES);
  localparam int SHAPE_DEPTH[SHAPES] = '{32, 64, 128};
  localparam int SHAPE_WIDTH[SHAPES] = '{46, 64, 64};
  localparam int SHAPE_AREA[SHAPES] = '{82413, 229324, 275188};

  // Pick the shape whose tiling of this array has the least area
  function automatic int tiling_area(logic [SHAPE_W-1:0] shape);
    return ((DEPTH + SHAPE_DEPTH[shape] - 1) / SHAPE_DEPTH[shape]) *
        ((WIDTH + SHAPE_WIDTH[shape] - 1) / SHAPE_WIDTH[shape]) * SHAPE_AREA[shape];
  endfunction

  function automatic int best_shape();
    logic [SHAPE_W-1:0] best;
    best = 0;
    for (int shape = 1; shape < SHAPES; shape++) begin
      if (tiling_area(SHAPE_W'(shape)) < tiling_area(best)) begin
        best = SHAPE_W'(shape);
      end
    end
    return int'(best);
  endfunction

  if (!USE_MACRO) begin : g_flops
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

  end else begin : g_macros
    localparam int SHAPE = best_shape();
    localparam int MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
    localparam int MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int TILE_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int TILE_COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int TILE_ROW_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam int PADDED_W = TILE_COLUMNS * MACRO_WIDTH;
    localparam int FULL_ADDR_W = TILE_ROW_W + MACRO_ADDR_W;

    typedef logic [TILE_ROW_W-1:0] tile_row_t;
    typedef logic [MACRO_ADDR_W-1:0] macro_address_t;

    // Split each address into a row of macros and a row inside the macro
    logic [FULL_ADDR_W-1:0] write_address;
    logic [FULL_ADDR_W-1:0] read_address;
    tile_row_t write_tile;
    tile_row_t read_tile;
    logic [PADDED_W-1:0] write_padded;

    assign write_address = FULL_ADDR_W'(i_write_address);
    assign read_address = FULL_ADDR_W'(i_read_address);
    assign write_tile = TILE_ROWS > 1 ? tile_row_t'(write_address >> MACRO_ADDR_W) : '0;
    assign read_tile = TILE_ROWS > 1 ? tile_row_t'(read_address >> MACRO_ADDR_W) : '0;
    assign write_padded = PADDED_W'(i_write_data);

    // Tile the macros
    logic [TILE_ROWS-1:0][PADDED_W-1:0] tile_read_data;

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      logic write_enable;
      logic read_enable;

      assign write_enable = i_write_enable && (write_tile == tile_row_t'(row));
      assign read_enable  = i_read_enable && (read_tile == tile_row_t'(row));

      for (genvar column = 0; column < TILE_COLUMNS; column++) begin : g_column
        localparam int LOW = column * MACRO_WIDTH;

        if (SHAPE == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (read_enable),
              .raddr_in (macro_address_t'(read_address)),
              .rdata_out(tile_read_data[row][LOW+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (write_enable),
              .waddr_in (macro_address_t'(write_address)),
              .wdata_in (write_padded[LOW+:MACRO_WIDTH]),
              .wmask_in ('1)
          );
        end else if (SHAPE == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (read_enable),
              .raddr_in (macro_address_t'(read_address)),
              .rdata_out(tile_read_data[row][LOW+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (write_enable),
              .waddr_in (macro_address_t'(write_address)),
              .wdata_in (write_padded[LOW+:MACRO_WIDTH]),
              .wmask_in ('1)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (read_enable),
              .raddr_in (macro_address_t'(read_address)),
              .rdata_out(tile_read_data[row][LOW+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (write_enable),
              .waddr_in (macro_address_t'(write_address)),
              .wdata_in (write_padded[LOW+:MACRO_WIDTH]),
              .wmask_in ('1)
          );
        end
      end
    end

    // Keep the written data for a read of the same row at the same edge
    // The macro leaves that read undefined, so the wrapper forwards the data from its own flops.
    logic collision;
    tile_row_t read_tile_r;
    logic forward_r;
    logic [WIDTH-1:0] forward_data_r;

    assign collision = i_read_enable && i_write_enable && (i_write_address == i_read_address);

    always_ff @(posedge clk) begin
      if (i_read_enable) begin
        read_tile_r <= read_tile;
        forward_r   <= collision;
      end
    end

    always_ff @(posedge clk) begin
      if (collision) begin
        forward_data_r <= i_write_data;
      end
    end

    // Select the read data
    logic [PADDED_W-1:0] macro_read_data;

    assign macro_read_data = tile_read_data[read_tile_r];
    assign o_read_data = forward_r ? forward_data_r : macro_read_data[WIDTH-1:0];
  end

  // Addresses within the array
  assert property (@(posedge clk) !i_write_enable || (int'(i_write_address) < DEPTH))
  else $error("fl_ram_1r1w: write address %0d beyond depth %0d", i_write_address, DEPTH);

  assert property (@(posedge clk) !i_read_enable || (int'(i_read_address) < DEPTH))
  else $error("fl_ram_1r1w: read address %0d beyond depth %0d", i_read_address, DEPTH);

endmodule
