import os
import random

import cocotb

import gsl_codec as codec
from gsl_atomicmodel import ATOP_COMPARE, ATOP_LOAD, ATOP_STORE, ArrivalOrder, key_from_axi
from gsl_env import R_CNT, R_ERR_UNCOR_STATUS, R_RESET_QUAR, R_RESP_LIFETIME, R_TAG_TIMEOUT
from gsl_model import ST_OKAY
from switch_env import SIDES, SwitchEnv
from switch_model import ENDPOINT, SWITCH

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
