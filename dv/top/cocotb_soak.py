import os
import random
import re

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import gsl_codec as codec
import gsl_env
from cocotb_coh import LAT_COH_RX, LAT_COH_TX, coherent_load, row_line
from cocotb_coh_mixed import stall_ports
from cocotb_packing import AtomicTraffic, ReadMix, ReorderRam, gated
from cocotb_top import AtomicIds, atomic_beat, atomic_errors, first_cycle_read, first_cycle_write, start_serial
from gsl_atomicmodel import ATOP_COMPARE, every_atomic
from gsl_cohagent import CohEnv, TRACKER
from gsl_cohmodel import GslCohModelOwnReset
from gsl_env import (
    AGENT, CTRL_LINK_EN, CTRL_LINK_RESET, CTRL_ROOT, MAP, R_AGENT, R_CNT, R_CTRL, R_ERR_UNCOR_STATUS, R_LINK_HOLD,
    R_RESET_QUAR, R_RESP_LIFETIME, R_STATUS, R_TAG_TIMEOUT, T_REPLAY, Env,
)
from gsl_linkmodel import PEER
from gsl_model import LINK_ACTIVE, LINK_DOWN, ST_SLVERR
from gsl_traffic import Traffic

LAYOUT = int(os.environ.get("GSL_LAYOUT", "1"))
COHERENT = int(os.environ.get("GSL_COHERENT", "0"))
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", os.environ.get("RANDOM_SEED", "1")))
EPOCHS = int(os.environ.get("GSL_SOAK_EPOCHS", "10"))
# a comma list of epoch kinds replaces the random choice, for replaying one case
KINDS = [k for k in os.environ.get("GSL_SOAK_KINDS", "").split(",") if k]

EPOCH_WEIGHTS = [("mixed", 4), ("race", 2), ("link_reset", 2), ("rst", 1), ("timeout", 1), ("exhaust", 1)]

# rows that only the race epochs use, in the part of rw that the random bursts never reach
HOT_BASE = 0x40000
HOT_ROWS = 6
COLD_BASE = 0x41000
# rows read by the timeout epochs, which the memory answers late
SLOW_BASE = 0x50000
SLOW_ROWS = 16
# first-cycle accesses after a reset
FIRST_READ = 0x60000
FIRST_WRITE = 0x60800
FIRST_ID = 0x77
# Tags outstanding at a link reset stay out of use for RESET_QUAR x 256 cycles, 524,288 at reset,
# which stalls a requester that had every tag out. Both are cut so that a run goes on, keeping
# RESET_QUAR above the peer's RESP_LIFETIME plus one and the lifetime above the slow reads of the
# timeout epoch.
RESP_LIFETIME = 40
RESET_QUAR = 48
EPOCH_LIMIT = int(os.environ.get("GSL_SOAK_EPOCH_LIMIT", "100000"))
LINES = [row_line(0xA000 + 0x40 * k) for k in range(6)]


class SoakEnv(CohEnv):
    """The coherence pair environment with atomics scored exactly, as the memory has an exclusive monitor."""

    def _allowed(self, txn, status, expected):
        return Env._allowed(self, txn, status, expected)


class Soak:
    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.gate = {"a": False, "b": False}
        self.faults = {"a": (0.0, 0.0, 0.0), "b": (0.0, 0.0, 0.0)}
        self.rx_gap = 0.0
        self.coh_stop = {"now": True}
        self.coh_tasks = []
        self.backpressure = {}
        self.fault_rng = random.Random(rng.getrandbits(32))
        self.log = env.log

    # KNOBS

    def pick_knobs(self, quiet_link=False, no_drops=False):
        env = self.env
        rng = self.rng
        knobs = {}
        for side in ("a", "b"):
            valid_gap = rng.choice([0.0, 0.0, 0.1, 0.3])
            ready_gap = rng.choice([0.0, 0.2, 0.5])
            memory_gap = rng.choice([0.0, 0.0, 0.1, 0.3])
            fail = rng.choice([0.0, 0.1, 0.3])
            spread = rng.choice([1, 1, 40, 300])
            corrupt = 0.0 if quiet_link else rng.choice([0.0, 0.0, 0.003, 0.01])
            err = 0.0 if quiet_link else rng.choice([0.0, 0.0, 0.002])
            drop = 0.0 if quiet_link or no_drops else rng.choice([0.0, 0.0, 0.002])
            knobs[side] = dict(valid_gap=valid_gap, ready_gap=ready_gap, memory_gap=memory_gap, fail=fail,
                               spread=spread, corrupt=corrupt, err=err, drop=drop)
            self.backpressure[side] = (valid_gap, ready_gap)
            env.req[side].backpressure(random.Random(rng.getrandbits(32)), valid_gap=valid_gap, ready_gap=ready_gap)
            env.memory_backpressure(side, None, memory_gap)
            ram = env.slave[side]
            ram.fail_rate = fail
            ram.spread = spread
            self.faults[side] = (corrupt, err, drop)
        if not env.link.dirs["a"].elastic_depth:
            self.rx_gap = rng.choice([0.0, 0.0, 0.1, 0.25])
            knobs["rx_gap"] = self.rx_gap
        self.apply_faults()
        return knobs

    def apply_faults(self, on=True):
        env = self.env
        frng = self.fault_rng
        for side in ("a", "b"):
            corrupt, err, drop = self.faults[side] if on else (0.0, 0.0, 0.0)
            env.link.corrupt_random(side, corrupt)
            env.link.err_when(side, (lambda record, p=err: frng.random() < p) if err else None)
            env.link.drop_when(side, (lambda record, p=drop: record.flit.ftype != codec.FT_INIT
                                      and frng.random() < p) if drop else None)
        if not on:
            self.rx_gap = 0.0

    def install_rx_gaps(self):
        deliver = self.env.link.next_rx
        rng = random.Random(self.rng.getrandbits(32))

        def gappy(side, cycle, time):
            if self.rx_gap and rng.random() < self.rx_gap:
                return None
            return deliver(side, cycle, time)
        self.env.link.next_rx = gappy

    def quiet(self):
        env = self.env
        self.apply_faults(on=False)
        for side in ("a", "b"):
            env.req[side].backpressure(self.rng, 0.0, 0.0)
            env.memory_backpressure(side, None, 0.0)
            env.slave[side].fail_rate = 0.0

    # GENERATORS

    def side_traffic(self, side, count, atomics=True):
        env = self.env
        rng = random.Random(self.rng.getrandbits(32))
        tasks = []
        size_mix = rng.choice([(0.1, 0.1, 0.1), (0.3, 0.15, 0.3), (0.7, 0.3, 0.6)])
        bursts = gated(Traffic(env, side, random.Random(rng.getrandbits(32)), narrow=size_mix[0], wrap=size_mix[1],
                               sparse=size_mix[2], max_len=rng.choice([3, 15, 63, 255])), self.gate)
        tasks.append(cocotb.start_soon(bursts.run(count, outstanding=rng.choice([4, 12, 24]))))
        rows = gated(Traffic(env, side, random.Random(rng.getrandbits(32)), full_rows=True, regions=[("rw", 1)]),
                     self.gate)
        tasks.append(cocotb.start_soon(rows.run(count // 2, outstanding=rng.choice([4, 16, 32]))))
        if atomics:
            atoms = AtomicTraffic(env, side, random.Random(rng.getrandbits(32)))
            tasks.append(cocotb.start_soon(atoms.run(count // 3, gap=rng.choice([4, 24, 80]), gate=self.gate)))
        return tasks

    def start_coherence(self):
        env = self.env
        if not COHERENT:
            return
        self.coh_stop = {"now": False}
        for side in ("a", "b"):
            rng = random.Random(self.rng.getrandbits(32))
            gap = rng.choice([0.0, 0.3])
            env.agent[side].backpressure(valid_gap=gap, ready_gap=rng.choice([0.0, 0.3, 0.5]))
            self.coh_tasks.append(cocotb.start_soon(coherent_load(env, side, rng, LINES, self.coh_stop)))
            if rng.random() < 0.3:
                self.coh_tasks.append(cocotb.start_soon(stall_ports(env, side, random.Random(rng.getrandbits(32)),
                                                                    self.coh_stop)))

    async def stop_coherence(self):
        env = self.env
        if not COHERENT:
            return
        self.coh_stop["now"] = True
        for task in self.coh_tasks:
            await task
        self.coh_tasks = []
        for side in ("a", "b"):
            for channel in env.agent[side].hold:
                env.agent[side].hold[channel] = False
        await wait_until(env, lambda: all(env.agent[s].pending() == 0 for s in ("a", "b")), 4000,
                         "the coherence agents to hand over their messages")

    async def settle(self, limit=150000):
        env = self.env
        self.apply_faults(on=False)
        await self.stop_coherence()
        await env.drain(limit=limit)
        if COHERENT:
            await env.coh_drain(limit=40000)
        await env.cycles(300)

    # RESETS

    async def hold_requester(self, side):
        """Stop new bursts from side and wait until its s_axi sources are idle."""
        env = self.env
        self.gate[side] = True
        await wait_until(env, env.req[side].idle, 20000, f"{side}'s s_axi sources to go idle", side)

    async def wait_back(self, side, peer_resets):
        """The side that was reset comes back; its peer first takes its own link reset."""
        env = self.env
        peer = PEER[side]
        await wait_until(env, lambda: len(env.link_resets[peer]) > peer_resets, 40000,
                         f"{peer} to take the peer's link reset", peer)
        for name in (side, peer, side):
            await env.wait_active(name, limit=60000)
        for name in ("a", "b"):
            env.link_state[name] = LINK_ACTIVE
            env.fuzzy[name] = False

    async def after_reset(self):
        env = self.env
        await wait_until(env, lambda: not fuzzy_outstanding(env), 150000,
                         "requests from around the reset to complete")
        env.resync_unknown()

    async def first_cycle_accesses(self, side, start):
        """A read and a write offered from the current cycle on; returns both handshake cycles."""
        env = self.env
        rng = random.Random(self.rng.getrandbits(32))
        writer = cocotb.start_soon(first_cycle_write(env, side, FIRST_WRITE, FIRST_ID, rng))
        read_cycle, _ = await first_cycle_read(env, side, FIRST_READ, FIRST_ID)
        write_cycle = await writer
        return read_cycle, write_cycle

    def check_first(self, side, start, read_cycle, write_cycle, what, read_slack=0):
        """The accesses offered in the first cycle after a reset are taken then and complete with SLVERR."""
        env = self.env
        if write_cycle != start:
            env.error(f"{side}: the AW offered in the first cycle after {what} (cycle {start}) was taken "
                      f"in cycle {write_cycle}")
        if not start <= read_cycle <= start + read_slack:
            env.error(f"{side}: the AR offered in the first cycle after {what} (cycle {start}) was taken "
                      f"in cycle {read_cycle}")
        for txn in env.completed[side]:
            if txn.axid == FIRST_ID and txn.cycle in (read_cycle, write_cycle) and txn.status != ST_SLVERR:
                env.error(f"{side}: the {txn.kind} taken in cycle {txn.cycle} after {what} completed with "
                          f"{txn.status}, not SLVERR")

    def first_done(self, side, cycles):
        env = self.env
        found = [t for t in env.completed[side] if t.axid == FIRST_ID and t.cycle in cycles]
        return len(found) == 2


def fuzzy_outstanding(env):
    return any(txn.fuzzy for side in ("a", "b") for queues in (env.b_expect[side], env.r_expect[side])
               for queue in queues.values() for txn in queue)


async def wait_until(env, condition, limit, what, side="a"):
    for _ in range(limit // 4):
        if condition():
            return True
        await env.cycles(4, side)
    env.error(f"timed out after {limit} cycles waiting for {what}")
    return False


async def await_all(tasks):
    for task in tasks:
        await task


# EPOCHS

async def epoch_mixed(soak, index):
    env = soak.env
    rng = soak.rng
    knobs = soak.pick_knobs()
    count = rng.randrange(40, 160)
    soak.log.info(f"epoch {index} mixed: {count} bursts per generator, {knobs}")
    error_rows = {}
    if rng.random() < 0.3:
        # memory that answers SLVERR on a few rows of each side
        for side in ("a", "b"):
            rows = {(MAP["rw"][0] >> 8) + rng.randrange(256) for _ in range(4)}
            error_rows[side] = rows
            env.model.error_rows[side] |= rows
            env.slave[side].error_rows |= rows
    soak.start_coherence()
    tasks = soak.side_traffic("a", count) + soak.side_traffic("b", count)
    await await_all(tasks)
    await soak.settle()
    for side, rows in error_rows.items():
        env.model.error_rows[side] -= rows
        env.slave[side].error_rows -= rows
    if rng.random() < 0.25:
        soak.quiet()
        await atomic_errors(env, random.Random(rng.getrandbits(32)))


async def epoch_exhaust(soak, index):
    """More reads than tags from one side while its R and B are held back."""
    env = soak.env
    rng = soak.rng
    knobs = soak.pick_knobs()
    side = rng.choice(("a", "b"))
    hold = rng.randrange(300, 2500)
    soak.log.info(f"epoch {index} exhaust: {side} holds R and B for {hold} cycles, {knobs}")
    soak.start_coherence()
    tasks = soak.side_traffic("a", 60) + soak.side_traffic("b", 60)
    reads = Traffic(env, side, random.Random(rng.getrandbits(32)), full_rows=True, regions=[("rw", 1)])
    tasks.append(cocotb.start_soon(reads.run(2 * env.tags, outstanding=2 * env.tags, write=False)))
    await env.cycles(rng.randrange(50, 400), side)
    requester = env.req[side]
    for sink in (requester.r, requester.b):
        sink.clear_pause_generator()
        sink.pause = True
    await env.cycles(hold, side)
    valid_gap, ready_gap = soak.backpressure[side]
    requester.backpressure(random.Random(rng.getrandbits(32)), valid_gap=valid_gap, ready_gap=ready_gap)
    await await_all(tasks)
    await soak.settle()


async def epoch_race(soak, index):
    """Atomics, compare-and-swaps among them, reads and writes on a few shared rows, in arrival order."""
    env = soak.env
    rng = soak.rng
    knobs = soak.pick_knobs()
    count = rng.randrange(80, 250)
    soak.log.info(f"epoch {index} race: {count} requests per side, {knobs}")
    hot_rows = [(HOT_BASE >> 8) + k for k in range(HOT_ROWS)]
    for side in ("a", "b"):
        env.touched_rows[side].update(hot_rows)
        env.touched_rows[side].update(range(COLD_BASE >> 8, (COLD_BASE >> 8) + 64))
    start_serial(env)
    soak.start_coherence()
    tasks = [cocotb.start_soon(race_stream(env, side, count, hot_rows, random.Random(rng.getrandbits(32))))
             for side in ("a", "b")]
    await await_all(tasks)
    await soak.settle()
    # later epochs score against the memory the arrival order gave
    for side in ("a", "b"):
        env.model.memory[side] = env.serial[side].memory
    env.serial = None


async def race_stream(env, side, count, hot_rows, rng):
    requester = env.req[side]
    peer = PEER[side]
    ids = AtomicIds(env, side, 0x40, 12)
    legal = every_atomic()
    compares = [(atop, size) for atop, size in legal if atop == ATOP_COMPARE]
    cold = 0
    issued = 0
    while issued < count:
        while env.outstanding[side] >= 20 or requester.aw.count() > 4 or requester.ar.count() > 4:
            await env.cycles(2, side)
        roll = rng.random()
        hot = rng.random() < 0.8
        row = rng.choice(hot_rows) if hot else (COLD_BASE >> 8) + cold % 64
        if roll < 0.15:
            # several compare-and-swaps on one word, all expecting its current value: one wins
            atop, size = rng.choice(compares)
            operand = (1 << size) // 2
            raddr = (row << 8) + rng.choice((0, 16, 128)) + rng.choice((0, operand))
            expect = int.from_bytes(env.serial[peer].memory.read(raddr, operand), "little")
            for _ in range(rng.randrange(2, 6)):
                axid, info = await ids.take()
                beat = atomic_beat(rng, raddr, atop, size, expect, rng.getrandbits(8 * operand))
                requester.write(env.remote(side, raddr), [beat], awid=axid, size=size, atop=atop, info=info)
                issued += 1
        elif roll < 0.5:
            atop, size = rng.choice(legal)
            nbytes = 1 << size
            operand = nbytes // 2 if atop == ATOP_COMPARE else nbytes
            raddr = (row << 8) + rng.choice((0, 8, 16, 128, 136)) // operand * operand
            if atop == ATOP_COMPARE and rng.random() < 0.5:
                raddr = (row << 8) + rng.choice((0, 16, 128)) + operand
            value = rng.getrandbits(8 * operand)
            if atop == ATOP_COMPARE and rng.random() < 0.5:
                value = int.from_bytes(env.serial[peer].memory.read(raddr, operand), "little")
            axid, info = await ids.take()
            requester.write(env.remote(side, raddr), [atomic_beat(rng, raddr, atop, size, value,
                                                                  rng.getrandbits(8 * operand))],
                            awid=axid, size=size, atop=atop, info=info)
            issued += 1
        elif roll < 0.75:
            axid = rng.randrange(6)
            if rng.random() < 0.5:
                requester.read(env.remote(side, row << 8), length=1, arid=axid, size=7)
            else:
                requester.read(env.remote(side, (row << 8) + rng.randrange(32) * 8), length=0, arid=axid, size=3)
            issued += 1
        else:
            axid = rng.randrange(6)
            if rng.random() < 0.5:
                beats = [(rng.getrandbits(1024), (1 << 128) - 1) for _ in range(2)]
                requester.write(env.remote(side, row << 8), beats, awid=axid, size=7)
            else:
                offset = rng.randrange(32) * 8
                beat = (rng.getrandbits(1024), 0xFF << (offset % 128))
                requester.write(env.remote(side, (row << 8) + offset), [beat], awid=axid, size=3)
            issued += 1
        if not hot:
            cold += 1
        if rng.random() < 0.1:
            await env.cycles(rng.randrange(40), side)


async def epoch_link_reset(soak, index):
    """CTRL.LINK_RESET of one side in mid-traffic, then a read and a write in the first cycle after it."""
    env = soak.env
    rng = soak.rng
    knobs = soak.pick_knobs()
    side = rng.choice(("a", "b"))
    peer = PEER[side]
    soak.log.info(f"epoch {index} link_reset of {side}: {knobs}")
    soak.start_coherence()
    tasks = soak.side_traffic("a", 150) + soak.side_traffic("b", 150)
    await env.cycles(rng.randrange(200, 1500), side)

    # coherence messages granted just before a link reset are lost uncounted, so their load stops first
    await soak.stop_coherence()
    await soak.hold_requester(side)
    await env.cycles(rng.randrange(0, 30), side)
    env.mark_outstanding_fuzzy("a")
    env.mark_outstanding_fuzzy("b")
    peer_resets = len(env.link_resets[peer])
    watcher = cocotb.start_soon(watch_link_reset(soak, side))
    await env.csr_write(side, R_CTRL, CTRL_LINK_EN | (CTRL_ROOT if side == "a" else 0) | CTRL_LINK_RESET)
    env.link_state[side] = LINK_DOWN
    result = await watcher
    await soak.wait_back(side, peer_resets)
    soak.gate[side] = False
    await soak.after_reset()
    if result is not None:
        start, read_cycle, write_cycle = result
        await wait_until(env, lambda: soak.first_done(side, (read_cycle, write_cycle)), 20000,
                         "the first-cycle accesses to complete", side)
        # the AR is registered first, so it may be taken one cycle later
        soak.check_first(side, start, read_cycle, write_cycle, "the link reset", read_slack=1)
    soak.start_coherence()
    await await_all(tasks)
    await soak.settle()


async def watch_link_reset(soak, side, limit=2000):
    env = soak.env
    port = env.ports[side]
    if port.link_rst is None:
        env.error(f"{side}: no link_rst probe, the first cycle after a link reset is not found")
        return None
    for _ in range(limit):
        await RisingEdge(port.clk)
        await ReadOnly()
        if int(port.link_rst.value):
            if int(port.mon.value) >> 14 & 3:
                env.error(f"{side}: s_axi awready or arready high in the link reset cycle {env.now(side)}")
            start = env.now(side) + 1
            await RisingEdge(port.clk)
            read_cycle, write_cycle = await soak.first_cycle_accesses(side, start)
            return start, read_cycle, write_cycle
    env.error(f"{side}: no link_rst pulse within {limit} cycles of CTRL.LINK_RESET")
    return None


async def epoch_rst(soak, index):
    """rst of one side alone in mid-traffic, then a read and a write in the first cycle after it."""
    env = soak.env
    rng = soak.rng
    knobs = soak.pick_knobs()
    side = rng.choice(("a", "b"))
    peer = PEER[side]
    length = rng.randrange(2, 12)
    soak.log.info(f"epoch {index} rst of {side} for {length} cycles: {knobs}")
    soak.start_coherence()
    tasks = soak.side_traffic("a", 120) + soak.side_traffic("b", 120)
    await env.cycles(rng.randrange(200, 1500), side)
    await soak.stop_coherence()
    await soak.hold_requester(side)

    # R and B are held too, because a beat may still be taken in the first cycle of rst
    requester = env.req[side]
    for sink in (requester.r, requester.b):
        sink.clear_pause_generator()
        sink.pause = True
    await env.cycles(64, side)
    env.mark_outstanding_fuzzy(peer)
    env.void_requester(side)
    port = env.ports[side]
    peer_resets = len(env.link_resets[peer])
    await RisingEdge(port.clk)
    if COHERENT:
        env.agent[side].withdraw()
        for channel in env.agent[side].queues:
            env.agent[side].queues[channel].clear()
    port.rst.value = 1
    env.link_state[side] = LINK_DOWN
    await env.cycles(length, side)
    await ReadOnly()
    start = env.now(side) + 1
    await RisingEdge(port.clk)
    port.rst.value = 0
    for sink in (requester.r, requester.b):
        sink.pause = False
    read_cycle, write_cycle = await soak.first_cycle_accesses(side, start)

    # software brings the side back
    await env.program_windows(side)
    await program_lifetimes(env, side)
    if side == "a":
        await env.csr_write(side, R_AGENT, AGENT["a"] | AGENT["b"] << 16)
    if env.link_hold is not None:
        await env.csr_write(side, R_LINK_HOLD, env.link_hold)
    valid_gap, ready_gap = soak.backpressure[side]
    requester.backpressure(random.Random(rng.getrandbits(32)), valid_gap=valid_gap, ready_gap=ready_gap)
    await env.csr_write(side, R_CTRL, CTRL_LINK_EN | (CTRL_ROOT if side == "a" else 0))
    await soak.wait_back(side, peer_resets)
    soak.gate[side] = False
    await soak.after_reset()
    await wait_until(env, lambda: soak.first_done(side, (read_cycle, write_cycle)), 20000,
                     "the first-cycle accesses to complete", side)
    soak.check_first(side, start, read_cycle, write_cycle, "rst", read_slack=1)
    soak.start_coherence()
    await await_all(tasks)
    await soak.settle()


async def epoch_timeout(soak, index):
    """Reads of rows the memory answers after TAG_TIMEOUT; they complete with SLVERR and come back late."""
    env = soak.env
    rng = soak.rng
    knobs = soak.pick_knobs(no_drops=True)
    # pcs_rx gaps under a full sender and a widely spread memory latency stretch ordinary requests
    # towards the timeout, so this epoch keeps both small
    soak.rx_gap = 0.0
    for side in ("a", "b"):
        env.slave[side].spread = min(env.slave[side].spread, 40)
        knobs[side]["spread"] = env.slave[side].spread
    knobs["rx_gap"] = 0.0
    timeout = rng.choice([4000, 6000])
    slow_latency = timeout + env.tags + rng.randrange(200, 1500)
    assert slow_latency < RESP_LIFETIME * 256 - 1000
    slow_rows = {(SLOW_BASE >> 8) + k for k in range(SLOW_ROWS)}
    soak.log.info(f"epoch {index} timeout: TAG_TIMEOUT {timeout}, slow reads answered after {slow_latency}, "
                  f"{knobs}")
    before = {}
    for side in ("a", "b"):
        await env.csr_write(side, R_TAG_TIMEOUT, timeout)
        env.slave[side].slow_rows = slow_rows
        env.slave[side].slow_latency = slow_latency
        before[side] = [await env.csr_read(side, R_CNT[name]) for name in ("TIMEOUT", "LATE_RSP")]
    memory_status = env.model.memory_status

    def status(peer, row, kind, coherent=False):
        if kind == "read" and row in slow_rows:
            return ST_SLVERR
        return memory_status(peer, row, kind, coherent)
    env.model.memory_status = status
    soak.start_coherence()
    tasks = soak.side_traffic("a", 80) + soak.side_traffic("b", 80)
    mixes = {}
    for side, ids in (("a", list(range(0x10, 0x18))), ("b", list(range(0x18, 0x20)))):
        mix = ReadMix(env, side, random.Random(rng.getrandbits(32)), ids, pages=1, slow_rows=slow_rows,
                      slow_share=1.0)
        mixes[side] = mix
        tasks.append(cocotb.start_soon(mix.run(rng.randrange(1, 6), outstanding=4)))
    await await_all(tasks)
    await soak.settle()
    await env.cycles(slow_latency + 600)
    env.model.memory_status = memory_status
    for side in ("a", "b"):
        env.slave[side].slow_rows = set()
        await env.csr_write(side, R_TAG_TIMEOUT, 0x00100000)
        slow = mixes[side].slow_issued
        after = [await env.csr_read(side, R_CNT[name]) for name in ("TIMEOUT", "LATE_RSP")]
        counted = [a - b for a, b in zip(after, before[side])]
        if counted != [slow, slow]:
            env.error(f"{side}: CNT_TIMEOUT and CNT_LATE_RSP rose by {counted}, expected {slow} each")
        quarantined = (await env.csr_read(side, R_STATUS)) >> 16 & 0x3FF
        uncorrectable = await env.csr_read(side, R_ERR_UNCOR_STATUS)
        if quarantined or uncorrectable:
            env.error(f"{side}: {quarantined} tags quarantined, uncorrectable status {uncorrectable:#x} after "
                      f"the late responses")


async def dump_hang(env):
    for side in ("a", "b"):
        requester = env.req[side]
        open_aws = [(t.axid, len(t.wbeats), t.length + 1) for t in env.aw_open[side]]
        env.log.info(f"{side}: queued on s_axi AW {requester.aw.count()}, W {requester.w.count()}, AR "
                     f"{requester.ar.count()}, open AWs {open_aws}")
        names = ("awvalid", "awready", "wvalid", "wready", "arvalid", "arready", "bvalid", "bready", "rvalid", "rready")
        for _ in range(4):
            await RisingEdge(env.ports[side].clk)
            await ReadOnly()
            env.log.info(f"{side}: s_axi " + " ".join(f"{n} {int(env.ports[side].sig('s_axi_' + n).value)}"
                                                       for n in names))
        await RisingEdge(env.ports[side].clk)
        status = await env.csr_read(side, R_STATUS)
        env.log.info(f"{side}: STATUS {status:#x}, quarantined {status >> 16 & 0x3FF}")
    for side in ("a", "b"):
        state = await env.link_state_of(side)
        env.log.info(f"{side}: link state {state}, outstanding {env.outstanding[side]}, s_axi sources idle "
                     f"{env.req[side].idle()}, m_axi outstanding {env.m_outstanding[side]}")
        for kind, queues in (("B", env.b_expect[side]), ("R", env.r_expect[side])):
            for axid, queue in queues.items():
                if queue:
                    txn = queue[0]
                    env.log.info(f"{side}: {kind} of ID {axid:#x} waits for {txn.kind} {txn.addr:#x} len "
                                 f"{txn.length} size {txn.size} atop {txn.atop:#x} from cycle {txn.cycle}, "
                                 f"{len(queue)} queued")


def dump_wire(env, text, before=400, after=100):
    """Flits on both ends of the wire around the first cycle named in a failure, for its reduction."""
    found = re.search(r"cycle (\d+)", text)
    if found is None:
        return
    cycle = int(found.group(1))
    for side in ("a", "b"):
        for name, log in (("tx", env.link.tx_log[side]), ("rx", env.link.rx_log[side])):
            inits = 0
            for record in log:
                if cycle - before <= record.cycle <= cycle + after:
                    flit = record.flit
                    if flit.ftype == codec.FT_INIT:
                        inits += 1
                        continue
                    if inits:
                        env.log.info(f"wire {side} {name} {inits} init flits")
                        inits = 0
                    extra = f" fate {record.fate}" if name == "tx" else \
                        f" good {record.good} accepted {record.accepted}"
                    env.log.info(f"wire {side} {name} cycle {record.cycle} type {flit.ftype} seq {flit.seq} "
                                 f"ack {flit.ack} nak {flit.nak} replayed {flit.replayed}{extra} "
                                 f"{[codec.OP_NAMES.get(m.op, m.op) for m in record.messages]}")
    for side in ("a", "b"):
        env.log.info(f"{side}: link resets at {env.link_resets[side][-4:]}")


EPOCHS_BY_NAME = {"mixed": epoch_mixed, "race": epoch_race, "link_reset": epoch_link_reset, "rst": epoch_rst,
                  "timeout": epoch_timeout, "exhaust": epoch_exhaust}


def pick_kind(rng):
    total = sum(weight for _, weight in EPOCH_WEIGHTS)
    roll = rng.randrange(total)
    for name, weight in EPOCH_WEIGHTS:
        if roll < weight:
            return name
        roll -= weight
    return EPOCH_WEIGHTS[-1][0]


async def soak_env(dut, rng):
    delay = rng.choice([2, 8, 40, 150])
    ppm = rng.random() < 0.25
    periods = (20002, 20000) if ppm else (2500, 2500)
    ReorderRam.spread = 1
    ReorderRam.write_spread = 1
    original = gsl_env.ExclusiveRam
    gsl_env.ExclusiveRam = ReorderRam
    try:
        env = SoakEnv(dut, coherent=bool(COHERENT), seed=SEED, layout=LAYOUT, exclusive=True,
                      mem_latency=rng.choice([4, 20, 100]), delay=delay, periods=periods,
                      elastic_depth=2 if ppm else 0, watchdog=(EPOCHS + 2) * 400000)
        if COHERENT:
            env.coh = GslCohModelOwnReset(dict(AGENT), TRACKER[env.layout])
        await env.start()
    finally:
        gsl_env.ExclusiveRam = original
    env.log.info(f"soak seed {SEED}: coherent {COHERENT}, link delay {delay}, clocks "
                 f"{'100 ppm apart' if ppm else 'equal'}, memory latency {env.mem_latency}")
    return env


async def program_lifetimes(env, side):
    await env.csr_write(side, R_RESP_LIFETIME, RESP_LIFETIME)
    await env.csr_write(side, R_RESET_QUAR, RESET_QUAR)


async def heartbeat(env, period=20000):
    while True:
        await env.cycles(period)
        env.log.info(f"cycle {env.now()}: outstanding {dict(env.outstanding)}, completed "
                     f"{len(env.completed['a'])} and {len(env.completed['b'])}, link resets "
                     f"{len(env.link_resets['a'])} and {len(env.link_resets['b'])}")


@cocotb.test()
async def soak(dut):
    rng = random.Random(SEED * 7919 + COHERENT)
    env = await soak_env(dut, rng)
    soak = Soak(env, random.Random(rng.getrandbits(32)))
    soak.install_rx_gaps()
    cocotb.start_soon(heartbeat(env))
    for side in ("a", "b"):
        await program_lifetimes(env, side)
    await env.bring_up()
    kinds = []
    for index in range(len(KINDS) if KINDS else EPOCHS):
        kind = KINDS[index] if KINDS else pick_kind(soak.rng)
        kinds.append(kind)
        start = env.now()
        task = cocotb.start_soon(EPOCHS_BY_NAME[kind](soak, index))
        while not task.done() and env.now() - start < EPOCH_LIMIT:
            await env.cycles(64)
        if not task.done():
            task.cancel()
            env.error(f"epoch {index} ({kind}) did not finish within {EPOCH_LIMIT} cycles")
            await dump_hang(env)
        else:
            task.result()
        env.log.info(f"epoch {index} {kind} ended at cycle {env.now()} after {env.now() - start} cycles, "
                     f"completed {len(env.completed['a'])} and {len(env.completed['b'])} bursts")
        if env.errors:
            env.log.error(f"soak seed {SEED} coherent {COHERENT}: first failure in epoch {index} ({kind})")
            dump_wire(env, env.errors[0])
            break
    soak.quiet()
    env.log.info(f"soak seed {SEED} coherent {COHERENT}: epochs {kinds}, {env.now()} cycles of a")
    if COHERENT:
        # the coherence latencies are exact only with nothing ahead, and never shorter
        for way, table, floor in (("send", env.coh.tx_latency, LAT_COH_TX), ("delivery", env.coh.rx_latency,
                                                                             None)):
            for channel, values in table.items():
                low = floor[channel] if floor else LAT_COH_RX
                short = [cycles for cycles, _ in values if cycles < low]
                env.log.info(f"coherence {way} latency {channel}: n={len(values)} "
                             f"min={min((c for c, _ in values), default=None)}")
                if short:
                    env.error(f"coherence {channel} {way} latency {min(short)} cycles, below {low}")
    if env.errors:
        await env.finish(drain=False, memory=False, balanced=False)
    await env.finish()


# REGRESSIONS

async def at_cycle(env, side, cycle):
    """Return just after the rising edge that starts the given cycle of side."""
    port = env.ports[side]
    while True:
        await RisingEdge(port.clk)
        await ReadOnly()
        if env.now(side) >= cycle - 1:
            break
    await RisingEdge(port.clk)


def header_start(env, side, after):
    """Start on pcs_tx of the first new protocol flit of side at or after a cycle."""
    for record in env.link.tx_log[side]:
        if record.cycle >= after and record.flit.ftype == codec.FT_PROT and not record.flit.replayed:
            return record.cycle
    return None


@cocotb.test()
async def regress_nak_before_send(dut):
    """A NAK that reaches a when its only unacknowledged flit is scheduled but not yet on pcs_tx."""
    delay = 100
    env = SoakEnv(dut, coherent=False, seed=SEED, layout=LAYOUT, exclusive=True, delay=delay, watchdog=60000)
    await env.start()
    await env.bring_up()
    await env.cycles(600)
    rng = random.Random(SEED)

    # cycles from offering a write on an idle link to the start of its flit
    await at_cycle(env, "a", env.now("a") + 4)
    offered = env.now("a")
    await first_cycle_write(env, "a", 0x1000, 1, rng)
    await env.cycles(60)
    lead = header_start(env, "a", offered) - offered
    env.log.info(f"a write offered in cycle {offered} starts its flit {lead} cycles later")
    await env.drain()
    await env.cycles(400)

    naks = []
    env.link.tx_listeners.append(lambda record: naks.append(record.cycle)
                                 if record.side == "b" and record.flit.nak else None)
    outcomes = set()
    for trial, target in enumerate((4, 8, 12)):
        # one corrupted idle flit of a makes b send a NAK, which takes delay cycles to reach a
        armed = {"left": 1}

        def corrupt_one(record, armed=armed):
            if armed["left"] and record.flit.ftype == codec.FT_IDLE:
                armed["left"] = 0
                return True
            return False
        naks.clear()
        env.link.corrupt_when("a", corrupt_one)
        await wait_until(env, lambda: naks, 1000, "b's NAK", "b")
        env.link.corrupt_when("a", None)
        # beat 1 of the NAK-carrying flit reaches a's pcs_rx delay + 1 cycles after beat 0 left b
        arrival = naks[0] + delay + 1
        await at_cycle(env, "a", arrival + target - lead)
        await first_cycle_write(env, "a", 0x2000 + 0x100 * trial, 2, rng)
        await env.cycles(300)
        nak = [r.cycle for r in env.link.rx_log["a"] if r.flit.nak and r.cycle >= naks[0]]
        start = header_start(env, "a", arrival - 20)
        replays = [c for c in env.replay_starts["a"] if c >= arrival - 20]
        env.log.info(f"trial {trial}: NAK last beat on a's pcs_rx in cycle {nak[:1]}, a's new flit starts in "
                     f"cycle {start}, replays at {replays}")
        # The NAK is checked 3 cycles after its last beat. A flit whose first beat is on pcs_tx by then
        # is unacknowledged and replayed; a later one leaves once and the NAK is ignored.
        checked = nak[0] + 3
        assert start <= checked + 13, f"trial {trial}: a's flit started in cycle {start}, after the replay set"
        if start <= checked:
            assert replays[:1] == [nak[0] + gsl_env.T_REPLAY], f"trial {trial}: expected a replay at {nak[0] + gsl_env.T_REPLAY}"
        else:
            assert not replays, f"trial {trial}: a NAK that found nothing sent started a replay at {replays}"
        outcomes.add(start <= checked)
        await env.drain()
        await env.cycles(400)
    assert outcomes == {True, False}, "the trials did not reach both a flit sent before the check and one after it"
    await env.finish()
