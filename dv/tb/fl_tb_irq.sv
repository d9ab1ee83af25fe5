// Interrupt source model

module fl_tb_irq
  import fl_pkg::*;
  import fl_tb_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output irq_t o_irq
);

  // Lines {m_ext, m_timer, m_soft, s_ext} rise at a chosen cycle, stay up for
  // a while and rise again after a period when one is given
  int first_cycle;
  int hold_cycles;
  int period;
  irq_t lines;
  longint unsigned raised;

  initial begin
    first_cycle = plusarg_int("irq_at", -1);
    hold_cycles = plusarg_int("irq_hold", 50);
    period = plusarg_int("irq_period", 0);
    lines = irq_t'(plusarg_int("irq_lines", 4));
    raised = 0;
    o_irq = '0;
  end

  function automatic bit active(longint unsigned now);
    longint unsigned offset;
    if (first_cycle < 0 || now < longint'(first_cycle)) return 0;
    offset = now - longint'(first_cycle);
    if (period > 0) offset = offset % longint'(period);
    return offset < longint'(hold_cycles);
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && active(cycle + 1)) begin
        if (o_irq == '0) raised++;
        o_irq <= lines;
      end else begin
        o_irq <= '0;
      end
    end
  end

  final begin
    if (first_cycle >= 0) $display("%s: interrupt lines raised %0d times", test_name, raised);
  end

endmodule
