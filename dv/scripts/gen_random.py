#!/usr/bin/env python3
"""Generate a terminating random RV64IMD test program."""

import argparse
import random
import sys

ALU_RR = ["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and",
          "addw", "subw", "sllw", "srlw", "sraw"]
ALU_RI = ["addi", "slti", "sltiu", "xori", "ori", "andi", "slli", "srli", "srai",
          "addiw", "slliw", "srliw", "sraiw"]
UPPER = ["lui", "auipc"]
MUL = ["mul", "mulh", "mulhsu", "mulhu", "mulw"]
DIV = ["div", "divu", "rem", "remu", "divw", "divuw", "remw", "remuw"]
LOAD = ["lb", "lh", "lw", "ld", "lbu", "lhu", "lwu"]
STORE = ["sb", "sh", "sw", "sd"]
FP_MEM = ["fld", "fsd"]
FP_MOVE = ["fmv.x.d", "fmv.d.x"]
FP_SIGN = ["fsgnj.d", "fsgnjn.d", "fsgnjx.d"]
BRANCH = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
JUMP = ["jal", "jalr"]

KINDS = ALU_RR + ALU_RI + UPPER + MUL + DIV + LOAD + STORE + FP_MEM + FP_MOVE + FP_SIGN + BRANCH + JUMP

# Mix of the unrestricted body, by weight
GROUPS = [
    (ALU_RR, 20), (ALU_RI, 20), (UPPER, 3), (MUL, 6), (DIV, 4), (LOAD, 12), (STORE, 8),
    (FP_MEM, 4), (FP_MOVE, 3), (FP_SIGN, 3), (BRANCH, 10), (JUMP, 3),
]

# Mix of the load-dependent body, in which loads feed their dependents as compiled code does
DENSE_GROUPS = [
    (ALU_RR, 22), (ALU_RI, 22), (UPPER, 2), (MUL, 4), (DIV, 1), (LOAD, 25), (STORE, 8),
    (FP_MEM, 2), (FP_MOVE, 2), (FP_SIGN, 2), (BRANCH, 8), (JUMP, 2),
]

WIDTH = {"b": 1, "h": 2, "w": 4, "d": 8}

# x8 holds the data base and x9 the loop counter, so neither is ever a destination
BASE_REG = "x8"
LOOP_REG = "x9"
DEST_REGS = [f"x{n}" for n in range(1, 32) if n not in (8, 9)]
SOURCE_REGS = [f"x{n}" for n in range(32)]
FP_REGS = [f"f{n}" for n in range(32)]

SCRATCH_BYTES = 2048

# The load-dependent mix keeps a table of pointers into the scratch area in its first bytes,
# which its stores never write
POINTER_BYTES = 256
POINTER_SPAN = 220
SPECIAL_VALUES = [
    0, 1, 2, 0xFFFFFFFFFFFFFFFF, 0x8000000000000000, 0x7FFFFFFFFFFFFFFF,
    0xFFFFFFFF80000000, 0x000000007FFFFFFF, 0x0000000080000000, 0x00000000FFFFFFFF,
    0x7FF8000000000000, 0xFFF0000000000000, 0x3FF0000000000000, 0x00000000000000FF,
]


class Generator:
    def __init__(self, seed, kinds, loops, dense=False):
        self.rng = random.Random(seed)
        self.kinds = kinds
        self.loops = loops
        self.dense = dense
        self.labels = 0
        self.lines = []
        self.recent = []

    def label(self):
        self.labels += 1
        return f"L{self.labels}"

    def value64(self):
        if self.rng.random() < 0.35:
            return self.rng.choice(SPECIAL_VALUES)
        width = self.rng.choice([8, 16, 32, 64])
        value = self.rng.getrandbits(width)
        if self.rng.random() < 0.5:
            value = -value & 0xFFFFFFFFFFFFFFFF
        return value

    def dest(self):
        if self.rng.random() < 0.03:
            return "x0"
        return self.written(self.rng.choice(DEST_REGS))

    # Remember the last integer destinations, so the dense mix can chain on them
    def written(self, reg):
        if self.dense and reg != "x0":
            self.recent = ([reg] + [r for r in self.recent if r != reg])[:4]
        return reg

    def source(self):
        if self.dense and self.recent and self.rng.random() < 0.5:
            return self.rng.choice(self.recent)
        return self.rng.choice(SOURCE_REGS)

    def store_offset(self, width):
        low = POINTER_BYTES // width if self.dense else 0
        return self.rng.randrange(low, SCRATCH_BYTES // width) * width

    def emit(self, text):
        self.lines.append("  " + text)

    def pick_kind(self):
        if self.kinds:
            return self.rng.choice(self.kinds)
        groups, weights = zip(*(DENSE_GROUPS if self.dense else GROUPS))
        return self.rng.choice(self.rng.choices(groups, weights)[0])

    # Instructions that neither branch nor loop
    def plain(self, kind):
        rng = self.rng
        if kind in ALU_RR or kind in MUL:
            self.emit(f"{kind} {self.dest()}, {self.source()}, {self.source()}")
        elif kind in DIV:
            divisor = "x0" if rng.random() < 0.1 else self.source()
            self.emit(f"{kind} {self.dest()}, {self.source()}, {divisor}")
        elif kind in ("slli", "srli", "srai"):
            self.emit(f"{kind} {self.dest()}, {self.source()}, {rng.randrange(64)}")
        elif kind in ("slliw", "srliw", "sraiw"):
            self.emit(f"{kind} {self.dest()}, {self.source()}, {rng.randrange(32)}")
        elif kind in ALU_RI:
            self.emit(f"{kind} {self.dest()}, {self.source()}, {rng.randrange(-2048, 2048)}")
        elif kind in UPPER:
            self.emit(f"{kind} {self.dest()}, 0x{rng.randrange(1 << 20):x}")
        elif kind in LOAD or kind == "fld":
            width = 8 if kind == "fld" else WIDTH[kind[1]]
            offset = rng.randrange(0, SCRATCH_BYTES // width) * width
            target = rng.choice(FP_REGS) if kind == "fld" else self.dest()
            self.emit(f"{kind} {target}, {offset}({BASE_REG})")
        elif kind in STORE or kind == "fsd":
            width = 8 if kind == "fsd" else WIDTH[kind[1]]
            offset = self.store_offset(width)
            data = rng.choice(FP_REGS) if kind == "fsd" else self.source()
            self.emit(f"{kind} {data}, {offset}({BASE_REG})")
        elif kind == "fmv.x.d":
            self.emit(f"fmv.x.d {self.dest()}, {rng.choice(FP_REGS)}")
        elif kind == "fmv.d.x":
            self.emit(f"fmv.d.x {rng.choice(FP_REGS)}, {self.source()}")
        elif kind in FP_SIGN:
            self.emit(f"{kind} {rng.choice(FP_REGS)}, {rng.choice(FP_REGS)}, {rng.choice(FP_REGS)}")
        else:
            raise ValueError(kind)

    # A load of the dense mix with its dependents
    def dense_load(self, kind):
        rng = self.rng
        pick = rng.random()
        value = rng.choice(DEST_REGS)
        if pick < 0.35:
            # Dependent ALU chain right behind the load
            self.plain(kind)
            self.lines[-1] = self.lines[-1].replace(self.lines[-1].split()[1], value + ",", 1)
            self.written(value)
            for _ in range(rng.randint(1, 3)):
                result = rng.choice(DEST_REGS)
                if rng.random() < 0.5:
                    op = rng.choice(["add", "sub", "xor", "or", "and", "addw", "sll"])
                    self.emit(f"{op} {result}, {value}, {self.rng.choice(SOURCE_REGS)}")
                else:
                    op = rng.choice(["addi", "xori", "andi", "ori", "addiw"])
                    self.emit(f"{op} {result}, {value}, {rng.randrange(-2048, 2048)}")
                value = self.written(result)
        elif pick < 0.6:
            # Pointer chase, the second load's address is the first load's result
            slot = rng.randrange(POINTER_BYTES // 8)
            self.emit(f"ld {value}, {8 * slot}({BASE_REG})")
            data = rng.choice(DEST_REGS)
            self.emit(f"ld {data}, {8 * rng.randrange(3)}({value})")
            self.written(data)
            if rng.random() < 0.6:
                result = rng.choice(DEST_REGS)
                self.emit(f"add {result}, {data}, {self.rng.choice(SOURCE_REGS)}")
                self.written(result)
        elif pick < 0.8:
            # Indexed load, the address is computed from a loaded value
            self.emit(f"ld {value}, {8 * rng.randrange(SCRATCH_BYTES // 8)}({BASE_REG})")
            index = rng.choice(DEST_REGS)
            self.emit(f"andi {index}, {value}, 0x3f8")
            self.emit(f"add {index}, {index}, {BASE_REG}")
            data = rng.choice(DEST_REGS)
            self.emit(f"{rng.choice(['ld', 'lw', 'lhu', 'lbu'])} {data}, {POINTER_BYTES}({index})")
            self.written(data)
        else:
            # Load whose result is read later, or never
            self.plain(kind)
            if kind != "fld":
                self.written(self.lines[-1].split()[1].rstrip(","))

    # Divide corner cases outside the single-instruction mode
    def divide_corner(self):
        rng = self.rng
        dividend, divisor = rng.sample(DEST_REGS, 2)
        if rng.random() < 0.5:
            self.emit(f"li {dividend}, 0x8000000000000000")
        else:
            self.emit(f"li {dividend}, -0x80000000")
        self.emit(f"li {divisor}, -1")
        self.emit(f"{rng.choice(DIV)} {self.dest()}, {dividend}, {divisor}")

    def block(self, count, in_loop):
        """Emit count items. Branches and jumps target a later item of the same block."""
        rng = self.rng
        targets = {}
        for position in range(count + 1):
            for target in targets.pop(position, []):
                self.lines.append(f"{target}:")
            if position == count:
                break

            kind = self.pick_kind()
            if kind in BRANCH or kind in JUMP:
                target = self.label()
                targets.setdefault(min(count, position + rng.randint(1, 4)), []).append(target)
                link = rng.choice(["x0", "x1", self.dest()])
                if kind == "jal":
                    self.emit(f"jal {link}, {target}")
                elif kind == "jalr":
                    address = rng.choice(DEST_REGS)
                    self.emit(f"la {address}, {target}")
                    self.emit(f"jalr {link}, 0({address})")
                else:
                    self.emit(f"{kind} {self.source()}, {self.source()}, {target}")
            elif self.dense and kind in LOAD:
                self.dense_load(kind)
            else:
                self.plain(kind)

            # Occasional loops and divide corners in the full mix
            if not self.kinds and not in_loop and self.loops and rng.random() < 0.03:
                self.loop()
            if not self.kinds and rng.random() < 0.01:
                self.divide_corner()

    def loop(self):
        top = self.label()
        self.emit(f"li {LOOP_REG}, {self.rng.randint(2, 6)}")
        self.lines.append(f"{top}:")
        self.block(self.rng.randint(3, 12), True)
        self.emit(f"addi {LOOP_REG}, {LOOP_REG}, -1")
        self.emit(f"bnez {LOOP_REG}, {top}")

    def program(self, length, command):
        rng = self.rng
        out = [f"// Random program: {command}", "", '#include "ysmt_test.h"', "", "  TEST_BEGIN", ""]

        # Seed every register from the data area
        out.append("  // Seed registers")
        out.append(f"  la {BASE_REG}, scratch")
        for reg in DEST_REGS:
            out.append(f"  ld {reg}, {8 * rng.randrange(SCRATCH_BYTES // 8)}({BASE_REG})")
        for reg in FP_REGS:
            out.append(f"  fld {reg}, {8 * rng.randrange(SCRATCH_BYTES // 8)}({BASE_REG})")
        out.append("")

        self.block(length, False)
        out.append("  // Body")
        out += self.lines
        out += ["", "  TEST_PASS", "", "  TEST_DATA", "  .balign 8", "scratch:"]
        first = 0
        if self.dense:
            first = POINTER_BYTES // 8
            for _ in range(first):
                out.append(f"  .dword scratch + {POINTER_BYTES + 8 * rng.randrange(POINTER_SPAN)}")
        for _ in range(first, SCRATCH_BYTES // 8):
            out.append(f"  .dword 0x{self.value64():016x}")
        out += ["", "  TEST_HOST_WORDS", ""]
        return "\n".join(out)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--length", type=int, default=300, help="body items")
    parser.add_argument("--only", help="comma-separated instruction kinds for the body")
    parser.add_argument("--no-loops", action="store_true")
    parser.add_argument("--dense", action="store_true",
                        help="load-dependent mix: most loads feed an ALU chain or another load's address")
    parser.add_argument("--out", help="output file (default stdout)")
    parser.add_argument("--list-kinds", action="store_true")
    args = parser.parse_args()

    if args.list_kinds:
        print(" ".join(KINDS))
        return 0

    kinds = []
    if args.only:
        kinds = args.only.split(",")
        unknown = [kind for kind in kinds if kind not in KINDS]
        if unknown:
            print(f"gen_random: unknown kinds {unknown}, choose from: {' '.join(KINDS)}", file=sys.stderr)
            return 1

    command = f"--seed {args.seed} --length {args.length}"
    if args.only:
        command += f" --only {args.only}"
    if args.no_loops:
        command += " --no-loops"
    if args.dense:
        command += " --dense"
    text = Generator(args.seed, kinds, not args.no_loops, args.dense).program(args.length, command)
    if args.out:
        with open(args.out, "w") as handle:
            handle.write(text)
        print(f"gen_random: wrote {args.out} ({command})")
    else:
        sys.stdout.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
