# Store-to-load forwarding, late store addresses and data, and fences
  .option norvc
  .data
  .balign 8
buffer:
  .dword 0x0706050403020100, 0x0f0e0d0c0b0a0908, 0x1716151413121110, 0x1f1e1d1c1b1a1918
  .dword 0x2726252423222120, 0x2f2e2d2c2b2a2928, 0x3736353433323130, 0x3f3e3d3c3b3a3938
  .dword 0x4746454443424140, 0x4f4e4d4c4b4a4948, 0x5756555453525150, 0x5f5e5d5c5b5a5958
  .dword 0x6766656463626160, 0x6f6e6d6c6b6a6968, 0x7776757473727170, 0x7f7e7d7c7b7a7978

  .text
  .globl _start
_start:
  la    x5, buffer
  li    x6, 0x1122334455667788
  li    x7, -1
  li    x8, 3
  li    x31, 6

loop:
  # Whole and narrower loads of one stored doubleword
  sd    x6, 0(x5)
  ld    x10, 0(x5)
  lhu   x11, 2(x5)
  lb    x12, 7(x5)

  # Bytes from two stores and from the cache in one load
  sd    x6, 8(x5)
  sb    x7, 11(x5)
  sh    x8, 14(x5)
  ld    x13, 8(x5)
  sw    x7, 20(x5)
  ld    x14, 16(x5)

  # Misaligned store, read back on each side of the doubleword edge
  sd    x6, 37(x5)
  lw    x15, 40(x5)
  lbu   x16, 37(x5)
  ld    x17, 33(x5)
  lh    x18, 39(x5)

  # Store data from the divider, so the load waits for it
  div   x9, x6, x8
  sd    x9, 48(x5)
  ld    x19, 48(x5)
  lw    x20, 52(x5)

  # Store address from the divider, so the younger load reads first and replays
  divu  x21, x8, x8
  slli  x21, x21, 6
  add   x21, x21, x5
  sd    x7, 0(x21)
  ld    x22, 64(x5)
  lbu   x23, 70(x5)

  # The same with a misaligned store that overlaps the load by one byte
  divu  x21, x8, x8
  addi  x21, x21, 78
  add   x21, x21, x5
  sw    x6, 0(x21)
  ld    x24, 72(x5)

  # Two loads of one address around a store with a late address
  lw    x25, 88(x5)
  divu  x21, x8, x8
  slli  x21, x21, 3
  add   x21, x21, x5
  sw    x8, 80(x21)
  lw    x26, 88(x5)

  # A fence between a store and a load of the same bytes
  sh    x7, 96(x5)
  fence rw, rw
  lhu   x27, 96(x5)

  # A chain through memory
  sd    x6, 104(x5)
  ld    x28, 104(x5)
  addi  x28, x28, 1
  sd    x28, 112(x5)
  ld    x29, 112(x5)

  # New values for the next pass
  add   x6, x6, x29
  xori  x7, x7, 0x3c
  addi  x8, x8, 2
  addi  x31, x31, -1
  bnez  x31, loop

  li    a7, 93
  li    a0, 0
  ecall
