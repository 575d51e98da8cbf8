#!/usr/bin/env python3
"""Print fetch-block statistics of instruction traces."""

import argparse
import collections

WINDOW = 32


def is_cond_branch(bits, length):
    if length == 4:
        return bits & 0x7F == 0x63
    return bits & 3 == 1 and (bits >> 13) & 7 in (6, 7)


def stats(path):
    """Split the trace into fetch blocks as the predictor forms them: a block ends at a
    taken transfer, at its window end or at its second conditional branch."""
    instructions = blocks = 0
    in_block = conds = 0
    window = None
    hot = collections.Counter()
    with open(path, encoding="ascii") as trace:
        for line in trace:
            if line.startswith("#"):
                continue
            fields = line.split()
            pc, bits, length = int(fields[0], 16), int(fields[1], 16), int(fields[2], 16)
            next_pc = int(fields[6], 16)
            if length == 0:
                continue
            if window is not None and pc // WINDOW != window:
                blocks += 1
                in_block = conds = 0
            window = pc // WINDOW
            instructions += 1
            in_block += 1
            hot[window] += 1
            if is_cond_branch(bits, length):
                conds += 1
            if next_pc != pc + length or conds == 2:
                blocks += 1
                in_block = conds = 0
                window = None
    if in_block:
        blocks += 1
    covered = 0
    hot_windows = 0
    for _, count in hot.most_common():
        if covered >= 0.9 * instructions:
            break
        covered += count
        hot_windows += 1
    return instructions, blocks, hot_windows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("traces", nargs="+")
    args = parser.parse_args()
    print(f"{'trace':<28} {'insts':>8} {'blocks':>8} {'per block':>9} {'hot windows':>11}")
    for path in args.traces:
        instructions, blocks, hot_windows = stats(path)
        name = path.rsplit("/", 1)[-1].removesuffix(".trace")
        print(f"{name:<28} {instructions:>8} {blocks:>8} {instructions / max(blocks, 1):>9.2f} "
              f"{hot_windows:>11}")


if __name__ == "__main__":
    main()
