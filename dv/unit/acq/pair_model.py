"""Reference model of one correlator's crossing-pair tracker, clock by clock.

Written from the tracker's rules: an upward threshold crossing opens an excursion, which is
evaluated once, as strong when it first reaches the strong level and as weak when it ends below
it. An excursion that rises within N/32 of the end of the last one joins the newest edge and is
tested from that edge's position. A crossing pairs with a kept edge whose spacing lies within N/64
of N + Ng for a guard Ng (from N + Ng - N/64 up to, not including, N + Ng + N/64): at once when
both are strong, and otherwise only when the edge was itself such a spacing after an earlier edge
at the same guard. Two edges are kept, and a new one displaces an edge too old to pair with it
first, then a weak one, then the older one. A flush empties the tracker and a seed leaves one edge;
either one takes the place of an entry in the same clock, and the excursion running at that time
has no crossing of its own.
"""

COUNT_MOD = 1 << 24
GUARD_DIVIDERS = (32, 16, 8, 4)


def spacing_guard(spacing, size):
    """Guard code whose spacing window holds the spacing, or None."""
    for code, divider in enumerate(GUARD_DIVIDERS):
        centre = size + size // divider
        if centre - size // 64 <= spacing < centre + size // 64:
            return code
    return None


def too_old(spacing, size):
    """An edge at this distance pairs with no crossing from here on."""
    return spacing >= size + size // 4 + size // 64


class Edge:
    def __init__(self, pos, strong, chained, chain_guard):
        self.pos = pos
        self.strong = strong
        self.chained = chained
        self.chain_guard = chain_guard


class PairTracker:
    """step() takes one clock's inputs and returns (hit, guard, pos, strong) of that clock."""

    def __init__(self):
        self.in_excursion = True
        self.evaluated = True
        self.rise_pos = 0
        self.joins = False
        self.fall_pos = 0
        self.edges = []  # oldest first, at most two

    def flush(self):
        self.in_excursion = True
        self.evaluated = True
        self.edges = []

    def seed(self, pos, strong, guard):
        self.in_excursion = True
        self.evaluated = True
        self.fall_pos = pos
        self.edges = [Edge(pos, strong, True, guard)]

    def step(self, size, flush=False, seed=None, entry=None):
        if flush:
            self.flush()
            return (False, 0, 0, False)
        if seed is not None:
            self.seed(*seed)
            return (False, 0, 0, False)
        if entry is None:
            return (False, 0, 0, False)
        above, strong, pos = entry
        strong = strong and above
        result = (False, 0, 0, False)
        if above and not self.in_excursion:
            self.in_excursion = True
            self.evaluated = False
            self.rise_pos = pos
            self.joins = bool(self.edges) and (pos - self.fall_pos) % COUNT_MOD < size // 32
            if strong:
                result = self.evaluate(size, True)
        elif above and strong and not self.evaluated:
            result = self.evaluate(size, True)
        elif not above and self.in_excursion:
            self.in_excursion = False
            self.fall_pos = pos
            if not self.evaluated:
                result = self.evaluate(size, False)
        return result

    def evaluate(self, size, strong):
        self.evaluated = True
        test_pos = self.edges[-1].pos if self.joins else self.rise_pos
        candidates = self.edges[:-1] if self.joins else self.edges
        fits = []
        pairs = []
        for edge in candidates:
            spacing = (test_pos - edge.pos) % COUNT_MOD
            guard = spacing_guard(spacing, size)
            if guard is None:
                continue
            fits.append(guard)
            if (strong and edge.strong) or (edge.chained and edge.chain_guard == guard):
                pairs.append(guard)
        if self.joins:
            newest = self.edges[-1]
            newest.strong = newest.strong or strong
            if not newest.chained and fits:
                newest.chained = True
                newest.chain_guard = fits[-1]
        else:
            crossing = Edge(self.rise_pos, strong, bool(fits), fits[-1] if fits else 0)
            if len(self.edges) == 2:
                older, newer = self.edges
                if too_old((test_pos - older.pos) % COUNT_MOD, size):
                    self.edges = [newer]
                elif newer.strong or not older.strong:
                    self.edges = [newer]
                else:
                    self.edges = [older]
            self.edges.append(crossing)
        if pairs:
            return (True, pairs[-1], test_pos, strong)
        return (False, 0, 0, False)
