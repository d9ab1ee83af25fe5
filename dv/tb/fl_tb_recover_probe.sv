// Mispredict restart probe

// The probe reads the back end's own recovery signals, so it is bound into every top-level build
// and stays silent unless a mispredict is recovered.
module fl_tb_recover_probe
  import fl_pkg::*;
  import fl_tb_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input branch_bcast_t                                   i_branch,
    input logic                                            i_flush,
    input logic                                            i_redirect_valid,
    input xlen_t                                           i_redirect_pc,
    input preg_t         [   ARCH_REGS-1:1]                i_restore_map,
    input logic          [NUM_CLUSTERS-1:0][PREG_IDX_W:0] i_restore_head,
    input preg_t         [   ARCH_REGS-1:1]                i_map,
    input logic          [NUM_CLUSTERS-1:0][PREG_IDX_W:0] i_head,
    input logic                                            i_group_valid,
    input count_t                                          i_group_placed,
    input uop_t          [RENAME_WIDTH-1:0]                i_group_uop
);

  // Figures are counted from the cycle in which the branch executes, one before its kill
  localparam int RESTORE_LIMIT = 2;
  localparam int RESTART_TARGET = 2;

  // Open measurement
  bit waiting_restore;
  bit waiting_rename;
  bit held;
  longint unsigned executed_at;
  xlen_t target_pc;
  preg_t [ARCH_REGS-1:1] expected_map;
  logic [NUM_CLUSTERS-1:0][PREG_IDX_W:0] expected_head;

  // Results
  int kills;
  int restore_samples;
  int restart_samples;
  int restore_min;
  int restore_max;
  int restart_min;
  int restart_max;
  longint restart_sum;
  int held_samples;
  int held_min;
  int held_max;
  bit required;

  initial begin
    kills = 0;
    restore_samples = 0;
    restart_samples = 0;
    restore_min = 0;
    restore_max = 0;
    restart_min = 0;
    restart_max = 0;
    restart_sum = 0;
    held_samples = 0;
    held_min = 0;
    held_max = 0;
    waiting_restore = 0;
    waiting_rename = 0;
    required = plusarg_int("measure_restart", 0) != 0;
  end

  // Record one figure in its range
  function automatic void note(ref int samples, ref int low, ref int high, input int value);
    if (samples == 0 || value < low) low = value;
    if (samples == 0 || value > high) high = value;
    samples++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_restore <= 0;
      waiting_rename  <= 0;
    end else begin
      automatic int elapsed = int'(cycle - executed_at);

      // Rename takes groups again once the map and heads match the checkpoint
      if (waiting_restore && !i_branch.kill && !i_flush) begin
        if (i_map == expected_map && i_head == expected_head) begin
          note(restore_samples, restore_min, restore_max, elapsed);
          if (elapsed > RESTORE_LIMIT) begin
            fail($sformatf("rename state restored %0d cycles after the branch executed", elapsed));
          end
          waiting_restore <= 0;
        end
      end

      // First micro-op of the correct path in rename, which may go with only the front of its group.
      // A restart that waited in R for room, such as ROB entries still held by older micro-ops, is
      // counted apart, because the wait is not the restart's.
      if (waiting_rename && i_group_valid && i_group_uop[0].pc == target_pc) begin
        if (i_group_placed != '0 && !held) begin
          note(restart_samples, restart_min, restart_max, elapsed);
          restart_sum += longint'(elapsed);
        end else if (i_group_placed != '0) begin
          note(held_samples, held_min, held_max, elapsed);
        end
        held <= i_group_placed == '0;
        waiting_rename <= i_group_placed == '0;
      end

      // A new redirect starts a new measurement and abandons the open one
      if (i_redirect_valid) begin
        waiting_restore <= i_branch.kill && !i_flush;
        waiting_rename  <= i_branch.kill && !i_flush;
        held            <= 0;
        executed_at     <= cycle - 1;
        target_pc       <= i_redirect_pc;
        expected_map    <= i_restore_map;
        expected_head   <= i_restore_head;
        if (i_branch.kill && !i_flush) kills++;
      end
    end
  end

  final begin
    if (kills > 0 || required) begin
      $display("%s: %0d mispredicts recovered", test_name, kills);
      $display("%s: restored rename state after %0d to %0d cycles in %0d mispredicts", test_name,
               restore_min, restore_max, restore_samples);
      $display("%s: first correct-path micro-op renamed after %0d to %0d cycles, mean %0.2f, in %0d mispredicts",
               test_name, restart_min, restart_max,
               (restart_samples == 0) ? 0.0 : real'(restart_sum) / real'(restart_samples),
               restart_samples);
      if (held_samples > 0) begin
        $display("%s: %0d restarts waited in rename for room, after %0d to %0d cycles", test_name,
                 held_samples, held_min, held_max);
      end
      if (restart_samples > 0 && restart_max <= RESTART_TARGET) begin
        $display("%s: restart target of %0d cycles met", test_name, RESTART_TARGET);
      end else if (restart_samples > 0) begin
        $display("%s: restart target of %0d cycles missed, reported and not failed", test_name,
                 RESTART_TARGET);
      end
    end
  end

endmodule

bind fl_backend fl_tb_recover_probe recover_probe (
    .clk             (clk),
    .rst_n           (rst_n),
    .i_branch        (branch),
    .i_flush         (flush),
    .i_redirect_valid(o_redirect_valid),
    .i_redirect_pc   (o_redirect_pc),
    .i_restore_map   (restore_map),
    .i_restore_head  (restore_head),
    .i_map           (ckpt_map),
    .i_head          (ckpt_head),
    .i_group_valid   (group_valid),
    .i_group_placed  (group_placed),
    .i_group_uop     (group_uop)
);
