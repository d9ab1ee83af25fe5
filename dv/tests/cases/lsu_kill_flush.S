# Trap and interrupt flushes that meet loads
  .option norvc

#include "trap.inc"

  .equ ITERATIONS, 6
  .equ ROUNDS, 12

  .data
  .balign 4096
flushed:
  .set i, 0
  .rept 1536
  .dword 0x1e2d3c4b5a697887 ^ (i * 0x0001000100010001)
  .set i, i + 1
  .endr
  .balign 4096
right_data:
  .set i, 0
  .rept 512
  .dword 0x0000cafe00000000 + i * 0x0011223344556677
  .set i, i + 1
  .endr
  .balign 64
right_slot:
  .dword 0, 0, 0, 0

  .text

  # One round. The ECALL waits for six multiplies and then for a chain of
  # delay additions, while the loads behind it wait for the same multiplies
  # through a zero, so the delay moves the flush across their answers and
  # results. The handler resumes past those loads, so they run only to be
  # flushed. The doorbell's own delay lets the software interrupt flush loads
  # at other points.
  .macro round delay
  raise LINE_MSI, (\delay * 5) % 64
  mul   t0, s2, s3
  mul   t0, t0, s3
  mul   t0, t0, s3
  mul   t0, t0, s3
  mul   t0, t0, s3
  mul   t0, t0, s3
  ld    a0, 0(s1)
  sd    s4, 0(s7)
  sd    s2, 8(s7)
  sub   t1, t0, t0
  mv    t2, t0
  .rept \delay
  addi  t2, t2, 1
  .endr
  la    gp, 1f
  ecall

  # Flushed loads, some forwarded from flushed stores that carry 0xdead in
  # bits 63:48 and 31:16, and some split over a doubleword
  li    t4, 0xdead6b6bdead4d4d
  add   t3, s0, t1
  addi  t5, t3, 64
  sd    t4, 0(t5)
  sd    t4, 8(t5)
  sd    t4, 16(t5)
  addi  t6, t5, 0
  ld    a0, 0(t6)
  ld    a1, 4(t6)
  lw    a2, 8(t6)
  ld    a3, 20(t6)
  ld    a4, 0(t3)
  ld    a5, 13(t3)
  lhu   a6, 31(t3)
  ld    s10, 48(t3)

  # A second wave of forwarded loads, which waits for the first
  sub   t2, a0, a0
  add   t2, t2, t6
  ld    s8, 0(t2)
  ld    s9, 4(t2)

  # Hold fetch here until the flush
  j     .

1:
  # Read what the flushed loads targeted, then load and add anew
  add   s4, s4, a1
  xor   s4, s4, a2
  add   s4, s4, a3
  xor   s4, s4, a4
  add   s4, s4, a5
  xor   s4, s4, a6
  add   s4, s4, s8
  xor   s4, s4, s9
  add   s4, s4, s10
  ld    a0, 0(s7)
  ld    a1, 8(s7)
  ld    a2, 4(s7)
  ld    a3, 8(s1)
  ld    a4, 13(s1)
  lw    a5, 24(s1)
  lhu   a6, 31(s1)
  addi  s8, s4, 3
  xor   s9, s4, s2
  add   s10, s4, a0
  add   s4, s4, a0
  xor   s4, s4, a1
  add   s4, s4, a2
  xor   s4, s4, a3
  add   s4, s4, a4
  xor   s4, s4, a5
  add   s4, s4, a6
  add   s4, s4, s8
  xor   s4, s4, s9
  add   s4, s4, s10
  addi  s0, s0, 128
  addi  s1, s1, 40
  addi  s2, s2, 6
  .endm

  .globl _start
_start:
  la    s0, flushed
  la    s1, right_data
  la    s7, right_slot
  li    s2, 1001
  li    s3, 7
  li    s4, 0
  li    s5, 0
  li    s6, 0
  li    s11, 0
  li    a7, 0
  li    s10, 0
  li    s9, 0
  li    s8, 0
  li    a6, 0
  li    a5, 0
  li    a4, 0
  li    a3, 0
  li    a2, 0
  li    a1, 0
  li    ra, ITERATIONS
  set_vectors mhandler
  li    t0, 0x8
  csrw  mie, t0
  csrsi mstatus, 8

loop:
  round 2
  round 3
  round 4
  round 5
  round 6
  round 7
  round 8
  round 9
  round 10
  round 12
  round 15
  round 17
  addi  ra, ra, -1
  bnez  ra, loop

  # Every ECALL trapped once, and the doorbells interrupted at least once.
  # The exit code is 0, or the number of the failed check.
  csrci mstatus, 8
  expect s6, ITERATIONS * ROUNDS
  addi  s11, s11, 1
  beqz  s5, fail
  exit_and_fail masked=1

  # Count ECALLs in s6 and resume each at gp, and count interrupts in s5.
  # The handler reads the flushed loads' destinations at once, and it keeps
  # to tp as scratch because an interrupt may come at any instruction.
  .balign 4
mhandler:
  csrr  tp, mcause
  bltz  tp, 1f
  addi  tp, tp, -11
  bnez  tp, unexpected
  addi  s6, s6, 1
  csrw  mepc, gp
  j     2f
1:
  lower LINE_MSI
  addi  s5, s5, 1
2:
  add   s4, s4, a1
  xor   s4, s4, a2
  add   s4, s4, a3
  xor   s4, s4, a4
  add   s4, s4, a5
  mret

unexpected:
  li    s11, 1000
  j     fail
