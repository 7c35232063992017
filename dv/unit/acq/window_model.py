"""Reference model of the symbol window, written from its port contract.

The stream is one sample per index; the count of sample k is count0 + k modulo 2^24. Events apply
before their sample (load, enable, bound, reset), except a move request, which is raised after its
sample and held until it is taken at a window's last sample. The first window after a reset, a
load or a low enable takes no move."""

COUNT_MOD = 1 << 24
SIZE = {0: 2048, 1: 4096, 2: 8192}
SYMBOL_COUNT_MOD = 272
WIN_POS_MOD = 1 << 16


def sample_value(count):
    """Sample content used by the testbench and the model: a function of the sample count."""
    re = (count * 37 + 11) % 16384 - 8192
    im = (count * 101 + 7) % 16384 - 8192
    return re, im


def guard_length(mode, guard, max_log2):
    size = min(SIZE[mode], 1 << max_log2)
    return size >> (5 - guard)


def fft_size(mode, max_log2):
    return min(SIZE[mode], 1 << max_log2)


def signed_count(value):
    value %= COUNT_MOD
    return value - COUNT_MOD if value >= COUNT_MOD // 2 else value


class Window:
    def __init__(self, max_log2):
        self.max_log2 = max_log2
        self.reset()
        self.bound = 0
        self.enable = False
        self.mode = 0
        self.guard = 0
        self.expected = []
        self.request = None

    def reset(self):
        self.armed = False
        self.in_window = False
        self.next_start = 0
        self.fill = 0
        self.size = 0
        self.guard_len = 0
        self.symbols = 0
        self.win_pos = 0
        self.request = None
        self.settled = False

    def symbol_length(self):
        return fft_size(self.mode, self.max_log2) + guard_length(self.mode, self.guard,
                                                                 self.max_log2)

    def event(self, kind, args):
        if kind == "reset":
            self.reset()
        elif kind == "enable":
            self.enable = bool(args[0])
            if not self.enable:
                self.armed = False
                self.in_window = False
                self.settled = False
        elif kind == "bound":
            self.bound = args[0]
        elif kind == "load":
            self.mode, self.guard = args[1], args[2]
            self.settled = False
            if self.enable:
                self.armed = True
                self.in_window = False
                self.next_start = args[0] % COUNT_MOD
        elif kind == "move":
            assert self.request is None, "one outstanding request at a time"
            self.request = args[0]

    def take_move(self):
        request = self.request
        upper = self.bound
        lower = -min(self.bound, self.guard_len)
        taken = min(max(request, lower), upper)
        self.request = None
        return taken, int(taken != request)

    def sample(self, count):
        if not self.enable:
            return
        if self.in_window:
            self.expected.append(("W", self.fill, count))
            if self.fill == self.size - 1:
                self.in_window = False
                taken = 0
                if self.request is not None and self.settled:
                    taken, clamped = self.take_move()
                    self.expected.append(("M", taken, clamped))
                self.settled = True
                self.expected.append(("B", self.symbols, self.win_pos))
                self.symbols = (self.symbols + 1) % SYMBOL_COUNT_MOD
                self.win_pos = (self.win_pos + taken) % WIN_POS_MOD
                self.next_start = (count + 1 + self.guard_len + taken) % COUNT_MOD
            else:
                self.fill += 1
        elif self.armed and count == self.next_start:
            self.in_window = True
            self.size = fft_size(self.mode, self.max_log2)
            self.guard_len = guard_length(self.mode, self.guard, self.max_log2)
            self.expected.append(("W", 0, count))
            self.fill = 1
        elif self.armed and signed_count(count - self.next_start) > 0:
            self.next_start = (self.next_start + self.symbol_length()) % COUNT_MOD


def run(events, count0, length, max_log2):
    """Expected fill writes, moves and boundaries for a stimulus."""
    window = Window(max_log2)
    by_index = {}
    for index, kind, args in events:
        by_index.setdefault(index, []).append((kind, args))
    pending_moves = []
    for index in range(length):
        for kind, args in by_index.get(index, []):
            if kind != "move":
                window.event(kind, args)
        if window.request is None and pending_moves:
            window.event("move", [pending_moves.pop(0)])
        window.sample((count0 + index) % COUNT_MOD)
        for kind, args in by_index.get(index, []):
            if kind == "move":
                pending_moves.append(args[0])
    return window.expected
