import random
from dataclasses import dataclass, field

# Time values are integers in units of 2^-32 ns, as the timebase holds them.
# They start below 2^92, so the 96-bit wrap never comes into play here.
# Real time is in femtoseconds, so every edge falls on an integer.
FRAC_BITS = 32
ONE_NS = 1 << FRAC_BITS
TB_MASK = (1 << 96) - 1
FS_PER_NS = 1_000_000
NOMINAL_PERIOD_FS = 2_500_000
DEFAULT_INCR = (2 << FRAC_BITS) | 0x8000_0000


def wrap96(value):
    return value & TB_MASK


def signed96(value):
    value &= TB_MASK
    return value - (1 << 96) if value >> 95 else value


@dataclass
class LinkTiming:
    """Fixed latencies around an exchange, in cycles of the side that spends them."""

    delay_cycles: int = 1000  # one-way path delay, in nominal cycles
    root_turn: int = 48  # last beat of the request to the first beat of the response
    apply_lag: int = 44  # last beat of the response to the cycle the step is added
    send_jitter: int = 8  # grant wait of the request, 0 to this many cycles


@dataclass
class SyncConfig:
    k: int = 14
    j: int = 3
    incr: int = DEFAULT_INCR


@dataclass
class Endpoint:
    period_fs: int
    phase_fs: int
    config: SyncConfig
    base_edge: int = 0
    base_value: int = 0
    incr: int = 0
    window_open: bool = False
    window_sum: int = 0
    window_ticks: int = 0
    rate_updates: int = 0
    good_in_row: int = 0
    locked: bool = False
    offsets: list = field(default_factory=list)

    def edge_time(self, edge):
        return self.phase_fs + edge * self.period_fs

    def first_edge_at_or_after(self, time_fs):
        span = time_fs - self.phase_fs
        return max(0, -(-span // self.period_fs))

    def value(self, edge):
        return self.base_value + (edge - self.base_edge) * self.incr

    def startup(self):
        return self.rate_updates < 2

    def tick_period(self):
        shift = self.config.k + (self.config.j if self.startup() else 0)
        return 1 << shift

    def window_target(self):
        return 1 if self.startup() else 1 << self.config.j

    def apply(self, edge, t1, t2, t3, t4):
        """Offset step and rate update, exactly as the RTL computes them."""
        offset = signed96(t2 + t3 - t1 - t4) >> 1
        self.offsets.append(offset)

        # lock
        if abs(offset) < self.config.incr:
            self.good_in_row = min(self.good_in_row + 1, 3)
        else:
            self.good_in_row = 0
        self.locked = self.good_in_row >= 3

        # rate window
        new_incr = self.incr
        if not self.window_open:
            self.window_open = True
            self.window_sum = 0
            self.window_ticks = 0
        else:
            self.window_sum += offset
            if self.window_ticks == self.window_target():
                shift = self.config.k + self.config.j
                new_incr = self.incr + (self.window_sum >> shift)
                self.rate_updates = min(self.rate_updates + 1, 2)
                self.window_sum = 0
                self.window_ticks = 0

        # the step cycle adds the new increment plus the offset
        value = self.value(edge)
        self.base_value = value + new_incr + offset
        self.base_edge = edge + 1
        self.incr = new_incr
        return offset


def run_case(delay_cycles, ppm, phase_fs, seed=1, exchanges=24, config=None, timing=None,
             record=None):
    """Runs one pair and returns the worst |disagreement| in cycles after the third exchange."""
    config = config or SyncConfig()
    timing = timing or LinkTiming(delay_cycles=delay_cycles)
    rng = random.Random(seed)

    root_period = NOMINAL_PERIOD_FS
    end_period = NOMINAL_PERIOD_FS + (NOMINAL_PERIOD_FS * ppm) // 1_000_000
    delay_fs = delay_cycles * NOMINAL_PERIOD_FS
    root_start = rng.getrandbits(60) << FRAC_BITS

    def root_value(edge):
        return root_start + edge * config.incr

    def root_edge_at_or_after(time_fs):
        return max(0, -(-time_fs // root_period))

    def disagreement(edge, endpoint):
        # endpoint value at its edge against the root timebase interpolated
        # linearly between its own edges, in cycles of the nominal increment
        time_fs = endpoint.edge_time(edge)
        scaled = (endpoint.value(edge) - root_start) * root_period - config.incr * time_fs
        return scaled / (root_period * config.incr)

    endpoint = Endpoint(period_fs=end_period, phase_fs=phase_fs, config=config)
    endpoint.incr = config.incr
    endpoint.base_value = rng.getrandbits(60) << FRAC_BITS

    worst = 0.0
    tick_edge = 1000
    done = 0
    checking = False
    last_edge = None
    for _ in range(exchanges):
        # request: beat 0 leaves after the grant wait
        send_edge = tick_edge + rng.randint(0, timing.send_jitter)
        if checking:
            # the error is linear between changes, so the segment ends bound it
            worst = max(worst, abs(disagreement(send_edge, endpoint)))
        t1 = endpoint.value(send_edge)

        # last beat at the root, one cycle after beat 0, then the path delay
        arrive_root = root_edge_at_or_after(endpoint.edge_time(send_edge + 1) + delay_fs)
        t2 = root_value(arrive_root)
        reply_edge = arrive_root + timing.root_turn
        t3 = root_value(reply_edge)
        arrive_end = endpoint.first_edge_at_or_after(
            (reply_edge + 1) * root_period + delay_fs)
        t4 = endpoint.value(arrive_end)
        apply_edge = arrive_end + timing.apply_lag

        if checking:
            worst = max(worst, abs(disagreement(apply_edge, endpoint)))
        endpoint.apply(apply_edge, t1, t2, t3, t4)
        done += 1
        if record is not None:
            record.append((done, apply_edge, disagreement(apply_edge + 1, endpoint)))
        if done >= 3:
            checking = True
            worst = max(worst, abs(disagreement(apply_edge + 1, endpoint)))
        last_edge = apply_edge + 1

        # next interval
        period = endpoint.tick_period()
        tick_edge += period
        if endpoint.window_open:
            endpoint.window_ticks += 1
        assert tick_edge > last_edge, "round trip longer than the interval"

    worst = max(worst, abs(disagreement(tick_edge, endpoint)))
    return worst, endpoint


def sweep(config=None, delays=(100, 300, 1000, 2500, 5000), ppms=(100, -100), phases=6,
          seeds=(1, 2), exchanges=24):
    config = config or SyncConfig()
    results = {}
    for delay in delays:
        for ppm in ppms:
            worst = 0.0
            for phase_index in range(phases):
                phase = (NOMINAL_PERIOD_FS * phase_index) // phases + 137
                for seed in seeds:
                    value, _ = run_case(delay, ppm, phase, seed=seed, exchanges=exchanges,
                                        config=config)
                    worst = max(worst, value)
            results[(delay, ppm)] = worst
    return results


if __name__ == "__main__":
    import sys
    k = int(sys.argv[1]) if len(sys.argv) > 1 else 14
    j = int(sys.argv[2]) if len(sys.argv) > 2 else 3
    table = sweep(SyncConfig(k=k, j=j))
    for (delay, ppm), worst in sorted(table.items()):
        print(f"delay {delay:5d}  ppm {ppm:+4d}  worst {worst:.3f} cycles")
    print(f"overall {max(table.values()):.3f}")
