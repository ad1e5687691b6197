#!/usr/bin/env python3
"""Hand-assembled testbench programs: writes NAME.img and NAME.btr next to this file."""

import os

BASE = 0x10000
LINK = (1, 5)
REG = {"zero": 0, "ra": 1, "t0": 5, "t1": 6, "t2": 7, "s0": 8, "a0": 10, "a1": 11, "a2": 12, "a7": 17}
FUNCT3 = {"beq": 0, "bne": 1, "blt": 4, "addi": 0, "andi": 7, "jalr": 0}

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
    if name in ("addi", "andi", "jalr"):
        rd, rs, imm = (ops + [0])[:3]
        opcode = 0x67 if name == "jalr" else 0x13
        return (imm & 0xFFF) << 20 | rs << 15 | FUNCT3[name] << 12 | rd << 7 | opcode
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
    labels, items, pc = {}, [], BASE
    for statement in source.replace("\n", ";").split(";"):
        words = statement.replace(",", " ").split()
        while words and words[0].endswith(":"):
            labels[words.pop(0)[:-1]] = pc
        if not words:
            continue
        if words[0] in (".org", ".align"):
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
    return labels, [(pc, name, [value(word) for word in ops]) for pc, name, ops in items]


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
    labels, items = assemble(source + "\ndone: addi a7, zero, 93; ecall")
    halfwords = []
    for pc, op, ops in items:
        word = encode(pc, op, ops)
        halfwords += [word & 0xFFFF] + ([word >> 16] if not op.startswith("c.") else [])
    end_pc, records, end_count = run(items, labels["start"])
    origin = f"dv/tests/cases/tb/gen_cases.py, program {name}"
    with open(os.path.join(folder, name + ".img"), "w", newline="\n") as handle:
        handle.write(f"// generated by {origin}\n// base {BASE:x}\n// halfwords {len(halfwords)}\n")
        handle.writelines(f"{word:04x}\n" for word in halfwords)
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
]


if __name__ == "__main__":
    for case in CASES:
        write(os.path.dirname(os.path.abspath(__file__)), *case)
