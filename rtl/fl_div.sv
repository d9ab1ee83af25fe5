// Iterative radix-2 divider

module fl_div
  import fl_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  muldiv_req_t          i_req,
    input  logic                 i_owner,
    input  logic                 i_issue,
    input  logic           [1:0] i_owner_mul,
    output logic                 o_busy,
    output logic                 o_done,
    output logic                 o_owner,
    output wakeup_t              o_done_tag,
    output muldiv_result_t       o_result,
    input  branch_bcast_t        i_branch,
    input  logic                 i_flush
);

  localparam int STEP_W = $clog2(XLEN + 1);

  typedef enum logic [2:0] {
    DIV_IDLE,
    DIV_WAIT,
    DIV_RUN,
    DIV_DONE,
    DIV_WRITE1,
    DIV_WRITE2
  } div_state_e;

  div_state_e state_r;
  div_state_e state_nxt;
  logic [1:0] arrive_r;
  logic owner_r;
  op_e op_r;
  logic rd_valid_r;
  preg_t prd_r;
  rob_id_t rob_id_r;
  bmask_t bmask_r;
  logic word_r;
  logic quotient_negative_r;
  logic remainder_negative_r;
  logic divide_by_zero_r;
  xlen_t dividend_r;
  xlen_t divisor_r;
  xlen_t quotient_r;
  xlen_t remainder_r;
  logic [STEP_W-1:0] steps_r;

  bmask_t kill_mask_r;
  logic load;
  logic start;
  logic is_div_op;
  logic killed;
  logic mask_killed;
  logic word_op;
  logic signed_op;
  xlen_t dividend;
  xlen_t divisor;
  logic dividend_negative;
  logic divisor_negative;
  xlen_t dividend_magnitude;
  xlen_t divisor_magnitude;
  logic [XLEN:0] trial;
  xlen_t quotient_final;
  xlen_t remainder_final;
  xlen_t value;

  assign is_div_op = i_req.op inside {OP_DIV, OP_DIVU, OP_REM, OP_REMU, OP_DIVW, OP_DIVUW, OP_REMW, OP_REMUW};
  assign start = i_req.valid && is_div_op && (state_r == DIV_WAIT) && !i_flush;

  // Load the operands in every waiting cycle
  // The request valid carries the cluster's kill, so only the state waits for it. The
  // loads of the waiting cycles before the request arrives are overwritten or unused.
  assign load = (state_r == DIV_WAIT);

  // Stop a killed division one cycle after its kill
  // The kill is registered as a mask, so it stays off the done announcement and the state.
  // A division killed in the cycle it is announced still broadcasts its tag, which only
  // micro-ops of the same kill can name, and its result is never written. The announcement
  // also leaves out the flush, to keep it off the scheduler's select. A flush drops every
  // scheduler entry and sends the divider idle, so a tag announced in its cycle is unused.
  assign mask_killed = (bmask_r & kill_mask_r) != '0;
  assign killed = i_flush || mask_killed;

  // Prepare the operands
  always_comb begin
    word_op = i_req.op inside {OP_DIVW, OP_DIVUW, OP_REMW, OP_REMUW};
    signed_op = i_req.op inside {OP_DIV, OP_REM, OP_DIVW, OP_REMW};
    dividend = word_op ? (signed_op ? sext_word(i_req.rs1_value) : zext_word(i_req.rs1_value)) :
        i_req.rs1_value;
    divisor = word_op ? (signed_op ? sext_word(i_req.rs2_value) : zext_word(i_req.rs2_value)) :
        i_req.rs2_value;
    dividend_negative = signed_op && dividend[XLEN-1];
    divisor_negative = signed_op && divisor[XLEN-1];
    dividend_magnitude = dividend_negative ? -dividend : dividend;
    divisor_magnitude = divisor_negative ? -divisor : divisor;
  end

  // Shift and subtract one bit per cycle. Signed overflow needs no special
  // case, because the magnitude of the most negative dividend is 2^63.
  assign trial = {remainder_r, quotient_r[XLEN-1]} - {1'b0, divisor_r};

  // Restore the signs
  always_comb begin
    quotient_final  = quotient_negative_r ? -quotient_r : quotient_r;
    remainder_final = remainder_negative_r ? -remainder_r : remainder_r;
    if (divide_by_zero_r) begin
      quotient_final  = '1;
      remainder_final = dividend_r;
    end
    value = op_r inside {OP_REM, OP_REMU, OP_REMW, OP_REMUW} ? remainder_final : quotient_final;
    if (word_r) begin
      value = sext_word(value);
    end
  end

  // Sequence the division
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      DIV_IDLE: if (i_issue) state_nxt = DIV_WAIT;
      DIV_WAIT: begin
        if (start) begin
          state_nxt = DIV_RUN;
        end else if (arrive_r == 2'b00) begin
          state_nxt = DIV_IDLE;
        end
      end
      DIV_RUN: if (steps_r == '0) state_nxt = DIV_DONE;
      DIV_DONE: if (!i_owner_mul[owner_r]) state_nxt = DIV_WRITE1;
      DIV_WRITE1: state_nxt = DIV_WRITE2;
      DIV_WRITE2: state_nxt = DIV_IDLE;
      default: state_nxt = DIV_IDLE;
    endcase
    if (state_r != DIV_IDLE && state_r != DIV_WAIT && killed) begin
      state_nxt = DIV_IDLE;
    end
    if (i_flush) begin
      state_nxt = DIV_IDLE;
    end
  end

  // Control state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r     <= DIV_IDLE;
      arrive_r    <= '0;
      bmask_r     <= '0;
      owner_r     <= 1'b0;
      kill_mask_r <= '0;
    end else begin
      state_r     <= state_nxt;
      kill_mask_r <= i_branch.kill ? bmask_t'(1) << i_branch.kill_id : '0;
      arrive_r    <= {arrive_r[0], i_issue} & {2{!i_flush}};
      if (load) begin
        owner_r <= i_owner;
        bmask_r <= bmask_cleared(i_req.bmask, i_branch);
      end else begin
        bmask_r <= bmask_cleared(bmask_r, i_branch);
      end
    end
  end

  // Datapath state
  always_ff @(posedge clk) begin
    if (load) begin
      op_r <= i_req.op;
      rd_valid_r <= i_req.rd_valid;
      prd_r <= i_req.prd;
      rob_id_r <= i_req.rob_id;
      word_r <= word_op;
      quotient_negative_r <= dividend_negative ^ divisor_negative;
      remainder_negative_r <= dividend_negative;
      divide_by_zero_r <= (divisor == '0);
      dividend_r <= dividend;
      divisor_r <= divisor_magnitude;
      quotient_r <= dividend_magnitude;
      remainder_r <= '0;
      steps_r <= STEP_W'(XLEN);
    end else if (state_r == DIV_RUN && steps_r != '0) begin
      quotient_r <= {quotient_r[XLEN-2:0], !trial[XLEN]};
      remainder_r <= trial[XLEN] ? {remainder_r[XLEN-2:0], quotient_r[XLEN-1]} : trial[XLEN-1:0];
      steps_r <= steps_r - 1'b1;
    end
  end

  assign o_busy  = (state_r != DIV_IDLE);
  assign o_done  = (state_r == DIV_DONE) && !i_owner_mul[owner_r] && !mask_killed;
  assign o_owner = owner_r;

  always_comb begin
    o_done_tag = '0;
    o_done_tag.valid = o_done;
    o_done_tag.tag = prd_r;
    o_result = '0;
    o_result.valid = (state_r == DIV_WRITE2) && !killed;
    o_result.rd_valid = rd_valid_r;
    o_result.prd = prd_r;
    o_result.rob_id = rob_id_r;
    o_result.value = value;
  end

  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) i_issue |-> state_r == DIV_IDLE)
  else $error("fl_div: divide issued while busy");

  assert property (@(posedge clk) disable iff (!rst_n)
      i_req.valid && is_div_op |-> state_r == DIV_WAIT)
  else $error("fl_div: divide arrived without a reservation");

  // Decode turns a divide to x0 into a no-op, so every done tag is real
  assert property (@(posedge clk) disable iff (!rst_n) start |-> i_req.rd_valid)
  else $error("fl_div: divide without a destination");

endmodule
