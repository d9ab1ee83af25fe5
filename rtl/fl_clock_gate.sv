// Clock-gate wrapper

module fl_clock_gate #(
    parameter bit LOW_PHASE = 1'b0
) (
    input  logic clk,
    input  logic i_enable,
    output logic o_clk
);

  logic phase_clk;
  logic enable_latched;

  // Pick the phase that the gate passes
  // With LOW_PHASE set the gate passes the low phase of clk and samples the enable at
  // the falling edge.
  assign phase_clk = LOW_PHASE ? ~clk : clk;

  // Hold the enable while the passed phase is open
  always_latch begin
    if (!phase_clk) begin
      enable_latched = i_enable;
    end
  end

  assign o_clk = phase_clk & enable_latched;

endmodule
