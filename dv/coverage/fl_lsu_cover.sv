// Load-store unit cover points

module fl_lsu_cover
  import fl_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   i_dispatch_valid,
    input logic          [RENAME_WIDTH-1:0]       i_dispatch_slot_valid,
    input uop_t          [RENAME_WIDTH-1:0]       i_dispatch_uop,
    input agu_t          [NUM_CLUSTERS-1:0]       i_agu,
    input logic          [DC_LANES-1:0]           o_dc_req_valid,
    input logic          [DC_LANES-1:0]           i_dc_req_ready,
    input dc_req_t       [DC_LANES-1:0]           o_dc_req,
    input logic          [DC_LANES-1:0]           i_dc_resp_valid,
    input dc_resp_t      [DC_LANES-1:0]           i_dc_resp,
    input complete_t     [NUM_CLUSTERS-1:0]       o_complete,
    input rob_id_t                                i_rob_head,
    input branch_bcast_t                          i_branch,
    input logic                                   i_flush,
    input fl_lsu_pkg::arrival_t [DC_LANES-1:0]    arrival,
    input logic          [NUM_CLUSTERS-1:0][DC_LANES-1:0] arrival_kept,
    input logic          [NUM_CLUSTERS-1:0]       result_full,
    input complete_t                              lq_replay
);

  localparam int DWORD_W = PADDR_W - 3;

  function automatic logic older(rob_id_t a, rob_id_t b);
    return (a.wrap == b.wrap) ? (a.index < b.index) : (a.index > b.index);
  endfunction

  function automatic logic [3:0] size_bytes(mem_size_e size);
    return 4'd1 << size;
  endfunction

  function automatic logic crosses_dword(agu_t agu);
    return 4'(agu.vaddr[2:0]) + size_bytes(agu.mem_size) > 4'd8;
  endfunction

  // Track outstanding cache tags, and which belong to loads and SCs
  logic [DC_TAGS-1:0] outstanding;
  logic [DC_TAGS-1:0] load_tag;
  logic [DC_TAGS-1:0] sc_tag;
  logic sc_success;
  logic sc_failure;

  // Note the end of the first reset
  logic left_reset = 1'b0;

  always_ff @(posedge clk) begin
    if (rst_n) left_reset <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      load_tag <= '0;
      sc_tag <= '0;
    end else begin
      for (int l = 0; l < DC_LANES; l++) begin
        if (i_dc_resp_valid[l]) begin
          outstanding[i_dc_resp[l].tag] <= 1'b0;
          load_tag[i_dc_resp[l].tag] <= 1'b0;
          sc_tag[i_dc_resp[l].tag] <= 1'b0;
        end
      end
      for (int l = 0; l < DC_LANES; l++) begin
        if (o_dc_req_valid[l] && i_dc_req_ready[l]) begin
          outstanding[o_dc_req[l].tag] <= 1'b1;
          load_tag[o_dc_req[l].tag] <= o_dc_req[l].op == DC_LOAD;
          sc_tag[o_dc_req[l].tag] <= o_dc_req[l].op == DC_SC;
        end
      end
    end
  end

  always_comb begin
    sc_success = 1'b0;
    sc_failure = 1'b0;
    for (int l = 0; l < DC_LANES; l++) begin
      if (i_dc_resp_valid[l] && sc_tag[i_dc_resp[l].tag] && !i_dc_resp[l].error) begin
        if (i_dc_resp[l].data == '0) sc_success = 1'b1;
        else sc_failure = 1'b1;
      end
    end
  end

  // Classify the requests the cache takes in a cycle
  logic [DC_LANES-1:0] load_taken;
  logic [DC_LANES-1:0] store_taken;
  logic [DC_LANES-1:0] load_offered;
  logic [8:0] amo_taken;
  logic store_among_loads;

  always_comb begin
    amo_taken = '0;
    store_among_loads = 1'b0;
    for (int l = 0; l < DC_LANES; l++) begin
      load_offered[l] = o_dc_req_valid[l] && o_dc_req[l].op == DC_LOAD;
      load_taken[l] = load_offered[l] && i_dc_req_ready[l];
      store_taken[l] = o_dc_req_valid[l] && i_dc_req_ready[l] && o_dc_req[l].op == DC_STORE;
      if (o_dc_req_valid[l] && i_dc_req_ready[l] && o_dc_req[l].op == DC_AMO) begin
        amo_taken[o_dc_req[l].amo] = 1'b1;
      end
    end
    for (int l = 0; l < DC_LANES; l++) begin
      if (store_taken[l] && $countones(load_offered) == DC_LANES - 1) store_among_loads = 1'b1;
    end
  end

  // Follow the latest LR from its address generation, and a younger store to
  // its doubleword that a mispredict kills. The store can run before the LR
  // reaches the cache, so the cache request would be too late to start from.
  logic lr_valid;
  rob_id_t lr_rob;
  logic [DWORD_W-1:0] lr_dword;
  logic store_pending;
  bmask_t store_bmask;
  logic store_killed;
  logic sc_after_killed_store;

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      lr_valid <= 1'b0;
      lr_rob <= '0;
      lr_dword <= '0;
      store_pending <= 1'b0;
      store_bmask <= '0;
      store_killed <= 1'b0;
    end else begin
      if (store_pending) begin
        store_bmask <= store_bmask & ~i_branch.clear;
        if (i_branch.kill && store_bmask[i_branch.kill_id]) begin
          store_pending <= 1'b0;
          store_killed <= 1'b1;
        end
      end
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (lr_valid && i_agu[c].valid && i_agu[c].cls == UC_STORE &&
            i_agu[c].vaddr[PADDR_W-1:3] == lr_dword && older(lr_rob, i_agu[c].rob_id)) begin
          store_pending <= 1'b1;
          store_bmask <= i_agu[c].bmask;
        end
      end
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (i_agu[c].valid && i_agu[c].cls == UC_LR) begin
          lr_valid <= 1'b1;
          lr_rob <= i_agu[c].rob_id;
          lr_dword <= i_agu[c].vaddr[PADDR_W-1:3];
          store_pending <= 1'b0;
          store_killed <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    sc_after_killed_store = 1'b0;
    for (int l = 0; l < DC_LANES; l++) begin
      if (o_dc_req_valid[l] && i_dc_req_ready[l] && o_dc_req[l].op == DC_SC && store_killed &&
          o_dc_req[l].paddr[PADDR_W-1:3] == lr_dword) begin
        sc_after_killed_store = 1'b1;
      end
    end
  end

  // Classify the address generations of a cycle
  logic split_load;
  logic split_store;
  logic same_cycle_store_load;

  always_comb begin
    split_load = 1'b0;
    split_store = 1'b0;
    same_cycle_store_load = 1'b0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (i_agu[c].valid && i_agu[c].cls == UC_LOAD && crosses_dword(i_agu[c])) split_load = 1'b1;
      if (i_agu[c].valid && i_agu[c].cls == UC_STORE && crosses_dword(i_agu[c])) split_store = 1'b1;
      for (int d = 0; d < NUM_CLUSTERS; d++) begin
        if (c != d && i_agu[c].valid && i_agu[c].cls == UC_STORE && i_agu[d].valid &&
            i_agu[d].cls == UC_LOAD && i_agu[c].vaddr[PADDR_W-1:3] == i_agu[d].vaddr[PADDR_W-1:3] &&
            older(i_agu[c].rob_id, i_agu[d].rob_id)) begin
          same_cycle_store_load = 1'b1;
        end
      end
    end
  end

  // Keep the last load of each cluster, to see an older load to its doubleword run later
  logic [NUM_CLUSTERS-1:0] last_load_valid;
  rob_id_t [NUM_CLUSTERS-1:0] last_load_rob;
  logic [NUM_CLUSTERS-1:0][DWORD_W-1:0] last_load_dword;
  logic loads_out_of_order;

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      last_load_valid <= '0;
      last_load_rob <= '0;
      last_load_dword <= '0;
    end else begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (i_agu[c].valid && i_agu[c].cls == UC_LOAD) begin
          last_load_valid[c] <= 1'b1;
          last_load_rob[c] <= i_agu[c].rob_id;
          last_load_dword[c] <= i_agu[c].vaddr[PADDR_W-1:3];
        end
      end
    end
  end

  always_comb begin
    loads_out_of_order = 1'b0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int d = 0; d < NUM_CLUSTERS; d++) begin
        if (i_agu[c].valid && i_agu[c].cls == UC_LOAD && last_load_valid[d] &&
            last_load_dword[d] == i_agu[c].vaddr[PADDR_W-1:3] && older(i_agu[c].rob_id, last_load_rob[d]) &&
            !older(last_load_rob[d], i_rob_head)) begin
          loads_out_of_order = 1'b1;
        end
      end
    end
  end

  // Follow the youngest FENCE and acquiring atomic until they leave the ROB
  logic fence_valid;
  rob_id_t fence_rob;
  logic acquire_valid;
  rob_id_t acquire_rob;
  logic load_behind_fence;
  logic load_behind_acquire;

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      fence_valid <= 1'b0;
      fence_rob <= '0;
      acquire_valid <= 1'b0;
      acquire_rob <= '0;
    end else begin
      if (fence_valid && older(fence_rob, i_rob_head)) fence_valid <= 1'b0;
      if (acquire_valid && older(acquire_rob, i_rob_head)) acquire_valid <= 1'b0;
      if (i_dispatch_valid) begin
        for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
          if (i_dispatch_slot_valid[slot] && i_dispatch_uop[slot].op == OP_FENCE) begin
            fence_valid <= 1'b1;
            fence_rob <= i_dispatch_uop[slot].rob_id;
          end
          if (i_dispatch_slot_valid[slot] && i_dispatch_uop[slot].aq &&
              i_dispatch_uop[slot].cls inside {UC_AMO, UC_LR, UC_SC}) begin
            acquire_valid <= 1'b1;
            acquire_rob <= i_dispatch_uop[slot].rob_id;
          end
        end
      end
    end
  end

  always_comb begin
    load_behind_fence = 1'b0;
    load_behind_acquire = 1'b0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (i_agu[c].valid && i_agu[c].cls == UC_LOAD) begin
        if (fence_valid && older(fence_rob, i_agu[c].rob_id)) load_behind_fence = 1'b1;
        if (acquire_valid && older(acquire_rob, i_agu[c].rob_id)) load_behind_acquire = 1'b1;
      end
    end
  end

  // Find a replay among the completions
  logic replay;

  always_comb begin
    replay = 1'b0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (o_complete[c].valid && o_complete[c].replay) replay = 1'b1;
    end
  end

  // Count groups that end with a data part, address parts that then wait in
  // rename for 8 cycles or more, and data parts that generate their address
  // before their address part is dispatched. +data_part_report prints the
  // counts at the end of the run.
  localparam int ADDRESS_PART_WAIT = 8;

  logic youngest_valid;
  rob_id_t youngest;

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      youngest_valid <= 1'b0;
      youngest <= '0;
    end else if (i_dispatch_valid && i_dispatch_slot_valid != '0) begin
      for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
        if (i_dispatch_slot_valid[slot]) begin
          youngest_valid <= 1'b1;
          youngest <= i_dispatch_uop[slot].rob_id;
        end
      end
    end
  end

  bit data_part_report;
  longint unsigned cover_cycle = 0;
  longint unsigned cut_cycle = 0;
  bit cut_pending = 0;
  int unsigned data_part_cuts = 0;
  int unsigned address_part_waits = 0;
  int unsigned data_part_ahead = 0;

  initial data_part_report = $test$plusargs("data_part_report");

  always @(posedge clk) begin
    cover_cycle++;
    if (!rst_n || i_flush) begin
      cut_pending = 0;
    end else begin
      if (i_dispatch_valid && i_dispatch_slot_valid != '0) begin
        if (cut_pending && i_dispatch_slot_valid[0] && i_dispatch_uop[0].cls inside {UC_AMO, UC_SC} &&
            cover_cycle - cut_cycle >= ADDRESS_PART_WAIT) begin
          address_part_waits++;
        end
        cut_pending = 0;
      end
      for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
        if (i_dispatch_valid && i_dispatch_slot_valid[slot] && i_dispatch_uop[slot].cls == UC_STDATA &&
            (slot == RENAME_WIDTH - 1 || !i_dispatch_slot_valid[(slot+1)%RENAME_WIDTH])) begin
          data_part_cuts++;
          cut_pending = 1;
          cut_cycle = cover_cycle;
        end
      end
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (i_agu[c].valid && i_agu[c].cls == UC_STDATA && youngest_valid && i_agu[c].rob_id == youngest) begin
          data_part_ahead++;
        end
      end
    end
  end

  final begin
    if (data_part_report) begin
      $display("lsu cover: %0d groups ended with a data part, %0d address parts waited %0d cycles or more, %0d %s",
               data_part_cuts, address_part_waits, ADDRESS_PART_WAIT, data_part_ahead,
               "data parts generated their address before their address part was dispatched");
    end
  end

  // Find a load response that found its result buffer full
  // The buffers answer in the cycle after the arrival.
  logic [DC_LANES-1:0] arrival_valid_r;
  logic arrival_dropped;

  always_ff @(posedge clk) begin
    for (int l = 0; l < DC_LANES; l++) begin
      arrival_valid_r[l] <= rst_n && arrival[l].valid;
    end
  end

  always_comb begin
    logic [DC_LANES-1:0] kept;
    kept = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) kept |= arrival_kept[c];
    arrival_dropped = (arrival_valid_r & ~kept) != '0;
  end

  lsu_result_full :
  cover property (@(posedge clk) disable iff (!rst_n) result_full != '0);

  lsu_result_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) arrival_dropped);

  lsu_fault_side_port :
  cover property (@(posedge clk) disable iff (!rst_n) lq_replay.valid && lq_replay.exc_valid);

  lsu_split_load :
  cover property (@(posedge clk) disable iff (!rst_n) split_load);

  lsu_split_store :
  cover property (@(posedge clk) disable iff (!rst_n) split_store);

  lsu_replay :
  cover property (@(posedge clk) disable iff (!rst_n) replay);

  lsu_sc_success :
  cover property (@(posedge clk) disable iff (!rst_n) sc_success);

  lsu_sc_failure :
  cover property (@(posedge clk) disable iff (!rst_n) sc_failure);

  lsu_amo_swap :
  cover property (@(posedge clk) disable iff (!rst_n) amo_taken[AMO_SWAP]);

  lsu_amo_add :
  cover property (@(posedge clk) disable iff (!rst_n) amo_taken[AMO_ADD]);

  lsu_amo_xor :
  cover property (@(posedge clk) disable iff (!rst_n) amo_taken[AMO_XOR]);

  lsu_amo_and :
  cover property (@(posedge clk) disable iff (!rst_n) amo_taken[AMO_AND]);

  lsu_amo_or :
  cover property (@(posedge clk) disable iff (!rst_n) amo_taken[AMO_OR]);

  lsu_amo_min :
  cover property (@(posedge clk) disable iff (!rst_n) amo_taken[AMO_MIN]);

  lsu_amo_max :
  cover property (@(posedge clk) disable iff (!rst_n) amo_taken[AMO_MAX]);

  lsu_amo_minu :
  cover property (@(posedge clk) disable iff (!rst_n) amo_taken[AMO_MINU]);

  lsu_amo_maxu :
  cover property (@(posedge clk) disable iff (!rst_n) amo_taken[AMO_MAXU]);

  corner_sc_after_wrong_path_store :
  cover property (@(posedge clk) disable iff (!rst_n) sc_after_killed_store);

  review_same_cycle_store_load :
  cover property (@(posedge clk) disable iff (!rst_n) same_cycle_store_load);

  // Sampled values still show the requests from before the reset. The power-on
  // reset does not count, because the tags start from random values.
  review_reset_with_request_outstanding :
  cover property (@(posedge clk) !rst_n && left_reset && outstanding != '0);

  review_kill_with_load_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) i_branch.kill && (outstanding & load_tag) != '0);

  review_store_among_loads :
  cover property (@(posedge clk) disable iff (!rst_n) store_among_loads);

  review_load_behind_acquire :
  cover property (@(posedge clk) disable iff (!rst_n) load_behind_acquire);

  review_load_behind_fence :
  cover property (@(posedge clk) disable iff (!rst_n) load_behind_fence);

  review_loads_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n) loads_out_of_order);

endmodule

bind fl_lsu fl_lsu_cover u_lsu_cover (.*);
