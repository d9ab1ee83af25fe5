# Page-table stores fenced with SFENCE.VMA
# The program exits with a0 = 0, or with the number of the first failed
# check. The machine handler records cause, epc and tval in s2, s3 and s4
# and resumes after the trapping instruction.
  .option norvc

#include "trap.inc"

  .equ WINDOW, 0x100000
  .equ WINDOW_PTE, LEVEL0 + (WINDOW >> 12) * 8
  .equ ALIAS, 0x200000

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
  set_vectors mhandler

  # Map the first 2 MiB to itself and link the levels
  identity_map

  # Alias the first 2 MiB read-only at 2 MiB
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
  enter_sv39_s in_s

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

  exit_and_fail

  skip_handler 0

  .data
  .balign 4096
page_a:
  .dword 0xa0a0a0a000000000, 0xa0a0a0a000000001, 0xa0a0a0a000000002
  .balign 4096
page_b:
  .dword 0xb0b0b0b000000000, 0xb0b0b0b000000001, 0xb0b0b0b000000002
  .balign 4096
