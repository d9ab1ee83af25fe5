# CSR writes replaced by an interrupt
  .option norvc

#include "trap.inc"

  .equ SSIP, 0x002
  .equ STIP, 0x020
  .equ WRITTEN, 0x222
  .equ INSTRET_BIT, 40
  .equ CYCLE_BIT, 41

  # At the access with the label, the handler must have seen the written
  # bits of mip and the two counter bits as given. Mark the access in s7.
  .macro expect_before index, label, soft, instret, cycle
  la    t6, \label
  bne   s3, t6, 1f
  ori   s7, s7, 1 << \index
  addi  s11, s11, 1
  li    t6, WRITTEN
  and   t5, s8, t6
  li    t6, \soft
  bne   t5, t6, fail
  addi  s11, s11, 1
  srli  t5, s10, INSTRET_BIT
  andi  t5, t5, 1
  li    t6, \instret
  bne   t5, t6, fail
  addi  s11, s11, 1
  srli  t5, s6, CYCLE_BIT
  andi  t5, t5, 1
  li    t6, \cycle
  bne   t5, t6, fail
1:
  .endm

  # Fail unless the written bits of mip in the register are as given
  .macro expect_soft reg, soft
  li    t6, WRITTEN
  and   t5, \reg, t6
  expect t5, \soft
  .endm

  # Fail unless the bit of the register is as given
  .macro expect_bit reg, bit, value
  srli  t5, \reg, \bit
  andi  t5, t5, 1
  expect t5, \value
  .endm

  # One round: the interrupt rises after the delay while the accesses run.
  # The doorbell sits ahead of the first or the fifth access. The accesses
  # move SSIP and STIP of mip, bit 40 of minstret and bit 41 of mcycle.
  .macro round delay, ring
  csrw  mip, zero
  li    t0, 0x1000
  csrw  minstret, t0
  li    t0, 0x2000
  csrw  mcycle, t0
  li    t1, SSIP
  li    t2, 1 << INSTRET_BIT
  li    t3, 1 << CYCLE_BIT
  li    t4, STIP
  li    s3, 0
  addi  s9, s9, 1
  .if \ring == 1
  raise LINE_MTI, \delay
  .endif
r\ring\()_\delay\()_1:
  csrrs a0, mip, t1
r\ring\()_\delay\()_2:
  csrrs a1, minstret, t2
r\ring\()_\delay\()_3:
  csrrw a2, mcycle, t3
r\ring\()_\delay\()_4:
  csrrc a3, mip, t1
  .if \ring == 5
  raise LINE_MTI, \delay
  .endif
r\ring\()_\delay\()_5:
  csrrsi a4, mip, SSIP
r\ring\()_\delay\()_6:
  csrrc a5, minstret, t2
r\ring\()_\delay\()_7:
  csrrc a6, mcycle, t3
r\ring\()_\delay\()_8:
  csrrw s0, mip, t4
r\ring\()_\delay\()_9:
  csrrs s1, mip, t1
r\ring\()_\delay\()_10:
  csrrwi s2, mip, 0

  # Wait for the handler, failing after a bound
  li    t0, 4000
r\ring\()_\delay\()_wait:
  beq   s4, s9, r\ring\()_\delay\()_taken
  addi  t0, t0, -1
  bnez  t0, r\ring\()_\delay\()_wait
  j     fail
r\ring\()_\delay\()_taken:

  # Check the values read, whether or not the interrupt came first
  expect_soft a0, 0
  expect_bit a1, INSTRET_BIT, 0
  expect_bit a2, CYCLE_BIT, 0
  expect_soft a3, SSIP
  expect_soft a4, 0
  expect_bit a5, INSTRET_BIT, 1
  expect_bit a6, CYCLE_BIT, 1
  expect_soft s0, SSIP
  expect_soft s1, STIP
  expect_soft s2, STIP | SSIP

  # Check the state that the handler saw at the replaced access
  expect_before 0, r\ring\()_\delay\()_1, 0, 0, 0
  expect_before 1, r\ring\()_\delay\()_2, SSIP, 0, 0
  expect_before 2, r\ring\()_\delay\()_3, SSIP, 1, 0
  expect_before 3, r\ring\()_\delay\()_4, SSIP, 1, 1
  expect_before 4, r\ring\()_\delay\()_5, 0, 1, 1
  expect_before 5, r\ring\()_\delay\()_6, SSIP, 1, 1
  expect_before 6, r\ring\()_\delay\()_7, SSIP, 0, 1
  expect_before 7, r\ring\()_\delay\()_8, SSIP, 0, 0
  expect_before 8, r\ring\()_\delay\()_9, STIP, 0, 0
  expect_before 9, r\ring\()_\delay\()_10, STIP | SSIP, 0, 0

  # Check the state after the round
  csrr  t1, mip
  expect_soft t1, 0
  csrr  t1, minstret
  expect_bit t1, INSTRET_BIT, 0
  csrr  t1, mcycle
  expect_bit t1, CYCLE_BIT, 0
  .endm

  .text
  .globl _start
_start:
  li    a7, 0
  li    s4, 0
  li    s7, 0
  li    s9, 0
  li    s11, 0
  set_vectors mhandler
  csrw  mideleg, zero
  li    t0, 0x80
  csrw  mie, t0
  csrsi mstatus, 8

  .irp delay, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, \
    24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35, 36, 37, 38, 39, 40, 41, 42, 43, 44, 45, 46, 47, \
    48, 49, 50, 51, 52, 53, 54, 55, 56, 57, 58, 59, 60, 61, 62, 63
  round \delay, 1
  .endr
  .irp delay, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, \
    24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35, 36, 37, 38, 39, 40, 41, 42, 43, 44, 45, 46, 47, \
    48, 49, 50, 51, 52, 53, 54, 55, 56, 57, 58, 59, 60, 61, 62, 63
  round \delay, 5
  .endr

  # Require that each of the ten accesses was replaced in some round
  csrci mstatus, 8
  expect s7, 0x3ff

  exit_and_fail masked=1

  # Machine handler: record mepc, mip, minstret and mcycle in s3, s8, s10 and
  # s6, lower the line, wait until mip shows it low and count in s4
  .balign 4
mhandler:
  csrr  s3, mepc
  csrr  s8, mip
  csrr  s10, minstret
  csrr  s6, mcycle
  csrr  t6, mcause
  li    t5, 0x8000000000000007
  bne   t6, t5, fail
  lower LINE_MTI
1:
  csrr  t6, mip
  andi  t6, t6, 0x80
  bnez  t6, 1b
  addi  s4, s4, 1
  mret
