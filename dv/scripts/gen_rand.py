#!/usr/bin/env python3
# Random mixed program generator

import argparse
import os
import random
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_alu import instruction as alu_instruction, value  # noqa: E402

# Register roles. Only the pool is written by random operations.
BASE = 30
LOAD_BASE = 31
COUNTER = 29
ADDRESS = 28
TARGET = 27
POOL = list(range(1, 27))
SOURCES = [0] + POOL

# Region A takes every access, region B only loads, so a fault on its page
# always has the load page-fault cause. Each base points at the region's middle.
REGION_BYTES = 4096
HALF = REGION_BYTES // 2

LOADS = {"lb": 1, "lbu": 1, "lh": 2, "lhu": 2, "lw": 4, "lwu": 4, "ld": 8}
STORES = {"sb": 1, "sh": 2, "sw": 4, "sd": 8}
AMOS = "swap add xor and or min max minu maxu".split()
ORDERING = ["", "", ".aq", ".rl", ".aqrl"]
CONDITIONS = "beq bne blt bge bltu bgeu".split()
FENCES = ["fence", "fence rw, rw", "fence r, rw", "fence w, w", "fence rw, w", "fence.tso"]

# Load-store mode. Loads of the remote page write a sink that nothing reads,
# because the cache model may rewrite the page every cycle.
REMOTE_BASE = 26
REMOTE_SINK = 25
REMOTE_DWORDS = 8
LSU_POOL = list(range(1, 25))
MULDIV = "mul mulh mulhu mulw div divu rem remu divw remuw".split()
ORDERED_CONDITIONS = "blt bge bltu bgeu".split()


class Program:
    def __init__(self, rng, misaligned):
        self.rng = rng
        self.misaligned = misaligned
        self.half = HALF
        self.lines = []
        self.labels = 0
        self.pool = POOL
        self.sources = SOURCES

    def label(self, kind):
        self.labels += 1
        return f".L{kind}{self.labels}"

    def emit(self, text):
        self.lines.append(f"  {text}")

    def place(self, label):
        self.lines.append(f"{label}:")

    def reg(self):
        return f"x{self.rng.choice(self.pool)}"

    def source(self):
        return f"x{self.rng.choice(self.sources)}"

    # Offset from a base in the middle of a region, aligned to the size or not
    def offset(self, size):
        rng = self.rng
        if size > 1 and rng.random() < self.misaligned:
            return rng.randrange(-self.half, self.half - size + 1)
        return rng.randrange(-self.half // size, self.half // size) * size

    # Leave an address in ADDRESS that depends on a pool register, sometimes
    # through a multiply or divide, so stores and loads resolve late
    def late_address(self, size):
        rng = self.rng
        source = self.source()
        if rng.random() < 0.4:
            self.emit(f"{rng.choice(('mul', 'divu', 'remu', 'mulhu'))} x{ADDRESS}, {source}, "
                      f"{self.source()}")
            source = f"x{ADDRESS}"
        mask = (self.half - 1) if size > 1 and rng.random() < self.misaligned else (self.half - 1) & -size
        self.emit(f"andi x{ADDRESS}, {source}, {mask}")
        self.emit(f"add x{ADDRESS}, x{ADDRESS}, x{BASE}")
        return rng.randrange(-self.half // 8, 0) * 8

    def load(self):
        rng = self.rng
        name = rng.choice(list(LOADS))
        size = LOADS[name]
        roll = rng.random()
        if roll < 0.15:
            self.emit(f"{name} {self.reg()}, {self.offset(size)}(x{LOAD_BASE})")
        elif roll < 0.35:
            displacement = self.late_address(size)
            self.emit(f"{name} {self.reg()}, {displacement}(x{ADDRESS})")
        else:
            self.emit(f"{name} {self.reg()}, {self.offset(size)}(x{BASE})")

    def store(self):
        rng = self.rng
        name = rng.choice(list(STORES))
        size = STORES[name]
        if rng.random() < 0.25:
            displacement = self.late_address(size)
            self.emit(f"{name} {self.source()}, {displacement}(x{ADDRESS})")
        else:
            self.emit(f"{name} {self.source()}, {self.offset(size)}(x{BASE})")

    def aligned_address(self, size):
        offset = self.rng.randrange(-self.half // size, self.half // size) * size
        self.emit(f"addi x{ADDRESS}, x{BASE}, {offset}")
        return offset

    def amo(self):
        rng = self.rng
        suffix = rng.choice(("w", "d"))
        self.aligned_address(4 if suffix == "w" else 8)
        rd = "x0" if rng.random() < 0.1 else self.reg()
        self.emit(f"amo{rng.choice(AMOS)}.{suffix}{rng.choice(ORDERING)} {rd}, {self.source()}, "
                  f"(x{ADDRESS})")

    # LR and SC to one address, with nothing between them that writes its
    # doubleword, because QEMU and the block keep the reservation differently
    def lr_sc(self):
        rng = self.rng
        suffix = rng.choice(("w", "d"))
        size = 4 if suffix == "w" else 8
        roll = rng.random()
        if roll < 0.15:
            self.aligned_address(size)
            self.emit(f"sc.{suffix}{rng.choice(ORDERING)} {self.reg()}, {self.source()}, "
                      f"(x{ADDRESS})")
            return
        offset = self.aligned_address(size)
        self.emit(f"lr.{suffix}{rng.choice(ORDERING)} {self.reg()}, (x{ADDRESS})")
        for _ in range(rng.randrange(4)):
            if rng.random() < 0.3:
                self.emit(f"ld {self.reg()}, {self.offset(8) & -8}(x{BASE})")
            elif rng.random() < 0.2:
                # A store to another doubleword leaves the reservation alone
                other = offset & -8
                while abs(other - (offset & -8)) < 16:
                    other = rng.randrange(-self.half // 8, self.half // 8) * 8
                self.emit(f"sd {self.source()}, {other}(x{BASE})")
            else:
                self.emit(alu_instruction(rng, self.pool, self.sources))
        if roll < 0.3:
            # SC to another doubleword fails in both, and ends the reservation
            other = offset
            while (other >> 3) == (offset >> 3):
                other = rng.randrange(-self.half // size, self.half // size) * size
            self.emit(f"addi x{ADDRESS}, x{BASE}, {other}")
        self.emit(f"sc.{suffix}{rng.choice(ORDERING)} {self.reg()}, {self.source()}, (x{ADDRESS})")

    def branch(self, depth):
        rng = self.rng
        skip = self.label("skip")
        self.emit(f"{rng.choice(CONDITIONS)} {self.source()}, {self.source()}, {skip}")
        self.straight(rng.randrange(1, 5), depth + 1)
        self.place(skip)

    def jump(self, depth):
        rng = self.rng
        target = self.label("jump")
        link = rng.choice(("x0", self.reg(), f"x{TARGET}"))
        if rng.random() < 0.5:
            self.emit(f"jal {link}, {target}")
        else:
            self.emit(f"la x{TARGET}, {target}")
            self.emit(f"jalr {link if link != f'x{TARGET}' else 'x0'}, 0(x{TARGET})")
        self.straight(rng.randrange(0, 3), depth + 1)
        self.place(target)

    def operation(self, depth):
        rng = self.rng
        roll = rng.random()
        if roll < 0.42:
            self.emit(alu_instruction(rng, self.pool, self.sources))
        elif roll < 0.62:
            self.load()
        elif roll < 0.78:
            self.store()
        elif roll < 0.83:
            self.amo()
        elif roll < 0.87:
            self.lr_sc()
        elif roll < 0.94 and depth < 2:
            self.branch(depth)
        elif roll < 0.97 and depth < 2:
            self.jump(depth)
        elif roll < 0.98:
            self.emit(rng.choice(FENCES))
        else:
            self.emit(alu_instruction(rng, self.pool, self.sources))

    def straight(self, count, depth=0):
        for _ in range(count):
            self.operation(depth)

    def loop(self, count, iterations):
        top = self.label("loop")
        self.emit(f"li x{COUNTER}, {iterations}")
        self.place(top)
        self.straight(count)
        self.emit(f"addi x{COUNTER}, x{COUNTER}, -1")
        self.emit(f"bnez x{COUNTER}, {top}")


class OrderProgram(Program):
    """Memory-heavy mix on a small window around the page boundary between the regions."""

    def __init__(self, rng, misaligned, window):
        super().__init__(rng, misaligned)
        self.half = window // 2

    def operation(self, depth):
        rng = self.rng
        roll = rng.random()
        if roll < 0.22:
            self.emit(alu_instruction(rng, self.pool, self.sources))
        elif roll < 0.58:
            self.load()
        elif roll < 0.86:
            self.store()
        elif roll < 0.90:
            self.amo()
        elif roll < 0.93:
            self.lr_sc()
        elif roll < 0.95:
            self.emit(rng.choice(FENCES))
        elif roll < 0.985 and depth < 2:
            self.branch(depth)
        elif depth < 2:
            self.jump(depth)
        else:
            self.load()


class LsuProgram(OrderProgram):
    """Dense accesses on a few doublewords around the page boundary, with
    data-dependent branches, late store data and loads of the remote page."""

    def __init__(self, rng, misaligned, window, mark_share, burst_share=0.0):
        super().__init__(rng, misaligned, window)
        self.pool = LSU_POOL
        self.sources = [0] + LSU_POOL
        self.mark_share = mark_share
        self.burst_share = burst_share
        self.marks = 0

    # Six to twelve loads in a row, whose answers can reach one cluster
    # together. The random stream is drawn from only when bursts are asked for,
    # so programs without them stay as they were.
    def burst(self):
        if self.burst_share <= 0 or self.rng.random() >= self.burst_share:
            return False
        for _ in range(self.rng.randrange(6, 13)):
            self.load()
        return True

    # Read back at least one byte of the given store
    def overlapping_load(self, offset, size):
        rng = self.rng
        name = rng.choice(list(LOADS))
        width = LOADS[name]
        first = max(-self.half, offset - width + 1)
        last = min(self.half - width, offset + size - 1)
        aligned = [o for o in range(first, last + 1) if o % width == 0]
        if aligned and rng.random() >= self.misaligned:
            place = rng.choice(aligned)
        else:
            place = rng.randrange(first, last + 1)
        rd = self.reg()
        base = rng.choice((BASE, LOAD_BASE))
        self.emit(f"{name} {rd}, {place}(x{base})")
        return rd

    # Store a multiply or divide result and read it back soon after, so the
    # store's data arrives after younger loads of its bytes have issued
    def late_store(self):
        rng = self.rng
        data = self.reg()
        self.emit(f"{rng.choice(MULDIV)} {data}, {self.source()}, {self.source()}")
        if rng.random() < 0.4:
            self.emit(f"{rng.choice(MULDIV)} {data}, {data}, {self.source()}")
        name = rng.choice(list(STORES))
        size = STORES[name]
        offset = self.offset(size)
        self.emit(f"{name} {data}, {offset}(x{BASE})")
        for _ in range(rng.randrange(3)):
            if rng.random() < 0.5:
                self.store()
            else:
                self.emit(alu_instruction(rng, self.pool, self.sources))
        return self.overlapping_load(offset, size)

    # Load from the remote page, sometimes repeatedly or behind a late
    # address, so that loads of one doubleword execute out of order
    def remote_load(self):
        rng = self.rng
        if rng.random() < 0.35:
            self.emit(f"{rng.choice(('mul', 'divu', 'remu'))} x{ADDRESS}, {self.source()}, "
                      f"{self.source()}")
            self.emit(f"andi x{ADDRESS}, x{ADDRESS}, {(REMOTE_DWORDS - 1) * 8}")
            self.emit(f"add x{ADDRESS}, x{ADDRESS}, x{REMOTE_BASE}")
            self.emit(f"ld x{REMOTE_SINK}, 0(x{ADDRESS})")
        offset = rng.randrange(REMOTE_DWORDS) * 8
        for _ in range(rng.randrange(1, 4)):
            self.emit(f"ld x{REMOTE_SINK}, {offset}(x{REMOTE_BASE})")

    # Fill a branch arm, which is a wrong path whenever the branch is
    # mispredicted
    def arm_operation(self, depth):
        rng = self.rng
        if self.burst():
            return
        roll = rng.random()
        if roll < 0.32:
            self.load()
        elif roll < 0.58:
            self.store()
        elif roll < 0.64:
            self.amo()
        elif roll < 0.69:
            self.lr_sc()
        elif roll < 0.83:
            self.late_store()
        elif roll < 0.90 and depth < 2:
            self.decision(depth)
        else:
            self.emit(alu_instruction(rng, self.pool, self.sources))

    # Branch on loaded data into one of two arms of memory operations. A
    # branch at an mp_ label is always mispredicted by the front-end model.
    def decision(self, depth):
        rng = self.rng
        other = self.label("else")
        end = self.label("end")
        if rng.random() < 0.4:
            value = self.late_store()
        else:
            name = rng.choice(list(LOADS))
            value = self.reg()
            self.emit(f"{name} {value}, {self.offset(LOADS[name])}(x{BASE})")
        if rng.random() < 0.5:
            test = self.reg()
            self.emit(f"andi {test}, {value}, {1 << rng.randrange(11)}")
            branch = f"{rng.choice(('beqz', 'bnez'))} {test}, {other}"
        else:
            branch = f"{rng.choice(ORDERED_CONDITIONS)} {value}, {self.source()}, {other}"
        if rng.random() < self.mark_share:
            self.marks += 1
            self.place(f"mp_{self.marks}")
        self.emit(branch)
        for _ in range(rng.randrange(1, 5)):
            self.arm_operation(depth + 1)
        self.emit(f"j {end}")
        self.place(other)
        for _ in range(rng.randrange(1, 5)):
            self.arm_operation(depth + 1)
        self.place(end)

    def operation(self, depth):
        rng = self.rng
        if self.burst():
            return
        roll = rng.random()
        if roll < 0.15:
            self.emit(alu_instruction(rng, self.pool, self.sources))
        elif roll < 0.40:
            self.load()
        elif roll < 0.58:
            self.store()
        elif roll < 0.68:
            self.late_store()
        elif roll < 0.70:
            self.amo()
        elif roll < 0.715:
            self.lr_sc()
        elif roll < 0.785:
            self.remote_load()
        elif roll < 0.79:
            self.emit(rng.choice(FENCES))
        elif roll < 0.96 and depth < 2:
            self.decision(depth)
        elif depth < 2:
            self.jump(depth)
        else:
            self.load()


def region(rng, name):
    lines = [".balign 4096", f"{name}:"]
    for _ in range(REGION_BYTES // 32):
        lines.append("  .dword " + ", ".join(f"{rng.getrandbits(64):#018x}" for _ in range(4)))
    return lines


def main():
    parser = argparse.ArgumentParser(description="Write a random RV64 program with memory access.")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=1500, help="static operations")
    parser.add_argument("--misaligned", type=float, default=0.2, help="misaligned share")
    parser.add_argument("--rvc", action="store_true", help="let the assembler compress")
    parser.add_argument("--window", type=int, default=0,
                        help="bytes around the page boundary that every access falls in (power of 2)")
    parser.add_argument("--lsu", action="store_true",
                        help="load-store mode on the window, with mispredicted branches and remote loads")
    parser.add_argument("--mark", type=float, default=0.5,
                        help="share of load-store mode branches at an mp_ label")
    parser.add_argument("--load-burst", type=float, default=0.0,
                        help="share of load-store mode operations that are a run of six to twelve loads")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    if args.lsu:
        program = LsuProgram(rng, args.misaligned, args.window or 32, args.mark, args.load_burst)
    elif args.window:
        program = OrderProgram(rng, args.misaligned, args.window)
    else:
        program = Program(rng, args.misaligned)

    # Set the bases and every pool register first. A window is centred on the
    # start of region B, so its accesses split across the page boundary.
    if args.lsu:
        program.emit("la x{}, region_b".format(BASE))
        program.emit("la x{}, region_b".format(LOAD_BASE))
        program.emit("la x{}, region_r".format(REMOTE_BASE))
    elif args.window:
        program.emit("la x{}, region_b".format(BASE))
        program.emit("la x{}, region_b".format(LOAD_BASE))
    else:
        program.emit("la x{}, region_a + {}".format(BASE, HALF))
        program.emit("la x{}, region_b + {}".format(LOAD_BASE, HALF))
    for reg in program.pool:
        program.emit(f"li x{reg}, {value(rng)}")

    # Straight runs and short loops until the count is spent
    left = args.count
    while left > 0:
        size = min(left, rng.randrange(10, 60))
        if rng.random() < 0.3:
            program.loop(size, rng.randrange(2, 6))
        else:
            program.straight(size)
        left -= size

    kind = "load-store" if args.lsu else "mixed"
    lines = [f"# Random {kind} program, seed {args.seed}"]
    if not args.rvc:
        lines.append(".option norvc")
    lines += [".text", ".globl _start", "_start:"] + program.lines
    lines += ["  li a7, 93", "  li a0, 0", "  ecall", "", ".data"]
    lines += region(rng, "region_a") + region(rng, "region_b")

    # The remote page, which only the remote loads read
    if args.lsu:
        lines += region(rng, "region_r")
    lines += [""]
    with open(args.output, "w") as f:
        f.write("\n".join(lines))
    print(f"gen_rand: {args.output}: seed {args.seed}, {args.count} operations")


if __name__ == "__main__":
    main()
