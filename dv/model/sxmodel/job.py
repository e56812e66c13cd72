"""Job descriptors, transport-block arithmetic and rejection."""

from dataclasses import dataclass, field

from . import tables

# Reject codes
REJ_NONE = 0
REJ_QM = 1
REJ_NL = 2
REJ_G_MULTIPLE = 3
REJ_CB_DIVISIBLE = 4
REJ_NO_LIFTING = 5
REJ_LBRM_ZERO = 6
REJ_HARQ_MISMATCH = 7
REJ_TBS_RANGE = 8
REJ_G_SHORT = 9
REJ_NCB_SHORT = 10
REJ_MAX_ITER = 11

REJECT_NAMES = {
    REJ_NONE: "none",
    REJ_QM: "QM",
    REJ_NL: "NL",
    REJ_G_MULTIPLE: "G_MULTIPLE",
    REJ_CB_DIVISIBLE: "CB_DIVISIBLE",
    REJ_NO_LIFTING: "NO_LIFTING",
    REJ_LBRM_ZERO: "LBRM_ZERO",
    REJ_HARQ_MISMATCH: "HARQ_MISMATCH",
    REJ_TBS_RANGE: "TBS_RANGE",
    REJ_G_SHORT: "G_SHORT",
    REJ_NCB_SHORT: "NCB_SHORT",
    REJ_MAX_ITER: "MAX_ITER",
}

KCB = {1: 8448, 2: 3840}
CB_CRC = 24
CB_MAX = 152
QM_VALID = (1, 2, 4, 6, 8)


@dataclass
class Job:
    """One descriptor as the host writes it. bg is 1 or 2."""

    tbs: int
    bg: int = 2
    rv: int = 0
    new_data: bool = True
    lbrm: bool = False
    g: int = 0
    qm: int = 2
    nl: int = 1
    tbs_lbrm: int = 0
    slot: int = 0
    max_iter: int = 0
    tag: int = 0


def pack_descriptor(job):
    """The four descriptor words."""
    word0 = (
        (job.tbs & 0x1FFFFF)
        | ((job.bg - 1) & 1) << 24
        | (job.rv & 3) << 25
        | int(job.new_data) << 27
        | int(job.lbrm) << 28
    )
    word1 = (job.g & 0xFFFFFF) | (job.qm & 0xF) << 24 | (job.nl & 0x7) << 28
    word2 = job.tbs_lbrm & 0xFFFFFF
    word3 = (job.slot & 0xFF) | (job.max_iter & 0x3F) << 8 | (job.tag & 0xFFFF) << 16
    return [word0, word1, word2, word3]


def unpack_descriptor(words):
    word0, word1, word2, word3 = words
    return Job(
        tbs=word0 & 0x1FFFFF,
        bg=1 + ((word0 >> 24) & 1),
        rv=(word0 >> 25) & 3,
        new_data=bool((word0 >> 27) & 1),
        lbrm=bool((word0 >> 28) & 1),
        g=word1 & 0xFFFFFF,
        qm=(word1 >> 24) & 0xF,
        nl=(word1 >> 28) & 0x7,
        tbs_lbrm=word2 & 0xFFFFFF,
        slot=word3 & 0xFF,
        max_iter=(word3 >> 8) & 0x3F,
        tag=(word3 >> 16) & 0xFFFF,
    )


@dataclass
class JobParams:
    """Everything the block derives from a descriptor."""

    reject: int = REJ_NONE
    bg: int = 2
    a: int = 0
    tb_crc: str = "16"
    tb_crc_len: int = 16
    b: int = 0
    c: int = 0
    b_prime: int = 0
    k_prime: int = 0
    kb: int = 0
    zc: int = 0
    ils: int = 0
    k: int = 0
    f: int = 0
    n: int = 0
    ncb: int = 0
    ncb_eff: int = 0
    filler_start: int = 0
    filler_end: int = 0
    k0: int = 0
    e: list = field(default_factory=list)
    max_iter: int = 0
    offset: int = 0

    @property
    def cb_crc(self):
        return self.c > 1


def _segment(bg, a):
    length = 24 if a > 3824 else 16
    b = a + length
    if b <= KCB[bg]:
        c = 1
        b_prime = b
    else:
        c = -(-b // (KCB[bg] - CB_CRC))
        b_prime = b + CB_CRC * c
    return length, b, c, b_prime


def _kb(bg, b):
    if bg == 1:
        return 22
    if b > 640:
        return 10
    if b > 560:
        return 9
    if b > 192:
        return 8
    return 6


def derive(job, offset=1, default_iter=8):
    """Parameters of a job, or the first matching reject code."""
    params = JobParams(bg=job.bg, a=job.tbs, offset=offset)
    params.max_iter = job.max_iter if job.max_iter else default_iter

    # Transport-block size range
    if job.tbs == 0:
        params.reject = REJ_TBS_RANGE
        return params
    length, b, c, b_prime = _segment(job.bg, job.tbs)
    params.tb_crc = "24A" if length == 24 else "16"
    params.tb_crc_len = length
    params.b, params.c, params.b_prime = b, c, b_prime
    if c > CB_MAX:
        params.reject = REJ_TBS_RANGE
        return params

    # Modulation, layers and G
    if job.qm not in QM_VALID:
        params.reject = REJ_QM
        return params
    if not 1 <= job.nl <= 4:
        params.reject = REJ_NL
        return params
    step = job.nl * job.qm
    if job.g % step:
        params.reject = REJ_G_MULTIPLE
        return params
    if job.g < c * step:
        params.reject = REJ_G_SHORT
        return params

    # Segmentation and lifting size
    if b_prime % c:
        params.reject = REJ_CB_DIVISIBLE
        return params
    params.k_prime = b_prime // c
    params.kb = _kb(job.bg, b)
    fits = [z for z in tables.lifting_sizes() if params.kb * z >= params.k_prime]
    if not fits:
        params.reject = REJ_NO_LIFTING
        return params
    zc = params.zc = fits[0]
    params.ils = tables.set_index(zc)
    params.k = tables.SYSTEMATIC_COLUMNS[job.bg] * zc
    params.f = params.k - params.k_prime
    params.n = (tables.CODEWORD_COLUMNS[job.bg] - 2) * zc
    params.filler_start = params.k_prime - 2 * zc
    params.filler_end = params.k - 2 * zc

    # Circular buffer size
    if job.lbrm and job.tbs_lbrm == 0:
        params.reject = REJ_LBRM_ZERO
        return params
    params.ncb = min(params.n, (3 * job.tbs_lbrm) // (2 * c)) if job.lbrm else params.n
    fillers_below = max(0, min(params.ncb, params.filler_end) - params.filler_start)
    params.ncb_eff = params.ncb - fillers_below
    if params.ncb_eff <= 0:
        params.reject = REJ_NCB_SHORT
        return params
    if params.max_iter == 0:
        params.reject = REJ_MAX_ITER
        return params

    # Rate matching
    q = job.g // step
    params.e = [step * (q // c) if r <= c - (q % c) - 1 else step * -(-q // c) for r in range(c)]
    params.k0 = (tables.k0_numerator(job.bg, job.rv) * params.ncb // params.n) * zc
    return params


def valid_tbs(a, bg):
    """The smallest size from a up whose B' divides into its code blocks."""
    while True:
        _, _, c, b_prime = _segment(bg, a)
        if b_prime % c == 0:
            return a
        a += 1


def tbs_for(bg, zc, blocks=1, fillers="some"):
    """A transport-block size whose code blocks use lifting size zc.

    fillers is "none" for K' = K, "some" for a few filler bits below Zc,
    or "many" for at least one filler column.
    """
    kb_rows = tables.SYSTEMATIC_COLUMNS[bg]
    for a in range(1, 1_300_000):
        length, b, c, b_prime = _segment(bg, a)
        if c < blocks:
            continue
        if c > blocks:
            break
        if b_prime % c:
            continue
        k_prime = b_prime // c
        kb = _kb(bg, b)
        fits = [z for z in tables.lifting_sizes() if kb * z >= k_prime]
        if not fits or fits[0] != zc:
            continue
        spare = kb_rows * zc - k_prime
        if fillers == "none" and spare == 0:
            return a
        if fillers == "some" and 0 < spare < zc:
            return a
        if fillers == "many" and spare >= zc:
            return a
    raise ValueError(f"no size for BG{bg} Zc {zc} with {blocks} blocks and {fillers} fillers")
