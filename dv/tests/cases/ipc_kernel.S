# Unrolled independent one-source and no-source operations
  .option norvc

  # Apply one operation to each of 25 destinations in turn
  .macro spread op, src, imm
  .irp rd, x5, x6, x7, x8, x9, x10, x11, x12, x13, x14, x15, x16, x17, x18, x19, x20, x21, x22, x23, x24, x25, x26, x27, x28, x29
  \op   \rd, \src, \imm
  .endr
  .endm

  .text
  .globl _start
_start:
  li    x1, 0x1111
  li    x2, -0x2222
  li    x3, 0x3333333333
  li    x4, 0x44
  li    x31, 64

  # 200 operations per iteration, each reading only loop-invariant registers
loop:
  spread addi, x1, 1
  .irp rd, x5, x6, x7, x8, x9, x10, x11, x12, x13, x14, x15, x16, x17, x18, x19, x20, x21, x22, x23, x24, x25, x26, x27, x28, x29
  lui   \rd, 0x12345
  .endr
  spread xori, x2, 0x5a5
  spread slli, x3, 7
  spread ori, x4, 0x330
  spread srli, x1, 3
  spread andi, x2, 0x7f0
  spread addiw, x3, -17
  addi  x31, x31, -1
  bnez  x31, loop

  li    a7, 93
  li    a0, 0
  ecall
