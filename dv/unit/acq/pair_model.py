"""Reference model of one correlator's crossing-pair tracker, clock by clock, from the mode step
of the Acquisition chapter (doc/acquisition.rst)."""

COUNT_MOD = 1 << 24
GUARD_DIVIDERS = (32, 16, 8, 4)


def distance(later, earlier):
    """Samples from earlier to later on the wrapping sample count."""
    return (later - earlier) % COUNT_MOD


def spacing_guard(spacing, size):
    """Guard whose pair window holds the spacing, or None.

    The windows N + Ng - N/64 to N + Ng + N/64 (upper end excluded) touch but never overlap, so a
    spacing names one guard at most."""
    for code, divider in enumerate(GUARD_DIVIDERS):
        centre = size + size // divider
        if centre - size // 64 <= spacing < centre + size // 64:
            return code
    return None


def reach(size):
    """The edge reach, N + 17N/64, where the GI 1/4 window ends."""
    return size + 17 * size // 64


class Edge:
    """A kept edge: the first position of its prefix (or of the strong excursion that took a weak
    edge over), whether any of its excursions was strong,
    every guard at whose spacing its crossing paired with an earlier edge, and whether the stream
    has passed it by the reach."""

    def __init__(self, pos, strong, guards):
        self.pos = pos
        self.strong = strong
        self.guards = set(guards)
        self.aged = False

    def too_old(self, pos, size):
        """An edge N + 17N/64 or more back from pos, or marked as aged, is too old to pair."""
        return self.aged or distance(pos, self.pos) >= reach(size)


class PairTracker:
    """step() takes one clock's inputs and returns (hit, guard, pos, strong) of that clock."""

    def __init__(self):
        self.clear(None)

    def clear(self, seed):
        # the excursion in progress, if any, has no crossing, and the tracker waits for an entry
        # below the threshold before it takes a rise
        self.inside = True
        self.pending = False
        self.crossing = False
        self.rise_pos = 0
        self.joins = False
        self.end_pos = None
        self.join_open = False
        if seed is None:
            self.edges = []
            self.last_on_edge = False
        else:
            pos, strong, guard = seed
            self.edges = [Edge(pos, strong, {guard})]
            self.last_on_edge = True

    def step(self, size, reset=False, flush=False, seed=None, entry=None):
        none = (False, 0, 0, False)
        if reset or flush:
            self.clear(None)
            return none
        if seed is not None:
            self.clear(seed)
            return none
        if entry is None:
            return none
        above, strong, pos = entry
        if strong and not above:
            raise ValueError("an entry at the strong level is above the threshold")

        # a rise this far past the last excursion's end no longer joins it, even after the count
        # wraps
        if self.join_open and distance(pos, self.end_pos) >= size // 32:
            self.join_open = False

        result = none
        if above and not self.inside:
            self.inside = True
            self.pending = True
            self.crossing = True
            self.rise_pos = pos
            self.joins = self.last_on_edge and self.join_open
            if strong:
                result = self.evaluate(size, True)
        elif above and self.pending and strong:
            result = self.evaluate(size, True)
        elif not above and self.inside:
            self.inside = False
            self.end_pos = pos
            self.join_open = True
            if self.pending:
                result = self.evaluate(size, False)
            if self.crossing:
                self.last_on_edge = True

        # the stream passing an edge by the reach marks it, outside an excursion still to be
        # evaluated, so that a rise inside the window is still paired at the excursion's end
        if not self.pending:
            for edge in self.edges:
                if distance(pos, edge.pos) >= reach(size):
                    edge.aged = True
        return result

    def evaluate(self, size, strong):
        self.pending = False
        # a joining excursion that turns strong takes a weak newest edge over: the edge moves to
        # the excursion's own crossing, which pairs against the older edge as a new edge would
        takeover = self.joins and strong and not self.edges[-1].strong
        if takeover:
            test_pos = self.rise_pos
            candidates = [edge for edge in self.edges[:-1] if not edge.aged]
        elif self.joins:
            test_pos = self.edges[-1].pos
            candidates = self.edges[:-1]
        else:
            test_pos = self.rise_pos
            candidates = [edge for edge in self.edges if not edge.aged]

        paired = set()
        taken = []
        for edge in candidates:
            guard = spacing_guard(distance(test_pos, edge.pos), size)
            if guard is None:
                continue
            paired.add(guard)
            if (strong and edge.strong) or guard in edge.guards:
                taken.append(guard)

        if takeover:
            newest = self.edges[-1]
            newest.pos = test_pos
            newest.strong = True
            newest.guards = paired
        elif self.joins:
            newest = self.edges[-1]
            newest.strong = newest.strong or strong
            newest.guards |= paired
        else:
            if len(self.edges) == 2:
                self.edges.remove(self.displaced(test_pos, size))
            self.edges = [edge for edge in self.edges if not edge.too_old(test_pos, size)]
            self.edges.append(Edge(test_pos, strong, paired))

        # candidates run oldest first, so two pairs at once name the nearer edge's guard
        if taken:
            return (True, taken[-1], test_pos, strong)
        return (False, 0, 0, False)

    def displaced(self, pos, size):
        stale = [edge for edge in self.edges if edge.too_old(pos, size)]
        if stale:
            return stale[0]
        weak = [edge for edge in self.edges if not edge.strong]
        if weak:
            return weak[0]
        return self.edges[0]
