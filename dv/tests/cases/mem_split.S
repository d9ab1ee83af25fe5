# Split loads and stores across doublewords and pages
  .option norvc
  .data
  .balign 128
buffer:
  .dword 0x0706050403020100, 0x0f0e0d0c0b0a0908, 0x1716151413121110, 0x1f1e1d1c1b1a1918
  .dword 0x2726252423222120, 0x2f2e2d2c2b2a2928, 0x3736353433323130, 0x3f3e3d3c3b3a3938
  .dword 0x4746454443424140, 0x4f4e4d4c4b4a4948, 0x5756555453525150, 0x5f5e5d5c5b5a5958
  .dword 0x6766656463626160, 0x6f6e6d6c6b6a6968, 0x7776757473727170, 0x7f7e7d7c7b7a7978

# The last 32 bytes of one page and the first 32 of the next
  .balign 4096
  .fill 4064, 1, 0x5a
  .dword 0x8786858483828180, 0x8f8e8d8c8b8a8988, 0x9796959493929190, 0x9f9e9d9c9b9a9998
page_edge:
  .dword 0xa7a6a5a4a3a2a1a0, 0xafaeadacabaaa9a8, 0xb7b6b5b4b3b2b1b0, 0xbfbebdbcbbbab9b8

  .text
  .globl _start
_start:
  la    x5, buffer
  la    x30, page_edge
  li    x6, 0x0123456789abcdef
  li    x7, 0xc2b2ae3d27d4eb4f
  li    x8, 3
  li    x31, 8

loop:
  # Make late store data
  mul   x9, x6, x7
  mul   x10, x9, x7
  divu  x11, x7, x8

  # Fill each half of a split load from a different store
  sd    x6, 0(x5)
  sd    x9, 8(x5)
  ld    x12, 4(x5)
  lw    x13, 6(x5)
  lhu   x14, 7(x5)
  lwu   x14, 5(x5)

  # Read a split store back aligned and split
  sd    x10, 21(x5)
  ld    x15, 16(x5)
  ld    x16, 24(x5)
  lh    x17, 23(x5)
  ld    x18, 22(x5)
  lw    x18, 26(x5)

  # Split loads over stores, with cache bytes in each half
  sb    x11, 36(x5)
  sw    x9, 38(x5)
  sh    x10, 45(x5)
  ld    x19, 36(x5)
  ld    x20, 41(x5)
  lw    x21, 39(x5)

  # Overlap split stores, youngest inside
  sd    x6, 51(x5)
  sw    x9, 54(x5)
  sh    x10, 55(x5)
  ld    x22, 50(x5)
  ld    x23, 56(x5)
  lw    x24, 54(x5)
  lhu   x24, 55(x5)

  # Fill each page of a split load from a different store
  sd    x6, -8(x30)
  sd    x10, 0(x30)
  ld    x25, -3(x30)
  lw    x26, -2(x30)
  lh    x26, -1(x30)

  # Split stores across the page edge, read back on both sides
  sd    x9, -4(x30)
  sh    x11, -1(x30)
  ld    x27, -8(x30)
  ld    x28, 0(x30)
  ld    x29, -5(x30)
  lwu   x29, -3(x30)

  # Split word over the edge under a split doubleword store
  sd    x10, -6(x30)
  sw    x9, -2(x30)
  sb    x11, 1(x30)
  ld    x27, -7(x30)
  lh    x28, 1(x30)

  # Move to the other half of the buffer with new data
  xori  x5, x5, 64
  xor   x6, x6, x10
  addi  x6, x6, 0x3d5
  addi  x31, x31, -1
  bnez  x31, loop

  li    a7, 93
  li    a0, 0
  ecall
