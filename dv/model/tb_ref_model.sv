// Reference model self-test

// Each case reads only the commit-record fields it checks.
/* verilator lint_off UNUSEDSIGNAL */
module tb_ref_model;
  import fl_ref_pkg::*;

  localparam u64_t CODE = 64'h1000;
  localparam u64_t DATA = 64'h8000;
  localparam u64_t MTVEC = 64'h2000;
  localparam u64_t STVEC = 64'h3000;
  localparam int PROGRESS_EVERY = 5000;
  localparam int STEP_LIMIT = 2_000_000;
  localparam int WFI_LIMIT = 10_000;

  fl_ref_model model;
  string name;
  int checks;
  int errors;

  function automatic void check(string what, u64_t got, u64_t want);
    checks++;
    if (got !== want) begin
      errors++;
      $display("FAIL %s: %s: got %h, expected %h", name, what, got, want);
    end
  endfunction

  function automatic string describe(fl_commit_t rec);
    return $sformatf(
        {
          "pc %h word %h (compressed %0d) rd x%0d = %h trap %0d cause %h tval %h ",
          "store %0d %h %h %h next %h"
        },
        rec.pc,
        rec.insn,
        rec.compressed,
        rec.rd,
        rec.rd_value,
        rec.trap,
        rec.cause,
        rec.tval,
        rec.store,
        rec.store_addr,
        rec.store_data,
        rec.store_mask,
        rec.next_pc
    );
  endfunction

  // Encodings with no instruction, compressed ones in the low half
  u32_t reserved_words[] = '{
      32'h0000_0000,  // c.unimp
      32'h0000_2000,  // c.fld
      32'h0000_8000,  // Q0 funct3 4
      32'h0000_A000,  // c.fsd
      32'h0000_6101,  // c.addi16sp, zero immediate
      32'h0000_6081,  // c.lui, zero immediate
      32'h0000_2001,  // c.addiw x0
      32'h0000_9C41,  // misc-alu funct 1_10
      32'h0000_2002,  // c.fldsp
      32'h0000_4002,  // c.lwsp x0
      32'h0000_8002,  // c.jr x0
      32'h0000_7003,  // load funct3 7
      32'h0000_4023,  // store funct3 4
      32'h0000_2063,  // branch funct3 2
      32'h0000_1067,  // jalr funct3 1
      32'h0400_0033,  // OP funct7 2
      32'h6030_1013,  // OP-IMM unary 0x603
      32'h0400_1013,  // slli, shamt 64
      32'h0200_101B,  // slliw, shamt 32
      32'h0000_201B,  // OP-IMM-32 funct3 2
      32'h0000_303B,  // OP-32 funct3 3
      32'h0810_403B,  // zext.h, rs2 1
      32'h6B90_5013,  // rev8 neighbour
      32'h2880_5013,  // orc.b neighbour
      32'h1010_202F,  // lr.w, rs2 1
      32'h0000_102F,  // AMO funct3 1
      32'h2800_202F,  // AMO funct5 5
      32'h0000_4073,  // SYSTEM funct3 4
      32'h7B20_0073,  // dret
      32'h0000_005B  // custom-2
  };

  // Compare the model against a golden trace, line by line
  task automatic run_golden(string hex_path, string trace_path);
    int fd;
    trace_line_t entry;
    bit has_store;
    int count;
    string line;
    u64_t pc;
    u64_t word;
    int rd;
    u64_t value;
    u64_t store_addr;
    u64_t store_data;
    int store_bytes;
    bit is_last;
    bit amo;
    fl_commit_t rec;
    model.reset(model.load_hex(hex_path));
    fd = $fopen(trace_path, "r");
    if (fd == 0) $fatal(1, "cannot open trace %s", trace_path);
    count = 0;
    while (errors == 0) begin
      if ($fgets(line, fd) == 0) break;

      // A line that cannot be read is an error, never skipped
      if (!parse_trace_line(line, entry)) begin
        errors++;
        $display("FAIL %s: trace line %0d cannot be read: %s", name, count + 1, line);
        break;
      end
      pc = entry.pc;
      word = u64_t'(entry.word);
      rd = entry.rd;
      value = entry.value;
      has_store = entry.store;
      store_addr = entry.store_addr;
      store_data = entry.store_data;
      store_bytes = entry.store_bytes;
      rec = model.step();
      count++;
      is_last = (word == 64'h73);
      amo = (rec.insn[6:0] == 7'b0101111);
      check("pc", rec.pc, pc);
      check("instruction word", u64_t'(rec.insn), word);
      check("destination", u64_t'(rec.rd), u64_t'(rd));
      if (rd != 0) check("destination value", rec.rd_value, value);
      check("trap", u64_t'(rec.trap), u64_t'(is_last));
      if (is_last) check("exit cause", rec.cause, EXC_ECALL_U + 64'd3);
      if (has_store) begin
        check("store", u64_t'(rec.store), 64'd1);
        check("store address", rec.store_addr, store_addr);
        check("store data", rec.store_data, store_data);
        check("store mask", u64_t'(rec.store_mask), (64'd1 << store_bytes) - 64'd1);
      end else if (!amo) begin
        check("store", u64_t'(rec.store), 64'd0);
      end
      if (errors != 0) begin
        $display("  after %0d instructions", count - 1);
        $display("  golden: %s", line);
        $display("  model:  %s", describe(rec));
      end else if (count % PROGRESS_EVERY == 0) begin
        $display("%s: %0d instructions match", name, count);
      end
      if (is_last) break;
    end
    $fclose(fd);
    if (errors == 0 && !is_last) begin
      errors++;
      $display("FAIL %s: trace has no exit ecall", name);
    end
    if (errors == 0) $display("%s: %0d instructions match the golden trace", name, count);
  endtask

  // Doorbell line changes waiting for their cycle
  int doorbell_due[$];
  logic [4:0] doorbell_change[$];
  logic [3:0] doorbell_lines;

  // Apply the line changes that are due, oldest first
  function automatic void apply_doorbells(int now);
    for (int i = doorbell_due.size() - 1; i >= 0; i--) begin
      if (doorbell_due[i] <= now) begin
        if (doorbell_change[i][4]) doorbell_lines = doorbell_lines | doorbell_change[i][3:0];
        else doorbell_lines = doorbell_lines & ~doorbell_change[i][3:0];
        doorbell_due.delete(i);
        doorbell_change.delete(i);
      end
    end
    model.set_irq_lines(doorbell_lines[3], doorbell_lines[2], doorbell_lines[1], doorbell_lines[0]);
  endfunction

  function automatic bit wakes_wfi();
    return (model.csr_peek(CSR_MIP) & model.csr_peek(CSR_MIE)) != 0;
  endfunction

  // Run a program that checks itself and exits with a0 = 0 on success. The
  // doorbell hint slti x0, x0, COMMAND drives the interrupt lines as the
  // top-level interrupt source does, with one instruction standing for one
  // cycle.
  task automatic run_selfcheck(string hex_path);
    fl_commit_t rec;
    int count;
    int waited;
    bit verbose;
    bit is_wfi;
    verbose = $test$plusargs("verbose");
    model.reset(model.load_hex(hex_path));
    doorbell_due.delete();
    doorbell_change.delete();
    doorbell_lines = '0;
    for (count = 1; count <= STEP_LIMIT; count++) begin
      apply_doorbells(count);

      // A WFI waits for a pending enabled interrupt, and one that wakes retires first
      is_wfi = model.read_mem(model.pc, 4) == 64'h1050_0073;
      for (waited = 0; is_wfi && !wakes_wfi() && waited < WFI_LIMIT; waited++) begin
        count++;
        apply_doorbells(count);
      end
      if (is_wfi || !model.take_interrupt(rec)) rec = model.step();
      if (verbose) $display("%s: %s", name, describe(rec));
      if (!rec.trap && rec.insn[19:0] == 20'h0_2013) begin
        doorbell_due.push_front(count + 1 + int'(rec.insn[30:25]));
        doorbell_change.push_front(rec.insn[24:20]);
      end
      if (rec.trap && rec.insn == 32'h73 && model.get_reg(17) == 93) break;
      if (count % PROGRESS_EVERY == 0) $display("%s: %0d instructions", name, count);
    end
    check("exit reached", u64_t'(count <= STEP_LIMIT), 64'd1);
    check("exit code (a0)", model.get_reg(10), 64'd0);
    if (errors == 0) $display("%s: exited cleanly after %0d instructions", name, count);
  endtask

  // Place one instruction at the PC and execute it
  function automatic fl_commit_t exec_word(u32_t word);
    model.write_mem(model.pc, 4, u64_t'(word));
    return model.step();
  endfunction

  function automatic u32_t csr_insn(logic [11:0] csr, logic [2:0] funct3, logic [4:0] rs1,
                                    logic [4:0] rd);
    return enc_i(csr, rs1, funct3, rd, OPC_SYSTEM);
  endfunction

  // Start each directed case from reset at CODE with the trap vectors set
  function automatic void fresh(level_e level);
    model.clear_memory();
    model.reset(CODE);
    model.csr_poke(CSR_MTVEC, MTVEC);
    model.csr_poke(CSR_STVEC, STVEC);
    model.priv = level;
  endfunction

  function automatic void check_trap(string what, fl_commit_t rec, u64_t cause, u64_t tval,
                                     level_e level);
    check({what, ": trap"}, u64_t'(rec.trap), 64'd1);
    check({what, ": cause"}, rec.cause, cause);
    check({what, ": tval"}, rec.tval, tval);
    check({what, ": privilege"}, u64_t'(model.priv), u64_t'(level));
    check({what, ": cause CSR"}, model.csr_peek(level == LEVEL_M ? CSR_MCAUSE : CSR_SCAUSE), cause);
    check({what, ": epc"}, model.csr_peek(level == LEVEL_M ? CSR_MEPC : CSR_SEPC), rec.pc);
    check({what, ": tval CSR"}, model.csr_peek(level == LEVEL_M ? CSR_MTVAL : CSR_STVAL), tval);
  endfunction

  // Interrupt priority, enables, delegation and vectoring
  function automatic void directed_interrupts();
    fl_commit_t rec;
    int expected[6] = '{IRQ_MEI, IRQ_MSI, IRQ_MTI, IRQ_SEI, IRQ_SSI, IRQ_STI};
    fresh(LEVEL_M);
    model.csr_poke(CSR_MIE, 64'hAAA);
    model.csr_poke(CSR_MIP, 64'h22);
    model.set_irq_lines(1, 1, 1, 1);
    check("no interrupt with mstatus.MIE clear", u64_t'(model.take_interrupt(rec)), 64'd0);

    // Drop each source once it has been taken
    foreach (expected[i]) begin
      model.pc = CODE;
      model.csr_poke(CSR_MSTATUS, 64'h8);
      check($sformatf("interrupt %0d taken", i), u64_t'(model.take_interrupt(rec)), 64'd1);
      check_trap($sformatf("interrupt %0d", i), rec, INTERRUPT_FLAG | u64_t'(expected[i]), '0,
                 LEVEL_M);
      check("mstatus after interrupt", model.csr_peek(CSR_MSTATUS), 64'h0000_000A_0000_1880);
      check("vector", model.pc, MTVEC);
      case (expected[i])
        IRQ_MEI: model.line_mei = 0;
        IRQ_MSI: model.line_msi = 0;
        IRQ_MTI: model.line_mti = 0;
        IRQ_SEI: model.line_sei = 0;
        default: model.csr_poke(CSR_MIP, model.csr_peek(CSR_MIP) & ~(64'd1 << expected[i]));
      endcase
    end
    model.csr_poke(CSR_MSTATUS, 64'h8);
    check("no interrupt left", u64_t'(model.take_interrupt(rec)), 64'd0);

    // Vectored mode offsets interrupts but not exceptions
    fresh(LEVEL_M);
    model.csr_poke(CSR_MTVEC, MTVEC | 64'd1);
    model.csr_poke(CSR_MIE, 64'hAAA);
    model.csr_poke(CSR_MSTATUS, 64'h8);
    model.set_irq_lines(0, 1, 0, 0);
    void'(model.take_interrupt(rec));
    check("vectored timer interrupt", model.pc, MTVEC + 4 * IRQ_MTI);
    model.pc = CODE;
    rec = exec_word(32'h0000_0073);
    check("vectored exception", model.pc, MTVEC);

    // M-level interrupts are taken below M mode whatever mstatus.MIE says
    fresh(LEVEL_U);
    model.csr_poke(CSR_MIE, 64'hAAA);
    model.set_irq_lines(0, 1, 0, 0);
    check("timer interrupt in U mode", u64_t'(model.take_interrupt(rec)), 64'd1);
    check("mstatus.MPP", model.csr_peek(CSR_MSTATUS) & 64'h1800, 64'h0);

    // Delegated interrupts go to S mode, never interrupt M mode
    fresh(LEVEL_S);
    model.csr_poke(CSR_MIDELEG, 64'hFFFF);
    check("mideleg mask", model.csr_peek(CSR_MIDELEG), 64'h222);
    model.csr_poke(CSR_MIE, 64'hAAA);
    model.set_irq_lines(0, 0, 0, 1);
    check("SEI held by sstatus.SIE", u64_t'(model.take_interrupt(rec)), 64'd0);
    model.priv = LEVEL_U;
    check("SEI from U mode", u64_t'(model.take_interrupt(rec)), 64'd1);
    check_trap("SEI", rec, INTERRUPT_FLAG | u64_t'(IRQ_SEI), '0, LEVEL_S);
    check("stvec target", model.pc, STVEC);
    check("sstatus.SPP", model.csr_peek(CSR_SSTATUS) & 64'h100, 64'h0);
    model.priv = LEVEL_M;
    model.csr_poke(CSR_MSTATUS, 64'h2A);
    check("delegated SEI in M mode", u64_t'(model.take_interrupt(rec)), 64'd0);
    model.priv = LEVEL_S;
    model.set_irq_lines(0, 1, 0, 1);
    check("MTI over SEI", u64_t'(model.take_interrupt(rec)), 64'd1);
    check_trap("MTI in S mode", rec, INTERRUPT_FLAG | u64_t'(IRQ_MTI), '0, LEVEL_M);
    check("sip shows delegated bits", model.csr_peek(CSR_SIP), 64'h200);
    model.csr_poke(CSR_SIE, 64'hFFFF);
    check("sie writes delegated bits only", model.csr_peek(CSR_MIE), 64'hAAA);
  endfunction

  // Injected faults, misaligned accesses and the reservation
  function automatic void directed_memory();
    fl_commit_t rec;
    fresh(LEVEL_M);
    model.set_reg(6, DATA);
    model.set_reg(5, 64'h1122_3344_5566_7788);
    model.write_mem(DATA + 8, 8, 64'hAAAA_BBBB_CCCC_DDDD);

    // Load page fault leaves rd and minstret alone
    model.inject_fault(EXC_LOAD_PAGE);
    rec = exec_word(enc_i(12'd8, 5'd6, 3'b011, 5'd7, OPC_LOAD));
    check_trap("load page fault", rec, EXC_LOAD_PAGE, DATA + 8, LEVEL_M);
    check("rd after fault", model.get_reg(7), 64'd0);
    check("minstret after fault", model.csr_peek(CSR_MINSTRET), 64'd0);

    // Store page fault, delegated from U mode
    fresh(LEVEL_U);
    model.csr_poke(CSR_MEDELEG, 64'h8000);
    model.set_reg(6, DATA);
    model.set_reg(5, 64'h55);
    model.inject_fault(EXC_STORE_PAGE, 1, 64'hDEAD_0000);
    rec = exec_word(enc_s(12'd16, 5'd5, 5'd6, 3'b011, OPC_STORE));
    check_trap("store page fault", rec, EXC_STORE_PAGE, 64'hDEAD_0000, LEVEL_S);
    check("memory after store fault", model.read_mem(DATA + 16, 8), 64'd0);
    check("store in record", u64_t'(rec.store), 64'd0);

    // A load fault armed for a store does nothing
    fresh(LEVEL_M);
    model.set_reg(6, DATA);
    model.set_reg(5, 64'h55);
    model.inject_fault(EXC_LOAD_PAGE);
    rec = exec_word(enc_s(12'd16, 5'd5, 5'd6, 3'b011, OPC_STORE));
    check("store under load fault", u64_t'(rec.trap), 64'd0);
    check("store address", rec.store_addr, DATA + 16);
    check("store mask", u64_t'(rec.store_mask), 64'hFF);

    // AMO faults report the store cause
    model.inject_fault(EXC_STORE_PAGE);
    rec = exec_word(enc_r(7'b0000000, 5'd5, 5'd6, 3'b011, 5'd7, OPC_AMO));
    check_trap("AMO page fault", rec, EXC_STORE_PAGE, DATA, LEVEL_M);

    // Misaligned loads and stores work, misaligned atomics trap
    fresh(LEVEL_M);
    model.set_reg(6, DATA + 5);
    model.write_mem(DATA, 8, 64'h0706_0504_0302_0100);
    model.write_mem(DATA + 8, 8, 64'h0F0E_0D0C_0B0A_0908);
    rec = exec_word(enc_i(12'd0, 5'd6, 3'b011, 5'd7, OPC_LOAD));
    check("misaligned ld", model.get_reg(7), 64'h0C0B_0A09_0807_0605);
    model.set_reg(5, 64'hFFEE);
    rec = exec_word(enc_s(12'd2, 5'd5, 5'd6, 3'b001, OPC_STORE));
    check("misaligned sh crossing", model.read_mem(DATA + 7, 2), 64'hFFEE);
    check("sh mask", u64_t'(rec.store_mask), 64'h3);
    rec = exec_word(enc_r(7'b0000000, 5'd5, 5'd6, 3'b011, 5'd7, OPC_AMO));
    check_trap("misaligned amoadd.d", rec, EXC_STORE_MISALIGNED, DATA + 5, LEVEL_M);
    model.pc = CODE;
    rec = exec_word(enc_r(7'b0001000, 5'd0, 5'd6, 3'b010, 5'd7, OPC_AMO));
    check_trap("misaligned lr.w", rec, EXC_LOAD_MISALIGNED, DATA + 5, LEVEL_M);

    // SC succeeds while the reservation covers its doubleword
    fresh(LEVEL_M);
    model.set_reg(6, DATA);
    model.set_reg(9, DATA + 4);
    model.set_reg(10, DATA + 8);
    model.set_reg(5, 64'h1234);
    model.write_mem(DATA, 8, 64'h8000_0000_0000_0001);
    rec = exec_word(enc_r(7'b0001100, 5'd5, 5'd6, 3'b011, 5'd7, OPC_AMO));
    check("sc.d without reservation", model.get_reg(7), 64'd1);
    check("failed sc stores nothing", u64_t'(rec.store), 64'd0);
    rec = exec_word(enc_r(7'b0001000, 5'd0, 5'd6, 3'b011, 5'd8, OPC_AMO));
    check("lr.d value", model.get_reg(8), 64'h8000_0000_0000_0001);
    rec = exec_word(enc_r(7'b0001100, 5'd5, 5'd9, 3'b010, 5'd7, OPC_AMO));
    check("sc.w in the reserved doubleword", model.get_reg(7), 64'd0);
    check("sc.w stored", model.read_mem(DATA, 8), 64'h0000_1234_0000_0001);
    check("sc.w store mask", u64_t'(rec.store_mask), 64'hF);
    rec = exec_word(enc_r(7'b0001100, 5'd5, 5'd9, 3'b010, 5'd7, OPC_AMO));
    check("second sc.w", model.get_reg(7), 64'd1);
    rec = exec_word(enc_r(7'b0001000, 5'd0, 5'd6, 3'b010, 5'd8, OPC_AMO));
    rec = exec_word(enc_s(12'd2, 5'd5, 5'd6, 3'b000, OPC_STORE));
    rec = exec_word(enc_r(7'b0001100, 5'd5, 5'd6, 3'b010, 5'd7, OPC_AMO));
    check("sc.w after a store to the doubleword", model.get_reg(7), 64'd1);
    rec = exec_word(enc_r(7'b0001000, 5'd0, 5'd6, 3'b010, 5'd8, OPC_AMO));
    rec = exec_word(enc_s(12'd0, 5'd5, 5'd10, 3'b010, OPC_STORE));
    rec = exec_word(enc_r(7'b0001100, 5'd5, 5'd6, 3'b010, 5'd7, OPC_AMO));
    check("sc.w after a store to the next doubleword", model.get_reg(7), 64'd0);
    rec = exec_word(enc_r(7'b0001000, 5'd0, 5'd6, 3'b010, 5'd8, OPC_AMO));
    rec = exec_word(enc_r(7'b0001100, 5'd5, 5'd10, 3'b010, 5'd7, OPC_AMO));
    check("sc.w to another doubleword", model.get_reg(7), 64'd1);
    model.set_reg(9, DATA + 5);
    rec = exec_word(enc_r(7'b0001000, 5'd0, 5'd6, 3'b011, 5'd8, OPC_AMO));
    rec = exec_word(enc_s(12'd0, 5'd5, 5'd9, 3'b011, OPC_STORE));
    check("crossing store ends the reservation", u64_t'(model.reservation_valid()), 64'd0);
    rec = exec_word(enc_r(7'b0001000, 5'd0, 5'd10, 3'b011, 5'd8, OPC_AMO));
    rec = exec_word(enc_s(12'd0, 5'd5, 5'd9, 3'b011, OPC_STORE));
    check("crossing store ends the next reservation", u64_t'(model.reservation_valid()), 64'd0);
    rec = exec_word(enc_r(7'b0001000, 5'd0, 5'd6, 3'b011, 5'd8, OPC_AMO));
    rec = exec_word(32'h0000_0073);
    check("reservation kept over a trap", u64_t'(model.reservation_valid()), 64'd1);

    // AMO min on words compares signed 32-bit values
    fresh(LEVEL_M);
    model.set_reg(6, DATA);
    model.set_reg(5, 64'h0000_0000_7FFF_FFFF);
    model.write_mem(DATA, 8, 64'h5555_5555_8000_0000);
    rec = exec_word(enc_r(7'b1000000, 5'd5, 5'd6, 3'b010, 5'd7, OPC_AMO));
    check("amomin.w old value", model.get_reg(7), 64'hFFFF_FFFF_8000_0000);
    check("amomin.w memory", model.read_mem(DATA, 8), 64'h5555_5555_8000_0000);
    rec = exec_word(enc_r(7'b1100000, 5'd5, 5'd6, 3'b010, 5'd7, OPC_AMO));
    check("amominu.w memory", model.read_mem(DATA, 8), 64'h5555_5555_7FFF_FFFF);
    check("amominu.w store data", rec.store_data, 64'h7FFF_FFFF);
  endfunction

  // CSR access rules, privileged instructions and illegal encodings
  function automatic void directed_privileged();
    fl_commit_t rec;
    u32_t word;

    // Read-only and missing CSRs
    fresh(LEVEL_M);
    word = csr_insn(CSR_MHARTID, 3'b001, 5'd5, 5'd0);
    rec  = exec_word(word);
    check_trap("write mhartid", rec, EXC_ILLEGAL, u64_t'(word), LEVEL_M);
    model.pc = CODE;
    model.set_reg(7, 64'h77);
    rec = exec_word(csr_insn(CSR_MHARTID, 3'b010, 5'd0, 5'd7));
    check("read mhartid", model.get_reg(7), 64'd0);
    rec = exec_word(csr_insn(CSR_MISA, 3'b010, 5'd0, 5'd7));
    check("misa", model.get_reg(7), MISA_VALUE);
    word = csr_insn(12'hC01, 3'b010, 5'd0, 5'd7);
    rec  = exec_word(word);
    check_trap("read time", rec, EXC_ILLEGAL, u64_t'(word), LEVEL_M);

    // Privilege of the CSR address
    fresh(LEVEL_U);
    word = csr_insn(CSR_MSTATUS, 3'b010, 5'd0, 5'd7);
    rec  = exec_word(word);
    check_trap("mstatus from U", rec, EXC_ILLEGAL, u64_t'(word), LEVEL_M);
    check("mstatus.MPP from U", model.csr_peek(CSR_MSTATUS) & 64'h1800, 64'h0);
    fresh(LEVEL_S);
    word = csr_insn(CSR_MSCRATCH, 3'b010, 5'd0, 5'd7);
    rec  = exec_word(word);
    check_trap("mscratch from S", rec, EXC_ILLEGAL, u64_t'(word), LEVEL_M);
    fresh(LEVEL_S);
    model.set_reg(5, 64'hFFFF_FFFF_FFFF_FFFF);
    rec = exec_word(csr_insn(CSR_SSTATUS, 3'b001, 5'd5, 5'd0));
    check("sstatus write from S", model.csr_peek(CSR_MSTATUS), 64'h0000_000A_000C_0122);
    model.csr_poke(CSR_MSTATUS, 64'h10_0000);
    word = csr_insn(CSR_SATP, 3'b010, 5'd0, 5'd7);
    rec  = exec_word(word);
    check_trap("satp under TVM", rec, EXC_ILLEGAL, u64_t'(word), LEVEL_M);

    // Counter enables
    fresh(LEVEL_U);
    word = csr_insn(CSR_CYCLE, 3'b010, 5'd0, 5'd7);
    rec  = exec_word(word);
    check_trap("cycle from U, disabled", rec, EXC_ILLEGAL, u64_t'(word), LEVEL_M);
    fresh(LEVEL_U);
    model.csr_poke(CSR_MCOUNTEREN, 64'h5);
    model.csr_poke(CSR_SCOUNTEREN, 64'h4);
    model.csr_poke(CSR_MINSTRET, 64'd100);
    rec = exec_word(csr_insn(CSR_INSTRET, 3'b010, 5'd0, 5'd7));
    check("instret from U", model.get_reg(7), 64'd100);
    check("minstret counts", model.csr_peek(CSR_MINSTRET), 64'd101);
    word = csr_insn(CSR_CYCLE, 3'b010, 5'd0, 5'd7);
    rec  = exec_word(word);
    check_trap("cycle from U, S disabled", rec, EXC_ILLEGAL, u64_t'(word), LEVEL_M);
    fresh(LEVEL_M);
    model.set_reg(5, 64'd500);
    rec = exec_word(csr_insn(CSR_MINSTRET, 3'b001, 5'd5, 5'd0));
    check("minstret write wins over the count", model.csr_peek(CSR_MINSTRET), 64'd500);

    // mcountinhibit stops each counter on its own bit
    fresh(LEVEL_M);
    model.set_reg(5, 64'hFFFF_FFFF);
    rec = exec_word(csr_insn(CSR_MCOUNTINHIBIT, 3'b001, 5'd5, 5'd0));
    check("mcountinhibit keeps CY and IR", model.csr_peek(CSR_MCOUNTINHIBIT), 64'h5);
    model.csr_poke(CSR_MINSTRET, 64'd10);
    model.csr_poke(CSR_MCYCLE, 64'd20);
    rec = exec_word(32'h0000_0013);
    check("minstret inhibited", model.csr_peek(CSR_MINSTRET), 64'd10);
    check("mcycle inhibited", model.csr_peek(CSR_MCYCLE), 64'd20);
    rec = exec_word(csr_insn(CSR_MCOUNTINHIBIT, 3'b111, 5'd1, 5'd0));
    check("mcountinhibit CY clear", model.csr_peek(CSR_MCOUNTINHIBIT), 64'h4);
    check("the clearing write is not counted", model.csr_peek(CSR_MCYCLE), 64'd20);
    rec = exec_word(32'h0000_0013);
    check("minstret still inhibited", model.csr_peek(CSR_MINSTRET), 64'd10);
    check("mcycle counts again", model.csr_peek(CSR_MCYCLE), 64'd21);
    rec = exec_word(csr_insn(CSR_MCOUNTINHIBIT, 3'b110, 5'd4, 5'd0));
    check("mcountinhibit IR set", model.csr_peek(CSR_MCOUNTINHIBIT), 64'h4);
    rec = exec_word(csr_insn(CSR_MCOUNTINHIBIT, 3'b111, 5'd4, 5'd0));
    rec = exec_word(csr_insn(CSR_MCOUNTINHIBIT, 3'b110, 5'd4, 5'd0));
    check("the setting write is counted", model.csr_peek(CSR_MINSTRET), 64'd11);
    fresh(LEVEL_S);
    word = csr_insn(CSR_MCOUNTINHIBIT, 3'b010, 5'd0, 5'd7);
    rec  = exec_word(word);
    check_trap("mcountinhibit from S", rec, EXC_ILLEGAL, u64_t'(word), LEVEL_M);

    // A set of mip leaves the external line out of the software SEIP bit
    fresh(LEVEL_M);
    model.set_irq_lines(0, 0, 0, 1);
    model.set_reg(5, 64'h2);
    rec = exec_word(csr_insn(CSR_MIP, 3'b010, 5'd5, 5'd7));
    check("mip read shows the SEI line", model.get_reg(7), 64'h200);
    model.set_irq_lines(0, 0, 0, 0);
    check("mip after the line drops", model.csr_peek(CSR_MIP), 64'h2);

    // Read-modify-write forms and their zero-source reads
    fresh(LEVEL_M);
    model.set_reg(5, 64'hF0);
    rec = exec_word(csr_insn(CSR_MSCRATCH, 3'b001, 5'd5, 5'd0));
    rec = exec_word(csr_insn(CSR_MSCRATCH, 3'b110, 5'd3, 5'd7));
    check("csrrsi old", model.get_reg(7), 64'hF0);
    check("csrrsi new", model.csr_peek(CSR_MSCRATCH), 64'hF3);
    rec = exec_word(csr_insn(CSR_MSCRATCH, 3'b111, 5'd16, 5'd7));
    check("csrrci", model.csr_peek(CSR_MSCRATCH), 64'hE3);
    rec = exec_word(csr_insn(CSR_MSCRATCH, 3'b011, 5'd5, 5'd7));
    check("csrrc", model.csr_peek(CSR_MSCRATCH), 64'h03);
    rec = exec_word(csr_insn(CSR_MSCRATCH, 3'b101, 5'd9, 5'd7));
    check("csrrwi", model.csr_peek(CSR_MSCRATCH), 64'h09);
    check("csrrwi old", model.get_reg(7), 64'h03);
    rec = exec_word(csr_insn(CSR_MHARTID, 3'b011, 5'd0, 5'd7));
    check("csrrc x0 on a read-only CSR", u64_t'(rec.trap), 64'd0);
    word = csr_insn(CSR_MHARTID, 3'b111, 5'd1, 5'd7);
    rec  = exec_word(word);
    check_trap("csrrci on a read-only CSR", rec, EXC_ILLEGAL, u64_t'(word), LEVEL_M);

    // ECALL per level and EBREAK
    fresh(LEVEL_U);
    rec = exec_word(32'h0000_0073);
    check_trap("ecall from U", rec, EXC_ECALL_U, '0, LEVEL_M);
    fresh(LEVEL_S);
    rec = exec_word(32'h0000_0073);
    check_trap("ecall from S", rec, EXC_ECALL_U + 1, '0, LEVEL_M);
    rec = exec_word(32'h0000_0073);
    check_trap("ecall from M", rec, EXC_ECALL_U + 3, '0, LEVEL_M);
    fresh(LEVEL_M);
    rec = exec_word(32'h0010_0073);
    check_trap("ebreak", rec, EXC_BREAKPOINT, CODE, LEVEL_M);
    fresh(LEVEL_M);
    model.write_mem(CODE, 2, 64'h9002);
    rec = model.step();
    check_trap("c.ebreak", rec, EXC_BREAKPOINT, CODE, LEVEL_M);
    check("c.ebreak expanded", u64_t'(rec.expanded), 64'h0010_0073);

    // FENCE and FENCE.I do nothing else
    fresh(LEVEL_U);
    rec = exec_word(32'h0FF0_000F);
    check("fence", u64_t'(rec.trap), 64'd0);
    rec = exec_word(32'h0000_100F);
    check("fence.i", u64_t'(rec.trap), 64'd0);
    check("pc after fences", model.pc, CODE + 8);

    // MRET and SRET restore the stacked state
    fresh(LEVEL_M);
    model.csr_poke(CSR_MSTATUS, 64'h0000_0000_0002_09A2);
    model.csr_poke(CSR_MEPC, 64'h4001);
    rec = exec_word(32'h3020_0073);
    check("mret target", rec.next_pc, 64'h4000);
    check("mret level", u64_t'(model.priv), u64_t'(LEVEL_S));
    check("mret mstatus", model.csr_peek(CSR_MSTATUS), 64'h0000_000A_0000_01AA);
    model.csr_poke(CSR_SEPC, 64'h5000);
    rec = exec_word(32'h1020_0073);
    check("sret target", rec.next_pc, 64'h5000);
    check("sret level", u64_t'(model.priv), u64_t'(LEVEL_S));
    check("sret mstatus", model.csr_peek(CSR_MSTATUS), 64'h0000_000A_0000_00AA);
    rec = exec_word(32'h1020_0073);
    check("second sret level", u64_t'(model.priv), u64_t'(LEVEL_U));
    word = 32'h1020_0073;
    rec  = exec_word(word);
    check_trap("sret from U", rec, EXC_ILLEGAL, u64_t'(word), LEVEL_M);
    fresh(LEVEL_S);
    model.csr_poke(CSR_MSTATUS, 64'h40_0000);
    rec = exec_word(32'h1020_0073);
    check_trap("sret under TSR", rec, EXC_ILLEGAL, 64'h1020_0073, LEVEL_M);
    fresh(LEVEL_S);
    rec = exec_word(32'h3020_0073);
    check_trap("mret from S", rec, EXC_ILLEGAL, 64'h3020_0073, LEVEL_M);

    // WFI and SFENCE.VMA by level
    fresh(LEVEL_S);
    rec = exec_word(32'h1050_0073);
    check("wfi in S", u64_t'(rec.trap), 64'd0);
    model.csr_poke(CSR_MSTATUS, 64'h20_0000);
    rec = exec_word(32'h1050_0073);
    check_trap("wfi under TW", rec, EXC_ILLEGAL, 64'h1050_0073, LEVEL_M);
    fresh(LEVEL_U);
    rec = exec_word(32'h1200_0073);
    check_trap("sfence.vma from U", rec, EXC_ILLEGAL, 64'h1200_0073, LEVEL_M);
    fresh(LEVEL_S);
    rec = exec_word(32'h1200_0073);
    check("sfence.vma in S", u64_t'(rec.trap), 64'd0);

    // Delegated illegal instruction from U goes to S with SPP = U
    fresh(LEVEL_U);
    model.csr_poke(CSR_MEDELEG, 64'h4);
    rec = exec_word(32'hFFFF_FFFF);
    check_trap("illegal word", rec, EXC_ILLEGAL, 64'hFFFF_FFFF, LEVEL_S);
    check("illegal: pc", model.pc, STVEC);

    // Reserved encodings
    foreach (reserved_words[i]) begin
      fresh(LEVEL_M);
      if (reserved_words[i][1:0] == 2'b11) rec = exec_word(reserved_words[i]);
      else begin
        model.write_mem(CODE, 2, u64_t'(reserved_words[i]));
        rec = model.step();
      end
      check_trap($sformatf("reserved word %h", reserved_words[i]), rec, EXC_ILLEGAL,
                 u64_t'(reserved_words[i]), LEVEL_M);
    end
  endfunction

  initial begin
    string hex_path;
    string trace_path;
    model  = new();
    checks = 0;
    errors = 0;
    if (!$value$plusargs("name=%s", name)) name = "refmodel";
    if ($value$plusargs("hex=%s", hex_path)) begin
      if ($value$plusargs("trace=%s", trace_path)) run_golden(hex_path, trace_path);
      else run_selfcheck(hex_path);
    end else if ($test$plusargs("directed")) begin
      directed_interrupts();
      $display("%s: interrupts done, %0d checks", name, checks);
      directed_memory();
      $display("%s: memory done, %0d checks", name, checks);
      directed_privileged();
      $display("%s: privileged done, %0d checks", name, checks);
    end else begin
      $fatal(1, "give +hex=IMAGE [+trace=TRACE] or +directed");
    end
    if (checks == 0) $fatal(1, "%s: nothing was checked", name);
    if (errors != 0) $fatal(1, "%s: FAILED with %0d errors in %0d checks", name, errors, checks);
    $display("%s: PASSED %0d checks", name, checks);
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
