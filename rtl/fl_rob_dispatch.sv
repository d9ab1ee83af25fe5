// Reorder buffer dispatch routing

module fl_rob_dispatch
  import fl_pkg::*;
#(
    localparam int BANK_W = $clog2(ROB_BANKS),
    localparam int ROW_W  = ROB_IDX_W - BANK_W
) (
    input  logic                                 i_fire,
    input  logic   [   ROB_IDX_W-1:0]            i_base,
    input  count_t                               i_count,
    input  logic   [RENAME_WIDTH-1:0]            i_slot_valid,
    input  uop_t   [RENAME_WIDTH-1:0]            i_uop,
    output logic   [   ROB_BANKS-1:0]            o_write_valid,
    output logic   [   ROB_BANKS-1:0][ROW_W-1:0] o_write_row,
    output uop_t   [   ROB_BANKS-1:0]            o_write_uop,
    output logic   [   ROB_BANKS-1:0]            o_write_trap,
    output cause_t [   ROB_BANKS-1:0]            o_write_cause
);

  typedef logic [BANK_W-1:0] bank_t;

  // Route each dispatch slot to its bank
  always_comb begin
    for (int b = 0; b < ROB_BANKS; b++) begin
      bank_t slot;
      slot = bank_t'(b) - i_base[BANK_W-1:0];
      o_write_valid[b] = i_fire && (count_t'(slot) < i_count) && i_slot_valid[slot];
      o_write_row[b] = rob_bank_row(i_base, bank_t'(b));

      // Keep only the fields that the status and payload banks store. The hierarchy is kept in
      // synthesis, so a field left in would be routed to every bank and dropped only behind the
      // port.
      o_write_uop[b] = '0;
      o_write_uop[b].pc = i_uop[slot].pc;
      o_write_uop[b].word = i_uop[slot].word;
      o_write_uop[b].compressed = i_uop[slot].compressed;
      o_write_uop[b].cls = i_uop[slot].cls;
      o_write_uop[b].op = i_uop[slot].op;
      o_write_uop[b].src1_valid = i_uop[slot].src1_valid;
      o_write_uop[b].src2_valid = i_uop[slot].src2_valid;
      o_write_uop[b].imm[CSR_ADDR_W+:AREG_W] = i_uop[slot].imm[CSR_ADDR_W+:AREG_W];
      o_write_uop[b].rd_valid = i_uop[slot].rd_valid;
      o_write_uop[b].rd = i_uop[slot].rd;
      o_write_uop[b].first = i_uop[slot].first;
      o_write_uop[b].last = i_uop[slot].last;
      o_write_uop[b].must_be_oldest = i_uop[slot].must_be_oldest;
      o_write_uop[b].cluster = i_uop[slot].cluster;
      o_write_uop[b].prd = i_uop[slot].prd;
      o_write_uop[b].old_prd = i_uop[slot].old_prd;

      // Mark decode exceptions, ECALL and EBREAK as traps
      o_write_trap[b] = i_uop[slot].exc_valid || (i_uop[slot].op == OP_ECALL) ||
          (i_uop[slot].op == OP_EBREAK);
      if (i_uop[slot].exc_valid) begin
        o_write_cause[b] = i_uop[slot].exc_cause;
      end else if (i_uop[slot].op == OP_EBREAK) begin
        o_write_cause[b] = CAUSE_BREAKPOINT;
      end else begin
        o_write_cause[b] = CAUSE_ECALL_M;
      end
    end
  end

endmodule
