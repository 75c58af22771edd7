import os
import random
from collections import deque

import cocotb

import gsl_cases
import gsl_codec as codec
import gsl_env
from gsl_atomicmodel import ATOP_COMPARE, every_atomic
from gsl_axiram import ExclusiveRam
from gsl_env import CTRL_LINK_EN, CTRL_LINK_RESET, CTRL_ROOT, ERRC_PEER_RESET, MAP, R_CNT, R_CTRL, \
    R_ERR_COR_STATUS, R_ERR_UNCOR_STATUS, R_STATUS, R_TAG_TIMEOUT, Env
from gsl_linkmodel import PEER
from gsl_model import BURST_INCR, BURST_WRAP, LINK_ACTIVE, LINK_DOWN, ST_OKAY, ST_SLVERR
from gsl_packmodel import (
    CLASS_OF, PLACED_CLASSES, FlitWalker, PackCoverage, class_pairs, mix_key, reachable, spread, spread_target, walk,
)
from gsl_traffic import Traffic

LAYOUT = int(os.environ.get("GSL_LAYOUT", "1"))

R_TSYNC_CFG = 0x068
# exchanges every 2^7 cycles keep MGT messages in the mix; the round trip is far shorter
TSYNC_K = 7
TSYNC_EN = 1 << 10

ATOMIC_BASE = 0x30000
ATOMIC_ROWS = 32
ATOMIC_IDS = range(0x40, 0x60)

# classes without row data, which the spreader can move to any unit
MOVABLE = ("mgt", "cpl", "cpl_a", "read", "atom")


async def setup(dut, **kwargs):
    env = Env(dut, seed=gsl_cases.seed(), layout=LAYOUT, exclusive=True, **kwargs)
    await env.start()
    return env


async def start_tsync(env):
    await env.csr_write("b", R_TSYNC_CFG, TSYNC_K | TSYNC_EN)


async def stop_tsync(env):
    # an exchange still on the wire would leave its MGT credit out at rest
    await env.csr_write("b", R_TSYNC_CFG, TSYNC_K)
    await env.cycles(400)


# FLIT WATCH

class PackWatch:
    """Lays out every protocol flit on both ends of the wire, checks continuations and keeps coverage."""

    def __init__(self, env):
        self.env = env
        self.tx_walker = {s: FlitWalker() for s in ("a", "b")}
        self.rx_state = {s: (None, 0) for s in ("a", "b")}
        self.tx = {s: PackCoverage() for s in ("a", "b")}
        self.rx = {s: PackCoverage() for s in ("a", "b")}
        self.starts = {s: {} for s in ("a", "b")}
        self.built = {s: {} for s in ("a", "b")}
        self.replays_compared = {s: 0 for s in ("a", "b")}
        self.errors = []
        env.link.tx_listeners.append(self.on_tx)
        env.link.rx_listeners.append(self.on_rx)

    def error(self, text):
        if len(self.errors) < 20:
            self.env.log.error(text)
        self.errors.append(text)

    def on_tx(self, record):
        side = record.side
        flit = record.flit
        if flit.ftype == codec.FT_INIT:
            if record.epoch_start:
                self.tx_walker[side].reset()
                self.rx_state[side] = (None, 0)
                self.starts[side].clear()
                self.built[side].clear()
            return
        if flit.ftype != codec.FT_PROT:
            return
        try:
            layout = self.tx_walker[side].layout(flit)
        except codec.ProtocolError as exc:
            self.error(f"{side}: {exc}")
            return
        record.pack_layout = layout
        # only the link fields, the credit unit among them, may change in a replay
        first = 1 if flit.cu else 0
        if flit.replayed:
            built = self.built[side].get(flit.seq)
            if built is None:
                self.error(f"{side}: replayed flit {flit.seq} at cycle {record.cycle} was never sent")
            elif built != flit.units[first:]:
                changed = [first + k for k, (x, y) in enumerate(zip(built, flit.units[first:])) if x != y]
                self.error(f"{side}: replayed flit {flit.seq} at cycle {record.cycle} differs from the first "
                           f"transmission in units {changed}")
            self.replays_compared[side] += 1
            return
        self.built[side][flit.seq] = list(flit.units[first:])
        self.tx[side].add(layout)
        self.starts[side][flit.seq] = record.cycle
        for message in record.messages:
            if message.op not in codec.ROW_OPS:
                continue
            covered = (message.last_seq - message.first_seq) % codec.SEQ_MOD
            self.tx[side].note_span(covered + 1)
            head_cycle = self.starts[side].get(message.first_seq)
            if head_cycle is not None and record.cycle - head_cycle != 2 * covered:
                self.error(f"{side}: {message.name} tag {message['tag']:#x} starts in flit {message.first_seq} "
                           f"at cycle {head_cycle} and ends in flit {flit.seq} at cycle {record.cycle}; its flits "
                           f"are not back to back")

    def on_rx(self, record):
        if not record.accepted:
            return
        side = record.side
        open_op, owed = self.rx_state[side]
        try:
            layout, open_op, owed = walk(record.flit, open_op, owed)
        except codec.ProtocolError as exc:
            self.error(f"{side}: received {exc}")
            return
        self.rx_state[side] = (open_op, owed)
        self.rx[side].add(layout)

    def report(self):
        self.env.log.info(f"replayed flits compared with their first transmission {self.replays_compared}")
        for side in ("a", "b"):
            for line in self.tx[side].summary():
                self.env.log.info(f"{side} sent {line}")
            for line in self.rx[side].summary():
                self.env.log.info(f"{side} received {line}")
        for text in self.errors:
            self.env.errors.append(f"packing: {text}")

    def expect_sent(self, problems):
        """Coverage the packer must reach with this traffic."""
        for side in ("a", "b"):
            cover = self.tx[side]
            for name in PLACED_CLASSES + ("grant",):
                if not cover.starts.get(name):
                    problems.append(f"{side}: no {name} header sent")
            if not cover.cu_cont:
                problems.append(f"{side}: no continuation after a credit unit")
            for name in ("read", "cpl", "mgt"):
                if not cover.cont_with.get(name):
                    problems.append(f"{side}: no {name} after a continuation")

        def heads(name):
            return {unit for side in ("a", "b") for unit in self.tx[side].op_heads.get(name, ())}
        # a two-unit header is never split, so unit 29 is the last a WR_L can start at
        for name, unit in (("WR_L", 29), ("WR_S", 30), ("CPL_D", 30)):
            if unit not in heads(name):
                problems.append(f"no {name} header at unit {unit}")
        seen = {mix_key(mix) for side in ("a", "b") for mix in self.tx[side].mixes}
        for pair in class_pairs():
            if not any(pair <= mix for mix in seen):
                problems.append(f"no flit holds both {' and '.join(sorted(pair))}")
        if not any(self.tx[side].spans.get(3) for side in ("a", "b")):
            problems.append("no row message across three flits")
        if max(self.tx[side].richest() for side in ("a", "b")) < 5:
            problems.append("no flit with five message classes")


class Spreader:
    """Moves the whole messages of every protocol flit on one direction apart with NOP units.

    Messages of the rarer classes are aimed at units where that class has not started yet.
    """

    rare = ("mgt", "cpl_a", "atom")

    def __init__(self, env, sender, seed):
        self.env = env
        self.walker = FlitWalker()
        self.rng = random.Random(seed)
        self.count = 0
        self.moved = 0
        self.placed = {name: set() for name in self.rare}
        env.link.mutate_when(sender, self.mutate)

    def _aim(self, layout):
        for index, segment in enumerate(layout.whole()):
            name = CLASS_OF.get(segment.op)
            if name not in self.rare:
                continue
            units = reachable(layout, index)
            missing = [u for u in units if u not in self.placed[name]]
            unit = self.rng.choice(missing or list(units))
            self.placed[name].add(unit)
            return index, unit
        return spread_target(self.count)

    def mutate(self, record):
        flit = record.flit
        if flit.ftype == codec.FT_INIT:
            if record.epoch_start:
                self.walker.reset()
            return None
        if flit.ftype != codec.FT_PROT:
            return None
        layout = self.walker.layout(flit)
        self.count += 1
        changed = spread(flit, layout, self.rng, self._aim(layout))
        if changed is not None:
            self.moved += 1
        return changed


# STIMULUS

class Release:
    def __init__(self, action):
        self.action = action
        self.open = True

    def release(self):
        if self.open:
            self.open = False
            self.action()


def atomic_beat(rng, addr, atop, size, value, swap=0):
    nbytes = 1 << size
    block = (addr & ~(nbytes - 1)) % 128
    if atop == ATOP_COMPARE:
        half = nbytes // 2
        outbound = (value | swap << (8 * half)) if addr % nbytes == 0 else (swap | value << (8 * half))
    else:
        outbound = value
    mask = (1 << (8 * nbytes)) - 1
    data = rng.getrandbits(1024) & ~(mask << (8 * block)) | outbound << (8 * block)
    return data, ((1 << nbytes) - 1) << block


class AtomicTraffic:
    """Atomics from one side to private rows of the peer, one at a time per row."""

    def __init__(self, env, side, rng):
        self.env = env
        self.side = side
        self.rng = rng
        base = MAP["rw"][0] + ATOMIC_BASE + (0x10000 if side == "b" else 0)
        self.free_rows = [base + 256 * k for k in range(ATOMIC_ROWS)]
        self.free_ids = list(ATOMIC_IDS)
        self.kinds = every_atomic()
        peer = PEER[side]
        for row in self.free_rows:
            data = rng.randbytes(256)
            env.mem[peer].mem.write(row, data)
            env.model.memory[peer].write(row, data)

    def _known_rows(self):
        # a row that a reset left undetermined has no expected original value until it is read back
        unknown = self.env.unknown_rows[PEER[self.side]]
        return [row for row in self.free_rows if row >> 8 not in unknown]

    def _issue(self):
        rng = self.rng
        env = self.env
        row = rng.choice(self._known_rows())
        self.free_rows.remove(row)
        axid = self.free_ids.pop(0)
        atop, size = rng.choice(self.kinds)
        operand = (1 << size) // 2 if atop == ATOP_COMPARE else 1 << size
        addr = row + rng.randrange(256 // operand) * operand
        value = rng.getrandbits(8 * operand)
        if atop == ATOP_COMPARE and rng.random() < 0.5:
            value = int.from_bytes(env.model.memory[PEER[self.side]].read(addr, operand), "little")
        beat = atomic_beat(rng, addr, atop, size, value, rng.getrandbits(8 * operand))

        def done():
            self.free_rows.append(row)
            self.free_ids.append(axid)
        env.req[self.side].write(env.remote(self.side, addr), [beat], awid=axid, size=size, atop=atop,
                                 info=Release(done))

    async def run(self, count, gap=24, gate=None):
        issued = 0
        while issued < count:
            if gate is not None and gate[self.side]:
                await self.env.cycles(4, self.side)
            elif self._known_rows() and self.free_ids and env_room(self.env, self.side):
                self._issue()
                issued += 1
                await self.env.cycles(self.rng.randrange(1, gap), self.side)
            else:
                await self.env.cycles(4, self.side)


def env_room(env, side):
    requester = env.req[side]
    return requester.aw.count() < 4 and requester.w.count() < 64


def gated(traffic, gate):
    """New bursts wait while the gate of their side is closed."""
    room = traffic._room
    traffic._room = lambda: not gate[traffic.side] and room()
    return traffic


async def mixed_traffic(env, count, atomics, backpressure=0.0, outstanding=12, atomic_gap=24, gate=None):
    """Random bursts, full-row streams and atomics from both sides at once."""
    gate = gate if gate is not None else {"a": False, "b": False}
    tasks = []
    for side in ("a", "b"):
        rng = random.Random(env.rng.getrandbits(32))
        if backpressure:
            env.req[side].backpressure(rng, valid_gap=backpressure / 2, ready_gap=backpressure)
            env.memory_backpressure(side, random.Random(rng.getrandbits(32)), backpressure)
        bursts = gated(Traffic(env, side, random.Random(rng.getrandbits(32))), gate)
        tasks.append(cocotb.start_soon(bursts.run(count, outstanding=outstanding)))
        rows = gated(Traffic(env, side, random.Random(rng.getrandbits(32)), full_rows=True, regions=[("rw", 1)]),
                     gate)
        tasks.append(cocotb.start_soon(rows.run(count, outstanding=outstanding)))
        tasks.append(cocotb.start_soon(AtomicTraffic(env, side, random.Random(rng.getrandbits(32))).run(
            atomics, gap=atomic_gap, gate=gate)))
    for task in tasks:
        await task


def rx_gaps(env, seed, probability):
    """Cycles without pcs_rx_valid between any two beats, on both receivers."""
    rng = random.Random(seed)
    deliver = env.link.next_rx

    def gappy(side, cycle, time):
        if rng.random() < probability:
            return None
        return deliver(side, cycle, time)
    env.link.next_rx = gappy


def check_problems(env, problems):
    for text in problems:
        env.error(f"coverage: {text}")


# PACKING

@cocotb.test()
async def packing_mix(dut):
    env = await setup(dut, watchdog=300000)
    watch = PackWatch(env)
    await env.bring_up()
    await start_tsync(env)
    await mixed_traffic(env, 250, atomics=150, atomic_gap=8)
    await env.drain()
    await stop_tsync(env)
    watch.report()
    problems = []
    watch.expect_sent(problems)
    check_problems(env, problems)
    await env.finish()


@cocotb.test()
async def unpack_positions(dut):
    env = await setup(dut, watchdog=300000)
    await env.bring_up()
    await start_tsync(env)
    watch = PackWatch(env)
    spreaders = [Spreader(env, side, gsl_cases.seed() * 10 + index) for index, side in enumerate(("a", "b"))]
    await mixed_traffic(env, 100, atomics=40)

    # light load leaves room in the flits, so the rarer classes can be moved anywhere
    tasks = []
    for side in ("a", "b"):
        rng = random.Random(env.rng.getrandbits(32))
        tasks.append(cocotb.start_soon(AtomicTraffic(env, side, rng).run(150, gap=40)))
        reads = Traffic(env, side, random.Random(rng.getrandbits(32)), regions=[("rw", 1)], full_rows=True)
        tasks.append(cocotb.start_soon(reads.run(150, outstanding=2, write=False)))
    for task in tasks:
        await task
    await env.drain()
    await stop_tsync(env)
    watch.report()
    problems = []
    for side in ("a", "b"):
        cover = watch.rx[side]
        for name in MOVABLE:
            shortest = cover.shortest.get(name, codec.UNITS)
            seen = cover.starts.get(name, set())
            missing = sorted(set(range(1, codec.UNITS - shortest + 1)) - seen)
            env.log.info(f"{side} received {name} at {len(seen)} units, missing {missing}")
            if missing:
                problems.append(f"{side}: {name} header never received at units {missing}")
    env.log.info(f"flits spread {[s.moved for s in spreaders]} of {[s.count for s in spreaders]}")
    check_problems(env, problems)
    await env.finish()


# REPLAY OF MIXED FLITS

@cocotb.test()
async def replay_mixed_flits(dut):
    env = await setup(dut, watchdog=300000)
    await env.bring_up()
    await start_tsync(env)
    watch = PackWatch(env)
    hits = {s: {"rich": 0, "cont_new": 0, "tail_out": 0, "cu_cont": 0} for s in ("a", "b")}
    last = {"a": -1000, "b": -1000}
    kinds = ("corrupt", "err", "drop")

    def chooser(side, kind):
        def select(record):
            layout = getattr(record, "pack_layout", None)
            flit = record.flit
            if layout is None or flit.replayed or record.cycle - last[side] < 300:
                return False
            if kinds[flit.seq % 3] != kind:
                return False
            classes = layout.classes()
            tally = hits[side]
            wanted = None
            if len(classes - {"cu"}) >= 4 and tally["rich"] < 6:
                wanted = "rich"
            elif "cu" in classes and "cont" in classes and tally["cu_cont"] < 3:
                wanted = "cu_cont"
            elif "cont" in classes and len(classes - {"cu", "cont"}) >= 2 and tally["cont_new"] < 4:
                wanted = "cont_new"
            elif layout.tail() is not None and len(layout.whole()) >= 2 and tally["tail_out"] < 4:
                wanted = "tail_out"
            if wanted is None:
                return False
            tally[wanted] += 1
            last[side] = record.cycle
            return True
        return select
    for side in ("a", "b"):
        env.link.corrupt_when(side, chooser(side, "corrupt"))
        env.link.err_when(side, chooser(side, "err"))
        env.link.drop_when(side, chooser(side, "drop"))
    await mixed_traffic(env, 250, atomics=60)
    await env.drain()
    for side in ("a", "b"):
        env.link.corrupt_when(side, None)
        env.link.err_when(side, None)
        env.link.drop_when(side, None)
    await stop_tsync(env)
    watch.report()
    env.log.info(f"flits hit {hits}")
    problems = []
    for side in ("a", "b"):
        for name, count in hits[side].items():
            if not count:
                problems.append(f"{side}: no {name} flit was hit")
        resets = await env.csr_read(side, R_CNT["LINK_RESET"])
        if resets:
            env.error(f"{side}: {resets} link resets")
    if not env.lat["replay"]:
        problems.append("no replay measured")
    check_problems(env, problems)
    await env.finish()


# COMPLETION ORDER

class ReadPool:
    """Reads of the local memory, each with its own latency, returned earliest due first."""

    def __init__(self, ram):
        self.ram = ram
        self.items = []
        self.current = None
        self.serial = 0
        self.sent = []

    def append(self, entry):
        entry[0] += self.ram.rng.randrange(self.ram.spread)
        if entry[2] >> 8 in self.ram.slow_rows:
            entry[0] += self.ram.slow_latency
        entry.append(self.serial)
        self.serial += 1
        self.items.append(entry)

    def __len__(self):
        return len(self.items)

    def __getitem__(self, index):
        if index != 0:
            raise IndexError(index)
        if self.current is not None and self.current[6]:
            return self.current
        heads = {}
        for entry in self.items:
            heads.setdefault(entry[1], entry)
        self.current = min(heads.values(), key=lambda e: (e[0], e[8]))
        return self.current

    def popleft(self):
        self.items.remove(self.current)
        self.sent.append(self.current[8])
        self.current = None

    def clear(self):
        self.items.clear()
        self.current = None

    def inversions(self):
        return sum(1 for before, after in zip(self.sent, self.sent[1:]) if after < before)


class WriteQueue(deque):
    """Writes of the local memory in arrival order, each with its own extra latency."""

    def __init__(self, ram):
        super().__init__()
        self.ram = ram

    def append(self, entry):
        entry[0] += self.ram.rng.randrange(self.ram.write_spread)
        super().append(entry)


class ReorderRam(ExclusiveRam):
    spread = 400
    write_spread = 1

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.reads = ReadPool(self)
        self.writes = WriteQueue(self)
        self.slow_rows = set()
        self.slow_latency = 0


async def reorder_env(dut, spread, write_spread=1):
    ReorderRam.spread = spread
    ReorderRam.write_spread = write_spread
    original = gsl_env.ExclusiveRam
    gsl_env.ExclusiveRam = ReorderRam
    try:
        env = Env(dut, seed=gsl_cases.seed(), layout=LAYOUT, exclusive=True, mem_latency=4, watchdog=400000)
        await env.start()
    finally:
        gsl_env.ExclusiveRam = original
    return env


class ReadMix:
    """Reads of many IDs, sizes and burst types from one side, over rows nobody writes."""

    def __init__(self, env, side, rng, ids, pages=16, slow_rows=(), slow_share=0.0, refused_share=0.0):
        self.env = env
        self.refused_share = refused_share
        self.side = side
        self.rng = rng
        self.ids = ids
        self.pages = pages
        self.slow_rows = sorted(slow_rows)
        self.slow_share = slow_share
        self.slow_issued = 0
        self.in_flight = 0

    def _shape(self):
        rng = self.rng
        roll = rng.random()
        if roll < 0.15:
            size = rng.choice([4, 5, 6, 7])
            length = rng.choice([1, 3, 7, 15])
            return BURST_WRAP, size, length
        size = rng.choice([0, 2, 3, 5, 6, 7, 7, 7])
        length = rng.choice([0, 1, 1, 3, 7, 15, 31, 63]) if size == 7 else rng.randrange(64)
        return BURST_INCR, size, min(length, 4096 // (1 << size) - 1)

    def issue(self):
        rng = self.rng
        if self.slow_rows and rng.random() < self.slow_share:
            self.slow_issued += 1
            self.in_flight += 1
            self.env.req[self.side].read(self.env.remote(self.side, rng.choice(self.slow_rows) << 8), length=1,
                                         arid=rng.choice(self.ids), info=Release(self._done))
            return
        burst, size, length = self._shape()
        nbytes = 1 << size
        total = nbytes * (length + 1)
        region = "rw"
        if rng.random() < self.refused_share:
            # refused or read-only windows answer without the memory's latency
            region = rng.choice(["ro", "wo", "hole", "none"])
        page = MAP[region][0] + rng.randrange(self.pages) * 4096
        if burst == BURST_WRAP:
            addr = page + rng.randrange(4096 // total) * total + rng.randrange(length + 1) * nbytes
        else:
            addr = page + rng.randrange((4096 - total) // nbytes + 1) * nbytes
            if rng.random() < 0.3:
                addr += rng.randrange(nbytes)
        self.in_flight += 1
        self.env.req[self.side].read(self.env.remote(self.side, addr), length=length, arid=rng.choice(self.ids),
                                     size=size, burst=burst, info=Release(self._done))

    def _done(self):
        self.in_flight -= 1

    async def run(self, count, outstanding):
        for _ in range(count):
            while self.in_flight >= outstanding or self.env.req[self.side].ar.count() >= 4:
                await self.env.cycles(2, self.side)
            self.issue()


def out_of_order(env, side, kind="read"):
    """Bursts that completed on s_axi ahead of one of the same kind accepted before them."""
    done = "r_cycle" if kind == "read" else "b_cycle"
    bursts = [t for t in env.completed[side] if t.kind == kind and hasattr(t, done) and not t.atop]
    bursts.sort(key=lambda t: getattr(t, done))
    count = 0
    latest = -1
    for txn in bursts:
        if txn.cycle < latest:
            count += 1
        latest = max(latest, txn.cycle)
    return count


@cocotb.test()
async def completion_order(dut):
    env = await reorder_env(dut, spread=400, write_spread=200)
    await env.bring_up()
    await start_tsync(env)
    tasks = []
    for side, ids in (("a", list(range(0x00, 0x20))), ("b", list(range(0x80, 0xA0)))):
        rng = random.Random(env.rng.getrandbits(32))
        env.req[side].backpressure(random.Random(rng.getrandbits(32)), ready_gap=0.3)
        # reads use the first 16 pages of rw, writes the pages above them and windows reads never see
        tasks.append(cocotb.start_soon(ReadMix(env, side, rng, ids, refused_share=0.1).run(200, outstanding=48)))
        rows = Traffic(env, side, random.Random(rng.getrandbits(32)), regions=[("rw", 1)], full_rows=True)
        rows._address = lambda burst, size, length, t=rows: MAP["rw"][0] + 0x10000 + t.rng.randrange(256) * 256
        tasks.append(cocotb.start_soon(rows.run(100, outstanding=8, write=True)))
        others = Traffic(env, side, random.Random(rng.getrandbits(32)),
                         regions=[("wo", 3), ("ro", 1), ("hole", 1), ("none", 1)], fixed=0, coherent=0)
        tasks.append(cocotb.start_soon(others.run(80, outstanding=8, write=True)))
    for task in tasks:
        await task
    await env.drain()
    await stop_tsync(env)
    for side in ("a", "b"):
        late = out_of_order(env, side)
        pool = env.slave[PEER[side]].reads
        env.log.info(f"{side}: {late} read bursts completed ahead of an earlier one; memory of "
                     f"{PEER[side]} returned {pool.inversions()} reads out of order")
        if late < 20:
            env.error(f"{side}: only {late} read bursts completed out of order, the case is not exercised")
        data_beats = sum(t.length + 1 for t in env.completed[side] if t.kind == "read" and t.status == ST_OKAY)
        env.log.info(f"{side}: {data_beats} read beats compared byte for byte")
        late_writes = out_of_order(env, side, "write")
        env.log.info(f"{side}: {late_writes} write bursts completed ahead of an earlier one")
        for kind in ("read", "write"):
            failed = sum(1 for t in env.completed[side] if t.kind == kind and t.status != ST_OKAY)
            env.log.info(f"{side}: {failed} {kind} bursts completed with an error")
            if not failed:
                env.error(f"{side}: no {kind} was refused, so no completion overtook a memory access")
        if late_writes < 10:
            env.error(f"{side}: only {late_writes} write bursts completed out of order")
    await env.finish()


@cocotb.test()
async def completion_timeouts(dut):
    env = await reorder_env(dut, spread=300)
    await env.bring_up()
    timeout = 2000
    slow_latency = timeout + env.tags + 1000
    slow_rows = {(MAP["rw"][0] + 15 * 4096 >> 8) + k for k in range(16)}
    for side in ("a", "b"):
        await env.csr_write(side, R_TAG_TIMEOUT, timeout)
        env.slave[side].slow_rows = slow_rows
        env.slave[side].slow_latency = slow_latency
    memory_status = env.model.memory_status

    def status(peer, row, kind, coherent=False):
        # a read of a slow row outlives its tag, so the requester answers it with SLVERR
        if kind == "read" and row in slow_rows:
            return ST_SLVERR
        return memory_status(peer, row, kind, coherent)
    env.model.memory_status = status
    mixes = {}
    tasks = []
    for side, ids in (("a", list(range(0x00, 0x10))), ("b", list(range(0xF0, 0x100)))):
        rng = random.Random(env.rng.getrandbits(32))
        mixes[side] = ReadMix(env, side, rng, ids, pages=15, slow_rows=slow_rows, slow_share=0.04)
        tasks.append(cocotb.start_soon(mixes[side].run(250, outstanding=32)))
    for task in tasks:
        await task
    await env.drain()

    # the late responses of the slow reads follow once the memories hold no more reads
    for _ in range((slow_latency + 600) // 16):
        if not any(len(env.slave[side].reads) for side in ("a", "b")):
            break
        await env.cycles(16)
    await env.cycles(300)
    for side in ("a", "b"):
        slow = mixes[side].slow_issued
        env.log.info(f"{side}: {slow} reads timed out, {out_of_order(env, side)} bursts completed ahead of an "
                     f"earlier one")
        if slow < 4:
            env.error(f"{side}: only {slow} reads of slow rows")
        for name in ("TIMEOUT", "LATE_RSP"):
            value = await env.csr_read(side, R_CNT[name])
            if value != slow:
                env.error(f"{side}: CNT_{name} is {value}, expected {slow}")
        quarantined = (await env.csr_read(side, R_STATUS)) >> 16 & 0x3FF
        uncorrectable = await env.csr_read(side, R_ERR_UNCOR_STATUS)
        if quarantined or uncorrectable:
            env.error(f"{side}: {quarantined} tags still quarantined, uncorrectable status {uncorrectable:#x}")
    await env.finish()


# BACKPRESSURE

@cocotb.test()
async def backpressure_mix(dut):
    env = await setup(dut, watchdog=400000)
    await env.bring_up()
    await start_tsync(env)
    watch = PackWatch(env)
    rx_gaps(env, gsl_cases.seed() + 77, 0.25)
    await mixed_traffic(env, 100, atomics=20, backpressure=0.4)
    await env.drain(limit=200000)
    await stop_tsync(env)
    watch.report()
    await env.finish()


# LINK RESET UNDER MIXED TRAFFIC

def fuzzy_outstanding(env):
    return any(txn.fuzzy for side in ("a", "b") for queues in (env.b_expect[side], env.r_expect[side])
               for queue in queues.values() for txn in queue)


@cocotb.test()
async def link_reset_mixed(dut):
    env = await setup(dut, watchdog=300000, link_hold=300)
    await env.bring_up()
    await start_tsync(env)
    watch = PackWatch(env)
    # A stops issuing from the link reset until the model knows its link is back, because a request
    # taken in between may go either way and the scoreboard cannot time it; B keeps issuing throughout
    gate = {"a": False, "b": False}
    traffic = cocotb.start_soon(mixed_traffic(env, 200, atomics=50, gate=gate))
    await env.cycles(800)
    while min(env.outstanding.values()) < 6:
        await env.cycles(1)
    in_flight = dict(env.outstanding)
    marks = {side: len(env.completed[side]) for side in ("a", "b")}
    gate["a"] = True
    env.mark_outstanding_fuzzy("a")
    env.mark_outstanding_fuzzy("b")
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
    env.link_state["a"] = LINK_DOWN
    resets = len(env.link_resets["b"])
    for _ in range(200):
        if len(env.link_resets["b"]) > resets:
            break
        await env.cycles(4)
    for side in ("a", "b"):
        await env.wait_active(side)
        env.link_state[side] = LINK_ACTIVE
    env.fuzzy["a"] = False
    env.fuzzy["b"] = False
    gate["a"] = False

    # rows the reset left undetermined are read back once nothing from around it is outstanding
    for _ in range(4000):
        if not fuzzy_outstanding(env):
            break
        await env.cycles(16)
    else:
        env.error("requests from around the link reset still outstanding after 64,000 cycles")
    env.resync_unknown()
    await traffic
    await env.drain(limit=60000)
    flushed = {side: sum(1 for t in env.completed[side][marks[side]:] if t.fuzzy and t.status == ST_SLVERR)
               for side in ("a", "b")}
    env.log.info(f"requests outstanding at the link reset {in_flight}, completed with SLVERR around it {flushed}")
    for side in ("a", "b"):
        if not flushed[side]:
            env.error(f"{side}: no request in flight completed with SLVERR across the link reset")
    env.resync_unknown()
    await cocotb.start_soon(mixed_traffic(env, 60, atomics=15))
    await env.drain()
    await stop_tsync(env)
    watch.report()
    await env.finish()
    link_resets = [await env.csr_read(side, R_CNT["LINK_RESET"]) for side in ("a", "b")]
    if link_resets != [1, 1]:
        raise AssertionError(f"link resets {link_resets}, expected one on each side")
    status = await env.csr_read("b", R_ERR_COR_STATUS)
    if not status >> ERRC_PEER_RESET & 1:
        raise AssertionError("b: PEER_RESET not recorded")
