// CSR and trap unit

module fl_csr
  import fl_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  csr_req_t         [NUM_CLUSTERS-1:0] i_csr_req,
    output csr_resp_t                           o_csr_resp,
    input  csr_write_t       [NUM_CLUSTERS-1:0] i_csr_write,
    input  logic                                i_commit_csr,
    input  logic                                i_commit_mret,
    input  logic                                i_commit_sret,
    input  logic                                i_commit_sfence,
    input  count_t                              i_retired,
    input  logic                                i_trap_valid,
    input  logic                                i_trap_irq,
    input  cause_t                              i_trap_cause,
    input  xlen_t                               i_trap_pc,
    input  xlen_t                               i_trap_tval,
    output commit_redirect_t                    o_trap_redirect,
    output logic                                o_irq_valid,
    output cause_t                              o_irq_cause,
    output logic                                o_wfi_wake,
    output priv_e                               o_priv,
    output logic                                o_mret_illegal,
    output logic                                o_sret_illegal,
    output logic                                o_wfi_illegal,
    output logic                                o_sfence_illegal,
    output mem_ctx_t                            o_mem_ctx,
    output tlb_flush_t                          o_tlb_flush,
    input  irq_t                                i_irq,
    input  logic                                i_flush
);

  localparam int IRQ_BITS = 12;
  localparam int COUNTER_BITS = 32;

  typedef logic [CSR_ADDR_W-1:0] csr_addr_t;
  typedef logic [IRQ_BITS-1:0] irq_bits_t;

  // CSR numbers
  localparam csr_addr_t CSR_SSTATUS = 12'h100;
  localparam csr_addr_t CSR_SIE = 12'h104;
  localparam csr_addr_t CSR_STVEC = 12'h105;
  localparam csr_addr_t CSR_SCOUNTEREN = 12'h106;
  localparam csr_addr_t CSR_SENVCFG = 12'h10A;
  localparam csr_addr_t CSR_SSCRATCH = 12'h140;
  localparam csr_addr_t CSR_SEPC = 12'h141;
  localparam csr_addr_t CSR_SCAUSE = 12'h142;
  localparam csr_addr_t CSR_STVAL = 12'h143;
  localparam csr_addr_t CSR_SIP = 12'h144;
  localparam csr_addr_t CSR_SATP = 12'h180;
  localparam csr_addr_t CSR_MSTATUS = 12'h300;
  localparam csr_addr_t CSR_MISA = 12'h301;
  localparam csr_addr_t CSR_MEDELEG = 12'h302;
  localparam csr_addr_t CSR_MIDELEG = 12'h303;
  localparam csr_addr_t CSR_MIE = 12'h304;
  localparam csr_addr_t CSR_MTVEC = 12'h305;
  localparam csr_addr_t CSR_MCOUNTEREN = 12'h306;
  localparam csr_addr_t CSR_MENVCFG = 12'h30A;
  localparam csr_addr_t CSR_MCOUNTINHIBIT = 12'h320;
  localparam csr_addr_t CSR_MHPMEVENT_FIRST = 12'h323;
  localparam csr_addr_t CSR_MHPMEVENT_LAST = 12'h33F;
  localparam csr_addr_t CSR_MSCRATCH = 12'h340;
  localparam csr_addr_t CSR_MEPC = 12'h341;
  localparam csr_addr_t CSR_MCAUSE = 12'h342;
  localparam csr_addr_t CSR_MTVAL = 12'h343;
  localparam csr_addr_t CSR_MIP = 12'h344;
  localparam csr_addr_t CSR_MCYCLE = 12'hB00;
  localparam csr_addr_t CSR_MINSTRET = 12'hB02;
  localparam csr_addr_t CSR_MHPMCOUNTER_FIRST = 12'hB03;
  localparam csr_addr_t CSR_MHPMCOUNTER_LAST = 12'hB1F;
  localparam csr_addr_t CSR_CYCLE = 12'hC00;
  localparam csr_addr_t CSR_TIME = 12'hC01;
  localparam csr_addr_t CSR_INSTRET = 12'hC02;
  localparam csr_addr_t CSR_HPMCOUNTER_FIRST = 12'hC03;
  localparam csr_addr_t CSR_HPMCOUNTER_LAST = 12'hC1F;
  localparam csr_addr_t CSR_MVENDORID = 12'hF11;
  localparam csr_addr_t CSR_MCONFIGPTR = 12'hF15;

  // mstatus bit positions
  localparam int MSTATUS_SIE = 1;
  localparam int MSTATUS_MIE = 3;
  localparam int MSTATUS_SPIE = 5;
  localparam int MSTATUS_MPIE = 7;
  localparam int MSTATUS_SPP = 8;
  localparam int MSTATUS_MPP = 11;
  localparam int MSTATUS_MPRV = 17;
  localparam int MSTATUS_SUM = 18;
  localparam int MSTATUS_MXR = 19;
  localparam int MSTATUS_TVM = 20;
  localparam int MSTATUS_TW = 21;
  localparam int MSTATUS_TSR = 22;
  localparam int MSTATUS_UXL = 32;
  localparam int MSTATUS_SXL = 34;
  localparam logic [1:0] XLEN_64 = 2'd2;

  // Interrupt bit positions in mip and mie
  localparam int IRQ_SSI = 1;
  localparam int IRQ_MSI = 3;
  localparam int IRQ_STI = 5;
  localparam int IRQ_MTI = 7;
  localparam int IRQ_SEI = 9;
  localparam int IRQ_MEI = 11;

  // Writable bits
  localparam xlen_t MEDELEG_MASK = 64'h0000_0000_0000_B3FF;
  localparam irq_bits_t MIDELEG_MASK = 12'h222;
  localparam irq_bits_t MIE_MASK = 12'hAAA;
  localparam irq_bits_t MIP_SOFT_MASK = 12'h222;
  localparam logic [COUNTER_BITS-1:0] INHIBIT_MASK = 32'h0000_0005;

  // misa: RV64 with A, C, I, M, S and U
  localparam xlen_t MISA_VALUE = 64'h8000_0000_0014_1105;

  // satp translation modes
  localparam logic [3:0] SATP_BARE = 4'd0;
  localparam logic [3:0] SATP_SV39 = 4'd8;
  localparam logic [3:0] SATP_SV48 = 4'd9;

  // Interrupt cause codes in priority order
  localparam int IRQ_PRIORITY_COUNT = 6;
  localparam int IRQ_PRIORITY[IRQ_PRIORITY_COUNT] = '{
      IRQ_MEI,
      IRQ_MSI,
      IRQ_MTI,
      IRQ_SEI,
      IRQ_SSI,
      IRQ_STI
  };

  // Architectural state
  priv_e                               priv_r;
  logic                                status_sie_r;
  logic                                status_mie_r;
  logic                                status_spie_r;
  logic                                status_mpie_r;
  logic                                status_spp_r;
  priv_e                               status_mpp_r;
  logic                                status_mprv_r;
  logic                                status_sum_r;
  logic                                status_mxr_r;
  logic                                status_tvm_r;
  logic                                status_tw_r;
  logic                                status_tsr_r;
  xlen_t                               medeleg_r;
  irq_bits_t                           mideleg_r;
  irq_bits_t                           mie_r;
  irq_bits_t                           mip_soft_r;
  xlen_t                               mtvec_r;
  xlen_t                               stvec_r;
  xlen_t                               mscratch_r;
  xlen_t                               sscratch_r;
  xlen_t                               mepc_r;
  xlen_t                               sepc_r;
  xlen_t                               mcause_r;
  xlen_t                               scause_r;
  xlen_t                               mtval_r;
  xlen_t                               stval_r;
  logic             [COUNTER_BITS-1:0] mcounteren_r;
  logic             [COUNTER_BITS-1:0] scounteren_r;
  logic             [COUNTER_BITS-1:0] mcountinhibit_r;
  logic             [             3:0] satp_mode_r;
  logic             [      ASID_W-1:0] satp_asid_r;
  logic             [  ROOT_PPN_W-1:0] satp_ppn_r;
  xlen_t                               mcycle_r;
  xlen_t                               minstret_r;
  irq_t                                irq_r;

  // Access and write in flight
  csr_req_t                            request;
  csr_resp_t                           response_nxt;
  csr_resp_t                           response_r;
  csr_write_t                          write_in;
  csr_write_t                          pending_r;
  csr_write_t                          pending_nxt;
  logic                                write_fire;
  xlen_t                               write_old_nxt;
  xlen_t                               write_old_r;
  xlen_t                               write_value;

  // Views
  xlen_t                               mstatus_value;
  xlen_t                               sstatus_value;
  irq_bits_t                           mip_value;
  xlen_t                               satp_value;

  // Events
  commit_redirect_t                    redirect_nxt;
  commit_redirect_t                    redirect_r;
  tlb_flush_t                          flush_nxt;
  tlb_flush_t                          flush_r;
  logic                                trap_to_s;
  xlen_t                               mideleg_wide;

  // Merge the cluster ports, at most one of which is active
  always_comb begin
    request  = '0;
    write_in = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (i_csr_req[c].valid) begin
        request = request | i_csr_req[c];
      end
      if (i_csr_write[c].valid) begin
        write_in = write_in | i_csr_write[c];
      end
    end
  end

  // Build the register views
  always_comb begin
    mstatus_value                 = '0;
    mstatus_value[MSTATUS_SIE]    = status_sie_r;
    mstatus_value[MSTATUS_MIE]    = status_mie_r;
    mstatus_value[MSTATUS_SPIE]   = status_spie_r;
    mstatus_value[MSTATUS_MPIE]   = status_mpie_r;
    mstatus_value[MSTATUS_SPP]    = status_spp_r;
    mstatus_value[MSTATUS_MPP+:2] = status_mpp_r;
    mstatus_value[MSTATUS_MPRV]   = status_mprv_r;
    mstatus_value[MSTATUS_SUM]    = status_sum_r;
    mstatus_value[MSTATUS_MXR]    = status_mxr_r;
    mstatus_value[MSTATUS_TVM]    = status_tvm_r;
    mstatus_value[MSTATUS_TW]     = status_tw_r;
    mstatus_value[MSTATUS_TSR]    = status_tsr_r;
    mstatus_value[MSTATUS_UXL+:2] = XLEN_64;
    mstatus_value[MSTATUS_SXL+:2] = XLEN_64;

    sstatus_value                 = '0;
    sstatus_value[MSTATUS_SIE]    = status_sie_r;
    sstatus_value[MSTATUS_SPIE]   = status_spie_r;
    sstatus_value[MSTATUS_SPP]    = status_spp_r;
    sstatus_value[MSTATUS_SUM]    = status_sum_r;
    sstatus_value[MSTATUS_MXR]    = status_mxr_r;
    sstatus_value[MSTATUS_UXL+:2] = XLEN_64;

    mip_value                     = mip_soft_r;
    mip_value[IRQ_MSI]            = irq_r.m_soft;
    mip_value[IRQ_MTI]            = irq_r.m_timer;
    mip_value[IRQ_MEI]            = irq_r.m_ext;
    mip_value[IRQ_SEI]            = mip_soft_r[IRQ_SEI] || irq_r.s_ext;

    satp_value                    = {satp_mode_r, satp_asid_r, satp_ppn_r};
  end

  // Read a CSR. Software-writable bits of mip stand alone when the value is read back for a
  // write, because the external SEI line must never be latched into them.
  function automatic xlen_t csr_value(csr_addr_t addr, logic for_write);
    irq_bits_t mip_read;
    irq_bits_t sie_read;
    irq_bits_t sip_read;
    mip_read = for_write ? mip_soft_r : mip_value;
    sie_read = mie_r & mideleg_r;
    sip_read = mip_read & mideleg_r;
    case (addr)
      CSR_SSTATUS: return sstatus_value;
      CSR_SIE: return xlen_t'(sie_read);
      CSR_STVEC: return stvec_r;
      CSR_SCOUNTEREN: return xlen_t'(scounteren_r);
      CSR_SSCRATCH: return sscratch_r;
      CSR_SEPC: return sepc_r;
      CSR_SCAUSE: return scause_r;
      CSR_STVAL: return stval_r;
      CSR_SIP: return xlen_t'(sip_read);
      CSR_SATP: return satp_value;
      CSR_MSTATUS: return mstatus_value;
      CSR_MISA: return MISA_VALUE;
      CSR_MEDELEG: return medeleg_r;
      CSR_MIDELEG: return xlen_t'(mideleg_r);
      CSR_MIE: return xlen_t'(mie_r);
      CSR_MTVEC: return mtvec_r;
      CSR_MCOUNTEREN: return xlen_t'(mcounteren_r);
      CSR_MCOUNTINHIBIT: return xlen_t'(mcountinhibit_r);
      CSR_MSCRATCH: return mscratch_r;
      CSR_MEPC: return mepc_r;
      CSR_MCAUSE: return mcause_r;
      CSR_MTVAL: return mtval_r;
      CSR_MIP: return xlen_t'(mip_read);
      CSR_MCYCLE, CSR_CYCLE: return mcycle_r;
      CSR_MINSTRET, CSR_INSTRET: return minstret_r;
      default: return '0;
    endcase
  endfunction

  function automatic logic csr_exists(csr_addr_t addr);
    case (addr) inside
      CSR_SSTATUS, CSR_SIE, CSR_STVEC, CSR_SCOUNTEREN, CSR_SENVCFG, CSR_SSCRATCH, CSR_SEPC,
          CSR_SCAUSE, CSR_STVAL, CSR_SIP, CSR_SATP, CSR_MSTATUS, CSR_MISA, CSR_MEDELEG,
          CSR_MIDELEG, CSR_MIE, CSR_MTVEC, CSR_MCOUNTEREN, CSR_MENVCFG, CSR_MCOUNTINHIBIT,
          CSR_MSCRATCH, CSR_MEPC, CSR_MCAUSE, CSR_MTVAL, CSR_MIP, CSR_MCYCLE, CSR_MINSTRET,
          CSR_CYCLE, CSR_INSTRET, [CSR_MHPMEVENT_FIRST : CSR_MHPMEVENT_LAST],
          [CSR_MHPMCOUNTER_FIRST : CSR_MHPMCOUNTER_LAST],
          [CSR_HPMCOUNTER_FIRST : CSR_HPMCOUNTER_LAST], [CSR_MVENDORID : CSR_MCONFIGPTR]:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Decide whether the hart may make this access now
  function automatic logic csr_allowed(csr_addr_t addr, logic writes);
    logic allowed;
    allowed = csr_exists(addr) && (2'(priv_r) >= addr[9:8]) && !(writes && (addr[11:10] == 2'b11));
    if ((addr == CSR_SATP) && (priv_r == PRIV_S) && status_tvm_r) begin
      allowed = 1'b0;
    end
    if (addr[11:5] == CSR_CYCLE[11:5]) begin
      if ((priv_r != PRIV_M) && !mcounteren_r[addr[4:0]]) begin
        allowed = 1'b0;
      end
      if ((priv_r == PRIV_U) && !scounteren_r[addr[4:0]]) begin
        allowed = 1'b0;
      end
    end
    if (addr == CSR_TIME) begin
      allowed = 1'b0;
    end
    return allowed;
  endfunction

  // Answer the access in the cycle after its request (RR to EX)
  always_comb begin
    response_nxt.value   = csr_value(request.addr, 1'b0);
    response_nxt.illegal = !csr_allowed(request.addr, request.writes);
  end

  // Keep the value read for the write. The set or clear starts from it rather than from the value
  // at commit, because the counters keep stepping in between.
  always_comb begin
    write_old_nxt = write_old_r;
    if (request.valid) begin
      write_old_nxt = csr_value(request.addr, 1'b1);
    end
  end

  // Hold the write operand until the access commits
  always_comb begin
    pending_nxt = pending_r;
    if (write_in.valid) begin
      pending_nxt = write_in;
    end
    if (i_flush || i_commit_csr) begin
      pending_nxt.valid = 1'b0;
    end
  end

  // Compute the written value
  assign write_fire = i_commit_csr && pending_r.valid && pending_r.writes;

  always_comb begin
    case (pending_r.op)
      OP_CSRRS, OP_CSRRSI: write_value = write_old_r | pending_r.operand;
      OP_CSRRC, OP_CSRRCI: write_value = write_old_r & ~pending_r.operand;
      default: write_value = pending_r.operand;
    endcase
  end

  // Pick the interrupt to take. Interrupts delegated to S are masked in M mode and by SIE in
  // S mode, and those kept in M only by MIE in M mode.
  logic      machine_enabled;
  logic      supervisor_enabled;
  irq_bits_t pending;
  irq_bits_t to_machine;
  irq_bits_t to_supervisor;
  irq_bits_t candidates;

  always_comb begin
    pending            = mip_value & mie_r;
    machine_enabled    = (priv_r != PRIV_M) || status_mie_r;
    supervisor_enabled = (priv_r == PRIV_U) || ((priv_r == PRIV_S) && status_sie_r);
    to_machine         = pending & ~mideleg_r & {IRQ_BITS{machine_enabled}};
    to_supervisor      = pending & mideleg_r & {IRQ_BITS{supervisor_enabled}};
    candidates         = (to_machine != '0) ? to_machine : to_supervisor;
    o_irq_valid        = candidates != '0;
    o_irq_cause        = '0;
    for (int i = IRQ_PRIORITY_COUNT - 1; i >= 0; i--) begin
      if (candidates[IRQ_PRIORITY[i]]) begin
        o_irq_cause = cause_t'(IRQ_PRIORITY[i]);
      end
    end
  end

  assign o_wfi_wake       = pending != '0;

  // Privilege rules of the system instructions
  assign o_priv           = priv_r;
  assign o_mret_illegal   = priv_r != PRIV_M;
  assign o_sret_illegal   = (priv_r == PRIV_U) || ((priv_r == PRIV_S) && status_tsr_r);
  assign o_wfi_illegal    = (priv_r == PRIV_U) || ((priv_r == PRIV_S) && status_tw_r);
  assign o_sfence_illegal = (priv_r == PRIV_U) || ((priv_r == PRIV_S) && status_tvm_r);

  // Translation context of data accesses
  always_comb begin
    o_mem_ctx.priv      = (status_mprv_r && (priv_r == PRIV_M)) ? status_mpp_r : priv_r;
    o_mem_ctx.sum       = status_sum_r;
    o_mem_ctx.mxr       = status_mxr_r;
    o_mem_ctx.satp_mode = satp_mode_r;
    o_mem_ctx.asid      = satp_asid_r;
    o_mem_ctx.root_ppn  = satp_ppn_r;
  end

  // Redirect for a trap or xRET, and the DTLB flush
  assign mideleg_wide = xlen_t'(mideleg_r);
  assign trap_to_s = (priv_r != PRIV_M) &&
      (i_trap_irq ? mideleg_wide[i_trap_cause] : medeleg_r[i_trap_cause]);

  always_comb begin
    xlen_t vector;
    vector       = trap_to_s ? stvec_r : mtvec_r;
    redirect_nxt = '0;
    if (i_trap_valid) begin
      redirect_nxt.valid = 1'b1;
      redirect_nxt.kind  = REDIRECT_TRAP;
      redirect_nxt.pc    = {vector[XLEN-1:2], 2'b00};
      if ((vector[1:0] == 2'b01) && i_trap_irq) begin
        redirect_nxt.pc = redirect_nxt.pc + xlen_t'({i_trap_cause, 2'b00});
      end
    end else if (i_commit_mret) begin
      redirect_nxt = '{valid: 1'b1, kind: REDIRECT_XRET, pc: mepc_r};
    end else if (i_commit_sret) begin
      redirect_nxt = '{valid: 1'b1, kind: REDIRECT_XRET, pc: sepc_r};
    end

    flush_nxt = '0;
    if (i_commit_sfence || (write_fire && (pending_r.addr inside {CSR_SATP, CSR_MSTATUS, CSR_SSTATUS}))) begin
      flush_nxt.valid    = 1'b1;
      flush_nxt.all_addr = 1'b1;
      flush_nxt.all_asid = 1'b1;
    end
  end

  // Update the state: a trap, an xRET or a CSR write, at most one per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      priv_r          <= PRIV_M;
      status_sie_r    <= 1'b0;
      status_mie_r    <= 1'b0;
      status_spie_r   <= 1'b0;
      status_mpie_r   <= 1'b0;
      status_spp_r    <= 1'b0;
      status_mpp_r    <= PRIV_U;
      status_mprv_r   <= 1'b0;
      status_sum_r    <= 1'b0;
      status_mxr_r    <= 1'b0;
      status_tvm_r    <= 1'b0;
      status_tw_r     <= 1'b0;
      status_tsr_r    <= 1'b0;
      medeleg_r       <= '0;
      mideleg_r       <= '0;
      mie_r           <= '0;
      mip_soft_r      <= '0;
      mtvec_r         <= '0;
      stvec_r         <= '0;
      mscratch_r      <= '0;
      sscratch_r      <= '0;
      mepc_r          <= '0;
      sepc_r          <= '0;
      mcause_r        <= '0;
      scause_r        <= '0;
      mtval_r         <= '0;
      stval_r         <= '0;
      mcounteren_r    <= '0;
      scounteren_r    <= '0;
      mcountinhibit_r <= '0;
      satp_mode_r     <= SATP_BARE;
      satp_asid_r     <= '0;
      satp_ppn_r      <= '0;
    end else if (i_trap_valid && trap_to_s) begin
      sepc_r        <= i_trap_pc;
      scause_r      <= {i_trap_irq, (XLEN - 1 - CAUSE_W)'(0), i_trap_cause};
      stval_r       <= i_trap_tval;
      status_spie_r <= status_sie_r;
      status_sie_r  <= 1'b0;
      status_spp_r  <= priv_r == PRIV_S;
      priv_r        <= PRIV_S;
    end else if (i_trap_valid) begin
      mepc_r        <= i_trap_pc;
      mcause_r      <= {i_trap_irq, (XLEN - 1 - CAUSE_W)'(0), i_trap_cause};
      mtval_r       <= i_trap_tval;
      status_mpie_r <= status_mie_r;
      status_mie_r  <= 1'b0;
      status_mpp_r  <= priv_r;
      priv_r        <= PRIV_M;
    end else if (i_commit_mret) begin
      priv_r        <= status_mpp_r;
      status_mie_r  <= status_mpie_r;
      status_mpie_r <= 1'b1;
      status_mpp_r  <= PRIV_U;
      if (status_mpp_r != PRIV_M) begin
        status_mprv_r <= 1'b0;
      end
    end else if (i_commit_sret) begin
      priv_r        <= status_spp_r ? PRIV_S : PRIV_U;
      status_sie_r  <= status_spie_r;
      status_spie_r <= 1'b1;
      status_spp_r  <= 1'b0;
      status_mprv_r <= 1'b0;
    end else if (write_fire) begin
      case (pending_r.addr)
        CSR_SSTATUS: begin
          status_sie_r  <= write_value[MSTATUS_SIE];
          status_spie_r <= write_value[MSTATUS_SPIE];
          status_spp_r  <= write_value[MSTATUS_SPP];
          status_sum_r  <= write_value[MSTATUS_SUM];
          status_mxr_r  <= write_value[MSTATUS_MXR];
        end
        CSR_MSTATUS: begin
          status_sie_r  <= write_value[MSTATUS_SIE];
          status_mie_r  <= write_value[MSTATUS_MIE];
          status_spie_r <= write_value[MSTATUS_SPIE];
          status_mpie_r <= write_value[MSTATUS_MPIE];
          status_spp_r  <= write_value[MSTATUS_SPP];
          status_mprv_r <= write_value[MSTATUS_MPRV];
          status_sum_r  <= write_value[MSTATUS_SUM];
          status_mxr_r  <= write_value[MSTATUS_MXR];
          status_tvm_r  <= write_value[MSTATUS_TVM];
          status_tw_r   <= write_value[MSTATUS_TW];
          status_tsr_r  <= write_value[MSTATUS_TSR];
          if (write_value[MSTATUS_MPP+:2] != 2'b10) begin
            status_mpp_r <= priv_e'(write_value[MSTATUS_MPP+:2]);
          end
        end
        CSR_SIE: mie_r <= (mie_r & ~mideleg_r) | (write_value[IRQ_BITS-1:0] & mideleg_r);
        CSR_MIE: mie_r <= write_value[IRQ_BITS-1:0] & MIE_MASK;
        CSR_SIP: begin
          if (mideleg_r[IRQ_SSI]) begin
            mip_soft_r[IRQ_SSI] <= write_value[IRQ_SSI];
          end
        end
        CSR_MIP: mip_soft_r <= write_value[IRQ_BITS-1:0] & MIP_SOFT_MASK;
        CSR_MEDELEG: medeleg_r <= write_value & MEDELEG_MASK;
        CSR_MIDELEG: mideleg_r <= write_value[IRQ_BITS-1:0] & MIDELEG_MASK;
        CSR_STVEC: stvec_r <= write_value & ~xlen_t'(2);
        CSR_MTVEC: mtvec_r <= write_value & ~xlen_t'(2);
        CSR_SSCRATCH: sscratch_r <= write_value;
        CSR_MSCRATCH: mscratch_r <= write_value;
        CSR_SEPC: sepc_r <= write_value & ~xlen_t'(1);
        CSR_MEPC: mepc_r <= write_value & ~xlen_t'(1);
        CSR_SCAUSE: scause_r <= write_value;
        CSR_MCAUSE: mcause_r <= write_value;
        CSR_STVAL: stval_r <= write_value;
        CSR_MTVAL: mtval_r <= write_value;
        CSR_SCOUNTEREN: scounteren_r <= write_value[COUNTER_BITS-1:0];
        CSR_MCOUNTEREN: mcounteren_r <= write_value[COUNTER_BITS-1:0];
        CSR_MCOUNTINHIBIT: mcountinhibit_r <= write_value[COUNTER_BITS-1:0] & INHIBIT_MASK;
        CSR_SATP: begin
          if (write_value[XLEN-1-:4] inside {SATP_BARE, SATP_SV39, SATP_SV48}) begin
            {satp_mode_r, satp_asid_r, satp_ppn_r} <= write_value;
          end
        end
        default: ;
      endcase
    end
  end

  // Count cycles and retired instructions. A write to a counter replaces that cycle's step, and a
  // write to mcountinhibit applies from the next instruction.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mcycle_r   <= '0;
      minstret_r <= '0;
    end else begin
      if (write_fire && (pending_r.addr == CSR_MCYCLE)) begin
        mcycle_r <= write_value;
      end else if (!mcountinhibit_r[0]) begin
        mcycle_r <= mcycle_r + 1'b1;
      end
      if (write_fire && (pending_r.addr == CSR_MINSTRET)) begin
        minstret_r <= write_value;
      end else if (!mcountinhibit_r[2]) begin
        minstret_r <= minstret_r + xlen_t'(i_retired);
      end
    end
  end

  // Pipeline registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_r       <= '0;
      response_r  <= '0;
      pending_r   <= '0;
      write_old_r <= '0;
      redirect_r  <= '0;
      flush_r     <= '0;
    end else begin
      irq_r       <= i_irq;
      response_r  <= response_nxt;
      pending_r   <= pending_nxt;
      write_old_r <= write_old_nxt;
      redirect_r  <= redirect_nxt;
      flush_r     <= flush_nxt;
    end
  end

  assign o_csr_resp      = response_r;
  assign o_trap_redirect = redirect_r;
  assign o_tlb_flush     = flush_r;

  // Checks
  logic [NUM_CLUSTERS-1:0] request_valid;
  logic [NUM_CLUSTERS-1:0] write_valid;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      request_valid[c] = i_csr_req[c].valid;
      write_valid[c]   = i_csr_write[c].valid;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(request_valid))
  else $error("fl_csr: CSR requests from more than one cluster");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_valid))
  else $error("fl_csr: CSR writes from more than one cluster");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {i_trap_valid, i_commit_mret, i_commit_sret, write_fire}
  ))
  else $error("fl_csr: trap, xRET and CSR write in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !(write_in.valid && pending_r.valid))
  else $error("fl_csr: second CSR write while one waits for commit");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(request.valid && (write_in.valid || pending_r.valid)))
  else $error("fl_csr: CSR read while a write waits for commit");

  assert property (@(posedge clk) disable iff (!rst_n) priv_r != priv_e'(2'b10))
  else $error("fl_csr: reserved privilege level");

  assert property (@(posedge clk) disable iff (!rst_n) !(o_irq_valid && !o_wfi_wake))
  else $error("fl_csr: interrupt to take that does not wake WFI");

endmodule
