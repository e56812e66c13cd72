"""Random back-to-back jobs over the full parameter range, on fixed seeds."""

import math

import numpy as np

from sxmodel import Config, Job, derive, tables
from sxmodel.job import CB_MAX, KCB, REJ_NONE

SEED = 7301

QM = (1, 2, 4, 6, 8)
CHANNELS = ("clean", "mild", "mild", "mild", "noisy", "hard", "fail")
SLOTS = 12

# Largest A for each base graph, from the limit of 152 code blocks
A_MAX = {bg: CB_MAX * (KCB[bg] - 24) - 24 for bg in (1, 2)}


# Kb and the range of B it applies to
KB_RANGES = {1: [(22, 1, KCB[1])], 2: [(6, 1, 192), (8, 193, 560), (9, 561, 640), (10, 641, KCB[2])]}


def size_for(bg, zc, blocks, rng):
    """A transport-block size with lifting size zc and the given C, or None."""
    below = max([z for z in tables.lifting_sizes() if z < zc], default=0)
    spans = []
    ranges = KB_RANGES[bg] if blocks == 1 else [(KB_RANGES[bg][-1][0], 1, KCB[bg])]
    for kb, low, high in ranges:
        first, last = max(below * kb + 1, low), min(zc * kb, high)
        if first <= last:
            spans.append((first, last))
    for _ in range(20):
        if not spans:
            return None
        first, last = spans[int(rng.integers(0, len(spans)))]
        k_prime = int(rng.integers(first, last + 1))
        if blocks == 1:
            a = k_prime - 16 if k_prime <= 3840 else k_prime - 24
        else:
            a = blocks * k_prime - 24 - 24 * blocks
        if a < 1 or a > A_MAX[bg]:
            continue
        params = derive(Job(tbs=a, bg=bg, g=1 << 22, qm=2))
        if params.reject == REJ_NONE and params.zc == zc and params.c == blocks:
            return a
    return None


def lbrm_for(a, bg, where, rng):
    """TBS_LBRM that puts Ncb in the filler range, just past it, or anywhere."""
    full = derive(Job(tbs=a, bg=bg, g=1 << 22))
    if where == "filler" and full.filler_end > full.filler_start + 1:
        ncb = int(rng.integers(full.filler_start + 1, full.filler_end))
    elif where == "past":
        ncb = full.filler_end + int(rng.integers(1, 2 * full.zc))
    else:
        ncb = int(rng.integers(full.filler_end + 1, full.n + 1))
    ncb = min(ncb, full.n)
    return max(1, math.ceil(ncb * 2 * full.c / 3))


class Generator:
    """Draws jobs into a case and keeps each slot's transport block for retransmissions."""

    def __init__(self, case, rng, max_blocks):
        self.case = case
        self.rng = rng
        self.max_blocks = max_blocks
        self.slots = {}
        self.keys = 0

    def pick_size(self, bg, zc=None):
        rng = self.rng
        for _ in range(200):
            if zc is None:
                blocks = 1 if rng.random() < 0.6 else int(rng.integers(2, self.max_blocks + 1))
                z = int(rng.choice(tables.lifting_sizes()))
            else:
                blocks, z = 1, zc
            a = size_for(bg, z, blocks, rng)
            if a is not None:
                return a
        return None

    def add(self, bg, a, rv, slot, new_data, lbrm, tbs_lbrm, note="", rate=None, g=None):
        rng = self.rng
        qm = int(rng.choice(QM))
        nl = int(rng.integers(1, 5))
        if rate is None:
            rate = float(rng.uniform(0.3, 0.95)) if new_data else float(rng.uniform(0.3, 1.3))
        channel = str(rng.choice(CHANNELS))
        max_iter = int(rng.integers(1, 9))
        if new_data:
            self.keys += 1
            key = f"k{self.keys}"
        else:
            key = self.slots[slot][0]
        index = self.case.add(key, a, bg=bg, rv=rv, new_data=new_data, qm=qm, nl=nl, rate=rate,
                              lbrm=lbrm, tbs_lbrm=tbs_lbrm, slot=slot, max_iter=max_iter,
                              channel=channel, g=g, extra=int(rng.integers(0, 3)), note=note)
        if new_data:
            self.slots[slot] = (key, a, bg, lbrm, tbs_lbrm)
        return index

    def random_job(self, bg, zc=None):
        rng = self.rng
        slot = int(rng.integers(0, SLOTS))
        rv = int(rng.integers(0, 4))
        if rng.random() < 0.6:
            rv = 0
        if slot in self.slots and rng.random() < 0.45:
            _, a, stored_bg, lbrm, tbs_lbrm = self.slots[slot]
            return self.add(stored_bg, a, rv, slot, False, lbrm, tbs_lbrm, "retransmission")
        a = self.pick_size(bg, zc)
        if a is None:
            # No transport block reaches this lifting size (BG2 with Zc 2)
            return None
        lbrm = bool(rng.random() < 0.35)
        tbs_lbrm = 0
        if lbrm:
            tbs_lbrm = lbrm_for(a, bg, str(rng.choice(["filler", "past", "any"])), rng)
            if derive(Job(tbs=a, bg=bg, g=1 << 22, lbrm=True, tbs_lbrm=tbs_lbrm)).reject != REJ_NONE:
                lbrm, tbs_lbrm = False, 0
        return self.add(bg, a, rv, slot, True, lbrm, tbs_lbrm)

    def corners(self, bg):
        """The corner cases of the requirements, on this base graph."""
        rng = self.rng
        a = self.pick_size(bg, 104 if bg == 1 else 36)
        slot = SLOTS + bg
        tbs_lbrm = lbrm_for(a, bg, "filler", rng)
        self.add(bg, a, 0, slot, True, True, tbs_lbrm, "Ncb cuts the filler range", rate=0.45)
        self.add(bg, a, 3, slot, False, True, tbs_lbrm, "rv3 wraps at the cut Ncb", rate=0.35)
        b = self.pick_size(bg, 384)
        slot = SLOTS + 2 + bg
        tbs_lbrm = lbrm_for(b, bg, "any", rng)
        self.add(bg, b, 3, slot, True, True, tbs_lbrm, "rv3 new data near Ncb, wraps", rate=0.4)


def build(case, seed, jobs, max_blocks, largest, share=0, shares=1):
    rng = np.random.default_rng(seed)
    generator = Generator(case, rng, max_blocks)

    # Every lifting size on both base graphs, base graphs alternating, shared out over the cases
    sizes = [(bg, zc) for zc in tables.lifting_sizes() for bg in (1, 2)]
    for bg, zc in sizes[share::shares]:
        generator.random_job(bg, zc)
        if generator.slots and rng.random() < 0.3:
            generator.random_job(3 - bg)

    # Corners and the size extremes
    for bg in (1, 2):
        generator.corners(bg)
        generator.add(bg, 1, int(rng.integers(0, 4)), SLOTS + 5, True, False, 0, "smallest A")
        generator.add(bg, 3824, 0, SLOTS + 6, True, False, 0, "largest CRC16 block", rate=0.9)
        generator.add(bg, 3825 if bg == 1 else 3840, 0, SLOTS + 7, True, False, 0,
                      "smallest CRC24A block", rate=0.9)
    for bg in largest:
        a = A_MAX[bg]
        while derive(Job(tbs=a, bg=bg, g=1 << 23)).reject != REJ_NONE:
            a -= 1
        generator.add(bg, a, 0, SLOTS + 8, True, False, 0, f"largest A, C {CB_MAX}", rate=0.92)
        generator.add(bg, a, 2, SLOTS + 8, False, False, 0, f"largest A, rv2", rate=0.92)

    # Random jobs up to the count
    while len(case.entries) < jobs:
        generator.random_job(int(rng.integers(1, 3)))


def suite_random(Case):
    cases = []
    for number in range(4):
        case = Case(f"mixed{number}", SEED + number)
        case.config = Config(epoch_jobs=6, half_shift=24, slot_shift=25)
        build(case, SEED + number, 64, 8, (), number, 4)
        cases.append(case)
    return cases


def suite_random_long(Case):
    cases = []
    for number in range(3):
        case = Case(f"mixed{number}", SEED + 100 + number)
        case.config = Config(epoch_jobs=8, half_shift=24, slot_shift=25)
        build(case, SEED + 100 + number, 400, 40, (1, 2) if number == 0 else (), number, 3)
        cases.append(case)
    return cases
