// Multiplier and divider shared by a cluster pair

module fl_muldiv
  import fl_pkg::*;
#(
    parameter int PAIR = 0
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  muldiv_req_t    [1:0] i_req,
    output muldiv_result_t [1:0] o_result,
    output logic           [1:0] o_mul_slot,
    input  logic           [1:0] i_div_issue,
    output logic                 o_div_busy,
    output wakeup_t        [1:0] o_div_done,
    input  branch_bcast_t        i_branch,
    input  logic                 i_flush
);

  logic slot_r;
  logic [1:0] is_mul;
  logic [1:0] is_div;
  muldiv_req_t mul_req;
  muldiv_req_t div_req;
  muldiv_result_t mul_result;
  muldiv_result_t div_result;
  logic mul_owner;
  logic div_owner;
  logic div_done;
  wakeup_t div_done_tag;

  // Alternate the pair's cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_r <= 1'b0;
    end else begin
      slot_r <= !slot_r;
    end
  end

  assign o_mul_slot = {slot_r, !slot_r};

  // Steer each request to its unit
  for (genvar k = 0; k < 2; k++) begin : g_classify
    assign is_mul[k] = i_req[k].valid && (i_req[k].op inside {OP_MUL, OP_MULH, OP_MULHSU, OP_MULHU, OP_MULW});
    assign is_div[k] = i_req[k].valid && !is_mul[k];
  end

  always_comb begin
    mul_req = is_mul[1] ? i_req[1] : i_req[0];
    mul_req.valid = |is_mul;
    div_req = is_div[1] ? i_req[1] : i_req[0];
    div_req.valid = |is_div;
  end

  fl_mul u_mul (
      .clk     (clk),
      .rst_n   (rst_n),
      .i_req   (mul_req),
      .i_owner (is_mul[1]),
      .o_result(mul_result),
      .o_owner (mul_owner),
      .i_branch(i_branch),
      .i_flush (i_flush)
  );

  fl_div u_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_req      (div_req),
      .i_owner    (is_div[1]),
      .i_issue    (|i_div_issue),
      .i_owner_mul(is_mul),
      .o_busy     (o_div_busy),
      .o_done     (div_done),
      .o_owner    (div_owner),
      .o_done_tag (div_done_tag),
      .o_result   (div_result),
      .i_branch   (i_branch),
      .i_flush    (i_flush)
  );

  // Return each result to its own cluster's ALU 1
  for (genvar k = 0; k < 2; k++) begin : g_return
    assign o_result[k] = (mul_result.valid && (mul_owner == k[0])) ? mul_result
                       : (div_result.valid && (div_owner == k[0])) ? div_result : '0;
    assign o_div_done[k] = (div_done && (div_owner == k[0])) ? div_done_tag : '0;
  end

  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(is_mul))
  else $error("fl_muldiv %0d: two multiplies in one cycle", PAIR);

  assert property (@(posedge clk) disable iff (!rst_n) is_mul[0] |-> o_mul_slot[0])
  else $error("fl_muldiv %0d: multiply of cluster 0 off its slot", PAIR);

  assert property (@(posedge clk) disable iff (!rst_n) is_mul[1] |-> o_mul_slot[1])
  else $error("fl_muldiv %0d: multiply of cluster 1 off its slot", PAIR);

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(i_div_issue))
  else $error("fl_muldiv %0d: two divides issued in one cycle", PAIR);

  assert property (@(posedge clk) disable iff (!rst_n) !(mul_result.valid && div_result.valid && mul_owner == div_owner))
  else $error("fl_muldiv %0d: multiply and divide results collide", PAIR);

endmodule
