# Every load size at every offset after every store size
  .option norvc

# Load every size and sign at every byte offset of one doubleword
  .macro load_every base
  .irp offset, 0, 1, 2, 3, 4, 5, 6, 7
  lb    x10, \offset(\base)
  lbu   x11, \offset(\base)
  lh    x12, \offset(\base)
  lhu   x13, \offset(\base)
  lw    x14, \offset(\base)
  lwu   x15, \offset(\base)
  ld    x16, \offset(\base)
  .endr
  .endm

# Store with new data from the multiplier, then load everything back
  .macro store_and_load op, offset
  mul   x9, x9, x7
  \op   x9, \offset(x5)
  load_every x5
  .endm

  .data
  .balign 64
buffer:
  .dword 0xf0e1d2c3b4a59687, 0x8899aabbccddeeff, 0x0011223344556677, 0x7f6e5d4c3b2a1908
  .dword 0x1032547698badcfe, 0xefcdab8967452301, 0x5566778899aabbcc, 0xddeeff0011223344

  .text
  .globl _start
_start:
  la    x5, buffer
  li    x6, 0x0123456789abcdef
  li    x7, 0xff51afd7ed558ccd
  li    x9, 0x6a09e667f3bcc909
  li    x31, 2

loop:
  # Change the next doubleword, which split loads reach
  sd    x6, 8(x5)

  # Doubleword
  store_and_load sd, 0

  # Bytes
  .irp offset, 0, 1, 2, 3, 4, 5, 6, 7
  store_and_load sb, \offset
  .endr

  # Halfwords
  .irp offset, 0, 1, 2, 3, 4, 5, 6
  store_and_load sh, \offset
  .endr

  # Words
  .irp offset, 0, 1, 2, 3, 4
  store_and_load sw, \offset
  .endr

  # Move to the next pair of doublewords with new data
  addi  x5, x5, 16
  xor   x6, x6, x9
  addi  x31, x31, -1
  bnez  x31, loop

  li    a7, 93
  li    a0, 0
  ecall
