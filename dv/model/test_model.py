#!/usr/bin/env python3
# Reference model against py3gpp

import argparse
import itertools
import sys
import time
from pathlib import Path

import numpy as np
from py3gpp import nrCRCEncode, nrRateMatchLDPC, nrRateRecoverLDPC
from py3gpp.nrDLSCHInfo import getCBSInfo
from py3gpp.nrRateRecoverLDPC import _rateRecover

# The package rebinds the module's name to the function, so reach the module itself
py3gpp_recover_module = sys.modules["py3gpp.nrRateRecoverLDPC"]

sys.path.insert(0, str(Path(__file__).resolve().parent))

from sxmodel import Block, Config, Job, crc, decoder, derive, harq, raterec, tables, transmit  # noqa: E402
from sxmodel.block import ERR_SB_READ, ERR_SB_WRITE, Faults  # noqa: E402
from sxmodel.job import REJ_NONE, tbs_for, valid_tbs  # noqa: E402

SEED = 38212
MODULATIONS = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}


# Transport blocks of the cross-check: (base graph, A)
def transport_blocks():
    picks = []
    # Every lifting-size set on both graphs, with odd sizes
    for bg, zc, blocks, fillers in [
        (1, 2, 1, "some"),
        (1, 3, 1, "some"),
        (1, 5, 1, "many"),
        (1, 7, 1, "some"),
        (1, 9, 1, "some"),
        (1, 11, 1, "some"),
        (1, 13, 1, "many"),
        (1, 15, 1, "some"),
        (1, 36, 1, "some"),
        (1, 104, 1, "many"),
        (1, 384, 1, "none"),
        (1, 384, 2, "many"),
        (2, 3, 1, "many"),
        (2, 5, 1, "many"),
        (2, 7, 1, "many"),
        (2, 9, 1, "many"),
        (2, 11, 1, "many"),
        (2, 13, 1, "many"),
        (2, 15, 1, "many"),
        (2, 36, 1, "many"),
        (2, 52, 1, "many"),
        (2, 104, 1, "some"),
        (2, 208, 1, "some"),
        (2, 384, 1, "some"),
        (2, 384, 3, "some"),
    ]:
        picks.append((bg, tbs_for(bg, zc, blocks, fillers)))
    # The DR-1 transport block: fillers [7336, 7680) at Zc 384
    picks.append((1, 16136))
    return picks


def settings():
    """Cycle through every Qm, Nl and rv and a few ratios of Ncb' to E."""
    qms = itertools.cycle([1, 2, 4, 6, 8, 2, 4])
    nls = itertools.cycle([1, 2, 3, 4, 1])
    ratios = itertools.cycle([0.5, 0.8, 0.33, 1.2, 0.25, 2.5, 0.66])
    rvs = itertools.cycle([0, 1, 2, 3, 2])
    while True:
        yield next(qms), next(nls), next(ratios), next(rvs)


def job_g(params, qm, nl, ratio, extra):
    """G giving E near Ncb' / ratio, plus extra steps of Nl Qm for unequal E."""
    step = qm * nl
    target = max(1, int(params.ncb_eff / ratio))
    per_block = max(1, -(-target // step))
    return (per_block * params.c + extra) * step


def size_job(job, ratio, extra=0):
    """Set G of a job from its other settings."""
    job.g = job.qm * job.nl * 10**5
    job.g = job_g(derive(job), job.qm, job.nl, ratio, extra)
    return derive(job)


class Runner:
    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.lines = []
        self.start = time.time()

    def record(self, name, ok, detail=""):
        verdict = "PASS" if ok else "FAIL"
        self.lines.append(f"{verdict} {name}")
        if ok:
            self.passed += 1
        else:
            self.failed += 1
        elapsed = time.time() - self.start
        suffix = f" ({detail})" if detail else ""
        print(f"test-model: {elapsed:6.1f}s {verdict} {name}{suffix}", flush=True)

    def run(self, name, function, *args):
        try:
            ok, detail = function(*args)
        except Exception as error:  # a crash is a failure, never a skip
            ok, detail = False, f"{type(error).__name__}: {error}"
        self.record(name, ok, detail)


# Tables and arithmetic
def check_crc():
    rng = np.random.default_rng(SEED)
    for name in ("24A", "24B", "16"):
        for length in (1, 7, 8, 100, 1001):
            bits = rng.integers(0, 2, length)
            reference = nrCRCEncode(bits.reshape(-1, 1), name, 0)[:, 0]
            if not np.array_equal(crc.attach(bits, name), reference):
                return False, f"CRC{name} differs at length {length}"
            if not crc.check(reference, name):
                return False, f"CRC{name} check fails at length {length}"
    return True, "CRC16, CRC24A and CRC24B equal nrCRCEncode"


def check_segmentation():
    count = 0
    for bg in (1, 2):
        for a in list(range(1, 400, 7)) + list(range(400, 200000, 997)):
            a = valid_tbs(a, bg)
            params = derive(Job(tbs=a, bg=bg, g=10**6, qm=2, nl=1))
            if params.reject != REJ_NONE:
                continue
            info = getCBSInfo(a + params.tb_crc_len, bg)
            ours = (params.c, params.k_prime, params.zc, params.k, params.f)
            theirs = (info["C"], info["K"] - info["F"], info["Zc"], info["K"], info["F"])
            if tuple(int(v) for v in theirs) != ours:
                return False, f"BG{bg} A {a}: model {ours}, py3gpp {theirs}"
            count += 1
    return True, f"{count} sizes"


# Rate matching and recovery
def forced_info(bg):
    """nrDLSCHInfo with the base graph fixed, for nrRateRecoverLDPC."""

    def info(tbs, rate):
        length = 24 if tbs > 3824 else 16
        cbs = getCBSInfo(tbs + length, bg)
        columns = 66 if bg == 1 else 50
        return {
            "BGN": bg,
            "C": cbs["C"],
            "Zc": cbs["Zc"],
            "K": cbs["K"],
            "F": cbs["F"],
            "N": columns * cbs["Zc"],
            "L": length,
        }

    return info


def py3gpp_recover(f, params, job):
    """py3gpp's rate recovery of one transmission, fillers at +inf.

    py3gpp 0.6.0 fails when E is a multiple of Ncb' of two or more, so
    such a code block is recovered one full cycle at a time by its
    _rateRecover, after the model's de-interleaving.
    """
    py3gpp_recover_module.nrDLSCHInfo = forced_info(params.bg)
    multiple = any(e > params.ncb_eff and e % params.ncb_eff == 0 for e in params.e)
    if not multiple and not job.lbrm:
        return nrRateRecoverLDPC(
            np.asarray(f, dtype=np.float64), job.tbs, 0.5, job.rv, MODULATIONS[job.qm], job.nl
        )
    info = forced_info(params.bg)(job.tbs, 0.5)
    out = np.zeros((params.n, params.c))
    start = 0
    for r, count in enumerate(params.e):
        e = raterec.deinterleave(np.asarray(f[start : start + count], dtype=np.float64), job.qm)
        start += count
        if count > params.ncb_eff and count % params.ncb_eff == 0:
            for cycle in range(count // params.ncb_eff):
                part = e[cycle * params.ncb_eff : (cycle + 1) * params.ncb_eff]
                out[:, r] += _rateRecover(part, info, params.k0, params.ncb, 1)
            out[params.filler_start : params.filler_end, r] = np.inf
        else:
            out[:, r] = _rateRecover(e, info, params.k0, params.ncb, 1)
    return out


def model_buffers(jobs, packets, config=None):
    block = Block(config or Config())
    results = block.run(jobs, packets)
    context = block.contexts.slots[jobs[-1].slot]
    return results, context.halves[context.committed].buffers


def compare_recovered(model, reference, params, exact):
    """Compare one code block's stored buffer with py3gpp's recovery.

    Fillers must be +127 in the model where py3gpp has +inf (below Ncb).
    Elsewhere the values must be equal, or, when exact is False, equal to
    py3gpp's sum clipped to 127 wherever the sum cannot have saturated on
    the way (exact holds a mask of such positions instead).
    """
    filler = np.isinf(reference)
    below = np.arange(params.n) < params.ncb
    if not np.all(model[filler & below] == 127):
        return "filler position not +127"
    if np.any(np.isinf(reference[~filler])):
        return "py3gpp infinity outside the filler range"
    plain = ~filler
    if exact is True:
        wrong = plain & (model != reference)
    else:
        wrong = plain & exact & (model != np.clip(reference, -127, 127))
    if wrong.any():
        position = int(np.nonzero(wrong)[0][0])
        return f"position {position}: model {model[position]}, py3gpp {reference[position]}"
    return None


def chain_check(index, bg, a, chain, saturate):
    """Transmit a chain of jobs on one slot and compare the stored buffer."""
    rng = np.random.default_rng(SEED + index)
    first = derive(Job(tbs=a, bg=bg, g=10**6, qm=2, nl=1))
    bits = transmit.transport_block(a, rng)
    coded, _ = transmit.encode(bits, first)
    jobs, packets, llr_sets = [], [], []
    total = 0
    for qm, nl, ratio, rv in chain:
        job = Job(tbs=a, bg=bg, rv=rv, new_data=not jobs, qm=qm, nl=nl, slot=3, tag=len(jobs))
        params = size_job(job, ratio, extra=index % derive(Job(tbs=a, bg=bg, g=1 << 20)).c)
        g = job.g
        if params.reject != REJ_NONE:
            raise RuntimeError(f"job rejected with code {params.reject}")
        total += max(-(-e // params.ncb_eff) for e in params.e)
        jobs.append(job)

        # Encoder-side view against py3gpp's rate matcher
        f_bits = transmit.select(coded, params, qm)
        if nl == 1:
            theirs = nrRateMatchLDPC(coded.astype(np.int64), g, rv, MODULATIONS[qm], 1)
        else:
            theirs = np.concatenate(
                [
                    nrRateMatchLDPC(coded[:, r : r + 1].astype(np.int64), e, rv, MODULATIONS[qm], 1)
                    for r, e in enumerate(params.e)
                ]
            )
        if not np.array_equal(f_bits, theirs):
            return False, f"rate matching differs from nrRateMatchLDPC in job {len(jobs) - 1}"
        fillers = np.nonzero(coded[:, 0] < 0)[0]
        if not np.array_equal(fillers, np.arange(params.filler_start, params.filler_end)):
            return False, "filler positions differ from py3gpp's"
        llr_sets.append(f_bits)

    # LLRs small enough that no sum saturates, or the full range
    limit = max(1, 127 // total)
    values = []
    for bits_set in llr_sets:
        if saturate:
            llrs = rng.integers(-128, 128, len(bits_set))
        else:
            llrs = rng.integers(-limit, limit + 1, len(bits_set))
        values.append(llrs)
        packets.append(transmit.packet(llrs))
    _, buffers = model_buffers(jobs, packets)

    # py3gpp's recovery of every transmission, summed
    reference = 0
    positive = 0
    negative = 0
    for job, llrs in zip(jobs, values):
        params = derive(job)
        clean = np.maximum(llrs, -127)
        reference = reference + py3gpp_recover(clean, params, job)
        positive = positive + py3gpp_recover(np.maximum(clean, 0), params, job)
        negative = negative + py3gpp_recover(np.minimum(clean, 0), params, job)
    params = derive(jobs[-1])
    for r in range(params.c):
        if saturate:
            one_sign = (positive[:, r] == 0) | (negative[:, r] == 0)
            problem = compare_recovered(buffers[r], reference[:, r], params, one_sign)
        else:
            problem = compare_recovered(buffers[r], reference[:, r], params, True)
        if problem:
            return False, f"code block {r}: {problem}"
    description = ", ".join(f"Qm{q} Nl{n} rv{v}" for q, n, _, v in chain)
    return True, f"C {params.c} Zc {params.zc}, {description}"


def lbrm_check(index, bg, a, rv, cut):
    """Limited buffer against py3gpp's _rateRecover given the model's Ncb and k0."""
    rng = np.random.default_rng(SEED + 500 + index)
    base = derive(Job(tbs=a, bg=bg, g=10**6, qm=2, nl=1))
    ncb_target = {
        "filler": (base.filler_start + base.filler_end) // 2,
        "after": base.filler_end + base.zc // 2 + 1,
        "wrap": base.filler_end + 3 * base.zc + 1,
    }[cut]
    tbs_lbrm = -(-ncb_target * 2 * base.c // 3)
    job = Job(tbs=a, bg=bg, rv=rv, qm=2, nl=1, lbrm=True, tbs_lbrm=tbs_lbrm, slot=9)
    params = size_job(job, 0.7)
    if params.ncb >= params.n or params.ncb < params.filler_start:
        return False, f"Ncb {params.ncb} is not truncated past the filler start"
    llrs = rng.integers(-20, 21, job.g)
    _, buffers = model_buffers([job], [transmit.packet(llrs)])
    reference = py3gpp_recover(llrs, params, job)
    for r in range(params.c):
        problem = compare_recovered(buffers[r], reference[:, r], params, True)
        if problem:
            return False, f"code block {r}: {problem}"
    if np.any(buffers[0][params.ncb :] != 0):
        return False, "positions at or beyond Ncb not zero"
    return True, f"Ncb {params.ncb} of N {params.n}, Ncb' {params.ncb_eff}, k0 {params.k0}"


# Decoding
def decode_check(index, bg, a, qm, nl, ratio, snr_db):
    rng = np.random.default_rng(SEED + 1000 + index)
    job = Job(tbs=a, bg=bg, qm=qm, nl=nl, rv=0, slot=1)
    params = size_job(job, ratio)
    bits = transmit.transport_block(a, rng)
    coded, _ = transmit.encode(bits, params)
    f_bits = transmit.select(coded, params, qm)
    if snr_db is None:
        llrs = transmit.noiseless_llrs(f_bits, 40)
    else:
        llrs = transmit.awgn_llrs(f_bits, snr_db, rng)
    began = time.time()
    result = Block().run([job], [transmit.packet(llrs)])[0]
    seconds = time.time() - began
    ok = result.tb_ok and all(result.cb_ok) and np.array_equal(result.payload, bits)
    channel = "noiseless" if snr_db is None else f"{snr_db} dB"
    detail = (
        f"BG{bg} Zc {params.zc} C {params.c} {channel}, iterations {result.iterations}, "
        f"{seconds:.2f} s"
    )
    return ok, detail


def reference_decode(posterior, bg, zc, active, max_iter, offset, check_bits, crc_name):
    """The specification's layer update, one lane at a time."""
    table = tables.base_graph(bg, tables.set_index(zc))
    rows = decoder.schedule(bg, active)
    edges = {m: [j for j in range(table.shape[1]) if table[m, j] >= 0] for m in rows}
    message = {m: [[0] * zc for _ in edges[m]] for m in rows}
    p = [int(v) for v in posterior]

    def sat(value):
        return max(-511, min(511, value))

    def address(m, j, z):
        return j * zc + (z + int(table[m, j]) % zc) % zc

    def parity_fails():
        for m in rows:
            for z in range(zc):
                if sum(p[address(m, j, z)] < 0 for j in edges[m]) % 2:
                    return True
        return False

    def crc_ok():
        return crc.check(np.array([v < 0 for v in p[:check_bits]], dtype=np.uint8), crc_name)

    for iteration in range(1, max_iter + 1):
        failed = False
        for m in rows:
            for z in range(zc):
                read = [p[address(m, j, z)] for j in edges[m]]
                q = [sat(read[e] - message[m][e][z]) for e in range(len(read))]
                size = [min(abs(v), 63) for v in q]
                first = size.index(min(size))
                second = min(size[e] for e in range(len(size)) if e != first)
                parity = sum(v < 0 for v in q) % 2
                failed |= sum(v < 0 for v in read) % 2 == 1
                for e, j in enumerate(edges[m]):
                    magnitude = max((second if e == first else size[first]) - offset, 0)
                    negative = (parity ^ (q[e] < 0)) == 1
                    new = -magnitude if negative else magnitude
                    message[m][e][z] = new
                    value = sat(q[e] + new)
                    failed |= (value < 0) != (read[e] < 0)
                    p[address(m, j, z)] = value
        if not failed and (crc_ok() or iteration == max_iter):
            return p, crc_ok(), iteration
    if parity_fails():
        return p, False, max_iter
    return p, crc_ok(), max_iter


def bit_exact_check(index, bg, zc, rate, snr_db, max_iter, offset):
    rng = np.random.default_rng(SEED + 2000 + index)
    a = tbs_for(bg, zc, 1, "some" if bg == 1 else "many")
    job = Job(tbs=a, bg=bg, qm=1, nl=1, rv=0, max_iter=max_iter)
    job.g = int(derive(Job(tbs=a, bg=bg, g=1 << 20, qm=1)).k_prime / rate)
    params = derive(job)
    bits = transmit.transport_block(a, rng)
    coded, _ = transmit.encode(bits, params)
    llrs = transmit.awgn_llrs(transmit.select(coded, params, 1), snr_db, rng)
    combined = raterec.recover(llrs, params, 1).astype(np.int64)
    combined[params.filler_start : params.filler_end] = 127
    posterior = decoder.initial_posteriors(combined, params)
    coverage = raterec.covered_columns(params, job.g, tables.CODEWORD_COLUMNS[bg])
    from sxmodel.block import active_rows

    active = active_rows(coverage, bg)
    ours = decoder.decode_block(posterior, bg, zc, active, max_iter, offset, params.k_prime, params.tb_crc)
    p, passed, iterations = reference_decode(
        posterior, bg, zc, active, max_iter, offset, params.k_prime, params.tb_crc
    )
    hard = (np.array(p) < 0).astype(np.uint8)
    same = np.array_equal(hard, ours.hard) and passed == ours.passed and iterations == ours.iterations
    detail = f"BG{bg} Zc {zc}, {iterations} iterations, {'pass' if passed else 'fail'}"
    return same, detail


def worst_decode_time():
    rng = np.random.default_rng(SEED + 6000)
    job = Job(tbs=8424, bg=1, g=25344, qm=2, max_iter=8)
    params = derive(job)
    coded, _ = transmit.encode(transmit.transport_block(job.tbs, rng), params)
    llrs = transmit.awgn_llrs(transmit.select(coded, params, 2), -6.0, rng)
    began = time.time()
    Block().run([job], [transmit.packet(llrs)])
    return time.time() - began


# HARQ and the result format
def harq_rules_check():
    table = harq.ContextTable(4)
    mismatch, read, write = table.start(0, 0, True, 2, 36, 1)
    assert (mismatch, read, write) == (False, None, 0)
    table.store(0, write, harq.Half(2, 36, 1, None, []), True, False)
    mismatch, read, write = table.start(0, 0, False, 2, 36, 1)
    assert (read, write) == (0, 0), "same epoch reads and writes the pending half"
    table.commit(0)
    assert table.slots[0].committed == 0
    mismatch, read, write = table.start(0, 1, False, 2, 40, 1)
    assert mismatch, "a different Zc must mismatch"
    mismatch, read, write = table.start(0, 1, False, 2, 36, 1)
    assert (read, write) == (0, 1)
    table.store(0, write, harq.Half(2, 36, 1, None, []), False, True)
    table.commit(1)
    assert table.slots[0].committed == 0, "a write error keeps the old half"
    mismatch, read, write = table.start(0, 2, True, 2, 36, 1)
    table.store(0, write, harq.Half(2, 36, 1, None, []), True, True)
    table.commit(2)
    assert table.slots[0].committed is None, "a new-data write error empties the slot"
    mismatch, read, write = table.start(0, 3, False, 2, 36, 1)
    assert read is None
    table.store(0, write, harq.Half(2, 36, 1, None, []), False, False)
    table.abort({3})
    assert table.slots[0].pending is None and table.slots[0].halves[write] is None
    try:
        table.start(1, 4, True, 2, 36, 1)
        table.start(1, 5, True, 2, 36, 1)
        return False, "a slot pending in an older epoch did not hold the job"
    except RuntimeError:
        pass
    return True, "pending, commit, write-error, emptying, mismatch and abort rules"


def soft_buffer_fault_check():
    """A read error erases one burst, a write error keeps the slot from flipping."""
    rng = np.random.default_rng(SEED + 3000)
    a = tbs_for(2, 384, 1, "some")
    first = Job(tbs=a, bg=2, rv=0, qm=2, slot=5, tag=0)
    size_job(first, 0.9)
    again = Job(tbs=a, bg=2, rv=2, new_data=False, g=first.g, qm=2, slot=5, tag=1)
    packets = [transmit.packet(rng.integers(-5, 6, first.g)) for _ in range(2)]
    config = Config()
    layout = config.layout()
    burst = 3 * harq.BURST_BYTES
    faults = Faults(read={layout.address(5, h, 0, burst) for h in (0, 1)})
    clean_block = Block(config)
    clean = clean_block.run([first, again], packets)
    faulty_block = Block(config, faults)
    faulty = faulty_block.run([first, again], packets)
    if faulty[1].errors != ERR_SB_READ or clean[1].errors:
        return False, f"error flags {faulty[1].errors:#x} and {clean[1].errors:#x}"
    context = faulty_block.contexts.slots[5]
    stored = context.halves[context.committed].buffers[0]
    reference = clean_block.contexts.slots[5].halves[clean_block.contexts.slots[5].committed].buffers[0]
    window = slice(burst, burst + harq.BURST_BYTES)
    only_new = raterec.recover(np.maximum(packets[1].ravel()[: again.g], -127), derive(again), 2)
    if not np.array_equal(stored[window], only_new[window]):
        return False, "erased burst does not hold the new LLRs alone"
    if not np.array_equal(np.delete(stored, np.s_[window]), np.delete(reference, np.s_[window])):
        return False, "positions outside the erased burst changed"

    # Write error on the retransmission: the committed half stays the first job's
    faults = Faults(write={layout.address(5, h, 0, burst) for h in (0, 1)})
    third = Job(tbs=a, bg=2, rv=3, new_data=False, g=first.g, qm=2, slot=5, tag=2)
    block = Block(config, faults)
    results = block.run([first, again, third], packets + [packets[0]])
    flags = [r.errors for r in results]
    if not flags[1] & ERR_SB_WRITE:
        return False, f"write error not reported: {flags}"
    if results[2].read_half != results[1].read_half:
        return False, "the slot flipped after a write error"

    # Same epoch: the third job reads the failed half in place as zeros
    block = Block(config, Faults(write={layout.address(5, 1, 0, burst)}))
    results = block.run([first, again, third], packets + [packets[0]], epochs=[0, 1, 1])
    third_params = derive(third)
    alone = raterec.recover(np.maximum(packets[0].ravel()[: third.g], -127), third_params, 2)
    alone[third_params.filler_start : min(third_params.filler_end, third_params.ncb)] = raterec.LLR_MAX
    alone[third_params.ncb :] = 0
    stored = block.contexts.slots[5].halves[results[2].write_half]
    if results[2].read_half is not None or not results[2].errors & ERR_SB_WRITE:
        return False, "a job reading a failed half in place read it or lost the error"
    if not np.array_equal(stored.buffers[0], alone):
        return False, "a job reading a failed half in place combined stored values"
    if block.contexts.slots[5].committed != results[0].write_half:
        return False, "the slot flipped after an in-place read of a failed half"
    return True, "read erasure, error flags, the no-flip rule and in-place reads of a failed half"


def abort_resubmit_check():
    """After an abort and resubmission the MAC keeps what a clean run gives."""
    from sxmodel.mac import Mac

    rng = np.random.default_rng(SEED + 5000)
    a = tbs_for(2, 36, 1, "many")
    plan = [(1, 0, True), (2, 0, True), (1, 2, False), (3, 0, True), (1, 3, False)]
    jobs, packets = [], []
    coded = {}
    for number, (slot, rv, new_data) in enumerate(plan):
        job = Job(tbs=a, bg=2, rv=rv, new_data=new_data, qm=2, slot=slot, tag=number)
        params = size_job(job, 3.0)
        if slot not in coded:
            coded[slot] = transmit.encode(transmit.transport_block(a, rng), params)[0]
        llrs = transmit.awgn_llrs(transmit.select(coded[slot], params, 2), -1.0, rng)
        jobs.append(job)
        packets.append(transmit.packet(llrs))
    clean_block = Block()
    clean = clean_block.run(jobs, packets)

    # Epoch 1 aborts, job 4 is cancelled, the MAC resends jobs 2 to 4
    block = Block()
    epochs = [0, 0, 1, 1, 2]
    first = block.run(jobs, packets, epochs=epochs, aborted={1}, cancelled={4})
    mac = Mac()
    for result in first[:2]:
        mac.result(result, 0)
    mac.commit(0)
    for result in first[2:]:
        mac.result(result, epochs[result.index])
    mac.abort(1, 1)
    if [r.index for r in mac.released] != [0, 1] or mac.resubmit != [2, 3, 4]:
        return False, f"released {[r.index for r in mac.released]}, resubmit {mac.resubmit}"
    again = block.run([jobs[i] for i in mac.resubmit], [packets[i] for i in mac.resubmit])
    for result in again:
        mac.result(result, 9)
    mac.commit(9)
    for kept, reference in zip(mac.released, clean):
        fields = ("cb_ok", "iterations", "errors", "tb_ok", "outcome")
        if any(getattr(kept, f) != getattr(reference, f) for f in fields):
            return False, f"job {reference.index} differs after resubmission"
        if not np.array_equal(kept.payload, reference.payload):
            return False, f"job {reference.index} payload differs after resubmission"
    for slot in (1, 2, 3):
        ours = block.contexts.slots[slot]
        theirs = clean_block.contexts.slots[slot]
        ours = ours.halves[ours.committed].buffers[0]
        theirs = theirs.halves[theirs.committed].buffers[0]
        if not np.array_equal(ours, theirs):
            return False, f"slot {slot} soft buffer differs after resubmission"
    iterations = [r.iterations[0] for r in clean]
    return True, f"iterations {iterations}, results and soft buffers as without the abort"


def packet_check():
    rng = np.random.default_rng(SEED + 4000)
    a = tbs_for(2, 36, 1, "many")
    job = Job(tbs=a, bg=2, qm=2, slot=17, tag=0xBEEF)
    size_job(job, 0.5)
    bits = transmit.transport_block(a, rng)
    coded, _ = transmit.encode(bits, derive(job))
    llrs = transmit.noiseless_llrs(transmit.select(coded, derive(job), 2))
    short = transmit.packet(llrs)[:-1]
    long = transmit.packet(llrs, len(transmit.packet(llrs)) + 2, rng)
    results = Block().run([job, job, job], [transmit.packet(llrs), short, long])
    beats = results[0].packet()
    header, trailer = beats[0][1], beats[-1][1]
    checks = [
        len(beats) == 2 + -(-a // 256),
        header & 0xF == 1,
        (header >> 32) & 0xFFFF == 0xBEEF,
        (header >> 48) & 0xFF == 17,
        (header >> 64) & 0x1FFFFF == a,
        (trailer >> 16) & 1 == 1,
        (trailer >> 32) & 0xFF == 1,
        (trailer >> 64) & 1 == 1,
        [b[0] for b in beats] == [0] * (len(beats) - 1) + [1],
        results[1].errors == 1,
        results[2].errors == 2,
        np.array_equal(results[2].payload, bits),
    ]
    status = results[1].status_words()
    checks += [
        status[0] & 7 == 4,
        (status[0] >> 16) & 0x1F == 1,
        (status[0] >> 24) & 0xFF == 1,
        status[1] & 0xFFFF == 0xBEEF,
        (status[1] >> 16) & 0xFF == 17,
        (status[1] >> 24) & 0x3F == results[1].max_iterations,
        status[2] & 1 == int(results[1].cb_ok[0]),
        status[7] & 1 == int(results[1].tb_ok),
    ]
    payload = 0
    for position, (_, value) in enumerate(beats[1:-1]):
        payload |= value << (256 * position)
    checks.append(all(((payload >> i) & 1) == bits[i] for i in range(a)))
    return all(checks), f"field checks {''.join('1' if c else '0' for c in checks)}"


def committed_cases_check(out):
    """Committed cases must be what the generator writes today."""
    import gen_cases

    root = Path(__file__).resolve().parents[1] / "tests" / "cases"
    suites = sorted(p.name for p in root.glob("*") if p.name in gen_cases.SUITES)
    if not suites:
        return False, "no committed suite under dv/tests/cases"
    stale = []
    for suite in suites:
        gen_cases.write_suite(suite, out, quiet=True)
        for case in sorted((root / suite).iterdir()):
            for file in sorted(case.iterdir()):
                fresh = out / suite / case.name / file.name
                if not fresh.exists() or fresh.read_bytes() != file.read_bytes():
                    stale.append(f"{suite}/{case.name}/{file.name}")
    if stale:
        return False, f"regenerate with gen_cases.py: {', '.join(stale[:4])}"
    return True, f"suites {', '.join(suites)}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", type=Path, required=True)
    parser.add_argument("--build", type=Path, required=True)
    args = parser.parse_args()
    runner = Runner()
    print(f"test-model: layer order {tables.layer_order_name()}", flush=True)

    runner.run("crc", check_crc)
    runner.run("segmentation", check_segmentation)

    # Rate recovery and combining against py3gpp
    blocks = transport_blocks()
    choice = settings()
    for index, (bg, a) in enumerate(blocks):
        chain = [next(choice) for _ in range(1 + index % 3)]
        if index % 4 == 0:
            chain[0] = (chain[0][0], chain[0][1], chain[0][2], 0)
        runner.run(f"recover_bg{bg}_a{a}", chain_check, index, bg, a, chain, False)
        if index % 3 == 0:
            runner.run(f"saturate_bg{bg}_a{a}", chain_check, index, bg, a, chain[:1], True)

    # DR-1 points: filler crossing, E = 2 Ncb' with Qm 2, Zc 2 and 36
    runner.run("dr1_filler_run", chain_check, 90, 1, 16136, [(2, 1, 1.0, 0)], False)
    runner.run("dr1_twice_ncb", chain_check, 91, 1, 16136, [(2, 1, 0.5, 2)], False)
    runner.run("dr1_zc2", chain_check, 92, 1, tbs_for(1, 2, 1, "some"), [(2, 1, 0.5, 3)], False)
    runner.run("dr1_zc36", chain_check, 93, 2, tbs_for(2, 36, 1, "many"), [(2, 1, 0.5, 3)], False)

    # Limited buffer, Ncb inside the filler range, just past it and wrapping
    for index, (bg, a, rv, cut) in enumerate(
        [
            (2, tbs_for(2, 36, 1, "many"), 3, "filler"),
            (2, tbs_for(2, 384, 1, "some"), 3, "after"),
            (1, tbs_for(1, 104, 1, "many"), 2, "wrap"),
            (1, 16136, 3, "filler"),
        ]
    ):
        runner.run(f"lbrm_bg{bg}_a{a}_{cut}", lbrm_check, index, bg, a, rv, cut)

    # Decoding noiseless and mildly noisy codewords
    for index, (bg, zc, blocks_, qm, nl, ratio, snr) in enumerate(
        [
            (1, 2, 1, 2, 1, 0.4, None),
            (1, 3, 1, 4, 2, 0.5, 4.0),
            (1, 384, 1, 2, 1, 0.8, None),
            (1, 384, 2, 6, 3, 0.6, 2.0),
            (1, 104, 1, 8, 4, 0.5, 3.0),
            (2, 5, 1, 1, 1, 0.3, None),
            (2, 15, 1, 2, 2, 0.5, 4.0),
            (2, 36, 1, 2, 1, 0.5, 2.5),
            (2, 384, 1, 4, 1, 0.7, None),
            (2, 384, 3, 2, 4, 0.5, 2.0),
        ]
    ):
        a = tbs_for(bg, zc, blocks_, "some" if bg == 1 or zc > 100 else "many")
        name = f"decode_bg{bg}_zc{zc}_c{blocks_}_{'clean' if snr is None else 'noisy'}"
        runner.run(name, decode_check, index, bg, a, qm, nl, ratio, snr)

    # The vectorized decoder against a lane-by-lane rendering of the rules
    for index, (bg, zc, rate, snr, iterations, offset) in enumerate(
        [
            (1, 2, 0.5, -2.0, 8, 1),
            (2, 3, 0.5, -1.0, 6, 2),
            (2, 5, 0.75, 0.0, 10, 0),
            (1, 7, 0.5, -2.0, 8, 1),
            (2, 11, 0.5, 0.0, 4, 1),
            (2, 15, 0.75, 2.0, 3, 3),
            (1, 13, 0.75, 2.0, 8, 1),
            (2, 7, 0.6, 0.0, 1, 1),
        ]
    ):
        name = f"bit_exact_bg{bg}_zc{zc}"
        runner.run(name, bit_exact_check, index, bg, zc, rate, snr, iterations, offset)

    # Report the time of the longest decode, BG1 Zc 384 with every row for 8 iterations
    print(f"test-model: BG1 Zc 384 decode of 46 rows for 8 iterations took {worst_decode_time():.2f} s")

    runner.run("harq_rules", harq_rules_check)
    runner.run("soft_buffer_faults", soft_buffer_fault_check)
    runner.run("abort_resubmit", abort_resubmit_check)
    runner.run("result_packet", packet_check)
    runner.run("committed_cases", committed_cases_check, args.build / "committed")

    args.results.parent.mkdir(parents=True, exist_ok=True)
    args.results.write_text("\n".join(runner.lines) + "\n")
    print(f"{runner.passed} passed, {runner.failed} failed")
    return 1 if runner.failed else 0


if __name__ == "__main__":
    sys.exit(main())
