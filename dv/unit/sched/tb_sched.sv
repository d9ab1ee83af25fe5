// Cluster scheduler testbench

`timescale 1ns / 1ps

module tb_sched
  import fl_pkg::*;
  import fl_unit_pkg::*;
#(
    parameter int SCHED_DEPTH = SCHED_DEPTH_DEFAULT,
    parameter int CLUSTER_ID = 0,
    parameter int RANDOM_CYCLES = 32000
);

  localparam cluster_t OWN = cluster_t'(CLUSTER_ID);
  localparam int PORTS = RESULTS_PER_CLUSTER;
  localparam int INDEXES = 1 << PREG_IDX_W;
  localparam int FIXED_INDEXES = 16;
  localparam int RECENT_LIMIT = 12;
  localparam int NEVER = 32'h3fff_ffff;
  localparam int LONG_AGO = -1000;
  localparam int MUL_TAG_DELAY = MUL_STAGES;
  localparam int DRAIN_LIMIT = 4000;
  localparam int PHASES = 8;
  localparam int UOP_WORDS = ($bits(uop_t) + 31) / 32;

  // Register states
  localparam int PREG_FREE = 0;
  localparam int PREG_FIXED = 1;
  localparam int PREG_BUSY = 2;
  localparam int PREG_DONE = 3;
  localparam int PREG_DEAD = 4;

  // Wakeup kinds, for latency statistics
  localparam int KIND_DISPATCH = 0;
  localparam int KIND_ALU = 1;
  localparam int KIND_MUL = 2;
  localparam int KIND_LOAD = 3;
  localparam int KIND_DIV = 4;
  localparam int KIND_NEIGHBOR = 5;
  localparam int KIND_DS_OWN = 6;
  localparam int KIND_DS_NEIGHBOR = 7;
  localparam int KINDS = 8;

  // Clock and DUT ports
  logic clk = 1'b0;
  always #5 clk = !clk;

  logic rst_n;
  logic dispatch_valid;
  logic [RENAME_WIDTH-1:0] dispatch_slot_valid;
  uop_t [RENAME_WIDTH-1:0] dispatch_uop;
  logic [SCHED_COUNT_W-1:0] occupancy;
  wakeup_t [ALU_PORTS-1:0] wakeup;
  wakeup_t [RESULTS_PER_CLUSTER-1:0] wakeup_lane1;
  wakeup_t [RESULTS_PER_CLUSTER-1:0] wakeup_lane2;
  wakeup_t load_wakeup;
  issue_t [RESULTS_PER_CLUSTER-1:0] issue;
  rob_id_t rob_head;
  logic mul_slot;
  logic div_busy;
  logic div_issue;
  wakeup_t div_done;
  branch_event_t branch;
  logic flush;

  fl_sched #(
      .CLUSTER_ID (OWN),
      .SCHED_DEPTH(SCHED_DEPTH)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .i_dispatch_valid     (dispatch_valid),
      .i_dispatch_slot_valid(dispatch_slot_valid),
      .i_dispatch_uop       (dispatch_uop),
      .o_occupancy          (occupancy),
      .o_wakeup             (wakeup),
      .i_wakeup_lane1       (wakeup_lane1),
      .i_wakeup_lane2       (wakeup_lane2),
      .i_load_wakeup        (load_wakeup),
      .o_issue              (issue),
      .i_rob_head           (rob_head),
      .i_mul_slot           (mul_slot),
      .i_div_busy           (div_busy),
      .o_div_issue          (div_issue),
      .i_div_done           (div_done),
      .i_branch             (branch_event_bcast(branch)),
      .i_flush              (flush)
  );

  // Model records
  typedef struct {
    longint seq;
    uop_t uop;
    int written;
    bit ready1;
    bit ready2;
  } entry_t;

  typedef struct {
    bit valid;
    entry_t entry;
    bit lane1;
    bit lane2;
    bit killed;
  } rr_t;

  typedef struct {
    int selected;
    bit live;
    bit rd_valid;
    preg_t prd;
    bmask_t bmask;
  } mul_t;

  typedef struct {
    preg_t prd;
    bmask_t bmask;
    int due;
  } load_t;

  typedef struct {
    preg_t  prd;
    bmask_t bmask;
  } producer_t;

  typedef struct {
    int index;
    int due;
  } neighbor_tag_t;

  typedef struct {
    rob_id_t rob_id;
    longint seq;
    int done_at;
    int owner;
    bmask_t bmask;
  } rob_t;

  // Model state
  entry_t entries[$];
  rr_t rr_m[PORTS];
  mul_t mul_q[$];
  load_t load_q[$];
  rob_t rob_q[$];
  rob_id_t rob_tail;
  int own_done[longint];
  longint next_seq;

  int preg_state[NUM_CLUSTERS][INDEXES];
  int preg_bcast[NUM_CLUSTERS][INDEXES];
  int preg_kind[NUM_CLUSTERS][INDEXES];
  int preg_refs[NUM_CLUSTERS][INDEXES];
  bit preg_recent[NUM_CLUSTERS][INDEXES];
  int free_q[NUM_CLUSTERS][$];
  producer_t recent_q[NUM_CLUSTERS][$];
  neighbor_tag_t neighbor_q[2][$];

  bit ckpt_live[MAX_CHECKPOINTS];
  int ckpt_order[$];

  // Divider shared with the pair neighbor
  bit div_own;
  int div_done_at;
  int div_busy_from;
  int div_busy_until;
  preg_t div_prd;
  bit div_rd_valid;
  bmask_t div_bmask;

  // Inputs chosen for the current cycle
  int now;
  bit prev_drop;
  bit force_dispatch;
  int reset_left;
  int group_slots;
  bit slot_taken[RENAME_WIDTH];
  longint slot_seq[RENAME_WIDTH];
  bit slot_ready1[RENAME_WIDTH];
  bit slot_ready2[RENAME_WIDTH];
  int group_ckpt;
  int group_owner_slot;
  int group_sched;
  int group_own_system;
  int load_pick;
  bit neighbor_sent[2][$];

  // Expected outputs of the current cycle
  bit exp_drop;
  bit exp_kill;
  bit exp_reserved;
  bit exp_mul_live;
  int mul_now;
  int pick_index[PORTS];
  bit pick_fire[PORTS];
  bit pick_lane1[PORTS];
  bit pick_lane2[PORTS];
  wakeup_t exp_wakeup[ALU_PORTS];
  bit exp_div_issue;
  bit pick_killed[PORTS];
  int exp_killed_entries;
  int exp_killed_ports;
  bit exp_issue_valid[PORTS];
  issue_t exp_issue[PORTS];

  // Previous cycle, for the issue monitor
  entry_t prev_entries[$];
  int prev_ready1[$];
  int prev_ready2[$];
  int prev_kind1[$];
  int prev_kind2[$];
  rob_id_t prev_head;
  bit prev_mul_slot;
  bit prev_div_busy;
  bit prev_reserved;
  int prev_cycle;
  bit seen_issue[longint];

  // Knobs
  int dispatch_pct;
  int group_max;
  int own_pct;
  int weight[UC_SYSTEM+1];
  int src_pct;
  int rd_pct;
  int dep_own_pct;
  int dep_neighbor_pct;
  int neighbor_new_pct;
  int neighbor_latency;
  int tag_pct;
  int load_latency;
  int div_latency_min;
  int div_latency_max;
  int div_dead_wait;
  int foreign_done_max;
  int own_done_max;
  int mul_slot_mode;
  int foreign_div_pct;
  int branch_pct;
  int kill_pct;
  int flush_per_mille;
  int reset_per_mille;
  int late_ready_pct;
  int oldest_extra_pct;
  bit draining;

  // Statistics
  longint checks;
  int errors;
  int written_count = 0;
  int issued_count = 0;
  int killed_count = 0;
  int flushed_count = 0;
  int port_issues[PORTS] = '{default: 0};
  int withdraws = 0;
  int full_cycles = 0;
  int empty_dispatches = 0;
  int mul_issues = 0;
  int div_issues = 0;
  int div_dones = 0;
  int oldest_issues = 0;
  int kills = 0;
  int kill_hits = 0;
  int incoming_kills = 0;
  int rr_kills = 0;
  int select_kills = 0;
  int flushes = 0;
  int resets = 0;
  int first_cycle_dispatches = 0;
  int late_src2_lanes = 0;
  int dead_mul_div_dones = 0;
  int min_slack[KINDS];
  int kind_count[KINDS];

  // Report a mismatch and stop after a few
  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", now, what);
      if (errors >= 10) begin
        $fatal(1, "sched: %0d passed, %0d failed", checks - errors, errors);
      end
    end
  endfunction

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  function automatic preg_t make_preg(int subset, int index);
    preg_t p;
    p.subset = cluster_t'(subset);
    p.index  = PREG_IDX_W'(index);
    return p;
  endfunction

  function automatic int neighbor_subset(int lane);
    return int'(OWN ^ cluster_t'(lane + 1));
  endfunction

  function automatic int wake_latency(int subset);
    return (subset == int'(OWN)) ? 1 : 2;
  endfunction

  function automatic rob_id_t next_rob_id(rob_id_t id);
    rob_id_t next;
    next = id;
    if (id.index == ROB_IDX_W'(ROB_DEPTH - 1)) begin
      next.index = '0;
      next.wrap  = !id.wrap;
    end else begin
      next.index = id.index + 1'b1;
    end
    return next;
  endfunction

  function automatic bmask_t live_mask();
    bmask_t mask;
    mask = '0;
    for (int k = 0; k < MAX_CHECKPOINTS; k++) mask[k] = ckpt_live[k];
    return mask;
  endfunction

  function automatic uop_t random_uop();
    logic [UOP_WORDS*32-1:0] bits;
    for (int w = 0; w < UOP_WORDS; w++) bits[w*32+:32] = $urandom();
    return uop_t'(bits[$bits(uop_t)-1:0]);
  endfunction

  // Port classes as the contract gives them
  function automatic bit is_alu(uop_class_e cls, op_e op);
    return cls == UC_ALU && op != OP_AUIPC;
  endfunction

  function automatic bit is_alu0_only(uop_class_e cls, op_e op);
    return cls == UC_BRANCH || cls == UC_JUMP || cls == UC_CSR || (cls == UC_ALU && op == OP_AUIPC);
  endfunction

  function automatic bit is_mem(uop_class_e cls);
    return cls inside {UC_LOAD, UC_STORE, UC_AMO, UC_LR, UC_SC, UC_STDATA};
  endfunction

  function automatic op_e op_for(uop_class_e cls);
    case (cls)
      UC_ALU: return op_e'(rnd(int'(OP_ADD), int'(OP_REV8)));
      UC_BRANCH: return op_e'(rnd(int'(OP_BEQ), int'(OP_BGEU)));
      UC_JUMP: return chance(50) ? OP_JAL : OP_JALR;
      UC_MUL: return op_e'(rnd(int'(OP_MUL), int'(OP_MULW)));
      UC_DIV: return op_e'(rnd(int'(OP_DIV), int'(OP_REMUW)));
      UC_LOAD: return OP_LOAD;
      UC_STORE: return OP_STORE;
      UC_AMO: return op_e'(rnd(int'(OP_AMOSWAP), int'(OP_AMOMAXU)));
      UC_LR: return OP_LR;
      UC_SC: return OP_SC;
      UC_STDATA: return OP_STDATA;
      UC_CSR: return op_e'(rnd(int'(OP_CSRRW), int'(OP_CSRRCI)));
      default: return op_e'(rnd(int'(OP_ECALL), int'(OP_NOP)));
    endcase
  endfunction

  function automatic uop_class_e pick_class();
    int total;
    int r;
    total = 0;
    for (int c = 0; c <= int'(UC_SYSTEM); c++) total += weight[c];
    r = rnd(0, total - 1);
    for (int c = 0; c <= int'(UC_SYSTEM); c++) begin
      if (r < weight[c]) return uop_class_e'(c);
      r -= weight[c];
    end
    return UC_ALU;
  endfunction

  // Issue record the cluster should see for a micro-op
  function automatic issue_t expected_issue(uop_t u, bmask_t bmask, bit lane1, bit lane2);
    issue_t e;
    e = '0;
    e.valid = 1'b1;
    e.cls = u.cls;
    e.op = u.op;
    e.mem_size = u.mem_size;
    e.mem_unsigned = u.mem_unsigned;
    e.swap = u.swap;
    e.use_imm = u.use_imm;
    e.imm = u.imm;
    e.src1_valid = u.src1_valid;
    e.psrc1 = u.psrc1;
    e.src1_lane = lane1;
    e.src2_valid = u.src2_valid;
    e.psrc2 = u.psrc2;
    e.src2_lane = lane2;
    e.rd_valid = u.rd_valid;
    e.prd = u.prd;
    e.rob_id = u.rob_id;
    e.bmask = bmask;
    e.ckpt = u.ckpt;
    e.lq_id = u.lq_id;
    e.sq_id = u.sq_id;
    return e;
  endfunction

  // Source readiness under the timing rules
  function automatic int ready_time(bit valid, bit flag, preg_t p, int written);
    int b;
    if (!valid || flag) return written + 1;
    b = preg_bcast[p.subset][p.index];
    if (b == NEVER) return NEVER;
    b += wake_latency(int'(p.subset));
    return (b > written + 1) ? b : written + 1;
  endfunction

  function automatic bit entry_ready(entry_t e, int t);
    return ready_time(e.uop.src1_valid, e.ready1, e.uop.psrc1, e.written) <= t &&
        ready_time(e.uop.src2_valid, e.ready2, e.uop.psrc2, e.written) <= t;
  endfunction

  // Register pool
  function automatic void preg_allocate(int subset, output preg_t p, input int kind);
    int index;
    index = free_q[subset].pop_front();
    p = make_preg(subset, index);
    preg_state[subset][index] = PREG_BUSY;
    preg_bcast[subset][index] = NEVER;
    preg_kind[subset][index] = kind;
    preg_refs[subset][index] = 0;
  endfunction

  function automatic void preg_broadcast(preg_t p, int kind);
    if (preg_state[p.subset][p.index] == PREG_FIXED) return;
    check(preg_state[p.subset][p.index] == PREG_BUSY, $sformatf(
          "tag %0d.%0d broadcast while not busy (state %0d)",
          p.subset,
          p.index,
          preg_state[p.subset][p.index]
          ));
    preg_state[p.subset][p.index] = PREG_DONE;
    preg_bcast[p.subset][p.index] = now;
    preg_kind[p.subset][p.index]  = kind;
  endfunction

  function automatic void preg_kill(preg_t p);
    if (preg_state[p.subset][p.index] == PREG_BUSY) preg_state[p.subset][p.index] = PREG_DEAD;
  endfunction

  function automatic void recent_push(int subset, producer_t producer);
    producer_t old;
    recent_q[subset].push_back(producer);
    preg_recent[subset][producer.prd.index] = 1'b1;
    if (recent_q[subset].size() > RECENT_LIMIT) begin
      old = recent_q[subset].pop_front();
      preg_recent[subset][old.prd.index] = 1'b0;
    end
  endfunction

  function automatic void refs_add(entry_t e, int delta);
    if (e.uop.src1_valid) preg_refs[e.uop.psrc1.subset][e.uop.psrc1.index] += delta;
    if (e.uop.src2_valid) preg_refs[e.uop.psrc2.subset][e.uop.psrc2.index] += delta;
  endfunction

  // Return registers nothing can name any more
  function automatic void release_pregs();
    for (int s = 0; s < NUM_CLUSTERS; s++) begin
      for (int i = FIXED_INDEXES; i < INDEXES; i++) begin
        if ((preg_state[s][i] == PREG_DONE || preg_state[s][i] == PREG_DEAD) && !preg_recent[s][i] &&
            preg_refs[s][i] == 0) begin
          preg_state[s][i] = PREG_FREE;
          free_q[s].push_back(i);
        end
      end
    end
  endfunction

  // Drop every dynamic register, as after a flush
  function automatic void release_all_pregs();
    for (int s = 0; s < NUM_CLUSTERS; s++) begin
      recent_q[s].delete();
      for (int i = FIXED_INDEXES; i < INDEXES; i++) begin
        preg_recent[s][i] = 1'b0;
        preg_refs[s][i]   = 0;
        if (preg_state[s][i] != PREG_FREE) begin
          preg_state[s][i] = PREG_FREE;
          free_q[s].push_back(i);
        end
      end
    end
    neighbor_q[0].delete();
    neighbor_q[1].delete();
  endfunction

  // Everything in flight is gone, as after a flush
  function automatic void drop_in_flight();
    flushed_count += entries.size();
    entries.delete();
    load_q.delete();
    rob_q.delete();
    div_own = 1'b0;
    div_busy_until = -1;
    div_busy_from = 0;
    for (int k = 0; k < MAX_CHECKPOINTS; k++) ckpt_live[k] = 1'b0;
    ckpt_order.delete();
    foreach (mul_q[m]) mul_q[m].live = 1'b0;
    release_all_pregs();
  endfunction

  function automatic void model_reset();
    drop_in_flight();
    mul_q.delete();
    for (int p = 0; p < PORTS; p++) rr_m[p].valid = 1'b0;
    own_done.delete();
    for (int s = 0; s < NUM_CLUSTERS; s++) begin
      for (int i = 0; i < FIXED_INDEXES; i++) begin
        preg_state[s][i] = PREG_FIXED;
        preg_bcast[s][i] = LONG_AGO;
        preg_kind[s][i]  = KIND_DISPATCH;
      end
    end
  endfunction

  // Shared index order makes equal indexes busy in several subsets at once
  function automatic void pool_init();
    int order[$];
    int j;
    int swap;
    for (int i = FIXED_INDEXES; i < INDEXES; i++) order.push_back(i);
    for (int i = order.size() - 1; i > 0; i--) begin
      j = rnd(0, i);
      swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
    for (int s = 0; s < NUM_CLUSTERS; s++) begin
      free_q[s].delete();
      for (int i = 0; i < order.size(); i++) begin
        preg_state[s][order[i]] = PREG_FREE;
        free_q[s].push_back(order[i]);
      end
    end
  endfunction

  // Source choice for one operand lane (1 or 2)
  function automatic void choose_source(int lane, output preg_t p, output bit flag);
    int r;
    int neighbor;
    int pick;
    int b;
    neighbor = neighbor_subset(lane - 1);
    r = rnd(0, 99);
    if (r < dep_own_pct && recent_q[OWN].size() > 0) begin
      pick = chance(50) ? recent_q[OWN].size() - 1 : rnd(0, recent_q[OWN].size() - 1);
      p = recent_q[OWN][pick].prd;
    end else if (r < dep_own_pct + dep_neighbor_pct && recent_q[neighbor].size() > 0) begin
      pick = rnd(0, recent_q[neighbor].size() - 1);
      p = recent_q[neighbor][pick].prd;
    end else begin
      p = make_preg(chance(50) ? int'(OWN) : neighbor, rnd(0, FIXED_INDEXES - 1));
    end
    b = preg_bcast[p.subset][p.index];
    flag = b != NEVER && b <= now - 1;
    // Rename registers the tags, so a tag of its own cycle may still read busy
    if (flag && b == now - 1 && !prev_drop && chance(late_ready_pct)) begin
      flag = 1'b0;
    end
  endfunction

  // Inputs while reset is held: anything at all
  task automatic drive_junk();
    rst_n = 1'b0;
    dispatch_valid = 1'($urandom());
    dispatch_slot_valid = RENAME_WIDTH'($urandom());
    for (int j = 0; j < RENAME_WIDTH; j++) dispatch_uop[j] = random_uop();
    wakeup_lane1 = $bits(wakeup_lane1)'({$urandom(), $urandom()});
    wakeup_lane2 = $bits(wakeup_lane2)'({$urandom(), $urandom()});
    load_wakeup = wakeup_t'($urandom());
    rob_head = rob_id_t'($urandom());
    mul_slot = 1'($urandom());
    div_busy = 1'($urandom());
    div_done = wakeup_t'($urandom());
    branch = branch_event_t'($urandom());
    flush = 1'($urandom());
    group_slots = 0;
    group_sched = 0;
    group_own_system = 0;
    group_ckpt = -1;
    for (int j = 0; j < RENAME_WIDTH; j++) slot_taken[j] = 1'b0;
  endtask

  // Branch broadcast of the cycle
  task automatic drive_branch();
    int k;
    branch = branch_event_t'($urandom());
    branch.valid = 1'b0;
    if (ckpt_order.size() > 0 && (chance(branch_pct) || (draining && chance(20)))) begin
      k = ckpt_order[rnd(0, ckpt_order.size()-1)];
      branch.valid = 1'b1;
      branch.kill = !draining && chance(kill_pct);
      branch.id = ckpt_id_t'(k);
    end
  endtask

  // Divider of the pair
  // Its result stays off a cycle that a live multiply owns, as the divider promises. A
  // knob makes it wait for the slot of a killed multiply instead, which the scheduler
  // must still leave free.
  task automatic drive_divider();
    bit conflict;
    bit dead_slot;
    bit fire;
    conflict  = 1'b0;
    dead_slot = 1'b0;
    foreach (mul_q[m]) begin
      if (mul_q[m].selected == now - MUL_TAG_DELAY) begin
        if (mul_q[m].live) conflict = 1'b1;
        else dead_slot = 1'b1;
      end
    end
    fire = div_own && div_done_at <= now && !conflict &&
        (dead_slot || draining || now - div_done_at >= div_dead_wait);
    if (div_own && div_done_at <= now) div_busy_until = fire ? now + 2 : now + 3;
    if (!div_own && now > div_busy_until && !draining && chance(foreign_div_pct)) begin
      div_busy_from  = now;
      div_busy_until = now + rnd(2, 20);
    end
    div_busy = now >= div_busy_from && now <= div_busy_until;
    div_done = wakeup_t'($urandom());
    div_done.valid = 1'b0;
    if (fire) begin
      div_done.valid = 1'b1;
      div_done.tag   = div_prd;
    end
  endtask

  // Load port tag from the LSU
  task automatic drive_load();
    load_wakeup = wakeup_t'($urandom());
    load_wakeup.valid = 1'b0;
    load_pick = -1;
    foreach (load_q[l]) begin
      if (load_pick < 0 && load_q[l].due <= now &&
          !(branch.valid && branch.kill && load_q[l].bmask[branch.id])) begin
        load_pick = l;
      end
    end
    if (load_pick >= 0) begin
      load_wakeup.valid = 1'b1;
      load_wakeup.tag   = load_q[load_pick].prd;
    end
  endtask

  // Neighbor tags in their broadcast cycle
  task automatic drive_neighbors();
    wakeup_t [RESULTS_PER_CLUSTER-1:0] tags;
    int slot;
    for (int lane = 0; lane < 2; lane++) begin
      tags = $bits(tags)'({$urandom(), $urandom()});
      for (int k = 0; k < RESULTS_PER_CLUSTER; k++) tags[k].valid = 1'b0;
      neighbor_sent[lane].delete();
      slot = rnd(0, RESULTS_PER_CLUSTER - 1);
      for (int n = 0; n < neighbor_q[lane].size(); n++) begin
        neighbor_sent[lane].push_back(1'b0);
        if (neighbor_q[lane][n].due <= now && (draining || chance(tag_pct))) begin
          for (int k = 0; k < RESULTS_PER_CLUSTER; k++) begin
            if (!neighbor_sent[lane][n] && !tags[(slot+k)%RESULTS_PER_CLUSTER].valid) begin
              tags[(slot+k)%RESULTS_PER_CLUSTER].valid = 1'b1;
              tags[(slot+k)%RESULTS_PER_CLUSTER].tag =
                  make_preg(neighbor_subset(lane), neighbor_q[lane][n].index);
              neighbor_sent[lane][n] = 1'b1;
            end
          end
        end
      end
      if (lane == 0) wakeup_lane1 = tags;
      else wakeup_lane2 = tags;
    end
  endtask

  // Dispatch group from rename
  task automatic drive_group();
    int slots;
    int own_count;
    bit own;
    bit ended;
    uop_class_e cls;
    uop_t u;
    producer_t producer;
    int free_ckpt[$];
    dispatch_valid = 1'b0;
    dispatch_slot_valid = '0;
    for (int j = 0; j < RENAME_WIDTH; j++) begin
      dispatch_uop[j] = random_uop();
      slot_taken[j]   = 1'b0;
    end
    group_slots = 0;
    group_sched = 0;
    group_own_system = 0;
    group_ckpt = -1;
    group_owner_slot = -1;
    if (draining || !(force_dispatch || chance(dispatch_pct))) begin
      if (chance(10)) dispatch_slot_valid = RENAME_WIDTH'($urandom());
      return;
    end
    for (int k = 0; k < MAX_CHECKPOINTS; k++) begin
      if (!ckpt_live[k]) free_ckpt.push_back(k);
    end
    slots = force_dispatch ? rnd(1, RENAME_WIDTH) : rnd(1, group_max);
    own_count = 0;
    ended = 1'b0;
    for (int j = 0; j < slots && !ended; j++) begin
      if (rob_q.size() + j >= ROB_DEPTH) break;
      own = (force_dispatch && j == 0) || chance(own_pct);
      if (own_count >= CLUSTER_GROUP_LIMIT) own = 1'b0;
      u = random_uop();
      u.rob_id = rob_tail;
      u.bmask = live_mask();
      cls = own ? pick_class() : uop_class_e'(rnd(0, int'(UC_SYSTEM)));
      if (force_dispatch && j == 0 && cls == UC_SYSTEM) cls = UC_ALU;
      if (own && cls != UC_SYSTEM && group_sched >= SCHED_DEPTH - entries.size()) own = 1'b0;
      if ((cls == UC_BRANCH || cls == UC_JUMP) && free_ckpt.size() == 0) begin
        cls = own ? UC_ALU : UC_SYSTEM;
      end
      u.cls = cls;
      u.op = op_for(cls);
      u.needs_ckpt = cls == UC_BRANCH || cls == UC_JUMP;
      if (own) begin
        u.cluster = OWN;
        own_count++;
      end else begin
        while (u.cluster == OWN) u.cluster = cluster_t'($urandom());
      end
      if (own && cls != UC_SYSTEM) begin
        u.must_be_oldest = cls inside {UC_CSR, UC_AMO, UC_LR, UC_SC, UC_STDATA} ||
            chance(oldest_extra_pct);
        u.src1_valid = chance(src_pct);
        u.src2_valid = chance(src_pct);
        if (u.src1_valid) choose_source(1, u.psrc1, slot_ready1[j]);
        else slot_ready1[j] = 1'($urandom());
        if (u.src2_valid) choose_source(2, u.psrc2, slot_ready2[j]);
        else slot_ready2[j] = 1'($urandom());
        u.src1_ready = slot_ready1[j];
        u.src2_ready = slot_ready2[j];
        // Decode turns a divide to x0 into a no-op, so a divide always writes
        if (cls == UC_DIV && free_q[OWN].size() == 0) begin
          cls   = UC_ALU;
          u.cls = cls;
          u.op  = op_for(cls);
        end
        u.rd_valid = !(cls inside {UC_BRANCH, UC_STORE, UC_STDATA}) &&
            (cls == UC_DIV || chance(rd_pct)) && free_q[OWN].size() > 0;
        if (u.rd_valid) begin
          case (cls)
            UC_MUL: preg_allocate(int'(OWN), u.prd, KIND_MUL);
            UC_DIV: preg_allocate(int'(OWN), u.prd, KIND_DIV);
            UC_LOAD, UC_AMO, UC_LR, UC_SC: preg_allocate(int'(OWN), u.prd, KIND_LOAD);
            default: preg_allocate(int'(OWN), u.prd, KIND_ALU);
          endcase
          producer.prd   = u.prd;
          producer.bmask = u.bmask;
          recent_push(int'(OWN), producer);
        end
        slot_taken[j] = 1'b1;
        slot_seq[j]   = next_seq++;
        group_sched++;
      end else if (own) begin
        group_own_system++;
      end
      if (u.needs_ckpt) begin
        group_ckpt = free_ckpt[rnd(0, free_ckpt.size()-1)];
        group_owner_slot = j;
        u.ckpt = ckpt_id_t'(group_ckpt);
        ended = 1'b1;
      end
      dispatch_uop[j] = u;
      dispatch_slot_valid[j] = 1'b1;
      rob_tail = next_rob_id(rob_tail);
      group_slots++;
    end
    dispatch_valid = group_slots > 0;
    if (force_dispatch && group_sched > 0) first_cycle_dispatches++;
    force_dispatch = 1'b0;
  endtask

  // Predict select, tags and counts for this cycle
  task automatic predict();
    bit can0[$];
    bit can1[$];
    bit eligible;
    int first;
    int second;
    int mem;
    bit first_on_alu1;
    int picks[$];
    int youngest;
    bit all1;
    bit all2;
    uop_class_e cls;

    exp_drop = flush || !rst_n;
    exp_kill = branch.valid && branch.kill && !exp_drop;
    mul_now  = -1;
    foreach (mul_q[m]) begin
      if (mul_q[m].selected == now - MUL_TAG_DELAY) mul_now = m;
    end
    exp_reserved = mul_now >= 0 || div_done.valid;
    // A kill in the broadcast cycle itself leaves the multiply's tag on the port
    exp_mul_live = mul_now >= 0 && mul_q[mul_now].live && !exp_drop;

    // Eligible entries and the ports that run them
    // A kill in this cycle does not hold a micro-op back from select. It is dropped in RR.
    first = -1;
    second = -1;
    mem = -1;
    exp_killed_entries = 0;
    foreach (entries[i]) begin
      cls = entries[i].uop.cls;
      if (exp_kill && entries[i].uop.bmask[branch.id]) exp_killed_entries++;
      eligible = !exp_drop && entry_ready(entries[i], now) &&
          (!entries[i].uop.must_be_oldest || entries[i].uop.rob_id == rob_head);
      can0.push_back(eligible && (is_alu(cls, entries[i].uop.op) || is_alu0_only(
                     cls, entries[i].uop.op)));
      can1.push_back(eligible && !exp_reserved && (is_alu(cls, entries[i].uop.op
                     ) || (cls == UC_MUL && mul_slot) || (cls == UC_DIV && mul_slot && !div_busy)));
      if (can0[i] || can1[i]) begin
        if (first < 0) begin
          first = i;
        end else if (second < 0 && ((can0[first] && can1[i]) || (can1[first] && can0[i]))) begin
          second = i;
        end
      end
      if (mem < 0 && eligible && is_mem(cls)) mem = i;
    end

    // Ports, oldest first
    first_on_alu1 = first >= 0 && can1[first] &&
        (!can0[first] || (second >= 0 && can0[second] && !can1[second]));
    pick_index[PORT_ALU0] = first_on_alu1 ? second : first;
    pick_index[PORT_ALU1] = first_on_alu1 ? first : second;
    pick_index[PORT_LOAD] = mem;

    // Withdraw the youngest of three that need one lane pair
    for (int p = 0; p < PORTS; p++) pick_fire[p] = pick_index[p] >= 0;
    if (first >= 0 && second >= 0 && mem >= 0) begin
      all1 = 1'b1;
      all2 = 1'b1;
      youngest = 0;
      for (int p = 0; p < PORTS; p++) begin
        all1 &= entries[pick_index[p]].uop.src1_valid;
        all2 &= entries[pick_index[p]].uop.src2_valid;
        if (pick_index[p] > pick_index[youngest]) youngest = p;
      end
      if (all1 || all2) begin
        pick_fire[youngest] = 1'b0;
        withdraws++;
      end
    end

    // Picks that this cycle's kill removes
    for (int p = 0; p < PORTS; p++) begin
      pick_killed[p] = pick_fire[p] && exp_kill && entries[pick_index[p]].uop.bmask[branch.id];
    end

    // Lanes by age among the fired picks
    for (int p = 0; p < PORTS; p++) begin
      pick_lane1[p] = 1'b0;
      pick_lane2[p] = 1'b0;
      if (!pick_fire[p]) continue;
      for (int q = 0; q < PORTS; q++) begin
        if (q == p || !pick_fire[q] || pick_index[q] > pick_index[p]) continue;
        if (entries[pick_index[p]].uop.src1_valid && entries[pick_index[q]].uop.src1_valid)
          pick_lane1[p] = 1'b1;
        if (entries[pick_index[p]].uop.src2_valid && entries[pick_index[q]].uop.src2_valid)
          pick_lane2[p] = 1'b1;
      end
    end

    // Tags in the broadcast cycle
    exp_wakeup[PORT_ALU0] = '0;
    exp_wakeup[PORT_ALU1] = '0;
    exp_div_issue = 1'b0;
    if (pick_fire[PORT_ALU0] && entries[pick_index[PORT_ALU0]].uop.rd_valid) begin
      exp_wakeup[PORT_ALU0].valid = 1'b1;
      exp_wakeup[PORT_ALU0].tag   = entries[pick_index[PORT_ALU0]].uop.prd;
    end
    if (exp_mul_live) begin
      exp_wakeup[PORT_ALU1].valid = mul_q[mul_now].rd_valid;
      exp_wakeup[PORT_ALU1].tag   = mul_q[mul_now].prd;
    end else if (div_done.valid) begin
      exp_wakeup[PORT_ALU1].valid = !exp_drop;
      exp_wakeup[PORT_ALU1].tag   = div_done.tag;
    end else if (pick_fire[PORT_ALU1]) begin
      cls = entries[pick_index[PORT_ALU1]].uop.cls;
      exp_wakeup[PORT_ALU1].valid = cls == UC_ALU && entries[pick_index[PORT_ALU1]].uop.rd_valid;
      exp_wakeup[PORT_ALU1].tag = entries[pick_index[PORT_ALU1]].uop.prd;
    end
    if (pick_fire[PORT_ALU1] && entries[pick_index[PORT_ALU1]].uop.cls == UC_DIV) begin
      exp_div_issue = 1'b1;
    end

    // Issue records in RR
    for (int p = 0; p < PORTS; p++) begin
      exp_issue_valid[p] = rr_m[p].valid && !rr_m[p].killed && !exp_drop &&
          !(exp_kill && rr_m[p].entry.uop.bmask[branch.id]);
      if (rr_m[p].valid) begin
        exp_issue[p] = expected_issue(
            rr_m[p].entry.uop,
            rr_m[p].entry.uop.bmask & ~((branch.valid && !branch.kill) ? bmask_t'(1) << branch.id : '0),
            rr_m[p].lane1,
            rr_m[p].lane2
        );
      end
    end

    // Incoming micro-ops that the kill removes
    exp_killed_ports = 0;
    for (int j = 0; j < RENAME_WIDTH; j++) begin
      if (slot_taken[j] && exp_kill && dispatch_uop[j].bmask[branch.id]) exp_killed_ports++;
    end
  endtask

  // Issue monitor on the DUT outputs alone
  task automatic monitor_issue();
    int found;
    entry_t e;
    int r1;
    int r2;
    int binding;
    int kind;
    int slack;
    uop_class_e cls;
    for (int p = 0; p < PORTS; p++) begin
      if (!issue[p].valid) continue;
      found = -1;
      foreach (prev_entries[i]) begin
        if (prev_entries[i].uop.rob_id == issue[p].rob_id) found = i;
      end
      check(found >= 0, $sformatf("port %0d issued rob %0h that was not waiting", p, issue[p].rob_id
            ));
      if (found < 0) continue;
      e   = prev_entries[found];
      cls = e.uop.cls;
      check(!seen_issue.exists(e.seq), $sformatf("micro-op %0d issued twice", e.seq));
      seen_issue[e.seq] = 1'b1;
      case (p)
        PORT_ALU0:
        check(is_alu(cls, e.uop.op) || is_alu0_only(cls, e.uop.op), $sformatf(
              "class %s on ALU 0", cls.name()));
        PORT_ALU1:
        check(!prev_reserved && (is_alu(cls, e.uop.op
              ) || (cls == UC_MUL && prev_mul_slot) ||
                  (cls == UC_DIV && prev_mul_slot && !prev_div_busy)),
              $sformatf("class %s on ALU 1 (reserved %0d)", cls.name(), prev_reserved));
        default: check(is_mem(cls), $sformatf("class %s on the memory port", cls.name()));
      endcase
      check(!e.uop.must_be_oldest || e.uop.rob_id == prev_head, $sformatf(
            "must-be-oldest rob %0h issued with head %0h", e.uop.rob_id, prev_head));
      if (e.uop.must_be_oldest) oldest_issues++;

      // Sources ready under the timing rules
      r1 = prev_ready1[found];
      r2 = prev_ready2[found];
      check(r1 <= prev_cycle && r2 <= prev_cycle, $sformatf(
            "micro-op %0d selected in %0d before its sources (ready %0d, %0d)",
            e.seq,
            prev_cycle,
            r1,
            r2
            ));
      binding = (r1 > r2) ? r1 : r2;
      kind = (r1 >= r2) ? prev_kind1[found] : prev_kind2[found];
      slack = prev_cycle - binding;
      kind_count[kind]++;
      if (slack < min_slack[kind]) min_slack[kind] = slack;
    end

    // Lanes of one pair go to different micro-ops
    for (int p = 0; p < PORTS; p++) begin
      for (int q = p + 1; q < PORTS; q++) begin
        if (issue[p].valid && issue[q].valid && issue[p].src1_valid && issue[q].src1_valid)
          check(issue[p].src1_lane != issue[q].src1_lane, "first-operand lane used twice");
        if (issue[p].valid && issue[q].valid && issue[p].src2_valid && issue[q].src2_valid)
          check(issue[p].src2_lane != issue[q].src2_lane, "second-operand lane used twice");
      end
      if (issue[p].valid && issue[p].src2_valid && issue[p].src2_lane) late_src2_lanes++;
    end
    if (prev_reserved)
      check(!issue[PORT_ALU1].valid, "ALU 1 issued into a multiply or divide slot");
  endtask

  function automatic int source_kind(preg_t p, int written);
    int b;
    b = preg_bcast[p.subset][p.index];
    if (int'(p.subset) != int'(OWN)) return (b == written - 1) ? KIND_DS_NEIGHBOR : KIND_NEIGHBOR;
    if (b == written) return KIND_DS_OWN;
    return preg_kind[p.subset][p.index];
  endfunction

  // Compare the DUT with the model
  task automatic compare();
    string name;
    check(int'(occupancy) == entries.size(), $sformatf(
          "occupancy %0d, expected %0d", occupancy, entries.size()));
    for (int p = 0; p < ALU_PORTS; p++) begin
      check(
          wakeup[p].valid == exp_wakeup[p].valid && (!wakeup[p].valid || wakeup[p].tag == exp_wakeup[p].tag),
          $sformatf(
          "ALU %0d tag %0d:%0d.%0d, expected %0d:%0d.%0d",
          p,
          wakeup[p].valid,
          wakeup[p].tag.subset,
          wakeup[p].tag.index,
          exp_wakeup[p].valid,
          exp_wakeup[p].tag.subset,
          exp_wakeup[p].tag.index
          ));
    end
    check(div_issue == exp_div_issue, $sformatf(
          "divide issue %0d, expected %0d", div_issue, exp_div_issue));
    for (int p = 0; p < PORTS; p++) begin
      name = (p == PORT_ALU0) ? "ALU 0" : (p == PORT_ALU1) ? "ALU 1" : "memory";
      if (exp_issue_valid[p]) begin
        check(issue[p] == exp_issue[p], $sformatf(
              "%s issue rob %0h valid %0d lanes %0d%0d, expected rob %0h lanes %0d%0d",
              name,
              issue[p].rob_id,
              issue[p].valid,
              issue[p].src1_lane,
              issue[p].src2_lane,
              exp_issue[p].rob_id,
              exp_issue[p].src1_lane,
              exp_issue[p].src2_lane
              ));
      end else begin
        check(!issue[p].valid, $sformatf("%s issue rob %0h, expected none", name, issue[p].rob_id));
      end
    end
    if (rst_n) monitor_issue();
  endtask

  // Apply the branch broadcast to every record
  task automatic apply_branch();
    entry_t kept[$];
    rob_t rob_kept[$];
    producer_t recent_kept[$];
    load_t load_kept[$];
    int order_kept[$];
    bit dying;
    int k;
    if (!branch.valid) return;
    k = int'(branch.id);
    if (branch.kill) begin
      kills++;
      foreach (entries[i]) begin
        if (entries[i].uop.bmask[k]) begin
          refs_add(entries[i], -1);
          if (entries[i].uop.rd_valid) preg_kill(entries[i].uop.prd);
          killed_count++;
        end else begin
          kept.push_back(entries[i]);
        end
      end
      entries = kept;
      foreach (load_q[l]) begin
        if (load_q[l].bmask[k]) preg_kill(load_q[l].prd);
        else load_kept.push_back(load_q[l]);
      end
      load_q = load_kept;
      if (div_own && div_bmask[k]) begin
        div_own = 1'b0;
        if (div_rd_valid) preg_kill(div_prd);
      end
      foreach (mul_q[m]) begin
        if (mul_q[m].bmask[k] && mul_q[m].live) begin
          mul_q[m].live = 1'b0;
          if (mul_q[m].rd_valid) preg_kill(mul_q[m].prd);
        end
      end
      for (int r = 0; r < recent_q[OWN].size(); r++) begin
        if (recent_q[OWN][r].bmask[k]) begin
          preg_recent[OWN][recent_q[OWN][r].prd.index] = 1'b0;
          preg_kill(recent_q[OWN][r].prd);
        end else begin
          recent_kept.push_back(recent_q[OWN][r]);
        end
      end
      recent_q[OWN] = recent_kept;

      // The killed part of the ROB is its tail
      dying = 1'b0;
      foreach (rob_q[r]) begin
        if (rob_q[r].bmask[k]) begin
          if (!dying) rob_tail = rob_q[r].rob_id;
          dying = 1'b1;
        end else begin
          check(!dying, "testbench ROB kill is not a suffix");
          rob_kept.push_back(rob_q[r]);
        end
      end
      rob_q = rob_kept;

      // The checkpoint and every younger one are free
      dying = 1'b0;
      foreach (ckpt_order[c]) begin
        if (ckpt_order[c] == k) dying = 1'b1;
        if (dying) ckpt_live[ckpt_order[c]] = 1'b0;
        else order_kept.push_back(ckpt_order[c]);
      end
      ckpt_order = order_kept;

      // The mispredicted branch itself is resolved
      foreach (rob_q[r]) begin
        if (rob_q[r].owner == k) rob_q[r].owner = -1;
        if (rob_q[r].owner >= 0) begin
          check(ckpt_live[rob_q[r].owner], "testbench ROB entry owns a freed checkpoint");
        end
      end
    end else begin
      foreach (entries[i]) entries[i].uop.bmask[k] = 1'b0;
      foreach (load_q[l]) load_q[l].bmask[k] = 1'b0;
      foreach (mul_q[m]) mul_q[m].bmask[k] = 1'b0;
      for (int r = 0; r < recent_q[OWN].size(); r++) recent_q[OWN][r].bmask[k] = 1'b0;
      foreach (rob_q[r]) begin
        rob_q[r].bmask[k] = 1'b0;
        if (rob_q[r].owner == k) rob_q[r].owner = -1;
      end
      for (int p = 0; p < PORTS; p++) rr_m[p].entry.uop.bmask[k] = 1'b0;
      div_bmask[k] = 1'b0;
      ckpt_live[k] = 1'b0;
      foreach (ckpt_order[c]) begin
        if (ckpt_order[c] != k) order_kept.push_back(ckpt_order[c]);
      end
      ckpt_order = order_kept;
    end
  endtask

  // Move the model across the clock edge
  task automatic advance();
    entry_t kept[$];
    entry_t e;
    mul_t mul_kept[$];
    mul_t mul_rec;
    load_t load_rec;
    rob_t rob_rec;
    bit fired[$];
    int done;
    preg_t p;

    prev_entries = entries;
    prev_ready1.delete();
    prev_ready2.delete();
    prev_kind1.delete();
    prev_kind2.delete();
    foreach (entries[i]) begin
      prev_ready1.push_back(
          ready_time(
          entries[i].uop.src1_valid, entries[i].ready1, entries[i].uop.psrc1, entries[i].written));
      prev_ready2.push_back(
          ready_time(
          entries[i].uop.src2_valid, entries[i].ready2, entries[i].uop.psrc2, entries[i].written));
      prev_kind1.push_back(entries[i].uop.src1_valid && !entries[i].ready1 ? source_kind(
                           entries[i].uop.psrc1, entries[i].written) : KIND_DISPATCH);
      prev_kind2.push_back(entries[i].uop.src2_valid && !entries[i].ready2 ? source_kind(
                           entries[i].uop.psrc2, entries[i].written) : KIND_DISPATCH);
    end
    prev_head = rob_head;
    prev_mul_slot = mul_slot;
    prev_div_busy = div_busy;
    prev_reserved = exp_reserved;
    prev_cycle = now;

    if (!rst_n) begin
      model_reset();
      prev_entries.delete();
      prev_drop = 1'b1;
      return;
    end

    // Tags broadcast this cycle
    if (!exp_drop) begin
      for (int q = 0; q < ALU_PORTS; q++) begin
        if (exp_wakeup[q].valid) begin
          if (q == PORT_ALU1 && exp_mul_live) preg_broadcast(exp_wakeup[q].tag, KIND_MUL);
          else if (q == PORT_ALU1 && div_done.valid) preg_broadcast(exp_wakeup[q].tag, KIND_DIV);
          else preg_broadcast(exp_wakeup[q].tag, KIND_ALU);
        end
      end
      if (div_done.valid) begin
        div_dones++;
        if (!exp_mul_live && mul_now >= 0) dead_mul_div_dones++;
        div_own = 1'b0;
      end
      if (load_pick >= 0) begin
        preg_broadcast(load_q[load_pick].prd, KIND_LOAD);
        load_q.delete(load_pick);
      end
      for (int lane = 0; lane < 2; lane++) begin
        for (int n = neighbor_q[lane].size() - 1; n >= 0; n--) begin
          if (neighbor_sent[lane][n]) begin
            preg_broadcast(make_preg(neighbor_subset(lane), neighbor_q[lane][n].index),
                           KIND_NEIGHBOR);
            neighbor_q[lane].delete(n);
          end
        end
      end
    end
    if (mul_now >= 0 && !exp_mul_live && mul_q[mul_now].rd_valid) preg_kill(mul_q[mul_now].prd);

    // Statistics of the cycle
    if (entries.size() == SCHED_DEPTH) full_cycles++;
    if (entries.size() == 0 && group_sched > 0 && !exp_drop) empty_dispatches++;
    for (int q = 0; q < PORTS; q++) begin
      if (rr_m[q].valid && !rr_m[q].killed && !exp_issue_valid[q] && !exp_drop) rr_kills++;
      if (pick_killed[q]) select_kills++;
    end

    // Issued entries leave, and RR holds them for one cycle
    for (int q = 0; q < PORTS; q++) rr_m[q].valid = 1'b0;
    foreach (entries[i]) fired.push_back(1'b0);
    for (int q = 0; q < PORTS; q++) begin
      if (!pick_fire[q]) continue;
      e = entries[pick_index[q]];
      fired[pick_index[q]] = 1'b1;
      issued_count++;
      port_issues[q]++;
      refs_add(e, -1);
      own_done[e.seq] = now + rnd(1, own_done_max);
      rr_m[q].valid   = 1'b1;
      rr_m[q].entry   = e;
      rr_m[q].lane1   = pick_lane1[q];
      rr_m[q].lane2   = pick_lane2[q];
      rr_m[q].killed  = pick_killed[q];
      if (e.uop.cls == UC_MUL) begin
        mul_rec.selected = now;
        mul_rec.live = 1'b1;
        mul_rec.rd_valid = e.uop.rd_valid;
        mul_rec.prd = e.uop.prd;
        mul_rec.bmask = e.uop.bmask;
        mul_q.push_back(mul_rec);
        mul_issues++;
      end
      if (e.uop.cls == UC_DIV) begin
        div_own = 1'b1;
        div_prd = e.uop.prd;
        div_rd_valid = e.uop.rd_valid;
        div_bmask = e.uop.bmask;
        div_done_at = now + rnd(div_latency_min, div_latency_max);
        div_busy_from = now + 1;
        div_busy_until = div_done_at + 2;
        div_issues++;
      end
      if (is_mem(e.uop.cls) && e.uop.rd_valid) begin
        load_rec.prd   = e.uop.prd;
        load_rec.bmask = e.uop.bmask;
        load_rec.due   = now + rnd(2, load_latency);
        load_q.push_back(load_rec);
      end
    end
    foreach (entries[i]) begin
      if (!fired[i]) kept.push_back(entries[i]);
    end
    entries = kept;

    // Multiply tags move on
    foreach (mul_q[m]) begin
      if (mul_q[m].selected > now - MUL_TAG_DELAY) mul_kept.push_back(mul_q[m]);
    end
    mul_q = mul_kept;

    // New entries and ROB records
    if (!exp_drop) begin
      for (int j = 0; j < group_slots; j++) begin
        rob_rec.rob_id = dispatch_uop[j].rob_id;
        rob_rec.seq = slot_taken[j] ? slot_seq[j] : -1;
        rob_rec.done_at = slot_taken[j] ? NEVER : now + rnd(0, foreign_done_max);
        rob_rec.owner = (j == group_owner_slot) ? group_ckpt : -1;
        rob_rec.bmask = dispatch_uop[j].bmask;
        rob_q.push_back(rob_rec);
        if (slot_taken[j]) begin
          e.seq = slot_seq[j];
          e.uop = dispatch_uop[j];
          e.written = now;
          e.ready1 = slot_ready1[j];
          e.ready2 = slot_ready2[j];
          entries.push_back(e);
          refs_add(e, 1);
          written_count++;
        end
      end
      if (exp_killed_ports > 0) incoming_kills++;
      if (exp_killed_entries > 0) kill_hits++;
    end else begin
      for (int j = 0; j < group_slots; j++) begin
        if (slot_taken[j] && dispatch_uop[j].rd_valid) preg_kill(dispatch_uop[j].prd);
      end
    end

    // Branch broadcast and flush
    if (flush) begin
      flushes++;
      drop_in_flight();
    end else begin
      apply_branch();
      if (group_ckpt >= 0) begin
        foreach (rob_q[r]) begin
          if (rob_q[r].owner == group_ckpt && rob_q[r].rob_id == dispatch_uop[group_owner_slot].rob_id) begin
            ckpt_live[group_ckpt] = 1'b1;
            ckpt_order.push_back(group_ckpt);
          end
        end
      end
    end

    // Neighbor producers for later cycles
    for (int lane = 0; lane < 2; lane++) begin
      if (!draining && chance(neighbor_new_pct)) begin
        for (int n = rnd(1, 2); n > 0 && free_q[neighbor_subset(lane)].size() > 0; n--) begin
          neighbor_tag_t tag;
          producer_t producer;
          preg_allocate(neighbor_subset(lane), p, KIND_NEIGHBOR);
          tag.index = int'(p.index);
          tag.due   = now + rnd(1, neighbor_latency);
          neighbor_q[lane].push_back(tag);
          producer.prd   = p;
          producer.bmask = '0;
          recent_push(neighbor_subset(lane), producer);
        end
      end
    end

    // Commit from the ROB head
    done = 0;
    while (rob_q.size() > 0 && done < COMMIT_WIDTH && rob_q[0].owner < 0) begin
      rob_rec = rob_q[0];
      if (rob_rec.seq >= 0) begin
        if (!own_done.exists(rob_rec.seq) || own_done[rob_rec.seq] > now) break;
        own_done.delete(rob_rec.seq);
      end else if (rob_rec.done_at > now) begin
        break;
      end
      void'(rob_q.pop_front());
      done++;
    end

    release_pregs();
    prev_drop = exp_drop;
  endtask

  // One clock cycle
  task automatic cycle();
    @(negedge clk);
    if (reset_left == 0 && !draining && reset_per_mille > 0 && rnd(0, 999) < reset_per_mille) begin
      reset_left = rnd(1, 3);
      resets++;
    end
    if (reset_left > 0) begin
      drive_junk();
      reset_left--;
      if (reset_left == 0) force_dispatch = 1'b1;
    end else begin
      rst_n = 1'b1;
      flush = !draining && rnd(0, 999) < flush_per_mille;
      drive_branch();
      rob_head = (rob_q.size() > 0) ? rob_q[0].rob_id : rob_tail;
      case (mul_slot_mode)
        0: mul_slot = now[0] ^ 1'(CLUSTER_ID);
        1: mul_slot = chance(50);
        default: mul_slot = 1'b1;
      endcase
      drive_divider();
      drive_load();
      drive_neighbors();
      drive_group();
    end
    predict();
    #1;
    compare();
    advance();
    now++;
  endtask

  // Knobs of ordinary traffic
  task automatic default_knobs();
    dispatch_pct = 70;
    group_max = RENAME_WIDTH;
    own_pct = 50;
    weight[UC_ALU] = 40;
    weight[UC_BRANCH] = 6;
    weight[UC_JUMP] = 3;
    weight[UC_MUL] = 6;
    weight[UC_DIV] = 2;
    weight[UC_LOAD] = 12;
    weight[UC_STORE] = 8;
    weight[UC_AMO] = 1;
    weight[UC_LR] = 1;
    weight[UC_SC] = 1;
    weight[UC_STDATA] = 1;
    weight[UC_CSR] = 2;
    weight[UC_SYSTEM] = 3;
    src_pct = 70;
    rd_pct = 85;
    dep_own_pct = 35;
    dep_neighbor_pct = 25;
    neighbor_new_pct = 50;
    neighbor_latency = 6;
    tag_pct = 70;
    load_latency = 8;
    div_latency_min = 3;
    div_latency_max = 16;
    div_dead_wait = 0;
    foreign_done_max = 6;
    own_done_max = 4;
    mul_slot_mode = 0;
    foreign_div_pct = 5;
    branch_pct = 4;
    kill_pct = 30;
    flush_per_mille = 2;
    reset_per_mille = 0;
    late_ready_pct = 50;
    oldest_extra_pct = 0;
  endtask

  // Knobs of each phase on top of the defaults
  task automatic phase_knobs(int phase, output string name);
    default_knobs();
    case (phase)
      0: name = "balanced";
      1: begin
        name = "full scheduler";
        dispatch_pct = 95;
        own_pct = 80;
        dep_neighbor_pct = 60;
        neighbor_latency = 40;
        neighbor_new_pct = 30;
        tag_pct = 30;
      end
      2: begin
        name = "trickle of dependent chains";
        dispatch_pct = 15;
        group_max = 2;
        dep_own_pct = 70;
      end
      3: begin
        name = "read-lane pressure";
        src_pct = 100;
        own_pct = 90;
        dep_own_pct = 10;
        dep_neighbor_pct = 10;
        weight[UC_LOAD] = 30;
        weight[UC_STORE] = 20;
      end
      4: begin
        name = "multiply and divide";
        weight[UC_MUL] = 30;
        weight[UC_DIV] = 15;
        dep_own_pct = 50;
        mul_slot_mode = 1;
        foreign_div_pct = 10;
      end
      5: begin
        name = "serializing micro-ops";
        weight[UC_CSR] = 10;
        weight[UC_AMO] = 5;
        weight[UC_LR] = 5;
        weight[UC_SC] = 5;
        weight[UC_STDATA] = 5;
        oldest_extra_pct = 10;
        foreign_done_max = 30;
      end
      6: begin
        name = "kills and flushes";
        weight[UC_BRANCH] = 15;
        weight[UC_MUL] = 12;
        weight[UC_DIV] = 8;
        div_dead_wait = 12;
        branch_pct = 20;
        kill_pct = 50;
        flush_per_mille = 15;
        mul_slot_mode = 2;
      end
      7: begin
        name = "reset in traffic";
        reset_per_mille = 8;
      end
      default: begin
        name = "drain";
        draining = 1'b1;
      end
    endcase
  endtask

  function automatic bit drained();
    return entries.size() == 0 && load_q.size() == 0 && !div_own && ckpt_order.size() == 0 &&
        neighbor_q[0].size() == 0 && neighbor_q[1].size() == 0;
  endfunction

  // Every micro-op has left
  task automatic check_drain(int waited);
    foreach (entries[i]) begin
      $display(
          "sched: waiting rob %0h %s oldest %0d, sources %0d:%0d.%0d ready at %0d, %0d:%0d.%0d ready at %0d, head %0h",
          entries[i].uop.rob_id, entries[i].uop.cls.name(), entries[i].uop.must_be_oldest,
          entries[i].uop.src1_valid, entries[i].uop.psrc1.subset, entries[i].uop.psrc1.index,
          ready_time(entries[i].uop.src1_valid, entries[i].ready1, entries[i].uop.psrc1,
                     entries[i].written), entries[i].uop.src2_valid, entries[i].uop.psrc2.subset,
          entries[i].uop.psrc2.index, ready_time(entries[i].uop.src2_valid, entries[i].ready2,
                                                 entries[i].uop.psrc2, entries[i].written),
          rob_head);
    end
    check(entries.size() == 0, $sformatf("%0d micro-ops never issued", entries.size()));
    check(occupancy == 0, $sformatf("occupancy %0d after the drain", occupancy));
    $display("sched: drained in %0d cycles", waited);
  endtask

  // Scenario counts the run must reach
  task automatic check_coverage();
    string kind_name[KINDS] = '{
        "dispatch",
        "ALU",
        "multiply",
        "load",
        "divide",
        "neighbor",
        "own tag in DS",
        "neighbor tag in DS"
    };
    check(written_count == issued_count + killed_count + flushed_count + entries.size(), $sformatf(
          "%0d written, %0d issued, %0d killed, %0d flushed",
          written_count,
          issued_count,
          killed_count,
          flushed_count
          ));
    for (int k = 0; k < KINDS; k++) begin
      $display("sched: wakeup by %s: %0d issues, least slack %0d", kind_name[k], kind_count[k],
               min_slack[k]);
      check(kind_count[k] > 0, $sformatf("no issue woken by %s", kind_name[k]));
      check(min_slack[k] == 0, $sformatf(
            "wakeup by %s never issued at the earliest cycle", kind_name[k]));
    end
    $display(
        "sched: issues ALU 0 %0d, ALU 1 %0d, memory %0d, multiply %0d, divide %0d, must-be-oldest %0d",
        port_issues[0], port_issues[1], port_issues[2], mul_issues, div_issues, oldest_issues);
    $display("sched: %0d full cycles, %0d dispatches into empty, %0d withdrawn, %0d second lanes",
             full_cycles, empty_dispatches, withdraws, late_src2_lanes);
    $display(
        "sched: %0d kills (%0d entries, %0d incoming, %0d at select, %0d in RR), %0d flushes, %0d resets",
        kills, kill_hits, incoming_kills, select_kills, rr_kills, flushes, resets);
    $display("sched: %0d divider results, %0d beside a killed multiply", div_dones,
             dead_mul_div_dones);
    check(full_cycles > 0, "scheduler never full");
    check(empty_dispatches > 0, "no dispatch into an empty scheduler");
    check(withdraws > 0, "no lane withdraw");
    check(late_src2_lanes > 0, "second-operand lane 1 never used");
    check(mul_issues > 0 && div_issues > 0 && div_dones > 0, "multiply or divide never issued");
    check(oldest_issues > 0, "no must-be-oldest issue");
    check(kill_hits > 0 && incoming_kills > 0 && select_kills > 0 && rr_kills > 0,
          "kills missed a stage");
    check(flushes > 0 && resets > 0 && first_cycle_dispatches > 0, "no flush or reset in traffic");
    check(dead_mul_div_dones > 0, "no divider result in the slot of a killed multiply");
  endtask

  initial begin
    string phase_name;
    int issued_before;
    int cycles_left;
    int settle;
    int waited;
    checks = 0;
    errors = 0;
    now = 0;
    next_seq = 0;
    rob_tail = '0;
    reset_left = 3;
    force_dispatch = 1'b0;
    draining = 1'b0;
    prev_drop = 1'b1;
    for (int k = 0; k < KINDS; k++) begin
      min_slack[k]  = NEVER;
      kind_count[k] = 0;
    end
    default_knobs();
    pool_init();
    model_reset();
    drive_junk();
    $display("sched: SCHED_DEPTH %0d, CLUSTER_ID %0d, first random value %0d", SCHED_DEPTH,
             CLUSTER_ID, $urandom % 1000);

    // Random phases, then a drain
    // Every cycle runs from this one loop, which keeps the simulator build small.
    for (int phase = 0; phase <= PHASES; phase++) begin
      phase_knobs(phase, phase_name);
      issued_before = issued_count;
      cycles_left = draining ? DRAIN_LIMIT : RANDOM_CYCLES / PHASES;
      settle = 4;
      waited = 0;
      $display("sched: phase %s", phase_name);
      while (cycles_left > 0 && settle > 0) begin
        cycle();
        cycles_left--;
        if (draining && drained()) settle--;
        else waited++;
      end
      if (draining) begin
        check_drain(waited);
      end else begin
        $display("sched: %0d issued, %0d waiting, %0d full cycles, %0d withdrawn, %0d killed",
                 issued_count - issued_before, entries.size(), full_cycles, withdraws,
                 killed_count);
      end
    end
    check_coverage();

    if (errors != 0) begin
      $fatal(1, "sched: %0d passed, %0d failed", checks - errors, errors);
    end
    $display("sched: %0d passed, 0 failed", checks);
    $finish;
  end

endmodule
