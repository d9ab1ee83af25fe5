# Load order around stores and atomics
  .option norvc
  .data
  .balign 128
buffer:
  .dword 0x0706050403020100, 0x0f0e0d0c0b0a0908, 0x1716151413121110, 0x1f1e1d1c1b1a1918
  .dword 0x2726252423222120, 0x2f2e2d2c2b2a2928, 0x3736353433323130, 0x3f3e3d3c3b3a3938
  .dword 0x4746454443424140, 0x4f4e4d4c4b4a4948, 0x5756555453525150, 0x5f5e5d5c5b5a5958
  .dword 0x6766656463626160, 0x6f6e6d6c6b6a6968, 0x7776757473727170, 0x7f7e7d7c7b7a7978

  .text
  .globl _start
_start:
  la    x5, buffer
  li    x6, 0x0123456789abcdef
  li    x7, 0x27d4eb2f165667c5
  li    x8, 9
  li    x31, 8

loop:
  # Make late data and a late copy of the base
  mul   x9, x6, x7
  divu  x20, x8, x8
  mul   x21, x20, x5

  # Load late, store, then load the same bytes early
  ld    x10, 8(x21)
  sd    x6, 8(x5)
  ld    x11, 8(x5)
  lw    x10, 12(x21)

  # Load early, store late data, then load again
  lw    x12, 16(x5)
  sw    x9, 16(x5)
  lw    x13, 16(x5)
  lhu   x14, 18(x5)

  # Load early, store at a late address, then load again
  lw    x15, 24(x5)
  sw    x7, 24(x21)
  lw    x16, 24(x5)
  lbu   x17, 27(x5)
  lwu   x15, 24(x21)

  # Load the result of an AMO
  addi  x22, x5, 32
  amoadd.d x18, x7, (x22)
  ld    x19, 32(x5)
  lw    x23, 36(x5)

  # Load a word from an AMO beside the older store's word
  sd    x6, 40(x5)
  addi  x22, x5, 40
  amoxor.w x24, x7, (x22)
  ld    x25, 40(x5)
  lhu   x25, 42(x5)

  # Load early from an AMO at a late address
  addi  x22, x21, 48
  amoswap.d x26, x9, (x22)
  ld    x27, 48(x5)
  lb    x27, 53(x5)

  # Load what a successful SC stored
  addi  x22, x5, 56
  lr.d  x28, (x22)
  sc.d  x29, x9, (x22)
  ld    x30, 56(x5)
  lhu   x10, 60(x5)

  # Load after a failed SC
  sc.d  x29, x6, (x22)
  ld    x30, 56(x5)

  # Load a doubleword that an SC.W and an older store share
  sd    x7, 64(x5)
  addi  x22, x5, 68
  lr.w  x28, (x22)
  sc.w  x29, x6, (x22)
  ld    x30, 64(x5)
  lw    x11, 66(x5)

  # Load twice around a store that takes part of the bytes
  lw    x12, 72(x21)
  sb    x9, 73(x5)
  lw    x13, 72(x5)
  sh    x6, 74(x21)
  lw    x14, 72(x5)
  lw    x15, 72(x21)

  # Move to new data
  xor   x6, x6, x9
  addi  x6, x6, 0x4e7
  addi  x31, x31, -1
  bnez  x31, loop

  li    a7, 93
  li    a0, 0
  ecall
