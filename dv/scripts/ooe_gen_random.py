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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--blocks", type=int, default=60)
    parser.add_argument("--interrupts", action="store_true",
                        help="enable MSI, MTI and MEI before the first block")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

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
