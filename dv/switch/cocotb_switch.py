import os
import random
from collections import defaultdict

import cocotb

import gsl_codec as codec
from gsl_atomicmodel import ATOP_COMPARE, ATOP_LOAD, ATOP_STORE, ATOP_SWAP, ArrivalOrder, key_from_axi
from gsl_env import R_CNT, R_ERR_UNCOR_STATUS, R_RESET_QUAR, R_RESP_LIFETIME, R_TAG_TIMEOUT
from gsl_model import ST_OKAY
from switch_env import SIDES, SwitchEnv
from switch_model import ENDPOINT, LEAST, SWITCH

ERRU_UNEXP_CPL = 2

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", os.environ.get("RANDOM_SEED", "1")))


async def setup(dut, **kwargs):
    env = SwitchEnv(dut, seed=SEED, **kwargs)
    await env.start()
    await env.bring_up()
    return env


def row_beats(data):
    return [(int.from_bytes(data[:128], "little"), (1 << 128) - 1),
            (int.from_bytes(data[128:], "little"), (1 << 128) - 1)]


def beats_bytes(beats):
    return b"".join(data.to_bytes(128, "little") for data, _ in beats)


# ROUTING

async def all_pairs(env, rng, rounds):
    writes = []
    for side in SIDES:
        for dst in SIDES:
            if dst == side:
                continue
            for k in range(rounds):
                raddr = 0x10000 + (SIDES.index(side) * 64 + k) * 0x100
                data = rng.randbytes(256)
                writes.append((side, dst, raddr, data, env.write(side, dst, raddr, row_beats(data), awid=k % 4)))
    for side, dst, raddr, data, handle in writes:
        await handle.wait()
        if handle.bresp != 0:
            env.error(f"{side} -> {dst}: write {raddr:#x} BRESP {handle.bresp}")
        if env.peek(dst, raddr, 256) != data:
            env.error(f"{side} -> {dst}: row {raddr:#x} not written")
    reads = []
    for side, dst, raddr, data, _ in writes:
        reads.append((side, dst, raddr, data, env.read(side, dst, raddr, arid=rng.randrange(4))))
    for side, dst, raddr, data, handle in reads:
        await handle.wait()
        if any(resp for _, resp in handle.beats) or beats_bytes(handle.beats) != data:
            env.error(f"{side} -> {dst}: read {raddr:#x} returned other data or an error")


@cocotb.test()
async def routing(dut):
    env = await setup(dut)
    await all_pairs(env, random.Random(env.rng.getrandbits(32)), 4)
    await env.finish()


@cocotb.test()
async def routing_corrupted(dut):
    """Corrupted and dropped flits both ways on every port, so both link layers replay."""
    env = await setup(dut)
    for port in env.switch.ports.values():
        for sender in (ENDPOINT, SWITCH):
            port.link.corrupt_random(sender, 0.02)
            port.link.drop_when(sender, lambda record, rng=random.Random(port.name + sender):
                                record.flit.ftype != codec.FT_INIT and rng.random() < 0.005)
    await all_pairs(env, random.Random(env.rng.getrandbits(32)), 12)
    for port in env.switch.ports.values():
        for sender in (ENDPOINT, SWITCH):
            port.link.corrupt_random(sender, 0)
            port.link.drop_when(sender, None)
    counts = {name: (port.counts["naks_rx"], port.counts["naks_tx"], port.counts["replays"])
              for name, port in env.switch.ports.items()}
    env.log.info(f"NAKs received, NAKs sent and replays per switch port: {counts}")
    if not all(rx and tx for rx, tx, _ in counts.values()):
        env.error(f"a port saw no NAK in one direction: {counts}")
    for side in SIDES:
        if await env.csr_read(side, R_CNT["LINK_RESET"]):
            env.error(f"{side}: link reset under corruption")
    await env.finish()


# ATOMICS

def atomic_beat(addr, atop, size, value, swap=0):
    nbytes = 1 << size
    block = (addr & ~(nbytes - 1)) % 128
    if atop == ATOP_COMPARE:
        half = nbytes // 2
        value = (value | swap << (8 * half)) if addr % nbytes == 0 else (swap | value << (8 * half))
    return value << (8 * block), ((1 << nbytes) - 1) << block


def returned(handle, raddr, operand):
    data, _ = handle.beats[0]
    return (data >> (8 * (raddr % 128))) & ((1 << (8 * operand)) - 1)


class IdPool:
    """An atomic's AXI ID is in use by no other transaction in flight."""

    def __init__(self, env, ids):
        self.env = env
        self.free = list(ids)

    async def take(self):
        while not self.free:
            await self.env.cycles(4)
        return self.free.pop(0)

    def give(self, axid):
        self.free.append(axid)


def follow_arrivals(env, side):
    """Expected results at side's completer from the order the switch delivers requests to it."""
    order = ArrivalOrder(env.model, side)

    def arrived(port, message):
        if message.op in codec.REQUESTS:
            order.arrive(message)
    env.switch.ports[side].listeners.append(arrived)
    return order


def check_atomic(env, order, side, handle, raddr, atop, size, value, swap, what):
    key = key_from_axi(raddr, atop, size, atomic_beat(raddr, atop, size, value, swap)[0])
    result = order.atomic_result(key)
    if result is None:
        env.error(f"{side}: {what} at {raddr:#x} never reached the completer")
        return None
    status, old = result
    if handle.bresp != status:
        env.error(f"{side}: {what} at {raddr:#x}: BRESP {handle.bresp}, expected {status}")
    if handle.r_index is None:
        return old
    got = returned(handle, raddr, key.size)
    rresp = handle.beats[0][1]
    if rresp != status or (status == ST_OKAY and got != old):
        env.error(f"{side}: {what} at {raddr:#x}: returned {got:#x} RRESP {rresp}, arrival order gives "
                  f"{old} status {status}")
    return got


def compare_rows(env, order, side, rows):
    for row in rows:
        want = order.memory.read(row << 8, 256)
        if env.peek(side, row << 8, 256) != want:
            env.error(f"{side}: memory row {row:#x} differs from the arrival-order model")


def forced_failures(rng, rate):
    """Picks exclusive writes to fail on purpose at the given rate. The second write is always
    failed and the write after a forced failure never is, so that every seed sees both outcomes."""
    state = {"count": 0, "last": False}

    def select(addr):
        state["count"] += 1
        if state["last"]:
            force = False
        elif state["count"] == 2:
            force = True
        else:
            force = rng.random() < rate
        state["last"] = force
        return force
    return select


@cocotb.test()
async def cas_race(dut):
    """Two agents race compare-and-swaps on one address; results follow one serial order."""
    env = await setup(dut, mem_latency=20)
    rng = random.Random(env.rng.getrandbits(32))
    targets = [(0x20000, ATOP_COMPARE, 4, 8), (0x20108, ATOP_COMPARE, 3, 4)]
    for raddr, _, _, operand in targets:
        env.fill("b", raddr, rng.randbytes(operand))
    env.ram["b"].fail_select = forced_failures(env.ram["b"].rng, 0.25)
    order = follow_arrivals(env, "b")
    results = []

    async def agent(side, seed):
        local = random.Random(seed)
        ids = IdPool(env, range(0x40, 0x43))
        guess = {raddr: 0 for raddr, _, _, _ in targets}

        async def one(raddr, atop, size, operand):
            axid = await ids.take()
            swap = local.getrandbits(8 * operand)
            value = guess[raddr] if local.random() < 0.8 else local.getrandbits(8 * operand)
            handle = env.write(side, "b", raddr, [atomic_beat(raddr, atop, size, value, swap)], awid=axid,
                               size=size, atop=atop)
            await handle.wait()
            ids.give(axid)
            old = check_atomic(env, order, side, handle, raddr, atop, size, value, swap, "compare-and-swap")
            if old is not None:
                guess[raddr] = swap if old == value else old
                results.append((side, raddr, value, swap, old))

        tasks = []
        for _ in range(24):
            raddr, atop, size, operand = local.choice(targets)
            tasks.append(cocotb.start_soon(one(raddr, atop, size, operand)))
            await env.cycles(local.randrange(2, 12))
        for task in tasks:
            await task

    workers = [cocotb.start_soon(agent(side, rng.getrandbits(32))) for side in ("a", "c")]
    for worker in workers:
        await worker
    compare_rows(env, order, "b", {raddr >> 8 for raddr, _, _, _ in targets})
    wins = {side: sum(1 for s, _, value, _, old in results if s == side and value == old) for side in ("a", "c")}
    env.log.info(f"compare-and-swaps {len(results)}, successes {wins}, memory {env.ram['b'].counts}")
    if min(wins.values()) == 0:
        env.error(f"an agent never won a compare-and-swap: {wins}")
    if env.ram["b"].counts["ex_forced"] == 0:
        env.error("no exclusive write was failed on purpose")
    if env.ram["b"].counts["ex_ok"] == 0:
        env.error("no exclusive write succeeded")
    await env.finish()


@cocotb.test()
async def hazard_full(dut):
    """More atomics in flight than hazard entries: at most that many run, and all complete."""
    env = await setup(dut, mem_latency=120)
    rng = random.Random(env.rng.getrandbits(32))
    entries = env.hazard_entries
    active = set()
    peak = {"count": 0, "bad_id": 0}

    def watch(cycle, what, addr, axid, lock, resp, data):
        if not axid >> 10:
            return
        if axid & 0x3FF >= entries:
            peak["bad_id"] += 1
        if what == "ar":
            active.add(axid)
            peak["count"] = max(peak["count"], len(active))
        elif what == "write" and resp != 0:
            active.discard(axid)
    env.ram["b"].listeners.append(watch)
    env.ram["b"].fail_rate = 0.2
    order = follow_arrivals(env, "b")
    handles = []
    for index in range(3 * entries):
        side = ("a", "c")[index % 2]
        raddr = 0x30000 + index * 0x100 + 8 * rng.randrange(32)
        atop = (ATOP_LOAD if index % 3 else ATOP_STORE) | rng.randrange(8)
        value = rng.getrandbits(64)
        handles.append((side, raddr, atop, value,
                        env.write(side, "b", raddr, [atomic_beat(raddr, atop, 3, value)], awid=0x40 + index // 2,
                                  size=3, atop=atop)))
    for side, raddr, atop, value, handle in handles:
        await handle.wait()
        check_atomic(env, order, side, handle, raddr, atop, 3, value, 0, f"atomic {atop:#04x}")
    compare_rows(env, order, "b", {raddr >> 8 for _, raddr, _, _, _ in handles})
    env.log.info(f"atomics in flight at most {peak['count']} of {entries} entries, memory {env.ram['b'].counts}")
    if peak["count"] != entries:
        env.error(f"at most {peak['count']} atomics ran at once on m_axi, the hazard table has {entries}")
    if peak["bad_id"]:
        env.error(f"{peak['bad_id']} m_axi atomic accesses with an ID beyond the hazard table")
    await env.finish()


# RESETS UNDER ATOMICS

COUNTERS = {"a": 0x40000, "c": 0x40100}


def check_counter(env, side, value, okay, maybe):
    """ADDs of distinct even bits: each applied at most once, every OKAY one applied."""
    for bit in range(64):
        if value >> bit & 1 and (bit % 2 or bit // 2 not in okay | maybe):
            env.error(f"{side}: counter {value:#x} has bit {bit} set, which no single ADD explains")
            return
    for k in okay:
        if not value >> (2 * k) & 1:
            env.error(f"{side}: ADD {k} completed OKAY but its bit is clear in {value:#x}")


async def counter_traffic(env, side, count, statuses):
    ids = IdPool(env, range(0x40, 0x44))

    async def one(k):
        axid = await ids.take()
        raddr = COUNTERS[side]
        handle = env.write(side, "b", raddr, [atomic_beat(raddr, ATOP_STORE, 3, 1 << (2 * k))], awid=axid,
                           size=3, atop=ATOP_STORE)
        await handle.wait(limit=60000)
        ids.give(axid)
        statuses[k] = handle.bresp

    tasks = []
    for k in range(count):
        tasks.append(cocotb.start_soon(one(k)))
        await env.cycles(16)
    for task in tasks:
        await task


async def reset_under_atomics(env, action):
    for side in COUNTERS:
        env.fill("b", COUNTERS[side], bytes(8))
    statuses = {"a": {}, "c": {}}
    env.ram["b"].fail_rate = 0.2
    workers = [cocotb.start_soon(counter_traffic(env, side, 32, statuses[side])) for side in COUNTERS]
    await env.cycles(90)
    await action()
    for worker in workers:
        await worker
    for side in COUNTERS:
        value = int.from_bytes(env.peek("b", COUNTERS[side], 8), "little")
        okay = {k for k, status in statuses[side].items() if status == ST_OKAY}
        maybe = {k for k, status in statuses[side].items() if status != ST_OKAY}
        env.log.info(f"{side}: {len(okay)} ADDs OKAY, {len(maybe)} refused, counter {value:#x}")
        check_counter(env, side, value, okay, maybe)
    return statuses


TIMEOUT_CONFIG = {side: [(R_TAG_TIMEOUT, 4000)] for side in SIDES}


@cocotb.test()
async def atomics_link_reset(dut):
    """Link reset of a requester with its atomics in flight."""
    env = SwitchEnv(dut, seed=SEED, mem_latency=60)
    await env.start()
    await env.bring_up(config=TIMEOUT_CONFIG)

    async def action():
        await env.link_reset("a")
        await env.wait_active("a")
    statuses = await reset_under_atomics(env, action)
    if all(status == ST_OKAY for status in statuses["a"].values()):
        env.error("a: no atomic was in flight at the link reset")
    if all(status != ST_OKAY for status in statuses["a"].values()):
        env.error("a: no atomic completed after the link came back")
    if any(status != ST_OKAY for status in statuses["c"].values()):
        env.error("c: atomics failed though only a's link was reset")
    await env.finish()


async def rst_pulse(env, side):
    env.sig(side)("rst").value = 1
    env.forget(side)
    await env.cycles(4)
    env.sig(side)("rst").value = 0
    await env.cycles(1)
    await env.bring_up(sides=(side,), config={side: TIMEOUT_CONFIG[side]})


@cocotb.test()
async def atomics_rst_requester(dut):
    """rst of a requester with its atomics in flight."""
    env = SwitchEnv(dut, seed=SEED, mem_latency=60)
    await env.start()
    await env.bring_up(config=TIMEOUT_CONFIG)
    env.fill("b", COUNTERS["a"], bytes(8))
    env.fill("b", COUNTERS["c"], bytes(8))
    statuses = {"a": {}, "c": {}}
    env.ram["b"].fail_rate = 0.2
    worker = cocotb.start_soon(counter_traffic(env, "c", 30, statuses["c"]))
    ids = IdPool(env, range(0x40, 0x44))
    for k in range(12):
        axid = await ids.take() if ids.free else 0x50 + k
        env.write("a", "b", COUNTERS["a"], [atomic_beat(COUNTERS["a"], ATOP_STORE, 3, 1 << (2 * k))], awid=axid,
                  size=3, atop=ATOP_STORE)
        await env.cycles(6)
    await rst_pulse(env, "a")
    await worker
    await env.cycles(2000)
    value = int.from_bytes(env.peek("b", COUNTERS["a"], 8), "little")
    check_counter(env, "a", value, set(), set(range(12)))
    value = int.from_bytes(env.peek("b", COUNTERS["c"], 8), "little")
    check_counter(env, "c", value, {k for k, s in statuses["c"].items() if s == ST_OKAY}, set())
    if any(status != ST_OKAY for status in statuses["c"].values()):
        env.error("c: atomics failed though only a was reset")
    await env.finish()


@cocotb.test()
async def atomics_rst_completer(dut):
    """rst of the completer with atomics from two agents in flight."""
    env = SwitchEnv(dut, seed=SEED, mem_latency=60)
    await env.start()
    await env.bring_up(config=TIMEOUT_CONFIG)

    async def action():
        await rst_pulse(env, "b")
    statuses = await reset_under_atomics(env, action)
    for side in COUNTERS:
        if all(status == ST_OKAY for status in statuses[side].values()):
            env.error(f"{side}: no atomic was in flight at the completer's rst")
    await env.finish()


# STALE RESPONSE AFTER A LINK RESET

@cocotb.test()
async def stale_response(dut):
    """a's link resets alone while c still serves a's slow read. c drops the stale response, and the
    new use of the tag completes with its own data."""
    env = SwitchEnv(dut, seed=SEED, mem_latency=8)
    await env.start()
    config = {"a": [(R_RESET_QUAR, 16)], "c": [(R_RESP_LIFETIME, 12)]}
    await env.bring_up(config=config)
    rng = random.Random(env.rng.getrandbits(32))
    rows = {}
    for index in range(65):
        raddr = 0x50000 + index * 0x100
        rows[raddr] = rng.randbytes(256)
        env.fill("c", raddr, rows[raddr])
    routed = []
    env.switch.ports["c"].listeners.append(lambda port, message: routed.append(message))

    env.ram["c"].latency = 7000
    start = env.cycle
    stale_addr = 0x50000 + 64 * 0x100
    stale = env.read("a", "c", stale_addr, arid=1)
    await env.cycles(200)
    env.ram["c"].latency = 2600
    stale_tag = next(m["tag"] for m in routed if m.op in codec.READS)
    await env.link_reset("a")
    await stale.wait()
    if any(resp != 2 for _, resp in stale.beats):
        env.error("a: the read in flight at the link reset did not complete with SLVERR")
    await env.wait_active("a")
    while env.cycle - start < 4700:
        await env.cycles(16)

    routed.clear()
    handles = [(raddr, env.read("a", "c", raddr, arid=2 + index % 4))
               for index, raddr in enumerate(list(rows)[:64])]
    for raddr, handle in handles:
        await handle.wait()
        if any(resp for _, resp in handle.beats) or beats_bytes(handle.beats) != rows[raddr]:
            env.error(f"a: read {raddr:#x} after the link reset returned other data or an error")
    reused = [m for m in routed if m.op in codec.READS and m["tag"] == stale_tag]
    if not reused:
        env.error(f"a: tag {stale_tag} of the stale read was not used again")
    if env.cycle - start < 7100:
        env.error("the new reads finished before the stale response was due")
    dropped = await env.csr_read("c", R_CNT["RSP_DROP"])
    uncor = await env.csr_read("a", R_ERR_UNCOR_STATUS)
    env.log.info(f"stale tag {stale_tag}, c dropped {dropped} responses, a uncorrectable status {uncor:#x}")
    if dropped < 1:
        env.error("c: CNT_RSP_DROP did not count the stale response")
    if uncor & 1 << ERRU_UNEXP_CPL:
        env.error("a: UNEXP_CPL recorded")
    await env.finish()


# PER-ID ORDER ACROSS DESTINATIONS

@cocotb.test()
async def per_id_order(dut):
    """One AXI ID spread over a slow and a fast destination returns in request order."""
    env = await setup(dut)
    rng = random.Random(env.rng.getrandbits(32))
    env.ram["b"].latency = 400
    env.ram["c"].latency = 8
    error_row = 0x60000 >> 8
    env.ram["b"].error_rows.add(error_row)
    reads = []
    writes = []
    for index in range(12):
        dst = "b" if index % 2 == 0 else "c"
        raddr = 0x60000 + (0 if dst == "b" else 0x100 * (index + 1))
        data = rng.randbytes(256)
        if dst == "c":
            env.fill(dst, raddr, data)
            reads.append((dst, raddr, data, env.read("a", dst, raddr, arid=5)))
        else:
            reads.append((dst, raddr, None, env.read("a", dst, raddr, arid=5)))
        writes.append((dst, env.write("a", dst, raddr + 0x8000 * (dst == "c"), row_beats(data), awid=6)))
        await env.cycles(3)
    for dst, raddr, data, handle in reads:
        await handle.wait()
        statuses = {resp for _, resp in handle.beats}
        if dst == "b" and statuses != {2}:
            env.error(f"a: read of b's error row returned {statuses} in its place")
        if dst == "c" and (statuses != {0} or beats_bytes(handle.beats) != data):
            env.error(f"a: read {raddr:#x} of c came back out of per-ID order or with other data")
    got = []
    for dst, handle in writes:
        await handle.wait()
        got.append(handle.bresp)
    want = [2 if dst == "b" else 0 for dst, _ in writes]
    if got != want:
        env.error(f"a: B order for one AWID over two destinations {got}, expected {want}")
    await env.finish()


# CREDIT STARVATION AT THE SWITCH

STARVE_GRANT = {"req": 6, "rsp": 6, "dat": 4, "mgt": 2}


async def starve_env(dut, mem_latency, grant=STARVE_GRANT, config=None, knobs=None):
    """Switch bench with seeded link delays and memory backpressure, so that every seed meets the
    credit limits at other times."""
    env = SwitchEnv(dut, seed=SEED, mem_latency=mem_latency, grant=grant)
    rng = random.Random(env.rng.getrandbits(32))
    for port in env.switch.ports.values():
        for sender in (ENDPOINT, SWITCH):
            port.link.set_delay(sender, rng.randrange(4, 33))
    if knobs is not None:
        knobs(env)
    await env.start()
    env.gap = {side: rng.uniform(0.0, 0.2) for side in SIDES}
    for side in SIDES:
        env.ram[side].set_backpressure(env.gap[side], rng.uniform(0.0, 0.2))
    await env.bring_up(config=config)
    return env, rng


def outstanding(env, side, channel):
    """Messages the endpoint has sent on channel and not yet seen returned in a credit unit."""
    state = env.switch.ports[side].audit.state[ENDPOINT]
    if not state["armed"]:
        return 0
    return state["sent"][channel] - state["returned"][channel]


def starved(env, side, channels=("req", "dat")):
    grant = env.switch.ports[side].grant
    return any(outstanding(env, side, channel) >= grant[channel] for channel in channels)


async def wait_starved(env, sides, channels=("req", "dat"), limit=20000):
    start = env.cycle
    while env.cycle - start < limit:
        if all(starved(env, side, channels) for side in sides):
            return env.cycle - start
        await env.cycles(8)
    env.error(f"{sides} never ran out of {' or '.join(channels)} credits in {limit} cycles")
    return None


class Flood:
    """Writes and reads of one source into one destination, checked once all have completed.

    Every row is written by one source on one AWID, so its versions land in issue order, and
    reads go to rows nobody writes."""

    def __init__(self, env, side, dst, rng, region):
        self.env = env
        self.side = side
        self.dst = dst
        self.rng = rng
        self.base = region + SIDES.index(side) * 0x10000
        self.want = {}                  # write row address -> bytes after the last write
        self.writes = []
        self.reads = []

    def write_rows(self, count, rows, ids=16):
        for k in range(count):
            raddr = self.base + (k % rows) * 0x100
            data = self.rng.randbytes(256)
            self.want[raddr] = data
            self.writes.append((raddr, self.env.write(self.side, self.dst, raddr, row_beats(data),
                                                     awid=(k % rows) % ids)))

    def read_rows(self, count, ids=4):
        for k in range(count):
            raddr = self.base + 0x8000 + k * 0x100
            data = self.rng.randbytes(256)
            self.env.fill(self.dst, raddr, data)
            self.reads.append((raddr, data, self.env.read(self.side, self.dst, raddr, arid=0x20 + k % ids)))

    @property
    def done(self):
        return all(h.done for _, h in self.writes) and all(h.done for _, _, h in self.reads)

    async def check(self, limit=60000, okay=True):
        env = self.env
        for raddr, handle in self.writes:
            await handle.wait(limit)
            if okay and handle.bresp != 0:
                env.error(f"{self.side} -> {self.dst}: write {raddr:#x} BRESP {handle.bresp}")
        for raddr, data, handle in self.reads:
            await handle.wait(limit)
            if okay and (any(resp for _, resp in handle.beats) or beats_bytes(handle.beats) != data):
                env.error(f"{self.side} -> {self.dst}: read {raddr:#x} returned other data or an error")
        if okay:
            for raddr, data in self.want.items():
                if env.peek(self.dst, raddr, 256) != data:
                    env.error(f"{self.side} -> {self.dst}: row {raddr:#x} does not hold the last write of "
                              f"its AWID")


def count_accesses(env, side):
    """m_axi writes and reads of side by address, to find a lost or repeated request."""
    counts = {"write": defaultdict(int), "ar": defaultdict(int)}

    def watch(cycle, what, addr, axid, lock, resp, data):
        if what in counts:
            counts[what][addr] += 1
    env.ram[side].listeners.append(watch)
    return counts


def check_exactly_once(env, side, counts, floods):
    for flood in floods:
        for raddr in flood.want:
            want = sum(1 for addr, _ in flood.writes if addr == raddr)
            got = counts["write"][raddr]
            if got != want:
                env.error(f"{side}: row {raddr:#x} of {flood.side} written {got} times on m_axi for {want} writes")
        for raddr, _, _ in flood.reads:
            if counts["ar"][raddr] != 1:
                env.error(f"{side}: row {raddr:#x} of {flood.side} read {counts['ar'][raddr]} times on m_axi")


def report_starvation(env):
    for side in SIDES:
        audit = env.switch.ports[side].audit
        env.log.info(f"port {side}: most outstanding from the endpoint {audit.max_outstanding[ENDPOINT]}, "
                     f"granted {env.switch.ports[side].grant}")


@cocotb.test()
async def starve_slow_destination(dut):
    """A and C flood B, whose m_axi is held, until they hold no REQ or DAT credit. B's reads of A and
    C complete meanwhile, so a starved REQ channel holds back no response."""
    env, rng = await starve_env(dut, 200)
    counts = count_accesses(env, "b")
    env.ram["b"].ready_gap = 1.0

    floods = []
    for side in ("a", "c"):
        flood = Flood(env, side, "b", random.Random(rng.getrandbits(32)), 0x100000)
        flood.write_rows(48, rows=16)
        flood.read_rows(8)
        floods.append(flood)
    await wait_starved(env, ("a", "c"))

    back = [Flood(env, "b", dst, random.Random(rng.getrandbits(32)), 0x180000) for dst in ("a", "c")]
    for flood in back:
        flood.read_rows(16)
        flood.write_rows(8, rows=8)
    start = env.cycle
    while not all(flood.done for flood in back) and env.cycle - start < 6000:
        await env.cycles(16)
    served = env.cycle - start
    if not all(flood.done for flood in back):
        env.error("B's requests to A and C did not complete while A and C were starved")
    await env.cycles(3000)
    for side in ("a", "c"):
        if not starved(env, side):
            env.error(f"{side}: had REQ or DAT credits again before B's m_axi was released")
    env.log.info(f"B's requests to the starved A and C took {served} cycles")

    env.ram["b"].ready_gap = env.gap["b"]
    for flood in floods + back:
        await flood.check()
    check_exactly_once(env, "b", counts, floods)
    report_starvation(env)
    await env.finish(balanced=True)


def hold_pattern(period, held, after, until):
    return lambda cycle: after <= cycle < until and cycle % period < held


@cocotb.test()
async def starve_held_egress(dut):
    """Small grants, credits returned 150 cycles late, and B's egress at the switch stopped for long
    stretches (messages held, and the wire itself held), under traffic both ways."""
    def knobs(env):
        for port in env.switch.ports.values():
            port.return_delay = 150
    env, rng = await starve_env(dut, 40, knobs=knobs)
    port = env.switch.ports["b"]
    now = env.cycle
    port.egress_hold = hold_pattern(3000, 2000, now, now + 15000)
    short = hold_pattern(5000, 600, now + 2500, now + 15000)
    port.wire_hold = lambda cycle: short(cycle) or now + 16000 <= cycle < now + 18600
    counts = count_accesses(env, "b")

    floods = []
    for side, dst in (("a", "b"), ("c", "b"), ("b", "a"), ("b", "c")):
        flood = Flood(env, side, dst, random.Random(rng.getrandbits(32)), 0x200000)
        flood.write_rows(40, rows=20)
        flood.read_rows(16)
        floods.append(flood)
    await wait_starved(env, ("a", "c"))
    more = Flood(env, "a", "b", random.Random(rng.getrandbits(32)), 0x240000)
    while env.cycle < now + 15500:
        await env.cycles(16)
    more.write_rows(32, rows=16)
    more.read_rows(16)

    # B's requests sent into the long hold stay unacknowledged, so B's replay timer runs out.
    while env.cycle < now + 16000:
        await env.cycles(4)
    into_hold = Flood(env, "b", "c", random.Random(rng.getrandbits(32)), 0x280000)
    into_hold.read_rows(8)
    into_hold.write_rows(8, rows=8)
    for flood in floods + [more, into_hold]:
        await flood.check()
    check_exactly_once(env, "b", counts, floods[:2] + [more])
    env.log.info(f"b: {port.counts['dup']} duplicate flits after the switch held its pcs_rx")
    if not port.counts["dup"]:
        env.error("b: no replay reached the switch after 2,600 cycles without a flit toward B")
    report_starvation(env)
    await env.finish(balanced=True)


def mixed_write(rng):
    """(offset in a 512-byte block, W beats) of a write of random size and strobes."""
    kind = rng.randrange(4)
    if kind == 0:
        data = rng.randbytes(512)
        beats = [(int.from_bytes(data[128 * i:128 * i + 128], "little"), (1 << 128) - 1) for i in range(4)]
        return 0, beats
    if kind == 1:
        offset = 0x80 * rng.randrange(4)
        return offset, [(int.from_bytes(rng.randbytes(128), "little"), (1 << 128) - 1)]
    if kind == 2:
        offset = 0x100 * rng.randrange(2)
        return offset, [(int.from_bytes(rng.randbytes(128), "little"), rng.getrandbits(128)) for _ in range(2)]
    offset = 0x100 * rng.randrange(2)
    return offset, row_beats(rng.randbytes(256))


def apply_beats(want, addr, beats):
    for index, (data, strobe) in enumerate(beats):
        raw = data.to_bytes(128, "little")
        for lane in range(128):
            if strobe >> lane & 1:
                want[addr + 128 * index + lane] = raw[lane]


def mixed_words(env, side, dst, rng):
    """(address, size, operand bytes) of the 64-bit and 32-bit words side's atomics use in dst."""
    base = 0x300000 + SIDES.index(side) * 0x10000
    words = [(base + 0x4000, 3, 8), (base + 0x4108, 2, 4)]
    for raddr, _, operand in words:
        env.fill(dst, raddr, rng.randbytes(operand))
    return words


async def mixed_source(env, side, dst, rng, order, ids, words, count):
    """Writes of every size, reads of 128, 256 and 512 bytes, and atomics of both widths."""
    env_base = 0x300000 + SIDES.index(side) * 0x10000
    blocks = 6
    want = bytearray(env.peek(dst, env_base, 512 * blocks))
    read_base = env_base + 0x8000
    reads = []
    writes = []
    atomics = []
    read_rows = rng.randbytes(512 * 4)
    env.fill(dst, read_base, read_rows)

    async def atomic(raddr, size, operand):
        axid = await ids.take()
        choice = rng.randrange(4)
        if choice == 3:
            atop, asize = ATOP_COMPARE, size + 1
            value = order.memory.read(raddr, operand)
            value = int.from_bytes(value, "little") if rng.random() < 0.5 else rng.getrandbits(8 * operand)
        else:
            atop = (ATOP_STORE, ATOP_LOAD, ATOP_SWAP)[choice] | (rng.randrange(8) if choice < 2 else 0)
            asize, value = size, rng.getrandbits(8 * operand)
        swap = rng.getrandbits(8 * operand)
        handle = env.write(side, dst, raddr, [atomic_beat(raddr, atop, asize, value, swap)], awid=axid,
                           size=asize, atop=atop)
        await handle.wait()
        ids.give(axid)
        atomics.append(handle)
        check_atomic(env, order, side, handle, raddr, atop, asize, value, swap, f"atomic {atop:#04x}")

    tasks = []
    for k in range(count):
        pick = rng.randrange(5)
        if pick < 2:
            block = rng.randrange(blocks)
            offset, beats = mixed_write(rng)
            addr = env_base + 512 * block + offset
            apply_beats(want, addr - env_base, beats)
            writes.append((addr, env.write(side, dst, addr, beats, awid=block)))
        elif pick < 4:
            length = rng.choice((0, 1, 3))
            offset = (0x80 * rng.randrange(4)) if length == 0 else (0x100 * rng.randrange(2) if length == 1 else 0)
            offset += 512 * rng.randrange(3)
            addr = read_base + offset
            data = read_rows[offset:offset + 128 * (length + 1)]
            reads.append((addr, data, env.read(side, dst, addr, arid=0x20 + rng.randrange(4), length=length)))
        else:
            raddr, size, operand = rng.choice(words)
            tasks.append(cocotb.start_soon(atomic(raddr, size, operand)))
        await env.cycles(rng.randrange(1, 6))
    for task in tasks:
        await task
    for addr, handle in writes:
        await handle.wait()
        if handle.bresp != 0:
            env.error(f"{side} -> {dst}: write {addr:#x} BRESP {handle.bresp}")
    for addr, data, handle in reads:
        await handle.wait()
        if any(resp for _, resp in handle.beats) or beats_bytes(handle.beats) != data:
            env.error(f"{side} -> {dst}: read {addr:#x} of {len(data)} bytes returned other data or an error")
    if env.peek(dst, env_base, 512 * blocks) != bytes(want):
        env.error(f"{side} -> {dst}: written blocks at {env_base:#x} differ from the writes in AWID order")
    compare_rows(env, order, dst, {raddr >> 8 for raddr, _, _ in words})
    return len(writes), len(reads), len(atomics)


@cocotb.test()
async def least_credits(dut):
    """One credit per channel at the switch for every endpoint, with writes of every size, reads and
    atomics between every pair."""
    env, rng = await starve_env(dut, 30, grant=LEAST)
    pairs = [(side, dst) for side in SIDES for dst in SIDES if dst != side]
    words = {pair: mixed_words(env, *pair, rng) for pair in pairs}
    orders = {dst: follow_arrivals(env, dst) for dst in SIDES}
    pools = {side: IdPool(env, range(0x40, 0x44)) for side in SIDES}
    workers = []
    for side, dst in pairs:
        workers.append(cocotb.start_soon(mixed_source(env, side, dst, random.Random(rng.getrandbits(32)),
                                                      orders[dst], pools[side], words[side, dst], 40)))
    totals = [0, 0, 0]
    for worker in workers:
        result = await worker
        totals = [a + b for a, b in zip(totals, result)]
    env.log.info(f"writes, reads and atomics {totals}")
    report_starvation(env)
    for side in SIDES:
        most = env.switch.ports[side].audit.max_outstanding[ENDPOINT]
        if most["req"] != 1 or most["dat"] != 1:
            env.error(f"{side}: at most {most['req']} REQ and {most['dat']} DAT outstanding on one credit each")
    await env.finish(balanced=True)


@cocotb.test()
async def starve_replay(dut):
    """Starved sources while flits are corrupted and dropped both ways on their ports, credit units
    included, so both link layers replay with the credits exhausted."""
    env, rng = await starve_env(dut, 150)
    for side in ("a", "c"):
        port = env.switch.ports[side]
        for sender in (ENDPOINT, SWITCH):
            port.link.corrupt_random(sender, 0.02)
            port.link.drop_when(sender, lambda record, r=random.Random(side + sender):
                                record.flit.ftype != codec.FT_INIT and r.random() < 0.01)
    counts = count_accesses(env, "b")
    env.ram["b"].ready_gap = 0.9
    floods = []
    for side in ("a", "c"):
        flood = Flood(env, side, "b", random.Random(rng.getrandbits(32)), 0x240000)
        flood.write_rows(64, rows=16)
        flood.read_rows(16)
        floods.append(flood)
    await wait_starved(env, ("a", "c"))
    back = Flood(env, "b", "a", random.Random(rng.getrandbits(32)), 0x280000)
    back.read_rows(16)
    for flood in floods + [back]:
        await flood.check()
    env.ram["b"].ready_gap = env.gap["b"]
    for side in ("a", "c"):
        port = env.switch.ports[side]
        for sender in (ENDPOINT, SWITCH):
            port.link.corrupt_random(sender, 0)
            port.link.drop_when(sender, None)
    check_exactly_once(env, "b", counts, floods)
    replays = {side: (env.switch.ports[side].counts["naks_rx"], env.switch.ports[side].counts["naks_tx"])
               for side in ("a", "c")}
    env.log.info(f"NAKs received and sent per starved port: {replays}")
    if not all(rx and tx for rx, tx in replays.values()):
        env.error(f"a starved port saw no NAK in one direction: {replays}")
    for side in SIDES:
        if await env.csr_read(side, R_CNT["LINK_RESET"]):
            env.error(f"{side}: link reset under corruption")
    report_starvation(env)
    await env.finish(balanced=True)


@cocotb.test()
async def starve_link_reset(dut):
    """A's link resets while it is starved at the switch. The switch drops A's queued requests, holds
    its new GRANT 600 cycles, and A sends nothing before it. A's new traffic and C's run to the end."""
    def knobs(env):
        env.switch.ports["a"].grant_delay = 600
    env, rng = await starve_env(dut, 200, knobs=knobs)
    env.ram["b"].ready_gap = 1.0
    old = Flood(env, "a", "b", random.Random(rng.getrandbits(32)), 0x2C0000)
    old.write_rows(56, rows=28)
    steady = Flood(env, "c", "b", random.Random(rng.getrandbits(32)), 0x2C0000)
    steady.write_rows(48, rows=24)
    steady.read_rows(8)
    await wait_starved(env, ("a", "c"))
    await env.cycles(1000)

    port = env.switch.ports["a"]
    resets = port.counts["resets"]
    await env.link_reset("a")
    for raddr, handle in old.writes:
        await handle.wait()
    flushed = sum(1 for _, handle in old.writes if handle.bresp == 2)
    await env.wait_active("a")
    if port.counts["resets"] != resets + 1:
        env.error(f"a: the switch port saw {port.counts['resets'] - resets} link resets for one")
    grant = port.audit.state[ENDPOINT]["grant"]
    if grant != {channel: STARVE_GRANT[channel] for channel in grant}:
        env.error(f"a: re-granted {grant}, expected {STARVE_GRANT}")
    env.log.info(f"a: {flushed} of {len(old.writes)} writes completed SLVERR by the link reset, "
                 f"{port.counts['forgotten']} of its messages dropped at the switch")
    if not flushed:
        env.error("a: no write was in flight at the link reset")
    if not port.counts["forgotten"]:
        env.error("a: none of its messages was still queued at the switch at the link reset")

    fresh = Flood(env, "a", "b", random.Random(rng.getrandbits(32)), 0x340000)
    fresh.write_rows(24, rows=12)
    fresh.read_rows(8)
    await env.cycles(400)
    env.ram["b"].ready_gap = env.gap["b"]
    await steady.check()
    await fresh.check()
    report_starvation(env)
    await env.finish()


@cocotb.test()
async def starve_responses(dut):
    """The switch schedules nothing toward A for 6000 cycles while A reads hard from B, so B runs out
    of RSP credits. B's own reads and writes to C complete meanwhile."""
    env, rng = await starve_env(dut, 20)
    start = env.cycle
    env.switch.ports["a"].egress_hold = lambda cycle: start + 50 <= cycle < start + 6050
    heavy = Flood(env, "a", "b", random.Random(rng.getrandbits(32)), 0x100000)
    heavy.read_rows(56)
    heavy.write_rows(8, rows=8)
    await wait_starved(env, ("b",), channels=("rsp",))

    side_traffic = Flood(env, "b", "c", random.Random(rng.getrandbits(32)), 0x140000)
    side_traffic.read_rows(16)
    side_traffic.write_rows(16, rows=16)
    while not side_traffic.done and env.cycle < start + 6050:
        await env.cycles(16)
    if not side_traffic.done:
        env.error("B's requests to C did not complete while B had no RSP credit")
    if not starved(env, "b", ("rsp",)):
        env.error("b: had RSP credits again before the switch resumed toward A")
    env.log.info(f"B's requests to C done at cycle {env.cycle - start} of the 6000-cycle hold")
    for flood in (heavy, side_traffic):
        await flood.check()
    report_starvation(env)
    await env.finish(balanced=True)


async def destination_reset(dut, pulse_rst):
    def knobs(env):
        env.switch.ports["b"].grant_delay = 600
    env, rng = await starve_env(dut, 200, config=TIMEOUT_CONFIG, knobs=knobs)
    env.ram["b"].ready_gap = 1.0
    old = []
    for side in ("a", "c"):
        flood = Flood(env, side, "b", random.Random(rng.getrandbits(32)), 0x380000)
        flood.write_rows(30, rows=15)
        flood.read_rows(6)
        old.append(flood)
    await wait_starved(env, ("a", "c"))
    await env.cycles(500)

    # B sends its GRANT only once the writes it had issued on m_axi have their data, so the hold ends
    # during a link reset.
    port = env.switch.ports["b"]
    if pulse_rst:
        await rst_pulse(env, "b")
        env.ram["b"].ready_gap = env.gap["b"]
    else:
        await env.link_reset("b")
        await env.cycles(1500)
        env.ram["b"].ready_gap = env.gap["b"]
        await env.wait_active("b")
    refused = 0
    for flood in old:
        await flood.check(okay=False)
        refused += sum(1 for _, handle in flood.writes if handle.bresp == 2)
        refused += sum(1 for _, _, handle in flood.reads if any(resp == 2 for _, resp in handle.beats))
    env.log.info(f"{refused} of the starved requests ended with SLVERR, {port.counts['dropped']} messages "
                 f"toward B dropped at the switch")
    if not refused:
        env.error("no request to B was cut by its reset")
    grant = port.audit.state[ENDPOINT]["grant"]
    if grant != {channel: STARVE_GRANT[channel] for channel in grant}:
        env.error(f"b: re-granted {grant}, expected {STARVE_GRANT}")

    fresh = []
    for side in ("a", "c"):
        flood = Flood(env, side, "b", random.Random(rng.getrandbits(32)), 0x3C0000)
        flood.write_rows(12, rows=12)
        flood.read_rows(4)
        fresh.append(flood)
    for flood in fresh:
        await flood.check()
    report_starvation(env)
    await env.finish(balanced=True)


@cocotb.test()
async def starve_destination_reset(dut):
    """B's link resets while A and C are starved on it, and the switch holds B's new GRANT 600
    cycles. A's and C's requests end by completion or tag timeout, every credit comes back, and new
    traffic to B completes."""
    await destination_reset(dut, pulse_rst=False)


@cocotb.test()
async def starve_destination_rst(dut):
    """The same with B's rst pulsed in place of its link reset."""
    await destination_reset(dut, pulse_rst=True)


@cocotb.test()
async def dat_starved_reads(dut):
    """A holds one DAT credit at the switch, returned 400 cycles late, while it writes 16 rows to B.
    Its reads of C, which need only REQ credits, are not held behind the writes."""
    def knobs(env):
        env.switch.ports["a"].return_delay = 400
    env, rng = await starve_env(dut, 20, grant={"req": 16, "rsp": 16, "dat": 1, "mgt": 4}, knobs=knobs)
    writes = Flood(env, "a", "b", random.Random(rng.getrandbits(32)), 0x100000)
    writes.write_rows(16, rows=16)
    await wait_starved(env, ("a",), channels=("dat",))
    reads = Flood(env, "a", "c", random.Random(rng.getrandbits(32)), 0x140000)
    reads.read_rows(16)
    start = env.cycle
    while not reads.done and env.cycle - start < 3000:
        await env.cycles(8)
    waiting = sum(1 for _, handle in writes.writes if not handle.done)
    env.log.info(f"a: reads of C done in {env.cycle - start} cycles with {waiting} writes to B still waiting")
    if not reads.done:
        env.error("a: reads of C held behind writes that wait for a DAT credit")
    elif waiting < 4:
        env.error(f"a: only {waiting} writes were still waiting for DAT when the reads finished")
    for flood in (writes, reads):
        await flood.check()
    report_starvation(env)
    await env.finish(balanced=True)


@cocotb.test()
async def starve_random(dut):
    """Grants, late credit returns, held egress and wire, held memories and corrupted flits all drawn
    from the seed, under the mixed traffic of least_credits between every pair."""
    draw = random.Random(SEED * 7919 + 1)
    latency = {side: draw.choice((10, 60, 200)) for side in SIDES}
    grants = {side: {"req": draw.randint(1, 8), "rsp": draw.randint(1, 8), "dat": draw.randint(1, 6),
                     "mgt": draw.randint(1, 4)} for side in SIDES}

    def knobs(env):
        for side, port in env.switch.ports.items():
            port.grant.update(grants[side])
            port.return_delay = draw.choice((0, 0, 40, 200))
    env, rng = await starve_env(dut, 20, grant={}, knobs=knobs)
    for side in SIDES:
        env.ram[side].latency = latency[side]
    now = env.cycle
    for port in env.switch.ports.values():
        if draw.random() < 0.5:
            port.egress_hold = hold_pattern(draw.randint(2000, 5000), draw.randint(300, 1500), now, now + 12000)
        if draw.random() < 0.3:
            port.wire_hold = hold_pattern(6000, draw.randint(100, 800), now + 1000, now + 12000)
        if draw.random() < 0.3:
            for sender in (ENDPOINT, SWITCH):
                port.link.corrupt_random(sender, 0.01)
    held = draw.choice(SIDES)
    hold_at, hold_for = draw.randint(0, 5000), draw.randint(500, 3000)
    env.log.info(f"grants {grants}, return delays {[p.return_delay for p in env.switch.ports.values()]}, "
                 f"latencies {latency}, {held}'s m_axi held {hold_for} cycles from {hold_at}")

    async def hold_memory():
        await env.cycles(hold_at)
        env.ram[held].ready_gap = 1.0
        await env.cycles(hold_for)
        env.ram[held].ready_gap = env.gap[held]
    holder = cocotb.start_soon(hold_memory())

    pairs = [(side, dst) for side in SIDES for dst in SIDES if dst != side]
    words = {pair: mixed_words(env, *pair, rng) for pair in pairs}
    orders = {dst: follow_arrivals(env, dst) for dst in SIDES}
    pools = {side: IdPool(env, range(0x40, 0x44)) for side in SIDES}
    workers = [cocotb.start_soon(mixed_source(env, side, dst, random.Random(rng.getrandbits(32)), orders[dst],
                                              pools[side], words[side, dst], 30)) for side, dst in pairs]
    for worker in workers:
        await worker
    await holder
    for port in env.switch.ports.values():
        for sender in (ENDPOINT, SWITCH):
            port.link.corrupt_random(sender, 0)
    for side in SIDES:
        if await env.csr_read(side, R_CNT["LINK_RESET"]):
            env.error(f"{side}: link reset")
    report_starvation(env)
    await env.finish(balanced=True)
