#!/usr/bin/env python3
# Node-processor array reference and schedule writer

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[3] / "scripts"))
import gen_sweep  # noqa: E402

LANES = 400
GROUP_LANES = 16
GROUPS = 25
LOGICAL_GROUPS = 24
HALF_LOW_LAST = 12
HALF_HIGH_FIRST = 12
ZC_HALF_MAX = 192
POST_MAX = 511
MAG_MAX = 63
POST_MASK = (1 << 10) - 1
MODE_FULL = 0
MODE_HALF = 1

# Pipeline contract
READ_TO_ARRAY = 4
WRITE_LAG = 2
SLOTS = 3
DEGREE_MAX = 19
CHECK_ROWS = 92
SIGN_EDGES = 632
BANK_COLUMNS = 136
SETTLE = 4

# Group test operations
NP_PASS, NP_FIRST, NP_NEXT, NP_WRITE = range(4)
TEST_LAG = 3

# Cycle record layout, shared with sx_np_tb.sv, lowest field first
CYCLE_FIELDS = (
    ("p1_valid", 1), ("p1_slot", 2), ("p1_first", 1), ("p1_last", 1), ("p1_index", 5),
    ("p1_row", 7), ("p1_edge", 10), ("p1_qaddr", 6), ("p1_iter0", 1),
    ("p2_valid", 1), ("p2_slot", 2), ("p2_first", 1), ("p2_last", 1), ("p2_index", 5),
    ("p2_qaddr", 6), ("p2_addr", 8),
    ("test_active", 1), ("test_valid", 1), ("test_group", 5), ("test_op", 2), ("test_rotate", 9),
    ("source", 2), ("source_index", 12),
    ("case", 8), ("reset", 1), ("test_control", 10), ("state_view", 1), ("p2_read_only", 1),
)
CASE_FIELDS = (
    ("mode", 2), ("half_high", 1), ("group_enable", GROUPS),
    ("logical_to_physical", 5 * LOGICAL_GROUPS), ("zc", 9), ("offset", 4),
)
SOURCE_NONE, SOURCE_BANK, SOURCE_VECTOR = range(3)


def pack(fields, values):
    word = 0
    offset = 0
    for name, width in fields:
        value = int(values.get(name, 0))
        assert 0 <= value < (1 << width), (name, value)
        word |= value << offset
        offset += width
    return word, offset


def lanes_word(values):
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & POST_MASK) << (10 * lane)
    return word


def sat10(values):
    return np.clip(values, -POST_MAX, POST_MAX)


def repair_map(failed, mode, half_high):
    if mode == MODE_FULL:
        candidates = range(GROUPS)
        count = LOGICAL_GROUPS
    else:
        candidates = range(HALF_HIGH_FIRST, GROUPS) if half_high else range(0, HALF_LOW_LAST + 1)
        count = LOGICAL_GROUPS // 2
    healthy = [g for g in candidates if g not in failed]
    mapping = healthy[:count]
    return mapping + [mapping[-1]] * (LOGICAL_GROUPS - count)


def lane_mask(failed, mode, half_high, zc):
    """Physical lanes that carry a check lane below Zc in this mode."""
    mapping = repair_map(failed, mode, half_high)
    count = LOGICAL_GROUPS if mode == MODE_FULL else LOGICAL_GROUPS // 2
    size = zc // 2 if mode == MODE_HALF and zc > ZC_HALF_MAX else zc
    mask = np.zeros(LANES, dtype=bool)
    for lane in range(min(size, count * GROUP_LANES)):
        mask[GROUP_LANES * mapping[lane // GROUP_LANES] + lane % GROUP_LANES] = True
    return mask


def layer_update(posteriors, messages, offset):
    """One row on every lane, as the specification's layer update states.

    posteriors and messages are (edges, lanes). Returns the new posteriors,
    the new messages and the hard decisions read.
    """
    q = sat10(posteriors - messages)
    a = np.minimum(np.abs(q), MAG_MAX)
    k1 = np.argmin(a, axis=0)
    lanes = np.arange(a.shape[1])
    min1 = a[k1, lanes]
    rest = a.copy()
    rest[k1, lanes] = MAG_MAX + 1
    min2 = rest.min(axis=0)
    parity = np.bitwise_xor.reduce((q < 0).astype(np.int64), axis=0)
    new = np.zeros_like(messages)
    for edge in range(a.shape[0]):
        m = np.where(edge == k1, min2, min1)
        magnitude = np.maximum(m - offset, 0)
        negative = (parity ^ (q[edge] < 0)) == 1
        new[edge] = np.where(negative, -magnitude, magnitude)
    return sat10(q + new), new, (posteriors < 0)


class Case:
    """One decoding run: a bank, rows, iterations and a schedule."""

    def __init__(self, rng, name, offset, zc=384, failed=(), mode=MODE_FULL, half_high=False,
                 rows=6, degrees=(3, DEGREE_MAX), iterations=3, columns=24, extreme=0.0,
                 p2_delay=(0, 6), p1_stall=0.1, p2_gap=0.15, positive=False,
                 reset_at=None, read_only=None, read_only_ops=1, negative_last=False):
        self.rng = rng
        self.name = name
        self.offset = offset
        self.zc = zc
        self.failed = set(failed)
        self.mode = mode
        self.half_high = half_high
        self.mask = lane_mask(self.failed, mode, half_high, zc)
        self.addresses = [int(a) for a in rng.choice(BANK_COLUMNS, columns, replace=False)]
        self.bank = {}
        for address in self.addresses:
            values = rng.integers(-POST_MAX, POST_MAX + 1, LANES)
            if rng.random() < extreme:
                values = np.where(rng.random(LANES) < 0.5, POST_MAX - rng.integers(0, 8, LANES),
                                  -POST_MAX + rng.integers(0, 8, LANES))
            self.bank[address] = values
            if positive or negative_last:
                self.bank[address] = rng.integers(200, POST_MAX + 1, LANES)
        # One strongly negative column that every later iteration keeps
        # negative, read last in the read-only pass
        self.negative = None
        if negative_last:
            self.negative = self.addresses[int(rng.integers(0, columns))]
            self.bank[self.negative] = -rng.integers(200, POST_MAX + 1, LANES)
        self.initial = {a: v.copy() for a, v in self.bank.items()}
        self.rows = []
        row_addresses = rng.choice(CHECK_ROWS, rows, replace=False)
        next_edge = int(rng.integers(0, SIGN_EDGES - rows * DEGREE_MAX))
        for r in range(rows):
            degree = int(rng.integers(degrees[0], degrees[1] + 1))
            degree = min(degree, columns)
            chosen = sorted(int(c) for c in rng.choice(self.addresses, degree, replace=False))
            if self.negative is not None and self.negative not in chosen:
                chosen[0] = self.negative
                chosen.sort()
            self.rows.append({"row": int(row_addresses[r]), "edge": next_edge, "columns": chosen})
            next_edge += degree
        self.iterations = iterations
        self.p2_delay = p2_delay
        self.p1_stall = p1_stall
        self.p2_gap = p2_gap
        self.reset_at = reset_at
        self.read_only = read_only
        self.read_only_ops = read_only_ops

    def config(self):
        mapping = repair_map(self.failed, self.mode, self.half_high)
        return {
            "mode": self.mode,
            "half_high": int(self.half_high),
            "group_enable": sum(1 << g for g in range(GROUPS) if g not in self.failed),
            "logical_to_physical": sum(g << (5 * i) for i, g in enumerate(mapping)),
            "zc": self.zc,
            "offset": self.offset,
        }

    def run_model(self):
        """Layers in program order, with the writes and outcomes they give."""
        layers = []
        messages = [np.zeros((len(r["columns"]), LANES), dtype=np.int64) for r in self.rows]
        for iteration in range(self.iterations):
            for index, row in enumerate(self.rows):
                columns = row["columns"]
                posteriors = np.array([self.bank[c] for c in columns])
                new_post, messages[index], hard = layer_update(posteriors, messages[index],
                                                               self.offset)
                parity = np.bitwise_xor.reduce(hard.astype(np.int64), axis=0)
                changed = (new_post < 0) != hard
                for edge, column in enumerate(columns):
                    self.bank[column] = new_post[edge]
                layers.append({
                    "row": row,
                    "iteration": iteration,
                    "writes": {c: new_post[e] for e, c in enumerate(columns)},
                    "parity_fail": bool(np.any(parity.astype(bool) & self.mask)),
                    "hard_changed": bool(np.any(changed & self.mask)),
                })
        if self.read_only is not None:
            layers += self.read_only_pass(messages)
        return layers

    def read_only_pass(self, messages):
        """The read-only pass after the last iteration: every row read once,
        with the few operations that report its parity, and no write."""
        layers = []
        for index, row in enumerate(self.rows):
            columns = row["columns"]
            degree = len(columns)
            posteriors = np.array([self.bank[c] for c in columns])
            new_post, _, hard = layer_update(posteriors, messages[index], self.offset)
            parity = np.bitwise_xor.reduce(hard.astype(np.int64), axis=0)
            read_order = [int(e) for e in self.rng.permutation(degree)]
            if self.negative is not None:
                last = columns.index(self.negative)
                read_order.remove(last)
                read_order.append(last)
            operations = [int(e) for e in self.rng.choice(degree, self.read_only_ops,
                                                          replace=False)]
            changed = np.zeros(LANES, dtype=bool)
            for edge in operations:
                changed |= (new_post[edge] < 0) != hard[edge]
            layers.append({
                "row": row,
                "iteration": self.iterations,
                "read_only": True,
                "read_order": read_order,
                "write_order": operations,
                "writes": {},
                "parity_fail": bool(np.any(parity.astype(bool) & self.mask)),
                "hard_changed": bool(np.any(changed & self.mask)),
            })
        return layers

    def schedule(self, layers, start):
        """Issue the layers cycle by cycle within the pipeline contract."""
        rng = self.rng
        count = len(layers)
        for number, layer in enumerate(layers):
            degree = len(layer["row"]["columns"])
            layer["slot"] = number % SLOTS
            if not layer.get("read_only"):
                layer["read_order"] = [int(e) for e in rng.permutation(degree)]
                layer["write_order"] = [int(e) for e in rng.permutation(degree)]
            layer["p1_done"] = None
            layer["p2_issued"] = {}
            layer["p2_last"] = None
        previous_writer = []
        last = {}
        for number, layer in enumerate(layers):
            previous_writer.append({c: last.get(c) for c in layer["row"]["columns"]})
            if layer.get("read_only"):
                continue
            for c in layer["row"]["columns"]:
                last[c] = number
        records = {}
        writes = []
        dones = []
        p1_layer, p1_pos, p2_layer, p2_pos = 0, 0, 0, 0
        p2_ready = {}
        cycle = start
        while p2_layer < count:
            record = {}
            # Phase 1
            if p1_layer < count and rng.random() >= self.p1_stall:
                layer = layers[p1_layer]
                ok = True
                if p1_pos == 0 and p1_layer >= SLOTS:
                    before = layers[p1_layer - SLOTS]["p2_last"]
                    ok = before is not None and before <= cycle - 1
                edge = layer["read_order"][p1_pos] if ok else None
                if ok:
                    column = layer["row"]["columns"][edge]
                    writer = previous_writer[p1_layer][column]
                    if writer is not None:
                        issued = layers[writer]["p2_issued"].get(column)
                        ok = issued is not None and cycle >= issued + READ_TO_ARRAY + WRITE_LAG
                if ok:
                    row = layer["row"]
                    degree = len(row["columns"])
                    record.update({
                        "p1_valid": 1, "p1_slot": layer["slot"], "p1_first": int(p1_pos == 0),
                        "p1_last": int(p1_pos == degree - 1), "p1_index": edge,
                        "p1_row": row["row"], "p1_edge": row["edge"] + edge,
                        "p1_qaddr": DEGREE_MAX * layer["slot"] + edge,
                        "p1_iter0": int(layer["iteration"] == 0),
                        "source": SOURCE_BANK, "source_index": column,
                    })
                    p1_pos += 1
                    if p1_pos == degree:
                        layer["p1_done"] = cycle
                        low, high = self.read_only if layer.get("read_only") else self.p2_delay
                        p2_ready[p1_layer] = cycle + int(rng.integers(low, high + 1))
                        p1_layer += 1
                        p1_pos = 0
            # Phase 2
            if p2_layer < count and p2_layer in p2_ready and cycle >= p2_ready[p2_layer] \
                    and rng.random() >= self.p2_gap:
                layer = layers[p2_layer]
                row = layer["row"]
                read_only = bool(layer.get("read_only"))
                operations = len(layer["write_order"])
                edge = layer["write_order"][p2_pos]
                column = row["columns"][edge]
                record.update({
                    "p2_valid": 1, "p2_slot": layer["slot"], "p2_first": int(p2_pos == 0),
                    "p2_last": int(p2_pos == operations - 1), "p2_index": edge,
                    "p2_qaddr": DEGREE_MAX * layer["slot"] + edge, "p2_addr": column,
                    "p2_read_only": int(read_only),
                })
                if not read_only:
                    layer["p2_issued"][column] = cycle
                    writes.append((cycle, column, layer["writes"][column]))
                p2_pos += 1
                if p2_pos == operations:
                    layer["p2_last"] = cycle
                    dones.append((cycle, layer["slot"], layer["parity_fail"],
                                  layer["hard_changed"]))
                    p2_layer += 1
                    p2_pos = 0
            records[cycle] = record
            cycle += 1
            if cycle - start > 100000:
                raise SystemExit(f"np_ref: {self.name} did not finish scheduling")
        return records, writes, dones, cycle


class TestRun:
    """Group test beats through one group, modelled lane by lane."""

    def __init__(self, rng, name, group, beats):
        self.rng = rng
        self.name = name
        self.group = group
        self.beats = beats

    def run(self):
        rng = self.rng
        ops = [NP_FIRST] * 4
        while len(ops) < self.beats:
            op = int(rng.choice([o for o in range(4) if o != ops[-1]]))
            ops += [op] * int(rng.integers(1, 8))
        slot = None
        old = None
        previous_op = None
        index = 0
        results = []
        vectors = []
        params = []
        for op in ops:
            vector = rng.integers(-512, 512, GROUP_LANES)
            rotate = int(rng.integers(0, 512))
            offset = rotate >> 5
            index = index + 1 if op == previous_op else 0
            previous_op = op
            hard = (vector < 0)
            if op == NP_PASS:
                response, flags = vector.copy(), hard
            elif op in (NP_FIRST, NP_NEXT):
                if index == 0:
                    old = None if op == NP_FIRST else {k: v.copy() for k, v in slot.items()}
                if old is None:
                    q = sat10(vector)
                else:
                    m = np.where(index == old["index"], old["min2"], old["min1"])
                    q = sat10(np.where(old["sign"], vector + m, vector - m))
                magnitude = np.maximum(np.minimum(np.abs(q), MAG_MAX) - offset, 0)
                if index == 0:
                    slot = {"min1": magnitude, "min2": np.full(GROUP_LANES, MAG_MAX),
                            "index": np.full(GROUP_LANES, index), "sign": q < 0, "hard": hard}
                else:
                    take = magnitude < slot["min1"]
                    slot["min2"] = np.where(take, slot["min1"], np.minimum(slot["min2"], magnitude))
                    slot["min1"] = np.where(take, magnitude, slot["min1"])
                    slot["index"] = np.where(take, index, slot["index"])
                    slot["sign"] = slot["sign"] ^ (q < 0)
                    slot["hard"] = slot["hard"] ^ hard
                response, flags = q, hard
            else:
                m = np.where(index == slot["index"], slot["min2"], slot["min1"])
                negative = slot["sign"] ^ (vector < 0)
                response = sat10(np.where(negative, vector - m, vector + m))
                flags = (response < 0) ^ hard
            vectors.append(vector)
            params.append((op, rotate))
            results.append((response, flags))
        return vectors, params, results


class ProgramRun:
    """The stored column test with its store step, through one group, with
    the responses of the group test model of scripts/gen_sweep.py."""

    def __init__(self, name, group):
        self.name = name
        self.group = group

    def run(self):
        _, beats = gen_sweep.program()
        words = gen_sweep.run_column_test(beats, gen_sweep.SEED + 100)
        vectors, params, results = [], [], []
        for beat, word in zip(beats, words):
            vectors.append(gen_sweep.group_rotate(beat.vector, beat.rotate % GROUP_LANES, beat.stage))
            params.append((beat.op, beat.rotate, beat.control()))
            data = np.array([(word >> (10 * lane)) & POST_MASK for lane in range(GROUP_LANES)])
            data = np.where(data >= 512, data - 1024, data)
            flags = [(word >> (160 + lane)) & 1 for lane in range(GROUP_LANES)]
            results.append((data, flags))
        return vectors, params, results


def build(rng, read_only_rng):
    cases = []
    for offset in range(16):
        cases.append(Case(rng, f"offset{offset}", offset, rows=4, iterations=3))
    cases.append(Case(rng, "saturate_low_offset", 0, extreme=0.8, rows=6, iterations=4))
    cases.append(Case(rng, "saturate_high_offset", 15, extreme=0.8, rows=6, iterations=4))
    cases.append(Case(rng, "degree3", 2, degrees=(3, 3), rows=8, iterations=4, columns=12))
    cases.append(Case(rng, "degree19", 3, degrees=(19, 19), rows=4, iterations=3, columns=24))
    cases.append(Case(rng, "in_flight_three", 4, rows=9, iterations=3, degrees=(3, 6),
                      columns=40, p2_delay=(6, 14), p1_stall=0.0, p2_gap=0.0))
    cases.append(Case(rng, "back_to_back", 5, rows=8, iterations=3, degrees=(3, 8),
                      columns=48, p2_delay=(0, 0), p1_stall=0.0, p2_gap=0.0))
    cases.append(Case(rng, "zc36_failed7", 6, zc=36, failed=(7,), rows=6, iterations=4))
    cases.append(Case(rng, "zc2", 1, zc=2, rows=5, iterations=3))
    cases.append(Case(rng, "zc4", 0, zc=4, rows=5, iterations=3))
    cases.append(Case(rng, "even_parity", 7, positive=True, rows=5, iterations=3))
    cases.append(Case(rng, "zc384_failed0", 3, zc=384, failed=(0,), rows=6, iterations=3))
    cases.append(Case(rng, "half_high_zc384", 2, zc=384, failed=(3, 17), mode=MODE_HALF,
                      half_high=True, rows=6, iterations=3))
    cases.append(Case(rng, "half_low_zc104", 8, zc=104, failed=(20, 12), mode=MODE_HALF,
                      half_high=False, rows=6, iterations=3))
    cases.append(Case(rng, "reset_mid_traffic", 9, rows=6, iterations=3, reset_at=0.6))
    cases.append(Case(rng, "after_reset", 10, rows=5, iterations=3))
    tests = [TestRun(rng, f"group_test_g{g}", g, 60) for g in (0, 9, 24)]
    tests += [ProgramRun(f"column_program_g{g}", g) for g in (5, 24)]

    # Read-only passes, whose single operation reports the parity of every
    # column read, the last read one included. They draw from a generator of
    # their own, so that the other cases keep their vectors.
    rng = read_only_rng
    cases.append(Case(rng, "read_only_pass", 6, rows=6, iterations=3, read_only=(1, 5)))
    cases.append(Case(rng, "read_only_next_cycle", 3, zc=2, rows=2, degrees=(19, 19), columns=19,
                      iterations=1, read_only=(1, 1), p1_stall=0.0, p2_gap=0.0,
                      negative_last=True))
    cases.append(Case(rng, "read_only_two_operations", 5, zc=2, rows=2, degrees=(19, 19),
                      columns=19, iterations=1, read_only=(0, 0), read_only_ops=2, p1_stall=0.0,
                      p2_gap=0.0, negative_last=True))
    return cases, tests


def build_rules(rng):
    """Input that the array's port rules forbid: a read-only layer whose
    single operation comes in the cycle of its last read."""
    cases = [Case(rng, "read_only_same_cycle", 3, zc=2, rows=2, degrees=(19, 19), columns=19,
                  iterations=1, read_only=(0, 0), p1_stall=0.0, p2_gap=0.0, negative_last=True)]
    return cases, []


def write(folder, cases, tests):
    folder.mkdir(parents=True, exist_ok=True)
    cycles = {}
    bank_records = []
    writes = []
    dones = []
    responses = []
    vectors = []
    case_words = []
    names = []
    cycle = 0
    for number, case in enumerate(cases):
        names.append(case.name)
        case_words.append(pack(CASE_FIELDS, case.config())[0])
        for address in case.addresses:
            bank_records.append((cycle, address, case.initial[address]))
        for _ in range(SETTLE):
            cycles[cycle] = {"case": number}
            cycle += 1
        layers = case.run_model()
        start = cycle
        records, case_writes, case_dones, cycle = case.schedule(layers, cycle)
        if case.reset_at is not None:
            # Cut the case short with a reset. Writes and outcomes whose
            # cycle comes before the reset still appear, and nothing after.
            cut = start + int((cycle - start) * case.reset_at)
            records = {at: r for at, r in records.items() if at < cut}
            case_writes = [w for w in case_writes if w[0] + WRITE_LAG <= cut]
            case_dones = [d for d in case_dones if d[0] + WRITE_LAG + 1 <= cut]
            for at in range(cut, cut + SETTLE):
                records[at] = {"reset": 1}
            cycle = cut + SETTLE
        for at, record in records.items():
            record["case"] = number
            cycles[at] = record
        writes += [(number, a, d) for _, a, d in case_writes]
        dones += [(number,) + d[1:] for d in case_dones]
        for _ in range(12):
            cycles[cycle] = {"case": number}
            cycle += 1
    for test in tests:
        number = len(names)
        names.append(test.name)
        case_words.append(pack(CASE_FIELDS, cases[0].config())[0])
        beat_vectors, params, results = test.run()
        # A program case folds the check state into the responses and holds
        # its last beat's fields after it, as the sweep engine does
        program = isinstance(test, ProgramRun)
        held = {"state_view": 1, "test_op": params[-1][0], "test_rotate": params[-1][1],
                "test_control": params[-1][2]} if program else {}
        for _ in range(SETTLE):
            cycles[cycle] = {"case": number, "test_active": 1, "test_group": test.group,
                             "state_view": int(program)}
            cycle += 1
        start = cycle
        for beat, param in enumerate(params):
            op, rotate = param[0], param[1]
            record = cycles.setdefault(start + beat, {})
            record.update({"case": number, "test_active": 1, "test_valid": 1,
                           "test_group": test.group, "test_op": op, "test_rotate": rotate})
            if program:
                record.update({"test_control": param[2], "state_view": 1})
            at = cycles.setdefault(start + beat + TEST_LAG, {})
            at.update({"source": SOURCE_VECTOR, "source_index": len(vectors)})
            vector = np.random.default_rng(len(vectors)).integers(-512, 512, LANES)
            vector[GROUP_LANES * test.group : GROUP_LANES * (test.group + 1)] = beat_vectors[beat]
            vectors.append(vector)
            responses.append((number, results[beat]))
        cycle = start + len(params)
        for _ in range(TEST_LAG + 8):
            record = cycles.setdefault(cycle, {})
            record.update({"case": number, "test_active": 1, "test_group": test.group, **held})
            cycle += 1
        for _ in range(SETTLE):
            cycles[cycle] = {"case": number}
            cycle += 1

    with open(folder / "cycles.hex", "w") as out:
        for at in range(cycle):
            word, bits = pack(CYCLE_FIELDS, cycles.get(at, {}))
            out.write(f"{word:032x}\n")
    with open(folder / "cases.hex", "w") as out:
        for word in case_words:
            out.write(f"{word:048x}\n")
    with open(folder / "bank.hex", "w") as out:
        for at, address, values in bank_records:
            out.write(f"{(at << 8 | address) << 4000 | lanes_word(values):01010x}\n")
    with open(folder / "writes.hex", "w") as out:
        for number, address, values in writes:
            out.write(f"{(number << 8 | address) << 4000 | lanes_word(values):01010x}\n")
    with open(folder / "dones.hex", "w") as out:
        for number, slot, parity, changed in dones:
            out.write(f"{number << 4 | slot << 2 | int(parity) << 1 | int(changed):03x}\n")
    with open(folder / "responses.hex", "w") as out:
        for number, (data, flags) in responses:
            flag_word = sum(int(f) << i for i, f in enumerate(flags))
            out.write(f"{(number << 16 | flag_word) << 160 | lanes_word(data):048x}\n")
    with open(folder / "vectors.hex", "w") as out:
        for values in vectors:
            out.write(f"{lanes_word(values):01000x}\n")
    (folder / "names.txt").write_text("".join(f"{n}\n" for n in names))
    counts = (cycle, len(names), len(bank_records), len(writes), len(dones), len(responses),
              len(vectors))
    (folder / "count.txt").write_text(" ".join(str(c) for c in counts) + "\n")
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--set", choices=("cases", "rules"), default="cases")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    read_only_rng = np.random.default_rng([args.seed, 1])
    if args.set == "cases":
        cases, tests = build(rng, read_only_rng)
    else:
        cases, tests = build_rules(read_only_rng)
    counts = write(pathlib.Path(args.out), cases, tests)
    print(f"np_ref: {counts[0]} cycles, {counts[1]} cases, {counts[3]} writes, "
          f"{counts[4]} layers, {counts[5]} test responses")
    return 0


if __name__ == "__main__":
    sys.exit(main())
