"""Reference model of the job record, LLR intake and rate recovery."""

from dataclasses import dataclass, field

import numpy as np
from py3gpp.nrDLSCHInfo import getZarray
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC

LLR_BEAT = 64
LLR_MAX = 127
DEFAULT_OFFSET = 1
DEFAULT_ITER = 8
CB_MAX = 152
JOBS = 32

# Reject codes of the specification
REJ_NONE = 0
REJ_QM = 1
REJ_NL = 2
REJ_G_MULTIPLE = 3
REJ_CB_DIVISIBLE = 4
REJ_NO_LIFTING = 5
REJ_LBRM_ZERO = 6
REJ_TBS_RANGE = 8
REJ_G_SHORT = 9
REJ_NCB_SHORT = 10
REJ_MAX_ITER = 11


def lifting_sets():
    """Lifting sizes by set index, from py3gpp."""
    return [list(map(int, s)) for s in getZarray()]


def _k0_factors():
    """x of k0 = floor(x Ncb / N) Zc per base graph and rv, read back from py3gpp."""
    zc = 384
    factors = {}
    for bg, columns in ((1, 66), (2, 50)):
        n = columns * zc
        codeword = np.arange(n).reshape(n, 1)
        for rv in range(4):
            start = int(nrRateMatchLDPC(codeword, 8, rv, "BPSK", 1)[0])
            factors[(bg, rv)] = start // zc
    return factors


K0_FACTORS = _k0_factors()
SETS = lifting_sets()


@dataclass
class Desc:
    tbs: int
    bg: int  # 0 for BG1, 1 for BG2
    qm: int
    nl: int
    rv: int
    g: int
    lbrm: int = 0
    tbs_lbrm: int = 0
    new_data: int = 1
    slot: int = 0
    max_iter: int = 0
    host_tag: int = 0


@dataclass
class Job:
    desc: Desc
    handle: int
    reject: int = 0
    offset: int = DEFAULT_OFFSET
    max_iter: int = DEFAULT_ITER
    tb_crc24: int = 0
    c: int = 0
    kprime: int = 0
    zc: int = 0
    ils: int = 0
    zc_exp: int = 0
    filler: int = 0
    ncb: int = 0
    ncb_eff: int = 0
    k0: int = 0
    e_low: int = 0
    e_high: int = 0
    r_high: int = 0
    row_len_low: int = 0
    row_len_high: int = 0
    cover_low: tuple = (0, 0, 0)
    cover_high: tuple = (0, 0, 0)
    decode: int = 1
    epoch: int = 0
    extra: dict = field(default_factory=dict)

    @property
    def bg_number(self):
        return self.desc.bg + 1

    def e_of(self, r):
        return self.e_high if r >= self.r_high else self.e_low

    def fill_range(self):
        k = (22 if self.bg_number == 1 else 10) * self.zc
        return self.kprime - 2 * self.zc, k - 2 * self.zc


def _cover(job, e):
    """Arc of columns a transmission of e LLRs reaches (full, first, last)."""
    if e >= job.ncb_eff:
        return (1, 2, 2 + (job.ncb - 1) // job.zc)
    walk = walk_positions(job)
    last = int(walk[(e - 1) % len(walk)])
    return (0, 2 + job.k0 // job.zc, 2 + last // job.zc)


def make_job(desc, handle, offset=DEFAULT_OFFSET, default_iter=DEFAULT_ITER):
    """Fill every derived field of the job record from the descriptor."""
    job = Job(desc=desc, handle=handle % JOBS, offset=offset)
    job.max_iter = desc.max_iter if desc.max_iter else default_iter
    a = desc.tbs
    bg = desc.bg + 1
    crc = 24 if a > 3824 else 16
    job.tb_crc24 = int(a > 3824)
    b = a + crc
    kcb = 8448 if bg == 1 else 3840
    if b <= kcb:
        c, bprime = 1, b
    else:
        c = -(-b // (kcb - 24))
        bprime = b + 24 * c
    job.c = c

    def reject(code):
        job.reject = code
        job.decode = 0
        return job

    if a == 0 or c > CB_MAX:
        return reject(REJ_TBS_RANGE)
    if desc.qm not in (1, 2, 4, 6, 8):
        return reject(REJ_QM)
    if not 1 <= desc.nl <= 4:
        return reject(REJ_NL)
    unit = desc.nl * desc.qm
    if desc.g % unit:
        return reject(REJ_G_MULTIPLE)
    if desc.g < c * unit:
        return reject(REJ_G_SHORT)
    if bprime % c:
        return reject(REJ_CB_DIVISIBLE)
    kprime = bprime // c
    job.kprime = kprime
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
    sizes = sorted((z, ils, exp) for ils, s in enumerate(SETS) for exp, z in enumerate(s))
    fits = [s for s in sizes if kb * s[0] >= kprime]
    if not fits:
        return reject(REJ_NO_LIFTING)
    job.zc, job.ils, job.zc_exp = fits[0]
    zc = job.zc
    k = (22 if bg == 1 else 10) * zc
    job.filler = k - kprime
    n = (66 if bg == 1 else 50) * zc
    if desc.lbrm and desc.tbs_lbrm == 0:
        return reject(REJ_LBRM_ZERO)
    job.ncb = min(n, (3 * desc.tbs_lbrm) // (2 * c)) if desc.lbrm else n
    fs, fe = kprime - 2 * zc, k - 2 * zc
    below = max(0, min(fe, job.ncb) - fs)
    job.ncb_eff = job.ncb - below
    if job.ncb_eff <= 0:
        return reject(REJ_NCB_SHORT)
    if job.max_iter == 0:
        return reject(REJ_MAX_ITER)
    q = desc.g // unit
    # With q mod C = 0 no code block takes e_high, which is then e_low + Nl Qm
    job.e_low = unit * (q // c)
    job.e_high = job.e_low + unit
    job.r_high = c - (q % c)
    job.row_len_low = job.e_low // desc.qm
    job.row_len_high = job.e_high // desc.qm
    job.k0 = (K0_FACTORS[(bg, desc.rv)] * job.ncb // n) * zc
    job.cover_low = _cover(job, job.e_low) if job.e_low else (0, 0, 0)
    job.cover_high = _cover(job, job.e_high)
    return job


def walk_positions(job):
    """Non-filler positions below Ncb in walk order from k0."""
    fs, fe = job.fill_range()
    order = np.concatenate([np.arange(job.k0, job.ncb), np.arange(0, job.k0)])
    return order[(order < fs) | (order >= fe)]


def split_llrs(job, llrs):
    """Cut the job's G LLRs into code blocks."""
    blocks = []
    start = 0
    for r in range(job.c):
        e = job.e_of(r)
        blocks.append(llrs[start:start + e])
        start += e
    return blocks


def recover_block(job, f):
    """Circular buffer of one code block, accumulated in the specified order."""
    qm = job.desc.qm
    e_len = len(f)
    rows = e_len // qm
    walk = walk_positions(job)
    buffer = np.zeros(job.ncb, dtype=np.int64)
    f = np.asarray(f, dtype=np.int64)
    # e_{i rows + j} = f_{i + j qm}
    position = walk[np.arange(e_len) % len(walk)]
    if e_len <= len(walk):
        for i in range(qm):
            buffer[position[i * rows:(i + 1) * rows]] = f[i::qm]
        return buffer
    # Add chunk by chunk of LLR_BEAT columns, row by row within a chunk, and
    # saturate after every addition. A position takes its k-th LLR in pass k.
    row, column = np.meshgrid(np.arange(qm), np.arange(rows), indexing="ij")
    row, column = row.ravel(), column.ravel()
    order = np.lexsort((column, row, column // LLR_BEAT))
    places = position[row * rows + column][order]
    values = f[row + column * qm][order]
    by_place = np.argsort(places, kind="stable")
    sorted_places = places[by_place]
    group_start = np.searchsorted(sorted_places, sorted_places, side="left")
    passes = np.empty_like(places)
    passes[by_place] = np.arange(len(places)) - group_start
    for k in range(int(passes.max()) + 1):
        hit = passes == k
        total = buffer[places[hit]] + values[hit]
        buffer[places[hit]] = np.clip(total, -LLR_MAX, LLR_MAX)
    return buffer


def received_llrs(job, beats):
    """LLRs as the intake sees them: missing ones zero, -128 read as -127."""
    flat = np.concatenate([b for b, _ in beats]) if beats else np.zeros(0, np.int64)
    # Beats after the first tlast belong to nobody
    end = next((i for i, (_, last) in enumerate(beats) if last), len(beats) - 1)
    flat = flat[:(end + 1) * LLR_BEAT]
    llrs = np.zeros(job.desc.g, dtype=np.int64)
    take = min(len(flat), job.desc.g)
    llrs[:take] = flat[:take]
    return np.maximum(llrs, -LLR_MAX)


def make_packet(llrs, extra_beats=0, drop_beats=0, fill=0):
    """Beats of one packet: list of (64 LLRs, tlast)."""
    count = max(1, -(-len(llrs) // LLR_BEAT))
    padded = np.full(count * LLR_BEAT, fill, dtype=np.int64)
    padded[:len(llrs)] = llrs
    beats = [padded[i * LLR_BEAT:(i + 1) * LLR_BEAT] for i in range(count)]
    if drop_beats:
        beats = beats[:max(1, count - drop_beats)]
    rng = np.random.default_rng(len(llrs) + extra_beats)
    for _ in range(extra_beats):
        beats.append(rng.integers(-128, 128, LLR_BEAT))
    return [(b, i == len(beats) - 1) for i, b in enumerate(beats)]


def expected_events(job, beats):
    """(handle, short, long) for a job whose packet length is wrong, decoded or not."""
    need = max(1, -(-job.desc.g // LLR_BEAT))
    if len(beats) < need:
        return (job.handle, 1, 0)
    if len(beats) > need:
        return (job.handle, 0, 1)
    return None
