# ALU smoke test
  .option norvc
  .text
  .globl _start
_start:
  # Seed operands
  li    x1, 0x0123456789abcdef
  li    x2, -7
  li    x3, 0x80000000
  li    x4, 13
  li    x5, -1
  li    x6, 0x7fffffffffffffff

  # Base integer
  add   x7, x1, x2
  sub   x8, x4, x2
  sll   x9, x1, x4
  slt   x10, x2, x4
  sltu  x11, x2, x4
  xor   x12, x1, x5
  srl   x13, x5, x4
  sra   x14, x2, x4
  or    x15, x1, x3
  and   x16, x1, x3
  addi  x17, x2, -2048
  slti  x18, x2, -8
  sltiu x19, x4, 14
  xori  x20, x1, -1
  ori   x21, x4, 0x7f0
  andi  x22, x1, 0x0f0
  slli  x23, x1, 63
  srli  x24, x5, 1
  srai  x25, x3, 31
  lui   x26, 0xfffff
  auipc x27, 0x12345

  # Word forms
  addw  x7, x3, x3
  subw  x8, x2, x3
  sllw  x9, x1, x4
  srlw  x10, x5, x4
  sraw  x11, x3, x4
  addiw x12, x6, 1
  slliw x13, x1, 31
  srliw x14, x5, 31
  sraiw x15, x3, 1

  # Multiply and divide
  mul    x16, x1, x2
  mulh   x17, x1, x2
  mulhsu x18, x2, x1
  mulhu  x19, x5, x5
  mulw   x20, x1, x1
  div    x21, x1, x2
  divu   x22, x1, x2
  rem    x23, x1, x2
  remu   x24, x1, x4
  divw   x25, x3, x2
  divuw  x26, x3, x4
  remw   x27, x1, x2
  remuw  x28, x5, x4

  # Zba
  sh1add    x7, x1, x2
  sh2add    x8, x2, x4
  sh3add    x9, x4, x1
  sh1add.uw x10, x5, x4
  sh2add.uw x11, x2, x1
  sh3add.uw x12, x3, x4
  add.uw    x13, x5, x4
  slli.uw   x14, x5, 5

  # Zbb
  andn   x15, x1, x3
  orn    x16, x4, x2
  xnor   x17, x1, x2
  clz    x18, x4
  clzw   x19, x3
  ctz    x20, x3
  ctzw   x21, x0
  cpop   x22, x1
  cpopw  x23, x5
  max    x24, x2, x4
  maxu   x25, x2, x4
  min    x26, x2, x4
  minu   x27, x2, x4
  sext.b x28, x1
  sext.h x29, x1
  zext.h x30, x2
  rol    x7, x1, x4
  rolw   x8, x1, x4
  ror    x9, x1, x4
  rori   x10, x1, 60
  roriw  x11, x1, 7
  rorw   x12, x1, x2
  orc.b  x13, x1
  rev8   x14, x1

  # Control flow and fences
  fence
  fence rw, rw
  beq   x4, x4, 1f
  li    x15, 1
1:
  bne   x4, x4, 2f
  blt   x2, x4, 2f
  li    x15, 2
2:
  bge   x2, x4, 3f
  bltu  x4, x2, 3f
  li    x15, 3
3:
  bgeu  x4, x2, 4f
  jal   x1, 5f
4:
  li    x15, 4
5:
  la    x16, 6f
  jalr  x17, 0(x16)
  li    x15, 5
6:
  addi  x0, x1, 5

  # Exit
  li    a7, 93
  li    a0, 0
  ecall
