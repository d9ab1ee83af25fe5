// Store queue footprints

module fl_sq_footprint
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter int DEPTH = SQ_DEPTH_DEFAULT,
    localparam int IDX_W = LSQ_IDX_W,
    localparam int ADDRESS_W = PAGE_DWORD_W + 3,
    localparam int TOP_W = XLEN - PAGE_W - ADDRESS_W,
    localparam int LOW_W = TOP_W + ADDRESS_W
) (
    input logic clk,
    input logic rst_n,

    // Addresses from the pipes, and the entries they belong to
    input sq_update_t [PIPES-1:0] i_update,
    input logic       [DEPTH-1:0] i_allocate,

    // Writes of the address slices
    output logic [PIPES-1:0][PAGE_W-1:0] o_page_write,
    output logic [PIPES-1:0][PAGE_W-1:0] o_second_write,
    output logic [PIPES-1:0][ LOW_W-1:0] o_low_write,

    // Every entry, for the searches and the head
    input  logic         [DEPTH-1:0][ADDRESS_W-1:0] i_entry_low,
    input  mem_size_e    [DEPTH-1:0]                i_size,
    output page_offset_t [DEPTH-1:0]                o_offset,
    output logic         [DEPTH-1:0]                o_split,
    output logic         [DEPTH-1:0]                o_page_cross,
    output lanes_t       [DEPTH-1:0][   HALVES-1:0] o_lanes,

    // Drain window
    input  logic       [DRAIN_WIDTH-1:0][    IDX_W-1:0] i_window_index,
    input  logic       [DRAIN_WIDTH-1:0][   PAGE_W-1:0] i_window_page,
    input  logic       [DRAIN_WIDTH-1:0][   PAGE_W-1:0] i_window_second,
    input  logic       [DRAIN_WIDTH-1:0][ADDRESS_W-1:0] i_window_low,
    input  mem_size_e  [DRAIN_WIDTH-1:0]                i_window_size,
    output footprint_t [DRAIN_WIDTH-1:0]                o_window_footprint,
    output logic       [DRAIN_WIDTH-1:0][          2:0] o_window_offset,

    // Entry to translate again and entry to complete
    input  logic       [ IDX_W-1:0] i_retry_index,
    input  logic       [PAGE_W-1:0] i_retry_page,
    input  logic       [PAGE_W-1:0] i_retry_second,
    input  logic       [ LOW_W-1:0] i_retry_low,
    input  mem_size_e               i_retry_size,
    output footprint_t              o_retry_footprint,
    output xlen_t                   o_retry_vaddr,
    input  logic       [PAGE_W-1:0] i_done_second,
    input  logic       [ LOW_W-1:0] i_done_low,
    output xlen_t                   o_done_vaddr
);

  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [LOW_W-1:0] low_t;
  typedef logic [ADDRESS_W-1:0] page_address_t;

  logic [DEPTH-1:0][HALVES-1:0] have_r;
  page_t [PIPES-1:0] page_write;
  page_t [PIPES-1:0] second_write;
  low_t [PIPES-1:0] low_write;

  // Split each address into two pages and the low bits
  // An entry not yet translated whole, or one that faulted, keeps its virtual page number in the
  // second page and the top bits, because a retry translates it again and a fault reports it.
  // A translated entry keeps the page of its second doubleword there instead.
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      page_write[p]   = i_update[p].footprint.dword[0][DWORD_W-1:PAGE_DWORD_W];
      second_write[p] = i_update[p].vaddr[ADDRESS_W+:PAGE_W];
      if (i_update[p].pass == PASS_DONE) begin
        second_write[p] = i_update[p].footprint.dword[1][DWORD_W-1:PAGE_DWORD_W];
      end
      low_write[p] = {i_update[p].vaddr[XLEN-1-:TOP_W], i_update[p].vaddr[ADDRESS_W-1:0]};
    end
  end

  assign o_page_write   = page_write;
  assign o_second_write = second_write;
  assign o_low_write    = low_write;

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

  // Give the searches and the head only the offset, lanes and split of each entry
  // The doublewords of every entry are left out, because nothing reads them whole.
  /* verilator lint_off UNUSEDSIGNAL */
  footprint_t [DEPTH-1:0] entry_footprint;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      entry_footprint[e] = access_footprint(xlen_t'(i_entry_low[e]), i_size[e]);
      o_offset[e] = i_entry_low[e][ADDRESS_W-1:3];
      o_split[e] = entry_footprint[e].split;
      o_page_cross[e] = entry_footprint[e].page_cross;
      o_lanes[e] = entry_footprint[e].lanes;
    end
  end

  // Rebuild the window, retry and completion reads
  always_comb begin
    for (int w = 0; w < DRAIN_WIDTH; w++) begin
      o_window_footprint[w] =
          rebuild(i_window_page[w], i_window_second[w], i_window_low[w], i_window_size[w]);
      o_window_footprint[w].have = have_r[i_window_index[w]];
      o_window_offset[w] = i_window_low[w][2:0];
    end
    o_retry_footprint =
        rebuild(i_retry_page, i_retry_second, i_retry_low[ADDRESS_W-1:0], i_retry_size);
    o_retry_footprint.have = have_r[i_retry_index];
    o_retry_vaddr = {i_retry_low[LOW_W-1-:TOP_W], i_retry_second, i_retry_low[ADDRESS_W-1:0]};
    o_done_vaddr = {i_done_low[LOW_W-1-:TOP_W], i_done_second, i_done_low[ADDRESS_W-1:0]};
  end

  // Keep the translated halves of each entry
  always_ff @(posedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      if (i_update[p].valid) begin
        have_r[i_update[p].index] <= i_update[p].footprint.have;
      end
    end
    for (int e = 0; e < DEPTH; e++) begin
      if (i_allocate[e]) begin
        have_r[e] <= '0;
      end
    end
  end

  // Check the offsets and pages written
  for (genvar p = 0; p < PIPES; p++) begin : g_offset_check
    assert property (@(posedge clk) disable iff (!rst_n)
        i_update[p].valid && (i_update[p].pass == PASS_DONE) |->
        i_update[p].footprint.dword[0][PAGE_DWORD_W-1:0] == i_update[p].vaddr[ADDRESS_W-1:3])
    else
      $error(
          "sq address: pipe %0d translated entry %0d to another page offset", p, i_update[p].index
      );
    assert property (@(posedge clk) disable iff (!rst_n)
        i_update[p].valid && (i_update[p].pass == PASS_DONE) && !i_update[p].footprint.page_cross |->
        i_update[p].footprint.dword[1][DWORD_W-1:PAGE_DWORD_W] ==
        i_update[p].footprint.dword[0][DWORD_W-1:PAGE_DWORD_W])
    else
      $error(
          "sq address: pipe %0d gave entry %0d two pages without a page crossing",
          p,
          i_update[p].index
      );
  end

endmodule
