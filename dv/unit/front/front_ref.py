#!/usr/bin/env python3
"""Reference for the job parameter calculator, written from the transport-block
arithmetic of the interface specification. Segmentation, lifting sizes and the
k0 fractions come from py3gpp; the limited-buffer Ncb, E split and coverage are
computed from the specification's formulas."""

import functools

import numpy as np
from py3gpp.nrDLSCHInfo import getCBSInfo, getZarray, getZlist
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC
from py3gpp.nrRateRecoverLDPC import _rateRecover

# Reject codes, first matching row first
TBS_RANGE = 8
QM = 1
NL = 2
G_MULTIPLE = 3
G_SHORT = 9
CB_DIVISIBLE = 4
NO_LIFTING = 5
LBRM_ZERO = 6
NCB_SHORT = 10
MAX_ITER = 11
HARQ_MISMATCH = 7

CB_MAX = 152
E_MASK = (1 << 24) - 1

# Descriptor fields in the order of the testbench's descriptor file
DESC_FIELDS = ("tbs", "bg", "rv", "new_data", "lbrm", "g", "qm", "nl",
               "tbs_lbrm", "slot", "max_iter", "tag")

# Calculator outputs in the order of the testbench's result file
RESULT_FIELDS = ("reject", "tb_crc24", "c", "kprime", "zc", "ils", "zc_exp",
                 "filler", "ncb", "ncb_eff", "k0", "e_low", "e_high", "r_high",
                 "row_len_low", "row_len_high",
                 "cover_low_full", "cover_low_first", "cover_low_last",
                 "cover_high_full", "cover_high_first", "cover_high_last")


@functools.lru_cache(maxsize=None)
def k0_fraction(bg, rv):
    """Numerator x of k0 = floor(x Ncb / N) Zc, read back from py3gpp's rate
    matcher: with Ncb = N its first output bit is codeword bit k0."""
    zc = 384
    columns = 66 if bg == 0 else 50
    n = columns * zc
    codeword = np.arange(n).reshape(n, 1)
    out = nrRateMatchLDPC(codeword, 1, rv, "BPSK", 1)
    k0 = int(out[0])
    assert k0 % zc == 0
    return k0 // zc


@functools.lru_cache(maxsize=None)
def lifting_table():
    """Lifting size -> (set index, exponent) from py3gpp's sets."""
    table = {}
    for ils, sizes in enumerate(getZarray()):
        for exponent, zc in enumerate(sizes):
            table[int(zc)] = (ils, exponent)
    assert sorted(table) == [int(z) for z in getZlist()]
    return table


def split_e(g, nl, qm, c):
    """E of the low and high code blocks and the first high index."""
    nlqm = nl * qm
    q = g // nlqm
    low_rows = nl * (q // c)
    r_high = c - (q % c)
    high_rows = low_rows + (nl if q % c else 0)
    return {
        "e_low": (qm * low_rows) & E_MASK,
        "e_high": (qm * high_rows) & E_MASK,
        "r_high": r_high,
        "row_len_low": low_rows & E_MASK,
        "row_len_high": high_rows & E_MASK,
    }


def walk_last(k0, e, ncb, filler_start, filler_end):
    """Position of the e-th LLR of the walk from k0 that skips fillers and wraps
    at Ncb, by listing the positions the walk visits."""
    positions = np.arange(ncb)
    keep = (positions < filler_start) | (positions >= filler_end)
    visited = positions[keep]
    order = np.concatenate((visited[visited >= k0], visited[visited < k0]))
    return int(order[e - 1])


def cover(k0, e, ncb, ncb_eff, zc, filler_start, filler_end):
    if e >= ncb_eff:
        return {"full": 1, "first": 2, "last": 2 + (ncb - 1) // zc}
    last = walk_last(k0, e, ncb, filler_start, filler_end)
    return {"full": 0, "first": 2 + k0 // zc, "last": 2 + last // zc}


def calc(desc):
    """Derived fields of one job; max_iter is the resolved iteration limit."""
    a = desc["tbs"]
    bgn = 1 if desc["bg"] == 0 else 2
    qm, nl, g = desc["qm"], desc["nl"], desc["g"]
    crc_len = 24 if a > 3824 else 16
    b = a + crc_len
    kcb = 8448 if bgn == 1 else 3840
    c = 1 if b <= kcb else -(-b // (kcb - 24))
    result = {"tb_crc24": int(crc_len == 24)}

    # Reject rows decided before the lifting size
    reject = 0
    if a == 0 or c > CB_MAX:
        reject = TBS_RANGE
    elif qm not in (1, 2, 4, 6, 8):
        reject = QM
    elif nl not in (1, 2, 3, 4):
        reject = NL
    elif g % (nl * qm):
        reject = G_MULTIPLE
    elif g < c * nl * qm:
        reject = G_SHORT
    elif c > 1 and (b + 24 * c) % c:
        reject = CB_DIVISIBLE
    if reject:
        result["reject"] = reject
        return result

    # Segmentation and lifting size from py3gpp
    try:
        info = getCBSInfo(b, bgn)
    except ValueError:
        result["reject"] = NO_LIFTING
        return result
    assert int(info["C"]) == c
    zc = int(info["Zc"])
    k = int(info["K"])
    filler = int(info["F"])
    kprime = k - filler
    ils, zc_exp = lifting_table()[zc]
    n = (66 if bgn == 1 else 50) * zc

    if desc["lbrm"] and desc["tbs_lbrm"] == 0:
        result["reject"] = LBRM_ZERO
        return result
    ncb = min(n, (3 * desc["tbs_lbrm"]) // (2 * c)) if desc["lbrm"] else n
    filler_start = kprime - 2 * zc
    filler_end = k - 2 * zc
    below = max(0, min(filler_end, ncb) - min(filler_start, ncb))
    ncb_eff = ncb - below
    if ncb_eff == 0:
        result["reject"] = NCB_SHORT
        return result
    if desc["max_iter"] == 0:
        result["reject"] = MAX_ITER
        return result

    k0 = (k0_fraction(desc["bg"], desc["rv"]) * ncb // n) * zc
    split = split_e(g, nl, qm, c)
    low = cover(k0, split["e_low"], ncb, ncb_eff, zc, filler_start, filler_end)
    high = cover(k0, split["e_high"], ncb, ncb_eff, zc, filler_start, filler_end)
    result.update(split)
    result.update({
        "reject": 0, "c": c, "kprime": kprime, "zc": zc, "ils": ils,
        "zc_exp": zc_exp, "filler": filler, "ncb": ncb, "ncb_eff": ncb_eff,
        "k0": k0,
        "cover_low_full": low["full"], "cover_low_first": low["first"],
        "cover_low_last": low["last"],
        "cover_high_full": high["full"], "cover_high_first": high["first"],
        "cover_high_last": high["last"],
    })
    return result


def check_walk_against_py3gpp(desc, result):
    """Compare the walk with py3gpp's rate recovery where it applies (no limited
    buffer, one layer): the position holding the last LLR must agree."""
    if result["reject"] or desc["lbrm"] or desc["nl"] != 1:
        return True
    c, zc, qm = result["c"], result["zc"], desc["qm"]
    n = (66 if desc["bg"] == 0 else 50) * zc
    info = {"K": result["kprime"] + result["filler"], "F": result["filler"],
            "Zc": zc, "N": n}
    for e_key, full_key, last_key in (("e_low", "cover_low_full", "cover_low_last"),
                                      ("e_high", "cover_high_full", "cover_high_last")):
        e = result[e_key]
        if result[full_key] or e == 0 or e % qm:
            continue
        # Send LLR values 1..E through py3gpp's de-interleaver and walk
        rows = e // qm
        values = np.arange(1, e + 1, dtype=float)
        interleaved = values.reshape(qm, rows).ravel(order="F")
        out = _rateRecover(interleaved, info, result["k0"], n, qm)
        last = int(np.nonzero(out == e)[0][0])
        if 2 + last // zc != result[last_key]:
            return False
    return True


def random_descriptor(rng, bg=None):
    """A descriptor that mostly passes validation, over the whole range."""
    bg = int(rng.integers(0, 2)) if bg is None else bg
    kcb = 8448 if bg == 0 else 3840
    limit = CB_MAX * (kcb - 24) - 24
    shape = rng.integers(0, 4)
    if shape == 0:
        a = int(rng.integers(1, 300))
    elif shape == 1:
        a = int(rng.integers(1, kcb))
    else:
        a = int(np.exp(rng.uniform(np.log(kcb), np.log(limit))))
    crc_len = 24 if a > 3824 else 16
    b = a + crc_len
    c = 1 if b <= kcb else -(-b // (kcb - 24))
    # Keep most large blocks divisible so that they reach the later rows
    if c > 1 and rng.random() < 0.9:
        while (a + (24 if a > 3824 else 16)) % c:
            a -= 1
    qm = int(rng.choice([1, 2, 4, 6, 8]))
    nl = int(rng.integers(1, 5))
    nlqm = nl * qm
    # E per code block from far below to far above the circular buffer
    per_cb = int(np.exp(rng.uniform(0, np.log(60000))))
    q_max = ((1 << 24) - 1) // nlqm
    q = min(q_max, max(c, c * max(1, per_cb // nlqm) + int(rng.integers(0, c))))
    g = q * nlqm
    lbrm = int(rng.integers(0, 2))
    tbs_lbrm = 0
    if lbrm:
        choice = rng.integers(0, 3)
        if choice == 0:
            tbs_lbrm = int(rng.integers(1, 1 << 24))
        elif choice == 1:
            tbs_lbrm = int(a * rng.uniform(0.3, 3.0)) + 1
        else:
            tbs_lbrm = int(rng.integers(1, 4000))
    return {
        "tbs": a, "bg": bg, "rv": int(rng.integers(0, 4)),
        "new_data": int(rng.integers(0, 2)), "lbrm": lbrm, "g": g, "qm": qm,
        "nl": nl, "tbs_lbrm": tbs_lbrm, "slot": int(rng.integers(0, 256)),
        "max_iter": int(rng.integers(1, 64)), "tag": int(rng.integers(0, 1 << 16)),
    }


def reject_descriptors(rng):
    """At least one descriptor for every reject code the descriptor decides,
    with the code it must produce."""
    base = {"tbs": 1000, "bg": 0, "rv": 0, "new_data": 1, "lbrm": 0, "g": 4000,
            "qm": 2, "nl": 1, "tbs_lbrm": 0, "slot": 3, "max_iter": 8, "tag": 7}
    cases = []

    def add(code, **fields):
        desc = dict(base)
        desc.update(fields)
        cases.append((desc, code))

    add(TBS_RANGE, tbs=0)
    add(TBS_RANGE, tbs=(1 << 21) - 1)
    add(TBS_RANGE, tbs=CB_MAX * 8424 - 24 + 1, g=(1 << 24) - 2)
    add(TBS_RANGE, tbs=CB_MAX * 3816 - 24 + 1, bg=1, g=(1 << 24) - 2)
    add(TBS_RANGE, tbs=0, qm=3, nl=0)
    for qm in (0, 3, 5, 7, 9, 10, 11, 12, 13, 14, 15):
        add(QM, qm=qm, g=4200)
    add(QM, qm=3, nl=0, g=7)
    for nl in (0, 5, 6, 7):
        add(NL, nl=nl, g=4200)
    add(NL, nl=0, g=7)
    add(G_MULTIPLE, g=4001)
    add(G_MULTIPLE, qm=6, nl=3, g=6 * 3 * 100 + 9)
    add(G_MULTIPLE, qm=8, nl=4, g=1)
    add(G_SHORT, tbs=30000, qm=2, nl=2, g=4 * 3)
    add(G_SHORT, tbs=30000, bg=1, qm=8, nl=4, g=32 * 7)
    add(G_SHORT, tbs=1000, qm=8, nl=4, g=0)
    add(CB_DIVISIBLE, tbs=8425, g=40000)
    add(CB_DIVISIBLE, tbs=3831, bg=1, g=40000)
    add(CB_DIVISIBLE, tbs=100001, g=1 << 20)
    add(CB_DIVISIBLE, tbs=100001, bg=1, qm=8, nl=3, g=24 * 5000)
    add(LBRM_ZERO, lbrm=1, tbs_lbrm=0)
    add(LBRM_ZERO, lbrm=1, tbs_lbrm=0, bg=1, rv=3, max_iter=0)
    add(NCB_SHORT, tbs=20001, lbrm=1, tbs_lbrm=1, g=12000)
    add(NCB_SHORT, tbs=20004, bg=1, lbrm=1, tbs_lbrm=3, g=12000)
    add(MAX_ITER, max_iter=0)
    add(MAX_ITER, max_iter=0, bg=1, lbrm=1, tbs_lbrm=5000)
    for desc, _ in cases:
        desc["slot"] = int(rng.integers(0, 256))
        desc["tag"] = int(rng.integers(0, 1 << 16))
    return cases


def no_lifting_reachable():
    """NO_LIFTING follows TBS_RANGE and CB_DIVISIBLE. Search every A in range on
    both graphs for a K' that no lifting size covers."""
    sizes = np.array([int(z) for z in getZlist()])
    largest = int(sizes.max())
    hits = 0
    for bg in (0, 1):
        kcb = 8448 if bg == 0 else 3840
        a = np.arange(1, 1 << 21, dtype=np.int64)
        b = a + np.where(a > 3824, 24, 16)
        c = np.where(b <= kcb, 1, -(-b // (kcb - 24)))
        ok = (c <= CB_MAX) & ((c == 1) | (b % c == 0))
        kprime = np.where(c == 1, b, b // c + 24)
        if bg == 0:
            kb = np.full_like(b, 22)
        else:
            kb = np.select([b > 640, b > 560, b > 192], [10, 9, 8], 6)
        hits += int(np.count_nonzero(ok & (kb * largest < kprime)))
    return hits
