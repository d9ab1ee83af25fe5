# Compressed instructions mixed with full-size ones
  .text
  .globl _start
_start:
  li      sp, 0x40000
  li      s0, 0x123
  li      s1, -9
  li      a5, 0x0ff0
  li      a4, 16

  # Compressed arithmetic among full-size operations
loop:
  c.li    a0, 31
  c.addi  a0, -3
  c.lui   a1, 0x1f
  c.addiw a1, 5
  c.mv    a2, s0
  c.add   a2, a0
  c.sub   a2, s1
  c.xor   a2, a5
  c.or    a2, s0
  c.and   a2, a5
  c.subw  a2, s1
  c.addw  a2, a0
  c.slli  a2, 13
  c.srli  a2, 3
  c.srai  a2, 2
  c.andi  a2, -17
  c.addi16sp sp, -64
  c.addi4spn a3, sp, 24
  add     s0, s0, a2
  mul     s1, s1, a0
  c.nop
  addi    a0, a0, 1

  # Compressed control flow
  c.beqz  a3, 1f
  c.bnez  a3, 2f
1:
  c.li    a0, 1
2:
  c.j     3f
  c.li    a0, 2
3:
  la      t0, 4f
  c.jalr  t0
4:
  la      t1, 5f
  c.jr    t1
  c.li    a0, 3
5:
  addi    a4, a4, -1
  c.bnez  a4, loop

  li      a7, 93
  li      a0, 0
  ecall
