#!/usr/bin/env python3
"""QEMU execution log to commit trace."""

import argparse
import fcntl
import os
import re
import struct
import subprocess
import sys
import tempfile
import time

LINK_REGS = (1, 5)
MASK64 = (1 << 64) - 1
ECALL = 0x00000073

LOAD_WIDTHS = {
    0: (1, True),
    1: (2, True),
    2: (4, True),
    3: (8, True),
    4: (1, False),
    5: (2, False),
    6: (4, False),
}


class TraceError(Exception):
    pass


def sign_extend(value, bits):
    value &= (1 << bits) - 1
    if value >> (bits - 1):
        value -= 1 << bits
    return value


def bits(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


class Image:
    """Loadable segments of a static ELF64 little-endian RISC-V executable."""

    def __init__(self, path):
        with open(path, "rb") as handle:
            data = handle.read()
        if data[:4] != b"\x7fELF" or data[4] != 2 or data[5] != 1:
            raise TraceError(f"{path}: not a little-endian ELF64 file")
        machine = struct.unpack_from("<H", data, 18)[0]
        if machine != 243:
            raise TraceError(f"{path}: e_machine {machine} is not RISC-V")
        phoff = struct.unpack_from("<Q", data, 32)[0]
        phentsize, phnum = struct.unpack_from("<HH", data, 54)
        self.segments = []
        for index in range(phnum):
            base = phoff + index * phentsize
            p_type, _flags, p_offset, p_vaddr = struct.unpack_from("<IIQQ", data, base)
            p_filesz = struct.unpack_from("<Q", data, base + 32)[0]
            if p_type == 1 and p_filesz:
                self.segments.append((p_vaddr, data[p_offset:p_offset + p_filesz]))

    def halfword(self, address):
        for vaddr, blob in self.segments:
            offset = address - vaddr
            if 0 <= offset and offset + 2 <= len(blob):
                return struct.unpack_from("<H", blob, offset)[0]
        raise TraceError(f"pc {address:x} is outside the loaded image")

    def fetch(self, address):
        low = self.halfword(address)
        if low & 3 != 3:
            return low, 2
        return low | (self.halfword(address + 2) << 16), 4


class Decoded:
    """Control-flow and load facts of one instruction."""

    __slots__ = ("size", "kind", "cond", "rs1", "rs2", "imm", "load_rd", "load_width", "load_signed")

    def __init__(self, size):
        self.size = size
        self.kind = "N"
        self.cond = None
        self.rs1 = 0
        self.rs2 = 0
        self.imm = 0
        self.load_rd = None
        self.load_width = 0
        self.load_signed = False


def classify_jalr(entry, rd, rs1):
    if rd == 0:
        entry.kind = "R" if rs1 in LINK_REGS else "I"
    else:
        entry.kind = "K"


def decode32(word, pc):
    entry = Decoded(4)
    opcode = word & 0x7F
    rd = bits(word, 11, 7)
    funct3 = bits(word, 14, 12)
    rs1 = bits(word, 19, 15)
    rs2 = bits(word, 24, 20)

    # Decode conditional branches
    if opcode == 0x63:
        if funct3 in (2, 3):
            raise TraceError(f"pc {pc:x}: reserved branch encoding {word:08x}")
        entry.kind = "B"
        entry.cond = funct3
        entry.rs1 = rs1
        entry.rs2 = rs2
        imm = (bits(word, 31, 31) << 12) | (bits(word, 7, 7) << 11) | (bits(word, 30, 25) << 5) | (bits(word, 11, 8) << 1)
        entry.imm = sign_extend(imm, 13)

    # Decode jumps
    elif opcode == 0x6F:
        entry.kind = "C" if rd in LINK_REGS else "J"
        imm = (bits(word, 31, 31) << 20) | (bits(word, 19, 12) << 12) | (bits(word, 20, 20) << 11) | (bits(word, 30, 21) << 1)
        entry.imm = sign_extend(imm, 21)
    elif opcode == 0x67:
        entry.rs1 = rs1
        entry.imm = sign_extend(bits(word, 31, 20), 12)
        classify_jalr(entry, rd, rs1)

    # Decode integer loads
    elif opcode == 0x03:
        if funct3 not in LOAD_WIDTHS:
            raise TraceError(f"pc {pc:x}: reserved load encoding {word:08x}")
        if rd != 0:
            entry.load_rd = rd
            entry.load_width, entry.load_signed = LOAD_WIDTHS[funct3]

    # Refuse loads whose value the log does not show
    elif opcode in (0x07, 0x2F):
        raise TraceError(f"pc {pc:x}: floating-point or atomic access {word:08x} is not supported in workloads")
    return entry


def decode16(half, pc):
    entry = Decoded(2)
    quadrant = half & 3
    funct3 = bits(half, 15, 13)
    if half == 0:
        raise TraceError(f"pc {pc:x}: illegal all-zero instruction")

    # Quadrant 0 loads
    if quadrant == 0:
        if funct3 in (1, 5):
            raise TraceError(f"pc {pc:x}: floating-point access {half:04x} is not supported in workloads")
        if funct3 == 2:
            entry.load_rd, entry.load_width, entry.load_signed = 8 + bits(half, 4, 2), 4, True
        elif funct3 == 3:
            entry.load_rd, entry.load_width, entry.load_signed = 8 + bits(half, 4, 2), 8, True

    # Quadrant 1 jumps and branches
    elif quadrant == 1:
        if funct3 == 5:
            entry.kind = "J"
            imm = (bits(half, 12, 12) << 11) | (bits(half, 8, 8) << 10) | (bits(half, 10, 9) << 8) | (bits(half, 6, 6) << 7) \
                | (bits(half, 7, 7) << 6) | (bits(half, 2, 2) << 5) | (bits(half, 11, 11) << 4) | (bits(half, 5, 3) << 1)
            entry.imm = sign_extend(imm, 12)
        elif funct3 in (6, 7):
            entry.kind = "B"
            entry.cond = 0 if funct3 == 6 else 1
            entry.rs1 = 8 + bits(half, 9, 7)
            entry.rs2 = 0
            imm = (bits(half, 12, 12) << 8) | (bits(half, 6, 5) << 6) | (bits(half, 2, 2) << 5) | (bits(half, 11, 10) << 3) | (bits(half, 4, 3) << 1)
            entry.imm = sign_extend(imm, 9)

    # Quadrant 2 stack loads and register jumps
    elif quadrant == 2:
        rd = bits(half, 11, 7)
        rs2 = bits(half, 6, 2)
        if funct3 == 1:
            raise TraceError(f"pc {pc:x}: floating-point access {half:04x} is not supported in workloads")
        if funct3 in (2, 3):
            if rd == 0:
                raise TraceError(f"pc {pc:x}: reserved stack load {half:04x}")
            entry.load_rd, entry.load_width, entry.load_signed = rd, 4 if funct3 == 2 else 8, True
        elif funct3 == 4 and rs2 == 0 and rd != 0:
            entry.rs1 = rd
            classify_jalr(entry, 1 if bits(half, 12, 12) else 0, rd)
    return entry


class Converter:
    def __init__(self, image):
        self.image = image
        self.cache = {}

    def decode(self, pc):
        entry = self.cache.get(pc)
        if entry is None:
            word, size = self.image.fetch(pc)
            entry = decode32(word, pc) if size == 4 else decode16(word, pc)
            self.cache[pc] = entry
        return entry

    def line(self, pc, before, after, next_pc):
        entry = self.decode(pc)
        size = entry.size
        taken = 0
        target = 0

        # Check the outcome against the registers before the instruction
        if entry.kind == "B":
            a = before[entry.rs1]
            b = before[entry.rs2]
            sa = sign_extend(a, 64)
            sb = sign_extend(b, 64)
            outcome = (a == b, a != b, None, None, sa < sb, sa >= sb, a < b, a >= b)[entry.cond]
            expected = (pc + entry.imm) & MASK64 if outcome else pc + size
            taken = 1 if outcome else 0
        elif entry.kind in ("J", "C"):
            expected = (pc + entry.imm) & MASK64
            taken = 1
        elif entry.kind in ("R", "I", "K"):
            expected = (before[entry.rs1] + entry.imm) & MASK64 & ~1
            taken = 1
        else:
            expected = pc + size
        if expected != next_pc:
            raise TraceError(f"pc {pc:x}: next pc {next_pc:x} differs from decoded {expected:x}")
        if taken:
            target = next_pc

        # Take the load value from the destination after the instruction
        is_load = 0
        value = 0
        if entry.load_rd is not None:
            is_load = 1
            value = after[entry.load_rd]
            width = entry.load_width * 8
            if width < 64:
                extended = sign_extend(value, width) & MASK64 if entry.load_signed else value & ((1 << width) - 1)
                if extended != value:
                    raise TraceError(f"pc {pc:x}: load result {value:016x} is not a {width}-bit extension")
        return f"{pc:x} {size:x} {entry.kind} {taken:x} {target:x} {is_load:x} {value:016x}\n"


REG_NAMES = ("zero", "ra", "sp", "gp", "tp", "t0", "t1", "t2", "s0", "s1", "a0", "a1", "a2", "a3", "a4", "a5",
             "a6", "a7", "s2", "s3", "s4", "s5", "s6", "s7", "s8", "s9", "s10", "s11", "t3", "t4", "t5", "t6")
HEX64 = "([0-9a-f]{16})"


def record_pattern():
    """Exact text of one log record: exec header, pc and the 32 integer registers."""
    parts = [r"Trace \d+: 0x[0-9a-f]+ \[[0-9a-f]+/" + HEX64 + r"/[0-9a-f]+/[0-9a-f]+\][^\n]*\n",
             r" pc       " + HEX64 + r"\n"]
    for index, name in enumerate(REG_NAMES):
        parts.append(re.escape(f" {f'x{index}/{name}':<8} ") + HEX64)
        if index % 4 == 3:
            parts.append(r"\n")
    return re.compile("".join(parts))


RECORD = record_pattern()
CHUNK = 1 << 22


class State:
    """Program counter and register text of one record, parsed on demand."""

    __slots__ = ("pc", "match")

    def __init__(self, match):
        self.pc = int(match.group(1), 16)
        if int(match.group(2), 16) != self.pc:
            raise TraceError(f"record at pc {self.pc:x} shows a different pc line")
        self.match = match

    def __getitem__(self, index):
        return int(self.match.group(3 + index), 16)


def read_states(stream):
    """Yield a State for every record in the log, refusing any other text."""
    buffer = ""
    position = 0
    done = False
    records = 0
    while True:
        match = RECORD.match(buffer, position)
        if match is None:
            if done:
                if position == len(buffer):
                    return
                text = buffer[position:position + 200].splitlines()[0] if position < len(buffer) else ""
                raise TraceError(f"log record {records + 1}: cannot parse {text!r}")
            chunk = stream.read(CHUNK)
            done = not chunk
            buffer = buffer[position:] + chunk
            position = 0
            continue
        position = match.end()
        records += 1
        yield State(match)


def convert(elf, out_path, qemu, limit):
    image = Image(elf)
    converter = Converter(image)
    read_fd, write_fd = os.pipe()

    # Widen the pipe so QEMU and the parser overlap instead of taking turns
    fcntl.fcntl(write_fd, fcntl.F_SETPIPE_SZ, 1 << 20)
    command = [qemu, "-one-insn-per-tb", "-d", "exec,cpu,nochain", "-D", f"/dev/fd/{write_fd}", elf]
    errors = tempfile.TemporaryFile()
    process = subprocess.Popen(command, pass_fds=(write_fd,), stdin=subprocess.DEVNULL,
                               stdout=subprocess.DEVNULL, stderr=errors, env={})
    os.close(write_fd)
    count = 0
    temp_path = f"{out_path}.{os.getpid()}.tmp"
    try:
        with os.fdopen(read_fd, "r", buffering=1 << 20) as log, open(temp_path, "w") as out:
            previous = None
            for state in read_states(log):
                if previous is not None:
                    out.write(converter.line(previous.pc, previous, state, state.pc))
                    count += 1
                    if count > limit:
                        raise TraceError(f"more than {limit} instructions")
                previous = state
            if previous is None:
                raise TraceError("the log holds no instruction")

            # Close the trace with the final exit call
            if image.fetch(previous.pc) != (ECALL, 4):
                raise TraceError(f"last instruction at {previous.pc:x} is not the exit call")
            out.write(f"{previous.pc:x} 4 N 0 0 0 {0:016x}\n")
            count += 1
        process.wait(timeout=60)
        if process.returncode != 0:
            errors.seek(0)
            message = errors.read().decode(errors="replace").strip()
            raise TraceError(f"{qemu} exited with {process.returncode}: {message}")
        os.replace(temp_path, out_path)
    except BaseException:
        process.kill()
        process.wait()
        if os.path.exists(temp_path):
            os.unlink(temp_path)
        raise
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("elf")
    parser.add_argument("trace")
    parser.add_argument("--qemu", default="qemu-riscv64")
    parser.add_argument("--limit", type=int, default=2_000_000, help="instruction count that aborts the run")
    args = parser.parse_args()
    name = os.path.basename(args.trace)
    print(f"trace: {name}: running {args.elf}", flush=True)
    start = time.monotonic()
    try:
        count = convert(args.elf, args.trace, args.qemu, args.limit)
    except (TraceError, OSError, subprocess.SubprocessError) as error:
        print(f"trace: {name}: FAILED: {error}", file=sys.stderr, flush=True)
        return 1
    print(f"trace: {name}: {count} instructions in {time.monotonic() - start:.1f} s", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
