# SFENCE.VMA behind a burst of stores
# The program exits with a0 = 0, or with the number of the first failed
# check. Round k stores a burst (in even rounds) and a window PTE, fences,
# and only then touches page k of the younger pages.
  .option norvc

#include "trap.inc"

  .equ WINDOW, 0x100000
  .equ WINDOW_PTE, LEVEL0 + (WINDOW >> 12) * 8
  .equ ROUNDS, 8
  .equ BURST, 16

  .macro expect_equal reg, other
  addi  s11, s11, 1
  bne   \reg, \other, fail
  .endm

  .text
  .globl _start
_start:
  li    s11, 0
  set_vectors mhandler

  # Map the first 2 MiB to itself and link the levels
  identity_map

  # Build the PTEs of the two pages that the window alternates between
  la    s4, page_a
  srli  s4, s4, 12
  slli  s4, s4, 10
  ori   s4, s4, PTE_RW
  la    s5, page_b
  srli  s5, s5, 12
  slli  s5, s5, 10
  ori   s5, s5, PTE_RW
  li    s7, WINDOW_PTE
  sd    s5, 0(s7)

  # Turn on Sv39 and drop to S mode
  enter_sv39_s in_s

in_s:
  li    s6, WINDOW
  li    s8, 0
  la    s9, younger
  la    s10, burst

round:
  # Store a burst in even rounds only, so that the PTE store is alone in odd ones
  andi  s3, s8, 1
  slli  t3, s8, 32
  bnez  s3, 3f
  li    t1, BURST
  mv    t2, s10
2:
  add   t4, t3, t1
  sd    t4, 0(t2)
  addi  t2, t2, 8
  addi  t1, t1, -1
  bnez  t1, 2b

  # Point the window at page a in even rounds and page b in odd ones
3:
  mv    t5, s4
  beqz  s3, 4f
  mv    t5, s5
4:
  sd    t5, 0(s7)
  sfence.vma

  # Read the younger page of this round, the window and the first burst store
  ld    t1, 0(s9)
  li    t2, 0x700
  add   t2, t2, s8
  expect_equal t1, t2
  ld    t1, 0(s6)
  srli  t5, t5, 10
  slli  t5, t5, 12
  ld    t2, 0(t5)
  expect_equal t1, t2
  bnez  s3, 5f
  ld    t1, 0(s10)
  addi  t2, t3, BURST
  expect_equal t1, t2

5:
  li    t0, 4096
  add   s9, s9, t0
  addi  s10, s10, BURST * 8
  addi  s8, s8, 1
  li    t0, ROUNDS
  blt   s8, t0, round

  exit_and_fail

  # Fail on any trap
  .balign 4
mhandler:
  li    s11, 1000
  j     fail

  .data
  .balign 4096
page_a:
  .dword 0xa0a0a0a000000000
  .balign 4096
page_b:
  .dword 0xb0b0b0b000000000
  .balign 4096
younger:
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7
  .dword 0x700 + \k
  .balign 4096
  .endr
burst:
  .fill ROUNDS * BURST, 8, 0
