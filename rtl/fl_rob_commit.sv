// Reorder buffer commit

module fl_rob_commit
  import fl_pkg::*;
#(
    localparam int BANK_W = $clog2(ROB_BANKS)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  rob_id_t                             i_head,
    input  logic             [ ROB_COUNT_W-1:0] i_count,
    input  logic                                i_kill,
    input  rob_id_t                             i_kill_rob_id,
    input  logic                                i_flush,
    input  logic             [COMMIT_WIDTH-1:0] i_head_valid,
    input  logic             [COMMIT_WIDTH-1:0] i_head_complete,
    input  logic             [COMMIT_WIDTH-1:0] i_head_exception,
    input  logic             [COMMIT_WIDTH-1:0] i_head_must_be_oldest,
    input  logic             [COMMIT_WIDTH-1:0] i_head_replay,
    input  xlen_t            [COMMIT_WIDTH-1:0] i_head_pc,
    input  insn_t            [COMMIT_WIDTH-1:0] i_head_word,
    input  logic             [COMMIT_WIDTH-1:0] i_head_rd_valid,
    input  areg_t            [COMMIT_WIDTH-1:0] i_head_rd,
    input  preg_t            [COMMIT_WIDTH-1:0] i_head_prd,
    input  preg_t            [COMMIT_WIDTH-1:0] i_head_old_prd,
    input  cluster_t         [COMMIT_WIDTH-1:0] i_head_cluster,
    input  logic             [COMMIT_WIDTH-1:0] i_head_first,
    input  logic             [COMMIT_WIDTH-1:0] i_head_last,
    input  logic             [COMMIT_WIDTH-1:0] i_head_trap,
    input  cause_t                              i_head_cause,
    input  logic             [COMMIT_WIDTH-1:0] i_head_compressed,
    input  logic             [COMMIT_WIDTH-1:0] i_head_load,
    input  logic             [COMMIT_WIDTH-1:0] i_head_store,
    input  logic             [COMMIT_WIDTH-1:0] i_head_atomic,
    input  logic             [COMMIT_WIDTH-1:0] i_head_serialize,
    input  logic             [COMMIT_WIDTH-1:0] i_head_refetch,
    input  logic             [COMMIT_WIDTH-1:0] i_head_drain,
    input  logic                                i_head_csr,
    input  logic                                i_head_mret,
    input  logic                                i_head_sret,
    input  logic             [COMMIT_WIDTH-1:0] i_head_wfi,
    input  logic                                i_head_sfence,
    input  logic                                i_record_valid,
    input  rob_id_t                             i_record_id,
    input  cause_t                              i_record_cause,
    input  xlen_t                               i_record_tval,
    output logic             [   ROB_BANKS-1:0] o_retire,
    output count_t                              o_commit_count,
    output commit_reg_t      [COMMIT_WIDTH-1:0] o_commit,
    output trace_commit_t    [COMMIT_WIDTH-1:0] o_trace,
    output count_t                              o_retired,
    output logic                                o_trap_valid,
    output logic                                o_trap_irq,
    output cause_t                              o_trap_cause,
    output xlen_t                               o_trap_pc,
    output xlen_t                               o_trap_tval,
    output commit_redirect_t                    o_commit_redirect,
    output logic                                o_commit_csr,
    output logic                                o_commit_mret,
    output logic                                o_commit_sret,
    output logic                                o_commit_sfence,
    output logic                                o_head_closed,
    input  logic                                i_store_drained,
    input  logic                                i_head_sent,
    input  logic                                i_irq_valid,
    input  cause_t                              i_irq_cause,
    input  logic                                i_wfi_wake,
    input  priv_e                               i_priv,
    input  logic                                i_mret_illegal,
    input  logic                                i_sret_illegal,
    input  logic                                i_wfi_illegal,
    input  logic                                i_sfence_illegal
);

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROB_COUNT_W-1:0] rob_count_t;

  // Trap value of an exception raised at decode
  function automatic xlen_t decode_trap_value(cause_t cause, xlen_t pc, insn_t word);
    case (cause)
      CAUSE_ILLEGAL_INSN: return xlen_t'(word);
      CAUSE_BREAKPOINT, CAUSE_MISALIGNED_FETCH, CAUSE_FETCH_ACCESS, CAUSE_FETCH_PAGE: return pc;
      default: return '0;
    endcase
  endfunction

  function automatic count_t count_ones(logic [COMMIT_WIDTH-1:0] bits);
    count_t total;
    total = '0;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      total = total + count_t'(bits[k]);
    end
    return total;
  endfunction

  // Commit outputs
  logic                                redirect_pending_r;
  commit_reg_t      [COMMIT_WIDTH-1:0] commit_r;
  commit_reg_t      [COMMIT_WIDTH-1:0] commit_nxt;
  trace_commit_t    [COMMIT_WIDTH-1:0] trace_r;
  trace_commit_t    [COMMIT_WIDTH-1:0] trace_nxt;
  count_t                              retired_r;
  logic                                trap_valid_r;
  logic                                trap_irq_r;
  cause_t                              trap_cause_r;
  xlen_t                               trap_pc_r;
  xlen_t                               trap_tval_r;
  logic                                trap_valid_nxt;
  cause_t                              trap_cause_nxt;
  xlen_t                               trap_pc_nxt;
  xlen_t                               trap_tval_nxt;
  commit_redirect_t                    redirect_r;
  commit_redirect_t                    redirect_nxt;
  commit_redirect_t                    serialize_r;
  logic                                serialize_nxt;
  logic                                redirect_valid_r;
  logic                                redirect_valid_nxt;
  logic                                commit_csr_r;
  logic                                commit_mret_r;
  logic                                commit_sret_r;
  logic                                commit_sfence_r;

  // Commit decision
  logic                                kill;
  rob_count_t                          branch_offset;
  logic             [COMMIT_WIDTH-1:0] head_exception;
  logic                                system_illegal;
  logic             [COMMIT_WIDTH-1:0] live;
  logic             [COMMIT_WIDTH-1:0] ready;
  logic             [COMMIT_WIDTH-1:0] take;
  logic             [COMMIT_WIDTH-1:0] leave;
  logic             [COMMIT_WIDTH-1:0] trap_at;
  logic             [COMMIT_WIDTH-1:0] replay_at;
  logic             [COMMIT_WIDTH-1:0] refetch_at;
  logic                                open;
  logic                                irq_take;
  count_t                              commit_count;
  cause_t                              head_trap_cause;
  xlen_t                               head_trap_tval;

  // Find the committing run (C1). In a kill cycle the run stops at the branch, because
  // the entries behind it may already be complete on the wrong path.
  assign kill = i_kill;
  assign branch_offset = rob_distance(i_head, i_kill_rob_id);
  assign open = !redirect_pending_r && !i_flush;

  // Hold a serializing redirect one cycle longer, so that the DTLB flush that the CSR unit sends
  // a cycle after SFENCE.VMA or a translation CSR write commits never comes after it
  assign serialize_nxt = redirect_r.valid && (redirect_r.kind == REDIRECT_SERIALIZE);

  // Register the valid bit of the redirect output on its own
  // Recovery turns it into the flush, which reaches every scheduler's wakeup-select loop through
  // the dividers' done signals, so it leaves from a flop and not through the output mux.
  assign redirect_valid_nxt = (serialize_nxt && !i_flush) ||
      (redirect_nxt.valid && (redirect_nxt.kind != REDIRECT_SERIALIZE));

  // Check the privilege of a system instruction at the head, where the state is current
  assign system_illegal = (i_head_mret && i_mret_illegal) || (i_head_sret && i_sret_illegal) ||
      (i_head_wfi[0] && i_wfi_illegal) || (i_head_sfence && i_sfence_illegal);

  always_comb begin
    head_exception    = i_head_exception;
    head_exception[0] = i_head_exception[0] || system_illegal;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      live[k] = (rob_count_t'(k) < i_count) && i_head_valid[k] &&
          !(kill && (rob_count_t'(k) > branch_offset));
      ready[k] = live[k] && i_head_complete[k] && !i_head_replay[k] &&
          ((k == 0) || (!i_head_must_be_oldest[k] && !head_exception[k])) &&
          !(i_head_drain[k] && !i_store_drained) &&
          !(i_head_wfi[k] && !i_wfi_wake && !head_exception[k]);
    end
  end

  // Take an interrupt in place of the oldest entry. A sent atomic or a legal WFI at the head
  // commits first, and the interrupt goes to the entry after it.
  assign irq_take = open && i_irq_valid && live[0] && !(i_head_atomic[0] && i_head_sent) &&
      !(i_head_wfi[0] && !i_wfi_illegal);

  always_comb begin
    logic run;
    run = open && !irq_take;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      replay_at[k] = run && live[k] && i_head_replay[k];
      run = run && ready[k];
      take[k] = run;
      run = run && !head_exception[k] && !i_head_serialize[k] && !(i_irq_valid && (k == 0));
    end
    leave        = take & ~head_exception;
    trap_at      = take & head_exception;
    refetch_at   = leave & i_head_refetch;
    commit_count = count_ones(leave);
    for (int b = 0; b < ROB_BANKS; b++) begin
      o_retire[b] = leave[bank_t'(b)-i_head.index[BANK_W-1:0]];
    end
  end

  assign o_commit_count = commit_count;

  // Select the trap cause and value. A trapping entry commits only as the oldest, so an interrupt
  // that arrives as it reaches the head can still be taken in its place. An illegal instruction
  // reported at execute (a CSR access) takes its word from the payload, because the cluster does
  // not hold it. Decode marks every ECALL with the M-mode cause, and the privilege fixes it here.
  always_comb begin
    if (i_head_trap[0] && (i_head_cause == CAUSE_ECALL_M)) begin
      head_trap_cause = CAUSE_ECALL_U + cause_t'(i_priv);
      head_trap_tval  = '0;
    end else if (i_head_trap[0]) begin
      head_trap_cause = i_head_cause;
      head_trap_tval  = decode_trap_value(i_head_cause, i_head_pc[0], i_head_word[0]);
    end else if (system_illegal || (i_record_cause == CAUSE_ILLEGAL_INSN)) begin
      head_trap_cause = CAUSE_ILLEGAL_INSN;
      head_trap_tval  = xlen_t'(i_head_word[0]);
    end else begin
      head_trap_cause = i_record_cause;
      head_trap_tval  = i_record_tval;
    end
  end

  // Build the commit, trace, trap and redirect outputs (C2)
  always_comb begin
    count_t rank;
    commit_nxt     = '0;
    trace_nxt      = '0;
    trap_valid_nxt = 1'b0;
    trap_cause_nxt = '0;
    trap_pc_nxt    = '0;
    trap_tval_nxt  = '0;
    redirect_nxt   = '0;
    rank           = '0;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      if (leave[k]) begin
        commit_nxt[k].valid    = 1'b1;
        commit_nxt[k].rd_valid = i_head_rd_valid[k];
        commit_nxt[k].rd       = i_head_rd[k];
        commit_nxt[k].prd      = i_head_prd[k];
        commit_nxt[k].old_prd  = i_head_old_prd[k];
        commit_nxt[k].load     = i_head_load[k];
        commit_nxt[k].store    = i_head_store[k];
      end
      if (take[k] && (i_head_last[k] || head_exception[k])) begin
        trace_nxt[rank[SLOT_W-1:0]].valid    = 1'b1;
        trace_nxt[rank[SLOT_W-1:0]].pc       = i_head_pc[k];
        trace_nxt[rank[SLOT_W-1:0]].word     = i_head_word[k];
        trace_nxt[rank[SLOT_W-1:0]].rd_valid = i_head_rd_valid[k] && !head_exception[k];
        trace_nxt[rank[SLOT_W-1:0]].rd       = i_head_rd[k];
        trace_nxt[rank[SLOT_W-1:0]].prd      = i_head_prd[k];
        trace_nxt[rank[SLOT_W-1:0]].cluster  = i_head_cluster[k];
        trace_nxt[rank[SLOT_W-1:0]].trap     = head_exception[k];
        trace_nxt[rank[SLOT_W-1:0]].cause    = trap_at[k] ? head_trap_cause : '0;
      end
      if (i_head_last[k] || head_exception[k]) begin
        rank = rank + 1'b1;
      end
      if (replay_at[k]) begin
        redirect_nxt.valid = 1'b1;
        redirect_nxt.kind  = REDIRECT_REPLAY;
        redirect_nxt.pc    = i_head_pc[k];
      end
      if (refetch_at[k]) begin
        redirect_nxt.valid = 1'b1;
        redirect_nxt.kind  = REDIRECT_SERIALIZE;
        redirect_nxt.pc    = i_head_pc[k] + (i_head_compressed[k] ? xlen_t'(2) : xlen_t'(4));
      end
    end

    // Report the trap of the oldest entry
    if (trap_at[0]) begin
      trap_valid_nxt = 1'b1;
      trap_cause_nxt = head_trap_cause;
      trap_pc_nxt    = i_head_pc[0];
      trap_tval_nxt  = head_trap_tval;
    end

    // Report the interrupt as a trap record of the entry it replaces
    if (irq_take) begin
      trace_nxt[0].valid   = 1'b1;
      trace_nxt[0].pc      = i_head_pc[0];
      trace_nxt[0].word    = i_head_word[0];
      trace_nxt[0].rd      = i_head_rd[0];
      trace_nxt[0].prd     = i_head_prd[0];
      trace_nxt[0].cluster = i_head_cluster[0];
      trace_nxt[0].trap    = 1'b1;
      trace_nxt[0].irq     = 1'b1;
      trace_nxt[0].cause   = i_irq_cause;
      trap_valid_nxt       = 1'b1;
      trap_cause_nxt       = i_irq_cause;
      trap_pc_nxt          = i_head_pc[0];
    end
  end

  // Redirect wait
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      redirect_pending_r <= 1'b0;
    end else begin
      redirect_pending_r <= !i_flush && (redirect_pending_r || trap_valid_nxt ||
          redirect_nxt.valid || (leave[0] && (i_head_mret || i_head_sret)));
    end
  end

  // Commit output registers (C2)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_r         <= '0;
      trace_r          <= '0;
      retired_r        <= '0;
      trap_valid_r     <= 1'b0;
      trap_irq_r       <= 1'b0;
      trap_cause_r     <= '0;
      trap_pc_r        <= '0;
      trap_tval_r      <= '0;
      redirect_r       <= '0;
      serialize_r      <= '0;
      redirect_valid_r <= 1'b0;
      commit_csr_r     <= 1'b0;
      commit_mret_r    <= 1'b0;
      commit_sret_r    <= 1'b0;
      commit_sfence_r  <= 1'b0;
    end else begin
      commit_r         <= commit_nxt;
      trace_r          <= trace_nxt;
      retired_r        <= count_ones(leave & i_head_last);
      trap_valid_r     <= trap_valid_nxt;
      trap_irq_r       <= irq_take;
      trap_cause_r     <= trap_cause_nxt;
      trap_pc_r        <= trap_pc_nxt;
      trap_tval_r      <= trap_tval_nxt;
      redirect_r       <= redirect_nxt;
      serialize_r      <= (serialize_nxt && !i_flush) ? redirect_r : '0;
      redirect_valid_r <= redirect_valid_nxt;
      commit_csr_r     <= leave[0] && i_head_csr;
      commit_mret_r    <= leave[0] && i_head_mret;
      commit_sret_r    <= leave[0] && i_head_sret;
      commit_sfence_r  <= leave[0] && i_head_sfence;
    end
  end

  assign o_commit        = commit_r;
  assign o_trace         = trace_r;
  assign o_retired       = retired_r;
  assign o_trap_valid    = trap_valid_r;
  assign o_trap_irq      = trap_irq_r;
  assign o_trap_cause    = trap_cause_r;
  assign o_trap_pc       = trap_pc_r;
  assign o_trap_tval     = trap_tval_r;
  assign o_commit_csr    = commit_csr_r;
  assign o_commit_mret   = commit_mret_r;
  assign o_commit_sret   = commit_sret_r;
  assign o_commit_sfence = commit_sfence_r;

  always_comb begin
    o_commit_redirect       = serialize_r.valid ? serialize_r : (serialize_nxt ? '0 : redirect_r);
    o_commit_redirect.valid = redirect_valid_r;
  end

  // Close the head to atomics once an interrupt or a redirect has taken its place, because the
  // flush comes only a cycle or two later and an atomic sent meanwhile would be performed twice
  assign o_head_closed = !open || irq_take;

  // Checks
  logic [COMMIT_WIDTH-1:0] commit_valid;
  logic [COMMIT_WIDTH-1:0] trace_valid;
  logic [COMMIT_WIDTH-1:0] trace_trap;
  logic [COMMIT_WIDTH-1:0] commit_next_valid;
  logic record_mismatch;
  logic first_mismatch;

  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      commit_valid[k]      = commit_r[k].valid;
      commit_next_valid[k] = commit_nxt[k].valid;
      trace_valid[k]       = trace_r[k].valid;
      trace_trap[k]        = trace_r[k].valid && trace_r[k].trap;
    end
    first_mismatch = 1'b0;
    for (int k = 0; k + 1 < COMMIT_WIDTH; k++) begin
      if ((rob_count_t'(k + 1) < i_count) && i_head_valid[k] && i_head_valid[k+1] &&
          (i_head_last[k] != i_head_first[k+1])) begin
        first_mismatch = 1'b1;
      end
    end
    record_mismatch = 1'b0;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      if (trap_at[k] && !i_head_trap[k] && !((k == 0) && system_illegal) &&
          !(i_record_valid && (i_record_id == rob_advance(
              i_head, count_t'(k)
          )))) begin
        record_mismatch = 1'b1;
      end
    end
  end

  // A killed branch is live
  assert property (@(posedge clk) disable iff (!rst_n) !kill || i_flush || (branch_offset < i_count))
  else $error("fl_rob_commit: kill of a branch that is not live");

  // Commit only complete entries, in order, as a prefix
  assert property (@(posedge clk) disable iff (!rst_n) (commit_valid & (commit_valid + 1'b1)) == '0)
  else $error("fl_rob_commit: commit slots are not a prefix");

  assert property (@(posedge clk) disable iff (!rst_n) (trace_valid & (trace_valid + 1'b1)) == '0)
  else $error("fl_rob_commit: trace slots are not a prefix");

  assert property (@(posedge clk) disable iff (!rst_n) count_ones(
      commit_next_valid
  ) == commit_count)
  else $error("fl_rob_commit: head does not advance by the committed entries");

  assert property (@(posedge clk) disable iff (!rst_n) (take == '0) || !redirect_pending_r)
  else $error("fl_rob_commit: commit after a trap or redirect");

  // The separate valid flop matches the output mux
  assert property (@(posedge clk) disable iff (!rst_n)
      redirect_valid_r == (serialize_r.valid || (redirect_r.valid && !serialize_nxt)))
  else $error("fl_rob_commit: redirect valid flop differs from its redirect");

  // At most one of trap and redirect, and nothing while one waits for its flush
  assert property (@(posedge clk) disable iff (!rst_n) !(o_trap_valid && o_commit_redirect.valid))
  else $error("fl_rob_commit: trap and redirect in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(replay_at | refetch_at | trap_at))
  else $error("fl_rob_commit: more than one stop in the committing run");

  assert property (@(posedge clk) disable iff (!rst_n) trap_at[COMMIT_WIDTH-1:1] == '0)
  else $error("fl_rob_commit: trap of an entry that is not the oldest");

  assert property (@(posedge clk) disable iff (!rst_n) !irq_take || (take == '0))
  else $error("fl_rob_commit: commit in an interrupt cycle");

  // Entries that stop the run must be the oldest to execute
  assert property (@(posedge clk) disable iff (!rst_n)
      ((take & (i_head_serialize | i_head_drain | i_head_wfi | i_head_atomic)) &
       ~i_head_must_be_oldest) == '0)
  else $error("fl_rob_commit: serializing entry not marked oldest");

  assert property (@(posedge clk) disable iff (!rst_n) (take & i_head_replay) == '0)
  else $error("fl_rob_commit: commit of a replayed entry");

  assert property (@(posedge clk) disable iff (!rst_n) !o_trap_valid ||
      (trace_trap == (trace_valid & ~(trace_valid >> 1))))
  else $error("fl_rob_commit: trap without exactly one final trap record");

  // Micro-ops of one instruction stay together
  assert property (@(posedge clk) disable iff (!rst_n) !first_mismatch)
  else $error("fl_rob_commit: first and last flags of neighbouring entries disagree");

  assert property (@(posedge clk) disable iff (!rst_n) !record_mismatch)
  else $error("fl_rob_commit: trapping entry is not the recorded oldest exception");

endmodule
