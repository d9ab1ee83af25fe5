// Cluster scheduler

module fl_sched
  import fl_pkg::*;
#(
    parameter cluster_t CLUSTER_ID  = '0,
    parameter int       SCHED_DEPTH = SCHED_DEPTH_DEFAULT
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    i_dispatch_valid,
    input  logic          [       RENAME_WIDTH-1:0] i_dispatch_slot_valid,
    input  uop_t          [       RENAME_WIDTH-1:0] i_dispatch_uop,
    output logic          [      SCHED_COUNT_W-1:0] o_occupancy,
    output wakeup_t       [          ALU_PORTS-1:0] o_wakeup,
    input  wakeup_t       [RESULTS_PER_CLUSTER-1:0] i_wakeup_lane1,
    input  wakeup_t       [RESULTS_PER_CLUSTER-1:0] i_wakeup_lane2,
    input  wakeup_t                                 i_load_wakeup,
    output issue_t        [RESULTS_PER_CLUSTER-1:0] o_issue,
    input  rob_id_t                                 i_rob_head,
    input  logic                                    i_mul_slot,
    input  logic                                    i_div_busy,
    output logic                                    o_div_issue,
    input  wakeup_t                                 i_div_done,
    input  branch_bcast_t                           i_branch,
    input  logic                                    i_flush
);

  localparam int WRITE_PORTS = CLUSTER_GROUP_LIMIT;
  localparam int PORTS = RESULTS_PER_CLUSTER;
  localparam int PORT_W = $clog2(WRITE_PORTS);

  typedef logic [SCHED_DEPTH-1:0] entry_vector_t;

  // Entry state
  entry_vector_t entry_valid_r;
  entry_vector_t [SCHED_DEPTH-1:0] older;
  sched_payload_t [SCHED_DEPTH-1:0] payload_r;

  // Pipeline state
  wakeup_t [RESULTS_PER_CLUSTER-1:0] neighbor1_r;
  wakeup_t [RESULTS_PER_CLUSTER-1:0] neighbor2_r;
  wakeup_t [RESULTS_PER_CLUSTER-1:0] own_tag_r;
  entry_vector_t [PORTS-1:0] issue_grant_r;

  // Dispatch
  sched_payload_t [WRITE_PORTS-1:0] port_payload;
  preg_t [WRITE_PORTS-1:0] port_src1;
  preg_t [WRITE_PORTS-1:0] port_src2;
  logic [WRITE_PORTS-1:0] port_src1_ready;
  logic [WRITE_PORTS-1:0] port_src2_ready;
  logic [WRITE_PORTS-1:0] port_oldest_only;
  logic [WRITE_PORTS-1:0] port_match1;
  logic [WRITE_PORTS-1:0] port_match2;
  entry_vector_t entry_place;
  entry_vector_t entry_write;
  logic [SCHED_DEPTH-1:0][PORT_W-1:0] entry_port;

  // Wakeup, kill and select
  bmask_t kill_mask;
  logic drop_all;
  wakeup_t [RESULTS_PER_CLUSTER-1:0] own_tag;
  preg_t [SCHED_DEPTH-1:0] entry_src1;
  preg_t [SCHED_DEPTH-1:0] entry_src2;
  preg_t [SCHED_DEPTH-1:0] entry_prd;
  entry_vector_t entry_match1;
  entry_vector_t entry_match2;
  entry_vector_t entry_src1_valid;
  entry_vector_t entry_src2_valid;
  entry_vector_t entry_single;
  entry_vector_t request_alu0;
  entry_vector_t request_alu1;
  entry_vector_t request_mem;
  entry_vector_t [PORTS-1:0] pick;
  logic [PORTS-1:0] fire;
  logic [PORTS-1:0] grant_src1_lane;
  logic [PORTS-1:0] grant_src2_lane;
  preg_t [ALU_PORTS-1:0] pick_prd;
  logic [ALU_PORTS-1:0] pick_wake;
  sched_payload_t [PORTS-1:0] issue_payload;
  logic [PORTS-1:0] issued_live;

  // Take the micro-ops of this cluster and count the entries
  fl_sched_dispatch #(
      .CLUSTER_ID (CLUSTER_ID),
      .SCHED_DEPTH(SCHED_DEPTH),
      .WRITE_PORTS(WRITE_PORTS)
  ) u_dispatch (
      .clk                  (clk),
      .rst_n                (rst_n),
      .i_dispatch_valid     (i_dispatch_valid),
      .i_dispatch_slot_valid(i_dispatch_slot_valid),
      .i_dispatch_uop       (i_dispatch_uop),
      .i_drop_all           (drop_all),
      .i_entry_valid        (entry_valid_r),
      .i_payload            (payload_r),
      .i_kill               (i_branch.kill),
      .i_kill_id            (i_branch.kill_id),
      .i_issued_live        (issued_live),
      .o_occupancy          (o_occupancy),
      .o_kill_mask          (kill_mask),
      .o_port_payload       (port_payload),
      .o_port_src1          (port_src1),
      .o_port_src2          (port_src2),
      .o_port_src1_ready    (port_src1_ready),
      .o_port_src2_ready    (port_src2_ready),
      .o_port_oldest_only   (port_oldest_only),
      .o_entry_place        (entry_place),
      .o_entry_port         (entry_port),
      .o_entry_write        (entry_write)
  );

  // Hold the entry state, ages and requests
  fl_sched_state #(
      .SCHED_DEPTH(SCHED_DEPTH),
      .WRITE_PORTS(WRITE_PORTS)
  ) u_state (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_port_payload    (port_payload),
      .i_port_src1_ready (port_src1_ready),
      .i_port_src2_ready (port_src2_ready),
      .i_port_oldest_only(port_oldest_only),
      .i_port_match1     (port_match1),
      .i_port_match2     (port_match2),
      .i_entry_place     (entry_place),
      .i_entry_port      (entry_port),
      .i_entry_write     (entry_write),
      .i_entry_match1    (entry_match1),
      .i_entry_match2    (entry_match2),
      .i_payload         (payload_r),
      .o_entry_valid     (entry_valid_r),
      .i_kill_mask       (kill_mask),
      .o_drop_all        (drop_all),
      .o_entry_src1      (entry_src1),
      .o_entry_src2      (entry_src2),
      .o_own_tag         (own_tag),
      .o_own_tag_r       (own_tag_r),
      .o_neighbor1       (neighbor1_r),
      .o_neighbor2       (neighbor2_r),
      .o_older           (older),
      .o_request_alu0    (request_alu0),
      .o_request_alu1    (request_alu1),
      .o_request_mem     (request_mem),
      .o_entry_src1_valid(entry_src1_valid),
      .o_entry_src2_valid(entry_src2_valid),
      .o_entry_prd       (entry_prd),
      .o_entry_single    (entry_single),
      .i_pick            (pick),
      .i_fire            (fire),
      .i_src1_lane       (grant_src1_lane),
      .i_src2_lane       (grant_src2_lane),
      .i_pick_prd        (pick_prd),
      .i_pick_wake       (pick_wake),
      .o_issue_grant     (issue_grant_r),
      .o_issued_live     (issued_live),
      .i_issue_payload   (issue_payload),
      .o_wakeup          (o_wakeup),
      .i_wakeup_lane1    (i_wakeup_lane1),
      .i_wakeup_lane2    (i_wakeup_lane2),
      .i_load_wakeup     (i_load_wakeup),
      .o_issue           (o_issue),
      .i_rob_head        (i_rob_head),
      .i_mul_slot        (i_mul_slot),
      .i_div_busy        (i_div_busy),
      .o_div_issue       (o_div_issue),
      .i_div_done        (i_div_done),
      .i_branch          (i_branch),
      .i_flush           (i_flush)
  );

  // Compare the entries
  fl_wakeup #(
      .CLUSTER_ID(CLUSTER_ID),
      .ENTRIES   (SCHED_DEPTH)
  ) u_wakeup_entry (
      .clk     (clk),
      .rst_n   (rst_n),
      .i_src1  (entry_src1),
      .i_src2  (entry_src2),
      .i_own   (own_tag),
      .i_lane1 (neighbor1_r),
      .i_lane2 (neighbor2_r),
      .o_match1(entry_match1),
      .o_match2(entry_match2)
  );

  // Compare the micro-ops being written with the own tags of this cycle and the last
  // Rename registers the tags before its busy table, so it misses the tags broadcast while the
  // group was in R. The neighbors' tags of that cycle are already in neighbor1_r and neighbor2_r.
  fl_wakeup #(
      .CLUSTER_ID(CLUSTER_ID),
      .ENTRIES   (WRITE_PORTS),
      .OWN_SETS  (2)
  ) u_wakeup_dispatch (
      .clk     (clk),
      .rst_n   (rst_n),
      .i_src1  (port_src1),
      .i_src2  (port_src2),
      .i_own   ({own_tag_r, own_tag}),
      .i_lane1 (neighbor1_r),
      .i_lane2 (neighbor2_r),
      .o_match1(port_match1),
      .o_match2(port_match2)
  );

  // Pick the oldest requests
  fl_sched_select #(
      .SCHED_DEPTH(SCHED_DEPTH)
  ) u_select (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_older       (older),
      .i_request_alu0(request_alu0),
      .i_request_alu1(request_alu1),
      .i_request_mem (request_mem),
      .i_src1_valid  (entry_src1_valid),
      .i_src2_valid  (entry_src2_valid),
      .i_prd         (entry_prd),
      .i_single      (entry_single),
      .o_pick        (pick),
      .o_fire        (fire),
      .o_src1_lane   (grant_src1_lane),
      .o_src2_lane   (grant_src2_lane),
      .o_prd         (pick_prd),
      .o_wake        (pick_wake)
  );

  // Hold the payload
  fl_sched_payload #(
      .SCHED_DEPTH(SCHED_DEPTH),
      .WRITE_PORTS(WRITE_PORTS),
      .READ_PORTS (PORTS)
  ) u_payload (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_write       (entry_place),
      .i_write_port  (entry_port),
      .i_port_payload(port_payload),
      .i_clear       (i_branch.clear),
      .o_entry       (payload_r),
      .i_read_grant  (issue_grant_r),
      .o_read        (issue_payload)
  );

endmodule
