# Causes of data faults from the DTLB and the cache, alone and together
# The cache answers every access to err_page with an error, and the DTLB
# answers every lookup of fault_page with a page fault and of access_page with
# an access fault. A page of good memory lies before each of them. The
# program starts from reset in M mode and exits with a0 = 0, or with the
# number of the first failed check. The handler appends cause, epc and tval
# to a log at s7, counts traps in s6 and resumes two instructions past the
# trap (the exit call's trap excepted), so the instruction after a trap site must never execute. Each check
# takes the next log record at s10 and compares its tval with a1.
  .option norvc

#include "../trap.inc"

  # Take the next log record, which must be the trap at the label with the
  # cause and the address in a1
  .macro logged label, cause
  addi  s11, s11, 1
  ld    t6, 0(s10)
  li    t5, \cause
  bne   t6, t5, fail
  ld    t6, 8(s10)
  la    t5, \label
  bne   t6, t5, fail
  ld    t6, 16(s10)
  bne   t6, a1, fail
  addi  s10, s10, 24
  .endm

  # Every trap of a section was checked, and none is left over
  .macro log_done
  addi  s11, s11, 1
  bne   s7, s10, fail
  la    s7, trap_log
  la    s10, trap_log
  .endm

  # Every access of one faulting page, with the load and store causes
  .macro page_cases tag, base, load_cause, store_cause, stores
  addi  a1, \base, 0
  trap_site \tag\()_ld, ld t2, 0(\base)
  logged \tag\()_ld, \load_cause
  addi  a1, \base, 9
  trap_site \tag\()_lb, lb t2, 9(\base)
  logged \tag\()_lb, \load_cause
  addi  a1, \base, 18
  trap_site \tag\()_lhu, lhu t2, 18(\base)
  logged \tag\()_lhu, \load_cause
  addi  a1, \base, 36
  trap_site \tag\()_lw, lw t2, 36(\base)
  logged \tag\()_lw, \load_cause
  addi  a1, \base, 44
  trap_site \tag\()_lwu, lwu t2, 44(\base)
  logged \tag\()_lwu, \load_cause
  addi  a1, \base, 61
  trap_site \tag\()_inside, ld t2, 61(\base)
  logged \tag\()_inside, \load_cause

  # Split loads that enter the page report its first byte
  mv    a1, \base
  trap_site \tag\()_enter_d, ld t2, -4(\base)
  logged \tag\()_enter_d, \load_cause
  trap_site \tag\()_enter_h, lh t2, -1(\base)
  logged \tag\()_enter_h, \load_cause

  # A split load that leaves the page reports its own address
  li    t3, 4093
  add   a1, \base, t3
  trap_site \tag\()_leave, ld t2, 0(a1)
  logged \tag\()_leave, \load_cause

  # LR is a load for the cause, AMO and SC are stores
  addi  a1, \base, 128
  trap_site \tag\()_lr_d, lr.d t2, (a1)
  logged \tag\()_lr_d, \load_cause
  trap_site \tag\()_lr_w, lr.w t2, (a1)
  logged \tag\()_lr_w, \load_cause
  trap_site \tag\()_amoadd_w, amoadd.w t2, t1, (a1)
  logged \tag\()_amoadd_w, \store_cause
  trap_site \tag\()_amoswap_d, amoswap.d t2, t1, (a1)
  logged \tag\()_amoswap_d, \store_cause
  lr.d  t3, (a0)
  trap_site \tag\()_sc_d, sc.d t2, t1, (a1)
  logged \tag\()_sc_d, \store_cause

  # A misaligned LR, AMO or SC traps as misaligned ahead of the page's fault
  addi  a1, \base, 130
  trap_site \tag\()_lr_mis, lr.w t2, (a1)
  logged \tag\()_lr_mis, 4
  trap_site \tag\()_amo_mis, amoadd.w t2, t1, (a1)
  logged \tag\()_amo_mis, 6
  addi  a1, \base, 140
  trap_site \tag\()_sc_mis, sc.d t2, t1, (a1)
  logged \tag\()_sc_mis, 6

  # Stores trap before they commit
  .if \stores
  addi  a1, \base, 256
  trap_site \tag\()_sd, sd t1, 256(\base)
  logged \tag\()_sd, \store_cause
  addi  a1, \base, 267
  trap_site \tag\()_sb, sb t1, 267(\base)
  logged \tag\()_sb, \store_cause
  mv    a1, \base
  trap_site \tag\()_enter_sd, sd t1, -2(\base)
  logged \tag\()_enter_sd, \store_cause
  li    t3, 4094
  add   a1, \base, t3
  trap_site \tag\()_leave_sw, sw t1, 0(a1)
  logged \tag\()_leave_sw, \store_cause
  .endif
  log_done
  .endm

  # Four independent loads in one group, a good one and one of each faulting
  # page in the order given. Each faults in the cycles of the others. The
  # oldest fault traps first, and the younger ones trap again in turn after
  # the handler resumes.
  .macro group tag, n, first, second, third
  ld    t4, 8*\n+512(a0)
  trap_site \tag\()_\n\()_1, \first
  trap_site \tag\()_\n\()_2, \second
  trap_site \tag\()_\n\()_3, \third
  add   s8, s8, t4
  .endm

  # Wrong-path loads of the three pages behind a branch that waits for two
  # divides, then good loads in the entries that the kill left and faulting
  # loads of each kind, whose causes must not come from the killed loads
  .macro kill_round n
  li    t0, 81
  divu  t0, t0, s5
  divu  t0, t0, s5
mp_kill_\n:
  bnez  t0, 1f
  ld    t2, 8*\n+1024(a3)
  ld    t3, 8*\n+1024(a2)
  lw    t4, 8*\n+1036(a2)
  ld    t2, 8*\n+1024(a4)
  lhu   t3, 8*\n+1031(a2)
  addi  s9, s9, 1
1:
  ld    t2, 8*\n+1024(a0)
  ld    t3, 8*\n+1032(a0)
  trap_site kill_access_\n, ld t4, 8*\n+1536(a4)
  trap_site kill_fault_\n, lw t4, 8*\n+1540(a3)
  trap_site kill_error_\n, lhu t4, 8*\n+1538(a2)
  add   s8, s8, t2
  add   s8, s8, t3
  addi  a1, a4, 8*\n+1536
  logged kill_access_\n, 5
  addi  a1, a3, 8*\n+1540
  logged kill_fault_\n, 13
  addi  a1, a2, 8*\n+1538
  logged kill_error_\n, 5
  .endm

  .text
  .globl _start
_start:
  li    s6, 0
  li    s8, 0
  li    s9, 0
  li    s11, 0
  li    s5, 3
  la    s7, trap_log
  la    s10, trap_log
  la    t0, mhandler
  csrw  mtvec, t0
  la    a0, ok_page
  la    a2, err_page
  la    a3, fault_page
  la    a4, access_page
  li    t1, 0x0123456789abcdef

  # Each page alone
  page_cases error, a2, 5, 7, 0
  page_cases page, a3, 13, 15, 1
  page_cases access, a4, 5, 7, 1

  # The stores that trapped wrote nothing, also in the page before
  ld    t2, -8(a3)
  expect t2, 0
  ld    t2, -8(a4)
  expect t2, 0

  # Faults of all three kinds in one group, each kind first in turn
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7
  group error_first, \n, "ld t2, 8*\n+512(a2)", "lw t3, 8*\n+516(a3)", "lhu t6, 8*\n+514(a4)"
  group page_first, \n, "ld t2, 8*\n+512(a3)", "lw t3, 8*\n+516(a4)", "lhu t6, 8*\n+514(a2)"
  group access_first, \n, "ld t2, 8*\n+512(a4)", "lw t3, 8*\n+516(a2)", "lhu t6, 8*\n+514(a3)"
  .endr
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7
  addi  a1, a2, 8*\n+512
  logged error_first_\n\()_1, 5
  addi  a1, a3, 8*\n+516
  logged error_first_\n\()_2, 13
  addi  a1, a4, 8*\n+514
  logged error_first_\n\()_3, 5
  addi  a1, a3, 8*\n+512
  logged page_first_\n\()_1, 13
  addi  a1, a4, 8*\n+516
  logged page_first_\n\()_2, 5
  addi  a1, a2, 8*\n+514
  logged page_first_\n\()_3, 5
  addi  a1, a4, 8*\n+512
  logged access_first_\n\()_1, 5
  addi  a1, a2, 8*\n+516
  logged access_first_\n\()_2, 5
  addi  a1, a3, 8*\n+514
  logged access_first_\n\()_3, 13
  .endr
  log_done

  # Split loads that enter the error page and the page-fault page together
  .irp n, 1, 2, 3, 4, 5, 6, 7
  trap_site split_pair_\n\()_1, ld t2, -\n(a2)
  trap_site split_pair_\n\()_2, ld t3, -\n(a3)
  .endr
  .irp n, 1, 2, 3, 4, 5, 6, 7
  mv    a1, a2
  logged split_pair_\n\()_1, 5
  mv    a1, a3
  logged split_pair_\n\()_2, 13
  .endr
  log_done

  # Faults in the entries of killed faulting loads
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  kill_round \n
  .endr
  log_done

  # No instruction after a trap site ran, and nothing on a wrong path
  expect s9, 0
  li    t6, 193
  addi  s11, s11, 1
  bne   s6, t6, fail

  exit_and_fail

  # Append cause, epc and tval to the log and resume two instructions on
  .balign 4
mhandler:
  csrr  t5, mcause
  li    t6, 11
  beq   t5, t6, exit_spin
  sd    t5, 0(s7)
  csrr  t5, mepc
  sd    t5, 8(s7)
  csrr  t5, mtval
  sd    t5, 16(s7)
  addi  s7, s7, 24
  addi  s6, s6, 1
  csrr  t5, mepc
  addi  t5, t5, 8
  csrw  mepc, t5
  mret

  # The exit call ends the run, so its trap writes no log record
exit_spin:
  j     exit_spin

  .data
  .balign 4096
trap_log:
  .fill 1024, 8, 0
ok_page:
  .fill 512, 8, 0
err_page:
  .fill 512, 8, 0
  .fill 512, 8, 0
fault_page:
  .fill 512, 8, 0
  .fill 512, 8, 0
access_page:
  .fill 512, 8, 0
  .fill 512, 8, 0
