# Split loads among aligned loads
  .option norvc
  .data
  .balign 4096
  .fill 3968, 1, 0x33
# The last 128 bytes of one page and the first 128 of the next
table:
  .set i, 0
  .rept 32
  .dword 0x0706050403020100 + i * 0x0808080808080808
  .set i, i + 1
  .endr

  .text
  .globl _start

# Split loads across the doubleword at byte OFF, with aligned loads of the
# doublewords around them
  .macro cross off, base
  ld    x10, (\off - 8)(\base)
  lh    x11, (\off - 1)(\base)
  lhu   x12, (\off - 1)(\base)
  ld    x13, (\off)(\base)
  lw    x14, (\off - 3)(\base)
  lwu   x15, (\off - 2)(\base)
  lw    x16, (\off - 1)(\base)
  ld    x17, (\off + 8)(\base)
  ld    x18, (\off - 7)(\base)
  ld    x19, (\off - 6)(\base)
  lh    x20, (\off + 2)(\base)
  ld    x21, (\off - 5)(\base)
  ld    x22, (\off - 4)(\base)
  ld    x23, (\off - 3)(\base)
  ld    x24, (\off - 16)(\base)
  ld    x25, (\off - 2)(\base)
  ld    x26, (\off - 1)(\base)
  lh    x27, (\off + 10)(\base)
  .endm

_start:
  la    x5, table
  li    x6, 128
  add   x6, x5, x6
  addi  x6, x6, -64
  li    x30, 0
  li    x31, 4

loop:
  # Doublewords inside one page
  cross 32, x5
  cross 56, x5

  # The page edge, 128 bytes into the table
  cross 64, x6
  cross 72, x6
  cross 24, x6

  # Keep one result of each round, so every value is also summed
  add   x30, x30, x26
  xor   x30, x30, x12
  addi  x31, x31, -1
  bnez  x31, loop

  li    a7, 93
  li    a0, 0
  ecall
