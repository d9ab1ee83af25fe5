// Fleecy-OoO top-level testbench

module tb_top;
  import fl_pkg::*;
  import fl_tb_pkg::*;

  parameter int SUBSET_SIZE = SUBSET_SIZE_DEFAULT;
  parameter int SCHED_DEPTH = SCHED_DEPTH_DEFAULT;
  parameter int LQ_DEPTH = LQ_DEPTH_DEFAULT;
  parameter int SQ_DEPTH = SQ_DEPTH_DEFAULT;
  parameter int NUM_CHECKPOINTS = NUM_CHECKPOINTS_DEFAULT;

  localparam int WRITE_PORTS = NUM_CLUSTERS * RESULTS_PER_CLUSTER;

  logic                              clk;
  logic                              rst_n;

  // Design ports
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

  // Reset plan
  int                                reset_cycles;
  int                                reset_at;
  int                                reset_outstanding;
  longint                            reset_start;

  fl_backend #(
      .SUBSET_SIZE    (SUBSET_SIZE),
      .SCHED_DEPTH    (SCHED_DEPTH),
      .LQ_DEPTH       (LQ_DEPTH),
      .SQ_DEPTH       (SQ_DEPTH),
      .NUM_CHECKPOINTS(NUM_CHECKPOINTS)
  ) dut (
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

  fl_tb_frontend frontend (
      .clk             (clk),
      .rst_n           (rst_n),
      .o_bundle_valid  (bundle_valid),
      .i_bundle_ready  (bundle_ready),
      .o_bundle_slot   (bundle_slot),
      .i_redirect_valid(redirect_valid),
      .i_redirect_pc   (redirect_pc),
      .i_redirect_kind (redirect_kind)
  );

  fl_tb_dcache dcache (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_req_valid (dc_req_valid),
      .o_req_ready (dc_req_ready),
      .i_req       (dc_req),
      .o_resp_valid(dc_resp_valid),
      .o_resp      (dc_resp)
  );

  fl_tb_dtlb dtlb (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_req_valid(tlb_req_valid),
      .i_req      (tlb_req),
      .o_resp     (tlb_resp),
      .i_flush    (tlb_flush)
  );

  fl_tb_sfence_check sfence_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_dc_req_valid  (dc_req_valid),
      .i_dc_req_ready  (dc_req_ready),
      .i_dc_req        (dc_req),
      .i_dc_resp_valid (dc_resp_valid),
      .i_dc_resp       (dc_resp),
      .i_tlb_req_valid (tlb_req_valid),
      .i_tlb_req       (tlb_req),
      .i_tlb_flush     (tlb_flush),
      .i_redirect_valid(redirect_valid),
      .i_redirect_pc   (redirect_pc),
      .i_redirect_kind (redirect_kind),
      .i_trace_commit  (trace_commit)
  );

  fl_tb_irq irq_source (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_trace_commit(trace_commit),
      .o_irq         (irq)
  );

  fl_tb_checker #(
      .SUBSET_SIZE(SUBSET_SIZE)
  ) commit_checker (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_bundle_valid  (bundle_valid),
      .i_bundle_ready  (bundle_ready),
      .i_redirect_valid(redirect_valid),
      .i_redirect_kind (redirect_kind),
      .i_dc_req_valid  (dc_req_valid),
      .i_dc_req_ready  (dc_req_ready),
      .i_dc_req        (dc_req),
      .i_dc_resp_valid (dc_resp_valid),
      .i_dc_resp       (dc_resp),
      .i_tlb_req_valid (tlb_req_valid),
      .i_tlb_flush     (tlb_flush),
      .i_irq           (irq),
      .i_trace_commit  (trace_commit),
      .i_trace_write   (trace_write)
  );

  // Clock
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Reset at the start, and again in mid-traffic when a cycle is given
  initial begin
    reset_cycles = plusarg_int("reset_cycles", 4);
    reset_at = plusarg_int("reset_at", -1);
    reset_outstanding = plusarg_int("reset_outstanding", 0);
    reset_start = -1;
    rst_n = 1'b0;
    $display(
        "tb_top: SUBSET_SIZE %0d, SCHED_DEPTH %0d, LQ_DEPTH %0d, SQ_DEPTH %0d, %0d checkpoints",
        SUBSET_SIZE, SCHED_DEPTH, LQ_DEPTH, SQ_DEPTH, NUM_CHECKPOINTS);
  end

  // Count cycles and move the reset between clock edges. With a count of
  // outstanding requests, the mid-traffic reset waits past its cycle until
  // the cache holds that many.
  initial begin
    forever begin
      @(negedge clk);
      cycle++;
      if (reset_start < 0 && reset_at >= 0 && cycle >= longint'(reset_at) && $countones(
              dcache.outstanding
          ) >= reset_outstanding) begin
        reset_start = longint'(cycle);
      end
      rst_n <= !(cycle < longint'(reset_cycles) ||
                 (reset_start >= 0 && longint'(cycle) < reset_start + longint'(reset_cycles)));
    end
  end

endmodule
