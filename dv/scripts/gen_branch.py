#!/usr/bin/env python3
# Random branchy program generator

import argparse
import random

from gen_alu import instruction, value

# ra links calls, s0 counts passes and s1 counts loop turns
RESERVED = {1, 8, 9}
WRITABLE = [r for r in range(2, 32) if r not in RESERVED]
BRANCHES = "beq bne blt bge bltu bgeu".split()


def operations(rng, low, high):
    return [instruction(rng, dests=WRITABLE) for _ in range(rng.randint(low, high))]


class Program:
    def __init__(self, rng):
        self.rng = rng
        self.labels = 0
        self.lines = []
        self.functions = []

    def label(self):
        self.labels += 1
        return f".L{self.labels}"

    def emit(self, *lines):
        self.lines += [f"  {line}" for line in lines]

    def place(self, label):
        self.lines.append(f"{label}:")

    # One control construct after a run of operations
    def block(self):
        rng = self.rng
        self.emit(*operations(rng, 1, 8))
        kind = rng.random()
        if kind < 0.40:
            skip = self.label()
            rs1, rs2 = rng.randrange(32), rng.randrange(32)
            self.emit(f"{rng.choice(BRANCHES)} x{rs1}, x{rs2}, {skip}")
            self.emit(*operations(rng, 1, 6))
            self.place(skip)
        elif kind < 0.60:
            top = self.label()
            self.emit(f"li s1, {rng.randint(2, 6)}")
            self.place(top)
            self.emit(*operations(rng, 1, 6))
            self.emit("addi s1, s1, -1", f"bnez s1, {top}")
        elif kind < 0.75 and self.functions:
            self.emit(f"call {rng.choice(self.functions)}")
        elif kind < 0.88:
            target = self.label()
            temp = f"x{rng.choice(WRITABLE)}"
            self.emit(f"la {temp}, {target}", f"jr {temp}")
            self.emit(*operations(rng, 1, 3))
            self.place(target)
        else:
            target = self.label()
            self.emit(f"j {target}")
            self.emit(*operations(rng, 1, 3))
            self.place(target)


def main():
    parser = argparse.ArgumentParser(description="Write a random RV64 program with branches.")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--blocks", type=int, default=160)
    parser.add_argument("--passes", type=int, default=3)
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    program = Program(rng)
    program.functions = [f"function_{n}" for n in range(4)]

    # Set every register first, because random operations read them all
    program.lines = [f"# Random branchy program, seed {args.seed}", ".text", ".globl _start",
                     "_start:"]
    program.emit(*[f"li x{reg}, {value(rng)}" for reg in range(1, 32)])
    program.emit(f"li s0, {args.passes}")
    program.place("pass")
    for _ in range(args.blocks):
        program.block()
    program.emit("addi s0, s0, -1", "bnez s0, pass")
    program.emit("li a7, 93", "li a0, 0", "ecall")

    # Leaf functions, which keep ra, s0 and s1
    for name in program.functions:
        program.place(name)
        program.emit(*operations(rng, 2, 8))
        program.emit("ret")
    with open(args.output, "w") as f:
        f.write("\n".join(program.lines) + "\n")
    print(f"gen_branch: {args.output}: seed {args.seed}, {args.blocks} blocks, {args.passes} passes")


if __name__ == "__main__":
    main()
