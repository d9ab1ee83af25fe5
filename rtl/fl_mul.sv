// Three-stage 64x64 multiplier

module fl_mul
  import fl_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  muldiv_req_t          i_req,
    input  logic                 i_owner,
    output muldiv_result_t       o_result,
    output write_dest_t          o_result_dest,
    output logic                 o_owner,
    output logic           [1:0] o_broadcast_owner,
    input  branch_bcast_t        i_branch,
    input  logic                 i_flush
);

  localparam int BLOCK_W = 16;
  localparam int BLOCKS = XLEN / BLOCK_W;
  localparam int PRODUCT_W = 2 * XLEN;

  typedef logic [2*BLOCK_W-1:0] block_product_t;
  typedef logic [PRODUCT_W-1:0] product_t;

  // Stage control carried along the pipe
  typedef struct packed {
    logic valid;
    logic owner;
    op_e op;
    logic rd_valid;
    preg_t prd;
    rob_id_t rob_id;
    bmask_t bmask;
    logic a_negative;
    logic b_negative;
    xlen_t a;
    xlen_t b;
  } stage_t;

  stage_t operand_r;
  stage_t operand_nxt;
  stage_t stage1_r;
  stage_t stage2_r;
  block_product_t [BLOCKS-1:0][BLOCKS-1:0] partial_nxt;
  block_product_t [BLOCKS-1:0][BLOCKS-1:0] partial_r;
  product_t sum_nxt;
  product_t sum_r;

  // Select operands and their signs
  always_comb begin
    logic word_op;
    logic a_signed;
    logic b_signed;
    word_op = (i_req.op == OP_MULW);
    a_signed = (i_req.op == OP_MULH) || (i_req.op == OP_MULHSU);
    b_signed = (i_req.op == OP_MULH);
    operand_nxt = '0;
    operand_nxt.valid = i_req.valid && !bmask_killed(i_req.bmask, i_branch, i_flush);
    operand_nxt.owner = i_owner;
    operand_nxt.op = i_req.op;
    operand_nxt.rd_valid = i_req.rd_valid;
    operand_nxt.prd = i_req.prd;
    operand_nxt.rob_id = i_req.rob_id;
    operand_nxt.bmask = bmask_cleared(i_req.bmask, i_branch);
    operand_nxt.a = word_op ? zext_word(i_req.rs1_value) : i_req.rs1_value;
    operand_nxt.b = word_op ? zext_word(i_req.rs2_value) : i_req.rs2_value;
    operand_nxt.a_negative = a_signed && i_req.rs1_value[XLEN-1];
    operand_nxt.b_negative = b_signed && i_req.rs2_value[XLEN-1];
  end

  // Form the unsigned 16x16 partial products from the registered operands
  for (genvar row = 0; row < BLOCKS; row++) begin : g_row
    for (genvar column = 0; column < BLOCKS; column++) begin : g_column
      assign partial_nxt[row][column] =
          operand_r.a[row*BLOCK_W+:BLOCK_W] * operand_r.b[column*BLOCK_W+:BLOCK_W];
    end
  end

  // Name the cluster whose multiply broadcasts its tag now
  // That multiply left EX one cycle ago, and its scheduler holds the ALU 1 tag for it unless
  // it was killed. The scheduler ignores a kill in the broadcast cycle itself, and so does
  // this owner, because outside a flush the divider must see the slot exactly as the
  // scheduler uses it. The flush is left out to keep it off the divider's announcement and the
  // scheduler's select, and it drops every pick of its cycle anyway.
  always_comb begin
    o_broadcast_owner = '0;
    if (operand_r.valid) begin
      o_broadcast_owner[operand_r.owner] = 1'b1;
    end
  end

  // Reduce the partial products to the unsigned product
  always_comb begin
    sum_nxt = '0;
    for (int row = 0; row < BLOCKS; row++) begin
      for (int column = 0; column < BLOCKS; column++) begin
        sum_nxt = sum_nxt + (product_t'(partial_r[row][column]) << ((row + column) * BLOCK_W));
      end
    end
  end

  // Correct the sign and select the half
  always_comb begin
    xlen_t high;
    high = sum_r[PRODUCT_W-1:XLEN];
    if (stage2_r.a_negative) begin
      high = high - stage2_r.b;
    end
    if (stage2_r.b_negative) begin
      high = high - stage2_r.a;
    end
    o_result = '0;
    o_result.valid = stage2_r.valid && !bmask_killed(stage2_r.bmask, i_branch, i_flush);
    o_result.rd_valid = stage2_r.rd_valid;
    o_result.prd = stage2_r.prd;
    o_result.rob_id = stage2_r.rob_id;
    unique case (stage2_r.op)
      OP_MULW: o_result.value = sext_word(sum_r[XLEN-1:0]);
      OP_MULH, OP_MULHSU, OP_MULHU: o_result.value = high;
      default: o_result.value = sum_r[XLEN-1:0];
    endcase
  end

  // Name the destination without the kill of its cycle
  assign o_result_dest.valid = stage2_r.valid && stage2_r.rd_valid;
  assign o_result_dest.prd = stage2_r.prd;

  assign o_owner = stage2_r.owner;

  // Pipeline registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_r <= '0;
      stage1_r  <= '0;
      stage2_r  <= '0;
    end else begin
      operand_r <= operand_nxt;
      stage1_r <= operand_r;
      stage1_r.bmask <= bmask_cleared(operand_r.bmask, i_branch);
      stage1_r.valid <= operand_r.valid && !bmask_killed(operand_r.bmask, i_branch, i_flush);
      stage2_r <= stage1_r;
      stage2_r.bmask <= bmask_cleared(stage1_r.bmask, i_branch);
      stage2_r.valid <= stage1_r.valid && !bmask_killed(stage1_r.bmask, i_branch, i_flush);
    end
  end

  // Products carry no control state
  always_ff @(posedge clk) begin
    partial_r <= partial_nxt;
    sum_r <= sum_nxt;
  end

endmodule
