#!/usr/bin/env python3
"""Hand-assembled testbench programs: writes NAME.img and NAME.btr next to this file."""

import os
import sys

BASE = 0x10000
LINK = (1, 5)
REG = {"zero": 0, "ra": 1, "t0": 5, "t1": 6, "t2": 7, "s0": 8, "a0": 10, "a1": 11, "a2": 12, "a7": 17}


def field(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


# Encoders

def enc_i(opcode, funct3, rd, rs1, imm):
    return (imm & 0xFFF) << 20 | rs1 << 15 | funct3 << 12 | rd << 7 | opcode


def enc_b(funct3, rs1, rs2, off):
    return (field(off, 12, 12) << 31 | field(off, 10, 5) << 25 | rs2 << 20 | rs1 << 15 | funct3 << 12
            | field(off, 4, 1) << 8 | field(off, 11, 11) << 7 | 0x63)


def enc_j(rd, off):
    return (field(off, 20, 20) << 31 | field(off, 10, 1) << 21 | field(off, 11, 11) << 20
            | field(off, 19, 12) << 12 | rd << 7 | 0x6F)


def enc_cj(off):
    return (0b101 << 13 | field(off, 11, 11) << 12 | field(off, 4, 4) << 11 | field(off, 9, 8) << 9
            | field(off, 10, 10) << 8 | field(off, 6, 6) << 7 | field(off, 7, 7) << 6
            | field(off, 3, 1) << 3 | field(off, 5, 5) << 2 | 0b01)


def enc_cb(funct3, rs1, off):
    return (funct3 << 13 | field(off, 8, 8) << 12 | field(off, 4, 3) << 10 | (rs1 - 8) << 7
            | field(off, 7, 6) << 5 | field(off, 2, 1) << 3 | field(off, 5, 5) << 2 | 0b01)


def enc_ci(funct3, rd, imm):
    return funct3 << 13 | field(imm, 5, 5) << 12 | rd << 7 | field(imm, 4, 0) << 2 | 0b01


class Program:
    """Two-pass assembler and interpreter for the few instructions the cases use."""

    def __init__(self, name, comment):
        self.name = name
        self.comment = comment
        self.items = []
        self.labels = {}
        self.pc = BASE

    def label(self, name):
        self.labels[name] = self.pc

    def op(self, length, *args):
        self.items.append((self.pc, length, args))
        self.pc += length

    def pad_to(self, address):
        while self.pc < address:
            self.op(2, "c.nop")

    def align(self, size):
        self.pad_to((self.pc + size - 1) // size * size)

    def encode(self, pc, args):
        name = args[0]
        target = lambda label: self.labels[label] - pc
        if name == "c.nop":
            return 0x0001
        if name == "c.addi":
            return enc_ci(0b000, REG[args[1]], args[2])
        if name == "c.li":
            return enc_ci(0b010, REG[args[1]], args[2])
        if name == "addi":
            return enc_i(0x13, 0, REG[args[1]], REG[args[2]], args[3])
        if name == "andi":
            return enc_i(0x13, 7, REG[args[1]], REG[args[2]], args[3])
        if name == "lui":
            return (args[2] & 0xFFFFF) << 12 | REG[args[1]] << 7 | 0x37
        if name in ("beq", "bne", "blt"):
            funct3 = {"beq": 0, "bne": 1, "blt": 4}[name]
            return enc_b(funct3, REG[args[1]], REG[args[2]], target(args[3]))
        if name == "jal":
            return enc_j(REG[args[1]], target(args[2]))
        if name == "jalr":
            return enc_i(0x67, 0, REG[args[1]], REG[args[2]], 0)
        if name == "c.j":
            return enc_cj(target(args[1]))
        if name in ("c.beqz", "c.bnez"):
            return enc_cb(0b110 if name == "c.beqz" else 0b111, REG[args[1]], target(args[2]))
        if name in ("c.jr", "c.jalr"):
            return (0b100 << 13 | (name == "c.jalr") << 12 | REG[args[1]] << 7 | 0b10)
        if name == "ecall":
            return 0x00000073
        raise ValueError(name)

    def image(self):
        halfwords = []
        for pc, length, args in self.items:
            word = self.encode(pc, args)
            halfwords.append(word & 0xFFFF)
            if length == 4:
                halfwords.append(word >> 16)
        return halfwords

    def run(self, limit=1 << 22):
        at = {pc: (length, args) for pc, length, args in self.items}
        regs = [0] * 32
        pc = self.labels.get("start", BASE)
        records = []
        count = 0
        for _ in range(limit):
            length, args = at[pc]
            name = args[0]
            count += 1
            value = lambda reg: regs[REG[reg]]
            next_pc = pc + length
            record = None
            if name == "ecall":
                return pc, records, count, regs
            if name in ("c.addi", "addi", "andi", "c.li", "lui"):
                rd = REG[args[1]]
                if name == "c.addi":
                    result = regs[rd] + args[2]
                elif name == "c.li":
                    result = args[2]
                elif name == "lui":
                    result = args[2] << 12
                elif name == "addi":
                    result = value(args[2]) + args[3]
                else:
                    result = value(args[2]) & args[3]
                if rd:
                    regs[rd] = result
            elif name in ("beq", "bne", "blt", "c.beqz", "c.bnez"):
                if name.startswith("c."):
                    left, right, label = value(args[1]), 0, args[2]
                else:
                    left, right, label = value(args[1]), value(args[2]), args[3]
                taken = {"beq": left == right, "c.beqz": left == right, "bne": left != right,
                         "c.bnez": left != right, "blt": left < right}[name]
                if taken:
                    next_pc = self.labels[label]
                record = (0, int(taken))
            elif name in ("jal", "c.j"):
                rd = 0 if name == "c.j" else REG[args[1]]
                next_pc = self.labels[args[-1]]
                if rd:
                    regs[rd] = pc + length
                record = (2 if rd in LINK else 1, 1)
            elif name in ("jalr", "c.jr", "c.jalr"):
                if name == "jalr":
                    rd, rs1 = REG[args[1]], REG[args[2]]
                else:
                    rd, rs1 = (1 if name == "c.jalr" else 0), REG[args[1]]
                next_pc = regs[rs1]
                if rd:
                    regs[rd] = pc + length
                if rd == 0:
                    kind = 3 if rs1 in LINK else 4
                else:
                    kind = 5
                record = (kind, 1)
            if record is not None:
                records.append((pc, record[0], int(length == 2), record[1], next_pc, count))
                count = 0
            pc = next_pc
        raise RuntimeError(f"{self.name}: no ecall within {limit} instructions")

    def write(self, folder):
        self.image()
        end_pc, records, end_count, _ = self.run()
        source = f"dv/tests/cases/tb/gen_cases.py, program {self.name}"
        halfwords = self.image()
        with open(os.path.join(folder, self.name + ".img"), "w", newline="\n") as handle:
            handle.write(f"// generated by {source}\n// base {BASE:x}\n// halfwords {len(halfwords)}\n")
            handle.writelines(f"{word:04x}\n" for word in halfwords)
        with open(os.path.join(folder, self.name + ".btr"), "w", newline="\n") as handle:
            handle.write(f"# generated by {source}\n# {self.comment}\n")
            handle.write(f"start {self.labels.get('start', BASE):x}\n")
            handle.writelines(f"{pc:x} {kind} {rvc} {taken} {target:x} {count}\n"
                              for pc, kind, rvc, taken, target, count in records)
            handle.write(f"end {end_pc:x} {end_count}\n")


def assemble(build, name, comment):
    # Labels are resolved on the second pass
    program = Program(name, comment)
    build(program)
    labels = program.labels
    program = Program(name, comment)
    program.labels = labels
    build(program)
    return program


def exit_sequence(p):
    p.label("done")
    p.op(4, "addi", "a7", "zero", 93)
    p.op(4, "ecall")


def bringup(p):
    # Counted loop with a call, a data-dependent branch and a 4-byte op across a window edge
    p.label("start")
    p.op(2, "c.li", "a0", 24)
    p.op(2, "c.li", "a1", 0)
    p.label("loop")
    p.op(4, "jal", "ra", "work")
    p.op(4, "andi", "t0", "a0", 3)
    p.op(4, "bne", "t0", "zero", "skip")
    p.op(2, "c.addi", "a1", 2)
    p.label("skip")
    p.op(2, "c.addi", "a0", -1)
    p.op(2, "c.bnez", "a0", "loop")
    p.op(2, "c.j", "done")
    p.label("work")
    p.op(2, "c.addi", "a1", 1)
    p.pad_to(BASE + 0x1E)
    p.op(4, "addi", "a1", "a1", 3)
    p.op(4, "jalr", "zero", "ra")
    exit_sequence(p)


def hotloop(p):
    # One-window loop taken 1,499 times
    p.label("start")
    p.op(4, "addi", "a0", "zero", 1500)
    p.align(32)
    p.label("loop")
    p.op(2, "c.addi", "a1", 1)
    p.op(2, "c.addi", "a0", -1)
    p.op(2, "c.bnez", "a0", "loop")
    exit_sequence(p)


def stream(p):
    # Four-window loop body, so only one block in four holds a branch
    p.label("start")
    p.op(4, "addi", "a0", "zero", 600)
    p.align(32)
    p.label("loop")
    p.pad_to(p.labels["loop"] + 124)
    p.op(2, "c.addi", "a0", -1)
    p.op(2, "c.bnez", "a0", "loop")
    exit_sequence(p)


def rvcall(p):
    # Compressed indirect calls to two leaf functions, compressed and 4-byte returns,
    # and indirect jumps through t2
    p.label("start")
    p.op(2, "c.li", "a0", 31)
    p.op(4, "lui", "t1", 0x10)
    p.op(4, "lui", "t2", 0x10)
    p.op(4, "addi", "t2", "t2", p.labels.get("back", 0) - BASE)
    p.label("loop")
    p.op(4, "lui", "t1", 0x10)
    p.op(2, "c.beqz", "s0", "pick_two")
    p.op(4, "addi", "t1", "t1", p.labels.get("leaf_one", 0) - BASE)
    p.op(2, "c.j", "call")
    p.label("pick_two")
    p.op(4, "addi", "t1", "t1", p.labels.get("leaf_two", 0) - BASE)
    p.label("call")
    p.op(2, "c.jalr", "t1")
    p.op(4, "jalr", "ra", "t1")
    p.op(2, "c.jr", "t2")
    p.label("back")
    p.op(2, "c.addi", "a0", -1)
    p.op(4, "andi", "s0", "a0", 2)
    p.op(2, "c.bnez", "a0", "loop")
    p.op(2, "c.j", "done")
    p.label("leaf_one")
    p.op(2, "c.addi", "a1", 1)
    p.op(2, "c.jr", "ra")
    p.label("leaf_two")
    p.op(2, "c.addi", "a2", 1)
    p.op(4, "addi", "a2", "a2", 1)
    p.op(4, "jalr", "zero", "ra")
    exit_sequence(p)


def twocond(p):
    # Two conditional branches in one window, the second taken on odd counts
    p.label("start")
    p.op(4, "addi", "a0", "zero", 1200)
    p.align(32)
    p.label("loop")
    p.op(2, "c.addi", "a0", -1)
    p.op(4, "andi", "a2", "a0", 7)
    p.op(2, "c.beqz", "a2", "skip")
    p.op(2, "c.nop")
    p.label("skip")
    p.op(4, "andi", "a1", "a0", 1)
    p.op(2, "c.bnez", "a1", "loop")
    p.op(2, "c.bnez", "a0", "loop")
    exit_sequence(p)


def leafcall(p):
    # Leaves that return in their first instruction, called from several sites, a call linked
    # through t0, and calls in the last halfword of a window
    p.label("start")
    p.op(4, "addi", "a0", "zero", 400)
    p.op(4, "lui", "t1", 0x10)
    p.op(4, "addi", "t1", "t1", p.labels.get("leaf_short", BASE) - BASE)
    p.align(32)
    p.label("loop")
    p.op(4, "jal", "ra", "leaf_wide")
    p.op(4, "andi", "a2", "a0", 1)
    p.op(4, "bne", "a2", "zero", "odd")
    p.op(4, "jal", "ra", "leaf_wide")
    p.op(2, "c.jalr", "t1")
    p.op(2, "c.j", "tail")
    p.label("odd")
    p.op(4, "jal", "t0", "middle")
    p.label("tail")

    # The return address of the first call starts the next window, the second call straddles it
    p.pad_to(p.pc | 0x1E)
    p.op(2, "c.jalr", "t1")
    p.pad_to(p.pc | 0x1E)
    p.op(4, "jal", "ra", "leaf_wide")
    p.op(2, "c.addi", "a0", -1)
    p.op(2, "c.bnez", "a0", "loop")
    p.op(2, "c.j", "done")

    # One window per function, so that the BTB holds every return
    p.align(32)
    p.label("leaf_wide")
    p.op(4, "jalr", "zero", "ra")
    p.align(32)
    p.label("leaf_short")
    p.op(2, "c.jr", "ra")
    p.align(32)
    p.label("middle")
    p.op(2, "c.addi", "a1", 1)
    p.op(4, "jal", "ra", "leaf_short")
    p.op(4, "jalr", "zero", "t0")
    exit_sequence(p)


def btbsets(p):
    # Taken jumps in five windows 8 KB apart. Four threads running it put five entries in
    # each of four BTB sets, because the thread ID flips set bits 9:8
    p.label("start")
    p.op(4, "addi", "a0", "zero", 300)
    p.align(32)
    p.label("loop")
    p.op(2, "c.addi", "a1", 1)
    p.op(4, "jal", "zero", "hop1")
    for hop in range(1, 4):
        p.pad_to(p.labels["loop"] + hop * 0x2000)
        p.label(f"hop{hop}")
        p.op(4, "jal", "zero", f"hop{hop + 1}")
    p.pad_to(p.labels["loop"] + 0x8000)
    p.label("hop4")
    p.op(2, "c.addi", "a0", -1)
    p.op(2, "c.beqz", "a0", "done")
    p.op(4, "jal", "zero", "loop")
    exit_sequence(p)


def swap_loop(p, taken):
    p.label("start")
    p.op(4, "addi", "a0", "zero", 200)
    p.align(32)
    p.label("loop")
    p.op(2, "c.addi", "a0", -1)
    if taken:
        p.op(4, "jal", "zero", "next")
    else:
        p.op(4, "blt", "zero", "zero", "next")
    p.label("next")
    p.op(2, "c.bnez", "a0", "loop")
    exit_sequence(p)


def swapjump(p):
    # Jump to the next instruction at offset 2 of the loop window
    swap_loop(p, True)


def swapcond(p):
    # Same layout with a never-taken conditional branch in place of the jump
    swap_loop(p, False)


def period(length):
    # Inner loop that falls through once every LENGTH conditional branches, counting the
    # outer branch, so only a history of LENGTH branches sees the exit coming
    def build(p):
        p.label("start")
        p.op(4, "addi", "a0", "zero", 20000 // length)
        p.align(32)
        p.label("outer")
        p.op(4, "addi", "a1", "zero", length - 1)
        p.label("inner")
        p.op(2, "c.addi", "a1", -1)
        p.op(2, "c.bnez", "a1", "inner")
        p.op(2, "c.addi", "a0", -1)
        p.op(2, "c.bnez", "a0", "outer")
        exit_sequence(p)
    return build


def alternate(p):
    # One-window loop whose inner branch alternates, so one thread rereads the same rows
    p.label("start")
    p.op(4, "addi", "a0", "zero", 2000)
    p.align(32)
    p.label("loop")
    p.op(2, "c.addi", "a0", -1)
    p.op(4, "andi", "a2", "a0", 1)
    p.op(2, "c.beqz", "a2", "skip")
    p.op(2, "c.addi", "a1", 1)
    p.label("skip")
    p.op(2, "c.bnez", "a0", "loop")
    exit_sequence(p)


def twin(first):
    # Two copies of a one-window loop 16 KB apart. Address bit 14 flips index bit 9 as thread
    # 1 does, so thread 0 in the first copy and thread 1 in the second read the same tagged rows
    def build(p):
        for copy in range(2):
            p.pad_to(BASE + 0x40 + copy * 0x4000)
            if copy == first:
                p.label("start")
            p.op(4, "addi", "a0", "zero", 1500)
            p.op(4, "addi", "a1", "zero", 3)
            p.align(32)
            p.label(f"loop{copy}")
            p.op(2, "c.addi", "a1", -1)
            p.op(2, "c.bnez", "a1", f"skip{copy}")
            p.op(4, "addi", "a1", "zero", 3)
            p.label(f"skip{copy}")
            p.op(2, "c.addi", "a0", -1)
            p.op(2, "c.bnez", "a0", f"loop{copy}")
            p.op(4, "jal", "zero", "done")
        exit_sequence(p)
    return build


CASES = [
    (bringup, "bringup", "counted loop, call, 4-byte return and a straddling instruction"),
    (hotloop, "hotloop", "one-window loop with a compressed backward branch"),
    (stream, "stream", "four-window loop with one branch per iteration"),
    (twocond, "twocond", "two conditional branches in one window, the second data dependent"),
    (rvcall, "rvcall", "c.jalr and jalr calls, c.jr and jalr returns, c.jr indirect jumps"),
    (leafcall, "leafcall", "calls to leaves that return at once, a t0-linked call, calls at offset 15"),
    (btbsets, "btbsets", "jumps in five windows 8 KB apart, five BTB entries per set with four threads"),
    (swapjump, "swapjump", "loop with a jump at offset 2, the BTB history for swapcond"),
    (swapcond, "swapcond", "swapjump with a never-taken branch in place of the jump"),
    (period(10), "period10", "loop exit every 10 conditional branches"),
    (period(50), "period50", "loop exit every 50 conditional branches"),
    (period(250), "period250", "loop exit every 250 conditional branches"),
    (alternate, "alternate", "one-window loop with an alternating branch"),
    (twin(0), "twin0", "period-3 loop, first of two copies 16 KB apart"),
    (twin(1), "twin1", "period-3 loop, second of two copies 16 KB apart"),
]


def main():
    folder = os.path.dirname(os.path.abspath(__file__))
    for build, name, comment in CASES:
        program = assemble(build, name, comment)
        program.write(folder)
    return 0


if __name__ == "__main__":
    sys.exit(main())
