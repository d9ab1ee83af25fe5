// CSR netlist reset from X

`timescale 1ns / 10ps

`include "dv/gate/fl_gate_reset_check.sv"

module tb_gate_reset_csr;
  import fl_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 64;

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

  // Hold every input idle
  initial begin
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
  end

  // Drive clock and reset, then check the control outputs
  fl_gate_reset_check #(
      .UNIT        ("fl_csr"),
      .CONTROL_BITS($bits(control)),
      .RESET_CYCLES(RESET_CYCLES),
      .IDLE_CYCLES (IDLE_CYCLES)
  ) u_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_control(control)
  );

endmodule
