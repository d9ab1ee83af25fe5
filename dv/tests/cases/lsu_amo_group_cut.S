# AMO and SC data parts cut from their address parts
# Every block puts the data part of an AMO or SC in the last slot of a full
# group, so the address part starts the next group together with a branch.
# The branches wait on a chain of divides, so once every checkpoint is live
# the address part waits in rename after its data part has been placed.
  .option norvc

  .equ BLOCKS, 32

  # Add to a counter. Six fillers with no source sit between the divide
  # step and the data part, and steering spreads them two per cluster.
  .macro amo_block divisor
  divu  x5, x5, \divisor
  .rept 6
  li    x7, 7
  .endr
  amoadd.d  x10, x11, (x12)
  beqz  x5, fail
  .endm

  # LR and SC pairs, with the SC data part in slot 7 and the count of failed
  # SCs kept inside the group
  .macro sc_block divisor
  divu  x5, x5, \divisor
  lr.d  x16, (x13)
  add   x18, x18, x17
  .rept 4
  li    x7, 7
  .endr
  sc.d  x17, x11, (x13)
  beqz  x5, fail
  .endm

  # Three stores ahead of each AMO, the last one with the divide result, so
  # the SQ fills before the checkpoints run out and partial placement can cut
  # the group as well
  .macro store_block divisor
  divu  x5, x5, \divisor
  sd    x15, 0(x14)
  sd    x15, 8(x14)
  sd    x5, 16(x14)
  addi  x15, x15, 1
  li    x7, 7
  li    x7, 7
  amoswap.d  x19, x15, (x12)
  beqz  x5, fail
  .endm

  .data
  .balign 64
counter:
  .dword 0
reserved:
  .dword 0
stores:
  .zero 64

  .text
  .globl _start
_start:
  li    x5, -1
  li    x6, 1
  li    x9, 1
  li    x11, 1
  la    x12, counter
  la    x13, reserved
  la    x14, stores
  li    x15, 0x5a5a
  li    x17, 0
  li    x18, 0

  # Divide by x6 and x9 in turn. They sit in different subsets, so the chain
  # alternates between two clusters, and no scheduler fills up before the
  # checkpoints run out.
amo_blocks:
  .rept BLOCKS / 2
  amo_block x6
  amo_block x9
  .endr

sc_blocks:
  .rept BLOCKS / 2
  sc_block x6
  sc_block x9
  .endr
  add   x18, x18, x17

store_blocks:
  .rept BLOCKS / 2
  store_block x6
  store_block x9
  .endr

  # Every SC succeeded and the counter holds the last swap
  bnez  x18, fail
  ld    x20, 0(x12)
  bne   x20, x15, fail
  ld    x20, 0(x13)
  li    x21, 1
  bne   x20, x21, fail
  li    a0, 0
  li    a7, 93
  ecall

fail:
  li    a0, 1
  li    a7, 93
  ecall
