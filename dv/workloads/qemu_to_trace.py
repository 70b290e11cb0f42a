#!/usr/bin/env python3
"""Commit trace of a QEMU user-mode run."""

import argparse
import os
import re
import subprocess
import sys

LINKS = ("ra", "t0")
BRANCHES = ("beq", "bne", "blt", "bge", "bltu", "bgeu", "c.beqz", "c.bnez")
LOADS = ("lb", "lh", "lw", "ld", "lbu", "lhu", "lwu", "c.lw", "c.ld", "c.lwsp", "c.ldsp")
REFUSED = ("fl", "c.fl", "amo", "lr.", "sc.")
REGS = ("zero ra sp gp tp t0 t1 t2 s0 s1 a0 a1 a2 a3 a4 a5 a6 a7 s2 s3 s4 s5 s6 s7 s8 s9 s10 s11 "
        "t3 t4 t5 t6").split()
LISTING = re.compile(r"^\s*([0-9a-f]+):\t([0-9a-f]+)\s+\t(\S+)\t?([^#<\n]*)", re.M)


def kind_of(mnemonic, operands):
    """Trace kind of an instruction, by the link-register rules."""
    if mnemonic in BRANCHES:
        return "B"
    if mnemonic == "c.j":
        return "J"
    if mnemonic == "jal":
        return "C" if operands[0] in LINKS else "J"
    if mnemonic == "c.jr":
        return "R" if operands[0] in LINKS else "I"
    if mnemonic == "c.jalr" or (mnemonic == "jalr" and operands[0] != "zero"):
        return "K"
    if mnemonic == "jalr":
        return "R" if operands[1].split("(")[-1].rstrip(")") in LINKS else "I"
    return "N"


def decode(objdump, elf):
    """Map each code address to its size, kind and load destination."""
    listing = subprocess.run([objdump, "-d", "-M", "no-aliases", elf], check=True, capture_output=True,
                             text=True).stdout
    code = {}
    for address, encoding, mnemonic, text in LISTING.findall(listing):
        operands = [operand.strip() for operand in text.split(",")]
        load = mnemonic in LOADS and operands[0] != "zero"
        code[int(address, 16)] = (len(encoding) // 2, kind_of(mnemonic, operands),
                                  REGS.index(operands[0]) if load else None, mnemonic)
    return code


def states(log):
    """Yield the pc and the 32 register fields before every instruction."""
    pc, regs = None, []
    for line in log:
        if line.startswith(" pc "):
            pc, regs = int(line.split()[1], 16), []
        elif line.startswith(" x"):
            regs += line.split()[1::2]
            if len(regs) == 32:
                yield pc, regs
        elif not line.startswith("Trace "):
            raise ValueError(f"unexpected log line {line.strip()!r}")


def convert(args):
    code = decode(args.objdump, args.elf)

    # Run QEMU with its log on a pipe, one instruction per block
    read_end, write_end = os.pipe()
    qemu = subprocess.Popen([args.qemu, "-one-insn-per-tb", "-d", "exec,cpu,nochain", "-D", f"/dev/fd/{write_end}",
                             args.elf], pass_fds=(write_end,), stdin=subprocess.DEVNULL,
                            stdout=subprocess.DEVNULL, env={})
    os.close(write_end)

    # Write one line per instruction, from its state and the next one
    count = 0
    previous = None
    with os.fdopen(read_end) as log, open(f"{args.trace}.tmp", "w") as out:
        for pc, regs in states(log):
            if previous is not None:
                size, kind, load, mnemonic = code[previous]
                if mnemonic.startswith(REFUSED):
                    raise ValueError(f"pc {previous:x}: {mnemonic} is not supported in workloads")
                taken = kind != "N" and (kind != "B" or pc != previous + size)
                value = int(regs[load], 16) if load is not None else 0
                out.write(f"{previous:x} {size} {kind} {taken:d} {pc if taken else 0:x} {load is not None:d} "
                          f"{value:016x}\n")
                count += 1
                if count > args.limit:
                    qemu.kill()
                    raise ValueError(f"more than {args.limit} instructions")
            previous = pc

        # End on the exit call, which leaves no state behind it
        if previous is None or code[previous][3] != "ecall":
            raise ValueError("the run does not end on the exit call")
        out.write(f"{previous:x} 4 N 0 0 0 {0:016x}\n")
    if qemu.wait() != 0:
        raise ValueError(f"{args.qemu} exited with {qemu.returncode}")
    os.replace(f"{args.trace}.tmp", args.trace)
    return count + 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("elf")
    parser.add_argument("trace")
    parser.add_argument("--qemu", default="qemu-riscv64")
    parser.add_argument("--objdump", default="riscv64-unknown-elf-objdump")
    parser.add_argument("--limit", type=int, default=2_000_000, help="instruction count that stops the run")
    args = parser.parse_args()
    name = os.path.basename(args.trace)
    print(f"trace: {name}: running {args.elf}", flush=True)
    try:
        count = convert(args)
    except (ValueError, KeyError, OSError, subprocess.SubprocessError) as error:
        print(f"trace: {name}: FAILED: {error!r}", flush=True)
        return 1
    print(f"trace: {name}: {count} instructions", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
