#!/usr/bin/env python3
"""Write a random test program (assembly) for one seed."""

import argparse
import random

# s0 holds the LFSR, s1 the pass count, t0 and t1 loop counts, t2 scratch, a0 the
# count of compressed loops and a5 the condition of compressed branches
DATA_REGS = ["a1", "a2", "a3", "a4", "a5", "s2", "s3", "s4", "s5", "t3", "t4", "t5", "t6"]
RVC_REGS = ["a1", "a2", "a3", "a4", "a5", "s0", "s1"]  # x8 to x15 for CA-format ops
LFSR_TAPS = 0x80200003


class Generator:
    def __init__(self, seed, compressed=False, dense=False):
        self.rng = random.Random(seed)
        self.compressed = compressed
        self.dense = dense
        self.lines = []
        self.label_count = 0
        self.leaves = []
        self.targets = []

    def emit(self, text):
        self.lines.append(f"  {text}")

    def label(self, prefix):
        self.label_count += 1
        return f"{prefix}_{self.label_count}"

    def reg(self):
        if self.compressed:
            return self.rng.choice([r for r in DATA_REGS if r != "a5"])
        return self.rng.choice(DATA_REGS)

    def alu(self):
        rng = self.rng
        kind = rng.randrange(12)
        rd, rs1, rs2 = self.reg(), self.reg(), self.reg()
        if kind < 4:
            op = rng.choice(["add", "sub", "xor", "or", "and", "sll", "srl", "addw", "sltu", "mul"])
            self.emit(f"{op} {rd}, {rs1}, {rs2}")
        elif kind < 7:
            op = rng.choice(["addi", "xori", "ori", "andi", "slti", "addiw"])
            self.emit(f"{op} {rd}, {rs1}, {rng.randrange(-2048, 2048)}")
        elif kind < 9:
            op = rng.choice(["slli", "srli", "srai"])
            self.emit(f"{op} {rd}, {rs1}, {rng.randrange(1, 64)}")
        elif kind < 11:
            # forms the assembler turns into 16-bit instructions
            creg_choices = ["a1", "a2", "a3", "a4"] if self.compressed else ["a1", "a2", "a3", "a4", "a5"]
            creg = rng.choice(creg_choices)
            form = rng.randrange(4)
            if form == 0:
                self.emit(f"c.addi {rd}, {rng.choice([-7, -1, 1, 3, 9])}")
            elif form == 1:
                self.emit(f"c.mv {rd}, {rs1}")
            elif form == 2:
                self.emit(f"c.add {rd}, {rs1}")
            else:
                self.emit(f"c.xor {creg}, {rng.choice(creg_choices)}")
        else:
            self.emit(f"lui {rd}, {rng.randrange(1, 1 << 20)}")

    def straight(self, count):
        for _ in range(count):
            self.alu()

    def lfsr_step(self):
        self.emit("srli t2, s0, 1")
        self.emit("andi s0, s0, 1")
        self.emit("neg s0, s0")
        self.emit(f"li t6, {LFSR_TAPS}")
        self.emit("and s0, s0, t6")
        self.emit("xor s0, s0, t2")

    def random_branch(self):
        skip = self.label("skip")
        self.lfsr_step()
        self.emit(f"andi t2, s0, {self.rng.choice([1, 3, 7])}")
        self.emit(f"{self.rng.choice(['beqz', 'bnez'])} t2, {skip}")
        self.straight(self.rng.randrange(1, 8))
        self.lines.append(f"{skip}:")

    # Compressed branches skip at most a few short instructions, so they stay in reach
    def compressed_branch(self):
        skip = self.label("skip")
        self.lfsr_step()
        self.emit(f"andi a5, s0, {self.rng.choice([1, 2, 3, 4, 7])}")
        self.emit(f"{self.rng.choice(['c.beqz', 'c.bnez'])} a5, {skip}")
        self.straight(self.rng.randrange(0, 4))
        self.lines.append(f"{skip}:")

    # Runs of branches a few bytes apart, 16 and 32 bits mixed, taken or not on LFSR bits
    def branch_run(self):
        self.lfsr_step()
        self.emit("mv a5, s0")
        for _ in range(self.rng.randrange(2, 7)):
            skip = self.label("skip")
            self.emit("srli a5, a5, 1" if self.rng.random() < 0.5 else "c.srli a5, 1")
            self.emit(f"andi t2, a5, {1 << self.rng.randrange(3)}")
            form = self.rng.randrange(4) if self.compressed else self.rng.randrange(2)
            if form == 0:
                self.emit(f"beqz t2, {skip}")
            elif form == 1:
                self.emit(f"bnez t2, {skip}")
            elif form == 2:
                self.emit(f"c.andi a5, {self.rng.choice([1, 3, 5])}")
                self.emit(f"c.beqz a5, {skip}")
            else:
                self.emit(f"c.bnez a5, {skip}")
            body = self.rng.randrange(0, 3)
            for _ in range(body):
                self.emit(self.rng.choice(["c.addi a1, 1", "c.mv a2, a3", "addi a4, a4, 5",
                                           "c.nop", "xor a3, a3, a1"]))
            self.lines.append(f"{skip}:")

    # Loop closed by a compressed branch on a0
    def compressed_loop(self):
        top = self.label("loop")
        self.emit(f"li a0, {self.rng.randrange(2, 12)}")
        self.lines.append(f"{top}:")
        self.straight(self.rng.randrange(1, 10))
        if self.rng.random() < 0.5:
            self.compressed_branch()
        self.emit("c.addi a0, -1")
        self.emit(f"c.bnez a0, {top}")

    def inner_loop(self):
        top = self.label("loop")
        self.emit(f"li t0, {self.rng.randrange(2, 12)}")
        self.lines.append(f"{top}:")
        self.straight(self.rng.randrange(2, 20))
        if self.rng.random() < 0.3:
            self.random_branch()
        self.emit("addi t0, t0, -1")
        self.emit(f"bnez t0, {top}")

    def call(self):
        self.emit(f"call {self.rng.choice(self.leaves)}")

    def indirect(self):
        table = self.label("table")
        join = self.label("join")
        count = self.rng.choice([2, 4, 8])
        cases = [self.label("case") for _ in range(count)]
        self.lfsr_step()
        self.emit(f"andi t2, s0, {count - 1}")
        self.emit("slli t2, t2, 3")
        self.emit(f"la t1, {table}")
        self.emit("add t1, t1, t2")
        self.emit("ld t1, 0(t1)")
        self.emit("jr t1")
        for case in cases:
            self.lines.append(f"{case}:")
            self.straight(self.rng.randrange(1, 6))
            self.emit(f"j {join}")
        self.targets.append((table, cases))
        self.lines.append(f"{join}:")

    def microcoded(self):
        choice = self.rng.randrange(5)
        if choice == 0:
            self.emit("vmv2r.v v2, v4")
        elif choice == 1:
            self.emit("vmv4r.v v8, v12")
        elif choice == 2:
            self.emit("vl2re32.v v16, (gp)")
        elif choice == 3:
            self.emit("vlseg3e32.v v20, (gp)")
        else:
            self.emit(self.rng.choice(["fence", "fence.i"]))

    def alignment(self):
        # Shift the code by a halfword to move instructions across window edges
        if self.rng.random() < 0.5:
            self.emit("c.nop")
        else:
            self.emit(".p2align 5")
            self.straight(self.rng.randrange(0, 3))
            self.emit("c.nop")

    def body(self, segments):
        actions = [
            (self.straight, 30), (self.random_branch, 20), (self.inner_loop, 10),
            (self.call, 12), (self.indirect, 6), (self.microcoded, 6), (self.alignment, 8),
        ]
        if self.compressed:
            actions += [(self.compressed_branch, 20), (self.compressed_loop, 8)]
        if self.dense:
            actions += [(self.branch_run, 30)]
        weights = [weight for _, weight in actions]
        for _ in range(segments):
            action = self.rng.choices([a for a, _ in actions], weights)[0]
            if action == self.straight:
                action(self.rng.randrange(3, 24))
            else:
                action()

    def program(self, seed):
        rng = self.rng
        self.leaves = [f"leaf_{i}" for i in range(rng.randrange(3, 7))]
        passes = rng.randrange(40, 80)
        self.lines.append(f"/* Random program, seed {seed} */")
        self.lines.append("  .bss")
        self.lines.append("  .p2align 6")
        self.lines.append("scratch:")
        self.lines.append("  .skip 512")
        self.lines.append("  .text")
        self.lines.append("  .globl main")
        self.lines.append("main:")
        self.emit("addi sp, sp, -16")
        self.emit("sd ra, 0(sp)")
        self.emit("la gp, scratch")
        self.emit("vsetivli zero, 4, e32, m1, ta, ma")
        self.emit(f"li s0, {rng.randrange(1, 1 << 31)}")
        self.emit(f"li s1, {passes}")
        self.lines.append("pass:")
        self.body(rng.randrange(20, 40))
        self.emit("addi s1, s1, -1")
        self.emit("beqz s1, finish")
        self.emit("j pass")
        self.lines.append("finish:")
        self.emit("ld ra, 0(sp)")
        self.emit("addi sp, sp, 16")
        self.emit("li a0, 0")
        self.emit("ret")
        for leaf in self.leaves:
            if rng.random() < 0.5:
                self.emit(".p2align 5")
            self.lines.append(f"{leaf}:")
            self.straight(rng.randrange(1, 12))
            self.emit("ret")
        self.lines.append("  .section .rodata")
        self.lines.append("  .p2align 3")
        for table, cases in self.targets:
            self.lines.append(f"{table}:")
            for case in cases:
                self.emit(f".dword {case}")
        return "\n".join(self.lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--output", required=True)
    parser.add_argument("--compressed-branches", action="store_true",
                        help="add compressed conditional branches and loops")
    parser.add_argument("--dense-branches", action="store_true",
                        help="add runs of branches a few bytes apart")
    args = parser.parse_args()
    text = Generator(args.seed, args.compressed_branches, args.dense_branches).program(args.seed)
    with open(args.output, "w", encoding="ascii") as out:
        out.write(text)


if __name__ == "__main__":
    main()
