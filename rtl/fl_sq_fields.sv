// Store queue micro-op fields

module fl_sq_fields
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter  int DEPTH = SQ_DEPTH_DEFAULT,
    localparam int IDX_W = LSQ_IDX_W
) (
    input logic clk,

    // Fields from DS
    input logic                    i_dispatch_valid,
    input logic [RENAME_WIDTH-1:0] i_dispatch_slot_valid,
    input uop_t [RENAME_WIDTH-1:0] i_dispatch_uop,

    // Entry to translate again
    input  logic       [IDX_W-1:0] i_retry_index,
    output uop_class_e             o_retry_cls,
    output op_e                    o_retry_op,
    output rob_id_t                o_retry_rob_id,
    output logic                   o_retry_rd_valid,
    output preg_t                  o_retry_prd,
    output lq_id_t                 o_retry_bound,

    // Entry to complete
    input  logic    [IDX_W-1:0] i_done_index,
    output rob_id_t             o_done_rob_id
);

  typedef struct packed {
    rob_id_t    rob_id;
    op_e        op;
    uop_class_e cls;
    lq_id_t     bound;
    logic       rd_valid;
    preg_t      prd;
  } fields_t;

  fields_t [DEPTH-1:0] fields_r;
  logic    [DEPTH-1:0] write_entry;
  fields_t [DEPTH-1:0] write_fields;

  fields_t [RENAME_WIDTH-1:0] slot_fields;

  always_comb begin
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      slot_fields[s].rob_id = i_dispatch_uop[s].rob_id;
      slot_fields[s].op = i_dispatch_uop[s].op;
      slot_fields[s].cls = i_dispatch_uop[s].cls;
      slot_fields[s].bound = i_dispatch_uop[s].lq_id;
      slot_fields[s].rd_valid = i_dispatch_uop[s].rd_valid;
      slot_fields[s].prd = i_dispatch_uop[s].prd;
    end
  end

  // Pick the slot that writes each entry
  // Stores of one group take distinct entries, so the slots are merged without priority.
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      write_entry[e]  = 1'b0;
      write_fields[e] = '0;
      for (int s = 0; s < RENAME_WIDTH; s++) begin
        if (i_dispatch_valid && i_dispatch_slot_valid[s] &&
            (i_dispatch_uop[s].cls inside {UC_STORE, UC_AMO, UC_SC}) &&
            (i_dispatch_uop[s].sq_id.index == IDX_W'(e))) begin
          write_entry[e] = 1'b1;
          write_fields[e] |= slot_fields[s];
        end
      end
    end
  end

  // Write the entries
  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (write_entry[e]) begin
        fields_r[e] <= write_fields[e];
      end
    end
  end

  // Read the retry and completion entries
  always_comb begin
    o_retry_cls = fields_r[i_retry_index].cls;
    o_retry_op = fields_r[i_retry_index].op;
    o_retry_rob_id = fields_r[i_retry_index].rob_id;
    o_retry_rd_valid = fields_r[i_retry_index].rd_valid;
    o_retry_prd = fields_r[i_retry_index].prd;
    o_retry_bound = fields_r[i_retry_index].bound;
    o_done_rob_id = fields_r[i_done_index].rob_id;
  end

  // Check the read addresses
  assert property (@(posedge clk) (int'(i_retry_index) < DEPTH) && (int'(i_done_index) < DEPTH))
  else $error("sq fields: read beyond depth %0d", DEPTH);

endmodule
