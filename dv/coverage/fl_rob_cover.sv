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
    input logic                                         i_wfi_wake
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

  // Remember a head that waited for the store drain
  logic waited_valid;
  rob_id_t waited_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited_valid <= 1'b0;
      waited_head  <= '0;
    end else if (!i_store_drained) begin
      waited_valid <= 1'b1;
      waited_head  <= o_head;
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
    o_commit_sfence && waited_valid && waited_head == o_head);

endmodule

bind fl_rob fl_rob_cover u_rob_cover (.*);
