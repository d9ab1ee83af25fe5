# Misaligned atomics trap, misaligned loads and stores do not
# The program starts from reset in M mode and exits with a0 = 0, or with the
# number of the first failed check. The handlers record cause, epc and tval in
# s2, s3 and s4, set s5 to 1 in S and 0 in M, and resume after the trapping
# instruction.
  .option norvc

#include "trap.inc"

  .text
  .globl _start
_start:
  li    s2, 0
  li    s11, 0
  set_vectors mhandler, shandler
  la    a0, data
  li    t1, 0x1122334455667788
  sd    t1, 0(a0)
  li    t1, 0x99aabbccddeeff00
  sd    t1, 8(a0)

  # Misaligned loads and stores are split, not trapped
  ld    t2, 3(a0)
  expect t2, 0xeeff001122334455
  expect s2, 0
  li    t1, 0x0102030405060708
  sd    t1, 5(a0)
  ld    t2, 0(a0)
  expect t2, 0x0607084455667788
  ld    t2, 8(a0)
  expect t2, 0x99aabb0102030405
  lhu   t2, 7(a0)
  expect t2, 0x0506
  expect s2, 0

  # LR is a load for the misaligned cause, SC and AMOs are stores
  addi  a1, a0, 2
m_lr_w:
  lr.w  t2, (a1)
  expect_trap m_lr_w, 4, 0
  addi  a1, a0, 4
m_lr_d:
  lr.d  t2, (a1)
  expect_trap m_lr_d, 4, 0
  addi  a1, a0, 1
m_sc_w:
  sc.w  t2, t1, (a1)
  expect_trap m_sc_w, 6, 0
  addi  a1, a0, 4
m_sc_d:
  sc.d  t2, t1, (a1)
  expect_trap m_sc_d, 6, 0
  addi  a1, a0, 6
m_amoadd_w:
  amoadd.w t2, t1, (a1)
  expect_trap m_amoadd_w, 6, 0
  addi  a1, a0, 12
m_amoswap_d:
  amoswap.d t2, t1, (a1)
  expect_trap m_amoswap_d, 6, 0

  # Memory is untouched by the trapped accesses
  ld    t2, 8(a0)
  expect t2, 0x99aabb0102030405

  # Delegated from U, both causes reach S
  li    t0, 0x50
  csrw  medeleg, t0
  enter_mode 0
  addi  a1, a0, 2
u_lr_w:
  lr.w  t2, (a1)
  expect_trap u_lr_w, 4, 1
  addi  a1, a0, 3
u_amoor_w:
  amoor.w t2, t1, (a1)
  expect_trap u_amoor_w, 6, 1

  exit_and_fail

  skip_handler 0, skip=4, mark=1

  skip_handler 1, skip=4, mark=1

  .data
  .balign 16
data:
  .dword 0, 0, 0, 0
