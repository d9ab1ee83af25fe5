# Page faults of split accesses
# The DTLB answers every lookup of fault_page with a page fault. A split
# access that only enters the page faults on its second part and reports the
# page's first byte, and one that starts in the page reports its own address.
# The program starts from reset in M mode and exits with a0 = 0, or with the
# number of the first failed check. The handler records cause, epc and tval
# in s2, s3 and s4, counts traps in s6, and resumes two instructions past the
# trap, so the instruction after a trap site must never execute.
  .option norvc

#include "../trap.inc"

  .text
  .globl _start
_start:
  li    s2, 0
  li    s6, 0
  li    s9, 0
  li    s11, 0
  la    t0, mhandler
  csrw  mtvec, t0
  la    a2, fault_page
  li    t0, 4096
  add   a3, a2, t0
  li    s7, 0x1122334455667788

  # Split loads of every size that enter the page fault on their second part
  mv    a1, a2
  trap_site enter_h, lh t2, -1(a2)
  expect_trap enter_h, 13
  trap_site enter_hu, lhu t2, -1(a2)
  expect_trap enter_hu, 13
  trap_site enter_w, lw t2, -3(a2)
  expect_trap enter_w, 13
  trap_site enter_wu, lwu t2, -2(a2)
  expect_trap enter_wu, 13
  trap_site enter_d1, ld t2, -1(a2)
  expect_trap enter_d1, 13
  trap_site enter_d7, ld t2, -7(a2)
  expect_trap enter_d7, 13

  # The same behind aligned loads of the doubleword before the page
  ld    t3, -8(a2)
  ld    t4, -16(a2)
  trap_site enter_d4, ld t2, -4(a2)
  expect_trap enter_d4, 13
  ld    t5, -8(a2)
  expect t3, 0x0807060504030201
  expect t4, 0x1817161514131211
  expect t5, 0x0807060504030201

  # Loads that fault on their first part report their own address
  addi  a1, a3, -1
  trap_site leave_h, lh t2, -1(a3)
  expect_trap leave_h, 13
  addi  a1, a3, -6
  trap_site leave_d, ld t2, -6(a3)
  expect_trap leave_d, 13
  addi  a1, a2, 13
  trap_site inside_w, lw t2, 13(a2)
  expect_trap inside_w, 13
  addi  a1, a2, 64
  trap_site aligned_d, ld t2, 64(a2)
  expect_trap aligned_d, 13

  # A split store that enters the page faults and writes neither part
  mv    a1, a2
  trap_site store_enter, sd s7, -3(a2)
  expect_trap store_enter, 15
  ld    t2, -8(a2)
  expect t2, 0x0807060504030201

  # Loads on a mispredicted path never trap
  li    t0, 9
  li    t1, 3
  divu  t0, t0, t1
mp_wrong:
  bnez  t0, 1f
  ld    t2, 0(a2)
  lw    t2, -2(a2)
1:

  # Loads next to the page do not fault
  ld    t2, 0(a3)
  expect t2, 0x2827262524232221
  lw    t2, -4(a2)
  expect t2, 0x08070605
  expect s6, 12
  expect s9, 0

  exit_and_fail

  skip_handler 0, skip=8, count=1

  .data
  .balign 4096
before_page:
  .fill 510, 8, 0
  .dword 0x1817161514131211
  .dword 0x0807060504030201
fault_page:
  .fill 512, 8, 0
after_page:
  .dword 0x2827262524232221
  .fill 511, 8, 0
