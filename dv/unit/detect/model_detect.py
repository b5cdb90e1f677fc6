"""Bit-exact model of the detection unit, written from the datapath specification."""
import numpy as np

WINDOW_LEN = 3264
# A peak formed in a window extends it, from the sample that forms the peak,
# to at least the store delay plus 1120 samples
WINDOW_HOLD = 1128
# Hold of the variant that extends the window only after the store
STORE_HOLD = 1120
TABLE_AGE = 1120
ENTRIES = 8
PAIR_LOW = 1086
PAIR_HIGH = 1090
PATTERN_LEN = 128
# Fewest samples from one peak's forming sample to the next
PEAK_SPACING = 5
# Samples between a decision and the close of its window, and between a
# mark and the store of its peak, in a gap-free stream.
DECIDE_CLOSE = 9
STORE_DELAY = 8


def wrap32(value):
    return value & 0xFFFFFFFF


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value & 0x80000000 else value


class Detector:
    def __init__(self, signs, table_age=TABLE_AGE, extend_at_store=False, extend_spacing=PEAK_SPACING):
        self.table_age = table_age
        # A variant that extends the window only for a peak formed at least
        # this many samples after the previous one, to show which cases tell
        # it from the specification's rule
        self.extend_spacing = extend_spacing
        # The variant holds the window one sample after the store instead of
        # at m + 2, to show which cases tell the two rules apart
        self.extend_at_store = extend_at_store
        self.signs = np.array([1 if (signs >> t) & 1 else -1 for t in range(PATTERN_LEN)], dtype=np.int64)
        self.restart()

    def restart(self):
        self.history = []
        self.cross = 0
        self.half = 0
        self.energy = 0
        self.trigger = False
        self.window = 0
        self.spacing = 7
        self.recent = []
        self.table = []
        self.age = 0
        self.pending_stores = []
        self.pending_holds = []
        self.close_at = None
        self.kill_until = -1
        self.epoch_last = None
        self.epoch_index = None
        self.count = 0
        self.peaks = []
        self.forms = []

    def step(self, sample, index, epoch, cfg, rx_enable, gain_settled):
        """Process one sample and return the events decided at it."""
        events = []
        n = self.count
        self.count += 1
        x = -127 if sample == -128 else sample

        # Epoch history
        if self.epoch_last is not None and epoch != self.epoch_last:
            self.epoch_index = index
        self.epoch_last = epoch

        # Autocorrelation, half-lag gate and energy of both windows
        self.history.append(x)
        hist = self.history
        u = hist[n - 256] if n >= 256 else 0
        y = hist[n - 512] if n >= 512 else 0
        v = hist[n - 768] if n >= 768 else 0
        z = hist[n - 1024] if n >= 1024 else 0
        self.cross += x * y - y * z
        self.half += x * u - y * v
        self.energy += x * x - z * z
        shift = max(0, self.energy.bit_length() - 15)
        pn = max(-16383, min(16383, self.cross >> shift))
        rn = self.energy >> shift
        aq = (pn * pn) >> 12
        bq = (rn * rn) >> 14
        gate = self.half < (self.cross >> 2)
        on = gate and bq != 0 and aq * 65536 >= cfg["thresh"] * bq
        off = bq == 0 or aq * 65536 < cfg["release"] * bq
        trigger_next = (not off) if self.trigger else on
        rising = trigger_next and not self.trigger and rx_enable
        self.trigger = trigger_next

        # Cross-correlation mark
        window = np.array([hist[n - 127 + t] if n - 127 + t >= 0 else 0 for t in range(PATTERN_LEN)], dtype=np.int64)
        corr = int(np.dot(self.signs, window))
        energy = int(np.dot(window, window))
        scaled = energy >> 5
        mark = corr > 0 and scaled != 0 and corr * corr >= (cfg["xthresh"] * scaled) >> 4

        # A peak formed at the middle of the five samples ending here, known
        # before this sample's window step
        formed = len(self.recent) >= 4 and self.recent[-2][0] and self.spacing >= PEAK_SPACING
        extend = formed and self.recent[-2][3] and self.spacing >= self.extend_spacing
        hold = WINDOW_HOLD
        if self.extend_at_store:
            extend = bool(self.pending_holds) and self.pending_holds[0] == n
            if extend:
                self.pending_holds.pop(0)
            hold = STORE_HOLD

        # Validation window
        closing = self.close_at is not None and n >= self.close_at
        if closing:
            self.window = 0
            self.close_at = None
            is_open = rising
        else:
            if rising:
                self.window = WINDOW_LEN
            elif self.window > 0:
                self.window -= 1
                if self.window == 0 and not extend:
                    events.append(("false", n, 0))
            is_open = rising or self.window > 0
            if extend and self.window < hold:
                self.window = hold
            if self.extend_at_store:
                is_open = rising or self.window > 0

        # Table entries land a few samples after their peak
        if self.pending_stores and self.pending_stores[0][0] == n:
            _, entry = self.pending_stores.pop(0)
            if len(self.table) == ENTRIES:
                self.table.pop(0)
            self.table.append(entry)
            self.age = 0
        elif self.table:
            self.age += 1
            if self.age == self.table_age:
                self.table = []
                self.age = 0

        # Peak at the middle of the last five samples, earliest best on a tie
        self.recent.append((mark, abs(corr), index, is_open))
        if len(self.recent) > 5:
            self.recent.pop(0)
        self.spacing = 1 if formed else min(7, self.spacing + 1)
        if formed and n > self.kill_until:
            best = max(range(5), key=lambda i: (self.recent[i][1], -i))
            best_index = self.recent[best][2]
            # Note each peak's best position and the sample that forms it,
            # counted from the restart
            self.peaks.append(n - 4 + best)
            self.forms.append(n)
            for entry in self.table:
                distance = (best_index - entry) & 0xFFFF
                if PAIR_LOW <= distance <= PAIR_HIGH:
                    events.append(self.decide(entry, n, cfg, gain_settled))
                    break
            else:
                if self.recent[2][3]:
                    self.pending_stores.append((n + STORE_DELAY - 1, best_index))
                    if self.extend_at_store:
                        self.pending_holds.append(n + STORE_DELAY)
        return events

    def decide(self, first, n, cfg, gain_settled):
        boundary = wrap32(first - 127)
        start = wrap32(boundary - 1152)
        early = self.epoch_index is not None and signed32(start - self.epoch_index) < 0
        early = early or signed32(start - gain_settled) < 0
        self.table = []
        self.pending_stores = []
        self.pending_holds = []
        self.close_at = n + DECIDE_CLOSE
        self.kill_until = n + DECIDE_CLOSE - 1
        return ("reject" if early else "cand", n, boundary)
