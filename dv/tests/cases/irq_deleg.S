# Interrupts delegated to S: where they are taken, and where they are held
# The program starts from reset in M mode and exits with a0 = 0, or with the
# number of the first failed check. The supervisor handler counts interrupts
# in s5 and the machine handler counts them in s4. Both record cause, epc and
# status in s2, s3 and s6.
  .option norvc

#include "trap.inc"

  .macro idle
  li    t2, 200
1:
  addi  t2, t2, -1
  bnez  t2, 1b
  .endm

  .text
  .globl _start
_start:
  li    s4, 0
  li    s5, 0
  li    s9, 0
  li    s11, 0
  set_vectors mhandler, shandler
  li    t0, 0x222
  csrw  mideleg, t0
  li    t0, 0x2a2
  csrw  mie, t0

  # A delegated interrupt never interrupts M mode
  csrsi mip, 2
  csrsi mstatus, 8
  idle
  expect s4, 0
  expect s5, 0
  csrci mstatus, 8

  # In S it waits for sstatus.SIE, then is taken at the next instruction
  enter_mode 1
  idle
  expect s5, 0
  csrsi sstatus, 2
t_ssi:
  expect s5, 1
  expect s2, 0x8000000000000001
  expect_label s3, t_ssi
  srli  t1, s6, 8
  andi  t1, t1, 1
  expect t1, 1

  # S raises its own software interrupt through sip
  csrsi sip, 2
t_ssi_again:
  expect s5, 2
  expect_label s3, t_ssi_again

  # M sets STIP, and the first S instruction after MRET takes it
  back_to_m
  li    t0, 0x20
  csrs  mip, t0
  enter_mode 1
t_sti:
  expect s5, 3
  expect s2, 0x8000000000000005
  expect_label s3, t_sti

  # The external line reaches S as SEI
  raise LINE_SEI, 8
  wait_for s5, 4
  expect s2, 0x8000000000000009

  # From U it is taken even with sstatus.SIE clear, with SPP = U
  csrci sstatus, 2
  back_to_m
  enter_mode 0
  raise LINE_SEI, 8
  wait_for s5, 5
  expect s2, 0x8000000000000009
  srli  t1, s6, 8
  andi  t1, t1, 1
  expect t1, 0

  # The machine timer interrupts S whatever mstatus.MIE says
  back_to_m
  li    t0, 0x80
  csrs  mie, t0
  enter_mode 1
  csrci sstatus, 2
  raise LINE_MTI, 8
  wait_for s4, 1
  expect s2, 0x8000000000000007
  srli  t1, s6, 11
  andi  t1, t1, 3
  expect t1, 1
  expect s5, 5

  # Without delegation, S software interrupts from S go to M
  back_to_m
  csrw  mideleg, zero
  enter_mode 1
  csrsi sip, 2
  csrr  t1, sip
  expect t1, 0
  back_to_m
  csrsi mip, 2
  enter_mode 1
t_ssi_m:
  expect s4, 2
  expect s2, 0x8000000000000001
  expect_label s3, t_ssi_m

  exit_and_fail

  # Machine handler: interrupts are counted and cleared, and an ECALL
  # resumes at s9 in M mode
  .balign 4
mhandler:
  csrr  s2, mcause
  csrr  s3, mepc
  csrr  s6, mstatus
  bltz  s2, 2f
  beqz  s9, unexpected
  mv    t0, s9
  li    s9, 0
  jr    t0
2:
  addi  s4, s4, 1
  andi  t0, s2, 0x3f
  li    t1, 7
  bne   t0, t1, 3f
  lower LINE_MTI
3:
  csrci mip, 2
  csrr  t1, mcause
  csrr  t1, mstatus
  mret

  # Supervisor handler: clear the source and count
  .balign 4
shandler:
  csrr  s2, scause
  csrr  s3, sepc
  csrr  s6, sstatus
  bgez  s2, unexpected
  addi  s5, s5, 1
  andi  t0, s2, 0x3f
  li    t1, 9
  bne   t0, t1, 1f
  lower LINE_SEI
1:
  li    t1, 5
  bne   t0, t1, 2f
  li    t1, 0x20
  csrc  sie, t1
2:
  csrci sip, 2
  csrr  t1, scause
  csrr  t1, sstatus
  sret

unexpected:
  li    s11, 1000
  j     fail
