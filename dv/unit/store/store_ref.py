#!/usr/bin/env python3
# LLR store reference and vector writer

import argparse
import pathlib
import sys

import numpy as np
from py3gpp.nrDLSCHInfo import getZlist

LANES = 400
GROUP_LANES = 16
GROUPS = 25
LOGICAL_GROUPS = 24
HALF_LOW_LAST = 12
HALF_HIGH_FIRST = 12
ZC_MAX = 384
ZC_HALF_MAX = 192
COLS_MAX = 68
BANK_DEPTH = 2 * COLS_MAX
POST_BITS = 10

MODE_FULL = 0
MODE_HALF = 1

# Record kinds, shared with sx_store_tb.sv
LOAD_CLAIM, LOAD_COLUMN, LOAD_DONE, CASE_END, STOP = 0, 1, 2, 3, 4
DECODE_TAKE, DECODE_OP, DECODE_FINISH = 0, 1, 2

LOAD_W = 32 + ZC_MAX * 8
DECODE_W = 64 + 2 * LANES * POST_BITS + LANES
CONFIG_W = 128


def repair_map(failed, mode, half_high, rng):
    """Logical groups in order on the healthy groups of the array or half."""
    if mode == MODE_FULL:
        candidates = range(GROUPS)
        count = LOGICAL_GROUPS
    else:
        candidates = range(HALF_HIGH_FIRST, GROUPS) if half_high else range(HALF_LOW_LAST + 1)
        count = LOGICAL_GROUPS // 2
    healthy = [g for g in candidates if g not in failed]
    mapping = healthy[:count]
    # The entries past the used ones are don't-care; fill them at random
    mapping += [int(rng.integers(0, GROUPS)) for _ in range(LOGICAL_GROUPS - count)]
    return mapping


def load_column(mapping, mode, zc, column, odd):
    """Physical lane values and defined mask for one loaded column or half."""
    values = np.zeros(LANES, dtype=np.int64)
    defined = np.zeros(LANES, dtype=bool)
    groups = LOGICAL_GROUPS if mode == MODE_FULL else LOGICAL_GROUPS // 2
    split = mode == MODE_HALF and zc > ZC_HALF_MAX
    for lane in range(groups * GROUP_LANES):
        if split:
            source = column[2 * lane + odd]
        else:
            source = column[lane]
        physical = GROUP_LANES * mapping[lane // GROUP_LANES] + lane % GROUP_LANES
        values[physical] = source
        defined[physical] = True
    return values, defined


class Bank:
    """One bank as the decoder sees it: unwritten addresses read as zero."""

    def __init__(self):
        self.values = {}
        self.defined = {}

    def write(self, address, values, defined):
        self.values[address] = values.copy()
        self.defined[address] = defined.copy()

    def read(self, address):
        if address not in self.values:
            return np.zeros(LANES, dtype=np.int64), np.ones(LANES, dtype=bool)
        return self.values[address], self.defined[address]


def pack(fields):
    word = 0
    for offset, width, value in fields:
        value = int(value)
        assert 0 <= value < (1 << width), (offset, width, value)
        word |= value << offset
    return word


def lanes_word(values, bits):
    word = 0
    mask = (1 << bits) - 1
    for index, value in enumerate(values):
        word |= (int(value) & mask) << (bits * index)
    return word


def hex_line(word, width):
    return f"{word:0{(width + 3) // 4}x}"


class Writer:
    def __init__(self):
        self.load = []
        self.decode = []
        self.config = []
        self.names = []

    def load_record(self, kind, r=0, zc=0, col=0, gap=0, data=None):
        word = pack([(0, 4, kind), (4, 8, r), (12, 9, zc), (21, 7, col), (28, 4, gap)])
        if data is not None:
            word |= lanes_word(data, 8) << 32
        self.load.append(hex_line(word, LOAD_W))

    def decode_record(self, kind, r=0, op=None):
        op = op or {}
        word = pack(
            [
                (0, 4, kind),
                (4, 8, r),
                (12, 1, op.get("rd_en", 0)),
                (13, 8, op.get("rd_addr", 0)),
                (21, 1, op.get("wr_en", 0)),
                (22, 8, op.get("wr_addr", 0)),
                (30, 1, op.get("ro_en", 0)),
                (31, 8, op.get("ro_addr", 0)),
                (39, 4, op.get("gap", 0)),
            ]
        )
        if "wr_data" in op:
            word |= lanes_word(op["wr_data"], POST_BITS) << 64
        if "expected" in op:
            word |= lanes_word(op["expected"], POST_BITS) << (64 + LANES * POST_BITS)
            word |= lanes_word(op["mask"], 1) << (64 + 2 * LANES * POST_BITS)
        self.decode.append(hex_line(word, DECODE_W))


def code_block(writer, rng, mapping, mode, zc, r, ops):
    """One code block: its load and its decode script."""
    split = mode == MODE_HALF and zc > ZC_HALF_MAX
    bank = Bank()

    # Load a random subset of the columns; the rest must read as zero
    columns = sorted(rng.choice(COLS_MAX, size=int(rng.integers(8, 24)), replace=False))
    writer.load_record(LOAD_CLAIM, r=r, zc=zc, gap=int(rng.integers(0, 4)))
    for col in columns:
        data = rng.integers(-127, 128, size=ZC_MAX)
        writer.load_record(LOAD_COLUMN, r=r, zc=zc, col=col, gap=int(rng.integers(0, 3)), data=data)
        for odd in (0, 1) if split else (0,):
            values, defined = load_column(mapping, mode, zc, data, odd)
            bank.write(col + odd * COLS_MAX, values, defined)
    writer.load_record(LOAD_DONE, r=r, zc=zc, gap=int(rng.integers(0, 3)))

    # Decoder reads and writes, with reads of loaded, unloaded and just-written addresses
    writer.decode_record(DECODE_TAKE, r=r)
    depth = BANK_DEPTH if split else COLS_MAX
    touched = [c for c in columns] + ([c + COLS_MAX for c in columns] if split else [])
    counts = {"forward": 0, "readout": 0, "unwritten": 0}
    for _ in range(ops):
        op = {"gap": int(rng.integers(0, 3)) if rng.random() < 0.3 else 0}
        choice = rng.random()

        def pick():
            if rng.random() < 0.6:
                return int(rng.choice(touched))
            return int(rng.integers(0, depth))

        if choice < 0.15:
            op["ro_en"] = 1
            op["ro_addr"] = pick()
        else:
            if choice < 0.75:
                op["rd_en"] = 1
                op["rd_addr"] = pick()
            if choice > 0.45:
                op["wr_en"] = 1
                op["wr_addr"] = op["rd_addr"] if ("rd_en" in op and rng.random() < 0.5) else pick()
                op["wr_data"] = rng.integers(-511, 512, size=LANES)
        address = op.get("rd_addr", op.get("ro_addr"))
        if "rd_en" in op or "ro_en" in op:
            if "wr_en" in op and op["wr_addr"] == address:
                values, defined = op["wr_data"], np.ones(LANES, dtype=bool)
                counts["forward"] += 1
            else:
                values, defined = bank.read(address)
                if address not in bank.values:
                    counts["unwritten"] += 1
            op["expected"] = values
            op["mask"] = defined
            if "ro_en" in op:
                counts["readout"] += 1
        if "wr_en" in op:
            bank.write(op["wr_addr"], op["wr_data"], np.ones(LANES, dtype=bool))
            if op["wr_addr"] not in touched:
                touched.append(op["wr_addr"])
        writer.decode_record(DECODE_OP, r=r, op=op)
    writer.decode_record(DECODE_FINISH, r=r)
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    zlist = [int(z) for z in getZlist()]
    small = [z for z in zlist if z <= ZC_HALF_MAX]
    large = [z for z in zlist if z > ZC_HALF_MAX]

    cases = [
        ("full_identity", MODE_FULL, 0, [], large + small),
        ("full_spare", MODE_FULL, 0, [int(rng.integers(0, 24))], large + small),
        ("half_low_small", MODE_HALF, 0, [int(rng.integers(13, 25)), int(rng.integers(0, 13))], small),
        ("half_low_split", MODE_HALF, 0, [int(rng.integers(13, 25)), int(rng.integers(0, 13))], large),
        ("half_high_small", MODE_HALF, 1, [int(rng.integers(0, 12)), int(rng.integers(12, 25))], small),
        ("half_high_split", MODE_HALF, 1, [int(rng.integers(0, 12)), int(rng.integers(12, 25))], large),
    ]

    writer = Writer()
    r = 0
    for name, mode, half_high, failed, sizes in cases:
        mapping = repair_map(failed, mode, half_high, rng)
        print(f"store_ref: {name} failed {failed} map {mapping[:LOGICAL_GROUPS // (1 + mode)]}")
        writer.names.append(name)
        writer.config.append(
            hex_line(
                pack([(0, 2, mode), (2, 1, half_high)] + [(3 + 5 * g, 5, mapping[g]) for g in range(LOGICAL_GROUPS)]),
                CONFIG_W,
            )
        )
        totals = {"forward": 0, "readout": 0, "unwritten": 0}
        for _ in range(4):
            zc = int(rng.choice(sizes))
            counts = code_block(writer, rng, mapping, mode, zc, r % 256, ops=int(rng.integers(40, 80)))
            for key in totals:
                totals[key] += counts[key]
            r += 1
        assert all(totals.values()), (name, totals)
        writer.load_record(CASE_END)
        writer.decode_record(CASE_END)
    writer.load_record(STOP)
    writer.decode_record(STOP)

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "load.hex").write_text("\n".join(writer.load) + "\n")
    (out / "decode.hex").write_text("\n".join(writer.decode) + "\n")
    (out / "config.hex").write_text("\n".join(writer.config) + "\n")
    (out / "cases.txt").write_text("\n".join(writer.names) + "\n")
    (out / "count.txt").write_text(f"{len(writer.load)} {len(writer.decode)} {len(writer.names)}\n")
    print(f"store_ref: {len(writer.names)} cases, {len(writer.load)} load and {len(writer.decode)} decode records")
    return 0


if __name__ == "__main__":
    sys.exit(main())
