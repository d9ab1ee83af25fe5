// Store queue

module fl_sq
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter int DEPTH = SQ_DEPTH_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Allocation in R and fields from DS
    output sq_id_t                        o_tail,
    output lsq_count_t                    o_free,
    input  logic                          i_alloc_valid,
    input  count_t                        i_alloc_count,
    input  logic                          i_dispatch_valid,
    input  logic       [RENAME_WIDTH-1:0] i_dispatch_slot_valid,
    input  uop_t       [RENAME_WIDTH-1:0] i_dispatch_uop,

    // Translated addresses and data from the pipes, and the data parts of AMO and SC
    input sq_update_t [PIPES-1:0] i_update,
    input pipe_op_t   [PIPES-1:0] i_stdata,

    // Load searches in T, answered in S
    input  probe_t   [PIPES-1:0] i_probe,
    output forward_t [PIPES-1:0] o_forward,

    // Store drain, oldest first
    output resend_t [DRAIN_WIDTH-1:0] o_drain,
    input  logic    [DRAIN_WIDTH-1:0] i_drain_accept,
    output logic                      o_drain_force,

    // Atomic address part sent and answered
    output xlen_t                o_atomic_data,
    input  logic                 i_atomic_accept,
    input  logic [LSQ_IDX_W-1:0] i_atomic_index,

    // Cache responses
    input owned_resp_t [DC_LANES-1:0] i_resp,

    // Retranslation and completion
    output pipe_op_t  o_retry,
    input  logic      i_retry_taken,
    output complete_t o_done,
    input  logic      i_done_taken,

    // Commit and status
    input  count_t i_commit_count,
    output logic   o_store_drained,
    output logic   o_event,

    input branch_bcast_t i_branch,
    input logic          i_flush
);

  localparam int IDX_W = LSQ_IDX_W;

  typedef logic [IDX_W-1:0] index_t;

  // Entry fields
  logic       [      DEPTH-1:0]             atomic_r;
  mem_size_e  [      DEPTH-1:0]             size_r;
  footprint_t [      DEPTH-1:0]             footprint;

  // Entry state
  logic       [      DEPTH-1:0]             addr_valid_r;
  logic       [      DEPTH-1:0]             retry_r;
  logic       [      DEPTH-1:0]             done_pending_r;
  logic       [      DEPTH-1:0]             stdata_pending_r;
  rob_id_t    [      DEPTH-1:0]             stdata_rob_r;
  logic       [      DEPTH-1:0]             fault_r;
  cause_t     [      DEPTH-1:0]             cause_r;
  logic       [      DEPTH-1:0][HALVES-1:0] accepted_r;
  logic       [      DEPTH-1:0][HALVES-1:0] written_r;

  // Pointers
  sq_id_t                                   head;
  sq_id_t                                   commit_r;
  sq_id_t                                   tail;
  sq_id_t                                   drain_r;
  lsq_count_t                               free_count;
  logic       [DRAIN_AGE_W-1:0]             drain_age_r;

  sq_id_t                                   commit_nxt;
  count_t                                   head_step;
  sq_id_t                                   drain_nxt;

  logic       [      DEPTH-1:0]             live;
  logic       [      DEPTH-1:0]             allocate;
  sq_id_t     [      DEPTH-1:0]             id;

  fl_lsu_ring #(
      .DEPTH(DEPTH)
  ) u_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_alloc_valid(i_alloc_valid),
      .i_alloc_count(i_alloc_count),
      .i_head_step  (head_step),
      .i_kill       (i_branch.kill),
      .i_kill_tail  (i_branch.sq_tail),
      .i_flush      (i_flush),
      .i_flush_tail (commit_nxt),
      .o_head       (head),
      .o_tail       (tail),
      .o_free       (free_count),
      .o_id         (id),
      .o_live       (live),
      .o_allocate   (allocate)
  );

  // Reads that refill the drain window, from the entry behind it
  sq_id_t                     fill_r;
  sq_id_t   [DRAIN_WIDTH-1:0] window_id;
  index_t   [DRAIN_WIDTH-1:0] window_index;

  // Delay the data parts of AMO and SC to the cycle their pipe has no address write
  // The slot behind a data part in its pipe is always empty, so each pipe then writes at most one
  // entry of the data array per cycle.
  pipe_op_t [PIPES-1:0] stdata_r;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      stdata_r[p] <= i_stdata[p];
      stdata_r[p].valid <= i_stdata[p].valid && !i_flush && !(i_branch.kill && !before_bound(
          entry_id(i_stdata[p].sq_id.index, head), i_branch.sq_tail
      ));
    end
    if (!rst_n) begin
      for (int p = 0; p < PIPES; p++) begin
        stdata_r[p].valid <= 1'b0;
      end
    end
  end

  // Addresses and micro-op fields
  footprint_t [DRAIN_WIDTH-1:0] window_footprint;
  logic [DRAIN_WIDTH-1:0][2:0] window_offset;
  index_t retry_index;
  index_t done_index;
  footprint_t retry_footprint;
  xlen_t retry_vaddr;
  xlen_t done_vaddr;
  uop_class_e retry_cls;
  op_e retry_op;
  rob_id_t retry_rob_id;
  logic retry_rd_valid;
  preg_t retry_prd;
  lq_id_t retry_bound;
  rob_id_t done_rob_id;

  // Keep two pages and the low address bits of each entry
  // An entry not yet translated whole, or one that faulted, keeps its virtual page number in the
  // second page and the top bits, because a retry translates it again and a fault reports it.
  // A translated entry keeps the page of its second doubleword there instead.
  localparam int ADDRESS_W = PAGE_DWORD_W + 3;
  localparam int TOP_W = XLEN - PAGE_W - ADDRESS_W;
  localparam int LOW_W = TOP_W + ADDRESS_W;

  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [LOW_W-1:0] low_t;
  typedef logic [ADDRESS_W-1:0] page_address_t;

  logic [DEPTH-1:0][HALVES-1:0] have_r;
  logic [PIPES-1:0] address_write_valid;
  logic [PIPES-1:0][IDX_W-1:0] address_write_index;
  page_t [PIPES-1:0] page_write;
  page_t [PIPES-1:0] second_write;
  low_t [PIPES-1:0] low_write;
  page_t [DEPTH-1:0] entry_page;
  page_t [DEPTH-1:0] entry_second;
  page_address_t [DEPTH-1:0] entry_low;
  page_t [DRAIN_WIDTH-1:0] window_page;
  page_t [DRAIN_WIDTH-1:0] window_second;
  page_address_t [DRAIN_WIDTH-1:0] window_low;
  page_t [0:0] retry_page;
  page_t [1:0] read_second;
  low_t [1:0] read_low;
  index_t [1:0] read_index;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      address_write_valid[p] = i_update[p].valid;
      address_write_index[p] = i_update[p].index;
      page_write[p] = i_update[p].footprint.dword[0][DWORD_W-1:PAGE_DWORD_W];
      second_write[p] = i_update[p].vaddr[ADDRESS_W+:PAGE_W];
      if (i_update[p].pass == PASS_DONE) begin
        second_write[p] = i_update[p].footprint.dword[1][DWORD_W-1:PAGE_DWORD_W];
      end
      low_write[p] = {i_update[p].vaddr[XLEN-1-:TOP_W], i_update[p].vaddr[ADDRESS_W-1:0]};
    end
    read_index[0] = retry_index;
    read_index[1] = done_index;
  end

  fl_sq_address #(
      .DEPTH(DEPTH),
      .WIDTH(PAGE_W),
      .READS(1)
  ) u_page (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_write_valid (address_write_valid),
      .i_write_index (address_write_index),
      .i_write_data  (page_write),
      .o_entry       (entry_page),
      .i_window_index(window_index),
      .o_window      (window_page),
      .i_read_index  (read_index[0]),
      .o_read        (retry_page)
  );

  fl_sq_address #(
      .DEPTH(DEPTH),
      .WIDTH(PAGE_W),
      .READS(2)
  ) u_second (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_write_valid (address_write_valid),
      .i_write_index (address_write_index),
      .i_write_data  (second_write),
      .o_entry       (entry_second),
      .i_window_index(window_index),
      .o_window      (window_second),
      .i_read_index  (read_index),
      .o_read        (read_second)
  );

  fl_sq_address #(
      .DEPTH(DEPTH),
      .WIDTH(LOW_W),
      .READS(2),
      .SHARED_W(ADDRESS_W)
  ) u_low (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_write_valid (address_write_valid),
      .i_write_index (address_write_index),
      .i_write_data  (low_write),
      .o_entry       (entry_low),
      .i_window_index(window_index),
      .o_window      (window_low),
      .i_read_index  (read_index),
      .o_read        (read_low)
  );

  // Rebuild the footprints from the pages, the offset and the size
  // The lanes, split and page crossing follow from the low address bits and the size, as in the
  // pipe, so they are not stored.
  function automatic footprint_t rebuild(page_t page, page_t second, page_address_t address,
                                         mem_size_e size);
    footprint_t   result;
    page_offset_t offset;
    offset = address[ADDRESS_W-1:3];
    result = access_footprint(xlen_t'(address), size);
    result.dword[0] = {page, offset};
    result.dword[1] = {second, page_offset_t'(offset + 1'b1)};
    return result;
  endfunction

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      footprint[e] = rebuild(entry_page[e], entry_second[e], entry_low[e], size_r[e]);
      footprint[e].have = have_r[e];
    end
    for (int w = 0; w < DRAIN_WIDTH; w++) begin
      window_footprint[w] =
          rebuild(window_page[w], window_second[w], window_low[w], size_r[window_index[w]]);
      window_footprint[w].have = have_r[window_index[w]];
      window_offset[w] = window_low[w][2:0];
    end
    retry_footprint =
        rebuild(retry_page[0], read_second[0], read_low[0][ADDRESS_W-1:0], size_r[retry_index]);
    retry_footprint.have = have_r[retry_index];
    retry_vaddr = {read_low[0][LOW_W-1-:TOP_W], read_second[0], read_low[0][ADDRESS_W-1:0]};
    done_vaddr = {read_low[1][LOW_W-1-:TOP_W], read_second[1], read_low[1][ADDRESS_W-1:0]};
  end

  fl_sq_fields #(
      .DEPTH(DEPTH)
  ) u_fields (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_update        (i_update),
      .i_retry_index   (retry_index),
      .o_retry_cls     (retry_cls),
      .o_retry_op      (retry_op),
      .o_retry_rob_id  (retry_rob_id),
      .o_retry_rd_valid(retry_rd_valid),
      .o_retry_prd     (retry_prd),
      .o_retry_bound   (retry_bound),
      .i_done_index    (done_index),
      .o_done_rob_id   (done_rob_id)
  );

  // Search for loads
  logic [DEPTH-1:0] searchable;
  logic [PIPES-1:0][DEPTH-1:0] forward_select;
  lanes_t [PIPES-1:0] forward_lanes;
  logic [PIPES-1:0] forward_conflict;
  xlen_t [PIPES-1:0] forward_data;
  page_offset_t [DEPTH-1:0] search_offset;
  logic [DEPTH-1:0] search_split;
  logic [DEPTH-1:0] search_cross;
  lanes_t [DEPTH-1:0][HALVES-1:0] search_lanes;

  always_comb begin
    searchable = live & addr_valid_r;
    for (int e = 0; e < DEPTH; e++) begin
      search_offset[e] = footprint[e].dword[0][PAGE_DWORD_W-1:0];
      search_split[e]  = footprint[e].split;
      search_cross[e]  = footprint[e].page_cross;
      search_lanes[e]  = footprint[e].lanes;
    end
  end

  for (genvar p = 0; p < PIPES; p++) begin : g_search
    fl_sq_search #(
        .DEPTH(DEPTH)
    ) u_search (
        .clk          (clk),
        .rst_n        (rst_n),
        .i_probe      (i_probe[p]),
        .i_head       (head),
        .i_searchable (searchable),
        .i_accepted   (accepted_r),
        .i_page       (entry_page),
        .i_second_page(entry_second),
        .i_offset     (search_offset),
        .i_split      (search_split),
        .i_page_cross (search_cross),
        .i_lanes      (search_lanes),
        .o_select     (forward_select[p]),
        .o_lanes      (forward_lanes[p]),
        .o_conflict   (forward_conflict[p])
    );
  end

  // Store data
  logic [PIPES-1:0] data_write_valid;
  logic [PIPES-1:0][IDX_W-1:0] data_write_index;
  xlen_t [PIPES-1:0] data_write;
  xlen_t [DRAIN_WIDTH-1:0] drain_data;

  // Write a store's data on its first pass only
  // A retried store goes through the pipe again without its data, so the later pass must not
  // write over it.
  logic [DEPTH-1:0] data_written_r;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      data_write_valid[p] = (i_update[p].valid && !i_update[p].atomic &&
          !data_written_r[i_update[p].index]) || stdata_r[p].valid;
      data_write_index[p] = stdata_r[p].valid ? stdata_r[p].sq_id.index : i_update[p].index;
      data_write[p] = stdata_r[p].valid ? stdata_r[p].data : i_update[p].data;
    end
  end

  // Slice the data array into words
  localparam int SLICES = 2;
  localparam int SLICE_W = XLEN / SLICES;

  for (genvar k = 0; k < SLICES; k++) begin : g_slice
    logic [PIPES-1:0][SLICE_W-1:0] slice_write;
    logic [PIPES-1:0][SLICE_W-1:0] slice_forward;
    logic [DRAIN_WIDTH-1:0][SLICE_W-1:0] slice_drain;

    fl_sq_data #(
        .DEPTH(DEPTH),
        .WIDTH(SLICE_W)
    ) u_data (
        .clk             (clk),
        .rst_n           (rst_n),
        .i_write_valid   (data_write_valid),
        .i_write_index   (data_write_index),
        .i_write_data    (slice_write),
        .i_forward_select(forward_select),
        .o_forward_data  (slice_forward),
        .i_drain_index   (window_index),
        .o_drain_data    (slice_drain)
    );

    for (genvar p = 0; p < PIPES; p++) begin : g_pipe
      assign slice_write[p] = data_write[p][k*SLICE_W+:SLICE_W];
      assign forward_data[p][k*SLICE_W+:SLICE_W] = slice_forward[p];
    end
    for (genvar w = 0; w < DRAIN_WIDTH; w++) begin : g_window
      assign drain_data[w][k*SLICE_W+:SLICE_W] = slice_drain[w];
    end
  end

  // Answer each search
  // An AMO or SC has no data until the cache has performed it, so a load that picks one waits.
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      o_forward[p].lanes = forward_lanes[p];
      o_forward[p].data = forward_data[p];
      o_forward[p].wait_store = forward_conflict[p] || |(forward_select[p] & atomic_r);
    end
  end

  // Pass the atomic's data through a data part written in this cycle
  // The window is empty once no committed store is left, so the first read is at the drain
  // pointer, which holds the atomic. The LSU registers this value before it sends the atomic.
  always_comb begin
    o_atomic_data = drain_data[0];
    for (int p = 0; p < PIPES; p++) begin
      if (stdata_r[p].valid && (stdata_r[p].sq_id.index == window_index[0])) begin
        o_atomic_data = stdata_r[p].data;
      end
    end
  end

  // Drain window
  // The oldest committed stores that the cache has not fully taken sit in four slots, and
  // their offers to the lanes are registered. The next window is built from the slots that
  // stay and the entries read behind them, with this cycle's accepts applied, so a store
  // taken now is never offered again and the window refills without a gap.
  localparam int DRAIN_SLOT_W = $clog2(DRAIN_WIDTH);
  localparam int SOURCES = 2 * DRAIN_WIDTH;

  typedef logic [DRAIN_SLOT_W:0] slot_count_t;

  drain_slot_t [DRAIN_WIDTH-1:0] slot_r;
  slot_count_t slot_count_r;
  resend_t [DRAIN_WIDTH-1:0] offer_r;
  logic [DRAIN_WIDTH-1:0][DRAIN_SLOT_W-1:0] offer_slot_r;

  assign o_drain = offer_r;

  // Compare one half of an older store with both halves of a younger one
  function automatic logic half_overlap(dword_t dword, lanes_t lanes,
                                        dword_t [HALVES-1:0] younger_dword,
                                        lanes_t [HALVES-1:0] younger_lanes, logic younger_split);
    logic hit;
    hit = 1'b0;
    for (int h = 0; h < HALVES; h++) begin
      if ((h == 0 || younger_split) && (dword == younger_dword[h]) &&
          (|(lanes & younger_lanes[h]))) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // Read the entries behind the window
  drain_slot_t [DRAIN_WIDTH-1:0] fill;

  always_comb begin
    for (int w = 0; w < DRAIN_WIDTH; w++) begin
      window_id[w] = lsq_advance(fill_r, count_t'(w), DEPTH);
      window_index[w] = window_id[w].index;
    end
  end

  always_comb begin
    for (int w = 0; w < DRAIN_WIDTH; w++) begin
      fill[w].id = window_id[w];
      fill[w].open[0] = !atomic_r[window_index[w]];
      fill[w].open[1] = !atomic_r[window_index[w]] && window_footprint[w].split;
      fill[w].footprint = window_footprint[w];
      fill[w].offset = window_offset[w];
      fill[w].size = size_r[window_index[w]];
      fill[w].data = drain_data[w];
    end
  end

  // Line up the slots and the reads behind them, and compare each with the three that follow
  // None of this waits for the lanes' ready.
  drain_slot_t [SOURCES-1:0] source;
  logic [SOURCES-1:0] source_valid;
  logic [SOURCES-1:0][DRAIN_WIDTH-1:1][HALVES-1:0] source_overlap;
  lsq_count_t ahead;

  always_comb begin
    int younger;
    ahead = lsq_distance(drain_r, commit_nxt, DEPTH);
    for (int k = 0; k < SOURCES; k++) begin
      source[k] = '0;
      source_valid[k] = LSQ_COUNT_W'(k) < ahead;
      for (int j = 0; j < DRAIN_WIDTH; j++) begin
        if ((k == j) && (slot_count_t'(j) < slot_count_r)) begin
          source[k] = slot_r[j];
        end
        if ((k >= j) && (slot_count_t'(k - j) == slot_count_r)) begin
          source[k] = fill[j];
        end
      end
    end
    for (int k = 0; k < SOURCES; k++) begin
      for (int d = 1; d < DRAIN_WIDTH; d++) begin
        for (int g = 0; g < HALVES; g++) begin
          younger = (k + d < SOURCES) ? k + d : k;
          source_overlap[k][d][g] = (k + d < SOURCES) && half_overlap(
            source[k].footprint.dword[g],
            source[k].footprint.lanes[g],
            source[younger].footprint.dword,
            source[younger].footprint.lanes,
            source[younger].footprint.split
          );
        end
      end
    end
  end

  // Apply the accepts, step past the finished slots and shift the window
  logic [DRAIN_WIDTH-1:0] slot_accept;
  logic [DRAIN_WIDTH-1:0][HALVES-1:0] slot_open;
  logic [SOURCES-1:0][HALVES-1:0] source_open;
  count_t drain_step;
  drain_slot_t [DRAIN_WIDTH-1:0] slot_nxt;
  logic [DRAIN_WIDTH-1:0] slot_valid_nxt;
  logic [DRAIN_WIDTH-1:0][DRAIN_WIDTH-1:0][HALVES-1:0] pair_overlap;
  slot_count_t slot_count_nxt;
  sq_id_t fill_nxt;

  always_comb begin
    logic counting;
    slot_accept = '0;
    for (int k = 0; k < DRAIN_WIDTH; k++) begin
      if (offer_r[k].valid && i_drain_accept[k]) begin
        slot_accept[offer_slot_r[k]] = 1'b1;
      end
    end

    // Count the leading slots with no half left
    counting   = 1'b1;
    drain_step = '0;
    for (int w = 0; w < DRAIN_WIDTH; w++) begin
      slot_open[w] = slot_r[w].open;
      if (slot_accept[w]) begin
        slot_open[w][!slot_r[w].open[0]] = 1'b0;
      end
      if (counting && (slot_count_t'(w) < slot_count_r) && (slot_open[w] == '0)) begin
        drain_step = drain_step + 1'b1;
      end else begin
        counting = 1'b0;
      end
    end
    drain_nxt = lsq_advance(drain_r, drain_step, DEPTH);

    for (int k = 0; k < SOURCES; k++) begin
      source_open[k] = source[k].open;
      for (int j = 0; j < DRAIN_WIDTH; j++) begin
        if ((k == j) && (slot_count_t'(j) < slot_count_r)) begin
          source_open[k] = slot_open[j];
        end
      end
    end

    // Shift by the step
    slot_nxt = '0;
    slot_valid_nxt = '0;
    pair_overlap = '0;
    for (int s = 0; s <= DRAIN_WIDTH; s++) begin
      if (drain_step == count_t'(s)) begin
        for (int w = 0; w < DRAIN_WIDTH; w++) begin
          slot_nxt[w] = source[w+s];
          slot_nxt[w].open = source_open[w+s];
          slot_valid_nxt[w] = source_valid[w+s];
          for (int v = 0; v < w; v++) begin
            pair_overlap[v][w] = source_overlap[v+s][w-v];
          end
        end
      end
    end

    slot_count_nxt = '0;
    for (int w = 0; w < DRAIN_WIDTH; w++) begin
      slot_count_nxt = slot_count_nxt + slot_count_t'(slot_valid_nxt[w]);
    end
    fill_nxt = lsq_advance(drain_nxt, count_t'(slot_count_nxt), DEPTH);
  end

  // Offer the open slots, oldest first
  // A younger store is held back while an older slot still has an open half on a shared
  // byte, because a lane can reject the older one and take the younger.
  resend_t [DRAIN_WIDTH-1:0] offer_nxt;
  logic [DRAIN_WIDTH-1:0][DRAIN_SLOT_W-1:0] offer_slot_nxt;

  always_comb begin
    logic [DRAIN_WIDTH-1:0] slot_offer;
    logic half;
    int offers;
    for (int w = 0; w < DRAIN_WIDTH; w++) begin
      slot_offer[w] = slot_valid_nxt[w] && (slot_nxt[w].open != '0);
      for (int v = 0; v < w; v++) begin
        if (|(slot_nxt[v].open & pair_overlap[v][w])) begin
          slot_offer[w] = 1'b0;
        end
      end
    end

    half = 1'b0;
    offers = 0;
    offer_nxt = '0;
    offer_slot_nxt = '0;
    for (int w = 0; w < DRAIN_WIDTH; w++) begin
      if (slot_offer[w]) begin
        half = !slot_nxt[w].open[0];
        offer_slot_nxt[offers] = w[DRAIN_SLOT_W-1:0];
        offer_nxt[offers].valid = 1'b1;
        offer_nxt[offers].id = slot_nxt[w].id;
        offer_nxt[offers].half = half;
        offer_nxt[offers].req.op = DC_STORE;
        offer_nxt[offers].req.paddr = {
          slot_nxt[w].footprint.dword[half], half ? 3'b000 : slot_nxt[w].offset
        };
        offer_nxt[offers].req.size = slot_nxt[w].size;
        offer_nxt[offers].req.mask = slot_nxt[w].footprint.lanes[half];
        offer_nxt[offers].req.data = slot_nxt[w].data;
        offer_nxt[offers].req.amo = AMO_SWAP;
        offers++;
      end
    end
  end

  always_ff @(posedge clk) begin
    slot_r <= slot_nxt;
    offer_r <= offer_nxt;
    offer_slot_r <= offer_slot_nxt;
    slot_count_r <= slot_count_nxt;
    fill_r <= fill_nxt;
    if (!rst_n) begin
      slot_count_r <= '0;
      fill_r <= '0;
      for (int k = 0; k < DRAIN_WIDTH; k++) begin
        offer_r[k].valid <= 1'b0;
      end
    end
  end

  // Force a lane for a store passed over too long or a queue half full
  assign o_drain_force = o_drain[0].valid &&
      ((drain_age_r >= DRAIN_AGE_W'(DRAIN_AGE)) || (DEPTH - int'(free_count) >= DEPTH / 2));

  // Free written stores from the head, up to one per lane each cycle
  always_comb begin
    logic       counting;
    index_t     position;
    lsq_count_t waiting;
    counting  = 1'b1;
    waiting   = lsq_distance(head, commit_r, DEPTH);
    head_step = '0;
    for (int k = 0; k < DRAIN_WIDTH; k++) begin
      position = lsq_advance(head, count_t'(k), DEPTH).index;
      if (counting && (LSQ_COUNT_W'(k) < waiting) && written_r[position][0] &&
          (written_r[position][1] || !footprint[position].split)) begin
        head_step = head_step + 1'b1;
      end else begin
        counting = 1'b0;
      end
    end
  end

  // Move the commit and drain pointers
  always_comb begin
    commit_nxt = lsq_advance(commit_r, i_commit_count, DEPTH);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_r <= '0;
      drain_r <= '0;
      drain_age_r <= '0;
    end else begin
      commit_r <= commit_nxt;
      drain_r  <= drain_nxt;
      if (!o_drain[0].valid || i_drain_accept[0]) begin
        drain_age_r <= '0;
      end else if (drain_age_r < DRAIN_AGE_W'(DRAIN_AGE)) begin
        drain_age_r <= drain_age_r + 1'b1;
      end
    end
  end

  assign o_tail = tail;
  assign o_free = free_count;
  // Count a store in its commit record as not drained, because commit_r takes it only a cycle
  // later and a FENCE, SFENCE.VMA or atomic behind it at the ROB head must wait for it
  assign o_store_drained = (head == commit_r) && (i_commit_count == '0);
  assign o_event = (|i_drain_accept) || i_atomic_accept;

  // Hold back store completions for a cycle
  // The store marks younger loads in the stage after its address is written, and the marks
  // must reach the ROB no later than the store's own completion.
  logic   [PIPES-1:0] done_delay_r;
  index_t [PIPES-1:0] done_delay_index_r;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      done_delay_r[p] <= i_update[p].valid && !i_update[p].atomic &&
          (i_update[p].pass inside {PASS_DONE, PASS_FAULT}) && !i_flush &&
          !(i_branch.kill && !before_bound(
          entry_id(i_update[p].index, head), i_branch.sq_tail
      ));
      done_delay_index_r[p] <= i_update[p].index;
    end
    if (!rst_n) begin
      done_delay_r <= '0;
    end
  end

  // Pick an entry to translate again and a completion to send
  logic   retry_found;
  logic   done_found;

  always_comb begin
    retry_index = '0;
    retry_found = 1'b0;
    done_index  = '0;
    done_found  = 1'b0;
    for (int e = DEPTH - 1; e >= 0; e--) begin
      if (live[e] && retry_r[e]) begin
        retry_index = index_t'(e);
        retry_found = 1'b1;
      end
      if (live[e] && (done_pending_r[e] || stdata_pending_r[e])) begin
        done_index = index_t'(e);
        done_found = 1'b1;
      end
    end

    o_retry = '0;
    o_retry.valid = retry_found;
    o_retry.from_queue = 1'b1;
    o_retry.cls = retry_cls;
    o_retry.op = retry_op;
    o_retry.size = size_r[retry_index];
    o_retry.vaddr = retry_vaddr;
    o_retry.rob_id = retry_rob_id;
    o_retry.rd_valid = retry_rd_valid;
    o_retry.prd = retry_prd;
    o_retry.lq_id = retry_bound;
    o_retry.sq_id = id[retry_index];
    o_retry.footprint = retry_footprint;

    // Send the data part's completion ahead of the address part's
    o_done = '0;
    o_done.valid = done_found;
    o_done.rob_id = stdata_pending_r[done_index] ? stdata_rob_r[done_index] : done_rob_id;
    o_done.exc_valid = fault_r[done_index] && !stdata_pending_r[done_index];
    o_done.exc_cause = cause_r[done_index];
    o_done.tval = done_vaddr;
  end

  // Write the entries
  always_ff @(posedge clk) begin
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      if (i_dispatch_valid && i_dispatch_slot_valid[s] &&
          (i_dispatch_uop[s].cls inside {UC_STORE, UC_AMO, UC_SC})) begin
        atomic_r[i_dispatch_uop[s].sq_id.index] <= i_dispatch_uop[s].cls != UC_STORE;
        size_r[i_dispatch_uop[s].sq_id.index] <= i_dispatch_uop[s].mem_size;
      end
    end
    for (int p = 0; p < PIPES; p++) begin
      if (stdata_r[p].valid) begin
        stdata_rob_r[stdata_r[p].sq_id.index] <= stdata_r[p].rob_id;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      if (i_update[p].valid) begin
        have_r[i_update[p].index] <= i_update[p].footprint.have;
        data_written_r[i_update[p].index] <= !i_update[p].atomic;
        unique case (i_update[p].pass)
          PASS_DONE: addr_valid_r[i_update[p].index] <= 1'b1;
          PASS_FAULT: begin
            fault_r[i_update[p].index] <= 1'b1;
            cause_r[i_update[p].index] <= i_update[p].cause;
          end
          default:   retry_r[i_update[p].index] <= 1'b1;
        endcase
      end
    end
    for (int p = 0; p < PIPES; p++) begin
      if (done_delay_r[p]) begin
        done_pending_r[done_delay_index_r[p]] <= 1'b1;
      end
    end
    if (i_retry_taken) begin
      retry_r[retry_index] <= 1'b0;
    end
    for (int p = 0; p < PIPES; p++) begin
      if (stdata_r[p].valid) begin
        stdata_pending_r[stdata_r[p].sq_id.index] <= 1'b1;
      end
    end
    if (i_done_taken && stdata_pending_r[done_index]) begin
      stdata_pending_r[done_index] <= 1'b0;
    end else if (i_done_taken) begin
      done_pending_r[done_index] <= 1'b0;
    end
    for (int k = 0; k < DRAIN_WIDTH; k++) begin
      if (o_drain[k].valid && i_drain_accept[k]) begin
        accepted_r[o_drain[k].id.index][o_drain[k].half] <= 1'b1;
      end
    end
    if (i_atomic_accept) begin
      accepted_r[i_atomic_index][0] <= 1'b1;
    end
    for (int l = 0; l < DC_LANES; l++) begin
      if (i_resp[l].valid && i_resp[l].store) begin
        written_r[i_resp[l].index][i_resp[l].half] <= 1'b1;
      end
    end

    // Clear new entries last, over any stale update of the entry they replace
    for (int e = 0; e < DEPTH; e++) begin
      if (allocate[e]) begin
        addr_valid_r[e] <= 1'b0;
        retry_r[e] <= 1'b0;
        done_pending_r[e] <= 1'b0;
        stdata_pending_r[e] <= 1'b0;
        fault_r[e] <= 1'b0;
        accepted_r[e] <= '0;
        written_r[e] <= '0;
        have_r[e] <= '0;
        data_written_r[e] <= 1'b0;
      end
    end
    if (!rst_n) begin
      addr_valid_r <= '0;
      retry_r <= '0;
      done_pending_r <= '0;
      stdata_pending_r <= '0;
      accepted_r <= '0;
      written_r <= '0;
      data_written_r <= '0;
    end
  end

  // Check the pointers and handshakes
  assert property (@(posedge clk) disable iff (!rst_n) lsq_distance(
      head, commit_r, DEPTH
  ) <= lsq_distance(
      head, tail, DEPTH
  ))
  else $error("sq: commit pointer outside the queue");
  assert property (@(posedge clk) disable iff (!rst_n) LSQ_COUNT_W'(i_commit_count) <= lsq_distance(
      commit_r, tail, DEPTH
  ))
  else $error("sq: commit of a store that was not allocated");
  assert property (@(posedge clk) disable iff (!rst_n) lsq_distance(
      head, drain_r, DEPTH
  ) <= lsq_distance(
      head, commit_r, DEPTH
  ))
  else $error("sq: drain pointer outside the committed stores");
  assert property (@(posedge clk) disable iff (!rst_n) fill_r == lsq_advance(
      drain_r, count_t'(slot_count_r), DEPTH
  ))
  else $error("sq: drain window refill pointer out of step");
  for (genvar w = 0; w < DRAIN_WIDTH; w++) begin : g_slot_check
    assert property (@(posedge clk) disable iff (!rst_n) (slot_count_t'(w) < slot_count_r) |->
        (slot_r[w].id == lsq_advance(
        drain_r, count_t'(w), DEPTH
    )) && ((slot_r[w].open & accepted_r[slot_r[w].id.index]) == '0))
    else $error("sq: drain slot %0d does not match entry %0d", w, slot_r[w].id.index);
  end
  for (genvar k = 1; k < DRAIN_WIDTH; k++) begin : g_drain_check
    assert property (@(posedge clk) disable iff (!rst_n) o_drain[k].valid |-> o_drain[k-1].valid)
    else $error("sq: drain offer %0d without offer %0d", k, k - 1);
  end
  for (genvar k = 0; k < DRAIN_WIDTH; k++) begin : g_accept_check
    assert property (@(posedge clk) disable iff (!rst_n) i_drain_accept[k] |-> o_drain[k].valid)
    else $error("sq: drain offer %0d accepted without being made", k);
  end
  for (genvar p = 0; p < PIPES; p++) begin : g_stdata_check
    assert property (@(posedge clk) disable iff (!rst_n) !(stdata_r[p].valid && i_update[p].valid))
    else $error("sq: pipe %0d writes a data part and an address in one cycle", p);
    assert property (@(posedge clk) disable iff (!rst_n)
        stdata_r[p].valid |-> live[stdata_r[p].sq_id.index])
    else $error("sq: pipe %0d writes a data part into entry %0d, which is not allocated", p,
                stdata_r[p].sq_id.index);
    assert property (@(posedge clk) disable iff (!rst_n)
        stdata_r[p].valid |-> atomic_r[stdata_r[p].sq_id.index])
    else $error("sq: pipe %0d writes a data part into entry %0d, which holds no AMO or SC", p,
                stdata_r[p].sq_id.index);
  end
  for (genvar p = 0; p < PIPES; p++) begin : g_offset_check
    assert property (@(posedge clk) disable iff (!rst_n)
        i_update[p].valid && (i_update[p].pass == PASS_DONE) |->
        i_update[p].footprint.dword[0][PAGE_DWORD_W-1:0] == i_update[p].vaddr[ADDRESS_W-1:3])
    else $error("sq: pipe %0d translated entry %0d to another page offset", p, i_update[p].index);
    assert property (@(posedge clk) disable iff (!rst_n)
        i_update[p].valid && (i_update[p].pass == PASS_DONE) && !i_update[p].footprint.page_cross |->
        i_update[p].footprint.dword[1][DWORD_W-1:PAGE_DWORD_W] ==
        i_update[p].footprint.dword[0][DWORD_W-1:PAGE_DWORD_W])
    else
      $error("sq: pipe %0d gave entry %0d two pages without a page crossing", p, i_update[p].index);
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      i_atomic_accept |-> i_atomic_index == drain_r.index)
  else $error("sq: atomic sent from entry %0d while the drain pointer is elsewhere", i_atomic_index);
  assert property (@(posedge clk) disable iff (!rst_n) i_retry_taken |-> o_retry.valid)
  else $error("sq: retry taken with none offered");
  assert property (@(posedge clk) disable iff (!rst_n) i_done_taken |-> o_done.valid)
  else $error("sq: completion taken with none offered");
  for (genvar l = 0; l < DC_LANES; l++) begin : g_resp_check
    assert property (@(posedge clk) disable iff (!rst_n) i_resp[l].valid && i_resp[l].store |->
        accepted_r[i_resp[l].index][i_resp[l].half] && !written_r[i_resp[l].index][i_resp[l].half])
    else
      $error(
          "sq: response for entry %0d half %0d that is not outstanding",
          i_resp[l].index,
          i_resp[l].half
      );
  end

endmodule
