// Load-store unit types

package fl_lsu_pkg;
  import fl_pkg::*;

  localparam int DWORD_W = PADDR_W - 3;
  localparam int HALVES = 2;
  localparam int PAGE_DWORD_W = 9;
  localparam int DRAIN_AGE = 16;
  localparam int DRAIN_AGE_W = 5;
  localparam int DRAIN_WIDTH = DC_LANES;
  localparam int PIPES = NUM_CLUSTERS;

  typedef logic [DWORD_W-1:0] dword_t;
  typedef logic [DC_BYTES-1:0] lanes_t;
  typedef logic [DC_BYTES-1:0][7:0] lane_data_t;

  // Aligned doublewords an access touches. Half 1 is used only by a split access.
  typedef struct packed {
    logic split;
    logic page_cross;
    logic [HALVES-1:0] have;
    dword_t [HALVES-1:0] dword;
    lanes_t [HALVES-1:0] lanes;
  } footprint_t;

  // Memory micro-op in the LSU pipes
  typedef struct packed {
    logic valid;
    logic from_queue;
    uop_class_e cls;
    op_e op;
    mem_size_e size;
    logic is_unsigned;
    xlen_t vaddr;
    xlen_t data;
    logic rd_valid;
    preg_t prd;
    rob_id_t rob_id;
    lq_id_t lq_id;
    sq_id_t sq_id;
    footprint_t footprint;
    logic hold;
  } pipe_op_t;

  // Store that the SQ sends to be translated again, before the LSU feed widens it into a pipe
  // micro-op
  typedef struct packed {
    logic valid;
    uop_class_e cls;
    op_e op;
    mem_size_e size;
    xlen_t vaddr;
    logic rd_valid;
    preg_t prd;
    rob_id_t rob_id;
    lq_id_t lq_id;
    sq_id_t sq_id;
    footprint_t footprint;
  } sq_retry_t;

  // Outcome of a pipe pass, written to the queue entry
  typedef enum logic [2:0] {
    PASS_RETRY,
    PASS_WAIT_STORE,
    PASS_HOLD,
    PASS_FAULT,
    PASS_DONE
  } pass_e;

  // Load queue update from the search stage of a pipe
  // The staged bit leaves out the kill and flush of the cycle. It writes the LQ's fields and
  // entry status and is seen by the order checks. The valid bit gates everything else.
  typedef struct packed {
    logic valid;
    logic staged;
    logic [LSQ_IDX_W-1:0] index;
    pass_e pass;
    cause_t cause;
    footprint_t footprint;
    xlen_t vaddr;
    lanes_t forward_lanes;
    lane_data_t forward_data;
    logic [HALVES-1:0] need;
    rob_id_t rob_id;
    logic rd_valid;
    preg_t prd;
    mem_size_e size;
    logic is_unsigned;
  } lq_update_t;

  // Destination of a load
  typedef struct packed {
    rob_id_t rob_id;
    logic rd_valid;
    preg_t prd;
    mem_size_e size;
    logic is_unsigned;
  } load_dest_t;

  // Load queue fields written at dispatch
  typedef struct packed {
    load_dest_t dest;
    logic lr;
    sq_id_t bound;
  } lq_fields_t;

  // Load or LR request taken by the cache
  typedef struct packed {
    logic valid;
    lsq_id_t id;
    logic half;
    dword_t dword;
    lanes_t lanes;
  } accept_t;

  // Load bytes on their way to a cluster's result buffer, one per cache lane. A split load
  // arrives in two parts that the buffer merges, and the part that completes it has last set.
  typedef struct packed {
    logic valid;
    logic discard;
    logic last;
    lq_id_t id;
    lanes_t lanes;
    lane_data_t data;
    rob_id_t rob_id;
    logic rd_valid;
    preg_t prd;
    mem_size_e size;
    logic is_unsigned;
    logic [2:0] offset;
  } arrival_t;

  // Atomic result for the load port of its cluster
  typedef struct packed {
    logic valid;
    rob_id_t rob_id;
    logic rd_valid;
    preg_t prd;
    logic fault;
    cause_t cause;
    xlen_t tval;
    xlen_t value;
  } atomic_result_t;

  // Store queue update from the translate stage of a pipe, with the micro-op fields that a retry
  // and a completion read back
  typedef struct packed {
    logic valid;
    logic [LSQ_IDX_W-1:0] index;
    pass_e pass;
    cause_t cause;
    logic atomic;
    footprint_t footprint;
    xlen_t vaddr;
    xlen_t data;
    uop_class_e cls;
    op_e op;
    rob_id_t rob_id;
    logic rd_valid;
    preg_t prd;
    lq_id_t bound;
  } sq_update_t;

  // Address of a load or store as the LQ order checks compare it. The second doubleword of a split
  // access follows the first, except across a page.
  typedef struct packed {
    logic page_cross;
    dword_t dword;
    lanes_t [HALVES-1:0] lanes;
  } order_key_t;

  // Order check of one store address or one accepted load against younger loads
  typedef struct packed {
    logic valid;
    lsq_id_t bound;
    order_key_t key;
  } order_check_t;

  function automatic order_key_t order_key(footprint_t footprint);
    order_key_t key;
    key.page_cross = footprint.page_cross;
    key.dword = footprint.dword[0];
    key.lanes[0] = footprint.lanes[0];
    key.lanes[1] = footprint.split ? footprint.lanes[1] : '0;
    return key;
  endfunction

  localparam int PAGE_W = DWORD_W - PAGE_DWORD_W;

  typedef logic [PAGE_DWORD_W-1:0] page_offset_t;

  // Entry side of an order compare
  typedef struct packed {
    logic [PAGE_W-1:0] page;
    page_offset_t offset;
    logic first_offset;
    logic page_cross;
    lanes_t [HALVES-1:0] lanes;
  } entry_side_t;

  // Check side of an order compare, with its neighbor offsets
  typedef struct packed {
    logic [PAGE_W-1:0] page;
    page_offset_t offset;
    page_offset_t offset_prev;
    page_offset_t offset_next;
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
  function automatic logic order_overlap(entry_side_t entry, check_side_t check);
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

  // Address presented to a queue search
  typedef struct packed {
    logic valid;
    lsq_id_t bound;
    footprint_t footprint;
  } probe_t;

  // Store-queue answer to one load search. The picked store is the youngest older one that
  // overlaps the load, and wait_store is set when its data is unknown or an older store writes a
  // byte of the load that the picked one does not.
  typedef struct packed {
    logic wait_store;
    lanes_t lanes;
    lane_data_t data;
  } forward_t;

  // Owner of an outstanding cache tag. A load's first request also carries the bytes that
  // it forwarded from the SQ, so that its response writes them with the cache bytes. A load
  // request also carries its destination and the offset of its first byte, so that the
  // response needs no LQ read.
  typedef struct packed {
    logic store;
    logic atomic;
    logic half;
    lsq_id_t id;
    lanes_t fill;
    lanes_t forward_lanes;
    lane_data_t forward_data;
    load_dest_t dest;
    logic [2:0] offset;
  } tag_owner_t;

  // Cache response after the tag lookup, with forwarded bytes merged in. The faulted bit
  // is the LQ fault flag of the owner's entry, for load owners only.
  typedef struct packed {
    logic valid;
    logic store;
    logic atomic;
    logic half;
    logic [LSQ_IDX_W-1:0] index;
    xlen_t data;
    logic error;
    lanes_t write;
    logic forwarded;
    logic faulted;
    load_dest_t dest;
    logic [2:0] offset;
  } owned_resp_t;

  // Queue entry sent back to the cache after a rejected or held request
  typedef struct packed {
    logic valid;
    lsq_id_t id;
    logic half;
    dc_req_t req;
  } resend_t;

  // Committed store held in the SQ's drain window, with the halves the cache has not taken
  typedef struct packed {
    sq_id_t id;
    logic [HALVES-1:0] open;
    footprint_t footprint;
    logic [2:0] offset;
    mem_size_e size;
    xlen_t data;
  } drain_slot_t;

  // Bytes of an access within its first doubleword
  function automatic lanes_t access_lanes(mem_size_e size);
    unique case (size)
      SIZE_B:  return 8'h01;
      SIZE_H:  return 8'h03;
      SIZE_W:  return 8'h0f;
      default: return 8'hff;
    endcase
  endfunction

  // Address bits that must be zero for a naturally aligned access
  function automatic logic [2:0] size_offset_mask(mem_size_e size);
    unique case (size)
      SIZE_B:  return 3'b000;
      SIZE_H:  return 3'b001;
      SIZE_W:  return 3'b011;
      default: return 3'b111;
    endcase
  endfunction

  // Spread an access over one or two doublewords
  function automatic footprint_t access_footprint(xlen_t vaddr, mem_size_e size);
    footprint_t footprint;
    logic [2*DC_BYTES-1:0] wide;
    wide = {{DC_BYTES{1'b0}}, access_lanes(size)} << vaddr[2:0];
    footprint = '0;
    footprint.lanes[0] = wide[DC_BYTES-1:0];
    footprint.lanes[1] = wide[2*DC_BYTES-1:DC_BYTES];
    footprint.split = |wide[2*DC_BYTES-1:DC_BYTES];
    footprint.page_cross = footprint.split && (&vaddr[11:3]);
    return footprint;
  endfunction

  // Overlap of two footprints, as lanes of the first
  function automatic lanes_t footprint_overlap(footprint_t a, footprint_t b);
    lanes_t overlap;
    overlap = '0;
    for (int h = 0; h < HALVES; h++) begin
      for (int g = 0; g < HALVES; g++) begin
        if ((h == 0 || a.split) && (g == 0 || b.split) && (a.dword[h] == b.dword[g])) begin
          overlap |= a.lanes[h] & b.lanes[g];
        end
      end
    end
    return overlap;
  endfunction

  // Rotate a value into the byte lanes of its doubleword, and back
  function automatic xlen_t to_lanes(xlen_t value, logic [2:0] offset);
    return (value << {offset, 3'b000}) | (value >> {~offset + 3'd1, 3'b000} & {XLEN{|offset}});
  endfunction

  function automatic xlen_t from_lanes(xlen_t value, logic [2:0] offset);
    return (value >> {offset, 3'b000}) | (value << {~offset + 3'd1, 3'b000} & {XLEN{|offset}});
  endfunction

  // Extend a loaded value to the register width
  function automatic xlen_t load_extend(xlen_t value, mem_size_e size, logic is_unsigned);
    unique case (size)
      SIZE_B:  return is_unsigned ? {56'd0, value[7:0]} : {{56{value[7]}}, value[7:0]};
      SIZE_H:  return is_unsigned ? {48'd0, value[15:0]} : {{48{value[15]}}, value[15:0]};
      SIZE_W:  return is_unsigned ? {32'd0, value[31:0]} : {{32{value[31]}}, value[31:0]};
      default: return value;
    endcase
  endfunction

  // Find the first request at or after start, else the first from index 0. A queue shorter
  // than the index range leaves its upper requests clear.
  function automatic logic first_from(input logic [2**LSQ_IDX_W-1:0] request,
                                      input logic [LSQ_IDX_W-1:0] start,
                                      output logic [LSQ_IDX_W-1:0] first);
    logic found;
    found = 1'b0;
    first = '0;
    for (int e = 2 ** LSQ_IDX_W - 1; e >= 0; e--) begin
      if (request[e] && (LSQ_IDX_W'(e) >= start)) begin
        found = 1'b1;
        first = LSQ_IDX_W'(e);
      end
    end
    if (!found) begin
      for (int e = 2 ** LSQ_IDX_W - 1; e >= 0; e--) begin
        if (request[e]) begin
          found = 1'b1;
          first = LSQ_IDX_W'(e);
        end
      end
    end
    return found;
  endfunction

  // An entry lies before a bound that is at most one lap ahead of it
  function automatic logic before_bound(lsq_id_t entry, lsq_id_t bound);
    return (entry.wrap == bound.wrap) ? (entry.index < bound.index) : (entry.index >= bound.index);
  endfunction

  // A flush removes every load and store, a kill those at or past its restored tails
  function automatic logic load_removed(lsq_id_t id, branch_bcast_t branch, logic flush);
    return flush || (branch.kill && !before_bound(id, branch.lq_tail));
  endfunction

  function automatic logic store_removed(lsq_id_t id, branch_bcast_t branch, logic flush);
    return flush || (branch.kill && !before_bound(id, branch.sq_tail));
  endfunction

  // Queue position of an index, given the head
  function automatic lsq_id_t entry_id(logic [LSQ_IDX_W-1:0] index, lsq_id_t head);
    lsq_id_t id;
    id.index = index;
    id.wrap  = (index >= head.index) ? head.wrap : !head.wrap;
    return id;
  endfunction

  // Live entries of a queue between head and tail
  function automatic logic in_window(logic [LSQ_IDX_W-1:0] index, lsq_id_t head, lsq_id_t tail);
    if (head.wrap == tail.wrap) begin
      return (index >= head.index) && (index < tail.index);
    end
    return (index >= head.index) || (index < tail.index);
  endfunction

  function automatic amo_op_e amo_of(op_e op);
    unique case (op)
      OP_AMOADD: return AMO_ADD;
      OP_AMOXOR: return AMO_XOR;
      OP_AMOAND: return AMO_AND;
      OP_AMOOR: return AMO_OR;
      OP_AMOMIN: return AMO_MIN;
      OP_AMOMAX: return AMO_MAX;
      OP_AMOMINU: return AMO_MINU;
      OP_AMOMAXU: return AMO_MAXU;
      default: return AMO_SWAP;
    endcase
  endfunction

endpackage
