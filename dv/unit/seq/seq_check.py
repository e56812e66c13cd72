#!/usr/bin/env python3
# Layer sequencer trace check

import argparse
import bisect
import json
import sys
from collections import defaultdict
from pathlib import Path

import seq_spec as spec

SHOWN_ERRORS = 6
GRANT_LATENCY = 2


class Layer:
    """One layer of an iteration or of the read-only pass, with its expected operations."""

    def __init__(self, block, iteration, read_only, row, pass_index, reads, writes):
        self.iteration = iteration
        self.read_only = read_only
        self.row = row
        self.pass_index = pass_index
        columns = spec.row_columns(block.bg)[row]
        self.shift = {c: spec.shift(block.bg, block.zc, row, c) for c in columns}
        self.index = {c: columns.index(c) for c in columns}
        self.addr = {c: self.address(block, c) for c in columns}
        self.reads = list(reads)
        # A read-only layer reports its parity with one phase 2 operation
        self.writes = list(writes)[:1] if read_only else list(writes)
        self.edge_base = spec.row_start(block.bg)[row]
        # Filled from the trace
        self.read_cycles = []
        self.slot = None
        self.qaddr = {}
        self.p1_last = None
        self.p2 = {}
        self.p2_cycles = []
        self.done = None

    def address(self, block, column):
        if not block.split:
            return column
        odd = (self.shift[column] & 1) ^ self.pass_index
        return column + spec.ODD_OFFSET * odd

    def name(self):
        kind = "read-only" if self.read_only else f"iteration {self.iteration}"
        return f"{kind} row {self.row} pass {self.pass_index}"


class Block:
    def __init__(self, record):
        self.__dict__.update(record)
        self.active = [r for r in range(spec.ROWS[self.bg]) if (record["active"] >> r) & 1]
        self.split = self.mode == spec.MODE_HALF and self.zc > spec.ZC_HALF_MAX
        self.order = spec.layer_order(self.bg, self.active)
        passes = (0, 1) if self.split else (0,)
        self.layers = []
        for iteration in range(1, self.max_iter + 2):
            read_only = iteration == self.max_iter + 1
            for row, reads, writes in self.order:
                for p in passes:
                    self.layers.append(
                        Layer(self, iteration, read_only, row, p, reads, writes))
        self.per_pass = len(self.order) * len(passes)


def parse(path):
    events = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) < 2:
            raise SystemExit(f"seq_check: cannot parse trace line {number}: {line}")
        cycle, tag = int(fields[0]), fields[1]
        values = fields[2:]
        events.append((cycle, tag, values))
    events.sort(key=lambda e: e[0])
    return events


class Checker:
    def __init__(self, block, events, reset_cycle, next_l):
        self.b = block
        self.events = events
        self.reset_cycle = reset_cycle
        self.next_l = next_l
        self.errors = []
        self.starts = {}
        self.first_read = None
        self.finish = None
        self.last_activity = None
        self.p2_left = None
        self.p2_flat = None
        self.p2_position = 0

    def error(self, text):
        self.errors.append(text)

    def of(self, tag):
        return [(c, v) for c, t, v in self.events if t == tag]

    def run(self):
        b = self.b
        reads = self.of("R")
        if self.reset_cycle is not None:
            # Operations still in the pipeline when reset came never complete
            reads = [(c, v) for c, v in reads if c + spec.P1_LAG < self.reset_cycle]
            self.events = [e for e in self.events
                           if not (e[1] == "P2" and e[0] + spec.WRITE_LAG >= self.reset_cycle)]
        shifts = {c: v for c, v in self.of("S")}
        p1s = {c: v for c, v in self.of("P1")}
        p2s = self.of("P2")
        writes = {c: v for c, v in self.of("W")}
        dones = self.of("D")
        requests = self.of("Q")
        request_valid = [c for c, _ in self.of("QV")]
        responses = self.of("C")
        finishes = [c for c, _ in self.of("F")]
        self.finish = finishes[0] if finishes else None
        if len(finishes) > 1:
            self.error("more than one finish")
        if self.reset_cycle is None and (len(shifts) != len(reads) or len(p1s) != len(reads)):
            self.error(f"{len(reads)} reads, {len(shifts)} shift ops and {len(p1s)} phase 1 ops")

        # Match the reads to the layer sequence in order
        flat = [(k, i) for k, layer in enumerate(b.layers) for i in range(len(layer.reads))]
        if len(reads) > len(flat):
            self.error(f"{len(reads)} reads, more than the {len(flat)} of every pass")
            reads = reads[:len(flat)]
        current = defaultdict(int)
        written_by = {}
        tokens = {}
        for (cycle, values), (k, i) in zip(reads, flat):
            # Resolve the writes issued before this read
            self._match_writes(p2s, writes, until=cycle)
            layer = b.layers[k]
            column = layer.reads[i]
            addr, token = int(values[0]), int(values[1])
            if addr != layer.addr[column]:
                self.error(f"cycle {cycle}: read of address {addr}, expected {layer.addr[column]} "
                           f"for column {column} of {layer.name()}")
                return self.errors
            layer.read_cycles.append(cycle)
            if i == 0:
                self.starts.setdefault(layer.iteration, cycle)
            if self.first_read is None:
                self.first_read = cycle

            # Rotate by the difference to the column's last use
            s = layer.shift[column]
            rotate = (s - current[column]) % b.zc
            if not layer.read_only and (not b.split or layer.pass_index == 1):
                current[column] = s
            op = shifts.get(cycle + spec.BANK_LAT)
            wanted = [rotate, b.zc, layer.pass_index]
            if op is None or [int(v) for v in op] != wanted:
                self.error(f"cycle {cycle + 1}: shift {op}, expected {wanted} for column {column} "
                           f"of {layer.name()}")

            # Phase 1 fields
            op = p1s.get(cycle + spec.P1_LAG)
            if op is None:
                self.error(f"cycle {cycle}: read without phase 1 four cycles later")
                continue
            slot, first, last, index, row, edge, qaddr, iter0, zc, offset = (int(v) for v in op)
            expected = [int(i == 0), int(i == len(layer.reads) - 1), layer.index[column],
                        layer.row + spec.ROW_OFFSET * layer.pass_index,
                        layer.edge_base + layer.index[column] + spec.EDGE_OFFSET * layer.pass_index,
                        int(layer.iteration == 1), b.zc, b.offset]
            got = [first, last, index, row, edge, iter0, zc, offset]
            if got != expected:
                self.error(f"cycle {cycle + 4}: phase 1 {got}, expected {expected} for "
                           f"{layer.name()}")
            if layer.slot is None:
                layer.slot = slot
            elif slot != layer.slot:
                self.error(f"cycle {cycle + 4}: slot {slot} within a layer on slot {layer.slot}")
            if not 0 <= qaddr < spec.QRAM_DEPTH:
                self.error(f"cycle {cycle + 4}: Q address {qaddr} out of range")
            layer.qaddr[layer.index[column]] = (qaddr, cycle + spec.P1_LAG)
            if i == len(layer.reads) - 1:
                layer.p1_last = cycle + spec.P1_LAG

            # Strict hazard: the last earlier write to the address has landed
            source = written_by.get(addr)
            if source is None:
                if token != -1:
                    self.error(f"cycle {cycle}: read of address {addr} saw token {token}, "
                               f"expected the loaded value")
            else:
                wl, wi = source
                landed = b.layers[wl].p2.get(wi)
                if landed is None or landed[0] + spec.WRITE_LAG > cycle:
                    self.error(f"cycle {cycle}: read of address {addr} by {layer.name()} before "
                               f"the write of {b.layers[wl].name()} landed")
                elif token != landed[1]:
                    self.error(f"cycle {cycle}: read of address {addr} saw token {token}, "
                               f"expected {landed[1]}")
            tokens[(k, i)] = token
            if not layer.read_only:
                # Writes are matched below; record the writer so later reads look for it
                written_by[addr] = (k, layer.index[column])
            self.last_activity = cycle

        self._match_writes(p2s, writes, until=None)
        if self.p2_left is not None and self.p2_next < len(self.p2_left):
            self.error(f"{len(self.p2_left) - self.p2_next} phase 2 ops beyond the issued layers")

        self._check_flight()
        self._check_qram()
        self._check_termination(dones, requests, request_valid, responses, reads)
        self._check_probe()
        return self.errors

    def _check_probe(self):
        """The iteration probe pulses at each pass's first read and at its decision."""
        b = self.b
        wanted_starts = {}
        wanted_decisions = {}
        for layer in b.layers:
            if layer.read_cycles and layer.pass_index == 0 and layer is self._first_of(layer):
                index = b.max_iter if layer.read_only else layer.iteration - 1
                wanted_starts[layer.read_cycles[0]] = [int(layer.read_only), index]
        for iteration in range(1, b.max_iter + 2):
            layers = [layer for layer in b.layers if layer.iteration == iteration]
            if any(layer.done is None for layer in layers):
                break
            read_only = iteration == b.max_iter + 1
            if read_only:
                zero = not any(layer.done[1] for layer in layers)
            else:
                zero = not any(layer.done[1] or layer.done[2] for layer in layers)
            index = b.max_iter if read_only else iteration - 1
            wanted_decisions[max(layer.done[0] for layer in layers)] = [int(zero), index]
        for tag, wanted, name in (("IS", wanted_starts, "iteration_start"),
                                  ("ID", wanted_decisions, "iteration_decision")):
            got = {c: [int(v) for v in values] for c, values in self.of(tag)}
            for cycle in sorted(set(got) | set(wanted)):
                if got.get(cycle) != wanted.get(cycle):
                    self.error(f"cycle {cycle}: {name} {got.get(cycle)}, expected "
                               f"{wanted.get(cycle)}")
                    return

    def overhead(self, taken):
        """Cycles of the parts of this block's decode that are not iterations."""
        parts = {"taken": taken}
        starts = self.of("IS")
        decisions = self.of("ID")
        if starts:
            parts["start_up"] = starts[0][0] - taken
        read_only = [c for c, v in starts if v[0] == "1"]
        if read_only and decisions:
            parts["read_only"] = decisions[-1][0] - read_only[0]
        raised = [c for c, _ in self.of("QV")]
        if raised and decisions:
            parts["request"] = raised[-1] - decisions[-1][0]
        answers = [c for c, _ in self.of("C")]
        if answers and self.finish is not None:
            parts["release"] = self.finish - answers[-1]
        if self.finish is not None:
            parts["finish"] = self.finish
        return parts

    def _first_of(self, layer):
        return next(l for l in self.b.layers if l.iteration == layer.iteration)

    def _match_writes(self, p2s, writes, until):
        """Match phase 2 ops to the layers in order, in their write order."""
        b = self.b
        if self.p2_left is None:
            self.p2_left = p2s
            self.p2_next = 0
            self.p2_flat = [(k, c) for k, layer in enumerate(b.layers) for c in layer.writes]
        while self.p2_next < len(self.p2_left) and (
                until is None or self.p2_left[self.p2_next][0] < until):
            if self.p2_position >= len(self.p2_flat):
                return
            cycle, values = self.p2_left[self.p2_next]
            self.p2_next += 1
            k, column = self.p2_flat[self.p2_position]
            self.p2_position += 1
            layer = b.layers[k]
            slot, first, last, index, qaddr, addr, read_only = (int(v) for v in values)
            position = layer.writes.index(column)
            wanted_q = layer.qaddr.get(layer.index[column], (None,))[0]
            expected = [layer.slot, int(position == 0), int(position == len(layer.writes) - 1),
                        layer.index[column], wanted_q, layer.addr[column], int(layer.read_only)]
            got = [slot, first, last, index, qaddr, addr, read_only]
            if got != expected:
                self.error(f"cycle {cycle}: phase 2 {got}, expected {expected} for column "
                           f"{column} of {layer.name()}")
            if layer.p1_last is None or cycle < layer.p1_last:
                self.error(f"cycle {cycle}: phase 2 of {layer.name()} before its last phase 1")
            layer.p2_cycles.append(cycle)
            token = None
            if not layer.read_only:
                landed = writes.get(cycle + spec.WRITE_LAG)
                if landed is None or int(landed[0]) != addr:
                    self.error(f"cycle {cycle}: write of address {addr} did not land two cycles "
                               f"later")
                else:
                    token = int(landed[1])
            layer.p2[layer.index[column]] = (cycle, token)
            self.last_activity = max(self.last_activity or 0, cycle)

    def _issued_layers(self):
        return [layer for layer in self.b.layers if layer.read_cycles]

    def _check_flight(self):
        """A layer's first read follows the last write of the layer three before it."""
        issued = self._issued_layers()
        for k, layer in enumerate(issued):
            if k >= 1 and len(issued[k - 1].read_cycles) != len(issued[k - 1].reads):
                self.error(f"{layer.name()} read before the previous layer finished reading")
            for back in (1, 2):
                if k >= back and issued[k - back].slot == layer.slot:
                    self.error(f"{layer.name()} shares slot {layer.slot} with a layer in flight")
            if k < spec.LAYERS_IN_FLIGHT:
                continue
            older = issued[k - spec.LAYERS_IN_FLIGHT]
            if len(older.p2_cycles) != len(older.writes):
                self.error(f"{layer.name()} read with {older.name()} still writing "
                           f"(more than three layers in flight)")
                continue
            last_write = older.p2_cycles[-1] + spec.WRITE_LAG
            if layer.read_cycles[0] <= last_write:
                self.error(f"cycle {layer.read_cycles[0]}: {layer.name()} read before the last "
                           f"write of {older.name()} at {last_write}")

    def _check_qram(self):
        """No Q address is overwritten between its phase 1 and its phase 2."""
        writes = defaultdict(list)
        for k, layer in enumerate(self.b.layers):
            for index, (qaddr, cycle) in layer.qaddr.items():
                writes[qaddr].append((cycle, k, index))
        for qaddr in writes:
            writes[qaddr].sort()
        for k, layer in enumerate(self.b.layers):
            for index, (cycle, _) in layer.p2.items():
                qaddr = layer.qaddr[index][0]
                history = writes[qaddr]
                place = bisect.bisect_right([w[0] for w in history], cycle)
                if place == 0 or history[place - 1][1:] != (k, index):
                    self.error(f"cycle {cycle}: Q address {qaddr} of {layer.name()} was "
                               f"overwritten before phase 2")

    def _check_termination(self, dones, requests, request_valid, responses, reads):
        b = self.b
        completed = [layer for layer in b.layers if len(layer.p2_cycles) == len(layer.writes)
                     and layer.writes]
        if len(dones) > len(completed):
            self.error(f"{len(dones)} layer reports for {len(completed)} layers written")
        for (cycle, values), layer in zip(dones, completed):
            layer.done = (cycle, int(values[1]), int(values[2]))

        # Expected flow, decided from the array's reports and the CRC answers
        request_index = 0
        state = None
        for iteration in range(1, b.max_iter + 2):
            layers = [layer for layer in b.layers if layer.iteration == iteration]
            read_only = iteration == b.max_iter + 1
            if any(layer.done is None for layer in layers):
                if self.reset_cycle is None:
                    self.error(f"{'read-only pass' if read_only else f'iteration {iteration}'} "
                               f"ended without every layer reported")
                return
            decided = max(layer.done[0] for layer in layers)
            if read_only:
                zero = not any(layer.done[1] for layer in layers)
            else:
                zero = not any(layer.done[1] or layer.done[2] for layer in layers)
            # The read-only pass writes nothing, so its phase 2 is not held
            following = [layer for layer in b.layers if layer.iteration == iteration + 1
                         and not layer.read_only]
            first_write = min((min(l.p2_cycles) for l in following if l.p2_cycles), default=None)
            if not zero and not read_only:
                if first_write is not None and first_write <= decided:
                    self.error(f"cycle {first_write}: next pass wrote before the syndrome of "
                               f"iteration {iteration} was known at {decided}")
                continue

            # Readout request
            final = read_only or iteration == b.max_iter
            rotations = self._stored_rotation(iteration if not read_only else b.max_iter)
            wanted = [int(final), int(zero), iteration if not read_only else b.max_iter,
                      b.id, b.zc] + rotations
            if request_index >= len(requests):
                if self.reset_cycle is None:
                    self.error(f"no readout request after {('the read-only pass' if read_only else f'iteration {iteration}')}")
                return
            cycle, values = requests[request_index]
            got = [int(v) for v in values]
            if got != wanted:
                self.error(f"cycle {cycle}: request {got[:5]} rotations {got[5:]}, expected "
                           f"{wanted[:5]} rotations {wanted[5:]}")
            raised = request_valid[request_index] if request_index < len(request_valid) else None
            if raised is None or raised <= decided:
                self.error(f"request raised at {raised}, not after the decision at {decided}")
            if request_index >= len(responses):
                if self.reset_cycle is None:
                    self.error("no CRC response")
                return
            answered, crc = responses[request_index][0], int(responses[request_index][1][0])
            request_index += 1
            # A read issued in the decision cycle lands in the request's first cycle,
            # before the readout can take the port
            quiet = [c for c, _ in reads if raised is not None and raised < c <= answered]
            if quiet:
                self.error(f"cycle {quiet[0]}: bank read while the readout owns the port")
            late = [c for layer in b.layers for c in layer.p2_cycles if raised and c >= raised
                    and c <= answered and not layer.read_only]
            if late:
                self.error(f"cycle {late[0]}: phase 2 while the readout runs")
            if crc or final:
                if first_write is not None:
                    self.error(f"cycle {first_write}: held write of the next pass issued after "
                               f"the code block ended")
                if self.finish is None or self.finish <= answered:
                    if self.reset_cycle is None:
                        self.error(f"no finish after the response at {answered}")
                    return
                after = [c for c, t, _ in self.events
                         if t in ("R", "P1", "P2", "S", "Q") and c > self.finish]
                if after:
                    self.error(f"cycle {after[0]}: operation after the finish")
                if request_index != len(requests):
                    self.error("extra readout requests")
                return
            if first_write is not None and first_write <= answered:
                self.error(f"cycle {first_write}: next iteration wrote before the CRC answer")

    def _stored_rotation(self, iterations):
        rotation = [0] * spec.SYSTEMATIC
        for layer in self.b.layers:
            if layer.iteration > iterations or layer.read_only:
                continue
            for column in layer.writes:
                if column < spec.SYSTEMATIC:
                    rotation[column] = layer.shift[column]
        return rotation


def check_sweep(events, errors):
    """Grant only between code blocks, at the next boundary, and take no block while granted."""
    request = False
    granted = False
    decoding = False
    waiting_since = None
    case = None
    # A level change logged for a cycle holds for that whole cycle
    ordered = sorted(events, key=lambda e: (e[0], 0 if e[1] in ("TR", "G", "X") else 1))
    for cycle, tag, values in ordered:
        if tag == "TR":
            request = values[0] == "1"
            waiting_since = cycle if request and not decoding else None
        elif tag == "L":
            case = int(values[1])
            if granted or request:
                errors[case].append(f"cycle {cycle}: code block taken while the test engine "
                                    f"asked for the array")
            decoding = True
        elif tag == "F":
            decoding = False
            if request:
                waiting_since = cycle
        elif tag == "X" and values[0] == "0":
            decoding = False
            granted = False
        elif tag == "G":
            granted = values[0] == "1"
            if granted:
                if decoding:
                    errors[case].append(f"cycle {cycle}: grant during a code block")
                if not request:
                    errors[case].append(f"cycle {cycle}: grant with no request")
                if waiting_since is not None and cycle > waiting_since + GRANT_LATENCY:
                    errors[case].append(f"cycle {cycle}: grant {cycle - waiting_since} cycles "
                                        f"after the boundary")
                waiting_since = None


def main():
    parser = argparse.ArgumentParser(description="Check the sequencer trace against the rules.")
    parser.add_argument("--blocks", required=True)
    parser.add_argument("--trace", required=True)
    parser.add_argument("--results", required=True)
    args = parser.parse_args()

    meta = json.loads((Path(args.blocks) / "cases.json").read_text())
    blocks = [Block(record) for record in meta["blocks"]]
    cases = meta["cases"]
    events = parse(args.trace)
    errors = defaultdict(list)
    if not any(t == "END" for _, t, _ in events):
        errors["run"].append("the trace has no END line (the simulation did not complete)")
    case = None
    for cycle, tag, values in events:
        if tag == "L":
            case = int(values[1])
        elif tag in ("E", "WATCHDOG"):
            errors[case if case is not None else "run"].append(
                f"cycle {cycle}: {tag} {' '.join(values)}")

    # Cut the trace into code blocks at each accepted load
    cycles = [e[0] for e in events]
    starts = [(c, int(v[0])) for c, t, v in events if t == "L"]
    resets = [c for c, t, v in events if t == "X" and v[0] == "0"]
    reset_ends = [c for c, t, v in events if t == "X" and v[0] == "1"]
    offers = {int(v[0]): c for c, t, v in events if t == "OFFER"}
    seen = set()
    measured = {}
    idle_gaps = defaultdict(list)
    previous_finish = None
    overheads = {}
    for position, (start, index) in enumerate(starts):
        end = starts[position + 1][0] if position + 1 < len(starts) else events[-1][0] + 1
        low = bisect.bisect_left(cycles, start)
        high = bisect.bisect_left(cycles, end)
        # A bank may be handed on in the cycle the next one is taken, so a finish
        # at the next block's start belongs to this block
        window = [e for e in events[low:high] if e[1] not in ("OFFER", "L")
                  and not (e[1] == "F" and e[0] == start and position > 0)]
        if position + 1 < len(starts):
            window += [e for e in events[high:bisect.bisect_right(cycles, end)] if e[1] == "F"]
        reset = next((r for r in resets if start <= r < end), None)
        if reset is not None:
            window = [e for e in window if e[0] < reset]
        block = blocks[index]
        seen.add(index)
        checker = Checker(block, window, reset, end)
        block_errors = checker.run()
        if (block.reset_at != 0) != (reset is not None):
            block_errors.append("reset expected" if block.reset_at else "unexpected reset")
        errors[block.case].extend(f"block {index}: {e}" for e in block_errors)

        # A block already offered when a reset ends is taken in the first cycle after it
        ended = max((c for c in reset_ends if c <= start), default=None)
        previous_start = starts[position - 1][0] if position else -1
        if ended is not None and ended > previous_start and offers.get(index, start) < ended:
            if start != ended:
                errors[block.case].append(f"block {index}: taken at {start}, not in the first "
                                          f"cycle after the reset ending at {ended}")
        if checker.starts:
            measured[index] = checker.starts
        overheads[index] = checker.overhead(start)
        if previous_finish is not None and checker.first_read is not None:
            idle_gaps[block.case].append((checker.first_read - previous_finish,
                                          checker.first_read - start))
        previous_finish = checker.finish
    for block in blocks:
        if block.id not in seen:
            errors[block.case].append(f"block {block.id} was never taken")
    check_sweep(events, errors)

    # Iteration time at the measured points
    results = []
    print("seq_check: iteration time, steady state over iterations 2 to 5; model is the layer")
    print("seq_check: model of doc/schedule_report.txt with each iteration's first write held")
    print("seq_check: until the array's report of the previous iteration's last layer")
    print(f"{'case':<28} {'E':>4} {'cycles':>7} {'model':>6} {'target':>7}  result")
    for case_index, case in enumerate(cases):
        if case["kind"] != "perf":
            continue
        block = next(b for b in blocks if b.case == case_index)
        starts_of = measured.get(block.id, {})
        series = [starts_of.get(i) for i in range(1, 6)]
        edges = spec.circulants(block.bg, block.active)
        goal = spec.target(block.bg, block.active)
        model = spec.model_cycles(block.bg, block.active, hold=block.done_latency + 1)
        if None in series:
            errors[case_index].append("fewer than five iterations to measure")
            continue
        cycles = max(b - a for a, b in zip(series[1:], series[2:]))
        verdict = "pass" if cycles <= goal else "miss"
        if cycles > goal:
            errors[case_index].append(f"{cycles} cycles per iteration against {float(goal):.1f}")
        if "schedule_cycles" in case and cycles != case["schedule_cycles"]:
            errors[case_index].append(f"{cycles} cycles per iteration where the schedule model "
                                      f"gives {case['schedule_cycles']}")
        print(f"{case['name']:<28} {edges:>4} {cycles:>7} {model:>6} {float(goal):>7.1f}  "
              f"{verdict}")

    # Cycles of each part of the per-code-block overhead
    print("seq_check: per-code-block overhead in cycles: take to first read, read-only pass")
    print("seq_check: from its first read to its decision, decision to request, response to")
    print("seq_check: finish, finish to the next take")
    print(f"{'case':<28} {'E':>4} {'start-up':>8} {'read-only':>9} {'request':>7} "
          f"{'finish':>6} {'next':>4}")
    for case_index, case in enumerate(cases):
        if case["kind"] not in ("perf", "idle"):
            continue
        for block in (b for b in blocks if b.case == case_index):
            parts = overheads.get(block.id, {})
            following = overheads.get(block.id + 1, {})
            finish = parts.get("finish")
            taken = following.get("taken")
            if taken is None or finish is None or taken < finish:
                gap = "-"
            else:
                gap = taken - finish
            cells = [parts.get(k, "-") for k in ("start_up", "read_only", "request", "release")]
            print(f"{case['name']:<28} {spec.circulants(block.bg, block.active):>4} "
                  f"{cells[0]:>8} {cells[1]:>9} {cells[2]:>7} {cells[3]:>6} {gap:>4}")

    for case_index, case in enumerate(cases):
        if case["kind"] == "idle" and idle_gaps.get(case_index):
            gaps = idle_gaps[case_index]
            print(f"seq_check: {case['name']}: cycles from a finish to the next block's first "
                  f"read {[g[0] for g in gaps]}, from the load to the first read "
                  f"{[g[1] for g in gaps]}")

    # One line per case
    failed = 0
    for case_index, case in enumerate(cases):
        problems = errors.get(case_index, []) + errors.get("run", [])
        if problems:
            failed += 1
            results.append(f"FAIL {case['name']}")
            print(f"FAIL {case['name']}")
            for text in problems[:SHOWN_ERRORS]:
                print(f"  {text}")
        else:
            results.append(f"PASS {case['name']}")
            print(f"PASS {case['name']}")
    Path(args.results).write_text("\n".join(results) + "\n")
    print(f"seq_check: {len(cases) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
