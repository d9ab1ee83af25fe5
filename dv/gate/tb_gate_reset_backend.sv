// Back-end netlist reset from X

`timescale 1ns / 10ps

`include "dv/gate/fl_gate_reset_check.sv"

module tb_gate_reset_backend;
  import fl_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 64;
  localparam int WRITE_PORTS = NUM_CLUSTERS * RESULTS_PER_CLUSTER;
  localparam int CONTROL_BITS = 3 + $bits(redirect_kind_e) + 2 * DC_LANES + COMMIT_WIDTH + WRITE_PORTS;

  logic                              clk;
  logic                              rst_n;
  logic                              bundle_valid;
  logic                              bundle_ready;
  fetch_slot_t    [ FETCH_WIDTH-1:0] bundle_slot;
  logic                              redirect_valid;
  xlen_t                             redirect_pc;
  redirect_kind_e                    redirect_kind;
  logic           [    DC_LANES-1:0] dc_req_valid;
  logic           [    DC_LANES-1:0] dc_req_ready;
  dc_req_t        [    DC_LANES-1:0] dc_req;
  logic           [    DC_LANES-1:0] dc_resp_valid;
  dc_resp_t       [    DC_LANES-1:0] dc_resp;
  logic           [    DC_LANES-1:0] tlb_req_valid;
  tlb_req_t       [    DC_LANES-1:0] tlb_req;
  tlb_resp_t      [    DC_LANES-1:0] tlb_resp;
  tlb_flush_t                        tlb_flush;
  irq_t                              irq;
  trace_commit_t  [COMMIT_WIDTH-1:0] trace_commit;
  trace_write_t   [ WRITE_PORTS-1:0] trace_write;

  logic           [COMMIT_WIDTH-1:0] commit_valid;
  logic           [ WRITE_PORTS-1:0] write_valid;
  logic           [CONTROL_BITS-1:0] control;

  fl_backend dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_bundle_valid  (bundle_valid),
      .o_bundle_ready  (bundle_ready),
      .i_bundle_slot   (bundle_slot),
      .o_redirect_valid(redirect_valid),
      .o_redirect_pc   (redirect_pc),
      .o_redirect_kind (redirect_kind),
      .o_dc_req_valid  (dc_req_valid),
      .i_dc_req_ready  (dc_req_ready),
      .o_dc_req        (dc_req),
      .i_dc_resp_valid (dc_resp_valid),
      .i_dc_resp       (dc_resp),
      .o_tlb_req_valid (tlb_req_valid),
      .o_tlb_req       (tlb_req),
      .i_tlb_resp      (tlb_resp),
      .o_tlb_flush     (tlb_flush),
      .i_irq           (irq),
      .o_trace_commit  (trace_commit),
      .o_trace_write   (trace_write)
  );

  // Gather the control outputs
  always_comb begin
    for (int i = 0; i < COMMIT_WIDTH; i++) commit_valid[i] = trace_commit[i].valid;
    for (int i = 0; i < WRITE_PORTS; i++) write_valid[i] = trace_write[i].valid;
  end

  assign control = {
    bundle_ready,
    redirect_valid,
    redirect_kind,
    dc_req_valid,
    tlb_req_valid,
    tlb_flush.valid,
    commit_valid,
    write_valid
  };

  // Hold every input idle
  initial begin
    bundle_valid = 1'b0;
    bundle_slot = '0;
    dc_req_ready = '1;
    dc_resp_valid = '0;
    dc_resp = '0;
    tlb_resp = '0;
    irq = '0;
  end

  // Drive clock and reset, then check the control outputs
  fl_gate_reset_check #(
      .UNIT        ("fl_backend"),
      .CONTROL_BITS(CONTROL_BITS),
      .RESET_CYCLES(RESET_CYCLES),
      .IDLE_CYCLES (IDLE_CYCLES)
  ) u_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_control(control)
  );

endmodule
