// Store queue addresses

module fl_sq_footprint
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter  int DEPTH = SQ_DEPTH_DEFAULT,
    localparam int IDX_W = LSQ_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // Addresses from the pipes, and the entries they belong to
    input sq_update_t [PIPES-1:0] i_update,
    input logic       [DEPTH-1:0] i_allocate,
    input mem_size_e  [DEPTH-1:0] i_size,

    // Every entry, for the searches and the head
    output footprint_t [DEPTH-1:0]             o_footprint,
    output logic       [DEPTH-1:0][PAGE_W-1:0] o_page,
    output logic       [DEPTH-1:0][PAGE_W-1:0] o_second_page,

    // Drain window
    input  logic       [DRAIN_WIDTH-1:0][IDX_W-1:0] i_window_index,
    output footprint_t [DRAIN_WIDTH-1:0]            o_window_footprint,
    output logic       [DRAIN_WIDTH-1:0][      2:0] o_window_offset,

    // Entry to translate again and entry to complete
    input  logic       [IDX_W-1:0] i_retry_index,
    output footprint_t             o_retry_footprint,
    output xlen_t                  o_retry_vaddr,
    input  logic       [IDX_W-1:0] i_done_index,
    output xlen_t                  o_done_vaddr
);

  typedef logic [IDX_W-1:0] index_t;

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
  index_t [1:0] read_index;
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
    read_index[0] = i_retry_index;
    read_index[1] = i_done_index;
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
      .i_window_index(i_window_index),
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
      .i_window_index(i_window_index),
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
      .i_window_index(i_window_index),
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
      o_footprint[e] = rebuild(entry_page[e], entry_second[e], entry_low[e], i_size[e]);
      o_footprint[e].have = have_r[e];
    end
    for (int w = 0; w < DRAIN_WIDTH; w++) begin
      o_window_footprint[w] =
          rebuild(window_page[w], window_second[w], window_low[w], i_size[i_window_index[w]]);
      o_window_footprint[w].have = have_r[i_window_index[w]];
      o_window_offset[w] = window_low[w][2:0];
    end
    o_retry_footprint =
        rebuild(retry_page[0], read_second[0], read_low[0][ADDRESS_W-1:0], i_size[i_retry_index]);
    o_retry_footprint.have = have_r[i_retry_index];
    o_retry_vaddr = {read_low[0][LOW_W-1-:TOP_W], read_second[0], read_low[0][ADDRESS_W-1:0]};
    o_done_vaddr = {read_low[1][LOW_W-1-:TOP_W], read_second[1], read_low[1][ADDRESS_W-1:0]};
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


  assign o_page = entry_page;
  assign o_second_page = entry_second;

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
