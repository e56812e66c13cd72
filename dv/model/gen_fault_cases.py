#!/usr/bin/env python3
# Top-level fault and repair cases from the reference model
#
# The forced lane faults come from the plusargs in dv/tb/fault_tests.txt. A
# case here holds the jobs and the results that the MAC must end with, which
# are the fault-free results of the reference model, or outcome 3 for every
# job when the array is meant to fail before any epoch commits.

import argparse
import shutil
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from gen_cases import SEED, ArrayFailedCase, Case, write_error_new_data  # noqa: E402
from sxmodel import Config  # noqa: E402
from sxmodel.job import tbs_for  # noqa: E402

FAULT_SEED = SEED + 900


class FailedCase(ArrayFailedCase):
    """An array-failed case whose jobs must all decode without the failure."""

    def fault_free_results(self):
        results = super().fault_free_results()
        for result in results:
            if not result.decoded:
                raise RuntimeError(f"{self.name}: job {result.index} is not decodable")
        return results


def harq_chain(case, key, a, slot, bg=2, rate=0.5):
    """New data that fails alone, then three retransmissions on its slot."""
    case.add(key, a, bg=bg, rv=0, rate=rate, slot=slot, channel="fail", note="fails alone")
    for rv in (2, 3, 1):
        case.add(key, a, bg=bg, rv=rv, new_data=False, rate=rate, slot=slot, channel="hard",
                 note="combines with the committed half")


# Fault cases, one per suite so that each run names its case
def case_zc384():
    """Full width at Zc 384, one job per epoch on three slots."""
    case = Case("zc384", FAULT_SEED + 1)
    case.config = Config(epoch_jobs=2)
    a = tbs_for(2, 384, 1, "some")
    case.add("a", a, rv=0, rate=0.5, slot=1, channel="mild")
    case.add("b", a, rv=0, rate=0.6, slot=2, channel="hard")
    case.add("c", a, rv=0, rate=0.8, slot=3, channel="fail", note="fails alone")
    case.add("c", a, rv=2, new_data=False, rate=0.8, slot=3, channel="hard", note="combines")
    case.add("d", a, rv=0, qm=4, rate=0.5, slot=4, channel="mild")
    case.add("a2", a, rv=0, rate=0.5, slot=1, channel="clean", note="new data on slot 1")
    return case


def case_zc384_bg1():
    """Half width with two passes per circulant, BG1 and BG2."""
    case = Case("zc384_bg1", FAULT_SEED + 2)
    case.config = Config(epoch_jobs=2)
    a = tbs_for(2, 384, 1, "some")
    b = tbs_for(1, 384, 1, "some")
    case.add("a", b, bg=1, rv=0, rate=0.5, slot=5, channel="mild")
    case.add("b", b, bg=1, rv=0, rate=0.7, slot=6, channel="fail", note="fails alone")
    case.add("b", b, bg=1, rv=3, new_data=False, rate=0.7, slot=6, channel="hard", note="combines")
    case.add("c", a, bg=2, rv=0, rate=0.4, slot=7, channel="hard")
    return case


def case_zc192():
    """Half width in one pass at Zc 192 and below."""
    case = Case("zc192", FAULT_SEED + 3)
    case.config = Config(epoch_jobs=2)
    for number, zc in enumerate((192, 104, 36, 7)):
        size = tbs_for(2, zc, 1, "many" if zc < 64 else "some")
        case.add(number, size, rv=0, rate=0.5, slot=10 + number,
                 channel=["mild", "hard"][number % 2], note=f"Zc {zc}")
    case.add(0, tbs_for(2, 192, 1, "some"), rv=2, new_data=False, rate=0.5, slot=10,
             channel="hard", note="retransmission at Zc 192")
    return case


def case_array_failed():
    """Every job ends array failed."""
    case = FailedCase("array_failed", FAULT_SEED + 4)
    case.config = Config(epoch_jobs=2)
    for number in range(5):
        case.add(number, tbs_for(2, 36, 1, "many"), rv=0, rate=0.5, slot=20 + number,
                 channel="mild")
    return case


def case_harq_chain():
    """Retransmissions on one HARQ process, one job per epoch."""
    case = Case("harq_chain", FAULT_SEED + 5)
    case.config = Config(epoch_jobs=1)
    harq_chain(case, "x", tbs_for(2, 384, 1, "some"), slot=30, rate=0.7)
    case.add("y", tbs_for(2, 208, 1, "some"), rv=0, rate=0.5, slot=31, channel="mild")
    return case


def case_short_jobs():
    """Many short jobs, one per epoch, for the abort order and the cancel race."""
    case = Case("short_jobs", FAULT_SEED + 6)
    case.config = Config(epoch_jobs=1)
    size = tbs_for(2, 36, 1, "many")
    for number in range(12):
        case.add(number, size, rv=0, rate=0.5, slot=40 + number % 6,
                 channel=["clean", "mild"][number % 2])
    return case


# Protocol-model cases: seed offset, EPOCH_JOBS, Zc of every transport block
# and the jobs as (key, rv, rate, slot, channel, note). A job with rv above 0
# retransmits the transport block of its key.
PROTOCOL_CASES = {
    # A retransmission queued behind the new data of its slot
    "proto_queue": (7, 1, 104, [
        ("x", 0, 0.5, 9, "mild", "committed block X"),
        ("y", 0, 0.5, 9, "fail", "new data of Y"),
        ("y", 2, 0.5, 9, "hard", "waits for Y's epoch"),
        ("z", 0, 0.5, 8, "mild", ""),
    ]),
    # New data of Y, then its retransmission pushed while the abort awaits ABORT_ACK
    "proto_race": (9, 1, 104, [
        ("x", 0, 0.5, 5, "mild", "committed block X"),
        ("y", 0, 0.5, 5, "fail", "new data of Y, fails alone"),
        ("y", 2, 0.5, 5, "hard", "pushed before ABORT_ACK, then resubmitted"),
        ("z", 0, 0.5, 6, "mild", ""),
        ("w", 0, 0.5, 7, "clean", ""),
    ]),
    # New data and its retransmission on one empty slot, back to back
    "proto_slot": (10, 4, 104, [
        ("y", 0, 0.5, 7, "fail", "new data of Y, fails alone"),
        ("y", 2, 0.5, 7, "hard", "reads the half the first job wrote"),
        ("z", 0, 0.5, 8, "mild", "other slot"),
    ]),
    # Two retransmissions of one slot in one epoch behind a committed half
    "proto_drain": (11, 4, 208, [
        ("x", 0, 0.6, 2, "fail", "committed alone"),
        ("x", 2, 0.6, 2, "fail", "reads the committed half"),
        ("x", 3, 0.6, 2, "hard", "reads the pending half in place"),
        ("z", 0, 0.5, 9, "mild", "other slot"),
    ]),
    # A retransmission and new data of another block on one slot in one epoch
    "proto_order": (12, 4, 208, [
        ("x", 0, 0.6, 3, "mild", "committed block X"),
        ("x", 2, 0.6, 3, "mild", "retransmission of X"),
        ("y", 0, 0.6, 3, "fail", "new data of Y"),
        ("y", 2, 0.6, 3, "hard", "after the commit, combines with Y alone"),
    ]),
    # Short jobs, one per epoch, for the held result stream and held responses
    "proto_epochs": (13, 1, 104, [
        (number, 0, 0.5, 12 + number, ["mild", "clean"][number % 2], "") for number in range(4)
    ]),
}


def protocol_case(name):
    """A protocol-model case from its row of PROTOCOL_CASES."""
    offset, epoch_jobs, zc, jobs = PROTOCOL_CASES[name]
    case = Case(name, FAULT_SEED + offset)
    case.config = Config(epoch_jobs=epoch_jobs)
    size = tbs_for(2, zc, 1, "some")
    for key, rv, rate, slot, channel, note in jobs:
        case.add(key, size, rv=rv, new_data=rv == 0, rate=rate, slot=slot, channel=channel,
                 note=note)
    return case


def case_proto_write_error():
    """New data with a write error on a slot holding an older block."""
    case = Case("proto_write_error", FAULT_SEED + 14)
    case.config = Config(epoch_jobs=1)
    write_error_new_data(case, tbs_for(2, 384, 1, "some"), slot=4)
    return case


def case_sweep_load():
    """Decoder load of 75 % for the sweep time, at Zc 384 with repetition.

    Every job runs twelve iterations of a BG2 Zc 384 block. In a sweep under
    load the decoder waits only while a group test holds the array, so the
    iteration count sets the load against the length of the group test. Six
    epochs give two sweeps under load, and the run checks that the load over
    the measured sweep is 74 to 76 %.
    """
    case = Case("sweep_load", FAULT_SEED + 8)
    case.config = Config(epoch_jobs=4)
    c = tbs_for(2, 384, 1, "some")
    for number in range(24):
        case.add(number, c, rv=0, g=116000, slot=50 + number, max_iter=12, channel="fail",
                 note="runs every iteration")
    return case


CASES = {
    "zc384": case_zc384,
    "zc384_bg1": case_zc384_bg1,
    "zc192": case_zc192,
    "array_failed": case_array_failed,
    "harq_chain": case_harq_chain,
    "short_jobs": case_short_jobs,
    "sweep_load": case_sweep_load,
    "proto_write_error": case_proto_write_error,
}
CASES.update({name: lambda name=name: protocol_case(name) for name in PROTOCOL_CASES})


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--suite", required=True, help="a case name, or all")
    args = parser.parse_args()
    names = sorted(CASES) if args.suite == "all" else [args.suite]
    for name in names:
        if name not in CASES:
            raise SystemExit(f"gen_fault_cases: no case {name}")
        target = args.out / name
        if target.exists():
            shutil.rmtree(target)
        print(f"gen_fault_cases: writing case {name}", flush=True)
        CASES[name]().write(target)
    return 0


if __name__ == "__main__":
    sys.exit(main())
