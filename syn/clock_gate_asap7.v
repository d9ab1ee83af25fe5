// Clock gate on the ASAP7 cell

module fl_clock_gate #(
    parameter LOW_PHASE = 1'b0
) (
    input  clk,
    input  i_enable,
    output o_clk
);

  wire phase_clk;

  // Pick the phase that the gate passes
  // The cell passes only the high phase, so the low-phase gate runs it on the inverted clock.
  generate
    if (LOW_PHASE) begin : g_low_phase
      INVx1_ASAP7_75t_R u_invert (
          .A (clk),
          .Y (phase_clk)
      );
    end else begin : g_high_phase
      assign phase_clk = clk;
    end
  endgenerate

  // Map the wrapper to the integrated gate with scan held off
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (phase_clk),
      .ENA (i_enable),
      .SE  (1'b0),
      .GCLK(o_clk)
  );

endmodule
