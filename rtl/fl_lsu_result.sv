// Load result buffer of one cluster

module fl_lsu_result
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter cluster_t CLUSTER = '0,
    parameter int       ENTRIES = DC_LANES
) (
    input logic clk,
    input logic rst_n,

    // Load bytes of every lane, and the lanes this buffer took in the previous cycle
    input  arrival_t [DC_LANES-1:0] i_arrival,
    output logic     [DC_LANES-1:0] o_kept,
    output logic                    o_full,

    // Finished load for the load port (W)
    input  logic     i_hold,
    output arrival_t o_pick,

    input branch_bcast_t i_branch,
    input logic          i_flush
);

  localparam int ENTRY_W = $clog2(ENTRIES);

  logic     [ ENTRIES-1:0]              valid_r;
  logic     [ ENTRIES-1:0]              complete_r;
  arrival_t [ ENTRIES-1:0]              entry_r;
  logic     [ ENTRY_W-1:0]              next_r;

  logic     [ ENTRIES-1:0]              removed;
  logic     [DC_LANES-1:0]              mine;
  logic     [DC_LANES-1:0]              live;
  logic     [DC_LANES-1:0]              kept;
  logic     [DC_LANES-1:0]              kept_r;
  logic     [DC_LANES-1:0][ENTRIES-1:0] match;
  logic     [DC_LANES-1:0][ENTRIES-1:0] grant;
  logic     [ ENTRIES-1:0]              picked;

  assign o_full = &valid_r;

  // Remove the entries of killed loads
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      removed[e] = load_removed(entry_r[e].id, i_branch, i_flush);
    end
  end

  // Match each arrival with the entry of its load, else give it a free entry
  // An entry freed in this cycle is given out from the next one. The answer leaves out the
  // kill of this cycle, which is on a late path. A killed arrival still takes its entry, and
  // the entry is written empty.
  always_comb begin
    logic [ENTRIES-1:0] free;
    free = ~valid_r;
    for (int l = 0; l < DC_LANES; l++) begin
      mine[l] = i_arrival[l].valid && (i_arrival[l].prd.subset == CLUSTER);
      live[l] = !load_removed(i_arrival[l].id, i_branch, i_flush);
      for (int e = 0; e < ENTRIES; e++) begin
        match[l][e] = mine[l] && valid_r[e] && (entry_r[e].id.index == i_arrival[l].id.index);
      end
      grant[l] = '0;
      if (mine[l] && !i_arrival[l].discard && (match[l] == '0)) begin
        grant[l] = free & (~free + 1'b1);
        free &= ~grant[l];
      end
      kept[l] = mine[l] && (i_arrival[l].discard || (match[l] != '0) || (grant[l] != '0));
    end
  end

  // Register the answer for the LQ
  // The LQ applies a response's outcome in the next cycle, so the match and the grant end here
  // instead of on the LQ's entry flags.
  always_ff @(posedge clk) begin
    kept_r <= kept;
    if (!rst_n) begin
      kept_r <= '0;
    end
  end

  assign o_kept = kept_r;

  // Pick a finished entry, in turn from the one after the last pick
  // The entry number wraps at ENTRY_W bits, so ENTRIES must be a power of two.
  logic found;
  logic [ENTRY_W-1:0] pick_entry;

  always_comb begin
    found = 1'b0;
    pick_entry = '0;
    for (int k = ENTRIES - 1; k >= 0; k--) begin
      logic [ENTRY_W-1:0] e;
      e = next_r + ENTRY_W'(k);
      if (valid_r[e] && complete_r[e]) begin
        found = 1'b1;
        pick_entry = e;
      end
    end
    picked = '0;
    picked[pick_entry] = found && !i_hold;
    o_pick = entry_r[pick_entry];
    o_pick.valid = found && !i_hold;
  end

  // Write the arrivals and free the picked and removed entries
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (picked[e] || removed[e]) begin
        valid_r[e] <= 1'b0;
      end
      for (int l = 0; l < DC_LANES; l++) begin
        if (grant[l][e]) begin
          valid_r[e] <= live[l];
          complete_r[e] <= i_arrival[l].last;
          entry_r[e] <= i_arrival[l];
        end
        if (match[l][e] && live[l]) begin
          if (i_arrival[l].discard) begin
            valid_r[e] <= 1'b0;
          end
          complete_r[e] <= i_arrival[l].last;
          for (int b = 0; b < DC_BYTES; b++) begin
            if (i_arrival[l].lanes[b]) begin
              entry_r[e].data[b] <= i_arrival[l].data[b];
            end
          end
        end
      end
    end
    if (o_pick.valid) begin
      next_r <= pick_entry + 1'b1;
    end
    if (!rst_n) begin
      valid_r <= '0;
      complete_r <= '0;
      next_r <= '0;
    end
  end

  // Check the arrivals
  for (genvar l = 0; l < DC_LANES; l++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match[l]))
    else $error("lsu result %0d: lane %0d matches two entries", CLUSTER, l);
    for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
      assert property (@(posedge clk) disable iff (!rst_n) match[l][e] |-> !complete_r[e])
      else $error("lsu result %0d: lane %0d adds to finished entry %0d", CLUSTER, l, e);
    end
    for (genvar m = 0; m < l; m++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          mine[l] && mine[m] |-> i_arrival[l].id.index != i_arrival[m].id.index)
      else $error("lsu result %0d: lanes %0d and %0d carry one load", CLUSTER, m, l);
    end
  end
  if (ENTRIES != 2 ** ENTRY_W) begin : g_size_check
    $error("lsu result: %0d entries is not a power of two", ENTRIES);
  end
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(picked))
  else $error("lsu result %0d: two entries picked", CLUSTER);

endmodule
