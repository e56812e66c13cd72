"""Bit selection, de-interleaving, rate recovery and coverage."""

import numpy as np

LLR_MAX = 127
CHUNK = 64


def saturate(values, limit=LLR_MAX):
    return np.clip(values, -limit, limit)


def walk(params, count):
    """Circular-buffer position of each of count consecutive e indices."""
    positions = np.arange(params.ncb)
    keep = (positions < params.filler_start) | (positions >= params.filler_end)
    ring = positions[keep]
    ring = np.concatenate([ring[ring >= params.k0], ring[ring < params.k0]])
    return ring[np.arange(count) % len(ring)]


def covered_positions(params, count):
    """Positions reached by a transmission of count LLRs, skipped fillers included."""
    covered = np.zeros(params.n, dtype=bool)
    if count >= params.ncb_eff:
        covered[: params.ncb] = True
        return covered
    last = int(walk(params, count)[-1])
    if last >= params.k0:
        covered[params.k0 : last + 1] = True
    else:
        covered[params.k0 : params.ncb] = True
        covered[: last + 1] = True
    return covered


def covered_columns(params, count, columns=68):
    """Columns of the positions reached, as a mask over codeword columns."""
    mask = np.zeros(columns, dtype=bool)
    reached = np.nonzero(covered_positions(params, count))[0]
    mask[2 + reached // params.zc] = True
    return mask


def deinterleave(f, qm):
    """e[i E/Qm + j] = f[i + j Qm]."""
    f = np.asarray(f)
    return f.reshape(-1, qm).T.ravel()


def interleave(e, qm):
    """f[i + j Qm] = e[i E/Qm + j], the transmit side."""
    e = np.asarray(e)
    return e.reshape(qm, -1).T.ravel()


def accumulation_order(count, qm):
    """e indices in the order they are accumulated: chunks of 64 j, then row, then j."""
    rows = count // qm
    index = np.arange(count).reshape(qm, rows)
    parts = [index[:, start : start + CHUNK].ravel() for start in range(0, rows, CHUNK)]
    return np.concatenate(parts) if parts else np.zeros(0, dtype=np.int64)


def recover(f, params, qm):
    """Accumulate one code block's LLRs into its circular buffer.

    Returns int16 values over the N positions, zero where nothing landed.
    Fillers are not set here.
    """
    f = np.asarray(f, dtype=np.int64)
    count = len(f)
    e = deinterleave(f, qm)
    order = accumulation_order(count, qm)
    positions = walk(params, count)[order]
    values = e[order]

    # Add in rounds, each round one LLR per position in accumulation order
    buffer = np.zeros(params.n, dtype=np.int64)
    if count <= params.ncb_eff:
        buffer[positions] = saturate(values)
        return buffer.astype(np.int16)
    by_position = np.argsort(positions, kind="stable")
    sorted_positions = positions[by_position]
    starts = np.r_[0, np.nonzero(np.diff(sorted_positions))[0] + 1]
    group = np.repeat(starts, np.diff(np.r_[starts, len(sorted_positions)]))
    rounds = np.arange(len(sorted_positions)) - group
    for round_index in range(int(rounds.max()) + 1):
        chosen = by_position[rounds == round_index]
        target = positions[chosen]
        buffer[target] = saturate(buffer[target] + values[chosen])
    return buffer.astype(np.int16)


def rate_match(codeword, params, count, qm):
    """Transmit-side bit selection and interleaving of one code block.

    codeword holds the N bits of the punctured domain (position p is
    codeword bit p + 2 Zc). Returns the f sequence of count bits.
    """
    codeword = np.asarray(codeword)
    e = codeword[walk(params, count)]
    return interleave(e, qm)
