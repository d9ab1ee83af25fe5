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
  fl_tb_random random;

  // Page-table walks
  bit walk_enabled;
  tlb_entry_t entries[u64_t];

  // Statistics
  longint unsigned lookups;
  longint unsigned faults;
  longint unsigned flushes;
  longint unsigned walks;
  longint unsigned walk_faults;
  longint unsigned hits;
  longint unsigned dropped;

  initial begin
    miss_percent = plusarg_int("tlb_miss", 0);
    fault_page = plusarg_hex("tlb_fault_page", '1);
    walk_enabled = plusarg_int("tlb_walk", 0) != 0;
    random = new(plusarg_int("seed", 1), 3);
    lookups = 0;
    faults = 0;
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

  // Answer every lookup, after a flush of the same cycle
  initial begin
    bit miss;
    bit fault;
    logic [PADDR_W-1:0] paddr;
    tlb_resp_t [DC_LANES-1:0] responses;
    forever begin
      @(posedge clk);
      if (!rst_n || i_flush.valid) begin
        dropped += longint'(entries.num());
        entries.delete();
      end
      if (rst_n && i_flush.valid) flushes++;
      for (int lane = 0; lane < DC_LANES; lane++) begin
        if (rst_n && i_req_valid[lane]) begin
          lookups++;
          miss  = random.chance(miss_percent);
          fault = 0;
          paddr = i_req[lane].vaddr[PADDR_W-1:0];
          if (!miss) begin
            fault = (i_req[lane].vaddr >> PAGE_SHIFT) == fault_page ||
                !translate(i_req[lane], paddr);
          end
          if (fault) faults++;
          responses[lane].paddr = paddr;
          responses[lane].miss = miss;
          responses[lane].page_fault = fault;
          responses[lane].access_fault = 1'b0;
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
    if (walk_enabled) begin
      $display("%s: DTLB walked %0d times (%0d faults), %0d hits, %0d entries flushed", test_name,
               walks, walk_faults, hits, dropped);
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
