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

  localparam int PAGE_SHIFT = 12;

  int miss_percent;
  u64_t fault_page;
  fl_tb_random random;

  // Statistics
  longint unsigned lookups;
  longint unsigned faults;
  longint unsigned flushes;

  initial begin
    miss_percent = plusarg_int("tlb_miss", 0);
    fault_page = plusarg_hex("tlb_fault_page", '1);
    random = new(plusarg_int("seed", 1), 3);
    lookups = 0;
    faults = 0;
    flushes = 0;
  end

  // Map every page to itself, except the one chosen to fault
  initial begin
    bit miss;
    bit fault;
    tlb_resp_t [DC_LANES-1:0] responses;
    forever begin
      @(posedge clk);
      for (int lane = 0; lane < DC_LANES; lane++) begin
        if (rst_n && i_req_valid[lane]) begin
          lookups++;
          miss  = random.chance(miss_percent);
          fault = !miss && (i_req[lane].vaddr >> PAGE_SHIFT) == fault_page;
          if (fault) faults++;
          responses[lane].paddr = i_req[lane].vaddr[PADDR_W-1:0];
          responses[lane].miss = miss;
          responses[lane].page_fault = fault;
          responses[lane].access_fault = 1'b0;
        end else begin
          // Drive noise in cycles that follow no lookup, which the block ignores
          responses[lane] = tlb_resp_t'({random.next(), random.next()});
        end
      end
      o_resp <= responses;
      if (rst_n && i_flush.valid) flushes++;
    end
  end

  final begin
    $display("%s: DTLB answered %0d lookups, %0d page faults, %0d flushes", test_name, lookups,
             faults, flushes);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
