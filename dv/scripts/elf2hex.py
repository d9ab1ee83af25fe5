#!/usr/bin/env python3
# Program image from an ELF file
# Format: a $readmemh file of 64-bit little-endian doublewords, one per line.
# An "@" line gives the doubleword index (byte address / 8) of the next line,
# and the first line is the comment "// entry <hex>" with the entry point.

import struct
import sys


def load_elf(path):
    """Return (entry, {byte address: byte}) for the loadable segments."""
    with open(path, "rb") as f:
        data = f.read()
    if data[:4] != b"\x7fELF" or data[4] != 2 or data[5] != 1:
        sys.exit(f"{path}: not a 64-bit little-endian ELF file")
    entry, phoff = struct.unpack_from("<QQ", data, 24)
    phentsize, phnum = struct.unpack_from("<HH", data, 54)
    image = {}
    for i in range(phnum):
        kind, _, offset, vaddr, _, filesz, memsz, _ = struct.unpack_from(
            "<IIQQQQQQ", data, phoff + i * phentsize)
        if kind != 1:
            continue
        body = data[offset:offset + filesz] + bytes(memsz - filesz)
        for j, byte in enumerate(body):
            image[vaddr + j] = byte
    return entry, image


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: elf2hex.py PROG.elf OUT.hex")
    entry, image = load_elf(sys.argv[1])

    # Group bytes into doublewords
    words = {}
    for addr, byte in image.items():
        words.setdefault(addr >> 3, [0] * 8)[addr & 7] = byte

    # Write runs of doublewords, with an address line at each gap
    lines = [f"// entry {entry:016x}"]
    expected = None
    for index in sorted(words):
        if index != expected:
            lines.append(f"@{index:x}")
        lines.append(bytes(words[index])[::-1].hex())
        expected = index + 1
    with open(sys.argv[2], "w") as f:
        f.write("\n".join(lines) + "\n")
    print(f"elf2hex: {sys.argv[2]}: {len(words)} doublewords, entry {entry:#x}")


if __name__ == "__main__":
    main()
