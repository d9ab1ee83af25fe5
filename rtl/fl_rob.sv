// Reorder buffer

module fl_rob
  import fl_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               i_alloc_valid,
    input  count_t                                             i_alloc_count,
    output rob_id_t                                            o_tail,
    output logic             [ ROB_COUNT_W-1:0]                o_free,
    input  logic                                               i_dispatch_valid,
    input  logic             [RENAME_WIDTH-1:0]                i_dispatch_slot_valid,
    input  uop_t             [RENAME_WIDTH-1:0]                i_dispatch_uop,
    input  complete_t        [NUM_CLUSTERS-1:0][ALU_PORTS-1:0] i_complete_alu,
    input  complete_t        [NUM_CLUSTERS-1:0]                i_complete_mem,
    output rob_id_t                                            o_head,
    output commit_reg_t      [COMMIT_WIDTH-1:0]                o_commit,
    output trace_commit_t    [COMMIT_WIDTH-1:0]                o_trace,
    output count_t                                             o_retired,
    output logic                                               o_trap_valid,
    output logic                                               o_trap_irq,
    output cause_t                                             o_trap_cause,
    output xlen_t                                              o_trap_pc,
    output xlen_t                                              o_trap_tval,
    output commit_redirect_t                                   o_commit_redirect,
    output logic                                               o_commit_csr,
    output logic                                               o_commit_mret,
    output logic                                               o_commit_sret,
    output logic                                               o_commit_sfence,
    output logic                                               o_head_closed,
    input  logic                                               i_store_drained,
    input  logic                                               i_head_sent,
    input  logic                                               i_irq_valid,
    input  cause_t                                             i_irq_cause,
    input  logic                                               i_wfi_wake,
    input  priv_e                                              i_priv,
    input  logic                                               i_mret_illegal,
    input  logic                                               i_sret_illegal,
    input  logic                                               i_wfi_illegal,
    input  logic                                               i_sfence_illegal,
    input  branch_bcast_t                                      i_branch,
    input  logic                                               i_flush
);

  localparam int BANK_W = $clog2(ROB_BANKS);
  localparam int ROW_W = ROB_IDX_W - BANK_W;
  localparam int COMPLETE_PORTS = NUM_CLUSTERS * (ALU_PORTS + 1);
  localparam int CANDIDATES = COMPLETE_PORTS + 1;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [ROB_IDX_W-1:0] index_t;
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

  // Pointers
  rob_id_t                               head_r;
  rob_id_t                               head_nxt;
  rob_id_t                               tail_r;
  rob_id_t                               tail_nxt;
  rob_count_t                            count_r;
  rob_count_t                            count_nxt;
  rob_count_t                            free_r;
  rob_count_t                            free_nxt;
  logic                                  redirect_pending_r;

  // Group allocated last cycle, written this cycle
  logic                                  dispatch_pending_r;
  rob_id_t                               dispatch_base_r;
  count_t                                dispatch_count_r;

  // Oldest exception reported by a completion
  logic                                  record_valid_r;
  rob_id_t                               record_id_r;
  cause_t                                record_cause_r;
  xlen_t                                 record_tval_r;
  logic                                  record_valid_nxt;
  rob_id_t                               record_id_nxt;
  cause_t                                record_cause_nxt;
  xlen_t                                 record_tval_nxt;

  // Commit outputs
  commit_reg_t      [  COMMIT_WIDTH-1:0] commit_r;
  commit_reg_t      [  COMMIT_WIDTH-1:0] commit_nxt;
  trace_commit_t    [  COMMIT_WIDTH-1:0] trace_r;
  trace_commit_t    [  COMMIT_WIDTH-1:0] trace_nxt;
  count_t                                retired_r;
  logic                                  trap_valid_r;
  logic                                  trap_irq_r;
  cause_t                                trap_cause_r;
  xlen_t                                 trap_pc_r;
  xlen_t                                 trap_tval_r;
  logic                                  trap_valid_nxt;
  cause_t                                trap_cause_nxt;
  xlen_t                                 trap_pc_nxt;
  xlen_t                                 trap_tval_nxt;
  commit_redirect_t                      redirect_r;
  commit_redirect_t                      redirect_nxt;
  commit_redirect_t                      serialize_r;
  logic                                  serialize_nxt;
  logic                                  commit_csr_r;
  logic                                  commit_mret_r;
  logic                                  commit_sret_r;
  logic                                  commit_sfence_r;

  logic                                  kill;
  logic                                  alloc_fire;
  logic                                  dispatch_fire;
  complete_t        [COMPLETE_PORTS-1:0] complete_all;

  // Dispatch per bank
  logic             [     ROB_BANKS-1:0] write_valid;
  row_t             [     ROB_BANKS-1:0] write_row;
  uop_t             [     ROB_BANKS-1:0] write_uop;
  logic             [     ROB_BANKS-1:0] write_trap;
  cause_t           [     ROB_BANKS-1:0] write_cause;

  // Head window
  logic             [  COMMIT_WIDTH-1:0] head_valid;
  logic             [  COMMIT_WIDTH-1:0] head_complete;
  logic             [  COMMIT_WIDTH-1:0] status_exception;
  logic             [  COMMIT_WIDTH-1:0] head_exception;
  logic                                  system_illegal;
  logic             [  COMMIT_WIDTH-1:0] head_must_be_oldest;
  logic             [  COMMIT_WIDTH-1:0] head_replay;
  xlen_t            [  COMMIT_WIDTH-1:0] head_pc;
  insn_t            [  COMMIT_WIDTH-1:0] head_word;
  logic             [  COMMIT_WIDTH-1:0] head_rd_valid;
  areg_t            [  COMMIT_WIDTH-1:0] head_rd;
  preg_t            [  COMMIT_WIDTH-1:0] head_prd;
  preg_t            [  COMMIT_WIDTH-1:0] head_old_prd;
  cluster_t         [  COMMIT_WIDTH-1:0] head_cluster;
  logic             [  COMMIT_WIDTH-1:0] head_first;
  logic             [  COMMIT_WIDTH-1:0] head_last;
  logic             [  COMMIT_WIDTH-1:0] head_trap;
  cause_t                                head_cause;
  logic             [  COMMIT_WIDTH-1:0] head_compressed;
  logic             [  COMMIT_WIDTH-1:0] head_load;
  logic             [  COMMIT_WIDTH-1:0] head_store;
  logic             [  COMMIT_WIDTH-1:0] head_atomic;
  logic             [  COMMIT_WIDTH-1:0] head_serialize;
  logic             [  COMMIT_WIDTH-1:0] head_refetch;
  logic             [  COMMIT_WIDTH-1:0] head_drain;
  logic                                  head_csr;
  logic                                  head_mret;
  logic                                  head_sret;
  logic             [  COMMIT_WIDTH-1:0] head_wfi;
  logic                                  head_sfence;

  // Commit decision
  rob_count_t                            branch_offset;
  logic             [  COMMIT_WIDTH-1:0] live;
  logic             [  COMMIT_WIDTH-1:0] ready;
  logic             [  COMMIT_WIDTH-1:0] take;
  logic             [  COMMIT_WIDTH-1:0] leave;
  logic             [  COMMIT_WIDTH-1:0] trap_at;
  logic             [  COMMIT_WIDTH-1:0] replay_at;
  logic             [  COMMIT_WIDTH-1:0] refetch_at;
  logic             [     ROB_BANKS-1:0] retire;
  logic                                  open;
  logic                                  irq_take;
  count_t                                commit_count;
  cause_t                                head_trap_cause;
  xlen_t                                 head_trap_tval;

  assign kill = i_branch.kill;
  assign alloc_fire = i_alloc_valid && !kill && !i_flush;

  // Drop the group in DS on a kill or flush. The killing branch has already executed, so
  // every micro-op of that group is younger than it.
  assign dispatch_fire = dispatch_pending_r && i_dispatch_valid && !kill && !i_flush;

  // Gather the completion ports
  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int a = 0; a < ALU_PORTS; a++) begin
        complete_all[c*ALU_PORTS+a] = i_complete_alu[c][a];
      end
      complete_all[NUM_CLUSTERS*ALU_PORTS+c] = i_complete_mem[c];
    end
  end

  // Route each dispatch slot to its bank
  always_comb begin
    for (int b = 0; b < ROB_BANKS; b++) begin
      bank_t slot;
      slot = bank_t'(b) - dispatch_base_r.index[BANK_W-1:0];
      write_valid[b] = dispatch_fire && (count_t'(slot) < dispatch_count_r) &&
          i_dispatch_slot_valid[slot];
      write_row[b] = rob_bank_row(dispatch_base_r.index, bank_t'(b));
      write_uop[b] = i_dispatch_uop[slot];
      write_trap[b] = write_uop[b].exc_valid || (write_uop[b].op == OP_ECALL) ||
          (write_uop[b].op == OP_EBREAK);
      if (write_uop[b].exc_valid) begin
        write_cause[b] = write_uop[b].exc_cause;
      end else if (write_uop[b].op == OP_EBREAK) begin
        write_cause[b] = CAUSE_BREAKPOINT;
      end else begin
        write_cause[b] = CAUSE_ECALL_M;
      end
    end
  end

  fl_rob_status u_status (
      .clk                  (clk),
      .rst_n                (rst_n),
      .i_alloc_valid        (alloc_fire),
      .i_alloc_base         (tail_r.index),
      .i_alloc_count        (i_alloc_count),
      .i_write_valid        (write_valid),
      .i_write_row          (write_row),
      .i_write_uop          (write_uop),
      .i_write_trap         (write_trap),
      .i_complete           (complete_all),
      .i_head               (head_r.index),
      .i_retire             (retire),
      .o_head_valid         (head_valid),
      .o_head_complete      (head_complete),
      .o_head_exception     (status_exception),
      .o_head_must_be_oldest(head_must_be_oldest),
      .o_head_replay        (head_replay),
      .i_flush              (i_flush)
  );

  fl_rob_payload u_payload (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_write_valid    (write_valid),
      .i_write_row      (write_row),
      .i_write_uop      (write_uop),
      .i_write_trap     (write_trap),
      .i_write_cause    (write_cause),
      .i_head           (head_r.index),
      .i_retire         (retire),
      .o_head_pc        (head_pc),
      .o_head_word      (head_word),
      .o_head_rd_valid  (head_rd_valid),
      .o_head_rd        (head_rd),
      .o_head_prd       (head_prd),
      .o_head_old_prd   (head_old_prd),
      .o_head_cluster   (head_cluster),
      .o_head_first     (head_first),
      .o_head_last      (head_last),
      .o_head_trap      (head_trap),
      .o_head_cause     (head_cause),
      .o_head_compressed(head_compressed),
      .o_head_load      (head_load),
      .o_head_store     (head_store),
      .o_head_atomic    (head_atomic),
      .o_head_serialize (head_serialize),
      .o_head_refetch   (head_refetch),
      .o_head_drain     (head_drain),
      .o_head_csr       (head_csr),
      .o_head_mret      (head_mret),
      .o_head_sret      (head_sret),
      .o_head_wfi       (head_wfi),
      .o_head_sfence    (head_sfence)
  );

  // Find the committing run (C1). In a kill cycle the run stops at the branch, because
  // the entries behind it may already be complete on the wrong path.
  assign branch_offset = rob_distance(head_r, i_branch.rob_id);
  assign open = !redirect_pending_r && !i_flush;

  // Hold a serializing redirect one cycle longer, so that the DTLB flush that the CSR unit sends
  // a cycle after SFENCE.VMA or a translation CSR write commits never comes after it
  assign serialize_nxt = redirect_r.valid && (redirect_r.kind == REDIRECT_SERIALIZE);

  // Check the privilege of a system instruction at the head, where the state is current
  assign system_illegal = (head_mret && i_mret_illegal) || (head_sret && i_sret_illegal) ||
      (head_wfi[0] && i_wfi_illegal) || (head_sfence && i_sfence_illegal);

  always_comb begin
    head_exception    = status_exception;
    head_exception[0] = status_exception[0] || system_illegal;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      live[k] = (rob_count_t'(k) < count_r) && head_valid[k] &&
          !(kill && (rob_count_t'(k) > branch_offset));
      ready[k] = live[k] && head_complete[k] && !head_replay[k] &&
          ((k == 0) || (!head_must_be_oldest[k] && !head_exception[k])) &&
          !(head_drain[k] && !i_store_drained) && !(head_wfi[k] && !i_wfi_wake && !head_exception[k]);
    end
  end

  // Take an interrupt in place of the oldest entry. A sent atomic or a legal WFI at the head
  // commits first, and the interrupt goes to the entry after it.
  assign irq_take = open && i_irq_valid && live[0] && !(head_atomic[0] && i_head_sent) &&
      !(head_wfi[0] && !i_wfi_illegal);

  always_comb begin
    logic run;
    run = open && !irq_take;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      replay_at[k] = run && live[k] && head_replay[k];
      run          = run && ready[k];
      take[k]      = run;
      run          = run && !head_exception[k] && !head_serialize[k] && !(i_irq_valid && (k == 0));
    end
    leave        = take & ~head_exception;
    trap_at      = take & head_exception;
    refetch_at   = leave & head_refetch;
    commit_count = count_ones(leave);
    for (int b = 0; b < ROB_BANKS; b++) begin
      retire[b] = leave[bank_t'(b)-head_r.index[BANK_W-1:0]];
    end
  end

  // Select the trap cause and value. A trapping entry commits only as the oldest, so an interrupt
  // that arrives as it reaches the head can still be taken in its place. An illegal instruction
  // reported at execute (a CSR access) takes its word from the payload, because the cluster does
  // not hold it. Decode marks every ECALL with the M-mode cause, and the privilege fixes it here.
  always_comb begin
    if (head_trap[0] && (head_cause == CAUSE_ECALL_M)) begin
      head_trap_cause = CAUSE_ECALL_U + cause_t'(i_priv);
      head_trap_tval  = '0;
    end else if (head_trap[0]) begin
      head_trap_cause = head_cause;
      head_trap_tval  = decode_trap_value(head_cause, head_pc[0], head_word[0]);
    end else if (system_illegal || (record_cause_r == CAUSE_ILLEGAL_INSN)) begin
      head_trap_cause = CAUSE_ILLEGAL_INSN;
      head_trap_tval  = xlen_t'(head_word[0]);
    end else begin
      head_trap_cause = record_cause_r;
      head_trap_tval  = record_tval_r;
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
        commit_nxt[k].rd_valid = head_rd_valid[k];
        commit_nxt[k].rd       = head_rd[k];
        commit_nxt[k].prd      = head_prd[k];
        commit_nxt[k].old_prd  = head_old_prd[k];
        commit_nxt[k].load     = head_load[k];
        commit_nxt[k].store    = head_store[k];
      end
      if (take[k] && (head_last[k] || head_exception[k])) begin
        trace_nxt[rank[SLOT_W-1:0]].valid    = 1'b1;
        trace_nxt[rank[SLOT_W-1:0]].pc       = head_pc[k];
        trace_nxt[rank[SLOT_W-1:0]].word     = head_word[k];
        trace_nxt[rank[SLOT_W-1:0]].rd_valid = head_rd_valid[k] && !head_exception[k];
        trace_nxt[rank[SLOT_W-1:0]].rd       = head_rd[k];
        trace_nxt[rank[SLOT_W-1:0]].prd      = head_prd[k];
        trace_nxt[rank[SLOT_W-1:0]].cluster  = head_cluster[k];
        trace_nxt[rank[SLOT_W-1:0]].trap     = head_exception[k];
        trace_nxt[rank[SLOT_W-1:0]].cause    = trap_at[k] ? head_trap_cause : '0;
      end
      if (head_last[k] || head_exception[k]) begin
        rank = rank + 1'b1;
      end
      if (replay_at[k]) begin
        redirect_nxt.valid = 1'b1;
        redirect_nxt.kind  = REDIRECT_REPLAY;
        redirect_nxt.pc    = head_pc[k];
      end
      if (refetch_at[k]) begin
        redirect_nxt.valid = 1'b1;
        redirect_nxt.kind  = REDIRECT_SERIALIZE;
        redirect_nxt.pc    = head_pc[k] + (head_compressed[k] ? xlen_t'(2) : xlen_t'(4));
      end
    end

    // Report the trap of the oldest entry
    if (trap_at[0]) begin
      trap_valid_nxt = 1'b1;
      trap_cause_nxt = head_trap_cause;
      trap_pc_nxt    = head_pc[0];
      trap_tval_nxt  = head_trap_tval;
    end

    // Report the interrupt as a trap record of the entry it replaces
    if (irq_take) begin
      trace_nxt[0].valid   = 1'b1;
      trace_nxt[0].pc      = head_pc[0];
      trace_nxt[0].word    = head_word[0];
      trace_nxt[0].rd      = head_rd[0];
      trace_nxt[0].prd     = head_prd[0];
      trace_nxt[0].cluster = head_cluster[0];
      trace_nxt[0].trap    = 1'b1;
      trace_nxt[0].irq     = 1'b1;
      trace_nxt[0].cause   = i_irq_cause;
      trap_valid_nxt       = 1'b1;
      trap_cause_nxt       = i_irq_cause;
      trap_pc_nxt          = head_pc[0];
    end
  end

  // Advance the pointers
  always_comb begin
    count_t alloc_step;
    alloc_step = alloc_fire ? i_alloc_count : '0;
    head_nxt   = rob_advance(head_r, commit_count);
    if (i_flush) begin
      head_nxt  = tail_r;
      tail_nxt  = tail_r;
      count_nxt = '0;
      free_nxt  = rob_count_t'(ROB_DEPTH);
    end else if (kill) begin
      tail_nxt  = rob_advance(i_branch.rob_id, count_t'(1));
      count_nxt = branch_offset + 1'b1 - rob_count_t'(commit_count);
      free_nxt  = rob_count_t'(ROB_DEPTH - 1) - branch_offset + rob_count_t'(commit_count);
    end else begin
      tail_nxt  = rob_advance(tail_r, alloc_step);
      count_nxt = count_r + rob_count_t'(alloc_step) - rob_count_t'(commit_count);
      free_nxt  = free_r - rob_count_t'(alloc_step) + rob_count_t'(commit_count);
    end
  end

  // Keep the oldest completion exception. An entry and every older one are compared by age,
  // and the record is dropped when a kill removes its entry.
  always_comb begin
    logic    [CANDIDATES-1:0]                 candidate_valid;
    rob_id_t [CANDIDATES-1:0]                 candidate_id;
    cause_t  [CANDIDATES-1:0]                 candidate_cause;
    xlen_t   [CANDIDATES-1:0]                 candidate_tval;
    logic    [CANDIDATES-1:0][CANDIDATES-1:0] beats;
    for (int p = 0; p < COMPLETE_PORTS; p++) begin
      candidate_valid[p] = complete_all[p].valid && complete_all[p].exc_valid;
      candidate_id[p]    = complete_all[p].rob_id;
      candidate_cause[p] = complete_all[p].exc_cause;
      candidate_tval[p]  = complete_all[p].tval;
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
    if (i_flush || (kill && rob_older(i_branch.rob_id, record_id_nxt))) begin
      record_valid_nxt = 1'b0;
    end
  end

  // Pointer and record registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_r             <= '0;
      tail_r             <= '0;
      count_r            <= '0;
      free_r             <= rob_count_t'(ROB_DEPTH);
      redirect_pending_r <= 1'b0;
      dispatch_pending_r <= 1'b0;
      dispatch_base_r    <= '0;
      dispatch_count_r   <= '0;
      record_valid_r     <= 1'b0;
      record_id_r        <= '0;
      record_cause_r     <= '0;
      record_tval_r      <= '0;
    end else begin
      head_r <= head_nxt;
      tail_r <= tail_nxt;
      count_r <= count_nxt;
      free_r <= free_nxt;
      redirect_pending_r <= !i_flush && (redirect_pending_r || trap_valid_nxt ||
          redirect_nxt.valid || (leave[0] && (head_mret || head_sret)));
      dispatch_pending_r <= alloc_fire;
      dispatch_base_r <= tail_r;
      dispatch_count_r <= i_alloc_count;
      record_valid_r <= record_valid_nxt;
      record_id_r <= record_id_nxt;
      record_cause_r <= record_cause_nxt;
      record_tval_r <= record_tval_nxt;
    end
  end

  // Commit output registers (C2)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_r        <= '0;
      trace_r         <= '0;
      retired_r       <= '0;
      trap_valid_r    <= 1'b0;
      trap_irq_r      <= 1'b0;
      trap_cause_r    <= '0;
      trap_pc_r       <= '0;
      trap_tval_r     <= '0;
      redirect_r      <= '0;
      serialize_r     <= '0;
      commit_csr_r    <= 1'b0;
      commit_mret_r   <= 1'b0;
      commit_sret_r   <= 1'b0;
      commit_sfence_r <= 1'b0;
    end else begin
      commit_r        <= commit_nxt;
      trace_r         <= trace_nxt;
      retired_r       <= count_ones(leave & head_last);
      trap_valid_r    <= trap_valid_nxt;
      trap_irq_r      <= irq_take;
      trap_cause_r    <= trap_cause_nxt;
      trap_pc_r       <= trap_pc_nxt;
      trap_tval_r     <= trap_tval_nxt;
      redirect_r      <= redirect_nxt;
      serialize_r     <= (serialize_nxt && !i_flush) ? redirect_r : '0;
      commit_csr_r    <= leave[0] && head_csr;
      commit_mret_r   <= leave[0] && head_mret;
      commit_sret_r   <= leave[0] && head_sret;
      commit_sfence_r <= leave[0] && head_sfence;
    end
  end

  assign o_tail            = tail_r;
  assign o_free            = free_r;
  assign o_head            = head_r;
  assign o_commit          = commit_r;
  assign o_trace           = trace_r;
  assign o_retired         = retired_r;
  assign o_trap_valid      = trap_valid_r;
  assign o_trap_irq        = trap_irq_r;
  assign o_trap_cause      = trap_cause_r;
  assign o_trap_pc         = trap_pc_r;
  assign o_trap_tval       = trap_tval_r;
  assign o_commit_redirect = serialize_r.valid ? serialize_r : (serialize_nxt ? '0 : redirect_r);
  assign o_commit_csr      = commit_csr_r;
  assign o_commit_mret     = commit_mret_r;
  assign o_commit_sret     = commit_sret_r;
  assign o_commit_sfence   = commit_sfence_r;

  // Close the head to atomics once an interrupt or a redirect has taken its place, because the
  // flush comes only a cycle or two later and an atomic sent meanwhile would be performed twice
  assign o_head_closed     = !open || irq_take;

  // Checks

  // Assertion support: an allocation dropped by a kill or flush, whose group can still be
  // dispatched a cycle later
  logic dispatch_dropped_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dispatch_dropped_r <= 1'b0;
    end else begin
      dispatch_dropped_r <= i_alloc_valid && !alloc_fire;
    end
  end

  logic [COMPLETE_PORTS-1:0] complete_outside;
  logic [RENAME_WIDTH-1:0] dispatch_expected;
  logic [RENAME_WIDTH-1:0] dispatch_id_wrong;
  logic [COMMIT_WIDTH-1:0] commit_valid;
  logic [COMMIT_WIDTH-1:0] trace_valid;
  logic [COMMIT_WIDTH-1:0] trace_trap;
  logic record_mismatch;
  logic first_mismatch;
  rob_count_t pointer_distance;
  rob_id_t head_committed;

  always_comb begin
    for (int p = 0; p < COMPLETE_PORTS; p++) begin
      complete_outside[p] = complete_all[p].valid &&
          (rob_distance(head_r, complete_all[p].rob_id) >= count_r);
    end
    for (int s = 0; s < RENAME_WIDTH; s++) begin
      dispatch_expected[s] = count_t'(s) < dispatch_count_r;
      dispatch_id_wrong[s] = i_dispatch_slot_valid[s] &&
          (i_dispatch_uop[s].rob_id != rob_advance(dispatch_base_r, count_t'(s)));
    end
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      commit_valid[k] = commit_r[k].valid;
      trace_valid[k]  = trace_r[k].valid;
      trace_trap[k]   = trace_r[k].valid && trace_r[k].trap;
    end
    pointer_distance = rob_distance(head_r, tail_r);
    head_committed   = head_r;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      if (commit_nxt[k].valid) begin
        head_committed = rob_advance(head_committed, count_t'(1));
      end
    end
    first_mismatch = 1'b0;
    for (int k = 0; k + 1 < COMMIT_WIDTH; k++) begin
      if ((rob_count_t'(k + 1) < count_r) && head_valid[k] && head_valid[k+1] &&
          (head_last[k] != head_first[k+1])) begin
        first_mismatch = 1'b1;
      end
    end
    record_mismatch = 1'b0;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      if (trap_at[k] && !head_trap[k] && !((k == 0) && system_illegal) &&
          !(record_valid_r && (record_id_r == rob_advance(
              head_r, count_t'(k)
          )))) begin
        record_mismatch = 1'b1;
      end
    end
  end

  // Allocation within free space
  assert property (@(posedge clk) disable iff (!rst_n) !i_alloc_valid ||
      ((i_alloc_count != '0) && (i_alloc_count <= count_t'(RENAME_WIDTH)) &&
       (rob_count_t'(i_alloc_count) <= free_r)))
  else $error("fl_rob: allocation of %0d with %0d free", i_alloc_count, free_r);

  // Free count consistent with head and tail
  assert property (@(posedge clk) disable iff (!rst_n)
      (free_r + count_r == rob_count_t'(ROB_DEPTH)) && (count_r == pointer_distance))
  else $error("fl_rob: free %0d and count %0d disagree with the pointers", free_r, count_r);

  // Completion only of a live entry
  assert property (@(posedge clk) disable iff (!rst_n) complete_outside == '0)
  else $error("fl_rob: completion outside the live entries (ports %b)", complete_outside);

  // Dispatch exactly the group allocated a cycle earlier
  assert property (@(posedge clk) disable iff (!rst_n) !i_dispatch_valid ||
      dispatch_pending_r || dispatch_dropped_r)
  else $error("fl_rob: dispatch without an allocation");

  assert property (@(posedge clk) disable iff (!rst_n) !dispatch_pending_r ||
      (i_dispatch_valid && (i_dispatch_slot_valid == dispatch_expected) &&
       (dispatch_id_wrong == '0)))
  else $error("fl_rob: dispatch does not match the allocated group");

  // A killed branch is live
  assert property (@(posedge clk) disable iff (!rst_n) !kill || i_flush || (branch_offset < count_r))
  else $error("fl_rob: kill of a branch that is not live");

  // Commit only complete entries, in order, as a prefix
  assert property (@(posedge clk) disable iff (!rst_n) (commit_valid & (commit_valid + 1'b1)) == '0)
  else $error("fl_rob: commit slots are not a prefix");

  assert property (@(posedge clk) disable iff (!rst_n) (trace_valid & (trace_valid + 1'b1)) == '0)
  else $error("fl_rob: trace slots are not a prefix");

  assert property (@(posedge clk) disable iff (!rst_n) i_flush || (head_nxt == head_committed))
  else $error("fl_rob: head does not advance by the committed entries");

  assert property (@(posedge clk) disable iff (!rst_n) (take == '0) || !redirect_pending_r)
  else $error("fl_rob: commit after a trap or redirect");

  // At most one of trap and redirect, and nothing while one waits for its flush
  assert property (@(posedge clk) disable iff (!rst_n) !(o_trap_valid && o_commit_redirect.valid))
  else $error("fl_rob: trap and redirect in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(replay_at | refetch_at | trap_at))
  else $error("fl_rob: more than one stop in the committing run");

  assert property (@(posedge clk) disable iff (!rst_n) trap_at[COMMIT_WIDTH-1:1] == '0)
  else $error("fl_rob: trap of an entry that is not the oldest");

  assert property (@(posedge clk) disable iff (!rst_n) !irq_take || (take == '0))
  else $error("fl_rob: commit in an interrupt cycle");

  // Entries that stop the run must be the oldest to execute
  assert property (@(posedge clk) disable iff (!rst_n)
      ((take & (head_serialize | head_drain | head_wfi | head_atomic)) & ~head_must_be_oldest) == '0)
  else $error("fl_rob: serializing entry not marked oldest");

  assert property (@(posedge clk) disable iff (!rst_n) (take & head_replay) == '0)
  else $error("fl_rob: commit of a replayed entry");

  assert property (@(posedge clk) disable iff (!rst_n) !o_trap_valid ||
      (trace_trap == (trace_valid & ~(trace_valid >> 1))))
  else $error("fl_rob: trap without exactly one final trap record");

  // Micro-ops of one instruction stay together
  assert property (@(posedge clk) disable iff (!rst_n) !first_mismatch)
  else $error("fl_rob: first and last flags of neighbouring entries disagree");

  assert property (@(posedge clk) disable iff (!rst_n) !record_mismatch)
  else $error("fl_rob: trapping entry is not the recorded oldest exception");

endmodule
