# Forwarding to the halves of split loads
  .option norvc
  .data
  .balign 4096
  .fill 4032, 1, 0x11
# Three pages meet at edge_a and edge_b, which share their page offset
before_a:
  .fill 64, 1, 0x22
edge_a:
  .fill 4032, 1, 0x44
before_b:
  .fill 64, 1, 0x66
edge_b:
  .fill 64, 1, 0x77

  .text
  .globl _start

# Every case stores the data registers DA and DB, then loads the bytes back.
# Doublewords D0, D1 and D2 follow each other from the base.
  .macro cases da, db, base
  # Full and partial overlap of one aligned store
  sd    \da, 0(\base)
  ld    x10, 0(\base)
  lw    x11, 4(\base)
  sw    \db, 8(\base)
  ld    x12, 8(\base)
  lhu   x13, 10(\base)

  # Bytes that only several older stores cover together
  sb    \da, 16(\base)
  sb    \db, 17(\base)
  sh    \da, 18(\base)
  sw    \db, 20(\base)
  ld    x14, 16(\base)
  lw    x15, 17(\base)

  # Each half of a split load from its own store
  sd    \da, 24(\base)
  sd    \db, 32(\base)
  ld    x16, 28(\base)
  lw    x17, 30(\base)
  lh    x18, 31(\base)

  # Second half of a split store against an aligned load of its doubleword
  sd    \db, 43(\base)
  ld    x19, 48(\base)
  lbu   x20, 50(\base)
  lw    x21, 40(\base)

  # First half of an aligned store against the second half of a split load
  sd    \da, 64(\base)
  ld    x22, 62(\base)
  lwu   x23, 61(\base)

  # Split store and split load over the same edge, offset from each other
  sd    \da, 76(\base)
  lw    x24, 78(\base)
  ld    x25, 73(\base)
  ld    x26, 81(\base)

  # Store and load that split over neighbouring edges and share no byte
  sw    \db, 94(\base)
  ld    x27, 83(\base)
  sh    \da, 103(\base)
  ld    x28, 111(\base)
  lh    x29, 95(\base)
  .endm

# A store that splits over one page edge must not forward to the same page
# offset of another page
  .macro pages da, db
  sd    \da, -4(x7)
  ld    x10, 0(x8)
  lw    x11, 0(x8)
  ld    x12, -8(x8)
  sd    \db, 0(x8)
  ld    x13, -4(x7)
  lwu   x14, -2(x7)
  ld    x15, -4(x8)
  ld    x16, 0(x7)
  .endm

_start:
  la    x5, before_a
  addi  x5, x5, -192
  la    x7, edge_a
  la    x8, edge_b
  li    x6, 0x0123456789abcdef
  li    x9, 0x27d4eb2f165667c5
  li    x30, 0
  li    x31, 4

loop:
  # Store data known at once
  cases x6, x9, x5
  pages x6, x9
  add   x30, x30, x29
  xor   x30, x30, x16

  # Store data from a multiply chain, late by several cycles
  mul   x1, x6, x9
  mul   x2, x1, x9
  mul   x3, x2, x6
  mul   x4, x3, x1
  cases x3, x4, x5
  add   x30, x30, x25
  mul   x1, x9, x6
  mul   x2, x1, x6
  mul   x3, x2, x1
  pages x2, x3
  xor   x30, x30, x15

  # New data and the other half of the stored area
  xor   x6, x6, x30
  addi  x6, x6, 0x5b1
  xori  x5, x5, 128
  addi  x31, x31, -1
  bnez  x31, loop

  li    a7, 93
  li    a0, 0
  ecall
