// Commit checker and measurements

// The models read only the fields of records and requests that they need.
/* verilator lint_off UNUSEDSIGNAL */
module fl_tb_checker
  import fl_pkg::*;
  import fl_ref_pkg::*;
  import fl_tb_pkg::*;
#(
    parameter int SUBSET_SIZE = SUBSET_SIZE_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Transfers seen at the ports
    input logic                                                  i_bundle_valid,
    input logic                                                  i_bundle_ready,
    input logic                                                  i_redirect_valid,
    input redirect_kind_e                                        i_redirect_kind,
    input logic           [                        DC_LANES-1:0] i_dc_req_valid,
    input logic           [                        DC_LANES-1:0] i_dc_req_ready,
    input dc_req_t        [                        DC_LANES-1:0] i_dc_req,
    input logic           [                        DC_LANES-1:0] i_dc_resp_valid,
    input dc_resp_t       [                        DC_LANES-1:0] i_dc_resp,
    input logic           [                        DC_LANES-1:0] i_tlb_req_valid,
    input tlb_flush_t                                            i_tlb_flush,
    input irq_t                                                  i_irq,
    input trace_commit_t  [                    COMMIT_WIDTH-1:0] i_trace_commit,
    input trace_write_t   [NUM_CLUSTERS*RESULTS_PER_CLUSTER-1:0] i_trace_write
);

  localparam int PREGS = NUM_CLUSTERS * (2 ** PREG_IDX_W);
  localparam int PROGRESS_EVERY = 5000;
  localparam int GROUP_LOW = 24;
  localparam int GROUP_HIGH = 40;
  localparam logic [31:0] ECALL = 32'h0000_0073;
  localparam int EXIT_SYSCALL = 93;
  localparam int IRQ_HISTORY = 4;
  localparam int LINE_HISTORY = 8;
  localparam int COUNTER_SLACK = 16;
  localparam int CLOSE_STORE = 8;

  // Committed store byte on its way to the cache
  typedef struct {
    logic [7:0] value;
    bit changes;
    u64_t pc;
    longint unsigned cycle;
  } store_byte_t;

  // AMO, LR or SC request taken by the cache, waiting for its commit
  typedef struct {
    dc_req_t request;
    longint unsigned cycle;
  } atomic_t;

  // Settings
  string hex_path;
  string trace_path;
  bit has_golden;
  int watchdog;
  longint unsigned timeout;
  int reset_at;
  int stop_cause;
  int stop_after;
  bit stopped_early;
  int ipc_target;
  int load_rate_target;
  int drain_cycles;
  int drain_limit;
  int store_bound;
  int replay_min;
  int split_orders_min;
  int cluster_burst_min;
  int remote_changes_min;
  int remote_pairs_min;
  u64_t kill_page;
  int kill_pages;
  u64_t kill_marker;
  int kill_near_min;
  int kill_late_min;
  int kill_forward_min;
  int kill_resend_min;
  int kill_same_min;
  int kill_before_min;
  int kill_after_min;
  int keep_same_min;
  int kill_error_min;
  int kill_reuse_min;
  int four_answers_min;
  u64_t wait_page;
  int wait_pages;
  int wait_kills_min;
  int forwarded_min;
  int forwarded_partial_min;
  int split_loads_min;
  int close_loads_min;

  // Minimums of the internal cases that the event probe counts
  int mispredict_pair_min;
  int retry_kill_pick_min;
  int forwarded_drop_min;
  int rob_refill_min[1:3];
  int kill_write_min;
  int kill_write_reuse_min;

  // Reference state
  fl_ref_model model;
  trace_line_t golden[$];
  int golden_index;
  logic [63:0] last_value[PREGS];
  bit written[PREGS];
  u64_t stored_bytes[$];
  irq_t irq_history[IRQ_HISTORY];
  irq_t line_history[LINE_HISTORY];

  // Last mcycle value that the block read or the program wrote
  bit cycle_known;
  u64_t cycle_value;
  longint unsigned cycle_time;
  bit cycle_inhibit_changed;

  // Memory traffic seen at the cache port
  store_byte_t store_queue[u64_t][$];
  int store_pending;
  atomic_t atomic_queue[$];
  bit store_outstanding[DC_TAGS];
  longint unsigned stores_checked;
  longint unsigned atomics_checked;

  // Loads of the remote doublewords, the last value committed from each,
  // and how often a load saw a newer value than the load before it
  u64_t remote_seen[u64_t];
  longint unsigned remote_loads;
  longint unsigned remote_changes;

  // Load answers by doubleword, and load results that reached one cluster
  // from answers of one cycle
  dc_req_t tag_request[DC_TAGS];
  longint unsigned load_answered[u64_t];
  int cluster_results[longint unsigned];
  longint unsigned cluster_bursts;
  longint unsigned replays;

  // Physical register that holds each architectural register after commit,
  // and the registers that hold a committed value
  preg_t committed_prd[32];
  bit committed_known[32];
  bit holds_committed[PREGS];

  // Loads of the wrong-path pages and marked wrong-path results around
  // redirects, over the last three cycles, the oldest in bit 2
  longint unsigned tag_taken[DC_TAGS];
  bit kill_answered[u64_t];
  logic [2:0] redirect_history;
  logic [2:0] answer_history;
  logic [2:0] marker_history;
  longint unsigned last_redirect;
  bit redirect_seen;
  longint unsigned kill_near;
  longint unsigned kill_late;
  longint unsigned kill_forward;
  longint unsigned kill_resend;

  // Answers by their cycle relative to a redirect: wrong-path answers in the
  // cycle before, in the cycle itself and in the cycle after, answers to other
  // loads in the redirect cycle, wrong-path errors in or after it, and late
  // wrong-path answers after the cache took a load of other data since the
  // redirect, which holds an entry that a killed load left
  bit answered_last;
  bit redirect_last;
  bit reuse_taken;
  longint unsigned kill_same;
  longint unsigned kill_before;
  longint unsigned kill_after;
  longint unsigned keep_same;
  longint unsigned kill_errors;
  longint unsigned kill_reuse;

  // Cycles with answers to four loads
  longint unsigned four_answers;

  // Loads of the wait pages that the cache took after two or more mispredict
  // redirects since the previous one
  int mispredicts_since_wait;
  longint unsigned wait_kills;

  // Cycle in which each byte was last written by a plain store and last
  // read by a load that the cache took, and the commit of its last store
  longint unsigned byte_stored[u64_t];
  longint unsigned byte_loaded[u64_t];
  longint unsigned store_commit[u64_t];

  // Committed loads that can only have taken bytes from the store queue,
  // and committed loads that cross a doubleword
  longint unsigned forwarded_loads;
  longint unsigned forwarded_partial;
  longint unsigned close_loads;
  longint unsigned split_loads;
  longint unsigned page_split_loads;

  // Cycles with a rejected store whose bytes a younger committed store also writes
  longint unsigned store_rejects_shared;
  int store_reject_shared_min;

  // Run state
  bit in_reset;
  int resets;
  bit done;
  longint unsigned done_cycle;
  longint unsigned last_progress;
  longint unsigned checks;
  longint unsigned commits;

  // Measurements since the last reset
  longint unsigned retired;
  longint unsigned loads;
  longint unsigned first_commit_cycle;
  longint unsigned end_cycle;
  int group_count[NUM_CLUSTERS];
  int group_size;
  longint unsigned groups;
  longint unsigned unbalanced_groups;
  longint unsigned cluster_total[NUM_CLUSTERS];

  initial begin
    if (!$value$plusargs("name=%s", test_name)) test_name = "top";
    if (!$value$plusargs("hex=%s", hex_path)) $fatal(1, "checker: give +hex=IMAGE");
    has_golden = $value$plusargs("trace=%s", trace_path);
    watchdog = plusarg_int("watchdog", 2000);
    timeout = longint'(plusarg_int("timeout", 500000));
    reset_at = plusarg_int("reset_at", -1);
    stop_cause = plusarg_int("stop_at_trap", -1);
    stop_after = plusarg_int("stop_after", 0);
    ipc_target = plusarg_int("ipc_target", 0);
    load_rate_target = plusarg_int("load_rate_target", 0);
    drain_cycles = plusarg_int("drain", 50);
    drain_limit = plusarg_int("drain_limit", 5000);
    store_bound = plusarg_int("store_bound", 0);
    replay_min = plusarg_int("replay_min", 0);
    split_orders_min = plusarg_int("split_orders_min", 0);
    cluster_burst_min = plusarg_int("cluster_burst_min", 0);
    remote_changes_min = plusarg_int("remote_changes_min", 0);
    remote_pairs_min = plusarg_int("remote_pairs_min", 0);
    kill_page = plusarg_hex("kill_page", '1);
    kill_pages = plusarg_int("kill_pages", 1);
    kill_marker = plusarg_hex("kill_marker", '1);
    kill_near_min = plusarg_int("kill_near_min", 0);
    kill_late_min = plusarg_int("kill_late_min", 0);
    kill_forward_min = plusarg_int("kill_forward_min", 0);
    kill_resend_min = plusarg_int("kill_resend_min", 0);
    kill_same_min = plusarg_int("kill_same_min", 0);
    kill_before_min = plusarg_int("kill_before_min", 0);
    kill_after_min = plusarg_int("kill_after_min", 0);
    keep_same_min = plusarg_int("keep_same_min", 0);
    kill_error_min = plusarg_int("kill_error_min", 0);
    kill_reuse_min = plusarg_int("kill_reuse_min", 0);
    four_answers_min = plusarg_int("four_answers_min", 0);
    wait_page = plusarg_hex("wait_page", '1);
    wait_pages = plusarg_int("wait_pages", 1);
    wait_kills_min = plusarg_int("wait_kills_min", 0);
    forwarded_min = plusarg_int("forwarded_min", 0);
    forwarded_partial_min = plusarg_int("forwarded_partial_min", 0);
    split_loads_min = plusarg_int("split_loads_min", 0);
    close_loads_min = plusarg_int("close_loads_min", 0);
    mispredict_pair_min = plusarg_int("mispredict_pair_min", 0);
    retry_kill_pick_min = plusarg_int("retry_kill_pick_min", 0);
    forwarded_drop_min = plusarg_int("forwarded_drop_min", 0);
    store_reject_shared_min = plusarg_int("store_reject_shared_min", 0);
    foreach (rob_refill_min[distance]) begin
      rob_refill_min[distance] = plusarg_int($sformatf("rob_refill%0d_min", distance), 0);
    end
    kill_write_min = plusarg_int("kill_write_min", 0);
    kill_write_reuse_min = plusarg_int("kill_write_reuse_min", 0);
    if (has_golden) read_golden();
    in_reset = 0;
    resets = 0;
    checks = 0;
    commits = 0;
    stores_checked = 0;
    atomics_checked = 0;
    restart();
  end

  // Read the golden trace once. A line that cannot be read stops the run,
  // because skipping it would shift every later comparison.
  function automatic void read_golden();
    int fd;
    int line_number;
    string line;
    trace_line_t entry;
    fd = $fopen(trace_path, "r");
    if (fd == 0) $fatal(1, "checker: cannot open trace %s", trace_path);
    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      if (!parse_trace_line(line, entry)) begin
        $fatal(1, "checker: trace %s line %0d cannot be read: %s", trace_path, line_number, line);
      end
      golden.push_back(entry);
    end
    $fclose(fd);
    if (golden.size() == 0) $fatal(1, "checker: trace %s is empty", trace_path);
  endfunction

  // Start the program again from its entry point
  function automatic void restart();
    model = new();
    model.reset(model.load_hex(hex_path));
    committed = model;
    golden_index = 0;
    foreach (written[i]) written[i] = 0;
    foreach (irq_history[i]) irq_history[i] = '0;
    foreach (line_history[i]) line_history[i] = '0;
    cycle_known = 0;
    cycle_inhibit_changed = 0;
    stored_bytes.delete();
    store_queue.delete();
    store_pending = 0;
    atomic_queue.delete();
    foreach (store_outstanding[i]) store_outstanding[i] = 0;
    remote_seen.delete();
    remote_loads   = 0;
    remote_changes = 0;
    load_answered.delete();
    cluster_results.delete();
    cluster_bursts = 0;
    replays = 0;
    foreach (committed_known[i]) committed_known[i] = 0;
    foreach (holds_committed[i]) holds_committed[i] = 0;
    kill_answered.delete();
    redirect_history = '0;
    answer_history = '0;
    marker_history = '0;
    redirect_seen = 0;
    kill_near = 0;
    kill_late = 0;
    kill_forward = 0;
    kill_resend = 0;
    answered_last = 0;
    redirect_last = 0;
    reuse_taken = 0;
    kill_same = 0;
    kill_before = 0;
    kill_after = 0;
    keep_same = 0;
    kill_errors = 0;
    kill_reuse = 0;
    four_answers = 0;
    mispredicts_since_wait = 0;
    wait_kills = 0;
    byte_stored.delete();
    byte_loaded.delete();
    store_commit.delete();
    forwarded_loads = 0;
    close_loads = 0;
    forwarded_partial = 0;
    split_loads = 0;
    page_split_loads = 0;
    store_rejects_shared = 0;
    done = 0;
    stopped_early = 0;
    retired = 0;
    loads = 0;
    groups = 0;
    unbalanced_groups = 0;
    group_size = 0;
    foreach (group_count[i]) group_count[i] = 0;
    foreach (cluster_total[i]) cluster_total[i] = 0;
    last_progress = cycle;
  endfunction

  function automatic void expect_equal(string what, u64_t seen, u64_t expected, u64_t pc);
    checks++;
    if (seen !== expected) begin
      fail($sformatf("%s at pc %h: seen %h, expected %h", what, pc, seen, expected));
    end
  endfunction

  function automatic int port_cluster(int port);
    return port / RESULTS_PER_CLUSTER;
  endfunction

  // No port makes or takes a transfer during reset
  function automatic void check_idle();
    bit any_trace;
    any_trace = 0;
    foreach (i_trace_commit[i]) any_trace |= i_trace_commit[i].valid;
    foreach (i_trace_write[i]) any_trace |= i_trace_write[i].valid;
    checks++;
    if (i_bundle_ready || i_redirect_valid || i_dc_req_valid != 0 || i_tlb_req_valid != 0 ||
        i_tlb_flush.valid || any_trace) begin
      fail($sformatf(
           {
             "port active during reset: bundle ready %0d, redirect %0d, cache %b, ",
             "DTLB %b, flush %0d, trace %0d"
           },
           i_bundle_ready,
           i_redirect_valid,
           i_dc_req_valid,
           i_tlb_req_valid,
           i_tlb_flush.valid,
           any_trace
           ));
    end
  endfunction

  // Count a retired instruction towards the unbalance degree
  function automatic void count_cluster(cluster_t cluster);
    bit unbalanced;
    cluster_total[cluster]++;
    group_count[cluster]++;
    group_size++;
    if (group_size == UNBALANCE_WINDOW) begin
      unbalanced = 0;
      foreach (group_count[i]) begin
        if (group_count[i] < GROUP_LOW || group_count[i] > GROUP_HIGH) unbalanced = 1;
        group_count[i] = 0;
      end
      groups++;
      if (unbalanced) unbalanced_groups++;
      group_size = 0;
    end
  endfunction

  // Compare with the next line of the golden trace
  function automatic void check_golden(trace_commit_t commit, fl_commit_t expected, bit remote);
    trace_line_t line;
    u32_t word;
    bit amo;
    if (golden_index >= golden.size()) begin
      fail($sformatf("commit at pc %h past the end of the golden trace", commit.pc));
      return;
    end
    line = golden[golden_index];
    golden_index++;
    word = (line.word[1:0] == 2'b11) ? line.word : expand_rvc(line.word[15:0]);
    expect_equal("golden pc", commit.pc, line.pc, commit.pc);
    if (commit.trap) begin
      expect_equal("golden trap position", u64_t'(golden_index), u64_t'(golden.size()), commit.pc);
      return;
    end
    expect_equal("golden word", u64_t'(commit.word), u64_t'(word), commit.pc);
    expect_equal("golden rd", commit.rd_valid ? u64_t'(commit.rd) : 64'd0, u64_t'(line.rd),
                 commit.pc);
    if (line.rd != 0 && !remote) begin
      expect_equal("golden value", last_value[commit.prd], line.value, commit.pc);
    end

    // Stores of the model against the trace, which leaves out AMO stores and
    // the store of an SC whose result goes to x0
    amo = expected.expanded[6:0] == OPC_AMO;
    if (line.store) begin
      expect_equal("golden store", u64_t'(expected.store), 64'd1, commit.pc);
      expect_equal("golden store address", expected.store_addr, line.store_addr, commit.pc);
      expect_equal("golden store data", expected.store_data, line.store_data, commit.pc);
      expect_equal("golden store mask", u64_t'(expected.store_mask),
                   (64'd1 << line.store_bytes) - 64'd1, commit.pc);
    end else if (!amo) begin
      expect_equal("golden store", u64_t'(expected.store), 64'd0, commit.pc);
    end
  endfunction

  // Queue the bytes of a committed store for the cache port, noting which
  // of them change the memory's value
  function automatic void expect_store(fl_commit_t expected, u64_t prior);
    u64_t addr;
    for (int i = 0; i < 8; i++) begin
      if (expected.store_mask[i]) begin
        addr = expected.store_addr + u64_t'(i);
        store_queue[addr].push_back('{value: expected.store_data[i*8+:8],
                                    changes: expected.store_data[i*8+:8] != prior[i*8+:8],
                                    pc: expected.pc, cycle: cycle});
        store_pending++;
      end
    end
  endfunction

  // Match the oldest AMO, LR or SC request with the one that commits
  function automatic void check_atomic(fl_commit_t expected, u64_t addr, u64_t operand);
    atomic_t taken;
    dc_op_e op;
    logic [2:0] funct3;
    logic [4:0] funct5;
    int unsigned size;
    logic [7:0] mask;
    funct3 = expected.expanded[14:12];
    funct5 = expected.expanded[31:27];
    size = (funct3 == 3'b011) ? 8 : 4;
    mask = 8'((32'd1 << size) - 32'd1) << addr[2:0];
    op = (funct5 == 5'b00010) ? DC_LR : (funct5 == 5'b00011) ? DC_SC : DC_AMO;
    checks++;
    if (atomic_queue.size() == 0) begin
      fail($sformatf("atomic at pc %h committed without a cache request", expected.pc));
      return;
    end
    taken = atomic_queue.pop_front();
    atomics_checked++;
    expect_equal("atomic op", u64_t'(taken.request.op), u64_t'(op), expected.pc);
    expect_equal("atomic address", u64_t'(taken.request.paddr), addr & u64_t'({PADDR_W{1'b1}}),
                 expected.pc);
    expect_equal("atomic size", u64_t'(taken.request.size), (size == 8) ? 64'd3 : 64'd2,
                 expected.pc);
    expect_equal("atomic mask", u64_t'(taken.request.mask), u64_t'(mask), expected.pc);
    if (op == DC_LR) return;
    for (int i = 0; i < 8; i++) begin
      if (mask[i]) begin
        expect_equal($sformatf("atomic data byte %0d", i), u64_t'(taken.request.data[i*8+:8]),
                     u64_t'(operand[(i-int'(addr[2:0]))*8+:8]), expected.pc);
      end
    end
    if (op == DC_AMO) begin
      expect_equal("atomic operation", u64_t'(taken.request.amo), u64_t'(amo_code(funct5)),
                   expected.pc);
    end
  endfunction

  // AMO operation named by funct5
  function automatic amo_op_e amo_code(logic [4:0] funct5);
    case (funct5)
      5'b00001: return AMO_SWAP;
      5'b00000: return AMO_ADD;
      5'b00100: return AMO_XOR;
      5'b01100: return AMO_AND;
      5'b01000: return AMO_OR;
      5'b10000: return AMO_MIN;
      5'b10100: return AMO_MAX;
      5'b11000: return AMO_MINU;
      default:  return AMO_MAXU;
    endcase
  endfunction

  // CSR number of a Zicsr instruction, or -1
  function automatic int csr_number(u32_t word, output bit writes);
    writes = 0;
    if (word[6:0] != OPC_SYSTEM || word[13:12] == 2'b00) return -1;
    writes = (word[13:12] == 2'b01) || (word[19:15] != 0);
    return int'(word[31:20]);
  endfunction

  // The model sees neither clock cycles nor the lines between interrupts. Check
  // a read of mcycle against the cycles that passed since the last known value,
  // pick for mip and sip the recent line levels that explain the value read, and
  // give both to the model before it steps.
  function automatic void sync_time_csrs(trace_commit_t commit);
    int   number;
    bit   writes;
    u64_t seen;
    u64_t limit;
    u64_t allowed;
    u64_t advance;
    bit   inhibited;
    number = csr_number(commit.word, writes);
    if (number < 0 || commit.trap || !commit.rd_valid) return;
    seen = last_value[commit.prd];
    if (number == int'(CSR_MIP) || number == int'(CSR_SIP)) begin
      for (int i = LINE_HISTORY - 1; i >= 0; i--) begin
        model.set_irq_lines(line_history[i].m_ext, line_history[i].m_timer, line_history[i].m_soft,
                            line_history[i].s_ext);
        if (model.csr_peek(12'(number)) == seen) return;
      end
    end else if (number == int'(CSR_MCYCLE) || number == int'(CSR_CYCLE)) begin
      if (cycle_known) begin
        inhibited = model.csr_peek(CSR_MCOUNTINHIBIT) & 64'h1 && !cycle_inhibit_changed;
        allowed = u64_t'(cycle - cycle_time) + u64_t'(COUNTER_SLACK);
        limit = cycle_value + allowed;

        // Measure the step modulo 2^64, because the counter wraps to zero
        advance = seen - cycle_value;
        checks++;
        if (inhibited && seen != cycle_value) begin
          fail($sformatf(
               "mcycle at pc %h moved from %0d to %0d while inhibited", commit.pc, cycle_value, seen
               ));
        end else if (!inhibited && (advance > allowed ||
                                    (advance == 0 && !cycle_inhibit_changed))) begin
          fail($sformatf(
               "mcycle at pc %h read %0d, expected above %0d and at most %0d",
               commit.pc,
               seen,
               cycle_value,
               limit
               ));
        end
      end
      cycle_known = 1;
      cycle_value = seen;
      cycle_time = cycle;
      cycle_inhibit_changed = 0;
      model.csr_poke(CSR_MCYCLE, seen);
    end
  endfunction

  // Note counter writes once the model has applied them
  function automatic void note_counter_writes(trace_commit_t commit);
    int number;
    bit writes;
    number = csr_number(commit.word, writes);
    if (number < 0 || commit.trap || !writes) return;
    if (number == int'(CSR_MCOUNTINHIBIT)) cycle_inhibit_changed = 1;
    if (number == int'(CSR_MCYCLE)) begin
      // A set or clear with rd = x0 works on a value that nobody saw
      cycle_known = commit.word[13:12] == 2'b01 || commit.rd_valid;
      cycle_value = model.csr_peek(CSR_MCYCLE);
      cycle_time  = cycle;
    end
  endfunction

  // A load of a remote doubleword may return any value that the doubleword
  // held from the value of the previous committed load of it up to now. The
  // model then takes the value that the block read.
  function automatic bit check_remote(trace_commit_t commit, inout fl_commit_t expected,
                                      u64_t addr);
    u64_t index;
    u64_t seen;
    u64_t previous;
    index = addr >> 3;
    if (remote_dwords == 0 || commit.trap || expected.expanded[6:0] != OPC_LOAD) return 0;
    if (index < remote_first || index >= remote_first + u64_t'(remote_dwords)) return 0;
    checks++;
    if (expected.expanded[14:12] != 3'b011 || addr[2:0] != 0 || !commit.rd_valid) begin
      fail($sformatf(
           "load at pc %h of remote doubleword %h is not an aligned ld with a destination",
           commit.pc,
           addr
           ));
      return 0;
    end
    seen = last_value[commit.prd];
    previous = remote_seen.exists(index) ? remote_seen[index] : 64'd0;
    remote_loads++;
    if (seen < previous || seen > remote_value + 1) begin
      fail($sformatf(
           "load at pc %h of remote doubleword %h read %0d, expected %0d to %0d",
           commit.pc,
           addr,
           seen,
           previous,
           remote_value + 1
           ));
    end
    if (seen != previous) remote_changes++;
    remote_seen[index] = seen;
    model.set_reg(int'(expected.rd), seen);
    expected.rd_value = seen;
    return 1;
  endfunction

  // Count the loads of one cluster whose answers arrived in one cycle
  function automatic void count_cluster_result(trace_commit_t commit, fl_commit_t expected,
                                               u64_t addr);
    longint unsigned key;
    if (commit.trap || expected.expanded[6:0] != OPC_LOAD || !load_answered.exists(addr >> 3)) begin
      return;
    end
    key = (load_answered[addr>>3] << 2) | longint'(commit.cluster);
    if (!cluster_results.exists(key)) cluster_results[key] = 0;
    cluster_results[key]++;
    if (cluster_results[key] == 2) cluster_bursts++;
  endfunction

  // Move rd to its new physical register. The one it leaves is free from now on.
  function automatic void note_committed(trace_commit_t commit);
    if (committed_known[commit.rd]) holds_committed[committed_prd[commit.rd]] = 0;
    committed_prd[commit.rd] = commit.prd;
    committed_known[commit.rd] = 1;
    holds_committed[commit.prd] = 1;
  endfunction

  // A register that holds a committed value keeps it until a younger commit
  // of its rd frees it. A late write of a killed load shows here.
  function automatic void check_committed_write(int port, preg_t prd, u64_t value);
    checks++;
    if (!done && holds_committed[prd]) begin
      fail($sformatf(
           "write port %0d wrote %h to prd %h, which holds a committed value", port, value, prd));
    end
  endfunction

  // Count loads of the wrong-path pages and marked wrong-path results near
  // redirects. Every access to those pages and every load result that carries
  // the marker in bits 63:48 belongs to a wrong-path load.
  function automatic void monitor_kills();
    bit answered;
    bit kept;
    bit late;
    bit marked;
    u64_t key;
    dc_req_t request;

    // Answers, and late answers of requests taken before the last redirect
    answered = 0;
    kept = 0;
    for (int lane = 0; lane < DC_LANES; lane++) begin
      if (!i_dc_resp_valid[lane]) continue;
      request = tag_request[i_dc_resp[lane].tag];
      if (request.op != DC_LOAD) continue;
      if (!in_pages(u64_t'(request.paddr), kill_page, kill_pages)) begin
        kept = 1;
        continue;
      end
      answered = 1;
      kill_answered[u64_t'({request.paddr[PADDR_W-1:3], request.mask})] = 1;
      late = redirect_seen && tag_taken[i_dc_resp[lane].tag] < last_redirect;
      if (late) kill_late++;
      if (late && reuse_taken) kill_reuse++;
      if (i_dc_resp[lane].error && (late || i_redirect_valid)) kill_errors++;
    end
    if (answered && i_redirect_valid) kill_same++;
    if (answered_last && i_redirect_valid) kill_before++;
    if (answered && redirect_last) kill_after++;
    if (kept && i_redirect_valid) keep_same++;
    answered_last = answered;
    redirect_last = i_redirect_valid;

    // Requests for bytes that were answered before, which the block sends
    // again, and loads of other data taken after the last redirect
    for (int lane = 0; lane < DC_LANES; lane++) begin
      if (!(i_dc_req_valid[lane] && i_dc_req_ready[lane])) continue;
      tag_taken[i_dc_req[lane].tag] = cycle;
      if (i_dc_req[lane].op != DC_LOAD) continue;
      if (!in_pages(u64_t'(i_dc_req[lane].paddr), kill_page, kill_pages)) begin
        if (redirect_seen && !i_redirect_valid) reuse_taken = 1;
        continue;
      end
      key = u64_t'({i_dc_req[lane].paddr[PADDR_W-1:3], i_dc_req[lane].mask});
      if (kill_answered.exists(key)) kill_resend++;
    end

    // Marked values on the load ports
    marked = 0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (kill_marker != '1 && i_trace_write[c*RESULTS_PER_CLUSTER+RESULTS_PER_CLUSTER-1].valid &&
          i_trace_write[c*RESULTS_PER_CLUSTER+RESULTS_PER_CLUSTER-1].value[63:48] ==
          kill_marker[15:0]) begin
        marked = 1;
      end
    end

    // Events of the previous cycle within one cycle of a redirect
    redirect_history = {redirect_history[1:0], i_redirect_valid};
    answer_history   = {answer_history[1:0], answered};
    marker_history   = {marker_history[1:0], marked};
    if (answer_history[1] && redirect_history != 0) kill_near++;
    if (marker_history[1] && redirect_history != 0) kill_forward++;
    if (i_redirect_valid) begin
      last_redirect = cycle;
      redirect_seen = 1;
      reuse_taken = 0;
    end
  endfunction

  // Count cycles with four load answers, and loads of the wait pages that
  // were held through two mispredicts
  function automatic void monitor_answers();
    int count;
    count = 0;
    for (int lane = 0; lane < DC_LANES; lane++) begin
      if (i_dc_resp_valid[lane] && tag_request[i_dc_resp[lane].tag].op == DC_LOAD) count++;
    end
    if (count == DC_LANES) four_answers++;
    for (int lane = 0; lane < DC_LANES; lane++) begin
      if (!(i_dc_req_valid[lane] && i_dc_req_ready[lane]) || i_dc_req[lane].op != DC_LOAD ||
          !in_pages(u64_t'(i_dc_req[lane].paddr), wait_page, wait_pages)) begin
        continue;
      end
      if (mispredicts_since_wait >= 2) wait_kills++;
      mispredicts_since_wait = 0;
    end
    if (i_redirect_valid && i_redirect_kind == REDIRECT_MISPREDICT) mispredicts_since_wait++;
  endfunction

  // A byte of a committed load was forwarded when the cache does not hold
  // its value yet, or when the cache took no load of it since a store
  // changed it
  function automatic bit forwarded_byte(u64_t addr);
    logic [63:0] dword;
    dword = data_memory.read_dword(addr >> 3);
    if (dword[{addr[2:0], 3'b000}+:8] != model.read_byte(addr)) return 1;
    if (!byte_stored.exists(addr)) return 0;
    return !byte_loaded.exists(addr) || byte_loaded[addr] < byte_stored[addr];
  endfunction

  function automatic void count_load_cases(trace_commit_t commit, fl_commit_t expected, u64_t addr,
                                           bit remote);
    int   size;
    int   pending;
    bit   close;
    u64_t last;
    if (commit.trap || remote || expected.expanded[6:0] != OPC_LOAD) return;
    size = 1 << expected.expanded[13:12];
    last = addr + u64_t'(size - 1);
    if ((addr >> 3) != (last >> 3)) split_loads++;
    if ((addr >> 12) != (last >> 12)) page_split_loads++;
    pending = 0;
    close   = 0;
    for (int i = 0; i < size; i++) begin
      if (forwarded_byte(addr + u64_t'(i))) pending++;
      if (store_commit.exists(
              addr + u64_t'(i)
          ) && commits - store_commit[addr+u64_t'(i)] <= longint'(CLOSE_STORE)) begin
        close = 1;
      end
    end
    if (close) close_loads++;
    if (pending != 0) forwarded_loads++;
    if (pending != 0 && pending != size) forwarded_partial++;
  endfunction

  // Check one commit record against the reference model
  function automatic void check_commit(trace_commit_t commit);
    fl_commit_t expected;
    irq_t lines;
    bit fetch_fault;
    bit cache_fault;
    bit error_access;
    u64_t error_cause;
    u64_t error_tval;
    bit exit_call;
    bit remote;
    bit is_store;
    bit compressed;
    u32_t word;
    u64_t access_addr;
    u64_t operand;
    u64_t prior;
    prior = '0;
    error_access = 0;
    last_progress = cycle;
    commits++;

    // Step the model, or take the interrupt where the block took one
    if (commit.trap && commit.irq) begin
      lines = '0;
      foreach (irq_history[i]) lines |= irq_history[i];

      // Lines that move near the decision can leave a lower interrupt to win, so take the
      // level of one recent cycle that explains the cause when there is one
      for (int i = LINE_HISTORY - 1; i >= 0; i--) begin
        model.set_irq_lines(line_history[i].m_ext, line_history[i].m_timer, line_history[i].m_soft,
                            line_history[i].s_ext);
        if (model.pending_interrupt() == int'(commit.cause)) lines = line_history[i];
      end
      model.set_irq_lines(lines.m_ext, lines.m_timer, lines.m_soft, lines.s_ext);
      checks++;
      if (!model.take_interrupt(expected)) begin
        fail($sformatf("interrupt taken at pc %h, but none is pending and enabled", commit.pc));
        return;
      end
    end else begin
      access_addr = '0;
      void'(data_access(model, access_addr, is_store));
      fetch_word(model, model.pc, word, compressed);
      operand = model.get_reg(int'(word[24:20]));
      if (word[6:0] == OPC_STORE) begin
        for (int i = 0; i < 8; i++) prior[i*8+:8] = model.read_byte(access_addr + u64_t'(i));
      end
      arm_faults(model);
      error_access = injected_error_page != '1 && cache_error_fault(model, error_cause, error_tval);
      sync_time_csrs(commit);
      expected = model.step();
      note_counter_writes(commit);
    end
    remote = check_remote(commit, expected, access_addr);
    count_cluster_result(commit, expected, access_addr);
    count_load_cases(commit, expected, access_addr, remote);

    // Instruction, trap and cause
    expect_equal("pc", commit.pc, expected.pc, commit.pc);
    expect_equal("trap", u64_t'(commit.trap), u64_t'(expected.trap), commit.pc);
    if (expected.trap) begin
      expect_equal("cause", u64_t'(commit.cause), u64_t'(expected.cause[CAUSE_W-1:0]), commit.pc);
      expect_equal("interrupt", u64_t'(commit.irq), u64_t'(expected.cause[63]), commit.pc);
    end
    fetch_fault = expected.trap && (expected.cause == EXC_FETCH_PAGE ||
                                    expected.cause == EXC_FETCH_ACCESS);
    if (!fetch_fault && !commit.irq) begin
      expect_equal("word", u64_t'(commit.word), u64_t'(expected.expanded), commit.pc);
    end

    // Destination, its subset and its value
    expect_equal("rd valid", u64_t'(commit.rd_valid), u64_t'(expected.rd != 0), commit.pc);
    if (commit.rd_valid) begin
      expect_equal("rd", u64_t'(commit.rd), u64_t'(expected.rd), commit.pc);
      expect_equal("prd subset against cluster", u64_t'(commit.prd.subset), u64_t'(commit.cluster),
                   commit.pc);
      checks++;
      if (int'(commit.prd.index) >= SUBSET_SIZE) begin
        fail($sformatf("prd %h at pc %h is outside the subset", commit.prd, commit.pc));
      end else if (!written[commit.prd]) begin
        fail($sformatf("prd %h of pc %h was never written before its commit", commit.prd, commit.pc
             ));
      end else begin
        expect_equal("value", last_value[commit.prd], expected.rd_value, commit.pc);
      end
    end
    if (commit.rd_valid && !commit.trap) note_committed(commit);
    if (expected.store) begin
      for (int i = 0; i < 8; i++) begin
        if (expected.store_mask[i]) stored_bytes.push_back(expected.store_addr + u64_t'(i));
      end
    end

    // Plain stores go to the cache after commit, atomics before it. An
    // access fault of an atomic on the error page comes from the cache's
    // error response, so its request was sent as well. One from the DTLB
    // sends nothing.
    cache_fault = expected.trap && !commit.irq && error_access &&
        (expected.cause == EXC_LOAD_ACCESS || expected.cause == EXC_STORE_ACCESS);
    if ((!expected.trap || cache_fault) && expected.expanded[6:0] == OPC_AMO) begin
      check_atomic(expected, access_addr, operand);
    end else if (expected.store) begin
      expect_store(expected, prior);
      for (int i = 0; i < 8; i++) begin
        if (expected.store_mask[i]) store_commit[expected.store_addr+u64_t'(i)] = commits;
      end
    end

    // The golden trace has no traps other than the exit call
    exit_call = commit.trap && !commit.irq && expected.expanded == ECALL &&
        model.get_reg(17) == u64_t'(EXIT_SYSCALL);
    if (has_golden && (!commit.trap || exit_call)) check_golden(commit, expected, remote);

    // Measurements
    if (!commit.trap) begin
      if (retired == 0) first_commit_cycle = cycle;
      retired++;
      if (expected.expanded[6:0] == OPC_LOAD) loads++;
      count_cluster(commit.cluster);
      if (retired % 64'(PROGRESS_EVERY) == 0) begin
        $display("%s: %0d instructions retired by cycle %0d", test_name, retired, cycle);
      end
    end

    // End at the exit call, at the trap the test waits for, or after a number of instructions
    stopped_early = stop_after > 0 && retired >= longint'(stop_after) && !commit.trap;
    if (exit_call) begin
      finish_program(1);
    end else if ((commit.trap && int'(commit.cause) == stop_cause && !commit.irq) ||
                 stopped_early) begin
      finish_program(0);
    end
  endfunction

  // Report the run once the program has ended
  function automatic void finish_program(bit at_exit);
    real ipc;
    real load_rate;
    real share;
    done = 1;
    done_cycle = cycle;
    end_cycle = cycle;
    if (at_exit && stop_cause >= 0)
      fail($sformatf("the program exited without trap cause %0d", stop_cause));
    if (at_exit && !has_golden) expect_equal("exit code (a0)", model.get_reg(10), 64'd0, model.pc);
    if (at_exit && has_golden) begin
      expect_equal("golden trace length", u64_t'(golden_index), u64_t'(golden.size()), model.pc);
    end
    if (reset_at >= 0) begin
      checks++;
      if (resets < 2) fail("the reset in mid-traffic never happened");
    end
    ipc = (retired == 0) ? 0.0 : real'(retired) / real'(end_cycle - first_commit_cycle + 1);
    share = (groups == 0) ? 0.0 : 100.0 * real'(unbalanced_groups) / real'(groups);
    load_rate = (loads == 0) ? 0.0 : real'(loads) / real'(end_cycle - first_commit_cycle + 1);
    if (at_exit) $display("%s: exit call at cycle %0d", test_name, cycle);
    else if (stopped_early) $display("%s: stopped after %0d instructions", test_name, retired);
    else $display("%s: trap cause %0d at cycle %0d", test_name, stop_cause, cycle);
    $display("%s: %0d instructions retired in %0d cycles from cycle %0d", test_name, retired,
             end_cycle - first_commit_cycle + 1, first_commit_cycle);
    $display("%s: ipc: %0.2f", test_name, ipc);
    if (ipc_target > 0) begin
      checks++;
      if (ipc * 100.0 >= real'(ipc_target)) begin
        $display("%s: ipc target %0.2f met", test_name, real'(ipc_target) / 100.0);
      end else begin
        fail($sformatf("ipc target %0.2f missed with %0.2f", real'(ipc_target) / 100.0, ipc));
      end
    end
    if (load_rate_target > 0) begin
      $display("%s: loads per cycle: %0.2f (%0d loads)", test_name, load_rate, loads);
      checks++;
      if (load_rate * 100.0 >= real'(load_rate_target)) begin
        $display("%s: load rate target %0.2f met", test_name, real'(load_rate_target) / 100.0);
      end else begin
        fail($sformatf(
             "load rate target %0.2f missed with %0.2f", real'(load_rate_target) / 100.0, load_rate
             ));
      end
    end
    $display("%s: unbalance: %0.1f%% (%0d of %0d groups of %0d outside %0d..%0d)", test_name,
             share, unbalanced_groups, groups, UNBALANCE_WINDOW, GROUP_LOW, GROUP_HIGH);
    $display("%s: clusters: %0d %0d %0d %0d", test_name, cluster_total[0], cluster_total[1],
             cluster_total[2], cluster_total[3]);
    report_cases();
  endfunction

  // Fail when a case that the run asks for was not reached
  function automatic void expect_reached(string what, longint unsigned count, int minimum);
    if (minimum <= 0) return;
    checks++;
    if (count < longint'(minimum)) begin
      fail($sformatf("%s reached %0d times, fewer than %0d", what, count, minimum));
    end
  endfunction

  // Report the load-store cases of the run
  function automatic void report_cases();
    $display("%s: %0d replay redirects", test_name, replays);
    $display("%s: %0d cycles with answers of two or more loads of one cluster", test_name,
             cluster_bursts);
    $display("%s: split loads answered first part first %0d, together %0d, second part first %0d",
             test_name, split_in_order, split_together, split_reversed);
    $display("%s: %0d loads took bytes from the store queue, %0d of them only some bytes",
             test_name, forwarded_loads, forwarded_partial);
    $display("%s: %0d loads read a byte of a store at most %0d instructions older", test_name,
             close_loads, CLOSE_STORE);
    $display("%s: %0d loads crossed a doubleword, %0d of them a page", test_name, split_loads,
             page_split_loads);
    if (remote_dwords != 0) begin
      $display("%s: %0d remote loads, %0d saw a newer value than the load before", test_name,
               remote_loads, remote_changes);
      $display("%s: remote loads of one doubleword taken in one cycle %0d, in the next cycle %0d",
               test_name, remote_same_cycle, remote_next_cycle);
    end
    if (kill_page != '1) begin
      $display("%s: %0d cycles with wrong-path answers within a cycle of a redirect", test_name,
               kill_near);
      $display("%s: %0d wrong-path answers after their redirect, %0d wrong-path loads sent again",
               test_name, kill_late, kill_resend);
    end
    if (kill_page != '1) begin
      $display("%s: cycles with wrong-path answers before a redirect %0d, in it %0d, after it %0d",
               test_name, kill_before, kill_same, kill_after);
      $display("%s: %0d redirect cycles with answers to other loads", test_name, keep_same);
      $display("%s: %0d wrong-path errors in or after their redirect", test_name, kill_errors);
      $display("%s: %0d late wrong-path answers after a new load was taken", test_name, kill_reuse);
    end
    if (kill_marker != '1) begin
      $display("%s: %0d cycles with forwarded wrong-path results within a cycle of a redirect",
               test_name, kill_forward);
    end
    $display("%s: %0d cycles with four load answers", test_name, four_answers);
    if (wait_page != '1) begin
      $display("%s: %0d loads of the wait pages sent after two or more mispredicts", test_name,
               wait_kills);
    end
    $display("%s: %0d cycles with a store rejected while a younger committed store to its bytes waits",
             test_name, store_rejects_shared);
    expect_reached("replay redirect", replays, replay_min);
    expect_reached("store rejected while a younger store to its bytes waits", store_rejects_shared,
                   store_reject_shared_min);
    expect_reached("wrong-path answer within a cycle of a redirect", kill_near, kill_near_min);
    expect_reached("wrong-path answer after its redirect", kill_late, kill_late_min);
    expect_reached("forwarded wrong-path result within a cycle of a redirect", kill_forward,
                   kill_forward_min);
    expect_reached("wrong-path load sent again", kill_resend, kill_resend_min);
    expect_reached("wrong-path answer in the cycle of a redirect", kill_same, kill_same_min);
    expect_reached("wrong-path answer in the cycle before a redirect", kill_before,
                   kill_before_min);
    expect_reached("wrong-path answer in the cycle after a redirect", kill_after, kill_after_min);
    expect_reached("answer to another load in the cycle of a redirect", keep_same, keep_same_min);
    expect_reached("wrong-path error in or after its redirect", kill_errors, kill_error_min);
    expect_reached("late wrong-path answer after a new load was taken", kill_reuse, kill_reuse_min);
    expect_reached("cycle with four load answers", four_answers, four_answers_min);
    expect_reached("wait-page load sent after two mispredicts", wait_kills, wait_kills_min);
    expect_reached("two load results of one cluster in one cycle", cluster_bursts,
                   cluster_burst_min);
    expect_reached("split load answered first part first", split_in_order, split_orders_min);
    expect_reached("split load answered second part first", split_reversed, split_orders_min);
    expect_reached("load with forwarded bytes", forwarded_loads, forwarded_min);
    expect_reached("load with some bytes forwarded", forwarded_partial, forwarded_partial_min);
    expect_reached("load across a doubleword", split_loads, split_loads_min);
    expect_reached("load of a close store's byte", close_loads, close_loads_min);
    expect_reached("remote load newer than the one before", remote_changes, remote_changes_min);
    expect_reached("remote loads of one doubleword taken in one cycle", remote_same_cycle,
                   remote_pairs_min);
    expect_reached("remote loads of one doubleword taken in consecutive cycles", remote_next_cycle,
                   remote_pairs_min);
    report_internal_cases();
  endfunction

  // Report the cases that the event probe counted inside the block
  function automatic void report_internal_cases();
    bit wanted;
    wanted = mispredict_pair_min > 0 || retry_kill_pick_min > 0 || forwarded_drop_min > 0 ||
        kill_write_min > 0 || kill_write_reuse_min > 0;
    foreach (rob_refill_min[distance]) wanted |= rob_refill_min[distance] > 0;
    if (!event_probe_bound) begin
      if (wanted) fail("the run asks for internal cases, but this build has no event probe");
      return;
    end
    $display("%s: %0d cycles with mispredicts resolved on two or more clusters", test_name,
             mispredict_pairs);
    $display("%s: %0d LQ retry picks in the cycle of a kill or flush, %0d of them removed by it",
             test_name, retry_picks_at_kill, retry_picks_dropped);
    $display("%s: %0d dropped load answers that held forwarded bytes", test_name, forwarded_drops);
    $display("%s: ROB refilled 1, 2 and 3 cycles after a drain %0d, %0d and %0d times", test_name,
             rob_refills[1], rob_refills[2], rob_refills[3]);
    $display(
        "%s: %0d ALU writes of killed micro-ops in their kill cycle, %0d on clusters without a mispredict",
        test_name, killed_writes, killed_writes_beside);
    $display("%s: %0d registers of those writes written again within 16 cycles", test_name,
             killed_writes_reused);
    expect_reached("two mispredicts on different clusters in one cycle", mispredict_pairs,
                   mispredict_pair_min);
    expect_reached("LQ retry pick in the cycle of a kill or flush", retry_picks_at_kill,
                   retry_kill_pick_min);
    expect_reached("dropped answer that held forwarded bytes", forwarded_drops, forwarded_drop_min);
    expect_reached("killed ALU write in its kill cycle beside the mispredict", killed_writes_beside,
                   kill_write_min);
    expect_reached("register of a killed write written again soon", killed_writes_reused,
                   kill_write_reuse_min);
    foreach (rob_refill_min[distance]) begin
      expect_reached($sformatf("ROB refill %0d cycles after a drain", distance),
                     rob_refills[distance], rob_refill_min[distance]);
    end
  endfunction

  // Check the stores and atomics that the cache takes in this cycle
  function automatic void monitor_cache();
    u64_t addr;
    store_byte_t expected;

    // Tags of answered stores are free again, and load answers are noted
    for (int lane = 0; lane < DC_LANES; lane++) begin
      if (i_dc_resp_valid[lane]) begin
        store_outstanding[i_dc_resp[lane].tag] = 0;
        if (tag_request[i_dc_resp[lane].tag].op == DC_LOAD) begin
          load_answered[u64_t'(tag_request[i_dc_resp[lane].tag].paddr>>3)] = cycle;
        end
      end
    end

    // Two stores to one byte are never offered together
    for (int lane = 0; lane < DC_LANES; lane++) begin
      for (int other = 0; other < lane; other++) begin
        checks++;
        if (i_dc_req_valid[lane] && i_dc_req_valid[other] && i_dc_req[lane].op == DC_STORE &&
            i_dc_req[other].op == DC_STORE &&
            i_dc_req[lane].paddr[PADDR_W-1:3] == i_dc_req[other].paddr[PADDR_W-1:3] &&
            (i_dc_req[lane].mask & i_dc_req[other].mask) != 0) begin
          fail($sformatf(
               "stores to overlapping bytes %h offered on lanes %0d and %0d together",
               i_dc_req[lane].paddr,
               other,
               lane
               ));
        end
      end
    end

    // Count a rejected store with a younger committed store to one of its bytes
    begin
      bit shared;
      shared = 0;
      for (int lane = 0; lane < DC_LANES; lane++) begin
        if (!i_dc_req_valid[lane] || i_dc_req_ready[lane] || i_dc_req[lane].op != DC_STORE) continue;
        for (int i = 0; i < DC_BYTES; i++) begin
          addr = {8'd0, i_dc_req[lane].paddr[PADDR_W-1:3], 3'(i)};
          if (i_dc_req[lane].mask[i] && store_queue.exists(addr) && store_queue[addr].size() > 1)
            shared = 1;
        end
      end
      if (shared) store_rejects_shared++;
    end

    for (int lane = 0; lane < DC_LANES; lane++) begin
      if (!(i_dc_req_valid[lane] && i_dc_req_ready[lane])) continue;
      tag_request[i_dc_req[lane].tag] = i_dc_req[lane];
      for (int i = 0; i < DC_BYTES; i++) begin
        addr = {8'd0, i_dc_req[lane].paddr[PADDR_W-1:3], 3'(i)};
        if (!i_dc_req[lane].mask[i]) continue;
        if (i_dc_req[lane].op == DC_LOAD) byte_loaded[addr] = cycle;
        else if (i_dc_req[lane].op inside {DC_AMO, DC_SC}) byte_stored.delete(addr);
      end
      case (i_dc_req[lane].op)
        // Each byte must be the oldest committed one not yet written there
        DC_STORE: begin
          store_outstanding[i_dc_req[lane].tag] = 1;
          for (int i = 0; i < DC_BYTES; i++) begin
            if (!i_dc_req[lane].mask[i]) continue;
            addr = {8'd0, i_dc_req[lane].paddr[PADDR_W-1:3], 3'(i)};
            checks++;
            // After an early stop the block goes on committing stores that were not checked
            if (!store_queue.exists(addr) || store_queue[addr].size() == 0) begin
              if (!stopped_early) begin
                fail($sformatf(
                     "cache store to byte %h, which no committed store is waiting to write", addr));
              end
              continue;
            end
            expected = store_queue[addr].pop_front();
            store_pending--;
            if (expected.changes) byte_stored[addr] = cycle;
            expect_equal($sformatf("cache store byte %h", addr),
                         u64_t'(i_dc_req[lane].data[i*8+:8]), u64_t'(expected.value), expected.pc);
          end
          stores_checked++;
        end

        // Atomics wait at the head until every older store has been written
        DC_AMO, DC_LR, DC_SC: begin
          checks++;
          if (store_pending != 0 || store_outstanding.or() != 0) begin
            fail($sformatf(
                 "atomic sent to %h while %0d committed store bytes are unwritten",
                 i_dc_req[lane].paddr,
                 store_pending
                 ));
          end
          atomic_queue.push_back('{request: i_dc_req[lane], cycle: cycle});
        end
        default: ;
      endcase
    end
  endfunction

  // Fail once a committed store has waited too long for the cache
  function automatic void check_store_age();
    foreach (store_queue[addr]) begin
      if (store_queue[addr].size() == 0) continue;
      checks++;
      if (cycle > store_queue[addr][0].cycle + longint'(store_bound)) begin
        fail($sformatf(
             "store at pc %h committed at cycle %0d has not reached the cache within %0d cycles",
             store_queue[addr][0].pc,
             store_queue[addr][0].cycle,
             store_bound
             ));
        store_queue[addr][0].cycle = cycle;
      end
    end
  endfunction

  // Compare every byte that the program stored with the cache's memory
  function automatic void check_memory();
    logic [63:0] dword;
    logic [ 7:0] seen;
    foreach (stored_bytes[i]) begin
      dword = data_memory.read_dword(stored_bytes[i] >> 3);
      seen  = dword[{stored_bytes[i][2:0], 3'b000}+:8];
      expect_equal($sformatf("memory byte %h", stored_bytes[i]), u64_t'(seen),
                   u64_t'(model.read_byte(stored_bytes[i])), model.pc);
    end
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        // Reset is synchronous, so the ports are idle from the second sampled cycle on
        if (in_reset) check_idle();
        if (!in_reset) begin
          resets++;
          if (resets > 1) begin
            $display("%s: reset at cycle %0d after %0d instructions", test_name, cycle, retired);
            checks++;
            if (retired == 0 || done) fail("the second reset did not hit a running program");
          end
          restart();
        end
        in_reset = 1;
      end else begin
        // A bundle is taken in the first cycle after reset
        if (in_reset) begin
          checks++;
          if (!(i_bundle_valid && i_bundle_ready)) begin
            fail("the bundle offered in the first cycle after reset was not taken");
          end
          last_progress = cycle;
        end
        in_reset = 0;

        checks++;
        if (i_redirect_valid && i_bundle_ready) fail("bundle ready in a redirect cycle");
        if (i_redirect_valid && i_redirect_kind == REDIRECT_REPLAY) replays++;
        for (int i = IRQ_HISTORY - 1; i > 0; i--) irq_history[i] = irq_history[i-1];
        irq_history[0] = i_irq;
        for (int i = LINE_HISTORY - 1; i > 0; i--) line_history[i] = line_history[i-1];
        line_history[0] = i_irq;

        // Commits first, slot 0 oldest, because their writes came in earlier cycles
        for (int slot = 0; slot < COMMIT_WIDTH; slot++) begin
          if (i_trace_commit[slot].valid && !done) check_commit(i_trace_commit[slot]);
        end
        for (int port = 0; port < NUM_CLUSTERS * RESULTS_PER_CLUSTER; port++) begin
          if (i_trace_write[port].valid) begin
            checks++;
            if (i_trace_write[port].prd.subset != cluster_t'(port_cluster(
                    port
                )) || int'(i_trace_write[port].prd.index) >= SUBSET_SIZE) begin
              fail($sformatf(
                   "write port %0d of cluster %0d writes prd %h",
                   port,
                   port_cluster(
                       port
                   ),
                   i_trace_write[port].prd
                   ));
            end
            check_committed_write(port, i_trace_write[port].prd, i_trace_write[port].value);
            last_value[i_trace_write[port].prd] = i_trace_write[port].value;
            written[i_trace_write[port].prd] = 1;
          end
        end

        monitor_kills();
        monitor_answers();
        monitor_cache();
        if (store_bound > 0) check_store_age();

        // End once every committed store has been written, or give up
        if (done && cycle >= done_cycle + longint'(drain_cycles) &&
            ((store_pending == 0 && (store_outstanding.or() == 0 || stopped_early)) ||
             cycle >= done_cycle + longint'(drain_limit))) begin
          checks++;
          if (store_pending != 0) begin
            fail($sformatf("%0d committed store bytes never reached the cache", store_pending));
          end
          checks++;
          if (atomic_queue.size() != 0 && !stopped_early) begin
            fail($sformatf(
                 "%0d atomic requests never committed, the first to %h",
                 atomic_queue.size(),
                 atomic_queue[0].request.paddr
                 ));
          end
          $display("%s: %0d cache stores and %0d atomics checked", test_name, stores_checked,
                   atomics_checked);
          if (stopped_early) begin
            $display("%s: memory image not compared, because later stores were not checked",
                     test_name);
          end else begin
            check_memory();
          end
          if (commits == 0) fail("no commit was checked");
          if (error_count != 0) $fatal(1, "%s: FAILED with %0d errors", test_name, error_count);
          $display("%s: PASSED, %0d checks", test_name, checks);
          $finish;
        end
        if (!done && cycle > last_progress + longint'(watchdog)) begin
          $display("%s: last commit at cycle %0d, %0d instructions retired, next pc %h", test_name,
                   last_progress, retired, model.pc);
          $fatal(1, "%s: FAILED, no commit for %0d cycles", test_name, watchdog);
        end
        if (cycle > timeout) $fatal(1, "%s: FAILED, timeout at cycle %0d", test_name, cycle);
      end
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
