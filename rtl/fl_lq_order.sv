// Load queue order checks

module fl_lq_order
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter int DEPTH  = LQ_DEPTH_DEFAULT,
    parameter int CHECKS = 1
) (
    // Ring positions
    input lq_id_t             i_head,
    input lq_id_t [DEPTH-1:0] i_id,

    // Entries that a check may mark, and those whose stored address takes part
    input logic       [DEPTH-1:0] i_open,
    input logic       [DEPTH-1:0] i_ready,
    input order_key_t [DEPTH-1:0] i_key,

    // Loads written by the pipes in this cycle
    input logic       [PIPES-1:0]                i_update_valid,
    input logic       [PIPES-1:0][LSQ_IDX_W-1:0] i_update_index,
    input order_key_t [PIPES-1:0]                i_update_key,

    input  order_check_t [CHECKS-1:0] i_check,
    output logic         [ DEPTH-1:0] o_mark
);

  localparam int PAGE_W = DWORD_W - PAGE_DWORD_W;

  typedef logic [PAGE_DWORD_W-1:0] offset_t;

  // Entry side of a compare
  typedef struct packed {
    logic [PAGE_W-1:0] page;
    offset_t offset;
    logic first_offset;
    logic page_cross;
    lanes_t [HALVES-1:0] lanes;
  } entry_side_t;

  // Check side of a compare, with its neighbor offsets
  typedef struct packed {
    logic [PAGE_W-1:0] page;
    offset_t offset;
    offset_t offset_prev;
    offset_t offset_next;
    logic has_prev;
    logic has_next;
    logic first_offset;
    logic page_cross;
    lanes_t [HALVES-1:0] lanes;
  } check_side_t;

  function automatic entry_side_t entry_side(order_key_t key);
    entry_side_t side;
    side.page = key.dword[DWORD_W-1:PAGE_DWORD_W];
    side.offset = key.dword[PAGE_DWORD_W-1:0];
    side.first_offset = key.dword[PAGE_DWORD_W-1:0] == '0;
    side.page_cross = key.page_cross;
    side.lanes = key.lanes;
    return side;
  endfunction

  function automatic check_side_t check_side(order_key_t key);
    check_side_t side;
    side.page = key.dword[DWORD_W-1:PAGE_DWORD_W];
    side.offset = key.dword[PAGE_DWORD_W-1:0];
    side.offset_prev = side.offset - 1'b1;
    side.offset_next = side.offset + 1'b1;
    side.has_prev = side.offset != '0;
    side.has_next = side.offset != '1;
    side.first_offset = side.offset == '0;
    side.page_cross = key.page_cross;
    side.lanes = key.lanes;
    return side;
  endfunction

  // Byte overlap of an entry and a check, one doubleword compare per alignment
  // A half that lies in the next page is compared by its page offset alone, so a
  // page-crossing access can be marked by an access to the same offset of another page.
  function automatic logic overlap(entry_side_t entry, check_side_t check);
    logic same_page;
    logic hit;
    same_page = entry.page == check.page;
    hit = same_page && (entry.offset == check.offset) &&
        (|((entry.lanes[0] & check.lanes[0]) | (entry.lanes[1] & check.lanes[1])));
    hit = hit || (same_page && check.has_prev && (entry.offset == check.offset_prev) &&
        (|(entry.lanes[1] & check.lanes[0])));
    hit = hit || (same_page && check.has_next && (entry.offset == check.offset_next) &&
        (|(entry.lanes[0] & check.lanes[1])));
    hit = hit || (entry.page_cross && check.first_offset && (|(entry.lanes[1] & check.lanes[0])));
    hit = hit || (check.page_cross && entry.first_offset && (|(entry.lanes[0] & check.lanes[1])));
    hit = hit || (entry.page_cross && check.page_cross && (|(entry.lanes[1] & check.lanes[1])));
    return hit;
  endfunction

  function automatic logic [DEPTH-1:0] lowest(input logic [DEPTH-1:0] request);
    return request & (~request + 1'b1);
  endfunction

  // Prepare both sides once
  entry_side_t [DEPTH-1:0] entry;
  entry_side_t [PIPES-1:0] update;
  check_side_t [CHECKS-1:0] check;
  logic [PIPES-1:0][DEPTH-1:0] update_select;
  logic [DEPTH-1:0] from_head;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      entry[e] = entry_side(i_key[e]);
      from_head[e] = LSQ_IDX_W'(e) >= i_head.index;
    end
    for (int u = 0; u < PIPES; u++) begin
      update[u] = entry_side(i_update_key[u]);
      update_select[u] = '0;
      update_select[u][i_update_index[u]] = i_update_valid[u];
    end
    for (int k = 0; k < CHECKS; k++) begin
      check[k] = check_side(i_check[k].key);
    end
  end

  // Mark the oldest younger load that overlaps each check
  // Every candidate lies at or after the check's bound, so the first one from the head is
  // also the first one from the bound.
  logic [CHECKS-1:0][DEPTH-1:0] mark_one;

  for (genvar k = 0; k < CHECKS; k++) begin : g_check
    logic [DEPTH-1:0] update_match;
    logic [DEPTH-1:0] candidate;
    logic [DEPTH-1:0] after_head;

    always_comb begin
      update_match = '0;
      for (int u = 0; u < PIPES; u++) begin
        if (overlap(update[u], check[k])) begin
          update_match |= update_select[u];
        end
      end

      for (int e = 0; e < DEPTH; e++) begin
        candidate[e] = i_check[k].valid && i_open[e] && !before_bound(i_id[e], i_check[k].bound) &&
            ((i_ready[e] && overlap(entry[e], check[k])) || update_match[e]);
      end

      after_head  = candidate & from_head;
      mark_one[k] = (after_head != '0) ? lowest(after_head) : lowest(candidate);
    end
  end

  always_comb begin
    o_mark = '0;
    for (int k = 0; k < CHECKS; k++) begin
      o_mark |= mark_one[k];
    end
  end

endmodule
