// SFENCE.VMA order check

// The check reads only the fields of records and requests that it needs.
/* verilator lint_off UNUSEDSIGNAL */
module fl_tb_sfence_check
  import fl_pkg::*;
  import fl_ref_pkg::*;
  import fl_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports watched
    input logic           [    DC_LANES-1:0] i_dc_req_valid,
    input logic           [    DC_LANES-1:0] i_dc_req_ready,
    input dc_req_t        [    DC_LANES-1:0] i_dc_req,
    input logic           [    DC_LANES-1:0] i_dc_resp_valid,
    input dc_resp_t       [    DC_LANES-1:0] i_dc_resp,
    input logic           [    DC_LANES-1:0] i_tlb_req_valid,
    input tlb_req_t       [    DC_LANES-1:0] i_tlb_req,
    input tlb_flush_t                        i_tlb_flush,
    input logic                              i_redirect_valid,
    input xlen_t                             i_redirect_pc,
    input redirect_kind_e                    i_redirect_kind,
    input trace_commit_t  [COMMIT_WIDTH-1:0] i_trace_commit
);

  localparam logic [31:0] ECALL = 32'h0000_0073;

  // Settings
  bit enabled;
  u64_t younger_page;
  int younger_pages;
  int minimum_waits;
  bit csr_flush_enabled;
  int csr_flush_minimum;

  // Stores committed and not yet written, as bytes not sent and tags not answered
  int unsent_bytes;
  logic [DC_TAGS-1:0] store_tag;
  longint unsigned store_taken[DC_TAGS];
  bit unwritten_at_last_commit;
  longint unsigned last_store_commit;

  // The SFENCE.VMA in progress
  bit active;
  u64_t sfence_pc;
  longint unsigned commit_cycle;
  bit flushed;
  longint unsigned flush_cycle;
  bit redirected;
  longint unsigned redirect_cycle;

  // Statistics
  bit reported;
  int sfences;
  int sfence_flushes;
  int waits;
  longint unsigned early_lookups;

  // CSR writes that must flush the DTLB in the next cycle
  bit csr_flush_due;
  u64_t csr_flush_pc;
  int csr_flushes;
  bit csr_reported;

  initial begin
    enabled = plusarg_int("sfence_check", 0) != 0;
    younger_page = plusarg_hex("sfence_younger_page", '1);
    younger_pages = plusarg_int("sfence_younger_pages", 0);
    minimum_waits = plusarg_int("sfence_min_waits", 0);
    csr_flush_enabled = plusarg_int("csr_flush_check", 0) != 0;
    csr_flush_minimum = plusarg_int("csr_flush_min", 0);
    csr_flush_due = 0;
    csr_flushes = 0;
    csr_reported = 0;
    restart();
  end

  function automatic void restart();
    unsent_bytes = 0;
    store_tag = '0;
    unwritten_at_last_commit = 0;
    last_store_commit = 0;
    active = 0;
    reported = 0;
    sfences = 0;
    sfence_flushes = 0;
    waits = 0;
    early_lookups = 0;
  endfunction

  function automatic bit stores_unwritten();
    return unsent_bytes > 0 || store_tag != 0;
  endfunction

  function automatic bit is_sfence(u32_t word);
    return word[31:25] == 7'b0001001 && word[14:0] == {3'b000, 5'd0, OPC_SYSTEM};
  endfunction

  // A CSR instruction that writes satp, mstatus or sstatus. CSRRW and CSRRWI
  // always write, the others only with a nonzero rs1 field or immediate.
  function automatic bit writes_translation_csr(u32_t word);
    logic [11:0] csr;
    csr = word[31:20];
    if (word[6:0] != OPC_SYSTEM || word[13:12] == 2'b00) return 0;
    if (!(csr inside {12'h180, 12'h300, 12'h100})) return 0;
    return word[13:12] == 2'b01 || word[19:15] != 5'd0;
  endfunction

  // Every retired write of satp, mstatus or sstatus flushes the DTLB in the next cycle
  function automatic void watch_csr_flush();
    if (csr_flush_due) begin
      csr_flush_due = 0;
      if (!i_tlb_flush.valid || !i_tlb_flush.all_addr || !i_tlb_flush.all_asid) begin
        fail($sformatf(
             "no DTLB flush of every entry in the cycle after the CSR write at pc %h", csr_flush_pc
             ));
      end else begin
        csr_flushes++;
      end
    end
    for (int slot = 0; slot < COMMIT_WIDTH; slot++) begin
      if (!i_trace_commit[slot].valid) continue;
      if (i_trace_commit[slot].trap) begin
        if (!i_trace_commit[slot].irq && i_trace_commit[slot].word == ECALL) report_csr_flushes();
        continue;
      end
      if (writes_translation_csr(i_trace_commit[slot].word)) begin
        csr_flush_due = 1;
        csr_flush_pc  = i_trace_commit[slot].pc;
      end
    end
  endfunction

  // Report at the first ECALL, which the programs that ask for a minimum use only to exit
  function automatic void report_csr_flushes();
    if (csr_reported) return;
    csr_reported = 1;
    $display("%s: %0d writes of satp, mstatus or sstatus flushed the DTLB in the next cycle",
             test_name, csr_flushes);
    if (csr_flushes < csr_flush_minimum) begin
      fail($sformatf(
           "only %0d CSR writes were checked for their DTLB flush, %0d wanted",
           csr_flushes,
           csr_flush_minimum
           ));
    end
  endfunction

  // Index of a page among the pages that only the accesses after SFENCE.VMA
  // number i touch, or -1
  function automatic int younger_index(u64_t addr);
    u64_t page;
    page = addr >> PAGE_SHIFT;
    if (younger_page == '1 || page < younger_page || page >= younger_page + u64_t'(younger_pages))
      return -1;
    return int'(page - younger_page);
  endfunction

  // Close the SFENCE.VMA in progress once both its flush and its redirect came
  function automatic void finish_sfence();
    $display("%s: SFENCE.VMA at pc %h committed at cycle %0d, last older store at %0d%s",
             test_name, sfence_pc, commit_cycle, last_store_commit,
             $sformatf(", DTLB flush at %0d, redirect at %0d", flush_cycle, redirect_cycle));
    active = 0;
  endfunction

  // Report at the exit call, and fail a run that did not reach the case often enough
  function automatic void report();
    if (reported) return;
    reported = 1;
    $display("%s: %0d SFENCE.VMA checked, %0d with older stores unwritten at the head", test_name,
             sfences, waits);
    if (younger_page != '1) begin
      $display("%s: %0d DTLB lookups of younger pages before their flush, which are discarded",
               test_name, early_lookups);
    end
    if (waits < minimum_waits) begin
      fail($sformatf(
           "only %0d SFENCE.VMA found older stores unwritten at the head, %0d wanted",
           waits,
           minimum_waits
           ));
    end
  endfunction

  // Commit records, slot 0 oldest
  function automatic void watch_commits();
    bit older_committed;
    older_committed = 0;
    for (int slot = 0; slot < COMMIT_WIDTH; slot++) begin
      if (!i_trace_commit[slot].valid) continue;
      if (i_trace_commit[slot].trap) begin
        if (!i_trace_commit[slot].irq && i_trace_commit[slot].word == ECALL) report();
        continue;
      end
      if (i_trace_commit[slot].word[6:0] == OPC_STORE) begin
        unsent_bytes += 1 << i_trace_commit[slot].word[13:12];
        last_store_commit = cycle;
      end
      if (is_sfence(i_trace_commit[slot].word)) begin
        start_sfence(i_trace_commit[slot].pc);
      end else begin
        older_committed = 1;
      end
    end
    if (older_committed) unwritten_at_last_commit = stores_unwritten();
  endfunction

  function automatic void start_sfence(u64_t pc);
    if (active) fail($sformatf("SFENCE.VMA at pc %h committed before the last one finished", pc));
    sfences++;
    if (unwritten_at_last_commit) waits++;
    active = 1;
    sfence_pc = pc;
    commit_cycle = cycle;
    flushed = 0;
    redirected = 0;
  endfunction

  function automatic string unanswered_list();
    string text;
    text = "";
    for (int tag = 0; tag < DC_TAGS; tag++) begin
      if (store_tag[tag]) begin
        text = {text, $sformatf(", tag %0d taken at cycle %0d", tag, store_taken[tag])};
      end
    end
    return text;
  endfunction

  // Cache port: answered tags first, because a tag can be reused in its answer cycle
  function automatic void watch_cache();
    int index;
    for (int lane = 0; lane < DC_LANES; lane++) begin
      if (i_dc_resp_valid[lane]) store_tag[i_dc_resp[lane].tag] = 0;
    end
    for (int lane = 0; lane < DC_LANES; lane++) begin
      if (!(i_dc_req_valid[lane] && i_dc_req_ready[lane])) continue;
      if (i_dc_req[lane].op == DC_STORE) begin
        unsent_bytes -= $countones(i_dc_req[lane].mask);
        store_tag[i_dc_req[lane].tag]   = 1;
        store_taken[i_dc_req[lane].tag] = cycle;
      end
      index = younger_index(64'(i_dc_req[lane].paddr));
      if (index >= sfences) begin
        fail($sformatf(
             "cache took an access to %h, younger than SFENCE.VMA %0d, before that one committed",
             i_dc_req[lane].paddr,
             index
             ));
      end
    end
  endfunction

  // DTLB port: the flush in the cycle after the commit, with every older
  // store written and no later than the redirect
  function automatic void watch_dtlb();
    int index;
    if (i_tlb_flush.valid && active && !flushed) begin
      flushed = 1;
      flush_cycle = cycle;
      sfence_flushes++;
      if (cycle != commit_cycle + 1) begin
        fail($sformatf(
             "DTLB flush %0d cycles after the SFENCE.VMA at pc %h committed",
             cycle - commit_cycle,
             sfence_pc
             ));
      end
      if (redirected && redirect_cycle < cycle) begin
        fail($sformatf(
             "redirect of the SFENCE.VMA at pc %h at cycle %0d, before its DTLB flush",
             sfence_pc,
             redirect_cycle
             ));
      end
      if (!i_tlb_flush.all_addr || !i_tlb_flush.all_asid) begin
        fail($sformatf("DTLB flush of SFENCE.VMA at pc %h does not cover every entry", sfence_pc));
      end
      if (stores_unwritten()) begin
        fail($sformatf(
             "DTLB flush of SFENCE.VMA at pc %h with %0d store bytes unsent and %0d unanswered%s",
             sfence_pc,
             unsent_bytes,
             $countones(
                 store_tag
             ),
             unanswered_list()
             ));
      end
    end
    if (active && !flushed && cycle > commit_cycle + 1) begin
      fail($sformatf("no DTLB flush in the cycle after the SFENCE.VMA at pc %h committed", sfence_pc
           ));
      flushed = 1;
      flush_cycle = cycle;
      sfence_flushes++;
    end
    for (int lane = 0; lane < DC_LANES; lane++) begin
      index = younger_index(i_tlb_req[lane].vaddr);
      if (i_tlb_req_valid[lane] && index >= sfence_flushes) early_lookups++;
    end
  endfunction

  // Redirect of the SFENCE.VMA in progress
  function automatic void watch_redirect();
    if (!(i_redirect_valid && active && !redirected)) return;
    redirected = 1;
    redirect_cycle = cycle;
    if (i_redirect_kind != REDIRECT_SERIALIZE || i_redirect_pc != sfence_pc + 64'd4) begin
      fail($sformatf(
           "redirect %s to %h after the SFENCE.VMA at pc %h, expected a serializing one to %h",
           i_redirect_kind.name(),
           i_redirect_pc,
           sfence_pc,
           sfence_pc + 64'd4
           ));
    end
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      if (csr_flush_enabled && !rst_n) begin
        csr_flush_due = 0;
      end else if (csr_flush_enabled) begin
        watch_csr_flush();
      end
      if (!enabled) begin
        continue;
      end else if (!rst_n) begin
        restart();
      end else begin
        watch_commits();
        watch_cache();
        watch_redirect();
        watch_dtlb();
        if (active && flushed && redirected) finish_sfence();
      end
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
