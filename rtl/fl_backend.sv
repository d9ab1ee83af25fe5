// Fleecy-OoO back end top

module fl_backend
  import fl_pkg::*;
#(
    parameter int SUBSET_SIZE     = SUBSET_SIZE_DEFAULT,
    parameter int SCHED_DEPTH     = SCHED_DEPTH_DEFAULT,
    parameter int LQ_DEPTH        = LQ_DEPTH_DEFAULT,
    parameter int SQ_DEPTH        = SQ_DEPTH_DEFAULT,
    parameter int NUM_CHECKPOINTS = NUM_CHECKPOINTS_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Bundle from the front end
    input  logic                          i_bundle_valid,
    output logic                          o_bundle_ready,
    input  fetch_slot_t [FETCH_WIDTH-1:0] i_bundle_slot,

    // Redirect to the front end
    output logic           o_redirect_valid,
    output xlen_t          o_redirect_pc,
    output redirect_kind_e o_redirect_kind,

    // Data cache
    output logic     [DC_LANES-1:0] o_dc_req_valid,
    input  logic     [DC_LANES-1:0] i_dc_req_ready,
    output dc_req_t  [DC_LANES-1:0] o_dc_req,
    input  logic     [DC_LANES-1:0] i_dc_resp_valid,
    input  dc_resp_t [DC_LANES-1:0] i_dc_resp,

    // DTLB
    output logic       [DC_LANES-1:0] o_tlb_req_valid,
    output tlb_req_t   [DC_LANES-1:0] o_tlb_req,
    input  tlb_resp_t  [DC_LANES-1:0] i_tlb_resp,
    output tlb_flush_t                o_tlb_flush,

    // Interrupt lines
    input irq_t i_irq,

    // Trace
    output trace_commit_t [COMMIT_WIDTH-1:0] o_trace_commit,
    output trace_write_t [NUM_CLUSTERS*RESULTS_PER_CLUSTER-1:0] o_trace_write
);

  // Decode to steering
  logic [RENAME_WIDTH-1:0] head_valid;
  logic [RENAME_WIDTH-1:0][UOP_DECODED_W-1:0] head_data;
  count_t pop_count;

  // Steering to rename
  logic group_valid;
  logic [RENAME_WIDTH-1:0] group_slot_valid;
  uop_t [RENAME_WIDTH-1:0] group_uop;
  count_t [NUM_CLUSTERS-1:0] group_writers;
  logic group_ready;
  count_t group_placed;
  logic restore_valid;
  areg_mask_t restore_bit1;
  areg_mask_t restore_bit0;

  // Rename to ROB and schedulers
  logic [ROB_COUNT_W-1:0] rob_free;
  rob_id_t rob_tail;
  rob_id_t rob_head;
  logic rob_alloc_valid;
  count_t rob_alloc_count;
  logic dispatch_valid;
  logic [RENAME_WIDTH-1:0] dispatch_slot_valid;
  uop_t [RENAME_WIDTH-1:0] dispatch_uop;

  // Commit
  commit_reg_t [COMMIT_WIDTH-1:0] commit;
  count_t retired;
  logic trap_valid;
  logic trap_irq;
  cause_t trap_cause;
  xlen_t trap_pc;
  xlen_t trap_tval;
  commit_redirect_t rob_redirect;
  logic commit_csr;
  logic commit_mret;
  logic commit_sret;
  logic commit_sfence;

  // CSR unit
  csr_req_t [NUM_CLUSTERS-1:0] csr_req;
  csr_resp_t csr_resp;
  csr_write_t [NUM_CLUSTERS-1:0] csr_write;
  logic irq_valid;
  cause_t irq_cause;
  logic wfi_wake;
  priv_e priv;
  logic mret_illegal;
  logic sret_illegal;
  logic wfi_illegal;
  logic sfence_illegal;
  mem_ctx_t mem_ctx;

  // Cluster side
  logic [NUM_CLUSTERS-1:0][SCHED_COUNT_W-1:0] sched_occupancy;
  wakeup_t [NUM_CLUSTERS-1:0][RESULTS_PER_CLUSTER-1:0] wakeup;
  wakeup_t [NUM_CLUSTERS-1:0] load_wakeup;
  issue_t [NUM_CLUSTERS-1:0][RESULTS_PER_CLUSTER-1:0] issue;
  ckpt_id_t [NUM_CLUSTERS-1:0] pc_index;
  pc_entry_t [NUM_CLUSTERS-1:0] pc_entry;
  logic [NUM_CLUSTERS-1:0][READ_LANES-1:0][PREG_IDX_W-1:0] read_index;
  xlen_t [NUM_CLUSTERS-1:0][READ_LANES-1:0] read_a_data;
  xlen_t [NUM_CLUSTERS-1:0][READ_LANES-1:0] read_b_data;
  logic [NUM_CLUSTERS-1:0][READ_LANES-1:0][PREG_IDX_W-1:0] read_a_index;
  logic [NUM_CLUSTERS-1:0][READ_LANES-1:0][PREG_IDX_W-1:0] read_b_index;
  xlen_t [NUM_CLUSTERS-1:0][READ_LANES-1:0] read_own;
  xlen_t [NUM_CLUSTERS-1:0][READ_LANES-1:0] read_neighbor;
  write_dest_t [NUM_CLUSTERS-1:0][RESULTS_PER_CLUSTER-1:0] write_dest;
  result_t [NUM_CLUSTERS-1:0][RESULTS_PER_CLUSTER-1:0] write;
  result_t [NUM_CLUSTERS-1:0][RESULTS_PER_CLUSTER-1:0] forward;
  result_t [NUM_CLUSTERS-1:0] load_result;
  agu_t [NUM_CLUSTERS-1:0] agu;
  complete_t [NUM_CLUSTERS-1:0][ALU_PORTS-1:0] complete_alu;
  complete_t [NUM_CLUSTERS-1:0] complete_mem;
  resolve_t [NUM_CLUSTERS-1:0] resolve;

  // Shared multiply and divide
  muldiv_req_t [NUM_CLUSTERS-1:0] muldiv_req;
  muldiv_result_t [NUM_CLUSTERS-1:0] muldiv_result;
  write_dest_t [NUM_CLUSTERS-1:0] muldiv_dest;
  logic [NUM_CLUSTERS-1:0] mul_slot;
  logic [NUM_CLUSTERS-1:0] div_issue;
  logic [NUM_CLUSTERS/2-1:0] div_busy;
  wakeup_t [NUM_CLUSTERS-1:0] div_done;

  // Load and store queue allocation
  lsq_count_t lq_free;
  lsq_count_t sq_free;
  lq_id_t lq_tail;
  sq_id_t sq_tail;
  count_t lq_alloc_count;
  count_t sq_alloc_count;

  // Load-store unit
  logic store_drained;
  logic head_sent;
  logic head_closed;

  // Recovery
  branch_bcast_t branch;
  logic flush;
  commit_redirect_t trap_redirect;
  logic ckpt_save_valid;
  ckpt_id_t ckpt_save_id;
  preg_t [ARCH_REGS-1:1] ckpt_map;
  logic [NUM_CLUSTERS-1:0][PREG_IDX_W:0] ckpt_head;
  lq_id_t ckpt_lq_tail;
  sq_id_t ckpt_sq_tail;
  bmask_t ckpt_mask;
  preg_t [ARCH_REGS-1:1] restore_map;
  logic [NUM_CLUSTERS-1:0][PREG_IDX_W:0] restore_head;
  bmask_t restore_mask;

  // Decode and crack
  // The front of the pipe empties on every redirect, which is a flush or a kill.
  fl_decode u_decode (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_bundle_valid(i_bundle_valid),
      .o_bundle_ready(o_bundle_ready),
      .i_bundle_slot (i_bundle_slot),
      .o_head_valid  (head_valid),
      .o_head_data   (head_data),
      .i_pop_count   (pop_count),
      .i_flush       (o_redirect_valid)
  );

  // Steering
  fl_steer u_steer (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_head_valid      (head_valid),
      .i_head_data       (head_data),
      .o_pop_count       (pop_count),
      .o_group_valid     (group_valid),
      .o_group_slot_valid(group_slot_valid),
      .o_group_uop       (group_uop),
      .o_group_writers   (group_writers),
      .i_group_ready     (group_ready),
      .i_group_placed    (group_placed),
      .i_sched_occupancy (sched_occupancy),
      .i_flush           (o_redirect_valid),
      .i_restore_valid   (restore_valid),
      .i_restore_bit1    (restore_bit1),
      .i_restore_bit0    (restore_bit0)
  );

  // Rename and free lists
  fl_rename #(
      .SUBSET_SIZE    (SUBSET_SIZE),
      .SCHED_DEPTH    (SCHED_DEPTH),
      .LQ_DEPTH       (LQ_DEPTH),
      .SQ_DEPTH       (SQ_DEPTH),
      .NUM_CHECKPOINTS(NUM_CHECKPOINTS)
  ) u_rename (
      .clk                  (clk),
      .rst_n                (rst_n),
      .i_group_valid        (group_valid),
      .i_group_slot_valid   (group_slot_valid),
      .i_group_uop          (group_uop),
      .i_group_writers      (group_writers),
      .o_group_ready        (group_ready),
      .o_group_placed       (group_placed),
      .i_rob_free           (rob_free),
      .i_rob_tail           (rob_tail),
      .o_rob_alloc_valid    (rob_alloc_valid),
      .o_rob_alloc_count    (rob_alloc_count),
      .i_lq_free            (lq_free),
      .i_sq_free            (sq_free),
      .i_lq_tail            (lq_tail),
      .i_sq_tail            (sq_tail),
      .o_lq_alloc_count     (lq_alloc_count),
      .o_sq_alloc_count     (sq_alloc_count),
      .i_sched_occupancy    (sched_occupancy),
      .o_dispatch_valid     (dispatch_valid),
      .o_dispatch_slot_valid(dispatch_slot_valid),
      .o_dispatch_uop       (dispatch_uop),
      .i_wakeup             (wakeup),
      .i_commit             (commit),
      .i_flush              (flush),
      .i_branch             (branch),
      .o_restore_valid      (restore_valid),
      .o_restore_bit1       (restore_bit1),
      .o_restore_bit0       (restore_bit0),
      .o_ckpt_save_valid    (ckpt_save_valid),
      .o_ckpt_save_id       (ckpt_save_id),
      .o_ckpt_map           (ckpt_map),
      .o_ckpt_head          (ckpt_head),
      .o_ckpt_lq_tail       (ckpt_lq_tail),
      .o_ckpt_sq_tail       (ckpt_sq_tail),
      .o_ckpt_mask          (ckpt_mask),
      .i_ckpt_restore_map   (restore_map),
      .i_ckpt_restore_head  (restore_head),
      .i_ckpt_restore_mask  (restore_mask)
  );

  // Branch recovery, redirects and the flush
  fl_recover #(
      .NUM_CHECKPOINTS(NUM_CHECKPOINTS)
  ) u_recover (
      .clk                (clk),
      .rst_n              (rst_n),
      .i_resolve          (resolve),
      .i_rob_redirect     (rob_redirect),
      .i_trap_redirect    (trap_redirect),
      .i_ckpt_save_valid  (ckpt_save_valid),
      .i_ckpt_save_id     (ckpt_save_id),
      .i_ckpt_save_map    (ckpt_map),
      .i_ckpt_save_head   (ckpt_head),
      .i_ckpt_save_lq_tail(ckpt_lq_tail),
      .i_ckpt_save_sq_tail(ckpt_sq_tail),
      .i_ckpt_save_mask   (ckpt_mask),
      .o_ckpt_map         (restore_map),
      .o_ckpt_head        (restore_head),
      .o_ckpt_mask        (restore_mask),
      .o_flush            (flush),
      .o_branch           (branch),
      .o_redirect_valid   (o_redirect_valid),
      .o_redirect_pc      (o_redirect_pc),
      .o_redirect_kind    (o_redirect_kind)
  );

  // Reorder buffer
  fl_rob u_rob (
      .clk                  (clk),
      .rst_n                (rst_n),
      .i_alloc_valid        (rob_alloc_valid),
      .i_alloc_count        (rob_alloc_count),
      .o_tail               (rob_tail),
      .o_free               (rob_free),
      .i_dispatch_valid     (dispatch_valid),
      .i_dispatch_slot_valid(dispatch_slot_valid),
      .i_dispatch_uop       (dispatch_uop),
      .i_complete_alu       (complete_alu),
      .i_complete_mem       (complete_mem),
      .o_head               (rob_head),
      .o_commit             (commit),
      .o_trace              (o_trace_commit),
      .o_retired            (retired),
      .o_trap_valid         (trap_valid),
      .o_trap_irq           (trap_irq),
      .o_trap_cause         (trap_cause),
      .o_trap_pc            (trap_pc),
      .o_trap_tval          (trap_tval),
      .o_commit_redirect    (rob_redirect),
      .o_commit_csr         (commit_csr),
      .o_commit_mret        (commit_mret),
      .o_commit_sret        (commit_sret),
      .o_commit_sfence      (commit_sfence),
      .i_store_drained      (store_drained),
      .o_head_closed        (head_closed),
      .i_head_sent          (head_sent),
      .i_irq_valid          (irq_valid),
      .i_irq_cause          (irq_cause),
      .i_wfi_wake           (wfi_wake),
      .i_priv               (priv),
      .i_mret_illegal       (mret_illegal),
      .i_sret_illegal       (sret_illegal),
      .i_wfi_illegal        (wfi_illegal),
      .i_sfence_illegal     (sfence_illegal),
      .i_branch             (branch),
      .i_flush              (flush)
  );

  // CSRs, traps and interrupts
  fl_csr u_csr (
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
      .o_tlb_flush     (o_tlb_flush),
      .i_irq           (i_irq),
      .i_flush         (flush)
  );

  // PC of every branch, jump and AUIPC, by checkpoint
  fl_pc_table #(
      .NUM_CHECKPOINTS(NUM_CHECKPOINTS)
  ) u_pc_table (
      .clk                  (clk),
      .rst_n                (rst_n),
      .i_dispatch_valid     (dispatch_valid),
      .i_dispatch_slot_valid(dispatch_slot_valid),
      .i_dispatch_uop       (dispatch_uop),
      .i_read_index         (pc_index),
      .o_read_entry         (pc_entry)
  );

  // Clusters
  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    localparam cluster_t CLUSTER_ID = cluster_t'(c);
    localparam int LANE1_NEIGHBOR = c ^ 1;
    localparam int LANE2_NEIGHBOR = c ^ 2;
    localparam int PAIR = c / 2;

    // Broadcast tags: ALU 0 and ALU 1 from the scheduler, load from the LSU
    wakeup_t [ALU_PORTS-1:0] alu_wakeup;
    assign wakeup[c] = {load_wakeup[c], alu_wakeup};

    fl_sched #(
        .CLUSTER_ID (CLUSTER_ID),
        .SCHED_DEPTH(SCHED_DEPTH)
    ) u_sched (
        .clk                  (clk),
        .rst_n                (rst_n),
        .i_dispatch_valid     (dispatch_valid),
        .i_dispatch_slot_valid(dispatch_slot_valid),
        .i_dispatch_uop       (dispatch_uop),
        .o_occupancy          (sched_occupancy[c]),
        .o_wakeup             (alu_wakeup),
        .i_wakeup_lane1       (wakeup[LANE1_NEIGHBOR]),
        .i_wakeup_lane2       (wakeup[LANE2_NEIGHBOR]),
        .i_load_wakeup        (load_wakeup[c]),
        .o_issue              (issue[c]),
        .i_rob_head           (rob_head),
        .i_mul_slot           (mul_slot[c]),
        .i_div_busy           (div_busy[PAIR]),
        .o_div_issue          (div_issue[c]),
        .i_div_done           (div_done[c]),
        .i_branch             (branch),
        .i_flush              (flush)
    );

    // Register-file read: lanes 0 and 1 from copy A, lanes 2 and 3 from copy B
    assign read_own[c] = {read_b_data[c][1:0], read_a_data[c][1:0]};
    assign read_neighbor[c] = {read_b_data[LANE2_NEIGHBOR][3:2], read_a_data[LANE1_NEIGHBOR][3:2]};
    assign read_a_index[c] = {read_index[LANE1_NEIGHBOR][1:0], read_index[c][1:0]};
    assign read_b_index[c] = {read_index[LANE2_NEIGHBOR][3:2], read_index[c][3:2]};

    fl_regfile_subset #(
        .SUBSET_ID  (CLUSTER_ID),
        .SUBSET_SIZE(SUBSET_SIZE)
    ) u_regfile (
        .clk           (clk),
        .rst_n         (rst_n),
        .i_write_dest  (write_dest[c]),
        .i_write       (write[c]),
        .i_read_a_index(read_a_index[c]),
        .o_read_a_data (read_a_data[c]),
        .i_read_b_index(read_b_index[c]),
        .o_read_b_data (read_b_data[c])
    );

    fl_cluster #(
        .CLUSTER_ID(CLUSTER_ID)
    ) u_cluster (
        .clk            (clk),
        .rst_n          (rst_n),
        .i_issue        (issue[c]),
        .o_read_index   (read_index[c]),
        .i_read_own     (read_own[c]),
        .i_read_neighbor(read_neighbor[c]),
        .o_pc_index     (pc_index[c]),
        .i_pc_entry     (pc_entry[c]),
        .o_write_dest   (write_dest[c]),
        .o_write        (write[c]),
        .o_forward      (forward[c]),
        .i_forward_lane1(forward[LANE1_NEIGHBOR]),
        .i_forward_lane2(forward[LANE2_NEIGHBOR]),
        .o_muldiv_req   (muldiv_req[c]),
        .i_muldiv_result(muldiv_result[c]),
        .i_muldiv_dest  (muldiv_dest[c]),
        .i_load_result  (load_result[c]),
        .o_agu          (agu[c]),
        .o_complete     (complete_alu[c]),
        .o_resolve      (resolve[c]),
        .o_csr_req      (csr_req[c]),
        .i_csr_resp     (csr_resp),
        .o_csr_write    (csr_write[c]),
        .i_branch       (branch),
        .i_flush        (flush)
    );

    // Register writes on the trace port
    for (genvar p = 0; p < RESULTS_PER_CLUSTER; p++) begin : g_trace_write
      assign o_trace_write[c*RESULTS_PER_CLUSTER+p] = '{
              valid: write[c][p].valid,
              prd: write[c][p].prd,
              value: write[c][p].value
          };
    end
  end

  // Load-store unit
  fl_lsu #(
      .LQ_DEPTH(LQ_DEPTH),
      .SQ_DEPTH(SQ_DEPTH)
  ) u_lsu (
      .clk                  (clk),
      .rst_n                (rst_n),
      .o_lq_tail            (lq_tail),
      .o_sq_tail            (sq_tail),
      .o_lq_free            (lq_free),
      .o_sq_free            (sq_free),
      .i_alloc_valid        (rob_alloc_valid),
      .i_lq_alloc_count     (lq_alloc_count),
      .i_sq_alloc_count     (sq_alloc_count),
      .i_dispatch_valid     (dispatch_valid),
      .i_dispatch_slot_valid(dispatch_slot_valid),
      .i_dispatch_uop       (dispatch_uop),
      .i_agu                (agu),
      .o_tlb_req_valid      (o_tlb_req_valid),
      .o_tlb_req            (o_tlb_req),
      .i_tlb_resp           (i_tlb_resp),
      .o_dc_req_valid       (o_dc_req_valid),
      .i_dc_req_ready       (i_dc_req_ready),
      .o_dc_req             (o_dc_req),
      .i_dc_resp_valid      (i_dc_resp_valid),
      .i_dc_resp            (i_dc_resp),
      .o_load_wakeup        (load_wakeup),
      .o_load_result        (load_result),
      .o_complete           (complete_mem),
      .i_rob_head           (rob_head),
      .i_commit             (commit),
      .o_store_drained      (store_drained),
      .o_head_sent          (head_sent),
      .i_head_closed        (head_closed),
      .i_mem_ctx            (mem_ctx),
      .i_branch             (branch),
      .i_flush              (flush)
  );

  // Multiplier and divider per cluster pair
  for (genvar p = 0; p < NUM_CLUSTERS / 2; p++) begin : g_muldiv
    fl_muldiv #(
        .PAIR(p)
    ) u_muldiv (
        .clk          (clk),
        .rst_n        (rst_n),
        .i_req        (muldiv_req[2*p+1:2*p]),
        .o_result     (muldiv_result[2*p+1:2*p]),
        .o_result_dest(muldiv_dest[2*p+1:2*p]),
        .o_mul_slot   (mul_slot[2*p+1:2*p]),
        .i_div_issue  (div_issue[2*p+1:2*p]),
        .o_div_busy   (div_busy[p]),
        .o_div_done   (div_done[2*p+1:2*p]),
        .i_branch     (branch),
        .i_flush      (flush)
    );
  end

endmodule
