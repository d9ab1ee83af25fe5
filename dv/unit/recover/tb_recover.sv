// Recovery unit testbench

module tb_recover
  import fl_pkg::*;
#(
    parameter int NUM_CHECKPOINTS = NUM_CHECKPOINTS_DEFAULT,
    parameter int CYCLES = 20000
);

  localparam int RING_PTR_W = PREG_IDX_W + 1;
  localparam int ROB_SPAN = ROB_DEPTH;

  // Clock and DUT ports
  logic clk = 1'b0;
  always #5 clk = !clk;

  logic rst_n;
  resolve_t [NUM_CLUSTERS-1:0] resolve;
  commit_redirect_t rob_redirect;
  commit_redirect_t trap_redirect;
  logic save_valid;
  ckpt_id_t save_id;
  preg_t [ARCH_REGS-1:1] save_map;
  logic [NUM_CLUSTERS-1:0][RING_PTR_W-1:0] save_head;
  lq_id_t save_lq_tail;
  sq_id_t save_sq_tail;
  bmask_t save_mask;
  preg_t [ARCH_REGS-1:1] restore_map;
  logic [NUM_CLUSTERS-1:0][RING_PTR_W-1:0] restore_head;
  bmask_t restore_mask;
  logic flush;
  branch_bcast_t branch;
  logic redirect_valid;
  xlen_t redirect_pc;
  redirect_kind_e redirect_kind;

  fl_recover #(
      .NUM_CHECKPOINTS(NUM_CHECKPOINTS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .i_resolve          (resolve),
      .i_rob_redirect     (rob_redirect),
      .i_trap_redirect    (trap_redirect),
      .i_ckpt_save_valid  (save_valid),
      .i_ckpt_save_id     (save_id),
      .i_ckpt_save_map    (save_map),
      .i_ckpt_save_head   (save_head),
      .i_ckpt_save_lq_tail(save_lq_tail),
      .i_ckpt_save_sq_tail(save_sq_tail),
      .i_ckpt_save_mask   (save_mask),
      .o_ckpt_map         (restore_map),
      .o_ckpt_head        (restore_head),
      .o_ckpt_mask        (restore_mask),
      .o_flush            (flush),
      .o_branch           (branch),
      .o_redirect_valid   (redirect_valid),
      .o_redirect_pc      (redirect_pc),
      .o_redirect_kind    (redirect_kind)
  );

  // Checkpoint contents as the testbench saved them
  typedef struct {
    bit saved;
    preg_t [ARCH_REGS-1:1] map;
    logic [NUM_CLUSTERS-1:0][RING_PTR_W-1:0] head;
    lq_id_t lq_tail;
    sq_id_t sq_tail;
    bmask_t mask;
  } ckpt_model_t;

  ckpt_model_t store[NUM_CHECKPOINTS];

  // One resolution as the model sees it, with its age behind the ROB head
  typedef struct {
    bit valid;
    bit mispredict;
    int age;
    int ckpt;
    xlen_t target;
  } pick_t;

  pick_t picks[NUM_CLUSTERS];
  rob_id_t head;
  int kill_pct;
  int commit_pct;
  int same_cycle_pct;

  // Statistics
  longint checks;
  int errors;
  int kills;
  int same_cycle_kills;
  int older_later;
  int flushes;
  int clears;
  int cycle_count;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle_count, what);
      if (errors >= 10) $fatal(1, "recover: %0d passed, %0d failed", checks - errors, errors);
    end
  endfunction

  function automatic int chance(int pct);
    return int'(($urandom % 100) < pct);
  endfunction

  // Previous kill, to keep younger branches from resolving after it
  bit last_kill;
  int last_kill_age;

  // Choose this cycle's resolutions, at most one per checkpoint and ROB entry
  task automatic drive();
    int used_ckpt[$];
    int used_age[$];
    resolve = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      picks[c].valid = 0;
      if (chance(55)) begin
        int ckpt;
        int age;
        int tries;
        tries = 0;
        do begin
          ckpt = int'($urandom % NUM_CHECKPOINTS);
          age = int'($urandom % (last_kill ? last_kill_age : ROB_SPAN));
          tries++;
        end while ((ckpt inside {used_ckpt} || age inside {used_age}) && tries < 20);
        if (!(ckpt inside {used_ckpt} || age inside {used_age}) &&
            !(last_kill && last_kill_age == 0)) begin
          used_ckpt.push_back(ckpt);
          used_age.push_back(age);
          picks[c].valid = 1;
          picks[c].mispredict = chance(kill_pct) != 0;
          picks[c].age = age;
          picks[c].ckpt = ckpt;
          picks[c].target = {$urandom, $urandom} & ~xlen_t'(1);
          resolve[c].valid = 1'b1;
          resolve[c].mispredict = picks[c].mispredict;
          resolve[c].rob_id = rob_advance_by(head, age);
          resolve[c].ckpt = ckpt_id_t'(ckpt);
          resolve[c].target = picks[c].target;
        end
      end
    end

    // Several mispredicts in one cycle, some of them out of age order
    if (chance(same_cycle_pct)) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (picks[c].valid) begin
          picks[c].mispredict = 1;
          resolve[c].mispredict = 1'b1;
        end
      end
    end

    rob_redirect = '0;
    trap_redirect = '0;
    if (chance(commit_pct)) begin
      rob_redirect.valid = 1'b1;
      rob_redirect.kind = chance(50) ? REDIRECT_REPLAY : REDIRECT_SERIALIZE;
      rob_redirect.pc = {$urandom, $urandom};
    end
    if (chance(commit_pct)) begin
      trap_redirect.valid = 1'b1;
      trap_redirect.kind = chance(50) ? REDIRECT_TRAP : REDIRECT_XRET;
      trap_redirect.pc = {$urandom, $urandom};
    end

    // Save a checkpoint that no resolution names this cycle
    save_valid = chance(40) != 0;
    save_id = ckpt_id_t'($urandom % NUM_CHECKPOINTS);
    if (save_id inside {used_ckpt}) save_valid = 1'b0;
    save_map = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                $urandom};
    save_head = $urandom;
    save_lq_tail = lq_id_t'($urandom);
    save_sq_tail = sq_id_t'($urandom);
    save_mask = bmask_t'($urandom) & bmask_t'((1 << NUM_CHECKPOINTS) - 1);
    save_mask[save_id] = 1'b0;
  endtask

  function automatic rob_id_t rob_advance_by(rob_id_t id, int step);
    rob_id_t r;
    r = id;
    repeat (step / RENAME_WIDTH) r = rob_advance(r, count_t'(RENAME_WIDTH));
    return rob_advance(r, count_t'(step % RENAME_WIDTH));
  endfunction

  // Compare the outputs with the model of this cycle
  task automatic check_outputs();
    bit want_flush;
    bit want_kill;
    int victim;
    bmask_t want_clear;
    commit_redirect_t taken;

    want_flush = rob_redirect.valid || trap_redirect.valid;
    taken = trap_redirect.valid ? trap_redirect : rob_redirect;
    victim = -1;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (picks[c].valid && picks[c].mispredict &&
          (victim < 0 || picks[c].age < picks[victim].age)) begin
        victim = c;
      end
    end
    want_kill = !want_flush && victim >= 0;
    want_clear = '0;
    if (!want_flush) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (picks[c].valid && !picks[c].mispredict &&
            (victim < 0 || picks[c].age < picks[victim].age)) begin
          want_clear[picks[c].ckpt] = 1'b1;
        end
      end
    end

    check(flush == want_flush, $sformatf("flush %0b, expected %0b", flush, want_flush));
    check(branch.kill == want_kill, $sformatf("kill %0b, expected %0b", branch.kill, want_kill));
    check(branch.clear == want_clear, $sformatf("clear %h, expected %h", branch.clear, want_clear));
    check(redirect_valid == (want_flush || want_kill), "redirect valid");
    if (want_flush) begin
      check(redirect_pc == taken.pc && redirect_kind == taken.kind, "commit redirect PC and kind");
    end
    if (want_kill) begin
      int k;
      k = picks[victim].ckpt;
      check(int'(branch.kill_id) == k, $sformatf("kill of checkpoint %0d, expected %0d",
                                                 branch.kill_id, k));
      check(branch.rob_id == resolve[victim].rob_id, "kill ROB position");
      check(redirect_pc == picks[victim].target && redirect_kind == REDIRECT_MISPREDICT,
            "mispredict redirect PC and kind");
      if (store[k].saved) begin
        check(restore_map == store[k].map && restore_head == store[k].head,
              $sformatf("checkpoint %0d map and heads", k));
        check(branch.lq_tail == store[k].lq_tail && branch.sq_tail == store[k].sq_tail,
              $sformatf("checkpoint %0d queue tails", k));
        check(restore_mask == store[k].mask, $sformatf("checkpoint %0d mask %h, expected %h", k,
                                                       restore_mask, store[k].mask));
      end
      kills++;
      if ($countones({picks[0].valid && picks[0].mispredict, picks[1].valid && picks[1].mispredict,
                      picks[2].valid && picks[2].mispredict, picks[3].valid && picks[3].mispredict})
          > 1) begin
        same_cycle_kills++;
      end
      if (last_kill) older_later++;
    end
    if (want_flush) flushes++;
    clears += $countones(want_clear);

    // Update the store and the kill history
    for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
      store[k].mask = store[k].mask & ~want_clear;
    end
    if (save_valid) begin
      store[save_id].saved = 1;
      store[save_id].map = save_map;
      store[save_id].head = save_head;
      store[save_id].lq_tail = save_lq_tail;
      store[save_id].sq_tail = save_sq_tail;
      store[save_id].mask = save_mask & ~want_clear;
    end
    last_kill = want_kill;
    if (want_kill) last_kill_age = picks[victim].age;
    if (want_flush) last_kill = 0;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      cycle_count++;
      drive();
      #1;
      check_outputs();
    end
  end

  // Random phase under one set of knobs
  task automatic phase(string name, int kill, int commit, int same, int cycles);
    $display("recover: %s, %0d cycles", name, cycles);
    kill_pct = kill;
    commit_pct = commit;
    same_cycle_pct = same;
    repeat (cycles) @(posedge clk);
    $display("recover: %0d kills (%0d with several mispredicts, %0d older after younger), %0d flushes, %0d clears",
             kills, same_cycle_kills, older_later, flushes, clears);
  endtask

  initial begin
    checks = 0;
    errors = 0;
    kills = 0;
    same_cycle_kills = 0;
    older_later = 0;
    flushes = 0;
    clears = 0;
    cycle_count = 0;
    last_kill = 0;
    head = rob_id_t'($urandom);
    for (int k = 0; k < NUM_CHECKPOINTS; k++) begin
      store[k].saved = 0;
      store[k].mask = '0;
    end
    resolve = '0;
    rob_redirect = '0;
    trap_redirect = '0;
    save_valid = 1'b0;
    rst_n = 1'b0;
    $display("recover: NUM_CHECKPOINTS %0d, first random value %0d", NUM_CHECKPOINTS,
             $urandom % 1000);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    phase("correct branches only", 0, 0, 0, CYCLES / 5);
    phase("rare mispredicts", 10, 0, 0, CYCLES / 5);
    phase("several mispredicts per cycle", 40, 0, 40, CYCLES / 5);
    phase("commit redirects against mispredicts", 30, 8, 20, CYCLES / 5);
    phase("dense kills", 80, 2, 60, CYCLES / 5);

    check(same_cycle_kills > 0, "no cycle had several mispredicts");
    check(older_later > 0, "no older mispredict resolved after a younger one");
    if (errors != 0) $fatal(1, "recover: %0d passed, %0d failed", checks - errors, errors);
    $display("recover: %0d passed, 0 failed", checks);
    $finish;
  end

endmodule
