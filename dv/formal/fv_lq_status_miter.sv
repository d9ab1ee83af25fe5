// Load queue status miter

module fv_lq_status_miter
  import fl_pkg::*;
  import fl_lsu_pkg::*;
  import fv_pkg::*;
#(
    parameter  int DEPTH = 16,
    localparam int IDX_W = LSQ_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // Status ports, shared by both copies
    input lq_id_t                                      i_head,
    input logic          [       DEPTH-1:0]            i_live,
    input logic          [       DEPTH-1:0]            i_allocate,
    input logic          [       DEPTH-1:0]            i_lr_written,
    input logic          [       DEPTH-1:0]            i_lr,
    input logic          [       DEPTH-1:0]            i_head_match,
    input lq_update_t    [       PIPES-1:0]            i_update,
    input logic          [       PIPES-1:0]            i_late_lost,
    input logic          [       PIPES-1:0][IDX_W-1:0] i_late_index,
    input accept_t       [    DC_LANES-1:0]            i_accepted,
    input owned_resp_t   [    DC_LANES-1:0]            i_resp,
    input logic          [    DC_LANES-1:0]            i_resp_kept,
    input logic          [       DEPTH-1:0]            i_mark,
    input logic                                        i_retry_taken,
    input logic                                        i_store_event,
    input logic                                        i_hold_active,
    input logic                                        i_fault_taken,
    input logic          [       IDX_W-1:0]            i_fault_index,
    input logic          [NUM_CLUSTERS-1:0]            i_sent_valid,
    input logic          [NUM_CLUSTERS-1:0][IDX_W-1:0] i_sent_index,
    input logic                                        i_replay_taken,
    input branch_bcast_t                               i_branch,
    input logic                                        i_flush,

    output logic                    o_legal,
    output logic [MITER_CHECKS-1:0] o_hold
);

  // Outputs of one copy
  typedef struct packed {
    logic retry_valid;
    logic [IDX_W-1:0] retry_index;
    cause_t fault_cause;
    logic fault_replay;
    logic [NUM_CLUSTERS-1:0] sent_replay;
    logic replay_valid;
    logic [IDX_W-1:0] replay_index;
    logic [DEPTH-1:0] passed;
    logic [DEPTH-1:0] fault;
    logic [DEPTH-1:0] fault_second;
    logic [DEPTH-1:0][HALVES-1:0] need;
    logic [DEPTH-1:0][HALVES-1:0] sent;
    logic [DEPTH-1:0][HALVES-1:0] got;
    logic [DEPTH-1:0] done;
  } status_out_t;

  status_out_t gold;
  status_out_t gate;

  // Original and faulty copies
  fv_lq_status_gold #(
      .DEPTH(DEPTH)
  ) u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_head        (i_head),
      .i_live        (i_live),
      .i_allocate    (i_allocate),
      .i_lr_written  (i_lr_written),
      .i_lr          (i_lr),
      .i_head_match  (i_head_match),
      .i_update      (i_update),
      .i_late_lost   (i_late_lost),
      .i_late_index  (i_late_index),
      .i_accepted    (i_accepted),
      .i_resp        (i_resp),
      .i_resp_kept   (i_resp_kept),
      .i_mark        (i_mark),
      .o_retry_valid (gold.retry_valid),
      .o_retry_index (gold.retry_index),
      .i_retry_taken (i_retry_taken),
      .i_store_event (i_store_event),
      .i_hold_active (i_hold_active),
      .i_fault_taken (i_fault_taken),
      .i_fault_index (i_fault_index),
      .o_fault_cause (gold.fault_cause),
      .o_fault_replay(gold.fault_replay),
      .i_sent_valid  (i_sent_valid),
      .i_sent_index  (i_sent_index),
      .o_sent_replay (gold.sent_replay),
      .o_replay_valid(gold.replay_valid),
      .o_replay_index(gold.replay_index),
      .i_replay_taken(i_replay_taken),
      .o_passed      (gold.passed),
      .o_fault       (gold.fault),
      .o_fault_second(gold.fault_second),
      .o_need        (gold.need),
      .o_sent        (gold.sent),
      .o_got         (gold.got),
      .o_done        (gold.done),
      .i_branch      (i_branch),
      .i_flush       (i_flush)
  );

  fv_lq_status_gate #(
      .DEPTH(DEPTH)
  ) u_gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_head        (i_head),
      .i_live        (i_live),
      .i_allocate    (i_allocate),
      .i_lr_written  (i_lr_written),
      .i_lr          (i_lr),
      .i_head_match  (i_head_match),
      .i_update      (i_update),
      .i_late_lost   (i_late_lost),
      .i_late_index  (i_late_index),
      .i_accepted    (i_accepted),
      .i_resp        (i_resp),
      .i_resp_kept   (i_resp_kept),
      .i_mark        (i_mark),
      .o_retry_valid (gate.retry_valid),
      .o_retry_index (gate.retry_index),
      .i_retry_taken (i_retry_taken),
      .i_store_event (i_store_event),
      .i_hold_active (i_hold_active),
      .i_fault_taken (i_fault_taken),
      .i_fault_index (i_fault_index),
      .o_fault_cause (gate.fault_cause),
      .o_fault_replay(gate.fault_replay),
      .i_sent_valid  (i_sent_valid),
      .i_sent_index  (i_sent_index),
      .o_sent_replay (gate.sent_replay),
      .o_replay_valid(gate.replay_valid),
      .o_replay_index(gate.replay_index),
      .i_replay_taken(i_replay_taken),
      .o_passed      (gate.passed),
      .o_fault       (gate.fault),
      .o_fault_second(gate.fault_second),
      .o_need        (gate.need),
      .o_sent        (gate.sent),
      .o_got         (gate.got),
      .o_done        (gate.done),
      .i_branch      (i_branch),
      .i_flush       (i_flush)
  );

  // Track the LR writes and marks of each entry since its allocation
  logic [DEPTH-1:0] lr_held_r;
  logic [DEPTH-1:0] marked_r;

  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (i_lr_written[e]) begin
        lr_held_r[e] <= 1'b1;
      end
      if (i_mark[e]) begin
        marked_r[e] <= 1'b1;
      end
      if (i_allocate[e]) begin
        lr_held_r[e] <= 1'b0;
        marked_r[e]  <= 1'b0;
      end
    end
    if (!rst_n) begin
      lr_held_r <= '0;
      marked_r  <= '0;
    end
  end

  function automatic logic in_range(logic [IDX_W-1:0] index);
    return int'(index) < DEPTH;
  endfunction

  // Keep an LR entry free of marks, as the order checks do
  // Every valid index also names an entry, which matters at a depth below the index range.
  logic [DC_LANES-1:0] resp_load;

  always_comb begin
    o_legal = 1'b1;
    for (int e = 0; e < DEPTH; e++) begin
      if (!i_allocate[e] && (lr_held_r[e] || i_lr_written[e]) && (marked_r[e] || i_mark[e])) begin
        o_legal = 1'b0;
      end
    end
    for (int p = 0; p < PIPES; p++) begin
      if (i_update[p].staged && !in_range(i_update[p].index)) begin
        o_legal = 1'b0;
      end
      if (i_late_lost[p] && !in_range(i_late_index[p])) begin
        o_legal = 1'b0;
      end
    end
    for (int l = 0; l < DC_LANES; l++) begin
      if (i_accepted[l].valid && !in_range(i_accepted[l].id.index)) begin
        o_legal = 1'b0;
      end
      resp_load[l] = i_resp[l].valid && !i_resp[l].store && !i_resp[l].atomic;
      if (resp_load[l] && !in_range(i_resp[l].index)) begin
        o_legal = 1'b0;
      end
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (i_sent_valid[c] && !in_range(i_sent_index[c])) begin
        o_legal = 1'b0;
      end
    end
    if (i_fault_taken && !in_range(i_fault_index)) begin
      o_legal = 1'b0;
    end
  end

  // Compare the two copies
  // The faulty flag may differ only on an entry whose sent flag is clear or came from an LR write.
  logic outputs_ok;
  logic state_ok;
  logic flag_ok;
  logic shadow_ok;

  status_out_t gold_seen;
  status_out_t gate_seen;

  always_comb begin
    // Leave out the reads of an index past the depth, and the cause of an entry that holds no
    // fault, which is never reset or read
    gold_seen = gold;
    gate_seen = gate;
    if (!in_range(i_fault_index) || !gold.fault[i_fault_index]) begin
      gold_seen.fault_cause = '0;
      gate_seen.fault_cause = '0;
    end
    if (!in_range(i_fault_index)) begin
      gold_seen.fault_replay = 1'b0;
      gate_seen.fault_replay = 1'b0;
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (!in_range(i_sent_index[c])) begin
        gold_seen.sent_replay[c] = 1'b0;
        gate_seen.sent_replay[c] = 1'b0;
      end
    end
    outputs_ok = gold_seen == gate_seen;

    state_ok = (u_gold.retry_r == u_gate.retry_r) && (u_gold.wait_store_r == u_gate.wait_store_r) &&
        (u_gold.hold_r == u_gate.hold_r) && (u_gold.passed_r == u_gate.passed_r) &&
        (u_gold.fault_r == u_gate.fault_r) && (u_gold.fault_second_r == u_gate.fault_second_r) &&
        (u_gold.need_r == u_gate.need_r) &&
        (u_gold.sent_r == u_gate.sent_r) && (u_gold.got_r == u_gate.got_r) &&
        (u_gold.done_r == u_gate.done_r) && (u_gold.sent_done_r == u_gate.sent_done_r) &&
        (u_gold.replay_r == u_gate.replay_r) && (u_gold.resp_load_r == u_gate.resp_load_r) &&
        (u_gold.resp_index_r == u_gate.resp_index_r) && (u_gold.resp_half_r == u_gate.resp_half_r) &&
        (u_gold.resp_forwarded_r == u_gate.resp_forwarded_r) &&
        (u_gold.resp_error_r == u_gate.resp_error_r) &&
        (u_gold.resp_faulted_r == u_gate.resp_faulted_r) &&
        (u_gold.retry_index_r == u_gate.retry_index_r) &&
        (u_gold.retry_valid_r == u_gate.retry_valid_r);

    flag_ok = 1'b1;
    shadow_ok = u_gold.replay_r == marked_r;
    for (int e = 0; e < DEPTH; e++) begin
      if ((u_gold.replay_sent_r[e] != u_gate.replay_sent_r[e]) && u_gold.sent_done_r[e] &&
          !lr_held_r[e]) begin
        flag_ok = 1'b0;
      end
      if (u_gold.fault_r[e] && (u_gold.cause_r[e] != u_gate.cause_r[e])) begin
        state_ok = 1'b0;
      end
      if (lr_held_r[e] && marked_r[e]) begin
        shadow_ok = 1'b0;
      end
    end

    o_hold[MITER_OUTPUTS] = outputs_ok;
    o_hold[MITER_STATE] = state_ok;
    o_hold[MITER_FLAG] = flag_ok;
    o_hold[MITER_SHADOW] = shadow_ok;
  end

endmodule
