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
    if opcode in (0x03, 0x07, 0x23, 0x27, 0x2f):
        raise TraceError(f"unsupported memory instruction {word:#010x}")
    return None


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
            if kind == "store" or kind == "sc":
                source = f_reg(uc, rs2) if rd_file == "f" and kind == "store" else x_reg(uc, rs2)
                store_value = source & ((1 << (8 * size)) - 1)
            else:
                store_value = None
            self.pending = dict(pc=pc, name=name, kind=kind, size=size, ext=ext, rd=rd,
                                rd_file=rd_file, addr=addr, raw=raw, store=store_value,
                                accessed=[])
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
        after = int.from_bytes(self.uc.mem_read(op["addr"], op["size"]), "little")
        kind = op["kind"]
        if kind in ("load", "lr", "amo"):
            self.emit("L", op, op["ext"], self.result(op))
        if kind == "store":
            self.emit("S", op, "-", op["store"])
        elif kind == "amo":
            self.emit("S", op, "-", after)
        elif kind == "sc":
            passed = wrote if op["rd"] == 0 else self.result(op) == 0
            if passed != wrote:
                raise TraceError(f"{op['name']} at {op['pc']:#x} returned {self.result(op)} "
                                 f"but {'wrote' if wrote else 'made no write'}")
            if passed:
                self.emit("S", op, "-", op["store"])
        if kind in ("store", "amo") and not wrote:
            raise TraceError(f"{op['name']} at {op['pc']:#x} made no write")
        if kind in ("load", "lr") and (wrote or not op["accessed"]):
            raise TraceError(f"{op['name']} at {op['pc']:#x} made {'a write' if wrote else 'no read'}")

    def emit(self, kind, op, ext, value):
        self.records.append(f"{kind} {len(self.records)} {op['pc']:x} {op['name']} "
                            f"{op['addr']:x} {op['size']} {ext} {value:016x}")
        for line in range(op["addr"] // LINE, (op["addr"] + op["size"] - 1) // LINE + 1):
            self.lines.add(line * LINE)


def line_text(memory, line):
    data = memory[line - MEM_BASE:line - MEM_BASE + LINE]
    value = int.from_bytes(data, "little")
    return f"{value:x}"


# =============================================================================
# Main
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description="Trace the loads and stores of a program")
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
        word = int.from_bytes(uc.mem_read(pc, 4), "little")
        if error.errno not in (unicorn.UC_ERR_INSN_INVALID, unicorn.UC_ERR_EXCEPTION) or word != EBREAK:
            raise TraceError(f"stopped at {pc:#x} by {error}") from error
    tracer.finish_pending()
    if tracer.error is not None:
        raise tracer.error

    final = uc.mem_read(MEM_BASE, MEM_SIZE)
    loads = sum(1 for record in tracer.records if record[0] == "L")
    stores = len(tracer.records) - loads
    command = f"python3 dv/trace/gen_trace.py {os.path.basename(args.elf)} {args.output}"
    with open(args.output, "w", encoding="ascii") as handle:
        handle.write(f"# generated by dv/trace/gen_trace.py (unicorn {unicorn.__version__}): {command}\n")
        if args.built_with:
            handle.write(f"# program built with: {args.built_with}\n")
        handle.write("# I/F <line> <initial/final 64 bytes>, L/S <index> <pc> <op> <addr> <size> "
                     "<ext> <value>\n")
        for line in sorted(tracer.lines):
            handle.write(f"I {line:x} {line_text(initial, line)}\n")
        for record in tracer.records:
            handle.write(record + "\n")
        for line in sorted(tracer.lines):
            handle.write(f"F {line:x} {line_text(final, line)}\n")
        handle.write(f"E {tracer.instructions} {loads} {stores}\n")
    print(f"{args.output}: {tracer.instructions} instructions, {loads} loads, {stores} stores, "
          f"{len(tracer.lines)} lines")


if __name__ == "__main__":
    try:
        main()
    except TraceError as error:
        sys.exit(f"gen_trace.py: {error}")
