#!/usr/bin/env python3
"""Turn a QEMU user-mode exec log and its ELF into a program image and a branch trace."""

import argparse
import os
import re
import struct
import sys

IMAGE_BASE = 0x10000
IMAGE_MAX_HALFWORDS = 65536
GENERATOR = "dv/scripts/build_traces.sh"

CONDITIONAL = 0
JUMP = 1
CALL = 2
RETURN = 3
INDIRECT_JUMP = 4
INDIRECT_CALL = 5
TYPE_NAMES = ["cond", "jump", "call", "ret", "ijump", "icall"]

LINK_REGISTERS = (1, 5)
ECALL = 0x00000073


class TraceError(Exception):
    pass


# ELF loading

def load_executable_sections(elf_path):
    with open(elf_path, "rb") as handle:
        data = handle.read()
    if data[:4] != b"\x7fELF" or data[4] != 2 or data[5] != 1:
        raise TraceError(f"{elf_path}: not a little-endian ELF64 file")
    entry = struct.unpack_from("<Q", data, 0x18)[0]
    section_offset = struct.unpack_from("<Q", data, 0x28)[0]
    section_size, section_count = struct.unpack_from("<HH", data, 0x3A)

    sections = []
    for index in range(section_count):
        header = section_offset + index * section_size
        _, kind, flags, address, offset, size = struct.unpack_from("<IIQQQQ", data, header)
        executable = (flags & 0x6) == 0x6
        if executable and kind == 1 and size > 0:
            sections.append((address, data[offset:offset + size]))
    if not sections:
        raise TraceError(f"{elf_path}: no executable sections")
    return entry, sections


def build_image(sections):
    low = min(address for address, _ in sections)
    high = max(address + len(body) for address, body in sections)
    if low < IMAGE_BASE:
        raise TraceError(f"code at {low:x} lies below the image base {IMAGE_BASE:x}")
    image = bytearray(high - IMAGE_BASE + ((high - IMAGE_BASE) & 1))
    for address, body in sections:
        image[address - IMAGE_BASE:address - IMAGE_BASE + len(body)] = body
    if len(image) // 2 > IMAGE_MAX_HALFWORDS:
        raise TraceError(f"image has {len(image) // 2} halfwords, limit {IMAGE_MAX_HALFWORDS}")
    return bytes(image)


# Instruction decode

def sign_extend(value, bits):
    return value - (1 << bits) if value & (1 << (bits - 1)) else value


def bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


class Decoded:
    __slots__ = ("length", "kind", "target", "ecall")

    def __init__(self, length, kind=None, target=None, ecall=False):
        self.length = length
        self.kind = kind
        self.target = target
        self.ecall = ecall


def fetch_halfword(image, pc):
    offset = pc - IMAGE_BASE
    if offset < 0 or offset + 2 > len(image) or offset & 1:
        raise TraceError(f"pc {pc:x} lies outside the image")
    return image[offset] | (image[offset + 1] << 8)


def decode_compressed(pc, insn):
    quadrant = insn & 0x3
    funct3 = bits(insn, 15, 13)
    if insn == 0:
        raise TraceError(f"illegal all-zero instruction at {pc:x}")

    if quadrant == 1 and funct3 == 0b101:
        offset = ((bits(insn, 12, 12) << 11) | (bits(insn, 11, 11) << 4) | (bits(insn, 10, 9) << 8)
                  | (bits(insn, 8, 8) << 10) | (bits(insn, 7, 7) << 6) | (bits(insn, 6, 6) << 7)
                  | (bits(insn, 5, 3) << 1) | (bits(insn, 2, 2) << 5))
        return Decoded(2, JUMP, pc + sign_extend(offset, 12))

    if quadrant == 1 and funct3 in (0b110, 0b111):
        offset = ((bits(insn, 12, 12) << 8) | (bits(insn, 11, 10) << 3) | (bits(insn, 6, 5) << 6)
                  | (bits(insn, 4, 3) << 1) | (bits(insn, 2, 2) << 5))
        return Decoded(2, CONDITIONAL, pc + sign_extend(offset, 9))

    if quadrant == 2 and funct3 == 0b100 and bits(insn, 6, 2) == 0:
        rs1 = bits(insn, 11, 7)
        link = bits(insn, 12, 12)
        if rs1 == 0:
            return Decoded(2)  # c.ebreak, or reserved when bit 12 is clear
        if link:
            return Decoded(2, INDIRECT_CALL)
        return Decoded(2, RETURN if rs1 in LINK_REGISTERS else INDIRECT_JUMP)

    return Decoded(2)


def decode_full(pc, insn):
    opcode = insn & 0x7F
    rd = bits(insn, 11, 7)
    rs1 = bits(insn, 19, 15)

    if opcode == 0x63:
        if bits(insn, 14, 12) in (2, 3):
            raise TraceError(f"reserved branch encoding {insn:08x} at {pc:x}")
        offset = ((bits(insn, 31, 31) << 12) | (bits(insn, 30, 25) << 5) | (bits(insn, 11, 8) << 1)
                  | (bits(insn, 7, 7) << 11))
        return Decoded(4, CONDITIONAL, pc + sign_extend(offset, 13))

    if opcode == 0x6F:
        offset = ((bits(insn, 31, 31) << 20) | (bits(insn, 30, 21) << 1) | (bits(insn, 20, 20) << 11)
                  | (bits(insn, 19, 12) << 12))
        if rd == 0:
            kind = JUMP
        elif rd in LINK_REGISTERS:
            kind = CALL
        else:
            raise TraceError(f"jal with link register x{rd} at {pc:x} has no trace type")
        return Decoded(4, kind, pc + sign_extend(offset, 21))

    if opcode == 0x67:
        if rd == 0:
            kind = RETURN if rs1 in LINK_REGISTERS else INDIRECT_JUMP
        elif rd in LINK_REGISTERS:
            kind = INDIRECT_CALL
        else:
            raise TraceError(f"jalr with link register x{rd} at {pc:x} has no trace type")
        return Decoded(4, kind)

    return Decoded(4, ecall=(insn == ECALL))


class Decoder:
    def __init__(self, image):
        self.image = image
        self.cache = {}

    def __call__(self, pc):
        decoded = self.cache.get(pc)
        if decoded is None:
            low = fetch_halfword(self.image, pc)
            if (low & 0x3) != 0x3:
                decoded = decode_compressed(pc, low)
            elif (low & 0x1F) == 0x1F:
                raise TraceError(f"instruction longer than 32 bits at {pc:x}")
            else:
                decoded = decode_full(pc, low | (fetch_halfword(self.image, pc + 2) << 16))
            self.cache[pc] = decoded
        return decoded


# QEMU log

TRACE_LINE = re.compile(r"^Trace \d+: 0x[0-9a-f]+ \[[0-9a-f]+/([0-9a-f]+)/")


def read_pcs(log_path):
    with open(log_path, "r", encoding="ascii", errors="replace") as handle:
        for line in handle:
            match = TRACE_LINE.match(line)
            if match:
                yield int(match.group(1), 16)


# Trace generation

def make_trace(decode, pcs):
    """Return (start, records, end_pc, end_count); each record is (pc, type, rvc, taken, target, count)."""
    iterator = iter(pcs)
    try:
        current = next(iterator)
    except StopIteration:
        raise TraceError("the log contains no executed instructions")
    start = current
    records = []
    count = 0

    for following in iterator:
        decoded = decode(current)
        count += 1
        fall_through = current + decoded.length

        if decoded.kind is None:
            if following != fall_through:
                raise TraceError(f"{current:x} is not a control transfer but is followed by {following:x}")
        else:
            if decoded.kind == CONDITIONAL:
                if decoded.target == fall_through:
                    raise TraceError(f"branch at {current:x} targets its own fall-through")
                if following not in (fall_through, decoded.target):
                    raise TraceError(f"branch at {current:x} went to {following:x}")
                taken = int(following != fall_through)
            else:
                if decoded.target is not None and following != decoded.target:
                    raise TraceError(f"jump at {current:x} went to {following:x}, not {decoded.target:x}")
                taken = 1
            records.append((current, decoded.kind, int(decoded.length == 2), taken, following, count))
            count = 0
        current = following

    if not decode(current).ecall:
        raise TraceError(f"the last instruction at {current:x} is not an ecall")
    return start, records, current, count + 1


# Output files

def write_image(path, image, source):
    halfwords = len(image) // 2
    with open(path, "w", encoding="ascii", newline="\n") as handle:
        handle.write(f"// generated by {GENERATOR} from dv/tests/cases/programs/{source}\n")
        handle.write(f"// base {IMAGE_BASE:x}\n")
        handle.write(f"// halfwords {halfwords}\n")
        for index in range(halfwords):
            handle.write(f"{image[2 * index] | (image[2 * index + 1] << 8):04x}\n")


def write_trace(path, source, start, records, end_pc, end_count):
    with open(path, "w", encoding="ascii", newline="\n") as handle:
        handle.write(f"# generated by {GENERATOR} from dv/tests/cases/programs/{source}\n")
        handle.write("# pc type rvc taken target count\n")
        handle.write(f"start {start:x}\n")
        handle.writelines(f"{pc:x} {kind} {rvc} {taken} {target:x} {count}\n"
                          for pc, kind, rvc, taken, target, count in records)
        handle.write(f"end {end_pc:x} {end_count}\n")


def read_image(path):
    base = None
    halfwords = None
    words = []
    with open(path, "r", encoding="ascii") as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("// base "):
                base = int(line.split()[2], 16)
            elif line.startswith("// halfwords "):
                halfwords = int(line.split()[2])
            elif line and not line.startswith("//"):
                words.append(int(line, 16))
    if base != IMAGE_BASE:
        raise TraceError(f"{path}: base line missing or not {IMAGE_BASE:x}")
    if halfwords != len(words):
        raise TraceError(f"{path}: header says {halfwords} halfwords, file holds {len(words)}")
    return b"".join(struct.pack("<H", word) for word in words)


# Replay check

def replay(image_path, trace_path):
    """Walk the image from the trace start and confirm every line; return the statistics."""
    decode = Decoder(read_image(image_path))
    pc = None
    stats = {"instructions": 0, "types": [0] * len(TYPE_NAMES), "taken": 0, "conditional_taken": 0,
             "compressed": 0, "depth": 0}
    depth = 0
    finished = False

    with open(trace_path, "r", encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            where = f"{trace_path}:{number}"
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if finished:
                raise TraceError(f"{where}: text after the end line")
            if fields[0] == "start":
                if pc is not None or len(fields) != 2:
                    raise TraceError(f"{where}: misplaced start line")
                pc = int(fields[1], 16)
                continue
            if pc is None:
                raise TraceError(f"{where}: no start line before the first record")

            # Walk straight-line code to the next control transfer or the ecall
            walked = 0
            while True:
                decoded = decode(pc)
                walked += 1
                if decoded.kind is not None or (fields[0] == "end" and decoded.ecall):
                    break
                pc += decoded.length
                if walked > 1 << 24:
                    raise TraceError(f"{where}: no control transfer found")

            if fields[0] == "end":
                if len(fields) != 3 or int(fields[1], 16) != pc or int(fields[2]) != walked:
                    raise TraceError(f"{where}: replay ends at {pc:x} after {walked}, file says {' '.join(fields[1:])}")
                stats["instructions"] += walked
                finished = True
                continue

            if len(fields) != 6:
                raise TraceError(f"{where}: expected six fields")
            record_pc, kind, rvc, taken, target, count = (int(fields[0], 16), int(fields[1]), int(fields[2]),
                                                          int(fields[3]), int(fields[4], 16), int(fields[5]))
            if record_pc != pc:
                raise TraceError(f"{where}: next control transfer is at {pc:x}, file says {record_pc:x}")
            if count != walked:
                raise TraceError(f"{where}: {walked} instructions walked, file says {count}")
            if kind != decoded.kind or rvc != int(decoded.length == 2):
                raise TraceError(f"{where}: decode gives type {decoded.kind} rvc {int(decoded.length == 2)}")
            fall_through = pc + decoded.length
            if kind == CONDITIONAL:
                expected = decoded.target if taken else fall_through
                if taken not in (0, 1) or target != expected:
                    raise TraceError(f"{where}: conditional target {target:x} does not match taken={taken}")
                stats["conditional_taken"] += taken
            elif taken != 1 or (decoded.target is not None and target != decoded.target):
                raise TraceError(f"{where}: jump must be taken to its decoded target")

            if kind in (CALL, INDIRECT_CALL):
                depth += 1
                stats["depth"] = max(stats["depth"], depth)
            elif kind == RETURN:
                depth -= 1

            stats["instructions"] += walked
            stats["types"][kind] += 1
            stats["compressed"] += rvc
            stats["taken"] += taken
            pc = target

    if not finished:
        raise TraceError(f"{trace_path}: no end line")
    return stats


def report(name, stats):
    branches = sum(stats["types"])
    conditional = stats["types"][CONDITIONAL]
    by_type = " ".join(f"{label}={value}" for label, value in zip(TYPE_NAMES, stats["types"]))
    conditional_rate = stats["conditional_taken"] / conditional if conditional else 0.0
    taken_rate = stats["taken"] / branches if branches else 0.0
    print(f"{name}: instructions={stats['instructions']} branches={branches} {by_type} "
          f"rvc={stats['compressed']} cond_taken={conditional_rate:.3f} taken={taken_rate:.3f} "
          f"call_depth={stats['depth']}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--elf", help="program ELF")
    parser.add_argument("--log", help="QEMU log from -one-insn-per-tb -d exec,nochain")
    parser.add_argument("--source", help="source file name under dv/tests/cases/programs")
    parser.add_argument("--out", required=True, help="output path without extension")
    parser.add_argument("--check-only", action="store_true", help="replay existing files only")
    args = parser.parse_args()

    name = os.path.basename(args.out)
    image_path = args.out + ".img"
    trace_path = args.out + ".btr"
    try:
        if not args.check_only:
            if not (args.elf and args.log and args.source):
                parser.error("--elf, --log and --source are required unless --check-only is given")
            entry, sections = load_executable_sections(args.elf)
            image = build_image(sections)
            start, records, end_pc, end_count = make_trace(Decoder(image), read_pcs(args.log))
            if start != entry:
                raise TraceError(f"log starts at {start:x}, ELF entry is {entry:x}")
            write_image(image_path, image, args.source)
            write_trace(trace_path, args.source, start, records, end_pc, end_count)
        report(name, replay(image_path, trace_path))
    except (TraceError, OSError, ValueError) as error:
        print(f"mktrace: {name}: {error}", file=sys.stderr)
        # Remove fresh outputs so that a failed trace can never be picked up by mistake
        if not args.check_only:
            for path in (image_path, trace_path):
                if os.path.exists(path):
                    os.remove(path)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
