// Load queue resend and result picks

module fl_lq_pick
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter  int DEPTH = LQ_DEPTH_DEFAULT,
    localparam int IDX_W = LSQ_IDX_W
) (
    input logic     [IDX_W-1:0] i_head_index,
    input logic     [DEPTH-1:0] i_live,
    input cluster_t [DEPTH-1:0] i_subset,

    // Entry status
    input logic [DEPTH-1:0]             i_passed,
    input logic [DEPTH-1:0]             i_fault,
    input logic [DEPTH-1:0]             i_fault_second,
    input logic [DEPTH-1:0][HALVES-1:0] i_need,
    input logic [DEPTH-1:0][HALVES-1:0] i_sent,
    input logic [DEPTH-1:0][HALVES-1:0] i_got,
    input logic [DEPTH-1:0]             i_done,

    // Entries not to resend in this cycle, and clusters whose loads wait
    input logic [       DEPTH-1:0] i_resend_skip,
    input logic [NUM_CLUSTERS-1:0] i_resend_block,

    // Oldest rejected request
    output logic             o_resend_valid,
    output logic [IDX_W-1:0] o_resend_index,
    output logic             o_resend_half,

    // Finished load of each cluster
    input  logic [NUM_CLUSTERS-1:0]            i_pick_block,
    output logic [NUM_CLUSTERS-1:0]            o_pick_valid,
    output logic [NUM_CLUSTERS-1:0][IDX_W-1:0] o_pick_index
);

  typedef logic [IDX_W-1:0] index_t;

  // Pick the oldest rejected request to send again
  always_comb begin
    logic [2**IDX_W-1:0] unsent;
    index_t pick;
    unsent = '0;
    for (int e = 0; e < DEPTH; e++) begin
      unsent[e] = i_live[e] && i_passed[e] && (!i_fault[e] || i_fault_second[e]) &&
          (|(i_need[e] & ~i_sent[e])) && !i_resend_skip[e] && !i_resend_block[i_subset[e]];
    end
    o_resend_valid = first_from(unsent, i_head_index, pick);
    o_resend_index = pick;
    o_resend_half  = !(i_need[pick][0] && !i_sent[pick][0]);
  end

  // Pick a finished load for each cluster
  // Hold a fault of the second part until the first part has answered, because an error on
  // the first part takes precedence for tval. The first part is still resent meanwhile.
  logic [DEPTH-1:0] finished;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      finished[e] = i_live[e] && !i_done[e] &&
          ((i_fault[e] && !(i_fault_second[e] && i_need[e][0] && !i_got[e][0])) ||
           (i_passed[e] && ((i_need[e] & ~i_got[e]) == '0)));
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      logic found;
      found = 1'b0;
      o_pick_index[c] = '0;
      for (int e = DEPTH - 1; e >= 0; e--) begin
        if (finished[e] && (i_subset[e] == cluster_t'(c))) begin
          found = 1'b1;
          o_pick_index[c] = index_t'(e);
        end
      end
      o_pick_valid[c] = found && !i_pick_block[c];
    end
  end

endmodule
