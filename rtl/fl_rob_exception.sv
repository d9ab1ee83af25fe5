// Reorder buffer exception record

module fl_rob_exception
  import fl_pkg::*;
#(
    localparam int COMPLETE_PORTS = NUM_CLUSTERS * (ALU_PORTS + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  complete_t [COMPLETE_PORTS-1:0] i_complete,
    input  logic                           i_kill,
    input  rob_id_t                        i_kill_rob_id,
    input  logic                           i_flush,
    output logic                           o_record_valid,
    output rob_id_t                        o_record_id,
    output cause_t                         o_record_cause,
    output xlen_t                          o_record_tval
);

  localparam int CANDIDATES = COMPLETE_PORTS + 1;

  logic    record_valid_r;
  rob_id_t record_id_r;
  cause_t  record_cause_r;
  xlen_t   record_tval_r;
  logic    record_valid_nxt;
  rob_id_t record_id_nxt;
  cause_t  record_cause_nxt;
  xlen_t   record_tval_nxt;

  // Keep the oldest completion exception. An entry and every older one are compared by age,
  // and the record is dropped when a kill removes its entry.
  always_comb begin
    logic    [CANDIDATES-1:0]                 candidate_valid;
    rob_id_t [CANDIDATES-1:0]                 candidate_id;
    cause_t  [CANDIDATES-1:0]                 candidate_cause;
    xlen_t   [CANDIDATES-1:0]                 candidate_tval;
    logic    [CANDIDATES-1:0][CANDIDATES-1:0] beats;
    for (int p = 0; p < COMPLETE_PORTS; p++) begin
      candidate_valid[p] = i_complete[p].valid && i_complete[p].exc_valid;
      candidate_id[p]    = i_complete[p].rob_id;
      candidate_cause[p] = i_complete[p].exc_cause;
      candidate_tval[p]  = i_complete[p].tval;
    end
    candidate_valid[COMPLETE_PORTS] = record_valid_r;
    candidate_id[COMPLETE_PORTS]    = record_id_r;
    candidate_cause[COMPLETE_PORTS] = record_cause_r;
    candidate_tval[COMPLETE_PORTS]  = record_tval_r;

    for (int i = 0; i < CANDIDATES; i++) begin
      beats[i][i] = 1'b1;
      for (int j = i + 1; j < CANDIDATES; j++) begin
        logic first_older;
        first_older = !rob_older(candidate_id[j], candidate_id[i]);
        beats[i][j] = !candidate_valid[j] || first_older;
        beats[j][i] = !candidate_valid[i] || !first_older;
      end
    end

    record_valid_nxt = 1'b0;
    record_id_nxt    = '0;
    record_cause_nxt = '0;
    record_tval_nxt  = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      if (candidate_valid[i] && (beats[i] == '1)) begin
        record_valid_nxt = 1'b1;
        record_id_nxt    = record_id_nxt | candidate_id[i];
        record_cause_nxt = record_cause_nxt | candidate_cause[i];
        record_tval_nxt  = record_tval_nxt | candidate_tval[i];
      end
    end
    if (i_flush || (i_kill && rob_older(i_kill_rob_id, record_id_nxt))) begin
      record_valid_nxt = 1'b0;
    end
  end

  // Record registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid_r <= 1'b0;
      record_id_r    <= '0;
      record_cause_r <= '0;
      record_tval_r  <= '0;
    end else begin
      record_valid_r <= record_valid_nxt;
      record_id_r    <= record_id_nxt;
      record_cause_r <= record_cause_nxt;
      record_tval_r  <= record_tval_nxt;
    end
  end

  assign o_record_valid = record_valid_r;
  assign o_record_id    = record_id_r;
  assign o_record_cause = record_cause_r;
  assign o_record_tval  = record_tval_r;

  // A reported exception is always recorded
  logic [CANDIDATES-1:0] reported;

  always_comb begin
    for (int p = 0; p < COMPLETE_PORTS; p++) begin
      reported[p] = i_complete[p].valid && i_complete[p].exc_valid;
    end
    reported[COMPLETE_PORTS] = record_valid_r;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (reported == '0) || i_flush || i_kill || record_valid_nxt)
  else $error("fl_rob_exception: exception reported but not recorded");

endmodule
