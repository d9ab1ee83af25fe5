// Load queue order-check keys

module fl_lq_keys
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter int DEPTH = LQ_DEPTH_DEFAULT
) (
    // Entries and their footprints
    input logic       [DEPTH-1:0]             i_live,
    input logic       [DEPTH-1:0]             i_lr,
    input logic       [DEPTH-1:0]             i_passed,
    input logic       [DEPTH-1:0][HALVES-1:0] i_sent,
    input footprint_t [DEPTH-1:0]             i_footprint,

    // Pipe passes, store addresses in S, and loads taken in the previous cycle
    input lq_update_t [   PIPES-1:0] i_update,
    input probe_t     [   PIPES-1:0] i_store_check,
    input accept_t    [DC_LANES-1:0] i_accepted,

    // Keys and checks
    output logic         [   DEPTH-1:0] o_accepted,
    output logic         [   DEPTH-1:0] o_open,
    output logic         [   DEPTH-1:0] o_load_ready,
    output order_key_t   [   DEPTH-1:0] o_entry_key,
    output order_key_t   [   PIPES-1:0] o_update_key,
    output order_check_t [   PIPES-1:0] o_store_check,
    output order_check_t [DC_LANES-1:0] o_load_check,

    // Marks of every check, merged
    input  logic [   PIPES-1:0][DEPTH-1:0] i_store_mark,
    input  logic [DC_LANES-1:0][DEPTH-1:0] i_load_mark,
    output logic [   DEPTH-1:0]            o_mark
);

  // Decode the loads taken in the previous cycle
  always_comb begin
    o_accepted = '0;
    for (int l = 0; l < DC_LANES; l++) begin
      if (i_accepted[l].valid) begin
        o_accepted[i_accepted[l].id.index] = 1'b1;
      end
    end
  end

  // Build the compare keys
  // A load check leaves out the loads whose first request was taken in the same cycle,
  // because they read the same memory. A load with an earlier half already taken, or whose
  // resend is taken in the check's own cycle, is still marked.
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      o_entry_key[e]  = order_key(i_footprint[e]);
      o_load_ready[e] = i_passed[e] && !(o_accepted[e] && (i_sent[e] == '0));
    end
    o_open = i_live & ~i_lr;
    for (int p = 0; p < PIPES; p++) begin
      o_store_check[p].valid = i_store_check[p].valid;
      o_store_check[p].bound = i_store_check[p].bound;
      o_store_check[p].key = order_key(i_store_check[p].footprint);
      o_update_key[p] = order_key(i_update[p].footprint);
    end
    for (int l = 0; l < DC_LANES; l++) begin
      o_load_check[l] = '0;
      o_load_check[l].valid = i_accepted[l].valid;
      o_load_check[l].bound = lsq_advance(i_accepted[l].id, count_t'(1), DEPTH);
      o_load_check[l].key.dword = i_accepted[l].dword;
      o_load_check[l].key.lanes[0] = i_accepted[l].lanes;
    end
  end

  // Merge the marks
  always_comb begin
    o_mark = '0;
    for (int p = 0; p < PIPES; p++) begin
      o_mark |= i_store_mark[p];
    end
    for (int l = 0; l < DC_LANES; l++) begin
      o_mark |= i_load_mark[l];
    end
  end

endmodule
