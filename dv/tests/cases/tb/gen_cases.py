#!/usr/bin/env python3
"""Hand-assembled testbench programs: writes NAME.img and NAME.btr next to this file."""

import os

BASE = 0x10000
LINK = (1, 5)
REG = {"zero": 0, "ra": 1, "t0": 5, "t1": 6, "t2": 7, "s0": 8, "s1": 9, "a0": 10, "a1": 11, "a2": 12,
       "a3": 13, "a7": 17}
FUNCT3 = {"beq": 0, "bne": 1, "blt": 4, "addi": 0, "andi": 7, "jalr": 0, "slli": 1, "srli": 5, "add": 0,
          "xor": 4}
MASK64 = (1 << 64) - 1

# Compressed instructions run as the base instruction they expand to
EXPAND = {
    "c.nop": lambda: ("addi", 0, 0, 0),
    "c.li": lambda rd, imm: ("addi", rd, 0, imm),
    "c.addi": lambda rd, imm: ("addi", rd, rd, imm),
    "c.beqz": lambda rs, target: ("beq", rs, 0, target),
    "c.bnez": lambda rs, target: ("bne", rs, 0, target),
    "c.j": lambda target: ("jal", 0, target),
    "c.jr": lambda rs: ("jalr", 0, rs),
    "c.jalr": lambda rs: ("jalr", 1, rs),
}


def pack(value, *ranges):
    result = 0
    for high, low in ranges:
        result = result << (high - low + 1) | (value >> low) & ((1 << (high - low + 1)) - 1)
    return result


def encode(pc, name, ops):
    if name == "c.nop":
        return 0x0001
    if name in ("c.li", "c.addi"):
        rd, imm = ops
        return (name == "c.li") << 14 | pack(imm, (5, 5)) << 12 | rd << 7 | pack(imm, (4, 0)) << 2 | 1
    if name in ("c.beqz", "c.bnez"):
        rs, off = ops[0], ops[1] - pc
        return ((6 if name == "c.beqz" else 7) << 13 | pack(off, (8, 8), (4, 3)) << 10 | (rs - 8) << 7
                | pack(off, (7, 6), (2, 1), (5, 5)) << 2 | 1)
    if name == "c.j":
        off = ops[0] - pc
        return (0b101 << 13 | pack(off, (11, 11), (4, 4), (9, 8), (10, 10), (6, 6), (7, 7), (3, 1), (5, 5)) << 2
                | 1)
    if name in ("c.jr", "c.jalr"):
        return 0b100 << 13 | (name == "c.jalr") << 12 | ops[0] << 7 | 0b10
    if name in ("addi", "andi", "jalr", "slli", "srli"):
        rd, rs, imm = (ops + [0])[:3]
        opcode = 0x67 if name == "jalr" else 0x13
        return (imm & 0xFFF) << 20 | rs << 15 | FUNCT3[name] << 12 | rd << 7 | opcode
    if name in ("add", "xor"):
        rd, rs1, rs2 = ops
        return rs2 << 20 | rs1 << 15 | FUNCT3[name] << 12 | rd << 7 | 0x33
    if name == "lui":
        return (ops[1] & 0xFFFFF) << 12 | ops[0] << 7 | 0x37
    if name in ("beq", "bne", "blt"):
        off = ops[2] - pc
        return (pack(off, (12, 12), (10, 5)) << 25 | ops[1] << 20 | ops[0] << 15 | FUNCT3[name] << 12
                | pack(off, (4, 1), (11, 11)) << 7 | 0x63)
    if name == "jal":
        return pack(ops[1] - pc, (20, 20), (10, 1), (11, 11), (19, 12)) << 12 | ops[0] << 7 | 0x6F
    if name == "ecall":
        return 0x00000073
    raise ValueError(name)


def assemble(source):
    # Operands are registers or Python expressions over the labels, resolved once every label is placed
    labels, items, pc, segments = {}, [], BASE, [BASE]
    for statement in source.replace("\n", ";").split(";"):
        words = statement.replace(",", " ").split()
        while words and words[0].endswith(":"):
            labels[words.pop(0)[:-1]] = pc
        if not words:
            continue
        if words[0] == ".segment":
            # A segment of its own far away, rather than megabytes of padding
            pc = eval(words[1], {"__builtins__": {}}, dict(labels, BASE=BASE, pc=pc))
            if pc < items[-1][0] + 4 or pc % 32:
                raise ValueError(f"segment at {pc:x} overlaps or is not window aligned")
            segments.append(pc)
        elif words[0] in (".org", ".align"):
            end = eval(words[1], {"__builtins__": {}}, dict(labels, BASE=BASE, pc=pc))
            if words[0] == ".align":
                end = (pc + end - 1) // end * end
            while pc < end:
                items.append((pc, "c.nop", []))
                pc += 2
        else:
            items.append((pc, words[0], words[1:]))
            pc += 2 if words[0].startswith("c.") else 4
    names = dict(labels, BASE=BASE)
    value = lambda word: REG[word] if word in REG else eval(word, {"__builtins__": {}}, names)
    return labels, [(pc, name, [value(word) for word in ops]) for pc, name, ops in items], segments


def run(items, start, limit=1 << 22):
    at = {pc: (2 if name.startswith("c.") else 4, EXPAND[name](*ops) if name in EXPAND else (name, *ops))
          for pc, name, ops in items}
    regs = [0] * 32
    pc, records, count = start, [], 0
    for _ in range(limit):
        length, (name, *ops) = at[pc]
        count += 1
        next_pc = pc + length
        kind = None
        if name == "ecall":
            return pc, records, count
        if name == "addi":
            regs[ops[0]] = regs[ops[1]] + ops[2]
        elif name in ("add", "xor", "slli", "srli"):
            left = regs[ops[1]] & MASK64
            right = regs[ops[2]] & MASK64 if name in ("add", "xor") else ops[2]
            if name == "add":
                result = (left + right) & MASK64
            elif name == "xor":
                result = left ^ right
            else:
                result = (left << right if name == "slli" else left >> right) & MASK64
            regs[ops[0]] = result - (1 << 64) if result >> 63 else result
        elif name == "andi":
            regs[ops[0]] = regs[ops[1]] & ops[2]
        elif name == "lui":
            regs[ops[0]] = ops[1] << 12
        elif name in ("beq", "bne", "blt"):
            left, right = regs[ops[0]], regs[ops[1]]
            taken = left == right if name == "beq" else left != right if name == "bne" else left < right
            kind, next_pc = 0, ops[2] if taken else next_pc
        elif name == "jal":
            kind, taken, next_pc = 2 if ops[0] in LINK else 1, True, ops[1]
            regs[ops[0]] = pc + length
        elif name == "jalr":
            kind, taken, next_pc = 5 if ops[0] else 3 if ops[1] in LINK else 4, True, regs[ops[1]]
            regs[ops[0]] = pc + length
        regs[0] = 0
        if kind is not None:
            records.append((pc, kind, int(length == 2), int(taken), next_pc, count))
            count = 0
        pc = next_pc
    raise RuntimeError(f"no ecall within {limit} instructions")


def write(folder, name, comment, source):
    labels, items, segments = assemble(source + "\ndone: addi a7, zero, 93; ecall")
    halfwords = {base: [] for base in segments}
    for pc, op, ops in items:
        word = encode(pc, op, ops)
        base = max(start for start in segments if start <= pc)
        halfwords[base] += [word & 0xFFFF] + ([word >> 16] if not op.startswith("c.") else [])
    end_pc, records, end_count = run(items, labels["start"])
    origin = f"dv/tests/cases/tb/gen_cases.py, program {name}"
    with open(os.path.join(folder, name + ".img"), "w", newline="\n") as handle:
        handle.write(f"// generated by {origin}\n")
        for base in segments:
            handle.write(f"// base {base:x}\n// halfwords {len(halfwords[base])}\n")
            handle.writelines(f"{word:04x}\n" for word in halfwords[base])
    with open(os.path.join(folder, name + ".btr"), "w", newline="\n") as handle:
        handle.write(f"# generated by {origin}\n# {comment}\nstart {labels['start']:x}\n")
        handle.writelines(f"{pc:x} {kind} {rvc} {taken} {target:x} {count}\n"
                          for pc, kind, rvc, taken, target, count in records)
        handle.write(f"end {end_pc:x} {end_count}\n")


# Counted loop with a call, a data-dependent branch and a 4-byte op across a window edge
BRINGUP = """
start: c.li a0, 24; c.li a1, 0
loop: jal ra, work; andi t0, a0, 3; bne t0, zero, skip; c.addi a1, 2
skip: c.addi a0, -1; c.bnez a0, loop; c.j done
work: c.addi a1, 1; .org BASE+0x1e; addi a1, a1, 3; jalr zero, ra
"""

HOTLOOP = """
start: addi a0, zero, 1500; .align 32
loop: c.addi a1, 1; c.addi a0, -1; c.bnez a0, loop
"""

# Only one block in four holds a branch
STREAM = """
start: addi a0, zero, 600; .align 32
loop: .org loop+124; c.addi a0, -1; c.bnez a0, loop
"""

TWOCOND = """
start: addi a0, zero, 1200; .align 32
loop: c.addi a0, -1; andi a2, a0, 7; c.beqz a2, skip; c.nop
skip: andi a1, a0, 1; c.bnez a1, loop; c.bnez a0, loop
"""

RVCALL = """
start: c.li a0, 31; lui t1, 0x10; lui t2, 0x10; addi t2, t2, back-BASE
loop: lui t1, 0x10; c.beqz s0, pick_two; addi t1, t1, leaf_one-BASE; c.j call
pick_two: addi t1, t1, leaf_two-BASE
call: c.jalr t1; jalr ra, t1; c.jr t2
back: c.addi a0, -1; andi s0, a0, 2; c.bnez a0, loop; c.j done
leaf_one: c.addi a1, 1; c.jr ra
leaf_two: c.addi a2, 1; addi a2, a2, 1; jalr zero, ra
"""

# The return address of the first call at offset 15 starts the next window and the second call
# straddles it. Each function has a window of its own, so that the BTB holds every return.
LEAFCALL = """
start: addi a0, zero, 400; lui t1, 0x10; addi t1, t1, leaf_short-BASE; .align 32
loop: jal ra, leaf_wide; andi a2, a0, 1; bne a2, zero, odd; jal ra, leaf_wide; c.jalr t1; c.j tail
odd: jal t0, middle
tail: .org pc|0x1e; c.jalr t1; .org pc|0x1e; jal ra, leaf_wide; c.addi a0, -1; c.bnez a0, loop; c.j done
.align 32; leaf_wide: jalr zero, ra
.align 32; leaf_short: c.jr ra
.align 32; middle: c.addi a1, 1; jal ra, leaf_short; jalr zero, t0
"""

# Four threads running this put five entries in each of four BTB sets, because the thread ID
# flips set bits 9:8
BTBSETS = """
start: addi a0, zero, 300; .align 32
loop: c.addi a1, 1; jal zero, hop1
.org loop+0x2000; hop1: jal zero, hop2
.org loop+0x4000; hop2: jal zero, hop3
.org loop+0x6000; hop3: jal zero, hop4
.org loop+0x8000; hop4: c.addi a0, -1; c.beqz a0, done; jal zero, loop
"""

SWAP = """
start: addi a0, zero, 200; .align 32
loop: c.addi a0, -1; {}
next: c.bnez a0, loop
"""

# The inner loop falls through once every INNER + 1 conditional branches, counting the outer
# branch, so only a history that long sees the exit coming
PERIOD = """
start: addi a0, zero, {count}; .align 32
outer: addi a1, zero, {inner}
inner: c.addi a1, -1; c.bnez a1, inner; c.addi a0, -1; c.bnez a0, outer
"""

# Loop "second" exits 8 branches after loop "first" does, which T2 sees and T1 does not. The
# branches on bits 2 to 8 of the outer count come just beyond T2's 11 bits, so a longer table sees
# a new history every four iterations and holds the exit for four at most. The exit block holds
# no other branch.
EXIT8 = """
start: addi a0, zero, 1000; .align 32
outer: {noise}
first: addi a1, zero, 4
first_loop: c.addi a1, -1; c.bnez a1, first_loop; .align 32
second: addi a1, zero, 8
second_loop: c.addi a1, -1; c.bnez a1, second_loop; .align 32
c.addi a0, -1; c.bnez a0, outer
""".format(noise=" ".join(f"andi a2, a0, {1 << bit}; c.beqz a2, bit{bit}; .align 32; bit{bit}:"
                          for bit in range(2, 9)))

ALTERNATE = """
start: addi a0, zero, 2000; .align 32
loop: c.addi a0, -1; andi a2, a0, 1; c.beqz a2, skip; c.addi a1, 1
skip: c.bnez a0, loop
"""

# The two forward branches take turns being taken, so each iteration misses on the one that the
# entry lacks, and its insert meets the other one and the backward branch, which must stay
WINDOWLOOP = """
start: addi a0, zero, 1000; .align 32
loop: c.addi a0, -1; andi a2, a0, 1; c.beqz a2, even; c.addi a1, 1
even: c.bnez a2, odd; c.addi a1, 2
odd: c.bnez a0, loop
"""

# Two copies 16 KB apart. Address bit 14 flips index bit 9 as thread 1 does, so thread 0 in the
# first copy and thread 1 in the second read the same tagged rows.
TWIN_COPY = """
.org BASE+0x40+{copy}*0x4000; {start} addi a0, zero, 1500; addi a1, zero, 3; .align 32
loop{copy}: c.addi a1, -1; c.bnez a1, skip{copy}; addi a1, zero, 3
skip{copy}: c.addi a0, -1; c.bnez a0, loop{copy}; jal zero, done
"""


def twin(first):
    return "".join(TWIN_COPY.format(copy=copy, start="start:" if copy == first else "") for copy in (0, 1))


# Indirect jumps. An address is built as lui 0x10 plus its offset from BASE, and a target chosen at
# run time is a window base plus 32 times a small number.

# One-window loop that ends in an indirect jump to itself, its only branch, so that the backend
# resolves one branch per block. The count going negative turns the target into the exit window.
# The jump at offset 10 of a window with address bits 6:5 equal to 2 shifts zeros into the path, so
# every lookup is the one after the restart, whose mispredict allocated the predictor's entry.
INDHOT = """
start: addi a0, zero, 3000; lui t2, 0x10; addi t2, t2, loop-BASE; .align 64
loop: c.addi a0, -1; srli t1, a0, 63; slli t1, t1, 6; add t1, t1, t2; c.nop; c.nop; c.nop; c.jr t1
.align 64; jal zero, done
"""

# As indhot, but the jump goes to the start of the window or to its second halfword, switching
# every 128 iterations. Every block reads the same predictor rows, and each switch retrains them.
INDLOOP = """
start: addi a0, zero, 6000; lui t2, 0x10; addi t2, t2, loop-BASE; .align 32
loop: c.nop
entry: c.addi a0, -1; andi t1, a0, 128; srli t1, t1, 6; add t1, t1, t2; c.beqz a0, done; c.jr t1
"""

# Indirect jumps between two segments 8 MB apart, out of the BTB's reach both ways. The outward
# target alternates with a branch just before the jump, and the way back is one target.
FARJUMP = """
start: addi a0, zero, 600; lui t2, 0x10; addi t2, t2, back-BASE; .align 32
loop: c.addi a0, -1; andi a2, a0, 1; lui t1, 0x810; c.beqz a2, go; addi t1, t1, 64
go: jalr zero, t1
.align 32; back: c.bnez a0, loop; jal zero, done
.segment 0x810000; far_a: c.addi a1, 1; jalr zero, t2
.org 0x810040; far_b: c.addi a1, 2; jalr zero, t2
"""

# Placed at 0x2022000, the jump window 0x2022020 has address bits 16:5 equal to bits 28:17, so a
# thread-0 lookup with empty history has a zero tag in every table. No conditional branch enters the
# BTB, so the history stays empty.
ZEROTAG = """
start: addi a0, zero, 1500; lui t1, 0x10; addi t1, t1, body-BASE; jal zero, top
.org BASE+0x20; top: c.jr t1
.align 32; body: c.addi a0, -1; c.beqz a0, done; jal zero, top
"""

# The branch at offset 3 is taken three times in four, so the base predicts it taken, and in the
# fourth iteration a tagged override moves the block end onto the indirect jump at offset 4. That
# jump alternates between two windows, and a branch on the same count bit runs before every loop
# block.
TAGEJUMP = """
start: addi a0, zero, 2400; lui t2, 0x10; addi t2, t2, target-BASE; .align 32
loop: c.addi a0, -1; andi a2, a0, 3; andi t1, a0, 4; slli t1, t1, 3; add t1, t1, t2; c.bnez a2, skip; c.jr t1
.align 32; skip: andi a3, a0, 4; c.beqz a3, hint; hint: c.bnez a0, loop; jal zero, done
.align 32; target: jal zero, skip
.align 32; jal zero, skip
"""

# Two indirect jumps in one window. The first block of an iteration starts at offset 0 and ends at
# the first jump, the second starts at offset 1 and ends at the second, so both are slots of one
# BTB entry and read the same predictor rows. The first jump alternates between two windows.
TWOIND = """
start: addi a0, zero, 1500; lui t1, 0x10; addi t1, t1, first-BASE; lui t2, 0x10; addi t2, t2, back-BASE
jal zero, window; .align 32
window: c.jr t1; c.jr t2
.align 32; first: jal zero, window+2
.align 32; jal zero, window+2
.align 32; back: c.addi a0, -1; andi a3, a0, 2; c.beqz a3, hint
hint: lui t1, 0x10; addi t1, t1, first-BASE; slli a2, a3, 4; add t1, t1, a2; c.bnez a0, window; jal zero, done
"""

# An indirect call whose target alternates every iteration, told apart by the branch before it, so
# the predictor overrides the BTB's last target. The callees return at once to the next window.
INDCALL = """
start: addi a0, zero, 1200; lui t2, 0x10; addi t2, t2, callee-BASE; .align 32
loop: c.addi a0, -1; andi a3, a0, 1; c.beqz a3, hint
hint: andi t1, a0, 1; slli t1, t1, 5; add t1, t1, t2; .org loop+28; jalr ra, t1
c.bnez a0, loop; jal zero, done
.align 32; callee: c.addi a1, 1; c.jr ra
.align 32; c.addi a1, 2; c.jr ra
"""

# Four identical windows, each of which ends in an indirect jump to one of the four, chosen by bits
# 9 and 10 of a linear congruential sequence. Nearly every block retires with a target miss.
INDRAND_WINDOW = """
.align 32; w{0}: c.addi a0, -1; c.beqz a0, done; slli a3, s0, 2; add s0, s0, a3; addi s0, s0, 1
srli t1, s0, 4; andi t1, t1, 0x60; add t1, t1, t2; c.jr t1
"""
INDRAND = """
start: addi a0, zero, 4000; addi s0, zero, 1; lui t2, 0x10; addi t2, t2, w0-BASE; jal zero, w0
""" + "".join(INDRAND_WINDOW.format(window) for window in range(4))

CASES = [
    ("bringup", "counted loop, call, 4-byte return and a straddling instruction", BRINGUP),
    ("hotloop", "one-window loop with a compressed backward branch", HOTLOOP),
    ("stream", "four-window loop with one branch per iteration", STREAM),
    ("twocond", "two conditional branches in one window, the second data dependent", TWOCOND),
    ("rvcall", "c.jalr and jalr calls, c.jr and jalr returns, c.jr indirect jumps", RVCALL),
    ("leafcall", "calls to leaves that return at once, a t0-linked call, calls at offset 15", LEAFCALL),
    ("btbsets", "jumps in five windows 8 KB apart, five BTB entries per set with four threads", BTBSETS),
    ("swapjump", "loop with a jump at offset 2, the BTB history for swapcond", SWAP.format("jal zero, next")),
    ("swapcond", "swapjump with a never-taken branch in place of the jump",
     SWAP.format("blt zero, zero, next")),
    ("period10", "loop exit every 10 conditional branches", PERIOD.format(count=2000, inner=9)),
    ("period50", "loop exit every 50 conditional branches", PERIOD.format(count=400, inner=49)),
    ("period250", "loop exit every 250 conditional branches", PERIOD.format(count=80, inner=249)),
    ("alternate", "one-window loop with an alternating branch", ALTERNATE),
    ("twin0", "period-3 loop, first of two copies 16 KB apart", twin(0)),
    ("twin1", "period-3 loop, second of two copies 16 KB apart", twin(1)),
    ("windowloop", "one-window loop whose two forward branches take turns missing the BTB", WINDOWLOOP),
    ("exit8", "loop exit 8 branches after the previous loop exit, outer count bits further back", EXIT8),
    ("indhot", "one-window loop that ends in an indirect jump to itself", INDHOT),
    ("indloop", "one-window indirect loop whose target switches every 128 iterations", INDLOOP),
    ("farjump", "indirect jumps between segments 8 MB apart", FARJUMP),
    ("zerotag", "indirect jump in a window with a zero predictor tag once placed at 0x2022000", ZEROTAG),
    ("tagejump", "tagged override that moves the block end onto an indirect jump", TAGEJUMP),
    ("twoind", "two indirect jumps in one window", TWOIND),
    ("indcall", "indirect call to one of two callees, told apart by the branch before it", INDCALL),
    ("indrand", "indirect jumps to pseudo-random windows", INDRAND),
]


if __name__ == "__main__":
    for case in CASES:
        write(os.path.dirname(os.path.abspath(__file__)), *case)
