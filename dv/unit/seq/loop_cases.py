#!/usr/bin/env python3
# Code blocks for the decode-loop test, with the reference model's results

import argparse
import json
import sys
from pathlib import Path

import numpy as np

import seq_spec as spec

sys.path.insert(0, str(spec.ROOT / "dv" / "model"))
from sxmodel import crc, decoder, transmit  # noqa: E402

LANES = 400
GROUP_LANES = 16
GROUPS = 25
LOGICAL_GROUPS = 24
POST_BITS = 10
BANK_DEPTH = 136
SYSTEMATIC = {1: 22, 2: 10}
CB_CRC = "24B"

# name, bg, zc, active rows, max_iter, offset, Es/N0 in dB, mode, failed groups, flip the CRC
CASES = (
    ("loop_bg2_z36_converge", 2, 36, range(12), 8, 1, 2.5, "full", (), False),
    ("loop_bg1_z52_converge", 1, 52, range(10), 8, 1, 3.0, "full", (), False),
    ("loop_bg2_z104_no_convergence", 2, 104, range(22), 3, 1, -3.0, "full", (), False),
    ("loop_bg1_z24_crc_fail", 1, 24, range(6), 4, 1, 6.0, "full", (), True),
    ("loop_bg1_z384_converge", 1, 384, range(6), 6, 2, 3.5, "full", (), False),
    ("loop_bg2_z30_gaps", 2, 30, list(range(6)) + list(range(25, 42)), 6, 1, 0.5, "full", (),
     False),
    ("loop_bg2_z208_half_split", 2, 208, range(10), 6, 1, 2.0, "half_low", (3, 17), False),
    ("loop_bg1_z120_half_one_pass", 1, 120, range(8), 6, 1, 3.0, "half_high", (14, 5), False),
    ("loop_bg1_z256_half_split_gaps", 1, 256, list(range(5)) + [20, 21, 22], 5, 1, 1.5,
     "half_high", (13, 2), False),
    ("loop_bg2_z40_codeword_in_last_iteration", 2, 40, range(14), None, 1, 1.5, "full", (),
     False),
    ("loop_bg1_z64_codeword_in_last_iteration", 1, 64, range(12), None, 1, 2.0, "full", (),
     False),
    ("loop_bg2_z224_half_split_codeword_in_last_iteration", 2, 224, range(12), None, 1, 2.0,
     "half_low", (6,), False),
)

# A case without max_iter stops one iteration before the model's zero syndrome, so that the
# block is a codeword after its last iteration and only the read-only pass finds it
SEARCH_ITERATIONS = 20


def repair_map(mode, failed):
    """Logical groups in order on the healthy groups of the array or of one half."""
    if mode == "full":
        candidates, count = range(GROUPS), LOGICAL_GROUPS
    elif mode == "half_low":
        candidates, count = range(0, 13), LOGICAL_GROUPS // 2
    else:
        candidates, count = range(12, GROUPS), LOGICAL_GROUPS // 2
    healthy = [g for g in candidates if g not in failed]
    mapping = healthy[:count]
    return mapping + [mapping[-1]] * (LOGICAL_GROUPS - count)


def physical(mapping, lane):
    return GROUP_LANES * mapping[lane // GROUP_LANES] + lane % GROUP_LANES


def bank_image(posterior, bg, zc, mapping, split):
    """Bank words, lane p of an address in bits 10p to 10p+9."""
    words = [[0] * LANES for _ in range(BANK_DEPTH)]
    for column in range(spec.COLUMNS[bg]):
        values = posterior[column * zc:(column + 1) * zc]
        if split:
            for z in range(zc // 2):
                words[column][physical(mapping, z)] = int(values[2 * z])
                words[column + spec.ODD_OFFSET][physical(mapping, z)] = int(values[2 * z + 1])
        else:
            for z in range(zc):
                words[column][physical(mapping, z)] = int(values[z])
    lines = []
    for word in words:
        value = 0
        for lane, llr in enumerate(word):
            value |= (llr & ((1 << POST_BITS) - 1)) << (POST_BITS * lane)
        lines.append(f"{value:0{LANES * POST_BITS // 4}x}")
    return lines


def build(folder, seed):
    rng = np.random.default_rng(seed)
    folder.mkdir(parents=True, exist_ok=True)
    records = []
    lines = []
    for index, (name, bg, zc, active, max_iter, offset, snr, mode, failed, flip) in enumerate(CASES):
        active = sorted(active)
        ils, zc_exp = spec.lifting()[zc]
        k = SYSTEMATIC[bg] * zc

        # Information with its code-block CRC, encoded by py3gpp
        message = crc.attach(rng.integers(0, 2, k - 24, dtype=np.uint8), CB_CRC)
        if flip:
            message[-1] ^= 1
        coded = transmit.ldpc_encode(message.reshape(-1, 1).astype(np.int8), bg)[:, 0]
        llrs = transmit.awgn_llrs(coded, snr, rng)
        posterior = np.zeros(spec.COLUMNS[bg] * zc, dtype=np.int64)
        posterior[2 * zc:] = llrs

        # Reference decode
        active_mask = np.zeros(spec.ROWS[bg], dtype=bool)
        active_mask[active] = True
        if max_iter is None:
            probe = decoder.decode_block(posterior.astype(np.int16), bg, zc, active_mask,
                                         SEARCH_ITERATIONS, offset, k, CB_CRC)
            if not probe.crc_ok or probe.iterations < 2:
                raise SystemExit(f"loop_cases: {name}: the model converges in "
                                 f"{probe.iterations} iterations, pick another Es/N0")
            max_iter = int(probe.iterations) - 1
        result = decoder.decode_block(posterior.astype(np.int16), bg, zc, active_mask, max_iter,
                                      offset, k, CB_CRC)

        mapping = repair_map(mode, failed)
        split = mode != "full" and zc > spec.ZC_HALF_MAX
        image = bank_image(posterior, bg, zc, mapping, split)
        (folder / f"bank_{index}.hex").write_text("\n".join(image) + "\n")
        enable = sum(1 << g for g in range(GROUPS) if g not in failed)
        half_mode = 0 if mode == "full" else 1
        lines.append(" ".join(str(v) for v in (
            index, bg, zc, ils, zc_exp, f"{sum(1 << r for r in active):012x}", max_iter, offset,
            half_mode, int(mode == "half_high"), f"{enable:07x}", k)) + " " +
            " ".join(str(g) for g in mapping))
        hard = result.hard[:k]
        records.append(dict(
            name=name, index=index, bg=bg, zc=zc, k=k, split=split,
            iterations=int(result.iterations), syndrome_ok=bool(result.syndrome_ok),
            crc_ok=bool(result.crc_ok), read_only_pass=bool(result.read_only_pass),
            hard="".join(str(int(b)) for b in hard),
        ))
        print(f"loop_cases: {name}: model {result.iterations} iterations, syndrome "
              f"{'zero' if result.syndrome_ok else 'nonzero'}, CRC "
              f"{'pass' if result.crc_ok else 'fail'}"
              f"{', read-only pass' if result.read_only_pass else ''}", flush=True)
    (folder / "blocks.txt").write_text("\n".join(lines) + "\n")
    (folder / "expected.json").write_text(json.dumps(records, indent=1))
    return records


def main():
    parser = argparse.ArgumentParser(description="Write the decode-loop code blocks.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    records = build(Path(args.out), args.seed)
    print(f"loop_cases: {len(records)} code blocks")
    return 0


if __name__ == "__main__":
    sys.exit(main())
