// Top-level testbench helpers

// The package holds the helper classes, so its name differs from theirs,
// and the decode helpers read only some bits of the words they take.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
package fl_tb_pkg;
  import fl_ref_pkg::*;

  localparam int ERROR_LIMIT = 10;

  // Run state shared by the models and the checker
  string test_name = "top";
  longint unsigned cycle = 0;
  int unsigned error_count = 0;

  // Architectural state at commit, kept by the checker. The front end
  // copies it when a redirect leaves its own path.
  fl_ref_model committed;

  // Doublewords that another agent rewrites every cycle, set by the cache
  // model and read by the checker
  u64_t remote_first = '0;
  int remote_dwords = 0;
  u64_t remote_value = '0;

  // Cases that the cache model saw, for the checker's final counts
  longint unsigned split_in_order = 0;
  longint unsigned split_together = 0;
  longint unsigned split_reversed = 0;
  longint unsigned remote_same_cycle = 0;
  longint unsigned remote_next_cycle = 0;

  // Internal cases that the bound event probe counts, for the checker's final counts. A
  // build without the probe, such as the netlist build, leaves the flag clear.
  bit event_probe_bound = 0;
  longint unsigned mispredict_pairs = 0;
  longint unsigned retry_picks_at_kill = 0;
  longint unsigned retry_picks_dropped = 0;
  longint unsigned forwarded_drops = 0;
  longint unsigned rob_refills[1:3] = '{0, 0, 0};
  longint unsigned killed_writes = 0;
  longint unsigned killed_writes_beside = 0;
  longint unsigned killed_writes_reused = 0;

  // Report a failed check, stopping once enough have been seen
  function automatic void fail(string message);
    error_count++;
    $display("%s: ERROR at cycle %0d: %s", test_name, cycle, message);
    if (error_count >= ERROR_LIMIT) begin
      $display("%s: FAILED, stopping after %0d errors", test_name, error_count);
      $fatal(1, "%s: %0d errors", test_name, error_count);
    end
  endfunction

  // Read a decimal plusarg, or give the default
  function automatic int plusarg_int(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // Read a hexadecimal plusarg, or give the default
  function automatic u64_t plusarg_hex(string name, u64_t fallback);
    u64_t value;
    if ($value$plusargs({name, "=%h"}, value)) return value;
    return fallback;
  endfunction

  // Small xorshift generator, so every model has its own repeatable stream
  class fl_tb_random;
    protected logic [63:0] state;

    function new(int seed, int stream);
      state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(unsigned'(seed)) << 16) ^ 64'(unsigned'(stream));
      if (state == 0) state = 64'd1;
      repeat (4) void'(next());
    endfunction

    function logic [31:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    // True with the given chance in percent
    function bit chance(int percent);
      if (percent <= 0) return 0;
      return (next() % 100) < 32'(percent);
    endfunction

    // Uniform in [low, high]
    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(next() % 32'(high - low + 1));
    endfunction
  endclass

  // Fetch one instruction from an image, expanded when compressed
  function automatic void fetch_word(fl_ref_model image, u64_t pc, output u32_t word,
                                     output bit compressed);
    u64_t bits;
    bits = image.read_mem(pc, 4);
    compressed = (bits[1:0] != 2'b11);
    if (compressed) begin
      word = expand_rvc(bits[15:0]);
      if (word == 0) word = {16'd0, bits[15:0]};
    end else begin
      word = bits[31:0];
    end
  endfunction

  // Branches and jumps, which the predictor may get wrong
  function automatic bit is_control(u32_t word);
    return word[6:0] inside {OPC_BRANCH, OPC_JAL, OPC_JALR};
  endfunction

  // Address of the data access that the next instruction of a model makes
  function automatic bit data_access(fl_ref_model model, output u64_t addr, output bit is_store);
    u32_t word;
    bit   compressed;
    u64_t base;
    fetch_word(model, model.pc, word, compressed);
    base = model.get_reg(int'(word[19:15]));
    is_store = 0;
    case (word[6:0])
      OPC_LOAD: addr = base + {{52{word[31]}}, word[31:20]};
      OPC_STORE: begin
        addr = base + {{52{word[31]}}, word[31:25], word[11:7]};
        is_store = 1;
      end
      OPC_AMO: begin
        addr = base;
        is_store = (word[31:27] != 5'b00010);
      end
      default:  return 0;
    endcase
    return 1;
  endfunction

  // Faults injected by plusargs, read once
  bit faults_read = 0;
  u64_t injected_fetch_fault_pc;
  u64_t injected_fetch_fault_cause;
  u64_t injected_fault_page;
  u64_t injected_access_page;
  u64_t injected_error_page;

  // Access fault of an access that touches the cache's error page. A plain
  // store commits before its error arrives, so it never faults. A split
  // access that only enters the page reports the page's first byte.
  function automatic bit cache_error_fault(fl_ref_model model, output u64_t cause,
                                           output u64_t tval);
    u32_t word;
    bit   compressed;
    u64_t addr;
    u64_t last;
    bit   is_store;
    fetch_word(model, model.pc, word, compressed);
    if (!data_access(model, addr, is_store) || word[6:0] == OPC_STORE) return 0;
    last = addr + (u64_t'(1) << ((word[6:0] == OPC_LOAD) ? word[13:12] : {1'b1, word[12]})) - 1;
    if ((addr >> 12) != injected_error_page && (last >> 12) != injected_error_page) return 0;
    cause = is_store ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
    tval  = ((addr >> 12) == injected_error_page) ? addr : injected_error_page << 12;
    return 1;
  endfunction

  // Tell whether an address lies in count pages from first, a range that a
  // plusarg leaves unset as all ones
  function automatic bit in_pages(u64_t addr, u64_t first, int count);
    u64_t page;
    page = addr >> PAGE_SHIFT;
    return first != '1 && count > 0 && page >= first && page < first + u64_t'(count);
  endfunction

  // A plain load or store whose second part alone lies in the page. Its
  // fault reports the page's first byte, which is the second part's first.
  function automatic bit split_enters_page(fl_ref_model model, u64_t page);
    u32_t word;
    bit   compressed;
    u64_t addr;
    u64_t last;
    bit   is_store;
    fetch_word(model, model.pc, word, compressed);
    if (!(word[6:0] inside {OPC_LOAD, OPC_STORE}) || !data_access(model, addr, is_store)) return 0;
    last = addr + (u64_t'(1) << word[13:12]) - 1;
    return (addr >> 12) != page && (last >> 12) == page;
  endfunction

  // Arm the faults that the plusargs inject for the next step of a model.
  // The front end and the checker both call this, so their paths agree.
  function automatic void arm_faults(fl_ref_model model);
    u64_t addr;
    bit   is_store;
    u64_t cause;
    u64_t tval;
    if (!faults_read) begin
      injected_fetch_fault_pc = plusarg_hex("fetch_fault_pc", '1);
      injected_fetch_fault_cause = u64_t'(plusarg_int("fetch_fault_cause", int'(EXC_FETCH_PAGE)));
      injected_fault_page = plusarg_hex("tlb_fault_page", '1);
      injected_access_page = plusarg_hex("tlb_access_fault_page", '1);
      injected_error_page = plusarg_hex("dc_error_page", '1);
      faults_read = 1;
    end
    if (model.pc == injected_fetch_fault_pc) begin
      model.inject_fault(injected_fetch_fault_cause);
    end else if (injected_fault_page != '1 && data_access(
            model, addr, is_store
        ) && (addr >> 12) == injected_fault_page) begin
      model.inject_fault(is_store ? EXC_STORE_PAGE : EXC_LOAD_PAGE);
    end else if (injected_fault_page != '1 && split_enters_page(model, injected_fault_page)) begin
      model.inject_fault(is_store ? EXC_STORE_PAGE : EXC_LOAD_PAGE, 1, injected_fault_page << 12);
    end else if (injected_access_page != '1 && data_access(
            model, addr, is_store
        ) && (addr >> 12) == injected_access_page) begin
      model.inject_fault(is_store ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS);
    end else if (injected_access_page != '1 && split_enters_page(model, injected_access_page)) begin
      model.inject_fault(is_store ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS, 1,
                         injected_access_page << 12);
    end else if (injected_error_page != '1 && cache_error_fault(model, cause, tval)) begin
      model.inject_fault(cause, 1, tval);
    end
  endfunction

  // Byte-addressed data memory of the cache model
  class fl_tb_memory;
    protected logic [63:0] dwords[logic [63:0]];

    function void clear();
      dwords.delete();
    endfunction

    function logic [63:0] read_dword(logic [63:0] index);
      return dwords.exists(index) ? dwords[index] : '0;
    endfunction

    function void write_dword(logic [63:0] index, logic [63:0] value, logic [7:0] mask);
      logic [63:0] dword;
      dword = read_dword(index);
      for (int i = 0; i < 8; i++) begin
        if (mask[i]) dword[i*8+:8] = value[i*8+:8];
      end
      dwords[index] = dword;
    endfunction

    // Read an image written by elf2hex.py
    function void load_hex(string path);
      int fd;
      string line;
      logic [63:0] index;
      logic [63:0] value;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open image %s", path);
      index = '0;
      while ($fgets(
          line, fd
      ) > 0) begin
        if (line.len() > 1 && line.substr(0, 1) == "//") continue;
        if (line.len() > 0 && line[0] == "@") begin
          if ($sscanf(line, "@%h", value) == 1) index = value;
        end else if ($sscanf(line, "%h", value) == 1) begin
          dwords[index] = value;
          index++;
        end
      end
      $fclose(fd);
    endfunction
  endclass

  // Memory of the cache model, compared with the checker's at the end
  fl_tb_memory data_memory;

endpackage
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
