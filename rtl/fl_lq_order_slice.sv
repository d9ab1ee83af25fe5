// Load queue order compare slice

module fl_lq_order_slice
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter int ENTRIES = 16
) (
    // Check, with its compare side prepared
    input logic        i_valid,
    input lsq_id_t     i_bound,
    input check_side_t i_check,

    // Entries of this slice
    input lq_id_t     [ENTRIES-1:0] i_id,
    input logic       [ENTRIES-1:0] i_open,
    input logic       [ENTRIES-1:0] i_ready,
    input order_key_t [ENTRIES-1:0] i_key,

    // Open entries younger than the check, and those whose stored address overlaps it
    output logic [ENTRIES-1:0] o_younger,
    output logic [ENTRIES-1:0] o_hit
);

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      o_younger[e] = i_valid && i_open[e] && !before_bound(i_id[e], i_bound);
      o_hit[e] = i_ready[e] && order_overlap(entry_side(i_key[e]), i_check);
    end
  end

endmodule
