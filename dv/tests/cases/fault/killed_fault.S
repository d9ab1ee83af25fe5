# Faults of killed wrong-path accesses
# The DTLB answers every lookup of fault_page with a page fault. Each round
# mispredicts a branch that waits for two divides, and its wrong path makes a
# faulting access early, so the access completes with its fault before the
# kill. The correct path then faults a few instructions further on, at a
# younger position than the killed access, and must trap with its own cause
# and address. The program starts from reset in M mode and exits with a0 = 0,
# or with the number of the first failed check. The handler records cause,
# epc and tval in s2, s3 and s4, counts traps in s6, and resumes two
# instructions past the trap.
  .option norvc

#include "../trap.inc"

  # Wrong-path load, then a correct-path store that faults
  .macro load_then_store n
  li    t0, 81
  divu  t0, t0, s8
  divu  t0, t0, s8
mp_load_\n:
  bnez  t0, 1f
  ld    t2, 8*\n(a2)
  addi  t3, t3, 1
1:
  addi  t4, t4, 1
  addi  t5, t5, 1
  addi  a1, a2, 8*\n+256
  trap_site store_\n, sd s7, 8*\n+256(a2)
  expect_trap store_\n, 15
  .endm

  # Wrong-path store, then a correct-path load that faults
  .macro store_then_load n
  li    t0, 81
  divu  t0, t0, s8
  divu  t0, t0, s8
mp_store_\n:
  bnez  t0, 1f
  sd    s7, 8*\n+512(a2)
  addi  t3, t3, 1
1:
  addi  t4, t4, 1
  addi  t5, t5, 1
  addi  a1, a2, 8*\n+768
  trap_site load_\n, ld t2, 8*\n+768(a2)
  expect_trap load_\n, 13
  .endm

  .text
  .globl _start
_start:
  li    s2, 0
  li    s6, 0
  li    s9, 0
  li    s11, 0
  li    t3, 0
  li    t4, 0
  li    t5, 0
  la    t0, mhandler
  csrw  mtvec, t0
  la    a2, fault_page
  li    s7, 0x1122334455667788
  li    s8, 3

  # Twelve rounds of each kind
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11
  load_then_store \n
  store_then_load \n
  .endr

  # No wrong-path access counted, and every round trapped once
  expect t3, 0
  expect t4, 24
  expect s6, 24
  expect s9, 0

  exit_and_fail

  skip_handler 0, skip=8, count=1

  .data
  .balign 4096
fault_page:
  .fill 512, 8, 0
after_page:
  .fill 512, 8, 0
