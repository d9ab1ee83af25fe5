// Rename and free list testbench

module tb_rename
  import fl_pkg::*;
#(
    parameter int SUBSET_SIZE   = SUBSET_SIZE_DEFAULT,
    parameter int SCHED_DEPTH   = SCHED_DEPTH_DEFAULT,
    parameter int LQ_DEPTH      = LQ_DEPTH_DEFAULT,
    parameter int SQ_DEPTH      = SQ_DEPTH_DEFAULT,
    parameter int NUM_CHECKPOINTS = NUM_CHECKPOINTS_DEFAULT,
    parameter int RANDOM_CYCLES = 24000
);

  localparam int RING_PTR_W = PREG_IDX_W + 1;
  localparam int FREE_COUNT_W = PREG_IDX_W + 1;
  localparam int SUBSET_LIMIT = 1 << PREG_IDX_W;
  localparam int HISTORY = 7;
  localparam int WINDOW = CLUSTER_GROUP_LIMIT;

  // Clock and DUT ports
  logic clk = 1'b0;
  always #5 clk = !clk;

  logic rst_n;
  logic group_valid;
  logic [RENAME_WIDTH-1:0] group_slot_valid;
  uop_t [RENAME_WIDTH-1:0] group_uop;
  count_t [NUM_CLUSTERS-1:0] group_writers;
  logic group_ready;
  count_t group_placed;
  logic [ROB_COUNT_W-1:0] rob_free;
  rob_id_t rob_tail;
  logic rob_alloc_valid;
  count_t rob_alloc_count;
  lsq_count_t lq_free;
  lsq_count_t sq_free;
  lq_id_t lq_tail;
  sq_id_t sq_tail;
  count_t lq_alloc_count;
  count_t sq_alloc_count;
  logic [NUM_CLUSTERS-1:0][SCHED_COUNT_W-1:0] sched_count;
  logic dispatch_valid;
  logic [RENAME_WIDTH-1:0] dispatch_slot_valid;
  uop_t [RENAME_WIDTH-1:0] dispatch_uop;
  wakeup_t [NUM_CLUSTERS-1:0][RESULTS_PER_CLUSTER-1:0] wakeup;
  commit_reg_t [COMMIT_WIDTH-1:0] commit;
  logic flush;
  branch_bcast_t branch;
  logic restore_valid;
  areg_mask_t restore_bit1;
  areg_mask_t restore_bit0;
  logic ckpt_save_valid;
  ckpt_id_t ckpt_save_id;
  preg_t [ARCH_REGS-1:1] ckpt_map;
  logic [NUM_CLUSTERS-1:0][RING_PTR_W-1:0] ckpt_head;
  lq_id_t ckpt_lq_tail;
  sq_id_t ckpt_sq_tail;
  bmask_t ckpt_mask;
  preg_t [ARCH_REGS-1:1] ckpt_restore_map;
  logic [NUM_CLUSTERS-1:0][RING_PTR_W-1:0] ckpt_restore_head;
  bmask_t ckpt_restore_mask;
  lq_id_t ckpt_restore_lq_tail;
  sq_id_t ckpt_restore_sq_tail;

  fl_rename #(
      .SUBSET_SIZE(SUBSET_SIZE),
      .SCHED_DEPTH(SCHED_DEPTH),
      .LQ_DEPTH   (LQ_DEPTH),
      .SQ_DEPTH   (SQ_DEPTH),
      .NUM_CHECKPOINTS(NUM_CHECKPOINTS)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .i_group_valid        (group_valid),
      .i_group_slot_valid   (group_slot_valid),
      .i_group_uop          (group_uop),
      .i_group_writers      (group_writers),
      .o_group_ready        (group_ready),
      .o_group_placed       (group_placed),
      .i_rob_free           (rob_free),
      .i_rob_tail           (rob_tail),
      .o_rob_alloc_valid    (rob_alloc_valid),
      .o_rob_alloc_count    (rob_alloc_count),
      .i_lq_free            (lq_free),
      .i_sq_free            (sq_free),
      .i_lq_tail            (lq_tail),
      .i_sq_tail            (sq_tail),
      .o_lq_alloc_count     (lq_alloc_count),
      .o_sq_alloc_count     (sq_alloc_count),
      .i_sched_occupancy    (sched_count),
      .o_dispatch_valid     (dispatch_valid),
      .o_dispatch_slot_valid(dispatch_slot_valid),
      .o_dispatch_uop       (dispatch_uop),
      .i_wakeup             (wakeup),
      .i_commit             (commit),
      .i_flush              (flush),
      .i_branch             (branch),
      .o_restore_valid      (restore_valid),
      .o_restore_bit1       (restore_bit1),
      .o_restore_bit0       (restore_bit0),
      .o_ckpt_save_valid    (ckpt_save_valid),
      .o_ckpt_save_id       (ckpt_save_id),
      .o_ckpt_map           (ckpt_map),
      .o_ckpt_head          (ckpt_head),
      .o_ckpt_lq_tail       (ckpt_lq_tail),
      .o_ckpt_sq_tail       (ckpt_sq_tail),
      .o_ckpt_mask          (ckpt_mask),
      .i_ckpt_restore_map   (ckpt_restore_map),
      .i_ckpt_restore_head  (ckpt_restore_head),
      .i_ckpt_restore_mask  (ckpt_restore_mask)
  );

  // Checkpoint store, read at the killed branch as the recovery unit reads it
  fl_ckpt #(
      .NUM_CHECKPOINTS(NUM_CHECKPOINTS)
  ) u_ckpt (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_save_valid  (ckpt_save_valid),
      .i_save_id     (ckpt_save_id),
      .i_save_map    (ckpt_map),
      .i_save_head   (ckpt_head),
      .i_save_lq_tail(ckpt_lq_tail),
      .i_save_sq_tail(ckpt_sq_tail),
      .i_save_mask   (ckpt_mask),
      .i_clear       (branch.clear),
      .i_read_id     (branch.kill_id),
      .o_map         (ckpt_restore_map),
      .o_head        (ckpt_restore_head),
      .o_lq_tail     (ckpt_restore_lq_tail),
      .o_sq_tail     (ckpt_restore_sq_tail),
      .o_mask        (ckpt_restore_mask)
  );

  // Free list state seen through the hierarchy
  logic [NUM_CLUSTERS-1:0][FREE_COUNT_W-1:0] dut_count;
  logic [NUM_CLUSTERS-1:0][WINDOW-1:0][PREG_IDX_W-1:0] dut_window;

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_probe
    assign dut_count[c]  = dut.g_list[c].u_freelist.o_count;
    assign dut_window[c] = dut.g_list[c].u_freelist.o_window;
  end

  // Reference model
  typedef struct packed {
    logic rd_valid;
    areg_t rd;
    preg_t prd;
    preg_t old_prd;
    rob_id_t rob_id;
    logic branch;
    logic lq_holder;
    logic sq_holder;
  } rob_entry_t;

  class Checkpoint;
    rob_id_t branch_rob_id;
    preg_t map[ARCH_REGS];
    int allocations[NUM_CLUSTERS];
    lq_id_t lq_tail;
    sq_id_t sq_tail;
    int id;
    bmask_t mask;
    bit captured;
    bit resolved;
  endclass

  typedef struct {
    int size;
    int cluster[RENAME_WIDTH];
    int rd[RENAME_WIDTH];
    int src1[RENAME_WIDTH];
    int src2[RENAME_WIDTH];
    uop_class_e cls[RENAME_WIDTH];
  } group_spec_t;

  int free_q[NUM_CLUSTERS][$];
  int inflight_q[NUM_CLUSTERS][$];
  int allocations[NUM_CLUSTERS];
  bit live[NUM_CLUSTERS][SUBSET_LIMIT];
  bit busy[NUM_CLUSTERS][SUBSET_LIMIT];
  preg_t map_m[ARCH_REGS];
  preg_t retired_m[ARCH_REGS];
  rob_entry_t rob_q[$];
  rob_id_t tail_m;
  bmask_t mask_m;
  lq_id_t lq_head_m;
  lq_id_t lq_tail_m;
  sq_id_t sq_head_m;
  sq_id_t sq_tail_m;
  int sched_occupancy[NUM_CLUSTERS];
  int sched_arriving[NUM_CLUSTERS];
  int sched_leaving[NUM_CLUSTERS];
  int history[$];
  Checkpoint ckpts[$];
  group_spec_t forced_q[$];

  // Group held in the steering register
  bit s_valid;
  logic [RENAME_WIDTH-1:0] s_slot_valid;
  uop_t [RENAME_WIDTH-1:0] s_uop;
  count_t [NUM_CLUSTERS-1:0] s_writers;

  // Expected registered outputs
  bit exp_dispatch_valid;
  logic [RENAME_WIDTH-1:0] exp_dispatch_slot_valid;
  uop_t [RENAME_WIDTH-1:0] exp_dispatch_uop;
  bit exp_ckpt_save;

  // Knobs
  int group_pct;
  int writer_pct;
  int cluster_mask;
  int areg_span;
  int system_pct;
  int branch_pct;
  int commit_pct;
  int rob_stall_pct;
  int lsq_stall_pct;
  int freed_pct;
  int wake_pct;
  int flush_per_mille;
  int restore_per_mille;
  int clear_pct;
  int reset_per_mille;

  // Requests from directed phases
  bit request_reset;
  bit request_flush;
  bit request_restore;
  int request_sched_empty;

  // Decisions of the current cycle
  int commit_taken;
  bit restore_now;
  Checkpoint restore_target;
  Checkpoint cleared_now[$];
  bit woken[NUM_CLUSTERS][SUBSET_LIMIT];
  bit woken_late[NUM_CLUSTERS][SUBSET_LIMIT];

  // Statistics
  longint checks;
  int errors;
  int fired_groups;
  int renamed_uops;
  int list_waits;
  int sched_waits;
  int queue_waits;
  int partial_groups;
  int flushes;
  int restores;
  int clears;
  int ckpt_waits;
  int resets;
  int cycle_count;

  // Report a mismatch and stop after a few
  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle_count, what);
      if (errors >= 10) begin
        $fatal(1, "rename: %0d passed, %0d failed", checks - errors, errors);
      end
    end
  endfunction

  // Count a pass without building the message
  `define CHECK(cond, msg) if (cond) checks++; else check(1'b0, msg);

  function automatic preg_t make_preg(int subset, int index);
    preg_t p;
    p.subset = cluster_t'(subset);
    p.index  = PREG_IDX_W'(index);
    return p;
  endfunction

  function automatic int chance(int pct);
    return int'(($urandom % 100) < pct);
  endfunction

  // Reset state of the model
  function automatic void model_reset();
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      free_q[c].delete();
      inflight_q[c].delete();
      allocations[c] = 0;
      sched_occupancy[c] = 0;
      sched_arriving[c] = 0;
      for (int x = 0; x < SUBSET_LIMIT; x++) begin
        busy[c][x] = 1'b0;
        live[c][x] = 1'b0;
        woken_late[c][x] = 1'b0;
      end
    end
    for (int a = 1; a < ARCH_REGS; a++) begin
      map_m[a] =
          make_preg(a % NUM_CLUSTERS, (a / NUM_CLUSTERS) - ((a % NUM_CLUSTERS == 0) ? 1 : 0));
      retired_m[a] = map_m[a];
      live[map_m[a].subset][map_m[a].index] = 1'b1;
    end
    map_m[0] = '0;
    retired_m[0] = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int x = 0; x < SUBSET_SIZE; x++) begin
        if (!live[c][x]) begin
          free_q[c].push_back(x);
        end
      end
    end
    rob_q.delete();
    tail_m = '0;
    lq_head_m = '0;
    lq_tail_m = '0;
    sq_head_m = '0;
    sq_tail_m = '0;
    history.delete();
    ckpts.delete();
    mask_m = '0;
    s_valid = 1'b0;
    exp_dispatch_valid = 1'b0;
    exp_ckpt_save = 1'b0;
  endfunction

  // Every register of a subset is free, in flight or retired, exactly once
  function automatic void check_conservation();
    int seen[SUBSET_LIMIT];
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int x = 0; x < SUBSET_SIZE; x++) begin
        seen[x] = 0;
      end
      foreach (free_q[c][i]) seen[free_q[c][i]]++;
      foreach (inflight_q[c][i]) seen[inflight_q[c][i]]++;
      for (int a = 1; a < ARCH_REGS; a++) begin
        if (retired_m[a].subset == cluster_t'(c)) begin
          seen[retired_m[a].index]++;
        end
      end
      for (int x = 0; x < SUBSET_SIZE; x++) begin
        `CHECK(seen[x] == 1, $sformatf("subset %0d register %0d accounted %0d times", c, x, seen[x]
               ))
      end
    end
  endfunction

  // Next ROB id
  function automatic rob_id_t rob_next(rob_id_t id, int step);
    rob_id_t r;
    int index;
    index  = int'(id.index) + step;
    r.wrap = id.wrap;
    if (index >= ROB_DEPTH) begin
      index -= ROB_DEPTH;
      r.wrap = !id.wrap;
    end
    r.index = ROB_IDX_W'(index);
    return r;
  endfunction

  // Step a queue pointer and count the entries between two pointers
  function automatic lsq_id_t queue_next(lsq_id_t id, int step, int depth);
    lsq_id_t r;
    int index;
    index  = int'(id.index) + step;
    r.wrap = id.wrap;
    if (index >= depth) begin
      index -= depth;
      r.wrap = !id.wrap;
    end
    r.index = LSQ_IDX_W'(index);
    return r;
  endfunction

  function automatic int queue_used(lsq_id_t head, lsq_id_t tail, int depth);
    return int'(tail.index) - int'(head.index) + ((head.wrap != tail.wrap) ? depth : 0);
  endfunction

  function automatic bit holds_lq(uop_class_e cls);
    return cls inside {UC_LOAD, UC_LR};
  endfunction

  function automatic bit holds_sq(uop_class_e cls);
    return cls inside {UC_STORE, UC_AMO, UC_SC};
  endfunction

  // Memory classes in a random mix, with the data part ahead of its address part
  function automatic uop_class_e random_memory_class();
    int pick;
    pick = int'($urandom % 10);
    if (pick < 4) return UC_LOAD;
    if (pick < 7) return UC_STORE;
    if (pick < 8) return UC_LR;
    if (pick < 9) return UC_AMO;
    return UC_SC;
  endfunction

  function automatic int pick_areg();
    return 1 + int'($urandom % areg_span);
  endfunction

  // Random group shaped like the steering output. Steering never cuts between the data part and
  // the address part of an AMO or SC, so the two always share a group.
  function automatic group_spec_t random_spec();
    group_spec_t spec;
    int per_cluster[NUM_CLUSTERS];
    int target;
    uop_class_e address_part;
    bit pair_open;
    for (int c = 0; c < NUM_CLUSTERS; c++) per_cluster[c] = 0;
    target = chance(40) ? RENAME_WIDTH : 1 + int'($urandom % RENAME_WIDTH);
    spec.size = 0;
    pair_open = 1'b0;
    address_part = UC_AMO;
    for (int s = 0; s < target; s++) begin
      int c;
      int tries;
      c = int'($urandom % NUM_CLUSTERS);
      tries = 0;
      while ((((cluster_mask >> c) & 1) == 0 || per_cluster[c] >= CLUSTER_GROUP_LIMIT) &&
             tries < 16) begin
        c = int'($urandom % NUM_CLUSTERS);
        tries++;
      end
      if (((cluster_mask >> c) & 1) == 0 || per_cluster[c] >= CLUSTER_GROUP_LIMIT) begin
        // Turn a data part whose address part found no cluster into an ALU micro-op
        if (pair_open) spec.cls[s-1] = UC_ALU;
        break;
      end
      per_cluster[c]++;
      spec.cluster[s] = c;
      spec.rd[s] = chance(writer_pct) ? pick_areg() : 0;
      spec.src1[s] = chance(70) ? (chance(5) ? 0 : pick_areg()) : 0;
      spec.src2[s] = chance(50) ? pick_areg() : 0;
      spec.size = s + 1;

      // Close an open AMO or SC with its address part
      if (pair_open) begin
        spec.cls[s] = address_part;
        pair_open = 1'b0;
        continue;
      end

      spec.cls[s] = chance(system_pct) ? UC_SYSTEM : (chance(30) ? random_memory_class() : UC_ALU);
      if ((spec.cls[s] inside {UC_AMO, UC_SC}) && s + 1 < target) begin
        address_part = spec.cls[s];
        pair_open = 1'b1;
        spec.cls[s] = UC_STDATA;
        spec.rd[s] = 0;
        continue;
      end else if (spec.cls[s] inside {UC_AMO, UC_SC}) begin
        spec.cls[s] = UC_STORE;
      end
      if (spec.cls[s] == UC_STORE) begin
        spec.rd[s] = 0;
      end
      if (chance(branch_pct)) begin
        spec.cls[s] = chance(50) ? UC_BRANCH : UC_JUMP;
        break;
      end
    end
    return spec;
  endfunction

  // Fill the steering register from a spec, with decode distances
  function automatic void load_group(group_spec_t spec);
    s_valid = 1'b1;
    s_slot_valid = '0;
    s_writers = '0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      uop_t u;
      u = '0;
      u.pc = {$urandom, $urandom};
      u.word = $urandom;
      u.pred_npc = {$urandom, $urandom};
      u.imm = $urandom;
      u.psrc1 = preg_t'($urandom);
      u.psrc2 = preg_t'($urandom);
      u.prd = preg_t'($urandom);
      u.old_prd = preg_t'($urandom);
      u.rob_id = rob_id_t'($urandom);
      u.bmask = bmask_t'($urandom);
      u.lq_id = lq_id_t'($urandom);
      if (s < spec.size) begin
        s_slot_valid[s] = 1'b1;
        u.cls = spec.cls[s];
        u.op = (spec.cls[s] == UC_BRANCH) ? OP_BEQ : (spec.cls[s] == UC_JUMP) ? OP_JAL : OP_ADD;
        u.compressed = 1'($urandom);
        u.use_imm = 1'($urandom);
        u.swap = 1'($urandom);
        u.first = 1'b1;
        u.last = 1'b1;
        u.needs_ckpt = (spec.cls[s] == UC_BRANCH) || (spec.cls[s] == UC_JUMP);
        u.cluster = cluster_t'(spec.cluster[s]);
        u.rd_valid = (spec.rd[s] != 0) && (spec.cls[s] != UC_BRANCH);
        u.rd = u.rd_valid ? areg_t'(spec.rd[s]) : areg_t'($urandom);
        u.src1_valid = (spec.src1[s] != 0);
        u.src1 = areg_t'(spec.src1[s]);
        u.src2_valid = (spec.src2[s] != 0);
        u.src2 = areg_t'(spec.src2[s]);
        u.form = (u.src1_valid && u.src2_valid) ? FORM_FIXED :
            (u.src1_valid || u.src2_valid) ? FORM_ONE : FORM_NONE;
        for (int d = 1; d <= HISTORY; d++) begin
          if (history.size() >= d) begin
            if (u.src1_valid && u.src1_dist == '0 && history[history.size()-d] == spec.src1[s]) begin
              u.src1_dist = dist_t'(d);
            end
            if (u.src2_valid && u.src2_dist == '0 && history[history.size()-d] == spec.src2[s]) begin
              u.src2_dist = dist_t'(d);
            end
          end
        end
        history.push_back(u.rd_valid ? int'(u.rd) : 0);
        if (history.size() > HISTORY) void'(history.pop_front());
        if (u.rd_valid) s_writers[u.cluster] = s_writers[u.cluster] + 1'b1;
      end else begin
        u.cls = uop_class_e'($urandom % 13);
        u.rd_valid = 1'($urandom);
        u.rd = areg_t'($urandom);
        u.cluster = cluster_t'($urandom);
      end
      s_uop[s] = u;
    end
  endfunction

  // Drive garbage on every input, as during reset
  function automatic void drive_random_inputs();
    group_valid = 1'($urandom);
    group_slot_valid = RENAME_WIDTH'($urandom);
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      group_uop[s] = {
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      };
    end
    group_writers = {NUM_CLUSTERS{count_t'($urandom % 5)}};
    rob_free = ROB_COUNT_W'($urandom);
    rob_tail = rob_id_t'($urandom);
    lq_free = lsq_count_t'($urandom);
    sq_free = lsq_count_t'($urandom);
    lq_tail = lq_id_t'($urandom);
    sq_tail = sq_id_t'($urandom);
    sched_count = (NUM_CLUSTERS * SCHED_COUNT_W)'({$urandom, $urandom});
    wakeup = {$urandom, $urandom, $urandom, $urandom};
    commit = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    flush = 1'($urandom);
    branch = branch_bcast_t'({$urandom, $urandom});
  endfunction

  // Lowest free checkpoint of the model, or -1
  function automatic int free_ckpt();
    for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
      if (!mask_m[k]) return k;
    end
    return -1;
  endfunction

  // Compare the registered outputs with the model, with this cycle's clears applied
  task automatic check_registered();
    `CHECK(dispatch_valid == exp_dispatch_valid, $sformatf("dispatch valid %0b, expected %0b",
                                                           dispatch_valid, exp_dispatch_valid))
    if (dispatch_valid && exp_dispatch_valid) begin
      check(dispatch_slot_valid == exp_dispatch_slot_valid, "dispatch slot valid");
      for (int s = 0; s < RENAME_WIDTH; s++) begin
        if (exp_dispatch_slot_valid[s]) begin
          uop_t got;
          uop_t want;
          got  = dispatch_uop[s];
          want = exp_dispatch_uop[s];
          want.bmask = want.bmask & ~branch.clear;
          `CHECK(got.bmask == want.bmask && got.ckpt == want.ckpt, $sformatf(
                 "slot %0d branch mask %h checkpoint %0d, expected %h and %0d", s, got.bmask,
                 got.ckpt, want.bmask, want.ckpt))
          `CHECK(got.lq_id == want.lq_id && got.sq_id == want.sq_id, $sformatf(
                 "slot %0d queue entries %0d and %0d, expected %0d and %0d", s, got.lq_id,
                 got.sq_id, want.lq_id, want.sq_id))
          `CHECK(got.psrc1 == want.psrc1 && got.src1_ready == want.src1_ready,
                 $sformatf("slot %0d psrc1 %0d:%0d ready %0b, expected %0d:%0d ready %0b", s,
                           got.psrc1.subset, got.psrc1.index, got.src1_ready, want.psrc1.subset,
                           want.psrc1.index, want.src1_ready))
          `CHECK(got.psrc2 == want.psrc2 && got.src2_ready == want.src2_ready,
                 $sformatf("slot %0d psrc2 %0d:%0d ready %0b, expected %0d:%0d ready %0b", s,
                           got.psrc2.subset, got.psrc2.index, got.src2_ready, want.psrc2.subset,
                           want.psrc2.index, want.src2_ready))
          `CHECK(got.prd == want.prd, $sformatf("slot %0d prd %0d:%0d, expected %0d:%0d", s,
                                                got.prd.subset, got.prd.index, want.prd.subset,
                                                want.prd.index))
          `CHECK(got.old_prd == want.old_prd,
                 $sformatf("slot %0d old_prd %0d:%0d, expected %0d:%0d", s, got.old_prd.subset,
                           got.old_prd.index, want.old_prd.subset, want.old_prd.index))
          `CHECK(got.rob_id == want.rob_id, $sformatf("slot %0d rob_id", s))
          `CHECK(got == want, $sformatf("slot %0d micro-op fields", s))
        end
      end
    end

    `CHECK(!rst_n || ckpt_save_valid == exp_ckpt_save, $sformatf(
           "checkpoint save %0b, expected %0b", ckpt_save_valid, exp_ckpt_save))
    if (rst_n && ckpt_save_valid && exp_ckpt_save && ckpts.size() > 0) begin
      Checkpoint ck;
      ck = ckpts[ckpts.size()-1];
      ck.captured = 1'b1;
      `CHECK(int'(ckpt_save_id) == ck.id, $sformatf("checkpoint saved as %0d, expected %0d",
                                                    ckpt_save_id, ck.id))
      `CHECK(ckpt_mask == ck.mask, $sformatf("checkpoint %0d saved with mask %h, expected %h",
                                             ck.id, ckpt_mask, ck.mask))
      `CHECK(ckpt_lq_tail == ck.lq_tail && ckpt_sq_tail == ck.sq_tail, $sformatf(
             "checkpoint %0d saved with queue tails %0d and %0d, expected %0d and %0d", ck.id,
             ckpt_lq_tail, ckpt_sq_tail, ck.lq_tail, ck.sq_tail))
      for (int a = 1; a < ARCH_REGS; a++) begin
        `CHECK(ckpt_map[a] == ck.map[a], $sformatf("checkpoint map entry x%0d", a))
      end
    end

    // The store's copy of the killed branch's checkpoint
    if (rst_n && restore_now && !flush) begin
      for (int a = 1; a < ARCH_REGS; a++) begin
        `CHECK(ckpt_restore_map[a] == restore_target.map[a], $sformatf(
               "checkpoint %0d map entry x%0d", restore_target.id, a))
      end
      `CHECK(ckpt_restore_mask == restore_target.mask, $sformatf(
             "checkpoint %0d mask %h, expected %h", restore_target.id, ckpt_restore_mask,
             restore_target.mask))
      `CHECK(ckpt_restore_lq_tail == restore_target.lq_tail &&
             ckpt_restore_sq_tail == restore_target.sq_tail, $sformatf(
             "checkpoint %0d queue tails", restore_target.id))
    end

    // Free lists against the model queues
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      `CHECK(int'(dut_count[c]) == free_q[c].size(), $sformatf(
             "subset %0d free count %0d, expected %0d", c, dut_count[c], free_q[c].size()))
      for (int k = 0; k < WINDOW; k++) begin
        if (k < free_q[c].size()) begin
          `CHECK(int'(dut_window[c][k]) == free_q[c][k],
                 $sformatf("subset %0d window entry %0d is %0d, expected %0d", c, k,
                           dut_window[c][k], free_q[c][k]))
        end
      end
    end
  endtask

  // A branch resolved correctly before this cycle, or has no checkpoint left
  function automatic bit branch_resolved(rob_id_t rob_id);
    foreach (ckpts[i]) begin
      if (ckpts[i].branch_rob_id == rob_id) return ckpts[i].resolved;
    end
    return 1'b1;
  endfunction

  // Choose and drive the inputs of this cycle
  task automatic drive_inputs();
    int wakes;
    int commit_limit;
    Checkpoint candidates[$];

    if (request_reset || (reset_per_mille > 0 && ($urandom % 1000) < reset_per_mille)) begin
      request_reset = 1'b0;
      rst_n = 1'b0;
      drive_random_inputs();
      return;
    end
    rst_n = 1'b1;

    // Steering register
    if (!s_valid) begin
      if (forced_q.size() > 0) begin
        load_group(forced_q.pop_front());
      end else if (chance(group_pct)) begin
        group_spec_t spec;
        spec = random_spec();
        if (spec.size > 0) load_group(spec);
      end
    end
    group_valid = s_valid;
    group_slot_valid = s_valid ? s_slot_valid : RENAME_WIDTH'($urandom);
    group_uop = s_uop;
    group_writers = s_writers;

    // Flush, or a kill of one checkpoint and the clear of older ones
    flush = request_flush || (($urandom % 1000) < flush_per_mille);
    request_flush = 1'b0;
    restore_now = 1'b0;
    restore_target = null;
    if (!flush && (request_restore || (($urandom % 1000) < restore_per_mille))) begin
      foreach (ckpts[i]) begin
        if (ckpts[i].captured && !ckpts[i].resolved) candidates.push_back(ckpts[i]);
      end
      if (candidates.size() > 0) begin
        restore_target = candidates[$urandom%candidates.size()];
        restore_now = 1'b1;
        request_restore = 1'b0;
      end
    end
    cleared_now.delete();
    if (!flush) begin
      foreach (ckpts[i]) begin
        if (restore_now && ckpts[i] == restore_target) break;
        if (ckpts[i].captured && !ckpts[i].resolved && cleared_now.size() < NUM_CLUSTERS &&
            chance(clear_pct)) begin
          cleared_now.push_back(ckpts[i]);
        end
      end
    end
    branch = branch_bcast_t'({$urandom, $urandom});
    branch.kill = restore_now;
    branch.clear = '0;
    foreach (cleared_now[i]) branch.clear[cleared_now[i].id] = 1'b1;
    if (restore_now) begin
      branch.kill_id = ckpt_id_t'(restore_target.id);
      branch.rob_id  = restore_target.branch_rob_id;
    end else begin
      branch.kill_id = ckpt_id_t'($urandom % NUM_CHECKPOINTS);
    end

    // ROB space and tail
    rob_tail = tail_m;
    rob_free = ROB_COUNT_W'(ROB_DEPTH - rob_q.size());
    if (chance(rob_stall_pct)) begin
      int near;
      near = $countones(s_slot_valid) - 1 + int'($urandom % 2);
      if (chance(50) && s_valid && near < int'(rob_free)) begin
        rob_free = ROB_COUNT_W'(near);
      end else begin
        rob_free = ROB_COUNT_W'($urandom % (int'(rob_free) + 1));
      end
    end

    // Queue room and tails, sometimes cut to just short of the group's need
    lq_tail = lq_tail_m;
    sq_tail = sq_tail_m;
    lq_free = LSQ_COUNT_W'(LQ_DEPTH - queue_used(lq_head_m, lq_tail_m, LQ_DEPTH));
    sq_free = LSQ_COUNT_W'(SQ_DEPTH - queue_used(sq_head_m, sq_tail_m, SQ_DEPTH));
    if (chance(lsq_stall_pct)) begin
      int lq_need;
      int sq_need;
      lq_need = 0;
      sq_need = 0;
      for (int s = 0; s < RENAME_WIDTH; s++) begin
        if (s_valid && s_slot_valid[s]) begin
          lq_need += int'(holds_lq(s_uop[s].cls));
          sq_need += int'(holds_sq(s_uop[s].cls));
        end
      end
      if (lq_need > 0 && int'(lq_free) >= lq_need && chance(50)) begin
        lq_free = LSQ_COUNT_W'(lq_need - 1 + int'($urandom % 2));
      end else if (sq_need > 0 && int'(sq_free) >= sq_need) begin
        sq_free = LSQ_COUNT_W'(sq_need - 1 + int'($urandom % 2));
      end else begin
        lq_free = LSQ_COUNT_W'($urandom % (int'(lq_free) + 1));
      end
    end

    // Commits from the ROB head, stopping before a branch that has not resolved
    commit_limit = (rob_q.size() < COMMIT_WIDTH) ? rob_q.size() : COMMIT_WIDTH;
    for (int i = 0; i < commit_limit; i++) begin
      if (rob_q[i].branch && !branch_resolved(rob_q[i].rob_id)) begin
        commit_limit = i;
        break;
      end
    end
    commit_taken = chance(commit_pct) ? int'($urandom % (commit_limit + 1)) : 0;
    commit = '0;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      if (i < commit_taken) begin
        commit[i].valid = 1'b1;
        commit[i].rd_valid = rob_q[i].rd_valid;
        commit[i].rd = rob_q[i].rd;
        commit[i].prd = rob_q[i].prd;
        commit[i].old_prd = rob_q[i].old_prd;
      end else if (chance(30)) begin
        commit[i] = commit_reg_t'({$urandom, $urandom});
        commit[i].valid = 1'b0;
      end
    end

    // Scheduler occupancy, registered before this cycle's issues and kills
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      sched_count[c]   = SCHED_COUNT_W'(sched_occupancy[c]);
      sched_leaving[c] = 0;
      if (request_sched_empty == c) begin
        sched_leaving[c] = sched_occupancy[c];
        request_sched_empty = -1;
      end else if (chance(freed_pct)) begin
        sched_leaving[c] = chance(10) ? int'($urandom % (sched_occupancy[c] + 1)) :
            int'($urandom % 4);
        if (sched_leaving[c] > sched_occupancy[c]) sched_leaving[c] = sched_occupancy[c];
      end
    end

    // Wakeups, some aimed at this group's sources
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int x = 0; x < SUBSET_LIMIT; x++) woken[c][x] = 1'b0;
    end
    wakeup = '0;
    wakes  = chance(wake_pct) ? int'($urandom % 13) : 0;
    for (int w = 0; w < wakes; w++) begin
      int c;
      int r;
      preg_t tag;
      r = int'($urandom % RESULTS_PER_CLUSTER);
      if (s_valid && chance(50)) begin
        int s;
        s   = int'($urandom % RENAME_WIDTH);
        tag = map_m[s_uop[s].src1];
        if (chance(50)) tag = map_m[s_uop[s].src2];
      end else begin
        tag = make_preg(int'($urandom % NUM_CLUSTERS), int'($urandom % SUBSET_SIZE));
      end
      // Send the tag from the cluster that writes its subset
      c = int'(tag.subset);
      wakeup[c][r].valid = 1'b1;
      wakeup[c][r].tag   = tag;
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int r = 0; r < RESULTS_PER_CLUSTER; r++) begin
        if (wakeup[c][r].valid) woken[wakeup[c][r].tag.subset][wakeup[c][r].tag.index] = 1'b1;
      end
    end
  endtask

  // Rename the placed slots in the model, one micro-op after another
  function automatic void model_rename(logic [RENAME_WIDTH-1:0] placed);
    bit fresh[NUM_CLUSTERS][SUBSET_LIMIT];
    lq_id_t lq_next;
    sq_id_t sq_next;
    lq_next = lq_tail_m;
    sq_next = sq_tail_m;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int x = 0; x < SUBSET_LIMIT; x++) fresh[c][x] = 1'b0;
    end
    exp_dispatch_slot_valid = placed;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      uop_t u;
      u = s_uop[s];
      if (placed[s]) begin
        u.psrc1 = '0;
        u.src1_ready = 1'b1;
        if (u.src1_valid && u.src1 != '0) begin
          u.psrc1 = map_m[u.src1];
          u.src1_ready = !fresh[u.psrc1.subset][u.psrc1.index] &&
              (!busy[u.psrc1.subset][u.psrc1.index] || woken_late[u.psrc1.subset][u.psrc1.index]);
        end
        u.psrc2 = '0;
        u.src2_ready = 1'b1;
        if (u.src2_valid && u.src2 != '0) begin
          u.psrc2 = map_m[u.src2];
          u.src2_ready = !fresh[u.psrc2.subset][u.psrc2.index] &&
              (!busy[u.psrc2.subset][u.psrc2.index] || woken_late[u.psrc2.subset][u.psrc2.index]);
        end
        u.prd = '0;
        u.old_prd = '0;
        if (u.rd_valid) begin
          int index;
          index = free_q[u.cluster].pop_front();
          `CHECK(!live[u.cluster][index], $sformatf("model hands out live register %0d:%0d",
                                                    u.cluster, index))
          live[u.cluster][index] = 1'b1;
          inflight_q[u.cluster].push_back(index);
          allocations[u.cluster]++;
          u.prd = make_preg(u.cluster, index);
          u.old_prd = map_m[u.rd];
          map_m[u.rd] = u.prd;
          fresh[u.cluster][index] = 1'b1;
        end
        u.rob_id = rob_next(tail_m, s);
        u.bmask  = mask_m & ~branch.clear;
        u.ckpt   = u.needs_ckpt ? ckpt_id_t'(free_ckpt()) : '0;
        u.lq_id  = lq_next;
        u.sq_id  = sq_next;
        if (holds_lq(u.cls)) lq_next = queue_next(lq_next, 1, LQ_DEPTH);
        if (holds_sq(u.cls)) sq_next = queue_next(sq_next, 1, SQ_DEPTH);
      end
      exp_dispatch_uop[s] = u;
    end
    lq_tail_m = lq_next;
    sq_tail_m = sq_next;

    // Mark the new registers busy after the wakeups of the last cycle
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int x = 0; x < SUBSET_LIMIT; x++) begin
        busy[c][x] = (busy[c][x] && !woken_late[c][x]) || fresh[c][x];
      end
    end
  endfunction

  // Give registers allocated after a point back to the front of the list
  function automatic void return_younger(int c, int count);
    for (int i = 0; i < count; i++) begin
      int index;
      index = inflight_q[c].pop_back();
      live[c][index] = 1'b0;
      free_q[c].push_front(index);
    end
  endfunction

  // Move the unplaced rest of the group to the front of the steering register
  function automatic void keep_rest(int placed_size);
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      if (s + placed_size < RENAME_WIDTH) begin
        s_uop[s] = s_uop[s+placed_size];
        s_slot_valid[s] = s_slot_valid[s+placed_size];
      end else begin
        s_slot_valid[s] = 1'b0;
      end
    end
    s_writers = '0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      if (s_slot_valid[s] && s_uop[s].rd_valid) begin
        s_writers[s_uop[s].cluster] = s_writers[s_uop[s].cluster] + 1'b1;
      end
    end
  endfunction

  // Model the effect of this cycle
  task automatic update_model();
    bit expected_fire;
    int size;
    bit group_checkpoint;
    int need[NUM_CLUSTERS];
    logic [RENAME_WIDTH-1:0] placed;
    int placed_size;
    int placed_lq;
    int placed_sq;
    bit placed_checkpoint;
    int placed_need[NUM_CLUSTERS];

    if (!rst_n) begin
      check(!group_ready, "group taken during reset");
      model_reset();
      return;
    end

    // Fire decision
    size = 0;
    group_checkpoint = 1'b0;
    for (int c = 0; c < NUM_CLUSTERS; c++) need[c] = 0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      if (s_slot_valid[s]) begin
        size++;
        if (s_uop[s].cls != UC_SYSTEM) need[s_uop[s].cluster]++;
        if (s_uop[s].needs_ckpt) group_checkpoint = 1'b1;
      end
    end

    // Leading slots whose load and store queue entries are free
    placed = '0;
    placed_size = 0;
    placed_lq = 0;
    placed_sq = 0;
    placed_checkpoint = 1'b0;
    for (int c = 0; c < NUM_CLUSTERS; c++) placed_need[c] = 0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      if (!s_slot_valid[s]) break;
      if (placed_lq + int'(holds_lq(s_uop[s].cls)) > int'(lq_free) ||
          placed_sq + int'(holds_sq(s_uop[s].cls) || (s_uop[s].cls == UC_STDATA)) > int'(sq_free)) begin
        break;
      end
      placed[s] = 1'b1;
      placed_size++;
      placed_lq += int'(holds_lq(s_uop[s].cls));
      placed_sq += int'(holds_sq(s_uop[s].cls));
      if (s_uop[s].cls != UC_SYSTEM) placed_need[s_uop[s].cluster]++;
      if (s_uop[s].needs_ckpt) placed_checkpoint = 1'b1;
    end

    expected_fire = s_valid && !flush && !restore_now && (int'(rob_free) >= size);
    if (expected_fire) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (sched_occupancy[c] + sched_arriving[c] + need[c] > SCHED_DEPTH) begin
          expected_fire = 1'b0;
          sched_waits++;
        end
      end
    end
    if (expected_fire && placed_size == 0) begin
      expected_fire = 1'b0;
      queue_waits++;
    end
    if (expected_fire) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (free_q[c].size() < int'(s_writers[c])) begin
          expected_fire = 1'b0;
          list_waits++;
        end
      end
    end
    if (expected_fire && group_checkpoint && free_ckpt() < 0) begin
      expected_fire = 1'b0;
      ckpt_waits++;
    end
    `CHECK(group_ready == (expected_fire && placed_size == size), $sformatf(
           "group ready %0b, expected %0b", group_ready, expected_fire && placed_size == size))
    `CHECK(int'(group_placed) == (expected_fire ? placed_size : 0), $sformatf(
           "group placed %0d, expected %0d", group_placed, expected_fire ? placed_size : 0))
    check(rob_alloc_valid == expected_fire, "ROB allocate valid");
    if (s_valid) begin
      check(int'(rob_alloc_count) == placed_size, "ROB allocate count");
      `CHECK(int'(lq_alloc_count) == placed_lq && int'(sq_alloc_count) == placed_sq, $sformatf(
             "queue allocate counts %0d and %0d, expected %0d and %0d", lq_alloc_count,
             sq_alloc_count, placed_lq, placed_sq))
    end

    // Rename
    exp_dispatch_valid = expected_fire;
    exp_ckpt_save = expected_fire && placed_checkpoint;
    if (expected_fire) begin
      model_rename(placed);
      for (int s = 0; s < RENAME_WIDTH; s++) begin
        if (placed[s]) begin
          rob_entry_t e;
          e.rd_valid = exp_dispatch_uop[s].rd_valid;
          e.rd = exp_dispatch_uop[s].rd;
          e.prd = exp_dispatch_uop[s].prd;
          e.old_prd = exp_dispatch_uop[s].old_prd;
          e.rob_id = exp_dispatch_uop[s].rob_id;
          e.branch = exp_dispatch_uop[s].needs_ckpt;
          e.lq_holder = holds_lq(exp_dispatch_uop[s].cls);
          e.sq_holder = holds_sq(exp_dispatch_uop[s].cls);
          rob_q.push_back(e);
          renamed_uops++;
          if (e.branch) begin
            Checkpoint ck;
            ck = new();
            ck.branch_rob_id = e.rob_id;
            ck.map = map_m;
            ck.allocations = allocations;
            ck.lq_tail = lq_tail_m;
            ck.sq_tail = sq_tail_m;
            ck.id = int'(exp_dispatch_uop[s].ckpt);
            ck.mask = exp_dispatch_uop[s].bmask;
            ck.captured = 1'b0;
            ck.resolved = 1'b0;
            ckpts.push_back(ck);
          end
        end
      end
      tail_m = rob_next(tail_m, placed_size);
      if (placed_checkpoint) mask_m[free_ckpt()] = 1'b1;
      if (placed_size == size) begin
        fired_groups++;
        s_valid = 1'b0;
      end else begin
        partial_groups++;
        keep_rest(placed_size);
      end
    end else begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        for (int x = 0; x < SUBSET_LIMIT; x++) begin
          if (woken_late[c][x]) busy[c][x] = 1'b0;
        end
      end
    end

    // Correct branches free their checkpoints
    foreach (cleared_now[i]) begin
      cleared_now[i].resolved = 1'b1;
      mask_m[cleared_now[i].id] = 1'b0;
      clears++;
    end
    foreach (ckpts[i]) ckpts[i].mask = ckpts[i].mask & ~branch.clear;

    // Commits
    for (int i = 0; i < commit_taken; i++) begin
      rob_entry_t e;
      e = rob_q.pop_front();
      if (e.lq_holder) lq_head_m = queue_next(lq_head_m, 1, LQ_DEPTH);
      if (e.sq_holder) sq_head_m = queue_next(sq_head_m, 1, SQ_DEPTH);
      if (e.rd_valid) begin
        int index;
        index = inflight_q[e.prd.subset].pop_front();
        check(index == int'(e.prd.index), "model commit order");
        retired_m[e.rd] = e.prd;
        live[e.old_prd.subset][e.old_prd.index] = 1'b0;
        free_q[e.old_prd.subset].push_back(int'(e.old_prd.index));
      end
      // A restored branch has already given up its checkpoint
      if (e.branch && ckpts.size() > 0 && ckpts[0].branch_rob_id == e.rob_id) begin
        void'(ckpts.pop_front());
      end
    end

    // Schedulers take the group in DS and lose their issued and killed entries
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      sched_occupancy[c] += sched_arriving[c] - sched_leaving[c];
      `CHECK(sched_occupancy[c] <= SCHED_DEPTH, $sformatf(
             "scheduler %0d holds %0d entries", c, sched_occupancy[c]))
      sched_arriving[c] = expected_fire ? placed_need[c] : 0;
    end

    // Flush back to the retired state
    if (flush) begin
      flushes++;
      for (int a = 1; a < ARCH_REGS; a++) map_m[a] = retired_m[a];
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        return_younger(c, inflight_q[c].size());
        sched_occupancy[c] = 0;
        for (int x = 0; x < SUBSET_LIMIT; x++) busy[c][x] = 1'b0;
      end
      rob_q.delete();
      lq_tail_m = lq_head_m;
      sq_tail_m = sq_head_m;
      ckpts.delete();
      mask_m = '0;
      history.delete();
      s_valid = 1'b0;
    end else if (restore_now) begin
      int keep;
      restores++;
      map_m = restore_target.map;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        return_younger(c, allocations[c] - restore_target.allocations[c]);
        allocations[c] = restore_target.allocations[c];
      end
      keep = 0;
      foreach (rob_q[i]) begin
        if (rob_q[i].rob_id == restore_target.branch_rob_id) keep = i + 1;
      end
      check(keep > 0, "model restore target not in the ROB");
      while (rob_q.size() > keep) void'(rob_q.pop_back());
      tail_m = rob_next(restore_target.branch_rob_id, 1);
      lq_tail_m = restore_target.lq_tail;
      sq_tail_m = restore_target.sq_tail;
      while (ckpts.size() > 0 && ckpts[ckpts.size()-1] != restore_target) void'(ckpts.pop_back());
      if (ckpts.size() > 0) void'(ckpts.pop_back());
      mask_m = restore_target.mask;
      history.delete();
      s_valid = 1'b0;
    end

    // Steering takes the subset bits of the restored map in the same cycle
    `CHECK(restore_valid == (flush || restore_now), $sformatf("restore valid %0b, expected %0b",
                                                              restore_valid, flush || restore_now))
    if (restore_valid) begin
      for (int a = 1; a < ARCH_REGS; a++) begin
        `CHECK(restore_bit1[a] == map_m[a].subset[1] && restore_bit0[a] == map_m[a].subset[0],
               $sformatf("restore bits of x%0d", a))
      end
    end

    check_conservation();

    // Rename registers this cycle's wakeups for the next one
    woken_late = woken;
  endtask

  // One clock cycle of stimulus and checking, the only place the model runs
  event cycle_done;

  always @(negedge clk) begin
    cycle_count++;
    drive_inputs();
    #1;
    check_registered();
    update_model();
    ->cycle_done;
  end

  task automatic cycle();
    @(cycle_done);
  endtask

  task automatic run(int cycles);
    repeat (cycles) cycle();
  endtask

  // Run until the forced groups have all been renamed
  task automatic run_forced(int limit);
    int spent;
    spent = 0;
    while ((forced_q.size() > 0 || s_valid) && spent < limit) begin
      cycle();
      spent++;
    end
    check(forced_q.size() == 0 && !s_valid, "forced groups renamed in time");
  endtask

  // Commit everything in flight
  task automatic drain();
    int saved_group;
    int saved_commit;
    int saved_clear;
    int spent;
    saved_group = group_pct;
    saved_commit = commit_pct;
    saved_clear = clear_pct;
    group_pct = 0;
    commit_pct = 100;
    clear_pct = 100;
    spent = 0;
    while ((rob_q.size() > 0 || s_valid || forced_q.size() > 0) && spent < 2000) begin
      cycle();
      spent++;
    end
    check(rob_q.size() == 0, "ROB drained");
    group_pct  = saved_group;
    commit_pct = saved_commit;
    clear_pct  = saved_clear;
  endtask

  function automatic void default_knobs();
    group_pct = 80;
    writer_pct = 75;
    cluster_mask = 4'hf;
    areg_span = 31;
    system_pct = 5;
    branch_pct = 6;
    commit_pct = 60;
    rob_stall_pct = 5;
    lsq_stall_pct = 5;
    freed_pct = 70;
    wake_pct = 60;
    flush_per_mille = 3;
    restore_per_mille = 8;
    clear_pct = 20;
    reset_per_mille = 0;
  endfunction

  function automatic void quiet_knobs();
    default_knobs();
    group_pct = 0;
    commit_pct = 0;
    flush_per_mille = 0;
    restore_per_mille = 0;
    clear_pct = 100;
    rob_stall_pct = 0;
    lsq_stall_pct = 0;
  endfunction

  function automatic group_spec_t empty_spec();
    group_spec_t spec;
    spec.size = 0;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      spec.cluster[s] = 0;
      spec.rd[s] = 0;
      spec.src1[s] = 0;
      spec.src2[s] = 0;
      spec.cls[s] = UC_ALU;
    end
    return spec;
  endfunction

  function automatic void add_uop(ref group_spec_t spec, input int cluster, input int rd,
                                  input int src1, input int src2);
    spec.cluster[spec.size] = cluster;
    spec.rd[spec.size] = rd;
    spec.src1[spec.size] = src1;
    spec.src2[spec.size] = src2;
    spec.cls[spec.size] = UC_ALU;
    spec.size++;
  endfunction

  // Directed: a full group in the first cycle after reset
  task automatic test_first_cycle();
    group_spec_t spec;
    int previous;
    $display("rename: full group in the first cycle after reset");
    quiet_knobs();
    request_reset = 1'b1;
    cycle();
    spec = empty_spec();
    for (int s = 0; s < RENAME_WIDTH; s++) add_uop(spec, s % NUM_CLUSTERS, 1 + s, 9 + s, 17 + s);
    forced_q.push_back(spec);
    previous = fired_groups;
    cycle();
    check(fired_groups == previous + 1, "group renamed in the first cycle after reset");
    run(2);
    drain();
  endtask

  // Directed: both sources of a micro-op in one subset
  task automatic test_same_subset_sources();
    group_spec_t spec;
    $display("rename: two sources in one subset");
    quiet_knobs();
    request_reset = 1'b1;
    cycle();
    spec = empty_spec();
    add_uop(spec, 0, 0, 4, 8);
    add_uop(spec, 2, 5, 0, 0);
    add_uop(spec, 2, 9, 0, 0);
    add_uop(spec, 0, 3, 5, 9);
    add_uop(spec, 1, 0, 12, 16);
    add_uop(spec, 1, 7, 3, 3);
    forced_q.push_back(spec);
    run_forced(10);
    cycle();
    check(dispatch_valid, "two-source group dispatched");
    foreach (spec.src1[s]) begin
      if (s < spec.size && spec.src1[s] != 0 && spec.src2[s] != 0) begin
        check(dispatch_uop[s].psrc1.subset == dispatch_uop[s].psrc2.subset, $sformatf(
              "slot %0d sources in one subset", s));
      end
    end
    drain();
  endtask

  // Directed: all 31 registers in subset k, then a group that outgrows its list
  task automatic test_one_subset(int k);
    group_spec_t spec;
    int waited;
    int previous;
    $display("rename: all 31 registers mapped into subset %0d", k);
    quiet_knobs();
    freed_pct  = 100;
    commit_pct = 50;
    for (int g = 0; g < 8; g++) begin
      spec = empty_spec();
      for (int s = 0; s < CLUSTER_GROUP_LIMIT; s++) begin
        if (g * CLUSTER_GROUP_LIMIT + s < ARCH_REGS - 1) begin
          add_uop(spec, k, 1 + g * CLUSTER_GROUP_LIMIT + s, 1 + int'($urandom % 31), 0);
        end
      end
      forced_q.push_back(spec);
    end
    run_forced(200);
    drain();
    for (int a = 1; a < ARCH_REGS; a++) begin
      check(retired_m[a].subset == cluster_t'(k), $sformatf("x%0d retired in subset %0d", a, k));
    end
    cycle();
    check(int'(dut_count[k]) == SUBSET_SIZE - (ARCH_REGS - 1), "list holds the rest of subset");
    request_flush = 1'b1;
    cycle();
    for (int a = 1; a < ARCH_REGS; a++) begin
      check(map_m[a].subset == cluster_t'(k), $sformatf("x%0d restored into subset %0d", a, k));
    end
    cycle();

    $display("rename: group larger than the list of subset %0d waits", k);
    commit_pct = 0;
    while (free_q[k].size() >= CLUSTER_GROUP_LIMIT) begin
      spec = empty_spec();
      for (int s = 0; s < CLUSTER_GROUP_LIMIT; s++) add_uop(spec, k, 1 + int'($urandom % 31), 0, 0);
      forced_q.push_back(spec);
      run_forced(200);
    end
    spec = empty_spec();
    for (int s = 0; s < CLUSTER_GROUP_LIMIT; s++) add_uop(spec, k, 1 + int'($urandom % 31), 0, 0);
    add_uop(spec, (k + 1) % NUM_CLUSTERS, 1 + int'($urandom % 31), 0, 0);
    forced_q.push_back(spec);
    previous = fired_groups;
    run(12);
    check(fired_groups == previous, "group waits while its list is short");
    waited = 12;
    commit_pct = 30;
    while (fired_groups == previous && waited < 500) begin
      cycle();
      waited++;
    end
    check(fired_groups == previous + 1, "group goes once registers are released");
    $display("rename: group waited %0d cycles for subset %0d", waited, k);
    drain();
  endtask

  // Directed: restore a checkpoint after younger groups
  task automatic test_checkpoint();
    group_spec_t spec;
    int previous;
    $display("rename: checkpoint restore of map table and heads");
    quiet_knobs();
    clear_pct = 0;
    spec = empty_spec();
    add_uop(spec, 1, 6, 6, 0);
    add_uop(spec, 2, 7, 6, 0);
    add_uop(spec, 0, 0, 7, 6);
    spec.cls[spec.size-1] = UC_BRANCH;
    forced_q.push_back(spec);
    for (int g = 0; g < 4; g++) begin
      spec = empty_spec();
      for (int s = 0; s < RENAME_WIDTH; s++)
      add_uop(spec, s % NUM_CLUSTERS, 1 + int'($urandom % 31), 6, 7);
      forced_q.push_back(spec);
    end
    run_forced(40);
    cycle();
    previous = restores;
    request_restore = 1'b1;
    cycle();
    check(restores == previous + 1, "checkpoint restored");
    cycle();
    spec = empty_spec();
    for (int s = 0; s < RENAME_WIDTH; s++) add_uop(spec, s % NUM_CLUSTERS, 1 + s, 6, 7);
    forced_q.push_back(spec);
    run_forced(20);
    run(2);
    drain();
  endtask

  // Directed: fill one scheduler, then empty it at once as a kill would
  task automatic test_sched_room(int k);
    group_spec_t spec;
    int previous;
    $display("rename: scheduler %0d filled to %0d entries, then emptied by a kill", k, SCHED_DEPTH);
    quiet_knobs();
    request_flush = 1'b1;
    run(2);
    freed_pct  = 0;
    commit_pct = 100;
    for (int g = 0; g < SCHED_DEPTH / CLUSTER_GROUP_LIMIT; g++) begin
      spec = empty_spec();
      for (int s = 0; s < CLUSTER_GROUP_LIMIT; s++) add_uop(spec, k, 0, 0, 0);
      forced_q.push_back(spec);
    end
    run_forced(4 * SCHED_DEPTH);
    run(2);
    check(sched_occupancy[k] == SCHED_DEPTH, $sformatf("scheduler %0d full", k));
    spec = empty_spec();
    add_uop(spec, (k + 1) % NUM_CLUSTERS, 0, 0, 0);
    add_uop(spec, k, 0, 0, 0);
    forced_q.push_back(spec);
    previous = fired_groups;
    run(6);
    check(fired_groups == previous, "group waits for a full scheduler");
    request_sched_empty = k;
    cycle();
    check(fired_groups == previous, "group waits until the emptied scheduler reports it");
    cycle();
    check(fired_groups == previous + 1, "group goes in the cycle after the scheduler empties");
    request_flush = 1'b1;
    run(2);
    drain();
  endtask

  // Directed: every checkpoint live, so the next branch waits until one clears
  task automatic test_checkpoint_limit();
    group_spec_t spec;
    int previous;
    $display("rename: %0d live checkpoints stall the next branch", NUM_CHECKPOINTS);
    quiet_knobs();
    clear_pct = 0;
    for (int g = 0; g <= NUM_CHECKPOINTS; g++) begin
      spec = empty_spec();
      add_uop(spec, g % NUM_CLUSTERS, 1 + g % 31, 0, 0);
      add_uop(spec, (g + 1) % NUM_CLUSTERS, 0, 1 + g % 31, 0);
      spec.cls[spec.size-1] = UC_BRANCH;
      forced_q.push_back(spec);
    end
    previous = fired_groups;
    run(3 * NUM_CHECKPOINTS + 10);
    check(fired_groups == previous + NUM_CHECKPOINTS, $sformatf(
          "%0d branch groups renamed with %0d checkpoints", fired_groups - previous,
          NUM_CHECKPOINTS));
    check(s_valid, "branch group waits for a checkpoint");
    check(int'(dut.u_group.branch_mask_r) == (1 << NUM_CHECKPOINTS) - 1, "every checkpoint live");
    clear_pct = 100;
    run_forced(10);
    check(fired_groups == previous + NUM_CHECKPOINTS + 1, "branch group goes after a clear");
    drain();
  endtask

  // Directed: a kill in the cycle a group picks the last registers of a list's window
  task automatic test_kill_in_pick(int k);
    group_spec_t spec;
    int previous;
    int waited;
    $display("rename: kill while subset %0d's exact-count pick waits in rename", k);
    quiet_knobs();
    clear_pct = 0;
    request_flush = 1'b1;
    run(2);

    // Leave exactly one window of registers in list k behind a branch
    while (free_q[k].size() > WINDOW + CLUSTER_GROUP_LIMIT) begin
      spec = empty_spec();
      for (int s = 0; s < CLUSTER_GROUP_LIMIT; s++) add_uop(spec, k, 1 + int'($urandom % 31), 0, 0);
      forced_q.push_back(spec);
      run_forced(50);
    end
    while (free_q[k].size() > WINDOW) begin
      spec = empty_spec();
      add_uop(spec, k, 1 + int'($urandom % 31), 0, 0);
      forced_q.push_back(spec);
      run_forced(50);
    end
    spec = empty_spec();
    add_uop(spec, (k + 1) % NUM_CLUSTERS, 0, 3, 0);
    spec.cls[0] = UC_BRANCH;
    forced_q.push_back(spec);
    run_forced(20);
    run(2);

    // Offer the group that takes the whole window, and kill the branch in that cycle
    spec = empty_spec();
    for (int s = 0; s < CLUSTER_GROUP_LIMIT; s++) add_uop(spec, k, 1 + s, 2, 0);
    forced_q.push_back(spec);
    previous = fired_groups;
    request_restore = 1'b1;
    cycle();
    check(restore_now, "kill taken");
    check(fired_groups == previous, "group in rename dropped by the kill");
    check(free_q[k].size() == WINDOW, "window of the list still free after the kill");

    // Take the window once more, which must now succeed
    forced_q.push_back(spec);
    waited = 0;
    while (fired_groups == previous && waited < 20) begin
      cycle();
      waited++;
    end
    check(fired_groups == previous + 1, "group renamed after the kill");
    check(free_q[k].size() == 0, "window taken after the kill");
    clear_pct = 100;
    commit_pct = 100;
    drain();
  endtask

  // Directed: empty one list from reset with no commits, so that the window runs past the
  // slots that reset filled and shows the ones beyond them, which must still name registers
  // of the subset
  task automatic test_reset_tail(int k);
    group_spec_t spec;
    int spent;
    $display("rename: list of subset %0d emptied from reset", k);
    quiet_knobs();
    request_reset = 1'b1;
    cycle();

    while (free_q[k].size() > 0) begin
      spec = empty_spec();
      for (int s = 0; s < CLUSTER_GROUP_LIMIT && s < free_q[k].size(); s++) begin
        add_uop(spec, k, 1 + int'($urandom % 31), 0, 0);
      end
      forced_q.push_back(spec);
      spent = 0;
      while ((forced_q.size() > 0 || s_valid) && spent < 50) begin
        cycle();
        spent++;
        for (int w = 0; w < WINDOW; w++) begin
          check(int'(dut_window[k][w]) < SUBSET_SIZE, $sformatf(
                "subset %0d window entry %0d is %0d, beyond the subset", k, w, dut_window[k][w]));
        end
      end
      check(forced_q.size() == 0 && !s_valid, "group of the emptied list renamed in time");
    end
    commit_pct = 100;
    drain();
  endtask

  // Random traffic under one set of knobs
  task automatic random_phase(string name, int cycles);
    $display("rename: random phase %s, %0d cycles", name, cycles);
    run(cycles);
    $display(
        "rename: %0d groups, %0d micro-ops, %0d list waits, %0d flushes, %0d kills, %0d resets",
        fired_groups, renamed_uops, list_waits, flushes, restores, resets);
  endtask

  always @(negedge rst_n) resets++;

  initial begin
    checks = 0;
    errors = 0;
    cycle_count = 0;
    fired_groups = 0;
    renamed_uops = 0;
    list_waits = 0;
    flushes = 0;
    restores = 0;
    resets = 0;
    request_reset = 1'b0;
    request_flush = 1'b0;
    request_restore = 1'b0;
    request_sched_empty = -1;
    sched_waits = 0;
    queue_waits = 0;
    partial_groups = 0;
    ckpt_waits = 0;
    clears = 0;
    rst_n = 1'b0;
    drive_random_inputs();
    model_reset();
    default_knobs();
    $display("rename: SUBSET_SIZE %0d, SCHED_DEPTH %0d, first random value %0d", SUBSET_SIZE,
             SCHED_DEPTH, $urandom % 1000);

    quiet_knobs();
    request_reset = 1'b1;
    run(3);

    test_first_cycle();
    test_same_subset_sources();
    for (int k = 0; k < NUM_CLUSTERS; k++) test_one_subset(k);
    test_checkpoint();
    test_checkpoint_limit();
    for (int k = 0; k < NUM_CLUSTERS; k++) test_kill_in_pick(k);
    for (int k = 0; k < NUM_CLUSTERS; k++) test_sched_room(k);
    for (int k = 0; k < NUM_CLUSTERS; k++) test_reset_tail(k);

    default_knobs();
    random_phase("balanced", RANDOM_CYCLES / 6);

    default_knobs();
    commit_pct = 25;
    writer_pct = 95;
    random_phase("register pressure", RANDOM_CYCLES / 6);

    default_knobs();
    areg_span = 4;
    cluster_mask = 4'b0101;
    random_phase("dense dependencies in two subsets", RANDOM_CYCLES / 6);

    default_knobs();
    flush_per_mille = 40;
    restore_per_mille = 60;
    branch_pct = 25;
    random_phase("flushes and restores", RANDOM_CYCLES / 6);

    default_knobs();
    freed_pct = 20;
    rob_stall_pct = 40;
    lsq_stall_pct = 40;
    system_pct = 20;
    random_phase("backpressure", RANDOM_CYCLES / 6);

    default_knobs();
    reset_per_mille = 6;
    random_phase("reset in traffic", RANDOM_CYCLES / 6);

    default_knobs();
    drain();

    $display("rename: %0d waits for scheduler room", sched_waits);
    $display("rename: %0d waits for load or store queue room, %0d groups placed in part",
             queue_waits, partial_groups);
    $display("rename: %0d waits for a checkpoint, %0d checkpoints cleared", ckpt_waits, clears);
    check(ckpt_waits > 0, "no group waited for a checkpoint");
    check(sched_waits > 0, "no group waited for scheduler room");
    check(queue_waits > 0, "no group waited for load or store queue room");
    check(partial_groups > 0, "no group was placed in part");
    if (errors != 0) begin
      $fatal(1, "rename: %0d passed, %0d failed", checks - errors, errors);
    end
    $display("rename: %0d passed, 0 failed", checks);
    $finish;
  end

endmodule
