# Independent loads bunched on one load port
  .option norvc
  .data
  .balign 4096
table:
  .set i, 0
  .rept 512
  .dword (i * 0x0103050709111315) ^ 0x8badf00d5eed1e55
  .set i, i + 1
  .endr

  .text
  .globl _start

# Eight loads of eight different doublewords from one base, in every size
# and sign, so each result is extended on its own
  .macro group first, d0, d1, d2, d3, d4, d5, d6, d7
  ld    \d0, (\first * 64 + 0)(x5)
  lb    \d1, (\first * 64 + 15)(x5)
  ld    \d2, (\first * 64 + 16)(x5)
  lhu   \d3, (\first * 64 + 30)(x5)
  ld    \d4, (\first * 64 + 32)(x5)
  lw    \d5, (\first * 64 + 44)(x5)
  lwu   \d6, (\first * 64 + 52)(x5)
  lh    \d7, (\first * 64 + 58)(x5)
  .endm

_start:
  la    x6, table
  li    x7, 4
  li    x31, 0

pass:
  mv    x5, x6
  li    x8, 8

block:
  # 64 loads of 64 doublewords, none of them read twice in a pass
  group 0, x10, x11, x12, x13, x14, x15, x16, x17
  group 1, x18, x19, x20, x21, x22, x23, x24, x25
  group 2, x26, x27, x28, x29, x30, x10, x11, x12
  group 3, x13, x14, x15, x16, x17, x18, x19, x20
  group 4, x21, x22, x23, x24, x25, x26, x27, x28
  group 5, x29, x30, x10, x11, x12, x13, x14, x15
  group 6, x16, x17, x18, x19, x20, x21, x22, x23
  group 7, x24, x25, x26, x27, x28, x29, x30, x9

  # Fold a few results, so a lost or swapped value shows in the sum too
  add   x31, x31, x9
  xor   x31, x31, x28
  add   x31, x31, x16
  addi  x5, x5, 512
  addi  x8, x8, -1
  bnez  x8, block

  addi  x7, x7, -1
  bnez  x7, pass

  li    a7, 93
  li    a0, 0
  ecall
