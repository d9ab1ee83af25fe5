// CSR netlist reset from X

`timescale 1ns / 10ps

module tb_gate_reset_csr;
  import fl_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 16;

  logic                                clk;
  logic                                rst_n;
  csr_req_t         [NUM_CLUSTERS-1:0] csr_req;
  csr_resp_t                           csr_resp;
  csr_write_t       [NUM_CLUSTERS-1:0] csr_write;
  logic                                commit_csr;
  logic                                commit_mret;
  logic                                commit_sret;
  logic                                commit_sfence;
  count_t                              retired;
  logic                                trap_valid;
  logic                                trap_irq;
  cause_t                              trap_cause;
  xlen_t                               trap_pc;
  xlen_t                               trap_tval;
  commit_redirect_t                    trap_redirect;
  logic                                irq_valid;
  cause_t                              irq_cause;
  logic                                wfi_wake;
  priv_e                               priv;
  logic                                mret_illegal;
  logic                                sret_illegal;
  logic                                wfi_illegal;
  logic                                sfence_illegal;
  mem_ctx_t                            mem_ctx;
  tlb_flush_t                          tlb_flush;
  irq_t                                irq;
  logic                                flush;

  logic             [            15:0] control;
  int                                  unknown_at_start;
  int                                  failures;

  fl_csr dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_csr_req       (csr_req),
      .o_csr_resp      (csr_resp),
      .i_csr_write     (csr_write),
      .i_commit_csr    (commit_csr),
      .i_commit_mret   (commit_mret),
      .i_commit_sret   (commit_sret),
      .i_commit_sfence (commit_sfence),
      .i_retired       (retired),
      .i_trap_valid    (trap_valid),
      .i_trap_irq      (trap_irq),
      .i_trap_cause    (trap_cause),
      .i_trap_pc       (trap_pc),
      .i_trap_tval     (trap_tval),
      .o_trap_redirect (trap_redirect),
      .o_irq_valid     (irq_valid),
      .o_irq_cause     (irq_cause),
      .o_wfi_wake      (wfi_wake),
      .o_priv          (priv),
      .o_mret_illegal  (mret_illegal),
      .o_sret_illegal  (sret_illegal),
      .o_wfi_illegal   (wfi_illegal),
      .o_sfence_illegal(sfence_illegal),
      .o_mem_ctx       (mem_ctx),
      .o_tlb_flush     (tlb_flush),
      .i_irq           (irq),
      .i_flush         (flush)
  );

  // Gather the control outputs
  assign control = {
    trap_redirect.valid,
    irq_valid,
    wfi_wake,
    priv,
    mret_illegal,
    sret_illegal,
    wfi_illegal,
    sfence_illegal,
    mem_ctx.priv,
    mem_ctx.satp_mode,
    tlb_flush.valid
  };

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial begin
    failures = 0;

    // Hold every input idle and the reset asserted
    rst_n = 1'b0;
    csr_req = '0;
    csr_write = '0;
    commit_csr = 1'b0;
    commit_mret = 1'b0;
    commit_sret = 1'b0;
    commit_sfence = 1'b0;
    retired = '0;
    trap_valid = 1'b0;
    trap_irq = 1'b0;
    trap_cause = '0;
    trap_pc = '0;
    trap_tval = '0;
    irq = '0;
    flush = 1'b0;

    // Count the unknown control bits before the first edge
    #0.5;
    unknown_at_start = 0;
    for (int i = 0; i < $bits(control); i++) begin
      if (control[i] !== 1'b0 && control[i] !== 1'b1) unknown_at_start++;
    end
    $display("gate-reset: fl_csr starts with %0d of %0d control bits unknown", unknown_at_start,
             $bits(control));

    // Release the reset between edges
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("gate-reset: reset released after %0d cycles", RESET_CYCLES);

    // Check every control bit in each idle cycle after reset
    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      if ((^control) === 1'bx) begin
        failures++;
        $display("gate-reset: control outputs unknown at %0t: %b", $time, control);
      end
    end

    if (failures != 0) begin
      $display("gate-reset: FAIL: fl_csr left reset with unknown control outputs in %0d cycles",
               failures);
      $fatal(1);
    end
    $display("gate-reset: PASS: fl_csr control outputs known in %0d cycles after reset",
             IDLE_CYCLES);
    $finish;
  end

endmodule
