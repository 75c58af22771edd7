from dataclasses import dataclass, field

FRAC_BITS = 32
ONE_NS = 1 << FRAC_BITS
TB_BITS = 96
TB_MASK = (1 << TB_BITS) - 1
INCR_MASK = (1 << 40) - 1
NUMBER_MOD = 256
LOCK_RUN = 3


def signed(value, width=TB_BITS):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def to_ns(value):
    return value / ONE_NS


def sync_offset(t1, t2, t3, t4):
    """((t2 - t1) - (t4 - t3)) / 2 in 2^-32 ns, rounded towards minus infinity."""
    return signed(t2 + t3 - t1 - t4) >> 1


@dataclass
class Exchange:
    number: int
    t1: int
    ticks: int
    sent: float = 0.0                   # simulation time of the request's first beat


@dataclass
class Outcome:
    kind: str                           # "done", "stale" or "ignored"
    number: int
    offset: int = 0
    increment_before: int = 0
    increment_after: int = 0
    locked: bool = False
    rate_update: bool = False
    exchange: object = None


@dataclass
class SyncModel:
    """Endpoint side of the exchange: what each request and response must do to the timebase."""

    k: int
    j: int
    increment: int
    window_open: bool = False
    ticks: int = 0
    total: int = 0
    updates: int = 0
    good_run: int = 0
    locked: bool = False
    open: object = None
    number: int = None
    counts: dict = field(default_factory=lambda: {"done": 0, "lost": 0, "stale": 0, "unlock": 0})

    def start(self):
        """rst, link reset or EN set: the rate window and the lock start over."""
        self.window_open = False
        self.ticks = 0
        self.total = 0
        self.updates = 0
        self.good_run = 0
        self.locked = False
        self.open = None

    @property
    def target(self):
        return 1 if self.updates < 2 else 1 << self.j

    @property
    def interval(self):
        return 1 << (self.k + self.j) if self.updates < 2 else 1 << self.k

    def request(self, number, t1, sent=0.0):
        """A request left; returns the number the model expected for it."""
        expected = None if self.number is None else (self.number + 1) % NUMBER_MOD
        if self.open is not None:
            self.counts["lost"] += 1
            if self.window_open and self.open.ticks == self.target:
                self.window_open = False
        if self.window_open:
            self.ticks += 1
        self.number = number
        self.open = Exchange(number, t1, self.ticks, sent)
        return expected

    def response(self, number, t2, t3, t4, usable=True):
        if not usable:
            return Outcome("ignored", number)
        if self.open is None or number != self.open.number:
            self.counts["stale"] += 1
            return Outcome("stale", number)
        exchange = self.open
        self.open = None
        offset = sync_offset(exchange.t1, t2, t3, t4)
        before = self.increment
        update = False
        if not self.window_open:
            self.window_open = True
            self.ticks = 0
            self.total = 0
        else:
            self.total += offset
            if self.ticks == self.target:
                self.increment = (self.increment + (self.total >> (self.k + self.j))) & INCR_MASK
                self.updates = min(self.updates + 1, 2)
                self.ticks = 0
                self.total = 0
                update = True
        if abs(offset) < before:
            self.good_run += 1
            if self.good_run >= LOCK_RUN:
                self.locked = True
        else:
            if self.locked:
                self.counts["unlock"] += 1
            self.good_run = 0
            self.locked = False
        self.counts["done"] += 1
        return Outcome("done", number, offset, before, self.increment, self.locked, update, exchange)


def interpolate(before, after, time):
    """Timebase value at time between two clock edges, each given as (time, value), in 2^-32 ns."""
    (t0, v0), (t1, v1) = before, after
    if t1 == t0:
        return v1
    return v0 + (v1 - v0) * (time - t0) // (t1 - t0)
