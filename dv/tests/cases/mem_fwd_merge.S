# Loads merged from several stores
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
  li    x7, 0x5bd1e9955bd1e995
  li    x8, 7
  li    x31, 8

loop:
  # Make store data late through the multiplier and divider
  mul   x9, x6, x7
  mul   x10, x9, x7
  divu  x11, x6, x8
  mul   x12, x10, x9

  # Merge two bytes and a halfword
  sb    x9, 0(x5)
  sb    x10, 1(x5)
  sh    x11, 2(x5)
  lw    x13, 0(x5)
  ld    x14, 0(x5)
  lhu   x13, 1(x5)

  # Merge the two words of a doubleword
  sw    x10, 8(x5)
  sw    x12, 12(x5)
  ld    x15, 8(x5)
  lw    x16, 10(x5)

  # Merge two words over an older doubleword
  sd    x6, 16(x5)
  addi  x17, x6, 1
  xori  x17, x17, 0x55
  sw    x11, 16(x5)
  sw    x12, 20(x5)
  ld    x16, 16(x5)
  lwu   x17, 18(x5)

  # Merge two bytes over an older word
  sw    x6, 24(x5)
  sb    x9, 25(x5)
  sb    x10, 26(x5)
  lw    x18, 24(x5)
  lhu   x19, 25(x5)
  lh    x19, 26(x5)
  ld    x18, 24(x5)

  # Merge eight bytes stored from the top down
  sb    x12, 39(x5)
  sb    x11, 38(x5)
  sb    x10, 37(x5)
  sb    x9, 36(x5)
  sb    x12, 35(x5)
  sb    x11, 34(x5)
  sb    x10, 33(x5)
  sb    x9, 32(x5)
  ld    x20, 32(x5)
  lwu   x21, 34(x5)
  lh    x21, 37(x5)

  # Merge a halfword and bytes, one from a second divide
  divu  x22, x12, x8
  sh    x22, 40(x5)
  sb    x6, 42(x5)
  sb    x22, 43(x5)
  sh    x9, 44(x5)
  ld    x23, 40(x5)
  lw    x23, 42(x5)

  # Nest narrower stores inside an older doubleword
  sd    x9, 48(x5)
  sw    x22, 50(x5)
  sh    x10, 52(x5)
  sb    x6, 49(x5)
  ld    x24, 48(x5)
  lw    x25, 50(x5)
  lhu   x26, 53(x5)
  lb    x26, 49(x5)

  # Cover a doubleword only with stores of late data, older one early
  sd    x6, 56(x5)
  sh    x12, 56(x5)
  sh    x11, 58(x5)
  sw    x22, 60(x5)
  ld    x27, 56(x5)
  lw    x28, 58(x5)

  # Move to the other half of the buffer with new data
  xori  x5, x5, 64
  xor   x6, x6, x12
  addi  x6, x6, 0x1b3
  addi  x31, x31, -1
  bnez  x31, loop

  li    a7, 93
  li    a0, 0
  ecall
