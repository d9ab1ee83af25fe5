# Load answers that meet the kill of their loads
# Each round has an always mispredicted branch behind one or two multiplies
# and k additions, so its kill moves across the cycles in which the cache
# answers the wrong-path loads behind it. Those loads issue at once and read
# four pages that only wrong paths touch: killed (plain data), err_page (the
# cache answers with an error), fault_page (the DTLB answers with a page
# fault) and access_page (the DTLB answers with an access fault), two of them
# split. Four loads older than the branch wait for the first multiply, so
# their answers also reach the kill cycle. The correct path loads other data
# into the same registers and takes the LQ entries that the kill left, four of
# its loads behind three more multiplies, so that late wrong-path answers and
# errors arrive while those entries hold live loads. No two correct-path loads
# share a byte, so that the load order check replays nothing.
  .option norvc

  .macro round k, muls
  # Delay of the branch
  mul   t0, s2, s3
  .if \muls > 1
  mul   t0, t0, s3
  .endif
  mv    t1, t0
  .rept \k
  addi  t1, t1, 1
  .endr

  # Loads older than the branch, behind the first multiply
  and   t2, t0, x0
  add   t2, t2, s0
  ld    a0, 0(t2)
  lw    a1, 12(t2)
  ld    a2, 16(t2)
  lhu   a3, 30(t2)
  add   s4, s4, a0
  xor   s4, s4, a1
  add   s4, s4, a2
  xor   s4, s4, a3

mp_round_\k\()_\muls:
  bnez  t1, 1f

  # Wrong path, issued at once
  ld    a0, 0(s8)
  ld    a1, 8(s9)
  lw    a2, 16(s10)
  ld    a3, 24(s11)
  ld    a4, 36(s8)
  ld    a5, 44(s9)
  lhu   a6, 47(s8)
  ld    a7, 60(s9)
  ld    t3, 64(s10)
  lw    t4, 72(s11)
  ld    t5, 80(s8)
  ld    t6, 88(s9)
  j     1f

  # Correct path, into the same registers
1:
  mul   t2, s2, s3
  mul   t2, t2, s3
  mul   t2, t2, s3
  and   t2, t2, x0
  add   t2, t2, s1
  ld    a0, 0(s1)
  ld    a1, 8(s1)
  lw    a2, 16(s1)
  ld    a3, 27(s1)
  lw    a4, 36(s1)
  lhu   a5, 47(s1)
  lw    a6, 52(s1)
  ld    a7, 56(s1)
  ld    t3, 64(t2)
  lw    t4, 76(t2)
  ld    t5, 83(t2)
  lh    t6, 92(t2)
  add   s4, s4, a0
  xor   s4, s4, a1
  add   s4, s4, a2
  xor   s4, s4, a3
  add   s4, s4, a4
  xor   s4, s4, a5
  add   s4, s4, a6
  xor   s4, s4, a7
  add   s4, s4, t3
  xor   s4, s4, t4
  add   s4, s4, t5
  xor   s4, s4, t6

  # Next rows of the pages
  addi  s0, s0, 32
  addi  s1, s1, 96
  addi  s8, s8, 96
  addi  s9, s9, 96
  addi  s10, s10, 96
  addi  s11, s11, 96
  .endm

  .data
  .balign 4096
old_data:
  .set i, 0
  .rept 512
  .dword 0x0000c0de00000000 + i * 0x0001000300050007
  .set i, i + 1
  .endr
right_data:
  .set i, 0
  .rept 1024
  .dword 0x0000beef00000000 + i * 0x0011223344556677
  .set i, i + 1
  .endr
  .balign 4096
killed:
  .set i, 0
  .rept 512
  .dword 0xdead000000000000 + i
  .set i, i + 1
  .endr
err_page:
  .fill 512, 8, 0
fault_page:
  .fill 512, 8, 0
access_page:
  .fill 512, 8, 0

  .text
  .globl _start
_start:
  la    s0, old_data
  la    s1, right_data
  la    s8, killed
  la    s9, err_page
  la    s10, fault_page
  la    s11, access_page
  li    s2, 3
  li    s3, 5
  li    s4, 0
  li    s5, 16

loop:
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7
  round \k, 1
  round \k, 2
  .endr

  # Start the pages over every second pass
  andi  t0, s5, 1
  beqz  t0, 2f
  li    t0, 3072
  sub   s1, s1, t0
  sub   s8, s8, t0
  sub   s9, s9, t0
  sub   s10, s10, t0
  sub   s11, s11, t0
  addi  s0, s0, -1024
2:
  addi  s5, s5, -1
  bnez  s5, loop

  li    a0, 0
  li    a7, 93
  ecall
