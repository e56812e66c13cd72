"""Transmit side for stimulus: py3gpp coding, bit selection and an AWGN channel."""

import numpy as np
from py3gpp import nrCodeBlockSegmentLDPC, nrCRCEncode, nrLDPCEncode
from py3gpp.nrLDPCEncode import _encode, _gen_submat, _load_basegraph

from . import crc, raterec, tables

# Channel LLR units per natural LLR unit, so one LSB is 0.5
LLR_SCALE = 2.0


def ldpc_encode(blocks, bg):
    """py3gpp's LDPC encoder with the right shift table on every graph.

    py3gpp 0.6.0 picks the shift-table set from K / Kb, which on BG2 with
    K <= 640 is not the set of Zc and fails or encodes another code. Those
    lifting sizes call py3gpp's own encoder routine with the set of Zc.
    """
    k = blocks.shape[0]
    zc = k // tables.SYSTEMATIC_COLUMNS[bg]
    if bg == 1 or k > 640:
        return nrLDPCEncode(blocks, bg)
    table = _load_basegraph(tables.set_index(zc), bg)
    parts = _gen_submat(table, tables.SYSTEMATIC_COLUMNS[bg], zc, bg)
    fillers = blocks[:, 0] == -1
    coded = np.zeros(((tables.CODEWORD_COLUMNS[bg]) * zc, blocks.shape[1]), dtype=np.int8)
    for column in range(blocks.shape[1]):
        message = np.where(fillers, 0, blocks[:, column])
        coded[:, column] = np.asarray(_encode(message, *parts)).ravel()
    coded[np.r_[fillers, np.zeros(coded.shape[0] - k, dtype=bool)], :] = -1
    return coded[2 * zc :, :]


def transport_block(a, rng):
    return rng.integers(0, 2, a, dtype=np.int64)


def encode(bits, params):
    """TB CRC, segmentation with CB CRCs and LDPC coding, all by py3gpp.

    Returns the codewords in the punctured domain (N by C, fillers -1) and
    the full codewords including the punctured columns (fillers 0).
    """
    with_crc = nrCRCEncode(np.asarray(bits).reshape(-1, 1), params.tb_crc, 0)[:, 0]
    blocks = nrCodeBlockSegmentLDPC(with_crc, params.bg)
    coded = ldpc_encode(blocks, params.bg)
    message = np.where(blocks < 0, 0, blocks)
    full = np.concatenate([message[: 2 * params.zc, :], np.where(coded < 0, 0, coded)])
    return coded, full.astype(np.uint8)


def encode_many(transport_blocks, params):
    """Encode many transport blocks in one py3gpp call, for simulation.

    The TB CRC comes from the model's CRC, which test-model checks against
    nrCRCEncode. Returns one punctured-domain codeword array per block.
    """
    blocks = [
        nrCodeBlockSegmentLDPC(crc.attach(bits, params.tb_crc), params.bg) for bits in transport_blocks
    ]
    coded = ldpc_encode(np.hstack(blocks), params.bg)
    return np.split(coded, len(blocks), axis=1)


def select(coded, params, qm):
    """The job's G bits in code-block order, f sequence per code block."""
    return np.concatenate(
        [raterec.rate_match(coded[:, r], params, count, qm) for r, count in enumerate(params.e)]
    )


def awgn_llrs(bits, snr_db, rng, scale=LLR_SCALE):
    """BPSK-equivalent AWGN LLRs quantized to 8 bits with saturation.

    snr_db is Es/N0 of one bit. The natural LLR is 2y / sigma^2 with
    y = 1 - 2c + n and sigma^2 = 1 / (2 Es/N0).
    """
    natural = natural_llrs(bits, snr_db, rng)
    return quantize(natural, scale)


def natural_llrs(bits, snr_db, rng):
    snr = 10.0 ** (snr_db / 10.0)
    sigma2 = 1.0 / (2.0 * snr)
    symbols = 1.0 - 2.0 * np.asarray(bits, dtype=np.float64)
    received = symbols + rng.normal(0.0, np.sqrt(sigma2), symbols.shape)
    return 2.0 * received / sigma2


def quantize(natural, scale=LLR_SCALE):
    return np.clip(np.rint(natural * scale), -127, 127).astype(np.int64)


def noiseless_llrs(bits, magnitude=64):
    return np.where(np.asarray(bits) == 0, magnitude, -magnitude).astype(np.int64)


def packet(llrs, beats=None, rng=None):
    """LLRs laid into 64-LLR beats. More beats than needed carry random LLRs."""
    needed = -(-len(llrs) // 64)
    beats = needed if beats is None else beats
    data = np.zeros(max(beats, needed) * 64, dtype=np.int64)
    data[: len(llrs)] = llrs
    if beats > needed and rng is not None:
        data[needed * 64 :] = rng.integers(-128, 128, (beats - needed) * 64)
    return data[: beats * 64].reshape(beats, 64)
