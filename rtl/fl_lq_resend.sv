// Load queue resend candidate

module fl_lq_resend
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter  int DEPTH = LQ_DEPTH_DEFAULT,
    localparam int IDX_W = LSQ_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // Entries left out of the pick
    input  logic [DEPTH-1:0]            i_accepted,
    input  logic [PIPES-1:0]            i_forward_sent,
    input  logic [PIPES-1:0][IDX_W-1:0] i_pass_index,
    output logic [DEPTH-1:0]            o_skip,

    // Picked entry and its fields
    input logic                   i_pick_valid,
    input logic       [IDX_W-1:0] i_pick_index,
    input logic                   i_pick_half,
    input footprint_t             i_footprint,
    input logic       [      2:0] i_offset,
    input lanes_t                 i_forward,
    input load_dest_t             i_dest,
    input lq_id_t                 i_head,

    // Registered candidate
    output resend_t          o_resend,
    output lanes_t           o_fill,
    output load_dest_t       o_dest,
    output logic       [2:0] o_offset,

    input branch_bcast_t i_branch,
    input logic          i_flush
);

  resend_t          resend_r;
  lanes_t           fill_r;
  load_dest_t       dest_r;
  logic       [2:0] offset_r;

  // Skip the entry on offer, the loads taken last cycle and those taken back
  // The status shows a request as sent only a cycle after it is taken, and the registered
  // candidate is offered a cycle after it is picked, so each of these would go out twice.
  always_comb begin
    o_skip = i_accepted;
    if (resend_r.valid) begin
      o_skip[resend_r.id.index] = 1'b1;
    end
    for (int p = 0; p < PIPES; p++) begin
      if (i_forward_sent[p]) begin
        o_skip[i_pass_index[p]] = 1'b1;
      end
    end
  end

  // Build the request of the picked half
  resend_t resend_nxt;
  lanes_t  fill_nxt;

  always_comb begin
    resend_nxt = '0;
    resend_nxt.valid = i_pick_valid &&
        !load_removed(entry_id(i_pick_index, i_head), i_branch, i_flush);
    resend_nxt.id = entry_id(i_pick_index, i_head);
    resend_nxt.half = i_pick_half;
    resend_nxt.req.op = DC_LOAD;
    resend_nxt.req.paddr = {i_footprint.dword[i_pick_half], i_pick_half ? 3'b000 : i_offset};
    resend_nxt.req.size = i_dest.size;
    resend_nxt.req.mask = i_footprint.lanes[i_pick_half];
    resend_nxt.req.amo = AMO_SWAP;
    fill_nxt = i_footprint.lanes[i_pick_half] & ~i_forward;
  end

  // Register the oldest rejected request for the next cycle
  always_ff @(posedge clk) begin
    resend_r <= resend_nxt;
    fill_r   <= fill_nxt;
    dest_r   <= i_dest;
    offset_r <= i_offset;
    if (!rst_n) begin
      resend_r.valid <= 1'b0;
    end
  end

  assign o_resend = resend_r;
  assign o_fill   = fill_r;
  assign o_dest   = dest_r;
  assign o_offset = offset_r;

endmodule
