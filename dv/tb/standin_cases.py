#!/usr/bin/env python3
"""Write test cases for the behavioural stand-in of the inline top."""

import argparse
import pathlib
import random

SB_BASE = 0x01_0000_0000
SLOT_BYTES = 1 << 16
BURST_BYTES = 1024
LLRS_PER_BEAT = 64


def words_to_hex(words, width_bits):
    value = 0
    for index, word in enumerate(words):
        value |= (word & 0xFFFFFFFF) << (32 * index)
    return f"{value:0{width_bits // 4}x}"


def beat_hex(bits, width_bits):
    value = 0
    for index, bit in enumerate(bits):
        value |= (bit & 1) << index
    return f"{value:0{width_bits // 4}x}"


def llr_beat_hex(values):
    value = 0
    for index, llr in enumerate(values):
        value |= (llr & 0xFF) << (8 * index)
    return f"{value:0128x}"


def write_case(root, name, jobs, read_faults=(), write_faults=(), epoch_jobs=4, seed=1):
    """Write one case. Each job is a dict with a, g, slot and optional short or long.

    The stand-in writes a job's LLRs to its slot, reads them back and returns
    the signs of the first A values, so the expected payload bit i is set when
    LLR i is negative. A burst with a read or write fault reads back as zero.
    """
    rng = random.Random(seed)
    folder = pathlib.Path(root) / name
    folder.mkdir(parents=True, exist_ok=True)
    print(f"standin_cases: {folder} with {len(jobs)} jobs")

    config = [
        (0x020, SB_BASE & 0xFFFFFFFF),
        (0x024, SB_BASE >> 32),
        (0x018, epoch_jobs),
        (0x010, 0x3F),
        (0x004, 0x1),
    ]
    (folder / "config.txt").write_text("".join(f"{a:03x} {d:08x}\n" for a, d in config))

    jobs_lines = []
    llr_lines = []
    expected_lines = []
    meta_lines = [f"stand-in case {name}\n"]
    for index, job in enumerate(jobs):
        a, g, slot = job["a"], job["g"], job["slot"]
        desc0 = (a & 0x1FFFFF) | (1 << 27)
        desc1 = (g & 0xFFFFFF) | (2 << 24) | (1 << 28)
        desc3 = slot | (index << 16)
        jobs_lines.append(f"{desc0:08x} {desc1:08x} {0:08x} {desc3:08x}\n")

        # Packet, maybe cut short or run long
        llrs = [rng.randint(-127, 127) for _ in range(g)]
        beats = (g + LLRS_PER_BEAT - 1) // LLRS_PER_BEAT
        sent = beats - job.get("short", 0) + job.get("long", 0)
        padded = llrs + [rng.randint(-127, 127) for _ in range(sent * LLRS_PER_BEAT - g)]
        for beat in range(sent):
            chunk = padded[beat * LLRS_PER_BEAT:(beat + 1) * LLRS_PER_BEAT]
            llr_lines.append(f"{int(beat == sent - 1)} {llr_beat_hex(chunk)}\n")
        received = min(g, sent * LLRS_PER_BEAT)
        stored = llrs[:received] + [0] * (g - received)

        # Faulted bursts read back as zero
        errors = 0
        if sent < beats:
            errors |= 1
        if sent > beats:
            errors |= 2
        bursts = (g + BURST_BYTES - 1) // BURST_BYTES
        for burst in range(bursts):
            address = SB_BASE + slot * SLOT_BYTES + burst * BURST_BYTES
            hit_read = address in read_faults
            hit_write = address in write_faults
            if hit_read:
                errors |= 4
            if hit_write:
                errors |= 8
            if hit_read or hit_write:
                for i in range(burst * BURST_BYTES, min(g, (burst + 1) * BURST_BYTES)):
                    stored[i] = 0

        # Result packet, epoch fields zero
        if a == 0:
            header = [1 | (index % 32) << 8, index | slot << 16, 0, 0, 0, 0, 0, 0]
            trailer = [1 | 8 << 4, 0, 0, 0, 0, 0, 0, 0]
            expected_lines.append(f"0 {words_to_hex(header, 256)}\n")
            expected_lines.append(f"1 {words_to_hex(trailer, 256)}\n")
            continue
        ok = int(errors & 0xC == 0)
        header = [1 | (index % 32) << 8, index | slot << 16, a, 0, 0, 0, 0, 0]
        expected_lines.append(f"0 {words_to_hex(header, 256)}\n")
        bits = [int(i < g and stored[i] < 0) for i in range(a)]
        for start in range(0, a, 256):
            chunk = bits[start:start + 256] + [0] * max(0, start + 256 - a)
            expected_lines.append(f"0 {beat_hex(chunk, 256)}\n")
        trailer = [errors << 8 | ok << 16, 1 | (1 - ok) << 8 | 1 << 16, ok, 0, 0, 0, 0, 0]
        expected_lines.append(f"1 {words_to_hex(trailer, 256)}\n")
        meta_lines.append(f"job {index} circulants {10 + index}\n")

    (folder / "jobs.txt").write_text("".join(jobs_lines))
    (folder / "llr.hex").write_text("".join(llr_lines))
    (folder / "expected.hex").write_text("".join(expected_lines))
    (folder / "meta.txt").write_text("".join(meta_lines))
    faults = [f"read {a:010x} slverr\n" for a in read_faults]
    faults += [f"write {a:010x} slverr\n" for a in write_faults]
    if faults:
        (folder / "faults.txt").write_text("".join(faults))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--suite", default="standin")
    args = parser.parse_args()
    root = pathlib.Path(args.out) / args.suite

    # Mixed sizes, a rejected job, a short and a long packet
    basic = [
        {"a": 300, "g": 640, "slot": 3},
        {"a": 1000, "g": 2100, "slot": 7},
        {"a": 0, "g": 128, "slot": 1},
        {"a": 64, "g": 64, "slot": 3},
        {"a": 900, "g": 1500, "slot": 9, "short": 3},
        {"a": 200, "g": 300, "slot": 2, "long": 2},
        {"a": 4000, "g": 5000, "slot": 12},
        {"a": 17, "g": 100, "slot": 7},
        {"a": 512, "g": 4096, "slot": 40},
        {"a": 1, "g": 64, "slot": 255},
    ]
    write_case(root, "basic", basic, seed=11)

    # More jobs than handles, in small epochs
    many = [{"a": 50 + 7 * i, "g": 128 + 64 * (i % 5), "slot": i % 11} for i in range(45)]
    write_case(root, "many", many, epoch_jobs=3, seed=12)

    # Read and write errors on chosen bursts
    faulted = [
        {"a": 2000, "g": 3000, "slot": 5},
        {"a": 800, "g": 2048, "slot": 6},
        {"a": 100, "g": 1100, "slot": 8},
    ]
    read_faults = [SB_BASE + 5 * SLOT_BYTES + 1 * BURST_BYTES]
    write_faults = [SB_BASE + 6 * SLOT_BYTES + 0 * BURST_BYTES]
    write_case(root, "faults", faulted, read_faults, write_faults, seed=13)


if __name__ == "__main__":
    main()
