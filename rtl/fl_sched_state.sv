// Scheduler entry state

module fl_sched_state
  import fl_pkg::*;
#(
    parameter int SCHED_DEPTH = SCHED_DEPTH_DEFAULT,
    parameter int WRITE_PORTS = CLUSTER_GROUP_LIMIT,
    parameter int PORT_W      = $clog2(WRITE_PORTS)
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  sched_payload_t [        WRITE_PORTS-1:0]                  i_port_payload,
    input  logic           [        WRITE_PORTS-1:0]                  i_port_src1_ready,
    input  logic           [        WRITE_PORTS-1:0]                  i_port_src2_ready,
    input  logic           [        WRITE_PORTS-1:0]                  i_port_oldest_only,
    input  logic           [        WRITE_PORTS-1:0]                  i_port_match1,
    input  logic           [        WRITE_PORTS-1:0]                  i_port_match2,
    input  logic           [        SCHED_DEPTH-1:0]                  i_entry_place,
    input  logic           [        SCHED_DEPTH-1:0][     PORT_W-1:0] i_entry_port,
    input  logic           [        SCHED_DEPTH-1:0]                  i_entry_write,
    input  logic           [        SCHED_DEPTH-1:0]                  i_entry_match1,
    input  logic           [        SCHED_DEPTH-1:0]                  i_entry_match2,
    input  sched_payload_t [        SCHED_DEPTH-1:0]                  i_payload,
    output logic           [        SCHED_DEPTH-1:0]                  o_entry_valid,
    input  bmask_t                                                    i_kill_mask,
    output logic                                                      o_drop_all,
    output preg_t          [        SCHED_DEPTH-1:0]                  o_entry_src1,
    output preg_t          [        SCHED_DEPTH-1:0]                  o_entry_src2,
    output wakeup_t        [RESULTS_PER_CLUSTER-1:0]                  o_own_tag,
    output wakeup_t        [RESULTS_PER_CLUSTER-1:0]                  o_own_tag_r,
    output wakeup_t        [RESULTS_PER_CLUSTER-1:0]                  o_neighbor1,
    output wakeup_t        [RESULTS_PER_CLUSTER-1:0]                  o_neighbor2,
    output logic           [        SCHED_DEPTH-1:0][SCHED_DEPTH-1:0] o_older,
    output logic           [        SCHED_DEPTH-1:0]                  o_request_alu0,
    output logic           [        SCHED_DEPTH-1:0]                  o_request_alu1,
    output logic           [        SCHED_DEPTH-1:0]                  o_request_mem,
    output logic           [        SCHED_DEPTH-1:0]                  o_entry_src1_valid,
    output logic           [        SCHED_DEPTH-1:0]                  o_entry_src2_valid,
    output preg_t          [        SCHED_DEPTH-1:0]                  o_entry_prd,
    output logic           [        SCHED_DEPTH-1:0]                  o_entry_single,
    input  logic           [RESULTS_PER_CLUSTER-1:0][SCHED_DEPTH-1:0] i_pick,
    input  logic           [RESULTS_PER_CLUSTER-1:0]                  i_fire,
    input  logic           [RESULTS_PER_CLUSTER-1:0]                  i_src1_lane,
    input  logic           [RESULTS_PER_CLUSTER-1:0]                  i_src2_lane,
    input  preg_t          [          ALU_PORTS-1:0]                  i_pick_prd,
    input  logic           [          ALU_PORTS-1:0]                  i_pick_wake,
    output logic           [RESULTS_PER_CLUSTER-1:0][SCHED_DEPTH-1:0] o_issue_grant,
    output logic           [RESULTS_PER_CLUSTER-1:0]                  o_issued_live,
    input  sched_payload_t [RESULTS_PER_CLUSTER-1:0]                  i_issue_payload,
    output wakeup_t        [          ALU_PORTS-1:0]                  o_wakeup,
    input  wakeup_t        [RESULTS_PER_CLUSTER-1:0]                  i_wakeup_lane1,
    input  wakeup_t        [RESULTS_PER_CLUSTER-1:0]                  i_wakeup_lane2,
    input  wakeup_t                                                   i_load_wakeup,
    output issue_t         [RESULTS_PER_CLUSTER-1:0]                  o_issue,
    input  rob_id_t                                                   i_rob_head,
    input  logic                                                      i_mul_slot,
    input  logic                                                      i_div_busy,
    output logic                                                      o_div_issue,
    input  wakeup_t                                                   i_div_done,
    input  branch_bcast_t                                             i_branch,
    input  logic                                                      i_flush
);

  localparam int PORTS = RESULTS_PER_CLUSTER;
  localparam int PAIRS = SCHED_DEPTH * (SCHED_DEPTH - 1) / 2;
  localparam int MUL_DELAY = MUL_STAGES;

  // Port classes of an entry
  typedef struct packed {
    logic alu;
    logic alu0_only;
    logic mul;
    logic div;
    logic mem;
  } port_class_t;

  // Multiply on its way to the ALU 1 broadcast
  typedef struct packed {
    logic   reserve;
    logic   live;
    logic   rd_valid;
    preg_t  tag;
    bmask_t bmask;
  } mul_tag_t;

  typedef logic [SCHED_DEPTH-1:0] entry_vector_t;

  // AUIPC reads its PC on ALU 0 only
  function automatic port_class_t class_of(input uop_class_e cls, input op_e op);
    port_class_t port_class;
    port_class.alu = (cls == UC_ALU) && (op != OP_AUIPC);
    port_class.alu0_only = (cls == UC_BRANCH) || (cls == UC_JUMP) || (cls == UC_CSR) ||
        ((cls == UC_ALU) && (op == OP_AUIPC));
    port_class.mul = (cls == UC_MUL);
    port_class.div = (cls == UC_DIV);
    port_class.mem = (cls == UC_LOAD) || (cls == UC_STORE) || (cls == UC_AMO) || (cls == UC_LR) ||
        (cls == UC_SC) || (cls == UC_STDATA);
    return port_class;
  endfunction

  // A mask meets the decoded kill
  function automatic logic mask_hit(input bmask_t mask, input bmask_t kill_mask);
    return (mask & kill_mask) != '0;
  endfunction

  // Entry state
  entry_vector_t entry_valid_r;
  entry_vector_t entry_valid_nxt;
  entry_vector_t src1_ready_r;
  entry_vector_t src1_ready_nxt;
  entry_vector_t src2_ready_r;
  entry_vector_t src2_ready_nxt;
  entry_vector_t oldest_only_r;
  entry_vector_t oldest_only_nxt;
  port_class_t [SCHED_DEPTH-1:0] class_r;
  port_class_t [SCHED_DEPTH-1:0] class_nxt;
  logic [PAIRS-1:0] older_r;
  logic [PAIRS-1:0] older_nxt;
  entry_vector_t [SCHED_DEPTH-1:0] older;

  // Pipeline state
  wakeup_t [RESULTS_PER_CLUSTER-1:0] neighbor1_r;
  wakeup_t [RESULTS_PER_CLUSTER-1:0] neighbor2_r;
  wakeup_t [RESULTS_PER_CLUSTER-1:0] own_tag_r;
  mul_tag_t [MUL_DELAY-1:0] mul_tag_r;
  mul_tag_t [MUL_DELAY-1:0] mul_tag_nxt;
  entry_vector_t [PORTS-1:0] issue_grant_r;
  logic [PORTS-1:0] issue_src1_lane_r;
  logic [PORTS-1:0] issue_src2_lane_r;

  // Wakeup, kill and select
  wakeup_t [RESULTS_PER_CLUSTER-1:0] own_tag;
  logic drop_all;
  entry_vector_t entry_kill;
  entry_vector_t entry_eligible;
  entry_vector_t entry_rd_valid;
  entry_vector_t entry_mul;
  entry_vector_t entry_div;
  logic alu1_reserved;
  entry_vector_t [PORTS-1:0] grant;
  entry_vector_t issued;
  entry_vector_t [PORTS-1:0] issue_grant_nxt;
  bmask_t pick_mul_bmask;
  logic mul_live;

  // Issues that free an entry
  logic [PORTS-1:0] pick_live;
  logic [PORTS-1:0] issued_live;

  // Drop everything on a flush
  // Reset drops everything like a flush, so nothing is written or issued during reset.
  assign drop_all = i_flush || !rst_n;

  // Expand the age matrix
  always_comb begin
    int pair;
    pair  = 0;
    older = '0;
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      for (int j = i + 1; j < SCHED_DEPTH; j++) begin
        older[i][j] = older_r[pair];
        older[j][i] = !older_r[pair];
        pair++;
      end
    end
  end

  // Gather entry fields
  always_comb begin
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      o_entry_src1[i] = i_payload[i].psrc1;
      o_entry_src2[i] = i_payload[i].psrc2;
      o_entry_prd[i] = i_payload[i].prd;
      o_entry_src1_valid[i] = i_payload[i].src1_valid;
      o_entry_src2_valid[i] = i_payload[i].src2_valid;
      entry_rd_valid[i] = i_payload[i].rd_valid;
      o_entry_single[i] = i_payload[i].rd_valid && (class_r[i].alu || class_r[i].alu0_only);
      entry_mul[i] = class_r[i].mul;
      entry_div[i] = class_r[i].div;
    end
  end

  // Own tags in their broadcast cycle
  // The comparators take a pick's tag without the flush gate, because a flush drops every
  // entry anyway. A micro-op picked in the cycle of its kill still broadcasts its tag, and
  // only micro-ops that the same kill removes can name that register. A multiply or divide
  // result announced in the cycle of its kill broadcasts for the same reason, which keeps
  // the kill out of the wakeup-select loop.
  always_comb begin
    mul_live = mul_tag_r[MUL_DELAY-1].live && !drop_all;
    own_tag[PORT_ALU0].valid = i_pick_wake[PORT_ALU0];
    own_tag[PORT_ALU0].tag = i_pick_prd[PORT_ALU0];
    if (mul_live) begin
      own_tag[PORT_ALU1].valid = mul_tag_r[MUL_DELAY-1].rd_valid;
      own_tag[PORT_ALU1].tag   = mul_tag_r[MUL_DELAY-1].tag;
    end else if (i_div_done.valid) begin
      own_tag[PORT_ALU1] = i_div_done;
    end else begin
      own_tag[PORT_ALU1].valid = i_pick_wake[PORT_ALU1];
      own_tag[PORT_ALU1].tag   = i_pick_prd[PORT_ALU1];
    end
    own_tag[PORT_LOAD] = i_load_wakeup;
    for (int p = 0; p < ALU_PORTS; p++) begin
      o_wakeup[p] = own_tag[p];
      o_wakeup[p].valid = own_tag[p].valid && !drop_all;
    end
  end

  // Build the requests
  // The kill stays out of the requests, which keeps the mask check off the wakeup-select
  // loop. A killed micro-op can still be picked, and it is dropped on its way into RR.
  always_comb begin
    alu1_reserved = mul_tag_r[MUL_DELAY-1].reserve || i_div_done.valid;
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      entry_kill[i] = drop_all || mask_hit(i_payload[i].bmask, i_kill_mask);
      entry_eligible[i] = entry_valid_r[i] && src1_ready_r[i] && src2_ready_r[i] &&
          (!oldest_only_r[i] || i_payload[i].rob_id == i_rob_head);
      o_request_alu0[i] = entry_eligible[i] && (class_r[i].alu || class_r[i].alu0_only);
      o_request_alu1[i] = entry_eligible[i] && !alu1_reserved &&
          (class_r[i].alu || (class_r[i].mul && i_mul_slot) ||
           (class_r[i].div && i_mul_slot && !i_div_busy));
      o_request_mem[i] = entry_eligible[i] && class_r[i].mem;
    end
  end

  // Grant the fired picks and drop the killed ones on their way into RR
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      grant[p] = i_pick[p] & {SCHED_DEPTH{i_fire[p]}};
      issue_grant_nxt[p] = grant[p] & ~entry_kill;
      pick_live[p] = |(i_pick[p] & ~entry_kill);
      issued_live[p] = pick_live[p] && i_fire[p];
    end
    issued = grant[PORT_ALU0] | grant[PORT_ALU1] | grant[PORT_LOAD];
    pick_mul_bmask = '0;
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      pick_mul_bmask = pick_mul_bmask |
          (i_payload[i].bmask & {$bits(bmask_t) {i_pick[PORT_ALU1][i]}});
    end
    o_div_issue = |(grant[PORT_ALU1] & entry_div) && !drop_all;
  end

  // Delay multiply tags
  // A killed multiply keeps its ALU 1 slot, because the multiplier may still drive the write
  // port, but a divider result may then take the broadcast. This also holds for a multiply
  // picked in the cycle of its kill.
  always_comb begin
    mul_tag_nxt[0].reserve = |(grant[PORT_ALU1] & entry_mul) && !drop_all;
    mul_tag_nxt[0].live = |(issue_grant_nxt[PORT_ALU1] & entry_mul);
    mul_tag_nxt[0].rd_valid = |(grant[PORT_ALU1] & entry_rd_valid);
    mul_tag_nxt[0].tag = i_pick_prd[PORT_ALU1];
    mul_tag_nxt[0].bmask = bmask_cleared(pick_mul_bmask, i_branch);
    for (int d = 1; d < MUL_DELAY; d++) begin
      mul_tag_nxt[d] = mul_tag_r[d-1];
      mul_tag_nxt[d].live = mul_tag_r[d-1].live && !drop_all &&
          !mask_hit(mul_tag_r[d-1].bmask, i_kill_mask);
      mul_tag_nxt[d].bmask = bmask_cleared(mul_tag_r[d-1].bmask, i_branch);
    end
  end

  // Update the entries
  // An entry picked and killed in one cycle is freed once.
  always_comb begin
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      entry_valid_nxt[i] = (entry_valid_r[i] && !issued[i] && !entry_kill[i]) || i_entry_write[i];
      if (i_entry_place[i]) begin
        src1_ready_nxt[i] = i_port_src1_ready[i_entry_port[i]] ||
            !i_port_payload[i_entry_port[i]].src1_valid || i_port_match1[i_entry_port[i]];
        src2_ready_nxt[i] = i_port_src2_ready[i_entry_port[i]] ||
            !i_port_payload[i_entry_port[i]].src2_valid || i_port_match2[i_entry_port[i]];
        oldest_only_nxt[i] = i_port_oldest_only[i_entry_port[i]];
        class_nxt[i] =
            class_of(i_port_payload[i_entry_port[i]].cls, i_port_payload[i_entry_port[i]].op);
      end else begin
        src1_ready_nxt[i] = src1_ready_r[i] || i_entry_match1[i];
        src2_ready_nxt[i] = src2_ready_r[i] || i_entry_match2[i];
        oldest_only_nxt[i] = oldest_only_r[i];
        class_nxt[i] = class_r[i];
      end
    end
  end

  // Order new entries behind old ones and by write port
  always_comb begin
    int pair;
    pair = 0;
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      for (int j = i + 1; j < SCHED_DEPTH; j++) begin
        if (i_entry_place[i] && i_entry_place[j]) begin
          older_nxt[pair] = i_entry_port[i] < i_entry_port[j];
        end else if (i_entry_place[i]) begin
          older_nxt[pair] = 1'b0;
        end else if (i_entry_place[j]) begin
          older_nxt[pair] = 1'b1;
        end else begin
          older_nxt[pair] = older_r[pair];
        end
        pair++;
      end
    end
  end

  // Hand the payload to the cluster in RR
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      o_issue[p].valid = (|issue_grant_r[p]) && !drop_all &&
          !mask_hit(i_issue_payload[p].bmask, i_kill_mask);
      o_issue[p].cls = i_issue_payload[p].cls;
      o_issue[p].op = i_issue_payload[p].op;
      o_issue[p].mem_size = i_issue_payload[p].mem_size;
      o_issue[p].mem_unsigned = i_issue_payload[p].mem_unsigned;
      o_issue[p].swap = i_issue_payload[p].swap;
      o_issue[p].use_imm = i_issue_payload[p].use_imm;
      o_issue[p].imm = i_issue_payload[p].imm;
      o_issue[p].src1_valid = i_issue_payload[p].src1_valid;
      o_issue[p].psrc1 = i_issue_payload[p].psrc1;
      o_issue[p].src1_lane = issue_src1_lane_r[p];
      o_issue[p].src2_valid = i_issue_payload[p].src2_valid;
      o_issue[p].psrc2 = i_issue_payload[p].psrc2;
      o_issue[p].src2_lane = issue_src2_lane_r[p];
      o_issue[p].rd_valid = i_issue_payload[p].rd_valid;
      o_issue[p].prd = i_issue_payload[p].prd;
      o_issue[p].rob_id = i_issue_payload[p].rob_id;
      o_issue[p].bmask = bmask_cleared(i_issue_payload[p].bmask, i_branch);
      o_issue[p].ckpt = i_issue_payload[p].ckpt;
      o_issue[p].lq_id = i_issue_payload[p].lq_id;
      o_issue[p].sq_id = i_issue_payload[p].sq_id;
    end
  end

  // Control registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_r <= '0;
      older_r <= '0;
      neighbor1_r <= '0;
      neighbor2_r <= '0;
      own_tag_r <= '0;
      mul_tag_r <= '0;
      issue_grant_r <= '0;
      issue_src1_lane_r <= '0;
      issue_src2_lane_r <= '0;
    end else begin
      entry_valid_r <= entry_valid_nxt;
      older_r <= older_nxt;
      neighbor1_r <= i_flush ? '0 : i_wakeup_lane1;
      neighbor2_r <= i_flush ? '0 : i_wakeup_lane2;
      for (int p = 0; p < PORTS; p++) begin
        own_tag_r[p] <= own_tag[p];
        own_tag_r[p].valid <= own_tag[p].valid && !drop_all;
      end
      mul_tag_r <= mul_tag_nxt;
      issue_grant_r <= issue_grant_nxt;
      issue_src1_lane_r <= i_src1_lane;
      issue_src2_lane_r <= i_src2_lane;
    end
  end

  // Entry fields, meaningful only while the entry is valid
  always_ff @(posedge clk) begin
    src1_ready_r <= src1_ready_nxt;
    src2_ready_r <= src2_ready_nxt;
    oldest_only_r <= oldest_only_nxt;
    class_r <= class_nxt;
  end

  assign o_entry_valid = entry_valid_r;
  assign o_drop_all = drop_all;
  assign o_own_tag = own_tag;
  assign o_own_tag_r = own_tag_r;
  assign o_neighbor1 = neighbor1_r;
  assign o_neighbor2 = neighbor2_r;
  assign o_older = older;
  assign o_issue_grant = issue_grant_r;
  assign o_issued_live = issued_live;

  // Entries are neither lost nor issued twice
  for (genvar i = 0; i < SCHED_DEPTH; i++) begin : g_entry_check
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid_r[i] && src1_ready_r[i] && src2_ready_r[i] && !issued[i] && !entry_kill[i]
        |=> entry_valid_r[i] && src1_ready_r[i] && src2_ready_r[i])
    else $error("ready entry %0d lost", i);
    assert property (@(posedge clk) disable iff (!rst_n) issued[i] |-> entry_valid_r[i])
    else $error("entry %0d issued while empty", i);
    assert property (@(posedge clk) disable iff (!rst_n) issued[i] |=> !entry_valid_r[i])
    else $error("entry %0d kept after issue", i);
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {grant[PORT_ALU0][i], grant[PORT_ALU1][i], grant[PORT_LOAD][i]}
    ))
    else $error("entry %0d issued on two ports", i);
  end

  // Read lanes in RR
  for (genvar p = 0; p < PORTS; p++) begin : g_lane_check
    for (genvar q = p + 1; q < PORTS; q++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          !(o_issue[p].valid && o_issue[q].valid && o_issue[p].src1_valid && o_issue[q].src1_valid) ||
          o_issue[p].src1_lane != o_issue[q].src1_lane)
      else $error("first-operand lane booked twice");
      assert property (@(posedge clk) disable iff (!rst_n)
          !(o_issue[p].valid && o_issue[q].valid && o_issue[p].src2_valid && o_issue[q].src2_valid) ||
          o_issue[p].src2_lane != o_issue[q].src2_lane)
      else $error("second-operand lane booked twice");
    end
  end

  // ALU 1 write slot
  assert property (@(posedge clk) disable iff (!rst_n) !(mul_live && i_div_done.valid))
  else $error("divider done while a multiply holds the ALU 1 slot");
  assert property (@(posedge clk) disable iff (!rst_n) alu1_reserved |-> grant[PORT_ALU1] == '0)
  else $error("ALU 1 selected in a reserved cycle");
  assert property (@(posedge clk) disable iff (!rst_n) o_div_issue |-> i_mul_slot && !i_div_busy)
  else $error("divide issued without the divider");

endmodule
