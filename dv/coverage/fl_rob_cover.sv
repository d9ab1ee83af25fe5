// Reorder buffer cover points

module fl_rob_cover
  import fl_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         i_dispatch_valid,
    input logic      [RENAME_WIDTH-1:0]                 i_dispatch_slot_valid,
    input uop_t      [RENAME_WIDTH-1:0]                 i_dispatch_uop,
    input complete_t [NUM_CLUSTERS-1:0][ALU_PORTS-1:0] i_complete_alu,
    input complete_t [NUM_CLUSTERS-1:0]                i_complete_mem,
    input rob_id_t                                      o_head,
    input logic                                         o_trap_valid,
    input logic                                         o_trap_irq,
    input logic                                         o_commit_sfence,
    input logic                                         i_store_drained,
    input logic                                         i_head_sent,
    input logic                                         i_irq_valid,
    input logic                                         i_wfi_wake,
    input branch_bcast_t                                i_branch,
    input logic                                         i_flush
);

  // Record which entries hold a fault
  logic [ROB_DEPTH-1:0] faulted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      faulted <= '0;
    end else begin
      if (i_dispatch_valid) begin
        for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
          if (i_dispatch_slot_valid[slot]) begin
            faulted[i_dispatch_uop[slot].rob_id.index] <= i_dispatch_uop[slot].exc_valid;
          end
        end
      end
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        for (int p = 0; p < ALU_PORTS; p++) begin
          if (i_complete_alu[c][p].valid && i_complete_alu[c][p].exc_valid) begin
            faulted[i_complete_alu[c][p].rob_id.index] <= 1'b1;
          end
        end
        if (i_complete_mem[c].valid && i_complete_mem[c].exc_valid) begin
          faulted[i_complete_mem[c].rob_id.index] <= 1'b1;
        end
      end
    end
  end

  // Distance of an entry behind the head
  function automatic int unsigned age(logic [ROB_IDX_W-1:0] index, rob_id_t head);
    return (index >= head.index) ? index - head.index : index + ROB_DEPTH - head.index;
  endfunction

  // Record which live entries hold an SFENCE.VMA. Entries that leave the head,
  // a kill or a flush removes are cleared, so that a stale bit never marks a
  // later head.
  logic [ROB_DEPTH-1:0] sfence;
  rob_id_t head_r;

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      sfence <= '0;
    end else begin
      if (i_dispatch_valid) begin
        for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
          if (i_dispatch_slot_valid[slot]) begin
            sfence[i_dispatch_uop[slot].rob_id.index] <= i_dispatch_uop[slot].op == OP_SFENCE_VMA;
          end
        end
      end
      if (o_head != head_r) sfence[head_r.index] <= 1'b0;
      if (i_branch.kill) begin
        for (int e = 0; e < ROB_DEPTH; e++) begin
          if (age(ROB_IDX_W'(e), o_head) > age(i_branch.rob_id.index, o_head)) sfence[e] <= 1'b0;
        end
      end
    end
  end

  // Remember an SFENCE.VMA that waited at the head for the store drain. The
  // commit outputs are registered, so the head has already moved past the
  // SFENCE.VMA when o_commit_sfence is seen, and it is compared with the head
  // of the cycle before.
  logic waited_valid;
  rob_id_t waited_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited_valid <= 1'b0;
      waited_head  <= '0;
      head_r       <= '0;
    end else begin
      head_r <= o_head;
      if (sfence[o_head.index] && !i_store_drained) begin
        waited_valid <= 1'b1;
        waited_head  <= o_head;
      end
    end
  end

  corner_interrupt_on_faulting_head :
  cover property (@(posedge clk) disable iff (!rst_n)
    o_trap_valid && o_trap_irq && faulted[o_head.index]);

  review_interrupt_after_atomic_sent :
  cover property (@(posedge clk) disable iff (!rst_n) i_irq_valid && i_head_sent);

  review_interrupt_at_woken_wfi :
  cover property (@(posedge clk) disable iff (!rst_n) i_irq_valid && i_wfi_wake);

  review_sfence_waits_for_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
    o_commit_sfence && waited_valid && waited_head == head_r);

endmodule

bind fl_rob fl_rob_cover u_rob_cover (.*);
