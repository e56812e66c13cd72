"""The inline block at its ports: jobs and LLR packets in, result packets out."""

from dataclasses import dataclass, field

import numpy as np

from . import crc, decoder, harq, raterec, tables
from .job import REJ_HARQ_MISMATCH, REJ_NONE, derive

LLR_BEAT = 64
RESULT_BITS = 256
JOBS = 32

# Trailer outcomes
OUTCOME_DECODED = 0
OUTCOME_REJECTED = 1
OUTCOME_CANCELLED = 2
OUTCOME_ARRAY_FAILED = 3

# Error flags, as in the status table and the trailer
ERR_SHORT = 1 << 0
ERR_LONG = 1 << 1
ERR_SB_READ = 1 << 2
ERR_SB_WRITE = 1 << 3
ERR_ARRAY_FAILED = 1 << 4

# Status-table states
STATE_DONE = 3
STATE_COMMITTED = 4
STATE_ABORTED = 5
STATE_CANCELLED = 6
STATE_REJECTED = 7

# Register map
REG_CTRL = 0x004
REG_DECODE_CFG = 0x014
REG_EPOCH_JOBS = 0x018
REG_SB_BASE_LO = 0x020
REG_SB_BASE_HI = 0x024
REG_SB_LAYOUT = 0x028


@dataclass
class Config:
    offset: int = 1
    default_iter: int = 8
    epoch_jobs: int = 8
    sb_base: int = 0
    cb_shift: int = 16
    half_shift: int = 24
    slot_shift: int = 25

    def register_writes(self):
        """Register writes that set this configuration and enable the block."""
        return [
            (REG_DECODE_CFG, (self.offset & 0xF) | (self.default_iter & 0x3F) << 8),
            (REG_EPOCH_JOBS, self.epoch_jobs & 0x3F),
            (REG_SB_BASE_LO, self.sb_base & 0xFFFFFC00),
            (REG_SB_BASE_HI, (self.sb_base >> 32) & 0xFF),
            (REG_SB_LAYOUT, self.cb_shift | self.half_shift << 8 | self.slot_shift << 16),
            (REG_CTRL, 1),
        ]

    def layout(self):
        return harq.Layout(self.sb_base, self.cb_shift, self.half_shift, self.slot_shift)


@dataclass
class Faults:
    """Soft-buffer bursts that answer SLVERR, by 1 KiB-aligned address."""

    read: set = field(default_factory=set)
    write: set = field(default_factory=set)

    def lines(self):
        return [f"read {a:010x} slverr" for a in sorted(self.read)] + [
            f"write {a:010x} slverr" for a in sorted(self.write)
        ]


@dataclass
class JobResult:
    index: int
    handle: int
    job: object
    params: object
    outcome: int = OUTCOME_DECODED
    reject: int = REJ_NONE
    errors: int = 0
    cb_ok: list = field(default_factory=list)
    iterations: list = field(default_factory=list)
    syndrome_ok: list = field(default_factory=list)
    read_only_passes: int = 0
    tb_ok: bool = False
    payload: np.ndarray = None
    active_rows: list = field(default_factory=list)
    read_half: int = None
    write_half: int = None
    read_error_bursts: list = field(default_factory=list)
    write_error_bursts: list = field(default_factory=list)
    epoch: int = 0
    poisoned: bool = False
    unspecified: str = ""

    @property
    def decoded(self):
        return self.outcome == OUTCOME_DECODED

    @property
    def c(self):
        return self.params.c if self.decoded else 0

    @property
    def failed(self):
        return sum(not ok for ok in self.cb_ok)

    def cb_circulants(self, r):
        """Non-null circulants of code block r's active rows, one iteration's work."""
        table = tables.base_graph(self.params.bg, self.params.ils)
        return int((table[self.active_rows[r]] >= 0).sum())

    @property
    def circulants(self):
        """Circulants of the code block with the most active rows."""
        if not self.decoded:
            return 0
        return max(self.cb_circulants(r) for r in range(self.params.c))

    @property
    def max_iterations(self):
        return max(self.iterations, default=0)

    def cb_bitmap_words(self):
        bitmap = sum(1 << r for r, ok in enumerate(self.cb_ok) if ok)
        return [(bitmap >> (32 * w)) & 0xFFFFFFFF for w in range(5)]

    def packet(self, epoch=0):
        """Result packet as (tlast, 256-bit beat) pairs."""
        header = _beat(
            [
                1 | (self.handle & 0x1F) << 8 | (epoch & 0xFF) << 16,
                (self.job.tag & 0xFFFF) | (self.job.slot & 0xFF) << 16,
                self.job.tbs & 0x1FFFFF if self.decoded else 0,
            ]
        )
        beats = [(0, header)]
        if self.decoded:
            bits = self.payload.astype(np.uint8)
            for start in range(0, len(bits), RESULT_BITS):
                chunk = bits[start : start + RESULT_BITS]
                value = int.from_bytes(np.packbits(chunk, bitorder="little").tobytes(), "little")
                beats.append((0, value))
        trailer = _beat(
            [
                self.outcome
                | (self.reject & 0xF) << 4
                | (self.errors & 0x1F) << 8
                | int(self.tb_ok) << 16,
                (self.c & 0xFF) | (self.failed & 0xFF) << 8 | (self.max_iterations & 0x3F) << 16,
            ]
            + self.cb_bitmap_words()
            + [epoch & 0xFF]
        )
        beats.append((1, trailer))
        return beats

    def status_words(self, state=None, epoch=0):
        """The eight status-table words of the job in its final state."""
        if state is None:
            state = {
                OUTCOME_DECODED: STATE_COMMITTED,
                OUTCOME_REJECTED: STATE_REJECTED,
                OUTCOME_CANCELLED: STATE_CANCELLED,
                OUTCOME_ARRAY_FAILED: STATE_CANCELLED,
            }[self.outcome]
        words = [
            state
            | (self.reject & 0xF) << 4
            | (epoch & 0xFF) << 8
            | (self.errors & 0x1F) << 16
            | (self.c & 0xFF) << 24,
            (self.job.tag & 0xFFFF) | (self.job.slot & 0xFF) << 16 | (self.max_iterations & 0x3F) << 24,
        ]
        words += self.cb_bitmap_words()
        words.append(int(self.tb_ok) | (self.failed & 0xFF) << 8)
        return words


def _beat(words):
    value = 0
    for position, word in enumerate(words):
        value |= (word & 0xFFFFFFFF) << (32 * position)
    return value


def packet_llrs(packet, g):
    """The G LLRs a packet carries, and its length-error flags."""
    packet = np.asarray(packet, dtype=np.int64).reshape(-1, LLR_BEAT)

    # A packet of G = 0 still holds one beat, which is its full length
    expected = max(1, -(-g // LLR_BEAT))
    errors = 0
    if len(packet) < expected:
        errors |= ERR_SHORT
    elif len(packet) > expected:
        errors |= ERR_LONG
    llrs = np.zeros(expected * LLR_BEAT, dtype=np.int64)
    present = packet[:expected].ravel()
    llrs[: len(present)] = present
    return np.maximum(llrs[:g], -raterec.LLR_MAX), errors


def active_rows(coverage, bg):
    rows = tables.ROWS[bg]
    systematic = tables.SYSTEMATIC_COLUMNS[bg]
    active = np.zeros(rows, dtype=bool)
    active[:4] = True
    for row in range(4, rows):
        active[row] = bool(coverage[row + systematic])
    return active


class Block:
    """Transaction-level model of sx_ldpc_inline.

    Jobs run in push order. Without an epoch list every job is its own
    epoch and commits before the next job starts, which gives the same
    results as any grouping unless a write error meets a later job of the
    same slot in the same epoch. Such a job reads the pending half in place
    as zeros and carries the write error.
    """

    def __init__(self, config=None, faults=None, slots=256):
        self.config = config or Config()
        self.faults = faults or Faults()
        self.layout = self.config.layout()
        self.contexts = harq.ContextTable(slots)

    def run(self, jobs, packets, epochs=None, aborted=(), cancelled=()):
        """Run jobs in push order and return one JobResult each.

        epochs gives each job's epoch (default: one epoch per job). Every
        epoch ends with a commit, or with an abort when it is in aborted.
        Jobs whose index is in cancelled complete with no decode.
        """
        results = []
        current = None

        def close(epoch):
            if epoch in aborted:
                self.contexts.abort({epoch})
            else:
                self.contexts.commit(epoch)

        for index, (job, packet) in enumerate(zip(jobs, packets)):
            if index in cancelled:
                results.append(self.cancel_job(index, job, packet))
                continue
            epoch = index if epochs is None else epochs[index]
            if current is not None and epoch != current:
                close(current)
            current = epoch
            results.append(self.run_job(index, job, packet, epoch))
        if current is not None:
            close(current)
        return results

    def cancel_job(self, index, job, packet):
        params = derive(job, self.config.offset, self.config.default_iter)
        result = JobResult(index=index, handle=index % JOBS, job=job, params=params)
        _, result.errors = packet_llrs(packet, job.g)
        result.outcome = OUTCOME_CANCELLED
        return result

    def run_job(self, index, job, packet, epoch):
        params = derive(job, self.config.offset, self.config.default_iter)
        result = JobResult(index=index, handle=index % JOBS, job=job, params=params, epoch=epoch)
        llrs, result.errors = packet_llrs(packet, job.g)

        # Descriptor checks
        if params.reject != REJ_NONE:
            result.outcome = OUTCOME_REJECTED
            result.reject = params.reject
            return result

        # Context at job start
        mismatch, read, write = self.contexts.start(
            job.slot, epoch, job.new_data, params.bg, params.zc, params.c
        )
        if mismatch:
            result.outcome = OUTCOME_REJECTED
            result.reject = REJ_HARQ_MISMATCH
            return result
        result.read_half, result.write_half = read, write
        stored = None if read is None else self.contexts.slots[job.slot].halves[read]
        if stored is not None and (stored.ncb, stored.k_prime) != (params.ncb, params.k_prime):
            result.unspecified = "reads a half written with another Ncb or K'"

        # A pending half with a write error is read as zeros, so the job
        # issues no read but keeps the half's coverage and reports the error
        pending = self.contexts.slots[job.slot].pending
        result.poisoned = read is not None and read == pending.half and pending.write_error
        if result.poisoned:
            result.read_half = None

        # The half records the longest transmission (the last code block's E),
        # while each code block's active rows follow its own transmission
        columns = tables.CODEWORD_COLUMNS[params.bg]
        stored_coverage = stored.coverage if stored is not None else np.zeros(columns, dtype=bool)
        coverage = stored_coverage | raterec.covered_columns(params, params.e[-1], columns)
        for count in params.e:
            own = stored_coverage | raterec.covered_columns(params, count, columns)
            result.active_rows.append(active_rows(own, params.bg))
        read_span = harq.span(stored.coverage, params) if stored is not None else []
        if result.poisoned:
            read_span = []
        write_span = harq.span(coverage, params)

        # Rate recovery, combining and decoding per code block
        buffers = []
        hard_bits = []
        start = 0
        for r, count in enumerate(params.e):
            recovered = raterec.recover(llrs[start : start + count], params, job.qm)
            start += count
            combined = recovered.astype(np.int64)
            if stored is not None:
                previous = np.zeros(params.n, dtype=np.int64)
                for burst in read_span:
                    address = self.layout.address(job.slot, read, r, burst * harq.BURST_BYTES)
                    window = slice(burst * harq.BURST_BYTES, (burst + 1) * harq.BURST_BYTES)
                    if address in self.faults.read:
                        result.read_error_bursts.append(address)
                        continue
                    previous[window] = stored.buffers[r][window]
                combined = raterec.saturate(previous + combined)
            combined[params.filler_start : min(params.filler_end, params.ncb)] = raterec.LLR_MAX
            combined[params.ncb :] = 0
            buffers.append(combined.astype(np.int16))
            for burst in write_span:
                address = self.layout.address(job.slot, write, r, burst * harq.BURST_BYTES)
                if address in self.faults.write:
                    result.write_error_bursts.append(address)

            posterior = decoder.initial_posteriors(combined, params)
            check_bits = params.k_prime
            crc_name = "24B" if params.cb_crc else params.tb_crc
            outcome = decoder.decode_block(
                posterior,
                params.bg,
                params.zc,
                result.active_rows[r],
                params.max_iter,
                params.offset,
                check_bits,
                crc_name,
            )
            result.cb_ok.append(outcome.passed)
            result.syndrome_ok.append(outcome.syndrome_ok)
            result.iterations.append(outcome.iterations)
            result.read_only_passes += int(outcome.read_only_pass)
            keep = params.k_prime - 24 if params.cb_crc else params.a + params.tb_crc_len
            hard_bits.append(outcome.hard[:keep])

        # Soft-buffer errors and the stored half
        if result.read_error_bursts:
            result.errors |= ERR_SB_READ
        if result.write_error_bursts or result.poisoned:
            result.errors |= ERR_SB_WRITE
        content = harq.Half(
            params.bg, params.zc, params.c, coverage, buffers, params.ncb, params.k_prime
        )
        self.contexts.store(job.slot, write, content, job.new_data, bool(result.write_error_bursts))

        # Desegmentation and the transport-block CRC
        block = np.concatenate(hard_bits)
        result.tb_ok = crc.check(block, params.tb_crc)
        result.payload = block[: params.a]
        return result
