// Load queue entry status

module fl_lq_status
  import fl_pkg::*;
  import fl_lsu_pkg::*;
#(
    parameter  int DEPTH = LQ_DEPTH_DEFAULT,
    localparam int IDX_W = LSQ_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // Entry classes from the ring and the fields
    input lq_id_t             i_head,
    input logic   [DEPTH-1:0] i_live,
    input logic   [DEPTH-1:0] i_allocate,
    input logic   [DEPTH-1:0] i_lr_written,
    input logic   [DEPTH-1:0] i_lr,
    input logic   [DEPTH-1:0] i_head_match,

    // Pipe passes, and the earlier passes taken back, to record in this cycle
    input lq_update_t [PIPES-1:0]            i_update,
    input logic       [PIPES-1:0]            i_late_lost,
    input logic       [PIPES-1:0][IDX_W-1:0] i_late_index,

    // Requests taken in the previous cycle, responses, and which of the previous cycle's load
    // responses found room
    input accept_t     [DC_LANES-1:0] i_accepted,
    input owned_resp_t [DC_LANES-1:0] i_resp,
    input logic        [DC_LANES-1:0] i_resp_kept,

    // Ordering marks
    input logic [DEPTH-1:0] i_mark,

    // Searches started again
    output logic             o_retry_valid,
    output logic [IDX_W-1:0] o_retry_index,
    input  logic             i_retry_taken,
    input  logic             i_store_event,
    input  logic             i_hold_active,

    // Faulting load sent on the side port
    input  logic               i_fault_taken,
    input  logic   [IDX_W-1:0] i_fault_index,
    output cause_t             o_fault_cause,
    output logic               o_fault_replay,

    // Completions sent, and marks sent on their own
    input  logic [NUM_CLUSTERS-1:0]            i_sent_valid,
    input  logic [NUM_CLUSTERS-1:0][IDX_W-1:0] i_sent_index,
    output logic [NUM_CLUSTERS-1:0]            o_sent_replay,
    output logic                               o_replay_valid,
    output logic [       IDX_W-1:0]            o_replay_index,
    input  logic                               i_replay_taken,

    // Status of every entry
    output logic [DEPTH-1:0]             o_passed,
    output logic [DEPTH-1:0]             o_fault,
    output logic [DEPTH-1:0]             o_fault_second,
    output logic [DEPTH-1:0][HALVES-1:0] o_need,
    output logic [DEPTH-1:0][HALVES-1:0] o_sent,
    output logic [DEPTH-1:0][HALVES-1:0] o_got,
    output logic [DEPTH-1:0]             o_done,

    input branch_bcast_t i_branch,
    input logic          i_flush
);

  typedef logic [IDX_W-1:0] index_t;

  logic   [DEPTH-1:0]             retry_r;
  logic   [DEPTH-1:0]             wait_store_r;
  logic   [DEPTH-1:0]             hold_r;
  logic   [DEPTH-1:0]             passed_r;
  logic   [DEPTH-1:0]             fault_r;
  logic   [DEPTH-1:0]             fault_second_r;
  cause_t [DEPTH-1:0]             cause_r;
  logic   [DEPTH-1:0][HALVES-1:0] need_r;
  logic   [DEPTH-1:0][HALVES-1:0] sent_r;
  logic   [DEPTH-1:0][HALVES-1:0] got_r;
  logic   [DEPTH-1:0]             done_r;
  logic   [DEPTH-1:0]             sent_done_r;
  logic   [DEPTH-1:0]             replay_r;
  logic   [DEPTH-1:0]             replay_sent_r;

  assign o_done = done_r;

  // Record the responses a cycle late
  // Whether a result buffer kept a response is known only at the end of the response's cycle,
  // and the buffers give it from a register in the next, together with the passes taken back.
  // The entry flags are read with these records applied, so every reader sees the state that it
  // saw when the flags were written in the response's own cycle. A record of an entry allocated
  // in that cycle is dropped, because the allocation clears the entry.
  logic   [DC_LANES-1:0] resp_load_r;
  index_t [DC_LANES-1:0] resp_index_r;
  logic   [DC_LANES-1:0] resp_half_r;
  logic   [DC_LANES-1:0] resp_forwarded_r;
  logic   [DC_LANES-1:0] resp_error_r;
  logic   [DC_LANES-1:0] resp_faulted_r;

  always_ff @(posedge clk) begin
    for (int l = 0; l < DC_LANES; l++) begin
      resp_load_r[l] <= i_resp[l].valid && !i_resp[l].store && !i_resp[l].atomic &&
          !i_allocate[i_resp[l].index];
      resp_index_r[l] <= i_resp[l].index;
      resp_half_r[l] <= i_resp[l].half;
      resp_forwarded_r[l] <= i_resp[l].forwarded;
      resp_error_r[l] <= i_resp[l].error;
      resp_faulted_r[l] <= i_resp[l].faulted;
    end
    if (!rst_n) begin
      resp_load_r <= '0;
    end
  end

  // Apply the records to the entry state
  // A drop clears the sent flag after any accept of the same cycle.
  logic   [DEPTH-1:0]             retry_now;
  logic   [DEPTH-1:0]             passed_now;
  logic   [DEPTH-1:0]             fault_now;
  logic   [DEPTH-1:0]             fault_second_now;
  cause_t [DEPTH-1:0]             cause_now;
  logic   [DEPTH-1:0][HALVES-1:0] need_now;
  logic   [DEPTH-1:0][HALVES-1:0] sent_now;
  logic   [DEPTH-1:0][HALVES-1:0] got_now;

  always_comb begin
    retry_now = retry_r;
    passed_now = passed_r;
    fault_now = fault_r;
    fault_second_now = fault_second_r;
    cause_now = cause_r;
    need_now = need_r;
    sent_now = sent_r;
    got_now = got_r;

    // Take back the lost passes
    for (int p = 0; p < PIPES; p++) begin
      if (i_late_lost[p]) begin
        retry_now[i_late_index[p]]  = 1'b1;
        passed_now[i_late_index[p]] = 1'b0;
        need_now[i_late_index[p]]   = '0;
      end
    end

    for (int l = 0; l < DC_LANES; l++) begin
      // Send a dropped response again, or search again if it held forwarded bytes
      if (resp_load_r[l] && !i_resp_kept[l]) begin
        sent_now[resp_index_r[l]][resp_half_r[l]] = 1'b0;
        if (resp_forwarded_r[l]) begin
          passed_now[resp_index_r[l]] = 1'b0;
          retry_now[resp_index_r[l]]  = 1'b1;
        end
      end

      // Mark the kept halves
      if (resp_load_r[l] && i_resp_kept[l]) begin
        got_now[resp_index_r[l]][resp_half_r[l]] = 1'b1;
      end

      // Mark the errors
      // A result buffer always keeps an error, so the fault flags and the tag pool's read of
      // them do not wait for the buffers' answer.
      if (resp_load_r[l] && resp_error_r[l]) begin
        fault_now[resp_index_r[l]] = 1'b1;
        cause_now[resp_index_r[l]] = CAUSE_LOAD_ACCESS;
        if (resp_half_r[l] && !resp_faulted_r[l]) begin
          fault_second_now[resp_index_r[l]] = 1'b1;
        end
      end
    end

    // Let an error on the first part win over one on the second
    for (int l = 0; l < DC_LANES; l++) begin
      if (resp_load_r[l] && resp_error_r[l] && !resp_half_r[l]) begin
        fault_second_now[resp_index_r[l]] = 1'b0;
      end
    end
  end

  assign o_passed = passed_now;
  assign o_fault = fault_now;
  assign o_fault_second = fault_second_now;
  assign o_need = need_now;
  assign o_sent = sent_now;
  assign o_got = got_now;

  // Pick a load to search again
  // The pick is registered to keep the ring's head off the path to the DTLB request, so a
  // load is offered from the second cycle after its flag is set. The entry on offer is left
  // out when it is taken, because its flag clears only at the end of that cycle. A pick that
  // this cycle's kill or flush removes is dropped.
  index_t retry_index_r;
  logic retry_valid_r;
  logic [DEPTH-1:0] retry_stay;
  logic [DEPTH-1:0] retry_after_take;
  index_t retry_stay_index;
  logic retry_stay_found;
  index_t retry_take_index;
  logic retry_take_found;
  index_t retry_index_nxt;
  logic retry_found_nxt;

  always_comb begin
    retry_stay = i_live & retry_now;
    retry_after_take = retry_stay;
    retry_after_take[retry_index_r] = 1'b0;

    // Take the lowest waiting entry
    retry_stay_index = '0;
    retry_stay_found = 1'b0;
    retry_take_index = '0;
    retry_take_found = 1'b0;
    for (int e = DEPTH - 1; e >= 0; e--) begin
      if (retry_stay[e]) begin
        retry_stay_index = index_t'(e);
        retry_stay_found = 1'b1;
      end
      if (retry_after_take[e]) begin
        retry_take_index = index_t'(e);
        retry_take_found = 1'b1;
      end
    end

    retry_index_nxt = i_retry_taken ? retry_take_index : retry_stay_index;
    retry_found_nxt = i_retry_taken ? retry_take_found : retry_stay_found;
  end

  always_ff @(posedge clk) begin
    retry_index_r <= retry_index_nxt;
    retry_valid_r <= retry_found_nxt && !load_removed(
        entry_id(retry_index_nxt, i_head), i_branch, i_flush
    );
    if (!rst_n) begin
      retry_index_r <= '0;
      retry_valid_r <= 1'b0;
    end
  end

  assign o_retry_valid = retry_valid_r;
  assign o_retry_index = retry_index_r;

  // Pick a replay mark to send on its own
  // Send the oldest waiting mark first. A store's completion can take another port in the
  // cycle its mark waits here, and only a mark at or before its victim stops that load from
  // committing with the early value.
  index_t replay_index;
  always_comb begin
    logic [2**IDX_W-1:0] waiting;
    waiting = '0;
    for (int e = 0; e < DEPTH; e++) begin
      waiting[e] = i_live[e] && sent_done_r[e] && replay_r[e] && !replay_sent_r[e];
    end

    // Take the first mark at or after the head
    o_replay_valid = first_from(waiting, i_head.index, replay_index);
    o_replay_index = replay_index;
  end

  // Read the faulting and sent entries
  always_comb begin
    o_fault_cause  = cause_now[i_fault_index];
    o_fault_replay = replay_r[i_fault_index] || i_mark[i_fault_index];
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      o_sent_replay[c] = replay_r[i_sent_index[c]] || i_mark[i_sent_index[c]];
    end
  end

  // Step the entry state
  always_ff @(posedge clk) begin
    retry_r <= retry_now;
    passed_r <= passed_now;
    fault_r <= fault_now;
    fault_second_r <= fault_second_now;
    cause_r <= cause_now;
    need_r <= need_now;
    sent_r <= sent_now;
    got_r <= got_now;
    for (int e = 0; e < DEPTH; e++) begin
      if (i_store_event && wait_store_r[e]) begin
        wait_store_r[e] <= 1'b0;
        retry_r[e] <= 1'b1;
      end
      if ((!i_hold_active || i_head_match[e]) && hold_r[e]) begin
        hold_r[e]  <= 1'b0;
        retry_r[e] <= 1'b1;
      end
      if (i_mark[e]) begin
        replay_r[e] <= 1'b1;
      end
      if (i_lr_written[e]) begin
        done_r[e] <= 1'b1;
        sent_done_r[e] <= 1'b1;
      end
    end
    if (i_retry_taken) begin
      retry_r[retry_index_r] <= 1'b0;
    end

    // Write the passes whatever this cycle's kill
    // The kill comes late. A removed load's entry is no longer live, and no reader acts on its
    // flags until rename allocates it again, which clears them. No entry is allocated in a kill
    // or flush cycle.
    for (int p = 0; p < PIPES; p++) begin
      if (i_update[p].staged) begin
        unique case (i_update[p].pass)
          PASS_RETRY: retry_r[i_update[p].index] <= 1'b1;
          PASS_WAIT_STORE: begin
            wait_store_r[i_update[p].index] <= !i_store_event;
            retry_r[i_update[p].index] <= i_store_event;
          end
          PASS_HOLD: begin
            hold_r[i_update[p].index]  <= i_hold_active && !i_head_match[i_update[p].index];
            retry_r[i_update[p].index] <= !i_hold_active || i_head_match[i_update[p].index];
          end
          PASS_FAULT: begin
            fault_r[i_update[p].index] <= !i_lr[i_update[p].index];
            cause_r[i_update[p].index] <= i_update[p].cause;
          end
          default: begin
            passed_r[i_update[p].index] <= !i_lr[i_update[p].index];
            need_r[i_update[p].index]   <= i_update[p].need;
          end
        endcase
      end
    end

    for (int l = 0; l < DC_LANES; l++) begin
      if (i_accepted[l].valid) begin
        sent_r[i_accepted[l].id.index][i_accepted[l].half] <= 1'b1;
      end
    end
    if (i_fault_taken) begin
      done_r[i_fault_index] <= 1'b1;
      sent_done_r[i_fault_index] <= 1'b1;
      replay_sent_r[i_fault_index] <= o_fault_replay;
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (i_sent_valid[c]) begin
        sent_done_r[i_sent_index[c]]   <= 1'b1;
        replay_sent_r[i_sent_index[c]] <= o_sent_replay[c];
      end
    end
    if (i_replay_taken) begin
      replay_sent_r[replay_index] <= 1'b1;
    end

    // Clear new entries last, over any stale update of the entry they replace
    for (int e = 0; e < DEPTH; e++) begin
      if (i_allocate[e]) begin
        retry_r[e] <= 1'b0;
        wait_store_r[e] <= 1'b0;
        hold_r[e] <= 1'b0;
        passed_r[e] <= 1'b0;
        fault_r[e] <= 1'b0;
        fault_second_r[e] <= 1'b0;
        need_r[e] <= '0;
        sent_r[e] <= '0;
        got_r[e] <= '0;
        done_r[e] <= 1'b0;
        sent_done_r[e] <= 1'b0;
        replay_r[e] <= 1'b0;
        replay_sent_r[e] <= 1'b0;
      end
    end
    if (!rst_n) begin
      retry_r <= '0;
      wait_store_r <= '0;
      hold_r <= '0;
      passed_r <= '0;
      fault_r <= '0;
      fault_second_r <= '0;
      need_r <= '0;
      sent_r <= '0;
      got_r <= '0;
      done_r <= '0;
      sent_done_r <= '0;
      replay_r <= '0;
      replay_sent_r <= '0;
    end
  end

  // Check the handshakes
  // A response can come in the cycle after its request was taken, before the sent flag is set.
  logic [DEPTH-1:0][HALVES-1:0] outstanding;

  always_comb begin
    outstanding = sent_now;
    for (int l = 0; l < DC_LANES; l++) begin
      if (i_accepted[l].valid) begin
        outstanding[i_accepted[l].id.index][i_accepted[l].half] = 1'b1;
      end
    end
  end

  // Track the entries written as an LR since their allocation, for the checks below
  logic [DEPTH-1:0] lr_held_r;

  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (i_lr_written[e]) begin
        lr_held_r[e] <= 1'b1;
      end
      if (i_allocate[e]) begin
        lr_held_r[e] <= 1'b0;
      end
    end
    if (!rst_n) begin
      lr_held_r <= '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) i_retry_taken |-> o_retry_valid)
  else $error("lq: retry taken with none offered");
  assert property (@(posedge clk) disable iff (!rst_n)
      o_retry_valid |-> i_live[retry_index_r] && retry_now[retry_index_r])
  else $error("lq: retry offer of entry %0d, which is gone or not waiting", retry_index_r);
  assert property (@(posedge clk) disable iff (!rst_n) i_replay_taken |-> o_replay_valid)
  else $error("lq: replay mark taken with none offered");

  // Check that every valid index names an entry
  for (genvar p = 0; p < PIPES; p++) begin : g_pass_range_check
    assert property (@(posedge clk) disable iff (!rst_n)
        (i_update[p].staged -> int'(i_update[p].index) < DEPTH) &&
        (i_late_lost[p] -> int'(i_late_index[p]) < DEPTH))
    else $error("lq: pipe %0d names an entry past the depth", p);
  end
  for (genvar l = 0; l < DC_LANES; l++) begin : g_lane_range_check
    assert property (@(posedge clk) disable iff (!rst_n)
        (i_accepted[l].valid -> int'(i_accepted[l].id.index) < DEPTH) &&
        (i_resp[l].valid && !i_resp[l].store && !i_resp[l].atomic -> int'(i_resp[l].index) < DEPTH))
    else $error("lq: lane %0d names an entry past the depth", l);
  end
  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_sent_range_check
    assert property (@(posedge clk) disable iff (!rst_n)
        i_sent_valid[c] |-> int'(i_sent_index[c]) < DEPTH)
    else $error("lq: completion %0d of entry %0d, past the depth", c, i_sent_index[c]);
  end
  assert property (@(posedge clk) disable iff (!rst_n) i_fault_taken |-> int'(i_fault_index) < DEPTH)
  else $error("lq: fault of entry %0d, past the depth", i_fault_index);

  // An LR sets its sent flag at dispatch without writing the replay-sent flag, so its entry
  // must never carry a mark between two allocations. The status miter of the formal proofs
  // assumes this.
  for (genvar e = 0; e < DEPTH; e++) begin : g_lr_mark_check
    assert property (@(posedge clk) disable iff (!rst_n)
        !i_allocate[e] |-> !((lr_held_r[e] || i_lr_written[e]) && (replay_r[e] || i_mark[e])))
    else $error("lq: entry %0d is both an LR and marked", e);
  end
  for (genvar l = 0; l < DC_LANES; l++) begin : g_error_kept_check
    assert property (@(posedge clk) disable iff (!rst_n)
        resp_load_r[l] && resp_error_r[l] |-> i_resp_kept[l])
    else $error("lq: error on lane %0d found no room", l);
  end
  for (genvar l = 0; l < DC_LANES; l++) begin : g_resp_check
    assert property (@(posedge clk) disable iff (!rst_n)
        i_resp[l].valid && !i_resp[l].store && !i_resp[l].atomic |->
        i_live[i_resp[l].index] && outstanding[i_resp[l].index][i_resp[l].half] &&
        !got_now[i_resp[l].index][i_resp[l].half])
    else
      $error(
          "lq: response for entry %0d half %0d that is not outstanding",
          i_resp[l].index,
          i_resp[l].half
      );
  end

endmodule
