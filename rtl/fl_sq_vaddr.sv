// Store queue virtual addresses

module fl_sq_vaddr
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter  int DEPTH = SQ_DEPTH_DEFAULT,
    localparam int IDX_W = LSQ_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // Addresses from the pipes
    input sq_update_t [PIPES-1:0] i_update,

    // Drain window, retry and completion reads
    input  logic  [DRAIN_WIDTH-1:0][IDX_W-1:0] i_window_index,
    output logic  [DRAIN_WIDTH-1:0][      2:0] o_window_offset,
    input  logic  [      IDX_W-1:0]            i_retry_index,
    output xlen_t                              o_retry_vaddr,
    input  logic  [      IDX_W-1:0]            i_done_index,
    output xlen_t                              o_done_vaddr
);

  xlen_t [DEPTH-1:0] vaddr_r;
  logic  [DEPTH-1:0] write_entry;
  xlen_t [DEPTH-1:0] write_vaddr;

  // Pick the pipe that writes each entry
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      write_entry[e] = 1'b0;
      write_vaddr[e] = '0;
      for (int p = 0; p < PIPES; p++) begin
        if (i_update[p].valid && (i_update[p].index == IDX_W'(e))) begin
          write_entry[e] = 1'b1;
          write_vaddr[e] |= i_update[p].vaddr;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (write_entry[e]) begin
        vaddr_r[e] <= write_vaddr[e];
      end
    end
  end

  // Read the window, retry and completion entries
  always_comb begin
    for (int w = 0; w < DRAIN_WIDTH; w++) begin
      o_window_offset[w] = vaddr_r[i_window_index[w]][2:0];
    end
    o_retry_vaddr = vaddr_r[i_retry_index];
    o_done_vaddr  = vaddr_r[i_done_index];
  end

  // Check the writes
  for (genvar p = 0; p < PIPES; p++) begin : g_write_check
    for (genvar q = p + 1; q < PIPES; q++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n) !(i_update[p].valid && i_update[q].valid &&
          (i_update[p].index == i_update[q].index)))
      else $error("sq vaddr: pipes %0d and %0d write entry %0d together", p, q, i_update[p].index);
    end
  end

endmodule
