#!/usr/bin/env python3
# ============================================================================
# spike2trace.py : Spike commit log to core-model trace and memory image
# ============================================================================

import argparse
import gzip
import re
import struct
import sys

# ============================================================================
# Image words
# ============================================================================
IMG_FCSR = 64
IMG_MSTATUS = 65
IMG_MISA = 67
IMG_MTVEC = 69
IMG_MEPC = 73
IMG_MCAUSE = 74
IMG_MTVAL = 75

CSR_INDEX = {
    0x300: 65, 0x310: 66, 0x301: 67, 0x304: 68, 0x305: 69, 0x306: 70,
    0x320: 71, 0x340: 72, 0x341: 73, 0x342: 74, 0x343: 75, 0x344: 76,
    0x30A: 77, 0x31A: 78, 0x747: 79, 0x757: 80, 0x34A: 81, 0x34B: 82,
    0xF15: 83,
}
CSR_FFLAGS, CSR_FRM, CSR_FCSR = 0x001, 0x002, 0x003

RESET_PC = 0x80000000
MISA_RESET = 0x40001120

FLAG_TRAP = 1
FLAG_INTERRUPT = 2
FLAG_WFI = 4

# Registers that Spike's boot code leaves non-zero (t0, a0, a1)
BOOT_WRITTEN = {5, 10, 11}

# ============================================================================
# Log parsing
# ============================================================================
COMMIT_RE = re.compile(r"^core\s+\d+: (\d) 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
DISASM_RE = re.compile(r"^core\s+\d+: 0x[0-9a-f]+ \(0x[0-9a-f]+\) ")
INTERRUPT_RE = re.compile(r"^core\s+\d+: exception interrupt #(\d+), epc 0x([0-9a-f]+)$")
EXCEPTION_RE = re.compile(r"^core\s+\d+: exception (\S+), epc 0x([0-9a-f]+)$")
TVAL_RE = re.compile(r"^core\s+\d+:\s+tval 0x[0-9a-f]+$")
SYMBOL_RE = re.compile(r"^core\s+\d+: >>>>\s+\S+$")
IGNORED_RE = re.compile(r"^warning: tohost and fromhost symbols not in ELF")
WRITE_RE = re.compile(r"^(x|f|c)(\d+)(?:_\w+)?$")


class ConvertError(Exception):
    pass


def sources(insn):
    """Image indices an instruction reads (x0 excluded)."""
    opcode = insn & 0x7F
    rs1 = (insn >> 15) & 0x1F
    rs2 = (insn >> 20) & 0x1F
    rs3 = (insn >> 27) & 0x1F
    funct3 = (insn >> 12) & 0x7
    funct7 = insn >> 25
    used = []
    if opcode in (0x33, 0x23, 0x63):
        used = [rs1, rs2]
    elif opcode in (0x13, 0x03, 0x67, 0x07):
        used = [rs1]
    elif opcode == 0x27:
        used = [rs1, 32 + rs2]
    elif opcode == 0x73 and funct3 in (1, 2, 3):
        used = [rs1]
    elif opcode in (0x43, 0x47, 0x4B, 0x4F):
        used = [32 + rs1, 32 + rs2, 32 + rs3]
    elif opcode == 0x53:
        if funct7 in (0x68, 0x78):
            used = [rs1]
        elif funct7 in (0x2C, 0x60, 0x70):
            used = [32 + rs1]
        else:
            used = [32 + rs1, 32 + rs2]
    return [index for index in used if index != 0]


def memory_size(insn):
    opcode = insn & 0x7F
    funct3 = (insn >> 12) & 0x7
    if opcode in (0x07, 0x27):
        return 2
    if opcode in (0x03, 0x23):
        return funct3 & 0x3
    raise ConvertError("memory access from a non-memory instruction 0x%08x" % insn)


def lanes(addr, size, value):
    nbytes = 1 << size
    if addr % nbytes:
        raise ConvertError("misaligned access at 0x%08x" % addr)
    shift = 8 * (addr & 3)
    data = ((value & ((1 << (8 * nbytes)) - 1)) << shift) & 0xFFFFFFFF
    strobe = ((1 << nbytes) - 1) << (addr & 3)
    return data, strobe


class Converter:
    def __init__(self):
        self.records = []
        self.image = [0] * 84
        self.image[0] = RESET_PC
        self.image[IMG_MISA] = MISA_RESET
        self.started = False
        self.written = set()
        self.unmapped = {}

    def fail(self, line_number, message):
        raise ConvertError("line %d: %s" % (line_number, message))

    def commit(self, line_number, pc, insn, rest):
        tokens = rest.split()
        writes = []
        mem = None
        position = 0

        def add_write(index, value):
            for item in writes:
                if item[0] == index:
                    item[1] = value
                    return
            writes.append([index, value])

        while position < len(tokens):
            key = tokens[position]
            if key == "mem":
                addr = int(tokens[position + 1], 16)
                position += 2
                if position < len(tokens) and tokens[position].startswith("0x"):
                    mem = ("s", addr, int(tokens[position], 16))
                    position += 1
                else:
                    mem = ("l", addr, None)
                continue
            match = WRITE_RE.match(key)
            if not match or position + 1 >= len(tokens):
                self.fail(line_number, "unparsed commit field '%s'" % key)
            value = int(tokens[position + 1], 16) & 0xFFFFFFFF
            position += 2
            kind, number = match.group(1), int(match.group(2))
            if kind == "x":
                if number != 0:
                    add_write(number, value)
            elif kind == "f":
                add_write(32 + number, value)
            elif number in (CSR_FFLAGS, CSR_FRM, CSR_FCSR):
                fcsr = self.pending_fcsr(writes)
                if number == CSR_FFLAGS:
                    fcsr = (fcsr & ~0x1F) | (value & 0x1F)
                elif number == CSR_FRM:
                    fcsr = (fcsr & ~0xE0) | ((value & 0x7) << 5)
                else:
                    fcsr = value & 0xFF
                add_write(IMG_FCSR, fcsr)
            elif number in CSR_INDEX:
                add_write(CSR_INDEX[number], value)
            else:
                self.unmapped[number] = self.unmapped.get(number, 0) + 1

        # Read-before-write check against the simulator's boot state
        for index in sources(insn):
            if index in BOOT_WRITTEN and index not in self.written:
                self.fail(line_number, "x%d read before the program wrote it" % index)

        record = {"pc": pc, "insn": insn, "flags": 0, "writes": writes, "mem": None}
        if insn == 0x10500073:
            record["flags"] |= FLAG_WFI
        if mem is not None:
            size = memory_size(insn)
            if mem[0] == "s":
                data, strobe = lanes(mem[1], size, mem[2])
                record["mem"] = (1, size, mem[1], data, strobe)
            else:
                loaded = [value for index, value in writes if 1 <= index <= 63]
                if len(loaded) != 1:
                    self.fail(line_number, "load without exactly one register write")
                data, strobe = lanes(mem[1], size, loaded[0])
                record["mem"] = (0, size, mem[1], data, strobe)
        self.append(record)

    def pending_fcsr(self, writes):
        for index, value in writes:
            if index == IMG_FCSR:
                return value
        return self.image[IMG_FCSR]

    def interrupt(self, line_number, cause, epc):
        mstatus = self.image[IMG_MSTATUS]
        mie = (mstatus >> 3) & 1
        mstatus = (mstatus & ~0x1888) | (mie << 7) | (3 << 11)
        mtvec = self.image[IMG_MTVEC]
        handler = (mtvec & ~3) + (4 * cause if mtvec & 1 else 0)
        writes = [[IMG_MEPC, epc], [IMG_MCAUSE, 0x80000000 | cause],
                  [IMG_MTVAL, 0], [IMG_MSTATUS, mstatus]]
        record = {"pc": epc, "insn": 0, "flags": FLAG_TRAP | FLAG_INTERRUPT,
                  "writes": writes, "mem": None, "handler": handler}
        self.append(record)

    def append(self, record):
        if self.records:
            previous = self.records[-1]
            if "handler" in previous and previous["handler"] != record["pc"]:
                raise ConvertError("trap handler 0x%08x but next pc 0x%08x"
                                   % (previous["handler"], record["pc"]))
            previous["next_pc"] = record["pc"]
        for index, value in record["writes"]:
            self.image[index] = value
            if index < 32:
                self.written.add(index)
        self.records.append(record)

    def parse(self, lines):
        for line_number, raw in enumerate(lines, 1):
            line = raw.rstrip("\n")
            if not line.strip() or IGNORED_RE.match(line):
                continue
            match = COMMIT_RE.match(line)
            if match:
                pc = int(match.group(2), 16)
                if not self.started:
                    if pc != RESET_PC:
                        continue
                    self.started = True
                self.commit(line_number, pc, int(match.group(3), 16), match.group(4))
                continue
            match = INTERRUPT_RE.match(line)
            if match:
                if not self.started:
                    self.fail(line_number, "interrupt before the program started")
                self.interrupt(line_number, int(match.group(1)), int(match.group(2), 16))
                continue
            match = EXCEPTION_RE.match(line)
            if match:
                self.fail(line_number, "exception %s is not supported" % match.group(1))
            if DISASM_RE.match(line) or TVAL_RE.match(line) or SYMBOL_RE.match(line):
                continue
            self.fail(line_number, "unparsed line '%s'" % line)
        if not self.records:
            raise ConvertError("no instruction at 0x%08x in the log" % RESET_PC)
        last = self.records[-1]
        if not last["flags"] & FLAG_WFI:
            raise ConvertError("the log does not end with the final WFI")
        last["next_pc"] = last["pc"] + 4

    def write(self, out, source, target):
        out.write("# Generated by 'make %s' from %s with dv/scripts/spike2trace.py\n"
                  % (target, source))
        out.write("# Do not edit. Format: dv/tests/cases/pitch/README.rst\n")
        traps = sum(1 for record in self.records if record["flags"] & FLAG_TRAP)
        out.write("# %d records, %d interrupt entries\n" % (len(self.records), traps))
        for record in self.records:
            out.write("i %08x %08x %08x %x\n" % (record["pc"], record["insn"],
                                                 record["next_pc"], record["flags"]))
            for index, value in record["writes"]:
                out.write("w %d %08x\n" % (index, value))
            if record["mem"] is not None:
                out.write("m %d %d %08x %08x %x\n" % record["mem"])
        out.write("e %d\n" % len(self.records))


# ============================================================================
# Memory image
# ============================================================================
def elf_image(path):
    with open(path, "rb") as handle:
        elf = handle.read()
    if elf[:4] != b"\x7fELF" or elf[4] != 1 or elf[5] != 1:
        raise ConvertError("%s is not a little-endian ELF32 file" % path)
    phoff, = struct.unpack_from("<I", elf, 28)
    phentsize, phnum = struct.unpack_from("<HH", elf, 42)
    words = {}
    for number in range(phnum):
        (p_type, p_offset, _, p_paddr, p_filesz, p_memsz, _, _) = struct.unpack_from(
            "<IIIIIIII", elf, phoff + number * phentsize)
        if p_type != 1 or p_memsz == 0:
            continue
        if p_paddr % 4:
            raise ConvertError("segment at 0x%08x is not word aligned" % p_paddr)
        data = elf[p_offset:p_offset + p_filesz] + bytes(p_memsz - p_filesz)
        data += bytes(-len(data) % 4)
        for offset in range(0, len(data), 4):
            words[p_paddr + offset] = struct.unpack_from("<I", data, offset)[0]
    return words


def write_image(out, words, source, target):
    out.write("# Generated by 'make %s' from %s with dv/scripts/spike2trace.py\n"
              % (target, source))
    out.write("# Do not edit. '@' lines give a word address, other lines one word each\n")
    expected = None
    for addr in sorted(words):
        if addr != expected:
            out.write("@%08x\n" % (addr >> 2))
        out.write("%08x\n" % words[addr])
        expected = addr + 4


# ============================================================================
# Memory cross-check
# ============================================================================
DEVICE_BASE, DEVICE_MASK = 0x40000000, 0xF0000000


def check_memory(records, words):
    """Replays the trace's stores over the image and checks every load."""
    memory = dict(words)
    device_reads = set()
    for number, record in enumerate(records):
        if record["mem"] is None:
            continue
        write, size, addr, data, strobe = record["mem"]
        word_addr = addr & ~3
        mask = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
        if write:
            memory[word_addr] = (memory.get(word_addr, 0) & ~mask) | (data & mask)
            continue
        if (addr & DEVICE_MASK) == DEVICE_BASE:
            if addr in device_reads:
                raise ConvertError("record %d reads device address 0x%08x again" % (number, addr))
            device_reads.add(addr)
        if word_addr not in memory:
            raise ConvertError("record %d loads 0x%08x, which neither the image nor an "
                               "earlier store defines" % (number, addr))
        if memory[word_addr] & mask != data & mask:
            raise ConvertError("record %d loads 0x%08x from 0x%08x, memory holds 0x%08x"
                               % (number, data & mask, addr, memory[word_addr] & mask))


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--target", default="programs", help="make target named in headers")
    commands = parser.add_subparsers(dest="command", required=True)
    trace = commands.add_parser("trace", help="convert a Spike log (plain or gzip)")
    trace.add_argument("log")
    trace.add_argument("output")
    trace.add_argument("--elf", help="check every load against this program's image")
    image = commands.add_parser("image", help="write the memory image of an ELF file")
    image.add_argument("elf")
    image.add_argument("output")
    args = parser.parse_args()

    try:
        if args.command == "trace":
            opener = gzip.open if args.log.endswith(".gz") else open
            with opener(args.log, "rt") as handle:
                converter = Converter()
                converter.parse(handle)
            if args.elf:
                check_memory(converter.records, elf_image(args.elf))
            with open(args.output, "w") as out:
                converter.write(out, args.log.split("/")[-1], args.target)
            for number, count in sorted(converter.unmapped.items()):
                print("note: CSR 0x%03x written %d times, not in the image" % (number, count))
            print("%s: %d records" % (args.output, len(converter.records)))
        else:
            words = elf_image(args.elf)
            with open(args.output, "w") as out:
                write_image(out, words, args.elf.split("/")[-1], args.target)
            print("%s: %d words" % (args.output, len(words)))
    except (ConvertError, OSError) as error:
        print("spike2trace: error: %s" % error, file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
