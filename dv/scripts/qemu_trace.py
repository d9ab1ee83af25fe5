#!/usr/bin/env python3
# Golden commit trace from QEMU
# Output: one line per retired instruction, in hex except rd:
#   PC WORD RD VALUE [STORE_ADDR STORE_DATA STORE_BYTES]
# WORD holds 16 bits for a compressed instruction, RD is decimal and 0 when
# nothing is written, and VALUE is rd after the instruction. The store fields
# follow plain stores and successful SCs. AMO stores are left out, because
# the stored value depends on memory that the CPU log does not show. The
# trace ends with the exit ecall (a7 = 93).

import os
import re
import subprocess
import sys
import tempfile

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from elf2hex import load_elf  # noqa: E402

REG = re.compile(r"x(\d+)/\S+\s+([0-9a-f]{16})")
RD_OPCODES = {0x37, 0x17, 0x6F, 0x67, 0x13, 0x1B, 0x33, 0x3B, 0x03, 0x2F}


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def compressed_dest(c):
    quadrant, funct3 = c & 3, c >> 13
    rd, rd_short, rs2 = (c >> 7) & 31, 8 + ((c >> 7) & 7), (c >> 2) & 31
    if quadrant == 0:
        return 8 + ((c >> 2) & 7) if funct3 in (0, 2, 3) else 0
    if quadrant == 1:
        return rd if funct3 <= 3 else rd_short if funct3 == 4 else 0
    if funct3 in (0, 2, 3):
        return rd
    if funct3 == 4:
        if rs2 != 0:
            return rd
        return 1 if (c >> 12) & 1 and rd != 0 else 0
    return 0


def dest(word):
    if word & 3 != 3:
        return compressed_dest(word)
    opcode, funct3 = word & 0x7F, (word >> 12) & 7
    if opcode in RD_OPCODES or (opcode == 0x73 and funct3 not in (0, 4)):
        return (word >> 7) & 31
    return 0


def store(word, before, rd_after):
    """Return (address, data, bytes) of the store made by word, or None."""
    if word & 3 != 3:
        c, quadrant, funct3 = word, word & 3, word >> 13
        if quadrant == 0 and funct3 in (6, 7):
            size = 4 if funct3 == 6 else 8
            offset = ((c >> 7) & 0x38) | ((c << 1) & 0x40 if size == 4 else (c << 1) & 0xC0)
            offset |= (c >> 4) & 4 if size == 4 else 0
            base, src = before[8 + ((c >> 7) & 7)], before[8 + ((c >> 2) & 7)]
        elif quadrant == 2 and funct3 in (6, 7):
            size = 4 if funct3 == 6 else 8
            if size == 4:
                offset = ((c >> 7) & 0x3C) | ((c >> 1) & 0xC0)
            else:
                offset = ((c >> 7) & 0x38) | ((c >> 1) & 0x1C0)
            base, src = before[2], before[(c >> 2) & 31]
        else:
            return None
    else:
        opcode, funct3 = word & 0x7F, (word >> 12) & 7
        rs1, rs2 = before[(word >> 15) & 31], before[(word >> 20) & 31]
        if opcode == 0x23:
            size = 1 << (funct3 & 3)
            offset = sext(((word >> 25) << 5) | ((word >> 7) & 31), 12)
            base, src = rs1, rs2
        elif opcode == 0x2F and word >> 27 == 3 and (word >> 7) & 31 and rd_after == 0:
            size, offset, base, src = 4 if funct3 == 2 else 8, 0, rs1, rs2
        else:
            return None
    return (base + offset) & (2**64 - 1), src & ((1 << (8 * size)) - 1), size


def states(log):
    """Yield (pc, registers) for every CPU-state dump in the log."""
    pc, regs = None, [0] * 32
    with open(log) as f:
        for line in f:
            fields = line.split()
            if fields[:1] == ["pc"]:
                if pc is not None:
                    yield pc, regs
                pc, regs = int(fields[1], 16), [0] * 32
            else:
                for number, value in REG.findall(line):
                    regs[int(number)] = int(value, 16)
    if pc is not None:
        yield pc, regs


def fetch(image, pc):
    low = image.get(pc, 0) | image.get(pc + 1, 0) << 8
    if low & 3 != 3:
        return low
    return low | image.get(pc + 2, 0) << 16 | image.get(pc + 3, 0) << 24


def main():
    if len(sys.argv) not in (3, 4):
        sys.exit("usage: qemu_trace.py PROG.elf OUT.trace [QEMU]")
    elf, out = sys.argv[1], sys.argv[2]
    qemu = sys.argv[3] if len(sys.argv) == 4 else "qemu-riscv64"
    _, image = load_elf(elf)

    # Run one instruction per block so every instruction gets a state dump
    with tempfile.TemporaryDirectory() as tmp:
        log = os.path.join(tmp, "cpu.log")
        result = subprocess.run([qemu, "-one-insn-per-tb", "-d", "cpu,nochain", "-D", log, elf])
        if result.returncode != 0:
            sys.exit(f"qemu_trace: {elf} exited with status {result.returncode}")

        # Pair each dump with the next one, which holds the results
        lines, previous, done = [], None, False
        for pc, regs in states(log):
            if previous is not None:
                prev_pc, prev_regs = previous
                word = fetch(image, prev_pc)
                rd = dest(word)
                line = f"{prev_pc:016x} {word:08x} {rd:2d} {regs[rd] if rd else 0:016x}"
                access = store(word, prev_regs, regs[rd] if rd else None)
                if access:
                    line += f" {access[0]:016x} {access[1]:016x} {access[2]}"
                lines.append(line)
            previous = (pc, regs)
            if fetch(image, pc) == 0x73 and regs[17] == 93:
                lines.append(f"{pc:016x} {0x73:08x}  0 {0:016x}")
                done = True
                break
    if not done:
        sys.exit(f"qemu_trace: {elf} has no exit ecall in its CPU log")
    with open(out, "w") as f:
        f.write("\n".join(lines) + "\n")
    print(f"qemu_trace: {out}: {len(lines)} instructions")


if __name__ == "__main__":
    main()
