// Interrupt source model

// The model reads only the PC, word and status bits of commit records.
/* verilator lint_off UNUSEDSIGNAL */
module fl_tb_irq
  import fl_pkg::*;
  import fl_tb_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  trace_commit_t [COMMIT_WIDTH-1:0] i_trace_commit,
    output irq_t                             o_irq
);

  // A program drives the lines itself with the hint slti x0, x0, COMMAND.
  // COMMAND bits 3:0 pick the lines {m_ext, m_timer, m_soft, s_ext}, bit 4
  // raises them (1) or lowers them (0), and bits 10:5 delay the change by
  // that many cycles after the hint commits.
  localparam logic [19:0] DOORBELL_LOW = 20'h0_2013;
  localparam int LINE_BITS = 4;
  localparam int RAISE_BIT = 4;
  localparam int DELAY_LSB = 5;
  localparam int DELAY_BITS = 6;

  typedef struct {
    longint unsigned due;
    irq_t lines;
    bit raise;
  } change_t;

  // Timed lines rise at a chosen cycle, stay up for a while and rise again
  // after a period when one is given
  int first_cycle;
  int hold_cycles;
  int period;
  irq_t timed_lines;

  // Lines driven by doorbells
  change_t pending[$];
  irq_t doorbell_lines;

  longint unsigned raised;
  longint unsigned doorbells;

  initial begin
    first_cycle = plusarg_int("irq_at", -1);
    hold_cycles = plusarg_int("irq_hold", 50);
    period = plusarg_int("irq_period", 0);
    timed_lines = irq_t'(plusarg_int("irq_lines", 4));
    doorbell_lines = '0;
    raised = 0;
    doorbells = 0;
    o_irq = '0;
  end

  function automatic bit active(longint unsigned now);
    longint unsigned offset;
    if (first_cycle < 0 || now < longint'(first_cycle)) return 0;
    offset = now - longint'(first_cycle);
    if (period > 0) offset = offset % longint'(period);
    return offset < longint'(hold_cycles);
  endfunction

  // Queue the line change of every retired doorbell
  function automatic void watch_commits();
    change_t change;
    logic [11:0] command;
    foreach (i_trace_commit[slot]) begin
      if (i_trace_commit[slot].valid && !i_trace_commit[slot].trap &&
          i_trace_commit[slot].word[19:0] == DOORBELL_LOW) begin
        command = i_trace_commit[slot].word[31:20];
        change.due = cycle + longint'(command[DELAY_LSB+:DELAY_BITS]);
        change.lines = irq_t'(command[LINE_BITS-1:0]);
        change.raise = command[RAISE_BIT];
        pending.push_back(change);
        doorbells++;
      end
    end
  endfunction

  // Apply the changes that are due, oldest first
  function automatic void apply_due();
    change_t waiting[$];
    foreach (pending[i]) begin
      if (pending[i].due <= cycle) begin
        if (pending[i].raise) doorbell_lines = doorbell_lines | pending[i].lines;
        else doorbell_lines = doorbell_lines & ~pending[i].lines;
      end else begin
        waiting.push_back(pending[i]);
      end
    end
    pending = waiting;
  endfunction

  initial begin
    irq_t next_lines;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        pending.delete();
        doorbell_lines = '0;
        o_irq <= '0;
      end else begin
        watch_commits();
        apply_due();
        next_lines = doorbell_lines | (active(cycle + 1) ? timed_lines : irq_t'('0));
        if (o_irq == '0 && next_lines != '0) raised++;
        o_irq <= next_lines;
      end
    end
  end

  final begin
    if (first_cycle >= 0 || doorbells != 0) begin
      $display("%s: interrupt lines raised %0d times, %0d doorbells", test_name, raised, doorbells);
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
