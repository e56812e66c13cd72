#!/usr/bin/env python3
# Lookaside top-level test cases from the reference model

import argparse
import math
import re
import shutil
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import gen_cases  # noqa: E402
import gen_fault_cases  # noqa: E402
from gen_cases import Case, tbs_for  # noqa: E402
from sxmodel import Config  # noqa: E402
from sxmodel.job import Job  # noqa: E402

SEED = 7130
BURST_BEATS = 16
RESULT_BEAT_BYTES = 32


def packet_beats(job):
    """Beats the block reads for a job: max(1, ceil(G / 64))."""
    return max(1, math.ceil(job.g / 64))


class LookasideCase:
    """A case of the inline suites with the settings of the host rings."""

    def __init__(self, case, ring_log2=4, cpl_log2=4):
        self.case = case
        self.ring_log2 = ring_log2
        self.cpl_log2 = cpl_log2
        self.hold_enable = False
        self.cpl_delay = 0
        self.result_size = {}
        self.llr_faults = []
        self.desc_fault = None
        self.result_faults = []
        self.completion_fault = None
        self.push_limit = 0
        self.expect_waits = 0
        self.expect_reuses = 0
        self.expect_reject_waits = 0
        self.expect_handle_waits = 0
        self.expect_full_abort = 0
        self.expect_wait_entries = 0
        self.cpl_hold_until = None
        self.cpl_pause = 0
        self.expect_window = 0
        self.steps = []

    @property
    def name(self):
        return self.case.name

    def step(self, kind, first=0, second=0):
        """Add a step of a scripted run, which writes descriptors and CTRL.ENABLE itself."""
        self.steps.append((kind, first, second))

    def write(self, directory, quiet=False):
        case = self.case

        # Size every packet exactly as the block reads it from host memory
        for entry in case.entries:
            beats = packet_beats(entry.job)
            packet = np.zeros((beats, 64), dtype=np.int64)
            keep = min(beats, len(entry.packet))
            packet[:keep] = entry.packet[:keep]
            entry.packet = packet

        # Packet lengths are fixed by G here, so length checks do not apply
        case.checks = [check for check in case.checks if "packet" not in check[1]]

        # The model decodes what the block passes on: a failing LLR beat turns
        # its whole burst into zeros, and no job from a failing descriptor on
        # is queued. The host model places a faulted packet on a 1 KiB
        # boundary, so its bursts are the 16-beat runs from beat 0.
        originals = [entry.packet.copy() for entry in case.entries]
        for job, beat in self.llr_faults:
            packet = case.entries[job].packet.copy()
            first = beat - beat % BURST_BEATS
            packet[first:first + BURST_BEATS] = 0
            case.entries[job].packet = packet
        entries = case.entries
        if self.desc_fault is not None:
            case.entries = entries[: self.desc_fault]
            case.checks = [check for check in case.checks if check[0] < self.desc_fault]
        results = case.write(directory, quiet)
        case.entries = entries
        for entry, packet in zip(case.entries, originals):
            entry.packet = packet

        # Every job goes into the ring, with its whole packet in host memory
        gen_cases.write_jobs(directory, case.entries)

        lines = [f"ring_log2 {self.ring_log2}", f"cpl_log2 {self.cpl_log2}"]
        if self.hold_enable:
            lines.append("hold_enable 1")
        if self.cpl_delay:
            lines.append(f"cpl_delay {self.cpl_delay}")
        for job, size in sorted(self.result_size.items()):
            lines.append(f"result_size {job} {size}")
        for job, beat in self.llr_faults:
            lines.append(f"host_fault llr {job} {beat}")
        for job, beat in self.result_faults:
            lines.append(f"host_fault result {job} {beat}")
        if self.desc_fault is not None:
            lines.append(f"host_fault desc {self.desc_fault} 0")
        if self.completion_fault is not None:
            lines.append(f"host_fault completion {self.completion_fault} 0")
        for key in ("push_limit", "expect_waits", "expect_reuses", "expect_reject_waits",
                    "expect_handle_waits", "expect_full_abort", "expect_wait_entries"):
            if getattr(self, key):
                lines.append(f"{key} {getattr(self, key)}")
        if self.cpl_hold_until is not None:
            lines.append(f"cpl_hold_until {self.cpl_hold_until}")
        for key in ("cpl_pause", "expect_window"):
            if getattr(self, key):
                lines.append(f"{key} {getattr(self, key)}")
        for kind, first, second in self.steps:
            lines.append(f"step {kind} {first} {second}")
        (directory / "lookaside.txt").write_text("\n".join(lines) + "\n")
        return results


def wrap(cases, **settings):
    return [LookasideCase(case, **settings) for case in cases]


def small_jobs(case, count, slot_base=0, zc=36, channel="clean"):
    """Short single-code-block jobs, quick to decode."""
    a = tbs_for(2, zc, 1, "many")
    for number in range(count):
        case.add(("s", number), a, rate=0.5, qm=2, slot=slot_base + number,
                 channel=channel if number % 5 else "mild", max_iter=4)


# Suites
def suite_rings():
    cases = []

    # Descriptor and completion rings of four entries, many jobs
    case = LookasideCase(Case("ring_wrap", SEED + 1), ring_log2=2, cpl_log2=2)
    small_jobs(case.case, 24)
    cases.append(case)

    # A full descriptor ring: 32 jobs queued with CTRL.ENABLE clear, four more waiting
    case = LookasideCase(Case("ring_full", SEED + 2), ring_log2=2, cpl_log2=6)
    case.hold_enable = True
    small_jobs(case.case, 40)
    cases.append(case)

    # A full completion ring of two entries, drained late
    case = LookasideCase(Case("completion_full", SEED + 3), ring_log2=3, cpl_log2=1)
    case.cpl_delay = 3000
    small_jobs(case.case, 10)
    cases.append(case)

    # Rings of one entry each
    case = LookasideCase(Case("ring_single", SEED + 5), ring_log2=0, cpl_log2=0)
    small_jobs(case.case, 6)
    cases.append(case)

    # Rings of the largest size, 1,024 entries
    case = LookasideCase(Case("ring_largest", SEED + 6), ring_log2=10, cpl_log2=10)
    small_jobs(case.case, 12)
    cases.append(case)

    # Result buffers smaller than their packets
    case = LookasideCase(Case("result_small", SEED + 4), ring_log2=3, cpl_log2=3)
    a = tbs_for(2, 72, 1, "some")
    for number in range(6):
        case.case.add(("r", number), a, rate=0.5, slot=number, channel="clean")
    beats = math.ceil(a / 256) + 2
    case.result_size = {
        0: beats * RESULT_BEAT_BYTES,
        1: beats * RESULT_BEAT_BYTES - 1,
        2: (beats - 2) * RESULT_BEAT_BYTES + 16,
        3: RESULT_BEAT_BYTES,
        4: 16,
        5: beats * RESULT_BEAT_BYTES + 100,
    }
    cases.append(case)
    return cases


def suite_host_errors():
    cases = []

    # SLVERR on the fourth descriptor stops the ring
    case = LookasideCase(Case("desc_error", SEED + 11), ring_log2=3, cpl_log2=4)
    small_jobs(case.case, 6)
    case.desc_fault = 3
    cases.append(case)

    # SLVERR on an LLR beat in mid-packet and on a packet's last beat
    case = LookasideCase(Case("llr_error", SEED + 12), ring_log2=3, cpl_log2=4)
    a = tbs_for(2, 104, 1, "some")
    for number in range(4):
        case.case.add(("l", number), a, rate=0.4, slot=number, channel="mild")
    last = packet_beats(case.case.entries[3].job) - 1
    case.llr_faults = [(1, 5), (3, last)]
    cases.append(case)

    # SLVERR on the first LLR beat of a packet
    case = LookasideCase(Case("llr_error_first", SEED + 14), ring_log2=3, cpl_log2=4)
    for number in range(3):
        case.case.add(("f", number), a, rate=0.4, slot=number, channel="mild")
    case.llr_faults = [(0, 0), (2, 1)]
    cases.append(case)

    # SLVERR on a soft-buffer read in mid-job, while the host port carries
    # the next packets: burst 4 of code block 1 of the retransmission reads
    # as erasures, and the job on the other slot sees no error
    case = LookasideCase(Case("sb_read_error", SEED + 16), ring_log2=2, cpl_log2=2)
    case.case.config = Config(epoch_jobs=1)
    b = tbs_for(2, 384, 2, "some")
    case.case.fault("read", slot=12, cb=1, burst=4)
    case.case.add("s", b, rv=0, rate=0.5, slot=12, channel="mild")
    case.case.add("s", b, rv=2, new_data=False, rate=0.5, slot=12, channel="hard",
                  note="burst 4 of code block 1 reads as erasures")
    case.case.add("o", b, rv=0, rate=0.5, slot=13, channel="mild", note="other slot")
    case.case.expect(1, "see a read error", lambda r: r.errors == 4)
    case.case.expect(2, "see no error", lambda r: r.errors == 0)
    cases.append(case)

    # SLVERR on a result write
    case = LookasideCase(Case("result_error", SEED + 13), ring_log2=3, cpl_log2=4)
    a = tbs_for(2, 104, 1, "some")
    for number in range(3):
        case.case.add(("w", number), a, rate=0.5, slot=number, channel="clean")
    case.result_faults = [(1, 2)]
    cases.append(case)

    # SLVERR on the completion slots 2 and 3, which share a 64-byte beat
    case = LookasideCase(Case("completion_error", SEED + 15), ring_log2=3, cpl_log2=5)
    small_jobs(case.case, 8)
    case.completion_fault = 2
    cases.append(case)
    return cases


def suite_lane_fault():
    """Jobs of an inline fault case; the lane fault comes from the plusargs."""
    return [LookasideCase(gen_fault_cases.case_zc384(), ring_log2=3, cpl_log2=3)]


def suite_fault_zc192():
    """The inline half-width case at Zc 192 and below, for faults from the plusargs."""
    return [LookasideCase(gen_fault_cases.case_zc192(), ring_log2=3, cpl_log2=3)]


def suite_fault_array_failed():
    """The inline case whose every job ends array failed."""
    return [LookasideCase(gen_fault_cases.case_array_failed(), ring_log2=3, cpl_log2=3)]


def suite_reject_wait():
    """Rejected jobs whose results leave the core while their packets are read.

    A decoded job comes first. Its result leaves the core only after its
    decode, and the rejected job behind it has a packet of 3,000 beats, so the
    rejected result is sent while that packet is still read. The second
    rejected job has a short packet behind the long one. The third is a
    retransmission on the first job's slot with another Zc, rejected for
    HARQ_MISMATCH when it would start, again with a packet of 3,000 beats.
    The decoded job after them reads its packet last. The first long packet
    has a read error on its last beat, which must not mark the rejected
    result.
    """
    case = LookasideCase(Case("reject_wait", SEED + 31), ring_log2=3, cpl_log2=3)
    a = tbs_for(2, 36, 1, "many")
    case.case.add("a", a, rate=0.5, qm=2, slot=1, channel="mild", max_iter=4,
                  note="decoded ahead of the rejected jobs")
    long_reject = case.case.add_raw(Job(tbs=a, bg=2, g=192000, qm=3, nl=1, slot=2, max_iter=4),
                                    "QM, a packet of 3,000 beats")
    short_reject = case.case.add_raw(Job(tbs=a, bg=2, g=602, qm=4, nl=1, slot=3, max_iter=4),
                                     "G_MULTIPLE, a packet of 10 beats")
    mismatch = case.case.add("m", tbs_for(2, 40, 1, "many"), rv=2, new_data=False, qm=2,
                             g=192000, slot=1, channel="mild", max_iter=4,
                             note="HARQ_MISMATCH, other Zc on the first job's slot")
    case.case.add("b", a, rate=0.5, qm=2, slot=4, channel="mild", max_iter=4,
                  note="decoded behind the rejected jobs")
    case.case.expect(long_reject, "reject with QM", lambda r: r.reject == 1)
    case.case.expect(short_reject, "reject with G_MULTIPLE", lambda r: r.reject == 3)
    case.case.expect(mismatch, "reject with HARQ_MISMATCH", lambda r: r.reject == 7)
    case.llr_faults = [(long_reject, packet_beats(case.case.entries[long_reject].job) - 1)]
    case.expect_reject_waits = 3
    return [case]


def suite_lane_fault_retx():
    """Retransmissions on one HARQ process, one job per epoch, for a fault after a commit."""
    return [LookasideCase(gen_fault_cases.case_harq_chain(), ring_log2=2, cpl_log2=3)]


def suite_lane_fault_cancel():
    """Jobs queued behind aborted epochs, cancelled while their long packets are read.

    The host writes 16 descriptors until the abort, and with one job an epoch
    at most four of them start, so at least 12 are cancelled. Every packet has
    500 beats, more than the block's LLR buffer holds. After ABORT_ACK the host
    writes the 16 again and then 20 new jobs, so that ring entry j + 32 falls
    on the handle of cancelled ring entry j while its packet is still read,
    and is queued only once that packet has passed into the core. The first
    16 jobs have a read error on the last beat of their packets and the new
    ones have none.
    """
    pushed = 16
    case = LookasideCase(Case("cancel_reuse", SEED + 21), ring_log2=4, cpl_log2=4)
    case.case.config = Config(epoch_jobs=1)
    a = tbs_for(2, 36, 1, "many")
    for number in range(pushed + 20):
        case.case.add(("c", number), a, rate=0.5, qm=2, g=32000, slot=number,
                      channel="clean", max_iter=4)
    case.llr_faults = [(job, packet_beats(case.case.entries[job].job) - 1) for job in range(pushed)]
    case.push_limit = pushed
    case.expect_waits = 8
    case.expect_handle_waits = 1
    return [case]


def suite_abort_reuse():
    """Handles of cancelled jobs pushed again while their long packets are read.

    With one job an epoch, job 0 decodes in epoch 0 and the lane fault aborts
    it, job 1 starts on its packet of 1,500 beats and runs on in an aborted
    epoch, and jobs 2 to 7, each with a packet of 1,500 beats, are cancelled.
    After ABORT_ACK the host writes the eight again and 24 short new jobs, so
    ring entries 34 to 39 fall on the handles of cancelled ring entries 2 to 7
    while the reader still works through their packets. Each of them must wait
    until the packet of its handle's cancelled job has passed into the core,
    and then decode, with the handle's status entry showing the new job.
    """
    case = LookasideCase(Case("abort_reuse", SEED + 41), ring_log2=6, cpl_log2=4)
    case.case.config = Config(epoch_jobs=1)
    a = tbs_for(2, 36, 1, "many")
    case.case.add(("u", 0), a, rate=0.5, qm=2, slot=0, channel="clean", max_iter=4,
                  note="decoded in epoch 0, aborted")
    for number in range(1, 8):
        case.case.add(("u", number), a, rate=0.5, qm=2, g=96000, slot=number, channel="clean",
                      max_iter=4, note="packet of 1,500 beats")
    for number in range(8, 32):
        case.case.add(("u", number), a, rate=0.5, qm=2, slot=number, channel="mild", max_iter=4)
    case.push_limit = 8
    case.expect_handle_waits = 4
    return [case]


def suite_abort_cpl_full():
    """An abort entry in a full completion ring, with descriptors still to queue.

    The host writes 60 descriptors into a ring of 64 entries, so up to 28
    wait for handles, and drains its completion ring of two entries only when
    it is full and 400 cycles after it first saw an entry. The abort frees the
    handles of the aborted jobs, and of as many cancelled jobs as the
    completion ring and the eight packets waiting for entries can take, which
    is fewer than 28. The abort entry is taken from a full ring, and the host
    must keep taking entries while it waits for RING_TAIL to pass the last
    descriptor before ABORT_ACK.
    """
    case = LookasideCase(Case("abort_cpl_full", SEED + 42), ring_log2=6, cpl_log2=1)
    case.case.config = Config(epoch_jobs=2)
    small_jobs(case.case, 60)
    case.cpl_delay = 400
    case.expect_full_abort = 1
    case.expect_wait_entries = 1
    return [case]


def suite_reject_held():
    """The inline held-output reject case, with a completion ring of two entries.

    The host takes no entry until the packet of 1,500 beats of the last
    rejected job has passed into the core, so the ring is full and the
    results ahead of it hold the core's output while the packet is read.
    """
    case = LookasideCase(gen_cases.suite_reject_held()[0], ring_log2=4, cpl_log2=1)
    case.cpl_hold_until = 13
    return [case]


def suite_abort_held():
    """The inline case of cancelled jobs with long packets, read while the completion ring is full.

    The host takes no completion entry until the packet of job 11 has passed
    into the core, so the ring of two entries is full and the results behind
    it hold the core's output while the cancelled packets are read.
    """
    case = LookasideCase(gen_cases.suite_abort_held()[0], ring_log2=4, cpl_log2=1)
    case.push_limit = 12
    case.cpl_hold_until = 11
    return [case]


def suite_abort_twice():
    """The inline case of a second failing sweep while cancelled results wait.

    The host writes 20 descriptors until the first abort and takes no
    completion entry for up to 20,000 cycles after ABORT_ACK. The second
    lane fault is forced 300 cycles after the first LLR beat of the
    resubmitted job 0 is read (beat 181).
    """
    case = LookasideCase(gen_cases.suite_abort_twice()[0], ring_log2=6, cpl_log2=1)
    case.push_limit = 20
    case.cpl_pause = 20000
    case.expect_window = 1
    return [case]


def suite_proto_race():
    """The inline abort-acknowledge race cases, for descriptors written before ABORT_ACK."""
    return [LookasideCase(gen_fault_cases.protocol_case("proto_race"), ring_log2=3, cpl_log2=3)]


def suite_short_jobs():
    """Short jobs, one per epoch, for the random abort-acknowledge race."""
    return [LookasideCase(gen_fault_cases.case_short_jobs(), ring_log2=3, cpl_log2=3)]


def hold_enable_case(name, seed, rejected, code):
    """A rejected job and a valid one queued with CTRL.ENABLE clear for 3,000 cycles.

    Neither job may leave the queue before CTRL.ENABLE is set, so no
    completion entry is written, both entries read QUEUED and
    STATUS.OUTSTANDING reads 2 until then.
    """
    case = LookasideCase(Case(name, seed), ring_log2=3, cpl_log2=3)
    job = case.case.add_raw(rejected, f"rejected with code {code}")
    case.case.add("v", 300, bg=2, qm=2, nl=1, g=1200, slot=3, channel="mild",
                  note="valid, queued behind the rejected job")
    case.case.expect(job, f"reject with code {code}", lambda r: r.reject == code)
    case.step("push", 2)
    case.step("queued")
    case.step("quiet", 3000)
    case.step("enable", 1)
    return case


def suite_enable_reject():
    """Rejected jobs queued with CTRL.ENABLE clear complete only once it is set."""
    cases = []
    for name, seed, job, code in (
        ("qm", SEED + 51, Job(tbs=300, bg=2, g=1200, qm=3, nl=1, slot=2), 1),
        ("nl", SEED + 52, Job(tbs=300, bg=2, g=1200, qm=2, nl=0, slot=2), 2),
        ("g_multiple", SEED + 53, Job(tbs=300, bg=2, g=1201, qm=2, nl=1, slot=2), 3),
        ("tbs_range", SEED + 54, Job(tbs=0, bg=2, g=1200, qm=2, nl=1, slot=2), 8),
        ("g_short", SEED + 55, Job(tbs=300, bg=2, g=0, qm=2, nl=1, slot=2), 9),
    ):
        cases.append(hold_enable_case(name, seed, job, code))

    # HARQ_MISMATCH: a retransmission with another Zc on the slot of a
    # committed job, which would be rejected when it starts
    case = LookasideCase(Case("harq_mismatch", SEED + 56), ring_log2=3, cpl_log2=3)
    case.case.add("a", tbs_for(2, 36, 1, "many"), rate=0.5, qm=2, slot=1, channel="mild",
                  max_iter=4, note="decoded and committed with CTRL.ENABLE set")
    mismatch = case.case.add("m", tbs_for(2, 40, 1, "many"), rv=2, new_data=False, qm=2,
                             g=1200, slot=1, channel="mild", max_iter=4,
                             note="HARQ_MISMATCH, other Zc on the first job's slot")
    case.case.add("v", 300, bg=2, qm=2, nl=1, g=1200, slot=3, channel="mild",
                  note="valid, queued behind the rejected job")
    case.case.expect(mismatch, "reject with HARQ_MISMATCH", lambda r: r.reject == 7)
    case.step("enable", 1)
    case.step("push", 1)
    case.step("final", 0)
    case.step("enable", 0)
    case.step("push", 2)
    case.step("queued")
    case.step("quiet", 3000)
    case.step("enable", 1)
    cases.append(case)
    return cases


def slow_job(case, key, slot, note):
    """A BG1 job of 469 beats whose LLRs never decode, so that its epoch stays uncommitted."""
    return case.add(key, 8000, bg=1, qm=2, nl=1, g=30000, slot=slot, channel="fail", max_iter=12,
                    note=note)


def suite_epoch_close():
    """The open epoch closes when no queued job can join it, or when EPOCH_JOBS is lowered."""
    cases = []

    # The limit: three one-job epochs are uncommitted behind a slow first job
    # when the slot 3 job starts, so its epoch closes at its start and the
    # slot 4 job runs in the next one
    case = LookasideCase(Case("limit", SEED + 61), ring_log2=3, cpl_log2=3)
    slow_job(case.case, "a", 0, "decodes slowly in epoch 0")
    a = tbs_for(2, 36, 1, "many")
    for slot in range(1, 5):
        case.case.add(("s", slot), a, rate=0.5, qm=2, slot=slot, channel="mild", max_iter=4)
    case.step("enable", 1)
    for job in range(3):
        case.step("push", 1)
        case.step("state", job, 2)
    case.step("enable", 0)
    case.step("push", 2)
    case.step("queued")
    case.step("enable", 1)
    case.step("limit", 3)
    case.step("later", 3, 4)
    cases.append(case)

    # A head job that waits for an older epoch: C opens epoch 1, and the
    # retransmission B behind it waits for the commit of epoch 0, so epoch 1
    # closes at C's start and B runs in epoch 2
    case = LookasideCase(Case("head_wait", SEED + 62), ring_log2=3, cpl_log2=3)
    slow_job(case.case, "a", 1, "new data A, decodes slowly in epoch 0")
    case.case.add("c", a, rate=0.5, qm=2, slot=2, channel="mild", max_iter=4, note="C")
    case.case.add("a", 8000, bg=1, rv=2, new_data=False, qm=2, nl=1, g=30000, slot=1,
                  channel="mild", max_iter=12, note="B, rv 2 retransmission of A")
    case.step("enable", 1)
    case.step("push", 1)
    case.step("state", 0, 2)
    case.step("enable", 0)
    case.step("push", 2)
    case.step("queued")
    case.step("enable", 1)
    case.step("uncommitted", 1, 0)
    case.step("later", 1, 2)
    cases.append(case)

    # EPOCH_JOBS lowered from 8 to 2 once job 3 reads RUNNING
    case = LookasideCase(Case("lowered", SEED + 63), ring_log2=4, cpl_log2=4)
    small_jobs(case.case, 12)
    case.step("push", 12)
    case.step("queued")
    case.step("enable", 1)
    case.step("epoch_jobs", 3, 2)
    cases.append(case)
    return cases


SUITES = {
    "smoke": lambda: wrap(gen_cases.suite_smoke()),
    "bg2": lambda: wrap(gen_cases.suite_bg2()),
    "bg1": lambda: wrap(gen_cases.suite_bg1()),
    "harq_errors": lambda: wrap(gen_cases.suite_harq_errors()),
    "intake": lambda: wrap(gen_cases.suite_intake()),
    "rings": suite_rings,
    "host_errors": suite_host_errors,
    "lane_fault": suite_lane_fault,
    "lane_fault_retx": suite_lane_fault_retx,
    "lane_fault_cancel": suite_lane_fault_cancel,
    "fault_zc192": suite_fault_zc192,
    "fault_array_failed": suite_fault_array_failed,
    "reject_wait": suite_reject_wait,
    "abort_reuse": suite_abort_reuse,
    "abort_cpl_full": suite_abort_cpl_full,
    "reject_held": suite_reject_held,
    "abort_held": suite_abort_held,
    "abort_twice": suite_abort_twice,
    "proto_race": suite_proto_race,
    "short_jobs": suite_short_jobs,
    "enable_reject": suite_enable_reject,
    "epoch_close": suite_epoch_close,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--suite", required=True,
                        help=f"one of {', '.join(sorted(SUITES))}, or a soak suite such as shortN")
    args = parser.parse_args()
    print(f"gen_la_cases: writing suite {args.suite}", flush=True)
    if args.suite in SUITES:
        cases = SUITES[args.suite]()
    elif re.fullmatch(r"(soak|wide|cancel|short)\d+", args.suite):
        # Soak suites of make test come from the soak generator, which imports this one
        import gen_soak_cases
        cases = gen_soak_cases.suite(args.suite, True)
    else:
        raise SystemExit(f"gen_la_cases: unknown suite {args.suite}")
    target = args.out / args.suite
    if target.exists():
        shutil.rmtree(target)
    for case in cases:
        case.write(target / case.name)
    return 0


if __name__ == "__main__":
    sys.exit(main())
