# Dependent chains through one register at a time
  .option norvc
  .text
  .globl _start
_start:
  li    x5, 0x1234
  li    x6, 0x9e3779b97f4a7c15
  li    x7, 3
  li    x28, 64

  # Each instruction reads the result of the one before it
loop:
  .rept 4
  addi  x5, x5, 17
  xor   x5, x5, x6
  slli  x5, x5, 3
  add   x5, x5, x6
  srli  x5, x5, 1
  mul   x5, x5, x7
  sh2add x5, x5, x5
  rori  x5, x5, 11
  andn  x5, x5, x7
  clz   x5, x5
  addiw x5, x5, -5
  sub   x5, x6, x5
  orc.b x5, x5
  rev8  x5, x5
  divu  x5, x5, x7
  max   x5, x5, x6
  .endr
  addi  x28, x28, -1
  bnez  x28, loop

  li    a7, 93
  li    a0, 0
  ecall
