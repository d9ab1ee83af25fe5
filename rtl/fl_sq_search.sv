// Store queue search

module fl_sq_search
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter int DEPTH = SQ_DEPTH_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Load address in T, and the entries it is compared with
    input probe_t                              i_probe,
    input lsq_id_t                             i_head,
    input logic       [DEPTH-1:0]              i_searchable,
    input logic       [DEPTH-1:0][HALVES-1:0]  i_accepted,
    input footprint_t [DEPTH-1:0]              i_footprint,

    // Youngest overlapping older store in S
    output logic   [DEPTH-1:0] o_select,
    output lanes_t             o_lanes,
    output logic               o_conflict
);

  typedef logic [LSQ_IDX_W-1:0] index_t;

  // Compare every older store with both halves of the load
  lanes_t [DEPTH-1:0] overlap;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      overlap[e] = '0;
      for (int g = 0; g < HALVES; g++) begin
        for (int h = 0; h < HALVES; h++) begin
          if ((g == 0 || i_footprint[e].split) && (h == 0 || i_probe.footprint.split) &&
              !i_accepted[e][g] && (i_footprint[e].dword[g] == i_probe.footprint.dword[h])) begin
            overlap[e] |= i_footprint[e].lanes[g] & i_probe.footprint.lanes[h];
          end
        end
      end
      if (!(i_probe.valid && i_searchable[e] && in_window(index_t'(e), i_head, i_probe.bound))) begin
        overlap[e] = '0;
      end
    end
  end

  lanes_t [DEPTH-1:0] overlap_r;
  index_t             bound_r;

  always_ff @(posedge clk) begin
    overlap_r <= overlap;
    bound_r   <= i_probe.bound.index;
    if (!rst_n) begin
      overlap_r <= '0;
    end
  end

  // Pick the youngest hit
  // Every hit is older than the load, so the youngest is the highest index below the bound,
  // or failing that the highest index of the part that wrapped.
  logic [DEPTH-1:0] hit_low;
  logic [DEPTH-1:0] hit_high;
  logic [DEPTH-1:0] last_low;
  logic [DEPTH-1:0] last_high;

  always_comb begin
    logic seen_low;
    logic seen_high;
    for (int e = 0; e < DEPTH; e++) begin
      hit_low[e]  = (|overlap_r[e]) && (index_t'(e) < bound_r);
      hit_high[e] = (|overlap_r[e]) && !(index_t'(e) < bound_r);
    end
    seen_low  = 1'b0;
    seen_high = 1'b0;
    for (int e = DEPTH - 1; e >= 0; e--) begin
      last_low[e]  = hit_low[e] && !seen_low;
      last_high[e] = hit_high[e] && !seen_high;
      seen_low     = seen_low || hit_low[e];
      seen_high    = seen_high || hit_high[e];
    end
    o_select = (|hit_low) ? last_low : last_high;
  end

  // Read the pick and merge all hits
  lanes_t covered;

  always_comb begin
    o_lanes = '0;
    covered = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (o_select[e]) begin
        o_lanes |= overlap_r[e];
      end
      covered |= overlap_r[e];
    end
    o_conflict = |(covered & ~o_lanes);
  end

  // Check the pick
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(o_select))
  else $error("sq search: more than one store picked");

endmodule
