// Branch unit

module fl_bru
  import fl_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               i_valid,
    input  op_e                i_op,
    input  xlen_t              i_pc,
    input  xlen_t              i_pred_npc,
    input  logic               i_compressed,
    input  logic  [WORD_W-1:0] i_imm,
    input  xlen_t              i_rs1,
    input  xlen_t              i_rs2,
    output xlen_t              o_next_pc,
    output logic               o_mispredict,
    output xlen_t              o_link
);

  xlen_t offset;
  xlen_t taken_pc;
  xlen_t fall_pc;
  xlen_t jump_pc;
  logic taken_match;
  logic fall_match;
  logic jump_match;
  logic taken;
  xlen_t jump_expected;
  xlen_t carry_in;
  logic [XLEN-2:0] carry_out;

  // Extend the offset
  assign offset = sext_word(xlen_t'(i_imm));

  // Compare the PC-relative targets early
  // Both candidates depend only on the pipeline register, so their comparisons with the
  // predicted PC run beside the bypass and only the branch condition arrives late.
  assign taken_pc = i_pc + offset;
  assign fall_pc = i_pc + (i_compressed ? XLEN'(2) : XLEN'(4));
  assign taken_match = (taken_pc == i_pred_npc);
  assign fall_match = (fall_pc == i_pred_npc);

  // Check the register target without its carry chain
  // rs1 + offset equals the prediction exactly when each bit's carry-in, implied by the
  // operand and result bits, equals the carry-out the bit below must then produce. Bit 0
  // is cleared in the target, so the prediction must be even and its bit 0 is not compared.
  assign jump_pc = (i_rs1 + offset) & ~XLEN'(1);
  assign jump_expected = {i_pred_npc[XLEN-1:1], i_rs1[0] ^ offset[0]};
  assign carry_in = i_rs1 ^ offset ^ jump_expected;
  assign carry_out = (i_rs1[XLEN-2:0] & offset[XLEN-2:0]) |
      ((i_rs1[XLEN-2:0] ^ offset[XLEN-2:0]) & ~jump_expected[XLEN-2:0]);
  assign jump_match = !i_pred_npc[0] && (carry_in == {carry_out, 1'b0});

  // Resolve the condition
  always_comb begin
    unique case (i_op)
      OP_BEQ:  taken = (i_rs1 == i_rs2);
      OP_BNE:  taken = (i_rs1 != i_rs2);
      OP_BLT:  taken = ($signed(i_rs1) < $signed(i_rs2));
      OP_BGE:  taken = ($signed(i_rs1) >= $signed(i_rs2));
      OP_BLTU: taken = (i_rs1 < i_rs2);
      OP_BGEU: taken = (i_rs1 >= i_rs2);
      default: taken = 1'b1;
    endcase
  end

  // Pass AUIPC as correctly predicted, like every other instruction that is not a branch or jump
  always_comb begin
    if (i_op == OP_AUIPC) begin
      o_next_pc    = fall_pc;
      o_mispredict = 1'b0;
    end else if (i_op == OP_JALR) begin
      o_next_pc    = jump_pc;
      o_mispredict = !jump_match;
    end else if (taken) begin
      o_next_pc    = taken_pc;
      o_mispredict = !taken_match;
    end else begin
      o_next_pc    = fall_pc;
      o_mispredict = !fall_match;
    end
  end

  assign o_link = fall_pc;

  // Check operations and the fast compare
  assert property (@(posedge clk) disable iff (!rst_n) i_valid |-> i_op inside {OP_BEQ, OP_BNE,
      OP_BLT, OP_BGE, OP_BLTU, OP_BGEU, OP_JAL, OP_JALR, OP_AUIPC})
  else $error("branch unit given operation %s", i_op.name());
  assert property (@(posedge clk) disable iff (!rst_n)
      i_valid && i_op != OP_AUIPC |-> o_mispredict == (o_next_pc != i_pred_npc))
  else $error("branch unit mispredict flag disagrees with its target");

endmodule
