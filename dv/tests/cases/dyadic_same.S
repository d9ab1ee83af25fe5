# Two-source operations on one register or on close neighbours
  .option norvc
  .text
  .globl _start
_start:
  li    x4, 0x8000000000000001
  li    x5, 0x00000000ffff0003
  li    x6, -1
  li    x7, 0
  li    x8, 0x7fffffff80000000
  li    x9, 37
  li    x12, 0x0123456789abcdef
  li    x16, -12345
  li    x30, 16

loop:
  # Both sources the same register
  .irp r, x4, x5, x6, x7, x8
  add    x10, \r, \r
  sub    x11, \r, \r
  xor    x13, \r, \r
  and    x14, \r, \r
  or     x15, \r, \r
  slt    x17, \r, \r
  sltu   x18, \r, \r
  sll    x19, \r, \r
  sra    x20, \r, \r
  mul    x21, \r, \r
  mulh   x22, \r, \r
  mulhsu x23, \r, \r
  div    x24, \r, \r
  rem    x25, \r, \r
  divuw  x26, \r, \r
  sh2add x27, \r, \r
  andn   x28, \r, \r
  xnor   x29, \r, \r
  min    x31, \r, \r
  rol    x1, \r, \r
  rorw   x2, \r, \r
  add.uw x3, \r, \r
  .endr

  # The destination is also both sources
  add    x9, x9, x9
  mul    x12, x12, x12
  sub    x16, x16, x16
  sh1add x12, x12, x12
  xor    x9, x9, x9
  orn    x16, x16, x16

  # Registers in one subset after reset: x4 and x8, x5 and x9, x12 and x16
  add    x10, x4, x8
  sub    x11, x8, x4
  mul    x13, x5, x9
  sltu   x14, x9, x5
  sh3add x15, x12, x16
  maxu   x17, x16, x12

  # Neighbours, and a source written by the instruction just before
  add    x18, x5, x6
  sub    x19, x6, x5
  addi   x20, x18, 1
  and    x21, x20, x20
  divu   x22, x21, x20
  add    x4, x4, x22
  addi   x5, x5, 77
  slli   x8, x8, 1
  addi   x30, x30, -1
  bnez   x30, loop

  li    a7, 93
  li    a0, 0
  ecall
