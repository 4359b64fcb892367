#!/usr/bin/env python3
# =============================================================================
# gen_trace.py : memory access trace of a program under unicorn
# =============================================================================

import argparse
import os
import struct
import sys

import unicorn
from unicorn import riscv_const as rv

MEM_BASE = 0x8000_0000
MEM_SIZE = 0x0040_0000
LINE = 64
EBREAK = 0x0010_0073

LOAD_OPS = {0: ("lb", 1, "s"), 1: ("lh", 2, "s"), 2: ("lw", 4, "s"), 3: ("ld", 8, "z"),
            4: ("lbu", 1, "z"), 5: ("lhu", 2, "z"), 6: ("lwu", 4, "z")}
FP_LOAD_OPS = {1: ("flh", 2), 2: ("flw", 4), 3: ("fld", 8)}
STORE_OPS = {0: ("sb", 1), 1: ("sh", 2), 2: ("sw", 4), 3: ("sd", 8)}
FP_STORE_OPS = {1: ("fsh", 2), 2: ("fsw", 4), 3: ("fsd", 8)}
AMO_OPS = {0x00: "amoadd", 0x01: "amoswap", 0x02: "lr", 0x03: "sc", 0x04: "amoxor",
           0x08: "amoor", 0x0c: "amoand", 0x10: "amomin", 0x14: "amomax",
           0x18: "amominu", 0x1c: "amomaxu"}
FENCE_SET = "iorw"


class TraceError(Exception):
    pass


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def extend(raw, size, ext):
    mask64 = (1 << 64) - 1
    if size == 8:
        return raw
    if ext == "f":
        return raw | (mask64 ^ ((1 << (8 * size)) - 1))
    if ext == "s":
        return sext(raw, 8 * size) & mask64
    return raw


# =============================================================================
# ELF loading
# =============================================================================
def load_elf(path):
    with open(path, "rb") as handle:
        image = handle.read()
    if image[:4] != b"\x7fELF" or image[4] != 2 or image[18] != 243:
        raise TraceError(f"{path}: not a 64-bit RISC-V ELF file")
    entry, phoff = struct.unpack_from("<QQ", image, 24)
    phentsize, phnum = struct.unpack_from("<HH", image, 54)
    segments = []
    for index in range(phnum):
        kind, _, offset, _, paddr, filesz, memsz = struct.unpack_from(
            "<IIQQQQQ", image, phoff + index * phentsize)
        if kind != 1 or memsz == 0:
            continue
        if paddr < MEM_BASE or paddr + memsz > MEM_BASE + MEM_SIZE:
            raise TraceError(f"{path}: segment at {paddr:#x} lies outside memory")
        data = image[offset:offset + filesz] + bytes(memsz - filesz)
        segments.append((paddr, data))
    return entry, segments


# =============================================================================
# Decode of the memory instructions
# =============================================================================
def decode(word):
    """Return (mnemonic, kind, size, ext, rd_file) or None for a non-memory op."""
    opcode = word & 0x7f
    funct3 = (word >> 12) & 7
    if opcode == 0x03 and funct3 in LOAD_OPS:
        name, size, ext = LOAD_OPS[funct3]
        return name, "load", size, ext, "x"
    if opcode == 0x07 and funct3 in FP_LOAD_OPS:
        name, size = FP_LOAD_OPS[funct3]
        return name, "load", size, "f", "f"
    if opcode == 0x23 and funct3 in STORE_OPS:
        name, size = STORE_OPS[funct3]
        return name, "store", size, "-", None
    if opcode == 0x27 and funct3 in FP_STORE_OPS:
        name, size = FP_STORE_OPS[funct3]
        return name, "store", size, "-", "f"
    if opcode == 0x2f and funct3 in (2, 3):
        funct5 = word >> 27
        if funct5 not in AMO_OPS:
            raise TraceError(f"unknown AMO {word:#010x}")
        size = 4 if funct3 == 2 else 8
        name = AMO_OPS[funct5] + (".w" if size == 4 else ".d")
        kind = {"lr": "lr", "sc": "sc"}.get(AMO_OPS[funct5], "amo")
        return name, kind, size, "s" if size == 4 else "z", "x"
    if opcode == 0x0f and funct3 == 0:
        name = "fence.tso" if word >> 28 == 8 else "fence"
        return name, "fence", 0, "-", None
    if opcode == 0x0f and funct3 == 1:
        return "fence.i", "fence", 0, "-", None
    if opcode in (0x03, 0x07, 0x23, 0x27, 0x2f):
        raise TraceError(f"unsupported memory instruction {word:#010x}")
    return None


def fence_set(bits):
    return "".join(FENCE_SET[3 - bit] for bit in (3, 2, 1, 0) if bits >> bit & 1) or "-"


def amo_result(name, old, operand, size):
    """Memory word an AMO leaves behind, from the RV64A definition."""
    bits = 8 * size
    mask = (1 << bits) - 1
    op = name.split(".")[0]
    signed_old, signed_operand = sext(old, bits), sext(operand, bits)
    results = {"amoswap": operand, "amoadd": old + operand, "amoxor": old ^ operand,
               "amoand": old & operand, "amoor": old | operand,
               "amomin": old if signed_old <= signed_operand else operand,
               "amomax": old if signed_old >= signed_operand else operand,
               "amominu": min(old, operand), "amomaxu": max(old, operand)}
    return results[op] & mask


def x_reg(uc, index):
    return 0 if index == 0 else uc.reg_read(rv.UC_RISCV_REG_X0 + index)


def f_reg(uc, index):
    return uc.reg_read(rv.UC_RISCV_REG_F0 + index)


# =============================================================================
# Tracer
# =============================================================================
class Tracer:
    def __init__(self, uc):
        self.uc = uc
        self.records = []
        self.counts = dict(L=0, S=0, A=0, B=0)
        self.lines = set()
        self.pending = None
        self.instructions = 0
        self.error = None

    def begin(self, uc, pc, size, _user):
        try:
            self.finish_pending()
            self.instructions += 1
            if size != 4:
                raise TraceError(f"compressed instruction at {pc:#x}, build without C")
            word = int.from_bytes(uc.mem_read(pc, 4), "little")
            if word == EBREAK:
                return
            decoded = decode(word)
            if decoded is None:
                return
            name, kind, size, ext, rd_file = decoded
            if kind == "fence":
                self.emit_fence(pc, name, word)
                return
            rs1 = (word >> 15) & 31
            rs2 = (word >> 20) & 31
            rd = (word >> 7) & 31
            if kind == "load":
                imm = sext(word >> 20, 12)
            elif kind == "store":
                imm = sext(((word >> 25) << 5) | ((word >> 7) & 31), 12)
            else:
                imm = 0
            addr = (x_reg(uc, rs1) + imm) & ((1 << 64) - 1)
            if addr < MEM_BASE or addr + size > MEM_BASE + MEM_SIZE:
                raise TraceError(f"{name} at {pc:#x} accesses {addr:#x} outside memory")
            raw = int.from_bytes(uc.mem_read(addr, size), "little")
            if kind in ("store", "sc", "amo"):
                source = f_reg(uc, rs2) if rd_file == "f" else x_reg(uc, rs2)
                store_value = source & ((1 << (8 * size)) - 1)
            else:
                store_value = 0
            order = ""
            if kind in ("amo", "lr", "sc"):
                order = ("aq" if word >> 26 & 1 else "") + ("rl" if word >> 25 & 1 else "")
            self.pending = dict(pc=pc, name=name, kind=kind, size=size, ext=ext, rd=rd,
                                rd_file=rd_file, addr=addr, raw=raw, store=store_value,
                                order=order or "-", accessed=[])
        except TraceError as error:
            self.error = error
            uc.emu_stop()

    def access(self, uc, access, addr, size, _value, _user):
        if self.pending is None:
            self.error = TraceError(f"memory access at {addr:#x} by an instruction not decoded "
                                    "as a memory operation")
            uc.emu_stop()
            return
        first, last = self.pending["addr"], self.pending["addr"] + self.pending["size"]
        if addr < first or addr + size > last:
            self.error = TraceError(f"{self.pending['name']} at {self.pending['pc']:#x} accessed "
                                    f"{addr:#x}+{size}, outside its decoded range")
            uc.emu_stop()
            return
        self.pending["accessed"].append(access == unicorn.UC_MEM_WRITE)

    def result(self, op):
        if op["rd"] == 0 and op["rd_file"] == "x":
            return extend(op["raw"], op["size"], op["ext"])
        if op["rd_file"] == "f":
            return f_reg(self.uc, op["rd"])
        return x_reg(self.uc, op["rd"])

    def finish_pending(self):
        op = self.pending
        if op is None:
            return
        self.pending = None
        wrote = any(op["accessed"])
        read = not all(op["accessed"])
        after = int.from_bytes(self.uc.mem_read(op["addr"], op["size"]), "little")
        kind = op["kind"]
        where = f"{op['name']} at {op['pc']:#x}"
        if kind == "load":
            if wrote or not read:
                raise TraceError(f"{where} made {'a write' if wrote else 'no read'}")
            self.emit_access("L", op, op["ext"], self.result(op))
        elif kind == "store":
            if not wrote:
                raise TraceError(f"{where} made no write")
            self.emit_access("S", op, "-", op["store"])
        elif kind == "lr":
            if wrote or not read:
                raise TraceError(f"{where} made {'a write' if wrote else 'no read'}")
            self.emit_atomic(op, self.result(op))
        elif kind == "amo":
            expected = amo_result(op["name"], op["raw"], op["store"], op["size"])
            if not wrote or after != expected:
                raise TraceError(f"{where} left {after:#x} in memory, RV64A gives {expected:#x} "
                                 f"from {op['raw']:#x} and operand {op['store']:#x}")
            self.emit_atomic(op, self.result(op))
        else:
            # An SC into x0 leaves no result to read, so it is taken from the write
            status = (0 if wrote else 1) if op["rd"] == 0 else self.result(op)
            if (status == 0) != wrote or (wrote and after != op["store"]):
                raise TraceError(f"{where} returned {status} but "
                                 f"{'wrote ' + hex(after) if wrote else 'made no write'}")
            self.emit_atomic(op, status)

    def note_lines(self, addr, size):
        for line in range(addr // LINE, (addr + size - 1) // LINE + 1):
            self.lines.add(line * LINE)

    def add(self, kind, text):
        self.records.append(f"{kind} {len(self.records)} {text}")
        self.counts[kind] += 1

    def emit_access(self, kind, op, ext, value):
        self.add(kind, f"{op['pc']:x} {op['name']} {op['addr']:x} {op['size']} {ext} {value:016x}")
        self.note_lines(op["addr"], op["size"])

    def emit_atomic(self, op, value):
        self.add("A", f"{op['pc']:x} {op['name']} {op['addr']:x} {op['size']} {op['order']} "
                      f"{op['store']:016x} {op['raw']:016x} {value:016x}")
        self.note_lines(op["addr"], op["size"])

    def emit_fence(self, pc, name, word):
        if name == "fence.i":
            pred, succ = "-", "-"
        else:
            pred, succ = fence_set(word >> 24 & 15), fence_set(word >> 20 & 15)
        self.add("B", f"{pc:x} {name} {pred} {succ}")


def line_text(memory, line):
    data = memory[line - MEM_BASE:line - MEM_BASE + LINE]
    value = int.from_bytes(data, "little")
    return f"{value:x}"


# =============================================================================
# Main
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description="Trace the memory accesses of a program")
    parser.add_argument("elf")
    parser.add_argument("output")
    parser.add_argument("--max-instructions", type=int, default=2_000_000)
    parser.add_argument("--built-with", default=None, help="build command written to the header")
    args = parser.parse_args()

    entry, segments = load_elf(args.elf)
    initial = bytearray(MEM_SIZE)
    for paddr, data in segments:
        initial[paddr - MEM_BASE:paddr - MEM_BASE + len(data)] = data

    uc = unicorn.Uc(unicorn.UC_ARCH_RISCV, unicorn.UC_MODE_RISCV64)
    uc.mem_map(MEM_BASE, MEM_SIZE)
    uc.mem_write(MEM_BASE, bytes(initial))
    tracer = Tracer(uc)
    uc.hook_add(unicorn.UC_HOOK_CODE, tracer.begin)
    uc.hook_add(unicorn.UC_HOOK_MEM_READ | unicorn.UC_HOOK_MEM_WRITE, tracer.access)

    # The program ends on ebreak, which unicorn reports as an invalid instruction
    try:
        uc.emu_start(entry, 0, count=args.max_instructions)
        raise TraceError(f"no ebreak within {args.max_instructions} instructions")
    except unicorn.UcError as error:
        if tracer.error is not None:
            raise tracer.error
        pc = uc.reg_read(rv.UC_RISCV_REG_PC)
        if tracer.pending is not None:
            pc = tracer.pending["pc"]
        word = int.from_bytes(uc.mem_read(pc, 4), "little")
        if error.errno not in (unicorn.UC_ERR_INSN_INVALID, unicorn.UC_ERR_EXCEPTION) or word != EBREAK:
            decoded = decode(word)
            if decoded is not None and decoded[0] in ("flh", "fsh"):
                raise TraceError(f"{decoded[0]} at {pc:#x}: the CPU of unicorn "
                                 f"{unicorn.__version__} does not implement Zfh") from error
            raise TraceError(f"stopped at {pc:#x} ({word:#010x}) by {error}") from error
    tracer.finish_pending()
    if tracer.error is not None:
        raise tracer.error

    final = uc.mem_read(MEM_BASE, MEM_SIZE)
    counts = tracer.counts
    command = f"python3 dv/trace/gen_trace.py {os.path.basename(args.elf)} {args.output}"
    with open(args.output, "w", encoding="ascii") as handle:
        handle.write(f"# generated by dv/trace/gen_trace.py (unicorn {unicorn.__version__}): {command}\n")
        if args.built_with:
            handle.write(f"# program built with: {args.built_with}\n")
        handle.write("# I/F <line> <initial/final 64 bytes>\n"
                     "# L/S <index> <pc> <op> <addr> <size> <ext> <value>\n"
                     "# A <index> <pc> <op> <addr> <size> <aq/rl> <data> <old> <result>\n"
                     "# B <index> <pc> <op> <pred> <succ>\n"
                     "# E <instructions> <loads> <stores> <atomics> <fences>\n")
        for line in sorted(tracer.lines):
            handle.write(f"I {line:x} {line_text(initial, line)}\n")
        for record in tracer.records:
            handle.write(record + "\n")
        for line in sorted(tracer.lines):
            handle.write(f"F {line:x} {line_text(final, line)}\n")
        handle.write(f"E {tracer.instructions} {counts['L']} {counts['S']} {counts['A']} {counts['B']}\n")
    print(f"{args.output}: {tracer.instructions} instructions, {counts['L']} loads, {counts['S']} stores, "
          f"{counts['A']} atomics, {counts['B']} fences, {len(tracer.lines)} lines")

if __name__ == "__main__":
    try:
        main()
    except TraceError as error:
        sys.exit(f"gen_trace.py: {error}")
