# LR/SC and every AMO in both sizes
  .option norvc
  .data
  .balign 8
cells:
  .dword 0x8000000000000001, 0x00000000fffffff0, 0x7fffffff00000005, 0x0000000100000000
scratch:
  .zero 64

  .text
  .globl _start
_start:
  la    x5, cells
  la    x6, scratch
  li    x7, 0x00000000ffffffff
  li    x8, -3
  li    x9, 0x7000000000000009
  li    x31, 6

loop:
  # Word AMOs, one cell each
  addi  x20, x5, 4
  addi  x21, x5, 8
  addi  x22, x5, 12
  addi  x23, x5, 16
  amoswap.w  x10, x7, (x5)
  amoadd.w   x11, x8, (x5)
  amoxor.w   x12, x9, (x20)
  amoand.w   x13, x8, (x21)
  amoor.w    x14, x7, (x22)
  amomin.w   x15, x8, (x23)
  amomax.w   x16, x8, (x20)
  amominu.w  x17, x9, (x21)
  amomaxu.w  x18, x7, (x22)

  # Doubleword AMOs, some with ordering bits
  addi  x24, x6, 8
  addi  x25, x6, 16
  addi  x26, x6, 24
  amoswap.d.aq  x19, x9, (x6)
  amoadd.d      x20, x8, (x6)
  amoxor.d.rl   x21, x7, (x6)
  amoand.d      x22, x9, (x24)
  amoor.d.aqrl  x23, x8, (x24)
  amomin.d      x27, x9, (x25)
  amomax.d      x28, x8, (x25)
  amominu.d     x29, x8, (x26)
  amomaxu.d     x30, x9, (x26)
  amoadd.w      x0, x8, (x25)
  ld            x28, 16(x6)

  # SC without a reservation fails, then LR and SC pairs succeed
  sc.d    x10, x7, (x6)
  lr.d    x11, (x6)
  addi    x11, x11, 1
  sc.d    x12, x11, (x6)
  sc.d    x13, x11, (x6)
  lr.w    x14, (x24)
  sd      x8, 40(x6)
  sc.w    x15, x9, (x24)
  lr.d.aq x16, (x25)
  sc.d.rl x17, x16, (x25)
  ld      x18, 0(x6)
  lw      x19, 8(x6)

  # Move the operands on
  addi   x7, x7, -77
  add    x8, x8, x28
  slli   x9, x9, 1
  addi   x5, x5, 4
  addi   x31, x31, -1
  bnez   x31, loop

  li    a7, 93
  li    a0, 0
  ecall
