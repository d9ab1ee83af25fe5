# Every architectural register mapped into one subset
# A two-source micro-op whose sources share a subset can run only on the
# cluster of that subset, which writes the same subset again. The program
# derives every register from x5 with such micro-ops alone, so once each
# register has been written, all 31 map into the subset that x5 landed in,
# and every later write allocates there. Immediates and x0 sources are
# avoided, because a single source leaves one cluster bit free.
  .option norvc
  .text
  .globl _start
_start:
  li    x5, 0x1234567

  # Seed every register from x5
  sh1add x6, x5, x5
  sltu  x8, x5, x6
  sub   x9, x5, x5
  add   x10, x8, x8
  add   x10, x10, x10
  add   x10, x10, x10
  add   x10, x10, x10
  sub   x1, x6, x5
  sub   x2, x1, x5
  sub   x3, x2, x5
  sub   x4, x3, x5
  sub   x7, x4, x5
  sub   x11, x7, x5
  sub   x12, x11, x5
  sub   x13, x12, x5
  sub   x14, x13, x5
  sub   x15, x14, x5
  sub   x16, x15, x5
  sub   x17, x16, x5
  sub   x18, x17, x5
  sub   x19, x18, x5
  sub   x20, x19, x5
  sub   x21, x20, x5
  sub   x22, x21, x5
  sub   x23, x22, x5
  sub   x24, x23, x5
  sub   x25, x24, x5
  sub   x26, x25, x5
  sub   x27, x26, x5
  sub   x28, x27, x5
  sub   x29, x28, x5
  sub   x30, x29, x5
  sub   x31, x30, x5

  # Rewrite every register from its neighbours, 16 times
loop:
  sub   x1, x2, x3
  sh1add x2, x3, x4
  sh2add x3, x4, x6
  sltu  x4, x6, x7
  xor   x6, x7, x11
  sh3add x7, x11, x12
  sub   x11, x12, x13
  or    x12, x13, x14
  sub   x13, x14, x15
  sh1add x14, x15, x16
  sh2add x15, x16, x17
  sltu  x16, x17, x18
  xor   x17, x18, x19
  sh3add x18, x19, x20
  sub   x19, x20, x21
  or    x20, x21, x22
  sub   x21, x22, x23
  sh1add x22, x23, x24
  sh2add x23, x24, x25
  sltu  x24, x25, x26
  xor   x25, x26, x27
  sh3add x26, x27, x28
  sub   x27, x28, x29
  or    x28, x29, x30
  sub   x29, x30, x31
  sh1add x30, x31, x1
  sh2add x31, x1, x2
  add   x9, x9, x8
  bne   x9, x10, loop

  # Exit with x0 kept out of the sources
  sub   x10, x5, x5
  li    x17, 93
  ecall
