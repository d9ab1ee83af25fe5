// Load-store pipe

module fl_lsu_pipe
  import fl_pkg::*;
  import fl_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Micro-op from the cluster or from a queue (A)
    input  pipe_op_t i_op,
    input  mem_ctx_t i_mem_ctx,
    output logic     o_tlb_req_valid,
    output tlb_req_t o_tlb_req,
    output pipe_op_t o_stdata,

    // Translation and store-queue search (T)
    input  tlb_resp_t  i_tlb_resp,
    output probe_t     o_probe,
    output sq_update_t o_sq_update,

    // Forwarding and cache request (S)
    input  forward_t   i_forward,
    output lq_update_t o_lq_update,
    output logic       o_req_valid,
    output logic       o_req_half,
    output lq_id_t     o_req_id,
    output dc_req_t    o_req,
    output probe_t     o_store_check,
    output pipe_op_t   o_atomic,
    output complete_t  o_fault,

    input branch_bcast_t i_branch,
    input logic          i_flush
);

  function automatic logic load_like(uop_class_e cls);
    return cls inside {UC_LOAD, UC_LR};
  endfunction

  // A kill removes a load from its LQ position and a store from its SQ position
  function automatic logic removed(pipe_op_t op, branch_bcast_t branch, logic flush);
    return load_like(op.cls) ? load_removed(op.lq_id, branch, flush) :
        store_removed(op.sq_id, branch, flush);
  endfunction

  function automatic logic footprint_complete(footprint_t footprint);
    return footprint.have[0] && (footprint.have[1] || !footprint.split);
  endfunction

  // Address generation follow-up (A)

  pipe_op_t a_op;
  logic     a_live;
  logic     a_misaligned;
  logic     a_lookup;
  logic     a_second;

  always_comb begin
    a_op = i_op;
    if (!i_op.from_queue) begin
      a_op.footprint = access_footprint(i_op.vaddr, i_op.size);
    end
    a_live = i_op.valid && !removed(i_op, i_branch, i_flush);
    a_misaligned = (i_op.cls inside {UC_AMO, UC_LR, UC_SC}) &&
        ((i_op.vaddr[2:0] & size_offset_mask(i_op.size)) != '0);
    a_second = a_op.footprint.have[0];
    a_lookup = a_live && (i_op.cls != UC_STDATA) && !a_misaligned && !i_op.hold &&
        !footprint_complete(a_op.footprint);
  end

  // Look up the first doubleword, or the second of an access that crosses a page
  always_comb begin
    o_tlb_req_valid = a_lookup && rst_n;
    o_tlb_req.vaddr = a_second ? {i_op.vaddr[XLEN-1:3] + 1'b1, 3'b000} : i_op.vaddr;
    unique case (i_op.cls)
      UC_LOAD, UC_LR: o_tlb_req.access = ACCESS_LOAD;
      UC_AMO: o_tlb_req.access = ACCESS_AMO;
      default: o_tlb_req.access = ACCESS_STORE;
    endcase
    o_tlb_req.priv = i_mem_ctx.priv;
    o_tlb_req.sum = i_mem_ctx.sum;
    o_tlb_req.mxr = i_mem_ctx.mxr;
    o_tlb_req.satp_mode = i_mem_ctx.satp_mode;
    o_tlb_req.asid = i_mem_ctx.asid;
    o_tlb_req.root_ppn = i_mem_ctx.root_ppn;
  end

  // Hand store data of an AMO or SC to the LSU
  always_comb begin
    o_stdata = i_op;
    o_stdata.valid = a_live && (i_op.cls == UC_STDATA);
  end

  pipe_op_t t_op_r;
  logic     t_lookup_r;
  logic     t_second_r;
  logic     t_misaligned_r;

  always_ff @(posedge clk) begin
    t_op_r <= a_op;
    t_op_r.valid <= a_live && (i_op.cls != UC_STDATA);
    t_lookup_r <= a_lookup;
    t_second_r <= a_second;
    t_misaligned_r <= a_misaligned;
    if (!rst_n) begin
      t_op_r.valid <= 1'b0;
    end
  end

  // Translate and search (T)

  logic t_live;
  footprint_t t_footprint;
  pass_e t_pass;
  cause_t t_cause;
  xlen_t t_data;
  xlen_t t_vaddr;
  dword_t t_dword;

  always_comb begin
    t_live = t_op_r.valid && !removed(t_op_r, i_branch, i_flush);
    t_footprint = t_op_r.footprint;
    t_dword = i_tlb_resp.paddr[PADDR_W-1:3];
    t_pass = PASS_DONE;
    t_cause = '0;

    // Fill in the translated doublewords
    if (t_lookup_r && !t_second_r) begin
      t_footprint.have[0]  = 1'b1;
      t_footprint.dword[0] = t_dword;
      if (!t_op_r.footprint.page_cross) begin
        t_footprint.have[1]  = 1'b1;
        t_footprint.dword[1] = {t_dword[DWORD_W-1:PAGE_DWORD_W], t_dword[PAGE_DWORD_W-1:0] + 1'b1};
      end
    end else if (t_lookup_r) begin
      t_footprint.have[1]  = 1'b1;
      t_footprint.dword[1] = t_dword;
    end

    // Decide the outcome of the pass
    if (t_misaligned_r) begin
      t_pass  = PASS_FAULT;
      t_cause = (t_op_r.cls == UC_LR) ? CAUSE_LOAD_MISALIGNED : CAUSE_STORE_MISALIGNED;
    end else if (t_op_r.hold) begin
      t_pass = PASS_HOLD;
    end else if (t_lookup_r && i_tlb_resp.miss) begin
      t_pass = PASS_RETRY;
      t_footprint = t_op_r.footprint;
    end else if (t_lookup_r && i_tlb_resp.page_fault) begin
      t_pass  = PASS_FAULT;
      t_cause = load_like(t_op_r.cls) ? CAUSE_LOAD_PAGE : CAUSE_STORE_PAGE;
    end else if (t_lookup_r && i_tlb_resp.access_fault) begin
      t_pass  = PASS_FAULT;
      t_cause = load_like(t_op_r.cls) ? CAUSE_LOAD_ACCESS : CAUSE_STORE_ACCESS;
    end else if (!footprint_complete(t_footprint)) begin
      t_pass = PASS_RETRY;
    end

    t_data  = t_op_r.from_queue ? t_op_r.data : to_lanes(t_op_r.data, t_op_r.vaddr[2:0]);

    // Report a fault of the second part at its first byte
    // The faulting entry never passes again, so its address field carries the tval from here on.
    t_vaddr = t_op_r.vaddr;
    if ((t_pass == PASS_FAULT) && t_lookup_r && t_second_r) begin
      t_vaddr = {t_op_r.vaddr[XLEN-1:3] + 1'b1, 3'b000};
    end

    // Search older stores for a load
    // The search leaves out the kill and flush of this cycle, which would reach its pick. A
    // removed load never enters S, so its pick is unused.
    o_probe = '0;
    o_probe.valid = t_op_r.valid && (t_op_r.cls == UC_LOAD) && (t_pass == PASS_DONE);
    o_probe.bound = t_op_r.sq_id;
    o_probe.footprint = t_footprint;

    // Write a store's address and data
    o_sq_update = '0;
    o_sq_update.valid = t_live && !load_like(t_op_r.cls);
    o_sq_update.index = t_op_r.sq_id.index;
    o_sq_update.pass = t_pass;
    o_sq_update.cause = t_cause;
    o_sq_update.atomic = t_op_r.cls != UC_STORE;
    o_sq_update.footprint = t_footprint;
    o_sq_update.vaddr = t_vaddr;
    o_sq_update.data = t_data;
    o_sq_update.cls = t_op_r.cls;
    o_sq_update.op = t_op_r.op;
    o_sq_update.rob_id = t_op_r.rob_id;
    o_sq_update.rd_valid = t_op_r.rd_valid;
    o_sq_update.prd = t_op_r.prd;
    o_sq_update.bound = t_op_r.lq_id;
  end

  pipe_op_t s_op_r;
  pass_e s_pass_r;
  cause_t s_cause_r;

  always_ff @(posedge clk) begin
    s_op_r <= t_op_r;
    s_op_r.valid <= t_live;
    s_op_r.footprint <= t_footprint;
    s_op_r.data <= t_data;
    s_op_r.vaddr <= t_vaddr;
    s_pass_r <= t_pass;
    s_cause_r <= t_cause;
    if (!rst_n) begin
      s_op_r.valid <= 1'b0;
    end
  end

  // Forward and request (S)

  logic s_live;
  lanes_t forward_lanes;
  lane_data_t forward_data;
  logic blocked;
  logic [HALVES-1:0] need;

  // Take the bytes of the youngest older store that overlaps
  always_comb begin
    forward_lanes = i_forward.lanes;
    for (int b = 0; b < DC_BYTES; b++) begin
      forward_data[b] = forward_lanes[b] ? i_forward.data[b] : 8'h00;
    end
    blocked = i_forward.wait_store;
    need[0] = |(s_op_r.footprint.lanes[0] & ~forward_lanes);
    need[1] = s_op_r.footprint.split && (|(s_op_r.footprint.lanes[1] & ~forward_lanes));
  end

  // Report the pass to the load queue
  always_comb begin
    s_live = s_op_r.valid && !removed(s_op_r, i_branch, i_flush);

    o_lq_update = '0;
    o_lq_update.valid = s_live && load_like(s_op_r.cls);
    o_lq_update.staged = s_op_r.valid && load_like(s_op_r.cls);
    o_lq_update.index = s_op_r.lq_id.index;
    o_lq_update.pass = s_pass_r;
    o_lq_update.cause = s_cause_r;
    o_lq_update.footprint = s_op_r.footprint;
    o_lq_update.vaddr = s_op_r.vaddr;
    o_lq_update.forward_lanes = forward_lanes;
    o_lq_update.forward_data = forward_data;
    o_lq_update.need = need;
    o_lq_update.rob_id = s_op_r.rob_id;
    o_lq_update.rd_valid = s_op_r.rd_valid;
    o_lq_update.prd = s_op_r.prd;
    o_lq_update.size = s_op_r.size;
    o_lq_update.is_unsigned = s_op_r.is_unsigned;
    if ((s_op_r.cls == UC_LOAD) && (s_pass_r == PASS_DONE) && blocked) begin
      o_lq_update.pass = PASS_WAIT_STORE;
    end

    // Send the first half that needs cache bytes
    // The request leaves out the kill and flush of this cycle, which are on a late path. The
    // tag pool drops the response of a request taken for a removed load, and the LSU drops its
    // accept.
    o_req_valid = s_op_r.valid && (s_op_r.cls == UC_LOAD) && (s_pass_r == PASS_DONE) && !blocked &&
        (|need);
    o_req_half = !need[0];
    o_req_id = s_op_r.lq_id;
    o_req = '0;
    o_req.op = DC_LOAD;
    o_req.paddr = {s_op_r.footprint.dword[o_req_half], o_req_half ? 3'b000 : s_op_r.vaddr[2:0]};
    o_req.size = s_op_r.size;
    o_req.mask = s_op_r.footprint.lanes[o_req_half];
    o_req.amo = AMO_SWAP;

    // Check younger loads against a store address
    // The check leaves out the kill and flush of this cycle, which are on a late path. A
    // removed store marks only a younger load, which the same kill or flush removes.
    o_store_check = '0;
    o_store_check.valid = s_op_r.valid && !load_like(s_op_r.cls) && (s_pass_r == PASS_DONE);
    o_store_check.bound = s_op_r.lq_id;
    o_store_check.footprint = s_op_r.footprint;

    // Hand atomics to the head logic
    o_atomic = s_op_r;
    o_atomic.valid = s_live && (s_op_r.cls inside {UC_AMO, UC_LR, UC_SC}) && (s_pass_r == PASS_DONE);

    o_fault = '0;
    o_fault.valid = s_live && (s_op_r.cls inside {UC_AMO, UC_LR, UC_SC}) &&
        (s_pass_r == PASS_FAULT);
    o_fault.rob_id = s_op_r.rob_id;
    o_fault.exc_valid = 1'b1;
    o_fault.exc_cause = s_cause_r;
    o_fault.tval = s_op_r.vaddr;
  end

  // Check the stage contents
  assert property (@(posedge clk) disable iff (!rst_n)
      o_req_valid |-> (o_req.mask & forward_lanes) != o_req.mask)
  else $error("lsu pipe: request for bytes that were all forwarded");
  assert property (@(posedge clk) disable iff (!rst_n) o_tlb_req_valid |-> i_op.cls != UC_STDATA)
  else $error("lsu pipe: lookup for store data");

endmodule
