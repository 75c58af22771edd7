import os
import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import gsl_cases
import gsl_codec as codec
from gsl_env import (
    AGENT, CTRL_LINK_EN, CTRL_LINK_RESET, CTRL_ROOT, CTRL_RSTPREP, ERRC_BAD_FLIT, ERRC_LATE_RSP, ERRC_MGT_POISON,
    ERRC_PEER_RESET, ERRC_REPLAY, ERRC_TIMEOUT, R_AGENT, R_ATOM_PEAK, R_ATOM_STATUS, R_CNT, R_CNT_ATOM, R_CTRL,
    R_ERR_COR_MASK, R_ERR_COR_STATUS, R_ERR_UNCOR_STATUS, R_FIRST_ERR, R_NAK_TIMER, R_PEER_CAP0_HI,
    R_PEER_CAP0_LO, R_PEER_CAP1_HI, R_PEER_CAP1_LO, R_QUAR_THRESH, R_RESET_QUAR, R_RESP_LIFETIME,
    R_REPLAY_TIMER, R_RETRY_LIMIT, R_STATUS, R_TAG_TIMEOUT, T_REPLAY, Env,
)
from gsl_linkmodel import PEER
from gsl_model import BURST_INCR, LINK_ACTIVE, LINK_DOWN, LINK_RSTPREP, ST_DECERR, ST_OKAY, ST_SLVERR, Window
from gsl_atomicmodel import ATOP_COMPARE, ATOP_LOAD, ATOP_STORE, ATOP_SWAP
from gsl_traffic import Traffic
from cocotb_top import atomic_beat, start_serial

LAYOUT = int(os.environ.get("GSL_LAYOUT", "1"))

# uncorrectable status bits
ERRU_RETRY_LIMIT = 0
ERRU_PROTOCOL = 1
ERRU_UNEXP_CPL = 2
ERRU_QUARANTINE = 3
ERRU_LINK_DOWN = 4

FIRST_VALID = 1 << 31
FIRST_UNCOR = 1 << 8

R_TSYNC_CFG = 0x068
R_TSYNC_STATUS = 0x0C8
R_CNT_TSYNC = {"DONE": 0x150, "LOST": 0x154, "STALE": 0x158, "UNLOCK": 0x15C}
TSYNC_EN = 1 << 10
FOREVER = 1 << 30


async def setup(dut, **kwargs):
    env = Env(dut, seed=gsl_cases.seed(), layout=LAYOUT, **kwargs)
    await env.start()
    return env


def full_row(rng):
    return [(rng.getrandbits(1024), (1 << 128) - 1) for _ in range(2)]


async def expect_counter(env, side, name, low, high=None, addr=None):
    value = await env.csr_read(side, R_CNT[name] if addr is None else addr)
    high = low if high is None else high
    if not low <= value <= high:
        env.error(f"{side}: CNT_{name} is {value}, expected {low}..{high}")
    return value


async def expect_status(env, side, cor=None, uncor=None, cor_has=(), uncor_has=()):
    got_cor = await env.csr_read(side, R_ERR_COR_STATUS)
    got_uncor = await env.csr_read(side, R_ERR_UNCOR_STATUS)
    if cor is not None and got_cor != cor:
        env.error(f"{side}: ERR_COR_STATUS {got_cor:#x}, expected {cor:#x}")
    if uncor is not None and got_uncor != uncor:
        env.error(f"{side}: ERR_UNCOR_STATUS {got_uncor:#x}, expected {uncor:#x}")
    for bit in cor_has:
        if not got_cor >> bit & 1:
            env.error(f"{side}: ERR_COR_STATUS {got_cor:#x} lacks bit {bit}")
    for bit in uncor_has:
        if not got_uncor >> bit & 1:
            env.error(f"{side}: ERR_UNCOR_STATUS {got_uncor:#x} lacks bit {bit}")
    return got_cor, got_uncor


async def clear_status(env, side):
    await env.csr_write(side, R_ERR_COR_STATUS, 0xFFFFFFFF)
    await env.csr_write(side, R_ERR_UNCOR_STATUS, 0xFFFFFFFF)


async def quarantined(env, side):
    return (await env.csr_read(side, R_STATUS)) >> 16 & 0x3FF


def before_fault(env):
    """Requests in flight may now complete either way. Returns the link reset marks for back_up."""
    env.mark_outstanding_fuzzy("a")
    env.mark_outstanding_fuzzy("b")
    return {side: len(env.link_resets[side]) for side in ("a", "b")}


async def back_up(env, marks, limit=40000):
    """Both sides have taken their link reset (or rst) since the marks and are ACTIVE again."""
    start = env.now("a")
    for side in ("a", "b"):
        while len(env.link_resets[side]) <= marks[side]:
            if env.now("a") - start > limit:
                raise AssertionError(f"{side}: no link reset within {limit} cycles")
            await env.cycles(16)
    for side in ("a", "b"):
        await env.wait_active(side, limit=limit)
        env.link_state[side] = LINK_ACTIVE
    env.fuzzy["a"] = False
    env.fuzzy["b"] = False
    env.resync_unknown()


async def traffic_both(env, count):
    tasks = [cocotb.start_soon(Traffic(env, side, random.Random(env.rng.getrandbits(32))).run(count))
             for side in ("a", "b")]
    for task in tasks:
        await task


async def sources_idle(env, side):
    requester = env.req[side]
    while not requester.idle():
        await env.cycles(1, side)
    await env.cycles(2, side)


# DIRECT S_AXI DRIVE

def set_ar(env, side, raddr, arid, length=1):
    sig = env.ports[side].sig
    sig("s_axi_arid").value = arid
    sig("s_axi_araddr").value = env.remote(side, raddr)
    sig("s_axi_arlen").value = length
    sig("s_axi_arsize").value = 7
    sig("s_axi_arburst").value = BURST_INCR
    sig("s_axi_arlock").value = 0
    sig("s_axi_aruser").value = 0
    sig("s_axi_arvalid").value = 1
    env.req[side].infos["read"].append(None)


def set_aw(env, side, raddr, awid, length=1):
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


async def hold_until_taken(env, side, valid, ready):
    """Keep the valid set from the current cycle on; returns the cycle of the handshake."""
    sig = env.ports[side].sig
    while True:
        await ReadOnly()
        taken = int(sig(ready).value)
        cycle = env.now(side)
        await RisingEdge(env.ports[side].clk)
        if taken:
            sig(valid).value = 0
            return cycle


async def drive_w(env, side, beats, first=0, count=None):
    sig = env.ports[side].sig
    cycles = []
    last = len(beats) - 1
    for index in range(first, len(beats) if count is None else first + count):
        data, strobe = beats[index]
        sig("s_axi_wdata").value = data
        sig("s_axi_wstrb").value = strobe
        sig("s_axi_wlast").value = int(index == last)
        sig("s_axi_wvalid").value = 1
        cycles.append(await hold_until_taken(env, side, "s_axi_wvalid", "s_axi_wready"))
    return cycles


class FirstCycleAccess:
    """At the next link reset of a side, checks that AW and AR are not ready in its cycle, then
    offers a read and a write in the first cycle after it. Both must be taken then and complete
    with SLVERR. With w_before, the W beats of an earlier burst go first on W. The AR is taken in
    that cycle or the next, and with strict exactly in the next, as ar_first_cycle checks."""

    def __init__(self, env, side, raddr, rng, limit=60000, w_before=None, strict=False):
        self.env = env
        self.side = side
        self.raddr = raddr
        self.rng = rng
        self.limit = limit
        self.w_before = w_before
        self.strict = strict
        self.reset_cycle = None
        self.ar_cycle = None
        self.aw_cycle = None
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        env, side = self.env, self.side
        port = env.ports[side]
        if port.link_rst is None:
            env.error(f"{side}: no link_rst probe, the first access after a link reset is not timed")
            return
        for _ in range(self.limit):
            await RisingEdge(port.clk)
            await ReadOnly()
            if int(port.link_rst.value):
                break
        else:
            env.error(f"{side}: no link reset within {self.limit} cycles")
            return
        self.reset_cycle = env.now(side)
        # a NAK answered by the link reset instead of a replay
        env.nak_pending[side].clear()
        flags = int(port.mon.value)
        if flags >> 14 & 3:
            env.error(f"{side}: s_axi awready or arready high in the link reset cycle {self.reset_cycle}")
        env.link_state[side] = LINK_DOWN
        await RisingEdge(port.clk)
        set_ar(env, side, self.raddr, 0x71)
        set_aw(env, side, self.raddr + 0x100, 0x72)
        reader = cocotb.start_soon(hold_until_taken(env, side, "s_axi_arvalid", "s_axi_arready"))
        writer = cocotb.start_soon(hold_until_taken(env, side, "s_axi_awvalid", "s_axi_awready"))
        if self.w_before is not None:
            beats, first = self.w_before
            await drive_w(env, side, beats, first)
        await drive_w(env, side, full_row(self.rng))
        self.ar_cycle = await reader
        self.aw_cycle = await writer

    async def check(self):
        await self.task
        env, side = self.env, self.side
        if self.reset_cycle is None:
            return
        want = self.reset_cycle + 1
        env.log.info(f"{side}: link reset in cycle {self.reset_cycle}, AR taken in {self.ar_cycle}, "
                     f"AW in {self.aw_cycle}")
        for kind, axid, cycle in (("read", 0x71, self.ar_cycle), ("write", 0x72, self.aw_cycle)):
            # the AR is registered first, so it is taken at the earliest one cycle later
            first = want + 1 if kind == "read" and self.strict else want
            late = 1 if kind == "read" and not self.strict else 0
            if not first <= cycle <= want + late + (first - want):
                env.error(f"{side}: {kind} offered in the first cycle after the link reset taken in cycle "
                          f"{cycle}, expected {want}")
            for _ in range(500):
                done = [t for t in env.completed[side] if t.kind == kind and t.axid == axid and t.cycle == cycle]
                if done:
                    break
                await env.cycles(4, side)
            if not done:
                env.error(f"{side}: the {kind} taken after the link reset never completed")
            elif done[0].status != ST_SLVERR:
                env.error(f"{side}: the {kind} taken after the link reset completed with {done[0].status}")


# FIRST ACCESS AFTER A LINK RESET

@cocotb.test()
async def ar_first_cycle(dut):
    """A read and a write offered in the first cycle after link resets of both causes that software
    and the PCS give, at both cycle parities."""
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    waits = [await ar_wait(env, "a", 0x40000 + 0x100 * k) for k in range(2)]
    for index in range(4):
        marks = before_fault(env)
        access = FirstCycleAccess(env, "a", 0x41000 + 0x200 * index, random.Random(rng.getrandbits(32)),
                                  strict=True)
        await env.cycles(index, "a")
        if index < 2:
            await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
        else:
            env.link.link_up["a"] = 0
            await env.cycles(20, "a")
            env.link.link_up["a"] = 1
        await access.check()
        waits.append(await ar_wait(env, "a", 0x40800 + 0x100 * index))
        await back_up(env, marks)
        env.req["a"].write(env.remote("a", 0x42000 + 0x100 * index), full_row(rng), awid=1)
        env.req["a"].read(env.remote("a", 0x42000 + 0x100 * index), length=1, arid=1)
        await env.drain(limit=5000)
    await expect_counter(env, "a", "LINK_RESET", 4)
    env.log.info(f"a: cycles from ARVALID to the AR handshake, two in ACTIVE and one in DOWN after each "
                 f"link reset: {waits}")
    await env.finish()


async def ar_wait(env, side, raddr):
    """Cycles from ARVALID rising on an idle AR channel to its handshake."""
    await env.cycles(7, side)
    await RisingEdge(env.ports[side].clk)
    set_ar(env, side, raddr, 0x70)
    await ReadOnly()
    first = env.now(side)
    ready = int(env.ports[side].sig("s_axi_arready").value)
    await RisingEdge(env.ports[side].clk)
    if ready:
        env.ports[side].sig("s_axi_arvalid").value = 0
        taken = first
    else:
        taken = await hold_until_taken(env, side, "s_axi_arvalid", "s_axi_arready")
    await env.drain(limit=2000)
    return taken - first


# QUARANTINE THRESHOLD

@cocotb.test()
async def quarantine_threshold(dut):
    env = await setup(dut, scripted=("b",))
    await env.bring_up()
    timeout = 2000
    threshold = 3
    await env.csr_write("a", R_TAG_TIMEOUT, timeout)
    await env.csr_write("a", R_QUAR_THRESH, threshold)
    rows = [0x49000, 0x49400, 0x49800]
    env.slave["b"].read_if.hold_rows.update(raddr >> 8 for raddr in rows)
    reads = []
    for index, raddr in enumerate(rows):
        env.fuzzy["a"] = True
        env.req["a"].read(env.remote("a", raddr), length=1, arid=1 + index)
        await env.cycles(20)
        env.fuzzy["a"] = False
        reads.append(env.r_expect["a"][1 + index][-1])
        # an ordinary write between the reads completes as usual
        env.req["a"].write(env.remote("a", raddr + 0x200), full_row(env.rng), awid=8)
        await env.cycles(500)

    # each timeout below the threshold quarantines one tag and leaves the link up
    access = None
    for index, txn in enumerate(reads):
        while not txn.done:
            await env.cycles(8)
        if index < threshold - 1:
            await env.cycles(40)
            count = await quarantined(env, "a")
            if count != index + 1:
                env.error(f"a: STATUS.QUARANTINED {count} after timeout {index + 1}")
            if await env.link_state_of("a") != LINK_ACTIVE:
                env.error(f"a: link left ACTIVE after timeout {index + 1}, QUAR_THRESH {threshold}")
            if index == threshold - 2:
                await clear_status(env, "a")
                access = FirstCycleAccess(env, "a", 0x4A000, random.Random(3))
                marks = before_fault(env)
    for index, txn in enumerate(reads):
        waited = txn.r_cycle - txn.cycle
        if txn.status != ST_SLVERR or not timeout + 1 <= waited <= timeout + env.tags + 5 + 16:
            env.error(f"a: read {index} completed with {txn.status} {waited} cycles after its AR")
    await access.check()
    await env.cycles(40)
    await expect_status(env, "a", uncor=1 << ERRU_QUARANTINE, cor_has=(ERRC_TIMEOUT,))
    first = await env.csr_read("a", R_FIRST_ERR)
    # the third timeout and the threshold may be recorded in one cycle or in two
    if first not in (FIRST_VALID | FIRST_UNCOR | ERRU_QUARANTINE, FIRST_VALID | ERRC_TIMEOUT):
        env.error(f"a: FIRST_ERR {first:#010x} after the quarantine threshold")
    if env.pulses["a"]["err_uncor"] != 1:
        env.error(f"a: {env.pulses['a']['err_uncor']} err_uncor pulses, expected one for QUARANTINE")
    await expect_counter(env, "a", "TIMEOUT", threshold)
    await expect_counter(env, "a", "LINK_RESET", 1)

    # the held reads were in flight on b's m_axi at the link reset, so b drops their responses
    await back_up(env, marks)
    await expect_status(env, "b", uncor=0, cor_has=(ERRC_PEER_RESET,))
    await expect_counter(env, "b", "LINK_RESET", 1)
    for raddr in rows:
        env.slave["b"].read_if.release(raddr >> 8)
    await env.cycles(300)
    await expect_counter(env, "b", "RSP_DROP", threshold)
    await expect_counter(env, "a", "LATE_RSP", 0)
    _, uncor = await expect_status(env, "a")
    if uncor & ~(1 << ERRU_QUARANTINE):
        env.error(f"a: ERR_UNCOR_STATUS {uncor:#x} after the dropped responses")
    await traffic_both(env, 30)
    await env.finish()


# RETRY LIMIT

class SeqCorrupter:
    """Corrupts chosen new protocol flits of one sender, and their replays up to a number of
    transmissions (None for every one)."""

    def __init__(self, env, sender):
        self.env = env
        self.sender = sender
        self.targets = {}
        self.armed = None
        self.sent = {}
        self.replays = {}
        env.link.corrupt_when(sender, self.select)

    def arm(self, times=None):
        """The next new protocol flit with a message is corrupted `times` times, every time if None."""
        self.armed = times or FOREVER

    def select(self, record):
        flit = record.flit
        if flit.ftype != codec.FT_PROT:
            return False
        seq = flit.seq
        if flit.replayed:
            if seq in self.targets:
                self.replays[seq] = self.replays.get(seq, 0) + 1
        elif self.armed is not None and record.messages:
            self.targets[seq] = self.armed
            self.armed = None
        if seq not in self.targets:
            return False
        count = self.sent.get(seq, 0) + 1
        self.sent[seq] = count
        return count <= self.targets[seq]

    def stop(self):
        self.env.link.corrupt_when(self.sender, None)


@cocotb.test()
async def retry_limit(dut):
    env = await setup(dut)
    await env.bring_up()
    limit = 2
    await env.csr_write("a", R_RETRY_LIMIT, limit)
    await env.csr_write("b", R_NAK_TIMER, 300)
    corrupter = SeqCorrupter(env, "a")
    rng = random.Random(env.rng.getrandbits(32))

    # a flit lost twice: the first replay is no retry and the second is the only retry
    for event in range(4):
        replays = await env.csr_read("a", R_CNT["REPLAY"])
        corrupter.arm(2)
        for index in range(3):
            env.req["a"].write(env.remote("a", 0x43000 + 0x100 * (4 * event + index)), full_row(rng), awid=2)
        await env.drain(limit=20000)
        await env.cycles(200)
        after = await env.csr_read("a", R_CNT["REPLAY"])
        seq = list(corrupter.targets)[-1] if corrupter.targets else None
        if seq is None:
            env.error(f"event {event}: no flit from a was corrupted")
            continue
        env.log.info(f"event {event}: flit {seq} corrupted twice, replayed {corrupter.replays.get(seq, 0)} "
                     f"times, CNT_REPLAY {replays} to {after}")
        if corrupter.replays.get(seq, 0) != 2 or after - replays != 2:
            env.error(f"event {event}: flit {seq} replayed {corrupter.replays.get(seq, 0)} times, CNT_REPLAY "
                      f"rose by {after - replays}, expected 2")
    await expect_counter(env, "a", "LINK_RESET", 0)
    await expect_status(env, "a", uncor=0)
    if await env.link_state_of("a") != LINK_ACTIVE:
        env.error("a: link left ACTIVE with one retry per lost flit")

    # a flit lost for good: RETRY_LIMIT retries after the first replay reset the link
    await clear_status(env, "a")
    await clear_status(env, "b")
    before = await env.csr_read("a", R_CNT["REPLAY"])
    pulses = env.pulses["a"]["err_uncor"]
    access = FirstCycleAccess(env, "a", 0x4C000, random.Random(9))
    marks = before_fault(env)
    env.fuzzy["a"] = True
    corrupter.arm()
    env.req["a"].write(env.remote("a", 0x44000), full_row(rng), awid=3)
    env.req["a"].read(env.remote("a", 0x44100), length=1, arid=3)
    await access.check()
    seq = list(corrupter.targets)[-1]
    corrupter.stop()
    sent = corrupter.replays.get(seq, 0)
    env.log.info(f"a: flit {seq} replayed {sent} times before the link reset in cycle {access.reset_cycle}")
    if sent not in (limit, limit + 1):
        env.error(f"a: flit {seq} replayed {sent} times before the link reset, expected {limit + 1} replay "
                  f"starts with RETRY_LIMIT {limit}")
    await expect_counter(env, "a", "REPLAY", before + limit + 1)
    await env.cycles(20)
    await expect_status(env, "a", uncor=1 << ERRU_RETRY_LIMIT)
    first = await env.csr_read("a", R_FIRST_ERR)
    if first != FIRST_VALID | ERRC_REPLAY:
        env.error(f"a: FIRST_ERR {first:#010x}, expected the first replay after clearing")
    if env.pulses["a"]["err_uncor"] != pulses + 1:
        env.error(f"a: {env.pulses['a']['err_uncor'] - pulses} err_uncor pulses for RETRY_LIMIT")
    await back_up(env, marks)
    await expect_counter(env, "a", "LINK_RESET", 1)
    await expect_counter(env, "b", "LINK_RESET", 1)
    await expect_status(env, "b", uncor=0, cor_has=(ERRC_BAD_FLIT, ERRC_PEER_RESET))
    await traffic_both(env, 30)
    await env.finish()


# LINK LOSS

@cocotb.test()
async def link_loss_mid_burst(dut):
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    traffic_b = cocotb.start_soon(Traffic(env, "b", random.Random(rng.getrandbits(32))).run(40))
    await env.cycles(100)

    # a 16-piece read and the first half of a 16-piece write, then pcs_link_up falls
    await RisingEdge(env.ports["a"].clk)
    set_ar(env, "a", 0x4D000, 4, length=31)
    await hold_until_taken(env, "a", "s_axi_arvalid", "s_axi_arready")
    raddr = 0x4E000
    beats = [(rng.getrandbits(1024), (1 << 128) - 1) for _ in range(32)]
    set_aw(env, "a", raddr, 5, length=31)
    await hold_until_taken(env, "a", "s_axi_awvalid", "s_axi_awready")
    await drive_w(env, "a", beats, 0, 16)
    write = env.b_expect["a"][5][-1]
    read = env.r_expect["a"][4][-1]
    await env.cycles(12)
    marks = before_fault(env)
    access = FirstCycleAccess(env, "a", 0x4F000, random.Random(4), w_before=(beats, 16))
    env.link.link_up["a"] = 0
    down_cycle = env.now("a")
    await env.cycles(150)
    env.link.link_up["a"] = 1
    await access.check()
    env.log.info(f"a: pcs_link_up low from cycle {down_cycle}, link reset in cycle {access.reset_cycle}")
    await traffic_b
    await env.drain(limit=30000)
    if not write.done or write.status != ST_SLVERR:
        env.error(f"a: the cut write burst completed with {write.status}")
    elif access.aw_cycle is not None and write.b_cycle <= write.wcycles[-1]:
        env.error("a: the cut write's B came before its WLAST")
    if not read.done:
        env.error("a: the cut read burst never completed")
    await expect_status(env, "a", uncor=1 << ERRU_LINK_DOWN)
    first = await env.csr_read("a", R_FIRST_ERR)
    if first != FIRST_VALID | FIRST_UNCOR | ERRU_LINK_DOWN:
        env.error(f"a: FIRST_ERR {first:#010x}, expected LINK_DOWN")
    await back_up(env, marks)
    await expect_counter(env, "a", "LINK_RESET", 1)
    await expect_counter(env, "b", "LINK_RESET", 1)
    await expect_status(env, "b", uncor=0, cor_has=(ERRC_PEER_RESET,))
    await traffic_both(env, 30)
    await env.finish()


async def link_loss_mid_replay(dut, lost):
    """One corrupted flit from a under write load; pcs_link_up of `lost` falls while a replays."""
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    corrupter = SeqCorrupter(env, "a")
    state = {"cycle": None}

    def on_replay(record):
        if record.side == "a" and record.flit.replayed and state["cycle"] is None:
            state["cycle"] = record.cycle
            state["seq"] = record.flit.seq
            env.link.link_up[lost] = 0
    env.link.tx_listeners.append(on_replay)
    task_a = cocotb.start_soon(Traffic(env, "a", random.Random(rng.getrandbits(32)), full_rows=True)
                               .run(80, outstanding=24))
    task_b = cocotb.start_soon(Traffic(env, "b", random.Random(rng.getrandbits(32))).run(40))
    await env.cycles(150)
    marks = before_fault(env)
    corrupter.arm(1)
    for _ in range(2000):
        if state["cycle"] is not None:
            break
        await env.cycles(1)
    if state["cycle"] is None:
        env.error("a: no replay after the corrupted flit")
    else:
        env.log.info(f"a: replay from flit {state['seq']} at cycle {state['cycle']}, pcs_link_up of {lost} "
                     f"low from then on")
    env.link.tx_listeners.remove(on_replay)
    env.link_state[lost] = LINK_DOWN
    await env.cycles(120)
    replayed = [r for r in env.link.tx_log["a"] if r.flit.replayed and r.cycle >= (state["cycle"] or 0)]
    env.link.link_up[lost] = 1
    env.log.info(f"a: {len(replayed)} replayed flits sent from the replay start")
    await task_a
    await task_b
    await env.drain(limit=40000)
    await back_up(env, marks)
    await expect_status(env, lost, uncor=1 << ERRU_LINK_DOWN)
    other = PEER[lost]
    await expect_status(env, other, uncor=0, cor_has=(ERRC_PEER_RESET,))
    for side in ("a", "b"):
        await expect_counter(env, side, "LINK_RESET", 1)
    await traffic_both(env, 30)
    await env.finish()


@cocotb.test()
async def link_loss_mid_replay_sender(dut):
    await link_loss_mid_replay(dut, "a")


@cocotb.test()
async def link_loss_mid_replay_receiver(dut):
    await link_loss_mid_replay(dut, "b")


# LINK_EN CLEARED

@cocotb.test()
async def link_en_cleared(dut):
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    task_b = cocotb.start_soon(Traffic(env, "b", random.Random(rng.getrandbits(32))).run(50))
    task_a = cocotb.start_soon(Traffic(env, "a", random.Random(rng.getrandbits(32))).run(30))
    await task_a
    await sources_idle(env, "a")
    marks = before_fault(env)
    for index in range(12):
        env.req["a"].read(env.remote("a", 0x46000 + 0x100 * index), length=1, arid=index % 4)
    await sources_idle(env, "a")
    access = FirstCycleAccess(env, "a", 0x47000, random.Random(6))
    await env.csr_write("a", R_CTRL, CTRL_ROOT)
    await access.check()
    await env.cycles(400)
    if await env.link_state_of("a") != LINK_DOWN:
        env.error("a: link not DOWN with LINK_EN clear")
    sent = [r for r in env.link.tx_log["a"] if r.cycle > (access.reset_cycle or 0) + 2]
    if sent:
        env.error(f"a: {len(sent)} flits sent with LINK_EN clear, first at cycle {sent[0].cycle}")
    await expect_status(env, "a", cor=0, uncor=0)
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT)
    await task_b
    await env.drain(limit=30000)
    await back_up(env, marks)
    await expect_counter(env, "a", "LINK_RESET", 1)
    await expect_counter(env, "b", "LINK_RESET", 1)
    await expect_status(env, "b", uncor=0, cor_has=(ERRC_PEER_RESET,))
    await traffic_both(env, 30)
    await env.finish()


# TIMEOUTS OF WRITES AND ATOMICS

@cocotb.test()
async def write_timeout_late(dut):
    env = await setup(dut)
    await env.bring_up()
    timeout = 2500
    await env.csr_write("a", R_TAG_TIMEOUT, timeout)
    rng = random.Random(env.rng.getrandbits(32))
    slave = env.slave["b"]
    slave.write_if.b_channel.pause = True
    env.fuzzy["a"] = True
    env.req["a"].write(env.remote("a", 0x48000), full_row(rng), awid=6)
    value = rng.getrandbits(64)
    env.req["a"].write(env.remote("a", 0x48108), [(value << 64, 0xFF << 8)], awid=7, size=3, atop=ATOP_LOAD)
    await env.cycles(100)
    env.fuzzy["a"] = False
    write = env.b_expect["a"][6][-1]
    atomic = env.b_expect["a"][7][-1]
    await env.cycles(timeout + env.tags + 100)
    for name, txn in (("write", write), ("atomic", atomic)):
        if not txn.done or txn.status != ST_SLVERR:
            env.error(f"a: the held {name} did not time out with SLVERR")
            continue
        waited = txn.b_cycle - txn.wcycles[-1]
        env.log.info(f"a: {name} SLVERR B {waited} cycles after its last W beat")
        if not timeout + 1 <= waited <= timeout + env.tags + 5 + 16:
            env.error(f"a: {name} timed out {waited} cycles after its handshake, TAG_TIMEOUT {timeout}")
    if await quarantined(env, "a") != 2:
        env.error("a: STATUS.QUARANTINED is not 2 while the write and the atomic wait")
    await expect_counter(env, "a", "TIMEOUT", 2)

    # the late responses are dropped, counted and free their tags
    env.unknown_rows["b"].update({0x480, 0x481})
    slave.write_if.b_channel.pause = False
    await env.cycles(400)
    await expect_counter(env, "a", "LATE_RSP", 2)
    await expect_status(env, "a", uncor=0, cor_has=(ERRC_TIMEOUT, ERRC_LATE_RSP))
    if await quarantined(env, "a"):
        env.error("a: tags still quarantined after the late responses")
    env.resync_unknown()
    await traffic_both(env, 30)
    await env.finish()


# WINDOWS AND PERMISSIONS

WINDOW_BASE = 0x200000
WINDOW_SPAN = 0x10000


def permission_windows():
    """Every combination of R, W and A, an invalid entry, a non-coherent window, an empty one
    (limit below base) and a window of one row."""
    def base(index):
        # edges in the middle of a 4 KiB page, so bursts may cross them
        return WINDOW_BASE + WINDOW_SPAN * index + 0x800
    table = [Window(base(0), base(0) + WINDOW_SPAN - 1, valid=False)]
    for perms in range(8):
        table.append(Window(base(1 + perms), base(1 + perms) + WINDOW_SPAN - 1, r=bool(perms & 1),
                            w=bool(perms & 2), a=bool(perms & 4)))
    table.append(Window(base(9), base(9) + WINDOW_SPAN - 1, noncoh=True))
    table.append(Window(base(10) + 0x100, base(10)))
    table.append(Window(base(11) + 0x800, base(11) + 0x800))
    table.append(Window(1 << 45, (1 << 45) + WINDOW_SPAN - 1, w=False))
    return table


def request_kinds(rng):
    """(name, issue) for each request kind; issue(env, side, raddr, axid) queues it."""
    def read(env, side, raddr, axid):
        env.req[side].read(env.remote(side, raddr), length=1, arid=axid)

    def read_narrow(env, side, raddr, axid):
        env.req[side].read(env.remote(side, raddr + 0x44), length=3, arid=axid, size=2)

    def write(env, side, raddr, axid):
        env.req[side].write(env.remote(side, raddr), full_row(rng), awid=axid)

    def write_partial(env, side, raddr, axid):
        env.req[side].write(env.remote(side, raddr + 0x80), [(rng.getrandbits(1024), rng.getrandbits(128))],
                            awid=axid)

    def atomic(atop, size, offset):
        def issue(env, side, raddr, axid):
            nbytes = 1 << size
            block = (raddr + offset) % 128 & ~(nbytes - 1)
            data = rng.getrandbits(1024)
            env.req[side].write(env.remote(side, raddr + offset), [(data, ((1 << nbytes) - 1) << block)],
                                awid=axid, size=size, atop=atop)
        return issue
    return [
        ("read", read), ("read_narrow", read_narrow), ("write", write), ("write_partial", write_partial),
        ("atomic_store", atomic(ATOP_STORE | 0, 3, 0x10)), ("atomic_load", atomic(ATOP_LOAD | 4, 2, 0x24)),
        ("atomic_swap", atomic(ATOP_SWAP, 3, 0x38)), ("atomic_compare", atomic(ATOP_COMPARE, 4, 0x50)),
    ]


@cocotb.test()
async def window_permissions(dut):
    env = await setup(dut)
    table = permission_windows()
    for side in ("a", "b"):
        for index, window in enumerate(table):
            await env.set_window(side, index, window)
    await env.bring_up(windows=False, fill=False)
    rng = random.Random(env.rng.getrandbits(32))
    kinds = request_kinds(rng)

    # rows: first, last and one past the end of every window, and the row before the one-row window
    rows = []
    for window in table:
        rows += [window.base >> 8, window.limit >> 8, (window.limit >> 8) + 1]
    rows.append((table[11].base >> 8) - 1)
    rows = sorted(set(rows))
    for side in ("a", "b"):
        for row in rows:
            data = env.rng.randbytes(256)
            env.mem[side].mem.write(row << 8, data)
            env.model.memory[side].write(row << 8, data)

    expected_refused = {"a": 0, "b": 0}
    statuses = {"a": set(), "b": set()}
    for side in ("a", "b"):
        peer = PEER[side]
        for axid, (name, issue) in enumerate(kinds):
            kind = "read" if name.startswith("read") else "atomic" if name.startswith("atomic") else "write"
            for row in rows:
                status = env.model.completer_status(peer, row, kind)
                statuses[side].add(status)
                expected_refused[peer] += status != ST_OKAY
                issue(env, side, row << 8, 0x10 + axid)
            # one kind at a time, so reads and atomics see the model's memory
            await env.drain(limit=10000)
    for side in ("a", "b"):
        if statuses[side] != {ST_OKAY, ST_SLVERR, ST_DECERR}:
            env.error(f"{side}: requests cover statuses {statuses[side]} only")

    # two-row bursts across the edges of the W-only and R-only windows; a write takes the worst
    # status of its pieces and a read keeps each piece's own
    for side in ("a", "b"):
        peer = PEER[side]
        for axid, window in ((0x20, table[3]), (0x21, table[2]), (0x22, table[11])):
            last = window.limit >> 8
            env.req[side].write(env.remote(side, last << 8), [(rng.getrandbits(1024), (1 << 128) - 1)
                                                              for _ in range(4)], awid=axid)
            env.req[side].read(env.remote(side, last << 8), length=3, arid=axid)
            for row in (last, last + 1):
                for kind in ("read", "write"):
                    expected_refused[peer] += env.model.completer_status(peer, row, kind) != ST_OKAY
        await env.drain(limit=5000)
    for side in ("a", "b"):
        await expect_counter(env, side, "REFUSED", expected_refused[side])
        await expect_status(env, side, cor=0, uncor=0)
    await env.finish()


# MANAGEMENT MESSAGES

def last_count(env, side, channel):
    """The count of one channel in the last credit unit the side sent since its last link reset."""
    resets = env.link_resets[side]
    for record in reversed(env.link.tx_log[side]):
        if resets and record.cycle <= resets[-1]:
            break
        flit = record.flit
        if flit.cu and flit.ftype != codec.FT_INIT:
            return codec.unpack_credit_unit(flit.units[0])[channel]
    return 0


def chain(env, sender, mutate):
    """Several rewrites of one sender's flits, applied in turn."""
    chains = env.__dict__.setdefault("mutate_chains", {})
    if sender not in chains:
        chains[sender] = []

        def run(record):
            changed = None
            for step in chains[sender]:
                result = step(record)
                if result is not None:
                    changed = result
                    record.flit = result
            return changed
        env.link.mutate_when(sender, run)
    chains[sender].append(mutate)


class MgtInjector:
    """Writes management messages, or other messages of one channel, into a sender's protocol flits
    after their last message, and hides from the sender the credits its peer frees for them."""

    def __init__(self, env, sender, spacing=40, channel="mgt"):
        self.env = env
        self.channel = channel
        self.resets = len(env.link_resets[PEER[sender]])
        self.sender = sender
        self.receiver = PEER[sender]
        self.spacing = spacing
        self.queue = []
        self.done = []
        self.injected = 0
        self.last_cycle = -10000
        self.base = None
        self.shown = 0
        self.seen = last_count(env, self.receiver, channel)
        chain(env, sender, self._inject)
        chain(env, self.receiver, self._hide)

    def send(self, units, close=False, select=None):
        self.queue.append((list(units), close, select))

    def _inject(self, record):
        flit = record.flit
        if not self.queue or flit.ftype != codec.FT_PROT or flit.replayed:
            return None
        units, close, select = self.queue[0]
        parser = self.env.link.tx_parser[self.sender]
        if parser.open or not record.messages or any(m.op == codec.OP_MGT for m in record.messages):
            return None
        if select is not None and not select(record):
            return None
        if not close and record.cycle - self.last_cycle < self.spacing:
            return None
        used = parser.last_end
        if used is None or used + len(units) > codec.UNITS - 1:
            return None
        self.queue.pop(0)
        changed = codec.flit_from_bytes(flit.to_bytes())
        for offset, unit in enumerate(units):
            changed.units[used + 1 + offset] = unit
        self.injected += 1
        self.last_cycle = record.cycle
        self.done.append((record.cycle, flit.seq, units))
        self.env.log.info(f"{self.sender}: wrote units {[hex(u) for u in units]} into flit {flit.seq} from "
                          f"unit {used + 1}, cycle {record.cycle}")
        return changed.reseal()

    def _hide(self, record):
        flit = record.flit
        resets = len(self.env.link_resets[self.receiver])
        if resets != self.resets:
            # credit counts start again from zero
            self.resets = resets
            self.base = None
            self.injected = 0
            self.shown = 0
            self.seen = 0
        if not flit.cu or flit.ftype == codec.FT_INIT:
            return None
        counts = codec.unpack_credit_unit(flit.units[0])
        if self.base is None:
            if not self.injected:
                self.seen = counts[self.channel]
                return None
            self.base = self.seen
        freed = (counts[self.channel] - self.base) % codec.SEQ_MOD
        # freed = legitimate + injected entries freed; never show more than the legitimate ones
        self.shown = max(self.shown, freed - self.injected)
        shown = (self.base + self.shown) % codec.SEQ_MOD
        if shown == counts[self.channel]:
            return None
        changed = codec.flit_from_bytes(flit.to_bytes())
        counts[self.channel] = shown
        changed.units[0] = codec.pack_credit_unit(counts)
        return changed.reseal()

    async def wait(self, limit=20000):
        start = self.env.now(self.sender)
        while self.queue and self.env.now(self.sender) - start < limit:
            await self.env.cycles(4, self.sender)
        if self.queue:
            self.env.error(f"{self.sender}: {len(self.queue)} management messages never written into a flit")
            self.queue.clear()


async def keep_sending(env, side, stop):
    """Reads to the peer, so the side keeps sending protocol flits."""
    traffic = Traffic(env, side, random.Random(env.rng.getrandbits(32)), regions=[("rw", 1)])
    while not stop["done"]:
        await traffic.run(8, write=False)


def mgt_sent(env, side, mtype, after):
    return [m for r in env.link.tx_log[side] if r.cycle > after for m in r.messages
            if m.op == codec.OP_MGT and m["mtype"] == mtype]


@cocotb.test()
async def mgt_poison_every_type(dut):
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    caps = [await env.csr_read("b", r) for r in (R_PEER_CAP0_LO, R_PEER_CAP0_HI, R_PEER_CAP1_LO, R_PEER_CAP1_HI)]
    injector = MgtInjector(env, "a")
    stop = {"done": False}
    sender = cocotb.start_soon(keep_sending(env, "a", stop))
    start = env.now("a")

    # every known type poisoned, with its payload
    poisoned = [
        codec.encode_mgt(codec.MT_CAP_REQ, index=0, poisoned=True),
        codec.encode_mgt(codec.MT_CAP_RSP, index=1, payload=[rng.getrandbits(64)], poisoned=True, last=True),
        codec.encode_mgt(codec.MT_RSTPREP_REQ, poisoned=True),
        codec.encode_mgt(codec.MT_RSTPREP_RSP, poisoned=True),
        codec.encode_mgt(codec.MT_TSYNC_REQ, index=3, poisoned=True),
        codec.encode_mgt(codec.MT_TSYNC_RSP, index=3, payload=[rng.getrandbits(64) for _ in range(3)],
                         poisoned=True),
    ]
    # unknown types with 0 to 3 payload units; the payload would be a reserved opcode if read as a header
    unknown = [codec.encode_mgt(mtype, index=7, payload=[0xF | rng.getrandbits(60) << 4 for _ in range(count)])
               for mtype, count in ((0x00, 0), (0x05, 1), (0x12, 2), (0xFF, 3))]
    for units in poisoned + unknown:
        injector.send(units)
    await injector.wait()
    await env.cycles(300)
    await expect_counter(env, "b", "MGT_POISON", len(poisoned))
    await expect_counter(env, "b", "MGT_UNKNOWN", len(unknown))
    await expect_status(env, "b", cor=1 << ERRC_MGT_POISON, uncor=0)
    first = await env.csr_read("b", R_FIRST_ERR)
    if first != FIRST_VALID | ERRC_MGT_POISON:
        env.error(f"b: FIRST_ERR {first:#010x}, expected MGT_POISON")
    if env.pulses["b"]["err_cor"] != len(poisoned):
        env.error(f"b: {env.pulses['b']['err_cor']} err_cor pulses for {len(poisoned)} poisoned messages")
    status = await env.csr_read("b", R_STATUS)
    if status & 7 != LINK_ACTIVE or status >> 3 & 1:
        env.error(f"b: STATUS {status:#x} after a poisoned RSTPREP_REQ, expected ACTIVE and RSTPREP_RX clear")
    got = [await env.csr_read("b", r) for r in (R_PEER_CAP0_LO, R_PEER_CAP0_HI, R_PEER_CAP1_LO, R_PEER_CAP1_HI)]
    if got != caps:
        env.error(f"b: PEER_CAP registers changed by a poisoned CAP_RSP: {caps} to {got}")
    for name, addr in R_CNT_TSYNC.items():
        await expect_counter(env, "b", f"TSYNC_{name}", 0, addr=addr)
    answered = [m for r in env.link.tx_log["b"] if r.cycle > start for m in r.messages if m.op == codec.OP_MGT]
    if answered:
        env.error(f"b: sent {answered[:3]} after dropped management messages")

    # masked, the status bit is still recorded but gives no pulse and no irq
    await clear_status(env, "b")
    await env.csr_write("b", R_ERR_COR_MASK, 1 << ERRC_MGT_POISON)
    pulses = env.pulses["b"]["err_cor"]
    injector.send(codec.encode_mgt(codec.MT_CAP_REQ, index=1, poisoned=True))
    await injector.wait()
    await env.cycles(200)
    await expect_counter(env, "b", "MGT_POISON", len(poisoned) + 1)
    await expect_status(env, "b", cor=1 << ERRC_MGT_POISON)
    if env.pulses["b"]["err_cor"] != pulses:
        env.error("b: err_cor pulse for a masked MGT_POISON")
    if int(env.dut.b_irq.value):
        env.error("b: irq high with MGT_POISON masked")
    await env.csr_write("b", R_ERR_COR_MASK, 0)
    stop["done"] = True
    await sender
    if await env.link_state_of("b") != LINK_ACTIVE:
        env.error("b: link left ACTIVE after the management messages")
    await env.finish()


# TIME SYNC STALE MESSAGES

@cocotb.test()
async def tsync_stale(dut):
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    to_b = MgtInjector(env, "a")
    to_a = MgtInjector(env, "b")
    stop = {"done": False}
    senders = [cocotb.start_soon(keep_sending(env, side, stop)) for side in ("a", "b")]

    def payload():
        return [rng.getrandbits(64) for _ in range(3)]

    # endpoint: a request, and a response with no exchange open
    to_b.send(codec.encode_mgt(codec.MT_TSYNC_REQ, index=5))
    to_b.send(codec.encode_mgt(codec.MT_TSYNC_RSP, index=6, payload=payload()))
    # root: a response
    to_a.send(codec.encode_mgt(codec.MT_TSYNC_RSP, index=7, payload=payload()))
    await to_b.wait()
    await to_a.wait()
    await env.cycles(300)
    await expect_counter(env, "b", "TSYNC_STALE", 2, addr=R_CNT_TSYNC["STALE"])
    await expect_counter(env, "a", "TSYNC_STALE", 1, addr=R_CNT_TSYNC["STALE"])
    await expect_counter(env, "a", "TSYNC_DONE", 0, addr=R_CNT_TSYNC["DONE"])

    # root answers a request with its number; the answer is stale at the endpoint, which has none open
    mark = env.now("a")
    to_a.send(codec.encode_mgt(codec.MT_TSYNC_REQ, index=0x21))
    await to_a.wait()
    await env.cycles(300)
    answers = mgt_sent(env, "a", codec.MT_TSYNC_RSP, mark)
    if [m["index"] for m in answers] != [0x21] or any(m["plen"] != 3 for m in answers):
        env.error(f"a: answered the request with {answers}, expected one TSYNC_RSP number 0x21")
    await expect_counter(env, "a", "TSYNC_DONE", 1, addr=R_CNT_TSYNC["DONE"])
    number = await env.csr_read("a", R_TSYNC_STATUS) & 0xFF
    if number != 0x21:
        env.error(f"a: TSYNC_STATUS number {number:#x}, expected the last request answered (0x21)")
    await expect_counter(env, "b", "TSYNC_STALE", 3, addr=R_CNT_TSYNC["STALE"])

    # two requests in consecutive flits: answered, or dropped by the busy root and counted stale
    mark = env.now("a")
    to_a.send(codec.encode_mgt(codec.MT_TSYNC_REQ, index=0x30))
    to_a.send(codec.encode_mgt(codec.MT_TSYNC_REQ, index=0x31), close=True)
    await to_a.wait()
    await env.cycles(300)
    answers = mgt_sent(env, "a", codec.MT_TSYNC_RSP, mark)
    done = await env.csr_read("a", R_CNT_TSYNC["DONE"]) - 1
    stale = await env.csr_read("a", R_CNT_TSYNC["STALE"]) - 1
    env.log.info(f"a: two close requests gave answers {[m['index'] for m in answers]}, {stale} stale")
    if done + stale != 2 or len(answers) != done or not answers or answers[0]["index"] != 0x30:
        env.error(f"a: {len(answers)} answers {answers}, CNT_TSYNC_DONE +{done}, CNT_TSYNC_STALE +{stale} "
                  f"for two requests")
    await expect_counter(env, "b", "TSYNC_STALE", 3 + len(answers), addr=R_CNT_TSYNC["STALE"])
    for side in ("a", "b"):
        await expect_counter(env, side, "TSYNC_LOST", 0, addr=R_CNT_TSYNC["LOST"])
        status = await env.csr_read(side, R_TSYNC_STATUS)
        if status >> 8 & 3:
            env.error(f"{side}: TSYNC_STATUS {status:#x}, no exchange may be open or locked")
        await expect_status(env, side, cor=0, uncor=0)
    if int(env.dut.b_tb_locked.value):
        env.error("b: tb_locked set by stale messages")
    stop["done"] = True
    for task in senders:
        await task
    await env.finish()


# PROTOCOL ERRORS

@cocotb.test()
async def protocol_errors(dut):
    """Flits from a rewritten on the wire so that b finds a protocol error in each. Every case is a
    link reset with PROTOCOL at b and PEER_RESET at a."""
    env = await setup(dut)
    await env.bring_up()
    # tags outstanding at each link reset come back after RESET_QUAR, which must exceed the peer's
    # RESP_LIFETIME plus one
    for side in ("a", "b"):
        await env.csr_write(side, R_RESP_LIFETIME, 1)
        await env.csr_write(side, R_RESET_QUAR, 3)
    injector = MgtInjector(env, "a")
    stop = {"done": False}
    sender = cocotb.start_soon(keep_sending(env, "a", stop))
    stray = 0x77700

    def ends_read(record):
        return any(m.op in codec.READS for m in record.messages)
    grant = codec.encode_grant(0x3FF, 1, {"req": 1, "rsp": 1, "dat": 1, "mgt": 1})
    cases = [
        ("reserved opcode", [0xE], None),
        ("GRANT after the bootstrap", grant, None),
        ("two MGT in one flit", codec.encode_mgt(0x7E) + codec.encode_mgt(0x7D), None),
        ("two reads ending in one flit", codec.encode_read(0x3F, 0x005, 0x009, stray), ends_read),
    ]
    for index, (name, units, select) in enumerate(cases):
        for side in ("a", "b"):
            await clear_status(env, side)
        resets = {side: await env.csr_read(side, R_CNT["LINK_RESET"]) for side in ("a", "b")}
        marks = before_fault(env)
        access = FirstCycleAccess(env, "b", 0x45000 + 0x200 * index, random.Random(index)) if index == 0 else None
        injector.send(units, select=select)
        await injector.wait()
        if access is not None:
            await access.check()
        await env.cycles(100)
        env.log.info(f"case {name}: b status {await env.csr_read('b', R_STATUS):#x}")
        await expect_status(env, "b", uncor=1 << ERRU_PROTOCOL)
        first = await env.csr_read("b", R_FIRST_ERR)
        if first != FIRST_VALID | FIRST_UNCOR | ERRU_PROTOCOL:
            env.error(f"case {name}: b FIRST_ERR {first:#010x}, expected PROTOCOL")
        await back_up(env, marks)
        await expect_status(env, "a", uncor=0, cor_has=(ERRC_PEER_RESET,))
        for side in ("a", "b"):
            await expect_counter(env, side, "LINK_RESET", resets[side] + 1)
    stop["done"] = True
    await sender
    issued = [hex(addr) for _, _, addr, _ in env.m_axi_issues["b"] if addr >> 8 == stray >> 8]
    if issued:
        env.error(f"b: issued the read of a flit that broke the per-flit cap on m_axi ({issued})")
    # the link model cannot parse the reserved opcode b received either
    env.link.errors = [text for text in env.link.errors if "received reserved opcode" not in text]
    await env.drain()
    env.resync_unknown()
    await traffic_both(env, 30)
    await env.finish()


# RST OF THE ROOT ALONE

@cocotb.test()
async def rst_root_alone(dut):
    """rst of a (the root) alone under traffic both ways; a read and a write offered in the first
    cycle after rst falls complete with SLVERR, and b sees the peer reset."""
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    task_b = cocotb.start_soon(Traffic(env, "b", random.Random(rng.getrandbits(32))).run(60))
    task_a = cocotb.start_soon(Traffic(env, "a", random.Random(rng.getrandbits(32))).run(30))
    await task_a
    await env.cycles(30)
    marks = before_fault(env)
    env.void_requester("a")
    port = env.ports["a"]
    await RisingEdge(port.clk)
    port.rst.value = 1
    env.link_state["a"] = LINK_DOWN
    await env.cycles(6, "a")
    await RisingEdge(port.clk)
    port.rst.value = 0
    first = env.now("a") + 1
    set_ar(env, "a", 0x46800, 0x61)
    set_aw(env, "a", 0x46900, 0x62)
    reader = cocotb.start_soon(hold_until_taken(env, "a", "s_axi_arvalid", "s_axi_arready"))
    writer = cocotb.start_soon(hold_until_taken(env, "a", "s_axi_awvalid", "s_axi_awready"))
    await drive_w(env, "a", full_row(rng))
    ar_cycle = await reader
    aw_cycle = await writer
    env.log.info(f"a: first cycle after rst {first}, AR taken in {ar_cycle}, AW in {aw_cycle}")
    await env.cycles(50)
    for kind, axid, cycle in (("read", 0x61, ar_cycle), ("write", 0x62, aw_cycle)):
        done = [t for t in env.completed["a"] if t.kind == kind and t.axid == axid and t.cycle == cycle]
        if not done or done[0].status != ST_SLVERR:
            env.error(f"a: the {kind} offered in the first cycle after rst completed with "
                      f"{done[0].status if done else None}, expected SLVERR")
    for name, addr in (("LINK_RESET", R_CNT["LINK_RESET"]), ("TIMEOUT", R_CNT["TIMEOUT"])):
        if await env.csr_read("a", addr):
            env.error(f"a: CNT_{name} not cleared by rst")
    await expect_status(env, "a", cor=0, uncor=0)

    # software brings a back as root
    await env.program_windows("a")
    await env.csr_write("a", R_AGENT, AGENT["a"] | AGENT["b"] << 16)
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT)
    await task_b
    await env.drain(limit=30000)
    await back_up(env, marks)
    await expect_status(env, "b", uncor=0, cor_has=(ERRC_PEER_RESET,))
    await expect_counter(env, "b", "LINK_RESET", 1)
    await expect_counter(env, "a", "LINK_RESET", 0)
    await traffic_both(env, 30)
    await env.finish()


# HAZARD TABLE FULL

@cocotb.test()
async def hazard_table_full(dut):
    """More atomics to distinct rows than hazard entries against a slow memory, and a read of a held
    row. ATOM_STATUS shows the table full while they run, the read waits on the table and sees the
    atomic's result, and ATOM_PEAK keeps the highest count until it is written."""
    env = await setup(dut, exclusive=True, mem_latency=300)
    await env.bring_up()
    start_serial(env)
    rng = random.Random(env.rng.getrandbits(32))
    entries = 8 if LAYOUT else 32
    count = entries + 4
    base = 0x50000
    env.touched_rows["b"].update(range(base >> 8, (base >> 8) + count))
    memory = env.slave["b"]
    memory.keep_log = True

    def atomic(index):
        raddr = base + index * 0x100 + 8 * rng.randrange(32)
        env.req["a"].write(env.remote("a", raddr), [atomic_beat(rng, raddr, ATOP_LOAD, 3, rng.getrandbits(64))],
                           awid=0x40 + index, size=3, atop=ATOP_LOAD)

    # a full table, then a read of a held row, which leaves REQ ingress and waits at issue
    for index in range(entries):
        atomic(index)
    await env.cycles(150)
    env.req["a"].read(env.remote("a", base), length=1, arid=3)
    await env.cycles(50)
    # more atomics than entries; these wait at the head of REQ ingress
    for index in range(entries, count):
        atomic(index)
    await env.cycles(60)
    status = await env.csr_read("b", R_ATOM_STATUS)
    want = entries << 16 | 1 << 8 | entries
    if status != want:
        env.error(f"b: ATOM_STATUS {status:#x} with more atomics than entries running, expected {want:#x}")
    await env.drain(limit=40000)
    row = base >> 8
    accesses = [(entry[0], entry[1], entry[4], entry[5]) for entry in memory.log if entry[2] >> 8 == row]
    env.log.info(f"b: accesses to the held row on m_axi (cycle, kind, lock, response) {accesses}")
    plain = [cycle for cycle, kind, lock, _ in accesses if kind == "ar" and not lock]
    written = [cycle for cycle, kind, lock, _ in accesses if kind == "write" and lock]
    if len(plain) != 1 or not written or plain[0] <= written[-1]:
        env.error("b: the read of the held row did not wait for the atomic's write")
    await expect_counter(env, "b", "ATOM_WAIT", 1, 1 << 31, addr=R_CNT_ATOM["WAIT"])
    await expect_counter(env, "b", "ATOM_DONE", count, addr=R_CNT_ATOM["DONE"])
    await expect_counter(env, "b", "ATOM_ERR", 0, addr=R_CNT_ATOM["ERR"])
    status = await env.csr_read("b", R_ATOM_STATUS)
    if status != entries << 16:
        env.error(f"b: ATOM_STATUS {status:#x} at rest, expected {entries << 16:#x}")
    peak = await env.csr_read("b", R_ATOM_PEAK)
    if peak != entries:
        env.error(f"b: ATOM_PEAK {peak}, expected {entries}")
    await env.csr_write("b", R_ATOM_PEAK, 0x3F)
    peak = await env.csr_read("b", R_ATOM_PEAK)
    if peak:
        env.error(f"b: ATOM_PEAK {peak} after a write at rest")
    await env.cycles(200)
    await env.finish(drain=False)


# TIME SYNC WITH AN INTERVAL BELOW THE ROUND TRIP

@cocotb.test()
async def tsync_lost_every_exchange(dut):
    """With 2^K below the round trip every exchange is abandoned at the next tick and counted lost,
    and each response comes back stale."""
    env = await setup(dut, delay=100)
    await env.bring_up()
    # J of 0 makes the start-up intervals 2^K as well
    await env.csr_write("b", R_TSYNC_CFG, 7 | TSYNC_EN)
    await env.cycles(3000, "b")
    await env.csr_write("b", R_TSYNC_CFG, 7)
    await env.cycles(1000, "b")
    requests = [m for r in env.link.tx_log["b"] for m in r.messages
                if m.op == codec.OP_MGT and m["mtype"] == codec.MT_TSYNC_REQ]
    answers = [m for r in env.link.tx_log["a"] for m in r.messages
               if m.op == codec.OP_MGT and m["mtype"] == codec.MT_TSYNC_RSP]
    count = len(requests)
    env.log.info(f"b: {count} requests, a: {len(answers)} answers")
    if count < 15 or [m["index"] for m in requests] != [(k + 1) & 0xFF for k in range(count)]:
        env.error(f"b: request numbers {[m['index'] for m in requests][:8]}..., expected 1, 2, 3 and on")
    if [m["index"] for m in answers] != [m["index"] for m in requests]:
        env.error("a: did not answer every request with its number")
    await expect_counter(env, "a", "TSYNC_DONE", count, addr=R_CNT_TSYNC["DONE"])
    await expect_counter(env, "b", "TSYNC_DONE", 0, addr=R_CNT_TSYNC["DONE"])
    await expect_counter(env, "b", "TSYNC_LOST", count - 1, count, addr=R_CNT_TSYNC["LOST"])
    await expect_counter(env, "b", "TSYNC_STALE", count, addr=R_CNT_TSYNC["STALE"])
    status = await env.csr_read("b", R_TSYNC_STATUS)
    if status & 0x3FF != count & 0xFF:
        env.error(f"b: TSYNC_STATUS {status:#x}, expected number {count & 0xFF}, no exchange open, not locked")
    if int(env.dut.b_tb_locked.value):
        env.error("b: tb_locked set with every exchange lost")
    await env.finish()


# REPLAY TIMER RETRIES

@cocotb.test()
async def retry_limit_timer(dut):
    """Every protocol flit of a dropped from some point on, so b sees no gap and sends no NAK. The
    replay timer starts each replay, and with RETRY_LIMIT 1 the first retry resets the link."""
    env = await setup(dut)
    await env.bring_up()
    timer = 400
    await env.csr_write("a", R_REPLAY_TIMER, timer)
    await env.csr_write("a", R_RETRY_LIMIT, 1)
    rng = random.Random(env.rng.getrandbits(32))
    naks = await env.csr_read("b", R_CNT["NAK_TX"])
    state = {"on": False}
    env.link.drop_when("a", lambda record: state["on"] and record.flit.ftype == codec.FT_PROT)
    access = FirstCycleAccess(env, "a", 0x4B000, random.Random(8))
    marks = before_fault(env)
    env.fuzzy["a"] = True
    state["on"] = True
    mark = env.now("a")
    env.req["a"].write(env.remote("a", 0x4B200), full_row(rng), awid=3)
    await access.check()
    state["on"] = False
    sent = [r for r in env.link.tx_log["a"] if r.flit.ftype == codec.FT_PROT and r.cycle > mark]
    first = [r for r in sent if not r.flit.replayed]
    replays = [r for r in sent if r.flit.replayed and r.flit.seq == first[0].flit.seq] if first else []
    starts = [first[0].cycle] + [r.cycle for r in replays] if first else []
    gaps = [later - earlier for earlier, later in zip(starts, starts[1:])]
    env.log.info(f"a: oldest flit sent at cycles {starts}, {gaps} apart, REPLAY_TIMER {timer}; link reset in "
                 f"cycle {access.reset_cycle}")
    if len(replays) not in (1, 2):
        env.error(f"a: {len(replays)} replays before the link reset with RETRY_LIMIT 1, expected the first "
                  f"replay and the retry")
    if gaps and gaps[0] != timer + T_REPLAY - 3:
        env.error(f"a: first replay {gaps[0]} cycles after the flit was sent, expected REPLAY_TIMER + "
                  f"T_REPLAY - 3 = {timer + T_REPLAY - 3}")
    await expect_counter(env, "b", "NAK_TX", naks)
    await env.cycles(20)
    await expect_status(env, "a", uncor=1 << ERRU_RETRY_LIMIT)
    await back_up(env, marks)
    await traffic_both(env, 30)
    await env.finish()


# RESET-PREPARE WAITING ON A TIMEOUT

@cocotb.test()
async def rstprep_timeout(dut):
    """Reset-prepare started by a with a read held at b's memory. a takes its link reset only once the
    read has timed out, and b drops the dead response."""
    env = await setup(dut, scripted=("b",))
    await env.bring_up()
    timeout = 2000
    await env.csr_write("a", R_TAG_TIMEOUT, timeout)
    row = 0x4C400
    env.slave["b"].read_if.hold_rows.add(row >> 8)
    env.fuzzy["a"] = True
    env.req["a"].read(env.remote("a", row), length=1, arid=2)
    await env.cycles(30)
    env.fuzzy["a"] = False
    held = env.r_expect["a"][2][-1]
    marks = before_fault(env)
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_RSTPREP)
    started = env.now("a")
    env.link_state["a"] = LINK_RSTPREP
    await env.cycles(200)
    for side in ("a", "b"):
        state = await env.link_state_of(side)
        if state != LINK_RSTPREP:
            env.error(f"{side}: link state {state} with the held read outstanding, expected RSTPREP")

    # a new request in RSTPREP completes locally with SLVERR
    env.req["a"].read(env.remote("a", row + 0x100), length=1, arid=3)
    await env.cycles(100)
    if len(env.link_resets["a"]) != marks["a"]:
        env.error("a: link reset before the held read timed out")
    while len(env.link_resets["a"]) == marks["a"] and env.now("a") - started < 3 * timeout:
        await env.cycles(8)
    reset_cycle = env.link_resets["a"][-1] if len(env.link_resets["a"]) > marks["a"] else None
    for _ in range(100):
        if held.done:
            break
        await env.cycles(4)
    env.log.info(f"a: RSTPREP written by cycle {started}, the held read answered SLVERR in cycle "
                 f"{getattr(held, 'r_cycle', None)}, link reset in cycle {reset_cycle}")
    if not held.done or held.status != ST_SLVERR:
        env.error("a: the held read did not time out with SLVERR")
    elif reset_cycle is None or reset_cycle <= held.cycle + timeout:
        env.error(f"a: link reset in cycle {reset_cycle}, before the held read taken in cycle {held.cycle} "
                  f"could time out")
    await back_up(env, marks)
    env.slave["b"].read_if.release(row >> 8)
    await env.cycles(300)
    await expect_counter(env, "a", "TIMEOUT", 1)
    await expect_counter(env, "b", "RSP_DROP", 1)
    for side in ("a", "b"):
        await expect_counter(env, side, "LINK_RESET", 1)
        _, uncor = await expect_status(env, side)
        if uncor:
            env.error(f"{side}: ERR_UNCOR_STATUS {uncor:#x} after reset-prepare")
    await traffic_both(env, 30)
    await env.finish()


# LINK LOSS AT THE COMPLETER

@cocotb.test()
async def completer_link_loss(dut):
    """pcs_link_up of b falls with a's writes held at b's memory, B stalled for the first six and AW
    for the rest. Writes whose AWVALID rose before the link reset complete there with their data and
    their responses are dropped and counted; the others never reach memory."""
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    slave = env.slave["b"]
    slave.write_if.b_channel.pause = True
    base = 0x4E000
    rows = {}
    for index in range(12):
        if index == 6:
            # the rest wait at b with AWREADY low, the first of them with AWVALID high
            await env.cycles(150)
            slave.write_if.aw_channel.pause = True
        raddr = base + 0x100 * index
        beats = full_row(rng)
        rows[raddr >> 8] = b"".join(data.to_bytes(128, "little") for data, _ in beats)
        env.req["a"].write(env.remote("a", raddr), beats, awid=4)
    await env.cycles(150)
    marks = before_fault(env)
    env.unknown_rows["b"].update(rows)
    env.link.link_up["b"] = 0
    await env.cycles(50, "b")
    env.link.link_up["b"] = 1
    while len(env.link_resets["b"]) <= marks["b"]:
        await env.cycles(4, "b")
    reset_cycle = env.link_resets["b"][-1]
    slave.write_if.aw_channel.pause = False
    slave.write_if.b_channel.pause = False
    await env.cycles(400, "b")
    issued = {addr >> 8 for cycle, channel, addr, _ in env.m_axi_issues["b"]
              if channel == "aw" and cycle < reset_cycle and addr >> 8 in rows}
    env.log.info(f"b: {len(issued)} of {len(rows)} writes issued on m_axi before the link reset in cycle "
                 f"{reset_cycle}")
    if not issued or len(issued) == len(rows):
        env.error(f"b: {len(issued)} of {len(rows)} writes issued before the link reset; the case needs some "
                  f"of each")
    for row, data in rows.items():
        got = env.mem["b"].mem.read(row << 8, 256)
        want = data if row in issued else env.model.memory["b"].read(row << 8, 256)
        if got != want:
            env.error(f"b: row {row:#x} {'lacks the write issued' if row in issued else 'holds a write not issued'} "
                      f"on m_axi before the link reset")
    # whether a write that left REQ ingress but never reached m_axi counts is left open
    dropped = await expect_counter(env, "b", "RSP_DROP", len(issued), len(rows))
    env.log.info(f"b: CNT_RSP_DROP {dropped} for {len(issued)} writes issued and {len(rows)} received")
    await back_up(env, marks)
    await expect_status(env, "b", uncor=1 << ERRU_LINK_DOWN)
    await expect_status(env, "a", uncor=0, cor_has=(ERRC_PEER_RESET,))
    await traffic_both(env, 30)
    await env.finish()


# LINK LOSS DURING BRING-UP

@cocotb.test()
async def link_loss_bring_up(dut):
    """pcs_link_up of a falls while a is in INIT, in BOOT and in CAP. Each is a link reset with
    LINK_DOWN at a, and the link comes up after each."""
    env = await setup(dut)
    for side in ("a", "b"):
        await env.program_windows(side)
    env.fill_memory()
    await env.csr_write("a", R_AGENT, AGENT["a"] | AGENT["b"] << 16)
    for state in (1, 2, 3):
        await clear_status(env, "a")
        marks = {side: len(env.link_resets[side]) for side in ("a", "b")}
        await env.csr_write("b", R_CTRL, CTRL_LINK_EN)
        await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT)
        for _ in range(3000):
            if await env.link_state_of("a") == state:
                break
        else:
            env.error(f"a: never seen in link state {state}")
        env.link.link_up["a"] = 0
        await env.cycles(30, "a")
        env.link.link_up["a"] = 1
        for _ in range(200):
            if len(env.link_resets["a"]) > marks["a"]:
                break
            await env.cycles(4, "a")
        else:
            env.error(f"a: no link reset for pcs_link_up low in link state {state}")
        await env.cycles(20)
        await expect_status(env, "a", uncor=1 << ERRU_LINK_DOWN)
        for side in ("a", "b"):
            await env.wait_active(side, limit=40000)
        await expect_status(env, "b", uncor=0)
        env.log.info(f"link state {state}: link resets a {env.link_resets['a'][marks['a']:]}, "
                     f"b {env.link_resets['b'][marks['b']:]}")
        if state < 3:
            # take both links down for the next round
            for side in ("a", "b"):
                await env.csr_write(side, R_CTRL, CTRL_ROOT if side == "a" else 0)
            await env.cycles(300)
    for side in ("a", "b"):
        env.link_state[side] = LINK_ACTIVE
    await traffic_both(env, 30)
    await env.finish()


@cocotb.test()
async def quarantine_reset_value(dut):
    """QUAR_THRESH at its reset value of 64: 63 quarantined tags leave the link up, the 64th raises
    the link reset with QUARANTINE."""
    env = await setup(dut, scripted=("b",))
    await env.bring_up()
    threshold = await env.csr_read("a", R_QUAR_THRESH)
    if threshold != 64:
        env.error(f"a: QUAR_THRESH reads {threshold}, reset value 64")
    threshold = 64
    timeout = 2000
    await env.csr_write("a", R_TAG_TIMEOUT, timeout)
    # every tag is quarantined at the link reset; these bring them back soon after it
    await env.csr_write("b", R_RESP_LIFETIME, 1)
    await env.csr_write("a", R_RESET_QUAR, 3)
    base = 0x60000
    env.slave["b"].read_if.hold_rows.update((base >> 8) + index for index in range(threshold))
    env.fuzzy["a"] = True
    for index in range(threshold - 1):
        env.req["a"].read(env.remote("a", base + 0x100 * index), length=1, arid=index % 16)
    await sources_idle(env, "a")
    held = [txn for queue in env.r_expect["a"].values() for txn in queue]
    for _ in range(2000):
        if all(txn.done for txn in held):
            break
        await env.cycles(8)
    await env.cycles(40)
    count = await quarantined(env, "a")
    if count != threshold - 1 or await env.link_state_of("a") != LINK_ACTIVE:
        env.error(f"a: STATUS.QUARANTINED {count} and link state {await env.link_state_of('a')} after "
                  f"{threshold - 1} timeouts, expected {threshold - 1} and ACTIVE")
    if any(txn.status != ST_SLVERR for txn in held) or len(held) != threshold - 1:
        env.error("a: not every held read timed out with SLVERR")
    await expect_counter(env, "a", "TIMEOUT", threshold - 1)
    await expect_status(env, "a", uncor=0)

    marks = before_fault(env)
    env.req["a"].read(env.remote("a", base + 0x100 * (threshold - 1)), length=1, arid=0)
    for _ in range(800):
        if len(env.link_resets["a"]) > marks["a"]:
            break
        await env.cycles(8)
    await env.cycles(20)
    await expect_status(env, "a", uncor=1 << ERRU_QUARANTINE)
    await expect_counter(env, "a", "TIMEOUT", threshold)
    await back_up(env, marks)
    env.slave["b"].read_if.hold_rows.clear()
    await env.cycles(400)
    await expect_counter(env, "b", "RSP_DROP", threshold)
    await traffic_both(env, 30)
    await env.finish()


# UNEXPECTED COMPLETION

@cocotb.test()
async def unexpected_completion(dut):
    """A CPL for a tag that a never issued, written into b's flits. a drops it and records UNEXP_CPL
    with no link reset."""
    env = await setup(dut)
    await env.bring_up()
    injector = MgtInjector(env, "b", channel="rsp")
    stop = {"done": False}
    sender = cocotb.start_soon(keep_sending(env, "b", stop))
    injector.send(codec.encode_cpl(0x2A, AGENT["b"], AGENT["a"]))
    await injector.wait()
    await env.cycles(200)
    await expect_status(env, "a", cor=0, uncor=1 << ERRU_UNEXP_CPL)
    first = await env.csr_read("a", R_FIRST_ERR)
    if first != FIRST_VALID | FIRST_UNCOR | ERRU_UNEXP_CPL:
        env.error(f"a: FIRST_ERR {first:#010x}, expected UNEXP_CPL")
    if env.pulses["a"]["err_uncor"] != 1:
        env.error(f"a: {env.pulses['a']['err_uncor']} err_uncor pulses for one unexpected completion")
    await expect_counter(env, "a", "LINK_RESET", 0)
    if await env.link_state_of("a") != LINK_ACTIVE:
        env.error("a: link left ACTIVE after an unexpected completion")
    stop["done"] = True
    await sender
    await traffic_both(env, 30)
    await env.finish()
