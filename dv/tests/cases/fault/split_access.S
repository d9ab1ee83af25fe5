# Split loads at the edges of a page whose accesses fail
# The cache answers every access to err_page with an error. A misaligned
# load is split into two accesses, and the load access fault reports the
# first byte of the part that failed: the load's own address when the first
# part fails, and the page's first byte when only the second part does. The
# program starts from reset in M mode and exits with a0 = 0, or with the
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
  set_vectors mhandler
  la    a2, err_page
  li    t0, 4096
  add   a3, a2, t0

  # Split loads that leave the page fault on their first part
  addi  a1, a3, -2
  trap_site leave_w, lw t2, -2(a3)
  expect_trap leave_w, 5
  addi  a1, a3, -5
  trap_site leave_d, ld t2, -5(a3)
  expect_trap leave_d, 5

  # A split load inside the page faults on its first part as well
  addi  a1, a2, 7
  trap_site inside_h, lh t2, 7(a2)
  expect_trap inside_h, 5

  # Split loads that enter the page fault on their second part only
  mv    a1, a2
  trap_site enter_d, ld t2, -4(a2)
  expect_trap enter_d, 5
  trap_site enter_h, lhu t2, -1(a2)
  expect_trap enter_h, 5
  trap_site enter_w, lwu t2, -3(a2)
  expect_trap enter_w, 5

  # Loads next to the page do not fault
  ld    t2, -8(a2)
  expect t2, 0
  ld    t2, 0(a3)
  expect t2, 0
  expect s6, 6
  expect s9, 0

  exit_and_fail

  skip_handler 0, skip=8, count=1

  # The pages around the error page are good memory
  .data
  .balign 4096
before_page:
  .fill 512, 8, 0
err_page:
  .fill 512, 8, 0
after_page:
  .fill 512, 8, 0
