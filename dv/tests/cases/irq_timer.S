# Machine timer, software and external interrupts: enables, masks, WFI,
# priority and the vectored mode
# The program starts from reset in M mode and exits with a0 = 0, or with the
# number of the first failed check. It drives the interrupt lines with the
# testbench doorbell slti x0, x0, COMMAND (lines in bits 3:0 as m_ext, m_timer,
# m_soft, s_ext, bit 4 raises, bits 10:5 delay in cycles). The handler lowers
# the line it took, counts interrupts in s5 and shifts each cause into s7.
  .option norvc

#include "trap.inc"

  # Spin for a while, then check that nothing was taken
  .macro idle_count count
  li    t2, 300
1:
  addi  t2, t2, -1
  bnez  t2, 1b
  expect s5, \count
  .endm

  .text
  .globl _start
_start:
  li    s5, 0
  li    s7, 0
  li    s11, 0
  set_vectors mhandler

  # Timer interrupt while running
  li    t0, 0x80
  csrw  mie, t0
  csrsi mstatus, 8
  raise LINE_MTI, 20
  wait_for s5, 1
  expect s2, 0x8000000000000007
  andi  t1, s4, 0x80
  expect t1, 0x80

  # Held off by mstatus.MIE, taken at the instruction after the enable
  csrci mstatus, 8
  raise LINE_MTI
  idle_count 1
  csrr  t1, mip
  andi  t1, t1, 0x80
  expect t1, 0x80
  csrsi mstatus, 8
t_after_mie:
  expect s5, 2
  expect_label s3, t_after_mie

  # Held off by mie.MTIE in the same way
  csrw  mie, zero
  raise LINE_MTI
  idle_count 2
  li    t0, 0x80
  csrs  mie, t0
t_after_mtie:
  expect s5, 3
  expect_label s3, t_after_mtie

  # WFI wakes on a pending enabled interrupt with mstatus.MIE clear
  csrci mstatus, 8
  raise LINE_MTI, 40
t_wfi:
  wfi
  csrr  t1, mip
  andi  t1, t1, 0x80
  expect t1, 0x80
  expect s5, 3
  csrsi mstatus, 8
t_after_wfi:
  expect s5, 4
  expect_label s3, t_after_wfi

  # Software and external lines
  li    t0, 0x888
  csrw  mie, t0
  raise LINE_MSI, 5
  wait_for s5, 5
  expect s2, 0x8000000000000003
  raise LINE_MEI, 5
  wait_for s5, 6
  expect s2, 0x800000000000000b

  # Priority among three lines raised together: MEI, MSI, MTI
  csrci mstatus, 8
  li    s7, 0
  raise LINE_MEI | LINE_MSI | LINE_MTI
  idle_count 6
  csrsi mstatus, 8
  wait_for s5, 9
  expect s7, 0x0b0307

  # Vectored mode sends interrupt 7 to base + 28
  la    t0, vectors
  ori   t0, t0, 1
  csrw  mtvec, t0
  li    s10, 0
  raise LINE_MTI, 10
  wait_for s5, 10
  expect s10, 7
  expect s2, 0x8000000000000007

  csrci mstatus, 8
  exit_and_fail masked=1

  # Lower the taken line early, so it is low well before the return
  .balign 4
mhandler:
  csrr  s2, mcause
  csrr  s4, mip
  bgez  s2, unexpected
  andi  t0, s2, 0x3f
  li    t1, 11
  bne   t0, t1, 1f
  lower LINE_MEI
1:
  li    t1, 7
  bne   t0, t1, 2f
  lower LINE_MTI
2:
  li    t1, 3
  bne   t0, t1, 3f
  lower LINE_MSI
3:
  csrr  s3, mepc
  csrr  s6, mstatus
  slli  s7, s7, 8
  or    s7, s7, t0
  addi  s5, s5, 1
  mret

unexpected:
  li    s11, 1000
  j     fail

  # Vector table: exceptions at the base, interrupt n at base + 4n
  .balign 64
vectors:
  j     unexpected
  .rept 6
  j     mhandler
  .endr
  li    s10, 7
  j     mhandler
  .rept 4
  j     mhandler
  .endr
