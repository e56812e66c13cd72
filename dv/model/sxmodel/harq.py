"""HARQ contexts, soft-buffer halves, spans and injected memory faults."""

from dataclasses import dataclass, field

import numpy as np

BURST_BYTES = 1024


@dataclass
class Half:
    """What a written half holds: one combined buffer per code block."""

    bg: int
    zc: int
    c: int
    coverage: np.ndarray
    buffers: list
    ncb: int = 0
    k_prime: int = 0


@dataclass
class Pending:
    epoch: int
    half: int
    write_error: bool = False
    new_data: bool = False


@dataclass
class SlotContext:
    committed: int = None
    halves: list = field(default_factory=lambda: [None, None])
    pending: Pending = None


@dataclass
class Layout:
    base: int = 0
    cb_shift: int = 16
    half_shift: int = 24
    slot_shift: int = 25

    def address(self, slot, half, cb, position):
        return (
            self.base
            + (slot << self.slot_shift)
            + (half << self.half_shift)
            + (cb << self.cb_shift)
            + position
        )


def span(coverage, params):
    """Burst indices holding a position of a covered column below Ncb."""
    bursts = set()
    for column in np.nonzero(coverage)[0]:
        if column < 2:
            continue
        first = (column - 2) * params.zc
        last = min((column - 1) * params.zc, params.ncb) - 1
        if last >= first:
            bursts.update(range(first // BURST_BYTES, last // BURST_BYTES + 1))
    return sorted(bursts)


class ContextTable:
    """Slot contexts with the pending, commit and abort rules."""

    def __init__(self, slots=256):
        self.slots = [SlotContext() for _ in range(slots)]

    def start(self, slot, epoch, new_data, bg, zc, c):
        """Context lookup at job start.

        Returns (mismatch, read half or None, write half). Raises when the
        slot is pending in another epoch, where the block would hold the job.
        """
        context = self.slots[slot]
        if context.pending is not None and context.pending.epoch != epoch:
            raise RuntimeError(f"slot {slot} is pending in epoch {context.pending.epoch}")
        if context.pending is not None:
            write = context.pending.half
            read = None if new_data else write
        else:
            # An empty slot writes half 0, a written slot the half it does not hold
            write = 0 if context.committed is None else 1 - context.committed
            read = None if new_data else context.committed
        if read is not None and context.halves[read] is not None:
            stored = context.halves[read]
            if (stored.bg, stored.zc, stored.c) != (bg, zc, c):
                return True, None, None
        elif read is not None:
            read = None
        if context.pending is None:
            context.pending = Pending(epoch=epoch, half=write)
        return False, read, write

    def store(self, slot, half, content, new_data, write_error):
        context = self.slots[slot]
        context.halves[half] = content
        context.pending.new_data |= new_data
        context.pending.write_error |= write_error

    def commit(self, epoch):
        """Flip every slot pending in epoch, with the write-error rule."""
        for context in self.slots:
            pending = context.pending
            if pending is None or pending.epoch != epoch:
                continue
            if not pending.write_error:
                context.committed = pending.half
            elif pending.new_data:
                context.committed = None
                context.halves = [None, None]
            context.pending = None

    def abort(self, epochs):
        """Drop the pending halves of the aborted epochs without a flip."""
        for context in self.slots:
            pending = context.pending
            if pending is None or pending.epoch not in epochs:
                continue
            context.halves[pending.half] = None
            context.pending = None
