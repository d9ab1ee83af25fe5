// Load-store unit smoke test

`timescale 1ns / 1ps

module tb_lsu_smoke
  import fl_pkg::*;
#(
    parameter int LQ_DEPTH = LQ_DEPTH_DEFAULT,
    parameter int SQ_DEPTH = SQ_DEPTH_DEFAULT,
    parameter int OPS = 3000
);

  localparam int WINDOW = 48;
  localparam int REGION = 128;
  localparam longint unsigned BASE = 64'h0fc0;
  localparam int MEMORY = 8192;
  localparam int TIMEOUT = 200000;

  // Micro-op states
  localparam int ST_FREE = 0;
  localparam int ST_ALLOCATED = 1;
  localparam int ST_DISPATCHED = 2;
  localparam int ST_ISSUED = 3;
  localparam int ST_COMPLETE = 4;
  localparam int ST_COMMITTED = 5;

  typedef struct {
    bit store;
    mem_size_e size;
    bit is_unsigned;
    longint unsigned addr;
    longint unsigned data;
    longint unsigned expected;
    cluster_t cluster;
    int state;
    bit value_seen;
    bit replay;
    lq_id_t lq_id;
    sq_id_t sq_id;
    int dispatch_cycle;
  } op_t;

  typedef struct {
    dc_tag_t tag;
    longint unsigned data;
    int due;
  } answer_t;

  // Design ports
  logic clk;
  logic rst_n;
  lq_id_t lq_tail;
  sq_id_t sq_tail;
  lsq_count_t lq_free;
  lsq_count_t sq_free;
  logic alloc_valid;
  count_t lq_alloc_count;
  count_t sq_alloc_count;
  logic dispatch_valid;
  logic [RENAME_WIDTH-1:0] dispatch_slot_valid;
  uop_t [RENAME_WIDTH-1:0] dispatch_uop;
  agu_t [NUM_CLUSTERS-1:0] agu;
  logic [DC_LANES-1:0] tlb_req_valid;
  tlb_req_t [DC_LANES-1:0] tlb_req;
  tlb_resp_t [DC_LANES-1:0] tlb_resp;
  logic [DC_LANES-1:0] dc_req_valid;
  logic [DC_LANES-1:0] dc_req_ready;
  dc_req_t [DC_LANES-1:0] dc_req;
  logic [DC_LANES-1:0] dc_resp_valid;
  dc_resp_t [DC_LANES-1:0] dc_resp;
  wakeup_t [NUM_CLUSTERS-1:0] load_wakeup;
  result_t [NUM_CLUSTERS-1:0] load_result;
  complete_t [NUM_CLUSTERS-1:0] complete;
  rob_id_t rob_head;
  commit_reg_t [COMMIT_WIDTH-1:0] commit;
  logic store_drained;
  logic head_sent;
  mem_ctx_t mem_ctx;
  branch_bcast_t branch;
  logic flush;

  fl_lsu #(
      .LQ_DEPTH(LQ_DEPTH),
      .SQ_DEPTH(SQ_DEPTH)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .o_lq_tail            (lq_tail),
      .o_sq_tail            (sq_tail),
      .o_lq_free            (lq_free),
      .o_sq_free            (sq_free),
      .i_alloc_valid        (alloc_valid),
      .i_lq_alloc_count     (lq_alloc_count),
      .i_sq_alloc_count     (sq_alloc_count),
      .i_dispatch_valid     (dispatch_valid),
      .i_dispatch_slot_valid(dispatch_slot_valid),
      .i_dispatch_uop       (dispatch_uop),
      .i_agu                (agu),
      .o_tlb_req_valid      (tlb_req_valid),
      .o_tlb_req            (tlb_req),
      .i_tlb_resp           (tlb_resp),
      .o_dc_req_valid       (dc_req_valid),
      .i_dc_req_ready       (dc_req_ready),
      .o_dc_req             (dc_req),
      .i_dc_resp_valid      (dc_resp_valid),
      .i_dc_resp            (dc_resp),
      .o_load_wakeup        (load_wakeup),
      .o_load_result        (load_result),
      .o_complete           (complete),
      .i_rob_head           (rob_head),
      .i_commit             (commit),
      .o_store_drained      (store_drained),
      .o_head_sent          (head_sent),
      .i_head_closed        (1'b0),
      .i_mem_ctx            (mem_ctx),
      .i_branch             (branch),
      .i_flush              (flush)
  );

  // Test state
  op_t ops[OPS];
  byte unsigned memory[MEMORY];
  byte unsigned reference[MEMORY];
  answer_t pending[$];
  logic [DC_TAGS-1:0] outstanding;
  int cycle;
  int next_alloc;
  int next_commit;
  int stall_percent;
  int miss_percent;
  int tlb_miss_percent;
  int errors;
  int replays;
  int kills;
  int kill_permille;
  int forwarded_checks;
  int stores_taken;
  int wide_drain_cycles;
  int max_stores_taken;
  int group_start[$];
  int group_size[$];
  int last_group_start;
  int last_group_size;
  lq_id_t next_lq;
  sq_id_t next_sq;
  int last_loads;
  int last_stores;
  int previous_loads;
  int previous_stores;
  bit resync;

  function automatic rob_id_t rob_of(int index);
    rob_id_t id;
    id.index = ROB_IDX_W'(index % ROB_DEPTH);
    id.wrap  = ((index / ROB_DEPTH) % 2) != 0;
    return id;
  endfunction

  function automatic int index_of(rob_id_t id);
    for (int i = next_commit; i < next_alloc; i++) begin
      if (rob_of(i) == id) return i;
    end
    return -1;
  endfunction

  function automatic preg_t prd_of(int index);
    preg_t prd;
    prd.subset = ops[index].cluster;
    prd.index  = PREG_IDX_W'(index % 128);
    return prd;
  endfunction

  function automatic int bytes_of(mem_size_e size);
    return 1 << int'(size);
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("lsu_smoke: cycle %0d: %s", cycle, message);
    if (errors > 10) $fatal(1, "lsu_smoke: too many errors");
  endfunction

  // Build the program and its expected values from a sequential memory
  task automatic generate_program();
    for (int i = 0; i < MEMORY; i++) begin
      memory[i] = byte'($urandom);
      reference[i] = memory[i];
    end
    for (int i = 0; i < OPS; i++) begin
      longint unsigned value;
      ops[i].store = $urandom_range(99) < 45;
      ops[i].size = mem_size_e'($urandom_range(3));
      ops[i].is_unsigned = $urandom_range(1);
      ops[i].addr = BASE + longint'($urandom_range(REGION - 8));
      ops[i].data = {$urandom, $urandom};
      ops[i].cluster = cluster_t'($urandom_range(NUM_CLUSTERS - 1));
      ops[i].state = ST_FREE;
      if (ops[i].store) begin
        for (int b = 0; b < bytes_of(ops[i].size); b++) begin
          reference[ops[i].addr+b] = ops[i].data[8*b+:8];
        end
      end else begin
        value = '0;
        for (int b = 0; b < bytes_of(ops[i].size); b++) begin
          value[8*b+:8] = reference[ops[i].addr+b];
        end
        if (!ops[i].is_unsigned && ops[i].size != SIZE_D) begin
          int bits;
          bits = 8 * bytes_of(ops[i].size);
          if (value[bits-1]) value = value | (~64'd0 << bits);
        end
        ops[i].expected = value;
      end
    end
  endtask

  // Clock and reset
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Cache model: performs an access when it takes it and answers out of order
  always @(posedge clk) begin
    automatic answer_t answer;
    automatic int lanes[$];
    if (!rst_n) begin
      pending.delete();
      outstanding = '0;
      dc_resp_valid <= '0;
      dc_req_ready  <= '0;
    end else begin
      // Check that stores presented together share no byte
      for (int l = 0; l < DC_LANES; l++) begin
        for (int m = 0; m < l; m++) begin
          if (dc_req_valid[l] && dc_req_valid[m] && dc_req[l].op == DC_STORE &&
              dc_req[m].op == DC_STORE && (dc_req[l].paddr >> 3) == (dc_req[m].paddr >> 3) &&
              (dc_req[l].mask & dc_req[m].mask) != 0)
            fail($sformatf("stores on lanes %0d and %0d share a byte", m, l));
        end
      end

      // Count the stores taken this cycle
      stores_taken = 0;
      for (int l = 0; l < DC_LANES; l++) begin
        if (dc_req_valid[l] && dc_req_ready[l] && dc_req[l].op == DC_STORE) stores_taken++;
      end
      if (stores_taken > 1) wide_drain_cycles++;
      if (stores_taken > max_stores_taken) max_stores_taken = stores_taken;

      for (int l = 0; l < DC_LANES; l++) begin
        if (dc_req_valid[l] && dc_req_ready[l]) begin
          longint unsigned word;
          int base;
          base = int'(dc_req[l].paddr) & ~7;
          if (outstanding[dc_req[l].tag]) fail($sformatf("tag %0d reused", dc_req[l].tag));
          outstanding[dc_req[l].tag] = 1'b1;
          word = '0;
          for (int b = 0; b < 8; b++) word[8*b+:8] = memory[base+b];
          if (dc_req[l].op == DC_STORE) begin
            for (int b = 0; b < 8; b++) begin
              if (dc_req[l].mask[b]) memory[base+b] = dc_req[l].data[8*b+:8];
            end
          end else if (dc_req[l].op != DC_LOAD) begin
            fail($sformatf("unexpected cache operation %s", dc_req[l].op.name()));
          end
          answer.tag = dc_req[l].tag;
          answer.data = word;
          answer.due = cycle +
              (($urandom_range(99) < miss_percent) ? $urandom_range(30, 10) : $urandom_range(3, 1));
          pending.push_back(answer);
        end
      end
      for (int l = 0; l < DC_LANES; l++) lanes.push_back(l);
      lanes.shuffle();
      dc_resp_valid <= '0;
      for (int i = 0; i < pending.size() && lanes.size() > 0; i++) begin
        if (pending[i].due <= cycle) begin
          int lane;
          lane = lanes.pop_front();
          dc_resp_valid[lane] <= 1'b1;
          dc_resp[lane] <= '{tag: pending[i].tag, data: pending[i].data, error: 1'b0};
          outstanding[pending[i].tag] = 1'b0;
          pending.delete(i);
          i--;
        end
      end
      for (int l = 0; l < DC_LANES; l++) dc_req_ready[l] <= $urandom_range(99) >= stall_percent;
    end
  end

  // DTLB model: every page maps to itself
  always @(posedge clk) begin
    for (int l = 0; l < DC_LANES; l++) begin
      tlb_resp[l] <= '0;
      tlb_resp[l].paddr <= tlb_req[l].vaddr[PADDR_W-1:0];
      tlb_resp[l].miss <= tlb_req_valid[l] && ($urandom_range(99) < tlb_miss_percent);
    end
  end

  // Rename, dispatch, issue and commit of the program
  always @(posedge clk) begin
    automatic bit flushing = 1'b0;
    cycle++;
    alloc_valid <= 1'b0;
    dispatch_valid <= 1'b0;
    dispatch_slot_valid <= '0;
    flush <= 1'b0;
    branch <= '0;
    commit <= '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) agu[c] <= '0;

    // Take completions and results
    // A kill or flush removes micro-ops at the end of its cycle, so the design may still
    // answer for them in that cycle.
    if (rst_n) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (complete[c].valid) begin
          int i;
          i = index_of(complete[c].rob_id);
          if (i < 0) begin
            if (!flush && !branch.kill) fail("completion for a micro-op not in flight");
          end else begin
            if (complete[c].exc_valid)
              fail($sformatf("op %0d raised cause %0d", i, complete[c].exc_cause));
            if (complete[c].replay) ops[i].replay = 1'b1;
            if (ops[i].state == ST_ISSUED) ops[i].state = ST_COMPLETE;
            else if (!complete[c].replay)
              fail($sformatf("op %0d completed in state %0d", i, ops[i].state));
          end
        end
        if (load_result[c].valid) begin
          int found;
          found = -1;
          for (int i = next_commit; i < next_alloc; i++) begin
            if (!ops[i].store && (ops[i].state inside {ST_ISSUED, ST_COMPLETE}) && !ops[i].value_seen &&
                prd_of(
                    i
                ) == load_result[c].prd) begin
              found = i;
            end
          end
          if (found < 0) begin
            if (!flush && !branch.kill) begin
              fail($sformatf(
                   "load result for p%0d.%0d with no load issued",
                   load_result[c].prd.subset,
                   load_result[c].prd.index
                   ));
            end
          end else begin
            // Check the value at commit, because a load marked for replay may read early
            ops[found].value_seen = 1'b1;
            if (load_result[c].prd.subset != cluster_t'(c))
              fail("load result on the wrong cluster");
            forwarded_checks++;
            ops[found].data = load_result[c].value;
          end
        end
      end

    end
    if (rst_n && !flush && !branch.kill) begin
      // Commit in order, and replay from a marked load
      begin
        int k;
        k = 0;
        while (k < COMMIT_WIDTH && next_commit < next_alloc && ops[next_commit].state == ST_COMPLETE) begin
          int i;
          i = next_commit;
          if (ops[i].replay) begin
            replays++;
            flush <= 1'b1;
            flushing = 1'b1;
            for (int j = i; j < next_alloc; j++) begin
              ops[j].state = ST_FREE;
              ops[j].replay = 1'b0;
              ops[j].value_seen = 1'b0;
            end
            next_alloc = i;
            break;
          end
          if (!ops[i].store) begin
            if (!ops[i].value_seen) break;
            if (ops[i].data != ops[i].expected) begin
              fail($sformatf(
                   "load %0d at %h size %0d read %h, expected %h",
                   i,
                   ops[i].addr,
                   bytes_of(
                       ops[i].size
                   ),
                   ops[i].data,
                   ops[i].expected
                   ));
            end
          end
          commit[k].valid <= 1'b1;
          commit[k].load  <= !ops[i].store;
          commit[k].store <= ops[i].store;
          ops[i].state = ST_COMMITTED;
          next_commit++;
          k++;
        end
      end

      // Kill the younger part of the window now and then, as a mispredicted branch would
      if (!flushing && next_alloc > next_commit + 1 && $urandom_range(999) < kill_permille) begin
        int k;
        k = $urandom_range(next_alloc, next_commit + 1);
        if (k < next_alloc) begin
          kills++;
          branch.kill <= 1'b1;
          branch.rob_id <= rob_of(k - 1);
          branch.lq_tail <= ops[k].lq_id;
          branch.sq_tail <= ops[k].sq_id;
          for (int j = k; j < next_alloc; j++) begin
            ops[j].state = ST_FREE;
            ops[j].replay = 1'b0;
            ops[j].value_seen = 1'b0;
          end
          next_alloc = k;
          flushing   = 1'b1;
        end
      end

      // Issue one dispatched micro-op per cluster
      if (!flushing) begin
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          automatic int choices[$];
          for (int i = next_commit; i < next_alloc; i++) begin
            if (ops[i].state == ST_DISPATCHED && ops[i].cluster == cluster_t'(c) &&
                ops[i].dispatch_cycle < cycle) begin
              choices.push_back(i);
            end
          end
          if (choices.size() > 0 && $urandom_range(99) < 70) begin
            int i;
            i = choices[$urandom_range(choices.size()-1)];
            ops[i].state = ST_ISSUED;
            agu[c].valid <= 1'b1;
            agu[c].cls <= ops[i].store ? UC_STORE : UC_LOAD;
            agu[c].op <= ops[i].store ? OP_STORE : OP_LOAD;
            agu[c].mem_size <= ops[i].size;
            agu[c].mem_unsigned <= ops[i].is_unsigned;
            agu[c].vaddr <= ops[i].addr;
            agu[c].data <= ops[i].data;
            agu[c].rd_valid <= !ops[i].store;
            agu[c].prd <= prd_of(i);
            agu[c].rob_id <= rob_of(i);
            agu[c].lq_id <= ops[i].lq_id;
            agu[c].sq_id <= ops[i].sq_id;
          end
        end
      end

      // Dispatch the group allocated last cycle
      if (last_group_size > 0) begin
        dispatch_valid <= 1'b1;
        for (int s = 0; s < last_group_size; s++) begin
          int i;
          i = last_group_start + s;
          if (ops[i].state == ST_ALLOCATED) begin
            ops[i].state = ST_DISPATCHED;
            ops[i].dispatch_cycle = cycle;
            dispatch_slot_valid[s] <= 1'b1;
            dispatch_uop[s] <= '0;
            dispatch_uop[s].cls <= ops[i].store ? UC_STORE : UC_LOAD;
            dispatch_uop[s].op <= ops[i].store ? OP_STORE : OP_LOAD;
            dispatch_uop[s].mem_size <= ops[i].size;
            dispatch_uop[s].mem_unsigned <= ops[i].is_unsigned;
            dispatch_uop[s].rd_valid <= !ops[i].store;
            dispatch_uop[s].prd <= prd_of(i);
            dispatch_uop[s].rob_id <= rob_of(i);
            dispatch_uop[s].lq_id <= ops[i].lq_id;
            dispatch_uop[s].sq_id <= ops[i].sq_id;
          end
        end
      end
      last_group_size = 0;

      // Allocate the next group
      previous_loads = last_loads;
      previous_stores = last_stores;
      last_loads = 0;
      last_stores = 0;
      if (!flushing && next_alloc < OPS && $urandom_range(99) < 80) begin
        int size;
        int loads;
        int stores;
        size   = $urandom_range(4, 1);
        loads  = 0;
        stores = 0;
        for (int s = 0; s < size && next_alloc + s < OPS; s++) begin
          if (ops[next_alloc+s].store) stores++;
          else loads++;
        end
        if (next_alloc + size > OPS) size = OPS - next_alloc;
        // The design's tails and free counts lag this allocation by a cycle, so keep our own
        if (resync) begin
          next_lq = lq_tail;
          next_sq = sq_tail;
          resync  = 1'b0;
        end
        if (next_alloc + size - next_commit <= WINDOW && loads + previous_loads <= int'(lq_free) &&
            stores + previous_stores <= int'(sq_free)) begin
          int lq_rank;
          int sq_rank;
          lq_rank = 0;
          sq_rank = 0;
          for (int s = 0; s < size; s++) begin
            int i;
            i = next_alloc + s;
            ops[i].lq_id = lsq_advance(next_lq, count_t'(lq_rank), LQ_DEPTH);
            ops[i].sq_id = lsq_advance(next_sq, count_t'(sq_rank), SQ_DEPTH);
            ops[i].state = ST_ALLOCATED;
            ops[i].replay = 1'b0;
            ops[i].value_seen = 1'b0;
            if (ops[i].store) sq_rank++;
            else lq_rank++;
          end
          alloc_valid <= 1'b1;
          lq_alloc_count <= count_t'(loads);
          sq_alloc_count <= count_t'(stores);
          next_lq = lsq_advance(next_lq, count_t'(loads), LQ_DEPTH);
          next_sq = lsq_advance(next_sq, count_t'(stores), SQ_DEPTH);
          last_loads = loads;
          last_stores = stores;
          last_group_start = next_alloc;
          last_group_size = size;
          next_alloc += size;
        end
      end
    end else begin
      last_group_size = 0;
      last_loads = 0;
      last_stores = 0;
      resync = 1'b1;
    end
    rob_head <= rob_of(next_commit);
  end

  // Run
  initial begin
    int seed;
    errors = 0;
    replays = 0;
    kills = 0;
    kill_permille = 20;
    if ($value$plusargs("kill=%d", kill_permille));
    forwarded_checks = 0;
    wide_drain_cycles = 0;
    max_stores_taken = 0;
    cycle = 0;
    next_alloc = 0;
    next_commit = 0;
    last_group_size = 0;
    last_loads = 0;
    last_stores = 0;
    resync = 1'b1;
    stall_percent = 20;
    miss_percent = 10;
    tlb_miss_percent = 5;
    if ($value$plusargs("stall=%d", stall_percent));
    if ($value$plusargs("miss=%d", miss_percent));
    if ($value$plusargs("tlb_miss=%d", tlb_miss_percent));
    mem_ctx = '{priv: PRIV_M, default: '0};
    branch = '0;
    alloc_valid = 1'b0;
    dispatch_valid = 1'b0;
    dispatch_slot_valid = '0;
    dispatch_uop = '0;
    agu = '0;
    commit = '0;
    flush = 1'b0;
    rob_head = '0;
    lq_alloc_count = '0;
    sq_alloc_count = '0;
    dc_resp = '0;
    tlb_resp = '0;
    generate_program();
    $display(
        "lsu_smoke: %0d loads and stores over %0d bytes, stall %0d%%, miss %0d%%, TLB miss %0d%%, kill %0d per mille",
        OPS, REGION, stall_percent, miss_percent, tlb_miss_percent, kill_permille);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (next_commit < OPS && cycle < TIMEOUT) begin
      @(posedge clk);
      if (cycle % 20000 == 0) $display("lsu_smoke: cycle %0d, %0d committed", cycle, next_commit);
    end
    if (next_commit < OPS) fail($sformatf("only %0d of %0d committed", next_commit, OPS));
    repeat (200) @(posedge clk);
    if (!store_drained) fail("stores not drained");
    for (int a = 0; a < MEMORY; a++) begin
      if (memory[a] != reference[a])
        fail($sformatf("memory at %h is %h, expected %h", a, memory[a], reference[a]));
    end
    $display("lsu_smoke: %0d cycles, %0d load results, %0d replays, %0d kills", cycle,
             forwarded_checks, replays, kills);
    $display("lsu_smoke: %0d cycles with more than one store taken, at most %0d in a cycle",
             wide_drain_cycles, max_stores_taken);
    if (max_stores_taken < 2) fail("the drain never had two stores taken in one cycle");
    if (errors == 0) $display("lsu_smoke: passed");
    else $fatal(1, "lsu_smoke: failed with %0d errors", errors);
    $finish;
  end

endmodule
