// Front-end model

// The models read only the fields of records and requests that they need.
/* verilator lint_off UNUSEDSIGNAL */
module fl_tb_frontend
  import fl_pkg::*;
  import fl_ref_pkg::*;
  import fl_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Bundle port
    output logic                          o_bundle_valid,
    input  logic                          i_bundle_ready,
    output fetch_slot_t [FETCH_WIDTH-1:0] o_bundle_slot,

    // Redirect port
    input logic           i_redirect_valid,
    input xlen_t          i_redirect_pc,
    input redirect_kind_e i_redirect_kind
);

  localparam int RESYNC_LIMIT = 20000;

  // One instruction on its way to the bundle port
  typedef struct {
    u64_t pc;
    u32_t word;
    bit compressed;
    u64_t pred_npc;
    u64_t actual_npc;
    bit fault;
    cause_t fault_cause;
    bit correct;
    bit leaves_path;
    bit exit_call;
    redirect_kind_e expect_kind;
  } entry_t;

  // Settings
  string hex_path;
  string mispredict_list;
  int bubble_percent;
  int partial_percent;
  int mispredict_percent;
  int wrong_flip_percent;
  int mispredict_minimum;
  int wrong_memory_minimum;
  int wrong_atomic_minimum;
  bit diverge_ok;
  bit trace;
  bit listed[u64_t];

  // Correct path, learned from a model that runs ahead
  fl_ref_model path;
  fl_tb_random random;
  entry_t correct_queue[$];

  // Wrong path after a misprediction or a trap, until the redirect
  bit on_wrong_path;
  u64_t wrong_pc;
  bit expect_valid;
  u64_t expect_pc;
  redirect_kind_e expect_kind;

  // Wait for the committed state after any redirect that is not a mispredict
  bit resync;
  u64_t resync_pc;
  longint unsigned resync_start;

  // Bundle on offer
  entry_t offered[$];
  bit in_reset;

  // Statistics
  longint unsigned delivered;
  longint unsigned delivered_wrong;
  longint unsigned mispredicts_chosen;
  longint unsigned wrong_flips;
  longint unsigned nested;
  longint unsigned diverged;
  longint unsigned redirects;
  longint unsigned resyncs;
  longint unsigned wrong_loads;
  longint unsigned wrong_stores;
  longint unsigned wrong_atomics;

  initial begin
    if (!$value$plusargs("hex=%s", hex_path)) $fatal(1, "front end: give +hex=IMAGE");
    bubble_percent = plusarg_int("fe_bubble", 0);
    partial_percent = plusarg_int("fe_partial", 0);
    mispredict_percent = plusarg_int("mispredict", 0);
    wrong_flip_percent = plusarg_int("wrong_flip", 0);
    mispredict_minimum = plusarg_int("mispredict_min", 0);
    wrong_memory_minimum = plusarg_int("wrong_memory_min", 0);
    wrong_atomic_minimum = plusarg_int("wrong_atomic_min", 0);
    diverge_ok = plusarg_int("fe_diverge_ok", 0) != 0;
    trace = plusarg_int("fe_trace", 0) != 0;
    if ($value$plusargs("mispredict_list=%s", mispredict_list)) read_list(mispredict_list);
    random = new(plusarg_int("seed", 1), 1);
    in_reset = 0;
    delivered = 0;
    delivered_wrong = 0;
    mispredicts_chosen = 0;
    wrong_flips = 0;
    nested = 0;
    diverged = 0;
    redirects = 0;
    resyncs = 0;
    wrong_loads = 0;
    wrong_stores = 0;
    wrong_atomics = 0;
    restart();
  end

  // Read the PCs whose branches and jumps are always mispredicted
  function automatic void read_list(string path);
    int fd;
    string line;
    u64_t address;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "front end: cannot open mispredict list %s", path);
    while ($fgets(line, fd) > 0) begin
      if ($sscanf(line, "%h", address) == 1) listed[address] = 1;
    end
    $fclose(fd);
    if (listed.num() == 0) $fatal(1, "front end: mispredict list %s is empty", path);
  endfunction

  // Start the program again from its entry point
  function automatic void restart();
    path = new();
    path.reset(path.load_hex(hex_path));
    correct_queue.delete();
    offered.delete();
    on_wrong_path = 0;
    expect_valid = 0;
    resync = 0;
  endfunction

  // Static targets of a branch or JAL
  function automatic u64_t branch_target(u32_t word, u64_t pc);
    return pc + {{52{word[31]}}, word[7], word[30:25], word[11:8], 1'b0};
  endfunction

  function automatic u64_t jal_target(u32_t word, u64_t pc);
    return pc + {{44{word[31]}}, word[19:12], word[20], word[30:21], 1'b0};
  endfunction

  // Pick a next PC that differs from the actual one
  function automatic u64_t wrong_prediction(u32_t word, u64_t pc, u64_t fall_through, u64_t actual);
    u64_t guess;
    if (word[6:0] == OPC_BRANCH) begin
      return (actual == fall_through) ? branch_target(word, pc) : fall_through;
    end

    // Send a JALR to a nearby instruction half the time
    if (word[6:0] == OPC_JALR && random.chance(50)) begin
      guess = actual + u64_t'(longint'(random.range(-16, 15)) * 4);
      if (guess == actual) guess = actual + 64'd64;
      return guess;
    end
    return (actual == fall_through) ? fall_through + 64'd4 : fall_through;
  endfunction

  // Predict along a wrong path. A control instruction that could reach the PC
  // that the pending redirect names is sent there, because a redirect to that
  // PC from a younger wrong-path instruction could not be told apart from the
  // one the front end waits for.
  function automatic u64_t wrong_path_prediction(u32_t word, u64_t pc, u64_t fall_through,
                                                 bit waiting, u64_t waited_pc);
    u64_t target;
    bit flip;
    flip = listed.exists(pc) || random.chance(wrong_flip_percent);
    case (word[6:0])
      OPC_BRANCH: begin
        target = branch_target(word, pc);
        if (waiting && (target == waited_pc || fall_through == waited_pc)) return waited_pc;
        if (flip) wrong_flips++;
        return flip ? target : fall_through;
      end
      OPC_JAL: begin
        target = jal_target(word, pc);
        if (waiting && target == waited_pc) return target;
        if (flip) wrong_flips++;
        return flip ? fall_through : target;
      end
      OPC_JALR: return waiting ? waited_pc : fall_through;
      default: return fall_through;
    endcase
  endfunction

  // Step the path model by one instruction
  function automatic entry_t next_correct();
    fl_commit_t record;
    entry_t entry;
    u64_t fall_through;
    arm_faults(path);
    record = path.step();
    entry.pc = record.pc;
    entry.word = record.expanded;
    entry.compressed = record.compressed;
    entry.actual_npc = record.next_pc;
    entry.correct = 1;
    entry.exit_call = record.trap && record.expanded == 32'h0000_0073 && path.get_reg(17) == 64'd93;
    entry.fault = record.trap && (record.cause == EXC_FETCH_PAGE ||
                                  record.cause == EXC_FETCH_ACCESS);
    entry.fault_cause = entry.fault ? cause_t'(record.cause) : '0;
    if (entry.fault) entry.word = random.next();
    fall_through = record.pc + (record.compressed ? 64'd2 : 64'd4);

    // A trapping instruction looks like any other to the predictor
    if (record.trap) begin
      entry.pred_npc = fall_through;
      entry.leaves_path = 1;
      entry.expect_kind = REDIRECT_TRAP;
    end else if (is_control(entry.word) &&
                 (listed.exists(record.pc) || random.chance(mispredict_percent))) begin
      // A branch to its own fall-through cannot be mispredicted
      entry.pred_npc = wrong_prediction(entry.word, record.pc, fall_through, record.next_pc);
      entry.leaves_path = entry.pred_npc != record.next_pc;
      entry.expect_kind = REDIRECT_MISPREDICT;
    end else begin
      entry.pred_npc = record.next_pc;
      entry.leaves_path = 0;
      entry.expect_kind = REDIRECT_MISPREDICT;
    end
    return entry;
  endfunction

  // Fetch from the image along a wrong path
  function automatic entry_t wrong_entry(u64_t pc, bit waiting, u64_t waited_pc);
    entry_t entry;
    u64_t fall_through;
    fetch_word(path, pc, entry.word, entry.compressed);
    fall_through = pc + (entry.compressed ? 64'd2 : 64'd4);
    entry.pc = pc;
    entry.pred_npc = wrong_path_prediction(entry.word, pc, fall_through, waiting, waited_pc);
    entry.actual_npc = entry.pred_npc;
    entry.fault = 0;
    entry.fault_cause = '0;
    entry.correct = 0;
    entry.leaves_path = 0;
    entry.exit_call = 0;
    entry.expect_kind = REDIRECT_MISPREDICT;
    return entry;
  endfunction

  // Choose the next bundle without consuming anything
  function automatic void form_bundle(bit full);
    entry_t entry;
    bit wrong;
    bit waiting;
    u64_t waited_pc;
    u64_t pc;
    int index;
    int count;
    logic [FETCH_WIDTH-1:0] used;
    fetch_slot_t [FETCH_WIDTH-1:0] slots;
    offered.delete();
    if (resync) return;
    if (!full && random.chance(bubble_percent)) return;
    count = (!full && random.chance(partial_percent)) ? random.range(1, FETCH_WIDTH) : FETCH_WIDTH;

    // Collect the next instructions in program order
    wrong = on_wrong_path;
    waiting = expect_valid && expect_kind == REDIRECT_MISPREDICT;
    waited_pc = expect_pc;
    pc = wrong_pc;
    index = 0;
    while (offered.size() < count) begin
      if (!wrong) begin
        if (index >= correct_queue.size()) correct_queue.push_back(next_correct());
        entry = correct_queue[index];
        index++;
        if (entry.leaves_path) begin
          wrong = 1;
          pc = entry.pred_npc;
          waiting = entry.expect_kind == REDIRECT_MISPREDICT;
          waited_pc = entry.actual_npc;
        end
      end else begin
        entry = wrong_entry(pc, waiting, waited_pc);
        pc = entry.pred_npc;
      end
      offered.push_back(entry);
    end

    // Spread them over the slots in order, with random holes
    used = '1;
    while ($countones(used) > count) used[random.range(0, FETCH_WIDTH-1)] = 1'b0;
    index = 0;
    for (int slot = 0; slot < FETCH_WIDTH; slot++) begin
      if (used[slot]) begin
        slots[slot].valid = 1'b1;
        slots[slot].pc = offered[index].pc;
        slots[slot].word = offered[index].word;
        slots[slot].compressed = offered[index].compressed;
        slots[slot].pred_npc = offered[index].pred_npc;
        slots[slot].fault = offered[index].fault;
        slots[slot].fault_cause = offered[index].fault_cause;
        index++;
      end else begin
        // Fill holes with noise, which the block must ignore
        slots[slot].valid = 1'b0;
        slots[slot].pc = {random.next(), random.next()};
        slots[slot].word = random.next();
        slots[slot].compressed = random.next() % 2 == 0;
        slots[slot].pred_npc = {random.next(), random.next()};
        slots[slot].fault = random.next() % 2 == 0;
        slots[slot].fault_cause = cause_t'(random.next());
      end
    end
    o_bundle_slot <= slots;
  endfunction

  // Take the offered instructions off the queues
  function automatic void consume();
    if (trace) begin
      $display("%s: [%0d] front end delivers %h to %h, first %s", test_name, cycle, offered[0].pc,
               offered[$].pc, offered[0].correct ? "on the correct path" : "on a wrong path");
    end
    foreach (offered[i]) begin
      delivered++;
      if (offered[i].correct) begin
        void'(correct_queue.pop_front());
        if (offered[i].exit_call) check_minimum();
        if (offered[i].leaves_path) begin
          on_wrong_path = 1;
          wrong_pc = offered[i].pred_npc;
          expect_valid = 1;
          expect_pc = offered[i].actual_npc;
          expect_kind = offered[i].expect_kind;
          if (offered[i].expect_kind == REDIRECT_MISPREDICT) mispredicts_chosen++;
        end
      end else begin
        delivered_wrong++;
        wrong_pc = offered[i].pred_npc;
        case (offered[i].word[6:0])
          OPC_LOAD: wrong_loads++;
          OPC_STORE: wrong_stores++;
          OPC_AMO: wrong_atomics++;
          default: ;
        endcase
      end
    end
    offered.delete();
  endfunction

  // The program's exit call was taken, so every chosen mispredict before it
  // was delivered
  function automatic void check_minimum();
    if (mispredicts_chosen < longint'(mispredict_minimum)) begin
      fail($sformatf("only %0d mispredicts were chosen before the exit call, %0d wanted",
                     mispredicts_chosen, mispredict_minimum));
    end
    if (wrong_loads + wrong_stores < longint'(wrong_memory_minimum)) begin
      fail($sformatf("only %0d wrong-path loads and stores were delivered, %0d wanted",
                     wrong_loads + wrong_stores, wrong_memory_minimum));
    end
    if (wrong_atomics < longint'(wrong_atomic_minimum)) begin
      fail($sformatf("only %0d wrong-path AMOs, LR and SC were delivered, %0d wanted",
                     wrong_atomics, wrong_atomic_minimum));
    end
  endfunction

  // Follow a redirect from the block
  function automatic void redirect(u64_t pc, redirect_kind_e kind);
    if (trace) begin
      $display("%s: [%0d] redirect %s to %h, %s, waiting for %s to %h", test_name, cycle, kind.name(),
               pc, on_wrong_path ? "on a wrong path" : "on the correct path",
               expect_valid ? expect_kind.name() : "nothing", expect_pc);
    end
    redirects++;
    offered.delete();
    if (kind == REDIRECT_MISPREDICT && on_wrong_path) begin
      if (expect_valid && expect_kind == REDIRECT_MISPREDICT && pc == expect_pc) begin
        on_wrong_path = 0;
        expect_valid  = 0;
      end else begin
        // A younger wrong-path branch resolved first
        nested++;
        wrong_pc = pc;
      end
      return;
    end

    // Programs that read mcycle or mip may branch where the path model did not
    if (kind == REDIRECT_MISPREDICT && diverge_ok) begin
      diverged++;
    end else if (kind == REDIRECT_MISPREDICT) begin
      fail($sformatf("mispredict redirect to %h while the front end is on the correct path", pc));
    end

    // Copy the committed state once it reaches the new PC
    resyncs++;
    resync = 1;
    resync_pc = pc;
    resync_start = cycle;
    correct_queue.delete();
    on_wrong_path = 0;
    expect_valid  = 0;
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        if (!in_reset) restart();
        in_reset = 1;

        // Offer the first bundle during reset, where it must not be taken
        form_bundle(1);
        o_bundle_valid <= (offered.size() != 0);
      end else begin
        in_reset = 0;
        if (o_bundle_valid && i_bundle_ready) consume();
        if (i_redirect_valid) redirect(i_redirect_pc, i_redirect_kind);
        if (resync && committed != null && committed.pc == resync_pc) begin
          path   = new committed;
          resync = 0;
        end else if (resync && cycle - resync_start > 64'(RESYNC_LIMIT)) begin
          fail($sformatf("the committed state never reached the redirect PC %h", resync_pc));
          resync = 0;
        end
        form_bundle(0);
        o_bundle_valid <= (offered.size() != 0);
      end
    end
  end

  final begin
    $display("%s: front end delivered %0d instructions (%0d on wrong paths), %0d mispredicts",
             test_name, delivered, delivered_wrong, mispredicts_chosen);
    $display("%s: front end flipped %0d wrong-path predictions, saw %0d nested redirects",
             test_name, wrong_flips, nested);
    $display("%s: front end delivered on wrong paths %0d loads, %0d stores, %0d AMOs, LR and SC",
             test_name, wrong_loads, wrong_stores, wrong_atomics);
    $display("%s: front end saw %0d redirects, %0d resynchronized, %0d after a divergence",
             test_name, redirects, resyncs, diverged);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
