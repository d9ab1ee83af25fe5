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
    output xlen_t                 o_atomic_data,
    input  logic                  i_atomic_accept,
    input  logic  [LSQ_IDX_W-1:0] i_atomic_index,

    // Cache responses
    input owned_resp_t [DC_LANES-1:0] i_resp,

    // Retranslation and completion
    output sq_retry_t o_retry,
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
  localparam int ADDRESS_W = PAGE_DWORD_W + 3;
  localparam int TOP_W = XLEN - PAGE_W - ADDRESS_W;
  localparam int LOW_W = TOP_W + ADDRESS_W;

  typedef logic [IDX_W-1:0] index_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [LOW_W-1:0] low_t;
  typedef logic [ADDRESS_W-1:0] page_address_t;

  // Pointers
  sq_id_t                 head;
  sq_id_t                 tail;
  sq_id_t                 commit_nxt;
  sq_id_t                 drain_r;
  lsq_count_t             free_count;
  count_t                 head_step;
  logic       [DEPTH-1:0] live;
  logic       [DEPTH-1:0] allocate;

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
      // Leave the ring's positions and next head open. The control takes the retry entry's position
      // from the head, and a flush keeps the committed stores, so its tail is the control's commit pointer.
      /* verilator lint_off PINCONNECTEMPTY */
      .o_head_next  (),
      .o_id         (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_live       (live),
      .o_allocate   (allocate)
  );

  // Entry state
  mem_size_e [DEPTH-1:0] size;
  logic [DEPTH-1:0] searchable;
  logic [DEPTH-1:0][HALVES-1:0] accepted;
  logic [PIPES-1:0] data_write_valid;
  logic [PIPES-1:0][IDX_W-1:0] data_write_index;
  xlen_t [PIPES-1:0] data_write;
  logic [PIPES-1:0][DEPTH-1:0] forward_select;
  lanes_t [PIPES-1:0] forward_lanes;
  logic [PIPES-1:0] forward_conflict;
  logic [PIPES-1:0] forward_wait;
  xlen_t [PIPES-1:0] forward_data;
  index_t [DRAIN_WIDTH-1:0] window_index;
  xlen_t [DRAIN_WIDTH-1:0] drain_data;
  mem_size_e [DRAIN_WIDTH-1:0] window_size;
  logic [DRAIN_WIDTH-1:0] window_atomic;
  logic [PIPES-1:0] retry_wait_valid;
  index_t [PIPES-1:0] retry_wait_index;
  index_t retry_index;
  index_t done_index;
  rob_id_t done_rob_id;
  xlen_t done_vaddr;
  logic [DEPTH-1:0] entry_split;

  // Entry control
  // Each instance connects its fields of the retry record to the port, because a one-bit net that an
  // assignment joins to a port bit would leave a buffer in this module.
  fl_sq_control #(
      .DEPTH(DEPTH)
  ) u_control (
      .clk                  (clk),
      .rst_n                (rst_n),
      .i_dispatch_valid     (i_dispatch_valid),
      .i_dispatch_slot_valid(i_dispatch_slot_valid),
      .i_dispatch_uop       (i_dispatch_uop),
      .i_update             (i_update),
      .i_stdata             (i_stdata),
      .i_head               (head),
      .i_tail               (tail),
      .i_live               (live),
      .i_allocate           (allocate),
      .i_split              (entry_split),
      .o_head_step          (head_step),
      .o_commit             (commit_nxt),
      .o_size               (size),
      .o_searchable         (searchable),
      .o_accepted           (accepted),
      .o_data_write_valid   (data_write_valid),
      .o_data_write_index   (data_write_index),
      .o_data_write         (data_write),
      .i_forward_select     (forward_select),
      .i_forward_conflict   (forward_conflict),
      .o_forward_wait       (forward_wait),
      .i_window_index       (window_index),
      .i_window_data        (drain_data[0]),
      .o_window_size        (window_size),
      .o_window_atomic      (window_atomic),
      .o_atomic_data        (o_atomic_data),
      .i_drain_pointer      (drain_r),
      .i_drain              (o_drain),
      .i_drain_accept       (i_drain_accept),
      .i_atomic_accept      (i_atomic_accept),
      .i_atomic_index       (i_atomic_index),
      .i_resp               (i_resp),
      .o_retry_wait_valid   (retry_wait_valid),
      .i_retry_index        (retry_index),
      .o_retry_size         (o_retry.size),
      .o_retry_id           (o_retry.sq_id),
      .o_done_index         (done_index),
      .i_done_rob_id        (done_rob_id),
      .i_done_vaddr         (done_vaddr),
      .o_done               (o_done),
      .i_done_taken         (i_done_taken),
      .i_commit_count       (i_commit_count),
      .o_store_drained      (o_store_drained),
      .o_event              (o_event),
      .i_branch             (i_branch),
      .i_flush              (i_flush)
  );

  // Address slices
  logic [PIPES-1:0] address_write_valid;
  index_t [PIPES-1:0] address_write_index;
  page_t [PIPES-1:0] page_write;
  page_t [PIPES-1:0] second_write;
  low_t [PIPES-1:0] low_write;
  page_t [DEPTH-1:0] entry_page;
  page_t [DEPTH-1:0] entry_second;
  page_address_t [DEPTH-1:0] entry_low;
  page_t [DRAIN_WIDTH-1:0] window_page;
  page_t [DRAIN_WIDTH-1:0] window_second;
  page_address_t [DRAIN_WIDTH-1:0] window_low;
  index_t [1:0] read_index;
  page_t [0:0] retry_page;
  page_t [1:0] read_second;
  low_t [1:0] read_low;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      address_write_valid[p] = i_update[p].valid;
      address_write_index[p] = i_update[p].index;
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

  // Footprints
  page_offset_t [DEPTH-1:0] entry_offset;
  logic [DEPTH-1:0] entry_cross;
  lanes_t [DEPTH-1:0][HALVES-1:0] entry_lanes;
  footprint_t [DRAIN_WIDTH-1:0] window_footprint;
  logic [DRAIN_WIDTH-1:0][2:0] window_offset;

  fl_sq_footprint #(
      .DEPTH(DEPTH)
  ) u_footprint (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_update          (i_update),
      .i_allocate        (allocate),
      .o_page_write      (page_write),
      .o_second_write    (second_write),
      .o_low_write       (low_write),
      .i_entry_low       (entry_low),
      .i_size            (size),
      .o_offset          (entry_offset),
      .o_split           (entry_split),
      .o_page_cross      (entry_cross),
      .o_lanes           (entry_lanes),
      .i_window_index    (window_index),
      .i_window_page     (window_page),
      .i_window_second   (window_second),
      .i_window_low      (window_low),
      .i_window_size     (window_size),
      .o_window_footprint(window_footprint),
      .o_window_offset   (window_offset),
      .i_retry_index     (retry_index),
      .i_retry_page      (retry_page[0]),
      .i_retry_second    (read_second[0]),
      .i_retry_low       (read_low[0]),
      .i_retry_size      (o_retry.size),
      .o_retry_footprint (o_retry.footprint),
      .o_retry_vaddr     (o_retry.vaddr),
      .i_done_second     (read_second[1]),
      .i_done_low        (read_low[1]),
      .o_done_vaddr      (done_vaddr)
  );

  // Micro-op fields

  fl_sq_fields #(
      .DEPTH(DEPTH)
  ) u_fields (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_update        (i_update),
      .i_retry_index   (retry_index),
      .o_retry_cls     (o_retry.cls),
      .o_retry_op      (o_retry.op),
      .o_retry_rob_id  (o_retry.rob_id),
      .o_retry_rd_valid(o_retry.rd_valid),
      .o_retry_prd     (o_retry.prd),
      .o_retry_bound   (o_retry.lq_id),
      .i_done_index    (done_index),
      .o_done_rob_id   (done_rob_id)
  );

  // Search for loads
  for (genvar p = 0; p < PIPES; p++) begin : g_search
    fl_sq_search #(
        .DEPTH(DEPTH)
    ) u_search (
        .clk          (clk),
        .rst_n        (rst_n),
        .i_probe      (i_probe[p]),
        .i_head       (head),
        .i_searchable (searchable),
        .i_accepted   (accepted),
        .i_page       (entry_page),
        .i_second_page(entry_second),
        .i_offset     (entry_offset),
        .i_split      (entry_split),
        .i_page_cross (entry_cross),
        .i_lanes      (entry_lanes),
        .o_select     (forward_select[p]),
        .o_lanes      (forward_lanes[p]),
        .o_conflict   (forward_conflict[p])
    );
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
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      o_forward[p].lanes = forward_lanes[p];
      o_forward[p].data = forward_data[p];
      o_forward[p].wait_store = forward_wait[p];
    end
  end

  // Drain window
  fl_sq_drain #(
      .DEPTH(DEPTH)
  ) u_drain (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_commit          (commit_nxt),
      .i_free            (free_count),
      .o_window_index    (window_index),
      .i_window_atomic   (window_atomic),
      .i_window_footprint(window_footprint),
      .i_window_offset   (window_offset),
      .i_window_size     (window_size),
      .i_window_data     (drain_data),
      .o_drain           (o_drain),
      .i_drain_accept    (i_drain_accept),
      .o_drain_force     (o_drain_force),
      .o_drain_pointer   (drain_r),
      .i_accepted        (accepted)
  );

  // Entries to translate again
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      retry_wait_index[p] = i_update[p].index;
    end
  end

  fl_sq_retry #(
      .DEPTH(DEPTH)
  ) u_retry (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_wait_valid (retry_wait_valid),
      .i_wait_index (retry_wait_index),
      .i_allocate   (allocate),
      .i_live       (live),
      .i_head       (head),
      .i_head_step  (head_step),
      .i_tail       (tail),
      .i_kill       (i_branch.kill),
      .i_flush      (i_flush),
      .i_retry_taken(i_retry_taken),
      .o_index      (retry_index),
      .o_valid      (o_retry.valid)
  );

  assign o_tail = tail;
  assign o_free = free_count;

  // Check the retry handshake
  assert property (@(posedge clk) disable iff (!rst_n) i_retry_taken |-> o_retry.valid)
  else $error("sq: retry taken with none offered");

endmodule
