// Store queue micro-op fields

module fl_sq_fields
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter  int DEPTH = SQ_DEPTH_DEFAULT,
    localparam int IDX_W = LSQ_IDX_W
) (
    input logic clk,

    // Fields from DS, and addresses from the pipes
    input logic                    i_dispatch_valid,
    input logic [RENAME_WIDTH-1:0] i_dispatch_slot_valid,
    input uop_t [RENAME_WIDTH-1:0] i_dispatch_uop,
    input sq_update_t [PIPES-1:0] i_update,

    // Drain window
    input  logic [DRAIN_WIDTH-1:0][IDX_W-1:0] i_window_index,
    output logic [DRAIN_WIDTH-1:0][      2:0] o_window_offset,

    // Entry to translate again
    input  logic       [IDX_W-1:0] i_retry_index,
    output uop_class_e             o_retry_cls,
    output op_e                    o_retry_op,
    output rob_id_t                o_retry_rob_id,
    output logic                   o_retry_rd_valid,
    output preg_t                  o_retry_prd,
    output lq_id_t                 o_retry_bound,
    output xlen_t                  o_retry_vaddr,

    // Entry to complete
    input  logic    [IDX_W-1:0] i_done_index,
    output rob_id_t             o_done_rob_id,
    output xlen_t               o_done_vaddr
);

  rob_id_t    [DEPTH-1:0] rob_id_r;
  op_e        [DEPTH-1:0] op_r;
  uop_class_e [DEPTH-1:0] cls_r;
  lq_id_t     [DEPTH-1:0] bound_r;
  logic       [DEPTH-1:0] rd_valid_r;
  preg_t      [DEPTH-1:0] prd_r;
  xlen_t      [DEPTH-1:0] vaddr_r;

  // Write the entries
  always_ff @(posedge clk) begin
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      if (i_dispatch_valid && i_dispatch_slot_valid[s] &&
          (i_dispatch_uop[s].cls inside {UC_STORE, UC_AMO, UC_SC})) begin
        rob_id_r[i_dispatch_uop[s].sq_id.index] <= i_dispatch_uop[s].rob_id;
        cls_r[i_dispatch_uop[s].sq_id.index] <= i_dispatch_uop[s].cls;
        op_r[i_dispatch_uop[s].sq_id.index] <= i_dispatch_uop[s].op;
        bound_r[i_dispatch_uop[s].sq_id.index] <= i_dispatch_uop[s].lq_id;
        rd_valid_r[i_dispatch_uop[s].sq_id.index] <= i_dispatch_uop[s].rd_valid;
        prd_r[i_dispatch_uop[s].sq_id.index] <= i_dispatch_uop[s].prd;
      end
    end
    for (int p = 0; p < PIPES; p++) begin
      if (i_update[p].valid) begin
        vaddr_r[i_update[p].index] <= i_update[p].vaddr;
      end
    end
  end

  // Read the window, retry and completion entries
  always_comb begin
    for (int w = 0; w < DRAIN_WIDTH; w++) begin
      o_window_offset[w] = vaddr_r[i_window_index[w]][2:0];
    end
    o_retry_cls = cls_r[i_retry_index];
    o_retry_op = op_r[i_retry_index];
    o_retry_rob_id = rob_id_r[i_retry_index];
    o_retry_rd_valid = rd_valid_r[i_retry_index];
    o_retry_prd = prd_r[i_retry_index];
    o_retry_bound = bound_r[i_retry_index];
    o_retry_vaddr = vaddr_r[i_retry_index];
    o_done_rob_id = rob_id_r[i_done_index];
    o_done_vaddr = vaddr_r[i_done_index];
  end

  // Check the read addresses
  assert property (@(posedge clk) (int'(i_retry_index) < DEPTH) && (int'(i_done_index) < DEPTH))
  else $error("sq fields: read beyond depth %0d", DEPTH);

endmodule
