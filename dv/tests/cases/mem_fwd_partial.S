# Partial overlap and younger stores
  .option norvc
  .data
  .balign 128
buffer:
  .dword 0x8796a5b4c3d2e1f0, 0x0f1e2d3c4b5a6978, 0x1122334455667788, 0x99aabbccddeeff00
  .dword 0x0102030405060708, 0x1112131415161718, 0x2122232425262728, 0x3132333435363738
  .dword 0x4142434445464748, 0x5152535455565758, 0x6162636465666768, 0x7172737475767778
  .dword 0x8182838485868788, 0x9192939495969798, 0xa1a2a3a4a5a6a7a8, 0xb1b2b3b4b5b6b7b8

  .text
  .globl _start
_start:
  la    x5, buffer
  li    x6, 0x0123456789abcdef
  li    x7, 0x9e3779b97f4a7c15
  li    x8, 5
  li    x31, 8

loop:
  # Make late store data and a late copy of the base
  mul   x9, x6, x7
  mul   x10, x9, x7
  divu  x11, x7, x8
  divu  x20, x8, x8
  mul   x20, x20, x5

  # Take the middle from the youngest store and the rest from an older one
  sd    x6, 0(x5)
  sh    x9, 3(x5)
  ld    x12, 0(x5)
  lw    x13, 2(x5)
  lhu   x13, 4(x5)

  # Take the low bytes from a store and the rest from the cache
  sb    x10, 8(x5)
  ld    x14, 8(x5)
  sh    x9, 14(x5)
  lwu   x15, 12(x5)
  ld    x15, 8(x5)

  # Take bytes from a late word under an early halfword and the cache
  sw    x10, 16(x5)
  sh    x6, 18(x5)
  ld    x16, 16(x5)
  lw    x16, 18(x5)

  # Load late, then store younger over all of it and part of it
  ld    x17, 32(x20)
  sd    x6, 32(x5)
  lw    x18, 36(x20)
  sb    x9, 36(x5)
  sh    x10, 38(x5)
  ld    x19, 32(x5)
  lhu   x19, 37(x5)

  # Load late from an older store with a younger one beside it
  sw    x9, 40(x5)
  ld    x21, 40(x20)
  sw    x10, 42(x5)
  lw    x22, 40(x20)
  ld    x22, 40(x5)

  # Store at a late address over part of an early load
  sh    x11, 50(x20)
  ld    x23, 48(x5)
  lbu   x24, 51(x5)
  sb    x9, 55(x20)
  lw    x24, 52(x5)

  # Leave one byte to the cache between two stores
  sw    x9, 56(x5)
  sh    x10, 61(x5)
  sb    x11, 63(x5)
  ld    x25, 56(x5)
  lw    x26, 59(x5)

  # Move to the other half of the buffer with new data
  xori  x5, x5, 64
  xor   x6, x6, x10
  addi  x6, x6, 0x2c1
  addi  x31, x31, -1
  bnez  x31, loop

  li    a7, 93
  li    a0, 0
  ecall
