// Banked data cache model

// The models read only the fields of records and requests that they need.
/* verilator lint_off UNUSEDSIGNAL */
module fl_tb_dcache
  import fl_pkg::*;
  import fl_ref_pkg::*;
  import fl_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Requests
    input  logic    [DC_LANES-1:0] i_req_valid,
    output logic    [DC_LANES-1:0] o_req_ready,
    input  dc_req_t [DC_LANES-1:0] i_req,

    // Responses
    output logic     [DC_LANES-1:0] o_resp_valid,
    output dc_resp_t [DC_LANES-1:0] o_resp
);

  localparam int BANK_W = 3;

  // Answer waiting for its cycle
  typedef struct {
    dc_tag_t tag;
    logic [63:0] data;
    bit error;
    longint unsigned due;
  } pending_t;

  // Settings
  string hex_path;
  int stall_percent;
  int miss_percent;
  int hit_latency;
  int miss_latency;
  int banks;
  bit reset_noise;
  logic [63:0] error_page;
  bit same_dword;
  int batch;
  logic [63:0] once_first;
  int once_pages;
  int resend_min;
  int resend_window;

  fl_tb_random random;
  pending_t pending[$];
  logic [DC_TAGS-1:0] outstanding;
  logic [DC_TAGS-1:0] arriving;
  logic [DC_LANES-1:0] stall;
  bit in_reset;
  bit running;

  // Request of each outstanding tag, and the last take and answer of the
  // first part of a split load, by doubleword
  dc_req_t requested[DC_TAGS];
  longint unsigned first_taken[logic [63:0]];
  longint unsigned first_answered[logic [63:0]];
  longint unsigned remote_taken[logic [63:0]];
  longint unsigned once_answered[logic [63:0]];

  // Reservation of LR and SC
  bit reservation_valid;
  logic [63:0] reservation_word;

  // Statistics
  longint unsigned requests;
  longint unsigned bank_conflicts;
  longint unsigned misses;
  longint unsigned stores;
  longint unsigned abandoned;
  longint unsigned load_errors;
  longint unsigned atomic_errors;
  longint unsigned store_errors;
  longint unsigned batched;
  longint unsigned resends;
  longint unsigned quick_resends;

  initial begin
    if (!$value$plusargs("hex=%s", hex_path)) $fatal(1, "data cache: give +hex=IMAGE");
    stall_percent = plusarg_int("dc_stall", 0);
    miss_percent = plusarg_int("dc_miss", 0);
    hit_latency = plusarg_int("dc_hit_latency", 2);
    miss_latency = plusarg_int("dc_miss_latency", 40);
    banks = plusarg_int("dc_banks", 8);
    reset_noise = plusarg_int("dc_reset_noise", 0) != 0;
    error_page = plusarg_hex("dc_error_page", '1);
    same_dword = plusarg_int("dc_same_dword", 0) != 0;
    batch = plusarg_int("dc_batch", 1);
    once_first = plusarg_hex("dc_once_page", '1) << 9;
    once_pages = (plusarg_hex("dc_once_page", '1) == '1) ? 0 : plusarg_int("dc_once_pages", 1);
    resend_min = plusarg_int("dc_resend_min", 0);
    resend_window = plusarg_int("dc_resend_window", 8);
    remote_first = plusarg_hex("dc_remote_page", '1) << 9;
    remote_dwords = (plusarg_hex("dc_remote_page", '1) == '1) ? 0 :
        plusarg_int("dc_remote_dwords", 8);
    remote_value = '0;
    if (!(banks inside {1, 2, 4, 8})) $fatal(1, "data cache: +dc_banks must be 1, 2, 4 or 8");
    if (batch < 1) $fatal(1, "data cache: +dc_batch must be 1 or more");
    if (resend_min > 0 && once_pages == 0) begin
      $fatal(1, "data cache: +dc_resend_min needs +dc_once_page");
    end
    random = new(plusarg_int("seed", 1), 2);
    data_memory = new();
    data_memory.load_hex(hex_path);
    requests = 0;
    bank_conflicts = 0;
    misses = 0;
    stores = 0;
    abandoned = 0;
    load_errors = 0;
    atomic_errors = 0;
    store_errors = 0;
    batched = 0;
    resends = 0;
    quick_resends = 0;
    in_reset = 0;
    running = 0;
    stall = '0;
    outstanding = '0;
    arriving = '0;
    reservation_valid = 0;
  end

  function automatic logic [BANK_W-1:0] bank(logic [PADDR_W-1:0] paddr);
    return paddr[3+:BANK_W] & BANK_W'(banks - 1);
  endfunction

  function automatic bit same_dword_loads(dc_req_t first, dc_req_t second);
    return same_dword && first.op == DC_LOAD && second.op == DC_LOAD &&
        first.paddr[PADDR_W-1:3] == second.paddr[PADDR_W-1:3];
  endfunction

  // Drop a lane's ready on a stall or when an older lane uses its bank. With
  // +dc_same_dword, loads of one doubleword share the bank's read.
  always_comb begin
    for (int lane = 0; lane < DC_LANES; lane++) begin
      o_req_ready[lane] = rst_n && !stall[lane];
      for (int older = 0; older < lane; older++) begin
        if (i_req_valid[older] && o_req_ready[older] && i_req_valid[lane] && bank(
                i_req[older].paddr
            ) == bank(
                i_req[lane].paddr
            ) && !same_dword_loads(
                i_req[older], i_req[lane]
            )) begin
          o_req_ready[lane] = 1'b0;
        end
      end
    end
  end

  // Load masks that only the first or the second part of a split load has
  function automatic bit first_part(dc_req_t req);
    return req.op == DC_LOAD && req.mask[7] && !req.mask[0];
  endfunction

  function automatic bit second_part(dc_req_t req);
    return req.op == DC_LOAD && req.mask[0] && !req.mask[7];
  endfunction

  function automatic bit remote_dword(logic [63:0] index);
    return remote_dwords > 0 && index >= remote_first && index < remote_first + 64'(remote_dwords);
  endfunction

  // Write a new value into every remote doubleword, as another agent would
  // between two cycles
  function automatic void write_remote();
    if (remote_dwords == 0) return;
    remote_value++;
    for (int i = 0; i < remote_dwords; i++) begin
      data_memory.write_dword(remote_first + 64'(i), remote_value, '1);
      if (reservation_valid && reservation_word == remote_first + 64'(i)) reservation_valid = 0;
    end
  endfunction

  function automatic bit once_dword(logic [63:0] index);
    return once_pages > 0 && index >= once_first && index < once_first + 64'(once_pages) * 512;
  endfunction

  // Count loads of the once-read pages that ask again for a doubleword that
  // was answered before. A program reads each of those doublewords once, so
  // only a dropped answer or a replay asks again. A replay asks only after
  // the flush at commit and a new pass from fetch, so a request within
  // +dc_resend_window cycles of the answer is counted as a drop. A reset
  // starts afresh, because the program runs again.
  function automatic void note_once_load(dc_req_t req);
    logic [63:0] index;
    index = 64'(req.paddr >> 3);
    if (req.op != DC_LOAD || !once_dword(index) || !once_answered.exists(index)) return;
    resends++;
    if (cycle - once_answered[index] <= longint'(resend_window)) quick_resends++;
  endfunction

  function automatic void note_once_answer(dc_req_t req);
    logic [63:0] index;
    index = 64'(req.paddr >> 3);
    if (req.op == DC_LOAD && once_dword(index)) once_answered[index] = cycle;
  endfunction

  // Note how loads of one remote doubleword were taken relative to each other
  function automatic void note_remote_load(dc_req_t req);
    logic [63:0] index;
    index = 64'(req.paddr >> 3);
    if (req.op != DC_LOAD || !remote_dword(index)) return;
    if (remote_taken.exists(index) && remote_taken[index] == cycle) remote_same_cycle++;
    else if (remote_taken.exists(index) && remote_taken[index] + 1 == cycle) remote_next_cycle++;
    remote_taken[index] = cycle;
  endfunction

  // Count the order in which the parts of split loads are answered. The
  // first part of the doubleword before a second part is still outstanding
  // when the second is answered first.
  function automatic void note_split_answer(dc_req_t req);
    logic [63:0] index;
    index = 64'(req.paddr >> 3);
    if (first_part(req)) first_answered[index] = cycle;
    if (!second_part(req) || !first_taken.exists(index - 1)) return;
    if (!first_answered.exists(index - 1) || first_answered[index-1] < first_taken[index-1]) begin
      split_reversed++;
    end else if (first_answered[index-1] == cycle) begin
      split_together++;
    end else if (cycle - first_answered[index-1] < 64) begin
      split_in_order++;
    end
  endfunction

  // Operand of an access, taken from its byte lanes and sign-extended
  function automatic logic [63:0] operand(dc_req_t req, logic [63:0] dword);
    logic [63:0] value;
    value = dword >> {req.paddr[2:0], 3'b000};
    return (req.size == SIZE_W) ? sext32(value[31:0]) : value;
  endfunction

  function automatic logic [63:0] amo_apply(amo_op_e op, logic [63:0] memory, logic [63:0] data);
    case (op)
      AMO_SWAP: return data;
      AMO_ADD:  return memory + data;
      AMO_XOR:  return memory ^ data;
      AMO_AND:  return memory & data;
      AMO_OR:   return memory | data;
      AMO_MIN:  return ($signed(memory) < $signed(data)) ? memory : data;
      AMO_MAX:  return ($signed(memory) > $signed(data)) ? memory : data;
      AMO_MINU: return (memory < data) ? memory : data;
      default:  return (memory > data) ? memory : data;
    endcase
  endfunction

  // Write bytes and end a reservation on the same word, as the model does
  function automatic void write(logic [63:0] index, logic [63:0] data, logic [7:0] mask);
    data_memory.write_dword(index, data, mask);
    if (reservation_valid && reservation_word == index) reservation_valid = 0;
    stores++;
  endfunction

  // Answer an access to the error page with an error and perform nothing,
  // except a store. Its error is dropped after commit, so it still writes
  // its bytes and memory matches the program at the end of the run.
  function automatic bit error_access(dc_req_t req, inout pending_t answer);
    logic [63:0] index;
    if (64'(req.paddr >> 12) != error_page) return 0;
    index = 64'(req.paddr >> 3);
    answer.error = 1'b1;
    answer.data = {random.next(), random.next()};
    case (req.op)
      DC_STORE: begin
        write(index, req.data, req.mask);
        store_errors++;
      end
      DC_LOAD, DC_LR: load_errors++;
      default: begin
        // Every SC ends the reservation, whether it performs or not
        if (req.op == DC_SC) reservation_valid = 0;
        atomic_errors++;
      end
    endcase
    return 1;
  endfunction

  // Perform an access when it is taken and queue its answer
  function automatic void take(dc_req_t req);
    logic [63:0] index;
    logic [63:0] dword;
    logic [63:0] result;
    pending_t answer;
    index = 64'(req.paddr >> 3);
    dword = data_memory.read_dword(index);
    answer.tag = req.tag;
    answer.data = dword;
    answer.error = 1'b0;
    requests++;
    if (outstanding[req.tag]) fail($sformatf("cache request reuses outstanding tag %0d", req.tag));
    outstanding[req.tag] = 1'b1;
    requested[req.tag]   = req;
    if (first_part(req)) first_taken[index] = cycle;
    note_remote_load(req);
    note_once_load(req);
    if (!error_access(req, answer)) begin
      case (req.op)
        DC_STORE: write(index, req.data, req.mask);
        DC_AMO: begin
          result = amo_apply(req.amo, operand(req, dword), operand(req, req.data));
          write(index, result << {req.paddr[2:0], 3'b000}, req.mask);
        end
        DC_LR: begin
          reservation_valid = 1;
          reservation_word  = index;
        end
        DC_SC: begin
          answer.data = 64'(!(reservation_valid && reservation_word == index));
          if (answer.data == 0) write(index, req.data, req.mask);
          reservation_valid = 0;
        end
        default:  ;
      endcase
    end
    if (random.chance(miss_percent)) begin
      misses++;
      answer.due = cycle + longint'(random.range(miss_latency / 2, miss_latency));
    end else begin
      answer.due = cycle + longint'(random.range(1, hit_latency));
    end

    // Hold the answer to the next multiple of the batch, so that the answers
    // of several cycles leave together, four per cycle
    if (batch > 1 && answer.due % longint'(batch) != 0) begin
      answer.due += longint'(batch) - answer.due % longint'(batch);
      batched++;
    end
    pending.push_back(answer);
  endfunction

  // Send up to four due answers, in any order and on any lanes
  function automatic void answer();
    int lanes[DC_LANES];
    int due[$];
    int sent;
    logic [DC_LANES-1:0] valid;
    dc_resp_t [DC_LANES-1:0] responses;
    foreach (lanes[i]) lanes[i] = i;
    lanes.shuffle();
    foreach (pending[i]) if (pending[i].due <= cycle) due.push_back(i);
    due.shuffle();
    while (due.size() > DC_LANES) void'(due.pop_back());
    due.rsort();
    valid = '0;
    responses = '0;
    arriving = '0;
    sent = 0;
    foreach (due[i]) begin
      assert (outstanding[pending[due[i]].tag])
      else
        $fatal(1, "data cache: answer for tag %0d, which is not outstanding", pending[due[i]].tag);
      arriving[pending[due[i]].tag] = 1'b1;
      note_split_answer(requested[pending[due[i]].tag]);
      note_once_answer(requested[pending[due[i]].tag]);
      valid[lanes[sent]] = 1'b1;
      responses[lanes[sent]] = '{
          tag: pending[due[i]].tag,
          data: pending[due[i]].data,
          error: pending[due[i]].error
      };
      pending.delete(due[i]);
      sent++;
    end
    o_resp_valid <= valid;
    o_resp <= responses;
  endfunction

  initial begin
    logic [DC_LANES-1:0] next_stall;
    dc_resp_t [DC_LANES-1:0] noise;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        // Abandon everything, because the block shares the reset
        if (!in_reset && running) begin
          $display("%s: data cache reset with %0d requests outstanding", test_name,
                   $countones(outstanding));
          abandoned += longint'($countones(outstanding));

          // Restore the image, so the program starts again on the memory the
          // golden trace assumes
          data_memory.clear();
          data_memory.load_hex(hex_path);
        end
        in_reset = 1;
        pending.delete();
        once_answered.delete();
        outstanding = '0;
        arriving = '0;
        reservation_valid = 0;
        stall <= '0;

        // Noise answers reach the block during reset and in the cycle after
        if (reset_noise) begin
          for (int lane = 0; lane < DC_LANES; lane++) begin
            noise[lane] = dc_resp_t'({random.next(), random.next(), random.next()});
          end
          o_resp_valid <= DC_LANES'(random.next());
          o_resp <= noise;
        end else begin
          o_resp_valid <= '0;
        end
      end else begin
        in_reset = 0;
        running  = 1;
        // A tag is free again in the cycle its answer arrives
        outstanding &= ~arriving;
        write_remote();
        for (int lane = 0; lane < DC_LANES; lane++) begin
          if (i_req_valid[lane] && o_req_ready[lane]) take(i_req[lane]);
          else if (i_req_valid[lane] && !stall[lane]) bank_conflicts++;
        end
        answer();
        for (int lane = 0; lane < DC_LANES; lane++) next_stall[lane] = random.chance(stall_percent);
        stall <= next_stall;
      end
    end
  end

  final begin
    $display("%s: data cache took %0d requests (%0d misses, %0d writes), %0d bank conflicts",
             test_name, requests, misses, stores, bank_conflicts);
    if (remote_dwords != 0) begin
      $display("%s: data cache rewrote %0d remote doublewords %0d times", test_name, remote_dwords,
               remote_value);
    end
    if (abandoned != 0)
      $display("%s: data cache abandoned %0d requests at reset", test_name, abandoned);
    if (error_page != '1) begin
      $display("%s: data cache answered with an error %0d loads and LR, %0d AMO and SC, %0d stores",
               test_name, load_errors, atomic_errors, store_errors);
    end
    if (batch > 1) begin
      $display("%s: data cache held %0d answers for a batch of %0d cycles", test_name, batched,
               batch);
    end
    if (once_pages != 0) begin
      $display("%s: data cache was asked again for %0d answered doublewords of %0d once-read pages",
               test_name, resends, once_pages);
      $display("%s: %0d of them within %0d cycles of the answer", test_name, quick_resends,
               resend_window);
    end

    // Fail a run that did not reach the count it asks for
    if (quick_resends < longint'(resend_min)) begin
      $display(
          "%s: ERROR: loads asked again within %0d cycles of the answer %0d times, fewer than %0d",
          test_name, resend_window, quick_resends, resend_min);
      $fatal(1, "%s: FAILED, case not reached", test_name);
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
