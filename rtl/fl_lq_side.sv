// Load queue retry and side-port records

module fl_lq_side
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter  int DEPTH = LQ_DEPTH_DEFAULT,
    localparam int IDX_W = LSQ_IDX_W
) (
    input lq_id_t i_head,

    // Load searched again and its fields
    input  logic                   i_retry_valid,
    input  logic       [IDX_W-1:0] i_retry_index,
    input  lq_fields_t             i_retry_fields,
    input  xlen_t                  i_retry_vaddr,
    input  footprint_t             i_retry_footprint,
    output pipe_op_t               o_retry,

    // Replay mark, else fault, and the entry whose fields the side port reads
    input  logic                  i_replay_valid,
    input  logic      [IDX_W-1:0] i_replay_index,
    input  logic                  i_fault_valid,
    input  logic      [IDX_W-1:0] i_fault_index,
    input  logic                  i_fault_replay,
    input  cause_t                i_fault_cause,
    input  logic      [DEPTH-1:0] i_fault_second,
    output logic      [IDX_W-1:0] o_side_index,
    input  rob_id_t               i_side_rob_id,
    input  xlen_t                 i_side_vaddr,
    output complete_t             o_replay,

    // Side port taken, as a replay mark or as a fault
    input  logic i_side_taken,
    output logic o_replay_taken,
    output logic o_fault_taken
);

  // Search a load again
  always_comb begin
    o_retry = '0;
    o_retry.valid = i_retry_valid;
    o_retry.from_queue = 1'b1;
    o_retry.cls = i_retry_fields.lr ? UC_LR : UC_LOAD;
    o_retry.op = i_retry_fields.lr ? OP_LR : OP_LOAD;
    o_retry.size = i_retry_fields.dest.size;
    o_retry.is_unsigned = i_retry_fields.dest.is_unsigned;
    o_retry.vaddr = i_retry_vaddr;
    o_retry.rd_valid = i_retry_fields.dest.rd_valid;
    o_retry.prd = i_retry_fields.dest.prd;
    o_retry.rob_id = i_retry_fields.dest.rob_id;
    o_retry.lq_id = entry_id(i_retry_index, i_head);
    o_retry.sq_id = i_retry_fields.bound;
    o_retry.footprint = i_retry_footprint;
  end

  // Send a replay mark, else a fault, on the side port
  // A cache error on the second part of a split load reports the first byte of that part.
  assign o_side_index = i_replay_valid ? i_replay_index : i_fault_index;

  always_comb begin
    o_replay = '0;
    o_replay.valid = i_replay_valid || i_fault_valid;
    o_replay.rob_id = i_side_rob_id;
    o_replay.replay = i_replay_valid || i_fault_replay;
    o_replay.exc_valid = !i_replay_valid;
    o_replay.exc_cause = i_fault_cause;
    o_replay.tval = i_side_vaddr;
    if (i_fault_second[i_fault_index]) begin
      o_replay.tval = {i_side_vaddr[XLEN-1:3] + 1'b1, 3'b000};
    end
  end

  assign o_replay_taken = i_side_taken && i_replay_valid;
  assign o_fault_taken  = i_side_taken && !i_replay_valid;

endmodule
