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
    input probe_t                               i_probe,
    input lsq_id_t                              i_head,
    input logic         [DEPTH-1:0]             i_searchable,
    input logic         [DEPTH-1:0][HALVES-1:0] i_accepted,
    input logic         [DEPTH-1:0][PAGE_W-1:0] i_page,
    input logic         [DEPTH-1:0][PAGE_W-1:0] i_second_page,
    input page_offset_t [DEPTH-1:0]             i_offset,
    input logic         [DEPTH-1:0]             i_split,
    input logic         [DEPTH-1:0]             i_page_cross,
    input lanes_t       [DEPTH-1:0][HALVES-1:0] i_lanes,

    // Youngest overlapping older store in S
    output logic   [DEPTH-1:0] o_select,
    output lanes_t             o_lanes,
    output logic               o_conflict
);

  typedef logic [LSQ_IDX_W-1:0] index_t;
  typedef logic [PAGE_W-1:0] page_t;

  // Split the load into pages and offsets
  // The second half lies at the next offset, in the first page unless the load crosses one. The
  // same holds for every entry, so each entry compares its first page and its second page once.
  page_t        load_page;
  page_t        load_second_page;
  page_offset_t load_offset;
  page_offset_t load_offset_prev;
  page_offset_t load_offset_next;
  lanes_t       load_low;
  lanes_t       load_high;

  always_comb begin
    load_page = i_probe.footprint.dword[0][DWORD_W-1:PAGE_DWORD_W];
    load_second_page = i_probe.footprint.page_cross ?
        i_probe.footprint.dword[1][DWORD_W-1:PAGE_DWORD_W] : load_page;
    load_offset = i_probe.footprint.dword[0][PAGE_DWORD_W-1:0];
    load_offset_prev = load_offset - 1'b1;
    load_offset_next = load_offset + 1'b1;
    load_low = i_probe.footprint.lanes[0];
    load_high = i_probe.footprint.split ? i_probe.footprint.lanes[1] : '0;
  end

  // Compare every older store with the load
  // Offsets that match one step apart pair a second half with a first half. Such a pair lies in a
  // new page only when the access whose second half it is crosses one, so that access's second
  // page compare is used, and the first page compare otherwise.
  lanes_t [DEPTH-1:0] overlap;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      logic   page_match;
      logic   second_page_match;
      logic   same_offset;
      logic   entry_behind;
      logic   entry_ahead;
      lanes_t entry_low;
      lanes_t entry_high;

      page_match = i_page[e] == load_page;
      second_page_match = i_second_page[e] == load_second_page;
      same_offset = i_offset[e] == load_offset;
      entry_behind = i_offset[e] == load_offset_prev;
      entry_ahead = i_offset[e] == load_offset_next;
      entry_low = i_accepted[e][0] ? '0 : i_lanes[e][0];
      entry_high = (i_accepted[e][1] || !i_split[e]) ? '0 : i_lanes[e][1];

      overlap[e] = '0;
      if (page_match && same_offset) begin
        overlap[e] |= entry_low & load_low;
      end
      if (second_page_match && same_offset) begin
        overlap[e] |= entry_high & load_high;
      end
      if ((i_page_cross[e] ? second_page_match : page_match) && entry_behind) begin
        overlap[e] |= entry_high & load_low;
      end
      if ((i_probe.footprint.page_cross ? second_page_match : page_match) && entry_ahead) begin
        overlap[e] |= entry_low & load_high;
      end
      if (!(i_probe.valid && i_searchable[e] && in_window(
              index_t'(e), i_head, i_probe.bound
          ))) begin
        overlap[e] = '0;
      end
    end
  end

  // Pick the youngest hit
  // Every hit is older than the load, so the youngest is the highest index below the bound,
  // or failing that the highest index of the part that wrapped. The pick is made in T and
  // registered, because in S it would sit ahead of the pipe's cache request, on the path into
  // the lane choice and the drain window. The S stage only reads the picked entry.
  logic [DEPTH-1:0] hit_low;
  logic [DEPTH-1:0] hit_high;
  logic [DEPTH-1:0] last_low;
  logic [DEPTH-1:0] last_high;
  logic [DEPTH-1:0] select;

  always_comb begin
    logic seen_low;
    logic seen_high;
    for (int e = 0; e < DEPTH; e++) begin
      hit_low[e]  = (|overlap[e]) && (index_t'(e) < i_probe.bound.index);
      hit_high[e] = (|overlap[e]) && !(index_t'(e) < i_probe.bound.index);
    end
    seen_low  = 1'b0;
    seen_high = 1'b0;
    for (int e = DEPTH - 1; e >= 0; e--) begin
      last_low[e]  = hit_low[e] && !seen_low;
      last_high[e] = hit_high[e] && !seen_high;
      seen_low     = seen_low || hit_low[e];
      seen_high    = seen_high || hit_high[e];
    end
    select = (|hit_low) ? last_low : last_high;
  end

  // Merge the lanes of the pick and of all hits
  lanes_t lanes;
  lanes_t covered;
  logic   conflict;

  always_comb begin
    lanes   = '0;
    covered = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (select[e]) begin
        lanes |= overlap[e];
      end
      covered |= overlap[e];
    end
    conflict = |(covered & ~lanes);
  end

  // Hand the pick to S
  logic   [DEPTH-1:0] select_r;
  lanes_t             lanes_r;
  logic               conflict_r;

  always_ff @(posedge clk) begin
    select_r   <= select;
    lanes_r    <= lanes;
    conflict_r <= conflict;
    if (!rst_n) begin
      select_r   <= '0;
      lanes_r    <= '0;
      conflict_r <= 1'b0;
    end
  end

  assign o_select   = select_r;
  assign o_lanes    = lanes_r;
  assign o_conflict = conflict_r;

  // Check the pick
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(o_select))
  else $error("sq search: more than one store picked");

endmodule
