# One-source, commutative and fixed-order operations in every arrangement
  .option norvc
  .text
  .globl _start
_start:
  # x4 to x7 hold one value per subset after reset, x8 to x11 another
  li    x4, 0x0123456789abcdef
  li    x5, -3
  li    x6, 0x80000000
  li    x7, 0x7ff
  li    x8, 5
  li    x9, 0xfedcba9876543210
  li    x10, -1
  li    x11, 63
  li    x30, 4

loop:
  # One source, on either operand lane
  .irp a, x4, x5, x6, x7, x8, x9, x10, x11
  addi   x12, \a, -9
  slli   x13, \a, 7
  srai   x14, \a, 3
  clz    x15, \a
  cpopw  x16, \a
  sext.h x17, \a
  rev8   x18, \a
  roriw  x19, \a, 5
  slli.uw x20, \a, 2
  xori   x21, \a, 0x555
  .endr

  # Two sources in both orders, for every pair of subsets
  .irp a, x4, x5, x6, x7
  .irp b, x8, x9, x10, x11
  add    x12, \a, \b
  add    x13, \b, \a
  and    x14, \a, \b
  xor    x15, \b, \a
  mul    x16, \a, \b
  mulhu  x17, \b, \a
  max    x18, \a, \b
  minu   x19, \b, \a
  sub    x20, \a, \b
  sub    x21, \b, \a
  sll    x22, \a, \b
  sra    x23, \b, \a
  slt    x24, \a, \b
  sltu   x25, \b, \a
  sh1add x26, \a, \b
  sh3add.uw x27, \b, \a
  andn   x28, \a, \b
  orn    x29, \b, \a
  ror    x31, \a, \b
  div    x1, \b, \a
  remu   x2, \a, \b
  subw   x3, \b, \a
  .endr
  .endr

  # Fresh values for the next round
  add    x4, x4, x12
  xor    x5, x5, x20
  addi   x6, x6, 1
  mul    x7, x7, x26
  sub    x8, x8, x21
  rol    x9, x9, x30
  addi   x10, x10, -3
  addi   x11, x11, 1
  addi   x30, x30, -1
  bnez   x30, loop

  li    a7, 93
  li    a0, 0
  ecall
