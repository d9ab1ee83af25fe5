# Checkpoint clears in the cycle of a younger mispredict
# Each block holds an AUIPC and a correctly predicted branch, both owning
# checkpoints, ahead of a mispredicted branch. The two branches read the
# same value from a chain of 0 to 7 additions, so on two clusters they
# resolve in one cycle, and the AUIPC resolves in the cycles before. With two
# checkpoints a clear that a restore sets again leaves no checkpoint free, and
# rename stops.
  .text
  .globl _start
_start:
  li    s0, 24
  li    s1, 0
  li    s2, 5
  li    s3, 0

loop:
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7
  auipc a5, 0
  mv    t0, s2
  .rept \k
  addi  t0, t0, 1
  .endr
  beqz  t0, 2f
mp_block_\k:
  bnez  t0, 1f
  auipc a6, 0
  addi  s3, s3, 1
1:
  sub   a5, a5, s1
  add   s1, s1, t0
2:
  .endr

  addi  s0, s0, -1
  bnez  s0, loop

  # The wrong paths leave no trace in s3
  mv    a0, s3
  li    a7, 93
  ecall
