#!/usr/bin/env python3
# Random ALU program generator

import argparse
import random

TWO_SOURCE = (
    "add sub sll slt sltu xor srl sra or and addw subw sllw srlw sraw "
    "mul mulh mulhsu mulhu mulw div divu rem remu divw divuw remw remuw "
    "sh1add sh2add sh3add add.uw sh1add.uw sh2add.uw sh3add.uw "
    "andn orn xnor max maxu min minu rol ror rolw rorw").split()
ONE_SOURCE = "clz clzw ctz ctzw cpop cpopw sext.b sext.h zext.h rev8 orc.b".split()
IMM12 = "addi slti sltiu xori ori andi addiw".split()
SHIFT64 = "slli srli srai rori slli.uw".split()
SHIFT32 = "slliw srliw sraiw roriw".split()
SPECIAL = [0, 1, 2, -1, -2, 0x7FFFFFFF, 0x80000000, -0x80000000, 0xFFFFFFFF,
           0x7FFFFFFFFFFFFFFF, -0x8000000000000000, 0x00FF00FF00FF00FF]


def value(rng):
    """Pick a register value, often one of the corner values."""
    if rng.random() < 0.4:
        return rng.choice(SPECIAL)
    width = rng.choice((8, 16, 32, 64))
    return rng.getrandbits(width) - (1 << (width - 1)) * rng.getrandbits(1)


def instruction(rng, dests=None, sources=None):
    """Pick one operation, writing one of dests and reading sources (default every register)."""
    rd = f"x{rng.choice(dests) if dests else rng.randrange(1, 32)}"
    if sources:
        rs1, rs2 = f"x{rng.choice(sources)}", f"x{rng.choice(sources)}"
    else:
        rs1, rs2 = f"x{rng.randrange(32)}", f"x{rng.randrange(32)}"
    roll = rng.random()
    if roll < 0.45:
        return f"{rng.choice(TWO_SOURCE)} {rd}, {rs1}, {rs2}"
    if roll < 0.60:
        return f"{rng.choice(ONE_SOURCE)} {rd}, {rs1}"
    if roll < 0.78:
        return f"{rng.choice(IMM12)} {rd}, {rs1}, {rng.randrange(-2048, 2048)}"
    if roll < 0.88:
        return f"{rng.choice(SHIFT64)} {rd}, {rs1}, {rng.randrange(64)}"
    if roll < 0.94:
        return f"{rng.choice(SHIFT32)} {rd}, {rs1}, {rng.randrange(32)}"
    if roll < 0.97:
        return f"{rng.choice(('lui', 'auipc'))} {rd}, {rng.randrange(1 << 20)}"
    return f"li {rd}, {value(rng)}"


def main():
    parser = argparse.ArgumentParser(description="Write a random RV64 ALU program.")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=2000)
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    # Set every register first, so nothing depends on the loader's state
    lines = [f"# Random ALU program, seed {args.seed}", ".option norvc", ".text",
             ".globl _start", "_start:"]
    lines += [f"  li x{reg}, {value(rng)}" for reg in range(1, 32)]
    lines += [f"  {instruction(rng)}" for _ in range(args.count)]
    lines += ["  li a7, 93", "  li a0, 0", "  ecall", ""]
    with open(args.output, "w") as f:
        f.write("\n".join(lines))
    print(f"gen_alu: {args.output}: seed {args.seed}, {args.count} operations")


if __name__ == "__main__":
    main()
