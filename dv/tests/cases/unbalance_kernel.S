# Three quarters addi from one register, one quarter lui
  .option norvc
  .text
  .globl _start
_start:
  li    x1, 0x1000
  li    x31, 32

  # Every fourth operation is a lui, the rest add to x1
loop:
  .irp rd, x5, x6, x7, x8, x9, x10, x11, x12, x13, x14, x15, x16, x17, x18, x19, x20, x21, x22, x23, x24, x25, x26, x27, x28, x29, x30, x2, x3, x4, x5, x6, x7
  addi  \rd, x1, 1
  addi  \rd, x1, 2
  addi  \rd, x1, 3
  lui   \rd, 0x54321
  .endr
  addi  x31, x31, -1
  bnez  x31, loop

  li    a7, 93
  li    a0, 0
  ecall
