#!/usr/bin/env python3
"""Random self-checking program generator.

The generator executes every instruction it emits on its own small evaluator
and ends the program with checks of every register and data word it touched.
"""

import argparse
import random

MASK = (1 << 64) - 1
W32 = 0xFFFFFFFF


def s64(x):
    x &= MASK
    return x - (1 << 64) if x >> 63 else x


def s32(x):
    x &= W32
    return x - (1 << 32) if x >> 31 else x


def sx32(x):
    return s32(x) & MASK


def rol(x, shift, width):
    mask = (1 << width) - 1
    shift %= width
    x &= mask
    return ((x << shift) | (x >> (width - shift))) & mask if shift else x


def count_leading(x, width):
    return next((width - 1 - i for i in range(width - 1, -1, -1) if (x >> i) & 1), width)


def count_trailing(x, width):
    return next((i for i in range(width) if (x >> i) & 1), width)


def divide(a, b, width, signed, remainder):
    mask = (1 << width) - 1
    if signed:
        a, b = a & mask, b & mask
        a = a - (1 << width) if a >> (width - 1) else a
        b = b - (1 << width) if b >> (width - 1) else b
        if b == 0:
            r = a if remainder else -1
        elif a == -(1 << (width - 1)) and b == -1:
            r = 0 if remainder else a
        else:
            q = abs(a) // abs(b)
            q = q if (a < 0) == (b < 0) else -q
            r = a - b * q if remainder else q
    else:
        a, b = a & mask, b & mask
        r = (a if remainder else mask) if b == 0 else (a % b if remainder else a // b)
    return sx32(r) if width == 32 else r & MASK


REG_REG = {
    "add": lambda a, b: a + b, "sub": lambda a, b: a - b,
    "sll": lambda a, b: a << (b & 63), "srl": lambda a, b: (a & MASK) >> (b & 63),
    "sra": lambda a, b: s64(a) >> (b & 63), "slt": lambda a, b: int(s64(a) < s64(b)),
    "sltu": lambda a, b: int((a & MASK) < (b & MASK)), "xor": lambda a, b: a ^ b,
    "or": lambda a, b: a | b, "and": lambda a, b: a & b,
    "addw": lambda a, b: sx32(a + b), "subw": lambda a, b: sx32(a - b),
    "sllw": lambda a, b: sx32(a << (b & 31)), "srlw": lambda a, b: sx32((a & W32) >> (b & 31)),
    "sraw": lambda a, b: sx32(s32(a) >> (b & 31)),
    "sh1add": lambda a, b: (a << 1) + b, "sh2add": lambda a, b: (a << 2) + b,
    "sh3add": lambda a, b: (a << 3) + b, "add.uw": lambda a, b: (a & W32) + b,
    "sh1add.uw": lambda a, b: ((a & W32) << 1) + b, "sh2add.uw": lambda a, b: ((a & W32) << 2) + b,
    "sh3add.uw": lambda a, b: ((a & W32) << 3) + b,
    "andn": lambda a, b: a & ~b, "orn": lambda a, b: a | ~b, "xnor": lambda a, b: ~(a ^ b),
    "min": lambda a, b: a if s64(a) < s64(b) else b, "max": lambda a, b: a if s64(a) > s64(b) else b,
    "minu": lambda a, b: a if (a & MASK) < (b & MASK) else b,
    "maxu": lambda a, b: a if (a & MASK) > (b & MASK) else b,
    "rol": lambda a, b: rol(a, b & 63, 64), "ror": lambda a, b: rol(a, 64 - (b & 63), 64),
    "rolw": lambda a, b: sx32(rol(a, b & 31, 32)), "rorw": lambda a, b: sx32(rol(a, 32 - (b & 31), 32)),
    "mul": lambda a, b: a * b, "mulh": lambda a, b: (s64(a) * s64(b)) >> 64,
    "mulhsu": lambda a, b: (s64(a) * (b & MASK)) >> 64,
    "mulhu": lambda a, b: ((a & MASK) * (b & MASK)) >> 64, "mulw": lambda a, b: sx32(a * b),
    "div": lambda a, b: divide(a, b, 64, True, False), "divu": lambda a, b: divide(a, b, 64, False, False),
    "rem": lambda a, b: divide(a, b, 64, True, True), "remu": lambda a, b: divide(a, b, 64, False, True),
    "divw": lambda a, b: divide(a, b, 32, True, False), "divuw": lambda a, b: divide(a, b, 32, False, False),
    "remw": lambda a, b: divide(a, b, 32, True, True), "remuw": lambda a, b: divide(a, b, 32, False, True),
}

UNARY = {
    "clz": lambda a: count_leading(a & MASK, 64), "ctz": lambda a: count_trailing(a & MASK, 64),
    "cpop": lambda a: bin(a & MASK).count("1"), "clzw": lambda a: count_leading(a & W32, 32),
    "ctzw": lambda a: count_trailing(a & W32, 32), "cpopw": lambda a: bin(a & W32).count("1"),
    "sext.b": lambda a: ((a & 0xFF) ^ 0x80) - 0x80, "sext.h": lambda a: ((a & 0xFFFF) ^ 0x8000) - 0x8000,
    "zext.h": lambda a: a & 0xFFFF,
    "orc.b": lambda a: sum((0xFF if (a >> (8 * i)) & 0xFF else 0) << (8 * i) for i in range(8)),
    "rev8": lambda a: int.from_bytes((a & MASK).to_bytes(8, "little"), "big"),
}

IMMEDIATE = {
    "addi": (lambda a, i: a + i, -2048, 2047), "slti": (lambda a, i: int(s64(a) < i), -2048, 2047),
    "sltiu": (lambda a, i: int((a & MASK) < (i & MASK)), -2048, 2047),
    "xori": (lambda a, i: a ^ i, -2048, 2047), "ori": (lambda a, i: a | i, -2048, 2047),
    "andi": (lambda a, i: a & i, -2048, 2047), "slli": (lambda a, i: a << i, 0, 63),
    "srli": (lambda a, i: (a & MASK) >> i, 0, 63), "srai": (lambda a, i: s64(a) >> i, 0, 63),
    "addiw": (lambda a, i: sx32(a + i), -2048, 2047), "slliw": (lambda a, i: sx32(a << i), 0, 31),
    "srliw": (lambda a, i: sx32((a & W32) >> i), 0, 31), "sraiw": (lambda a, i: sx32(s32(a) >> i), 0, 31),
    "rori": (lambda a, i: rol(a, 64 - i, 64), 0, 63), "roriw": (lambda a, i: sx32(rol(a, 32 - i, 32)), 0, 31),
    "slli.uw": (lambda a, i: (a & W32) << i, 0, 63),
}

BRANCHES = {
    "beq": lambda a, b: a == b, "bne": lambda a, b: a != b,
    "blt": lambda a, b: s64(a) < s64(b), "bge": lambda a, b: s64(a) >= s64(b),
    "bltu": lambda a, b: (a & MASK) < (b & MASK), "bgeu": lambda a, b: (a & MASK) >= (b & MASK),
}

LOADS = {"lb": (1, True), "lh": (2, True), "lw": (4, True), "ld": (8, True),
         "lbu": (1, False), "lhu": (2, False), "lwu": (4, False)}
STORES = {"sb": 1, "sh": 2, "sw": 4, "sd": 8}

POOL = [5, 6, 7, 9] + list(range(10, 31))
DATA_BYTES = 1024
CORNERS = [0, 1, 2, -1, 0x7FFFFFFFFFFFFFFF, -(1 << 63), 0x80000000, 0x7FFFFFFF, 0xFFFFFFFF,
           -0x80000000, 0x100000000, 0xFF, 0x8000]


class Generator:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.regs = {r: 0 for r in POOL}
        self.memory = bytearray(self.rng.getrandbits(8) for _ in range(DATA_BYTES))
        self.lines = []
        self.label = 0

    def emit(self, text):
        self.lines.append("  " + text)

    def new_label(self):
        self.label += 1
        return f"r{self.label}"

    def value(self):
        if self.rng.random() < 0.4:
            return self.rng.choice(CORNERS) & MASK
        return self.rng.getrandbits(64)

    def source(self):
        return self.rng.choice(POOL)

    def write(self, rd, value, live):
        if live:
            self.regs[rd] = value & MASK

    # One random op; live is False on a path the program skips.
    def op(self, live, allow_memory=True):
        kind = self.rng.random()
        rd = self.rng.choice(POOL)
        if kind < 0.35:
            name = self.rng.choice(list(REG_REG))
            a, b = self.source(), self.source()
            self.emit(f"{name} x{rd}, x{a}, x{b}")
            self.write(rd, REG_REG[name](self.regs[a], self.regs[b]), live)
        elif kind < 0.55:
            name = self.rng.choice(list(IMMEDIATE))
            function, low, high = IMMEDIATE[name]
            a, imm = self.source(), self.rng.randint(low, high)
            self.emit(f"{name} x{rd}, x{a}, {imm}")
            self.write(rd, function(self.regs[a], imm), live)
        elif kind < 0.62:
            name = self.rng.choice(list(UNARY))
            a = self.source()
            self.emit(f"{name} x{rd}, x{a}")
            self.write(rd, UNARY[name](self.regs[a]), live)
        elif kind < 0.65:
            value = self.rng.getrandbits(20)
            self.emit(f"lui x{rd}, {value}")
            self.write(rd, s64(sx32(value << 12)), live)
        elif kind < 0.82 and allow_memory:
            name = self.rng.choice(list(LOADS))
            size, signed = LOADS[name]
            offset = self.rng.randrange(0, DATA_BYTES, size)
            self.emit(f"{name} x{rd}, {offset}(s0)")
            if live:
                raw = int.from_bytes(self.memory[offset:offset + size], "little")
                if signed and raw >> (8 * size - 1):
                    raw -= 1 << (8 * size)
                self.write(rd, raw, live)
        elif allow_memory:
            name = self.rng.choice(list(STORES))
            size = STORES[name]
            # stores cluster near recent loads to exercise forwarding
            offset = self.rng.randrange(0, 128 if self.rng.random() < 0.6 else DATA_BYTES, size)
            a = self.source()
            self.emit(f"{name} x{a}, {offset}(s0)")
            if live:
                self.memory[offset:offset + size] = (self.regs[a] & ((1 << (8 * size)) - 1)).to_bytes(
                    size, "little")
        else:
            self.op(live, allow_memory)

    def branch_block(self, live):
        name = self.rng.choice(list(BRANCHES))
        a, b = self.source(), self.source()
        if self.rng.random() < 0.3:
            b = a
        taken = BRANCHES[name](self.regs[a], self.regs[b]) if live else False
        label = self.new_label()
        self.emit(f"{name} x{a}, x{b}, {label}")
        for _ in range(self.rng.randint(1, 6)):
            self.op(live and not taken)
        self.lines.append(f"{label}:")

    def loop_block(self, live):
        count = self.rng.randint(2, 6)
        label = self.new_label()
        self.emit(f"li tp, {count}")
        self.lines.append(f"{label}:")
        body_rng_state = self.rng.getstate()
        for iteration in range(count):
            self.rng.setstate(body_rng_state)
            mark = len(self.lines)
            for _ in range(self.rng.randint(2, 8)):
                self.op(live)
            if iteration:
                del self.lines[mark:]
        self.emit("addi tp, tp, -1")
        self.emit(f"bnez tp, {label}")

    def call_block(self, live):
        label = self.new_label()
        after = self.new_label()
        self.emit(f"jal ra, {label}")
        self.emit(f"j {after}")
        self.lines.append(f"{label}:")
        for _ in range(self.rng.randint(1, 4)):
            self.op(live, allow_memory=False)
        self.emit("ret")
        self.lines.append(f"{after}:")

    def generate(self, blocks):
        self.emit("la s0, ooe_random_data")
        for r in POOL:
            value = self.value()
            self.emit(f"li x{r}, {hex(value)}")
            self.regs[r] = value
        for _ in range(blocks):
            choice = self.rng.random()
            if choice < 0.35:
                self.branch_block(True)
            elif choice < 0.5:
                self.loop_block(True)
            elif choice < 0.6:
                self.call_block(True)
            else:
                for _ in range(self.rng.randint(4, 16)):
                    self.op(True)

        self.emit("li gp, 1")
        for r in POOL:
            self.emit(f"li t6, {hex(self.regs[r])}")
            self.emit(f"bne x{r}, t6, ooe_random_fail")
        self.emit("li gp, 2")
        for offset in range(0, DATA_BYTES, 8):
            value = int.from_bytes(self.memory[offset:offset + 8], "little")
            self.emit(f"ld t5, {offset}(s0)")
            self.emit(f"li t6, {hex(value)}")
            self.emit(f"bne t5, t6, ooe_random_fail")
        self.emit("j ooe_pass")
        self.lines.append("ooe_random_fail:")
        self.emit("j ooe_fail")



# SPECULATION MODE
# Programs are written as plain text and then run on a small interpreter of
# that text, twice, with two base addresses. Both runs must end in the same
# checked state, which shows that no checked value depends on where the data
# region was linked.

VALUES = [5, 6, 7, 10, 11, 12, 13, 14, 15, 16, 17, 28, 29, 30]
POINTERS = [9, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27]
COUNTER = 4
BASE = 8
TEMP = 31
MSPECCTL = 0x7C0
MSPECCTL_KEEP = 0xF3

SCRATCH_END = 0x800
PARAMS = 0x800
IDENTITY = 0x1000
PERMUTATIONS = 0x1200
RANDOM_TABLE = 0x1600
TABLES_END = 0x3000
PERMUTATION_SIZES = [16, 32, 64, 128, 256]

STRIDES_FIT = [8, 16, 24, 32, 40, 64, 72, 128, -8, -16, -64]
STRIDES_SPILL = [4096, 4160, 8192, 2112, 1024, 576, -4096, -4160]
RECORD_SIZES = [24, 40, 48, 56, 72, 96]
NODE_SIZES = [16, 24, 32, 64, 128, 192, 256]
FILLER_REG_REG = [name for name in REG_REG if name not in ("sll", "srl", "sra")]


class Machine:
    def __init__(self, lines, memory, base, limit):
        self.memory = bytearray(memory)
        self.base = base
        self.limit = limit
        self.regs = [0] * 32
        self.mspecctl = 0x20
        self.traps = 0
        self.steps = 0
        self.written = set()
        self.labels = {}
        self.program = []
        for text in lines:
            text = text.strip()
            if text.endswith(":"):
                self.labels[text[:-1]] = len(self.program)
            else:
                self.program.append(text)
        self.program = [self.decode(text) for text in self.program]

    @staticmethod
    def reg(text):
        assert text.startswith("x"), text
        return int(text[1:])

    @staticmethod
    def address(text):
        offset, rest = text.split("(")
        if not -2048 <= int(offset, 0) < 2048:
            raise ValueError(f"offset out of range in {text!r}")
        return int(offset, 0), Machine.reg(rest.rstrip(")"))

    def set(self, rd, value):
        if rd:
            self.regs[rd] = value & MASK

    def access(self, rs, offset, size):
        address = (self.regs[rs] + offset) & MASK
        relative = address - self.base
        if relative < 0 or relative + size > len(self.memory):
            raise ValueError(f"access outside the region at {hex(address)}")
        return relative, address % size != 0

    def decode(self, text):
        name, _, rest = text.partition(" ")
        args = [a.strip() for a in rest.split(",")] if rest else []
        r = self.reg
        if name in REG_REG:
            rd, a, b = r(args[0]), r(args[1]), r(args[2])
            function = REG_REG[name]
            return lambda m: m.set(rd, function(m.regs[a], m.regs[b]))
        if name in IMMEDIATE:
            rd, a, imm = r(args[0]), r(args[1]), int(args[2], 0)
            function, low, high = IMMEDIATE[name]
            if not low <= imm <= high:
                raise ValueError(f"immediate out of range in {text!r}")
            return lambda m: m.set(rd, function(m.regs[a], imm))
        if name in UNARY:
            rd, a = r(args[0]), r(args[1])
            function = UNARY[name]
            return lambda m: m.set(rd, function(m.regs[a]))
        if name in LOADS:
            rd = r(args[0])
            offset, rs = self.address(args[1])
            size, signed = LOADS[name]
            return lambda m: m.load(rd, rs, offset, size, signed)
        if name in STORES:
            rs2 = r(args[0])
            offset, rs = self.address(args[1])
            size = STORES[name]
            return lambda m: m.store(rs2, rs, offset, size)
        if name in BRANCHES:
            a, b, label = r(args[0]), r(args[1]), args[2]
            function = BRANCHES[name]
            return lambda m: m.labels[label] if function(m.regs[a], m.regs[b]) else None
        if name in ("beqz", "bnez", "bltz", "bgez"):
            a, label = r(args[0]), args[1]
            function = BRANCHES[{"beqz": "beq", "bnez": "bne", "bltz": "blt", "bgez": "bge"}[name]]
            return lambda m: m.labels[label] if function(m.regs[a], 0) else None
        if name == "j":
            label = args[0]
            return lambda m: m.labels[label]
        if name == "li":
            rd, value = r(args[0]), int(args[1], 0)
            return lambda m: m.set(rd, value)
        if name == "mv":
            rd, a = r(args[0]), r(args[1])
            return lambda m: m.set(rd, m.regs[a])
        if name == "la":
            rd = r(args[0])
            return lambda m: m.set(rd, m.base)
        if name == "csrw":
            a = r(args[1])
            return lambda m: m.write_csr(a)
        if name == "csrr":
            rd = r(args[0])
            return lambda m: m.set(rd, m.mspecctl)
        raise ValueError(f"cannot interpret {text!r}")

    def write_csr(self, rs):
        self.mspecctl = self.regs[rs] & MSPECCTL_KEEP

    def load(self, rd, rs, offset, size, signed):
        relative, misaligned = self.access(rs, offset, size)
        if misaligned:
            self.traps += 1
            return
        raw = int.from_bytes(self.memory[relative:relative + size], "little")
        if signed and raw >> (8 * size - 1):
            raw -= 1 << (8 * size)
        self.set(rd, raw)

    def store(self, rs2, rs, offset, size):
        relative, misaligned = self.access(rs, offset, size)
        if misaligned:
            self.traps += 1
            return
        if IDENTITY <= relative < TABLES_END:
            raise ValueError(f"store into the tables at {hex(relative)}")
        value = self.regs[rs2] & ((1 << (8 * size)) - 1)
        self.memory[relative:relative + size] = value.to_bytes(size, "little")
        self.written.add(relative & ~7)

    def run(self):
        pc = 0
        program = self.program
        while pc < len(program):
            self.steps += 1
            if self.steps > self.limit:
                raise ValueError("program does not end")
            target = program[pc](self)
            pc = pc + 1 if target is None else target


class SpecGenerator:
    def __init__(self, seed, region, csr_writes):
        self.rng = random.Random(seed)
        self.region = region
        self.csr_writes = csr_writes
        self.memory = bytearray(self.rng.getrandbits(8) for _ in range(region))
        self.lines = []
        self.label = 0
        self.tables()

    # Fixed tables: identity and random permutations of node indices, as u16
    def tables(self):
        for i in range(256):
            self.memory[IDENTITY + 2 * i:IDENTITY + 2 * i + 2] = i.to_bytes(2, "little")
        offset = PERMUTATIONS
        self.permutation_at = {}
        for size in PERMUTATION_SIZES:
            order = list(range(size))
            self.rng.shuffle(order)
            self.permutation_at[size] = offset
            for index in order:
                self.memory[offset:offset + 2] = index.to_bytes(2, "little")
                offset += 2
        assert offset <= RANDOM_TABLE

    def emit(self, text):
        self.lines.append("  " + text)

    def mark(self, label):
        self.lines.append(f"{label}:")

    def new_label(self):
        self.label += 1
        return f"s{self.label}"

    def value_reg(self):
        return self.rng.choice(VALUES)

    def pointers(self, count):
        return self.rng.sample(POINTERS, count)

    def pointer_to(self, register, relative):
        self.emit(f"li x{register}, {relative}")
        self.emit(f"add x{register}, x{BASE}, x{register}")

    # A window of the data zone, small enough to stay in the data cache or not
    def window(self, spill):
        zone = self.region - TABLES_END
        size = zone if spill else self.rng.choice([2048, 4096, 8192, 16384])
        start = TABLES_END + self.rng.randrange(0, zone - size + 1, 64)
        return start, size

    # ALU work on values, mostly on the latest load results
    def compute(self, loaded, count):
        for _ in range(count):
            rd = self.value_reg()
            a = self.rng.choice(loaded) if loaded and self.rng.random() < 0.6 else self.value_reg()
            b = self.rng.choice(loaded + VALUES) if loaded else self.value_reg()
            kind = self.rng.random()
            if kind < 0.25:
                name = self.rng.choice(["mul", "mulh", "mulhu", "mulw", "div", "divu", "rem", "remu",
                                        "divw", "remuw"])
                self.emit(f"{name} x{rd}, x{a}, x{b}")
            elif kind < 0.7:
                self.emit(f"{self.rng.choice(FILLER_REG_REG)} x{rd}, x{a}, x{b}")
            elif kind < 0.9:
                name = self.rng.choice(list(IMMEDIATE))
                _, low, high = IMMEDIATE[name]
                self.emit(f"{name} x{rd}, x{a}, {self.rng.randint(low, high)}")
            else:
                self.emit(f"{self.rng.choice(list(UNARY))} x{rd}, x{a}")

    # A forward branch on a load result over a few ops
    def branch_on(self, loaded):
        label = self.new_label()
        a = self.rng.choice(loaded)
        form = self.rng.random()
        if form < 0.3:
            self.emit(f"{self.rng.choice(['bltz', 'bgez', 'beqz', 'bnez'])} x{a}, {label}")
        elif form < 0.7:
            self.emit(f"andi x{TEMP}, x{a}, {self.rng.choice([1, 3, 7, 0x40])}")
            self.emit(f"{self.rng.choice(['beqz', 'bnez'])} x{TEMP}, {label}")
        else:
            b = self.value_reg()
            self.emit(f"{self.rng.choice(list(BRANCHES))} x{a}, x{b}, {label}")
        self.compute(loaded, self.rng.randint(1, 4))
        self.mark(label)

    def speculation_control(self, source=None):
        if not self.csr_writes:
            return
        if source is None:
            value = sum(1 << bit for bit in (0, 1) if self.rng.random() < 0.3)
            value |= (self.rng.randrange(16) << 4) | (self.rng.getrandbits(2) << 2)
            self.emit(f"li x{TEMP}, {value}")
            source = TEMP
        self.emit(f"csrw {MSPECCTL}, x{source}")
        if self.rng.random() < 0.5:
            self.emit(f"csrr x{self.value_reg()}, {MSPECCTL}")

    def restore_speculation(self):
        if self.csr_writes and self.rng.random() < 0.7:
            self.emit(f"li x{TEMP}, {(self.rng.randrange(1, 16) << 4)}")
            self.emit(f"csrw {MSPECCTL}, x{TEMP}")

    # A new mspecctl value for one block of traffic
    def control_block(self):
        self.speculation_control()
        self.rng.choice([self.walk_block, self.indirect_block, self.list_block, self.collide_block])()
        self.restore_speculation()

    # BLOCKS

    # Strided walks and arrays of structures, one stride per phase
    def walk_block(self):
        record = self.rng.random() < 0.35
        phases = self.rng.randint(1, 3)
        params, outer, pointer, stride, second = self.pointers(5)
        width = self.rng.choice([8, 4, 2, 1])
        fields = []
        if record:
            size = self.rng.choice(RECORD_SIZES)
            for _ in range(self.rng.randint(2, 4)):
                name = self.rng.choice(list(LOADS))
                field_size = LOADS[name][0]
                fields.append((name, self.rng.randrange(0, size - 7, field_size)))
            store_field = self.rng.randrange(0, size - 7, 8) if self.rng.random() < 0.6 else None
        else:
            names = [n for n in LOADS if LOADS[n][0] == width]
            fields = [(self.rng.choice(names), 0)]
            if self.rng.random() < 0.4:
                fields.append((self.rng.choice(list(LOADS)), 8 * self.rng.randint(1, 7)))
            store_field = 8 * self.rng.randint(0, 7) if self.rng.random() < 0.4 else None
        span = max(offset for _, offset in fields) + 8
        if store_field is not None:
            span = max(span, store_field + 8)

        table = []
        for phase in range(phases):
            spill = self.rng.random() < 0.4
            if record:
                step = size * self.rng.choice([1, 1, 1, -1, 2])
            else:
                step = self.rng.choice(STRIDES_SPILL if spill else STRIDES_FIT)
            count = self.rng.randint(4, 12) if spill else self.rng.randint(6, 40)
            first, extent = self.window(spill)
            reach = abs(step) * (count - 1) + span
            if reach > extent:
                count = max(1, (extent - span) // abs(step) + 1)
                reach = abs(step) * (count - 1) + span
            start = first + self.rng.randrange(0, extent - reach + 1, 64)
            if step < 0:
                start += abs(step) * (count - 1)
            # a phase that starts off alignment traps on every wide access
            if self.rng.random() < 0.08 and start + span + 7 + (count - 1) * max(step, 0) <= self.region:
                start += self.rng.choice([1, 2, 4])
                count = min(count, 3)
            table.append((start, step, count))

        slot = PARAMS + 8 * self.rng.randrange(0, 200)
        slot = min(slot, PARAMS + 0x800 - 24 * phases)
        self.pointer_to(params, slot)
        for index, (start, step, count) in enumerate(table):
            for word, value in enumerate((start, step, count)):
                self.emit(f"li x{TEMP}, {value}")
                self.emit(f"sd x{TEMP}, {24 * index + 8 * word}(x{params})")
        self.emit(f"li x{outer}, {phases}")
        phase_label, inner_label = self.new_label(), self.new_label()
        self.mark(phase_label)
        self.emit(f"ld x{pointer}, 0(x{params})")
        self.emit(f"add x{pointer}, x{BASE}, x{pointer}")
        self.emit(f"ld x{stride}, 8(x{params})")
        self.emit(f"ld x{COUNTER}, 16(x{params})")
        self.mark(inner_label)
        loaded = []
        for name, offset in fields:
            rd = self.value_reg()
            self.emit(f"{name} x{rd}, {offset}(x{pointer})")
            loaded.append(rd)
            if self.rng.random() < 0.4:
                self.compute(loaded, 1)
        self.compute(loaded, self.rng.randint(1, 4))
        if self.rng.random() < 0.5:
            self.branch_on(loaded)
        if store_field is not None:
            self.emit(f"{self.rng.choice(list(STORES))} x{self.rng.choice(loaded + VALUES)}, "
                      f"{store_field}(x{pointer})")
        in_loop_control = self.csr_writes and self.rng.random() < 0.05
        if in_loop_control:
            self.speculation_control(self.rng.choice(loaded))
        self.emit(f"add x{pointer}, x{pointer}, x{stride}")
        self.emit(f"addi x{COUNTER}, x{COUNTER}, -1")
        self.emit(f"bnez x{COUNTER}, {inner_label}")
        self.emit(f"addi x{params}, x{params}, 24")
        self.emit(f"addi x{outer}, x{outer}, -1")
        self.emit(f"bnez x{outer}, {phase_label}")
        if in_loop_control:
            self.restore_speculation()

    # Loads through an index read from a table
    def indirect_block(self):
        indices, data, index = self.pointers(3)
        spill = self.rng.random() < 0.4
        first, extent = self.window(spill)
        element = self.rng.choice([8, 16, 32, 64])
        elements = min(2048, extent // element)
        mask = elements - 1 if elements & (elements - 1) == 0 else (1 << (elements.bit_length() - 1)) - 1
        sequential = self.rng.random() < 0.3
        count = self.rng.randint(8, 48)
        if sequential:
            index_name = "lhu"
            table = IDENTITY + 2 * self.rng.randrange(0, 256 - count)
        else:
            index_name = self.rng.choice(["lhu", "lwu", "lbu", "lh"])
            entries = (TABLES_END - RANDOM_TABLE) // LOADS[index_name][0]
            table = RANDOM_TABLE + LOADS[index_name][0] * self.rng.randrange(0, entries - count)
        index_size = LOADS[index_name][0]
        self.pointer_to(indices, table)
        self.pointer_to(data, first)
        self.emit(f"li x{COUNTER}, {count}")
        label = self.new_label()
        self.mark(label)
        self.emit(f"{index_name} x{index}, 0(x{indices})")
        self.emit(f"andi x{index}, x{index}, {mask}")
        self.emit(f"slli x{index}, x{index}, {element.bit_length() - 1}")
        self.emit(f"add x{index}, x{data}, x{index}")
        loaded = []
        for _ in range(self.rng.randint(1, 2)):
            name = self.rng.choice(list(LOADS))
            size = LOADS[name][0]
            rd = self.value_reg()
            self.emit(f"{name} x{rd}, {self.rng.randrange(0, element, size)}(x{index})")
            loaded.append(rd)
        self.compute(loaded, self.rng.randint(1, 3))
        if self.rng.random() < 0.5:
            self.branch_on(loaded)
        if self.rng.random() < 0.4:
            name = self.rng.choice(list(STORES))
            size = STORES[name]
            self.emit(f"{name} x{self.rng.choice(loaded + VALUES)}, {self.rng.randrange(0, element, size)}"
                      f"(x{index})")
        self.emit(f"addi x{indices}, x{indices}, {index_size}")
        self.emit(f"addi x{COUNTER}, x{COUNTER}, -1")
        self.emit(f"bnez x{COUNTER}, {label}")

    # A list built in memory in sequential or random node order, then chased
    def list_block(self):
        table, node, target, scale, window, current, link = self.pointers(7)
        count = self.rng.choice(PERMUTATION_SIZES)
        spill = self.rng.random() < 0.4
        size = self.rng.choice(NODE_SIZES)
        while count * size > self.region - TABLES_END:
            count //= 2
        first, extent = self.window(spill)
        if count * size > extent:
            first, extent = TABLES_END, self.region - TABLES_END
        start = first + self.rng.randrange(0, extent - count * size + 1, 64 if size % 64 == 0 else 8)
        order = self.rng.random()
        if order < 0.4:
            table_at = IDENTITY
        else:
            table_at = self.permutation_at[count]
        self.pointer_to(table, table_at)
        self.emit(f"li x{scale}, {size}")
        self.emit(f"li x{window}, {start}")
        self.emit(f"li x{COUNTER}, {count - 1}")
        self.emit(f"lhu x{current}, 0(x{table})")
        self.emit(f"mul x{current}, x{current}, x{scale}")
        self.emit(f"add x{current}, x{current}, x{window}")
        self.emit(f"mv x{link}, x{current}")
        build = self.new_label()
        self.mark(build)
        self.emit(f"lhu x{target}, 2(x{table})")
        self.emit(f"mul x{target}, x{target}, x{scale}")
        self.emit(f"add x{target}, x{target}, x{window}")
        self.emit(f"add x{node}, x{BASE}, x{current}")
        self.emit(f"sd x{target}, 0(x{node})")
        self.emit(f"mv x{current}, x{target}")
        self.emit(f"addi x{table}, x{table}, 2")
        self.emit(f"addi x{COUNTER}, x{COUNTER}, -1")
        self.emit(f"bnez x{COUNTER}, {build}")
        self.emit(f"add x{node}, x{BASE}, x{current}")
        self.emit(f"sd x0, 0(x{node})")
        # link holds the head offset
        for _ in range(self.rng.choice([1, 1, 2])):
            self.emit(f"add x{node}, x{BASE}, x{link}")
            chase = self.new_label()
            self.mark(chase)
            loaded = []
            rd = self.value_reg()
            name = self.rng.choice(["ld", "lw", "lwu", "lh", "lbu"])
            self.emit(f"{name} x{rd}, 8(x{node})")
            loaded.append(rd)
            self.compute(loaded, self.rng.randint(0, 3))
            if self.rng.random() < 0.4:
                self.branch_on(loaded)
            if self.rng.random() < 0.3:
                self.emit(f"{self.rng.choice(['sd', 'sw', 'sh'])} x{self.value_reg()}, 8(x{node})")
            self.emit(f"ld x{target}, 0(x{node})")
            self.emit(f"add x{node}, x{BASE}, x{target}")
            self.emit(f"bnez x{target}, {chase}")

    # Probes of an open hash table, twice over the same keys
    def hash_block(self):
        keys, table, slot, factor, passes = self.pointers(5)
        spill = self.rng.random() < 0.3
        first, extent = self.window(spill)
        bits = min(self.rng.randint(6, 11), (extent // 16).bit_length() - 1)
        start = first + self.rng.randrange(0, extent - 16 * (1 << bits) + 1, 64)
        count = self.rng.randint(8, 32)
        key_table = RANDOM_TABLE + 4 * self.rng.randrange(0, (TABLES_END - RANDOM_TABLE) // 4 - count)
        by_remainder = self.rng.random() < 0.4
        key, value, accumulator = self.rng.sample(VALUES, 3)
        self.pointer_to(table, start)
        if by_remainder:
            primes = [p for p in (61, 127, 251, 509, 1021, 2039) if p < (1 << bits)]
            self.emit(f"li x{factor}, {self.rng.choice(primes)}")
        else:
            self.emit(f"li x{factor}, {hex(self.rng.getrandbits(64) | 1)}")
        self.emit(f"li x{passes}, 2")
        again = self.new_label()
        self.mark(again)
        self.pointer_to(keys, key_table)
        self.emit(f"li x{COUNTER}, {count}")
        probe, miss, step = self.new_label(), self.new_label(), self.new_label()
        self.mark(probe)
        self.emit(f"lwu x{key}, 0(x{keys})")
        if by_remainder:
            self.emit(f"remu x{slot}, x{key}, x{factor}")
        else:
            self.emit(f"mul x{slot}, x{key}, x{factor}")
            self.emit(f"srli x{slot}, x{slot}, {64 - bits}")
        self.emit(f"slli x{slot}, x{slot}, 4")
        self.emit(f"add x{slot}, x{table}, x{slot}")
        self.emit(f"ld x{value}, 0(x{slot})")
        self.emit(f"bne x{value}, x{key}, {miss}")
        self.emit(f"ld x{value}, 8(x{slot})")
        self.emit(f"add x{accumulator}, x{accumulator}, x{value}")
        self.emit(f"j {step}")
        self.mark(miss)
        self.emit(f"sd x{key}, 0(x{slot})")
        self.emit(f"sd x{accumulator}, 8(x{slot})")
        self.mark(step)
        self.emit(f"addi x{keys}, x{keys}, 4")
        self.emit(f"addi x{COUNTER}, x{COUNTER}, -1")
        self.emit(f"bnez x{COUNTER}, {probe}")
        self.emit(f"addi x{passes}, x{passes}, -1")
        self.emit(f"bnez x{passes}, {again}")

    # Stores and loads to one address or overlapping ones, a few ops apart
    def pair_block(self):
        for _ in range(self.rng.randint(2, 6)):
            store = self.rng.choice(list(STORES))
            load = self.rng.choice(list(LOADS))
            store_size, load_size = STORES[store], LOADS[load][0]
            line = self.rng.randrange(0, SCRATCH_END - 16, 16)
            store_at = line + self.rng.randrange(0, 16 - store_size + 1, store_size)
            load_at = line + self.rng.randrange(0, 16 - load_size + 1, load_size)
            if self.rng.random() < 0.4:
                load_at = store_at - store_at % load_size
            rd = self.value_reg()
            if self.rng.random() < 0.5:
                self.emit(f"{store} x{self.value_reg()}, {store_at}(x{BASE})")
                self.compute([], self.rng.randint(0, 2))
                self.emit(f"{load} x{rd}, {load_at}(x{BASE})")
            else:
                self.emit(f"{load} x{rd}, {load_at}(x{BASE})")
                self.compute([rd], self.rng.randint(0, 2))
                self.emit(f"{store} x{self.rng.choice([rd] + VALUES)}, {store_at}(x{BASE})")
            self.compute([rd], self.rng.randint(0, 2))

    # A store to an address known late and a load that it sometimes overlaps
    def collide_block(self):
        indices, where, one = self.pointers(3)
        count = self.rng.randint(8, 40)
        slots = self.rng.choice([2, 4, 8, 16])
        area = self.rng.randrange(0, SCRATCH_END - 8 * slots, 8)
        table = RANDOM_TABLE + self.rng.randrange(0, TABLES_END - RANDOM_TABLE - count)
        self.pointer_to(indices, table)
        self.emit(f"li x{one}, 1")
        self.emit(f"li x{COUNTER}, {count}")
        label = self.new_label()
        self.mark(label)
        self.emit(f"lbu x{where}, 0(x{indices})")
        self.emit(f"andi x{where}, x{where}, {8 * (slots - 1)}")
        # a divide by one makes the store address late
        if self.rng.random() < 0.5:
            self.emit(f"divu x{where}, x{where}, x{one}")
        self.emit(f"add x{where}, x{where}, x{BASE}")
        store = self.rng.choice(list(STORES))
        store_at = self.rng.randrange(0, 8, STORES[store])
        load = self.rng.choice(list(LOADS))
        load_at = area + self.rng.randrange(0, 8 * slots, LOADS[load][0])
        rd, source = self.value_reg(), self.value_reg()
        if self.rng.random() < 0.7:
            self.emit(f"{store} x{source}, {area + store_at}(x{where})")
            self.compute([], self.rng.randint(0, 1))
            self.emit(f"{load} x{rd}, {load_at}(x{BASE})")
        else:
            self.emit(f"{load} x{rd}, {load_at}(x{BASE})")
            self.emit(f"{store} x{source}, {area + store_at}(x{where})")
        self.compute([rd], self.rng.randint(1, 3))
        self.emit(f"addi x{indices}, x{indices}, 1")
        self.emit(f"addi x{COUNTER}, x{COUNTER}, -1")
        self.emit(f"bnez x{COUNTER}, {label}")

    # Wide accesses off their alignment; the skip hook resumes after each
    def misaligned_block(self):
        for _ in range(self.rng.randint(1, 2)):
            if self.rng.random() < 0.6:
                name = self.rng.choice(["lh", "lhu", "lw", "lwu", "ld"])
                size = LOADS[name][0]
                offset = self.rng.randrange(0, SCRATCH_END - 16)
                if offset % size == 0:
                    offset += 1
                self.emit(f"{name} x{self.value_reg()}, {offset}(x{BASE})")
            else:
                name = self.rng.choice(["sh", "sw", "sd"])
                size = STORES[name]
                offset = self.rng.randrange(0, SCRATCH_END - 16)
                if offset % size == 0:
                    offset += 1
                self.emit(f"{name} x{self.value_reg()}, {offset}(x{BASE})")

    def alu_block(self):
        self.compute([], self.rng.randint(2, 8))

    def generate(self, blocks):
        self.emit(f"la x{BASE}, ooe_spec_data")
        for r in VALUES + POINTERS:
            value = self.rng.choice(CORNERS) & MASK if self.rng.random() < 0.4 else self.rng.getrandbits(64)
            self.emit(f"li x{r}, {hex(value)}")
        kinds = [(self.walk_block, 0.26), (self.indirect_block, 0.14), (self.list_block, 0.12),
                 (self.hash_block, 0.1), (self.pair_block, 0.1), (self.collide_block, 0.1),
                 (self.misaligned_block, 0.06), (self.alu_block, 0.02),
                 (self.control_block, 0.1)]
        for index in range(blocks):
            if self.csr_writes and index % 6 == 5:
                self.control_block()
            choice = self.rng.random()
            for block, weight in kinds:
                if choice < weight:
                    block()
                    break
                choice -= weight
        for r in POINTERS:
            self.emit(f"li x{r}, 0")

    def run(self, base):
        machine = Machine(self.lines, self.memory, base, 5_000_000)
        machine.run()
        return machine

    def write(self, handle, header):
        first = self.run(0x80100000)
        second = self.run(0x80340040)
        checked = VALUES + POINTERS
        if ([first.regs[r] for r in checked] != [second.regs[r] for r in checked]
                or first.memory != second.memory or first.traps != second.traps):
            raise ValueError("checked state depends on the data address")

        handle.write(header)
        handle.write('#include "ooe_test.h"\n\n  .text\n  .globl ooe_main\nooe_main:\n')
        handle.write("  la t0, ooe_skip_hook\n  la t1, ooe_trap_hook\n  sd t0, 0(t1)\n")
        handle.write("\n".join(self.lines) + "\n")
        checks = ["  li gp, 1"]
        for r in VALUES:
            checks += [f"  li x{TEMP}, {hex(first.regs[r])}", f"  bne x{r}, x{TEMP}, ooe_random_fail"]
        checks += ["  li gp, 2"]
        if len(first.written) <= 2000:
            page = None
            for offset in sorted(first.written):
                if page is None or offset - page > 2040:
                    page = offset
                    checks += [f"  li x9, {page}", f"  add x9, x{BASE}, x9"]
                value = int.from_bytes(first.memory[offset:offset + 8], "little")
                checks += [f"  ld x30, {offset - page}(x9)", f"  li x{TEMP}, {hex(value)}",
                           f"  bne x30, x{TEMP}, ooe_random_fail"]
        else:
            mixed, total = 0, 0
            for offset in range(0, self.region, 8):
                word = int.from_bytes(first.memory[offset:offset + 8], "little")
                mixed = rol(mixed ^ word, 57, 64)
                total = (total + word) & MASK
            checks += [f"  mv x9, x{BASE}", f"  li x{COUNTER}, {self.region // 8}", "  li x28, 0",
                       "  li x29, 0", "ooe_spec_sum:", "  ld x30, 0(x9)", "  xor x28, x28, x30",
                       "  rori x28, x28, 7", "  add x29, x29, x30", "  addi x9, x9, 8",
                       f"  addi x{COUNTER}, x{COUNTER}, -1", f"  bnez x{COUNTER}, ooe_spec_sum",
                       f"  li x{TEMP}, {hex(mixed)}", f"  bne x28, x{TEMP}, ooe_random_fail",
                       f"  li x{TEMP}, {hex(total)}", f"  bne x29, x{TEMP}, ooe_random_fail"]
        checks += ["  li gp, 3", "  la x9, ooe_trap_record", "  ld x30, 0(x9)",
                   f"  li x{TEMP}, {first.traps}", f"  bne x30, x{TEMP}, ooe_random_fail",
                   "  j ooe_pass", "ooe_random_fail:", "  j ooe_fail"]
        handle.write("\n".join(checks) + "\n\n  .data\n  .align 6\nooe_spec_data:\n")
        for offset in range(0, self.region, 8):
            handle.write(f"  .dword {hex(int.from_bytes(self.memory[offset:offset + 8], 'little'))}\n")
        return first


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--blocks", type=int, default=60)
    parser.add_argument("--interrupts", action="store_true",
                        help="enable MSI, MTI and MEI before the first block")
    parser.add_argument("--speculation", action="store_true",
                        help="data-speculation programs: strides, lists, hashes, store-load pairs")
    parser.add_argument("--region", type=int, default=64,
                        help="data region in KiB for --speculation")
    parser.add_argument("--spec-control", action="store_true",
                        help="with --speculation, write mspecctl among the blocks")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    if args.speculation:
        generator = SpecGenerator(args.seed, args.region * 1024, args.spec_control)
        generator.generate(args.blocks)
        flags = " --spec-control" if args.spec_control else ""
        header = (f"// Generated by ooe_gen_random.py --speculation --seed {args.seed} --blocks {args.blocks}"
                  f" --region {args.region}{flags}\n")
        with open(args.output, "w") as handle:
            machine = generator.write(handle, header)
        print(f"{args.output}: {machine.steps} ops, {machine.traps} traps, "
              f"{len(machine.written)} words written")
        return

    generator = Generator(args.seed)
    initial = bytes(generator.memory)
    generator.generate(args.blocks)
    with open(args.output, "w") as handle:
        flags = " --interrupts" if args.interrupts else ""
        handle.write(f"// Generated by ooe_gen_random.py --seed {args.seed} --blocks {args.blocks}"
                     f"{flags}\n")
        handle.write('#include "ooe_test.h"\n\n  .text\n  .globl ooe_main\nooe_main:\n')
        # The standard handler restores t0 to t2, so the checks still hold.
        if args.interrupts:
            handle.write("  li t0, (MIP_MSIP | MIP_MTIP | MIP_MEIP)\n  csrw mie, t0\n"
                         "  csrsi mstatus, MSTATUS_MIE\n")
        handle.write("\n".join(generator.lines) + "\n\n  .data\n  .align 6\nooe_random_data:\n")
        for offset in range(0, DATA_BYTES, 8):
            handle.write(f"  .dword {hex(int.from_bytes(initial[offset:offset + 8], 'little'))}\n")


if __name__ == "__main__":
    main()
