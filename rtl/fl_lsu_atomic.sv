// Atomic at the ROB head

module fl_lsu_atomic
  import fl_pkg::*;
  import fl_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Head micro-ops and faults from the pipes
    input pipe_op_t  [PIPES-1:0] i_atomic,
    input complete_t [PIPES-1:0] i_fault,

    // Store queue
    input  logic                  i_store_drained,
    input  xlen_t                 i_atomic_data,
    output logic                  o_sq_accept,
    output logic  [LSQ_IDX_W-1:0] o_sq_index,

    // Cache request on lane 0, its owner and the response
    output logic                       o_req_valid,
    output dc_req_t                    o_req,
    output tag_owner_t                 o_owner,
    input  logic                       i_lane_accept,
    input  owned_resp_t [DC_LANES-1:0] i_resp,
    output logic                       o_wait_stores,

    // ROB head
    input  rob_id_t i_rob_head,
    input  logic    i_head_closed,
    output logic    o_head_sent,

    // Result, and the fault of a head micro-op
    output atomic_result_t o_result,
    output complete_t      o_misc,
    input  logic           i_misc_taken,

    input logic i_flush
);

  typedef enum logic [1:0] {
    ATOMIC_IDLE,
    ATOMIC_WAIT,
    ATOMIC_SENT,
    ATOMIC_DONE
  } atomic_state_e;

  atomic_state_e atomic_state_r;
  pipe_op_t      atomic_r;
  xlen_t         atomic_value_r;
  logic          atomic_error_r;
  complete_t     misc_r;
  logic          atomic_respond;
  owned_resp_t   atomic_resp;

  // Build the atomic's request a cycle ahead, once the older stores are written
  // The SQ reads the atomic's data at the drain pointer, which reaches the atomic's entry at
  // least a cycle before the last older store is answered.
  dc_req_t       atomic_req_r;
  logic          atomic_req_valid_r;

  always_ff @(posedge clk) begin
    atomic_req_valid_r <= (atomic_state_r == ATOMIC_WAIT) && i_store_drained && !i_flush;
    atomic_req_r <= '0;
    atomic_req_r.op <= (atomic_r.cls == UC_LR) ? DC_LR : (atomic_r.cls == UC_SC) ? DC_SC : DC_AMO;
    atomic_req_r.paddr <= {atomic_r.footprint.dword[0], atomic_r.vaddr[2:0]};
    atomic_req_r.size <= atomic_r.size;
    atomic_req_r.mask <= atomic_r.footprint.lanes[0];
    atomic_req_r.data <= to_lanes(i_atomic_data, atomic_r.vaddr[2:0]);
    atomic_req_r.amo <= amo_of(atomic_r.op);
    if (!rst_n) begin
      atomic_req_valid_r <= 1'b0;
    end
  end

  // Offer the request and find its response
  // The registered request is offered without a second look at the drain. No store commits while
  // the atomic waits at the ROB head, so the older stores stay written, and the commit records,
  // which reach the LSU late, stay off the lanes.
  always_comb begin
    o_req_valid = (atomic_state_r == ATOMIC_WAIT) && atomic_req_valid_r && !i_head_closed;
    o_req = atomic_req_r;
    o_owner = '0;
    o_owner.store = atomic_r.cls != UC_LR;
    o_owner.atomic = 1'b1;
    o_owner.id = (atomic_r.cls == UC_LR) ? atomic_r.lq_id : atomic_r.sq_id;
    o_wait_stores = (atomic_state_r == ATOMIC_WAIT) && !i_store_drained;
    o_sq_accept = i_lane_accept && (atomic_r.cls != UC_LR);
    o_sq_index = atomic_r.sq_id.index;

    atomic_respond = 1'b0;
    atomic_resp = '0;
    for (int l = 0; l < DC_LANES; l++) begin
      if (i_resp[l].valid && i_resp[l].atomic) begin
        atomic_respond = 1'b1;
        atomic_resp = i_resp[l];
      end
    end
  end

  // Step the atomic
  always_ff @(posedge clk) begin
    for (int c = 0; c < PIPES; c++) begin
      if (i_fault[c].valid) begin
        misc_r <= i_fault[c];
      end
      if (i_atomic[c].valid) begin
        atomic_r <= i_atomic[c];
        atomic_state_r <= ATOMIC_WAIT;
      end
    end
    if (i_misc_taken) begin
      misc_r.valid <= 1'b0;
    end
    if (i_lane_accept) begin
      atomic_state_r <= ATOMIC_SENT;
    end
    if (atomic_respond && (atomic_state_r == ATOMIC_SENT)) begin
      atomic_state_r <= ATOMIC_DONE;
      atomic_error_r <= atomic_resp.error;
      atomic_value_r <= (atomic_r.cls == UC_SC) ? atomic_resp.data : load_extend(
          from_lanes(atomic_resp.data, atomic_r.vaddr[2:0]), atomic_r.size, 1'b0
      );
    end
    if (atomic_state_r == ATOMIC_DONE) begin
      atomic_state_r <= ATOMIC_IDLE;
    end
    if (!rst_n || i_flush) begin
      atomic_state_r <= ATOMIC_IDLE;
      misc_r.valid   <= 1'b0;
    end
  end

  assign o_misc = misc_r;

  // Keep the sent mark until the atomic leaves the ROB head
  logic head_sent_r;

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      head_sent_r <= 1'b0;
    end else if (i_lane_accept) begin
      head_sent_r <= 1'b1;
    end else if (atomic_r.rob_id != i_rob_head) begin
      head_sent_r <= 1'b0;
    end
  end

  assign o_head_sent = head_sent_r && (atomic_r.rob_id == i_rob_head);

  // Hand the result to the writeback
  always_comb begin
    o_result = '0;
    o_result.valid = atomic_state_r == ATOMIC_DONE;
    o_result.rob_id = atomic_r.rob_id;
    o_result.rd_valid = atomic_r.rd_valid;
    o_result.prd = atomic_r.prd;
    o_result.fault = atomic_error_r;
    o_result.cause = (atomic_r.cls == UC_LR) ? CAUSE_LOAD_ACCESS : CAUSE_STORE_ACCESS;
    o_result.tval = atomic_r.vaddr;
    o_result.value = atomic_value_r;
  end

  // Check the atomic order
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {i_fault[0].valid, i_fault[1].valid, i_fault[2].valid, i_fault[3].valid}
  ))
  else $error("lsu: two head micro-ops fault in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n)
      (|{i_atomic[0].valid, i_atomic[1].valid, i_atomic[2].valid, i_atomic[3].valid}) |->
      atomic_state_r == ATOMIC_IDLE)
  else $error("lsu: second atomic while one is in flight");
  assert property (@(posedge clk) disable iff (!rst_n) misc_r.valid && !i_misc_taken |=> misc_r.valid)
  else $error("lsu: head completion lost");
  assert property (@(posedge clk) disable iff (!rst_n) o_req_valid |-> i_store_drained)
  else $error("lsu: atomic offered while an older store is not written");

endmodule
