# mip and sip against the interrupt lines
  .option norvc

#include "trap.inc"

  .equ CSR_MIP, 0x344
  .equ CSR_SIP, 0x144
  .equ SSIP, 0x002
  .equ STIP, 0x020
  .equ SEIP, 0x200
  .equ WRITTEN, SSIP | STIP | SEIP
  .equ MACHINE_LINES, 0x888
  .equ ALL_LINES, 0xa88
  .equ LINES, LINE_MEI | LINE_MTI | LINE_MSI | LINE_SEI

  # The assembler tracks the written bits of mip in soft, so every expected
  # value is a constant. s7 counts the rounds whose first and last access saw
  # the lines at different levels.
  .set soft, 0
  .set deleg, 0
  .set machine, 1
  .set rising, 0
  .set first_read, 0
  .set moving, 0

  # Select the CSR under test. Through sip only SSIP is written, when it is
  # delegated, and the SEI line shows only when SEI is delegated.
  .macro use_csr csr
  .ifc \csr, mip
  .set rcsr, CSR_MIP
  .set wmask, WRITTEN
  .set vis, WRITTEN
  .set lineval, ALL_LINES
  .set lbit, 11
  .else
  .set rcsr, CSR_SIP
  .set wmask, deleg & SSIP
  .set vis, deleg & WRITTEN
  .set lineval, deleg & SEIP
  .set lbit, 9
  .endif
  .endm

  # Write mideleg from M mode
  .macro delegate value
  li    t0, \value
  csrw  mideleg, t0
  .set deleg, \value
  .endm

  # Write the written bits of mip from M mode
  .macro set_soft value
  li    t0, \value
  csrw  mip, t0
  .set soft, \value & WRITTEN
  .endm

  # Spin until the lines read high or low, failing after a bound. M mode
  # watches the machine lines in mip, and S mode the SEI line in sip.
  .macro settle level
  addi  s11, s11, 1
  li    t2, 4000
1:
  .if machine
  csrr  t5, mip
  li    t6, MACHINE_LINES
  .else
  .if (soft & SEIP) || !(deleg & SEIP)
  .error "settle in S mode needs SEI delegated and SEIP clear"
  .endif
  csrr  t5, sip
  li    t6, SEIP
  .endif
  and   t5, t5, t6
  .if \level
  beq   t5, t6, 2f
  .else
  beqz  t5, 2f
  .endif
  addi  t2, t2, -1
  bnez  t2, 1b
  j     fail
2:
  .endm

  # One access to the CSR under test in any form
  .macro emit op, dest, operand
  .ifc \op, csrrsi
  csrrsi \dest, rcsr, \operand
  .endif
  .ifc \op, csrrci
  csrrci \dest, rcsr, \operand
  .endif
  .ifc \op, csrrwi
  csrrwi \dest, rcsr, \operand
  .endif
  .ifc \operand, x0
  .ifc \op, csrrs
  csrrs \dest, rcsr, x0
  .endif
  .ifc \op, csrrc
  csrrc \dest, rcsr, x0
  .endif
  .else
  .ifc \op, csrrs
  csrrs \dest, rcsr, t2
  .endif
  .ifc \op, csrrc
  csrrc \dest, rcsr, t2
  .endif
  .ifc \op, csrrw
  csrrw \dest, rcsr, t2
  .endif
  .endif
  .endm

  # Track the written bits through one access. A set or clear works on the
  # written bits alone, never on the line levels that it read.
  .macro track op, operand
  .ifnc \operand, x0
  .set value, (\operand) & wmask
  .ifc \op, csrrs
  .set soft, soft | value
  .endif
  .ifc \op, csrrsi
  .set soft, soft | value
  .endif
  .ifc \op, csrrc
  .set soft, soft & ~value
  .endif
  .ifc \op, csrrci
  .set soft, soft & ~value
  .endif
  .ifc \op, csrrw
  .set soft, (soft & ~wmask) | value
  .endif
  .ifc \op, csrrwi
  .set soft, (soft & ~wmask) | value
  .endif
  .endif
  .endm

  # Check a value read against the written bits before the access. The line
  # bits are all high or all low, and their level moves only one way. s5
  # keeps the level of the last access and s6 that of the first.
  .macro check_read dest, before
  addi  s11, s11, 1
  .if lineval
  .if (rcsr == CSR_SIP) && (\before & SEIP)
  .error "a line level in sip needs SEIP clear"
  .endif
  srli  t4, \dest, lbit
  andi  t4, t4, 1
  .if rising
  bltu  t4, s5, fail
  .else
  bltu  s5, t4, fail
  .endif
  mv    s5, t4
  .if first_read
  mv    s6, t4
  .set first_read, 0
  .endif
  neg   t5, t4
  li    t6, lineval
  and   t5, t5, t6
  li    t6, \before & vis
  or    t5, t5, t6
  .else
  li    t5, \before & vis
  .endif
  bne   \dest, t5, fail
  .endm

  # One access with its check
  .macro access op, dest, operand
  .set before, soft
  track \op, \operand
  load_operand \op, \operand
  emit  \op, \dest, \operand
  .ifnc \dest, x0
  check_read \dest, before
  .endif
  .endm

  # Start a round with the lines low and settled. Write the start bits unless
  # start is keep, and ring the doorbell that moves the lines after the delay.
  # A steady round moves them first and waits until they have settled.
  .macro begin_round dir, delay, start, steady=0
  .set first_read, 1
  .set moving, !\steady
  .ifc \dir, up
  .set rising, 1
  .else
  .set rising, 0
  .endif
  .if !rising && !\steady
  raise LINES
  settle 1
  .endif
  .ifnc \start, keep
  li    t0, \start
  csrw  rcsr, t0
  track csrrw, \start
  .endif
  .if \steady
  .if rising
  raise LINES
  settle 1
  .endif
  li    s5, rising
  .else
  li    s5, !rising
  .if rising
  raise LINES, \delay
  .else
  lower LINES, \delay
  .endif
  .endif
  .endm

  # Check the CSR under test, and mip in M mode, with the lines at a level
  .macro check_settled level
  csrr  t1, rcsr
  .if \level
  expect t1, (soft & vis) | lineval
  .else
  expect t1, soft & vis
  .endif
  .if machine
  csrr  t1, mip
  .if \level
  expect t1, soft | ALL_LINES
  .else
  expect t1, soft
  .endif
  .endif
  .endm

  # Count the round if its lines moved between accesses, then end it with
  # the lines low and settled, checking both levels
  .macro end_round
  .if moving && lineval
  beq   s5, s6, 3f
  addi  s7, s7, 1
3:
  .endif
  .if rising
  settle 1
  check_settled 1
  lower LINES
  .endif
  settle 0
  check_settled 0
  .endm

  # Four rounds of mixed forms with the lines moving after the delay
  .macro mip_rounds delay
  begin_round up, \delay, STIP
  access csrrs, s0, SSIP
  access csrrsi, s1, 0
  access csrrc, s2, x0
  access csrrc, s3, STIP
  access csrrs, s4, x0
  end_round

  begin_round down, \delay, SEIP
  access csrrsi, s0, SSIP
  access csrrc, s1, SEIP
  access csrrs, s2, x0
  access csrrci, s3, 0
  access csrrs, x0, STIP
  access csrrs, s4, x0
  end_round

  begin_round up, \delay, SEIP | SSIP
  access csrrc, s0, 0xaaa
  access csrrsi, s1, 0
  access csrrs, s2, MACHINE_LINES
  access csrrw, s3, STIP
  access csrrs, s4, x0
  end_round

  begin_round down, \delay, 0
  access csrrs, s0, SEIP
  access csrrs, s1, x0
  access csrrc, x0, SEIP
  access csrrwi, s2, SSIP
  access csrrci, s3, 0
  access csrrs, s4, x0
  end_round
  .endm

  # Two rounds on sip, which writes SSIP alone, with SEIP never written
  .macro sip_rounds delay
  begin_round up, \delay, 0
  access csrrs, s0, WRITTEN
  access csrrc, s1, x0
  access csrrsi, s2, 0
  access csrrc, s3, STIP | SEIP
  access csrrs, s4, x0
  end_round

  begin_round down, \delay, keep
  access csrrci, s0, SSIP
  access csrrs, s1, STIP | SEIP
  access csrrs, s2, x0
  access csrrwi, s3, SSIP
  access csrrw, s4, 0
  access csrrs, s0, x0
  end_round
  .endm

  .text
  .globl _start
_start:
  li    a7, 0
  li    s9, 0
  li    s11, 0
  li    s7, 0
  set_vectors mhandler
  csrw  mie, zero
  csrci mstatus, 8
  delegate 0
  set_soft 0
  use_csr mip

  # Every form on mip with the lines held high, none of which sets SEIP
  begin_round up, 0, STIP, 1
  access csrrs, s0, x0
  access csrrsi, s1, 0
  access csrrci, s2, 0
  access csrrc, s3, x0
  access csrrs, s4, SSIP
  access csrrc, s0, STIP
  access csrrsi, s1, SSIP
  access csrrci, s2, SSIP
  access csrrs, x0, STIP
  access csrrc, x0, SSIP
  access csrrs, s3, MACHINE_LINES
  access csrrc, s4, MACHINE_LINES
  access csrrw, s0, SSIP
  access csrrwi, s1, 0
  end_round

  # SEIP written while the SEI line is high, then cleared under it
  begin_round up, 0, SEIP, 1
  access csrrc, s0, SEIP
  access csrrs, s1, x0
  access csrrs, s2, SEIP
  access csrrci, s3, 0
  access csrrw, x0, STIP
  access csrrs, s4, x0
  end_round

  # Every form on mip with the lines held low
  begin_round down, 0, 0, 1
  access csrrs, s0, SSIP
  access csrrs, x0, STIP
  access csrrc, s1, x0
  access csrrsi, s2, 0
  access csrrci, s3, 0
  access csrrs, s4, SEIP
  access csrrc, s0, 0xaaa
  access csrrsi, x0, SSIP
  access csrrw, s1, SEIP | STIP
  access csrrwi, s2, SSIP
  access csrrci, x0, SSIP
  access csrrs, s3, x0
  end_round

  # The lines move at every delay from 0 to 47 cycles after the doorbell
  .irp delay, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, \
    24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35, 36, 37, 38, 39, 40, 41, 42, 43, 44, 45, 46, 47
  mip_rounds \delay
  .endr

  # sip in M mode with every S interrupt delegated and STIP written
  delegate WRITTEN
  set_soft STIP
  use_csr sip
  .irp delay, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23
  sip_rounds \delay
  .endr

  # sip with nothing delegated reads zero and writes nothing
  delegate 0
  set_soft STIP | SSIP
  use_csr sip
  begin_round up, 0, keep, 1
  access csrrc, s0, WRITTEN
  access csrrsi, s1, SSIP
  access csrrw, s2, 0
  access csrrci, s3, SSIP
  access csrrs, s4, x0
  end_round

  # With only SSI delegated, sip shows and writes SSIP alone
  delegate SSIP
  use_csr sip
  begin_round up, 0, keep, 1
  access csrrc, s0, WRITTEN
  access csrrs, s1, x0
  access csrrw, s2, WRITTEN
  access csrrs, s3, STIP | SEIP
  access csrrci, s4, 0
  end_round

  # sip in S mode, where the SEI line shows through the delegation
  delegate WRITTEN
  set_soft 0
  use_csr sip
  enter_mode 1
  .set machine, 0
  .irp delay, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23
  sip_rounds \delay
  .endr
  back_to_m
  .set machine, 1
  use_csr mip
  check_settled 0

  # Require that half of the 288 rounds with moving lines saw them move
  # between their first and their last access
  addi  s11, s11, 1
  li    t6, 144
  bltu  s7, t6, fail

  exit_and_fail

  # Machine handler: only the ECALL that returns to M is expected
  .balign 4
mhandler:
  csrr  s2, mcause
  csrr  s3, mepc
  beqz  s9, fail
  mv    t0, s9
  li    s9, 0
  jr    t0
