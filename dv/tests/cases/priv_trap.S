# Traps, delegation and returns across M, S and U modes
# This program runs in machine mode from reset, so it does not run under a
# user-mode emulator. It exits with a0 = 0, or with the number of the first
# failed check.
  .option norvc

#include "trap.inc"

  # Count the check, then leave through fail on a mismatch
  .text
  .globl _start
_start:
  li    s7, 0
  li    s8, 0
  li    s9, 0
  li    s11, 0
  set_vectors mhandler
  la    t0, svec
  ori   t0, t0, 1
  csrw  stvec, t0

  # ECALL from M
t_ecall_m:
  ecall
  expect s2, 11
  expect_label s3, t_ecall_m
  expect s4, 0

  # Write to a read-only CSR
t_read_only:
  csrw  mhartid, zero
  expect s2, 2
  expect_label s3, t_read_only
  expect s4, 0xf1401073

  # EBREAK reports its own address
t_ebreak:
  ebreak
  expect s2, 3
  expect_label s4, t_ebreak

  # MRET into S mode
  enter_mode 1
  # A machine CSR from S traps to M with MPP = S
  csrr  t1, mstatus
  expect s2, 2
  srli  t1, s6, 11
  andi  t1, t1, 3
  expect t1, 1
  csrr  t1, sstatus
  csrwi sscratch, 5
  csrr  t1, sscratch
  expect t1, 5

  # ECALL from S, resumed in M
  la    s9, back_in_m
t_ecall_s:
  ecall
back_in_m:
  expect s2, 9
  expect_label s3, t_ecall_s

  # Delegate U-mode ECALL and the supervisor software interrupt
  li    t0, 0x100
  csrw  medeleg, t0
  li    t0, 0x222
  csrw  mideleg, t0
  li    t0, 0x2
  csrw  mie, t0
  csrw  mcounteren, zero
  enter_mode 0
  # Supervisor CSRs, disabled counters, SRET and WFI trap to M from U
  csrr  t1, sscratch
  expect s2, 2
  srli  t1, s6, 11
  andi  t1, t1, 3
  expect t1, 0
  rdcycle t1
  expect s2, 2
t_sret_u:
  sret
  expect s2, 2
  expect_label s3, t_sret_u
  wfi
  expect s2, 2

  # ECALL from U goes to S, with SPP = U
  la    s8, s_after_u
t_ecall_u:
  ecall
s_after_u:
  expect s2, 8
  expect_label s3, t_ecall_u
  srli  t1, s6, 8
  andi  t1, t1, 1
  expect t1, 0

  # A software interrupt raised from S through sip, taken through the vector
  csrsi sstatus, 2
  csrsi sip, 2
t_after_ssi:
  expect s7, 0x55
  expect s2, 0x8000000000000001
  expect_label s3, t_after_ssi
  csrr  t1, sip
  expect t1, 0

  # Back to M and exit
  la    s9, done
  ecall
done:
  expect s2, 9
  exit_and_fail

  # Machine handler, recording mstatus as well
  resume_handler status=1

  # Supervisor vector table: exceptions at the base, interrupt 1 at +4
  .balign 4
svec:
  j     shandler
  j     ssi_entry
ssi_entry:
  li    s7, 0x55
  j     shandler

  # Supervisor handler, resuming at s8 in S mode or after the trap
shandler:
  csrr  s2, scause
  csrr  s3, sepc
  csrr  s4, stval
  csrr  s6, sstatus
  bltz  s2, 2f
  beqz  s8, 1f
  mv    t0, s8
  li    s8, 0
  jr    t0
1:
  csrr  t0, sepc
  addi  t0, t0, 4
  csrw  sepc, t0
  sret
2:
  csrci sip, 2
  sret
