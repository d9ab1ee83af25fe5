#!/usr/bin/env python3
# Random machine-mode program generator with CSR accesses, traps and interrupts

import argparse
import os
import random
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_alu import instruction, value  # noqa: E402

# x28 and x29 belong to the machine handler and x30 and x31 to the supervisor
# handler, which can run between any two instructions, and a7 is set only for
# the exit call
POOL = [r for r in range(1, 28) if r != 17]

# CSRs that the program may write at random, with the masks of their values.
# mstatus.TSR stays clear, because the supervisor handler returns with SRET.
WRITABLE = {
    "mscratch": None, "sscratch": None, "mtval": None, "stval": None,
    "mcause": None, "scause": None, "mepc": None, "sepc": None,
    "mstatus": 0x3E19AA, "sstatus": 0xC0122,
    "mie": 0xAAA, "sie": 0x222, "mip": 0x222, "sip": 0x2,
    "medeleg": 0xC, "mideleg": 0x222,
    "mcounteren": 0x7, "scounteren": 0x7, "mcountinhibit": 0x1F,
    "minstret": None, "mcycle": None, "misa": None,
    "satp": None,
}
READ_ONLY = ["mhartid", "mvendorid", "marchid", "mimpid", "cycle", "instret", "mhpmcounter3",
             "hpmcounter4"]
SATP_MODES = [0, 8, 9, 5]
UNKNOWN = [0x7C0, 0x5C0, 0x8FF, 0x3A0]

# Doorbell lines: m_ext, m_timer, m_soft and s_ext
LINES = [8, 4, 2, 1]


class Program:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []

    def emit(self, *lines):
        self.lines += [f"  {line}" for line in lines]

    def place(self, label):
        self.lines.append(f"{label}:")

    def reg(self):
        return f"x{self.rng.choice(POOL)}"

    def operand(self, mask):
        rng = self.rng
        if mask is None:
            return value(rng)
        return rng.getrandbits(32) & mask

    # A random CSR access in any of the six forms
    def csr_access(self):
        rng = self.rng
        rd = self.reg() if rng.random() < 0.8 else "x0"
        roll = rng.random()
        if roll < 0.70:
            name = rng.choice(sorted(WRITABLE))
            operand = self.operand(WRITABLE[name])
            if name == "satp":
                operand = (rng.choice(SATP_MODES) << 60) | rng.getrandbits(44)
            if rng.random() < 0.3:
                self.emit(f"{rng.choice(('csrrwi', 'csrrsi', 'csrrci'))} {rd}, {name}, "
                          f"{rng.getrandbits(5)}")
            else:
                source = self.reg()
                self.emit(f"li {source}, {operand}",
                          f"{rng.choice(('csrrw', 'csrrs', 'csrrc'))} {rd}, {name}, {source}")
        elif roll < 0.85:
            name = rng.choice(READ_ONLY)
            form = rng.choice(("csrrs", "csrrc", "csrrw")) if rng.random() < 0.3 else "csrrs"
            self.emit(f"{form} {rd}, {name}, x0" if form != "csrrw" else f"csrrw {rd}, {name}, {rd}")
        elif roll < 0.93:
            self.emit(f"csrr {self.reg()}, {rng.choice(UNKNOWN)}")
        else:
            self.emit(f"csrr {self.reg()}, time")

    # Enter S or U mode at the next instruction. Outside M mode every step
    # traps and is skipped, so the sequence is harmless there. The target is
    # built in a pool register, because an interrupt can come between steps.
    def enter_mode(self):
        level = self.rng.choice((0, 1))
        self.emit("li x27, 0x1800", "csrc mstatus, x27")
        if level:
            self.emit("li x27, 0x800", "csrs mstatus, x27")
        self.emit("auipc x27, 0", "addi x27, x27, 16", "csrw mepc, x27", "mret")

    def item(self):
        rng = self.rng
        roll = rng.random()
        if roll < 0.40:
            self.emit(instruction(rng, dests=POOL))
        elif roll < 0.72:
            self.csr_access()
        elif roll < 0.78:
            self.enter_mode()
        elif roll < 0.83:
            self.emit("ecall")
        elif roll < 0.87:
            self.emit("ebreak")
        elif roll < 0.91:
            self.emit(f".word {rng.choice((0x5B, 0x04000033, 0x0000707B, 0x7B200073))}")
        elif roll < 0.96:
            lines = rng.choice(LINES)
            self.emit(f"slti x0, x0, {lines | 0x10 | (rng.randrange(64) << 5)}")
        elif roll < 0.98:
            self.emit("auipc x27, 0", "addi x27, x27, 12", "csrw sepc, x27", "sret")
        else:
            self.emit(rng.choice(("fence", "nop")))


HANDLERS = """
  # Machine handler: an ECALL from S or U returns to M, other exceptions are
  # skipped, and an interrupt clears its source
  .balign 4
mtrap:
  csrr  x28, mcause
  bltz  x28, 3f
  li    x29, 8
  beq   x28, x29, 1f
  li    x29, 9
  beq   x28, x29, 1f
  j     2f
1:
  li    x29, 0x1800
  csrs  mstatus, x29
2:
  csrr  x29, mepc
  addi  x29, x29, 4
  csrw  mepc, x29
  mret
3:
  andi  x28, x28, 0x3f
  li    x29, 11
  bne   x28, x29, 4f
  slti  x0, x0, 8
4:
  li    x29, 7
  bne   x28, x29, 5f
  slti  x0, x0, 4
5:
  li    x29, 3
  bne   x28, x29, 6f
  slti  x0, x0, 2
6:
  li    x29, 9
  bne   x28, x29, 7f
  slti  x0, x0, 1
7:
  li    x29, 0x222
  csrc  mip, x29
  csrr  x29, mstatus
  csrr  x29, mepc
  mret

  # Supervisor handler: exceptions are skipped, and an interrupt masks its
  # own enable bit, because S cannot clear the bits that M sets in mip. A
  # machine interrupt can enter between any two of its instructions.
  .balign 4
strap:
  csrr  x30, scause
  bltz  x30, 1f
  csrr  x31, sepc
  addi  x31, x31, 4
  csrw  sepc, x31
  sret
1:
  andi  x30, x30, 0x3f
  li    x31, 1
  sll   x31, x31, x30
  csrc  sie, x31
  slti  x0, x0, 1
  csrci sip, 2
  csrr  x31, sstatus
  csrr  x31, sepc
  sret
"""


def main():
    parser = argparse.ArgumentParser(description="Write a random machine-mode RV64 program.")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=800)
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    program = Program(rng)

    program.lines = [f"# Random machine-mode program, seed {args.seed}", ".option norvc", ".text",
                     ".globl _start", "_start:"]
    program.emit("la x28, mtrap", "csrw mtvec, x28", "la x28, strap", "csrw stvec, x28")
    program.emit(*[f"li x{reg}, {value(rng)}" for reg in POOL])
    program.emit("li a7, 0", "li x29, 0", "li x30, 0", "li x31, 0")
    for _ in range(args.count):
        program.item()

    # Leave through the exit call from whatever mode the program is in
    program.emit("li a7, 93", "li a0, 0", "ecall")
    program.lines += HANDLERS.splitlines()
    with open(args.output, "w") as f:
        f.write("\n".join(program.lines) + "\n")
    print(f"gen_priv: {args.output}: seed {args.seed}, {args.count} items")


if __name__ == "__main__":
    main()
