#!/usr/bin/env python3
# CRC and output reference and vector writer

import argparse
import math
import pathlib
import sys

import numpy as np
from py3gpp import nrCRCEncode
from py3gpp.nrDLSCHInfo import getZlist

LANES = 400
GROUP_LANES = 16
GROUPS = 25
LOGICAL_GROUPS = 24
HALF_LOW_LAST = 12
HALF_HIGH_FIRST = 12
ZC_HALF_MAX = 192
COLS_MAX = 68
BANK_DEPTH = 2 * COLS_MAX
INFO_COLUMNS = 22
RESULT_BITS = 256
HANDLES = 32

MODE_FULL, MODE_HALF, MODE_FAILED = 0, 1, 3
OUTCOME_DECODED, OUTCOME_REJECTED, OUTCOME_CANCELLED, OUTCOME_ARRAY_FAILED = 0, 1, 2, 3
KIND_RESULT, KIND_COMMIT, KIND_ABORT = 1, 2, 3
ERROR_SHORT, ERROR_LONG, ERROR_SB_READ, ERROR_SB_WRITE = 1, 2, 4, 8
ERROR_ARRAY_FAILED = 1 << 4

# Record widths, shared with sx_out_tb.sv
JOB_W = 128
MESSAGE_W = 32
CHECK_W = 256
IMAGE_W = LANES + 1
CONFIG_W = 128
BEAT_W = RESULT_BITS + 1
EVENT_W = 32

ZLIST = [int(z) for z in getZlist()]


def pack(fields):
    word = 0
    for offset, width, value in fields:
        value = int(value)
        assert 0 <= value < (1 << width), (offset, width, value)
        word |= value << offset
    return word


def hex_line(word, width):
    return f"{word:0{(width + 3) // 4}x}"


def bits_word(bits):
    word = 0
    for index, bit in enumerate(bits):
        word |= int(bit) << index
    return word


def segmentation(a, bg):
    """TB CRC length, C, K', Zc and K of a transport block."""
    crc_length = 24 if a > 3824 else 16
    b = a + crc_length
    kcb = 8448 if bg == 1 else 3840
    if b <= kcb:
        c = 1
        b_prime = b
    else:
        c = math.ceil(b / (kcb - 24))
        b_prime = b + 24 * c
    if b_prime % c:
        return None
    k_prime = b_prime // c
    if bg == 1:
        kb = 22
    elif b > 640:
        kb = 10
    elif b > 560:
        kb = 9
    elif b > 192:
        kb = 8
    else:
        kb = 6
    zc = min(z for z in ZLIST if kb * z >= k_prime)
    k = (22 if bg == 1 else 10) * zc
    return {"L": crc_length, "B": b, "C": c, "Kp": k_prime, "Zc": zc, "K": k}


def crc_bits(bits, poly):
    encoded = nrCRCEncode(np.asarray(bits, dtype=np.int64), poly)
    return [int(x) for x in np.asarray(encoded).ravel()]


def repair_map(failed, mode, half_high, rng):
    """Logical groups in order on the healthy groups of the array or half."""
    if mode == MODE_HALF:
        candidates = range(HALF_HIGH_FIRST, GROUPS) if half_high else range(HALF_LOW_LAST + 1)
        count = LOGICAL_GROUPS // 2
    else:
        candidates = range(GROUPS)
        count = LOGICAL_GROUPS
    healthy = [g for g in candidates if g not in failed]
    mapping = healthy[:count]
    # Entries past the used ones are don't-care; fill them at random
    mapping += [int(rng.integers(0, GROUPS)) for _ in range(LOGICAL_GROUPS - count)]
    return mapping


def bank_image(codeword, zc, rotations, mapping, mode, rng):
    """Hard bits of the decoding bank as the decoder leaves it.

    Column c is kept rotated by its last shift s: lane z of the stored column
    holds codeword lane (z + s) mod Zc. In half width above 192 lanes,
    codeword lane n of column c is kept at address c + 68 (n mod 2), the
    stored lanes of each address in increasing z. Every lane the readout must
    not use carries random bits.
    """
    image = [int(rng.integers(0, 2, size=LANES).dot(1 << np.arange(LANES, dtype=object))) for _ in range(BANK_DEPTH)]
    readable = [False] * BANK_DEPTH
    groups = LOGICAL_GROUPS if mode != MODE_HALF else LOGICAL_GROUPS // 2
    split = mode == MODE_HALF and zc > ZC_HALF_MAX
    columns = len(rotations)

    def physical(lane):
        return GROUP_LANES * mapping[lane // GROUP_LANES] + lane % GROUP_LANES

    for column in range(columns):
        shift = rotations[column]
        lanes = codeword[column * zc : (column + 1) * zc]
        stored = [lanes[(z + shift) % zc] for z in range(zc)]
        if split:
            halves = [[], []]
            for z in range(zc):
                halves[(z + shift) % 2].append(stored[z])
            targets = [(column, halves[0]), (column + COLS_MAX, halves[1])]
        else:
            targets = [(column, stored)]
        for address, values in targets:
            assert len(values) <= groups * GROUP_LANES
            word = image[address]
            for lane, value in enumerate(values):
                position = physical(lane)
                word = (word & ~(1 << position)) | (int(value) << position)
            image[address] = word
            readable[address] = True
    return image, readable


class Model:
    """Output order, packets and events, kept across the whole run."""

    def __init__(self):
        self.oldest = 0
        self.uncovered = False
        self.uncovered_epoch = 0

    def message_beat(self, message):
        word0 = (KIND_ABORT if message["abort"] else KIND_COMMIT) | message["epoch"] << 16
        beat = word0
        if message["abort"]:
            beat |= self.oldest << 32
        self.oldest = (message["epoch"] + 1) % 256
        if message["abort"] or (message["epoch"] - self.uncovered_epoch) % 256 < 128:
            self.uncovered = False
        return [(1, beat)]

    def epoch_ahead(self, epoch):
        return 0 < (epoch - self.oldest) % 256 < 128

    def job_packet(self, job):
        decoded = job["outcome"] == OUTCOME_DECODED
        header = KIND_RESULT | job["handle"] << 8 | job["epoch"] << 16
        header |= (job["tag"] | job["slot"] << 16) << 32
        header |= (job["tbs"] if decoded else 0) << 64
        beats = [(0, header)]
        errors = ERROR_ARRAY_FAILED if job["outcome"] == OUTCOME_ARRAY_FAILED else 0
        errors |= job.get("errors", 0)
        tb_ok = 0
        c = failed = iterations = bitmap = 0
        if decoded:
            payload = job["payload"]
            for start in range(0, len(payload), RESULT_BITS):
                beats.append((0, bits_word(payload[start : start + RESULT_BITS])))
            tb_ok = int(job["tb_ok"])
            c = job["C"]
            failed = sum(not ok for ok in job["cb_ok"])
            iterations = max(job["cb_iterations"])
            bitmap = sum(1 << r for r, ok in enumerate(job["cb_ok"]) if ok)
            self.uncovered = True
            self.uncovered_epoch = job["epoch"]
        word0 = job["outcome"] | job["reject"] << 4 | errors << 8 | tb_ok << 16
        word1 = c | failed << 8 | iterations << 16
        trailer = word0 | word1 << 32 | bitmap << 64 | job["epoch"] << 224
        beats.append((1, trailer))
        return beats, (job["handle"], tb_ok, errors)

    def order(self, jobs, messages, first_job):
        """Result and message beats for the jobs and messages of one case."""
        beats = []
        done_events = []
        pending = list(messages)
        for index, job in enumerate(jobs):
            position = first_job + index
            while pending and pending[0]["position"] <= position:
                beats += self.message_beat(pending.pop(0))
            # A cancelled job's result follows the abort message of the epochs
            # before its own, and a failed job's the abort of the decoded
            # results before it
            if job["outcome"] == OUTCOME_CANCELLED:
                while self.epoch_ahead(job["epoch"]) and pending:
                    beats += self.message_beat(pending.pop(0))
                assert not self.epoch_ahead(job["epoch"]), "scenario leaves a cancelled job without its abort"
            if job["outcome"] == OUTCOME_ARRAY_FAILED:
                while self.uncovered and pending:
                    beats += self.message_beat(pending.pop(0))
                assert not self.uncovered, "scenario leaves a failed job without its abort"
            packet, event = self.job_packet(job)
            beats += packet
            done_events.append(event)
        while pending:
            beats += self.message_beat(pending.pop(0))
        return beats, done_events


class Scenario:
    def __init__(self, rng):
        self.rng = rng
        self.handle = 0
        self.jobs_total = 0
        self.model = Model()
        self.cases = []
        self.records = {
            "jobs": [],
            "messages": [],
            "checks": [],
            "images": [],
            "configs": [],
            "beats": [],
            "cb_events": [],
            "done_events": [],
            "drains": [],
        }

    def next_handle(self):
        handle = self.handle
        self.handle = (self.handle + 1) % HANDLES
        return handle

    def decoded_job(self, a, bg, epoch, config, failures=()):
        """A decoded job with its check attempts. failures lists (r, kind)."""
        rng = self.rng
        seg = segmentation(a, bg)
        assert seg is not None, (a, bg)
        tb = [int(x) for x in rng.integers(0, 2, size=a)]
        tb_poly = "24A" if seg["L"] == 24 else "16"
        tb_crc = crc_bits(tb, tb_poly)
        c, kp, zc, k = seg["C"], seg["Kp"], seg["Zc"], seg["K"]
        job = {
            "handle": self.next_handle(),
            "epoch": epoch,
            "tag": int(rng.integers(0, 1 << 16)),
            "slot": int(rng.integers(0, 256)),
            "tbs": a,
            "C": c,
            "outcome": OUTCOME_DECODED,
            "reject": 0,
            "tb_crc24": int(seg["L"] == 24),
            "checks": [],
            "cb_ok": [],
            "cb_iterations": [],
        }
        kept_bits = []
        kinds = dict(failures)
        for r in range(c):
            if c > 1:
                data = tb_crc[r * (kp - 24) : (r + 1) * (kp - 24)]
                block = crc_bits(data, "24B")
            else:
                block = tb_crc
            assert len(block) == kp
            fillers = [int(x) for x in rng.integers(0, 2, size=k - kp)]
            codeword = block + fillers
            kind = kinds.get(r, "good")
            attempts = []
            if kind == "retry":
                attempts = [("corrupt", 0), ("corrupt", 0), ("good", 0)]
            elif kind == "final_bad":
                attempts = [("corrupt", 0), ("corrupt", 1)]
            elif kind == "syndrome_bad":
                attempts = [("good", 2)]
            else:
                attempts = [("good", 0)]
            iterations = 0
            for number, (content, final) in enumerate(attempts):
                bits = list(codeword)
                if content == "corrupt":
                    flip = int(rng.integers(0, kp))
                    bits[flip] ^= 1
                if c > 1:
                    crc_ok = crc_bits(bits[: kp - 24], "24B")[-24:] == bits[kp - 24 : kp]
                else:
                    crc_ok = crc_bits(bits[:a], tb_poly)[-seg["L"] :] == bits[a : a + seg["L"]]
                is_final = final != 0 or number == len(attempts) - 1 and content == "good" and kind == "syndrome_bad"
                syndrome_ok = not (kind == "syndrome_bad")
                iterations += int(rng.integers(1, 4))
                columns = math.ceil(kp / zc)
                rotations = [int(rng.integers(0, zc)) for _ in range(columns)]
                image, readable = bank_image(bits, zc, rotations, config["map"], config["mode"], rng)
                keep = crc_ok or is_final
                job["checks"].append(
                    {
                        "handle": job["handle"],
                        "r": r,
                        "last_cb": int(r == c - 1),
                        "zc": zc,
                        "kprime": kp,
                        "check_tb_crc": int(c == 1),
                        "tb_crc24": job["tb_crc24"],
                        "final": int(is_final),
                        "syndrome_ok": int(syndrome_ok),
                        "iterations": min(iterations, 63),
                        "crc_ok": int(crc_ok),
                        "rotations": rotations,
                        "image": image,
                        "readable": readable,
                    }
                )
                if keep:
                    job["cb_ok"].append(bool(crc_ok and syndrome_ok))
                    job["cb_iterations"].append(min(iterations, 63))
                    kept_bits += bits[: kp - 24] if c > 1 else bits[: a + seg["L"]]
                    break
        assert len(kept_bits) == a + seg["L"]
        job["payload"] = kept_bits[:a]
        job["tb_ok"] = crc_bits(kept_bits[:a], tb_poly)[-seg["L"] :] == kept_bits[a:]
        return job

    def plain_job(self, outcome, epoch, reject=0):
        rng = self.rng
        return {
            "handle": self.next_handle(),
            "epoch": epoch,
            "tag": int(rng.integers(0, 1 << 16)),
            "slot": int(rng.integers(0, 256)),
            "tbs": int(rng.integers(1, 1 << 21)),
            "C": int(rng.integers(0, 256)),
            "outcome": outcome,
            "reject": reject,
            "tb_crc24": int(rng.integers(0, 2)),
            "checks": [],
        }

    def add_case(self, name, config, jobs, messages, ready_eighths):
        """messages: (after how many of the case's jobs, abort, epoch)."""
        records = self.records
        first_job = self.jobs_total
        placed = [{"position": first_job + after, "abort": abort, "epoch": epoch} for after, abort, epoch in messages]
        beats, done_events = self.model.order(jobs, placed, first_job)
        counts = {key: len(value) for key, value in records.items()}

        records["configs"].append(
            hex_line(
                pack(
                    [(0, 2, config["mode"]), (2, 1, config["half_high"]), (123, 4, ready_eighths)]
                    + [(3 + 5 * g, 5, config["map"][g]) for g in range(LOGICAL_GROUPS)]
                ),
                CONFIG_W,
            )
        )
        for job in jobs:
            records["jobs"].append(
                hex_line(
                    pack(
                        [
                            (0, 5, job["handle"]),
                            (5, 8, job["epoch"]),
                            (13, 16, job["tag"]),
                            (29, 8, job["slot"]),
                            (37, 21, job["tbs"]),
                            (58, 8, job["C"]),
                            (66, 1, job["outcome"] == OUTCOME_DECODED),
                            (67, 4, job["reject"]),
                            (71, 1, job["tb_crc24"]),
                            (72, 4, int(self.rng.integers(0, 4))),
                            (76, 4, job.get("errors", 0)),
                            (80, 4, job.get("stale", 0)),
                        ]
                    ),
                    JOB_W,
                )
            )
            for check in job["checks"]:
                fields = [
                    (0, 5, check["handle"]),
                    (5, 8, check["r"]),
                    (13, 1, check["last_cb"]),
                    (14, 9, check["zc"]),
                    (23, 14, check["kprime"]),
                    (37, 1, check["check_tb_crc"]),
                    (38, 1, check["tb_crc24"]),
                    (39, 1, check["final"]),
                    (40, 1, check["syndrome_ok"]),
                    (41, 6, check["iterations"]),
                    (47, 1, check["crc_ok"]),
                    (48, 4, int(self.rng.integers(0, 6))),
                ]
                fields += [(52 + 9 * column, 9, shift) for column, shift in enumerate(check["rotations"])]
                records["checks"].append(hex_line(pack(fields), CHECK_W))
                for address in range(BANK_DEPTH):
                    word = check["image"][address] | int(check["readable"][address]) << LANES
                    records["images"].append(hex_line(word, IMAGE_W))
                kept = check["crc_ok"] or check["final"]
                if kept:
                    ok = check["crc_ok"] and check["syndrome_ok"]
                    records["cb_events"].append(
                        hex_line(pack([(0, 5, check["handle"]), (5, 8, check["r"]), (13, 1, ok), (14, 6, check["iterations"])]), EVENT_W)
                    )
                    if check["last_cb"]:
                        records["drains"].append(hex_line(pack([(0, 5, job["handle"]), (5, 8, job["epoch"])]), EVENT_W))
        for message in placed:
            records["messages"].append(
                hex_line(pack([(0, 16, message["position"]), (16, 1, message["abort"]), (17, 8, message["epoch"])]), MESSAGE_W)
            )
        for last, data in beats:
            records["beats"].append(hex_line(data | last << RESULT_BITS, BEAT_W))
        for handle, tb_ok, errors in done_events:
            records["done_events"].append(hex_line(pack([(0, 5, handle), (5, 1, tb_ok), (6, 5, errors)]), EVENT_W))

        self.jobs_total += len(jobs)
        added = {key: len(value) - counts[key] for key, value in records.items()}
        self.cases.append((name, added))
        decoded = sum(job["outcome"] == OUTCOME_DECODED for job in jobs)
        print(
            f"out_ref: {name}: {len(jobs)} jobs ({decoded} decoded), {added['checks']} checks, "
            f"{len(placed)} messages, {added['beats']} beats"
        )

    def write(self, folder):
        out = pathlib.Path(folder)
        out.mkdir(parents=True, exist_ok=True)
        for key, lines in self.records.items():
            (out / f"{key}.hex").write_text("\n".join(lines) + "\n" if lines else "0\n")
        order = ["jobs", "messages", "checks", "beats", "cb_events", "done_events", "drains"]
        with open(out / "cases.txt", "w") as handle:
            for name, added in self.cases:
                handle.write(name + " " + " ".join(str(added[key]) for key in order) + "\n")
        with open(out / "names.txt", "w") as handle:
            for name, _ in self.cases:
                handle.write(name + "\n")


def pick_size(rng, bg, low, high, want_c=None):
    """A transport-block size in [low, high] whose segmentation is valid."""
    for _ in range(10000):
        a = int(rng.integers(low, high + 1))
        seg = segmentation(a, bg)
        if seg is None:
            continue
        if want_c is not None and seg["C"] != want_c:
            continue
        if want_c is None and seg["C"] > 6:
            continue
        return a
    raise RuntimeError("no transport-block size found")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    scenario = Scenario(rng)

    full = {"mode": MODE_FULL, "half_high": 0, "map": repair_map([], MODE_FULL, 0, rng)}
    spare = {"mode": MODE_FULL, "half_high": 0, "map": repair_map([int(rng.integers(0, 24))], MODE_FULL, 0, rng)}
    half_low = {
        "mode": MODE_HALF,
        "half_high": 0,
        "map": repair_map([int(rng.integers(13, 25)), int(rng.integers(0, 13))], MODE_HALF, 0, rng),
    }
    half_high = {
        "mode": MODE_HALF,
        "half_high": 1,
        "map": repair_map([int(rng.integers(0, 12)), int(rng.integers(12, 25))], MODE_HALF, 1, rng),
    }
    failed = {"mode": MODE_FAILED, "half_high": 0, "map": repair_map([], MODE_FULL, 0, rng)}
    s = scenario
    epoch = 0

    # C = 1 with the 16-bit transport-block CRC, both base graphs
    jobs = [
        s.decoded_job(pick_size(rng, 2, 40, 3824, 1), 2, epoch, full),
        s.decoded_job(pick_size(rng, 1, 24, 3824, 1), 1, epoch, full),
        s.decoded_job(pick_size(rng, 2, 300, 800, 1), 2, epoch, full),
    ]
    s.add_case("c1_crc16", full, jobs, [(3, 0, epoch)], 6)
    epoch += 1

    # C = 1 with CRC24A
    jobs = [s.decoded_job(pick_size(rng, 1, 3825, 8424, 1), 1, epoch, spare) for _ in range(3)]
    s.add_case("c1_crc24a", spare, jobs, [(3, 0, epoch)], 6)
    epoch += 1

    # Several code blocks with CRC24B, on the spare map
    jobs = [
        s.decoded_job(pick_size(rng, 1, 9000, 40000), 1, epoch, spare),
        s.decoded_job(pick_size(rng, 2, 4000, 20000), 2, epoch, spare),
    ]
    s.add_case("multi_cb", spare, jobs, [(2, 0, epoch)], 6)
    epoch += 1

    # Checks that fail and are retried, a final failure and a nonzero syndrome
    jobs = [
        s.decoded_job(pick_size(rng, 1, 9000, 30000, 3), 1, epoch, full, [(0, "retry"), (2, "final_bad")]),
        s.decoded_job(pick_size(rng, 2, 100, 3000, 1), 2, epoch, full, [(0, "retry")]),
        s.decoded_job(pick_size(rng, 1, 4000, 8000, 1), 1, epoch, full, [(0, "final_bad")]),
        s.decoded_job(pick_size(rng, 2, 5000, 9000, 2), 2, epoch, full, [(1, "syndrome_bad")]),
    ]
    s.add_case("failing_crc", full, jobs, [(4, 0, epoch)], 6)
    epoch += 1

    # Half width, columns split above 192 lanes and whole below
    jobs = [
        s.decoded_job(pick_size(rng, 1, 9000, 30000), 1, epoch, half_low),
        s.decoded_job(pick_size(rng, 2, 200, 1500, 1), 2, epoch, half_low, [(0, "retry")]),
    ]
    s.add_case("half_low", half_low, jobs, [(2, 0, epoch)], 6)
    epoch += 1
    jobs = [
        s.decoded_job(pick_size(rng, 2, 3000, 3824, 1), 2, epoch, half_high),
        s.decoded_job(pick_size(rng, 1, 12000, 25000), 1, epoch, half_high),
        s.decoded_job(pick_size(rng, 1, 500, 2000, 1), 1, epoch, half_high),
    ]
    s.add_case("half_high", half_high, jobs, [(3, 0, epoch)], 6)
    epoch += 1

    # Small and odd lifting sizes
    jobs = [s.decoded_job(pick_size(rng, bg, 8, 120, 1), bg, epoch, spare) for bg in (2, 1, 2, 1, 2)]
    s.add_case("small_zc", spare, jobs, [(5, 0, epoch)], 7)
    epoch += 1

    # Rejected jobs between decoded ones, and a commit placed while a later
    # job is still queued
    jobs = [
        s.plain_job(OUTCOME_REJECTED, epoch, reject=int(rng.integers(1, 12))),
        s.decoded_job(pick_size(rng, 2, 500, 3000, 1), 2, epoch, full),
        s.plain_job(OUTCOME_REJECTED, epoch, reject=7),
        s.decoded_job(pick_size(rng, 1, 9000, 20000), 1, epoch + 1, full),
        s.plain_job(OUTCOME_REJECTED, epoch + 1, reject=int(rng.integers(1, 12))),
    ]
    s.add_case("rejected", full, jobs, [(3, 0, epoch), (5, 0, epoch + 1)], 6)
    epoch += 2

    # Commit messages between packets, then an abort with cancelled jobs that
    # arrive before it, and one cancelled after it
    jobs = [
        s.decoded_job(pick_size(rng, 2, 500, 3000, 1), 2, epoch, full),
        s.decoded_job(pick_size(rng, 2, 500, 3000, 1), 2, epoch + 1, full),
        s.decoded_job(pick_size(rng, 1, 9000, 20000), 1, epoch + 2, full),
        s.plain_job(OUTCOME_CANCELLED, epoch + 2),
        s.plain_job(OUTCOME_CANCELLED, epoch + 2),
        s.plain_job(OUTCOME_REJECTED, epoch + 2, reject=3),
        s.plain_job(OUTCOME_CANCELLED, epoch + 3),
        s.decoded_job(pick_size(rng, 2, 500, 3000, 1), 2, epoch + 3, full),
    ]
    s.add_case("commit_abort", full, jobs, [(1, 0, epoch), (6, 1, epoch + 2), (8, 0, epoch + 3)], 6)
    epoch += 4

    # Heavy backpressure on a large job fills the payload buffer
    jobs = [
        s.decoded_job(pick_size(rng, 1, 40000, 50000), 1, epoch, spare),
        s.decoded_job(pick_size(rng, 2, 100, 300, 1), 2, epoch, spare),
        s.plain_job(OUTCOME_REJECTED, epoch, reject=1),
    ]
    s.add_case("backpressure", spare, jobs, [(3, 0, epoch)], 1)
    epoch += 1

    # The largest code block, K' = 8448 at Zc = 384
    jobs = [s.decoded_job(16824, 1, epoch, full)]
    s.add_case("largest_cb", full, jobs, [(1, 0, epoch)], 8)
    epoch += 1

    # The array has failed: queued jobs end with outcome 3
    jobs = [
        s.plain_job(OUTCOME_ARRAY_FAILED, epoch),
        s.plain_job(OUTCOME_REJECTED, epoch, reject=2),
        s.plain_job(OUTCOME_ARRAY_FAILED, epoch),
    ]
    s.add_case("array_failed", failed, jobs, [], 5)
    epoch += 1

    # A cancelled job that reaches the unit before its abort message, with no
    # decoded result awaiting a commit: the abort goes first
    jobs = [
        s.decoded_job(pick_size(rng, 2, 500, 3000, 1), 2, epoch, full),
        s.plain_job(OUTCOME_CANCELLED, epoch + 2),
        s.decoded_job(pick_size(rng, 2, 500, 3000, 1), 2, epoch + 2, full),
    ]
    s.add_case("cancel_before_abort", full, jobs, [(1, 0, epoch), (2, 1, epoch + 1), (3, 0, epoch + 2)], 6)
    epoch += 3

    # Length and soft-buffer flags reach the trailers; a flag reported for a
    # handle before its push belongs to the job that held it before
    jobs = [
        s.decoded_job(pick_size(rng, 2, 500, 3000, 1), 2, epoch, full),
        s.decoded_job(pick_size(rng, 1, 9000, 20000), 1, epoch, full),
        s.plain_job(OUTCOME_REJECTED, epoch, reject=3),
        s.decoded_job(pick_size(rng, 2, 100, 300, 1), 2, epoch, full),
        s.decoded_job(pick_size(rng, 2, 500, 3000, 1), 2, epoch, full),
    ]
    jobs[0]["errors"] = ERROR_SHORT
    jobs[1]["errors"] = ERROR_LONG | ERROR_SB_READ
    jobs[1]["stale"] = ERROR_SB_WRITE
    jobs[2]["errors"] = ERROR_SHORT
    jobs[3]["stale"] = ERROR_SB_READ | ERROR_SB_WRITE
    jobs[4]["errors"] = ERROR_SB_WRITE | ERROR_SB_READ
    s.add_case("trailer_errors", full, jobs, [(5, 0, epoch)], 6)

    scenario.write(args.out)
    print(f"out_ref: {len(scenario.cases)} cases written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
