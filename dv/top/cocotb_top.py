import os
import random

import cocotb
from cocotb.triggers import Event, ReadOnly, RisingEdge

import gsl_cases
import gsl_codec as codec
from gsl_env import (
    AGENT, CTRL_LINK_EN, CTRL_LINK_RESET, CTRL_ROOT, CTRL_RSTPREP, ERRC_BAD_FLIT, ERRC_LATE_RSP,
    ERRC_MGT_POISON, ERRC_PEER_RESET, ERRC_REPLAY, ERRC_TIMEOUT, MAP, R_BUILD, R_CNT,
    R_CTRL, R_ERR_COR_STATUS, R_ERR_UNCOR_STATUS, R_FIRST_ERR, R_ID, R_PEER_CAP0_HI,
    R_PEER_CAP0_LO, R_PEER_CAP1_HI, R_PEER_CAP1_LO, R_QUAR_THRESH, R_RESET_QUAR, R_RESP_LIFETIME, R_STATUS, R_TAG_TIMEOUT,
    R_WIN_BASE_HI, R_WIN_BASE_LO, R_WIN_CTRL, R_WIN_INDEX, R_WIN_LIMIT_HI, R_WIN_LIMIT_LO, Env, clog2,
    R_ATOM_PEAK, R_ATOM_STATUS, R_CNT_ATOM,
)
from gsl_linkmodel import PEER
from gsl_model import (
    BURST_FIXED, BURST_INCR, BURST_WRAP, LINK_ACTIVE, LINK_DOWN, LINK_RSTPREP, ST_DECERR, ST_OKAY,
    ST_SLVERR,
)
from gsl_atomicmodel import ATOP_COMPARE, ATOP_LOAD, ATOP_STORE, ATOP_SWAP, ArrivalOrder, every_atomic
from gsl_traffic import Traffic

LAYOUT = int(os.environ.get("GSL_LAYOUT", "1"))
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", os.environ.get("RANDOM_SEED", "1")))

# a flit that starts this long after the previous one can only be a keep-alive
KEEP_ALIVE_GAP = 250

RESET_VALUES = {
    0x040: 0x00100000, 0x044: 64, 0x048: 2048, 0x04C: 4, 0x050: 1024, 0x054: 0x00002008,
    0x058: 1024, 0x05C: 2048, 0x060: 2, 0x064: 0x80000000, 0x068: 0x0000006E, 0x06C: 1024,
}


async def setup(dut, **kwargs):
    env = Env(dut, seed=gsl_cases.seed(), layout=LAYOUT, **kwargs)
    await env.start()
    return env


def full_row(rng):
    return [(rng.getrandbits(1024), (1 << 128) - 1) for _ in range(2)]


async def expect_counter(env, side, name, low, high=None):
    value = await env.csr_read(side, R_CNT[name])
    high = low if high is None else high
    if not low <= value <= high:
        env.error(f"{side}: CNT_{name} is {value}, expected {low}..{high}")
    return value


async def expect_bit(env, side, addr, bit, value, what):
    word = await env.csr_read(side, addr)
    if (word >> bit & 1) != value:
        env.error(f"{side}: {what} bit {bit} of {addr:#x} is {word >> bit & 1}, expected {value}")


# BRING-UP AND REGISTERS

@cocotb.test()
async def bring_up(dut):
    env = await setup(dut)
    for side in ("a", "b"):
        ident = await env.csr_read(side, R_ID)
        if ident != 0x47534C01:
            env.error(f"{side}: ID {ident:#x}")
        build = await env.csr_read(side, R_BUILD)
        want = (0 | clog2(env.tags) << 4 | clog2(env.replay_depth) << 8 | clog2(env.ingress) << 12
                | (16 if LAYOUT else 64) << 16)
        if build != want:
            env.error(f"{side}: BUILD {build:#x}, expected {want:#x}")
        for addr, value in RESET_VALUES.items():
            got = await env.csr_read(side, addr)
            if got != value:
                env.error(f"{side}: register {addr:#x} resets to {got:#x}, expected {value:#x}")
        status = await env.csr_read(side, R_STATUS)
        if status & 7 != LINK_DOWN:
            env.error(f"{side}: link state {status & 7} before LINK_EN")
    # an address with no register
    apb = env.apb["a"]
    try:
        await apb.read(0x300, error_expected=True)
    except Exception as exc:
        env.error(f"APB read of an unmapped address: {exc}")
    await env.bring_up()
    check_bring_up_wire(env)
    env.log.info(f"figure link hold: first init flit {env.lat['hold']} cycles after LINK_HOLD ran out")
    for side in ("a", "b"):
        cor = await env.csr_read(side, R_ERR_COR_STATUS)
        uncor = await env.csr_read(side, 0x088)
        resets = await env.csr_read(side, R_CNT["LINK_RESET"])
        first = await env.csr_read(side, 0x090)
        if cor or uncor or resets:
            env.error(f"{side}: bring-up left correctable {cor:#x}, uncorrectable {uncor:#x}, "
                      f"{resets} link resets, FIRST_ERR {first:#x}")
    # stored window entries read back; an index beyond the table is refused
    for index in (0, 7):
        window = env.model.windows["a"][index]
        await env.csr_write("a", R_WIN_INDEX, index)
        got = [await env.csr_read("a", addr) for addr in (R_WIN_BASE_LO, R_WIN_BASE_HI, R_WIN_LIMIT_LO,
                                                            R_WIN_LIMIT_HI, R_WIN_CTRL)]
        want = [window.base & 0xFFFFFF00, window.base >> 32 & 0x3FFFFF, window.limit & 0xFFFFFF00,
                window.limit >> 32 & 0x3FFFFF, window.ctrl]
        if got != want:
            env.error(f"a: window {index} reads back {[hex(v) for v in got]}, expected {[hex(v) for v in want]}")
    await env.csr_write("a", R_WIN_BASE_LO, 0x12345600)
    await env.csr_write("a", R_WIN_INDEX, 0)
    if await env.csr_read("a", R_WIN_BASE_LO) != 0:
        env.error("a: WIN_BASE_LO returns the staging register, not the stored entry")
    await env.csr_write("a", R_WIN_INDEX, 16 if LAYOUT else 64)
    try:
        await env.apb["a"].write(R_WIN_CTRL, (0x1F).to_bytes(4, "little"), error_expected=True)
    except Exception as exc:
        env.error(f"a: WIN_CTRL write with WIN_INDEX beyond the table: {exc}")
    rng = random.Random(1)
    for side in ("a", "b"):
        env.req[side].write(env.remote(side, 0x1000), full_row(rng), awid=1)
        env.req[side].read(env.remote(side, 0x1000), length=1, arid=2)
    await env.finish()


def check_bring_up_wire(env):
    credits = {"req": env.ingress, "rsp": env.ingress, "dat": env.ingress, "mgt": 4, "snp": 0}
    for side in ("a", "b"):
        protocol = [r for r in env.link.tx_log[side] if r.flit.ftype == codec.FT_PROT]
        if not protocol:
            env.error(f"{side}: no protocol flit sent")
            continue
        first = protocol[0]
        if first.flit.seq != 0 or not first.messages or first.messages[0].op != codec.OP_GRANT:
            env.error(f"{side}: first protocol flit (seq {first.flit.seq}) does not start with GRANT")
            continue
        grant = first.messages[0]
        root = side == "a"
        if grant["root"] != int(root) or grant["agent"] != (AGENT["b"] if root else 0):
            env.error(f"{side}: GRANT root {grant['root']} agent {grant['agent']:#x}")
        for name, value in credits.items():
            if grant[name] != value:
                env.error(f"{side}: GRANT grants {grant[name]} {name} credits, expected {value}")
        inits = [r for r in env.link.tx_log[side] if r.flit.ftype == codec.FT_INIT]
        if not inits or codec.unpack_init_unit(inits[0].flit.units[0])["root"] != int(root):
            env.error(f"{side}: init flits missing or with the wrong root bit")
        if inits and first.cycle < inits[-1].cycle:
            env.log.info(f"{side}: init flits at {[r.cycle for r in inits][-12:]}, first protocol flit at "
                         f"{first.cycle}, peer init flits at "
                         f"{[r.cycle for r in env.link.tx_log[PEER[side]] if r.flit.ftype == codec.FT_INIT][-12:]}")
            env.error(f"{side}: protocol flit before the last init flit")
        # the root grants only once the endpoint is past INIT
        if root:
            heard = [r for r in env.link.rx_log[side] if r.good and r.flit.ftype != codec.FT_INIT]
            if not heard or first.cycle <= heard[0].cycle:
                env.error(f"{side}: root GRANT at cycle {first.cycle} before any idle or protocol flit "
                          f"from the endpoint")
        caps = [m for r in protocol for m in r.messages if m.op == codec.OP_MGT]
        requests = [m["index"] for m in caps if m["mtype"] == codec.MT_CAP_REQ]
        if requests[:2] != [0, 1]:
            env.error(f"{side}: capability requests for indexes {requests}")
        answers = [m for m in caps if m["mtype"] == codec.MT_CAP_RSP]
        if len(answers) < 2 or answers[1]["last"] != 1 or answers[0]["last"] != 0:
            env.error(f"{side}: capability responses {answers}")


def cap_vectors(env, side, lifetime):
    vec0 = 1 | 0 << 8 | clog2(env.tags) << 9 | clog2(env.replay_depth) << 13 | AGENT[side] << 17
    vec1 = lifetime << 16
    return vec0, vec1


@cocotb.test()
async def peer_cap(dut):
    env = await setup(dut)
    await env.csr_write("b", R_RESP_LIFETIME, 700)
    await env.bring_up()
    for side in ("a", "b"):
        peer = PEER[side]
        vec0, vec1 = cap_vectors(env, peer, 700 if peer == "b" else 1024)
        got0 = await env.csr_read(side, R_PEER_CAP0_LO) | await env.csr_read(side, R_PEER_CAP0_HI) << 32
        got1 = await env.csr_read(side, R_PEER_CAP1_LO) | await env.csr_read(side, R_PEER_CAP1_HI) << 32
        if got0 != vec0:
            env.error(f"{side}: PEER_CAP0 {got0:#x}, expected {vec0:#x}")
        if got1 & ~3 != vec1:
            env.error(f"{side}: PEER_CAP1 {got1:#x}, expected {vec1:#x} in bits other than 1:0")
    # the wire form of the vectors
    for side in ("a", "b"):
        for record in env.link.tx_log[side]:
            for message in record.messages:
                if message.op == codec.OP_MGT and message["mtype"] == codec.MT_CAP_RSP:
                    if message["index"] == 0 and message["payload"] != [cap_vectors(env, side, 0)[0]]:
                        env.error(f"{side}: CAP_RSP 0 carries {message['payload']}")
    await env.finish()


@cocotb.test()
async def peer_cap_features(dut):
    env = await setup(dut)
    await env.bring_up()
    for side in ("a", "b"):
        got1 = await env.csr_read(side, R_PEER_CAP1_LO)
        if got1 & 7 != 3:
            env.error(f"{side}: PEER_CAP1 bits 2:0 are {got1 & 7:#b}, expected atomics and time sync "
                      f"supported and no snoop channel")
    await env.finish()


# TRAFFIC

@cocotb.test()
async def directed(dut):
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(7)
    for side in ("a", "b"):
        req = env.req[side]

        def at(raddr):
            return env.remote(side, raddr)
        base = 0x2000
        req.write(at(base), full_row(rng), awid=1)
        req.write(at(base + 0x140), [(rng.getrandbits(1024), (1 << 128) - 1) for _ in range(16)], awid=1)
        req.write(at(base + 0x903), [(rng.getrandbits(1024), ((1 << 128) - 1) & ~7) for _ in range(5)],
                  awid=2)
        req.write(at(base + 0xA40), [(rng.getrandbits(1024), 0xFFFFFFFFFFFFFFFF << 64) for _ in range(4)],
                  awid=3, burst=BURST_WRAP, size=6)
        req.write(at(base + 0xC80), [(rng.getrandbits(1024), (1 << 128) - 1) for _ in range(16)],
                  awid=3, burst=BURST_WRAP)
        req.write(at(base + 0xE06), [(rng.getrandbits(1024), 0xF << ((6 + 4 * k) % 128 & ~3))
                                     for k in range(8)], awid=4, size=2)
        req.write(at(base + 0xF11), [(rng.getrandbits(1024), 1 << 0x11)], awid=4, size=0)
        req.write(at(base + 0x1200), [(rng.getrandbits(1024), rng.getrandbits(128)) for _ in range(2)], awid=5)
        req.write(at(base + 0x1400), [(rng.getrandbits(1024), 0) for _ in range(2)], awid=5)
        req.write(at(base + 0x1600), full_row(rng), awid=6, lock=1)
        req.write(at(base + 0x1800), full_row(rng), awid=6, burst=BURST_FIXED)
        req.write(at(base + 0x1A00), full_row(rng), awid=7, user=1)
        req.write(at(MAP["ro"][0] + 0x100), full_row(rng), awid=7)
        req.write(at(MAP["wo"][0] + 0x100), full_row(rng), awid=7)
        req.write(at(MAP["hole"][0] + 0x100), full_row(rng), awid=7)
        req.write(at(MAP["shadow"][0] + 0x100), full_row(rng), awid=7)
        req.write(at(MAP["under"][0] + 0x100), full_row(rng), awid=7)
        req.write(at(MAP["high"][0] + 0x300), full_row(rng), awid=8)
        req.write(at(MAP["rw"][0] + 0x7E00), [(rng.getrandbits(1024), (1 << 128) - 1) for _ in range(4)],
                  awid=8)
        await env.drain()
        req.read(at(base), length=1, arid=1)
        req.read(at(base + 0x140), length=15, arid=1)
        req.read(at(base + 0x903), length=4, arid=2)
        req.read(at(base + 0xA40), length=3, arid=3, burst=BURST_WRAP, size=6)
        req.read(at(base + 0xC80), length=15, arid=3, burst=BURST_WRAP)
        req.read(at(base + 0xE06), length=7, arid=4, size=2)
        req.read(at(base + 0xF11), length=0, arid=4, size=0)
        req.read(at(base + 0x1200), length=1, arid=5)
        req.read(at(base + 0x1400), length=1, arid=5)
        req.read(at(base + 0x1600), length=1, arid=6, lock=1)
        req.read(at(base + 0x1800), length=1, arid=6, burst=BURST_FIXED)
        req.read(at(base + 0x1A00), length=1, arid=7, user=1)
        req.read(at(MAP["ro"][0] + 0x100), length=1, arid=7)
        req.read(at(MAP["wo"][0] + 0x100), length=1, arid=7)
        req.read(at(MAP["none"][0] + 0x100), length=1, arid=7)
        req.read(at(MAP["hole"][0] + 0x100), length=1, arid=7)
        req.read(at(MAP["shadow"][0] + 0x100), length=1, arid=7)
        req.read(at(MAP["high"][0] + 0x300), length=1, arid=8)
        req.read(at(base + 0x3000), length=255, arid=9, size=4)
        await env.drain()
    statuses = [t.status for t in env.completed["a"]]
    for wanted in (ST_OKAY, ST_SLVERR, ST_DECERR):
        if wanted not in statuses:
            env.error(f"no burst completed with status {wanted}")
    await env.finish()


async def traffic_both(env, count, backpressure, **kwargs):
    tasks = []
    for side in ("a", "b"):
        rng = random.Random(env.rng.getrandbits(32))
        if backpressure:
            env.req[side].backpressure(rng, valid_gap=0.2, ready_gap=0.3)
            env.memory_backpressure(side, rng, 0.3)
        traffic = Traffic(env, side, rng, **kwargs)
        tasks.append(cocotb.start_soon(traffic.run(count)))
    for task in tasks:
        await task


@cocotb.test()
async def random_traffic(dut):
    env = await setup(dut)
    await env.bring_up()
    await traffic_both(env, 250, backpressure=True)
    await env.finish()


@cocotb.test()
async def latency_figures(dut):
    env = await setup(dut)
    await env.bring_up()
    tasks = []
    for side in ("a", "b"):
        rng = random.Random(env.rng.getrandbits(32))
        tasks.append(cocotb.start_soon(Traffic(env, side, rng, full_rows=True).run(150, outstanding=24)))
    for side in ("a", "b"):
        rng = random.Random(env.rng.getrandbits(32))
        tasks.append(cocotb.start_soon(Traffic(env, side, rng).run(100)))
    for task in tasks:
        await task
    await env.finish()
    if len(env.lat["write"]) < 100 or len(env.lat["issue"]) < 100:
        raise AssertionError(f"too few exact measurements: {len(env.lat['write'])} write, "
                             f"{len(env.lat['issue'])} issue")


@cocotb.test()
async def local_errors(dut):
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(5)
    req = env.req["a"]

    def at(raddr):
        return env.remote("a", raddr)
    req.write(at(0x4000), full_row(rng), awid=1, burst=3)
    req.read(at(0x4000), length=1, arid=1, burst=3)
    req.read(at(0x4000), length=1, arid=1, burst=BURST_FIXED)
    one = [(rng.getrandbits(1024), 0xFF)]
    req.write(at(0x4000), one, awid=2, size=1, atop=0b100000)
    req.write(at(0x4000), one, awid=2, size=5, atop=0b010000)
    req.write(at(0x4004), one, awid=2, size=3, atop=0b110000)
    req.write(at(0x4000), [(0, 0xFF), (0, 0xFF)], awid=2, size=3, atop=0b100001)
    # multi-beat atomics are refused with the R beat count of their inbound data
    req.write(at(0x4000), [(0, 0xFF), (0, 0xFF)], awid=4, size=3, atop=0b110001)
    req.write(at(0x4000), [(0, 0xF)] * 4, awid=4, size=2, atop=0b110000)
    req.write(at(0x4000), [(0, 0xF)] * 4, awid=5, size=2, atop=0b110001)
    req.write(at(0x4000), [(0, 0xFF)] * 3, awid=5, size=3, atop=0b010000)
    req.write(at(0x4000), one, awid=3, size=3, atop=0b100010, burst=BURST_WRAP)
    req.write(at(0x4000), one, awid=3, size=2, atop=0b110001)
    req.write(at(0x4000), one, awid=3, size=3, atop=0b110010)
    req.write(at(0x4000), one, awid=3, size=3, atop=0b111000)
    req.write(at(0x4000), one, awid=3, size=3, atop=0b000001)
    await env.drain()
    for txn in env.completed["a"]:
        env.log.info(f"local case {txn.kind} {txn.addr:#x} id {txn.axid} atop {txn.atop:#08b} "
                     f"size {txn.size} status {txn.status} cycle {txn.cycle}")
        if txn.status != ST_SLVERR:
            env.error(f"local error case {txn.addr:#x} atop {txn.atop:#x} completed with {txn.status}")
    refused = await env.csr_read("b", R_CNT["REFUSED"])
    if refused:
        env.error(f"b: CNT_REFUSED is {refused} though every case should complete at the requester")
    await env.finish()


EDGES = {4: (0, 1, 0x7FFFFFFF, 0x80000000, 0xFFFFFFFF, 0x0000FFFF),
         8: (0, 1, 0x7FFFFFFFFFFFFFFF, 0x8000000000000000, 0xFFFFFFFFFFFFFFFF, 0x00000000FFFFFFFF)}


def pick_value(rng, nbytes):
    if rng.random() < 0.5:
        return rng.choice(EDGES[nbytes])
    return rng.getrandbits(8 * nbytes)


def atomic_beat(rng, addr, atop, size, value, swap=0):
    """W beat of an atomic: outbound data in the lanes of its AWSIZE block, other lanes random."""
    nbytes = 1 << size
    block = (addr & ~(nbytes - 1)) % 128
    if atop == ATOP_COMPARE:
        half = nbytes // 2
        at_low = addr % nbytes == 0
        outbound = (value | swap << (8 * half)) if at_low else (swap | value << (8 * half))
    else:
        outbound = value
    mask = (1 << (8 * nbytes)) - 1
    data = rng.getrandbits(1024) & ~(mask << (8 * block)) | outbound << (8 * block)
    strobe = ((1 << nbytes) - 1) << block
    return data, strobe


class AtomicIds:
    """AXI IDs for atomics. An atomic's ID must not be in use by any other transaction in flight."""

    def __init__(self, env, side, first, count):
        self.env = env
        self.side = side
        self.free = list(range(first, first + count))

    async def take(self):
        while not self.free:
            await self.env.cycles(2, self.side)
        axid = self.free.pop(0)
        return axid, IdRelease(self, axid)


class IdRelease:
    def __init__(self, pool, axid):
        self.pool = pool
        self.axid = axid
        self.open = True

    def release(self):
        if self.open:
            self.open = False
            self.pool.free.append(self.axid)


def start_serial(env):
    """Expected memory and atomic results follow arrival order at each completer from here on."""
    env.serial = {side: ArrivalOrder(env.model, side) for side in ("a", "b")}


async def atomic_env(dut, seed=None, **kwargs):
    env = Env(dut, seed=gsl_cases.seed() if seed is None else seed, layout=LAYOUT, exclusive=True, watchdog=80000,
              **kwargs)
    await env.start()
    await env.bring_up()
    return env


async def wait_outstanding(env, side, limit):
    while env.outstanding[side] >= limit or not env.req[side].idle() and env.req[side].aw.count() > 4:
        await env.cycles(2, side)


@cocotb.test()
async def atomics(dut):
    env = await atomic_env(dut)
    rng = random.Random(env.rng.getrandbits(32))
    base = 0x6000
    cases = []
    for atop, size in every_atomic():
        alignments = [0]
        if atop == ATOP_COMPARE:
            alignments = [0, (1 << size) // 2]
        for align in alignments:
            for match in ((True, False) if atop == ATOP_COMPARE else (None,)):
                cases.append((atop, size, align, match))
    slots = {}
    for side in ("a", "b"):
        peer = PEER[side]
        slots[side] = []
        for index, (atop, size, align, match) in enumerate(cases):
            # one 16-byte slot per case, spread over both beat halves of the rows
            raddr = base + index * 16 + align
            operand = (1 << size) // 2 if atop == ATOP_COMPARE else 1 << size
            old = pick_value(rng, operand)
            env.mem[peer].mem.write(raddr, old.to_bytes(operand, "little"))
            env.model.memory[peer].write(raddr, old.to_bytes(operand, "little"))
            value = old if match else pick_value(rng, operand)
            if match is False and value == old:
                value ^= 1
            swap = pick_value(rng, operand) if atop == ATOP_COMPARE else 0
            slots[side].append((raddr, atop, size, value, swap))
        env.touched_rows[peer].update(range(base >> 8, (base + len(cases) * 16 + 255) >> 8))
        env.req[side].backpressure(random.Random(rng.getrandbits(32)), 0.2, 0.2)
        env.slave[peer].fail_rate = 0.3
        env.slave[peer].set_backpressure(0.15, 0.15)
    start_serial(env)

    async def issue(side, seed):
        local_rng = random.Random(seed)
        ids = AtomicIds(env, side, 0x40, 12)
        for raddr, atop, size, value, swap in slots[side]:
            axid, info = await ids.take()
            env.req[side].write(env.remote(side, raddr), [atomic_beat(local_rng, raddr, atop, size, value, swap)],
                                awid=axid, size=size, atop=atop, info=info)
    tasks = [cocotb.start_soon(issue(side, rng.getrandbits(32))) for side in ("a", "b")]
    for task in tasks:
        await task
    await env.drain(limit=20000)
    for side in ("a", "b"):
        peer = PEER[side]
        env.log.info(f"{side}: {len(slots[side])} atomics, memory at {peer}: {env.slave[peer].counts}")
        if env.slave[peer].counts["ex_forced"] == 0:
            env.error(f"{peer}: no exclusive write was failed on purpose")
    await atomic_errors(env, rng)

    # the completer's atomic registers
    for side in ("a", "b"):
        executed = sum(1 for txn in env.completed[PEER[side]]
                       if txn.atop and txn.status == ST_OKAY and txn.expect is not None and txn.expect.remote)
        done = await env.csr_read(side, R_CNT_ATOM["DONE"])
        errors = await env.csr_read(side, R_CNT_ATOM["ERR"])
        status = await env.csr_read(side, R_ATOM_STATUS)
        peak = await env.csr_read(side, R_ATOM_PEAK)
        if done != executed or errors != 2:
            env.error(f"{side}: CNT_ATOM_DONE {done}, CNT_ATOM_ERR {errors}, expected {executed} and 2")
        if status != (8 if LAYOUT else 32) << 16 or not 1 <= peak <= (8 if LAYOUT else 32):
            env.error(f"{side}: ATOM_STATUS {status:#x}, ATOM_PEAK {peak}")
        await env.csr_write(side, R_ATOM_PEAK, 0)
    await env.cycles(400)
    await env.finish(drain=False)
    if env.checks["atomic_old"] == 0:
        raise AssertionError("no atomic returned a value")


async def atomic_errors(env, rng):
    """Window miss, missing A permission, memory error, and requests refused at the requester."""
    for side in ("a", "b"):
        peer = PEER[side]
        error_row = (MAP["rw"][0] + 0x8000) >> 8
        env.model.error_rows[peer].add(error_row)
        env.slave[peer].error_rows.add(error_row)
        remote = [
            (MAP["hole"][0] + 0x40, ATOP_LOAD | 0, 3),
            (MAP["ro"][0] + 0x48, ATOP_SWAP, 2),
            (MAP["wo"][0] + 0x50, ATOP_STORE | 3, 3),
            (MAP["none"][0] + 0x58, ATOP_COMPARE, 4),
            (MAP["noncoh"][0] + 0x60, ATOP_LOAD | 6, 2),
            ((error_row << 8) + 0x88, ATOP_LOAD | 4, 3),
            ((error_row << 8) + 0x90, ATOP_STORE | 0, 2),
        ]
        local = [
            (0x7000, ATOP_LOAD | 0, 1, 0, BURST_INCR),      # 16-bit
            (0x7010, ATOP_STORE | 1, 4, 0, BURST_INCR),     # 128-bit store
            (0x7020, ATOP_SWAP, 4, 0, BURST_INCR),
            (0x7030, ATOP_COMPARE, 2, 0, BURST_INCR),       # 4 bytes outbound
            (0x7040, ATOP_COMPARE, 5, 0, BURST_INCR),
            (0x7044, ATOP_LOAD | 2, 3, 0, BURST_INCR),      # unaligned
            (0x7054, ATOP_COMPARE, 4, 0, BURST_INCR),       # not aligned to 8
            (0x7060, ATOP_LOAD | 3, 3, 0, BURST_WRAP),
            (0x7070, ATOP_STORE | 5, 2, 0, BURST_FIXED),
            (0x7080, ATOP_LOAD | 7, 3, 3, BURST_INCR),      # AWLEN 3
            (0x7090, ATOP_COMPARE, 4, 2, BURST_INCR),
            (0x70A0, ATOP_SWAP, 3, 1, BURST_INCR),
            (0x70B0, ATOP_STORE | 2, 2, 2, BURST_INCR),
            (0x70C0, 0b110010, 3, 0, BURST_INCR),           # reserved codes
            (0x70D0, 0b111111, 3, 1, BURST_INCR),
        ]
        for index, (raddr, atop, size) in enumerate(remote):
            value = rng.getrandbits(64)
            env.req[side].write(env.remote(side, raddr), [atomic_beat(rng, raddr, atop, size, value, value >> 7)],
                                awid=0x20 + index, size=size, atop=atop)
        for index, (raddr, atop, size, length, burst) in enumerate(local):
            beats = [(rng.getrandbits(1024), (1 << 128) - 1) for _ in range(length + 1)]
            env.req[side].write(env.remote(side, raddr), beats, awid=0x30 + index, size=size,
                                atop=atop, burst=burst)
        env.touched_rows[peer].add(error_row)
        await env.drain(limit=20000)
        env.model.error_rows[peer].discard(error_row)
        env.slave[peer].error_rows.discard(error_row)


@cocotb.test()
async def atomic_hazard_full(dut):
    """Three times as many atomics to distinct rows as hazard entries, against a slow memory."""
    env = await atomic_env(dut, mem_latency=150)
    rng = random.Random(env.rng.getrandbits(32))
    entries = 8 if LAYOUT else 32
    active = set()
    seen = {"peak": 0, "beyond": 0}

    def watch(cycle, what, addr, axid, lock, resp, data):
        if not axid >> 10:
            return
        if axid & 0x3FF >= entries:
            seen["beyond"] += 1
        if what == "ar":
            active.add(axid)
            seen["peak"] = max(seen["peak"], len(active))
        elif what == "write" and resp != 0:
            active.discard(axid)
    env.slave["b"].listeners.append(watch)
    env.slave["b"].fail_rate = 0.2
    env.touched_rows["b"].update(range(0x9000 >> 8, (0x9000 >> 8) + 3 * entries))
    start_serial(env)
    for index in range(3 * entries):
        raddr = 0x9000 + index * 0x100 + 8 * rng.randrange(32)
        atop = (ATOP_LOAD if index % 3 else ATOP_STORE) | rng.randrange(8)
        env.req["a"].write(env.remote("a", raddr), [atomic_beat(rng, raddr, atop, 3, rng.getrandbits(64))],
                           awid=0x40 + index, size=3, atop=atop)
    await env.drain(limit=40000)
    env.log.info(f"atomics in flight on b's m_axi at most {seen['peak']} of {entries} hazard entries, "
                 f"memory {env.slave['b'].counts}")
    if seen["peak"] != entries:
        env.error(f"at most {seen['peak']} atomics ran at once on m_axi, the hazard table has {entries}")
    if seen["beyond"]:
        env.error(f"{seen['beyond']} m_axi atomic accesses with an ID beyond the hazard table")
    await env.cycles(400)
    await env.finish(drain=False)


HOT_BASE = 0x7800


@cocotb.test()
async def atomics_mixed(dut):
    """Random atomics, reads and writes over a few shared rows, with backpressure and failed exclusives."""
    env = await atomic_env(dut)
    rng = random.Random(env.rng.getrandbits(32))
    hot_rows = [(HOT_BASE >> 8) + i for i in range(6)]
    cold_base = 0x9000
    legal = every_atomic()
    start_serial(env)
    for side in ("a", "b"):
        peer = PEER[side]
        env.req[side].backpressure(random.Random(rng.getrandbits(32)), 0.15, 0.2)
        env.slave[peer].fail_rate = 0.2
        env.slave[peer].set_backpressure(0.1, 0.1)
        env.touched_rows[peer].update(hot_rows)
        env.touched_rows[peer].update(range(cold_base >> 8, (cold_base >> 8) + 64))

    async def stream(side, count, seed):
        local_rng = random.Random(seed)
        requester = env.req[side]
        ids = AtomicIds(env, side, 0x40, 10)
        cold = 0
        for _ in range(count):
            await wait_outstanding(env, side, 16)
            roll = local_rng.random()
            hot = local_rng.random() < 0.8
            row = local_rng.choice(hot_rows) if hot else (cold_base >> 8) + cold % 64
            axid = local_rng.randrange(6)
            if roll < 0.45:
                atop, size = local_rng.choice(legal)
                nbytes = 1 << size
                operand = nbytes // 2 if atop == ATOP_COMPARE else nbytes
                # a few words per row, so atomics meet on one address
                raddr = (row << 8) + local_rng.choice((0, 8, 16, 128, 136)) // operand * operand
                if atop == ATOP_COMPARE and local_rng.random() < 0.5:
                    raddr = (row << 8) + local_rng.choice((0, 16, 128)) + operand
                value = local_rng.getrandbits(8 * operand)
                if atop == ATOP_COMPARE and local_rng.random() < 0.5:
                    # guess the current value from arrivals so far, so some compares succeed
                    value = int.from_bytes(env.serial[peer].memory.read(raddr, operand), "little")
                swap = local_rng.getrandbits(8 * operand)
                axid, info = await ids.take()
                requester.write(env.remote(side, raddr), [atomic_beat(local_rng, raddr, atop, size, value, swap)],
                                awid=axid, size=size, atop=atop, info=info)
            elif roll < 0.7:
                if local_rng.random() < 0.5:
                    requester.read(env.remote(side, row << 8), length=1, arid=axid, size=7)
                else:
                    offset = local_rng.randrange(32) * 8
                    requester.read(env.remote(side, (row << 8) + offset), length=0, arid=axid, size=3)
            else:
                if local_rng.random() < 0.5:
                    beats = [(local_rng.getrandbits(1024), (1 << 128) - 1) for _ in range(2)]
                    requester.write(env.remote(side, row << 8), beats, awid=axid, size=7)
                else:
                    offset = local_rng.randrange(32) * 8
                    lane = (offset % 128)
                    beat = (local_rng.getrandbits(1024), 0xFF << lane)
                    requester.write(env.remote(side, (row << 8) + offset), [beat], awid=axid, size=3)
            if not hot:
                cold += 1
            if local_rng.random() < 0.1:
                await env.cycles(local_rng.randrange(40), side)

    tasks = [cocotb.start_soon(stream(side, 250, rng.getrandbits(32))) for side in ("a", "b")]
    for task in tasks:
        await task
    await env.drain(limit=20000)
    for side in ("a", "b"):
        peer = PEER[side]
        env.log.info(f"memory at {peer}: {env.slave[peer].counts}")
        if env.slave[peer].counts["ex_forced"] == 0:
            env.error(f"{peer}: no exclusive write was failed on purpose")
    await env.cycles(400)
    await env.finish(drain=False)
    for name in ("atomic_old", "serial_read"):
        if env.checks[name] == 0:
            raise AssertionError(f"no {name} check ran")


# LINK LAYER

@cocotb.test()
async def replay_under_load(dut):
    env = await setup(dut)
    await env.bring_up()
    for side in ("a", "b"):
        env.link.corrupt_random(side, 0.01)
        env.link.err_when(side, lambda record: random.Random(record.cycle).random() < 0.003)
        env.link.drop_when(side, lambda record: random.Random(record.cycle + 7).random() < 0.003
                           and record.flit.ftype != codec.FT_INIT)
    tasks = []
    for side in ("a", "b"):
        rng = random.Random(env.rng.getrandbits(32))
        tasks.append(cocotb.start_soon(Traffic(env, side, rng, full_rows=True).run(300, outstanding=24)))
        tasks.append(cocotb.start_soon(Traffic(env, side, random.Random(rng.getrandbits(32))).run(100)))
    for task in tasks:
        await task
    await env.drain()
    for side in ("a", "b"):
        env.link.corrupt_random(side, 0)
        env.link.err_when(side, None)
        env.link.drop_when(side, None)
    await env.finish()
    if not env.lat["replay"]:
        raise AssertionError("no replay was measured")
    for side in ("a", "b"):
        resets = await env.csr_read(side, R_CNT["LINK_RESET"])
        if resets:
            raise AssertionError(f"{side}: {resets} link resets under corruption")


@cocotb.test()
async def crc_on_credit_unit(dut):
    env = await setup(dut)
    await env.bring_up()
    hits = {"a": [], "b": []}

    def pick(side):
        def select(record):
            flit = record.flit
            if len(hits[side]) >= 3 or not flit.cu or flit.replayed:
                return False
            if flit.ftype == codec.FT_PROT and flit.seq >= 16 or flit.ftype == codec.FT_IDLE and side == "b":
                hits[side].append((record.cycle, flit.ftype, flit.seq))
                return True
            return False
        return select
    for side in ("a", "b"):
        env.link.corrupt_when(side, pick(side))
    await traffic_both(env, 120, backpressure=False)
    await env.drain()
    await env.finish()
    for side in ("a", "b"):
        if not hits[side]:
            raise AssertionError(f"{side}: no flit with a credit unit was corrupted")
        peer = PEER[side]
        await expect_counter(env, peer, "CRC_ERR", len(hits[side]))
        await expect_bit(env, peer, R_ERR_COR_STATUS, ERRC_BAD_FLIT, 1, "BAD_FLIT")
    if not any(ftype == codec.FT_PROT for _, ftype, _ in hits["a"]):
        raise AssertionError("no protocol flit with a credit unit was corrupted")
    await expect_bit(env, "a", R_ERR_COR_STATUS, ERRC_REPLAY, 1, "REPLAY")
    if env.errors:
        raise AssertionError(env.errors[0])


@cocotb.test()
async def seq_wrap_mid_replay(dut):
    env = await setup(dut, watchdog=400000)
    await env.bring_up()
    env.link.keep_log = False
    target = {"done": False}

    def select(record):
        flit = record.flit
        if not target["done"] and flit.ftype == codec.FT_PROT and not flit.replayed and flit.seq == 4092:
            target["done"] = True
            target["cycle"] = record.cycle
            return True
        return False
    env.link.corrupt_when("a", select)
    replayed = set()
    env.link.tx_listeners.append(
        lambda record: replayed.add(record.flit.seq) if record.side == "a" and record.flit.replayed else None)
    rng = random.Random(env.rng.getrandbits(32))
    traffic = Traffic(env, "a", rng, full_rows=True)
    while not target["done"]:
        await traffic.run(200, outstanding=32, write=True)
    await traffic.run(100, outstanding=32, write=True)
    await env.drain()
    await env.finish()
    if not env.lat["replay"]:
        raise AssertionError("no replay measured after the corrupted flit")
    if not {4092, 4095, 0} <= replayed:
        raise AssertionError(f"the replay did not wrap: replayed flits {sorted(replayed)[:12]}")
    env.log.info(f"replayed flits {sorted(replayed, key=lambda q: (q < 2048, q))}")


@cocotb.test()
async def throughput(dut):
    env = await setup(dut, delay=150, watchdog=400000)
    await env.bring_up()
    env.link.keep_log = False
    window = 20000
    corrupt_at = {"count": 0}

    def select(record):
        if record.flit.ftype == codec.FT_PROT and not record.flit.replayed:
            corrupt_at["count"] += 1
            return corrupt_at["count"] == 5000
        return False
    env.link.corrupt_when("a", select)
    rng = random.Random(env.rng.getrandbits(32))
    traffic = Traffic(env, "a", rng, full_rows=True, sequential=True, regions=[("rw", 1)])
    task = cocotb.start_soon(traffic.run(12000, outstanding=400, write=True))
    await env.cycles(1000)
    start_cycle = env.now()
    start_count = env.write_pieces["a"]
    await env.cycles(window)
    writes = env.write_pieces["a"] - start_count
    rate = writes / (window / 2)
    env.log.info(f"figure throughput: {writes} writes in {window} cycles from cycle {start_cycle}, "
                 f"{rate:.3f} of flit bandwidth, replays {len(env.lat['replay'])}")
    task.cancel()
    await env.drain()
    await env.finish()
    if rate < 0.9:
        raise AssertionError(f"sustained write rate {rate:.3f} of flit bandwidth, below 0.90")


@cocotb.test()
async def clock_ppm(dut):
    # a runs 100 ppm slower than b and receives b's read completions at line rate
    env = await setup(dut, periods=(20002, 20000), elastic_depth=2, watchdog=400000, delay=2)
    await env.bring_up()
    env.link.keep_log = False
    rng = random.Random(env.rng.getrandbits(32))
    reads = Traffic(env, "a", rng, full_rows=True, sequential=True, regions=[("rw", 1)])
    writes = Traffic(env, "a", random.Random(rng.getrandbits(32)), full_rows=True, sequential=True,
                     regions=[("wo", 1)])
    back = Traffic(env, "b", random.Random(rng.getrandbits(32)), full_rows=True, sequential=True,
                   regions=[("rw", 1)])
    start = env.now()
    beats = env.link.beats["b"]
    tasks = [cocotb.start_soon(reads.run(100000, outstanding=60, write=False)),
             cocotb.start_soon(writes.run(100000, outstanding=4, write=True)),
             cocotb.start_soon(back.run(100000, outstanding=30, write=True))]
    await env.cycles(20000)
    for task in tasks:
        task.cancel()
    gap = env.link.gap_max["b"]
    load = (env.link.beats["b"] - beats) / (env.now("b") - start)
    env.log.info(f"figure ppm: b's pcs_tx {load:.3f} busy, longest run without an empty flit slot {gap} "
                 f"cycles, elastic max {env.link.dirs['b'].elastic_max}")
    if gap > 8192:
        env.error(f"b: {gap} cycles of pcs_tx without an empty flit slot, over 4,096 flit slots")
    if load < 0.85:
        env.error(f"b: pcs_tx only {load:.3f} busy, too light to test the elastic buffer")
    await env.drain()
    await env.finish()


@cocotb.test()
async def mgt_poison_unknown(dut):
    env = await setup(dut)
    await env.bring_up()
    plan = [("poison", 0x01), ("unknown", 0x7E)]
    done = []

    def mutate(record):
        flit = record.flit
        parser = env.link.tx_parser["a"]
        if "mgt" not in base or not plan or flit.ftype != codec.FT_PROT or flit.replayed or parser.open:
            return None
        if any(m.op == codec.OP_MGT for m in record.messages) or not record.messages:
            return None
        used = parser.last_end
        if used is None or used >= codec.UNITS - 1:
            return None
        kind, mtype = plan.pop(0)
        changed = codec.flit_from_bytes(flit.to_bytes())
        changed.units[used + 1] = codec.encode_mgt(mtype, poisoned=kind == "poison")[0]
        done.append((kind, record.cycle, flit.seq))
        env.log.info(f"injected a {kind} management message in flit {flit.seq} unit {used + 1}, cycle {record.cycle}")
        return changed.reseal()
    base = {}
    env.link.mutate_when("a", mutate)
    # a never took credits for the injected messages, so b's returns of them are kept from it

    def hide_returns(record):
        flit = record.flit
        if not flit.cu or flit.ftype == codec.FT_INIT:
            return None
        counts = codec.unpack_credit_unit(flit.units[0])
        if not done:
            base["mgt"] = counts["mgt"]
            return None
        if "mgt" not in base:
            return None
        base["seen"] = max(base.get("seen", 0), (counts["mgt"] - base["mgt"]) % codec.SEQ_MOD)
        if counts["mgt"] == base["mgt"]:
            return None
        changed = codec.flit_from_bytes(flit.to_bytes())
        counts["mgt"] = base["mgt"]
        changed.units[0] = codec.pack_credit_unit(counts)
        return changed.reseal()
    env.link.mutate_when("b", hide_returns)
    rng = random.Random(2)
    task = cocotb.start_soon(Traffic(env, "a", rng, regions=[("rw", 1)]).run(60, write=False))
    await task
    await env.drain()
    await env.cycles(200)
    if len(done) != 2:
        env.error(f"only {len(done)} management messages injected")
    await expect_counter(env, "b", "MGT_POISON", 1)
    await expect_counter(env, "b", "MGT_UNKNOWN", 1)
    await expect_bit(env, "b", R_ERR_COR_STATUS, ERRC_MGT_POISON, 1, "MGT_POISON")
    if env.pulses["b"]["err_cor"] < 1:
        env.error("b: no err_cor pulse for the poisoned message")
    for side in ("a", "b"):
        status = await env.csr_read(side, R_STATUS)
        env.log.info(f"{side}: STATUS {status:#x}, correctable {await env.csr_read(side, R_ERR_COR_STATUS):#x}, "
                     f"uncorrectable {await env.csr_read(side, 0x088):#x}")
    for record in env.link.tx_log["b"]:
        for message in record.messages:
            if message.op == codec.OP_MGT and done and record.cycle > done[0][1]:
                env.error(f"b: answered a dropped management message with {message}")
    if await env.link_state_of("b") != LINK_ACTIVE:
        env.error("b: link left ACTIVE after the management messages")
    env.log.info(f"b freed {base.get('seen', 0)} management entries for the injected messages")
    if base.get("seen", 0) != 2:
        env.error(f"b: freed {base.get('seen', 0)} MGT entries for the two injected messages")
    await env.finish()


# RESETS AND TIMEOUTS

@cocotb.test()
async def tag_timeout(dut):
    env = await setup(dut)
    await env.bring_up()
    timeout = 3000
    await env.csr_write("a", R_TAG_TIMEOUT, timeout)
    slave = env.slave["b"]
    slave.read_if.r_channel.pause = True
    env.fuzzy["a"] = True
    env.req["a"].read(env.remote("a", 0x8000), length=1, arid=3)
    await env.cycles(200)
    env.fuzzy["a"] = False
    txn = env.r_expect["a"][3][0] if env.r_expect["a"][3] else None
    env.req["a"].write(env.remote("a", 0x8200), full_row(random.Random(1)), awid=4)
    await env.cycles(timeout + env.tags + 200)
    if txn is None or not txn.done or txn.status != ST_SLVERR:
        env.error("a: the read did not time out with SLVERR")
    else:
        # the tag is taken in the cycle of the AR handshake
        waited = txn.r_cycle - txn.cycle
        env.log.info(f"figure timeout: SLVERR R beat {waited} cycles after the AR handshake, "
                     f"TAG_TIMEOUT {timeout}")
        if not timeout + 1 <= waited <= timeout + env.tags + 5 + 16:
            env.error(f"a: timeout answered {waited} cycles after the AR handshake")
    status = await env.csr_read("a", R_STATUS)
    if status >> 16 & 0x3FF != 1:
        env.error(f"a: STATUS.QUARANTINED is {status >> 16 & 0x3FF} while the tag waits")
    await expect_counter(env, "a", "TIMEOUT", 1)
    await expect_bit(env, "a", R_ERR_COR_STATUS, ERRC_TIMEOUT, 1, "TIMEOUT")
    slave.read_if.r_channel.pause = False
    await env.cycles(300)
    await expect_counter(env, "a", "LATE_RSP", 1)
    await expect_bit(env, "a", R_ERR_COR_STATUS, ERRC_LATE_RSP, 1, "LATE_RSP")
    status = await env.csr_read("a", R_STATUS)
    if status >> 16 & 0x3FF:
        env.error(f"a: STATUS.QUARANTINED is {status >> 16 & 0x3FF} after the late response")
    uncor = await env.csr_read("a", 0x088)
    if uncor:
        env.error(f"a: uncorrectable status {uncor:#x} after a late response")
    await traffic_both(env, 30, backpressure=False)
    await env.finish()


async def first_cycle_read(env, side, raddr, arid):
    """Drive AR from the current cycle on; returns the cycle of its handshake."""
    sig = env.ports[side].sig
    sig("s_axi_arid").value = arid
    sig("s_axi_araddr").value = env.remote(side, raddr)
    sig("s_axi_arlen").value = 1
    sig("s_axi_arsize").value = 7
    sig("s_axi_arburst").value = BURST_INCR
    sig("s_axi_arlock").value = 0
    sig("s_axi_aruser").value = 0
    sig("s_axi_arvalid").value = 1
    env.req[side].infos["read"].append(None)
    first = env.now(side) + 1
    while True:
        await ReadOnly()
        taken = int(sig("s_axi_arready").value)
        cycle = env.now(side)
        await RisingEdge(env.ports[side].clk)
        if taken:
            sig("s_axi_arvalid").value = 0
            return cycle, first


async def sources_idle(env, side):
    """Wait until the AW and W sources have handed over every queued beat."""
    requester = env.req[side]
    while not (requester.aw.empty() and requester.w.empty()) or requester.aw.active or requester.w.active:
        await env.cycles(1, side)
    await env.cycles(2, side)


async def drive_aw(env, side, raddr, awid, length=1):
    """Drive one AW from the current cycle on; returns the cycle of its handshake."""
    sig = env.ports[side].sig
    sig("s_axi_awid").value = awid
    sig("s_axi_awaddr").value = env.remote(side, raddr)
    sig("s_axi_awlen").value = length
    sig("s_axi_awsize").value = 7
    sig("s_axi_awburst").value = BURST_INCR
    sig("s_axi_awlock").value = 0
    sig("s_axi_awuser").value = 0
    sig("s_axi_awatop").value = 0
    sig("s_axi_awvalid").value = 1
    env.req[side].infos["write"].append(None)
    while True:
        await ReadOnly()
        taken = int(sig("s_axi_awready").value)
        cycle = env.now(side)
        await RisingEdge(env.ports[side].clk)
        if taken:
            sig("s_axi_awvalid").value = 0
            return cycle


async def drive_w(env, side, beats, first=0, count=None):
    """Drive W beats first.. of a burst of len(beats); returns the handshake cycle of each."""
    sig = env.ports[side].sig
    cycles = []
    last = len(beats) - 1
    for index in range(first, len(beats) if count is None else first + count):
        data, strobe = beats[index]
        sig("s_axi_wdata").value = data
        sig("s_axi_wstrb").value = strobe
        sig("s_axi_wlast").value = int(index == last)
        sig("s_axi_wvalid").value = 1
        while True:
            await ReadOnly()
            taken = int(sig("s_axi_wready").value)
            cycle = env.now(side)
            await RisingEdge(env.ports[side].clk)
            if taken:
                cycles.append(cycle)
                break
    sig("s_axi_wvalid").value = 0
    return cycles


async def first_cycle_write(env, side, raddr, awid, rng):
    """AW and W presented together from the current cycle on; returns the AW handshake cycle."""
    beats = full_row(rng)
    writer = cocotb.start_soon(drive_w(env, side, beats))
    cycle = await drive_aw(env, side, raddr, awid)
    await writer
    return cycle


@cocotb.test()
async def rst_one_side(dut):
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    traffic_a = Traffic(env, "a", random.Random(rng.getrandbits(32)))
    traffic_b = Traffic(env, "b", random.Random(rng.getrandbits(32)))
    task_a = cocotb.start_soon(traffic_a.run(60))
    task_b = cocotb.start_soon(traffic_b.run(30))
    await task_b
    await env.cycles(40)
    # rst of b alone
    env.mark_outstanding_fuzzy("a")
    env.void_requester("b")
    port = env.ports["b"]
    await RisingEdge(port.clk)
    port.rst.value = 1
    env.link_state["b"] = LINK_DOWN
    await env.cycles(6, "b")
    await RisingEdge(port.clk)
    port.rst.value = 0
    writer = cocotb.start_soon(first_cycle_write(env, "b", 0x9200, 6, random.Random(3)))
    cycle, first = await first_cycle_read(env, "b", 0x9000, 5)
    aw_cycle = await writer
    env.log.info(f"figure rst: the read and write offered in the first cycle after rst were taken "
                 f"{cycle - first} and {aw_cycle - first} cycles later")
    raw = env.r_expect["b"][5][-1] if env.r_expect["b"][5] else None
    waw = env.b_expect["b"][6][-1] if env.b_expect["b"][6] else None
    ident = await env.csr_read("b", R_ID)
    if ident != 0x47534C01:
        env.error("b: APB does not answer after rst")
    # software brings b back; a then sees init flits with seen clear
    await env.program_windows("b")
    await env.csr_write("b", R_CTRL, CTRL_LINK_EN)
    await task_a
    await env.drain(limit=20000)
    if raw is None or not raw.done or raw.status != ST_SLVERR:
        env.error("b: the read taken after rst did not complete with SLVERR")
    if waw is None or not waw.done or waw.status != ST_SLVERR:
        env.error("b: the write taken after rst did not complete with SLVERR")
    for side in ("a", "b"):
        await env.wait_active(side)
        env.link_state[side] = LINK_ACTIVE
    env.fuzzy["a"] = False
    env.resync_unknown()
    await expect_bit(env, "a", R_ERR_COR_STATUS, ERRC_PEER_RESET, 1, "PEER_RESET")
    await expect_counter(env, "a", "LINK_RESET", 1)
    await traffic_both(env, 40, backpressure=False)
    await env.finish()


@cocotb.test()
async def link_reset_one_side(dut):
    env = await setup(dut)
    await env.bring_up()
    if env.ports["a"].link_rst is None:
        env.error("a: no link_rst inside gsl_top to time the first access after a link reset")
    rng = random.Random(env.rng.getrandbits(32))
    task_b = cocotb.start_soon(Traffic(env, "b", random.Random(rng.getrandbits(32))).run(40))
    task_a = cocotb.start_soon(Traffic(env, "a", random.Random(rng.getrandbits(32))).run(30))
    await task_a
    await sources_idle(env, "a")
    env.mark_outstanding_fuzzy("a")
    env.mark_outstanding_fuzzy("b")
    watcher = cocotb.start_soon(watch_link_reset(env, "a", write=0xB000))
    for index in range(48):
        env.req["a"].read(env.remote("a", 0xA000 + 0x100 * (index % 16)), length=1, arid=9)
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
    env.link_state["a"] = LINK_DOWN
    await task_b
    reset_cycle = await watcher
    await env.drain(limit=30000)
    if reset_cycle is not None:
        written = [t for t in env.completed["a"] if t.kind == "write" and t.axid == 0x77]
        if not written or written[0].cycle != reset_cycle + 1:
            env.error(f"a: the AW presented in the cycle after the link reset (cycle {reset_cycle}) was taken in "
                      f"cycle {written[0].cycle if written else None}")
        elif written[0].status != ST_SLVERR:
            env.error("a: the write taken after the link reset did not complete with SLVERR")
        taken = [t for t in env.completed["a"] if t.kind == "read" and t.cycle == reset_cycle + 1]
        if not taken:
            env.error(f"a: no read taken in the cycle after the link reset (cycle {reset_cycle})")
        elif taken[0].status != ST_SLVERR:
            env.error("a: the read taken after the link reset did not complete with SLVERR")
        if any(t.cycle == reset_cycle for t in env.completed["a"]):
            env.error("a: a request was taken in the link reset cycle")
    for side in ("a", "b"):
        await env.wait_active(side)
        env.link_state[side] = LINK_ACTIVE
    env.fuzzy["a"] = False
    env.fuzzy["b"] = False
    env.resync_unknown()
    await expect_bit(env, "b", R_ERR_COR_STATUS, ERRC_PEER_RESET, 1, "PEER_RESET")
    await traffic_both(env, 40, backpressure=False)
    await env.finish()


async def watch_link_reset(env, side, limit=400, write=None):
    port = env.ports[side]
    if port.link_rst is None:
        return None
    for _ in range(limit):
        await RisingEdge(port.clk)
        await ReadOnly()
        if int(port.link_rst.value):
            flags = int(port.mon.value)
            if flags >> 14 & 3:
                env.error(f"{side}: s_axi awready or arready high in the link reset cycle")
            cycle = env.now(side)
            await RisingEdge(port.clk)
            if write is not None:
                cocotb.start_soon(first_cycle_write(env, side, write, 0x77, random.Random(5)))
            await ReadOnly()
            arvalid = int(port.sig("s_axi_arvalid").value)
            arready = int(port.sig("s_axi_arready").value)
            env.log.info(f"{side}: link reset in cycle {cycle}; next cycle arvalid {arvalid} arready {arready} "
                         f"link state {int(port.mon.value) >> 14 & 3:#b}")
            return cycle
    env.error(f"{side}: no link_rst pulse seen")
    return None


@cocotb.test()
async def reset_prepare(dut):
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    tasks = [cocotb.start_soon(Traffic(env, s, random.Random(rng.getrandbits(32))).run(200))
             for s in ("a", "b")]
    await env.cycles(300)
    env.mark_outstanding_fuzzy("a")
    env.mark_outstanding_fuzzy("b")
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_RSTPREP)
    env.log.info(f"a: CTRL.RSTPREP written by cycle {env.now('a')}")
    env.link_state["a"] = LINK_RSTPREP
    await env.cycles(8)
    env.fuzzy["a"] = False
    seen = False
    for _ in range(200):
        status = await env.csr_read("b", R_STATUS)
        if status & 7 == LINK_RSTPREP:
            seen = True
            break
        await env.cycles(4)
    if not seen:
        env.error("b: never entered RSTPREP")
    elif not status >> 3 & 1:
        env.error("b: STATUS.RSTPREP_RX clear in RSTPREP")
    env.link_state["b"] = LINK_RSTPREP
    await env.cycles(8, "b")
    env.fuzzy["b"] = False
    # from here new requests on either side complete locally with SLVERR
    await env.cycles(200)
    for task in tasks:
        task.cancel()
    env.mark_outstanding_fuzzy("a")
    env.mark_outstanding_fuzzy("b")
    for side in ("a", "b"):
        await env.wait_active(side, limit=40000)
        env.link_state[side] = LINK_ACTIVE
    await env.drain(limit=40000)
    env.fuzzy["a"] = False
    env.fuzzy["b"] = False
    strict = [t for s in ("a", "b") for t in env.completed[s] if not t.fuzzy]
    env.log.info(f"{len(strict)} requests checked exactly across the reset-prepare handshake")
    for side in ("a", "b"):
        resets = await env.csr_read(side, R_CNT["LINK_RESET"])
        if resets != 1:
            env.error(f"{side}: CNT_LINK_RESET {resets} after one reset-prepare handshake")
    env.resync_unknown()
    await traffic_both(env, 40, backpressure=False)
    await env.finish()


@cocotb.test()
async def tag_exhaustion(dut):
    # more reads than tags while R is held back; every read completes once with its own data
    env = await setup(dut)
    await env.bring_up()
    req = env.req["a"]
    req.r.pause = True
    for index in range(2 * env.tags):
        req.read(env.remote("a", index * 0x100), length=1, arid=index % 8)
    await env.cycles(1500)
    req.r.pause = False
    await env.finish()


@cocotb.test()
async def link_reset_all_tags(dut):
    # Credits cap the requests a peer can hold below 512, so most tags are taken out of use by
    # timeouts: the link model swallows the completions of reads to unmapped rows and hands
    # their RSP credits back to b in a's credit units.
    env = await setup(dut, watchdog=400000)
    await env.csr_write("a", R_TAG_TIMEOUT, 1500)
    await env.csr_write("a", R_QUAR_THRESH, 1023)
    await env.csr_write("a", R_RESET_QUAR, 8)
    await env.bring_up()
    swallow = {"on": True, "count": 0, "units": {}}

    def drop_completions(record):
        flit = record.flit
        if flit.ftype != codec.FT_PROT:
            return None
        if flit.replayed:
            units = swallow["units"].get(flit.seq, [])
        else:
            units = [m.first_unit for m in record.messages
                     if swallow["on"] and m.op == codec.OP_CPL and m["status"] == ST_DECERR
                     and m.first_seq == flit.seq]
            swallow["units"][flit.seq] = units
            swallow["count"] += len(units)
        if not units:
            return None
        changed = codec.flit_from_bytes(flit.to_bytes())
        for index in units:
            changed.units[index] = 0
        return changed.reseal()

    def return_credits(record):
        flit = record.flit
        if flit.ftype == codec.FT_INIT:
            # credit counts start again after the link reset
            swallow["count"] = 0
            swallow["on"] = False
        if not flit.cu or flit.ftype == codec.FT_INIT or not swallow["count"]:
            return None
        counts = codec.unpack_credit_unit(flit.units[0])
        counts["rsp"] = (counts["rsp"] + swallow["count"]) % codec.SEQ_MOD
        changed = codec.flit_from_bytes(flit.to_bytes())
        changed.units[0] = codec.pack_credit_unit(counts)
        return changed.reseal()
    env.link.mutate_when("b", drop_completions)
    env.link.mutate_when("a", return_credits)
    req = env.req["a"]
    slave = env.slave["b"]
    env.issue_exact["b"] = False
    env.fuzzy["a"] = True
    held = 64
    first = env.tags - held
    hole = MAP["hole"][0]
    for index in range(first):
        req.read(env.remote("a", hole + (index % 256) * 0x100), length=1, arid=index % 16)
    await env.cycles(600)
    while len(env.completed["a"]) < first and env.now() < 20000:
        await env.cycles(100)
    swallow["on"] = False
    status = await env.csr_read("a", R_STATUS)
    quarantined = status >> 16 & 0x3FF
    timed_out = [t for t in env.completed["a"] if t.status == ST_SLVERR]
    env.log.info(f"a: {len(timed_out)} reads timed out, {quarantined} tags quarantined, "
                 f"{swallow['count']} completions swallowed")
    if quarantined != first or len(timed_out) != first:
        env.error(f"a: {quarantined} quarantined and {len(timed_out)} timed out, expected {first}")
    slave.read_if.r_channel.pause = True
    issued_before = sum(1 for entry in env.m_axi_issues["b"] if entry[1] == "ar")
    for index in range(held):
        req.read(env.remote("a", index * 0x100), length=1, arid=index % 16)
    await env.cycles(400)
    on_m_axi = sum(1 for entry in env.m_axi_issues["b"] if entry[1] == "ar") - issued_before
    env.log.info(f"b: {on_m_axi} reads issued on m_axi and held there at the link reset")
    late = [t for q in env.r_expect["a"].values() for t in q]
    if len(late) != held:
        env.error(f"a: {len(late)} reads outstanding, expected {held}")
    req.read(env.remote("a", 0x30000), length=1, arid=20)
    await env.cycles(100)
    if sum(len(q) for q in env.r_expect["a"].values()) > held:
        env.error("a: a read was taken with every tag out of the free list")
    env.mark_outstanding_fuzzy("a")
    peer_resets = len(env.link_resets["b"])
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
    env.link_state["a"] = LINK_DOWN
    # b marks its reads dead only on its own link reset, once a is past LINK_HOLD
    for _ in range(100):
        if len(env.link_resets["b"]) > peer_resets:
            break
        await env.cycles(32)
    else:
        env.error("b: no link reset after a's")
    await env.cycles(100)
    for txn in late:
        if not txn.done or txn.status != ST_SLVERR:
            env.error(f"a: read {txn.addr:#x} in flight at the link reset: done {txn.done}, status {txn.status}")
            break
    slave.read_if.r_channel.pause = False
    for side in ("a", "b"):
        await env.wait_active(side, limit=40000)
        env.link_state[side] = LINK_ACTIVE
    await env.drain(limit=60000)
    env.fuzzy["a"] = False
    await expect_counter(env, "a", "TIMEOUT", first)
    start = env.now("b")
    while env.m_outstanding["b"]["ar"] and env.now("b") - start < 5000:
        await env.cycles(50, "b")
    env.log.info(f"b: dead reads finished on m_axi {env.now('b') - start} cycles after the link came back")
    dropped = await env.csr_read("b", R_CNT["RSP_DROP"])
    late_rsp = await env.csr_read("a", R_CNT["LATE_RSP"])
    env.log.info(f"b: m_axi reads still open {env.m_outstanding['b']['ar']}")
    env.log.info(f"b: CNT_RSP_DROP {dropped}; a: CNT_LATE_RSP {late_rsp}, uncorrectable "
                 f"{await env.csr_read('a', 0x088):#x}")
    if dropped != on_m_axi:
        env.error(f"b: CNT_RSP_DROP {dropped}, expected the {on_m_axi} reads left on m_axi")
    env.resync_unknown()
    await traffic_both(env, 40, backpressure=False)
    await env.finish()


# PROTOCOL MODEL COUNTEREXAMPLES

def resets_since(env, marks):
    return {side: len(env.link_resets[side]) - marks[side] for side in ("a", "b")}


async def error_bits(env, side):
    return await env.csr_read(side, R_ERR_COR_STATUS), await env.csr_read(side, R_ERR_UNCOR_STATUS)


@cocotb.test()
async def ce1_stale_init(dut):
    # The root's link reset lands while the endpoint's closing init flits are still on a long wire.
    env = await setup(dut, delay=40, link_hold=400)
    left = Event()

    def endpoint_left(record):
        if record.side == "b" and record.flit.ftype == codec.FT_IDLE:
            left.set()
    env.link.tx_listeners.append(endpoint_left)
    await env.enable_link()
    await left.wait()
    env.link.tx_listeners.remove(endpoint_left)
    marks = {side: len(env.link_resets[side]) for side in ("a", "b")}
    stale = sum(1 for beat in env.link.dirs["b"].in_flight
                if beat.last and beat.record.flit.ftype == codec.FT_INIT)
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
    reset_time = env.now("a")
    env.log.info(f"a: link reset written by cycle {reset_time} with {stale} init flits of b on the wire")
    if not stale:
        env.error("b: no init flit on the wire when the root took its link reset")
    for side in ("a", "b"):
        await env.wait_active(side)
        env.link_state[side] = LINK_ACTIVE
    resets = resets_since(env, marks)
    if resets != {"a": 1, "b": 1}:
        env.error(f"link resets after the root's own: {resets}, expected one on each side")
    for side in ("a", "b"):
        grants = [m for r in env.link.tx_log[side] if r.cycle > (reset_time if side == "a" else 0)
                  and r.flit.ftype == codec.FT_PROT and not r.flit.replayed
                  for m in r.messages if m.op == codec.OP_GRANT]
        env.log.info(f"{side}: {len(grants)} GRANT messages sent")
    cor_a, uncor_a = await error_bits(env, "a")
    cor_b, uncor_b = await error_bits(env, "b")
    if uncor_a or uncor_b or cor_a >> ERRC_PEER_RESET & 1 or not cor_b >> ERRC_PEER_RESET & 1:
        env.error(f"error status after the reset: a {cor_a:#x}/{uncor_a:#x}, b {cor_b:#x}/{uncor_b:#x}; "
                  f"expected PEER_RESET at b only")
    await traffic_both(env, 40, backpressure=False)
    await env.finish()


@cocotb.test()
async def ce2_lost_closing_init(dut):
    # a is enabled well ahead of b, so it leaves INIT first; every init flit with seen set that it
    # sends before leaving is lost, and only its echoes after INIT can bring b out
    env = await setup(dut)
    dropped = []

    def drop_closing(record):
        flit = record.flit
        if flit.ftype == codec.FT_INIT and not record.echo and not env.link.left_init["a"] \
                and codec.unpack_init_unit(flit.units[0])["seen"]:
            dropped.append(record.cycle)
            return True
        return False
    env.link.drop_when("a", drop_closing)
    await env.enable_link(stagger=100)
    for side in ("a", "b"):
        await env.wait_active(side)
        env.link_state[side] = LINK_ACTIVE
    env.link.drop_when("a", None)
    check_bring_up_wire(env)
    first_idle = {side: next(r.time for r in env.link.tx_log[side] if r.flit.ftype == codec.FT_IDLE)
                  for side in ("a", "b")}
    env.log.info(f"a: {len(dropped)} closing init flits dropped, {env.link.echoes['a']} echoed init flits sent")
    if first_idle["a"] >= first_idle["b"]:
        env.error("a did not leave INIT first")
    if len(dropped) < 8 or not env.link.echoes["a"]:
        env.error(f"a: {len(dropped)} closing init flits dropped and {env.link.echoes['a']} echoes")
    for side in ("a", "b"):
        await expect_counter(env, side, "LINK_RESET", 0)
        cor, uncor = await error_bits(env, side)
        if cor or uncor:
            env.error(f"{side}: error status {cor:#x}/{uncor:#x} after bring-up")
    await traffic_both(env, 40, backpressure=False)
    await env.finish()


@cocotb.test()
async def ce3_lost_credit_return(dut):
    # Every credit return from b on a quiet link is lost until a keep-alive idle flit comes; a's
    # last read needs one of those credits.
    env = await setup(dut)
    await env.bring_up()
    await env.cycles(600)
    sent = [r for r in env.link.tx_log["b"] if r.flit.cu and r.flit.ftype != codec.FT_INIT]
    state = {"on": True, "seen": codec.unpack_credit_unit(sent[-1].flit.units[0])["req"], "dropped": 0,
             "hidden": 0, "keep_alive": None}

    def keep_alive(record):
        return record.gap is not None and record.gap >= KEEP_ALIVE_GAP

    def hide(record):
        flit = record.flit
        if not flit.cu or flit.ftype == codec.FT_INIT:
            return None
        counts = codec.unpack_credit_unit(flit.units[0])
        if not state["on"] or keep_alive(record):
            if state["on"] and keep_alive(record) and counts["req"] != state["seen"]:
                state["keep_alive"] = record
                state["on"] = False
            state["seen"] = counts["req"]
            return None
        if counts["req"] == state["seen"] or flit.ftype == codec.FT_IDLE:
            return None
        counts["req"] = state["seen"]
        changed = codec.flit_from_bytes(flit.to_bytes())
        changed.units[0] = codec.pack_credit_unit(counts)
        state["hidden"] += 1
        return changed.reseal()

    def drop(record):
        flit = record.flit
        if not state["on"] or flit.ftype != codec.FT_IDLE:
            return False
        if codec.unpack_credit_unit(flit.units[0])["req"] != state["seen"]:
            state["dropped"] += 1
            return True
        return False
    env.link.mutate_when("b", hide)
    env.link.drop_when("b", drop)
    count = env.ingress + 1
    for index in range(count):
        env.req["a"].read(env.remote("a", 0x20000 + 0x100 * index), length=1, arid=index % 4)
    await env.drain()
    await env.cycles(200)
    record = state["keep_alive"]
    reads = sorted((t for t in env.completed["a"] if t.kind == "read"), key=lambda t: t.cycle)
    if record is None:
        env.error("b: no keep-alive idle flit brought the lost credits back")
    elif len(reads) != count:
        env.error(f"a: {len(reads)} of {count} reads completed")
    else:
        arrival = next((r.cycle for r in env.link.rx_log["a"] if r.tx is record), None)
        last = reads[-1]
        env.log.info(f"figure keep-alive: b sent it {record.gap} cycles after its previous flit; it reached a at "
                     f"cycle {arrival}; a's last read was taken at {last.cycle}, the one before at "
                     f"{reads[-2].cycle}; {state['dropped']} idle flits dropped, {state['hidden']} credit units "
                     f"held back")
        if not state["dropped"]:
            env.error("b: no idle flit with a credit return was dropped")
        if arrival is None or last.cycle <= arrival:
            env.error(f"a: the read needing the lost credit was taken at {last.cycle}, before the keep-alive "
                      f"arrived at {arrival}")
    await env.finish()


# DESIGN REVIEW CASES

def pauses(rng, probability):
    while True:
        yield rng.random() < probability


@cocotb.test()
async def credit_starved_reads(dut):
    # DR-01: both sides read at full rate against a slow memory, so REQ credits run out both ways
    env = await setup(dut)
    await env.bring_up()
    tasks = []
    for side in ("a", "b"):
        rng = random.Random(env.rng.getrandbits(32))
        env.slave[side].read_if.r_channel.set_pause_generator(pauses(random.Random(rng.getrandbits(32)), 0.6))
        # AR stalls keep reads in REQ ingress, as the completer has a read slot for every tag of its peer
        env.slave[side].read_if.ar_channel.set_pause_generator(pauses(random.Random(rng.getrandbits(32)), 0.9))
        env.issue_exact[side] = False
        tasks.append(cocotb.start_soon(Traffic(env, side, rng, full_rows=True, regions=[("rw", 1)])
                                       .run(300, outstanding=env.tags - 4, write=False)))
    for task in tasks:
        await task
    await env.drain()
    for side in ("a", "b"):
        stalls = await env.csr_read(side, R_CNT["CREDIT_STALL"])
        most = env.audit.max_outstanding[side]
        env.log.info(f"{side}: CNT_CREDIT_STALL {stalls}, most credits in use {most}")
        # the audit samples at each flit sent, so it can miss the cycles with no credit left
        if most["req"] < env.ingress - 2 or stalls < 100:
            env.error(f"{side}: REQ credits were never exhausted ({most['req']} of {env.ingress} in use, "
                      f"{stalls} stall cycles)")
    env.log.info(f"figure credit return under read load: max {max(env.lat['credit'])} cycles")
    await env.finish()


@cocotb.test()
async def crc_error_on_completion_data(dut):
    # DR-02: the second flit of a read completion fails CRC after the first was accepted
    env = await setup(dut)
    await env.bring_up()
    hits = []

    def select(record):
        flit = record.flit
        if len(hits) >= 4 or flit.ftype != codec.FT_PROT or flit.replayed:
            return False
        for message in record.messages:
            if message.op == codec.OP_CPL_D and message.first_seq != message.last_seq == flit.seq:
                hits.append((record.cycle, message["tag"]))
                return True
        return False
    rng = random.Random(env.rng.getrandbits(32))
    # fill every read buffer row with other data first
    await Traffic(env, "a", rng, full_rows=True, regions=[("rw", 1)]).run(2 * env.tags, outstanding=16, write=False)
    await env.drain()
    env.link.corrupt_when("b", select)
    await Traffic(env, "a", rng, full_rows=True, regions=[("rw", 1)]).run(120, outstanding=16, write=False)
    await env.drain()
    env.link.corrupt_when("b", None)
    await env.finish()
    env.log.info(f"corrupted the last flit of CPL_D for tags {[tag for _, tag in hits]}")
    if len(hits) < 3:
        raise AssertionError(f"only {len(hits)} completion tails corrupted")
    crc = await env.csr_read("a", R_CNT["CRC_ERR"])
    if crc < len(hits):
        raise AssertionError(f"a: CNT_CRC_ERR {crc} for {len(hits)} corrupted flits")


@cocotb.test()
async def link_reset_mid_write(dut):
    # DR-06: AW and one W beat taken, then a link reset; the last beat comes much later
    env = await setup(dut, link_hold=300)
    await env.bring_up()
    rng = random.Random(11)
    raddr = 0x5000
    beats = full_row(rng)
    await RisingEdge(env.ports["a"].clk)
    await drive_aw(env, "a", raddr, 3)
    await drive_w(env, "a", beats, 0, 1)
    txn = env.b_expect["a"][3][-1]
    env.mark_outstanding_fuzzy("a")
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
    env.link_state["a"] = LINK_DOWN
    await env.cycles(400)
    if txn.done:
        env.error("a: B before the write's last W beat")
    await RisingEdge(env.ports["a"].clk)
    last = (await drive_w(env, "a", beats, 1, 1))[0]
    for _ in range(100):
        if txn.done:
            break
        await env.cycles(4)
    if not txn.done:
        env.error("a: no B after the last W beat")
    else:
        env.log.info(f"a: last W beat at {last}, B at {txn.b_cycle} with status {txn.status}")
        if txn.status != ST_SLVERR or txn.b_cycle <= last:
            env.error(f"a: B at {txn.b_cycle} with status {txn.status}, expected SLVERR after the last W "
                      f"beat at {last}")
    for side in ("a", "b"):
        await env.wait_active(side)
        env.link_state[side] = LINK_ACTIVE
    env.fuzzy["a"] = False
    row = env.mem["b"].mem.read(raddr, 256)
    if row != env.model.memory["b"].read(raddr, 256):
        env.error("b: the flushed write reached memory")
    env.resync_unknown()
    env.req["a"].write(env.remote("a", raddr), full_row(rng), awid=3)
    await env.drain()
    env.req["a"].read(env.remote("a", raddr), length=1, arid=3)
    await traffic_both(env, 30, backpressure=False)
    await env.finish()


@cocotb.test()
async def read_interleaved_memory(dut):
    # DR-13: both memories send the R beats of open reads in turn across IDs
    env = await setup(dut, scripted=("a", "b"))
    for side in ("a", "b"):
        env.slave[side].read_if.interleave = True
    await env.bring_up()
    tasks = []
    for side in ("a", "b"):
        rng = random.Random(env.rng.getrandbits(32))
        tasks.append(cocotb.start_soon(Traffic(env, side, rng, full_rows=True).run(150, outstanding=24, write=False)))
        tasks.append(cocotb.start_soon(Traffic(env, side, random.Random(rng.getrandbits(32))).run(60)))
    for task in tasks:
        await task
    await env.finish()
    interleaved = {side: env.slave[side].read_if.interleaved for side in ("a", "b")}
    env.log.info(f"R beats sent between the beats of another burst: {interleaved}")
    if min(interleaved.values()) < 20:
        raise AssertionError(f"too few interleaved R beats: {interleaved}")


@cocotb.test()
async def two_link_resets_slow_read(dut):
    # R2-1: a read held in b's memory across two link resets; its tag is soon free again at a
    env = await setup(dut, link_hold=300, scripted=("b",))
    await env.bring_up()
    await env.csr_write("a", R_RESET_QUAR, 2)
    reader = env.slave["b"].read_if
    raddr = 0x80000
    row = raddr >> 8
    reader.hold_rows.add(row)
    env.req["a"].read(env.remote("a", raddr), length=1, arid=1)
    for _ in range(100):
        if any(entry[1] == "ar" and entry[2] >> 8 == row for entry in env.m_axi_issues["b"]):
            break
        await env.cycles(4)
    else:
        env.error("b: the read never reached m_axi")
    tag = next((m["tag"] for r in env.link.tx_log["a"] for m in r.messages
                if m.op in codec.READS and m["addr"] >> 8 == row), None)
    txn = env.r_expect["a"][1][-1]
    env.mark_outstanding_fuzzy("a")
    marks = {side: len(env.link_resets[side]) for side in ("a", "b")}
    for _ in range(2):
        await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
        env.link_state["a"] = LINK_DOWN
        await env.cycles(20)
        for side in ("a", "b"):
            await env.wait_active(side)
            env.link_state[side] = LINK_ACTIVE
    env.fuzzy["a"] = False
    resets = resets_since(env, marks)
    if resets != {"a": 2, "b": 2}:
        env.error(f"link resets {resets}, expected two on each side")
    if not txn.done or txn.status != ST_SLVERR:
        env.error(f"a: the held read: done {txn.done}, status {txn.status}, expected SLVERR")
    await env.cycles(600)
    # new reads cycle through the tags; the stale data is let out once the old tag is in use again
    reuse = {"cycle": None}

    def watch(record):
        if record.side == "a" and reuse["cycle"] is None:
            for message in record.messages:
                if message.op in codec.READS and message["tag"] == tag:
                    reuse["cycle"] = record.cycle
                    reader.release(row)
    env.link.tx_listeners.append(watch)
    rng = random.Random(env.rng.getrandbits(32))
    await Traffic(env, "a", rng, full_rows=True, regions=[("rw", 1)]).run(3 * env.tags, outstanding=24, write=False)
    reader.release(row)
    await env.drain()
    await env.cycles(400)
    env.log.info(f"a: tag {tag:#x} of the held read was used again at cycle {reuse['cycle']}")
    dropped = await env.csr_read("b", R_CNT["RSP_DROP"])
    _, uncor = await error_bits(env, "a")
    late = await env.csr_read("a", R_CNT["LATE_RSP"])
    env.log.info(f"b: CNT_RSP_DROP {dropped}; a: CNT_LATE_RSP {late}, uncorrectable {uncor:#x}")
    if dropped != 1:
        env.error(f"b: CNT_RSP_DROP {dropped}, expected the one response of the held read")
    if uncor >> 2 & 1:
        env.error("a: UNEXP_CPL, so the stale response reached the requester")
    await env.finish()


@cocotb.test()
async def credit_overreturn(dut):
    # a credit unit returning more credits than were taken is a protocol error at the receiver
    env = await setup(dut, link_hold=300)
    await env.bring_up()
    await env.cycles(100)
    state = {"cycle": None}

    def extra(record):
        flit = record.flit
        if state["cycle"] is not None or flit.ftype != codec.FT_IDLE:
            return None
        counts = codec.unpack_credit_unit(flit.units[0])
        counts["req"] = (counts["req"] + 5) % codec.SEQ_MOD
        changed = codec.flit_from_bytes(flit.to_bytes())
        changed.units[0] = codec.pack_credit_unit(counts)
        state["cycle"] = record.cycle
        return changed.reseal()
    marks = {side: len(env.link_resets[side]) for side in ("a", "b")}
    audit_errors = len(env.audit.errors)
    env.link.mutate_when("b", extra)
    while state["cycle"] is None:
        await env.cycles(16)
    env.link.mutate_when("b", None)
    await env.cycles(200)
    del env.audit.errors[audit_errors:]
    if resets_since(env, marks)["a"] < 1:
        env.error("a: no link reset after five credits too many came back")
    _, uncor = await error_bits(env, "a")
    first = await env.csr_read("a", R_FIRST_ERR)
    env.log.info(f"a: uncorrectable status {uncor:#x}, FIRST_ERR {first:#x}")
    if not uncor >> 1 & 1 or first != (1 << 31 | 1 << 8 | 1):
        env.error(f"a: uncorrectable status {uncor:#x} and FIRST_ERR {first:#x}, expected PROTOCOL")
    for side in ("a", "b"):
        await env.wait_active(side)
        env.link_state[side] = LINK_ACTIVE
    await traffic_both(env, 30, backpressure=False)
    await env.finish()
