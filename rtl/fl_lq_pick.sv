// Load queue resend and fault picks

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
    input logic   [DEPTH-1:0]             i_passed,
    input logic   [DEPTH-1:0]             i_fault,
    input logic   [DEPTH-1:0]             i_fault_second,
    input logic   [DEPTH-1:0][HALVES-1:0] i_need,
    input logic   [DEPTH-1:0][HALVES-1:0] i_sent,
    input logic   [DEPTH-1:0][HALVES-1:0] i_got,
    input logic   [DEPTH-1:0]             i_done,
    input lanes_t [DEPTH-1:0]             i_forward,

    // Entries not to resend in this cycle, and result buffers without room
    input logic [       DEPTH-1:0] i_resend_skip,
    input logic [NUM_CLUSTERS-1:0] i_result_full,

    // Oldest rejected or dropped request
    output logic             o_resend_valid,
    output logic [IDX_W-1:0] o_resend_index,
    output logic             o_resend_half,

    // Oldest faulting load
    output logic             o_fault_valid,
    output logic [IDX_W-1:0] o_fault_index
);

  typedef logic [IDX_W-1:0] index_t;

  // Pick the oldest rejected or dropped request to send again
  // A load whose result buffer is full waits, unless a part of it is already held there and
  // its response needs no room. The second part of a load that forwarded bytes waits for the
  // first, because a dropped first response must search again and nothing else may be
  // outstanding then.
  always_comb begin
    logic [2**IDX_W-1:0] unsent;
    index_t pick;
    unsent = '0;
    for (int e = 0; e < DEPTH; e++) begin
      unsent[e] = i_live[e] && i_passed[e] && (!i_fault[e] || i_fault_second[e]) &&
          (|(i_need[e] & ~i_sent[e])) && !i_resend_skip[e] && (!i_result_full[i_subset[e]] || (i_got[e] != '0)) &&
          !((i_forward[e] != '0) && i_need[e][0] && !i_got[e][0]);
    end
    o_resend_valid = first_from(unsent, i_head_index, pick);
    o_resend_index = pick;
    o_resend_half  = !(i_need[pick][0] && !i_sent[pick][0]);
  end

  // Pick the oldest faulting load for the side port
  // Hold a fault of the second part until the first part has answered, because an error on
  // the first part takes precedence for tval. The first part is still resent meanwhile.
  always_comb begin
    logic [2**IDX_W-1:0] faulting;
    index_t pick;
    faulting = '0;
    for (int e = 0; e < DEPTH; e++) begin
      faulting[e] = i_live[e] && !i_done[e] && i_fault[e] &&
          !(i_fault_second[e] && i_need[e][0] && !i_got[e][0]);
    end
    o_fault_valid = first_from(faulting, i_head_index, pick);
    o_fault_index = pick;
  end

endmodule
