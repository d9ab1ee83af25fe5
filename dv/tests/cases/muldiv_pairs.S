# Independent multiplies and divides, with the special quotients
  .option norvc
  .text
  .globl _start
_start:
  li    x4, 0x8000000000000000
  li    x5, -1
  li    x6, 0
  li    x7, 0x123456789
  li    x8, -987654321
  li    x9, 0xffffffff80000000
  li    x10, 0xdeadbeef00000000
  li    x11, 7
  li    x31, 24

loop:
  # Back-to-back pairs with no dependence between them
  mul    x12, x7, x8
  div    x13, x7, x11
  mulh   x14, x8, x7
  divu   x15, x8, x11
  mulhsu x16, x8, x7
  rem    x17, x8, x11
  mulhu  x18, x7, x8
  remu   x19, x7, x11
  mulw   x20, x8, x8
  divw   x21, x8, x11
  divuw  x22, x7, x11
  remw   x23, x8, x11
  remuw  x24, x7, x11

  # Division by zero: quotient all ones, remainder the dividend
  div    x12, x7, x6
  divu   x13, x8, x6
  rem    x14, x8, x6
  remu   x15, x7, x6
  divw   x16, x8, x10
  divuw  x17, x7, x10
  remw   x18, x8, x10
  remuw  x19, x7, x10

  # Signed overflow: quotient the dividend, remainder zero
  div    x20, x4, x5
  rem    x21, x4, x5
  divw   x22, x9, x5
  remw   x23, x9, x5
  mul    x24, x4, x5
  mulh   x25, x4, x5
  mulhu  x26, x4, x5
  mulhsu x27, x5, x4

  # Move the ordinary operands on
  addi   x7, x7, 1237
  mul    x8, x8, x5
  addi   x8, x8, -91
  addi   x11, x11, 2
  addi   x31, x31, -1
  bnez   x31, loop

  li    a7, 93
  li    a0, 0
  ecall
