// Netlist reset from X check

`ifndef FL_GATE_RESET_CHECK_SV
`define FL_GATE_RESET_CHECK_SV

module fl_gate_reset_check #(
    parameter     UNIT         = "",
    parameter int CONTROL_BITS = 1,
    parameter int RESET_CYCLES = 4,
    parameter int IDLE_CYCLES  = 16
) (
    output logic                    clk,
    output logic                    rst_n,
    input  logic [CONTROL_BITS-1:0] i_control
);

  int unknown_at_start;
  int failures;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial begin
    failures = 0;
    rst_n = 1'b0;

    // Count the unknown control bits before the first edge
    #0.5;
    unknown_at_start = 0;
    for (int i = 0; i < CONTROL_BITS; i++) begin
      if (i_control[i] !== 1'b0 && i_control[i] !== 1'b1) unknown_at_start++;
    end
    $display("gate-reset: %0s starts with %0d of %0d control bits unknown", UNIT, unknown_at_start,
             CONTROL_BITS);

    // Release the reset between edges
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("gate-reset: reset released after %0d cycles", RESET_CYCLES);

    // Check every control bit in each idle cycle after reset
    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      if ((^i_control) === 1'bx) begin
        failures++;
        $display("gate-reset: control outputs unknown at %0t: %b", $time, i_control);
      end
    end

    if (failures != 0) begin
      $display("gate-reset: FAIL: %0s left reset with unknown control outputs in %0d cycles", UNIT,
               failures);
      $fatal(1);
    end
    $display("gate-reset: PASS: %0s control outputs known in %0d cycles after reset", UNIT,
             IDLE_CYCLES);
    $finish;
  end

endmodule

`endif
