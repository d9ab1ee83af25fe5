// DTLB model

// The models read only the fields of records and requests that they need.
/* verilator lint_off UNUSEDSIGNAL */
module fl_tb_dtlb
  import fl_pkg::*;
  import fl_ref_pkg::*;
  import fl_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookups, answered in the next cycle
    input  logic       [DC_LANES-1:0] i_req_valid,
    input  tlb_req_t   [DC_LANES-1:0] i_req,
    output tlb_resp_t  [DC_LANES-1:0] o_resp,
    input  tlb_flush_t                i_flush
);

  // Leaf found by a walk, kept per virtual page
  typedef struct {
    u64_t pte;
    int   level;
  } tlb_entry_t;

  int miss_percent;
  u64_t fault_page;
  u64_t access_fault_page;
  fl_tb_random random;

  // Pages that only loads removed before their operands are ready address,
  // so no lookup of them may ever come
  u64_t dead_page;
  int dead_pages;

  // Pages whose lookups are counted when an address comes again
  u64_t once_page;
  int once_pages;
  bit miss_first;
  int again_min;
  int again_fault_min;
  bit looked_up[u64_t];

  // Page-table walks
  bit walk_enabled;
  tlb_entry_t entries[u64_t];

  // Statistics
  longint unsigned lookups;
  longint unsigned faults;
  longint unsigned access_faults;
  longint unsigned flushes;
  longint unsigned walks;
  longint unsigned walk_faults;
  longint unsigned hits;
  longint unsigned dropped;
  longint unsigned again;
  longint unsigned again_faults;

  initial begin
    miss_percent = plusarg_int("tlb_miss", 0);
    fault_page = plusarg_hex("tlb_fault_page", '1);
    access_fault_page = plusarg_hex("tlb_access_fault_page", '1);
    dead_page = plusarg_hex("tlb_dead_page", '1);
    dead_pages = (dead_page == '1) ? 0 : plusarg_int("tlb_dead_pages", 1);
    walk_enabled = plusarg_int("tlb_walk", 0) != 0;
    random = new(plusarg_int("seed", 1), 3);
    once_page = plusarg_hex("tlb_once_page", '1);
    once_pages = (once_page == '1) ? 0 : plusarg_int("tlb_once_pages", 1);
    miss_first = plusarg_int("tlb_miss_first", 0) != 0;
    again_min = plusarg_int("tlb_again_min", 0);
    again_fault_min = plusarg_int("tlb_again_fault_min", 0);
    if ((miss_first || again_min > 0 || again_fault_min > 0) && once_pages == 0) begin
      $fatal(1, "DTLB: +tlb_miss_first and the minimums need +tlb_once_page");
    end
    again = 0;
    again_faults = 0;
    lookups = 0;
    faults = 0;
    access_faults = 0;
    flushes = 0;
    walks = 0;
    walk_faults = 0;
    hits = 0;
    dropped = 0;
  end

  // Walk the Sv39 table in the cache model's memory from the root of the lookup
  function automatic bit walk(tlb_req_t req, output tlb_entry_t entry);
    u64_t table_addr;
    u64_t vaddr;
    vaddr = req.vaddr;
    table_addr = u64_t'(req.root_ppn) << PAGE_SHIFT;
    walks++;
    for (int level = 2; level >= 0; level--) begin
      entry.pte   = data_memory.read_dword((table_addr + (vpn_index(vaddr, level) << 3)) >> 3);
      entry.level = level;
      if (pte_invalid(entry.pte)) return 0;
      if (pte_leaf(entry.pte)) return 1;
      table_addr = pte_table(entry.pte);
    end
    return 0;
  endfunction

  // Translate through the cached leaf of the page, walking on a miss.
  // Faulting walks are not kept, as in a hardware TLB.
  function automatic bit translate(tlb_req_t req, output logic [PADDR_W-1:0] paddr);
    tlb_entry_t entry;
    u64_t page;
    paddr = req.vaddr[PADDR_W-1:0];
    if (!walk_enabled || req.satp_mode != SATP_MODE_SV39 || req.priv == PRIV_M) return 1;
    if (!canonical_sv39(req.vaddr)) return 0;
    page = req.vaddr >> PAGE_SHIFT;
    if (entries.exists(page)) begin
      entry = entries[page];
      hits++;
    end else if (walk(req, entry)) begin
      entries[page] = entry;
    end else begin
      walk_faults++;
      return 0;
    end
    if (!pte_allows(
            entry.pte, entry.level, req.access != ACCESS_LOAD, level_e'(req.priv), req.sum, req.mxr
        )) begin
      return 0;
    end
    paddr = PADDR_W'(pte_paddr(entry.pte, entry.level, req.vaddr));
    return 1;
  endfunction

  // Answer every lookup, after a flush of the same cycle. With
  // +tlb_miss_first, the first lookup of each address of the once pages
  // misses, so that its access passes the pipe again, and a fault on that
  // page is found by the second pass.
  initial begin
    bit miss;
    bit fault;
    bit access_fault;
    bit seen;
    logic [PADDR_W-1:0] paddr;
    tlb_resp_t [DC_LANES-1:0] responses;
    forever begin
      @(posedge clk);
      if (!rst_n || i_flush.valid) begin
        dropped += longint'(entries.num());
        entries.delete();
      end
      if (rst_n && i_flush.valid) flushes++;
      if (!rst_n) looked_up.delete();
      for (int lane = 0; lane < DC_LANES; lane++) begin
        if (rst_n && i_req_valid[lane]) begin
          lookups++;
          if (in_pages(i_req[lane].vaddr, dead_page, dead_pages)) begin
            fail($sformatf("DTLB lookup of %h on lane %0d, a page that no live load addresses",
                           i_req[lane].vaddr, lane));
          end
          seen = looked_up.exists(i_req[lane].vaddr);
          miss = random.chance(miss_percent);
          if (in_pages(i_req[lane].vaddr, once_page, once_pages)) begin
            if (miss_first && !seen) miss = 1;
            looked_up[i_req[lane].vaddr] = 1;
          end
          fault = 0;
          access_fault = 0;
          paddr = i_req[lane].vaddr[PADDR_W-1:0];
          if (!miss) begin
            fault = (i_req[lane].vaddr >> PAGE_SHIFT) == fault_page ||
                !translate(i_req[lane], paddr);
            access_fault = !fault && (i_req[lane].vaddr >> PAGE_SHIFT) == access_fault_page;
          end
          if (fault) faults++;
          if (access_fault) access_faults++;
          if (in_pages(i_req[lane].vaddr, once_page, once_pages) && seen) begin
            again++;
            if (fault) again_faults++;
          end
          responses[lane].paddr = paddr;
          responses[lane].miss = miss;
          responses[lane].page_fault = fault;
          responses[lane].access_fault = access_fault;
        end else begin
          // Drive noise in cycles that follow no lookup, which the block ignores
          responses[lane] = tlb_resp_t'({random.next(), random.next()});
        end
      end
      o_resp <= responses;
    end
  end

  final begin
    $display("%s: DTLB answered %0d lookups, %0d page faults, %0d flushes", test_name, lookups,
             faults, flushes);
    if (access_fault_page != '1) begin
      $display("%s: DTLB answered %0d lookups with an access fault", test_name, access_faults);
    end
    if (walk_enabled) begin
      $display("%s: DTLB walked %0d times (%0d faults), %0d hits, %0d entries flushed", test_name,
               walks, walk_faults, hits, dropped);
    end
    if (once_pages != 0) begin
      $display(
          "%s: DTLB saw %0d lookups of an address again on %0d once pages, %0d of them faulted",
          test_name, again, once_pages, again_faults);
    end

    // Fail a run that did not reach the counts it asks for
    if (again < longint'(again_min) || again_faults < longint'(again_fault_min)) begin
      $display("%s: ERROR: lookups again %0d and faults on them %0d, fewer than %0d and %0d",
               test_name, again, again_faults, again_min, again_fault_min);
      $fatal(1, "%s: FAILED, case not reached", test_name);
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
