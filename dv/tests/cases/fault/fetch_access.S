# Instruction access faults, taken in M mode and, delegated, in S mode
# The front end answers the fetch at fetch_fault_site with an access fault.
# The program starts from reset in M mode and exits with a0 = 0, or with the
# number of the first failed check. The handlers record cause, epc and tval
# in s2, s3 and s4, set s5 to 1 in S and 0 in M, count traps in s6, and
# resume two instructions past the trap, so the instruction after a trap
# site must never execute.
  .option norvc

#include "../trap.inc"

  .equ ROUNDS, 12

  # The last trap was a fetch access fault at the site, taken at the level
  .macro expect_fetch_trap level
  addi  s11, s11, 1
  li    t6, 1
  bne   s2, t6, fail
  la    t6, fetch_fault_site
  bne   s3, t6, fail
  bne   s4, t6, fail
  li    t6, \level
  bne   s5, t6, fail
  li    s2, 0
  .endm

  .text
  .globl _start
_start:
  li    s2, 0
  li    s6, 0
  li    s8, 0
  li    s9, 0
  li    s11, 0
  set_vectors mhandler, shandler

  # Fault in M mode, through a call and a return on every round
  li    s7, ROUNDS
1:
  jal   ra, fault_routine
  expect_fetch_trap 0
  addi  s7, s7, -1
  bnez  s7, 1b
  expect s6, ROUNDS
  expect s8, ROUNDS

  # Delegate the cause and fault in U mode
  li    t0, 0x2
  csrw  medeleg, t0
  enter_mode 0
  li    s7, ROUNDS
2:
  jal   ra, fault_routine
  expect_fetch_trap 1
  addi  s7, s7, -1
  bnez  s7, 2b
  expect s6, 2 * ROUNDS
  expect s8, 2 * ROUNDS
  expect s9, 0

  exit_and_fail

  # The word at the site is never executed, and neither is the one after it
  .balign 4
fault_routine:
  addi  s8, s8, 1
fetch_fault_site:
  addi  s9, s9, 1
  addi  s9, s9, 1
  ret

  skip_handler 0, skip=8, mark=1, count=1

  skip_handler 1, skip=8, mark=1, count=1
