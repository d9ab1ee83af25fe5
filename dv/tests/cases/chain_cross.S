# Dependent chains that hop between registers
  .option norvc
  .text
  .globl _start
_start:
  li    x4, 0x0f0e0d0c0b0a0908
  li    x5, 3
  li    x6, -5
  li    x7, 0x55
  li    x8, 0x1000
  li    x9, 0x7fffffff
  li    x10, 0x13579bdf
  li    x11, 9
  li    x31, 48

  # Every result feeds the next instruction, which writes another register
loop:
  .rept 4
  add    x5, x4, x10
  xor    x6, x5, x11
  sub    x7, x8, x6
  sh1add x8, x7, x9
  mul    x9, x8, x5
  srl    x10, x9, x11
  or     x11, x10, x4
  andi   x11, x11, 63
  rol    x4, x11, x5
  min    x5, x4, x6
  addw   x6, x5, x7
  sltu   x7, x6, x8
  add    x8, x7, x9
  remu   x9, x8, x11
  xnor   x10, x9, x8
  sh3add.uw x4, x10, x7
  .endr
  addi  x31, x31, -1
  bnez  x31, loop

  li    a7, 93
  li    a0, 0
  ecall
