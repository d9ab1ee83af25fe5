// Reorder buffer unit test

module tb_rob;
  import fl_pkg::*;
  import fl_unit_pkg::*;

  localparam int PORTS = NUM_CLUSTERS * (ALU_PORTS + 1);
  localparam int ID_SPACE = 2 * ROB_DEPTH;
  localparam int NO_CKPT = -1;

  // Design ports
  logic                                               clk;
  logic                                               rst_n;
  logic                                               alloc_valid;
  count_t                                             alloc_count;
  rob_id_t                                            tail;
  logic             [ ROB_COUNT_W-1:0]                free;
  logic                                               dispatch_valid;
  logic             [RENAME_WIDTH-1:0]                dispatch_slot_valid;
  uop_t             [RENAME_WIDTH-1:0]                dispatch_uop;
  complete_t        [NUM_CLUSTERS-1:0][ALU_PORTS-1:0] complete_alu;
  complete_t        [NUM_CLUSTERS-1:0]                complete_mem;
  rob_id_t                                            head;
  commit_reg_t      [COMMIT_WIDTH-1:0]                commit;
  trace_commit_t    [COMMIT_WIDTH-1:0]                trace;
  count_t                                             retired;
  logic                                               trap_valid;
  logic                                               trap_irq;
  cause_t                                             trap_cause;
  xlen_t                                              trap_pc;
  xlen_t                                              trap_tval;
  commit_redirect_t                                   commit_redirect;
  logic                                               commit_csr;
  logic                                               commit_mret;
  logic                                               commit_sret;
  logic                                               commit_sfence;
  logic                                               store_drained;
  logic                                               head_sent;
  logic                                               irq_valid;
  cause_t                                             irq_cause;
  logic                                               wfi_wake;
  priv_e                                              priv;
  logic                                               mret_illegal;
  logic                                               sret_illegal;
  logic                                               wfi_illegal;
  logic                                               sfence_illegal;
  branch_event_t                                      branch;
  rob_id_t                                            branch_rob_id;
  logic                                               flush;

  fl_rob dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .i_alloc_valid        (alloc_valid),
      .i_alloc_count        (alloc_count),
      .o_tail               (tail),
      .o_free               (free),
      .i_dispatch_valid     (dispatch_valid),
      .i_dispatch_slot_valid(dispatch_slot_valid),
      .i_dispatch_uop       (dispatch_uop),
      .i_complete_alu       (complete_alu),
      .i_complete_mem       (complete_mem),
      .o_head               (head),
      .o_commit             (commit),
      .o_trace              (trace),
      .o_retired            (retired),
      .o_trap_valid         (trap_valid),
      .o_trap_irq           (trap_irq),
      .o_trap_cause         (trap_cause),
      .o_trap_pc            (trap_pc),
      .o_trap_tval          (trap_tval),
      .o_commit_redirect    (commit_redirect),
      .o_commit_csr         (commit_csr),
      .o_commit_mret        (commit_mret),
      .o_commit_sret        (commit_sret),
      .o_commit_sfence      (commit_sfence),
      .i_store_drained      (store_drained),
      .i_head_sent          (head_sent),
      .i_irq_valid          (irq_valid),
      .i_irq_cause          (irq_cause),
      .i_wfi_wake           (wfi_wake),
      .i_priv               (priv),
      .i_mret_illegal       (mret_illegal),
      .i_sret_illegal       (sret_illegal),
      .i_wfi_illegal        (wfi_illegal),
      .i_sfence_illegal     (sfence_illegal),
      .i_branch             (branch_event_bcast(branch, branch_rob_id)),
      .i_flush              (flush)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Test knobs, one set per phase
  typedef struct {
    string name;
    int    cycles;
    int    alloc_percent;
    int    group_max;
    int    complete_percent;
    int    latency_max;
    int    exception_permille;
    int    kill_permille;
    int    clear_percent;
    int    flush_permille;
    int    reset_permille;
    bit    use_bmask;
    bit    oldest_at_head;
    bit    full_groups;
    int    w_alu;
    int    w_load;
    int    w_store;
    int    w_branch;
    int    w_nop;
    int    w_ecall;
    int    w_ebreak;
    int    w_illegal;
    int    w_fetch_fault;
    int    w_csr;
    int    w_fence;
    int    w_mret;
    int    w_amo;
    int    w_wfi;
    int    replay_permille;
    int    irq_permille;
    int    drain_percent;
  } config_t;

  // Model of one entry
  typedef struct {
    int     id;
    bit     dispatched;
    int     ready_cycle;
    bit     complete;
    bit     exception;
    cause_t cause;
    xlen_t  tval;
    bit     replay;
    int     ckpt;
    uop_t   uop;
  } entry_t;

  typedef struct {
    int id;
    int rob;
  } ckpt_t;

  // Everything one cycle does
  typedef struct {
    bit     reset;
    bit     flush;
    bit     kill;
    int     kill_rob;
    int     kill_ckpt;
    bit     clear;
    int     clear_ckpt;
    int     complete_count;
    int     complete_rob[PORTS];
    bit     complete_exc[PORTS];
    cause_t complete_cause[PORTS];
    xlen_t  complete_tval[PORTS];
    bit     complete_replay[PORTS];
    bit     store_drained;
    bit     head_sent;
    bit     irq_valid;
    cause_t irq_cause;
    bit     wfi_wake;
    int     priv;
    bit     mret_illegal;
    bit     sret_illegal;
    bit     wfi_illegal;
    bit     sfence_illegal;
    bit     alloc;
    bit     dispatch;
  } cycle_t;

  config_t cfg;
  entry_t rob_q[$];
  uop_t stream_q[$];
  uop_t junk_uop;
  complete_t junk_complete;
  uop_t held_q[$];
  uop_t pending_q[$];
  bit pending_dropped;
  ckpt_t active_q[$];
  bit [MAX_CHECKPOINTS-1:0] ckpt_busy;
  int model_head;
  int model_tail;
  bit redirect_pending;
  int flush_countdown;
  int reset_left;
  bit first_after_reset;
  int cycle;
  xlen_t next_pc;

  // Expected outputs of the cycle in C1
  commit_reg_t [COMMIT_WIDTH-1:0] exp_commit;
  trace_commit_t [COMMIT_WIDTH-1:0] exp_trace;
  int exp_retired;
  int exp_take;
  bit exp_trap;
  cause_t exp_trap_cause;
  xlen_t exp_trap_pc;
  xlen_t exp_trap_tval;
  bit exp_kill_limited;
  int exp_commits;
  bit exp_irq;
  commit_redirect_t exp_redirect;
  commit_redirect_t exp_redirect_port;
  commit_redirect_t serialize_delayed;
  bit exp_csr;
  bit exp_mret;
  bit exp_sret;
  bit exp_sfence;

  // Statistics
  int commit_histogram[COMMIT_WIDTH+1];
  int full_cycles;
  int trap_count;
  int trap_by_cause[64];
  int completion_traps;
  int kill_count;
  int kill_limited_count;
  int clear_count;
  int flush_count;
  int reset_count;
  int first_cycle_allocs;
  int oldest_commits;
  int cracked_retired;
  int serialize_commits;
  int older_exception_count;
  int dropped_dispatch_count;
  int port_use[PORTS];
  int early_traps;
  int killed_exceptions;
  int replay_count;
  int refetch_count;
  int irq_count;
  int irq_deferred;
  int drain_waits;
  int wfi_waits;
  int csr_reads;
  int system_illegal_count;
  int xret_count;
  int checks;
  int tests_passed;

  // Identifiers: the model counts 0..2*depth-1, the design splits that into wrap and index
  function automatic rob_id_t to_rob_id(int id);
    rob_id_t result;
    result.wrap  = (id >= ROB_DEPTH);
    result.index = ROB_IDX_W'(id % ROB_DEPTH);
    return result;
  endfunction

  function automatic int id_add(int id, int step);
    return (id + step) % ID_SPACE;
  endfunction

  function automatic int find_entry(int id);
    foreach (rob_q[i]) begin
      if (rob_q[i].id == id) return i;
    end
    return -1;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic bit chance_permille(int permille);
    return $urandom_range(999, 0) < permille;
  endfunction

  function automatic xlen_t random_xlen();
    return {$urandom, $urandom};
  endfunction

  function automatic preg_t random_preg();
    preg_t result;
    result.subset = cluster_t'($urandom_range(NUM_CLUSTERS - 1, 0));
    result.index  = PREG_IDX_W'($urandom_range(SUBSET_SIZE_DEFAULT - 1, 0));
    return result;
  endfunction

  function automatic logic [511:0] random_bits();
    return {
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
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
  endfunction

  function automatic uop_t random_uop();
    logic [511:0] bits;
    bits = random_bits();
    return bits[$bits(uop_t)-1:0];
  endfunction

  function automatic complete_t random_complete();
    logic [511:0] bits;
    bits = random_bits();
    return bits[$bits(complete_t)-1:0];
  endfunction

  function automatic rob_id_t random_rob_id();
    logic [31:0] bits;
    bits = $urandom;
    return bits[$bits(rob_id_t)-1:0];
  endfunction

  // A CSR access writes unless its register source is x0 or its immediate is zero
  function automatic bit csr_writes(uop_t uop);
    case (uop.op)
      OP_CSRRW, OP_CSRRWI: return 1'b1;
      OP_CSRRS, OP_CSRRC: return uop.src1_valid || uop.src2_valid;
      default: return uop.imm[16:12] != 0;
    endcase
  endfunction

  function automatic bit is_refetch(uop_t uop);
    return ((uop.cls == UC_CSR) && csr_writes(uop)) || (uop.op == OP_FENCE_I) ||
        (uop.op == OP_SFENCE_VMA);
  endfunction

  function automatic bit is_serializing(uop_t uop);
    return is_refetch(uop) || (uop.op == OP_MRET) || (uop.op == OP_SRET);
  endfunction

  function automatic bit is_drain(uop_t uop);
    return uop.op inside {OP_FENCE, OP_FENCE_I, OP_SFENCE_VMA};
  endfunction

  function automatic bit is_atomic(uop_t uop);
    return uop.cls inside {UC_AMO, UC_LR, UC_SC};
  endfunction

  function automatic bit holds_lq(uop_t uop);
    return uop.cls inside {UC_LOAD, UC_LR};
  endfunction

  function automatic bit holds_sq(uop_t uop);
    return uop.cls inside {UC_STORE, UC_AMO, UC_SC};
  endfunction

  function automatic bit is_memory(uop_t uop);
    return (uop.cls == UC_LOAD) || (uop.cls == UC_STORE) || (uop.cls == UC_AMO) ||
        (uop.cls == UC_SC) || (uop.cls == UC_LR) || (uop.cls == UC_STDATA);
  endfunction

  task automatic fail(string message);
    $display("[%0t] rob: cycle %0d phase %s: %s", $time, cycle, cfg.name, message);
    $fatal(1, "rob: test failed");
  endtask

  // Make one micro-op of an instruction
  function automatic uop_t base_uop(uop_class_e cls, op_e op, bit writes);
    uop_t uop;
    uop                = random_uop();
    uop.pc             = next_pc;
    uop.word           = $urandom;
    uop.cls            = cls;
    uop.op             = op;
    uop.rd_valid       = writes;
    uop.rd             = writes ? areg_t'($urandom_range(31, 1)) : '0;
    uop.prd            = random_preg();
    uop.old_prd        = random_preg();
    uop.cluster        = cluster_t'($urandom_range(NUM_CLUSTERS - 1, 0));
    uop.first          = 1'b1;
    uop.last           = 1'b1;
    uop.must_be_oldest = 1'b0;
    uop.needs_ckpt     = 1'b0;
    uop.exc_valid      = 1'b0;
    uop.exc_cause      = '0;
    uop.bmask          = '0;
    return uop;
  endfunction

  // Append one instruction to the stream
  task automatic generate_instruction();
    int total;
    int pick;
    uop_class_e cls;
    op_e op;
    bit writes;
    bit oldest;
    bit cracked;
    uop_t uop;
    uop_t data;
    total = cfg.w_alu + cfg.w_load + cfg.w_store + cfg.w_branch + cfg.w_nop + cfg.w_ecall +
        cfg.w_ebreak + cfg.w_illegal + cfg.w_fetch_fault + cfg.w_csr + cfg.w_fence + cfg.w_mret +
        cfg.w_amo + cfg.w_wfi;
    pick = $urandom_range(total - 1, 0);
    writes = 1'b0;
    oldest = 1'b0;
    cracked = 1'b0;
    if ((pick -= cfg.w_alu) < 0) begin
      {cls, op, writes} = {UC_ALU, OP_ADD, chance(85)};
    end else if ((pick -= cfg.w_load) < 0) begin
      {cls, op, writes} = {UC_LOAD, OP_LOAD, chance(90)};
    end else if ((pick -= cfg.w_store) < 0) begin
      {cls, op} = {UC_STORE, OP_STORE};
    end else if ((pick -= cfg.w_branch) < 0) begin
      {cls, op} = {UC_BRANCH, OP_BEQ};
    end else if ((pick -= cfg.w_nop) < 0) begin
      {cls, op} = {UC_SYSTEM, OP_NOP};
    end else if ((pick -= cfg.w_ecall) < 0) begin
      {cls, op} = {UC_SYSTEM, OP_ECALL};
    end else if ((pick -= cfg.w_ebreak) < 0) begin
      {cls, op} = {UC_SYSTEM, OP_EBREAK};
    end else if ((pick -= cfg.w_illegal) < 0) begin
      {cls, op} = {UC_SYSTEM, OP_ILLEGAL};
    end else if ((pick -= cfg.w_fetch_fault) < 0) begin
      {cls, op} = {UC_SYSTEM, OP_FETCH_FAULT};
    end else if ((pick -= cfg.w_csr) < 0) begin
      case ($urandom_range(
          2, 0
      ))
        0: op = OP_CSRRW;
        1: op = OP_CSRRS;
        default: op = OP_CSRRSI;
      endcase
      {cls, writes, oldest} = {UC_CSR, chance(70), 1'b1};
    end else if ((pick -= cfg.w_fence) < 0) begin
      {cls, op, oldest} = {UC_SYSTEM, OP_FENCE, 1'b1};
    end else if ((pick -= cfg.w_mret) < 0) begin
      case ($urandom_range(
          3, 0
      ))
        0: op = OP_MRET;
        1: op = OP_SRET;
        2: op = OP_FENCE_I;
        default: op = OP_SFENCE_VMA;
      endcase
      {cls, oldest} = {UC_SYSTEM, 1'b1};
    end else if ((pick -= cfg.w_wfi) < 0) begin
      {cls, op, oldest} = {UC_SYSTEM, OP_WFI, 1'b1};
    end else begin
      {cls, op, writes, oldest} = {chance(50) ? UC_AMO : UC_SC, OP_AMOADD, chance(90), 1'b1};
      cracked = 1'b1;
    end
    uop = base_uop(cls, op, writes);
    uop.must_be_oldest = oldest;
    uop.needs_ckpt = (cls == UC_BRANCH);

    // Reads of a CSR have x0 or a zero immediate as their source
    if (op == OP_CSRRS) begin
      uop.src1_valid = chance(50);
      uop.src2_valid = 1'b0;
    end else if (op == OP_CSRRSI) begin
      uop.imm[16:12] = chance(50) ? 5'($urandom_range(31, 1)) : 5'd0;
    end
    if (op == OP_ILLEGAL) begin
      uop.exc_valid = 1'b1;
      uop.exc_cause = CAUSE_ILLEGAL_INSN;
    end else if (op == OP_FETCH_FAULT) begin
      uop.exc_valid = 1'b1;
      uop.exc_cause = chance(50) ? CAUSE_FETCH_PAGE : CAUSE_FETCH_ACCESS;
    end

    // Cracked AMO or SC: data part first, address part last
    if (cracked) begin
      data = uop;
      data.cls = UC_STDATA;
      data.op = OP_STDATA;
      data.rd_valid = 1'b0;
      data.rd = '0;
      data.prd = random_preg();
      data.old_prd = random_preg();
      data.last = 1'b0;
      stream_q.push_back(data);
      uop.first = 1'b0;
    end
    stream_q.push_back(uop);
    next_pc = next_pc + 4;
  endtask

  // Completion value of an entry, with an exception now and then
  task automatic pick_completion(ref cycle_t ev, input int index);
    int port;
    port = ev.complete_count;
    ev.complete_rob[port] = rob_q[index].id;
    ev.complete_exc[port] = (is_memory(rob_q[index].uop) || rob_q[index].uop.cls == UC_CSR) &&
        chance_permille(cfg.exception_permille);
    ev.complete_replay[port] = holds_lq(rob_q[index].uop) && !ev.complete_exc[port] &&
        chance_permille(cfg.replay_permille);
    ev.complete_cause[port] = '0;
    ev.complete_tval[port] = '0;
    if (ev.complete_exc[port]) begin
      case ($urandom_range(
          3, 0
      ))
        0: ev.complete_cause[port] = CAUSE_LOAD_PAGE;
        1: ev.complete_cause[port] = CAUSE_STORE_PAGE;
        2: ev.complete_cause[port] = CAUSE_LOAD_ACCESS;
        default: ev.complete_cause[port] = CAUSE_STORE_MISALIGNED;
      endcase
      if (rob_q[index].uop.cls == UC_CSR) ev.complete_cause[port] = CAUSE_ILLEGAL_INSN;
      ev.complete_tval[port] = random_xlen();
    end
    ev.complete_count++;
  endtask

  // Decide this cycle's events and drive the inputs
  task automatic plan(output cycle_t ev);
    int candidates[$];
    int ports[PORTS];
    ev = '{default: 0};
    ev.kill_ckpt = NO_CKPT;
    ev.clear_ckpt = NO_CKPT;

    // Reset in mid-traffic
    if (reset_left == 0 && chance_permille(cfg.reset_permille)) begin
      reset_left = $urandom_range(3, 1);
    end
    if (reset_left > 0) begin
      reset_left--;
      ev.reset = 1'b1;
      drive_junk();
      return;
    end
    rst_n = 1'b1;

    // Flush from the trap path, or at random
    if (redirect_pending) begin
      if (flush_countdown == 0) begin
        ev.flush = 1'b1;
      end else begin
        flush_countdown--;
      end
    end
    if (chance_permille(cfg.flush_permille)) begin
      ev.flush = 1'b1;
    end

    // Branch resolution: kill or clear
    if (!redirect_pending && !first_after_reset) begin
      if (cfg.use_bmask) begin
        candidates.delete();
        foreach (active_q[i]) begin
          int index;
          index = find_entry(active_q[i].rob);
          if (index >= 0 && rob_q[index].dispatched && rob_q[index].ready_cycle <= cycle) begin
            candidates.push_back(i);
          end
        end
        if (candidates.size() > 0) begin
          int choice;
          choice = candidates[$urandom_range(candidates.size()-1, 0)];
          if (chance_permille(cfg.kill_permille)) begin
            ev.kill = 1'b1;
            ev.kill_rob = active_q[choice].rob;
            ev.kill_ckpt = active_q[choice].id;
          end else if (chance(cfg.clear_percent)) begin
            ev.clear = 1'b1;
            ev.clear_ckpt = active_q[choice].id;
          end
        end
      end else if (chance_permille(cfg.kill_permille)) begin
        candidates.delete();
        foreach (rob_q[i]) begin
          if (rob_q[i].dispatched && rob_q[i].uop.cls == UC_BRANCH) candidates.push_back(i);
        end
        if (candidates.size() > 0) begin
          ev.kill = 1'b1;
          ev.kill_rob = rob_q[candidates[$urandom_range(candidates.size()-1, 0)]].id;
          ev.kill_ckpt = $urandom_range(MAX_CHECKPOINTS - 1, 0);
        end
      end
    end

    // The resolving branch completes with its broadcast
    if (ev.kill || ev.clear) begin
      int index;
      index = find_entry(ev.kill ? ev.kill_rob : active_q[find_ckpt(ev.clear_ckpt)].rob);
      if (!rob_q[index].complete && cfg.use_bmask) begin
        pick_completion(ev, index);
      end
    end

    // Completions
    candidates.delete();
    foreach (rob_q[i]) begin
      if (rob_q[i].dispatched && !rob_q[i].complete && rob_q[i].uop.cls != UC_SYSTEM &&
          rob_q[i].ready_cycle <= cycle && !(cfg.use_bmask && rob_q[i].ckpt != NO_CKPT) &&
          !(cfg.oldest_at_head && rob_q[i].uop.must_be_oldest && i != 0)) begin
        candidates.push_back(i);
      end
    end
    candidates.shuffle();
    foreach (candidates[i]) begin
      if (ev.complete_count < PORTS && chance(cfg.complete_percent)) begin
        pick_completion(ev, candidates[i]);
      end
    end

    // Late replay marks on loads that have completed
    foreach (rob_q[i]) begin
      if (rob_q[i].complete && holds_lq(
              rob_q[i].uop
          ) && !rob_q[i].replay && ev.complete_count < PORTS && chance_permille(
              cfg.replay_permille
          )) begin
        ev.complete_rob[ev.complete_count] = rob_q[i].id;
        ev.complete_exc[ev.complete_count] = 1'b0;
        ev.complete_cause[ev.complete_count] = '0;
        ev.complete_tval[ev.complete_count] = '0;
        ev.complete_replay[ev.complete_count] = 1'b1;
        ev.complete_count++;
      end
    end

    // Side inputs of the commit decision
    ev.store_drained = chance(cfg.drain_percent);
    ev.head_sent = chance(50);
    ev.irq_valid = chance_permille(cfg.irq_permille);
    ev.irq_cause = cause_t'(2 * $urandom_range(5, 0) + 1);
    ev.wfi_wake = ev.irq_valid || chance(20);
    case ($urandom_range(
        2, 0
    ))
      0: ev.priv = int'(PRIV_U);
      1: ev.priv = int'(PRIV_S);
      default: ev.priv = int'(PRIV_M);
    endcase
    ev.mret_illegal = chance(20);
    ev.sret_illegal = chance(20);
    ev.wfi_illegal = chance(20);
    ev.sfence_illegal = chance(20);

    // Dispatch of last cycle's group
    ev.dispatch = (pending_q.size() > 0) && (!pending_dropped || chance(50));
    if (ev.dispatch && pending_dropped) dropped_dispatch_count++;

    // Allocation
    if (held_q.size() == 0) begin
      int size;
      size = $urandom_range(cfg.group_max, 1);
      if (cfg.full_groups || chance(50)) size = cfg.group_max;
      while (stream_q.size() < size) generate_instruction();
      for (int i = 0; i < size; i++) held_q.push_back(stream_q.pop_front());
    end
    ev.alloc = (held_q.size() <= int'(free)) && (first_after_reset || chance(cfg.alloc_percent));
    if (first_after_reset) begin
      if (!ev.alloc) fail("no room for the first allocation after reset");
      first_cycle_allocs++;
      ev.flush = 1'b0;
    end
    if ((ev.flush || ev.kill) && !chance(30)) ev.alloc = 1'b0;

    // Drive the ports
    junk_uop = random_uop();
    alloc_valid = ev.alloc;
    alloc_count = ev.alloc ? count_t'(held_q.size()) : count_t'($urandom_range(8, 0));
    dispatch_valid = ev.dispatch;
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      dispatch_slot_valid[s] = ev.dispatch && (s < pending_q.size());
      dispatch_uop[s] = (s < pending_q.size()) ? pending_q[s] : junk_uop;
    end
    for (int p = 0; p < PORTS; p++) ports[p] = p;
    ports.shuffle();
    complete_alu = '0;
    complete_mem = '0;
    for (int i = 0; i < ev.complete_count; i++) begin
      complete_t value;
      value = '0;
      value.valid = 1'b1;
      value.rob_id = to_rob_id(ev.complete_rob[i]);
      value.exc_valid = ev.complete_exc[i];
      value.exc_cause = ev.complete_cause[i];
      value.tval = ev.complete_tval[i];
      value.replay = ev.complete_replay[i];
      port_use[ports[i]]++;
      if (ports[i] < NUM_CLUSTERS * ALU_PORTS) begin
        complete_alu[ports[i]/ALU_PORTS][ports[i]%ALU_PORTS] = value;
      end else begin
        complete_mem[ports[i]-NUM_CLUSTERS*ALU_PORTS] = value;
      end
    end
    branch.valid = ev.kill || ev.clear;
    branch.kill = ev.kill;
    branch.id = ckpt_id_t'(ev.kill ? ev.kill_ckpt : ev.clear_ckpt);
    branch_rob_id = ev.kill ? to_rob_id(ev.kill_rob) : random_rob_id();
    flush = ev.flush;
    store_drained = ev.store_drained;
    head_sent = ev.head_sent;
    irq_valid = ev.irq_valid;
    irq_cause = ev.irq_cause;
    wfi_wake = ev.wfi_wake;
    priv = priv_e'(ev.priv);
    mret_illegal = ev.mret_illegal;
    sret_illegal = ev.sret_illegal;
    wfi_illegal = ev.wfi_illegal;
    sfence_illegal = ev.sfence_illegal;
  endtask

  function automatic int find_ckpt(int id);
    foreach (active_q[i]) begin
      if (active_q[i].id == id) return i;
    end
    return -1;
  endfunction

  // Random values on every input while reset is asserted
  task automatic drive_junk();
    rst_n = 1'b0;
    alloc_valid = 1'($urandom);
    alloc_count = count_t'($urandom);
    dispatch_valid = 1'($urandom);
    dispatch_slot_valid = RENAME_WIDTH'($urandom);
    junk_uop = random_uop();
    junk_complete = random_complete();
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      dispatch_uop[s] = junk_uop;
      dispatch_uop[s].rob_id = random_rob_id();
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int a = 0; a < ALU_PORTS; a++) begin
        complete_alu[c][a] = junk_complete;
        complete_alu[c][a].valid = 1'($urandom);
        complete_alu[c][a].rob_id = random_rob_id();
      end
      complete_mem[c] = junk_complete;
      complete_mem[c].valid = 1'($urandom);
      complete_mem[c].rob_id = random_rob_id();
    end
    branch.valid = 1'($urandom);
    branch.kill = 1'($urandom);
    branch.id = ckpt_id_t'($urandom);
    branch_rob_id = random_rob_id();
    flush = 1'($urandom);
    store_drained = 1'($urandom);
    head_sent = 1'($urandom);
    irq_valid = 1'($urandom);
    irq_cause = cause_t'($urandom);
    wfi_wake = 1'($urandom);
    priv = priv_e'($urandom_range(1, 0));
    mret_illegal = 1'($urandom);
    sret_illegal = 1'($urandom);
    wfi_illegal = 1'($urandom);
    sfence_illegal = 1'($urandom);
  endtask

  // Commit decision over the model queue, as seen in C1
  task automatic predict(cycle_t ev);
    int kill_position;
    int records;
    exp_commit = '0;
    exp_trace = '0;
    exp_retired = 0;
    exp_take = 0;
    exp_commits = 0;
    exp_trap = 1'b0;
    exp_irq = 1'b0;
    exp_trap_cause = '0;
    exp_trap_pc = '0;
    exp_trap_tval = '0;
    exp_kill_limited = 1'b0;
    exp_redirect = '0;
    exp_csr = 1'b0;
    exp_mret = 1'b0;
    exp_sret = 1'b0;
    exp_sfence = 1'b0;

    // A serializing redirect leaves a cycle after its decision, unless a flush comes first
    exp_redirect_port = (ev.reset || ev.flush) ? '0 : serialize_delayed;
    if (ev.reset || ev.flush || redirect_pending) return;
    kill_position = ev.kill ? find_entry(ev.kill_rob) : ROB_DEPTH;
    records = 0;

    // An interrupt replaces the oldest entry unless that is a sent atomic or a WFI
    if (ev.irq_valid && rob_q.size() > 0 && rob_q[0].dispatched) begin
      if ((is_atomic(
              rob_q[0].uop
          ) && ev.head_sent) || (rob_q[0].uop.op == OP_WFI && !ev.wfi_illegal)) begin
        irq_deferred++;
      end else begin
        exp_trap = 1'b1;
        exp_irq = 1'b1;
        exp_trap_cause = ev.irq_cause;
        exp_trap_pc = rob_q[0].uop.pc;
        exp_trap_tval = '0;
        exp_trace[0] = '{
            valid: 1'b1,
            pc: rob_q[0].uop.pc,
            word: rob_q[0].uop.word,
            rd_valid: 1'b0,
            rd: rob_q[0].uop.rd,
            prd: rob_q[0].uop.prd,
            cluster: rob_q[0].uop.cluster,
            trap: 1'b1,
            irq: 1'b1,
            cause: ev.irq_cause
        };
        return;
      end
    end

    for (int k = 0; k < COMMIT_WIDTH && k < rob_q.size(); k++) begin
      entry_t entry;
      bit system_illegal;
      entry = rob_q[k];
      if (!entry.dispatched) break;

      // System instructions checked against the privilege at the head
      system_illegal = (k == 0) && ((entry.uop.op == OP_MRET && ev.mret_illegal) ||
                                    (entry.uop.op == OP_SRET && ev.sret_illegal) ||
                                    (entry.uop.op == OP_WFI && ev.wfi_illegal) ||
                                    (entry.uop.op == OP_SFENCE_VMA && ev.sfence_illegal));
      if (system_illegal) begin
        entry.exception = 1'b1;
        entry.cause = CAUSE_ILLEGAL_INSN;
        entry.tval = xlen_t'(entry.uop.word);
      end
      if (entry.uop.op == OP_ECALL && !entry.uop.exc_valid) begin
        entry.cause = CAUSE_ECALL_U + cause_t'(ev.priv);
      end
      if (k > kill_position) begin
        exp_kill_limited = 1'b1;
        break;
      end
      if (entry.replay) begin
        exp_redirect = '{valid: 1'b1, kind: REDIRECT_REPLAY, pc: entry.uop.pc};
        break;
      end
      if (!entry.complete) break;
      if (k > 0 && (entry.uop.must_be_oldest || entry.exception)) break;
      if (is_drain(entry.uop) && !ev.store_drained) begin
        drain_waits++;
        break;
      end
      if (entry.uop.op == OP_WFI && !ev.wfi_wake && !system_illegal) begin
        wfi_waits++;
        break;
      end
      exp_take++;
      if (entry.exception) begin
        if (system_illegal) system_illegal_count++;
        exp_trap = 1'b1;
        exp_trap_cause = entry.cause;
        exp_trap_pc = entry.uop.pc;
        exp_trap_tval = entry.tval;
        exp_trace[records] = '{
            valid: 1'b1,
            pc: entry.uop.pc,
            word: entry.uop.word,
            rd_valid: 1'b0,
            rd: entry.uop.rd,
            prd: entry.uop.prd,
            cluster: entry.uop.cluster,
            trap: 1'b1,
            irq: 1'b0,
            cause: entry.cause
        };
        break;
      end
      exp_commit[exp_commits] = '{
          valid: 1'b1,
          rd_valid: entry.uop.rd_valid,
          rd: entry.uop.rd,
          prd: entry.uop.prd,
          old_prd: entry.uop.old_prd,
          load: holds_lq(entry.uop),
          store: holds_sq(entry.uop)
      };
      exp_commits++;
      if (entry.uop.last) begin
        exp_trace[records] = '{
            valid: 1'b1,
            pc: entry.uop.pc,
            word: entry.uop.word,
            rd_valid: entry.uop.rd_valid,
            rd: entry.uop.rd,
            prd: entry.uop.prd,
            cluster: entry.uop.cluster,
            trap: 1'b0,
            irq: 1'b0,
            cause: '0
        };
        records++;
        exp_retired++;
      end
      if (k == 0) begin
        exp_csr = entry.uop.cls == UC_CSR;
        exp_mret = entry.uop.op == OP_MRET;
        exp_sret = entry.uop.op == OP_SRET;
        exp_sfence = entry.uop.op == OP_SFENCE_VMA;
      end
      if (is_refetch(entry.uop)) begin
        exp_redirect = '{
            valid: 1'b1,
            kind: REDIRECT_SERIALIZE,
            pc: entry.uop.pc + (entry.uop.compressed ? 2 : 4)
        };
      end
      if (is_serializing(entry.uop) || ev.irq_valid) break;
    end
    if (exp_redirect.kind == REDIRECT_REPLAY) exp_redirect_port = exp_redirect;
  endtask

  // Compare the commit outputs (C2) with the prediction
  task automatic check_outputs();
    if (commit !== exp_commit) begin
      for (int k = 0; k < COMMIT_WIDTH; k++) begin
        $display("  slot %0d: got %h expected %h", k, commit[k], exp_commit[k]);
      end
      fail("o_commit mismatch");
    end
    if (trace !== exp_trace) begin
      for (int k = 0; k < COMMIT_WIDTH; k++) begin
        $display("  slot %0d: got %h expected %h", k, trace[k], exp_trace[k]);
      end
      fail("o_trace mismatch");
    end
    if (int'(retired) != exp_retired) begin
      fail($sformatf("o_retired %0d, expected %0d", retired, exp_retired));
    end
    if (trap_valid !== exp_trap)
      fail($sformatf("o_trap_valid %0b, expected %0b", trap_valid, exp_trap));
    if (exp_trap && (trap_cause !== exp_trap_cause || trap_pc !== exp_trap_pc ||
                     trap_tval !== exp_trap_tval)) begin
      fail($sformatf(
           "trap cause %0d pc %h tval %h, expected %0d %h %h",
           trap_cause,
           trap_pc,
           trap_tval,
           exp_trap_cause,
           exp_trap_pc,
           exp_trap_tval
           ));
    end
    if (trap_valid && (trap_irq !== exp_irq))
      fail($sformatf("o_trap_irq %0b, expected %0b", trap_irq, exp_irq));
    if (commit_redirect !== exp_redirect_port) begin
      fail($sformatf("o_commit_redirect %p, expected %p", commit_redirect, exp_redirect_port));
    end
    if ({commit_csr, commit_mret, commit_sret, commit_sfence} !==
        {exp_csr, exp_mret, exp_sret, exp_sfence}) begin
      fail($sformatf(
           "commit events %b, expected %b",
           {
             commit_csr, commit_mret, commit_sret, commit_sfence
           },
           {
             exp_csr, exp_mret, exp_sret, exp_sfence
           }
           ));
    end
    checks++;
  endtask

  task automatic check_pointers();
    int expected_free;
    expected_free = ROB_DEPTH - rob_q.size();
    if (int'(free) != expected_free)
      fail($sformatf("o_free %0d, expected %0d", free, expected_free));
    if (tail !== to_rob_id(model_tail))
      fail($sformatf("o_tail %h, expected %h", tail, to_rob_id(model_tail)));
    if (head !== to_rob_id(model_head))
      fail($sformatf("o_head %h, expected %h", head, to_rob_id(model_head)));
    if (free == 0) full_cycles++;
  endtask

  task automatic model_reset();
    rob_q.delete();
    held_q.delete();
    stream_q.delete();
    pending_q.delete();
    active_q.delete();
    ckpt_busy = '0;
    model_head = 0;
    model_tail = 0;
    redirect_pending = 1'b0;
    serialize_delayed = '0;
    flush_countdown = 0;
  endtask

  // Free the checkpoints of branches that are gone
  task automatic drop_checkpoints();
    for (int i = active_q.size() - 1; i >= 0; i--) begin
      if (find_entry(active_q[i].rob) < 0) begin
        ckpt_busy[active_q[i].id] = 1'b0;
        active_q.delete(i);
      end
    end
  endtask

  // Update the model with the cycle's events
  task automatic apply(cycle_t ev);
    int commits;

    // Commit
    commits = exp_commits;
    commit_histogram[commits]++;
    for (int k = 0; k < commits; k++) begin
      entry_t entry;
      entry = rob_q.pop_front();
      if (entry.uop.must_be_oldest) oldest_commits++;
      if (!entry.uop.first && entry.uop.last) cracked_retired++;
      if (is_serializing(entry.uop)) serialize_commits++;
      if (entry.ckpt != NO_CKPT) fail("branch committed with its checkpoint live");
    end
    model_head = id_add(model_head, commits);
    if (exp_irq) begin
      redirect_pending = 1'b1;
      flush_countdown  = $urandom_range(5, 0);
      irq_count++;
    end else if (exp_trap) begin
      redirect_pending = 1'b1;
      flush_countdown  = $urandom_range(5, 0);
      trap_count++;
      trap_by_cause[exp_trap_cause]++;
      if (is_memory(rob_q[0].uop)) completion_traps++;
      if (!rob_q[0].uop.last) early_traps++;
    end
    if (exp_mret || exp_sret) begin
      redirect_pending = 1'b1;
      flush_countdown  = $urandom_range(5, 0);
      xret_count++;
    end
    serialize_delayed = (exp_redirect.valid && exp_redirect.kind == REDIRECT_SERIALIZE) ? exp_redirect : '0;
    if (exp_redirect.valid) begin
      redirect_pending = 1'b1;
      flush_countdown  = $urandom_range(5, 0);
      if (exp_redirect.kind == REDIRECT_REPLAY) replay_count++;
      else refetch_count++;
    end
    if (exp_kill_limited) kill_limited_count++;

    // Flush empties everything
    if (ev.flush) begin
      flush_count++;
      rob_q.delete();
      held_q.delete();
      stream_q.delete();
      pending_q.delete();
      active_q.delete();
      ckpt_busy = '0;
      model_head = model_tail;
      redirect_pending = 1'b0;
      return;
    end

    // Completions
    for (int p = 0; p < ev.complete_count; p++) begin
      int index;
      index = find_entry(ev.complete_rob[p]);
      rob_q[index].complete = 1'b1;
      if (ev.complete_replay[p]) rob_q[index].replay = 1'b1;
      if (ev.complete_exc[p]) begin
        for (int younger = index + 1; younger < rob_q.size(); younger++) begin
          if (rob_q[younger].exception && is_memory(rob_q[younger].uop)) older_exception_count++;
        end
        rob_q[index].exception = 1'b1;
        rob_q[index].cause = ev.complete_cause[p];
        rob_q[index].tval = ev.complete_tval[p];
        if (ev.complete_cause[p] == CAUSE_ILLEGAL_INSN) rob_q[index].tval = rob_q[index].uop.word;
      end
    end

    // Dispatch of last cycle's group
    if (ev.dispatch && !pending_dropped && !ev.kill) begin
      foreach (pending_q[s]) begin
        int   index;
        uop_t uop;
        uop   = pending_q[s];
        index = find_entry(find_id(uop.rob_id));
        if (index < 0) fail("dispatch of an entry the model does not hold");
        rob_q[index].dispatched = 1'b1;
        rob_q[index].uop = uop;
        rob_q[index].ready_cycle = cycle + $urandom_range(cfg.latency_max, 1);
        rob_q[index].complete = (uop.cls == UC_SYSTEM);
        rob_q[index].exception = uop.exc_valid || uop.op == OP_ECALL || uop.op == OP_EBREAK;
        if (uop.exc_valid) begin
          rob_q[index].cause = uop.exc_cause;
          rob_q[index].tval  = (uop.exc_cause == CAUSE_ILLEGAL_INSN) ? xlen_t'(uop.word) : uop.pc;
        end else if (uop.op == OP_ECALL) begin
          rob_q[index].cause = CAUSE_ECALL_M;
          rob_q[index].tval  = '0;
        end else if (uop.op == OP_EBREAK) begin
          rob_q[index].cause = CAUSE_BREAKPOINT;
          rob_q[index].tval  = uop.pc;
        end
      end
    end
    pending_q.delete();

    // Branch clear
    if (ev.clear) begin
      int index;
      clear_count++;
      index = find_ckpt(ev.clear_ckpt);
      rob_q[find_entry(active_q[index].rob)].ckpt = NO_CKPT;
      ckpt_busy[ev.clear_ckpt] = 1'b0;
      active_q.delete(index);
    end

    // Allocation
    if (ev.alloc) begin
      pending_dropped = ev.kill || ev.flush;
      for (int s = 0; s < held_q.size(); s++) begin
        uop_t   uop;
        entry_t entry;
        uop = held_q[s];
        uop.rob_id = to_rob_id(id_add(model_tail, s));
        uop.bmask = '0;
        if (cfg.use_bmask) begin
          foreach (active_q[i]) uop.bmask[active_q[i].id] = 1'b1;
        end
        entry = '{uop: '0, default: 0};
        entry.id = id_add(model_tail, s);
        entry.ckpt = NO_CKPT;
        if (!pending_dropped && cfg.use_bmask && uop.needs_ckpt && ckpt_busy != '1) begin
          for (int id = 0; id < MAX_CHECKPOINTS; id++) begin
            if (!ckpt_busy[id]) begin
              ckpt_busy[id] = 1'b1;
              active_q.push_back('{id: id, rob: entry.id});
              entry.ckpt = id;
              break;
            end
          end
        end
        entry.uop = uop;
        pending_q.push_back(uop);
        if (!pending_dropped) rob_q.push_back(entry);
      end
      if (!pending_dropped) model_tail = id_add(model_tail, held_q.size());
      held_q.delete();
    end

    // Branch kill
    if (ev.kill) begin
      int index;
      kill_count++;
      index = find_entry(ev.kill_rob);
      while (rob_q.size() > index + 1) begin
        entry_t entry;
        entry = rob_q.pop_back();
        if (entry.exception && is_memory(entry.uop)) killed_exceptions++;
      end
      model_tail = id_add(ev.kill_rob, 1);
      if (cfg.use_bmask) begin
        rob_q[index].ckpt = NO_CKPT;
        ckpt_busy[ev.kill_ckpt] = 1'b0;
        active_q.delete(find_ckpt(ev.kill_ckpt));
      end
      drop_checkpoints();
      held_q.delete();
      stream_q.delete();
    end
  endtask

  function automatic int find_id(rob_id_t id);
    return int'(id.index) + (id.wrap ? ROB_DEPTH : 0);
  endfunction

  // One clock cycle of stimulus, prediction and checking
  task automatic step();
    cycle_t ev;
    plan(ev);
    predict(ev);
    @(posedge clk);
    #1;
    cycle++;
    if (ev.reset) begin
      if (commit !== '0 || trace !== '0 || retired !== '0 || trap_valid !== 1'b0 ||
          int'(free) != ROB_DEPTH || tail !== '0 || head !== '0) begin
        fail("outputs not idle in reset");
      end
      model_reset();
      if (reset_left == 0) begin
        reset_count++;
        first_after_reset = 1'b1;
      end
      return;
    end
    first_after_reset = 1'b0;
    check_outputs();
    apply(ev);
    check_pointers();
  endtask

  task automatic run_phase(config_t phase, bit start_with_reset);
    int start_cycle;
    cfg = phase;
    $display("rob: phase %s, %0d cycles", cfg.name, cfg.cycles);
    if (start_with_reset) reset_left = 2;
    start_cycle = cycle;
    while (cycle - start_cycle < cfg.cycles) begin
      step();
      if ((cycle - start_cycle) % 5000 == 0) begin
        $display("rob:   %0d cycles, %0d checks, %0d traps, %0d kills, %0d flushes, %0d resets",
                 cycle - start_cycle, checks, trap_count, kill_count, flush_count, reset_count);
      end
    end
  endtask

  function automatic config_t quiet(string name, int cycles);
    config_t result;
    result = '{name: name, default: 0};
    result.name = name;
    result.cycles = cycles;
    result.alloc_percent = 100;
    result.group_max = RENAME_WIDTH;
    result.complete_percent = 100;
    result.latency_max = 1;
    result.drain_percent = 100;
    return result;
  endfunction

  function automatic config_t traffic(string name, int cycles);
    config_t result;
    result = quiet(name, cycles);
    result.alloc_percent = 80;
    result.complete_percent = 40;
    result.latency_max = 12;
    result.exception_permille = 20;
    result.kill_permille = 15;
    result.clear_percent = 30;
    result.flush_permille = 2;
    result.reset_permille = 1;
    result.use_bmask = 1'b1;
    result.oldest_at_head = 1'b1;
    result.w_alu = 40;
    result.w_load = 15;
    result.w_store = 8;
    result.w_branch = 10;
    result.w_nop = 5;
    result.w_ecall = 1;
    result.w_ebreak = 1;
    result.w_illegal = 1;
    result.w_fetch_fault = 1;
    result.w_csr = 2;
    result.w_fence = 1;
    result.w_mret = 1;
    result.w_amo = 3;
    result.w_wfi = 1;
    result.replay_permille = 10;
    result.irq_permille = 3;
    result.drain_percent = 70;
    return result;
  endfunction

  task automatic pass(string name);
    tests_passed++;
    $display("rob: %s passed", name);
  endtask

  initial begin
    config_t phase;
    int mark;

    rst_n = 1'b0;
    model_reset();
    pending_dropped = 1'b0;
    reset_left = 0;
    first_after_reset = 1'b0;
    cycle = 0;
    next_pc = 64'h8000_0000;
    alloc_valid = 1'b0;
    dispatch_valid = 1'b0;
    complete_alu = '0;
    complete_mem = '0;
    branch = '0;
    flush = 1'b0;

    // Dispatch with no allocation a cycle earlier
    // The ROB's dispatch assertion must stop this run. make test-rob runs it on its own and
    // passes only if the assertion's message appears and the run fails.
    if ($test$plusargs("dispatch_unallocated")) begin
      alloc_count = '0;
      dispatch_slot_valid = '0;
      dispatch_uop = '0;
      store_drained = 1'b1;
      head_sent = 1'b0;
      irq_valid = 1'b0;
      irq_cause = '0;
      wfi_wake = 1'b0;
      priv = PRIV_M;
      mret_illegal = 1'b0;
      sret_illegal = 1'b0;
      wfi_illegal = 1'b0;
      sfence_illegal = 1'b0;
      branch_rob_id = '0;
      repeat (4) @(posedge clk);
      rst_n = 1'b1;
      repeat (4) @(posedge clk);
      $display("rob: dispatch without an allocation");
      dispatch_valid = 1'b1;
      @(posedge clk);
      dispatch_valid = 1'b0;
      repeat (4) @(posedge clk);
      $display("rob: the dispatch assertion did not fire");
      $finish;
    end

    // Full width after reset: eight NOPs per cycle from the first cycle
    phase = quiet("throughput", 64);
    phase.w_nop = 1;
    phase.full_groups = 1'b1;
    mark = commit_histogram[COMMIT_WIDTH];
    run_phase(phase, 1'b1);
    if (commit_histogram[COMMIT_WIDTH] - mark < 64 - 2 - 4) begin
      fail($sformatf("only %0d full-width commit cycles", commit_histogram[COMMIT_WIDTH] - mark));
    end
    pass("throughput");

    // Fill the ROB, then drain it
    phase = quiet("fill", 80);
    phase.w_alu = 1;
    phase.full_groups = 1'b1;
    phase.complete_percent = 0;
    mark = full_cycles;
    run_phase(phase, 1'b1);
    if (full_cycles - mark < 40) fail("the ROB never stayed full");
    phase.name = "drain";
    phase.complete_percent = 30;
    phase.alloc_percent = 0;
    phase.latency_max = 1;
    run_phase(phase, 1'b0);
    if (int'(free) != ROB_DEPTH) fail("the ROB did not drain");
    pass("fill and drain");

    // Traps of every kind, and exceptions reported out of order
    phase = traffic("traps", 6000);
    phase.w_load = 40;
    phase.exception_permille = 150;
    phase.w_ecall = 2;
    phase.w_ebreak = 2;
    phase.w_illegal = 2;
    phase.w_fetch_fault = 2;
    phase.kill_permille = 0;
    phase.reset_permille = 0;
    phase.flush_permille = 0;
    run_phase(phase, 1'b1);
    pass("traps");

    // Must-be-oldest, serializing and cracked micro-ops
    phase = traffic("oldest", 6000);
    phase.w_csr = 10;
    phase.w_fence = 5;
    phase.w_mret = 5;
    phase.w_amo = 15;
    phase.oldest_at_head = 1'b0;
    run_phase(phase, 1'b1);
    pass("oldest");

    // Kills without branch masks, branch possibly complete in the kill cycle
    phase = traffic("kill", 8000);
    phase.use_bmask = 1'b0;
    phase.kill_permille = 60;
    phase.exception_permille = 100;
    phase.latency_max = 4;
    phase.complete_percent = 70;
    run_phase(phase, 1'b1);
    pass("kill");

    // Replays, interrupts, drains and WFI
    phase = traffic("redirects", 10000);
    phase.w_load = 30;
    phase.w_amo = 10;
    phase.w_wfi = 3;
    phase.w_csr = 6;
    phase.w_fence = 4;
    phase.replay_permille = 40;
    phase.irq_permille = 20;
    phase.drain_percent = 30;
    run_phase(phase, 1'b1);
    pass("redirects");

    // Everything at once, with resets in mid-traffic
    phase = traffic("mixed", 30000);
    phase.reset_permille = 3;
    phase.flush_permille = 3;
    run_phase(phase, 1'b1);
    pass("mixed");

    // Slow completions under backpressure
    phase = traffic("backpressure", 10000);
    phase.complete_percent = 8;
    phase.latency_max = 40;
    phase.alloc_percent = 95;
    run_phase(phase, 1'b1);
    pass("backpressure");

    // Every event must have happened
    $display("rob: commit widths %p", commit_histogram);
    $display(
        "rob: %0d full cycles, %0d traps (%0d from completions), %0d kills (%0d cut short), %0d clears",
        full_cycles, trap_count, completion_traps, kill_count, kill_limited_count, clear_count);
    $display("rob: %0d flushes, %0d resets, %0d first-cycle allocations, %0d dropped dispatches",
             flush_count, reset_count, first_cycle_allocs, dropped_dispatch_count);
    $display(
        "rob: %0d must-be-oldest, %0d serializing, %0d cracked, %0d older exceptions after younger",
        oldest_commits, serialize_commits, cracked_retired, older_exception_count);
    $display("rob: %0d traps on a first micro-op, %0d exceptions removed by a kill", early_traps,
             killed_exceptions);
    $display(
        "rob: %0d replays, %0d refetches, %0d interrupts (%0d deferred), %0d drain waits, %0d WFI waits",
        replay_count, refetch_count, irq_count, irq_deferred, drain_waits, wfi_waits);
    $display("rob: %0d illegal system instructions, %0d xRET", system_illegal_count, xret_count);
    $display("rob: completions per port %p", port_use);
    foreach (port_use[p]) begin
      if (port_use[p] == 0) fail($sformatf("completion port %0d never used", p));
    end
    if (commit_histogram[COMMIT_WIDTH] == 0 || full_cycles == 0 || completion_traps == 0 ||
        trap_by_cause[CAUSE_ECALL_M] == 0 || trap_by_cause[CAUSE_BREAKPOINT] == 0 ||
        trap_by_cause[CAUSE_ILLEGAL_INSN] == 0 || trap_by_cause[CAUSE_FETCH_PAGE] == 0 ||
        early_traps == 0 || killed_exceptions == 0 || kill_count == 0 || kill_limited_count == 0 || clear_count == 0 || flush_count == 0 ||
        reset_count == 0 || first_cycle_allocs == 0 || oldest_commits == 0 ||
        serialize_commits == 0 || cracked_retired == 0 || older_exception_count == 0 ||
        dropped_dispatch_count == 0 || replay_count == 0 || refetch_count == 0 ||
        irq_count == 0 || irq_deferred == 0 || system_illegal_count == 0 || xret_count == 0 ||
        trap_by_cause[CAUSE_ECALL_U] == 0 || trap_by_cause[CAUSE_ECALL_S] == 0 || drain_waits == 0 || wfi_waits == 0 ||
        trap_by_cause[CAUSE_ILLEGAL_INSN] == 0) begin
      fail("a required event never happened");
    end
    pass("coverage of events");

    $display("rob: %0d passed, 0 failed", tests_passed);
    $finish;
  end

endmodule
