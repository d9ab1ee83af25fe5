// Store queue retry pick

module fl_sq_retry
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter  int DEPTH = SQ_DEPTH_DEFAULT,
    localparam int IDX_W = LSQ_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // Passes that leave an entry to translate again
    input logic [PIPES-1:0]            i_wait_valid,
    input logic [PIPES-1:0][IDX_W-1:0] i_wait_index,
    input logic [DEPTH-1:0]            i_allocate,
    input logic [DEPTH-1:0]            i_live,

    // Pointers, and a kill or flush in this cycle
    input sq_id_t i_head,
    input count_t i_head_step,
    input sq_id_t i_tail,
    input logic   i_kill,
    input logic   i_flush,

    // First waiting entry
    input  logic             i_retry_taken,
    output logic [IDX_W-1:0] o_index,
    output logic             o_valid
);

  typedef logic [IDX_W-1:0] index_t;

  index_t             index_r;
  logic               valid_r;
  logic               kill_r;

  // Pick the first waiting entry of the next cycle
  // The pick is registered to keep the queue's tail off the path to the DTLB request. It is made
  // from the flags of the next cycle, so an entry is still offered in the cycle after the pass
  // that sets its flag. New entries never wait for a retry, so the tail is taken as it stands.
  // A kill or flush is left out of the pick to keep the branch broadcast off it, and no pick is
  // offered in the cycle after one, because it may name an entry that was removed.
  logic   [DEPTH-1:0] retry_r;
  logic   [DEPTH-1:0] retry_stay;
  logic   [DEPTH-1:0] retry_after_take;
  logic   [DEPTH-1:0] retry_live;
  sq_id_t             head_nxt;
  index_t             retry_stay_index;
  logic               retry_stay_found;
  index_t             retry_take_index;
  logic               retry_take_found;

  always_comb begin
    retry_stay = retry_r;
    for (int p = 0; p < PIPES; p++) begin
      if (i_wait_valid[p]) begin
        retry_stay[i_wait_index[p]] = 1'b1;
      end
    end
    retry_stay = retry_stay & ~i_allocate;
    retry_after_take = retry_stay;
    retry_after_take[index_r] = 1'b0;

    head_nxt = lsq_advance(i_head, i_head_step, DEPTH);
    for (int e = 0; e < DEPTH; e++) begin
      retry_live[e] = in_window(index_t'(e), head_nxt, i_tail);
    end

    retry_stay_index = '0;
    retry_stay_found = 1'b0;
    retry_take_index = '0;
    retry_take_found = 1'b0;
    for (int e = DEPTH - 1; e >= 0; e--) begin
      if (retry_live[e] && retry_stay[e]) begin
        retry_stay_index = index_t'(e);
        retry_stay_found = 1'b1;
      end
      if (retry_live[e] && retry_after_take[e]) begin
        retry_take_index = index_t'(e);
        retry_take_found = 1'b1;
      end
    end
  end

  // Register the flags and the pick
  always_ff @(posedge clk) begin
    retry_r <= i_retry_taken ? retry_after_take : retry_stay;
    kill_r  <= i_kill || i_flush;
    if (!rst_n) begin
      retry_r <= '0;
      index_r <= '0;
      valid_r <= 1'b0;
      kill_r  <= 1'b0;
    end else if (i_retry_taken) begin
      index_r <= retry_take_index;
      valid_r <= retry_take_found;
    end else begin
      index_r <= retry_stay_index;
      valid_r <= retry_stay_found;
    end
  end

  assign o_index = index_r;
  assign o_valid = valid_r && !kill_r;

  // Check the pick against the flags
  assert property (@(posedge clk) disable iff (!rst_n) !kill_r |-> valid_r == |(i_live & retry_r))
  else $error("sq retry: registered pick disagrees with the waiting entries");
  assert property (@(posedge clk) disable iff (!rst_n) o_valid |-> retry_r[index_r] &&
      i_live[index_r] && ((i_live & retry_r & ((DEPTH'(1) << index_r) - 1'b1)) == '0))
  else $error("sq retry: registered pick %0d is not the first waiting entry", index_r);

endmodule
