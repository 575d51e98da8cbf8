#!/usr/bin/env python3
"""Convert a QEMU one-instruction-per-block log into the instruction trace."""

import argparse
import re
import sys

IN_LINE = re.compile(r"^0x([0-9a-f]+):\s+([0-9a-f]+)\s")
EXEC_LINE = re.compile(r"^Trace \d+: \S+ \[[0-9a-f]+/([0-9a-f]+)/([0-9a-f]+)/[0-9a-f]+\]")
TRAP_LINE = re.compile(
    r"riscv_cpu_do_interrupt: hart:\d+, async:(\d), cause:([0-9a-f]+), "
    r"epc:0x([0-9a-f]+), tval:0x([0-9a-f]+)")
REG_PAIR = re.compile(r"x(\d+)/\S+\s+([0-9a-f]+)")
SATP_LINE = re.compile(r"^ satp\s+([0-9a-f]+)")

NO_CAUSE = 0xFF
FINISHER_ADDR = 0x100000
SPIN_JUMPS = ((0xA001, 2), (0x0000006F, 4))  # c.j . and j .
FETCH_FAULTS = (0x1, 0xC)
PRIV_SHIFT = 22  # privilege field of the riscv translation-block flags
MASK64 = (1 << 64) - 1


class TraceError(Exception):
    pass


def sext(value, bits):
    sign = 1 << (bits - 1)
    return (value & (sign - 1)) - (value & sign)


def store_of(bits, length):
    """Return (rs1, offset, rs2, size) for an integer store, else None."""
    if length == 4:
        if bits & 0x7F != 0x23:
            return None
        funct3 = (bits >> 12) & 7
        if funct3 > 3:
            return None
        imm = ((bits >> 25) << 5) | ((bits >> 7) & 0x1F)
        return (bits >> 15) & 0x1F, sext(imm, 12), (bits >> 20) & 0x1F, 1 << funct3
    quadrant = bits & 3
    funct3 = (bits >> 13) & 7
    if quadrant == 0 and funct3 in (6, 7):
        rs1 = 8 + ((bits >> 7) & 7)
        rs2 = 8 + ((bits >> 2) & 7)
        if funct3 == 6:
            imm = (((bits >> 10) & 7) << 3) | (((bits >> 6) & 1) << 2) | (((bits >> 5) & 1) << 6)
            return rs1, imm, rs2, 4
        imm = (((bits >> 10) & 7) << 3) | (((bits >> 5) & 3) << 6)
        return rs1, imm, rs2, 8
    if quadrant == 2 and funct3 in (6, 7):
        rs2 = (bits >> 2) & 0x1F
        if funct3 == 6:
            imm = (((bits >> 9) & 0xF) << 2) | (((bits >> 7) & 3) << 6)
            return 2, imm, rs2, 4
        imm = (((bits >> 10) & 7) << 3) | (((bits >> 7) & 7) << 6)
        return 2, imm, rs2, 8
    return None


def is_satp_write(bits, length):
    return length == 4 and bits & 0x7F == 0x73 and (bits >> 12) & 3 and (bits >> 20) == 0x180


def is_xret(bits, length):
    return length == 4 and bits in (0x30200073, 0x10200073)


def sfence_operands(bits, length):
    """Return (rs1, rs2) for sfence.vma, else None."""
    if length != 4 or bits & 0xFE007FFF != 0x12000073:
        return None
    return (bits >> 15) & 0x1F, (bits >> 20) & 0x1F


class Converter:
    def __init__(self, entry, full, out):
        self.entry = entry
        self.full = full
        self.out = out
        self.code = {}  # pc -> (bits, length) of the latest translation
        self.code_satp = {}  # pc -> satp of that translation
        self.code_by_space = {}  # (satp, pc) -> (bits, length)
        self.stored = set()  # byte addresses written by recorded stores
        self.started = False
        self.pending = None  # record waiting for its successor
        self.waiting = None  # full trace: record waiting for the next register dump
        self.spin = []  # jumps to themselves, held back because the log may end with them
        self.last_emitted = None
        self.regs = [0] * 32
        self.satp = 0
        self.count = 0
        self.in_block = False

    def translated(self, pc, text):
        length = 2 if len(text) == 4 else 4
        bits = int(text, 16)
        old = self.code.get(pc)
        # The same VA may hold other code under another satp
        if old is not None and old != (bits, length) and self.code_satp.get(pc) == self.satp:
            changed = all(pc + i in self.stored for i in range(length))
            if not self.full:
                raise TraceError(f"code at {pc:x} changed in a plain trace; list the program "
                                 "in FULL_TRACE")
            if not changed:
                raise TraceError(f"code at {pc:x} changed without a recorded store")
        self.code[pc] = (bits, length)
        self.code_satp[pc] = self.satp
        self.code_by_space[(self.satp, pc)] = (bits, length)

    def executed(self, pc, priv):
        if not self.started:
            if pc != self.entry:
                return
            self.started = True
        if self.pending is not None:
            self.pending["next"] = pc
            if self.full:
                # A faulting fetch has no register dump, so its predecessor is still
                # waiting for one
                if self.waiting is not None:
                    self.emit(self.waiting)
                self.waiting = self.pending
            else:
                self.emit(self.pending)
        bits, length = self.code_by_space.get((self.satp, pc), self.code.get(pc, (0, 0)))
        self.pending = {
            "pc": pc, "bits": bits, "len": length, "priv": priv,
            "cause": NO_CAUSE, "tval": 0, "regs": None,
        }
        if not self.full and is_satp_write(bits, length):
            raise TraceError(f"satp written at {pc:x} in a plain trace; list the program in "
                             "FULL_TRACE")

    def trap(self, asynchronous, cause, epc, tval):
        if not self.started:
            return
        record = self.pending
        if record is not None and record["pc"] != epc and cause in FETCH_FAULTS \
                and record["cause"] == NO_CAUSE and not is_xret(record["bits"], record["len"]):
            # A fetch that faults before translation leaves no executed block in the log
            self.executed(epc, record["priv"])
            record = self.pending
        if record is None or record["pc"] != epc:
            raise TraceError(f"trap at {epc:x} does not match the executed instruction")
        if asynchronous:
            raise TraceError(f"interrupt at {epc:x}; test programs run with interrupts off")
        record["cause"] = cause
        record["tval"] = tval
        if cause in FETCH_FAULTS:
            record["bits"] = 0
            record["len"] = 0

    def dump_done(self):
        if self.waiting is not None:
            self.emit(self.waiting)
            self.waiting = None
        if self.pending is not None and self.pending["regs"] is None:
            self.pending["regs"] = list(self.regs)

    def emit(self, record):
        if record["next"] == record["pc"] and record["cause"] == NO_CAUSE:
            self.spin.append(record)
            return
        for held in self.spin:
            self.write(held)
        self.spin = []
        self.write(record)

    def write(self, record):
        if self.last_emitted is not None and self.last_emitted["next"] != record["pc"]:
            raise TraceError(f"trace breaks after {self.last_emitted['pc']:x}: next "
                             f"{self.last_emitted['next']:x}, then {record['pc']:x}")
        st_addr = st_size = st_data = 0
        fence = sfence_operands(record["bits"], record["len"])
        if self.full and record["cause"] == NO_CAUSE and fence is not None:
            # sfence.vma keeps its rs1 and rs2 values in the store fields, with size 0
            if record["regs"] is None:
                raise TraceError(f"no register dump for the sfence.vma at {record['pc']:x}")
            st_addr = record["regs"][fence[0]]
            st_data = record["regs"][fence[1]]
        elif self.full and record["cause"] == NO_CAUSE:
            store = store_of(record["bits"], record["len"])
            if store is not None:
                if record["regs"] is None:
                    raise TraceError(f"no register dump for the store at {record['pc']:x}")
                rs1, offset, rs2, size = store
                st_addr = (record["regs"][rs1] + offset) & MASK64
                st_size = size
                st_data = record["regs"][rs2] & ((1 << (8 * size)) - 1)
                self.stored.update(st_addr + i for i in range(size))
        if record["len"] == 2:
            insn = f"{record['bits']:04x}"
        else:
            insn = f"{record['bits']:08x}"
        if record["len"] == 0 and record["cause"] == NO_CAUSE:
            raise TraceError(f"no translation seen for {record['pc']:x}")
        record["store"] = (st_addr, st_size, st_data)
        self.last_emitted = record
        self.out.write(
            f"{record['pc']:016x} {insn} {record['len']:x} {record['priv']:x} "
            f"{record['cause']:02x} {record['tval']:x} {record['next']:016x} {self.satp:x} "
            f"{st_addr:x} {st_size:x} {st_data:x}\n")
        self.count += 1

    def finish(self):
        """Drop the spin loop QEMU may run after the finisher write until it stops."""
        if self.pending is None:
            raise TraceError("no instruction at the entry point was executed")
        if self.waiting is not None:
            self.emit(self.waiting)
            self.waiting = None
        record = self.pending
        if store_of(record["bits"], record["len"]) is not None and record["cause"] == NO_CAUSE:
            record["next"] = record["pc"] + record["len"]
            self.emit(record)
        elif (record["bits"], record["len"]) not in SPIN_JUMPS:
            raise TraceError(f"the log stops at {record['pc']:x}, not at the test finisher")
        record = self.last_emitted
        if record is None or store_of(record["bits"], record["len"]) is None \
                or record["cause"] != NO_CAUSE:
            raise TraceError("the log does not end with a store to the test finisher")
        if self.full and record["store"][:2] != (FINISHER_ADDR, 4):
            raise TraceError("the last store does not go to the test finisher")

    def run(self, log):
        if self.full:
            self.out.write("# full\n")
        for line in log:
            if line.startswith("IN:"):
                self.in_block = True
                continue
            if self.in_block:
                match = IN_LINE.match(line)
                if match:
                    self.translated(int(match.group(1), 16), match.group(2))
                    continue
                if not line.strip():
                    self.in_block = False
                continue
            match = EXEC_LINE.match(line)
            if match:
                flags = int(match.group(2), 16)
                self.executed(int(match.group(1), 16), (flags >> PRIV_SHIFT) & 3)
                continue
            match = TRAP_LINE.search(line)
            if match:
                self.trap(int(match.group(1)), int(match.group(2), 16), int(match.group(3), 16),
                          int(match.group(4), 16))
                continue
            if self.full:
                match = SATP_LINE.match(line)
                if match:
                    self.satp = int(match.group(1), 16)
                    continue
                pairs = REG_PAIR.findall(line)
                for index, value in pairs:
                    self.regs[int(index)] = int(value, 16)
                if pairs and pairs[-1][0] == "31":
                    self.dump_done()
        self.finish()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log", help="QEMU log written with -d in_asm,exec,nochain,int[,cpu]")
    parser.add_argument("trace", help="trace file to write")
    parser.add_argument("--entry", default="80000000", help="first traced PC (hex)")
    parser.add_argument("--full", action="store_true", help="log holds register dumps")
    args = parser.parse_args()
    with open(args.log, encoding="ascii", errors="replace") as log, \
            open(args.trace, "w", encoding="ascii") as out:
        converter = Converter(int(args.entry, 16), args.full, out)
        try:
            converter.run(log)
        except TraceError as error:
            sys.exit(f"{args.log}: {error}")
    print(f"{args.trace.removesuffix('.tmp')}: {converter.count} instructions")


if __name__ == "__main__":
    main()
