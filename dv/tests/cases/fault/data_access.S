# Load and store access faults from cache error responses
# The cache answers every access to err_page with an error. Loads and LR
# take a load access fault (cause 5), AMO and SC a store access fault
# (cause 7), and a plain store commits before its error arrives, so the error
# is dropped and nothing traps. The program starts from reset in M mode and
# exits with a0 = 0, or with the number of the first failed check. The
# handlers record cause, epc and tval in s2, s3 and s4, set s5 to 1 in S and
# 0 in M, count traps in s6, and resume two instructions past the trap, so
# the instruction after a trap site must never execute.
  .option norvc

#include "../trap.inc"

  # Stores to the error page, none of which may trap
  .macro error_stores base, count
  li    t3, \count
  mv    t4, \base
1:
  sd    t3, 0(t4)
  sw    t3, 8(t4)
  sh    t3, 12(t4)
  sb    t3, 15(t4)
  addi  t4, t4, 16
  addi  t3, t3, -1
  bnez  t3, 1b
  .endm

  .text
  .globl _start
_start:
  li    s2, 0
  li    s6, 0
  li    s9, 0
  li    s11, 0
  set_vectors mhandler, shandler
  la    a0, ok_page
  la    a2, err_page
  li    t1, 0x0123456789abcdef
  sd    t1, -8(a2)

  # Loads of every size fault with their own address
  mv    a1, a2
  trap_site m_ld, ld t2, 0(a2)
  expect_trap m_ld, 5, 0
  addi  a1, a2, 9
  trap_site m_lb, lb t2, 9(a2)
  expect_trap m_lb, 5, 0
  addi  a1, a2, 18
  trap_site m_lhu, lhu t2, 18(a2)
  expect_trap m_lhu, 5, 0
  addi  a1, a2, 36
  trap_site m_lw, lw t2, 36(a2)
  expect_trap m_lw, 5, 0
  addi  a1, a2, 44
  trap_site m_lwu, lwu t2, 44(a2)
  expect_trap m_lwu, 5, 0

  # A good load between faulting ones
  ld    t2, -8(a2)
  expect t2, 0x0123456789abcdef
  addi  a1, a2, 64
  trap_site m_ld_after, ld t2, 64(a2)
  expect_trap m_ld_after, 5, 0

  # LR is a load for the cause, AMO and SC are stores, and rd keeps its value
  li    t2, 77
  addi  a1, a2, 128
  trap_site m_lr_d, lr.d t2, (a1)
  expect_trap m_lr_d, 5, 0
  trap_site m_lr_w, lr.w t2, (a1)
  expect_trap m_lr_w, 5, 0
  trap_site m_amoadd_w, amoadd.w t2, t1, (a1)
  expect_trap m_amoadd_w, 7, 0
  trap_site m_amoswap_d, amoswap.d t2, t1, (a1)
  expect_trap m_amoswap_d, 7, 0
  trap_site m_amomaxu_d, amomaxu.d t2, t1, (a1)
  expect_trap m_amomaxu_d, 7, 0
  lr.d  t3, (a0)
  trap_site m_sc_d, sc.d t2, t1, (a1)
  expect_trap m_sc_d, 7, 0
  expect t2, 77

  # An AMO on good memory still works after the faults. The FENCE keeps the
  # load from running ahead of the AMO, because a replayed load would let the
  # branch on its value redirect fetch on a value that never commits, which
  # the front-end model does not allow on the correct path.
  addi  a1, a0, 256
  li    t3, 5
  sd    t3, 0(a1)
  li    t3, 3
  amoadd.d t2, t3, (a1)
  expect t2, 5
  fence
  ld    t2, 0(a1)
  expect t2, 8

  # Stores to the error page, more than the store queue holds, then a fence
  li    t0, 2048
  add   t5, a2, t0
  error_stores t5, 64
  fence
  expect s6, 12

  # Loads on a path that is always mispredicted reach the error page and must not trap
  li    t3, 1
  li    s10, 0
mp_skip_errors:
  bnez  t3, 2f
  ld    t2, 256(a2)
  lw    t2, 264(a2)
  addi  s10, s10, 1
2:
  expect s10, 0
  expect s6, 12

  # Delegate both causes and fault in U mode
  li    t0, 0xa0
  csrw  medeleg, t0
  enter_mode 0
  addi  a1, a2, 320
  trap_site u_lh, lh t2, 320(a2)
  expect_trap u_lh, 5, 1
  addi  a1, a2, 328
  trap_site u_amoor_d, amoor.d t2, t1, (a1)
  expect_trap u_amoor_d, 7, 1
  li    t0, 3072
  add   t5, a2, t0
  error_stores t5, 16
  fence
  expect s6, 14
  expect s9, 0

  exit_and_fail

  skip_handler 0, skip=8, mark=1, count=1

  skip_handler 1, skip=8, mark=1, count=1

  # The page before the error page is good memory
  .data
  .balign 4096
ok_page:
  .fill 512, 8, 0
err_page:
  .fill 512, 8, 0
