# Every architectural register written and read in turn
  .option norvc
  .text
  .globl _start
_start:
  # Set every register
  li    x1, 1103823438081
  li    x2, 2207646876162
  li    x3, 3311470314243
  li    x4, 4415293752324
  li    x5, 5519117190405
  li    x6, 6622940628486
  li    x7, 7726764066567
  li    x8, 8830587504648
  li    x9, 9934410942729
  li    x10, 11038234380810
  li    x11, 12142057818891
  li    x12, 13245881256972
  li    x13, 14349704695053
  li    x14, 15453528133134
  li    x15, 16557351571215
  li    x16, 17661175009296
  li    x17, 18764998447377
  li    x18, 19868821885458
  li    x19, 20972645323539
  li    x20, 22076468761620
  li    x21, 23180292199701
  li    x22, 24284115637782
  li    x23, 25387939075863
  li    x24, 26491762513944
  li    x25, 27595585952025
  li    x26, 28699409390106
  li    x27, 29803232828187
  li    x28, 30907056266268
  li    x29, 32010879704349
  li    x30, 33114703142430
  li    x31, 34218526580511

  # Each register takes its neighbour
  add    x1, x1, x2
  add    x2, x2, x3
  add    x3, x3, x4
  add    x4, x4, x5
  add    x5, x5, x6
  add    x6, x6, x7
  add    x7, x7, x8
  add    x8, x8, x9
  add    x9, x9, x10
  add    x10, x10, x11
  add    x11, x11, x12
  add    x12, x12, x13
  add    x13, x13, x14
  add    x14, x14, x15
  add    x15, x15, x16
  add    x16, x16, x17
  add    x17, x17, x18
  add    x18, x18, x19
  add    x19, x19, x20
  add    x20, x20, x21
  add    x21, x21, x22
  add    x22, x22, x23
  add    x23, x23, x24
  add    x24, x24, x25
  add    x25, x25, x26
  add    x26, x26, x27
  add    x27, x27, x28
  add    x28, x28, x29
  add    x29, x29, x30
  add    x30, x30, x31
  add    x31, x31, x1
  xor    x1, x1, x2
  xor    x2, x2, x3
  xor    x3, x3, x4
  xor    x4, x4, x5
  xor    x5, x5, x6
  xor    x6, x6, x7
  xor    x7, x7, x8
  xor    x8, x8, x9
  xor    x9, x9, x10
  xor    x10, x10, x11
  xor    x11, x11, x12
  xor    x12, x12, x13
  xor    x13, x13, x14
  xor    x14, x14, x15
  xor    x15, x15, x16
  xor    x16, x16, x17
  xor    x17, x17, x18
  xor    x18, x18, x19
  xor    x19, x19, x20
  xor    x20, x20, x21
  xor    x21, x21, x22
  xor    x22, x22, x23
  xor    x23, x23, x24
  xor    x24, x24, x25
  xor    x25, x25, x26
  xor    x26, x26, x27
  xor    x27, x27, x28
  xor    x28, x28, x29
  xor    x29, x29, x30
  xor    x30, x30, x31
  xor    x31, x31, x1
  sh1add x1, x1, x2
  sh1add x2, x2, x3
  sh1add x3, x3, x4
  sh1add x4, x4, x5
  sh1add x5, x5, x6
  sh1add x6, x6, x7
  sh1add x7, x7, x8
  sh1add x8, x8, x9
  sh1add x9, x9, x10
  sh1add x10, x10, x11
  sh1add x11, x11, x12
  sh1add x12, x12, x13
  sh1add x13, x13, x14
  sh1add x14, x14, x15
  sh1add x15, x15, x16
  sh1add x16, x16, x17
  sh1add x17, x17, x18
  sh1add x18, x18, x19
  sh1add x19, x19, x20
  sh1add x20, x20, x21
  sh1add x21, x21, x22
  sh1add x22, x22, x23
  sh1add x23, x23, x24
  sh1add x24, x24, x25
  sh1add x25, x25, x26
  sh1add x26, x26, x27
  sh1add x27, x27, x28
  sh1add x28, x28, x29
  sh1add x29, x29, x30
  sh1add x30, x30, x31
  sh1add x31, x31, x1
  sub    x1, x1, x2
  sub    x2, x2, x3
  sub    x3, x3, x4
  sub    x4, x4, x5
  sub    x5, x5, x6
  sub    x6, x6, x7
  sub    x7, x7, x8
  sub    x8, x8, x9
  sub    x9, x9, x10
  sub    x10, x10, x11
  sub    x11, x11, x12
  sub    x12, x12, x13
  sub    x13, x13, x14
  sub    x14, x14, x15
  sub    x15, x15, x16
  sub    x16, x16, x17
  sub    x17, x17, x18
  sub    x18, x18, x19
  sub    x19, x19, x20
  sub    x20, x20, x21
  sub    x21, x21, x22
  sub    x22, x22, x23
  sub    x23, x23, x24
  sub    x24, x24, x25
  sub    x25, x25, x26
  sub    x26, x26, x27
  sub    x27, x27, x28
  sub    x28, x28, x29
  sub    x29, x29, x30
  sub    x30, x30, x31
  sub    x31, x31, x1

  # Mirror pairs
  xor    x1, x31, x1
  xor    x2, x30, x2
  xor    x3, x29, x3
  xor    x4, x28, x4
  xor    x5, x27, x5
  xor    x6, x26, x6
  xor    x7, x25, x7
  xor    x8, x24, x8
  xor    x9, x23, x9
  xor    x10, x22, x10
  xor    x11, x21, x11
  xor    x12, x20, x12
  xor    x13, x19, x13
  xor    x14, x18, x14
  xor    x15, x17, x15
  xor    x16, x16, x16
  xor    x17, x15, x17
  xor    x18, x14, x18
  xor    x19, x13, x19
  xor    x20, x12, x20
  xor    x21, x11, x21
  xor    x22, x10, x22
  xor    x23, x9, x23
  xor    x24, x8, x24
  xor    x25, x7, x25
  xor    x26, x6, x26
  xor    x27, x5, x27
  xor    x28, x4, x28
  xor    x29, x3, x29
  xor    x30, x2, x30
  xor    x31, x1, x31

  # Fan out from x1, then fold back into x1
  addi   x2, x1, 6
  addi   x3, x1, 9
  addi   x4, x1, 12
  addi   x5, x1, 15
  addi   x6, x1, 18
  addi   x7, x1, 21
  addi   x8, x1, 24
  addi   x9, x1, 27
  addi   x10, x1, 30
  addi   x11, x1, 33
  addi   x12, x1, 36
  addi   x13, x1, 39
  addi   x14, x1, 42
  addi   x15, x1, 45
  addi   x16, x1, 48
  addi   x17, x1, 51
  addi   x18, x1, 54
  addi   x19, x1, 57
  addi   x20, x1, 60
  addi   x21, x1, 63
  addi   x22, x1, 66
  addi   x23, x1, 69
  addi   x24, x1, 72
  addi   x25, x1, 75
  addi   x26, x1, 78
  addi   x27, x1, 81
  addi   x28, x1, 84
  addi   x29, x1, 87
  addi   x30, x1, 90
  addi   x31, x1, 93
  add    x1, x1, x2
  add    x1, x1, x3
  add    x1, x1, x4
  add    x1, x1, x5
  add    x1, x1, x6
  add    x1, x1, x7
  add    x1, x1, x8
  add    x1, x1, x9
  add    x1, x1, x10
  add    x1, x1, x11
  add    x1, x1, x12
  add    x1, x1, x13
  add    x1, x1, x14
  add    x1, x1, x15
  add    x1, x1, x16
  add    x1, x1, x17
  add    x1, x1, x18
  add    x1, x1, x19
  add    x1, x1, x20
  add    x1, x1, x21
  add    x1, x1, x22
  add    x1, x1, x23
  add    x1, x1, x24
  add    x1, x1, x25
  add    x1, x1, x26
  add    x1, x1, x27
  add    x1, x1, x28
  add    x1, x1, x29
  add    x1, x1, x30
  add    x1, x1, x31

  # Move each value one register down
  mv     x31, x30
  mv     x30, x29
  mv     x29, x28
  mv     x28, x27
  mv     x27, x26
  mv     x26, x25
  mv     x25, x24
  mv     x24, x23
  mv     x23, x22
  mv     x22, x21
  mv     x21, x20
  mv     x20, x19
  mv     x19, x18
  mv     x18, x17
  mv     x17, x16
  mv     x16, x15
  mv     x15, x14
  mv     x14, x13
  mv     x13, x12
  mv     x12, x11
  mv     x11, x10
  mv     x10, x9
  mv     x9, x8
  mv     x8, x7
  mv     x7, x6
  mv     x6, x5
  mv     x5, x4
  mv     x4, x3
  mv     x3, x2
  mv     x2, x1

  # Rotate and multiply around the ring
  rol    x1, x2, x3
  rol    x2, x3, x4
  rol    x3, x4, x5
  rol    x4, x5, x6
  rol    x5, x6, x7
  rol    x6, x7, x8
  rol    x7, x8, x9
  rol    x8, x9, x10
  rol    x9, x10, x11
  rol    x10, x11, x12
  rol    x11, x12, x13
  rol    x12, x13, x14
  rol    x13, x14, x15
  rol    x14, x15, x16
  rol    x15, x16, x17
  rol    x16, x17, x18
  rol    x17, x18, x19
  rol    x18, x19, x20
  rol    x19, x20, x21
  rol    x20, x21, x22
  rol    x21, x22, x23
  rol    x22, x23, x24
  rol    x23, x24, x25
  rol    x24, x25, x26
  rol    x25, x26, x27
  rol    x26, x27, x28
  rol    x27, x28, x29
  rol    x28, x29, x30
  rol    x29, x30, x31
  rol    x30, x31, x1
  rol    x31, x1, x2
  mul    x1, x1, x2
  mul    x2, x2, x3
  mul    x3, x3, x4
  mul    x4, x4, x5
  mul    x5, x5, x6
  mul    x6, x6, x7
  mul    x7, x7, x8
  mul    x8, x8, x9
  mul    x9, x9, x10
  mul    x10, x10, x11
  mul    x11, x11, x12
  mul    x12, x12, x13
  mul    x13, x13, x14
  mul    x14, x14, x15
  mul    x15, x15, x16
  mul    x16, x16, x17
  mul    x17, x17, x18
  mul    x18, x18, x19
  mul    x19, x19, x20
  mul    x20, x20, x21
  mul    x21, x21, x22
  mul    x22, x22, x23
  mul    x23, x23, x24
  mul    x24, x24, x25
  mul    x25, x25, x26
  mul    x26, x26, x27
  mul    x27, x27, x28
  mul    x28, x28, x29
  mul    x29, x29, x30
  mul    x30, x30, x31
  mul    x31, x31, x1

  li    a7, 93
  li    a0, 0
  ecall
