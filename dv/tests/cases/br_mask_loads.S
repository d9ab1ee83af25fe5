# Loads that wait behind branches that resolve
# Each round starts two divides whose result t0 is zero, chained through the
# previous round's sum, so the round's loads and their base registers wait in
# the schedulers for it. Two correctly predicted branches, B1 and B1b, sit in
# front of and among those micro-ops, and resolve k and k + 2 additions after
# their operands are ready. Twelve independent micro-ops between B1 and the
# waiting ones place the waiting ones in DS a few cycles after B1 issues, so
# the clears meet them as they are written from DS and after. The rounds wait
# little in rename, because the waiting micro-ops of one round fill only part
# of the schedulers. B2 behind them is always mispredicted
# and kills a wrong path whose loads read dead_data behind divides of their
# own. B3 on the correct path is always mispredicted as soon as it issues, and
# takes the lowest free checkpoint, which is often the one that B1 freed, while
# the loads behind B1 still wait. The loads of every round read wait_data.
  .option norvc

  .macro round k
  # Slow zero, two divides behind the previous round's sum
  and   t0, s4, x0
  add   t0, t0, s2
  divu  t0, t0, s3
  divu  t0, t0, s3
  srli  t0, t0, 63
  add   s8, s0, s7

  # B1 resolves after k additions
  mv    t1, s6
  .rept \k
  addi  t1, t1, 1
  .endr
  beqz  t1, round_fail

  # Independent micro-ops, which leave the schedulers at once, so that the
  # waiting ones behind them reach DS about when B1 resolves
  .rept 6
  addi  s9, s6, 3
  addi  s10, s6, 5
  .endr

  # Waiting micro-ops with B1's bit, on both operand sides of t0
  add   a0, t0, s8
  add   a1, s8, t0
  ld    a2, 0(a0)
  ld    a3, 8(a1)
  add   s9, t0, s9
  ld    a4, 16(a0)
  ld    a5, 24(a1)
  add   s10, s10, t0
  ld    a6, 32(a0)
  ld    a7, 40(a1)
  ld    t2, 48(a0)
  ld    t3, 56(a1)

  # B1b resolves two additions after B1
  addi  t1, t1, 1
  addi  t1, t1, 1
  beqz  t1, round_fail

  # Waiting micro-ops with the bits of B1 and B1b
  ld    t4, 64(a0)
  ld    t5, 72(a1)
  add   s11, t0, s9
  ld    t6, 80(a0)
  ld    ra, 88(a1)
  ld    gp, 96(a0)
  ld    tp, 104(a1)
  ld    sp, 112(a0)

  # B2, always mispredicted. Its wrong path writes the round's registers and
  # loads dead_data once its own divides end, which is long after the kill.
  addi  t1, t1, 1
mp_b2_\k:
  bnez  t1, 1f
  divu  t0, s2, s3
  divu  t0, t0, s3
  srli  t0, t0, 63
  add   t0, t0, s1
  ld    a2, 0(t0)
  ld    a6, 8(t0)
  add   s4, s4, a2
  ld    t4, 16(t0)
  j     2f

  # B3, always mispredicted as soon as it issues
1:
mp_b3_\k:
  bnez  s6, 2f
  divu  t0, s2, s3
  divu  t0, t0, s3
  srli  t0, t0, 63
  add   t0, t0, s1
  ld    a3, 24(t0)
  ld    sp, 32(t0)
  addi  s4, s4, 1

  # Fold the loaded values into the sum
2:
  xor   a2, a2, a3
  xor   a4, a4, a5
  xor   a6, a6, a7
  xor   t2, t2, t3
  xor   t4, t4, t5
  xor   t6, t6, ra
  xor   gp, gp, tp
  add   sp, sp, s9
  add   s10, s10, s11
  add   a2, a2, a4
  add   a6, a6, t2
  add   t4, t4, t6
  add   gp, gp, sp
  add   a2, a2, a6
  add   t4, t4, gp
  add   a2, a2, s10
  add   a2, a2, t4
  add   s4, s4, a2

  # Next eight doublewords of the page
  addi  s7, s7, 136
  and   s7, s7, s3
  .endm

  .data
  .balign 4096
wait_data:
  .set i, 0
  .rept 512
  .dword 0x5a5a000000000000 + i * 0x0000010204081021
  .set i, i + 1
  .endr
  .balign 4096
dead_data:
  .set i, 0
  .rept 512
  .dword 0xdead000000000000 + i
  .set i, i + 1
  .endr

  .text
  .globl _start
_start:
  la    s0, wait_data
  la    s1, dead_data
  li    s2, 0x7ffff00000001234
  li    s3, 0xf80
  li    s4, 0
  li    s5, 16
  li    s6, 1
  li    s7, 0

loop:
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7
  round \k
  .endr
  addi  s5, s5, -1
  bnez  s5, loop

  li    a0, 0
  li    a7, 93
  ecall

round_fail:
  li    a0, 1
  li    a7, 93
  ecall
