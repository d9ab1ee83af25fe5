# Every exception that needs no memory access, taken in M and delegated to S
# The program starts from reset in M mode and exits with a0 = 0, or with the
# number of the first failed check. The handlers record cause, epc, tval and
# status in s2, s3, s4 and s6, and resume at s9 (M) or s8 (S) when those are
# set, otherwise after the trapping instruction.
  .option norvc

#include "trap.inc"

  .text
  .globl _start
_start:
  li    s8, 0
  li    s9, 0
  li    s11, 0
  set_vectors mhandler, shandler

  # Illegal instructions in M: tval holds the word
t_unknown:
  .word 0x0000005b
  expect s2, 2
  expect_label s3, t_unknown
  expect s4, 0x5b
t_bad_funct:
  .word 0x04000033
  expect s2, 2
  expect s4, 0x04000033
t_time:
  csrr  t1, time
  expect s2, 2
  expect_label s3, t_time
t_custom_csr:
  csrr  t1, 0x7c0
  expect s2, 2

  # A compressed illegal word gives its 16 bits as tval
  la    s9, after_c_unimp
t_c_unimp:
  .half 0x0000
  .half 0x0001
after_c_unimp:
  expect s2, 2
  expect_label s3, t_c_unimp
  expect s4, 0

  # Breakpoints report their own address, also in compressed form
t_ebreak:
  ebreak
  expect s2, 3
  expect_label s3, t_ebreak
  expect_label s4, t_ebreak
  la    s9, after_c_ebreak
t_c_ebreak:
  .half 0x9002
  .half 0x0001
after_c_ebreak:
  expect s2, 3
  expect_label s4, t_c_ebreak

  # ECALL from M, and vectored mode does not move exceptions
  la    t0, mhandler
  ori   t0, t0, 1
  csrw  mtvec, t0
t_ecall_m:
  ecall
  expect s2, 11
  expect_label s3, t_ecall_m
  expect s4, 0
  la    t0, mhandler
  csrw  mtvec, t0

  # The same causes from S and U without delegation go to M
  enter_mode 1
t_ecall_s:
  ecall
  expect s2, 9
  expect_label s3, t_ecall_s
  srli  t1, s6, 11
  andi  t1, t1, 3
  expect t1, 1
t_illegal_s:
  .word 0x0000005b
  expect s2, 2
  expect s4, 0x5b
t_ebreak_s:
  ebreak
  expect s2, 3
  expect_label s4, t_ebreak_s
  back_to_m
  enter_mode 0
t_ecall_u:
  ecall
  expect s2, 8
  srli  t1, s6, 11
  andi  t1, t1, 3
  expect t1, 0
t_illegal_u:
  csrr  t1, sstatus
  expect s2, 2
  expect s4, 0x10002373

  back_to_m
  expect s2, 8

  # Delegate illegal instruction, breakpoint and U and S ECALL
  li    t0, 0x30c
  csrw  medeleg, t0
  csrr  t1, medeleg
  expect t1, 0x30c
  li    t0, 0x800
  csrs  medeleg, t0
  csrr  t1, medeleg
  expect t1, 0x30c

  # Delegated causes still trap to M from M
t_deleg_m:
  ebreak
  expect s2, 3
  expect_label s3, t_deleg_m

  # From U every delegated cause reaches S with SPP = U
  enter_mode 0
  li    s2, 0
t_deleg_u_illegal:
  .word 0x0000005b
  expect s2, 2
  expect_label s3, t_deleg_u_illegal
  expect s4, 0x5b
  srli  t1, s6, 8
  andi  t1, t1, 1
  expect t1, 0
  expect s5, 1
t_deleg_u_ebreak:
  ebreak
  expect s2, 3
  expect_label s4, t_deleg_u_ebreak
  expect s5, 1
t_deleg_u_ecall:
  ecall
  expect s2, 8
  expect s5, 1

  # From S with SPP = S, and an S-mode ECALL delegated to S itself
  la    s8, in_s
  ecall
in_s:
  li    s8, 0
  expect s2, 8
t_deleg_s_ecall:
  ecall
  expect s2, 9
  expect_label s3, t_deleg_s_ecall
  srli  t1, s6, 8
  andi  t1, t1, 1
  expect t1, 1
  expect s5, 1

  # Exit from S, where the delegated ECALL ends the run
  exit_and_fail

  # Machine handler, marking s5 and setting MPP to M before a jump to s9
  resume_handler status=1, mark=1, set_mpp=1

  # Supervisor handler, marking s5 so a check can tell which handler ran
  .balign 4
shandler:
  csrr  s2, scause
  csrr  s3, sepc
  csrr  s4, stval
  csrr  s6, sstatus
  li    s5, 1
  beqz  s8, 1f
  mv    t0, s8
  li    s8, 0
  li    t1, 0x100
  csrs  sstatus, t1
  jr    t0
1:
  csrr  t0, sepc
  addi  t0, t0, 4
  csrw  sepc, t0
  sret
