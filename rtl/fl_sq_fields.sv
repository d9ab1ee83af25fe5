// Store queue micro-op fields

module fl_sq_fields
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter  int DEPTH = SQ_DEPTH_DEFAULT,
    localparam int IDX_W = LSQ_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // Fields from the pipes
    input sq_update_t [PIPES-1:0] i_update,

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

  fields_t [PIPES-1:0] pipe_fields;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      pipe_fields[p].rob_id = i_update[p].rob_id;
      pipe_fields[p].op = i_update[p].op;
      pipe_fields[p].cls = i_update[p].cls;
      pipe_fields[p].bound = i_update[p].bound;
      pipe_fields[p].rd_valid = i_update[p].rd_valid;
      pipe_fields[p].prd = i_update[p].prd;
    end
  end

  // Pick the pipe that writes each entry
  // The fields are read only after the entry's first pass, so the pipes write them with the
  // address. Two pipes never write one entry in a cycle, so they are merged without priority.
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      write_entry[e]  = 1'b0;
      write_fields[e] = '0;
      for (int p = 0; p < PIPES; p++) begin
        if (i_update[p].valid && (i_update[p].index == IDX_W'(e))) begin
          write_entry[e] = 1'b1;
          write_fields[e] |= pipe_fields[p];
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

  // Check the writes and the read addresses
  for (genvar p = 0; p < PIPES; p++) begin : g_write_check
    for (genvar q = p + 1; q < PIPES; q++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n) !(i_update[p].valid && i_update[q].valid &&
          (i_update[p].index == i_update[q].index)))
      else $error("sq fields: pipes %0d and %0d write entry %0d together", p, q, i_update[p].index);
    end
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(i_retry_index) < DEPTH) && (int'(i_done_index) < DEPTH))
  else $error("sq fields: read beyond depth %0d", DEPTH);

endmodule
