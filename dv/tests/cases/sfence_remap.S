# Page-table stores fenced with SFENCE.VMA
# The program exits with a0 = 0, or with the number of the first failed
# check. The machine handler records cause, epc and tval in s2, s3 and s4
# and resumes after the trapping instruction.
  .option norvc

  .equ ROOT, 0x80000
  .equ LEVEL1, 0x81000
  .equ LEVEL0, 0x82000
  .equ WINDOW, 0x100000
  .equ WINDOW_PTE, LEVEL0 + (WINDOW >> 12) * 8
  .equ ALIAS, 0x200000

  # PTE bits
  .equ PTE_V, 0x01
  .equ PTE_R, 0x02
  .equ PTE_W, 0x04
  .equ PTE_X, 0x08
  .equ PTE_U, 0x10
  .equ PTE_A, 0x40
  .equ PTE_D, 0x80
  .equ PTE_RW, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D

  .macro expect reg, value
  addi  s11, s11, 1
  li    t6, \value
  bne   \reg, t6, fail
  .endm

  # The access at the label must trap with the cause and the address in a1
  .macro expect_trap label, cause
  addi  s11, s11, 1
  li    t6, \cause
  bne   s2, t6, fail
  la    t6, \label
  bne   s3, t6, fail
  bne   s4, a1, fail
  li    s2, 0
  .endm

  # Point the window at a page with the given bits, then fence
  .macro map_window page, bits
  la    t0, \page
  srli  t0, t0, 12
  slli  t0, t0, 10
  ori   t0, t0, \bits
  sd    t0, 0(s7)
  sfence.vma
  .endm

  .text
  .globl _start
_start:
  li    s2, 0
  li    s11, 0
  la    t0, mhandler
  csrw  mtvec, t0

  # Map the first 2 MiB to itself
  li    t0, LEVEL0
  li    t1, 0
  li    t2, 512
1:
  slli  t3, t1, 10
  ori   t3, t3, PTE_RW | PTE_X
  sd    t3, 0(t0)
  addi  t0, t0, 8
  addi  t1, t1, 1
  bne   t1, t2, 1b

  # Link the levels, and alias the first 2 MiB read-only at 2 MiB
  li    t0, ROOT
  li    t1, ((LEVEL1 >> 12) << 10) | PTE_V
  sd    t1, 0(t0)
  li    t0, LEVEL1
  li    t1, ((LEVEL0 >> 12) << 10) | PTE_V
  sd    t1, 0(t0)
  li    t1, PTE_V | PTE_R | PTE_A
  sd    t1, 8(t0)

  # Open the window on page a
  li    s7, WINDOW_PTE
  la    t0, page_a
  srli  t0, t0, 12
  slli  t0, t0, 10
  ori   t0, t0, PTE_RW
  sd    t0, 0(s7)

  # Turn on Sv39 and drop to S mode
  li    t0, (8 << 60) | (ROOT >> 12)
  csrw  satp, t0
  li    t0, 0x1800
  csrc  mstatus, t0
  li    t0, 0x800
  csrs  mstatus, t0
  la    t0, in_s
  csrw  mepc, t0
  mret

in_s:
  li    s6, WINDOW

  # Read and write through the first mapping
  ld    t1, 0(s6)
  expect t1, 0xa0a0a0a000000000
  li    t1, 0x5151
  sd    t1, 8(s6)
  ld    t2, 8(s6)
  expect t2, 0x5151

  # Remap to page b
  map_window page_b, PTE_RW
  ld    t1, 0(s6)
  expect t1, 0xb0b0b0b000000000
  ld    t1, 8(s6)
  expect t1, 0xb0b0b0b000000001

  # Map page a again, which holds the store
  map_window page_a, PTE_RW
  ld    t1, 8(s6)
  expect t1, 0x5151
  ld    t1, 0(s6)
  expect t1, 0xa0a0a0a000000000

  # Make page b read-only, so that a store faults and a load does not
  map_window page_b, PTE_V | PTE_R | PTE_A | PTE_D
  mv    a1, s6
w_read_only:
  sd    t1, 0(s6)
  expect_trap w_read_only, 15
  ld    t1, 0(s6)
  expect t1, 0xb0b0b0b000000000

  # Clear the entry, so that a load faults
  sd    zero, 0(s7)
  sfence.vma
  addi  a1, s6, 16
r_invalid:
  ld    t1, 16(s6)
  expect_trap r_invalid, 13

  # Clear A, which faults a load, then D, which faults a store only
  map_window page_a, PTE_V | PTE_R | PTE_W | PTE_D
  mv    a1, s6
r_no_access:
  ld    t1, 0(s6)
  expect_trap r_no_access, 13
  map_window page_a, PTE_V | PTE_R | PTE_W | PTE_A
  ld    t1, 8(s6)
  expect t1, 0x5151
  addi  a1, s6, 8
w_not_dirty:
  sd    zero, 8(s6)
  expect_trap w_not_dirty, 15

  # Mark the page user, which S mode reaches only with SUM
  map_window page_a, PTE_RW | PTE_U
  mv    a1, s6
r_user:
  ld    t1, 0(s6)
  expect_trap r_user, 13
  li    t3, 0x40000
  csrs  sstatus, t3
  ld    t1, 8(s6)
  expect t1, 0x5151
  csrc  sstatus, t3

  # Read page b through the read-only 2 MiB alias
  la    t0, page_b
  li    t1, ALIAS
  add   t0, t0, t1
  ld    t2, 0(t0)
  expect t2, 0xb0b0b0b000000000
  mv    a1, t0
w_alias:
  sd    t2, 0(t0)
  expect_trap w_alias, 15

  # Load from a non-canonical address
  li    a1, 0x0000800000000000
r_noncanonical:
  ld    t1, 0(a1)
  expect_trap r_noncanonical, 13

  li    a0, 0
  li    a7, 93
  ecall

fail:
  mv    a0, s11
  li    a7, 93
  ecall

  .balign 4
mhandler:
  csrr  s2, mcause
  csrr  s3, mepc
  csrr  s4, mtval
  addi  t0, s3, 4
  csrw  mepc, t0
  mret

  .data
  .balign 4096
page_a:
  .dword 0xa0a0a0a000000000, 0xa0a0a0a000000001, 0xa0a0a0a000000002
  .balign 4096
page_b:
  .dword 0xb0b0b0b000000000, 0xb0b0b0b000000001, 0xb0b0b0b000000002
  .balign 4096
