#!/usr/bin/env python3
# Top-level test cases from the reference model

import argparse
import math
import shutil
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from sxmodel import (  # noqa: E402
    Block,
    Config,
    Job,
    derive,
    harq,
    pack_descriptor,
    raterec,
    tables,
    transmit,
)
from sxmodel.block import (  # noqa: E402
    ERR_ARRAY_FAILED,
    OUTCOME_ARRAY_FAILED,
    Faults,
    active_rows,
)
from sxmodel.job import REJ_NONE, REJECT_NAMES, tbs_for, valid_tbs  # noqa: E402

import random_jobs  # noqa: E402

SEED = 5412

# Channel margins over the BPSK capacity limit of the job's code rate, in dB
MARGINS = {"mild": 4.0, "noisy": 2.5, "hard": 1.5, "fail": -1.0}


@dataclass
class Transport:
    bits: np.ndarray
    coded: np.ndarray


@dataclass
class Entry:
    job: Job
    packet: np.ndarray
    channel: str
    note: str


@dataclass
class Case:
    """One case directory: configuration, jobs, packets and faults."""

    name: str
    seed: int
    config: Config = field(default_factory=Config)
    faults: Faults = field(default_factory=Faults)
    entries: list = field(default_factory=list)
    transports: dict = field(default_factory=dict)
    checks: list = field(default_factory=list)
    points: dict = field(default_factory=dict)
    intake: set = field(default_factory=set)
    epochs: list = None

    def __post_init__(self):
        self.rng = np.random.default_rng(self.seed)

    # Jobs
    def add(
        self,
        tb,
        a,
        bg=2,
        rv=0,
        new_data=True,
        qm=2,
        nl=1,
        rate=0.5,
        extra=0,
        lbrm=False,
        tbs_lbrm=0,
        slot=0,
        max_iter=0,
        channel="mild",
        beats=0,
        g=None,
        llrs=None,
        note="",
    ):
        """Queue a decodable job. rate sets E near K' / rate unless g is given."""
        job = Job(
            tbs=a,
            bg=bg,
            rv=rv,
            new_data=new_data,
            lbrm=lbrm,
            tbs_lbrm=tbs_lbrm,
            qm=qm,
            nl=nl,
            slot=slot,
            max_iter=max_iter,
            tag=len(self.entries),
        )
        step = qm * nl
        sizing = derive(Job(tbs=a, bg=bg, g=step << 20, qm=qm, nl=nl, lbrm=lbrm, tbs_lbrm=tbs_lbrm))
        if g is None:
            per_block = max(1, math.ceil(sizing.k_prime / rate / step))
            g = (per_block * sizing.c + extra) * step
        job.g = g
        params = derive(job, self.config.offset, self.config.default_iter)
        if params.reject != REJ_NONE:
            raise ValueError(f"{self.name}: job {len(self.entries)} rejected ({REJECT_NAMES[params.reject]})")

        # Transport block, shared by the transmissions of one key
        if tb not in self.transports:
            bits = transmit.transport_block(a, self.rng)
            coded, _ = transmit.encode(bits, params)
            self.transports[tb] = Transport(bits, coded)
        transport = self.transports[tb]
        if llrs is None:
            f_bits = transmit.select(transport.coded, params, qm)
            llrs = self.channel_llrs(f_bits, params, channel)
        packet = transmit.packet(llrs, len(transmit.packet(llrs)) + beats, self.rng)
        self.entries.append(Entry(job, packet, channel, note))
        return len(self.entries) - 1

    def add_raw(self, job, note, beats=0):
        """Queue a job as given, with random LLRs (for rejected jobs)."""
        job.tag = len(self.entries)
        count = max(job.g, 1)
        llrs = self.rng.integers(-128, 128, count)
        packet = transmit.packet(llrs, len(transmit.packet(llrs)) + beats, self.rng)
        self.entries.append(Entry(job, packet, "random", note))
        return len(self.entries) - 1

    def channel_llrs(self, f_bits, params, channel):
        if channel == "clean":
            return transmit.noiseless_llrs(f_bits, 24)
        if channel == "random":
            return self.rng.integers(-128, 128, len(f_bits))
        rate = min(params.k_prime / min(params.e), 0.95)
        limit = 10 * math.log10((2 ** (2 * rate) - 1) / 2)
        return transmit.awgn_llrs(f_bits, limit + MARGINS[channel], self.rng)

    # Faults on both halves by default, so the outcome does not depend on which half a slot writes
    def fault(self, kind, slot, cb, burst, halves=(0, 1)):
        layout = self.config.layout()
        for half in halves:
            address = layout.address(slot, half, cb, burst * harq.BURST_BYTES)
            getattr(self.faults, kind).add(address)

    def expect(self, index, description, predicate):
        self.checks.append((index, description, predicate))

    def point(self, index, name):
        """Name job index as a measured point of the iteration-time target."""
        self.points[index] = name

    # Output
    def run(self):
        block = Block(self.config, self.faults)
        jobs = [entry.job for entry in self.entries]
        packets = [entry.packet for entry in self.entries]
        return block.run(jobs, packets, self.epochs)

    def write(self, directory, quiet=False):
        # A write fault meets later jobs of its slot in the same epoch only
        # where the case gives the epochs, because the model needs the grouping
        if self.faults.write and self.config.epoch_jobs != 1 and self.epochs is None:
            raise RuntimeError(f"{self.name}: write faults need EPOCH_JOBS 1 or given epochs")
        results = self.run()
        for result in results:
            if result.unspecified:
                raise RuntimeError(f"{self.name}: job {result.index} {result.unspecified}")
        for index, description, predicate in self.checks:
            if not predicate(results[index]):
                raise RuntimeError(f"{self.name}: job {index} does not {description}")
        directory.mkdir(parents=True, exist_ok=True)

        lines = [f"{address:03x} {data:08x}" for address, data in self.config.register_writes()]
        (directory / "config.txt").write_text("\n".join(lines) + "\n")

        write_jobs(directory, self.entries)

        expected = []
        for result in results:
            expected += [f"{last} {value:064x}" for last, value in result.packet()]
        (directory / "expected.hex").write_text("\n".join(expected) + "\n")

        fault_lines = self.faults.lines()
        if fault_lines:
            (directory / "faults.txt").write_text("\n".join(fault_lines) + "\n")

        meta = []
        for entry, result in zip(self.entries, results):
            meta.append(describe(entry, result))
            if result.decoded:
                meta.append(f"job {result.index} circulants {result.circulants}")
                meta.append(f"job {result.index} iterations {sum(result.iterations)}")
                meta.append(f"job {result.index} passes {result.read_only_passes}")
                for r in range(result.params.c):
                    meta.append(f"job {result.index} cb {r} circulants {result.cb_circulants(r)}")
            if result.index in self.points:
                meta.append(f"job {result.index} point {self.points[result.index]}")
            if result.index in self.intake:
                meta.append(f"job {result.index} intake 1")
        (directory / "meta.txt").write_text("\n".join(meta) + "\n")
        if not quiet:
            decoded = [r for r in results if r.decoded]
            several = sum(r.max_iterations >= 4 for r in decoded)
            failing = sum(r.failed > 0 for r in decoded)
            print(
                f"gen_cases: {directory.parent.name}/{self.name}: {len(results)} jobs, "
                f"{len(expected)} result beats, {several} with 4 or more iterations, "
                f"{failing} with a failing code block",
                flush=True,
            )
        return results


def write_jobs(directory, entries):
    """Write the descriptors and the LLR packets of ENTRIES."""
    jobs = [" ".join(f"{w:08x}" for w in pack_descriptor(entry.job)) for entry in entries]
    (directory / "jobs.txt").write_text("\n".join(jobs) + "\n")
    llr_lines = []
    for entry in entries:
        for number, beat in enumerate(entry.packet):
            data = bytes(int(v) & 0xFF for v in beat[::-1]).hex()
            llr_lines.append(f"{int(number == len(entry.packet) - 1)} {data}")
    (directory / "llr.hex").write_text("\n".join(llr_lines) + "\n")


def describe(entry, result):
    job = entry.job
    words = [f"job {result.index}: tag {job.tag} handle {result.handle}"]
    words.append(f"BG{job.bg} A {job.tbs} G {job.g} Qm {job.qm} Nl {job.nl} rv{job.rv}")
    words.append("new data" if job.new_data else "retransmission")
    words.append(f"slot {job.slot}")
    words.append(f"LBRM TBS {job.tbs_lbrm}" if job.lbrm else "LBRM off")
    words.append(f"max iterations {job.max_iter or 'default'}")
    words.append(f"channel {entry.channel}")
    params = result.params
    if result.decoded:
        words.append(
            f"| C {params.c} K' {params.k_prime} Zc {params.zc} F {params.f} Ncb {params.ncb} "
            f"Ncb' {params.ncb_eff} k0 {params.k0} E {min(params.e)}..{max(params.e)}"
        )
        sets = []
        for rows in result.active_rows:
            text = row_ranges(np.nonzero(rows)[0])
            if text not in sets:
                sets.append(text)
        words.append(f"rows {' / '.join(sets)}")
        words.append(f"| CB ok {sum(result.cb_ok)}/{params.c} TB ok {int(result.tb_ok)}")
        words.append(f"iterations {','.join(str(i) for i in result.iterations)}")
    else:
        words.append(f"| rejected {REJECT_NAMES[result.reject]}")
    if result.errors:
        flags = ["short", "long", "sb read", "sb write", "array failed"]
        words.append("errors " + ",".join(f for bit, f in enumerate(flags) if result.errors >> bit & 1))
    if entry.note:
        words.append(f"| {entry.note}")
    return " ".join(words)


def row_ranges(rows):
    runs = []
    for row in rows:
        if runs and row == runs[-1][1] + 1:
            runs[-1][1] = row
        else:
            runs.append([row, row])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in runs)


def lbrm_tbs(a, bg, ncb):
    """TBS_LBRM giving Ncb close to ncb for a transport block of size a."""
    c = derive(Job(tbs=a, bg=bg, g=1 << 20)).c
    return math.ceil(ncb * 2 * c / 3)


# Suites
def suite_smoke():
    cases = []
    for zc in (36, 384):
        case = Case(f"bg2_zc{zc}", SEED + zc)
        a = tbs_for(2, zc, 1, "many" if zc < 64 else "some")
        case.add("a", a, rate=0.5, slot=0, channel="clean", note="noiseless")
        case.add("b", a, rate=0.5, slot=1, channel="mild")
        case.add("c", a, qm=4, rate=0.5, slot=2, channel="noisy", note="several iterations")
        case.add("d", a, rate=0.5, slot=3, channel="clean", max_iter=2)
        cases.append(case)
    return cases


def graph_suite(bg):
    """The cases shared by the bg1 and bg2 suites, on one base graph."""
    tag = f"bg{bg}"
    cases = []
    many = "some" if bg == 1 else "many"

    # Every lifting-size set, odd sizes included
    case = Case("lifting_sets", SEED + 10 * bg)
    sizes = [2, 3, 5, 7, 9, 11, 13, 15, 16, 24, 40, 56, 72, 88, 104, 120, 144, 240, 352, 384]
    if bg == 2:
        sizes = [z for z in sizes if z != 2] + [4]
    channels = ["mild", "clean", "hard", "mild", "fail"]
    for number, zc in enumerate(sizes):
        fillers = "none" if zc == 384 and bg == 1 else (many if zc < 72 else "some")
        try:
            a = tbs_for(bg, zc, 1, fillers)
        except ValueError:
            a = tbs_for(bg, zc, 1, "many")
        qm = [1, 2, 4, 6, 8][number % 5]
        case.add(number, a, bg=bg, qm=qm, rate=[0.4, 0.6, 0.8][number % 3], slot=number,
                 channel=channels[number % len(channels)], note=f"set {tables.set_index(zc)}")
    cases.append(case)

    # All rv on one slot, then on two slots interleaved
    case = Case("rv_combining", SEED + 20 * bg)
    a1 = tbs_for(bg, 384, 2 if bg == 1 else 3, "some" if bg == 2 else "many")
    a2 = tbs_for(bg, 36, 1, many)
    case.add("x", a1, bg=bg, rv=0, rate=0.9, slot=10, channel="fail", note="fails alone")
    for rv in (2, 3, 1):
        case.add("x", a1, bg=bg, rv=rv, new_data=False, rate=0.9, slot=10, channel="fail",
                 note="combines")
    case.add("y", a2, bg=bg, rv=0, rate=0.8, slot=11, channel="fail")
    case.add("z", a2, bg=bg, rv=0, rate=0.8, slot=12, channel="fail")
    case.add("y", a2, bg=bg, rv=2, new_data=False, qm=4, rate=0.8, slot=11, channel="hard")
    case.add("z", a2, bg=bg, rv=3, new_data=False, qm=6, nl=2, rate=0.8, slot=12, channel="hard")
    case.add("y", a2, bg=bg, rv=1, new_data=False, rate=1.2, slot=11, channel="mild")
    case.add("w", a2, bg=bg, rv=0, rate=0.5, slot=11, channel="clean",
             note="new data overwrites slot 11")
    case.add("w", a2, bg=bg, rv=3, new_data=False, rate=2.0, slot=11, channel="fail")
    cases.append(case)

    # Limited buffer and rv3 wrapping
    case = Case("limited_buffer", SEED + 30 * bg)
    a = tbs_for(bg, 104 if bg == 1 else 36, 1, "many")
    base = derive(Job(tbs=a, bg=bg, g=1 << 20))
    inside = lbrm_tbs(a, bg, (base.filler_start + base.filler_end) // 2)
    case.add("f", a, bg=bg, lbrm=True, tbs_lbrm=inside, rate=0.4, slot=20, channel="mild",
             note="Ncb inside the filler range")
    case.add("f", a, bg=bg, rv=3, new_data=False, lbrm=True, tbs_lbrm=inside, rate=0.4, slot=20,
             channel="mild", note="rv3 wraps at the truncated Ncb")
    case.add("f", a, bg=bg, rv=2, new_data=False, lbrm=True, tbs_lbrm=inside, rate=0.25, slot=20,
             channel="hard", note="repetition past Ncb'")
    after = lbrm_tbs(a, bg, base.filler_end + base.zc + 5)
    case.add("g", a, bg=bg, lbrm=True, tbs_lbrm=after, rate=0.5, slot=21, channel="hard",
             note="Ncb mod Zc small")
    case.add("g", a, bg=bg, rv=3, new_data=False, lbrm=True, tbs_lbrm=after, rate=0.5, slot=21,
             channel="mild")
    big = tbs_for(bg, 384, 2, "some" if bg == 2 else "many")
    case.add("h", big, bg=bg, lbrm=True, tbs_lbrm=2 * big, rate=0.6, slot=22, qm=6,
             channel="mild", note="LBRM on, Ncb below N")
    case.add("h", big, bg=bg, rv=3, new_data=False, lbrm=True, tbs_lbrm=2 * big, rate=0.3,
             slot=22, qm=6, channel="hard", note="rv3 close to Ncb")
    case.add("i", big, bg=bg, rv=3, rate=0.7, slot=23, channel="mild", note="rv3 new data, LBRM off")
    case.add("i", big, bg=bg, rv=0, new_data=False, rate=0.7, slot=23, channel="mild")
    cases.append(case)

    # Every Qm with one to four layers, unequal E
    case = Case("modulation_layers", SEED + 40 * bg)
    a = tbs_for(bg, 208 if bg == 2 else 96, 1, "some")
    b = tbs_for(bg, 384, 3 if bg == 2 else 2, "some" if bg == 2 else "many")
    for number, (qm, nl) in enumerate([(q, n) for q in (1, 2, 4, 6, 8) for n in (1, 2, 3, 4)]):
        size = b if number % 4 == 3 else a
        case.add(number, size, bg=bg, qm=qm, nl=nl, rate=0.55, extra=1 if size == b else 0,
                 slot=30 + number, channel=["mild", "hard"][number % 2],
                 note="unequal E" if size == b else "")
    cases.append(case)

    # Back-to-back jobs changing every setting
    case = Case("back_to_back", SEED + 50 * bg)
    sizes = [tbs_for(bg, z, 1, many if z < 72 else "some") for z in (5, 384, 15, 52, 2 if bg == 1 else 3)]
    sizes.append(tbs_for(bg, 384, 2, "some" if bg == 2 else "many"))
    settings = [
        dict(qm=8, nl=4, rv=0, rate=0.7, channel="mild", max_iter=3),
        dict(qm=1, nl=1, rv=0, rate=0.3, channel="hard", max_iter=12),
        dict(qm=4, nl=2, rv=0, rate=0.5, channel="clean", max_iter=1),
        dict(qm=6, nl=3, rv=0, rate=0.85, channel="fail", max_iter=0),
        dict(qm=2, nl=1, rv=0, rate=0.4, channel="mild", max_iter=5),
        dict(qm=2, nl=2, rv=0, rate=0.6, channel="hard", max_iter=8),
    ]
    for number, (size, extra) in enumerate(zip(sizes, settings)):
        case.add(number, size, bg=bg, slot=40 + number, extra=number % 2, **extra)
    for number, (size, extra) in enumerate(zip(sizes, settings[::-1])):
        extra = dict(extra, rv=1 + number % 3)
        full = derive(Job(tbs=size, bg=bg, g=1 << 20))
        case.add(number, size, bg=bg, slot=40 + number, new_data=False, lbrm=number % 2 == 1,
                 tbs_lbrm=2 * full.n * full.c, note="LBRM on with Ncb = N" if number % 2 else "",
                 **extra)
    cases.append(case)

    # Short and long packets
    case = Case("packet_length", SEED + 60 * bg)
    a = tbs_for(bg, 36, 1, many)
    b = tbs_for(bg, 384, 1, "some" if bg == 2 else "none")
    case.add(0, a, bg=bg, rate=0.4, slot=50, channel="clean")
    case.add(1, a, bg=bg, rate=0.4, slot=51, channel="mild", beats=-1, note="one beat short")
    case.add(2, b, bg=bg, rate=0.5, slot=52, channel="mild", beats=3, note="three beats long")
    case.add(3, b, bg=bg, rate=0.5, slot=53, channel="clean", beats=-40, note="forty beats short")
    case.add(4, a, bg=bg, rate=0.4, slot=54, channel="clean", beats=1, note="one beat long")
    case.add(5, a, bg=bg, rate=0.4, slot=55, channel="mild")
    case.expect(1, "report a short packet", lambda r: r.errors & 1)
    case.expect(2, "report a long packet", lambda r: r.errors & 2)
    cases.append(case)

    # Rejected jobs between good ones
    case = Case("rejected", SEED + 70 * bg)
    case.config = Config(default_iter=0)
    good = tbs_for(bg, 36, 1, many)
    case.add(0, good, bg=bg, rate=0.5, slot=60, max_iter=6, channel="mild")
    split = 20000 if bg == 1 else 8000
    uneven = next(a for a in range(split, split + 400) if valid_tbs(a, bg) != a)
    rejects = [
        (Job(tbs=0, bg=bg, g=640, qm=2, nl=1, max_iter=4), "TBS_RANGE, A zero"),
        (Job(tbs=0x1FFFFF, bg=bg, g=6400, qm=2, nl=1, max_iter=4), "TBS_RANGE, C over 152"),
        (Job(tbs=good, bg=bg, g=600, qm=3, nl=1, max_iter=4), "QM"),
        (Job(tbs=good, bg=bg, g=600, qm=2, nl=0, max_iter=4), "NL zero"),
        (Job(tbs=good, bg=bg, g=600, qm=2, nl=5, max_iter=4), "NL five"),
        (Job(tbs=good, bg=bg, g=602, qm=4, nl=1, max_iter=4), "G_MULTIPLE"),
        (Job(tbs=split * 3, bg=bg, g=8, qm=2, nl=2, max_iter=4), "G_SHORT"),
        (Job(tbs=uneven, bg=bg, g=40000, qm=2, nl=1, max_iter=4), "CB_DIVISIBLE"),
        (Job(tbs=good, bg=bg, g=600, qm=2, nl=1, lbrm=True, tbs_lbrm=0, max_iter=4), "LBRM_ZERO"),
        (Job(tbs=valid_tbs(split * 2, bg), bg=bg, g=40000, qm=2, nl=1, lbrm=True, tbs_lbrm=1, max_iter=4),
         "NCB_SHORT"),
        (Job(tbs=good, bg=bg, g=600, qm=2, nl=1, max_iter=0), "MAX_ITER with DEFAULT_ITER zero"),
    ]
    for number, (job, note) in enumerate(rejects):
        job.slot = 61 + number
        index = case.add_raw(job, note)
        expected = note.split(",")[0].split(" ")[0]
        case.expect(index, f"reject with {expected}",
                    lambda r, name=expected: REJECT_NAMES[r.reject] == name)
        if number % 3 == 2:
            case.add(number, good, bg=bg, rate=0.6, slot=60, max_iter=4, channel="hard")
    cases.append(case)

    # Intake and recovery corners from the design review
    case = Case("dr1_runs", SEED + 80 * bg)
    if bg == 1:
        case.add("dr1", 16136, bg=1, rate=0.5, slot=70, channel="mild",
                 note="fillers [7336, 7680), a run crosses the filler start")
        case.add("z2", tbs_for(1, 2, 1, "some"), bg=1, rate=0.3, slot=71, channel="hard", note="Zc 2")
        case.add("z2", tbs_for(1, 2, 1, "some"), bg=1, rv=3, new_data=False, rate=0.3, slot=71,
                 channel="mild", note="Zc 2 rv3")
    else:
        a = tbs_for(2, 384, 2, "some")
        case.add("run", a, bg=2, rate=0.5, qm=2, slot=70, channel="mild",
                 note="a run crosses the filler start")
    a = tbs_for(bg, 72, 1, "many" if bg == 2 else "some")
    base = derive(Job(tbs=a, bg=bg, g=1 << 20))
    ncb = (base.n // base.zc - 7) * base.zc + 40
    case.add("wrap", a, bg=bg, lbrm=True, tbs_lbrm=lbrm_tbs(a, bg, ncb), rate=0.25, rv=2,
             slot=72, channel="mild", note="wrap at a truncated Ncb with Ncb mod Zc below 64")
    a36 = tbs_for(bg, 36, 1, many)
    case.add("z36", a36, bg=bg, rate=0.5, slot=73, channel="hard", note="Zc 36")
    twice = derive(Job(tbs=a36, bg=bg, g=1 << 20))
    case.add("twice", a36, bg=bg, qm=2, g=2 * twice.ncb_eff, slot=74, channel="fail",
             note="E = 2 Ncb' with Qm 2")
    cases.append(case)

    # Base-graph switches back to back
    if bg == 1:
        case = Case("graph_switch", SEED + 90)
        for number in range(8):
            graph = 1 + number % 2
            zc = [2, 3, 384, 36, 7, 384, 104, 5][number]
            fillers = "some" if graph == 1 else "many"
            if zc >= 104:
                fillers = "some"
            size = tbs_for(graph, zc, 1, fillers)
            case.add(number, size, bg=graph, rate=0.5, qm=[2, 4][number % 2], slot=80 + number,
                     channel=["mild", "hard"][number // 2 % 2])
        cases.append(case)
    return cases


def suite_bg2():
    return graph_suite(2)


def suite_bg1():
    return graph_suite(1)


def write_error_new_data(case, size, slot):
    """New data with a write error on a slot holding an older block, then its retransmission."""
    case.fault("write", slot=slot, cb=0, burst=8)
    case.add("old", size, rv=0, rate=0.9, slot=slot, channel="mild",
             note="older block, bursts 0 to 3")
    case.add("new", size, rv=0, rate=0.4, slot=slot, channel="mild", note="new data, burst 8 fails")
    case.add("new", size, rv=2, new_data=False, g=16000, slot=slot, channel="mild",
             note="finds the slot empty and decodes its own LLRs")
    case.expect(1, "see a write error", lambda r: r.errors == 8)
    case.expect(2, "decode alone", lambda r: r.read_half is None and r.errors == 0)


def suite_harq_errors():
    cases = []
    a = tbs_for(2, 384, 3, "some")

    # Read error in mid-job, repeated on every later read
    case = Case("read_error_repeat", SEED + 100)
    case.config = Config(epoch_jobs=1, sb_base=0x0100000000)
    case.fault("read", slot=7, cb=1, burst=4)
    case.add("t", a, rv=0, rate=0.5, slot=7, channel="mild")
    case.add("u", a, rv=0, rate=0.5, slot=8, channel="mild", note="other slot")
    case.add("t", a, rv=2, new_data=False, rate=0.5, slot=7, channel="hard",
             note="burst 4 of code block 1 reads as erasures")
    case.add("u", a, rv=2, new_data=False, rate=0.5, slot=8, channel="mild", note="other slot")
    case.add("t", a, rv=3, new_data=False, rate=0.5, slot=7, channel="hard", note="the error repeats")
    case.expect(0, "see no error", lambda r: r.errors == 0)
    case.expect(2, "see a read error", lambda r: r.errors == 4)
    case.expect(4, "see a read error again", lambda r: r.errors == 4)
    case.expect(3, "see no error", lambda r: r.errors == 0)
    cases.append(case)

    # Write error on a retransmission keeps the older half
    case = Case("write_error_retransmission", SEED + 110)
    case.config = Config(epoch_jobs=1)
    b = tbs_for(2, 384, 1, "some")
    case.fault("write", slot=4, cb=0, burst=12)
    case.add("p", b, rv=0, rate=0.9, slot=4, channel="hard", note="covers bursts 0 to 3")
    case.add("p", b, rv=2, new_data=False, rate=0.5, slot=4, channel="hard",
             note="writes burst 12, which fails")
    case.add("p", b, rv=1, new_data=False, rate=0.9, slot=4, channel="hard",
             note="combines with the first job only")
    case.add("q", b, rv=0, rate=0.5, slot=5, channel="mild", note="other slot")
    case.expect(1, "see a write error", lambda r: r.errors == 8)
    case.expect(2, "read the first job's half", lambda r: r.read_half is not None and r.errors == 0)
    cases.append(case)

    # Write error on new data empties the slot
    case = Case("write_error_new_data", SEED + 120)
    case.config = Config(epoch_jobs=1)
    write_error_new_data(case, b, slot=9)
    case.add("new2", b, rv=0, rate=0.9, slot=9, channel="mild", note="new data after the error")
    cases.append(case)

    # A retransmission reads in place a pending half with a write error. The
    # filler job on another slot closes the first epoch, so the second job
    # waits for its commit and opens the epoch it shares with the third.
    # The rv3 job also writes the failed burst, so its write error has two
    # causes, and only its decode from its own LLRs tells the rule apart.
    h = valid_tbs(3000, 2)
    for name, seed, renew in (("write_error_in_place_retx", SEED + 140, False),
                              ("write_error_in_place_new_data", SEED + 150, True)):
        case = Case(name, seed)
        case.config = Config(epoch_jobs=2)
        case.epochs = [0, 0, 1, 1, 2]
        # Fault only the second half in the variant, which the first job never writes
        if renew:
            case.fault("write", slot=11, cb=0, burst=2, halves=(1,))
        else:
            case.fault("write", slot=11, cb=0, burst=13)
        case.add("s", h, rv=0, g=7000, slot=11, channel="mild", note="bursts 0 to 7")
        case.add("f", b, rv=0, rate=0.5, slot=12, channel="mild", note="filler on another slot")
        if renew:
            case.add("t", h, rv=0, g=7000, slot=11, channel="hard",
                     note="new data, burst 2 fails")
        else:
            case.add("s", h, rv=2, new_data=False, g=7000, slot=11, channel="hard",
                     note="burst 13 fails")
        key = "t" if renew else "s"
        case.add(key, h, rv=3, new_data=False, g=7000, slot=11, channel="hard",
                 note="reads the pending half in place, which saw a write error")
        case.add(key, h, rv=1, new_data=False, g=7000, slot=11, channel="mild",
                 note="after the commit that empties the slot" if renew
                 else "after the commit that keeps the slot from flipping")
        case.expect(2, "see a write error", lambda r: r.errors == 8)
        case.expect(3, "read nothing, decode alone and see a write error",
                    lambda r: r.poisoned and r.read_half is None and r.errors == 8)
        if renew:
            case.expect(4, "find the slot empty", lambda r: r.read_half is None and r.errors == 0)
        else:
            case.expect(4, "read the first job's half",
                        lambda r: r.read_half == 0 and r.write_half == 1 and r.errors == 0)
        cases.append(case)

    # HARQ mismatch
    case = Case("harq_mismatch", SEED + 130)
    case.config = Config(epoch_jobs=2)
    c = tbs_for(2, 104, 1, "some")
    d = tbs_for(2, 120, 1, "some")
    case.add("m", c, rv=0, rate=0.8, slot=2, channel="hard")
    case.add("d", d, rv=2, new_data=False, rate=0.5, slot=2, channel="mild", note="other Zc")
    case.add("m", c, rv=2, new_data=False, rate=0.8, slot=2, channel="mild", note="matches")
    case.add("m3", a, rv=1, new_data=False, rate=0.8, slot=2, channel="mild", note="other C")
    case.add("m1", tbs_for(1, 104, 1, "some"), bg=1, rv=3, new_data=False, rate=0.8, slot=2,
             channel="mild", note="other base graph")
    case.add("e", c, rv=1, new_data=False, rate=0.4, slot=3, channel="mild",
             note="retransmission on an empty slot")
    for index in (1, 3, 4):
        case.expect(index, "mismatch", lambda r: r.reject == 7)
    case.expect(2, "combine", lambda r: r.read_half is not None)
    case.expect(5, "decode alone", lambda r: r.read_half is None and r.decoded)
    cases.append(case)
    return cases


def suite_review():
    cases = []

    # Active rows with gaps at Zc 384, no fillers
    case = Case("active_row_gaps", SEED + 200)
    case.add("a", 8424, bg=1, rv=3, qm=2, g=14000, slot=0, channel="mild",
             note="rows 0-6 and 36-45 active")
    expected_rows = list(range(0, 7)) + list(range(36, 46))
    case.expect(0, "activate rows 0-6 and 36-45",
                lambda r: list(np.nonzero(r.active_rows[0])[0]) == expected_rows and r.params.f == 0)
    cases.append(case)

    # A codeword reached only in the last allowed iteration
    case = Case("last_iteration", SEED + 210)
    a = tbs_for(2, 36, 1, "many")
    case.add("c1", a, rate=0.5, slot=1, max_iter=1, channel="clean",
             note="noise free, one iteration, the read-only pass passes")
    case.expect(0, "pass in one iteration", lambda r: r.cb_ok == [True] and r.iterations == [1])
    llrs, last, transport = last_iteration_llrs(a, 0.6, SEED + 211)
    case.transports["c2"] = transport
    case.add("c2", a, rate=0.6, slot=2, max_iter=last, channel="hard", llrs=llrs,
             note=f"noisy, a codeword only in iteration {last}")
    case.expect(1, "pass in its last iteration",
                lambda r, last=last: r.cb_ok == [True] and r.iterations == [last])
    cases.append(case)

    # New data with a write error, then rv2 on a slot holding an older block
    case = Case("write_error_then_rv2", SEED + 220)
    case.config = Config(epoch_jobs=1)
    b = tbs_for(2, 384, 1, "some")
    write_error_new_data(case, b, slot=6)
    case.expect(2, "pass", lambda r: r.tb_ok and all(r.cb_ok))
    cases.append(case)
    return cases


def last_iteration_llrs(a, rate, seed, bg=2):
    """Noisy LLRs of a block that is a codeword only after iteration t (t >= 3).

    Unlimited, such a block stops after iteration t + 1, the first with no
    change. With t allowed it must pass through the read-only pass, and
    with t - 1 allowed it must fail.
    """
    scratch = Case("search", seed)
    for attempt in range(200):
        scratch.entries.clear()
        scratch.add("s", a, bg=bg, rate=rate, slot=0, max_iter=30, channel="hard")
        entry = scratch.entries[0]
        free = scratch.run()[0]
        if not free.cb_ok[0] or free.iterations[0] < 4:
            continue
        last = free.iterations[0] - 1
        outcomes = []
        for limit in (last, last - 1):
            entry.job.max_iter = limit
            outcomes.append(scratch.run()[0])
        if outcomes[0].cb_ok == [True] and outcomes[0].iterations == [last] and not outcomes[1].cb_ok[0]:
            count = entry.job.g
            return entry.packet.ravel()[:count].copy(), last, scratch.transports["s"]
    raise RuntimeError("no block found that passes only in its last iteration")


def split_rows_g(a, bg, qm, nl, rate, rv=0):
    """G near rate whose two E values activate different rows in rv's walk."""
    step = qm * nl
    base = derive(Job(tbs=a, bg=bg, g=step << 20, qm=qm, nl=nl, rv=rv))
    centre = round(base.k_prime * base.c / rate / step)
    columns = tables.CODEWORD_COLUMNS[bg]
    for distance in range(0, 4 * centre):
        for q in (centre - distance, centre + distance):
            if q < base.c or q % base.c == 0:
                continue
            params = derive(Job(tbs=a, bg=bg, g=q * step, qm=qm, nl=nl, rv=rv))
            rows = [active_rows(raterec.covered_columns(params, e, columns), bg) for e in (min(params.e), max(params.e))]
            if (rows[0] != rows[1]).any():
                return q * step
    raise ValueError(f"no G for BG{bg} A {a} near rate {rate} with split rows")


def rows_differ(result):
    return len({tuple(rows) for rows in result.active_rows}) > 1


def suite_coverage():
    """Unequal E whose two values reach different parity columns."""
    cases = []
    for bg in (1, 2):
        case = Case(f"unequal_e_bg{bg}", SEED + 300 + bg)
        a = tbs_for(bg, 384, 3 if bg == 2 else 2, "some")
        settings = [
            dict(qm=8, nl=4, rate=0.9, rv=0, new_data=True, slot=1, channel="mild"),
            dict(qm=8, nl=4, rate=0.45, rv=2, new_data=False, slot=1, channel="hard"),
            dict(qm=6, nl=4, rate=0.75, rv=0, new_data=True, slot=2, channel="mild"),
            dict(qm=6, nl=4, rate=0.9, rv=3, new_data=False, slot=2, channel="hard"),
            dict(qm=8, nl=2, rate=0.6, rv=1, new_data=True, slot=3, channel="clean"),
        ]
        for number, extra in enumerate(settings):
            g = split_rows_g(a, bg, extra["qm"], extra["nl"], extra.pop("rate"), extra["rv"])
            key = {1: "s1", 2: "s2", 3: "s3"}[extra["slot"]]
            case.add(key, a, bg=bg, g=g, note="E values reach different parity columns", **extra)
        case.expect(0, "give its code blocks different active rows", rows_differ)
        case.expect(2, "give its code blocks different active rows", rows_differ)
        case.expect(4, "give its code blocks different active rows", rows_differ)
        if bg == 2:
            small = tbs_for(2, 208, 2, "some")
            g = split_rows_g(small, 2, 4, 3, 0.8)
            case.add("s4", small, bg=2, g=g, qm=4, nl=3, slot=4, channel="mild", note="Zc 208")
            case.expect(5, "give its code blocks different active rows", rows_differ)
        cases.append(case)
    return cases


def suite_limits():
    """Iteration limits: one iteration on a clean block, a pass in the last one."""
    cases = []
    for bg in (1, 2):
        case = Case(f"bg{bg}", SEED + 400 + bg)
        a = tbs_for(bg, 36 if bg == 2 else 24, 1, "many" if bg == 2 else "some")
        case.add("c1", a, bg=bg, rate=0.5, slot=1, max_iter=1, channel="clean",
                 note="noise free with one iteration allowed")
        case.expect(0, "pass in one iteration", lambda r: r.cb_ok == [True] and r.iterations == [1])
        llrs, last, transport = last_iteration_llrs(a, 0.6, SEED + 410 + bg, bg)
        case.transports["c2"] = transport
        case.add("c2", a, bg=bg, rate=0.6, slot=2, max_iter=last, channel="hard", llrs=llrs,
                 note=f"a codeword only in iteration {last}, the last allowed")
        case.expect(1, "pass in its last iteration",
                    lambda r, last=last: r.cb_ok == [True] and r.iterations == [last])
        case.add("c2", a, bg=bg, rate=0.6, slot=3, max_iter=last - 1, channel="hard", llrs=llrs,
                 note=f"the same block with {last - 1} iterations allowed")
        case.expect(2, "fail one iteration short", lambda r: r.cb_ok == [False])
        cases.append(case)
    return cases


ITERATION_RATES = {"1-3": 1 / 3, "1-2": 1 / 2, "2-3": 2 / 3, "0.9": 0.9}


def suite_iteration():
    """The iteration-time grid, one code block per point, plus retransmissions."""
    cases = []
    for bg in (1, 2):
        case = Case(f"bg{bg}", SEED + 500 + bg)
        slot = 0
        for zc in (384, 208, 36):
            a = tbs_for(bg, zc, 1, "many" if bg == 2 and zc < 64 else "some")
            for label, rate in ITERATION_RATES.items():
                index = case.add((zc, label), a, bg=bg, rate=rate, slot=slot, max_iter=5,
                                 channel="fail", note="iteration-time point")
                case.point(index, f"bg{bg}_zc{zc}_rate{label}")
                slot += 1
            if zc == 208:
                continue
            for rv in (1, 2, 3):
                key = (zc, "rv", rv)
                case.add(key, a, bg=bg, rv=0, rate=0.9, slot=slot, max_iter=2, channel="fail")
                index = case.add(key, a, bg=bg, rv=rv, new_data=False, rate=0.9, slot=slot,
                                 max_iter=5, channel="fail", note=f"rv{rv} after rv0, rows with gaps")
                case.point(index, f"bg{bg}_zc{zc}_rv{rv}")
                slot += 1
        cases.append(case)
    return cases


def suite_intake():
    """Long streams of low-rate, noise-free code blocks for the intake rate.

    Every job has E = 2 Ncb', so the decoder is never the bottleneck, also not
    for the first transmissions whose code blocks are still in the pipeline
    when the timed retransmissions start. A retransmission in a later epoch
    waits for the commit of the earlier one, so all jobs of the retransmission
    case share one epoch.
    """
    cases = []
    jobs = 6
    a = tbs_for(2, 384, 4, "some")
    full = derive(Job(tbs=a, bg=2, g=1 << 20))
    g = 2 * full.ncb_eff * full.c
    case = Case("new_data", SEED + 600)
    for number in range(jobs):
        index = case.add(number, a, bg=2, g=g, slot=number, max_iter=4, channel="clean",
                         note="E = 2 Ncb', noise free")
        case.intake.add(index)
    cases.append(case)
    case = Case("retransmission", SEED + 610)
    case.config = Config(epoch_jobs=2 * jobs)
    for number in range(jobs):
        case.add(number, a, bg=2, g=g, slot=number, max_iter=4, channel="clean")
    for number in range(jobs):
        index = case.add(number, a, bg=2, rv=2, new_data=False, g=g, slot=number, max_iter=4,
                         channel="clean", note="E = 2 Ncb', noise free, combines")
        case.intake.add(index)
    cases.append(case)
    return cases


def suite_intake_boundary():
    """Short BG1 jobs back to back for the intake rate at job boundaries.

    Six new-data jobs of one code block at Zc 384 with E = 2 Ncb' and one
    iteration, so the decoder never sets the pace and a job boundary falls
    every 792 beats.
    """
    a = 8424
    full = derive(Job(tbs=a, bg=1, g=1 << 20))
    if (full.c, full.zc) != (1, 384):
        raise RuntimeError(f"intake_boundary: A {a} gives C {full.c} and Zc {full.zc}")
    g = 2 * full.ncb_eff
    case = Case("new_data", SEED + 620)
    for number in range(6):
        index = case.add(number, a, bg=1, g=g, slot=number, max_iter=1, channel="clean",
                         note="one code block, E = 2 Ncb', noise free")
        case.intake.add(index)
    return [case]


def suite_abort():
    """All 32 handles in use at an abort, behind a retransmission with a long packet.

    Job 0 decodes alone in epoch 0 (the run closes the epoch after it) and job
    1, its retransmission, waits at the head of the queue for epoch 0, so jobs
    1 to 31 are queued when a lane fault aborts epoch 0 and come back
    cancelled. Job 1's packet of 3,000 beats is still drained when the MAC
    resubmits jobs 0 to 31 into the same handles.
    """
    case = Case("cancel_reuse", SEED + 950)
    case.config = Config(epoch_jobs=8)
    a = tbs_for(2, 384, 1, "some")
    case.add("x", a, rv=0, rate=0.3, slot=0, channel="hard", note="decodes in epoch 0")
    case.add("x", a, rv=2, new_data=False, g=3000 * 64, slot=0, channel="fail",
             note="waits for epoch 0, long packet")
    short = tbs_for(2, 36, 1, "many")
    for number in range(2, 32):
        case.add(number, short, rv=0, rate=0.5, slot=number, channel=["clean", "mild"][number % 2])
    return [case]


def suite_reject_held():
    """Rejected jobs whose packets stream in while the result side is held.

    A decoded job comes first, then 12 jobs rejected for QM with packets of
    one beat, so that their results fill whatever the block buffers on its
    output, then a job rejected for QM with a packet of 1,500 beats and a
    decoded job behind it. The run holds the result side from the first push
    until the long packet has been taken whole.
    """
    case = Case("long_packet", SEED + 960)
    a = tbs_for(2, 36, 1, "many")
    case.add("a", a, rate=0.5, qm=2, slot=1, channel="mild", max_iter=4,
             note="decoded ahead of the rejected jobs")
    for number in range(12):
        index = case.add_raw(Job(tbs=a, bg=2, g=64, qm=3, nl=1, slot=2 + number, max_iter=4),
                             "QM, a packet of one beat")
        case.expect(index, "reject with QM", lambda r: r.reject == 1)
    index = case.add_raw(Job(tbs=a, bg=2, g=96000, qm=3, nl=1, slot=14, max_iter=4),
                         "QM, a packet of 1,500 beats")
    case.expect(index, "reject with QM", lambda r: r.reject == 1)
    case.add("b", a, rate=0.5, qm=2, slot=15, channel="mild", max_iter=4,
             note="decoded behind the rejected jobs")
    return [case]


def held_abort_case(name, seed, key, note):
    """Start a case of one job an epoch with job 0 and its retransmission.

    Job 0 decodes in epoch 0 and job 1, its rv 2 retransmission on the same
    slot, waits at the head of the queue for that epoch, so a lane fault
    aborts epoch 0 and cancels every job behind it. Returns the case and the
    transport block size, which the jobs behind use too.
    """
    case = Case(name, seed)
    case.config = Config(epoch_jobs=1)
    a = tbs_for(2, 36, 1, "many")
    case.add(key, a, rate=0.5, qm=2, slot=0, channel="mild", max_iter=4, note=note)
    case.add(key, a, rv=2, new_data=False, rate=0.5, qm=2, slot=0, channel="mild", max_iter=4,
             note="waits for epoch 0")
    return case, a


def suite_abort_held():
    """Cancelled jobs whose packets stream in while the result side is held.

    With one job an epoch, job 0 decodes in epoch 0 and job 1, its
    retransmission, waits at the head of the queue for that epoch, so a lane
    fault aborts epoch 0 and cancels jobs 1 to 11. Jobs 2 to 11 have packets
    of 300 beats. The runs hold the result side until the packet of job 11
    has been taken.
    """
    case, a = held_abort_case("drain", SEED + 970, "x", "decoded in epoch 0, aborted")
    for number in range(2, 12):
        case.add(("d", number), a, rate=0.5, qm=2, g=19200, slot=number, channel="clean",
                 max_iter=4, note="packet of 300 beats")
    return [case]


def suite_abort_twice():
    """A second failing sweep while the cancelled results of the first abort wait.

    Job 0 decodes in epoch 0 and job 1, its retransmission, waits for that
    epoch at the head of the queue, so the first lane fault aborts epoch 0 and
    cancels jobs 1 to 19. The runs hold the result side from the first abort,
    pause the LLRs at the first beat of the resubmitted job 0, so that it has
    started and the decoder is idle, and force the second lane fault then.
    The next sweep fails while the cancelled results wait, and aborts the new
    epoch of job 0. Every packet has nine beats, 180 in the first pass.
    """
    case, a = held_abort_case("window", SEED + 980, "y", "decoded in epoch 0, aborted twice")
    for number in range(2, 20):
        case.add(("w", number), a, rate=0.5, qm=2, slot=number,
                 channel="clean" if number % 3 else "mild", max_iter=4)
    return [case]


def enable_hold_case(name, seed, rejected, note):
    """A rejected job and a valid job pushed while CTRL.ENABLE is clear."""
    case = Case(name, seed)
    codes = {text: code for code, text in REJECT_NAMES.items()}
    index = case.add_raw(rejected, note)
    case.expect(index, f"reject with {note}", lambda r, code=codes[note]: r.reject == code)
    case.add("v", 300, bg=2, g=1200, qm=2, nl=1, slot=3, channel="mild", max_iter=4,
             note="valid, queued behind the rejected job")
    return case


def suite_enable_hold():
    """Jobs that would complete without decoding, held while CTRL.ENABLE is clear.

    Each case pushes a job rejected from its descriptor and a valid job with
    the block disabled, and the run keeps CTRL.ENABLE clear for a while after
    both packets are offered. Neither job may leave the queue before ENABLE is
    set.
    """
    rejected = [
        ("reject_qm", Job(tbs=300, bg=2, g=1200, qm=3, nl=1, slot=2), "QM"),
        ("reject_nl", Job(tbs=300, bg=2, g=1200, qm=2, nl=0, slot=2), "NL"),
        ("reject_g_multiple", Job(tbs=300, bg=2, g=1201, qm=2, nl=1, slot=2), "G_MULTIPLE"),
        ("reject_tbs", Job(tbs=0, bg=2, g=1200, qm=2, nl=1, slot=2), "TBS_RANGE"),
        ("reject_g_short", Job(tbs=300, bg=2, g=0, qm=2, nl=1, slot=2), "G_SHORT"),
    ]
    return [enable_hold_case(name, SEED + 1000 + number, job, note)
            for number, (name, job, note) in enumerate(rejected)]


def suite_enable_hold_abort():
    """Jobs cancelled by an abort while CTRL.ENABLE is clear.

    Job 0 decodes in epoch 0 and job 1, its retransmission, waits at the head
    of the queue for that epoch. The run clears ENABLE once job 0 has
    started, before the push of job 1, and a lane fault forced at job 0's
    first LLR beat aborts epoch 0, so jobs 1 and 2 are cancelled while the
    block is disabled. They may leave the queue only once ENABLE is set again.
    """
    case, a = held_abort_case("cancel", SEED + 1010, "x", "decoded in epoch 0, aborted")
    case.add("y", a, rate=0.5, qm=2, slot=2, channel="mild", max_iter=4,
             note="queued behind job 1, cancelled")
    return [case]


class ArrayFailedCase(Case):
    """A case whose array fails before any epoch commits."""

    def run(self):
        results = self.fault_free_results()
        for result in results:
            result.outcome = OUTCOME_ARRAY_FAILED
            result.errors |= ERR_ARRAY_FAILED
            result.cb_ok = []
            result.iterations = []
            result.syndrome_ok = []
            result.tb_ok = False
            result.payload = None
        return results

    def fault_free_results(self):
        return super().run()


def suite_enable_hold_failed():
    """Jobs that the failed array completes, held while CTRL.ENABLE is clear.

    Three jobs are pushed with ENABLE clear and the run requests sweeps while
    it holds them, so that forced faults on three groups fail the array with
    no job started. Every job then completes with outcome 3, but only once
    ENABLE is set.
    """
    case = ArrayFailedCase("array_failed", SEED + 1015)
    a = tbs_for(2, 36, 1, "many")
    for number in range(3):
        case.add(number, a, rate=0.5, qm=2, slot=number, channel="mild", max_iter=4)
    return [case]

def suite_late_errors():
    """Length errors of rejected packets taken long before their results leave.

    Job 0 has random LLRs and 12 iterations on a BG1 code block of Zc 384, so
    its result leaves late. Jobs 1 and 2 are rejected for QM with G 800 (13
    beats), and their packets have 16 and 9 beats, so the trailers must carry
    the long-packet and the short-packet flag.
    """
    case = Case("rejected", SEED + 1020)
    case.add("slow", 8000, bg=1, g=30000, qm=2, nl=1, slot=0, max_iter=12, channel="random",
             note="never decodes, result late")
    case.expect(0, "fail after 12 iterations", lambda r: r.iterations == [12] and not r.tb_ok)
    long_job = case.add_raw(Job(tbs=300, bg=2, g=800, qm=3, nl=1, slot=1, max_iter=4),
                            "QM, a packet of 16 beats", beats=3)
    case.expect(long_job, "reject with QM and the long-packet flag",
                lambda r: r.reject == 1 and r.errors == 0x2)
    short_job = case.add_raw(Job(tbs=300, bg=2, g=800, qm=3, nl=1, slot=2, max_iter=4),
                             "QM, a packet of 9 beats", beats=-4)
    case.expect(short_job, "reject with QM and the short-packet flag",
                lambda r: r.reject == 1 and r.errors == 0x1)
    return [case]


def suite_late_errors_cancel():
    """Length errors of cancelled packets taken before their results leave.

    Job 0 decodes in epoch 0 and job 1, its retransmission, waits at the head
    of the queue for that epoch, so a lane fault aborts epoch 0 and cancels
    jobs 1 to 3. Job 2's packet is three beats long and job 3's four beats
    short. The run holds the result side from the first push until job 3's
    packet has been taken, so both cancelled trailers must carry the flags.
    """
    case, a = held_abort_case("cancelled", SEED + 1025, "x", "decoded in epoch 0, aborted")
    case.add("l", a, rate=0.5, qm=2, slot=2, channel="mild", max_iter=4, beats=3,
             note="packet three beats long")
    case.expect(2, "carry the long-packet flag", lambda r: r.errors == 0x2)
    case.add("s", a, rate=0.5, qm=2, slot=3, channel="mild", max_iter=4, beats=-4,
             note="packet four beats short")
    case.expect(3, "carry the short-packet flag", lambda r: r.errors == 0x1)
    return [case]


def suite_late_errors_status():
    """Length errors of rejected packets that end after their results leave.

    Jobs 0 and 1 are rejected for QM with G 800 (13 beats). Job 0's packet
    has 400 beats and job 1's 5, so both results can leave before their
    packets end. A trailer may then lack the flag, but the status table
    collects every error of a job and must show both after the run. Job 2
    is a valid job behind them.
    """
    case = Case("rejected", SEED + 1027)
    long_job = case.add_raw(Job(tbs=300, bg=2, g=800, qm=3, nl=1, slot=1, max_iter=4),
                            "QM, a packet of 400 beats", beats=387)
    case.expect(long_job, "carry the long-packet flag", lambda r: r.errors == 0x2)
    short_job = case.add_raw(Job(tbs=300, bg=2, g=800, qm=3, nl=1, slot=2, max_iter=4),
                             "QM, a packet of 5 beats", beats=-8)
    case.expect(short_job, "carry the short-packet flag", lambda r: r.errors == 0x1)
    case.add("v", 300, bg=2, g=1200, qm=2, nl=1, slot=3, channel="mild", max_iter=4,
             note="valid, behind the rejected jobs")
    return [case]


def epoch_case(name, seed, slots):
    """Small BG2 jobs of one code block, one per entry of slots (slot, rv)."""
    case = Case(name, seed)
    case.config = Config(epoch_jobs=8)
    a = tbs_for(2, 36, 1, "many")
    for number, (slot, rv) in enumerate(slots):
        case.add(("s", slot), a, rv=rv, new_data=rv == 0, rate=0.5, qm=2, slot=slot,
                 channel=["clean", "mild"][number % 2], max_iter=4)
    return case


def suite_epoch_limit():
    """Jobs on slots 0 to 4. The first three each start alone, so three one-job
    epochs are uncommitted, and the last two are pushed with ENABLE clear. The
    slot 3 job reaches the limit of four uncommitted epochs, so its epoch
    closes at its start and the slot 4 job runs in the next epoch."""
    return [epoch_case("limit", SEED + 1030, [(slot, 0) for slot in range(5)])]


def suite_epoch_wait():
    """New data A on slot 1 starts alone in epoch 0. Job C on slot 2 and B, an
    rv 2 retransmission on slot 1, are pushed with ENABLE clear. After C
    starts, the head job B waits for epoch 0, so C's epoch closes at its start
    and B runs in the next epoch."""
    return [epoch_case("head_waits", SEED + 1040, [(1, 0), (2, 0), (1, 2)])]


def suite_epoch_lowered():
    """Twelve jobs on slots 0 to 11 queued with ENABLE clear. The run lowers
    EPOCH_JOBS from 8 to 2 once job 3 has started."""
    return [epoch_case("lowered", SEED + 1050, [(slot, 0) for slot in range(12)])]


class PairCase(Case):
    """A case whose meta file also names pairs of jobs for a timed difference."""

    def __init__(self, name, seed):
        super().__init__(name, seed)
        self.pairs = {}

    def pair(self, index, name):
        self.pairs[index] = name

    def write(self, directory, quiet=False):
        results = super().write(directory, quiet)
        lines = [f"job {index} pair {name}" for index, name in sorted(self.pairs.items())]
        with open(directory / "meta.txt", "a") as meta:
            meta.write("\n".join(lines) + "\n")
        return results


def suite_epoch_enable_wait():
    """Job 0 has a packet of 469 beats, and job 1 is queued behind it. The run
    clears ENABLE once job 0 has started, so job 1 waits for ENABLE alone,
    which counts as a job that could start, and epoch 0 stays open for it."""
    case = Case("enable_wait", SEED + 1055)
    case.config = Config(epoch_jobs=8)
    case.add("long", 8000, bg=1, g=30000, qm=2, nl=1, slot=0, max_iter=4, channel="mild",
             note="packet of 469 beats")
    case.add("short", tbs_for(2, 36, 1, "many"), rate=0.5, qm=2, slot=1, channel="mild",
             max_iter=4, note="waits for ENABLE alone")
    return [case]

# Iteration-time rows on active-row sets of three runs: base graph, A and the
# G of rv 0, rv 2 and rv 3, all at Qm 2, Nl 1 and Zc 36
RUN_SETS = [
    (1, 776, (930, 134, 132)),
    (1, 776, (840, 190, 106)),
    (2, 272, (386, 124, 172)),
    (2, 272, (392, 136, 84)),
]


def suite_iteration_runs():
    """Iteration time where the usual rv order leaves three runs of active rows.

    Each case is rv 0 new data, then rv 2 and rv 3 retransmissions of one
    code block on one slot, and a second rv 3 job that differs from the first
    only in MAX_ITER (1 and 4). The LLRs are random, so no job decodes and
    both rv 3 jobs run to their limits. The testbench runs the jobs one at a
    time and takes the iteration time as the difference of the two rv 3 jobs'
    DECODE_CYCLES divided by three.
    """
    cases = []
    for number, (bg, a, gs) in enumerate(RUN_SETS):
        name = f"bg{bg}_a{a}_g{gs[0]}_{gs[1]}_{gs[2]}"
        case = PairCase(name, SEED + 1060 + number)
        case.add("runs", a, bg=bg, rv=0, g=gs[0], qm=2, slot=0, max_iter=4, channel="random",
                 note="rv 0")
        case.add("runs", a, bg=bg, rv=2, new_data=False, g=gs[1], qm=2, slot=0, max_iter=4,
                 channel="random", note="rv 2")
        for limit in (1, 4):
            index = case.add("runs", a, bg=bg, rv=3, new_data=False, g=gs[2], qm=2, slot=0,
                             max_iter=limit, channel="random", note=f"rv 3, MAX_ITER {limit}")
            case.pair(index, name)
            case.expect(index, f"run {limit} iterations on Zc 36",
                        lambda r, limit=limit: r.iterations == [limit] and r.params.zc == 36)
        cases.append(case)
    return cases

SUITES = {
    "smoke": suite_smoke,
    "bg2": suite_bg2,
    "bg1": suite_bg1,
    "harq_errors": suite_harq_errors,
    "review": suite_review,
    "coverage": suite_coverage,
    "limits": suite_limits,
    "iteration": suite_iteration,
    "intake": suite_intake,
    "intake_boundary": suite_intake_boundary,
    "random": lambda: random_jobs.suite_random(Case),
    "random_long": lambda: random_jobs.suite_random_long(Case),
    "abort": suite_abort,
    "reject_held": suite_reject_held,
    "abort_held": suite_abort_held,
    "abort_twice": suite_abort_twice,
    "enable_hold": suite_enable_hold,
    "enable_hold_abort": suite_enable_hold_abort,
    "enable_hold_failed": suite_enable_hold_failed,
    "late_errors": suite_late_errors,
    "late_errors_cancel": suite_late_errors_cancel,
    "late_errors_status": suite_late_errors_status,
    "epoch_limit": suite_epoch_limit,
    "epoch_wait": suite_epoch_wait,
    "epoch_lowered": suite_epoch_lowered,
    "epoch_enable_wait": suite_epoch_enable_wait,
    "iteration_runs": suite_iteration_runs,
}


def write_suite(name, out, quiet=False):
    target = Path(out) / name
    if target.exists():
        shutil.rmtree(target)
    for case in SUITES[name]():
        case.write(target / case.name, quiet)
    return target


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--suite", choices=sorted(SUITES) + ["all"], required=True)
    args = parser.parse_args()
    names = sorted(SUITES) if args.suite == "all" else [args.suite]
    for name in names:
        print(f"gen_cases: writing suite {name}", flush=True)
        write_suite(name, args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
