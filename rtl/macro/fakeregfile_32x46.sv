// ASAP7 fakeregfile_32x46 simulation model

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  logic [45:0] memory_r[32];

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
