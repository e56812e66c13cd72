"""What a MAC keeps of the result stream: committed results, and jobs to resend."""

from dataclasses import dataclass, field

from .block import OUTCOME_CANCELLED


@dataclass
class Mac:
    """Holds results until their epoch commits, drops aborted epochs.

    Feed it the packets in the order they leave m_res: result(result,
    epoch), commit(epoch) and abort(oldest, newest).
    """

    released: list = field(default_factory=list)
    resubmit: list = field(default_factory=list)
    held: dict = field(default_factory=dict)

    def result(self, result, epoch):
        if result.outcome == OUTCOME_CANCELLED:
            self.resubmit.append(result.index)
            return
        self.held.setdefault(epoch, []).append(result)

    def commit(self, epoch):
        self.released += self.held.pop(epoch, [])

    def abort(self, oldest, newest):
        epoch = oldest
        dropped = []
        while True:
            dropped += self.held.pop(epoch, [])
            if epoch == newest:
                break
            epoch = (epoch + 1) % 256
        self.resubmit += [result.index for result in dropped]
        self.resubmit.sort()
