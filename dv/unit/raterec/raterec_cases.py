"""Test cases for the LLR intake and rate recovery."""

import numpy as np

from raterec_model import Desc, make_job

BG1, BG2 = 0, 1
QMS = (1, 2, 4, 6, 8)

# Random stalls on every port unless a case says otherwise
STALLS = {"valid_pct": 70, "job_pct": 60, "full_pct": 40, "read_pct": 80, "release_wait": 30}
SMALL = (-20, 20)
NO_MAP = (-127, 127)


def fit_tbs(target, bg):
    """Smallest transport-block size from target up whose B' divides into its code blocks."""
    tbs = target
    while True:
        crc = 24 if tbs > 3824 else 16
        b = tbs + crc
        kcb = 8448 if bg == BG1 else 3840
        c = 1 if b <= kcb else -(-b // (kcb - 24))
        if (b + (24 * c if c > 1 else 0)) % c == 0:
            return tbs
        tbs += 1


def ncb_eff(tbs, bg):
    """Ncb' of a single code block without limited buffer."""
    return make_job(Desc(tbs=tbs, bg=bg, qm=1, nl=1, rv=0, g=1 << 20), 0).ncb_eff


def uneven(unit, c, per_cb):
    """G that gives unequal E over c code blocks of about per_cb LLRs."""
    k = max(1, per_cb // unit)
    return unit * (c * k + (c // 2 if c > 1 else 0))


def job(**fields):
    options = {key: fields.pop(key) for key in list(fields)
               if key in ("llr_range", "extra_beats", "drop_beats", "cancel", "second_part")}
    options["desc"] = Desc(**fields)
    return options


def qm_layer_jobs():
    jobs = []
    for index, (qm, nl) in enumerate((q, n) for q in QMS for n in range(1, 5)):
        if index % 2:
            desc = dict(tbs=4000, bg=BG2, rv=index % 4)
        else:
            desc = dict(tbs=9000, bg=BG1, rv=index % 4)
        unit = qm * nl
        jobs.append(job(qm=qm, nl=nl, g=uneven(unit, 2, 3000 + 211 * index),
                        llr_range=NO_MAP, **desc))
    return jobs


def odd_zc_jobs():
    jobs = []
    for index, tbs in enumerate((2, 12, 24, 36, 48, 60, 72)):
        qm = QMS[index % len(QMS)]
        # Several passes over Ncb' with small LLRs so that nothing saturates
        jobs.append(job(tbs=tbs, bg=BG2, qm=qm, nl=1 + index % 2, rv=index % 4,
                        g=qm * (1 + index % 2) * (97 + 41 * index), llr_range=SMALL))
    return jobs


def back_to_back_jobs():
    settings = [
        dict(tbs=3000, bg=BG1, qm=8, nl=4, rv=2, g=uneven(32, 1, 9000)),
        dict(tbs=120, bg=BG2, qm=1, nl=1, rv=3, g=700, new_data=0),
        dict(tbs=fit_tbs(50000, BG2), bg=BG2, qm=6, nl=3, rv=1, g=uneven(18, 14, 600), lbrm=1, tbs_lbrm=40000),
        dict(tbs=20, bg=BG1, qm=2, nl=2, rv=0, g=4 * 200),
        dict(tbs=200, bg=BG2, qm=3, nl=1, rv=0, g=640),
        dict(tbs=16136, bg=BG1, qm=4, nl=1, rv=3, g=uneven(4, 2, 7000), lbrm=1, tbs_lbrm=12000),
        dict(tbs=900, bg=BG2, qm=2, nl=3, rv=1, g=uneven(6, 1, 2500)),
        dict(tbs=5000, bg=BG1, qm=6, nl=2, rv=2, g=uneven(12, 1, 4000)),
        dict(tbs=40, bg=BG2, qm=8, nl=1, rv=3, g=8 * 60),
        dict(tbs=30000, bg=BG1, qm=1, nl=4, rv=0, g=uneven(4, 4, 3000)),
    ]
    jobs = [job(**s) for s in settings]
    jobs[6]["cancel"] = True
    return jobs


def random_jobs(seed, count):
    """Jobs with every setting drawn at random, a few with wrong packet lengths."""
    rng = np.random.default_rng(seed)
    jobs = []
    while len(jobs) < count:
        bg = int(rng.integers(2))
        tbs = int(np.exp(rng.uniform(0, np.log(300000 if bg == BG1 else 120000))))
        if rng.random() < 0.9:
            tbs = fit_tbs(tbs, bg)
        qm = int(rng.choice(QMS)) if rng.random() > 0.05 else 3
        nl = int(rng.integers(1, 5))
        fields = dict(tbs=tbs, bg=bg, qm=qm, nl=nl, rv=int(rng.integers(4)),
                      g=qm * nl * 152000, new_data=int(rng.integers(2)))
        if rng.random() < 0.3:
            fields.update(lbrm=1, tbs_lbrm=int(rng.integers(1, 2 * tbs + 2)))
        probe = make_job(Desc(**fields), 0)
        if probe.c and probe.zc:
            n = (66 if bg == BG1 else 50) * probe.zc
            per_cb = int(rng.integers(1, int(2.5 * n) + 2))
            total = min(probe.c * per_cb, 40000)
            fields["g"] = qm * nl * max(probe.c, total // (qm * nl))
        else:
            fields["g"] = qm * nl * int(rng.integers(1, 200))
        entry = job(**fields)
        roll = rng.random()
        if roll < 0.08:
            entry["drop_beats"] = int(rng.integers(1, 20))
        elif roll < 0.16:
            entry["extra_beats"] = int(rng.integers(1, 4))
        elif roll < 0.22:
            entry["cancel"] = True
        jobs.append(entry)
    return jobs


CASES = [
    {
        "name": "qm_layers",
        "seed": 101,
        "xcheck": True,
        "tb": STALLS,
        "jobs": qm_layer_jobs(),
    },
    {
        "name": "zc2_bg1",
        "seed": 102,
        "tb": STALLS,
        "jobs": [
            job(tbs=8, bg=BG1, qm=2, nl=1, rv=0, g=100),
            job(tbs=20, bg=BG1, qm=4, nl=2, rv=1, g=8 * 61),
            job(tbs=28, bg=BG1, qm=1, nl=3, rv=2, g=3 * 150),
            job(tbs=28, bg=BG1, qm=6, nl=1, rv=3, g=6 * 77),
        ],
    },
    {
        "name": "zc_odd",
        "seed": 103,
        "xcheck": True,
        "tb": STALLS,
        "jobs": odd_zc_jobs(),
    },
    {
        "name": "zc36",
        "seed": 126,
        "xcheck": True,
        "tb": STALLS,
        "jobs": [
            job(tbs=700, bg=BG1, qm=4, nl=2, rv=1, g=8 * 250, llr_range=SMALL),
            job(tbs=270, bg=BG2, qm=6, nl=1, rv=3, g=6 * 300, llr_range=SMALL),
        ],
    },
    {
        "name": "zc384",
        "seed": 104,
        "xcheck": True,
        "tb": STALLS,
        "jobs": [
            job(tbs=8000, bg=BG1, qm=6, nl=1, rv=0, g=6 * 5000, llr_range=SMALL),
            job(tbs=3800, bg=BG2, qm=8, nl=2, rv=2, g=16 * 1500, llr_range=SMALL),
        ],
    },
    {
        "name": "rv_all",
        "seed": 105,
        "xcheck": True,
        "tb": STALLS,
        "jobs": [job(tbs=tbs, bg=bg, qm=4, nl=1, rv=rv, g=4 * (700 + 50 * rv), llr_range=NO_MAP)
                 for rv in range(4) for tbs, bg in ((1500, BG1), (700, BG2))],
    },
    {
        "name": "rv3_wrap",
        "seed": 106,
        "xcheck": True,
        "tb": STALLS,
        "jobs": [
            job(tbs=1200, bg=BG1, qm=2, nl=1, rv=3, g=2 * 1000, llr_range=NO_MAP),
            job(tbs=2000, bg=BG2, qm=4, nl=2, rv=3, g=8 * 700, llr_range=SMALL),
            job(tbs=60000, bg=BG1, qm=8, nl=1, rv=3, g=uneven(8, 8, 9000), llr_range=NO_MAP),
        ],
    },
    {
        "name": "lbrm_cut",
        "seed": 107,
        "tb": STALLS,
        "jobs": [job(tbs=7721, bg=BG1, qm=qm, nl=1, rv=rv, g=qm * (2600 + 700 * rv), lbrm=1,
                     tbs_lbrm=4867) for rv, qm in enumerate((2, 4, 6, 8))] + [
            job(tbs=1100, bg=BG2, qm=2, nl=2, rv=2, g=4 * 800, lbrm=1, tbs_lbrm=1300),
            job(tbs=29, bg=BG1, qm=2, nl=1, rv=3, g=2 * 30, lbrm=1, tbs_lbrm=38),
            job(tbs=29, bg=BG1, qm=1, nl=2, rv=2, g=2 * 45, lbrm=1, tbs_lbrm=38),
        ],
    },
    {
        "name": "k0_in_filler",
        "seed": 108,
        "tb": STALLS,
        "jobs": [
            job(tbs=34, bg=BG1, qm=2, nl=1, rv=1, g=2 * 40),
            job(tbs=54, bg=BG1, qm=1, nl=1, rv=1, g=300),
            job(tbs=54, bg=BG1, qm=4, nl=1, rv=1, g=4 * 50),
        ],
    },
    {
        "name": "filler_start",
        "seed": 109,
        "xcheck": True,
        "tb": STALLS,
        "jobs": [
            job(tbs=16136, bg=BG1, qm=4, nl=1, rv=0, g=4 * 6000, llr_range=NO_MAP),
            job(tbs=16136, bg=BG1, qm=2, nl=1, rv=0, g=2 * 8100, llr_range=NO_MAP),
            job(tbs=16136, bg=BG1, qm=8, nl=1, rv=1, g=8 * 3001, llr_range=NO_MAP),
        ],
    },
    {
        "name": "ncb_mod_small",
        "seed": 110,
        "tb": STALLS,
        "jobs": [
            job(tbs=16136, bg=BG1, qm=2, nl=1, rv=3, g=2 * 9000, lbrm=1, tbs_lbrm=6171),
            job(tbs=4000, bg=BG2, qm=4, nl=1, rv=1, g=4 * 2000, lbrm=1, tbs_lbrm=5588),
        ],
    },
    {
        # The whole filler range lies in position word 0, so the rank buffer
        # reads the words before and after the filler from one rank word
        "name": "filler_in_first_word",
        "seed": 126,
        "tb": STALLS,
        "jobs": [
            job(tbs=24, bg=BG1, qm=2, nl=1, rv=0, g=2 * 100),
            job(tbs=25, bg=BG1, qm=1, nl=1, rv=1, g=700),
            job(tbs=26, bg=BG1, qm=4, nl=1, rv=2, g=4 * 170, llr_range=NO_MAP),
            job(tbs=24, bg=BG1, qm=2, nl=1, rv=3, g=2 * 333, llr_range=NO_MAP),
        ],
    },
    {
        "name": "ncb_tiny",
        "seed": 111,
        "tb": STALLS,
        "jobs": [
            job(tbs=1, bg=BG2, qm=1, nl=1, rv=0, g=200, lbrm=1, tbs_lbrm=30),
            job(tbs=1, bg=BG2, qm=2, nl=1, rv=2, g=2 * 150, lbrm=1, tbs_lbrm=14),
            job(tbs=1, bg=BG2, qm=8, nl=1, rv=1, g=8 * 70, lbrm=1, tbs_lbrm=9),
            job(tbs=1, bg=BG2, qm=4, nl=1, rv=3, g=4 * 40, lbrm=1, tbs_lbrm=1),
        ],
    },
    {
        "name": "repetition",
        "seed": 112,
        "tb": STALLS,
        "jobs": [
            job(tbs=500, bg=BG2, qm=2, nl=1, rv=0, g=2 * ncb_eff(500, BG2)),
            job(tbs=500, bg=BG2, qm=2, nl=2, rv=2, g=2 * ncb_eff(500, BG2)),
            job(tbs=8, bg=BG1, qm=2, nl=1, rv=1, g=2 * ncb_eff(8, BG1)),
        ],
    },
    {
        "name": "repetition_nosat",
        "seed": 113,
        "xcheck": True,
        "tb": STALLS,
        "jobs": [
            job(tbs=500, bg=BG2, qm=2, nl=1, rv=0, g=2 * ncb_eff(500, BG2) + 40, llr_range=SMALL),
            job(tbs=400, bg=BG2, qm=2, nl=1, rv=1, g=2 * 3000 + 2, llr_range=SMALL),
        ],
    },
    {
        "name": "saturation",
        "seed": 114,
        "tb": STALLS,
        "jobs": [
            job(tbs=60, bg=BG2, qm=4, nl=1, rv=0, g=4 * 400, llr_range=(-128, -100)),
            job(tbs=60, bg=BG2, qm=2, nl=1, rv=2, g=2 * 500, llr_range=(90, 127)),
            job(tbs=300, bg=BG1, qm=6, nl=2, rv=3, g=12 * 300),
        ],
    },
    {
        "name": "packet_length",
        "seed": 115,
        "tb": STALLS,
        "jobs": [
            job(tbs=700, bg=BG2, qm=2, nl=1, rv=0, g=2 * 1000, drop_beats=10),
            job(tbs=700, bg=BG2, qm=4, nl=1, rv=1, g=4 * 700, extra_beats=3),
            job(tbs=700, bg=BG2, qm=6, nl=1, rv=2, g=6 * 300),
            job(tbs=3000, bg=BG1, qm=8, nl=1, rv=0, g=8 * 400, drop_beats=45),
            job(tbs=200, bg=BG2, qm=5, nl=1, rv=0, g=500, extra_beats=2),
            job(tbs=700, bg=BG2, qm=1, nl=1, rv=3, g=64 * 9, extra_beats=1),
            job(tbs=9000, bg=BG1, qm=2, nl=1, rv=0, g=uneven(2, 2, 3000), drop_beats=60),
        ],
    },
    {
        # Rejected and cancelled jobs count their packets against max(1, ceil(G / 64))
        # beats as decoded ones do, with decoded jobs between them
        "name": "undecoded_length",
        "seed": 128,
        "tb": STALLS,
        "jobs": [
            job(tbs=8000, bg=BG1, qm=2, nl=1, rv=0, g=2 * 3000),
            job(tbs=300, bg=BG2, qm=3, nl=1, rv=0, g=800, extra_beats=3),
            job(tbs=300, bg=BG2, qm=3, nl=1, rv=0, g=800, drop_beats=4),
            job(tbs=700, bg=BG2, qm=4, nl=1, rv=1, g=4 * 700, drop_beats=20, cancel=True),
            job(tbs=700, bg=BG2, qm=2, nl=1, rv=2, g=2 * 700, extra_beats=1, cancel=True),
            job(tbs=700, bg=BG2, qm=2, nl=1, rv=0, g=2 * 700, drop_beats=3),
            job(tbs=700, bg=BG2, qm=6, nl=1, rv=3, g=6 * 100, cancel=True),
            job(tbs=300, bg=BG2, qm=5, nl=1, rv=0, g=640),
            job(tbs=300, bg=BG2, qm=2, nl=1, rv=0, g=0),
            job(tbs=300, bg=BG2, qm=2, nl=1, rv=0, g=0, extra_beats=1),
            job(tbs=300, bg=BG2, qm=2, nl=1, rv=0, g=65, drop_beats=1),
            job(tbs=300, bg=BG2, qm=2, nl=1, rv=0, g=2 * 500, extra_beats=2),
            job(tbs=700, bg=BG2, qm=4, nl=1, rv=1, g=4 * 640, extra_beats=1, cancel=True),
            job(tbs=700, bg=BG2, qm=4, nl=1, rv=1, g=4 * 300),
        ],
    },
    {
        "name": "tiny_code_blocks",
        "seed": 116,
        "tb": STALLS,
        "jobs": [
            job(tbs=fit_tbs(400000, BG1), bg=BG1, qm=2, nl=1, rv=0, g=2 * (48 * 3 + 20)),
            job(tbs=fit_tbs(100000, BG2), bg=BG2, qm=8, nl=2, rv=1, g=16 * 27),
            job(tbs=fit_tbs(100000, BG2), bg=BG2, qm=1, nl=1, rv=2, g=27 * 5 + 9),
            job(tbs=1280424, bg=BG1, qm=2, nl=1, rv=3, g=2 * (152 + 70)),
        ],
    },
    {
        "name": "back_to_back",
        "seed": 117,
        "tb": {"valid_pct": 100, "job_pct": 100, "full_pct": 100, "read_pct": 100},
        "jobs": back_to_back_jobs(),
    },
    {
        "name": "back_to_back_stalls",
        "seed": 118,
        "tb": {"valid_pct": 35, "job_pct": 30, "full_pct": 15, "read_pct": 60, "release_wait": 80},
        "jobs": back_to_back_jobs(),
    },
    {
        # The first code block is one full run, which waits for its job's
        # setup, and the next job's code block is a tail run alone
        "name": "single_run_then_tail",
        "seed": 127,
        "tb": STALLS,
        "jobs": [
            job(tbs=100, bg=BG2, qm=1, nl=1, rv=0, g=64),
            job(tbs=100, bg=BG2, qm=2, nl=1, rv=0, g=48),
        ],
    },
    {
        "name": "reset_in_traffic",
        "seed": 119,
        "tb": {**STALLS, "reset_at": 900},
        "jobs": [
            job(tbs=4000, bg=BG2, qm=4, nl=1, rv=0, g=4 * 6000),
            job(tbs=500, bg=BG1, qm=2, nl=1, rv=1, g=2 * 800),
            job(tbs=700, bg=BG2, qm=6, nl=2, rv=2, g=12 * 300, second_part=True),
            job(tbs=9000, bg=BG1, qm=2, nl=1, rv=3, g=uneven(2, 2, 2000)),
        ],
    },
    {
        "name": "throughput",
        "seed": 120,
        "tb": {"measure": True},
        "jobs": [
            job(tbs=60000, bg=BG1, qm=8, nl=2, rv=0, g=16 * (8 * 1800 + 3)),
        ],
    },
    {
        "name": "random_stalls",
        "seed": 123,
        "tb": STALLS,
        "jobs": random_jobs(7, 40),
    },
    {
        "name": "random_full_rate",
        "seed": 124,
        "tb": {"valid_pct": 100, "job_pct": 100, "full_pct": 100, "read_pct": 100},
        "jobs": random_jobs(8, 40),
    },
    {
        "name": "throughput_qm1",
        "seed": 125,
        "tb": {"measure": True},
        "jobs": [
            job(tbs=60000, bg=BG1, qm=1, nl=3, rv=3, g=3 * (8 * 9000 + 5)),
        ],
    },
    {
        "name": "throughput_qm2",
        "seed": 122,
        "tb": {"measure": True},
        "jobs": [
            job(tbs=60000, bg=BG1, qm=2, nl=1, rv=1, g=2 * (8 * 13000 + 3)),
        ],
    },
    {
        "name": "throughput_qm6",
        "seed": 121,
        "tb": {"measure": True},
        "jobs": [
            job(tbs=60000, bg=BG1, qm=6, nl=1, rv=2, g=6 * (8 * 4400 + 5)),
        ],
    },
]
