import os
import random
from collections import defaultdict, deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiResp
from cocotbext.axi.axi_slave import AxiSlaveRead, AxiSlaveWrite

import gsl_codec as codec
import gsl_env
from gsl_env import MAP, R_CNT, R_QUAR_THRESH, R_RESP_LIFETIME, R_TAG_TIMEOUT, Env
from gsl_linkmodel import PEER
from gsl_model import ST_OKAY, ST_SLVERR
from gsl_traffic import Traffic

LAYOUT = int(os.environ.get("GSL_LAYOUT", "1"))
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", os.environ.get("RANDOM_SEED", "1")))

# local memory latency of the sizing case, cycles from the address handshake to the first R beat or the B
MEMORY_LATENCY = 200
FLIT_CYCLES = 2
RATE_TARGET = 0.9


# LOCAL MEMORY WITH A FIXED LATENCY
class DelayedRead(AxiSlaveRead):
    latency = MEMORY_LATENCY

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.r_channel.queue_occupancy_limit = -1

    async def _process_read(self):
        waiting = deque()
        cycle = 0
        while True:
            await RisingEdge(self.clock)
            cycle += 1
            while not self.ar_channel.empty():
                ar = self.ar_channel.recv_nowait()
                waiting.append((cycle + self.latency, int(ar.arid), int(ar.araddr), int(ar.arlen) + 1))
            while waiting and waiting[0][0] <= cycle:
                _, arid, addr, beats = waiting.popleft()
                base = addr - addr % self.byte_lanes
                for beat in range(beats):
                    r = self.r_channel._transaction_obj()
                    r.rid = arid
                    r.rlast = int(beat == beats - 1)
                    r.rresp = AxiResp.OKAY
                    data = await self._read(base + beat * self.byte_lanes, self.byte_lanes)
                    r.rdata = int.from_bytes(data, "little")
                    self.r_channel.send_nowait(r)


class DelayedWrite(AxiSlaveWrite):
    latency = MEMORY_LATENCY

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.b_channel.queue_occupancy_limit = -1

    async def _process_write(self):
        bursts = deque()
        answers = deque()
        cycle = 0
        while True:
            await RisingEdge(self.clock)
            cycle += 1
            while not self.aw_channel.empty():
                aw = self.aw_channel.recv_nowait()
                bursts.append([cycle, int(aw.awid), int(aw.awaddr), int(aw.awlen) + 1, 0])
            while bursts and not self.w_channel.empty():
                burst = bursts[0]
                w = self.w_channel.recv_nowait()
                base = burst[2] - burst[2] % self.byte_lanes + burst[4] * self.byte_lanes
                data = int(w.wdata).to_bytes(self.byte_lanes, "little")
                strobe = int(w.wstrb)
                for lane in range(self.byte_lanes):
                    if strobe >> lane & 1:
                        await self._write(base + lane, data[lane:lane + 1])
                burst[4] += 1
                if burst[4] == burst[3]:
                    bursts.popleft()
                    answers.append((max(burst[0], cycle) + self.latency, burst[1]))
            while answers and answers[0][0] <= cycle:
                _, awid = answers.popleft()
                b = self.b_channel._transaction_obj()
                b.bid = awid
                b.bresp = AxiResp.OKAY
                self.b_channel.send_nowait(b)


class DelayedMemory:
    def __init__(self, bus, clock, reset=None, target=None):
        self.write_if = DelayedWrite(bus.write, clock, reset, target=target)
        self.read_if = DelayedRead(bus.read, clock, reset, target=target)


def full_row(rng):
    return [(rng.getrandbits(1024), (1 << 128) - 1) for _ in range(2)]


async def setup_plain(dut, **kwargs):
    env = Env(dut, seed=SEED, layout=LAYOUT, **kwargs)
    await env.start()
    return env


async def delayed_setup(dut, **kwargs):
    plain = gsl_env.AxiSlave
    gsl_env.AxiSlave = DelayedMemory
    try:
        env = Env(dut, seed=SEED, layout=LAYOUT, **kwargs)
        await env.start()
    finally:
        gsl_env.AxiSlave = plain
    return env


# SUSTAINED REMOTE TRAFFIC
async def completer_stalls(env, side, counts):
    """Cycles in which the head of REQ ingress waits, and whether a slot kind was used up."""
    exec_unit = getattr(env.dut, f"u_{side}").u_rx_exec
    while True:
        await RisingEdge(env.ports[side].clk)
        await ReadOnly()
        counts["cycles"] += 1
        head = int(exec_unit.xr_req0_valid.value)
        popped = int(exec_unit.ex_req_pop.value) != 0
        rd_full = not int(exec_unit.rd_free_ok.value)
        wr_full = not int(exec_unit.wr_free_ok.value)
        counts["read slot cycles"] += bin(int(exec_unit.u_rd_slot.busy_reg.value)).count("1")
        counts["write slot cycles"] += bin(int(exec_unit.u_wr_slot.busy_reg.value)).count("1")
        counts["read slots used up"] += rd_full
        counts["write slots used up"] += wr_full
        if head and not popped:
            counts["head waits"] += 1
            counts["head waits, read slots used up"] += rd_full
            counts["head waits, write slots used up"] += wr_full


async def sustained_rate(dut, write):
    env = await delayed_setup(dut, delay=150, watchdog=400000)
    await env.bring_up()
    env.link.keep_log = False
    kind = "aw" if write else "ar"
    window = 12000
    tasks = []
    traffic = {}
    for side in ("a", "b"):
        rng = random.Random(env.rng.getrandbits(32))
        traffic[side] = Traffic(env, side, rng, full_rows=True, sequential=True, regions=[("rw", 1)])
        tasks.append(cocotb.start_soon(traffic[side].run(100000, outstanding=460, write=write)))
    await env.cycles(4000)

    # Requests executed by each side for its peer, counted on the executing side's m_axi.
    first = {side: len(env.m_axi_issues[side]) for side in ("a", "b")}
    exact = len(env.lat["issue"])
    loose = len(env.lat["issue_loose"])
    stalls = {side: defaultdict(int) for side in ("a", "b")}
    watchers = [cocotb.start_soon(completer_stalls(env, side, stalls[side])) for side in ("a", "b")]
    await env.cycles(window)
    for watcher in watchers:
        watcher.cancel()
    rates = {}
    figures = []
    for side in ("a", "b"):
        issues = [entry for entry in env.m_axi_issues[side][first[side]:] if entry[1] == kind]
        rates[side] = len(issues) / (window / FLIT_CYCLES)
        figures.append(f"figure completer {'write' if write else 'read'} rate {PEER[side]}->{side}: "
                       f"{len(issues)} requests in {window} cycles, {rates[side]:.3f} of flit bandwidth, "
                       f"memory latency {MEMORY_LATENCY}")
        env.log.info(figures[-1])
    with open("figures.txt", "w") as out:
        out.write("\n".join(figures) + "\n")
    env.log.info(f"figure issue latency in the window: {len(env.lat['issue']) - exact} at exactly 16 cycles, "
                 f"{len(env.lat['issue_loose']) - loose} waited")
    for side in ("a", "b"):
        counts = stalls[side]
        executed = len([entry for entry in env.m_axi_issues[side][first[side]:] if entry[1] == kind])
        # Little's law over the window
        held = counts["write slot cycles" if write else "read slot cycles"] / max(executed, 1)
        env.log.info(f"figure completer {side}: slot held {held:.0f} cycles on average, stalls {dict(counts)}")

    for task in tasks:
        task.cancel()
    await env.drain(limit=200000)
    await env.finish()
    low = {side: rate for side, rate in rates.items() if rate < RATE_TARGET}
    if low:
        raise AssertionError(f"sustained rate below {RATE_TARGET} of flit bandwidth: {low}")


@cocotb.test()
async def read_rate(dut):
    await sustained_rate(dut, write=False)


@cocotb.test()
async def write_rate(dut):
    await sustained_rate(dut, write=True)


# RESPONSE LIFETIME BOUND
# From the interface specification, Completer: a read that leaves REQ ingress
# 8 cycles before its ARVALID and is offered 2 cycles after its last R beat is
# never dropped for age up to RESP_LIFETIME x 256 cycles and always dropped
# from RESP_LIFETIME x 256 + EXEC_OPS cycles.
LEAVE_BEFORE_AR = 8
OFFER_AFTER_R = 2


async def m_axi_read_times(env, side, log):
    sig = env.ports[side].sig
    while True:
        await RisingEdge(env.ports[side].clk)
        await ReadOnly()
        cycle = env.now(side)
        if int(sig("m_axi_arvalid").value) and int(sig("m_axi_arready").value):
            log.append(("ar", cycle))
        if int(sig("m_axi_rvalid").value) and int(sig("m_axi_rready").value) and int(sig("m_axi_rlast").value):
            log.append(("r", cycle))


async def one_read(env, log, raddr, arid, latency, dropped):
    """One read from a to b with b's memory answering after latency; returns the R-to-AR gap seen."""
    env.slave["b"].read_if.latency = latency
    start = len(log)
    env.fuzzy["a"] = dropped
    env.req["a"].read(env.remote("a", raddr), length=1, arid=arid)
    await env.cycles(20)
    env.fuzzy["a"] = False
    txn = env.r_expect["a"][arid][0] if env.r_expect["a"][arid] else None
    while len([entry for entry in log[start:] if entry[0] == "r"]) == 0:
        await env.cycles(8)
    events = dict(log[start:start + 2])
    return events["r"] - events["ar"], txn


@cocotb.test()
async def resp_lifetime_bound(dut):
    env = await delayed_setup(dut)
    await env.bring_up()
    lifetime = 1
    slots = 64 if LAYOUT else 128
    timeout = 1500
    await env.csr_write("b", R_RESP_LIFETIME, lifetime)
    await env.csr_write("a", R_TAG_TIMEOUT, timeout)
    # every dropped read leaves its tag quarantined at a, so keep below the link-reset threshold
    await env.csr_write("a", R_QUAR_THRESH, 32)
    log = []
    cocotb.start_soon(m_axi_read_times(env, "b", log))

    # Calibrate the memory model's own delay from AR handshake to last R beat.
    gap, _ = await one_read(env, log, 0x9000, 1, 40, dropped=False)
    extra = gap - 40
    await env.cycles(100)

    # Ages at the offer, counted from leaving REQ ingress
    young = lifetime * 256
    old = lifetime * 256 + slots
    cases = []
    for index in range(6):
        for age, dropped in ((young, False), (old, True)):
            target = age - LEAVE_BEFORE_AR - OFFER_AFTER_R
            raddr = 0x9100 + 0x100 * len(cases)
            drops_before = await env.csr_read("b", R_CNT["RSP_DROP"])
            gap, txn = await one_read(env, log, raddr, 2 + index % 4, target - extra, dropped)
            # stagger the sweep phase between repeats
            await env.cycles(timeout + 400 if dropped else 60 + 7 * index)
            drops = await env.csr_read("b", R_CNT["RSP_DROP"]) - drops_before
            age_seen = gap + LEAVE_BEFORE_AR + OFFER_AFTER_R
            cases.append((age_seen, dropped, drops))
            if gap != target:
                env.error(f"memory model answered {gap} cycles after AR, wanted {target}")
            if drops != int(dropped):
                env.error(f"response of age {age_seen} with RESP_LIFETIME {lifetime}: "
                          f"CNT_RSP_DROP rose by {drops}, expected {int(dropped)}")
            want = ST_SLVERR if dropped else ST_OKAY
            if txn is None or not txn.done or txn.status != want:
                env.error(f"read of age {age_seen}: status {None if txn is None else txn.status}, "
                          f"expected {want}")
    env.log.info(f"figure response lifetime: (age, expected drop, drops seen) {cases}")
    await env.finish()


# ATOMIC OPERANDS ON THE WIRE
# atop, AWSIZE, offset in the row; the compare value is the half at the address
COMPARE_CASES = [
    (0b110001, 3, 0xB0), (0b110001, 3, 0xBC), (0b110001, 4, 0xC0), (0b110001, 4, 0xD8),
    (0b110000, 3, 0xA8), (0b110000, 2, 0xA4),
]


def expected_operands(atop, size, raddr, data):
    def take(offset, count):
        lane = offset % 128
        return data >> (8 * lane) & ((1 << (8 * count)) - 1)

    container = 1 << size
    base = raddr & ~(container - 1)
    if atop == 0b110001:
        half = container // 2
        compare = raddr & ~(half - 1)
        swap = base if compare != base else base + half
        if container == 16:
            return [take(compare, 8), take(swap, 8)]
        return [take(compare, 4) | take(swap, 4) << 32]
    return [take(raddr, container)]


@cocotb.test()
async def atomic_operands(dut):
    env = await setup_plain(dut)
    await env.bring_up()
    seen = {}

    def listen(record):
        if record.side != "a":
            return
        for message in record.messages:
            if message.op == codec.OP_ATOM:
                seen[message["addr"] & ((1 << 54) - 1)] = [unit & codec.UNIT_MASK for unit in message["operands"]]

    env.link.tx_listeners.append(listen)
    rng = random.Random(5)
    wanted = {}
    env.fuzzy["a"] = True
    for index, (atop, size, offset) in enumerate(COMPARE_CASES):
        raddr = 0x7000 + offset
        data = rng.getrandbits(1024)
        wanted[raddr] = expected_operands(atop, size, raddr, data)
        env.req["a"].write(env.remote("a", raddr), [(data, (1 << 128) - 1)], awid=0x50 + index, size=size,
                           atop=atop)
        await env.drain()
    env.fuzzy["a"] = False
    for raddr, operands in wanted.items():
        got = seen.get(raddr)
        if got != operands:
            env.error(f"ATOM to {raddr:#x}: operands {None if got is None else [hex(u) for u in got]}, "
                      f"expected {[hex(u) for u in operands]}")
    await env.finish()


# REGISTER WRITE AND READ BACK
# address, value written, value read back, from the register map
WRITE_BACK = [
    (0x058, 0x0001_2345, 0x2345),
    (0x060, 0xFFFF_FF35, 0x35),
    (0x060, 0x0000_00CA, 0xCA),
]


@cocotb.test()
async def register_write_back(dut):
    env = await setup_plain(dut)
    for side in ("a", "b"):
        for addr, value, want in WRITE_BACK:
            await env.csr_write(side, addr, value)
            got = await env.csr_read(side, addr)
            if got != want:
                env.error(f"{side}: register {addr:#x} reads {got:#x} after writing {value:#x}, expected {want:#x}")
    await env.csr_write("a", 0x060, 2)
    await env.csr_write("b", 0x060, 2)
    await env.csr_write("a", 0x058, 1024)
    await env.csr_write("b", 0x058, 1024)
    await env.finish(drain=False, memory=False)


# SHORT AND LONG REQUEST FORMS
@cocotb.test()
async def request_forms(dut):
    env = await setup_plain(dut)
    await env.bring_up()
    seen = {}

    def listen(record):
        if record.side != "a":
            return
        for message in record.messages:
            if message.op in codec.REQUESTS:
                seen.setdefault(message["addr"] >> 8, []).append(message.op)

    env.link.tx_listeners.append(listen)
    rng = random.Random(7)
    high = MAP["high"][0]
    sparse = [(rng.getrandbits(1024), (1 << 128) - 1), (rng.getrandbits(1024), (1 << 128) - 2)]
    # remote address, write beats or None for a read, expected opcode
    cases = [
        (0x3000, full_row(rng), codec.OP_WR_S),
        (0x3100, None, codec.OP_RD_S),
        (0x3200, sparse, codec.OP_WR_L),
        (high + 0x300, full_row(rng), codec.OP_WR_L),
        (high + 0x400, None, codec.OP_RD_L),
    ]
    for index, (raddr, beats, _) in enumerate(cases):
        if beats is None:
            env.req["a"].read(env.remote("a", raddr), length=1, arid=index)
        else:
            env.req["a"].write(env.remote("a", raddr), beats, awid=index)
        await env.drain()
    for raddr, _, op in cases:
        got = seen.get(raddr >> 8)
        if got != [op]:
            names = None if got is None else [codec.OP_NAMES[o] for o in got]
            env.error(f"request to {raddr:#x} went as {names}, expected {codec.OP_NAMES[op]}")
    await env.finish()
