# Counter read-modify-write
# CSRRS and CSRRC must write the value that they read with the operand's bits
# set or cleared, even when mcycle carries past those bits between the read
# and the commit. Each sweep writes start values 1 to SWEEP cycles below a
# carry, so that some accesses read before the carry and commit after it. The
# program starts from reset in M mode and exits with a0 = 0, or with the
# number of the first failed check.
  .option norvc

#include "trap.inc"

  .equ SWEEP, 24
  .equ NEAR, 128

  # Fail unless the register is at most NEAR - 1 above the base
  .macro expect_near reg, base
  addi  s11, s11, 1
  sub   t6, \reg, \base
  sltiu t6, t6, NEAR
  beqz  t6, fail
  .endm

  # Fail unless the two registers are equal
  .macro expect_same reg, base
  addi  s11, s11, 1
  bne   \reg, \base, fail
  .endm

  # Sweep one access form over start values below the boundary. The register
  # forms take the mask in t2, the immediate forms as their operand. mcycle
  # moves on between the accesses, so its checks allow NEAR cycles, and
  # minstret counts no instruction between them, so its checks are exact.
  .macro sweep op, csr, mask, boundary, clear, check
  li    a3, SWEEP
1:
  li    t0, \boundary
  sub   t0, t0, a3
  li    t2, \mask
  csrw  \csr, t0
  .ifc \op, csrrc
  csrrc s0, \csr, t2
  .endif
  .ifc \op, csrrs
  csrrs s0, \csr, t2
  .endif
  .ifc \op, csrrci
  csrrci s0, \csr, \mask
  .endif
  .ifc \op, csrrsi
  csrrsi s0, \csr, \mask
  .endif
  csrr  s1, \csr

  # Compute the written value from the value read
  .if \clear
  not   t3, t2
  and   t3, s0, t3
  .else
  or    t3, s0, t2
  .endif
  \check s0, t0
  \check s1, t3
  addi  a3, a3, -1
  bnez  a3, 1b
  .endm

  .text
  .globl _start
_start:
  li    s11, 0
  set_vectors mhandler

  # Clear the low 20 bits just below bit 23
  li    x7, 0xfffff
  li    x5, 0x7ffff9
  csrrw x0, mcycle, x5
  csrrc x8, mcycle, x7
  csrrs x9, mcycle, x0
  expect_near x8, x5
  not   t3, x7
  and   t3, x8, t3
  expect_near x9, t3

  # Register forms on mcycle, with carries into bits 8, 20, 32 and out of bit 63
  sweep csrrc, mcycle, 0xfffff, 0x800000, 1, expect_near
  sweep csrrs, mcycle, 0xfffff, 0x800000, 0, expect_near
  sweep csrrc, mcycle, 0xff, 0x12300, 1, expect_near
  sweep csrrs, mcycle, 0xff, 0x12300, 0, expect_near
  sweep csrrc, mcycle, 0xffffffff, 0x500000000, 1, expect_near
  sweep csrrs, mcycle, 0xffffffff, 0x500000000, 0, expect_near
  sweep csrrc, mcycle, 0xfff, 0, 1, expect_near
  sweep csrrs, mcycle, 0xfff, 0, 0, expect_near

  # Immediate forms on mcycle, with a carry into bit 5. A write from the
  # commit value would be 32 higher, which only the testbench's cycle check
  # can tell from a slow readback.
  sweep csrrci, mcycle, 0x1f, 0x1000, 1, expect_near
  sweep csrrsi, mcycle, 0x1f, 0x1000, 0, expect_near

  # Every form on minstret, below carries into bits 8 and 20
  sweep csrrc, minstret, 0xff, 0x12300, 1, expect_same
  sweep csrrs, minstret, 0xfffff, 0x800000, 0, expect_same
  sweep csrrci, minstret, 0x1f, 0x1000, 1, expect_same
  sweep csrrsi, minstret, 0x1f, 0x1000, 0, expect_same

  exit_and_fail

  skip_handler 0
