import logging
import os
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

import gsl_codec as codec
from gsl_apb import ApbPort
from gsl_syncmodel import ONE_NS, SyncModel, interpolate, to_ns

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", os.environ.get("RANDOM_SEED", "1")))
DELAY = int(os.environ.get("GSL_DELAY", "100"))
PPM = int(os.environ.get("GSL_PPM", "100"))
K = int(os.environ.get("GSL_K", "9"))
J = 3
TRACE = int(os.environ.get("GSL_TRACE", "0"))

PEER = {"a": "b", "b": "a"}
ROOT = "a"
ENDPOINT = "b"
AGENT = {"a": 0x005, "b": 0x009}

# endpoint period in ps; the root is 100 ppm slower or faster in frequency
PERIOD = 10000
INCREMENT = 2 << 32 | 0x80000000
CYCLE_NS = 2.5

# REGISTERS
R_CTRL = 0x008
R_AGENT = 0x00C
R_STATUS = 0x010
R_REPLAY_TIMER = 0x048
R_NAK_TIMER = 0x050
R_TB_INCR_NS = 0x060
R_TB_INCR_FRAC = 0x064
R_TSYNC_CFG = 0x068
R_LINK_HOLD = 0x06C
R_CNT_CRC_ERR = 0x108
R_CNT_REPLAY = 0x110
R_CNT_LINK_RESET = 0x12C
R_TSYNC_STATUS = 0x0C8
R_CNT_TSYNC = {"done": 0x150, "lost": 0x154, "stale": 0x158, "unlock": 0x15C}
R_WIN_INDEX = 0x200
R_WIN_LIMIT_LO = 0x20C
R_WIN_CTRL = 0x214
CTRL_LINK_EN = 1
CTRL_ROOT = 2
CTRL_LINK_RESET = 4
TSYNC_EN = 1 << 10
STATUS_TB_LOCKED = 1 << 14
LINK_ACTIVE = 4

# cycles watched after each response reaches the endpoint, for its step
STEP_WINDOW = 72
# the value on the pins this many cycles after the response's last beat is the first with the offset
STEP_LATENCY = 44
# jitter allowed on the request interval, for the flit slot the request waits for
INTERVAL_SLACK = 16
# the last rst cycle and the first three edges without rst leave the timebase at zero
RST_ZERO_EDGES = 4
# the same under full write traffic
TRAFFIC_SLACK = 96
# cycles between comparator samples
SAMPLE_CYCLES = 61


def now_ps():
    return int(get_sim_time("ps"))


def tsync_config(k=K, j=J, enable=True):
    return k | j << 5 | (TSYNC_EN if enable else 0)


# LINK

@dataclass
class Flight:
    side: str
    time: int                           # beat 0 on pcs_tx
    flit: object
    tb: int                             # sender's timebase in the beat 0 cycle
    tsync: list = field(default_factory=list)
    fate: str = "pass"


@dataclass
class LinkBeat:
    due: int
    sof: int
    data: int
    err: int
    last: bool
    record: object


class Pins:
    def __init__(self, dut, side):
        def sig(name):
            return getattr(dut, f"{side}_{name}")
        self.sig = sig
        self.clk = sig("clk")
        self.rst = sig("rst")
        self.tx_valid = sig("pcs_tx_valid")
        self.tx_sof = sig("pcs_tx_sof")
        self.tx_data = sig("pcs_tx_data")
        self.rx_valid = sig("pcs_rx_valid")
        self.rx_sof = sig("pcs_rx_sof")
        self.rx_data = sig("pcs_rx_data")
        self.rx_err = sig("pcs_rx_err")
        self.link_up = sig("pcs_link_up")
        self.tb_ns = sig("tb_ns")
        self.tb_frac = sig("tb_frac")
        self.tb_locked = sig("tb_locked")

    def tb(self):
        return int(self.tb_ns.value) << 32 | int(self.tb_frac.value)

    def locked(self):
        value = self.tb_locked.value
        return int(value) if value.is_resolvable else None


class FastLink:
    """Event-driven link between the two PCS ports: a fixed delay in simulation time each way,
    one beat per receiver cycle, and Python work only when a flit moves."""

    def __init__(self, bench, delay_ps):
        self.bench = bench
        self.delay_ps = delay_ps
        self.in_flight = {"a": deque(), "b": deque()}       # by sender
        self.elastic = {"a": deque(), "b": deque()}
        self.wake = {"a": Event(), "b": Event()}
        self.parser = {"a": codec.StreamParser(), "b": codec.StreamParser()}
        self.recent = {"a": {}, "b": {}}
        self.expected = {"a": 0, "b": 0}                    # by receiver
        self.corrupt = {"a": None, "b": None}
        self.mutate = {"a": None, "b": None}
        self.tx_listeners = []
        self.rx_listeners = []
        self.counts = {"a": 0, "b": 0}
        self.corrupted = []
        self.errors = []

    def start(self):
        for side in ("a", "b"):
            cocotb.start_soon(self._transmit(side))
            cocotb.start_soon(self._receive(side))

    def error(self, text):
        self.errors.append(text)
        self.bench.log.error(text)

    def side_down(self, side):
        """The side's link layer was reset: it takes no flit until the next init flit."""
        self.expected[side] = None

    # SENDER

    async def _transmit(self, side):
        pins = self.bench.pins[side]
        partial = None
        while True:
            value = pins.tx_valid.value
            if not (value.is_resolvable and int(value)):
                await RisingEdge(pins.tx_valid)
            await ReadOnly()
            while True:
                value = pins.tx_valid.value
                if not (value.is_resolvable and int(value)):
                    break
                if int(pins.rst.value):
                    partial = None
                    await RisingEdge(pins.clk)
                    await ReadOnly()
                    continue
                data = int(pins.tx_data.value)
                if partial is None:
                    if not int(pins.tx_sof.value):
                        self.error(f"{side}: pcs_tx beat without sof at {now_ps()} ps")
                    else:
                        partial = (now_ps(), data, pins.tb())
                else:
                    self._sent(side, partial, now_ps(), data)
                    partial = None
                await RisingEdge(pins.clk)
                await ReadOnly()
            if partial is not None and not int(pins.rst.value):
                self.error(f"{side}: pcs_tx gap inside a flit at {now_ps()} ps")
            partial = None

    def _sent(self, side, partial, time1, beat1):
        time0, beat0, tb = partial
        flit = codec.flit_from_beats(beat0, beat1)
        record = Flight(side, time0, flit, tb)
        self.counts[side] += 1
        if not flit.crc_ok:
            self.error(f"{side}: flit sent at {time0} ps has a bad CRC")
        if flit.ftype == codec.FT_INIT:
            self.parser[side].reset()
            self.recent[side].clear()
            self.expected[side] = 0
        elif flit.ftype == codec.FT_PROT and not flit.replayed:
            self.recent[side][flit.seq] = record
            self.recent[side].pop((flit.seq - 64) % codec.SEQ_MOD, None)
            try:
                messages, _ = self.parser[side].feed(flit)
            except codec.ProtocolError as exc:
                self.error(f"{side}: {exc}")
                self.parser[side].reset()
                messages = []
            for message in messages:
                if message.op == codec.OP_MGT and message["mtype"] in (codec.MT_TSYNC_REQ, codec.MT_TSYNC_RSP):
                    header = self.recent[side].get(message.first_seq)
                    record.tsync.append((message, header))
        if TRACE > 1 and flit.ftype != codec.FT_INIT:
            self.bench.log.info(f"{side} tx {time0 / 1e3:.0f} ns type {flit.ftype} seq {flit.seq} ack {flit.ack} "
                                f"nak {flit.nak} replayed {flit.replayed} units {[hex(u) for u in flit.units[:3]]}")
        for listener in self.tx_listeners:
            listener(record)
        self._launch(side, record, beat0, beat1, time0, time1)

    def _launch(self, side, record, beat0, beat1, time0, time1):
        mutate = self.mutate[side]
        if mutate is not None:
            changed = mutate(record)
            if changed is not None:
                record.fate = "mutated"
                record.flit = changed
                beat0, beat1 = changed.beats()
        corrupt = self.corrupt[side]
        if corrupt is not None and corrupt(record):
            record.fate = "corrupted"
            bit = self.bench.rng.randrange(2016)
            if bit < 1024:
                beat0 ^= 1 << bit
            else:
                beat1 ^= 1 << (bit - 1024)
            self.corrupted.append(record)
        queue = self.in_flight[side]
        queue.append(LinkBeat(time0 + self.delay_ps, 1, beat0, 0, False, record))
        queue.append(LinkBeat(time1 + self.delay_ps, 0, beat1, 0, True, record))
        self.wake[side].set()

    # RECEIVER

    async def _receive(self, side):
        pins = self.bench.pins[side]
        sender = PEER[side]
        in_flight = self.in_flight[sender]
        elastic = self.elastic[sender]
        period = self.bench.periods[side]
        driven = False
        while True:
            # a driven beat is always followed by an edge, where the pins go idle if nothing is due
            if not driven and not elastic:
                if not in_flight:
                    self.wake[sender].clear()
                    await self.wake[sender].wait()
                    continue
                gap = in_flight[0].due - now_ps()
                if gap > 3 * period:
                    await Timer(gap - 2 * period, unit="ps")
                    continue
            await RisingEdge(pins.clk)
            time = now_ps()
            while in_flight and in_flight[0].due <= time:
                elastic.append(in_flight.popleft())
            if not elastic:
                if driven:
                    self._idle(pins)
                    driven = False
                continue
            beat = elastic.popleft()
            pins.rx_valid.value = 1
            pins.rx_sof.value = beat.sof
            pins.rx_data.value = beat.data
            pins.rx_err.value = beat.err
            driven = True
            if TRACE > 1:
                await ReadOnly()
                back = int(pins.rx_data.value)
                if back != beat.data or int(pins.rx_sof.value) != beat.sof or int(pins.rx_valid.value) != 1:
                    self.error(f"{side}: pcs_rx reads back {back ^ beat.data:#x} different")
                self.bench.log.info(f"{side} rx beat sof {beat.sof} at {time} ps of flit {beat.record.time}")
            if beat.last:
                record = beat.record
                tb = None
                if record.tsync:
                    await ReadOnly()
                    tb = pins.tb()
                self._received(side, record, time, tb)

    @staticmethod
    def _idle(pins):
        pins.rx_valid.value = 0
        pins.rx_sof.value = 0
        pins.rx_err.value = 0

    def _received(self, side, record, time, tb):
        flit = record.flit
        accepted = False
        if record.fate != "corrupted" and flit.good:
            if flit.ftype == codec.FT_INIT:
                self.expected[side] = 0
            elif flit.ftype == codec.FT_PROT and flit.seq == self.expected[side]:
                accepted = True
                self.expected[side] = (flit.seq + 1) % codec.SEQ_MOD
        for listener in self.rx_listeners:
            listener(side, record, accepted, time, tb)


# EXCHANGE CHECKS

class SyncWatch:
    """Checks every exchange seen on the wire against the sync model, and the endpoint's step."""

    def __init__(self, bench):
        self.bench = bench
        self.model = SyncModel(K, J, INCREMENT)
        self.requests = {}                  # number -> t2 at the root
        self.last_request = None
        self.started = True
        self.enabled = True
        self.step_times = []                # (simulation time, count done) of each step
        self.third_step = None
        self.offsets = []
        self.completed = []                 # exchange numbers applied at the endpoint
        self.spanning = 0
        self.root_answers = 0
        self.base_done = 0
        self.slack = INTERVAL_SLACK
        self.jitter = 0
        bench.link.tx_listeners.append(self.on_tx)
        bench.link.rx_listeners.append(self.on_rx)

    def error(self, text):
        self.bench.error(text)

    def restart(self, why, renumber=True):
        self.bench.log.info(f"sync model restarts: {why} at {now_ps() / 1e6:.3f} us")
        self.model.start()
        if renumber:
            # a link reset or rst numbers the next request 1
            self.model.number = 0
        self.base_done = self.model.counts["done"]
        self.started = True
        self.third_step = None

    def on_tx(self, record):
        side = record.side
        if record.flit.ftype == codec.FT_INIT and side == ENDPOINT:
            if not self.started:
                self.restart("endpoint init flit")
            return
        for message, header in record.tsync:
            number = message["index"]
            if side == ENDPOINT and message["mtype"] == codec.MT_TSYNC_REQ:
                self._request(record, number, header)
            elif side == ROOT and message["mtype"] == codec.MT_TSYNC_RSP:
                self._answer(record, message, header)
            else:
                self.error(f"{side}: unexpected TSYNC type {message['mtype']:#x} sent")

    def _request(self, record, number, header):
        period = self.bench.periods[ENDPOINT]
        if self.last_request is not None and not self.started:
            gap = (record.time - self.last_request) / period
            want = self.model.interval
            self.jitter = max(self.jitter, abs(gap - want))
            if abs(gap - want) > self.slack:
                self.error(f"endpoint: TSYNC_REQ {number} {gap:.0f} cycles after the previous one, "
                           f"expected {want}")
        if TRACE:
            self.bench.log.info(f"REQ {number} t1 {to_ns(record.tb):.4f} at {record.time / 1e3:.0f} ns")
        self.started = False
        self.last_request = record.time
        expected = self.model.request(number, record.tb, record.time)
        if expected is not None and number != expected:
            self.error(f"endpoint: TSYNC_REQ number {number}, expected {expected}")

    def _answer(self, record, message, header):
        number = message["index"]
        self.root_answers += 1
        if header is not record or len(message["payload"]) != 3:
            self.spanning += 1
            return
        t2 = message["payload"][0] << 32 | message["payload"][2] & 0xFFFFFFFF
        t3 = message["payload"][1] << 32 | message["payload"][2] >> 32
        seen = self.requests.get(number)
        if seen is None:
            self.error(f"root: TSYNC_RSP {number} answers no request it accepted")
            return
        if t2 != seen:
            self.error(f"root: TSYNC_RSP {number} carries t2 {to_ns(t2):.4f} ns, its timebase at the "
                       f"request's last beat was {to_ns(seen):.4f} ns")
        if t3 != record.tb:
            self.error(f"root: TSYNC_RSP {number} carries t3 {to_ns(t3):.4f} ns, its timebase at the "
                       f"flit's first beat was {to_ns(record.tb):.4f} ns")

    def on_rx(self, side, record, accepted, time, tb):
        if not record.tsync:
            return
        flit = record.flit
        for message, header in record.tsync:
            if record.fate == "mutated":
                message = self._delivered(record, message)
            number = message["index"]
            usable = accepted and not flit.replayed and not message["poisoned"]
            if side == ROOT and message["mtype"] == codec.MT_TSYNC_REQ:
                if usable:
                    self.requests[number] = tb
            elif side == ENDPOINT and message["mtype"] == codec.MT_TSYNC_RSP and self.enabled:
                if not accepted:
                    continue
                if header is not record or len(message["payload"]) != 3:
                    self.error("endpoint: TSYNC_RSP spans two flits, exchange not checked")
                    continue
                t2 = message["payload"][0] << 32 | message["payload"][2] & 0xFFFFFFFF
                t3 = message["payload"][1] << 32 | message["payload"][2] >> 32
                outcome = self.model.response(number, t2, t3, tb, usable)
                if TRACE:
                    self.bench.log.info(f"RSP {number} t2 {to_ns(t2):.4f} t3 {to_ns(t3):.4f} t4 {to_ns(tb):.4f} "
                                        f"{outcome.kind} offset {to_ns(outcome.offset):+.4f} update "
                                        f"{outcome.rate_update} ticks {self.model.ticks}")
                cocotb.start_soon(self._step(outcome, tb))

    def _delivered(self, record, original):
        parser = codec.StreamParser()
        messages, _ = parser.feed(record.flit)
        for message in messages:
            if message.op == codec.OP_MGT and message["mtype"] == original["mtype"]:
                return message
        return original

    async def _step(self, outcome, t4):
        """Follows the endpoint timebase cycle by cycle after the response's last beat."""
        pins = self.bench.pins[ENDPOINT]
        values = [t4]
        for _ in range(STEP_WINDOW):
            await RisingEdge(pins.clk)
            await ReadOnly()
            values.append(pins.tb())
        locked = pins.locked()
        deltas = [b - a for a, b in zip(values, values[1:])]
        if TRACE:
            self.bench.log.info(f"steps after RSP {outcome.number}: "
                                f"{[(index, round(to_ns(d), 6)) for index, d in enumerate(deltas) if d != deltas[0]]}")
        first = deltas[0]
        changes = [index for index, delta in enumerate(deltas) if delta != first]
        if changes:
            step = changes[0]
            after = deltas[-1]
            offset = deltas[step] - after
            odd = [index for index in changes[1:] if deltas[index] != after]
        else:
            step, after, offset, odd = None, first, 0, []
        if outcome.kind != "done":
            if changes:
                self.error(f"endpoint: timebase stepped after an ignored ({outcome.kind}) TSYNC_RSP "
                           f"{outcome.number}, deltas {[to_ns(d) for d in set(deltas)]}")
            return
        self.offsets.append(outcome.offset)
        self.completed.append(outcome.number)
        done = self.model.counts["done"] - self.base_done
        when = now_ps()
        self.step_times.append((when, done))
        if odd:
            self.error(f"endpoint: exchange {outcome.number} changed the timebase step more than once")
        if step is not None and step + 1 != STEP_LATENCY:
            self.error(f"endpoint: exchange {outcome.number} shows its step {step + 1} cycles after the "
                       f"response's last beat, expected {STEP_LATENCY}")
        if first != outcome.increment_before:
            self.error(f"endpoint: increment {to_ns(first):.9f} ns before exchange {outcome.number}, "
                       f"expected {to_ns(outcome.increment_before):.9f}")
        if offset != outcome.offset:
            self.error(f"endpoint: exchange {outcome.number} stepped the timebase by {to_ns(offset):+.6f} ns, "
                       f"expected {to_ns(outcome.offset):+.6f} ns")
        if after != outcome.increment_after:
            self.error(f"endpoint: increment {to_ns(after):.9f} ns after exchange {outcome.number}, "
                       f"expected {to_ns(outcome.increment_after):.9f}")
        if locked != int(outcome.locked):
            self.error(f"endpoint: tb_locked {locked} after exchange {outcome.number} (offset "
                       f"{to_ns(outcome.offset):+.4f} ns), expected {int(outcome.locked)}")
        if done == 3 and self.third_step is None:
            self.third_step = when if step is None else when - (STEP_WINDOW - step) * self.bench.periods[ENDPOINT]
            self.bench.log.info(f"third exchange applied at {self.third_step / 1e6:.3f} us")


class Comparator:
    """Samples both timebases against simulation time, each interpolated between its own clock
    edges, and keeps the worst disagreement after the third exchange."""

    def __init__(self, bench):
        self.bench = bench
        self.worst = 0
        self.worst_time = None
        self.before = 0
        self.samples = 0
        self.checked = 0
        self.violations = []
        self.running = True
        self.judging = True
        self.history = deque(maxlen=8)

    def start(self):
        cocotb.start_soon(self._run())

    async def _edge_after(self, side, result):
        pins = self.bench.pins[side]
        await RisingEdge(pins.clk)
        await ReadOnly()
        result[side] = (now_ps(), pins.tb())

    async def _run(self):
        rng = random.Random(self.bench.rng.getrandbits(32))
        period = self.bench.periods[ENDPOINT]
        while self.running:
            await Timer(SAMPLE_CYCLES * period + rng.randrange(period), unit="ps")
            await ReadOnly()
            time = now_ps()
            held = {side: self.bench.pins[side].tb() for side in ("a", "b")}
            following = {}
            tasks = [cocotb.start_soon(self._edge_after(side, following)) for side in ("a", "b")]
            for task in tasks:
                await task
            value = {}
            for side in ("a", "b"):
                edge_time, edge_value = following[side]
                previous = edge_time - self.bench.periods[side]
                value[side] = interpolate((previous, held[side]), (edge_time, edge_value), time)
            self._judge(time, value["b"] - value["a"])

    def _judge(self, time, difference):
        self.samples += 1
        self.history.append((time, difference))
        watch = self.bench.watch
        magnitude = abs(difference)
        if watch.third_step is None or time < watch.third_step:
            self.before = max(self.before, magnitude)
            return
        self.checked += 1
        if magnitude > self.worst:
            self.worst = magnitude
            self.worst_time = time
        if self.judging and magnitude > CYCLE_NS * ONE_NS and len(self.violations) < 8:
            self.violations.append((time, difference))

    def figure(self):
        return to_ns(self.worst), to_ns(self.worst) / CYCLE_NS


class TimeBench:
    def __init__(self, dut, delay=DELAY, ppm=PPM, k=K):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(SEED)
        self.delay = delay
        self.k = k
        root_period = {100: PERIOD + 1, -100: PERIOD - 1, 0: PERIOD}[ppm]
        self.periods = {ROOT: root_period, ENDPOINT: PERIOD}
        self.pins = {side: Pins(dut, side) for side in ("a", "b")}
        self.apb = {side: ApbPort(dut, f"{side}_s_apb", self.pins[side].clk) for side in ("a", "b")}
        self.link = FastLink(self, delay * PERIOD)
        self.watch = SyncWatch(self)
        self.compare = Comparator(self)
        self.errors = []
        self.label = f"delay {delay} cycles, endpoint {ppm:+d} ppm, K {k}"

    def error(self, text):
        self.errors.append(text)
        self.log.error(text)

    async def start(self):
        for side in ("a", "b"):
            pins = self.pins[side]
            pins.rst.value = 1
            FastLink._idle(pins)
            pins.rx_data.value = 0
            pins.link_up.value = 1
            self.apb[side].idle()
            for name in ("s_axi_awvalid", "s_axi_wvalid", "s_axi_arvalid", "s_axi_bready", "s_axi_rready",
                         "m_axi_awready", "m_axi_wready", "m_axi_arready", "m_axi_bvalid", "m_axi_rvalid"):
                pins.sig(name).value = 0
            period = self.periods[side]
            clock = Clock(pins.clk, period, period_high=period // 2, unit="ps")
            cocotb.start_soon(clock.start(start_high=False))
        self.link.start()
        await Timer(8 * PERIOD, unit="ps")
        for side in ("a", "b"):
            await RisingEdge(self.pins[side].clk)
            self.pins[side].rst.value = 0
        await RisingEdge(self.pins[ENDPOINT].clk)

    async def csr_write(self, side, addr, value, aligned=False):
        result = await self.apb[side].write(addr, value, aligned=aligned)
        if result.slverr:
            self.error(f"{side}: write to {addr:#x} returned pslverr")

    async def csr_read(self, side, addr):
        return (await self.apb[side].read(addr, aligned=False)).data

    def timers(self):
        round_trip = 2 * self.delay + 256
        return {R_LINK_HOLD: min(round_trip + 512, 0xFFFF), R_REPLAY_TIMER: min(round_trip + 512, 0xFFFF),
                R_NAK_TIMER: min(round_trip, 0xFFFF)}

    async def configure(self, side, tsync=True):
        if side == ROOT:
            await self.csr_write(side, R_AGENT, AGENT[ROOT] | AGENT[ENDPOINT] << 16)
        for addr, value in self.timers().items():
            await self.csr_write(side, addr, value)
        if side == ENDPOINT and tsync:
            await self.csr_write(side, R_TSYNC_CFG, tsync_config(self.k))
        await self.csr_write(side, R_CTRL, CTRL_LINK_EN | (CTRL_ROOT if side == ROOT else 0))

    async def wait_active(self, side, limit_cycles):
        period = self.periods[side]
        waited = 0
        while waited < limit_cycles:
            if (await self.csr_read(side, R_STATUS)) & 7 == LINK_ACTIVE:
                return
            await Timer(64 * period, unit="ps")
            waited += 70
        states = {s: (await self.csr_read(s, R_STATUS)) & 7 for s in ("a", "b")}
        raise AssertionError(f"{side}: link not ACTIVE after {limit_cycles} cycles, link states {states}, "
                             f"flits sent {self.link.counts}")

    async def bring_up(self):
        for side in (ROOT, ENDPOINT):
            await self.configure(side)
        limit = 20 * self.delay + 4000
        for side in ("a", "b"):
            await self.wait_active(side, limit)
        self.active_time = now_ps()
        self.compare.start()

    async def until_done(self, count, what):
        """Runs until the model has seen count exchanges since its last start."""
        interval = 1 << (self.k + J)
        limit = 3 * interval + (count + 2) * (1 << self.k) + 8 * self.delay + 20000
        period = self.periods[ENDPOINT]
        waited = 0
        while self.done() < count:
            await Timer(1024 * period, unit="ps")
            waited += 1024
            if waited > limit:
                raise AssertionError(f"{what}: {self.done()} of {count} exchanges done "
                                     f"after {waited} cycles")

    def done(self):
        return self.watch.model.counts["done"] - self.watch.base_done

    async def check_counters(self):
        """Endpoint and root time-sync counters against the model, one event of slack for a race with
        the read."""
        model = self.watch.model
        # an exchange is counted in its step cycle, after the model has seen the response
        await Timer((STEP_WINDOW + 8) * PERIOD, unit="ps")
        for name, addr in R_CNT_TSYNC.items():
            value = await self.csr_read(ENDPOINT, addr)
            want = model.counts[name]
            if not want <= value <= want + 1:
                self.error(f"endpoint: CNT_TSYNC_{name.upper()} {value}, model {want}")
        answered = await self.csr_read(ROOT, R_CNT_TSYNC["done"])
        if abs(answered - self.watch.root_answers) > 1:
            self.error(f"root: CNT_TSYNC_DONE {answered}, {self.watch.root_answers} responses seen on the wire")
        status = await self.csr_read(ENDPOINT, R_TSYNC_STATUS)
        if status >> 9 & 1 != int(model.locked) or status >> 10 & 3 != model.updates:
            self.error(f"endpoint: TSYNC_STATUS {status:#x}, model locked {int(model.locked)}, "
                       f"rate updates {model.updates}")
        if self.pins[ROOT].locked() != 0:
            self.error("root: tb_locked set")

    async def until_locked(self, limit=8):
        """Runs exchanges until the model is locked, then compares STATUS.TB_LOCKED."""
        for _ in range(limit):
            if self.watch.model.locked:
                break
            await self.until_done(self.done() + 1, "lock")
        if not self.watch.model.locked:
            self.error(f"model not locked after {limit} more exchanges, offsets "
                       f"{[round(to_ns(o), 3) for o in self.watch.offsets[-limit:]]}")
        await Timer((STEP_WINDOW + 8) * PERIOD, unit="ps")
        if await self.read_locked() != 1:
            self.error("endpoint: STATUS.TB_LOCKED clear with the model locked")

    async def read_locked(self):
        status = await self.csr_read(ENDPOINT, R_STATUS)
        return int(bool(status & STATUS_TB_LOCKED))

    def report(self, figure=True):
        worst_ns, worst_cycles = self.compare.figure()
        counts = self.watch.model.counts
        self.log.info(f"exchanges {counts}, root answers {self.watch.root_answers}, flits sent {self.link.counts}, "
                      f"request interval off by up to {self.watch.jitter:.0f} cycles, "
                      f"offsets after the first (ns) {[round(to_ns(o), 3) for o in self.watch.offsets[1:12]]}")
        if figure:
            self.log.info(f"figure timebase ({self.label}): worst disagreement after the third exchange "
                          f"{worst_ns:.3f} ns = {worst_cycles:.3f} cycles over {self.compare.checked} samples; "
                          f"before it {to_ns(self.compare.before):.1f} ns")
            print(f"TIMEBASE {self.label}: worst {worst_ns:.3f} ns ({worst_cycles:.3f} cycles), "
                  f"{self.compare.checked} samples")
        for time, difference in self.compare.violations:
            self.error(f"timebases differ by {to_ns(difference):+.3f} ns at {time / 1e6:.3f} us, over one cycle")
        for text in self.link.errors:
            self.errors.append(f"link: {text}")

    def finish(self):
        self.compare.running = False
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")


async def setup(dut, **kwargs):
    for name in ("cocotb.tb_pair",):
        logging.getLogger(name).setLevel(logging.INFO)
    bench = TimeBench(dut, **kwargs)
    await bench.start()
    return bench


# AGREEMENT

@cocotb.test()
async def sync_agreement(dut):
    bench = await setup(dut)
    await bench.bring_up()
    await bench.until_done(13, "agreement")
    if bench.compare.checked < 10:
        bench.error(f"only {bench.compare.checked} comparator samples after the third exchange")
    if await bench.read_locked() != 1:
        bench.error("endpoint: STATUS.TB_LOCKED clear after thirteen exchanges")
    await bench.check_counters()
    bench.report()
    bench.finish()


# LINK FAULTS AND TRAFFIC

def rewrite_response(record, t2_ns=0, number_step=0):
    """The root's flit with its TSYNC_RSP changed in flight and the CRC made good again."""
    for message, header in record.tsync:
        if message["mtype"] != codec.MT_TSYNC_RSP or header is not record:
            continue
        first = message.first_unit
        if first + 3 >= codec.UNITS:
            return None
        flit = record.flit
        units = list(flit.units)
        if number_step:
            number = (message["index"] + number_step) % 256
            units[first] = units[first] & ~(0xFF << 16) | number << 16
        units[first + 1] = (units[first + 1] + t2_ns) & codec.UNIT_MASK
        return codec.Flit(ftype=flit.ftype, seq=flit.seq, ack=flit.ack, nak=flit.nak, replayed=flit.replayed,
                          units=units, high=flit.high)
    return None


def carries(record, mtype):
    return any(message["mtype"] == mtype for message, _ in record.tsync)


class OneShot:
    """Selects the first flit, after arming, that carries a given TSYNC message."""

    def __init__(self, mtype, action=None):
        self.mtype = mtype
        self.action = action
        self.armed = False
        self.hits = []

    def __call__(self, record):
        if not self.armed or record.flit.replayed or not carries(record, self.mtype):
            return None if self.action else False
        self.armed = False
        self.hits.append(record)
        return self.action(record) if self.action else True


async def counter(bench, side, addr):
    return await bench.csr_read(side, addr)


async def expect_no_link_reset(bench):
    for side in ("a", "b"):
        resets = await counter(bench, side, R_CNT_LINK_RESET)
        if resets:
            bench.error(f"{side}: CNT_LINK_RESET is {resets}, the exchange retry caused a link reset")
        state = (await bench.csr_read(side, R_STATUS)) & 7
        if state != LINK_ACTIVE:
            bench.error(f"{side}: link state {state}, expected ACTIVE")


@cocotb.test()
async def tsync_crc_replay(dut):
    bench = await setup(dut)
    await bench.bring_up()
    await bench.until_done(4, "lock")
    model = bench.watch.model

    # request flit corrupted: the root ignores the replayed copy, the exchange is lost
    request_hit = OneShot(codec.MT_TSYNC_REQ)
    bench.link.corrupt[ENDPOINT] = request_hit
    request_hit.armed = True
    await bench.until_done(bench.done() + 2, "after the corrupted request")
    lost = model.counts["lost"]

    # response flit corrupted: the endpoint ignores the replayed copy
    response_hit = OneShot(codec.MT_TSYNC_RSP)
    bench.link.corrupt[ROOT] = response_hit
    response_hit.armed = True
    await bench.until_done(bench.done() + 3, "after the corrupted response")
    if not request_hit.hits or not response_hit.hits:
        bench.error(f"corrupted {len(request_hit.hits)} request and {len(response_hit.hits)} response flits, "
                    f"expected one each")
    if lost < 1 or model.counts["lost"] < 2:
        bench.error(f"model saw {model.counts['lost']} lost exchanges, expected one per corrupted flit")
    for side in ("a", "b"):
        crc = await counter(bench, side, R_CNT_CRC_ERR)
        replays = await counter(bench, PEER[side], R_CNT_REPLAY)
        if crc < 1 or replays < 1:
            bench.error(f"{side}: CNT_CRC_ERR {crc}, peer CNT_REPLAY {replays}, expected a replay")
    await expect_no_link_reset(bench)
    if await bench.read_locked() != 1:
        bench.error("endpoint: tb_locked cleared by a lost exchange")
    await bench.check_counters()
    bench.report()
    bench.finish()


class WriteTraffic:
    """Back-to-back 256-byte writes from one side into the peer's memory, every one expected OKAY."""

    def __init__(self, bench, side, outstanding=56):
        from cocotbext.axi import AxiBus, AxiMaster, AxiSlave, SparseMemoryRegion
        pins = bench.pins[side]
        pins.sig("s_axi_awatop").value = 0
        pins.sig("s_axi_awuser").value = 0
        pins.sig("s_axi_aruser").value = 0
        self.master = AxiMaster(AxiBus.from_prefix(bench.dut, f"{side}_s_axi"), pins.clk, pins.rst)
        self.memory = SparseMemoryRegion(size=2 ** 64)
        self.slave = AxiSlave(AxiBus.from_prefix(bench.dut, f"{side}_m_axi"), pins.clk, pins.rst,
                              target=self.memory)
        for name in (f"cocotb.tb_pair.{side}_s_axi", f"cocotb.tb_pair.{side}_m_axi"):
            logging.getLogger(name).setLevel(logging.WARNING)
        self.bench = bench
        self.side = side
        self.outstanding = outstanding
        self.rng = random.Random(bench.rng.getrandbits(32))
        self.sent = 0
        self.okay = 0
        self.bad = []
        self.running = True

    async def run(self):
        peer = AGENT[PEER[self.side]]
        pending = deque()
        while self.running:
            while len(pending) < self.outstanding:
                address = peer << 54 | self.rng.randrange(0x1000) << 8
                pending.append(self.master.init_write(address, self.rng.randbytes(256)))
                self.sent += 1
            operation = pending.popleft()
            await operation.wait()
            self._check(operation)
        for operation in pending:
            await operation.wait()
            self._check(operation)

    def _check(self, operation):
        response = operation.data.resp
        if int(response) == 0:
            self.okay += 1
        elif len(self.bad) < 4:
            self.bad.append(int(response))


async def open_window(bench, side):
    await bench.csr_write(side, R_WIN_INDEX, 0)
    await bench.csr_write(side, R_WIN_LIMIT_LO, 0x000FFF00)
    await bench.csr_write(side, R_WIN_CTRL, 0x0F)


@cocotb.test()
async def traffic_during_sync(dut):
    bench = await setup(dut)
    for side in ("a", "b"):
        await open_window(bench, side)
    traffic = {side: WriteTraffic(bench, side) for side in ("a", "b")}
    # requests wait for room in a flit behind the writes
    bench.watch.slack = TRAFFIC_SLACK
    await bench.bring_up()
    tasks = [cocotb.start_soon(traffic[side].run()) for side in ("a", "b")]
    await bench.until_done(13, "traffic")
    for side in ("a", "b"):
        traffic[side].running = False
    for task in tasks:
        await task
    for side in ("a", "b"):
        flow = traffic[side]
        cycles = (now_ps() - bench.active_time) / bench.periods[side]
        bench.log.info(f"{side}: {flow.sent} writes sent, {flow.okay} OKAY, {flow.sent / cycles:.3f} a cycle")
        if flow.bad or flow.okay != flow.sent:
            bench.error(f"{side}: {flow.sent} writes, {flow.okay} OKAY, other responses {flow.bad}")
        if flow.sent < 200:
            bench.error(f"{side}: only {flow.sent} writes during the test, too light")
    await expect_no_link_reset(bench)
    bench.report()
    bench.finish()


# NAK WHILE A TIME-SYNC FLIT IS SCHEDULED

R_ACK_CFG = 0x054
# grant to the first beat on pcs_tx
CALENDAR = 14
T_REPLAY = 24
# last beat of a NAK-carrying flit to the cycle the NAK is checked
NAK_CHECK = 3
# ack every accepted flit, so the sender's replay buffer frees one entry at a time
ACK_EVERY_FLIT = 0x00002000
# NAK positions aimed at, in cycles before the first beat of the time-sync flit
LEADS = (4, 8, 12)
# the flit faulted starts at most this many cycles after the aimed time
PICK_CYCLES = 2
HITS = 3
ATTEMPTS = 12
SHORTEST_REPLAY = 16
# a request offered just after a NAK waits behind the replay of up to 32 flits
NAK_SLACK = 128


@dataclass
class SentFlit:
    time: int
    seq: int
    replayed: int
    continued: bool                     # begins with the rest of a row message


class ScheduledNak:
    """Aims a NAK at one side while its time-sync flit sits in the calendar, and checks what
    that side sends from the NAK to the end of the replay.

    With mode "crc" one of the side's own protocol flits is corrupted one round trip ahead,
    so the peer discards the time-sync flit and accepts only its replayed copy. With mode
    "nak" the link model sets the NAK bit of one good peer flit and makes the CRC good again,
    so the time-sync flit sent on time is accepted and its exchange completes."""

    def __init__(self, bench, side, mode):
        self.bench = bench
        self.side = side
        self.peer = PEER[side]
        self.mode = mode
        self.mtype = codec.MT_TSYNC_REQ if side == ENDPOINT else codec.MT_TSYNC_RSP
        self.period = bench.periods[side]
        self.sent = deque(maxlen=4096)
        self.parser = codec.StreamParser()
        self.departures = []                # new flits carrying the message: (time, seq, number)
        self.naks = []                      # (last beat time, ack) of good NAK-carrying flits
        self.replayed_messages = 0
        self.picked = None
        self.start = None
        # picked flit's first beat to the NAK's last beat at this side, measured after each fault
        if mode == "crc":
            self.reach = (2 * bench.delay + 12) * self.period
        else:
            self.reach = (bench.delay + 2) * self.period
        self.hits = []
        self.misses = []
        bench.link.tx_listeners.append(self.on_tx)
        bench.link.rx_listeners.append(self.on_rx)

    def on_tx(self, record):
        flit = record.flit
        if flit.ftype == codec.FT_INIT and record.side == self.side:
            self.parser.reset()
        if flit.ftype != codec.FT_PROT:
            return
        if flit.replayed:
            self._replayed_copy(record)
        if record.side != self.side:
            return
        continued = False
        if not flit.replayed:
            continued = self.parser.open
            self.parser.feed(flit)
        self.sent.append(SentFlit(record.time, flit.seq, flit.replayed, continued))
        if flit.replayed:
            return
        for message, header in record.tsync:
            if message["mtype"] == self.mtype and header is record:
                self.departures.append((record.time, flit.seq, message["index"]))

    def _replayed_copy(self, record):
        """A replayed flit must hold what was built; its time-sync messages go to the watch,
        which expects them to be ignored."""
        original = self.bench.link.recent[record.side].get(record.flit.seq)
        if original is None:
            self.bench.error(f"{record.side}: replayed flit {record.flit.seq} was not among the last 64 sent")
            return
        first = 1 if record.flit.cu else 0
        if record.flit.units[first:] != original.flit.units[first:]:
            self.bench.error(f"{record.side}: replayed flit {record.flit.seq} differs from the flit first sent "
                             f"at {original.time / 1e3:.0f} ns")
        if original.tsync:
            record.tsync = [(message, record) for message, _ in original.tsync]
            self.replayed_messages += 1

    def on_rx(self, side, record, accepted, time, tb):
        flit = record.flit
        if side == self.side and record.fate != "corrupted" and flit.good and flit.nak \
                and flit.ftype in (codec.FT_IDLE, codec.FT_PROT):
            self.naks.append((time, flit.ack))

    # STIMULUS

    def arm(self, start):
        self.start = start
        self.picked = None
        if self.mode == "crc":
            self.bench.link.corrupt[self.side] = self._corrupt
        else:
            self.bench.link.mutate[self.peer] = self._forge

    def _due(self, record):
        """The first flit in the few cycles from the start; none later, so the NAK is not mistimed."""
        if self.picked is not None or record.time < self.start:
            return False
        if record.time > self.start + PICK_CYCLES * self.period:
            self.picked = False
            return False
        return True

    def _corrupt(self, record):
        flit = record.flit
        if not self._due(record) or flit.ftype != codec.FT_PROT or flit.replayed:
            return False
        self.picked = record
        return True

    def _forge(self, record):
        flit = record.flit
        if not self._due(record) or flit.nak or flit.ftype not in (codec.FT_IDLE, codec.FT_PROT):
            return None
        self.picked = record
        return codec.Flit(ftype=flit.ftype, seq=flit.seq, ack=flit.ack, nak=1, replayed=flit.replayed,
                          units=list(flit.units), high=flit.high)

    async def departure_after(self, time, limit_cycles):
        waited = 0
        while True:
            for departure in self.departures:
                if departure[0] > time:
                    return departure
            await Timer(16 * PERIOD, unit="ps")
            waited += 16
            if waited > limit_cycles:
                raise AssertionError(f"{self.side}: no time-sync flit sent in {limit_cycles} cycles after "
                                     f"{time / 1e6:.3f} us")

    # CHECKS

    def judge(self, armed, predicted, aim):
        """Looks at one attempt once its replay is over; returns True when the case was reached."""
        period = self.period
        naks = [entry for entry in self.naks if entry[0] > armed]
        if not self.picked:
            if naks:
                self.bench.error(f"{self.side}: NAK at {naks[0][0] / 1e3:.0f} ns with no fault made")
            self.misses.append(f"aimed {aim}: no flit to fault at the aimed time")
            return False
        if not naks:
            self.misses.append(f"aimed {aim}: no NAK received")
            return False
        nak, ack = naks[0]
        if len(naks) > 1:
            self.bench.error(f"{self.side}: {len(naks)} NAKs after one {self.mode} fault, from "
                             f"{naks[0][0] / 1e3:.0f} ns")
        self.reach = nak - self.picked.time
        ahead = [entry for entry in self.departures if entry[0] > nak - 2 * CALENDAR * period]
        if not ahead:
            self.misses.append(f"aimed {aim}: no time-sync flit near the NAK at {nak / 1e3:.0f} ns")
            return False
        departure, tsync_seq, number = ahead[0]
        lead = (departure - nak) // period
        error = (departure - predicted) // period

        # replay
        replays = [flit for flit in self.sent if flit.replayed and flit.time > nak]
        if not replays:
            self.bench.error(f"{self.side}: no replay after the NAK at {nak / 1e3:.0f} ns")
            return False
        first = replays[0].time
        if first - nak != T_REPLAY * period:
            self.bench.error(f"{self.side}: replay starts {(first - nak) // period} cycles after the NAK's last "
                             f"beat, expected T_REPLAY = {T_REPLAY}")
        later = [flit for flit in self.sent if flit.time >= first]
        run = []
        for flit in later:
            if not flit.replayed:
                break
            run.append(flit)
        before = [flit for flit in self.sent if not flit.replayed and flit.time < first]
        newest = before[-1] if before else None
        # a row message granted before the check may continue into the next one or two flits
        last_scheduled = nak + (NAK_CHECK + CALENDAR) * period
        previous = None
        for flit in before:
            if flit.time > last_scheduled:
                if flit.continued and previous is not None and flit.time - previous.time == 2 * period:
                    last_scheduled = flit.time
                else:
                    self.bench.error(f"{self.side}: new flit {flit.seq} left {(flit.time - nak) // period} cycles "
                                     f"after the NAK's last beat, later than any flit scheduled before the NAK "
                                     f"was checked, and holds no continuation")
            previous = flit
        seqs = [flit.seq for flit in run]
        oldest = (ack + 1) % codec.SEQ_MOD
        contiguous = all((b - a) % codec.SEQ_MOD == 1 for a, b in zip(seqs, seqs[1:]))
        if not contiguous or newest is None or seqs[-1] != newest.seq:
            self.bench.error(f"{self.side}: replay after the NAK at {nak / 1e3:.0f} ns sends {seqs[:3]}..."
                             f"{seqs[-3:]}, expected every flit up to the newest sent, "
                             f"{None if newest is None else newest.seq}")
        if self.mode == "crc" and seqs[0] != oldest:
            self.bench.error(f"{self.side}: replay starts at flit {seqs[0]}, the NAK acknowledged up to {ack}")
        if len(run) < SHORTEST_REPLAY:
            self.misses.append(f"aimed {aim}: replay of {len(run)} flits only")
            return False

        # the case: NAK received after the grant, before the first beat
        if not 1 <= lead <= CALENDAR:
            self.misses.append(f"aimed {aim}: NAK {lead} cycles before the time-sync flit, {error:+d} cycles "
                               f"from the predicted time")
            return False
        if tsync_seq not in seqs:
            self.bench.error(f"{self.side}: time-sync flit {tsync_seq} sent {lead} cycles after the NAK is not "
                             f"in its replay {seqs[0]} to {seqs[-1]}")
        repeats = [entry for entry in self.departures if entry[2] == number and entry[0] > departure]
        if repeats:
            self.bench.error(f"{self.side}: time-sync message {number} sent again as a new flit after the replay")
        self.hits.append((lead, error, len(run), number))
        self.bench.log.info(f"{self.side}: NAK {lead} cycles before time-sync flit {tsync_seq} (number {number}), "
                            f"{error:+d} cycles from the predicted time, replay of {len(run)} flits "
                            f"{seqs[0]} to {seqs[-1]} from {T_REPLAY} cycles after the NAK")
        return True


@cocotb.test()
async def tsync_nak_scheduled(dut):
    side = os.environ.get("GSL_SIDE", ENDPOINT)
    mode = os.environ.get("GSL_NAK", "crc")
    bench = await setup(dut)
    peer = PEER[side]
    for each in ("a", "b"):
        await open_window(bench, each)
    traffic = {each: WriteTraffic(bench, each) for each in ("a", "b")}
    await bench.csr_write(peer, R_ACK_CFG, ACK_EVERY_FLIT)
    bench.watch.slack = NAK_SLACK
    await bench.bring_up()
    task = cocotb.start_soon(traffic[side].run())
    probe = ScheduledNak(bench, side, mode)
    model = bench.watch.model
    while model.updates < 2:
        await bench.until_done(bench.done() + 1, "start-up rate updates")
    interval = (1 << bench.k) * PERIOD

    # reference tick, once the short interval has begun
    limit = (1 << (bench.k + J)) + 1024
    departure = await probe.departure_after(now_ps(), limit)
    for _ in range(4):
        following = await probe.departure_after(departure[0], limit)
        gap = (following[0] - departure[0]) // PERIOD
        bench.log.info(f"{side}: time-sync flits {gap} cycles apart under traffic, interval {1 << bench.k}")
        departure = following
        if abs(gap - (1 << bench.k)) <= INTERVAL_SLACK:
            break
    reference = departure[0]

    # calibration fault half an interval away from the time-sync flits
    armed = reference + interval // 2 - probe.reach
    await Timer(max(armed - now_ps(), PERIOD), unit="ps")
    for _ in range(4):
        probe.arm(now_ps())
        await Timer(interval // 2, unit="ps")
        calibration = [entry for entry in probe.naks if probe.picked and entry[0] > probe.picked.time]
        if calibration:
            break
    else:
        raise AssertionError(f"{side}: no NAK after four calibration faults")
    probe.reach = calibration[0][0] - probe.picked.time
    bench.log.info(f"{side}: fault to NAK {probe.reach // probe.period} cycles")
    bench.link.corrupt[side] = None
    bench.link.mutate[peer] = None

    # attempts on every second tick, with a clean exchange between
    ticks = 1
    for attempt in range(ATTEMPTS):
        if len(probe.hits) >= HITS and len({hit[0] for hit in probe.hits}) >= 2:
            break
        aim = LEADS[attempt % len(LEADS)]
        ticks += 2
        predicted = reference + ticks * interval
        start = predicted - aim * probe.period - probe.reach
        if start <= now_ps():
            bench.error(f"attempt {attempt}: fault time already past")
            break
        await Timer(start - now_ps(), unit="ps")
        armed = now_ps()
        probe.arm(armed)
        await Timer((T_REPLAY + 2 * 40 + 64) * PERIOD + (predicted - armed), unit="ps")
        probe.judge(armed, predicted, aim)
        bench.link.corrupt[side] = None
        bench.link.mutate[peer] = None
    bench.log.info(f"{side}: {len(probe.hits)} hits (lead, offset from prediction, replay length, number) "
                   f"{probe.hits}; misses {probe.misses}; replayed time-sync copies {probe.replayed_messages}")
    if len(probe.hits) < HITS or len({hit[0] for hit in probe.hits}) < 2:
        bench.error(f"{side}: NAK received while a time-sync flit was scheduled in {len(probe.hits)} of "
                    f"{ATTEMPTS} attempts, {HITS} needed: {probe.misses}")
    if probe.replayed_messages < len(probe.hits):
        bench.error(f"{side}: {probe.replayed_messages} replayed time-sync flits seen for {len(probe.hits)} hits")

    # agreement after the retries
    await bench.until_done(bench.done() + 4, "after the NAKs")
    await bench.until_locked()

    # The peer discards a flit that follows a corrupted one, so with mode "crc" only the replayed
    # copy arrives and the exchange is lost. With a NAK alone the flit sent on time is used.
    for lead, _, _, number in probe.hits:
        applied = number in bench.watch.completed
        if applied != (mode == "nak"):
            bench.error(f"{side}: exchange {number}, whose time-sync flit left {lead} cycles after the NAK, was "
                        f"{'applied' if applied else 'not applied'} at the endpoint")
    traffic[side].running = False
    await task
    flow = traffic[side]
    if flow.bad or flow.okay != flow.sent:
        bench.error(f"{side}: {flow.sent} writes, {flow.okay} OKAY, other responses {flow.bad}")
    await expect_no_link_reset(bench)
    await bench.check_counters()
    bench.report()
    bench.finish()


# RESETS

async def locked_falls(bench, limit_cycles):
    pins = bench.pins[ENDPOINT]
    for _ in range(limit_cycles // 8):
        await Timer(8 * bench.periods[ENDPOINT], unit="ps")
        if pins.locked() == 0:
            return True
    return False


async def relock(bench, what, more=5):
    """After a restart: three exchanges to agreement, then more under the check."""
    for side in ("a", "b"):
        await bench.wait_active(side, 20 * bench.delay + 8000)
    await bench.until_done(3 + more, what)


@cocotb.test()
async def link_reset_mid_exchange(dut):
    side = os.environ.get("GSL_SIDE", ENDPOINT)
    bench = await setup(dut)
    await bench.bring_up()
    await bench.until_done(4, "lock")
    sent = Event()

    def watch(record):
        if record.side == ENDPOINT and carries(record, codec.MT_TSYNC_REQ):
            sent.set()
    bench.link.tx_listeners.append(watch)
    await sent.wait()
    bench.link.tx_listeners.remove(watch)

    # link reset while the request is on the wire
    await RisingEdge(bench.pins[side].clk)
    ctrl = CTRL_LINK_EN | (CTRL_ROOT if side == ROOT else 0)
    await bench.csr_write(side, R_CTRL, ctrl | CTRL_LINK_RESET, aligned=True)
    if side == ENDPOINT:
        bench.link.side_down(ENDPOINT)
        bench.watch.restart("endpoint link reset")
    state = (await bench.apb[side].read(R_STATUS)).data & 7
    if state == LINK_ACTIVE:
        bench.error(f"{side}: STATUS reads ACTIVE in the cycle after the link reset")
    if not await locked_falls(bench, 4 * bench.delay + 200):
        bench.error("endpoint: tb_locked still set after the link reset")
    gap_worst = bench.compare.worst
    await relock(bench, "relock")
    resets = await counter(bench, side, R_CNT_LINK_RESET)
    bench.log.info(f"{side}: CNT_LINK_RESET {resets}; worst disagreement before the relock "
                   f"{to_ns(gap_worst):.3f} ns")
    if await bench.read_locked() != 1:
        bench.error("endpoint: not locked again after the link reset")
    bench.report()
    bench.finish()


async def first_cycles_after_rst(bench, side):
    """rst of one side; the first APB access starts in the first cycle without rst, and the
    timebase starts again from zero."""
    pins = bench.pins[side]
    await RisingEdge(pins.clk)
    pins.rst.value = 1
    bench.link.side_down(side)
    # agreement is judged again three exchanges after the restart
    bench.watch.third_step = None
    if side == ENDPOINT:
        bench.watch.restart("endpoint rst")
    else:
        bench.watch.requests.clear()
    for _ in range(5):
        await RisingEdge(pins.clk)
    pins.rst.value = 0
    values = []

    async def follow():
        await ReadOnly()
        values.append(pins.tb())
        for _ in range(RST_ZERO_EDGES + 2):
            await RisingEdge(pins.clk)
            await ReadOnly()
            values.append(pins.tb())
    task = cocotb.start_soon(follow())
    result = await bench.apb[side].write(R_TB_INCR_FRAC, 0x80000000)
    await task
    if result.slverr:
        bench.error(f"{side}: APB write in the first cycle after rst returned pslverr")
    want = [0] * RST_ZERO_EDGES + [INCREMENT * step for step in range(1, len(values) - RST_ZERO_EDGES + 1)]
    if values != want:
        bench.error(f"{side}: timebase after rst {[to_ns(v) for v in values]} ns, expected "
                    f"{[to_ns(v) for v in want]}")
    if pins.locked() != 0:
        bench.error(f"{side}: tb_locked set after rst")


@cocotb.test()
async def rst_one_side(dut):
    side = os.environ.get("GSL_SIDE", ENDPOINT)
    bench = await setup(dut)
    await bench.bring_up()
    await bench.until_done(4, "lock")
    watch = bench.watch
    await first_cycles_after_rst(bench, side)
    if side == ENDPOINT:
        watch.model.increment = INCREMENT
    watch.enabled = True
    await bench.configure(side)
    if side == ENDPOINT and not await locked_falls(bench, 64):
        bench.error("endpoint: tb_locked set after its rst")
    await relock(bench, f"relock after rst of {side}")
    peer = PEER[side]
    resets = await counter(bench, peer, R_CNT_LINK_RESET)
    if resets < 1:
        bench.error(f"{peer}: CNT_LINK_RESET {resets} after the peer's rst")
    if await bench.read_locked() != 1:
        bench.error("endpoint: not locked again after the rst")
    bench.report()
    bench.finish()


# LOCK

@cocotb.test()
async def lock_set_clear(dut):
    bench = await setup(dut)
    bench.compare.judging = False
    watch = bench.watch
    model = watch.model
    await bench.bring_up()
    await bench.until_locked()

    # a response carrying t2 20 ns late is a 10 ns offset
    late = OneShot(codec.MT_TSYNC_RSP, lambda record: rewrite_response(record, t2_ns=20))
    bench.link.mutate[ROOT] = late
    late.armed = True
    unlocks = model.counts["unlock"]
    await bench.until_done(bench.done() + 1, "late t2")
    await Timer((STEP_WINDOW + 8) * PERIOD, unit="ps")
    if model.counts["unlock"] != unlocks + 1:
        bench.error("model: the late t2 did not unlock")
    if await bench.read_locked() != 0:
        bench.error("endpoint: STATUS.TB_LOCKED still set after a 10 ns offset")
    await bench.until_locked()

    # a response with another exchange number is ignored
    stale = OneShot(codec.MT_TSYNC_RSP, lambda record: rewrite_response(record, number_step=1))
    bench.link.mutate[ROOT] = stale
    stale.armed = True
    before = dict(model.counts)
    await bench.until_done(bench.done() + 2, "after the stale response")
    if model.counts["stale"] != before["stale"] + 1 or model.counts["lost"] < before["lost"] + 1:
        bench.error(f"model counts {model.counts} after one stale response, before {before}")
    if await bench.read_locked() != 1:
        bench.error("endpoint: STATUS.TB_LOCKED cleared by an ignored response")

    # EN clear drops the lock; EN set starts over
    await bench.csr_write(ENDPOINT, R_TSYNC_CFG, tsync_config(bench.k, enable=False))
    if not await locked_falls(bench, 32):
        bench.error("endpoint: tb_locked still set after TSYNC_CFG.EN was cleared")
    watch.restart("EN cleared", renumber=False)
    watch.started = True
    await Timer((1 << bench.k) * PERIOD, unit="ps")
    first_request = Event()

    def watch_request(record):
        if record.side == ENDPOINT and carries(record, codec.MT_TSYNC_REQ):
            first_request.set()
    bench.link.tx_listeners.append(watch_request)
    enabled_at = now_ps()
    await bench.csr_write(ENDPOINT, R_TSYNC_CFG, tsync_config(bench.k))
    await first_request.wait()
    delay = (now_ps() - enabled_at) / PERIOD
    if delay > 64:
        bench.error(f"endpoint: first TSYNC_REQ {delay:.0f} cycles after EN was set")
    await bench.until_locked()
    await bench.check_counters()
    bench.report(figure=False)
    bench.finish()


# FREE RUN

@cocotb.test()
async def free_run(dut):
    """Without a link each timebase adds its own increment every cycle."""
    bench = TimeBench(dut)
    await bench.start()
    pins = bench.pins[ROOT]
    await bench.csr_write(ROOT, R_TB_INCR_NS, 3)
    await bench.csr_write(ROOT, R_TB_INCR_FRAC, 0x40000000)
    await bench.csr_write(ENDPOINT, R_TSYNC_CFG, tsync_config(bench.k))
    await Timer(4 * PERIOD, unit="ps")
    for side, step in ((ROOT, 3 << 32 | 0x40000000), (ENDPOINT, INCREMENT)):
        pins = bench.pins[side]
        values = []
        for _ in range(100):
            await RisingEdge(pins.clk)
            await ReadOnly()
            values.append(pins.tb())
        steps = {b - a for a, b in zip(values, values[1:])}
        if steps != {step}:
            bench.error(f"{side}: timebase steps {[to_ns(s) for s in steps]} ns, expected {to_ns(step)}")
    await first_cycles_after_rst(bench, ENDPOINT)
    if bench.link.counts[ENDPOINT]:
        bench.error("endpoint: flits sent without LINK_EN")
    bench.finish()
