from collections import defaultdict

from gsl_env import MAP
from gsl_model import BURST_FIXED, BURST_INCR, BURST_WRAP, beat_addresses, beat_lanes

REGION_WEIGHTS = [
    ("rw", 70), ("ro", 5), ("wo", 5), ("none", 3), ("noncoh", 3), ("shadow", 3),
    ("under", 3), ("hole", 4), ("high", 4),
]
SPAN = 0x10000


class Claim:
    """Rows held by one generated burst until the scoreboard sees it complete."""

    def __init__(self, traffic, rows, write):
        self.traffic = traffic
        self.rows = rows
        self.write = write
        self.open = True

    def release(self):
        if self.open:
            self.open = False
            self.traffic.unclaim(self)


class Traffic:
    """Random and directed bursts from one side to its peer's memory."""

    def __init__(self, env, side, rng, regions=REGION_WEIGHTS, narrow=0.3, wrap=0.15, fixed=0.02,
                 sparse=0.3, exclusive=0.05, coherent=0.02, max_len=15, full_rows=False, sequential=False):
        self.env = env
        self.side = side
        self.rng = rng
        self.regions = regions
        self.narrow = narrow
        self.wrap = wrap
        self.fixed = fixed
        self.sparse = sparse
        self.exclusive = exclusive
        self.coherent = coherent
        self.max_len = max_len
        self.full_rows = full_rows
        self.sequential = sequential
        self.next_row = 0
        # claims are shared by every generator of one side
        books = env.__dict__.setdefault("claim_books", {})
        self.reads, self.writes = books.setdefault(side, (defaultdict(int), defaultdict(int)))
        self.in_flight = 0
        self.issued = 0

    def unclaim(self, claim):
        book = self.writes if claim.write else self.reads
        for row in claim.rows:
            book[row] -= 1
        self.in_flight -= 1

    def _region(self):
        total = sum(w for _, w in self.regions)
        pick = self.rng.randrange(total)
        for name, weight in self.regions:
            if pick < weight:
                return name
            pick -= weight
        return self.regions[-1][0]

    def _shape(self):
        rng = self.rng
        if self.full_rows:
            return BURST_INCR, 7, 1
        roll = rng.random()
        burst = BURST_WRAP if roll < self.wrap else BURST_FIXED if roll < self.wrap + self.fixed else BURST_INCR
        size = rng.randrange(7) if rng.random() < self.narrow else 7
        if burst == BURST_WRAP:
            length = rng.choice([1, 3, 7, 15])
        else:
            length = rng.randrange(self.max_len + 1)
            length = min(length, 4096 // (1 << size) - 1)
        return burst, size, length

    def _address(self, burst, size, length):
        rng = self.rng
        base, limit = MAP[self._region()]
        if self.sequential:
            # walk the whole region so rows in flight never collide
            self.next_row = (self.next_row + 1) % ((limit - base + 1) >> 8)
            return base + (self.next_row << 8)
        nbytes = 1 << size
        page = base + rng.randrange(min(SPAN, limit - base + 1) // 4096) * 4096
        if burst == BURST_WRAP:
            total = nbytes * (length + 1)
            block = page + rng.randrange(4096 // total) * total
            return block + rng.randrange(length + 1) * nbytes
        if self.full_rows:
            return page + rng.randrange(16) * 256
        span = nbytes * (length + 1)
        start = page + rng.randrange((4096 - span) // nbytes + 1) * nbytes
        if rng.random() < 0.3 and burst == BURST_INCR:
            start += rng.randrange(nbytes)
        return start

    def _rows(self, addr, size, length, burst):
        rows = set()
        for beat in beat_addresses(addr, length, size, burst):
            rows.add(beat >> 8)
        return rows

    def _free(self, rows, write):
        if write:
            return all(self.writes[r] == 0 and self.reads[r] == 0 for r in rows)
        return all(self.writes[r] == 0 for r in rows)

    def _claim(self, rows, write):
        book = self.writes if write else self.reads
        for row in rows:
            book[row] += 1
        self.in_flight += 1
        self.issued += 1
        return Claim(self, rows, write)

    def _beats(self, addr, size, length, burst):
        rng = self.rng
        out = []
        for beat_addr in beat_addresses(addr, length, size, burst):
            lanes = beat_lanes(beat_addr, size)
            data = rng.getrandbits(1024)
            strobe = 0
            if self.full_rows or rng.random() >= self.sparse:
                for lane in lanes:
                    strobe |= 1 << lane
            else:
                for lane in lanes:
                    if rng.random() < 0.5:
                        strobe |= 1 << lane
            out.append((data, strobe))
        return out

    def issue(self, write=None, axid=None):
        """Queue one random burst if its rows are free; returns True when queued."""
        rng = self.rng
        write = rng.random() < 0.5 if write is None else write
        burst, size, length = self._shape()
        addr = self._address(burst, size, length)
        rows = self._rows(addr, size, length, burst)
        if not self._free(rows, write):
            return False
        axid = rng.randrange(8) if axid is None else axid
        lock = int(rng.random() < self.exclusive)
        user = int(rng.random() < self.coherent)
        claim = self._claim(rows, write)
        full = self.env.remote(self.side, addr)
        requester = self.env.req[self.side]
        if write:
            requester.write(full, self._beats(addr, size, length, burst), awid=axid, size=size,
                            burst=burst, lock=lock, user=user, info=claim)
        else:
            requester.read(full, length=length, arid=axid, size=size, burst=burst, lock=lock,
                           user=user, info=claim)
        return True

    async def run(self, count, outstanding=12, write=None):
        env = self.env
        done = 0
        while done < count:
            if self.in_flight >= outstanding or not self._room():
                await env.cycles(2, self.side)
                continue
            if self.issue(write=write):
                done += 1
            else:
                await env.cycles(1, self.side)

    def _room(self):
        requester = self.env.req[self.side]
        return requester.aw.count() < 4 and requester.ar.count() < 4 and requester.w.count() < 64
