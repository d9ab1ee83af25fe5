// Scheduler select and read lanes

module fl_sched_select
  import fl_pkg::*;
#(
    parameter int SCHED_DEPTH = SCHED_DEPTH_DEFAULT
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic [        SCHED_DEPTH-1:0][SCHED_DEPTH-1:0] i_older,
    input  logic [        SCHED_DEPTH-1:0]                  i_request_alu0,
    input  logic [        SCHED_DEPTH-1:0]                  i_request_alu1,
    input  logic [        SCHED_DEPTH-1:0]                  i_request_mem,
    input  logic [        SCHED_DEPTH-1:0]                  i_src1_valid,
    input  logic [        SCHED_DEPTH-1:0]                  i_src2_valid,
    output logic [RESULTS_PER_CLUSTER-1:0][SCHED_DEPTH-1:0] o_pick,
    output logic [RESULTS_PER_CLUSTER-1:0]                  o_fire,
    output logic [RESULTS_PER_CLUSTER-1:0]                  o_src1_lane,
    output logic [RESULTS_PER_CLUSTER-1:0]                  o_src2_lane
);

  localparam int PORTS = RESULTS_PER_CLUSTER;

  // Candidates in the order they are picked
  localparam int CAND_FIRST = 0;
  localparam int CAND_SECOND = 1;
  localparam int CAND_MEM = 2;
  localparam int CANDS = 3;

  typedef logic [SCHED_DEPTH-1:0] entry_vector_t;

  // Oldest request of a vector
  function automatic entry_vector_t pick_oldest(input entry_vector_t request,
                                                input entry_vector_t [SCHED_DEPTH-1:0] older);
    entry_vector_t grant;
    logic blocked;
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      blocked = 1'b0;
      for (int j = 0; j < SCHED_DEPTH; j++) begin
        blocked |= request[j] & older[j][i];
      end
      grant[i] = request[i] & ~blocked;
    end
    return grant;
  endfunction

  // One-hot a is older than one-hot b
  function automatic logic is_older(input entry_vector_t a, input entry_vector_t b,
                                    input entry_vector_t [SCHED_DEPTH-1:0] older);
    logic result;
    result = 1'b0;
    for (int j = 0; j < SCHED_DEPTH; j++) begin
      result |= a[j] & |(older[j] & b);
    end
    return result;
  endfunction

  entry_vector_t request_any;
  entry_vector_t first_pick;
  entry_vector_t second_request;
  entry_vector_t second_pick;
  entry_vector_t mem_pick;
  entry_vector_t [CANDS-1:0] cand;
  logic [CANDS-1:0] cand_valid;
  logic [CANDS-1:0] cand_fire;
  logic [CANDS-1:0] need1;
  logic [CANDS-1:0] need2;
  logic [CANDS-1:0][CANDS-1:0] cand_older;
  logic [CANDS-1:0] lane1;
  logic [CANDS-1:0] lane2;
  logic first_alu0;
  logic first_alu1;
  logic second_alu0;
  logic second_alu1;
  logic first_on_alu1;
  logic mem_before_first;
  logic mem_before_second;
  logic withdraw;

  // Pick the oldest ALU request
  always_comb begin
    request_any = i_request_alu0 | i_request_alu1;
    first_pick  = pick_oldest(request_any, i_older);
    first_alu0  = |(first_pick & i_request_alu0);
    first_alu1  = |(first_pick & i_request_alu1);
  end

  // Pick the oldest request that fits the other ALU
  always_comb begin
    second_request = ~first_pick &
        ((i_request_alu1 & {SCHED_DEPTH{first_alu0}}) | (i_request_alu0 & {SCHED_DEPTH{first_alu1}}));
    second_pick = pick_oldest(second_request, i_older);
    second_alu0 = |(second_pick & i_request_alu0);
    second_alu1 = |(second_pick & i_request_alu1);
  end

  // Pick the oldest memory request
  always_comb begin
    mem_pick = pick_oldest(i_request_mem, i_older);
  end

  // Order the candidates by age
  always_comb begin
    cand[CAND_FIRST] = first_pick;
    cand[CAND_SECOND] = second_pick;
    cand[CAND_MEM] = mem_pick;
    mem_before_first = is_older(mem_pick, first_pick, i_older);
    mem_before_second = is_older(mem_pick, second_pick, i_older);
    cand_older = '0;
    cand_older[CAND_FIRST][CAND_SECOND] = 1'b1;
    cand_older[CAND_MEM][CAND_FIRST] = mem_before_first;
    cand_older[CAND_MEM][CAND_SECOND] = mem_before_second;
    cand_older[CAND_FIRST][CAND_MEM] = !mem_before_first;
    cand_older[CAND_SECOND][CAND_MEM] = !mem_before_second;
  end

  // Withdraw the youngest when three candidates need one operand pair
  always_comb begin
    for (int c = 0; c < CANDS; c++) begin
      cand_valid[c] = |cand[c];
      need1[c] = |(cand[c] & i_src1_valid);
      need2[c] = |(cand[c] & i_src2_valid);
    end
    withdraw = (&cand_valid) && ((&need1) || (&need2));
    cand_fire[CAND_FIRST] = cand_valid[CAND_FIRST];
    cand_fire[CAND_SECOND] = cand_valid[CAND_SECOND] && !(withdraw && mem_before_second);
    cand_fire[CAND_MEM] = cand_valid[CAND_MEM] && !(withdraw && !mem_before_second);
  end

  // Give lanes in age order
  always_comb begin
    for (int c = 0; c < CANDS; c++) begin
      lane1[c] = 1'b0;
      lane2[c] = 1'b0;
      for (int d = 0; d < CANDS; d++) begin
        if (d != c) begin
          lane1[c] |= cand_fire[d] && need1[d] && cand_older[d][c];
          lane2[c] |= cand_fire[d] && need2[d] && cand_older[d][c];
        end
      end
      lane1[c] &= cand_fire[c] && need1[c];
      lane2[c] &= cand_fire[c] && need2[c];
    end
  end

  // Put the pair on the ALUs
  // The first candidate takes ALU 1 when only ALU 1 runs it, or when the second runs
  // only on ALU 0. Otherwise the older of the pair takes ALU 0.
  always_comb begin
    first_on_alu1 = first_alu1 && (!first_alu0 || (second_alu0 && !second_alu1));
    o_pick[PORT_LOAD] = cand[CAND_MEM];
    o_fire[PORT_LOAD] = cand_fire[CAND_MEM];
    o_src1_lane[PORT_LOAD] = lane1[CAND_MEM];
    o_src2_lane[PORT_LOAD] = lane2[CAND_MEM];
    if (first_on_alu1) begin
      o_pick[PORT_ALU0] = cand[CAND_SECOND];
      o_fire[PORT_ALU0] = cand_fire[CAND_SECOND];
      o_src1_lane[PORT_ALU0] = lane1[CAND_SECOND];
      o_src2_lane[PORT_ALU0] = lane2[CAND_SECOND];
      o_pick[PORT_ALU1] = cand[CAND_FIRST];
      o_fire[PORT_ALU1] = cand_fire[CAND_FIRST];
      o_src1_lane[PORT_ALU1] = lane1[CAND_FIRST];
      o_src2_lane[PORT_ALU1] = lane2[CAND_FIRST];
    end else begin
      o_pick[PORT_ALU0] = cand[CAND_FIRST];
      o_fire[PORT_ALU0] = cand_fire[CAND_FIRST];
      o_src1_lane[PORT_ALU0] = lane1[CAND_FIRST];
      o_src2_lane[PORT_ALU0] = lane2[CAND_FIRST];
      o_pick[PORT_ALU1] = cand[CAND_SECOND];
      o_fire[PORT_ALU1] = cand_fire[CAND_SECOND];
      o_src1_lane[PORT_ALU1] = lane1[CAND_SECOND];
      o_src2_lane[PORT_ALU1] = lane2[CAND_SECOND];
    end
  end

  // Picks are one-hot, distinct and on a port that runs them
  for (genvar p = 0; p < PORTS; p++) begin : g_port_check
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(o_pick[p]))
    else $error("port %0d picks more than one entry", p);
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

  // Nothing older waits while a port could run it
  assert property (@(posedge clk) disable iff (!rst_n) (|request_any) == cand_valid[CAND_FIRST])
  else $error("ALU request left unpicked");
  assert property (@(posedge clk) disable iff (!rst_n) (|i_request_mem) == cand_valid[CAND_MEM])
  else $error("memory request left unpicked");
  assert property (@(posedge clk) disable iff (!rst_n) (|second_request) == cand_valid[CAND_SECOND])
  else $error("second ALU request left unpicked");
  assert property (@(posedge clk) disable iff (!rst_n) !withdraw || $countones(
      cand_fire
  ) == CANDS - 1)
  else $error("withdraw removed other than one candidate");

endmodule
