// Reorder buffer

module fl_rob
  import fl_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               i_alloc_valid,
    input  count_t                                             i_alloc_count,
    output rob_id_t                                            o_tail,
    output logic             [ ROB_COUNT_W-1:0]                o_free,
    input  logic                                               i_dispatch_valid,
    input  logic             [RENAME_WIDTH-1:0]                i_dispatch_slot_valid,
    input  uop_t             [RENAME_WIDTH-1:0]                i_dispatch_uop,
    input  complete_t        [NUM_CLUSTERS-1:0][ALU_PORTS-1:0] i_complete_alu,
    input  complete_t        [NUM_CLUSTERS-1:0]                i_complete_mem,
    output rob_id_t                                            o_head,
    output commit_reg_t      [COMMIT_WIDTH-1:0]                o_commit,
    output trace_commit_t    [COMMIT_WIDTH-1:0]                o_trace,
    output count_t                                             o_retired,
    output logic                                               o_trap_valid,
    output logic                                               o_trap_irq,
    output cause_t                                             o_trap_cause,
    output xlen_t                                              o_trap_pc,
    output xlen_t                                              o_trap_tval,
    output commit_redirect_t                                   o_commit_redirect,
    output logic                                               o_commit_csr,
    output logic                                               o_commit_mret,
    output logic                                               o_commit_sret,
    output logic                                               o_commit_sfence,
    output logic                                               o_head_closed,
    input  logic                                               i_store_drained,
    input  logic                                               i_head_sent,
    input  logic                                               i_irq_valid,
    input  cause_t                                             i_irq_cause,
    input  logic                                               i_wfi_wake,
    input  priv_e                                              i_priv,
    input  logic                                               i_mret_illegal,
    input  logic                                               i_sret_illegal,
    input  logic                                               i_wfi_illegal,
    input  logic                                               i_sfence_illegal,
    input  branch_bcast_t                                      i_branch,
    input  logic                                               i_flush
);

  localparam int BANK_W = $clog2(ROB_BANKS);
  localparam int ROW_W = ROB_IDX_W - BANK_W;
  localparam int COMPLETE_PORTS = NUM_CLUSTERS * (ALU_PORTS + 1);

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [ROB_COUNT_W-1:0] rob_count_t;

  // Pointers and the group in DS
  rob_id_t                         head;
  rob_id_t                         tail;
  rob_count_t                      count;
  rob_count_t                      free;
  logic                            alloc_fire;
  logic                            dispatch_fire;
  logic       [     ROB_IDX_W-1:0] dispatch_base;
  count_t                          dispatch_count;

  // Oldest exception reported by a completion
  logic                            record_valid;
  rob_id_t                         record_id;
  cause_t                          record_cause;
  xlen_t                           record_tval;

  logic                            kill;
  complete_t  [COMPLETE_PORTS-1:0] complete_all;

  // Dispatch per bank
  logic       [     ROB_BANKS-1:0] write_valid;
  row_t       [     ROB_BANKS-1:0] write_row;
  uop_t       [     ROB_BANKS-1:0] write_uop;
  logic       [     ROB_BANKS-1:0] write_trap;
  cause_t     [     ROB_BANKS-1:0] write_cause;

  // Head window
  logic       [  COMMIT_WIDTH-1:0] head_valid;
  logic       [  COMMIT_WIDTH-1:0] head_complete;
  logic       [  COMMIT_WIDTH-1:0] status_exception;
  logic       [  COMMIT_WIDTH-1:0] head_must_be_oldest;
  logic       [  COMMIT_WIDTH-1:0] head_replay;
  xlen_t      [  COMMIT_WIDTH-1:0] head_pc;
  insn_t      [  COMMIT_WIDTH-1:0] head_word;
  logic       [  COMMIT_WIDTH-1:0] head_rd_valid;
  areg_t      [  COMMIT_WIDTH-1:0] head_rd;
  preg_t      [  COMMIT_WIDTH-1:0] head_prd;
  preg_t      [  COMMIT_WIDTH-1:0] head_old_prd;
  cluster_t   [  COMMIT_WIDTH-1:0] head_cluster;
  logic       [  COMMIT_WIDTH-1:0] head_first;
  logic       [  COMMIT_WIDTH-1:0] head_last;
  logic       [  COMMIT_WIDTH-1:0] head_trap;
  cause_t                          head_cause;
  logic       [  COMMIT_WIDTH-1:0] head_compressed;
  logic       [  COMMIT_WIDTH-1:0] head_load;
  logic       [  COMMIT_WIDTH-1:0] head_store;
  logic       [  COMMIT_WIDTH-1:0] head_atomic;
  logic       [  COMMIT_WIDTH-1:0] head_serialize;
  logic       [  COMMIT_WIDTH-1:0] head_refetch;
  logic       [  COMMIT_WIDTH-1:0] head_drain;
  logic                            head_csr;
  logic                            head_mret;
  logic                            head_sret;
  logic       [  COMMIT_WIDTH-1:0] head_wfi;
  logic                            head_sfence;

  // Commit
  logic       [     ROB_BANKS-1:0] retire;
  count_t                          commit_count;

  assign kill = i_branch.kill;

  // Gather the completion ports
  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int a = 0; a < ALU_PORTS; a++) begin
        complete_all[c*ALU_PORTS+a] = i_complete_alu[c][a];
      end
      complete_all[NUM_CLUSTERS*ALU_PORTS+c] = i_complete_mem[c];
    end
  end

  fl_rob_pointers u_pointers (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_alloc_valid   (i_alloc_valid),
      .i_alloc_count   (i_alloc_count),
      .i_dispatch_valid(i_dispatch_valid),
      .i_commit_count  (commit_count),
      .i_kill          (kill),
      .i_kill_rob_id   (i_branch.rob_id),
      .i_flush         (i_flush),
      .o_alloc_fire    (alloc_fire),
      .o_head          (head),
      .o_tail          (tail),
      .o_count         (count),
      .o_free          (free),
      .o_dispatch_fire (dispatch_fire),
      .o_dispatch_base (dispatch_base),
      .o_dispatch_count(dispatch_count)
  );

  // Route each dispatch slot to its bank
  fl_rob_dispatch u_dispatch (
      .i_fire       (dispatch_fire),
      .i_base       (dispatch_base),
      .i_count      (dispatch_count),
      .i_slot_valid (i_dispatch_slot_valid),
      .i_uop        (i_dispatch_uop),
      .o_write_valid(write_valid),
      .o_write_row  (write_row),
      .o_write_uop  (write_uop),
      .o_write_trap (write_trap),
      .o_write_cause(write_cause)
  );

  fl_rob_status u_status (
      .clk                  (clk),
      .rst_n                (rst_n),
      .i_alloc_valid        (alloc_fire),
      .i_alloc_base         (tail.index),
      .i_alloc_count        (i_alloc_count),
      .i_write_valid        (write_valid),
      .i_write_row          (write_row),
      .i_write_uop          (write_uop),
      .i_write_trap         (write_trap),
      .i_complete           (complete_all),
      .i_head               (head.index),
      .i_retire             (retire),
      .o_head_valid         (head_valid),
      .o_head_complete      (head_complete),
      .o_head_exception     (status_exception),
      .o_head_must_be_oldest(head_must_be_oldest),
      .o_head_replay        (head_replay),
      .i_flush              (i_flush)
  );

  fl_rob_payload u_payload (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_write_valid    (write_valid),
      .i_write_row      (write_row),
      .i_write_uop      (write_uop),
      .i_write_trap     (write_trap),
      .i_write_cause    (write_cause),
      .i_head           (head.index),
      .i_retire         (retire),
      .o_head_pc        (head_pc),
      .o_head_word      (head_word),
      .o_head_rd_valid  (head_rd_valid),
      .o_head_rd        (head_rd),
      .o_head_prd       (head_prd),
      .o_head_old_prd   (head_old_prd),
      .o_head_cluster   (head_cluster),
      .o_head_first     (head_first),
      .o_head_last      (head_last),
      .o_head_trap      (head_trap),
      .o_head_cause     (head_cause),
      .o_head_compressed(head_compressed),
      .o_head_load      (head_load),
      .o_head_store     (head_store),
      .o_head_atomic    (head_atomic),
      .o_head_serialize (head_serialize),
      .o_head_refetch   (head_refetch),
      .o_head_drain     (head_drain),
      .o_head_csr       (head_csr),
      .o_head_mret      (head_mret),
      .o_head_sret      (head_sret),
      .o_head_wfi       (head_wfi),
      .o_head_sfence    (head_sfence)
  );

  fl_rob_exception u_exception (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_complete    (complete_all),
      .i_kill        (kill),
      .i_kill_rob_id (i_branch.rob_id),
      .i_flush       (i_flush),
      .o_record_valid(record_valid),
      .o_record_id   (record_id),
      .o_record_cause(record_cause),
      .o_record_tval (record_tval)
  );

  fl_rob_commit u_commit (
      .clk                  (clk),
      .rst_n                (rst_n),
      .i_head               (head),
      .i_count              (count),
      .i_kill               (kill),
      .i_kill_rob_id        (i_branch.rob_id),
      .i_flush              (i_flush),
      .i_head_valid         (head_valid),
      .i_head_complete      (head_complete),
      .i_head_exception     (status_exception),
      .i_head_must_be_oldest(head_must_be_oldest),
      .i_head_replay        (head_replay),
      .i_head_pc            (head_pc),
      .i_head_word          (head_word),
      .i_head_rd_valid      (head_rd_valid),
      .i_head_rd            (head_rd),
      .i_head_prd           (head_prd),
      .i_head_old_prd       (head_old_prd),
      .i_head_cluster       (head_cluster),
      .i_head_first         (head_first),
      .i_head_last          (head_last),
      .i_head_trap          (head_trap),
      .i_head_cause         (head_cause),
      .i_head_compressed    (head_compressed),
      .i_head_load          (head_load),
      .i_head_store         (head_store),
      .i_head_atomic        (head_atomic),
      .i_head_serialize     (head_serialize),
      .i_head_refetch       (head_refetch),
      .i_head_drain         (head_drain),
      .i_head_csr           (head_csr),
      .i_head_mret          (head_mret),
      .i_head_sret          (head_sret),
      .i_head_wfi           (head_wfi),
      .i_head_sfence        (head_sfence),
      .i_record_valid       (record_valid),
      .i_record_id          (record_id),
      .i_record_cause       (record_cause),
      .i_record_tval        (record_tval),
      .o_retire             (retire),
      .o_commit_count       (commit_count),
      .o_commit             (o_commit),
      .o_trace              (o_trace),
      .o_retired            (o_retired),
      .o_trap_valid         (o_trap_valid),
      .o_trap_irq           (o_trap_irq),
      .o_trap_cause         (o_trap_cause),
      .o_trap_pc            (o_trap_pc),
      .o_trap_tval          (o_trap_tval),
      .o_commit_redirect    (o_commit_redirect),
      .o_commit_csr         (o_commit_csr),
      .o_commit_mret        (o_commit_mret),
      .o_commit_sret        (o_commit_sret),
      .o_commit_sfence      (o_commit_sfence),
      .o_head_closed        (o_head_closed),
      .i_store_drained      (i_store_drained),
      .i_head_sent          (i_head_sent),
      .i_irq_valid          (i_irq_valid),
      .i_irq_cause          (i_irq_cause),
      .i_wfi_wake           (i_wfi_wake),
      .i_priv               (i_priv),
      .i_mret_illegal       (i_mret_illegal),
      .i_sret_illegal       (i_sret_illegal),
      .i_wfi_illegal        (i_wfi_illegal),
      .i_sfence_illegal     (i_sfence_illegal)
  );

  assign o_tail = tail;
  assign o_free = free;
  assign o_head = head;

  // Checks

  // Assertion support: the group allocated a cycle earlier, and the live-entry test of each
  // completion. Synthesis drops these registers with the assertions that read them.
  logic                         dispatch_pending_r;
  rob_id_t                      dispatch_base_r;
  logic    [COMPLETE_PORTS-1:0] complete_outside;
  logic    [  RENAME_WIDTH-1:0] dispatch_expected;
  logic    [  RENAME_WIDTH-1:0] dispatch_id_wrong;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dispatch_pending_r <= 1'b0;
      dispatch_base_r    <= '0;
    end else begin
      dispatch_pending_r <= alloc_fire;
      dispatch_base_r    <= tail;
    end
  end

  always_comb begin
    for (int p = 0; p < COMPLETE_PORTS; p++) begin
      complete_outside[p] = complete_all[p].valid &&
          (rob_distance(head, complete_all[p].rob_id) >= count);
    end
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      dispatch_expected[s] = count_t'(s) < dispatch_count;
      dispatch_id_wrong[s] = i_dispatch_slot_valid[s] &&
          (i_dispatch_uop[s].rob_id != rob_advance(dispatch_base_r, count_t'(s)));
    end
  end

  // Completion only of a live entry
  assert property (@(posedge clk) disable iff (!rst_n) complete_outside == '0)
  else $error("fl_rob: completion outside the live entries (ports %b)", complete_outside);

  // Dispatch exactly the group allocated a cycle earlier
  assert property (@(posedge clk) disable iff (!rst_n) !dispatch_pending_r ||
      (i_dispatch_valid && (i_dispatch_slot_valid == dispatch_expected) &&
       (dispatch_id_wrong == '0)))
  else $error("fl_rob: dispatch does not match the allocated group");

endmodule
