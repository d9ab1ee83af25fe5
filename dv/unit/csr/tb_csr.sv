// CSR and trap unit test

module tb_csr;
  import fl_pkg::*;

  localparam int CYCLES = 40000;

  // Design ports
  logic                                clk;
  logic                                rst_n;
  csr_req_t         [NUM_CLUSTERS-1:0] csr_req;
  csr_resp_t                           csr_resp;
  csr_write_t       [NUM_CLUSTERS-1:0] csr_write;
  logic                                commit_csr;
  logic                                commit_mret;
  logic                                commit_sret;
  logic                                commit_sfence;
  count_t                              retired;
  logic                                trap_valid;
  logic                                trap_irq;
  cause_t                              trap_cause;
  xlen_t                               trap_pc;
  xlen_t                               trap_tval;
  commit_redirect_t                    trap_redirect;
  logic                                irq_valid;
  cause_t                              irq_cause;
  logic                                wfi_wake;
  priv_e                               priv;
  logic                                mret_illegal;
  logic                                sret_illegal;
  logic                                wfi_illegal;
  logic                                sfence_illegal;
  mem_ctx_t                            mem_ctx;
  tlb_flush_t                          tlb_flush;
  irq_t                                irq;
  logic                                flush;

  fl_csr dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_csr_req       (csr_req),
      .o_csr_resp      (csr_resp),
      .i_csr_write     (csr_write),
      .i_commit_csr    (commit_csr),
      .i_commit_mret   (commit_mret),
      .i_commit_sret   (commit_sret),
      .i_commit_sfence (commit_sfence),
      .i_retired       (retired),
      .i_trap_valid    (trap_valid),
      .i_trap_irq      (trap_irq),
      .i_trap_cause    (trap_cause),
      .i_trap_pc       (trap_pc),
      .i_trap_tval     (trap_tval),
      .o_trap_redirect (trap_redirect),
      .o_irq_valid     (irq_valid),
      .o_irq_cause     (irq_cause),
      .o_wfi_wake      (wfi_wake),
      .o_priv          (priv),
      .o_mret_illegal  (mret_illegal),
      .o_sret_illegal  (sret_illegal),
      .o_wfi_illegal   (wfi_illegal),
      .o_sfence_illegal(sfence_illegal),
      .o_mem_ctx       (mem_ctx),
      .o_tlb_flush     (tlb_flush),
      .i_irq           (irq),
      .i_flush         (flush)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Privilege levels as numbers
  localparam int U = 0;
  localparam int S = 1;
  localparam int M = 3;

  // Model state, kept as whole registers the way software sees them
  int        m_priv;
  bit [63:0] m_mstatus;
  bit [63:0] m_medeleg;
  bit [63:0] m_mideleg;
  bit [63:0] m_mie;
  bit [63:0] m_mip_soft;
  bit [63:0] m_mtvec;
  bit [63:0] m_stvec;
  bit [63:0] m_mscratch;
  bit [63:0] m_sscratch;
  bit [63:0] m_mepc;
  bit [63:0] m_sepc;
  bit [63:0] m_mcause;
  bit [63:0] m_scause;
  bit [63:0] m_mtval;
  bit [63:0] m_stval;
  bit [63:0] m_mcounteren;
  bit [63:0] m_scounteren;
  bit [63:0] m_mcountinhibit;
  bit [63:0] m_satp;
  bit [63:0] m_mcycle;
  bit [63:0] m_minstret;
  bit [ 3:0] m_lines;  // MEI, MTI, MSI, SEI as seen in mip

  // Access in flight: request, response, write, then commit or flush
  typedef enum {
    ACCESS_IDLE,
    ACCESS_RESPONSE,
    ACCESS_WRITE,
    ACCESS_COMMIT
  } access_state_e;

  access_state_e           access_state;
  int                      access_cluster;
  bit               [11:0] access_addr;
  op_e                     access_op;
  bit                      access_writes;
  bit                      access_legal;
  bit               [63:0] access_operand;
  bit               [63:0] access_base;
  bit               [63:0] expected_value;

  // Directed accesses: no random events, commit after a set wait
  bit                      directed;
  bit                      directed_issue;
  int                      commit_delay;

  // Registered outputs expected after the next edge
  commit_redirect_t        expected_redirect;
  bit                      expected_flush;

  int                      cycle;
  int                      checks;
  int                      reads;
  int                      writes;
  int                      illegal_accesses;
  int                      traps_to_s;
  int                      traps_to_m;
  int                      interrupts;
  int                      xrets;
  int                      dropped;
  int                      vectored_traps;
  int                      counter_updates;
  int                      carries;

  // Bits of mstatus that software can write, and the fixed UXL and SXL
  localparam bit [63:0] MSTATUS_WRITE = 64'h0000_0000_007E_19AA;
  localparam bit [63:0] MSTATUS_FIXED = 64'h0000_000A_0000_0000;
  localparam bit [63:0] SSTATUS_VIEW = 64'h8000_0003_000D_E762;
  localparam bit [63:0] SSTATUS_WRITE = 64'h0000_0000_000C_0122;

  // Known CSR numbers and a few that do not exist
  bit [11:0] addresses[$] = '{
      12'h100,
      12'h104,
      12'h105,
      12'h106,
      12'h10A,
      12'h140,
      12'h141,
      12'h142,
      12'h143,
      12'h144,
      12'h180,
      12'h300,
      12'h301,
      12'h302,
      12'h303,
      12'h304,
      12'h305,
      12'h306,
      12'h30A,
      12'h320,
      12'h323,
      12'h33F,
      12'h340,
      12'h341,
      12'h342,
      12'h343,
      12'h344,
      12'hB00,
      12'hB02,
      12'hB03,
      12'hB1F,
      12'hC00,
      12'hC01,
      12'hC02,
      12'hC03,
      12'hC1F,
      12'hF11,
      12'hF12,
      12'hF13,
      12'hF14,
      12'hF15,
      12'h3A0,
      12'h3B0,
      12'h7A0,
      12'h310,
      12'h107,
      12'hB01,
      12'h5C0,
      12'hFFF
  };

  task automatic fail(string message);
    $display("[%0t] csr: cycle %0d: %s", $time, cycle, message);
    $fatal(1, "csr: test failed");
  endtask

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic bit [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  function automatic bit [63:0] mip_read();
    bit [63:0] value;
    value = m_mip_soft;
    value[11] = m_lines[3];
    value[7] = m_lines[2];
    value[3] = m_lines[1];
    value[9] = m_mip_soft[9] | m_lines[0];
    return value;
  endfunction

  function automatic bit exists(bit [11:0] addr);
    return addr inside {12'h100, 12'h104, 12'h105, 12'h106, 12'h10A, [12'h140 : 12'h144], 12'h180,
        [12'h300 : 12'h306], 12'h30A, 12'h320, [12'h323 : 12'h33F], [12'h340 : 12'h344], 12'hB00,
        [12'hB02 : 12'hB1F], [12'hC00 : 12'hC1F], [12'hF11 : 12'hF15]};
  endfunction

  function automatic bit allowed(bit [11:0] addr, bit writes);
    if (!exists(addr)) return 0;
    if (m_priv < int'(addr[9:8])) return 0;
    if (writes && addr[11:10] == 2'b11) return 0;
    if (addr == 12'h180 && m_priv == S && m_mstatus[20]) return 0;
    if (addr == 12'hC01) return 0;
    if (addr >= 12'hC00 && addr <= 12'hC1F) begin
      if (m_priv != M && !m_mcounteren[addr[4:0]]) return 0;
      if (m_priv == U && !m_scounteren[addr[4:0]]) return 0;
    end
    return 1;
  endfunction

  function automatic bit [63:0] read(bit [11:0] addr, bit rmw);
    bit [63:0] mip;
    mip = rmw ? m_mip_soft : mip_read();
    case (addr)
      12'h100: return (m_mstatus | MSTATUS_FIXED) & SSTATUS_VIEW;
      12'h104: return m_mie & m_mideleg;
      12'h105: return m_stvec;
      12'h106: return m_scounteren;
      12'h140: return m_sscratch;
      12'h141: return m_sepc;
      12'h142: return m_scause;
      12'h143: return m_stval;
      12'h144: return mip & m_mideleg;
      12'h180: return m_satp;
      12'h300: return m_mstatus | MSTATUS_FIXED;
      12'h301: return 64'h8000_0000_0014_1105;
      12'h302: return m_medeleg;
      12'h303: return m_mideleg;
      12'h304: return m_mie;
      12'h305: return m_mtvec;
      12'h306: return m_mcounteren;
      12'h320: return m_mcountinhibit;
      12'h340: return m_mscratch;
      12'h341: return m_mepc;
      12'h342: return m_mcause;
      12'h343: return m_mtval;
      12'h344: return mip;
      12'hB00, 12'hC00: return m_mcycle;
      12'hB02, 12'hC02: return m_minstret;
      default: return 0;
    endcase
  endfunction

  function automatic void write_mstatus(bit [63:0] value);
    bit [63:0] updated;
    updated = (m_mstatus & ~MSTATUS_WRITE) | (value & MSTATUS_WRITE);
    if (updated[12:11] == 2'b10) updated[12:11] = m_mstatus[12:11];
    m_mstatus = updated;
  endfunction

  // Apply a committed write. Returns whether it flushes the DTLB.
  function automatic bit write(bit [11:0] addr, bit [63:0] value);
    case (addr)
      12'h100: write_mstatus((m_mstatus & ~SSTATUS_WRITE) | (value & SSTATUS_WRITE));
      12'h104: m_mie = (m_mie & ~m_mideleg) | (value & m_mideleg);
      12'h105: m_stvec = value & ~64'h2;
      12'h106: m_scounteren = value & 64'hFFFF_FFFF;
      12'h140: m_sscratch = value;
      12'h141: m_sepc = value & ~64'h1;
      12'h142: m_scause = value;
      12'h143: m_stval = value;
      12'h144: if (m_mideleg[1]) m_mip_soft[1] = value[1];
      12'h180: if (value[63:60] inside {4'd0, 4'd8, 4'd9}) m_satp = value;
      12'h300: write_mstatus(value);
      12'h302: m_medeleg = value & 64'hB3FF;
      12'h303: m_mideleg = value & 64'h222;
      12'h304: m_mie = value & 64'hAAA;
      12'h305: m_mtvec = value & ~64'h2;
      12'h306: m_mcounteren = value & 64'hFFFF_FFFF;
      12'h320: m_mcountinhibit = value & 64'h5;
      12'h340: m_mscratch = value;
      12'h341: m_mepc = value & ~64'h1;
      12'h342: m_mcause = value;
      12'h343: m_mtval = value;
      12'h344: m_mip_soft = value & 64'h222;
      12'hB00: m_mcycle = value;
      12'hB02: m_minstret = value;
      default: ;
    endcase
    return addr inside {12'h100, 12'h180, 12'h300};
  endfunction

  // The interrupt that the hart must take now, or -1
  function automatic int pending_interrupt();
    bit [63:0] pending;
    bit [63:0] machine;
    bit [63:0] supervisor;
    bit [63:0] chosen;
    int order[6] = '{11, 3, 7, 9, 1, 5};
    pending = mip_read() & m_mie;
    machine = pending & ~m_mideleg;
    supervisor = pending & m_mideleg;
    if (m_priv == M && !m_mstatus[3]) machine = 0;
    if (m_priv == M || (m_priv == S && !m_mstatus[1])) supervisor = 0;
    chosen = (machine != 0) ? machine : supervisor;
    foreach (order[i]) begin
      if (chosen[order[i]]) return order[i];
    end
    return -1;
  endfunction

  // Take a trap and return the vector
  function automatic bit [63:0] take_trap(bit interrupt, int cause, bit [63:0] pc, bit [63:0] tval);
    bit delegated;
    bit [63:0] vector;
    delegated = (m_priv != M) && (interrupt ? m_mideleg[cause] : m_medeleg[cause]);
    if (delegated) begin
      m_sepc = pc;
      m_scause = {interrupt, 57'd0, 6'(cause)};
      m_stval = tval;
      m_mstatus[5] = m_mstatus[1];
      m_mstatus[1] = 0;
      m_mstatus[8] = (m_priv == S);
      m_priv = S;
      vector = m_stvec;
      traps_to_s++;
    end else begin
      m_mepc = pc;
      m_mcause = {interrupt, 57'd0, 6'(cause)};
      m_mtval = tval;
      m_mstatus[7] = m_mstatus[3];
      m_mstatus[3] = 0;
      m_mstatus[12:11] = 2'(m_priv);
      m_priv = M;
      vector = m_mtvec;
      traps_to_m++;
    end
    if (vector[0] && interrupt) begin
      vectored_traps++;
      return {vector[63:2], 2'b00} + 64'(cause * 4);
    end
    return {vector[63:2], 2'b00};
  endfunction

  // Apply CSRRS or CSRRC to a value, or replace it
  function automatic bit [63:0] modify(op_e op, bit [63:0] old, bit [63:0] operand);
    case (op)
      OP_CSRRS, OP_CSRRSI: return old | operand;
      OP_CSRRC, OP_CSRRCI: return old & ~operand;
      default: return operand;
    endcase
  endfunction

  // Inputs idle, with junk on the fields of every port whose valid is low
  task automatic drive_idle();
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      csr_req[c] = csr_req_t'({$urandom, $urandom});
      csr_req[c].valid = 1'b0;
      csr_write[c] = csr_write_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
      csr_write[c].valid = 1'b0;
    end
    commit_csr = 1'b0;
    commit_mret = 1'b0;
    commit_sret = 1'b0;
    commit_sfence = 1'b0;
    retired = '0;
    trap_valid = 1'b0;
    trap_irq = 1'b0;
    trap_cause = '0;
    trap_pc = '0;
    trap_tval = '0;
    flush = 1'b0;
  endtask

  task automatic model_reset();
    m_priv = M;
    m_mstatus = 0;
    m_medeleg = 0;
    m_mideleg = 0;
    m_mie = 0;
    m_mip_soft = 0;
    m_mtvec = 0;
    m_stvec = 0;
    m_mscratch = 0;
    m_sscratch = 0;
    m_mepc = 0;
    m_sepc = 0;
    m_mcause = 0;
    m_scause = 0;
    m_mtval = 0;
    m_stval = 0;
    m_mcounteren = 0;
    m_scounteren = 0;
    m_mcountinhibit = 0;
    m_satp = 0;
    m_mcycle = 0;
    m_minstret = 0;
    m_lines = 0;
    access_state = ACCESS_IDLE;
    expected_redirect = '0;
    expected_flush = 0;
  endtask

  // Compare the outputs that follow the state directly
  task automatic check_state_outputs();
    int expected_irq;
    int effective;
    expected_irq = pending_interrupt();
    if (irq_valid !== (expected_irq >= 0)) fail($sformatf("o_irq_valid %0b", irq_valid));
    if (expected_irq >= 0 && int'(irq_cause) != expected_irq) begin
      fail($sformatf("o_irq_cause %0d, expected %0d", irq_cause, expected_irq));
    end
    if (wfi_wake !== ((mip_read() & m_mie) != 0)) fail("o_wfi_wake");
    if (int'(priv) != m_priv) fail($sformatf("o_priv %0d, expected %0d", priv, m_priv));
    if (mret_illegal !== (m_priv != M)) fail("o_mret_illegal");
    if (sret_illegal !== (m_priv == U || (m_priv == S && m_mstatus[22]))) fail("o_sret_illegal");
    if (wfi_illegal !== (m_priv == U || (m_priv == S && m_mstatus[21]))) fail("o_wfi_illegal");
    if (sfence_illegal !== (m_priv == U || (m_priv == S && m_mstatus[20])))
      fail("o_sfence_illegal");
    effective = (m_mstatus[17] && m_priv == M) ? int'(m_mstatus[12:11]) : m_priv;
    if (int'(mem_ctx.priv) != effective || mem_ctx.sum !== m_mstatus[18] ||
        mem_ctx.mxr !== m_mstatus[19] || mem_ctx.satp_mode !== m_satp[63:60] ||
        mem_ctx.asid !== m_satp[59:44]) begin
      fail($sformatf("o_mem_ctx %p", mem_ctx));
    end
    if (trap_redirect !== expected_redirect) begin
      fail($sformatf("o_trap_redirect %p, expected %p", trap_redirect, expected_redirect));
    end
    if (tlb_flush.valid !== expected_flush ||
        (expected_flush && !(tlb_flush.all_addr && tlb_flush.all_asid))) begin
      fail("o_tlb_flush");
    end
    checks++;
  endtask

  // Choose a CSR operation that reads or writes
  task automatic start_access();
    int choice;
    access_cluster = $urandom_range(NUM_CLUSTERS - 1, 0);
    access_addr = addresses[$urandom_range(addresses.size()-1, 0)];
    choice = $urandom_range(5, 0);
    case (choice)
      0: access_op = OP_CSRRW;
      1: access_op = OP_CSRRS;
      2: access_op = OP_CSRRC;
      3: access_op = OP_CSRRWI;
      4: access_op = OP_CSRRSI;
      default: access_op = OP_CSRRCI;
    endcase
    access_writes = (access_op inside {OP_CSRRW, OP_CSRRWI}) || chance(75);
    access_operand = access_op inside {OP_CSRRWI, OP_CSRRSI, OP_CSRRCI} ?
        64'($urandom_range(31, 1)) : random64();

    // Steer toward the registers that change the rest of the state
    if (chance(30)) begin
      access_addr = chance(50) ? 12'h300 : 12'h344;
      access_op = OP_CSRRW;
      access_writes = 1;
      access_operand = random64();
    end
    issue_access();
  endtask

  // Send the chosen access in RR. A read-modify-write starts from the value read here, because
  // the counters keep stepping until the commit.
  task automatic issue_access();
    access_legal = allowed(access_addr, access_writes);
    expected_value = read(access_addr, 0);
    access_base = read(access_addr, 1);
    csr_req[access_cluster] = '{
        valid: 1'b1,
        addr: access_addr,
        op: access_op,
        writes: access_writes,
        rob_id: '0
    };
    access_state = ACCESS_RESPONSE;
  endtask

  // One cycle: check, drive, predict
  task automatic step();
    int irq_now;
    bit [63:0] inhibit;
    bit commit_ready;

    // Check what the last edge produced. The commit comes at least a cycle after the write.
    check_state_outputs();
    commit_ready = access_state == ACCESS_COMMIT;
    drive_idle();
    expected_redirect = '0;
    expected_flush = 0;

    case (access_state)
      ACCESS_RESPONSE: begin
        if (csr_resp.illegal !== !access_legal) begin
          fail($sformatf(
               "CSR %h %s illegal %0b, expected %0b",
               access_addr,
               access_op.name(),
               csr_resp.illegal,
               !access_legal
               ));
        end
        if (access_legal && csr_resp.value !== expected_value) begin
          fail($sformatf("CSR %h read %h, expected %h", access_addr, csr_resp.value, expected_value
               ));
        end
        reads++;
        if (!access_legal) illegal_accesses++;
        access_state = ACCESS_WRITE;
      end
      ACCESS_WRITE: begin
        if (access_legal && access_writes) begin
          csr_write[access_cluster] = '{
              valid: 1'b1,
              addr: access_addr,
              op: access_op,
              writes: 1'b1,
              operand: access_operand,
              rob_id: '0
          };
        end
        access_state = ACCESS_COMMIT;
      end
      default: ;
    endcase

    // Interrupt lines move now and then
    if (chance(3)) irq = irq_t'($urandom);
    retired = count_t'($urandom_range(COMMIT_WIDTH, 0));
    irq_now = pending_interrupt();
    inhibit = m_mcountinhibit;

    // Pick the one event of the cycle
    if (commit_ready && (directed ? commit_delay == 0 : chance(40))) begin
      if (!access_legal) begin
        trap_valid = 1'b1;
        trap_cause = CAUSE_ILLEGAL_INSN;
        trap_pc = random64();
        trap_tval = random64();
        expected_redirect = '{
            valid: 1'b1,
            kind: REDIRECT_TRAP,
            pc: take_trap(0, int'(CAUSE_ILLEGAL_INSN), trap_pc, trap_tval)
        };
      end else if (directed || chance(85)) begin
        bit [63:0] old;
        bit [63:0] value;
        commit_csr = 1'b1;
        if (access_writes) begin
          old   = access_base;
          value = modify(access_op, old, access_operand);

          // Count counter writes that the value at commit would change
          if (access_addr inside {12'hB00, 12'hB02} && !(access_op inside {OP_CSRRW, OP_CSRRWI}))
          begin
            counter_updates++;
            if (modify(access_op, read(access_addr, 1), access_operand) != value) carries++;
          end

          expected_flush = write(access_addr, value);
          if ($test$plusargs("trace"))
            $display(
                "csr: cycle %0d write %h %s old %h value %h",
                cycle,
                access_addr,
                access_op.name(),
                old,
                value
            );
          writes++;
        end
      end else begin
        flush = 1'b1;
        dropped++;
      end
      access_state = ACCESS_IDLE;
    end else if (directed) begin
      if (commit_ready) commit_delay--;
      if (directed_issue) begin
        issue_access();
        directed_issue = 0;
      end
    end else if (access_state == ACCESS_IDLE && irq_now >= 0 && chance(30)) begin
      trap_valid = 1'b1;
      trap_irq = 1'b1;
      trap_cause = cause_t'(irq_now);
      trap_pc = random64();
      trap_tval = '0;
      interrupts++;
      expected_redirect = '{
          valid: 1'b1,
          kind: REDIRECT_TRAP,
          pc: take_trap(1, irq_now, trap_pc, 0)
      };
    end else if (access_state == ACCESS_IDLE && chance(8)) begin
      int cause;
      int causes[13] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 11, 12, 13};
      cause = causes[$urandom_range(12, 0)];
      trap_valid = 1'b1;
      trap_cause = cause_t'(cause);
      trap_pc = random64();
      trap_tval = random64();
      expected_redirect = '{
          valid: 1'b1,
          kind: REDIRECT_TRAP,
          pc: take_trap(0, cause, trap_pc, trap_tval)
      };
    end else if (access_state == ACCESS_IDLE && m_priv == M && chance(5)) begin
      commit_mret = 1'b1;
      xrets++;
      expected_redirect = '{valid: 1'b1, kind: REDIRECT_XRET, pc: m_mepc};
      m_priv = int'(m_mstatus[12:11]);
      m_mstatus[3] = m_mstatus[7];
      m_mstatus[7] = 1;
      m_mstatus[12:11] = 0;
      if (m_priv != M) m_mstatus[17] = 0;
    end else if (access_state == ACCESS_IDLE && (m_priv == M || (m_priv == S && !m_mstatus[22])) &&
                 chance(
            5
        )) begin
      commit_sret = 1'b1;
      xrets++;
      expected_redirect = '{valid: 1'b1, kind: REDIRECT_XRET, pc: m_sepc};
      m_priv = m_mstatus[8] ? S : U;
      m_mstatus[1] = m_mstatus[5];
      m_mstatus[5] = 1;
      m_mstatus[8] = 0;
      m_mstatus[17] = 0;
    end else if (access_state == ACCESS_IDLE && chance(2)) begin
      commit_sfence  = 1'b1;
      expected_flush = 1;
    end else if (access_state == ACCESS_IDLE && chance(60)) begin
      start_access();
    end

    // Counters step at the edge unless written, under the inhibit bits from before this cycle
    if (!(commit_csr && access_writes && access_addr == 12'hB00) && !inhibit[0]) begin
      m_mcycle++;
    end
    if (!(commit_csr && access_writes && access_addr == 12'hB02) && !inhibit[2]) begin
      m_minstret += 64'(retired);
    end
    m_lines = {irq.m_ext, irq.m_timer, irq.m_soft, irq.s_ext};

    @(posedge clk);
    #1;
    cycle++;
  endtask

  // Run one access from RR to its commit, held the given number of cycles past the earliest
  task automatic directed_access(bit [11:0] addr, op_e op, bit [63:0] operand, int delay);
    access_cluster = $urandom_range(NUM_CLUSTERS - 1, 0);
    access_addr = addr;
    access_op = op;
    access_writes = (op inside {OP_CSRRW, OP_CSRRWI}) || operand != 0;
    access_operand = operand;
    commit_delay = delay;
    directed_issue = 1;
    step();
    if (!access_legal) fail($sformatf("directed access to CSR %h is illegal", addr));
    while (access_state != ACCESS_IDLE) step();
  endtask

  // Clear or set bits of mcycle and minstret while a carry runs into them
  task automatic counter_sweep();
    bit [11:0] counters[2] = '{12'hB00, 12'hB02};
    op_e operations[4] = '{OP_CSRRC, OP_CSRRS, OP_CSRRCI, OP_CSRRSI};
    bit [63:0] boundaries[2][2] = '{'{64'h80_0000, 64'h1_0000_0000}, '{64'h1000, 64'h20}};
    bit [63:0] masks[2][2] = '{'{64'hF_FFFF, 64'hFFFF_FFFF_0000_0000}, '{64'h1F, 64'h10}};
    string name;
    int form;
    int updates;
    int carried;

    $display("csr: mcycle and minstret CSRRS and CSRRC below a carry, 1 to 6 cycles to commit");
    directed = 1;
    foreach (counters[c]) begin
      name = counters[c] == 12'hB00 ? "mcycle" : "minstret";
      updates = counter_updates;
      carried = carries;
      foreach (operations[o]) begin
        form = operations[o] inside {OP_CSRRCI, OP_CSRRSI};
        for (int pair = 0; pair < 2; pair++) begin
          for (int offset = 1; offset <= 8; offset++) begin
            for (int delay = 0; delay < 6; delay++) begin
              directed_access(counters[c], OP_CSRRW, boundaries[form][pair] - 64'(offset), 0);
              directed_access(counters[c], operations[o], masks[form][pair], delay);

              // Read the counter back once the write is in
              directed_access(counters[c], OP_CSRRS, 0, 0);
            end
          end
        end
      end

      // Fail a sweep in which no carry met the commit
      updates = counter_updates - updates;
      carried = carries - carried;
      $display("csr:   %s: %0d read-modify-writes, %0d with a carry before the commit", name,
               updates, carried);
      if (carried == 0) fail($sformatf("%s never carried between its read and its commit", name));
    end
    directed = 0;
  endtask

  initial begin
    rst_n = 1'b0;
    irq   = '0;
    drive_idle();
    model_reset();
    cycle = 0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    directed = 0;
    directed_issue = 0;
    counter_sweep();

    $display("csr: %0d cycles of random CSR accesses, traps, interrupts and returns", CYCLES);
    for (int i = 0; i < CYCLES; i++) begin
      step();
      if (i % 10000 == 9999) begin
        $display("csr:   %0d cycles, %0d checks, %0d reads, %0d writes, %0d traps", i + 1, checks,
                 reads, writes, traps_to_m + traps_to_s);
      end
    end
    $display("csr: %0d reads (%0d illegal), %0d writes, %0d dropped by a flush", reads,
             illegal_accesses, writes, dropped);
    $display("csr: %0d traps to M, %0d to S, %0d interrupts (%0d vectored), %0d xRET", traps_to_m,
             traps_to_s, interrupts, vectored_traps, xrets);
    if (reads == 0 || illegal_accesses == 0 || writes == 0 || dropped == 0 || traps_to_m == 0 ||
        traps_to_s == 0 || interrupts == 0 || vectored_traps == 0 || xrets == 0) begin
      fail("a required event never happened");
    end
    $display("csr: 2 passed, 0 failed");
    $finish;
  end

endmodule
