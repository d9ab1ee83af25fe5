// ASAP7 fakeregfile simulation model

module fl_fakeregfile_model #(
    parameter  int DEPTH  = 32,
    parameter  int WIDTH  = 46,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] memory_r[DEPTH];

  // Write the bits whose mask bit is set
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory_r[waddr_in] <= (memory_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read a row, holding the output while ren_in is low
  // The macro does not define a read of the row being written at the same edge, so the model
  // returns unknown data there and a wrapper that needs the new data must forward it.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= memory_r[raddr_in];
      end
    end
  end

endmodule
