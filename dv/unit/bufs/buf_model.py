"""Reference models of the channel buffers: FIFO order, head timing and read-buffer space."""
from collections import deque

DEPTH = 128

# A word written in cycle c is at the head from cycle c + 2 at the earliest,
# and the word behind a popped head follows one cycle after the pop.
PUSH_TO_HEAD = 2
POP_TO_HEAD = 1


class FifoModel:
    def __init__(self, depth=DEPTH):
        self.depth = depth
        self.reset()

    def reset(self):
        self.items = deque()
        self.head_cycle = None

    def __len__(self):
        return len(self.items)

    @property
    def full(self):
        return len(self.items) >= self.depth

    def head(self, cycle):
        """Head word if the buffer shows it in this cycle, else None."""
        if self.items and cycle >= self.head_cycle:
            return self.items[0][0]
        return None

    def needs_clock(self, cycle):
        """True while a stored word has not reached the head stage yet."""
        return bool(self.items) and cycle < self.head_cycle

    def step(self, cycle, push=None, pop=False):
        """Apply one clock edge at the end of `cycle`."""
        if pop:
            assert self.items and cycle >= self.head_cycle, "model pop without a visible head"
            self.items.popleft()
            if self.items:
                self.head_cycle = max(self.items[0][1] + PUSH_TO_HEAD, cycle + POP_TO_HEAD)
        if push is not None:
            assert not self.full, "model push while full"
            self.items.append((push, cycle))
            if len(self.items) == 1:
                self.head_cycle = cycle + PUSH_TO_HEAD


class ReadBufModel(FifoModel):
    def reset(self):
        super().reset()
        self.reserved = 0

    @property
    def free(self):
        return self.depth - len(self.items) - self.reserved

    def step(self, cycle, push=None, pop=False, reserve=0, release=0):
        assert reserve <= self.free, "reservation above free space"
        take = release + (1 if push is not None else 0)
        assert take <= self.reserved + reserve, "push or release without reserved words"
        super().step(cycle, push=push, pop=pop)
        self.reserved += reserve - take
