// Scheduler select and read lanes

module fl_sched_select
  import fl_pkg::*;
#(
    parameter int SCHED_DEPTH = SCHED_DEPTH_DEFAULT
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic  [        SCHED_DEPTH-1:0][SCHED_DEPTH-1:0] i_older,
    input  logic  [        SCHED_DEPTH-1:0]                  i_request_alu0,
    input  logic  [        SCHED_DEPTH-1:0]                  i_request_alu1,
    input  logic  [        SCHED_DEPTH-1:0]                  i_request_mem,
    input  logic  [        SCHED_DEPTH-1:0]                  i_src1_valid,
    input  logic  [        SCHED_DEPTH-1:0]                  i_src2_valid,
    input  preg_t [        SCHED_DEPTH-1:0]                  i_prd,
    input  logic  [        SCHED_DEPTH-1:0]                  i_single,
    output logic  [RESULTS_PER_CLUSTER-1:0][SCHED_DEPTH-1:0] o_pick,
    output logic  [RESULTS_PER_CLUSTER-1:0]                  o_fire,
    output logic  [RESULTS_PER_CLUSTER-1:0]                  o_src1_lane,
    output logic  [RESULTS_PER_CLUSTER-1:0]                  o_src2_lane,
    output preg_t [          ALU_PORTS-1:0]                  o_prd,
    output logic  [          ALU_PORTS-1:0]                  o_wake
);

  localparam int PORTS = RESULTS_PER_CLUSTER;

  // ALU candidates, found side by side
  localparam int CAND_OLDEST0 = 0;
  localparam int CAND_OLDEST1 = 1;
  localparam int CAND_SECOND = 2;
  localparam int CANDS = 3;

  typedef logic [SCHED_DEPTH-1:0] entry_vector_t;

  // Whether a vector holds at least one and at least two set bits
  function automatic logic [1:0] count_to_two(input entry_vector_t bits);
    entry_vector_t one;
    entry_vector_t two;
    one = bits;
    two = '0;
    for (int span = 1; span < SCHED_DEPTH; span = span * 2) begin
      for (int i = 0; i + span < SCHED_DEPTH; i = i + 2 * span) begin
        two[i] = two[i] | two[i+span] | (one[i] & one[i+span]);
        one[i] = one[i] | one[i+span];
      end
    end
    return {two[0], one[0]};
  endfunction

  entry_vector_t [SCHED_DEPTH-1:0] older_than;
  entry_vector_t request_any;
  entry_vector_t blocked_alu0;
  entry_vector_t blocked_alu1;
  entry_vector_t blocked_any;
  entry_vector_t blocked_twice;
  entry_vector_t blocked_mem;
  entry_vector_t mem_pick;
  entry_vector_t [CANDS-1:0] cand;
  logic [CANDS-1:0] cand_valid;
  logic [CANDS-1:0] cand_need1;
  logic [CANDS-1:0] cand_need2;
  logic [CANDS-1:0] cand_after_mem;
  logic [CANDS-1:0] cand_wake;
  preg_t [CANDS-1:0] cand_prd;
  logic first_both;
  logic first_alu1_only;
  logic second_alu0_only;
  logic alu0_second;
  logic alu1_second;
  logic alu1_older;
  logic [PORTS-1:0] port_valid;
  logic [PORTS-1:0] need1;
  logic [PORTS-1:0] need2;
  logic [PORTS-1:0] after_mem;
  logic [PORTS-1:0][PORTS-1:0] port_older;
  logic [PORTS-1:0] youngest;
  logic [ALU_PORTS-1:0] port_wake;
  logic withdraw;

  // Count the older requests of every entry
  always_comb begin
    request_any = i_request_alu0 | i_request_alu1;
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      for (int j = 0; j < SCHED_DEPTH; j++) begin
        older_than[i][j] = i_older[j][i];
      end
      blocked_alu0[i] = |(i_request_alu0 & older_than[i]);
      blocked_alu1[i] = |(i_request_alu1 & older_than[i]);
      blocked_mem[i] = |(i_request_mem & older_than[i]);
      {blocked_twice[i], blocked_any[i]} = count_to_two(request_any & older_than[i]);
    end
  end

  // Pick the oldest request of each ALU, the second oldest of both, and the oldest memory request
  always_comb begin
    cand[CAND_OLDEST0] = i_request_alu0 & ~blocked_alu0;
    cand[CAND_OLDEST1] = i_request_alu1 & ~blocked_alu1;
    cand[CAND_SECOND] = request_any & blocked_any & ~blocked_twice;
    mem_pick = i_request_mem & ~blocked_mem;
  end

  // Read each candidate beside the pick decision
  always_comb begin
    for (int c = 0; c < CANDS; c++) begin
      cand_valid[c] = |cand[c];
      cand_need1[c] = |(cand[c] & i_src1_valid);
      cand_need2[c] = |(cand[c] & i_src2_valid);
      cand_after_mem[c] = |(cand[c] & blocked_mem);
      cand_wake[c] = |(cand[c] & i_single);
      cand_prd[c] = '0;
      for (int i = 0; i < SCHED_DEPTH; i++) begin
        cand_prd[c] = cand_prd[c] | (i_prd[i] & {$bits(preg_t) {cand[c][i]}});
      end
    end
  end

  // Put the pair on the ALUs
  // When the oldest request runs on both ALUs, the second oldest takes the ALU that fits it
  // and the oldest takes the other, preferring ALU 0. Otherwise the oldest request runs on
  // its only ALU and the other ALU takes its own oldest request, which equals the oldest
  // request that fits it after the first pick.
  always_comb begin
    first_both = |(cand[CAND_OLDEST0] & cand[CAND_OLDEST1]);
    first_alu1_only = |(cand[CAND_OLDEST1] & ~blocked_alu0 & ~i_request_alu0);
    second_alu0_only = |(cand[CAND_SECOND] & i_request_alu0 & ~i_request_alu1);
    alu0_second = first_both && second_alu0_only;
    alu1_second = first_both && !second_alu0_only;
    alu1_older = alu0_second || first_alu1_only;

    o_pick[PORT_ALU0] = alu0_second ? cand[CAND_SECOND] : cand[CAND_OLDEST0];
    port_valid[PORT_ALU0] = alu0_second ? cand_valid[CAND_SECOND] : cand_valid[CAND_OLDEST0];
    need1[PORT_ALU0] = alu0_second ? cand_need1[CAND_SECOND] : cand_need1[CAND_OLDEST0];
    need2[PORT_ALU0] = alu0_second ? cand_need2[CAND_SECOND] : cand_need2[CAND_OLDEST0];
    after_mem[PORT_ALU0] = alu0_second ? cand_after_mem[CAND_SECOND] : cand_after_mem[CAND_OLDEST0];
    port_wake[PORT_ALU0] = alu0_second ? cand_wake[CAND_SECOND] : cand_wake[CAND_OLDEST0];
    o_prd[PORT_ALU0] = alu0_second ? cand_prd[CAND_SECOND] : cand_prd[CAND_OLDEST0];

    o_pick[PORT_ALU1] = alu1_second ? cand[CAND_SECOND] : cand[CAND_OLDEST1];
    port_valid[PORT_ALU1] = alu1_second ? cand_valid[CAND_SECOND] : cand_valid[CAND_OLDEST1];
    need1[PORT_ALU1] = alu1_second ? cand_need1[CAND_SECOND] : cand_need1[CAND_OLDEST1];
    need2[PORT_ALU1] = alu1_second ? cand_need2[CAND_SECOND] : cand_need2[CAND_OLDEST1];
    after_mem[PORT_ALU1] = alu1_second ? cand_after_mem[CAND_SECOND] : cand_after_mem[CAND_OLDEST1];
    port_wake[PORT_ALU1] = alu1_second ? cand_wake[CAND_SECOND] : cand_wake[CAND_OLDEST1];
    o_prd[PORT_ALU1] = alu1_second ? cand_prd[CAND_SECOND] : cand_prd[CAND_OLDEST1];

    o_pick[PORT_LOAD] = mem_pick;
    port_valid[PORT_LOAD] = |mem_pick;
    need1[PORT_LOAD] = |(mem_pick & i_src1_valid);
    need2[PORT_LOAD] = |(mem_pick & i_src2_valid);
    after_mem[PORT_LOAD] = 1'b0;
  end

  // Order the three picks by age
  always_comb begin
    port_older = '0;
    port_older[PORT_ALU0][PORT_ALU1] = !alu1_older;
    port_older[PORT_ALU1][PORT_ALU0] = alu1_older;
    for (int p = 0; p < ALU_PORTS; p++) begin
      port_older[PORT_LOAD][p] = after_mem[p];
      port_older[p][PORT_LOAD] = !after_mem[p];
    end
    for (int p = 0; p < PORTS; p++) begin
      youngest[p] = 1'b1;
      for (int q = 0; q < PORTS; q++) begin
        if (q != p) begin
          youngest[p] &= port_older[q][p];
        end
      end
    end
  end

  // Withdraw the youngest when three picks need one operand pair
  always_comb begin
    withdraw = (&port_valid) && ((&need1) || (&need2));
    for (int p = 0; p < PORTS; p++) begin
      o_fire[p] = port_valid[p] && !(withdraw && youngest[p]);
    end
    for (int p = 0; p < ALU_PORTS; p++) begin
      o_wake[p] = o_fire[p] && port_wake[p];
    end
  end

  // Give lanes in age order
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      o_src1_lane[p] = 1'b0;
      o_src2_lane[p] = 1'b0;
      for (int q = 0; q < PORTS; q++) begin
        if (q != p) begin
          o_src1_lane[p] |= o_fire[q] && need1[q] && port_older[q][p];
          o_src2_lane[p] |= o_fire[q] && need2[q] && port_older[q][p];
        end
      end
      o_src1_lane[p] &= o_fire[p] && need1[p];
      o_src2_lane[p] &= o_fire[p] && need2[p];
    end
  end

  // Requests that a port passed over, for the checks below
  entry_vector_t [PORTS-1:0] passed_over;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < SCHED_DEPTH; i++) begin
        passed_over[p][i] = (o_pick[p] == '0) || (|(i_older[i] & o_pick[p]));
      end
    end
    passed_over[PORT_ALU0] &= i_request_alu0 & ~o_pick[PORT_ALU0] & ~o_pick[PORT_ALU1];
    passed_over[PORT_ALU1] &= i_request_alu1 & ~o_pick[PORT_ALU0] & ~o_pick[PORT_ALU1];
    passed_over[PORT_LOAD] &= i_request_mem & ~o_pick[PORT_LOAD];
  end

  // Picks are one-hot, distinct and on a port that runs them
  for (genvar p = 0; p < PORTS; p++) begin : g_port_check
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(o_pick[p]))
    else $error("port %0d picks more than one entry", p);
    assert property (@(posedge clk) disable iff (!rst_n) passed_over[p] == '0)
    else $error("port %0d passed over an older request", p);
    for (genvar q = p + 1; q < PORTS; q++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n) (o_pick[p] & o_pick[q]) == '0)
      else $error("ports %0d and %0d pick one entry", p, q);
      assert property (@(posedge clk) disable iff (!rst_n)
          !(o_fire[p] && o_fire[q] && |(o_pick[p] & i_src1_valid) && |(o_pick[q] & i_src1_valid)) ||
          o_src1_lane[p] != o_src1_lane[q])
      else $error("ports %0d and %0d share a first-operand lane", p, q);
      assert property (@(posedge clk) disable iff (!rst_n)
          !(o_fire[p] && o_fire[q] && |(o_pick[p] & i_src2_valid) && |(o_pick[q] & i_src2_valid)) ||
          o_src2_lane[p] != o_src2_lane[q])
      else $error("ports %0d and %0d share a second-operand lane", p, q);
    end
  end
  assert property (@(posedge clk) disable iff (!rst_n) (o_pick[PORT_ALU0] & ~i_request_alu0) == '0)
  else $error("ALU 0 picked an entry it cannot run");
  assert property (@(posedge clk) disable iff (!rst_n) (o_pick[PORT_ALU1] & ~i_request_alu1) == '0)
  else $error("ALU 1 picked an entry it cannot run");
  assert property (@(posedge clk) disable iff (!rst_n) (o_pick[PORT_LOAD] & ~i_request_mem) == '0)
  else $error("memory port picked an entry without a request");
  assert property (@(posedge clk) disable iff (!rst_n) !withdraw || $countones(o_fire) == PORTS - 1)
  else $error("withdraw removed other than one pick");

endmodule
