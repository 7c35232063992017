"""Reference model of the TPS decoder unit test: TPS words, BCH parity and the fast decode.

Written from the broadcast standard's TPS description (68-bit word, two sync words, BCH(67,53)
shortened from BCH(127,113)) and from the decoder's specification in doc/tps.rst. Bit lists hold
s0..s67 with s0 at index 0.
"""

SYNC_EVEN = [0, 0, 1, 1, 0, 1, 0, 1, 1, 1, 1, 0, 1, 1, 1, 0]  # frames 1 and 3 (numbers 0 and 2)
SYNC_ODD = [1 - b for b in SYNC_EVEN]
DVBT_POLY = 0x0377  # x^14 + x^9 + x^8 + x^6 + x^5 + x^4 + x^2 + x + 1, x^14 implied
PARITY_BITS = 14
WORD_BITS = 68
FRAME_SYMBOLS = 68
SUPERFRAME = 272

COMMON_POSITIONS = list(range(17, 23)) + list(range(25, 40)) + list(range(48, 54))
CELL_POSITIONS = list(range(40, 48))


def remainder(bits, poly=DVBT_POLY):
    """Remainder of the polynomial with coefficients bits (first is the highest power)."""
    generator = (1 << PARITY_BITS) | poly
    value = 0
    for b in bits:
        value = (value << 1) | b
        if value >> PARITY_BITS:
            value ^= generator
    return value


def put(bits, first, width, value):
    for i in range(width):
        bits[first + i] = (value >> (width - 1 - i)) & 1


def make_word(frame, info, poly=DVBT_POLY):
    """Word of frame number 0..3 of the superframe; info holds the field values."""
    bits = [0] * WORD_BITS
    bits[1:17] = SYNC_ODD if frame % 2 else SYNC_EVEN
    put(bits, 17, 6, info.get("length", 0b011111))
    put(bits, 23, 2, frame)
    put(bits, 25, 2, info.get("constellation", 1))
    put(bits, 27, 3, info.get("hierarchy", 0))
    put(bits, 30, 3, info.get("rate_hp", 1))
    put(bits, 33, 3, info.get("rate_lp", 2))
    put(bits, 36, 2, info.get("guard", 0))
    put(bits, 38, 2, info.get("mode", 0))
    cell = info.get("cell_id", 0)
    put(bits, 40, 8, (cell >> 8) & 0xFF if frame % 2 == 0 else cell & 0xFF)
    put(bits, 48, 2, info.get("dvbh", 0))
    put(bits, 50, 4, info.get("reserved", 0))
    parity = remainder(bits[1:54] + [0] * PARITY_BITS, poly)
    put(bits, 54, PARITY_BITS, parity)
    return bits


def word_value(bits):
    """Register view: bit i is s_i."""
    return sum(b << i for i, b in enumerate(bits))


def prbs_bits(count):
    """Pilot reference w_k: x^11 + x^2 + 1 from all ones, one bit per carrier."""
    state = [1] * 11
    out = []
    for _ in range(count):
        out.append(state[10])
        feedback = state[10] ^ state[8]
        state = [feedback] + state[:10]
    return out


class Decoder:
    """Fast decode on the stream of per-symbol differential bits.

    step() takes one tracked symbol: its count and its bit, or None when the symbol gives no bit
    (no consecutive previous symbol), with present=False for a symbol that never arrived. It
    returns the events of that symbol. resume() is a warm wake: the word, lock and frame offset of
    before sleep come back and the history is empty. A lock from a sync word is provisional until
    a codeword in its framing has a zero syndrome. While searching, a newest bit that may be s67 of
    a frame (its s2 to s16 received and equal to a sync word's) makes the frame a candidate
    codeword, which locks at once when it checks.
    """

    def __init__(self, poly=DVBT_POLY, loss_count=4):
        self.poly = poly
        self.loss_limit = max(loss_count, 1)
        self.index = -1
        self.bits = {}
        self.run_start = 0
        self.state = "search"
        self.word = [0] * WORD_BITS
        self.word_valid = False
        self.last_common = None
        self.last_cell = {0: None, 1: None}
        self.misses = 0
        self.offset = 0
        self.latest_count = 0
        self.resumed = False
        self.provisional = False
        # false sync words met: refused at detection, and provisional locks dropped
        self.refused = 0
        self.dropped = 0
        # frame-end codeword checks: locks taken, and failed checks (silent)
        self.frame_end_locks = 0
        self.frame_end_failed = 0
        self.frame_end_dropped = 0

    def restart(self):
        self.bits = {}
        self.run_start = self.index + 1
        self.state = "search"
        self.misses = 0
        self.resumed = False
        self.provisional = False

    def resume(self, word, locked, offset, count):
        """count: the count of the first symbol after the wake, which continues the keeper's."""
        self.bits = {}
        self.run_start = self.index + 1
        self.misses = 0
        self.offset = offset
        self.word = list(word)
        # a word that holds no sync word was never decoded
        known = any(word[1:17])
        self.word_valid = known
        self.last_common = [word[i] for i in COMMON_POSITIONS] if known else None
        self.last_cell = {0: None, 1: None}
        if known:
            self.last_cell[word[24]] = [word[i] for i in CELL_POSITIONS]
        self.state = "locked" if locked else "search"
        # until a whole sync word has been received after the wake, a sync check decides nothing
        self.resumed = locked
        self.provisional = False
        position = (count + offset) % SUPERFRAME
        self.frame_start = self.index + 1 - position % FRAME_SYMBOLS
        self.frame_number = position // FRAME_SYMBOLS

    def received(self, index):
        return index >= self.run_start and index <= self.index

    def _publish(self, word, events):
        common = [word[i] for i in COMMON_POSITIONS]
        cell = [word[i] for i in CELL_POSITIONS]
        parity = word[24]
        change = (self.last_common is not None and common != self.last_common) or (
            self.last_cell[parity] is not None and cell != self.last_cell[parity])
        if change:
            events["change"] = 1
        self.last_common = common
        self.last_cell[parity] = cell
        self.word = list(word)
        self.word_valid = True

    def step(self, count, bit, present=True, interrupted=False):
        """interrupted: a restart comes while the frame-end codeword of this bit is checked."""
        self.index += 1
        j = self.index
        self.latest_count = count
        events = {"lock": 0, "syndrome": 0, "change": 0, "loss": 0}
        if bit is None:
            self.run_start = j + 1
            if self.state == "assemble":
                self.state = "search"
        else:
            self.bits[j] = bit

        if self.state == "search" and bit is not None:
            window = [self.bits[i] for i in range(j - 15, j + 1)] \
                if j - self.run_start + 1 >= 16 else None
            if window in (SYNC_EVEN, SYNC_ODD):
                self._detect(j, count, window == SYNC_ODD)
            elif j - self.run_start + 1 >= 66:
                self._frame_end(j, count, events, interrupted)
        elif self.state == "assemble" and bit is not None:
            position = j - self.frame_start
            if 17 <= position <= 53 and position not in self.assembled:
                if position not in CELL_POSITIONS or not self.cell_previous:
                    self.assembled[position] = bit
            if position == 23 and self.frame_high is None:
                self.frame_high = bit
        elif self.state == "locked" and present:
            position = (j - self.frame_start) % FRAME_SYMBOLS
            frame = (self.frame_number + (j - self.frame_start) // FRAME_SYMBOLS) % 4
            complete = all(self.received(i) for i in range(j - 15, j + 1))
            if position == 16 and (complete or not self.resumed):
                self.resumed = False
                expected = SYNC_ODD if frame % 2 else SYNC_EVEN
                ok = complete and [self.bits[i] for i in range(j - 15, j + 1)] == expected
                if ok:
                    self.misses = 0
                else:
                    self.misses += 1
                    if self.misses >= self.loss_limit:
                        events["loss"] = 1
                        self.state = "search"
                        self.misses = 0
            if position == 67 and self.state == "locked" and all(
                    self.received(i) for i in range(j - 66, j + 1)):
                codeword = [self.bits[i] for i in range(j - 66, j + 1)]
                if remainder(codeword, self.poly):
                    events["syndrome"] = 1
                    if self.provisional:
                        # a false sync word: back to search, and compare the next word with none
                        self.state = "search"
                        self.provisional = False
                        self.dropped += 1
                        self.last_common = None
                        self.last_cell = {0: None, 1: None}
                else:
                    self._publish([0] + codeword, events)
                    self.provisional = False

        if self.state == "assemble" and self._complete():
            self._finish(events)
        return events

    def _frame_end(self, j, count, events, interrupted):
        """The newest bit taken as s67: s2 to s16 are the bits at ages 65 to 51. The frame is
        checked as a whole codeword, with s1 from the matched sync word, and a pass locks at once;
        a fail reports nothing, since no sync word was received."""
        head = [self.bits[i] for i in range(j - 65, j - 50)]
        for sync in (SYNC_EVEN, SYNC_ODD):
            if head == sync[1:]:
                break
        else:
            return
        codeword = [sync[0]] + [self.bits[i] for i in range(j - 65, j + 1)]
        parity = int(sync is SYNC_ODD)
        if remainder(codeword, self.poly) or codeword[23] != parity:
            self.frame_end_failed += 1
            return
        if interrupted:
            # the restart drops the check
            self.frame_end_dropped += 1
            return
        word = [0] + codeword
        frame = (word[23] << 1) | word[24]
        self.offset = (67 + FRAME_SYMBOLS * frame - count) % SUPERFRAME
        self.frame_start = j - 67
        self.frame_number = frame
        self.state = "locked"
        self.misses = 0
        self.provisional = False
        self.resumed = False
        self.frame_end_locks += 1
        events["lock"] = 1
        self._publish(word, events)

    def _detect(self, j, count, odd):
        """s16 of frame F is at j; s_i of the frame before is at j - 84 + i."""
        self.frame_start = j - 16
        self.odd = odd
        self.assembled = {}
        self.cell_previous = all(self.received(j - 84 + i) for i in CELL_POSITIONS)
        for i in range(17, 54):
            if self.received(j - 84 + i) and (i not in CELL_POSITIONS or self.cell_previous):
                self.assembled[i] = self.bits[j - 84 + i]
        # frame number of F from s23 of the frame before, or later from F itself
        self.frame_high = None
        if self.received(j - 84 + 23):
            before = (self.bits[j - 84 + 23] << 1) | (0 if odd else 1)
            self.frame_high = ((before + 1) % 4) >> 1
        self.detect_count = count
        # with s17 to s67 of the frame before held, its codeword is checked at once
        self.previous_checked = self.received(j - 84 + 17)
        self.previous_codeword = None
        if self.previous_checked:
            self.previous_codeword = (SYNC_EVEN if odd else SYNC_ODD) + [
                self.bits[j - 84 + i] for i in range(17, 68)]
        self.state = "assemble"

    def _complete(self):
        needed = [i for i in range(17, 54) if i not in (23, 24)]
        return self.frame_high is not None and all(i in self.assembled for i in needed)

    def _finish(self, events):
        if self.previous_checked and remainder(self.previous_codeword, self.poly):
            events["syndrome"] = 1
            self.state = "search"
            self.refused += 1
            return
        frame_f = (self.frame_high << 1) | int(self.odd)
        frame_g = (frame_f - 1) % 4 if self.cell_previous else frame_f
        word = [0] * WORD_BITS
        word[1:17] = SYNC_ODD if frame_g % 2 else SYNC_EVEN
        for i, b in self.assembled.items():
            word[i] = b
        put(word, 23, 2, frame_g)
        put(word, 54, PARITY_BITS, remainder(word[1:54] + [0] * PARITY_BITS, self.poly))
        # position of the detect symbol is 16 + 68 * frame_f
        self.offset = (16 + FRAME_SYMBOLS * frame_f - self.detect_count) % SUPERFRAME
        self.frame_number = frame_f
        self.state = "locked"
        self.misses = 0
        self.provisional = not self.previous_checked
        events["lock"] = 1
        self._publish(word, events)
        self.frame_g = frame_g

    @property
    def locked(self):
        return self.state == "locked"

    def position(self):
        """(symbol in frame, frame) of the latest symbol."""
        p = (self.latest_count + self.offset) % SUPERFRAME
        return p % FRAME_SYMBOLS, p // FRAME_SYMBOLS
