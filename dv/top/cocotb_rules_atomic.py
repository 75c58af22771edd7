import os
import random
from collections import defaultdict, deque

import cocotb
from cocotb.triggers import Event, ReadOnly, RisingEdge

import gsl_cases
import gsl_codec as codec
import gsl_env
from cocotb_errors import back_up, before_fault
from cocotb_top import AtomicIds, atomic_beat, start_serial
from gsl_atomicmodel import ATOP_COMPARE, ATOP_LOAD, ATOP_STORE, ATOP_SWAP, every_atomic
from gsl_axiram import EXOKAY, OKAY, ExclusiveRam
from gsl_codec import AK_COMPARE, AK_STORE, atomic_result
from gsl_env import (
    CTRL_LINK_EN, CTRL_LINK_RESET, CTRL_ROOT, CTRL_RSTPREP, R_ATOM_PEAK, R_ATOM_STATUS, R_CNT, R_CNT_ATOM, R_CTRL,
    R_ERR_UNCOR_STATUS, R_STATUS, R_TAG_TIMEOUT, Env,
)
from gsl_linkmodel import PEER
from gsl_model import ST_OKAY, ST_SLVERR, SparseBytes, atop_valid

LAYOUT = int(os.environ.get("GSL_LAYOUT", "1"))

SIDES = ("a", "b")
HAZARD_ENTRIES = 8 if LAYOUT else 32

# AWATOP operations and endianness
OP_ADD = 0
OP_EOR = 2
OP_SET = 3
OP_SMAX = 4
OP_UMIN = 7
BIG_ENDIAN = 8

# A completion accepted this close before the requester's link reset may still be in its receive
# path when the flush runs, so either status is accepted for it.
FLUSH_SLACK = 32
# cycles from the B of an atomic's write to the release of its hazard entry, allowed in ATOM_STATUS
RELEASE_SLACK = 8


async def setup(dut, ram=None, **kwargs):
    if ram is not None:
        gsl_env.ExclusiveRam = ram
    try:
        env = Env(dut, seed=gsl_cases.seed(), layout=LAYOUT, exclusive=True, **kwargs)
        await env.start()
    finally:
        gsl_env.ExclusiveRam = ExclusiveRam
    await env.bring_up()
    return env


def operand_bytes(atop, size):
    return (1 << size) // 2 if atop == ATOP_COMPARE else 1 << size


def lane_value(data, raddr, nbytes):
    return (data >> (8 * (raddr % 128))) & ((1 << (8 * nbytes)) - 1)


def read_word(memory, raddr, nbytes):
    return int.from_bytes(memory.read(raddr, nbytes), "little")


def new_value(atop, size, raddr, old, value, swap=0):
    """Memory value an atomic leaves at its operand bytes, given the value it read."""
    kind, operation, endian, nbytes = atop_valid(atop, size, 0, 1, raddr)
    if kind == AK_COMPARE:
        return atomic_result(kind, 0, nbytes, 0, old, value, swap)
    return atomic_result(kind, operation, nbytes, endian, old, value)


def be_value(value, nbytes):
    return int.from_bytes(value.to_bytes(nbytes, "little"), "big")


# RESPONSES OF ONE ATOMIC

class Ticket:
    """Info object of one s_axi atomic, released once its B and any R are in."""

    def __init__(self, env, side, pool_release=None, **fields):
        self.env = env
        self.side = side
        self.pool_release = pool_release
        self.event = Event()
        self.txn = None
        self.__dict__.update(fields)

    def release(self):
        if self.txn is None and self.env.completed[self.side]:
            self.txn = self.env.completed[self.side][-1]
        if self.pool_release is not None:
            self.pool_release()
            self.pool_release = None
        self.event.set()

    @property
    def status(self):
        return self.txn.status

    def old(self):
        return lane_value(self.txn.rdata, self.raddr, self.nbytes)


def keep_atomic_data(env, own=lambda txn: False):
    """Keep the R beat of every atomic on its transaction. Atomics for which own() is true skip the
    scoreboard's value check and are checked by the test."""
    plain = env._r_seen

    def r_seen(side, cycle, rid, rdata, rresp, rlast):
        queue = env.r_expect[side][rid]
        txn = queue[0] if queue else None
        if txn is not None and txn.kind == "write":
            txn.rdata = rdata
            txn.rresp = rresp
            txn.r_at = cycle
            if own(txn):
                queue.popleft()
                txn.rbeats = 1
                if not rlast:
                    env.error(f"{side}: atomic R for {txn.addr:#x} without RLAST")
                if txn.expect is None:
                    txn.early_r = True
                else:
                    env._finish(txn, "r")
                return
        plain(side, cycle, rid, rdata, rresp, rlast)
    env._r_seen = r_seen


async def issue(env, side, raddr, atop, size, value, swap, ids, rng, **fields):
    """One atomic on s_axi with an ID of its own; returns its ticket once it has completed."""
    axid, pool = await ids.take()
    ticket = Ticket(env, side, pool.release, raddr=raddr, atop=atop, size=size, value=value, swap=swap,
                    nbytes=operand_bytes(atop, size), **fields)
    env.req[side].write(env.remote(side, raddr), [atomic_beat(rng, raddr, atop, size, value, swap)],
                        awid=axid, size=size, atop=atop, info=ticket)
    await ticket.event.wait()
    return ticket


# M_AXI OBSERVER

class Atomic:
    def __init__(self, cycle, axid, addr):
        self.start = cycle
        self.end = None
        self.axid = axid
        self.addr = addr
        self.row = addr >> 8
        self.reads = 1
        self.writes = 0
        self.write_lock = None
        self.r_cycle = None
        self.state = "reading"


class MemorySide:
    """Handshakes on one side's m_axi: atomics by hazard ID, from the first locked read to the B of
    the write that ends them (or to the R of a read that ends them without one), and plain accesses."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.reads = []                 # (AR cycle, row)
        self.writes = []                # [AW cycle, row, B cycle]
        self.atomics = []
        self.open = {}
        self.open_writes = defaultdict(deque)
        self.listeners = []             # callable(cycle, event, atomic)
        self.task = cocotb.start_soon(self._run())

    def _end(self, atomic, cycle):
        atomic.end = cycle
        atomic.state = "done"
        del self.open[atomic.axid]
        for listener in self.listeners:
            listener(cycle, "end", atomic)

    async def _run(self):
        port = self.env.ports[self.side]
        names = ("awvalid", "awready", "awid", "awaddr", "awlock", "arvalid", "arready", "arid", "araddr",
                 "rvalid", "rready", "rid", "rresp", "rlast", "bvalid", "bready", "bid", "bresp")
        handles = {name: port.sig(f"m_axi_{name}") for name in names}
        while True:
            await RisingEdge(port.clk)
            await ReadOnly()
            cycle = self.env.now(self.side)
            value = {name: handle.value for name, handle in handles.items()}

            # RESPONSES
            if int(value["bvalid"]) and int(value["bready"]):
                axid = int(value["bid"])
                resp = int(value["bresp"])
                if axid >> 10:
                    atomic = self.open.get(axid)
                    if atomic is None:
                        self.env.error(f"{self.side}: m_axi atomic B on ID {axid:#x} with no atomic open")
                    elif atomic.write_lock and resp == OKAY:
                        atomic.state = "failed"
                    else:
                        atomic.resp = resp
                        self._end(atomic, cycle)
                elif self.open_writes[axid]:
                    self.open_writes[axid].popleft()[2] = cycle
            if int(value["rvalid"]) and int(value["rready"]) and int(value["rlast"]):
                axid = int(value["rid"])
                atomic = self.open.get(axid) if axid >> 10 else None
                if atomic is not None:
                    atomic.r_cycle = cycle
                    atomic.state = "read"
                    atomic.resp = int(value["rresp"])
                    if atomic.resp not in (OKAY, EXOKAY):
                        self._end(atomic, cycle)

            # REQUESTS
            if int(value["awvalid"]) and int(value["awready"]):
                axid = int(value["awid"])
                addr = int(value["awaddr"])
                if axid >> 10:
                    atomic = self.open.get(axid)
                    if atomic is None:
                        self.env.error(f"{self.side}: m_axi atomic AW {addr:#x} with no read before it")
                    else:
                        atomic.writes += 1
                        atomic.write_lock = int(value["awlock"])
                        atomic.state = "writing"
                else:
                    entry = [cycle, addr >> 8, None]
                    self.writes.append(entry)
                    self.open_writes[axid].append(entry)
            if int(value["arvalid"]) and int(value["arready"]):
                axid = int(value["arid"])
                addr = int(value["araddr"])
                if axid >> 10:
                    atomic = self.open.get(axid)
                    if atomic is not None and atomic.state == "failed":
                        atomic.reads += 1
                        atomic.state = "reading"
                    else:
                        if atomic is not None:
                            # the previous atomic on this entry ended at its read (a failed compare)
                            self._end(atomic, atomic.r_cycle)
                        atomic = Atomic(cycle, axid, addr)
                        self.open[axid] = atomic
                        self.atomics.append(atomic)
                        for listener in self.listeners:
                            listener(cycle, "start", atomic)
                else:
                    self.reads.append((cycle, addr >> 8))

    def close(self):
        """Atomics whose read was their last access end at that read."""
        for atomic in list(self.open.values()):
            if atomic.state == "read":
                self._end(atomic, atomic.r_cycle)
        for atomic in self.open.values():
            self.env.error(f"{self.side}: atomic at {atomic.addr:#x} from cycle {atomic.start} never ended "
                           f"(state {atomic.state})")


class Arrivals:
    """Requests accepted at one completer, in arrival order."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.log = []                   # (cycle, kind, row, message)
        env.link.rx_listeners.append(self._on_rx)

    def _on_rx(self, record):
        if record.side != self.side or not record.accepted:
            return
        for message in record.messages:
            if message.op in codec.READS:
                kind = "read"
            elif message.op == codec.OP_ATOM:
                kind = "atomic"
            elif message.op in codec.REQUESTS:
                kind = "write"
            else:
                continue
            self.log.append((record.cycle, kind, message["addr"] >> 8, message))


def check_order(env, side, arrivals, memory):
    """Rules of the specification between atomics and the requests around them at one completer:
    a later request to an atomic's row issues after the atomic has ended, two atomics to one row never
    overlap, and an atomic starts its read only after every earlier write has its B."""
    memory.close()
    ops = []
    by_row = defaultdict(lambda: defaultdict(list))
    for index, (cycle, kind, row, message) in enumerate(arrivals.log):
        if env.model.completer_status(side, row, "atomic" if kind == "atomic" else kind) != ST_OKAY:
            continue
        if kind == "write" and not message.get("strobe", 1):
            continue
        by_row[row][kind].append(index)
    found = defaultdict(lambda: defaultdict(list))
    for cycle, row in memory.reads:
        found[row]["read"].append((cycle, cycle))
    for start, row, end in memory.writes:
        found[row]["write"].append((start, end))
    for atomic in memory.atomics:
        found[atomic.row]["atomic"].append((atomic.start, atomic.end))
    for row in set(by_row) | set(found):
        for kind in ("read", "write", "atomic"):
            want = by_row[row][kind]
            got = sorted(found[row][kind])
            if len(want) != len(got):
                env.error(f"{side}: row {row:#x}: {len(want)} {kind} requests arrived, {len(got)} on m_axi")
                continue
            ops += [(index, kind, row, start, end) for index, (start, end) in zip(want, got)]
    ops.sort()
    atomics = [op for op in ops if op[1] == "atomic"]
    writes = [op for op in ops if op[1] == "write"]
    pairs = 0
    bad = 0
    for index, _, row, start, end in atomics:
        for other, kind, other_row, other_start, other_end in ops:
            if other > index and other_row == row:
                pairs += 1
                if other_start <= end:
                    bad += 1
                    if bad <= 6:
                        env.error(f"{side}: {kind} to row {row:#x} (arrival {other}) issued at cycle {other_start}, "
                                  f"while the earlier atomic (arrival {index}) ran from {start} to {end}")
        for other, _, other_row, other_start, other_end in writes:
            if other < index:
                pairs += 1
                if other_end is None or other_end >= start:
                    bad += 1
                    if bad <= 6:
                        env.error(f"{side}: atomic to row {row:#x} (arrival {index}) read at cycle {start}, before "
                                  f"the B ({other_end}) of the earlier write to row {other_row:#x} (arrival {other})")
    env.checks["order_pairs"] += pairs
    env.log.info(f"{side}: {len(atomics)} atomics, {len(ops) - len(atomics)} plain accesses, {pairs} ordered "
                 f"pairs checked at the completer")
    return pairs


# RACES ON ONE WORD

class Word:
    """One contended word with its own invariant."""

    def __init__(self, name, raddr, nbytes, initial):
        self.name = name
        self.raddr = raddr
        self.nbytes = nbytes
        self.initial = initial
        self.olds = []
        self.added = []


@cocotb.test()
async def race_one_word(dut):
    """Four agents a side run compare-and-swap increments, fetch-adds of 64 and 32 bits on
    overlapping bytes, big-endian adds and swaps on words of the peer, both ways at once, with
    failed exclusives and backpressure. Every result follows arrival order, each counter ends at
    its initial value plus its successful increments, and swaps lose no value."""
    env = await setup(dut, mem_latency=10)
    rng = random.Random(env.rng.getrandbits(32))
    keep_atomic_data(env)
    words = {}
    for side in SIDES:
        peer = PEER[side]
        base = 0x2A000 if side == "a" else 0x2B000
        memory = env.mem[peer].mem
        layout = [
            Word("cas64", base + 0x40, 8, rng.getrandbits(40)),
            Word("cas32", base + 0x54, 4, rng.getrandbits(20)),
            Word("add64", base + 0x148, 8, rng.getrandbits(30)),
            Word("add32", base + 0x14C, 4, None),
            Word("swap", base + 0x158, 8, rng.getrandbits(64)),
            Word("be", base + 0x160, 8, rng.getrandbits(40)),
        ]
        for word in layout:
            if word.initial is not None:
                stored = be_value(word.initial, 8) if word.name == "be" else word.initial
                data = stored.to_bytes(word.nbytes, "little")
                memory.write(word.raddr, data)
                env.model.memory[peer].write(word.raddr, data)
        layout[3].initial = layout[2].initial >> 32
        words[side] = {word.name: word for word in layout}
        env.touched_rows[peer].update((base >> 8, (base >> 8) + 1))
        env.req[side].backpressure(random.Random(rng.getrandbits(32)), 0.15, 0.2)
        env.slave[peer].fail_rate = 0.2
        env.slave[peer].set_backpressure(0.1, 0.1)
    start_serial(env)
    arrivals = {side: Arrivals(env, side) for side in SIDES}
    memory = {side: MemorySide(env, side) for side in SIDES}

    async def agent(side, axid, rounds, seed):
        local = random.Random(seed)
        mine = words[side]
        guess = {"cas64": mine["cas64"].initial, "cas32": mine["cas32"].initial}
        ids = AtomicIds(env, side, axid, 1)
        for _ in range(rounds):
            name = local.choice(("cas64", "cas64", "cas32", "cas32", "add64", "add32", "swap", "be"))
            word = mine[name]
            if name.startswith("cas"):
                size = 4 if name == "cas64" else 3
                mask = (1 << (8 * word.nbytes)) - 1
                ticket = await issue(env, side, word.raddr, ATOP_COMPARE, size, guess[name],
                                     (guess[name] + 1) & mask, ids, local)
                if ticket.status == ST_OKAY:
                    old = ticket.old()
                    if old == guess[name]:
                        word.olds.append(old)
                        guess[name] = (old + 1) & mask
                    else:
                        guess[name] = old
            elif name == "swap":
                value = local.getrandbits(64)
                ticket = await issue(env, side, word.raddr, ATOP_SWAP, 3, value, 0, ids, local)
                if ticket.status == ST_OKAY:
                    word.olds.append(ticket.old())
                    word.added.append(value)
            else:
                value = local.randrange(1, 1 << 12)
                size = 2 if name == "add32" else 3
                atop = ATOP_LOAD | OP_ADD | (BIG_ENDIAN if name == "be" else 0)
                if local.random() < 0.3:
                    atop = ATOP_STORE | OP_ADD | (BIG_ENDIAN if name == "be" else 0)
                operand = be_value(value, 8) if name == "be" else value
                ticket = await issue(env, side, word.raddr, atop, size, operand, 0, ids, local)
                if ticket.status == ST_OKAY:
                    word.added.append(value)
            if ticket.status != ST_OKAY:
                env.error(f"{side}: {name} atomic at {word.raddr:#x} completed with {ticket.status}")

    tasks = [cocotb.start_soon(agent(side, 0x40 + index, 30, rng.getrandbits(32)))
             for side in SIDES for index in range(4)]
    for task in tasks:
        await task
    await env.drain(limit=20000)
    await env.cycles(200)

    for side in SIDES:
        peer = PEER[side]
        memory_now = env.mem[peer].mem
        mine = words[side]
        for name in ("cas64", "cas32"):
            word = mine[name]
            final = read_word(memory_now, word.raddr, word.nbytes)
            count = len(word.olds)
            want = [(word.initial + index) % (1 << (8 * word.nbytes)) for index in range(count)]
            if sorted(word.olds) != sorted(want) or final != (word.initial + count) % (1 << (8 * word.nbytes)):
                env.error(f"{side}: {name} at {word.raddr:#x}: {count} successful increments from "
                          f"{word.initial:#x}, memory {final:#x}, old values {sorted(word.olds)[:6]}...")
            env.log.info(f"{side}: {name} counted {count} increments")
        pair = read_word(memory_now, mine["add64"].raddr, 8)
        want = mine["add64"].initial + sum(mine["add64"].added) + (sum(mine["add32"].added) << 32)
        if pair != want:
            env.error(f"{side}: overlapping adds at {mine['add64'].raddr:#x} left {pair:#x}, expected {want:#x}")
        be = be_value(read_word(memory_now, mine["be"].raddr, 8), 8)
        if be != mine["be"].initial + sum(mine["be"].added):
            env.error(f"{side}: big-endian adds left {be:#x}, expected {mine['be'].initial + sum(mine['be'].added):#x}")
        swap = mine["swap"]
        if sorted(swap.olds + [read_word(memory_now, swap.raddr, 8)]) != sorted([swap.initial] + swap.added):
            env.error(f"{side}: swaps at {swap.raddr:#x} lost or repeated a value")
        check_order(env, peer, arrivals[peer], memory[peer])
        if env.slave[peer].counts["ex_forced"] == 0:
            env.error(f"{peer}: no exclusive write was failed")
    await env.finish(drain=False)
    if env.checks["atomic_old"] < 100:
        raise AssertionError(f"only {env.checks['atomic_old']} atomic results checked")


# PLAIN REQUESTS BESIDE LOCKED ONES

@cocotb.test()
async def plain_beside_locked(dut):
    """Atomics of every kind, full and narrow writes and reads over the same words of two rows,
    both ways at once against a 40-cycle memory that fails 30% of exclusive writes. No plain
    write or later read overlaps an atomic on m_axi, and every value follows arrival order."""
    env = await setup(dut, mem_latency=40)
    rng = random.Random(env.rng.getrandbits(32))
    keep_atomic_data(env)
    legal = every_atomic()
    rows = {"a": [0x2C0, 0x2C1], "b": [0x2D0, 0x2D1]}
    for side in SIDES:
        peer = PEER[side]
        env.touched_rows[peer].update(rows[side])
        env.slave[peer].fail_rate = 0.3
        env.req[side].backpressure(random.Random(rng.getrandbits(32)), 0.1, 0.1)
    start_serial(env)
    arrivals = {side: Arrivals(env, side) for side in SIDES}
    memory = {side: MemorySide(env, side) for side in SIDES}

    async def stream(side, count, seed):
        local = random.Random(seed)
        req = env.req[side]
        ids = AtomicIds(env, side, 0x40, 8)
        for _ in range(count):
            while env.outstanding[side] >= 12:
                await env.cycles(2, side)
            row = local.choice(rows[side])
            offset = local.choice((0x08, 0x10, 0x88))
            roll = local.random()
            plain_id = local.randrange(4)
            if roll < 0.45:
                atop, size = local.choice(legal)
                nbytes = operand_bytes(atop, size)
                raddr = (row << 8) + offset - offset % (1 << size)
                if atop == ATOP_COMPARE:
                    raddr += local.choice((0, nbytes))
                value = local.getrandbits(8 * nbytes)
                if atop == ATOP_COMPARE and local.random() < 0.5:
                    value = read_word(env.serial[PEER[side]].memory, raddr, nbytes)
                axid, pool = await ids.take()
                beat = atomic_beat(local, raddr, atop, size, value, local.getrandbits(64))
                req.write(env.remote(side, raddr), [beat], awid=axid, size=size, atop=atop, info=pool)
            elif roll < 0.6:
                req.write(env.remote(side, row << 8), [(local.getrandbits(1024), (1 << 128) - 1) for _ in range(2)],
                          awid=plain_id)
            elif roll < 0.75:
                raddr = (row << 8) + offset
                req.write(env.remote(side, raddr), [(local.getrandbits(1024), 0xFF << (raddr % 128))], awid=plain_id,
                          size=3)
            elif roll < 0.88:
                req.read(env.remote(side, (row << 8) + offset), length=0, arid=plain_id, size=3)
            else:
                req.read(env.remote(side, row << 8), length=1, arid=plain_id)
            if local.random() < 0.2:
                await env.cycles(local.randrange(30), side)

    tasks = [cocotb.start_soon(stream(side, 160, rng.getrandbits(32))) for side in SIDES]
    for task in tasks:
        await task
    await env.drain(limit=30000)
    await env.cycles(200)
    pairs = sum(check_order(env, PEER[side], arrivals[PEER[side]], memory[PEER[side]]) for side in SIDES)
    await env.finish(drain=False)
    if not pairs or env.checks["serial_read"] == 0 or env.checks["atomic_old"] == 0:
        raise AssertionError(f"{pairs} ordered pairs, {env.checks['serial_read']} reads and "
                             f"{env.checks['atomic_old']} atomic results checked")


# A LOCAL AGENT WRITING DURING A REMOTE ATOMIC

class PlainRam(ExclusiveRam):
    """Memory without exclusive support: a locked read is answered OKAY and opens no reservation."""

    def _sample_read(self, entry):
        if entry[4]:
            self.counts["ex_unlocked_read"] += 1
            entry[4] = 0
        super()._sample_read(entry)

    def _do_write(self, entry):
        if entry[4]:
            # such a slave performs the write and answers OKAY, which the completer must not see
            # as an exclusive failure, because it never got EXOKAY
            self.counts["locked_write"] = self.counts.get("locked_write", 0) + 1
            entry[4] = 0
        return super()._do_write(entry)


# (atomic kind, AWSIZE, offset in the row, compare against memory, local write offset and length)
LOCAL_CASES = [
    (ATOP_LOAD | OP_ADD, 3, 0x10, None, 0x10, 8),
    (ATOP_SWAP, 2, 0x24, None, 0x20, 16),
    (ATOP_COMPARE, 4, 0x30, True, 0x34, 4),
    (ATOP_STORE | OP_EOR, 3, 0x88, None, 0x80, 8),
    (ATOP_LOAD | BIG_ENDIAN | OP_SMAX, 2, 0xFC, None, 0xF8, 4),
    (ATOP_COMPARE, 3, 0x44, True, 0x44, 4),
    (ATOP_LOAD | OP_UMIN, 3, 0xC8, None, 0xC0, 64),
]


async def local_agent(dut, exclusive):
    ram = ExclusiveRam if exclusive else PlainRam
    env = await setup(dut, ram=ram, mem_latency=20)
    rng = random.Random(env.rng.getrandbits(32))
    base = 0x2E000
    ram_b = env.mem["b"]
    phase = {"local": True}
    keep_atomic_data(env, own=lambda txn: phase["local"])
    pending = {}

    def inject(cycle, what, addr, axid, lock, resp, data):
        if what != "read" or not axid >> 10 or addr not in pending:
            return
        offset, payload = pending.pop(addr)
        ram_b.mem.write(offset, payload)
        ram_b._clear_monitors(offset, len(payload))
    ram_b.listeners.append(inject)
    memory = MemorySide(env, "b")
    ids = AtomicIds(env, "a", 0x40, 4)
    for index, (atop, size, offset, matches, local_offset, local_length) in enumerate(LOCAL_CASES):
        row = base + index * 0x100
        raddr = row + offset
        nbytes = operand_bytes(atop, size)
        env.touched_rows["b"].add(row >> 8)
        env.unknown_rows["b"].add(row >> 8)
        before = bytearray(rng.randbytes(256))
        ram_b.mem.write(row, bytes(before))
        payload = rng.randbytes(local_length)
        after = bytearray(before)
        after[local_offset:local_offset + local_length] = payload
        pre = int.from_bytes(before[offset:offset + nbytes], "little")
        value = pre if matches else rng.getrandbits(8 * nbytes)
        swap = rng.getrandbits(8 * nbytes)
        overlaps = local_offset < offset + nbytes and offset < local_offset + local_length
        pending[raddr] = (row + local_offset, payload)
        retries = await env.csr_read("b", R_CNT_ATOM["RETRY"])
        ticket = await issue(env, "a", raddr, atop, size, value, swap, ids, rng)
        await env.cycles(60)
        retried = await env.csr_read("b", R_CNT_ATOM["RETRY"]) - retries
        seen = int.from_bytes(after[offset:offset + nbytes], "little")
        if exclusive and overlaps:
            # the local write clears the reservation, so the atomic runs again on the new value
            want_old, want_retries = seen, 1
        else:
            want_old, want_retries = pre, 0
        kind = atop_valid(atop, size, 0, 1, raddr)[0]
        result = new_value(atop, size, raddr, want_old, value, swap)
        want = bytearray(after)
        if not (kind == AK_COMPARE and want_old != value):
            want[offset:offset + nbytes] = result.to_bytes(nbytes, "little")
        got = ram_b.mem.read(row, 256)
        what = f"{'exclusive' if exclusive else 'plain'} memory, atop {atop:#04x} at {raddr:#x}, local write " \
               f"of {local_length} bytes at {row + local_offset:#x}"
        if ticket.status != ST_OKAY:
            env.error(f"{what}: completed with {ticket.status}")
        elif kind != AK_STORE and ticket.old() != want_old:
            env.error(f"{what}: returned {ticket.old():#x}, expected {want_old:#x}")
        if got != bytes(want):
            first = next(i for i in range(256) if got[i] != want[i])
            env.error(f"{what}: row differs from byte {first:#x} ({got[first]:#04x}, expected {want[first]:#04x})")
        if retried != want_retries:
            env.error(f"{what}: CNT_ATOM_RETRY rose by {retried}, expected {want_retries}")
        env.checks["local_agent"] += 1
    memory.close()
    locks = {atomic.write_lock for atomic in memory.atomics if atomic.writes}
    if locks != {int(exclusive)}:
        env.error(f"b: atomic writes with AWLOCK {locks} on a memory {'with' if exclusive else 'without'} "
                  f"exclusive support")
    if not exclusive and ram_b.counts.get("locked_write"):
        env.error(f"b: {ram_b.counts['locked_write']} locked writes after reads answered OKAY")

    # link atomics alone stay atomic, with or without exclusive support
    env.resync_unknown()
    phase["local"] = False
    start_serial(env)
    word = base + 0x1008
    env.touched_rows["b"].add(word >> 8)
    before = read_word(ram_b.mem, word, 8)
    added = []

    async def adder(axid, seed):
        local = random.Random(seed)
        own_ids = AtomicIds(env, "a", axid, 1)
        for _ in range(10):
            value = local.randrange(1, 1 << 16)
            ticket = await issue(env, "a", word, ATOP_LOAD | OP_ADD, 3, value, 0, own_ids, local)
            if ticket.status == ST_OKAY:
                added.append(value)
    tasks = [cocotb.start_soon(adder(0x50 + index, rng.getrandbits(32))) for index in range(4)]
    for task in tasks:
        await task
    final = read_word(ram_b.mem, word, 8)
    if final != before + sum(added) or len(added) != 40:
        env.error(f"b: 40 fetch-adds from four IDs took {before:#x} to {final:#x}, expected {before + sum(added):#x}")
    await env.finish()


@cocotb.test()
async def local_write_exclusive(dut):
    """A local agent writes into B's memory between the locked read and the write of an atomic
    from A. Where the write touches the operand the reservation is lost, the atomic runs again
    and returns the new value, and CNT_ATOM_RETRY counts one. Elsewhere in the row both survive."""
    await local_agent(dut, exclusive=True)


@cocotb.test()
async def local_write_no_exclusive(dut):
    """As local_write_exclusive, on a memory that answers locked reads OKAY. The atomic's write is
    unlocked and computed from the value read, so a local write to its operand is lost while the
    rest of the local write stays. Concurrent fetch-adds from the link still sum exactly."""
    await local_agent(dut, exclusive=False)


# ATOMICS ACROSS A LINK RESET

class Bits:
    """Atomics that each set their own bit of a word, so the word shows which ones were executed."""

    def __init__(self, env, side, rows):
        self.env = env
        self.side = side
        self.words = [(rows[0] << 8) + 0x08, (rows[0] << 8) + 0x88, (rows[1] << 8) + 0x40]
        self.tickets = []
        self.sent = {}                  # (word, bit) -> [(cycle, tag)]
        self.completions = []           # (cycle, tag, status, value)
        self.next = 0
        env.link.tx_listeners.append(self._on_tx)
        env.link.rx_listeners.append(self._on_rx)

    def _on_tx(self, record):
        if record.side != self.side or record.flit.ftype != codec.FT_PROT or record.flit.replayed:
            return
        for message in record.messages:
            if message.op == codec.OP_ATOM:
                value = message["operands"][0]
                bit = value.bit_length() - 1
                self.sent.setdefault((message["addr"], bit), []).append((record.cycle, message["tag"]))

    def _on_rx(self, record):
        if record.side != self.side or not record.accepted:
            return
        for message in record.messages:
            if message.op in (codec.OP_CPL, codec.OP_CPL_A):
                self.completions.append((record.cycle, message["tag"], message["status"], message.get("value")))

    def take(self):
        index = self.next
        self.next += 1
        if index >= 64 * len(self.words):
            return None
        return self.words[index // 64], index % 64

    async def agent(self, axid, stop, seed, kinds=(ATOP_LOAD | OP_ADD, ATOP_LOAD | OP_SET, ATOP_STORE | OP_SET)):
        local = random.Random(seed)
        ids = AtomicIds(self.env, self.side, axid, 1)
        while not stop.is_set():
            slot = self.take()
            if slot is None:
                return
            word, bit = slot
            atop = local.choice(kinds)
            ticket = await issue(self.env, self.side, word, atop, 3, 1 << bit, 0, ids, local, word=word, bit=bit)
            self.tickets.append(ticket)

    def check(self, label, drained):
        """Every atomic completed once, with OKAY exactly when its completion reached the requester
        before the requester's link reset, and the words are one serial order of the executed ones.
        With drained set, every atomic sent must have had its completion before the link reset."""
        env = self.env
        peer = PEER[self.side]
        resets = env.link_resets[self.side]
        finals = {word: read_word(env.mem[peer].mem, word, 8) for word in self.words}
        olds = defaultdict(list)
        counts = defaultdict(int)
        for ticket in self.tickets:
            txn = ticket.txn
            what = f"{self.side}: {label}: atomic {ticket.atop:#04x} for bit {ticket.bit} of {ticket.word:#x}"
            final = finals[ticket.word]
            sends = [entry for entry in self.sent.get((ticket.word, ticket.bit), []) if entry[0] >= txn.cycle]
            if txn.rbeats and getattr(txn, "rresp", txn.status) != txn.status:
                env.error(f"{what}: R status {txn.rresp}, B status {txn.status}")
            if not sends:
                counts["local"] += 1
                if txn.status != ST_SLVERR or final >> ticket.bit & 1:
                    env.error(f"{what}: never sent, completed {txn.status}, bit in memory {final >> ticket.bit & 1}")
                continue
            sent_cycle, tag = sends[0]
            cut = next((cycle for cycle in resets if cycle > sent_cycle), None)
            answers = [entry for entry in self.completions
                       if entry[1] == tag and entry[0] > sent_cycle and (cut is None or entry[0] <= cut)]
            answered = answers[0] if answers else None
            if answered is None:
                counts["flushed"] += 1
                if drained:
                    env.error(f"{what}: sent at cycle {sent_cycle} with tag {tag}, no completion before the "
                              f"link reset at {cut}")
                elif txn.status != ST_SLVERR:
                    env.error(f"{what}: no completion before the link reset, but completed {txn.status}")
            elif not drained and cut is not None and answered[0] > cut - FLUSH_SLACK:
                counts["close"] += 1
                if txn.status not in (ST_OKAY, ST_SLVERR):
                    env.error(f"{what}: completed {txn.status}")
            elif txn.status != answered[2]:
                counts["bad"] += 1
                env.error(f"{what}: completion {answered[2]} at cycle {answered[0]} before the link reset at "
                          f"{cut}, but completed {txn.status}")
            else:
                counts["answered"] += 1
            if txn.status == ST_OKAY:
                if not final >> ticket.bit & 1:
                    env.error(f"{what}: completed OKAY but its bit is not in memory ({final:#x})")
                if ticket.atop >> 4 == ATOP_LOAD >> 4:
                    old = ticket.old()
                    if answered is not None and answered[3] is not None and answered[3] & ((1 << 64) - 1) != old:
                        env.error(f"{what}: R value {old:#x}, CPL_A value {answered[3]:#x}")
                    if old >> ticket.bit & 1 or old & ~final:
                        env.error(f"{what}: old value {old:#x} against final {final:#x}")
                    olds[ticket.word].append(old)
        for word, values in olds.items():
            ordered = sorted(values, key=lambda value: bin(value).count("1"))
            if len(set(values)) != len(values) or any(low & ~high for low, high in zip(ordered, ordered[1:])):
                env.error(f"{self.side}: {label}: old values at {word:#x} are not one serial order")
        issued = {(ticket.word, ticket.bit) for ticket in self.tickets}
        for word, final in finals.items():
            stray = [bit for bit in range(64) if final >> bit & 1 and (word, bit) not in issued]
            if stray:
                env.error(f"{self.side}: {label}: bits {stray} set at {word:#x} by no atomic")
        env.log.info(f"{self.side}: {label}: {len(self.tickets)} atomics, {dict(counts)}, "
                     f"{sum(bin(final).count('1') for final in finals.values())} executed")
        return counts


async def bits_across_reset(env, rng, rows, fault, label, drained=False):
    for side in SIDES:
        peer = PEER[side]
        for row in rows[side]:
            env.mem[peer].mem.write(row << 8, bytes(256))
            env.model.memory[peer].write(row << 8, bytes(256))
            env.touched_rows[peer].add(row)
    bits = {side: Bits(env, side, rows[side]) for side in SIDES}
    for side in SIDES:
        env.req[side].backpressure(random.Random(rng.getrandbits(32)), ready_gap=0.5)
        env.slave[side].fail_rate = 0.3
    stop = Event()
    tasks = [cocotb.start_soon(bits[side].agent(0x40 + index, stop, rng.getrandbits(32)))
             for side in SIDES for index in range(6)]
    while len(bits["a"].tickets) < 24:
        await env.cycles(8)
    marks = before_fault(env)
    for side in SIDES:
        for row in rows[side]:
            env.unknown_rows[PEER[side]].add(row)
    await fault()
    await env.cycles(300)
    stop.set()
    for task in tasks:
        await task
    await back_up(env, marks)
    await env.drain(limit=20000)
    await env.cycles(300)
    for side in SIDES:
        env.req[side].backpressure(rng)
        env.slave[side].fail_rate = 0.0
    counts = {side: bits[side].check(label, drained) for side in SIDES}
    for side in SIDES:
        status = await env.csr_read(side, R_ATOM_STATUS)
        if status & 0x13F:
            env.error(f"{side}: ATOM_STATUS {status:#x} at rest after the link reset")
    return counts


@cocotb.test()
async def atomics_across_link_reset(dut):
    """Six agents a side keep atomics in flight to three words of the peer, each atomic setting a
    bit of its own, with B and R ready in half the cycles and 30% of exclusive writes failed, when
    A's link reset is written, when B's pcs_link_up falls for 150 cycles, and
    when A starts a reset-prepare. Each atomic completes once: OKAY with its old value when its
    completion reached the requester before the flush, SLVERR otherwise, and never executed when
    taken with the link down. Under reset-prepare every atomic sent completes before the link
    reset. Contended atomics to the same words then follow arrival order exactly."""
    env = await setup(dut, mem_latency=40)
    rng = random.Random(env.rng.getrandbits(32))
    phase = {"bits": True}
    keep_atomic_data(env, own=lambda txn: phase["bits"])

    async def written():
        await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)

    async def link_down():
        env.link.link_up["b"] = 0
        await env.cycles(150)
        env.link.link_up["b"] = 1

    async def reset_prepare():
        await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_RSTPREP)

    totals = defaultdict(int)
    for label, fault, offset in (("written link reset at a", written, 0), ("pcs_link_up low at b", link_down, 4),
                                 ("reset-prepare from a", reset_prepare, 2)):
        rows = {"a": [0x2F0 + offset, 0x2F1 + offset], "b": [0x2F8 + offset, 0x2F9 + offset]}
        counts = await bits_across_reset(env, rng, rows, fault, label, drained=fault is reset_prepare)
        for side in SIDES:
            for name, count in counts[side].items():
                totals[name] += count
    if not totals["flushed"] or not totals["answered"]:
        env.error(f"the resets cut no atomic in flight or let none complete: {dict(totals)}")

    phase["bits"] = False
    env.resync_unknown()
    start_serial(env)
    ids = {side: AtomicIds(env, side, 0x60, 8) for side in SIDES}

    async def contend(side, seed):
        local = random.Random(seed)
        words = [0x2F008, 0x2F088] if side == "a" else [0x2F808, 0x2F888]
        for _ in range(24):
            atop = local.choice((ATOP_LOAD | OP_ADD, ATOP_SWAP, ATOP_LOAD | OP_EOR, ATOP_STORE | OP_SET))
            raddr = local.choice(words)
            axid, pool = await ids[side].take()
            env.req[side].write(env.remote(side, raddr), [atomic_beat(local, raddr, atop, 3, local.getrandbits(64))],
                                awid=axid, size=3, atop=atop, info=pool)
    tasks = [cocotb.start_soon(contend(side, rng.getrandbits(32))) for side in SIDES]
    for task in tasks:
        await task
    await env.finish()


# EVERY ATOMIC AT THE WINDOW EDGES

EDGE_ROWS = [
    ("top of window 0", 0x0FFF00, True),
    ("bottom of window 1, no A", 0x100000, False),
    ("top of window 2, no A", 0x11FF00, False),
    ("top of window 3, no permission", 0x12FF00, False),
    ("bottom of window 4, non-coherent", 0x130000, True),
    ("top of window 4", 0x13FF00, True),
    ("top of window 5, ahead of window 6", 0x147F00, False),
    ("bottom of window 6 past window 5", 0x148000, True),
    ("top of window 6", 0x14FF00, True),
    ("bottom of the hole", 0x150000, False),
    ("below window 7", (1 << 40) - 0x100, False),
    ("bottom of window 7", 1 << 40, True),
    ("top of window 7", (1 << 40) + 0xFF00, True),
    ("above window 7", (1 << 40) + 0x10000, False),
]


class CplAWatch:
    """Every CPL_A a completer sends: a 32-bit original value is in both halves of its unit."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.sizes = {}
        self.count = 0
        env.link.rx_listeners.append(self._on_rx)
        env.link.tx_listeners.append(self._on_tx)

    def _on_rx(self, record):
        if record.side == self.side and record.accepted:
            for message in record.messages:
                if message.op == codec.OP_ATOM:
                    self.sizes[message["tag"]] = message["size64"]

    def _on_tx(self, record):
        if record.side != self.side or record.flit.ftype != codec.FT_PROT or record.flit.replayed:
            return
        for message in record.messages:
            if message.op == codec.OP_CPL_A and not self.sizes.get(message["tag"], 1):
                value = message["value"]
                self.count += 1
                if value >> 32 != value & 0xFFFFFFFF:
                    self.env.error(f"{self.side}: CPL_A for tag {message['tag']} of a 32-bit atomic carries "
                                   f"{value:#018x}")


def edge_address(row, top, atop, size, high):
    """Operand at the last bytes of a top row or the first bytes of a bottom row."""
    nbytes = operand_bytes(atop, size)
    block = 1 << size
    start = row + 0x100 - block if top else row
    return start + (nbytes if high else 0)


@cocotb.test()
async def atomics_at_window_edges(dut):
    """Every atomic operation, size, endianness and compare half the specification lists, both ways,
    on the last bytes of the top row and the first bytes of the bottom row of windows with and
    without A permission, overlapping windows, the hole between them and the high window. Status,
    old value and memory follow the window table and arrival order, and CNT_REFUSED counts every
    refused atomic."""
    env = await setup(dut)
    rng = random.Random(env.rng.getrandbits(32))
    keep_atomic_data(env)
    cases = []
    for atop, size in every_atomic():
        for high in ((False, True) if atop == ATOP_COMPARE else (False,)):
            for matches in ((True, False) if atop == ATOP_COMPARE else (None,)):
                cases.append((atop, size, high, matches))
    refused_before = {side: await env.csr_read(side, R_CNT["REFUSED"]) for side in SIDES}
    for side in SIDES:
        peer = PEER[side]
        for _, row, _ in EDGE_ROWS:
            data = rng.randbytes(256)
            env.mem[peer].mem.write(row, data)
            env.model.memory[peer].write(row, data)
            env.touched_rows[peer].add(row >> 8)
    start_serial(env)
    statuses = {side: defaultdict(lambda: defaultdict(int)) for side in SIDES}
    watches = [CplAWatch(env, side) for side in SIDES]

    async def sweep(side, seed):
        local = random.Random(seed)
        peer = PEER[side]
        ids = AtomicIds(env, side, 0x40, 12)
        predicted = SparseBytes()
        for name, row, _ in EDGE_ROWS:
            top = name.startswith(("top", "below"))
            predicted.write(row, env.serial[peer].memory.read(row, 256))
            allowed = env.model.completer_status(peer, row >> 8, "atomic") == ST_OKAY
            order = list(cases)
            local.shuffle(order)
            for atop, size, high, matches in order:
                raddr = edge_address(row, top, atop, size, high)
                nbytes = operand_bytes(atop, size)
                old = read_word(predicted, raddr, nbytes)
                value = local.getrandbits(8 * nbytes)
                if matches:
                    value = old
                elif matches is False and value == old:
                    value ^= 1
                swap = local.getrandbits(8 * nbytes)
                if allowed:
                    predicted.write(raddr, new_value(atop, size, raddr, old, value, swap).to_bytes(nbytes, "little"))
                axid, pool = await ids.take()

                def done(pool=pool, name=name, axid=axid):
                    txn = env.completed[side][-1]
                    statuses[side][name][txn.status] += 1
                    pool.release()
                pool_done = Ticket(env, side, done)
                env.req[side].write(env.remote(side, raddr), [atomic_beat(local, raddr, atop, size, value, swap)],
                                    awid=axid, size=size, atop=atop, info=pool_done)

    tasks = [cocotb.start_soon(sweep(side, rng.getrandbits(32))) for side in SIDES]
    for task in tasks:
        await task
    await env.drain(limit=60000)
    for side in SIDES:
        peer = PEER[side]
        refused = 0
        for name, row, _ in EDGE_ROWS:
            want = env.model.completer_status(peer, row >> 8, "atomic")
            got = dict(statuses[side][name])
            if got != {want: len(cases)}:
                env.error(f"{side}: atomics at the {name} ({row:#x}) completed {got}, expected {len(cases)} "
                          f"with {want}")
            if want != ST_OKAY:
                refused += len(cases)
        count = await env.csr_read(peer, R_CNT["REFUSED"]) - refused_before[peer]
        if count != refused:
            env.error(f"{peer}: CNT_REFUSED rose by {count} for {refused} refused atomics")
    env.log.info(f"{len(cases)} atomics at each of {len(EDGE_ROWS)} rows, both ways, "
                 f"{sum(watch.count for watch in watches)} 32-bit CPL_A values")
    if not all(watch.count for watch in watches):
        env.error("no 32-bit CPL_A seen on the wire")
    await env.finish()


# HAZARD TABLE REGISTERS AND ATOMIC COUNTERS

class HeldReads(deque):
    """Read queue of the memory that holds every locked read until it is let go."""

    def __init__(self, ram):
        super().__init__()
        self.ram = ram
        self.hold = False
        self.held = []

    def append(self, entry):
        if entry[4] and self.hold:
            entry[0] = 1 << 40
            self.held.append(entry)
        super().append(entry)

    def release(self):
        self.hold = False
        for entry in self.held:
            entry[0] = self.ram.cycle
        self.held.clear()


class InFlight:
    """Bounds, per cycle of the completer, on the hazard entries in use: at least the atomics whose
    locked read has issued and that have not ended, at most those that have arrived and not ended
    more than RELEASE_SLACK cycles ago."""

    def __init__(self, env, side, memory):
        self.env = env
        self.side = side
        self.arrived = 0
        self.started = 0
        self.ended = deque()
        self.bounds = {}
        memory.listeners.append(self._event)
        env.link.rx_listeners.append(self._on_rx)
        self.task = cocotb.start_soon(self._run())

    def _on_rx(self, record):
        if record.side == self.side and record.accepted:
            self.arrived += sum(1 for message in record.messages if message.op == codec.OP_ATOM)

    def _event(self, cycle, event, atomic):
        if event == "start":
            self.started += 1
        else:
            self.ended.append(cycle)

    async def _run(self):
        clk = self.env.ports[self.side].clk
        while True:
            await RisingEdge(clk)
            await ReadOnly()
            cycle = self.env.now(self.side)
            ended = len(self.ended)
            recent = sum(1 for when in self.ended if when > cycle - RELEASE_SLACK)
            self.bounds[cycle] = (self.started - ended, self.arrived - ended + recent)

    def over(self, first, last):
        spans = [self.bounds[c] for c in range(first, last + 1) if c in self.bounds]
        return min(low for low, _ in spans), max(high for _, high in spans)


@cocotb.test()
async def atomic_registers_in_flight(dut):
    """Waves of 1, 3, 8 and 11 atomics from A to distinct rows of B and 12 to one row, held at B's
    memory. Every read of ATOM_STATUS lies between the atomics known to be running and those
    arrived and not ended, the count is exact while they are held, the full bit follows the count,
    and ATOM_PEAK is the highest count since it was written.
    CNT_ATOM_DONE, CNT_ATOM_RETRY and CNT_ATOM_ERR follow the completions and the memory, and
    CNT_ATOM_WAIT stays at zero without a row conflict and counts the wait of an atomic behind
    another to its row."""
    env = await setup(dut, mem_latency=6)
    rng = random.Random(env.rng.getrandbits(32))
    ram = env.mem["b"]
    held = HeldReads(ram)
    ram.reads = held
    memory = MemorySide(env, "b")
    flight = InFlight(env, "b", memory)
    start_serial(env)
    base = 0x30000
    next_row = [base >> 8]
    peak_floor = {"low": 0, "high": 0, "since": env.now("b")}

    async def status_read():
        first = env.now("b")
        status = await env.csr_read("b", R_ATOM_STATUS)
        low, high = flight.over(first - 2, env.now("b"))
        count = status & 0x3F
        if not low <= count <= high:
            env.error(f"b: ATOM_STATUS count {count} read in cycles {first}..{env.now('b')}, with "
                      f"{low} to {high} atomics in flight")
        if (status >> 8 & 1) != (count == HAZARD_ENTRIES) or status >> 16 & 0x3F != HAZARD_ENTRIES:
            env.error(f"b: ATOM_STATUS {status:#x}, table of {HAZARD_ENTRIES}")
        if low > HAZARD_ENTRIES:
            env.error(f"b: {low} atomics running on m_axi, the hazard table has {HAZARD_ENTRIES}")
        return count

    async def peak_read():
        first = env.now("b")
        peak = await env.csr_read("b", R_ATOM_PEAK)
        spans = [flight.bounds[c] for c in range(peak_floor["since"], env.now("b") + 1) if c in flight.bounds]
        low = max(bound[0] for bound in spans)
        high = max(bound[1] for bound in spans)
        if not low <= peak <= min(high, HAZARD_ENTRIES):
            env.error(f"b: ATOM_PEAK {peak} at cycle {first}, with at least {low} and at most {high} atomics "
                      f"in flight since cycle {peak_floor['since']}")
        return peak

    async def wave(count, fail_rate=0.0, error=False, same_row=False):
        held.hold = True
        ram.fail_rate = fail_rate
        rows = [next_row[0]] * count if same_row else list(range(next_row[0], next_row[0] + count))
        next_row[0] += 1 if same_row else count
        for index, row in enumerate(rows):
            raddr = (row << 8) + 8 * (rng.randrange(32) if not same_row else index)
            env.touched_rows["b"].add(row)
            if error:
                ram.error_rows.add(row)
                env.model.error_rows["b"].add(row)
            atop = (ATOP_LOAD | OP_ADD, ATOP_STORE | OP_SET, ATOP_SWAP)[index % 3]
            env.req["a"].write(env.remote("a", raddr), [atomic_beat(rng, raddr, atop, 3, rng.getrandbits(64))],
                               awid=0x40 + index, size=3, atop=atop)
        # atomics behind another to their row take an entry and wait at issue
        running = min(count, HAZARD_ENTRIES)
        for _ in range(200):
            if len(held.held) >= (1 if same_row else running):
                break
            await env.cycles(4, "b")
        await env.cycles(40, "b")
        counts = [await status_read() for _ in range(3)]
        if counts != [running] * 3:
            env.error(f"b: ATOM_STATUS counts {counts} with {running} atomics holding entries")
        peak = await peak_read()
        held.release()
        await env.drain(limit=20000)
        await env.cycles(60, "b")
        if await status_read():
            env.error("b: ATOM_STATUS count not zero at rest")
        for row in rows:
            ram.error_rows.discard(row)
            env.model.error_rows["b"].discard(row)
        return peak

    counters = {name: await env.csr_read("b", addr) for name, addr in R_CNT_ATOM.items()}

    def delta(before, now):
        return {name: (now[name] - before[name]) & 0xFFFFFFFF for name in now}

    done = 0
    for count, fail_rate, error, same_row in ((1, 0.0, False, False), (3, 0.3, False, False),
                                              (8, 0.0, False, False), (11, 0.3, False, False),
                                              (4, 0.0, True, False), (12, 0.0, False, True)):
        retries = ram.counts["ex_fail"]
        before = {name: await env.csr_read("b", addr) for name, addr in R_CNT_ATOM.items()}
        started = env.now("b")
        peak = await wave(count, fail_rate, error, same_row)
        now = {name: await env.csr_read("b", addr) for name, addr in R_CNT_ATOM.items()}
        change = delta(before, now)
        want = {"DONE": 0 if error else count, "RETRY": ram.counts["ex_fail"] - retries,
                "ERR": count if error else 0, "WAIT": 0}
        if same_row and 0 < change["WAIT"] < env.now("b") - started:
            want["WAIT"] = change["WAIT"]
        if change != want:
            env.error(f"b: wave of {count}: atomic counters rose by {change}, expected {want}")
        if peak != min(max(count, peak_floor["high"]), HAZARD_ENTRIES):
            env.error(f"b: ATOM_PEAK {peak} after a wave of {count}, highest before {peak_floor['high']}")
        peak_floor["high"] = max(peak_floor["high"], peak)
        done += change["DONE"]
        env.log.info(f"b: wave of {count}: ATOM_PEAK {peak}, counters {change}")
        if count == 3:
            await env.csr_write("b", R_ATOM_PEAK, 0)
            peak_floor["since"] = env.now("b")
            peak_floor["high"] = 0
            if await peak_read():
                env.error("b: ATOM_PEAK not zero after a write at rest")

    # an atomic behind another to its row waits on the hazard table
    before = {name: await env.csr_read("b", addr) for name, addr in R_CNT_ATOM.items()}
    row = next_row[0]
    env.touched_rows["b"].add(row)
    held.hold = True
    arrivals = Arrivals(env, "b")
    for index, offset in enumerate((0x10, 0x90)):
        raddr = (row << 8) + offset
        env.req["a"].write(env.remote("a", raddr), [atomic_beat(rng, raddr, ATOP_LOAD | OP_ADD, 3, index + 1)],
                           awid=0x40 + index, size=3, atop=ATOP_LOAD | OP_ADD)
    while len(arrivals.log) < 2:
        await env.cycles(4, "b")
    await env.cycles(200, "b")
    held.release()
    await env.drain(limit=5000)
    await env.cycles(40, "b")
    now = {name: await env.csr_read("b", addr) for name, addr in R_CNT_ATOM.items()}
    change = delta(before, now)
    memory.close()
    first, second = [atomic for atomic in memory.atomics if atomic.row == row]
    arrived = arrivals.log[1][0]
    low = first.end - arrived - 2 * 16
    high = second.start - arrived
    if not low <= change["WAIT"] <= high:
        env.error(f"b: CNT_ATOM_WAIT rose by {change['WAIT']} while the second atomic to row {row:#x} waited from "
                  f"its arrival at {arrived} to {second.start}, behind the first that ended at {first.end}")
    env.log.info(f"b: CNT_ATOM_WAIT rose by {change['WAIT']} for a wait of {second.start - arrived} cycles")
    total = delta(counters, now)
    if total["DONE"] != done + 2:
        env.error(f"b: CNT_ATOM_DONE rose by {total['DONE']}, expected {done + 2}")
    await env.finish()


# LANES BEHIND A HELD ROW

@cocotb.test()
async def lanes_behind_held_row(dut):
    """An atomic to row X is held 300 cycles at B's memory and a second atomic to X waits on the
    hazard table. A read of row Y that arrives behind them issues without waiting for X, a write
    to row Z waits for the second atomic to issue, and a read of X waits for both atomics to end.
    CNT_ATOM_WAIT counts the wait of the second atomic."""
    env = await setup(dut, mem_latency=6)
    rng = random.Random(env.rng.getrandbits(32))
    keep_atomic_data(env)
    ram = env.mem["b"]
    held = HeldReads(ram)
    ram.reads = held
    memory = MemorySide(env, "b")
    arrivals = Arrivals(env, "b")
    start_serial(env)
    row_x, row_y, row_z = 0x320, 0x321, 0x322
    env.touched_rows["b"].update((row_x, row_y, row_z))
    before = await env.csr_read("b", R_CNT_ATOM["WAIT"])
    req = env.req["a"]
    held.hold = True
    for index, (offset, atop) in enumerate(((0x20, ATOP_LOAD | OP_ADD), (0xA0, ATOP_SWAP))):
        raddr = (row_x << 8) + offset
        req.write(env.remote("a", raddr), [atomic_beat(rng, raddr, atop, 3, rng.getrandbits(64))], awid=0x40 + index,
                  size=3, atop=atop)
        while len(arrivals.log) <= index:
            await env.cycles(2, "b")
    await env.cycles(30, "b")
    req.read(env.remote("a", row_y << 8), length=1, arid=1)
    req.write(env.remote("a", row_z << 8), [(rng.getrandbits(1024), (1 << 128) - 1) for _ in range(2)], awid=2)
    req.read(env.remote("a", row_x << 8), length=1, arid=3)
    await env.cycles(300, "b")
    held.release()
    await env.drain(limit=5000)
    await env.cycles(60, "b")
    waited = (await env.csr_read("b", R_CNT_ATOM["WAIT"]) - before) & 0xFFFFFFFF

    check_order(env, "b", arrivals, memory)
    first, second = [atomic for atomic in memory.atomics if atomic.row == row_x]
    read_y = [cycle for cycle, row in memory.reads if row == row_y]
    write_z = [entry[0] for entry in memory.writes if entry[1] == row_z]
    read_x = [cycle for cycle, row in memory.reads if row == row_x]
    env.log.info(f"b: atomics on row X {first.start}..{first.end} and {second.start}..{second.end}, read of Y "
                 f"at {read_y}, write of Z at {write_z}, read of X at {read_x}, CNT_ATOM_WAIT +{waited}")
    if len(read_y) != 1 or read_y[0] >= first.end - 100:
        env.error(f"b: read of row Y issued at {read_y}, held behind the atomics to row X (first ends at "
                  f"{first.end}), though reads issue in their own order and other rows are not held")
    if len(write_z) != 1 or write_z[0] < second.start:
        env.error(f"b: write of row Z issued at {write_z}, ahead of the earlier atomic that issued at {second.start}")
    if len(read_x) != 1 or read_x[0] <= second.end:
        env.error(f"b: read of row X issued at {read_x}, before the later atomic ended at {second.end}")
    # the second atomic and the read of X are the only requests that can wait on the table
    second_arrival = arrivals.log[1][0]
    read_arrival = next(cycle for cycle, kind, row, _ in arrivals.log if kind == "read" and row == row_x)
    spans = sorted([(second_arrival, second.start), (read_arrival, read_x[0] if read_x else read_arrival)])
    union = spans[0][1] - spans[0][0] + max(0, spans[1][1] - max(spans[1][0], spans[0][1]))
    if not first.end - second_arrival - 32 <= waited <= union:
        env.error(f"b: CNT_ATOM_WAIT rose by {waited}, the second atomic waited from {second_arrival} to "
                  f"{second.start} behind the first that ended at {first.end}, the read of X from {read_arrival} "
                  f"to {read_x}")
    await env.finish()


# A FULL TABLE AT A LINK RESET

@cocotb.test()
async def full_table_at_link_reset(dut):
    """Twelve fetch-adds from A to one row of B, the first held at B's memory, so seven more hold
    hazard entries at issue and the rest wait in REQ ingress with two atomics to another row and a
    read behind them, when B's link reset is written. Every one completes at A with SLVERR, each
    target is added to at most once, the table empties once the memory answers, and atomics, reads
    and writes to both rows work when the link is back."""
    env = await setup(dut, mem_latency=6)
    rng = random.Random(env.rng.getrandbits(32))
    phase = {"cut": True}
    keep_atomic_data(env, own=lambda txn: phase["cut"])
    ram = env.mem["b"]
    held = HeldReads(ram)
    ram.reads = held
    row_x, row_y, row_z = 0x340, 0x341, 0x342
    targets = [((row_x << 8) + 8 * index, rng.randrange(1, 1 << 20)) for index in range(12)]
    targets += [((row_y << 8) + 0x40 + 8 * index, rng.randrange(1, 1 << 20)) for index in range(2)]
    before = {raddr: read_word(ram.mem, raddr, 8) for raddr, _ in targets}
    for row in (row_x, row_y, row_z):
        env.touched_rows["b"].add(row)
    held.hold = True
    tickets = []
    for index, (raddr, value) in enumerate(targets):
        ticket = Ticket(env, "a", raddr=raddr, nbytes=8)
        tickets.append(ticket)
        env.req["a"].write(env.remote("a", raddr), [atomic_beat(rng, raddr, ATOP_LOAD | OP_ADD, 3, value)],
                           awid=0x40 + index, size=3, atop=ATOP_LOAD | OP_ADD, info=ticket)
    env.req["a"].read(env.remote("a", row_z << 8), length=1, arid=1)
    count = 0
    for _ in range(100):
        count = (await env.csr_read("b", R_ATOM_STATUS)) & 0x3F
        if count == HAZARD_ENTRIES and held.held:
            break
        await env.cycles(8, "b")
    if count != HAZARD_ENTRIES or len(held.held) != 1:
        env.error(f"b: ATOM_STATUS count {count} with {len(held.held)} locked reads held, expected a full table")
    marks = before_fault(env)
    for row in (row_x, row_y, row_z):
        env.unknown_rows["b"].add(row)
    await env.csr_write("b", R_CTRL, CTRL_LINK_EN | CTRL_LINK_RESET)
    await env.cycles(100, "b")
    held.release()
    await back_up(env, marks)
    await env.drain(limit=10000)
    for _ in range(100):
        status = await env.csr_read("b", R_ATOM_STATUS)
        if not status & 0x13F:
            break
        await env.cycles(16, "b")
    if status & 0x13F:
        env.error(f"b: ATOM_STATUS {status:#x} after the memory answered every access")
    statuses = [ticket.txn.status if ticket.txn is not None else None for ticket in tickets]
    if any(status != ST_SLVERR for status in statuses):
        env.error(f"a: atomics cut by B's link reset completed {statuses}, expected SLVERR for all")
    executed = 0
    for raddr, value in targets:
        got = read_word(ram.mem, raddr, 8)
        if got not in (before[raddr], (before[raddr] + value) & ((1 << 64) - 1)):
            env.error(f"b: word {raddr:#x} went from {before[raddr]:#x} to {got:#x}, the atomic adds {value:#x} "
                      f"at most once")
        executed += got != before[raddr]
    env.log.info(f"b: {executed} of {len(targets)} cut atomics reached memory")

    phase["cut"] = False
    env.resync_unknown()
    start_serial(env)
    ids = AtomicIds(env, "a", 0x60, 8)
    for index in range(16):
        row = (row_x, row_y)[index % 2]
        raddr = (row << 8) + 8 * rng.randrange(32)
        axid, pool = await ids.take()
        atop = (ATOP_LOAD | OP_ADD, ATOP_SWAP, ATOP_STORE | OP_EOR)[index % 3]
        env.req["a"].write(env.remote("a", raddr), [atomic_beat(rng, raddr, atop, 3, rng.getrandbits(64))],
                           awid=axid, size=3, atop=atop, info=pool)
        if index % 4 == 0:
            env.req["a"].read(env.remote("a", row << 8), length=1, arid=2)
            env.req["a"].write(env.remote("a", row_z << 8), [(rng.getrandbits(1024), (1 << 128) - 1)] * 2, awid=3)
    await env.finish()


# AN ATOMIC THAT TIMES OUT

@cocotb.test()
async def atomic_timeout_late(dut):
    """Four atomics from A held 3,000 cycles at B's memory with TAG_TIMEOUT of 1,000 at A. Each
    completes once with SLVERR inside the timeout window, with a zero R beat where its kind has
    one. B still executes them, and A drops their late completions, counts them and frees the
    quarantined tags."""
    env = await setup(dut, mem_latency=6)
    rng = random.Random(env.rng.getrandbits(32))
    timeout = 1000
    await env.csr_write("a", R_TAG_TIMEOUT, timeout)
    keep_atomic_data(env, own=lambda txn: True)
    ram = env.mem["b"]
    held = HeldReads(ram)
    ram.reads = held
    base = 0x360
    cases = [(ATOP_LOAD | OP_ADD, 3, 0x18), (ATOP_SWAP, 2, 0x94), (ATOP_STORE | OP_SET, 3, 0xF8),
             (ATOP_COMPARE, 4, 0x40)]
    counters = {name: await env.csr_read("a", R_CNT[name]) for name in ("TIMEOUT", "LATE_RSP")}
    held.hold = True
    env.fuzzy["a"] = True
    tickets = []
    wants = []
    for index, (atop, size, offset) in enumerate(cases):
        row = base + index
        raddr = (row << 8) + offset
        nbytes = operand_bytes(atop, size)
        old = read_word(ram.mem, raddr, nbytes)
        value = old if atop == ATOP_COMPARE else rng.getrandbits(8 * nbytes)
        swap = rng.getrandbits(8 * nbytes)
        wants.append((raddr, nbytes, new_value(atop, size, raddr, old, value, swap)))
        env.touched_rows["b"].add(row)
        env.unknown_rows["b"].add(row)
        ticket = Ticket(env, "a", raddr=raddr, nbytes=nbytes, atop=atop)
        tickets.append(ticket)
        env.req["a"].write(env.remote("a", raddr), [atomic_beat(rng, raddr, atop, size, value, swap)],
                           awid=0x40 + index, size=size, atop=atop, info=ticket)
    for ticket in tickets:
        await ticket.event.wait()
    env.fuzzy["a"] = False
    for ticket in tickets:
        txn = ticket.txn
        waited = txn.b_cycle - txn.wcycles[-1]
        what = f"a: atomic {ticket.atop:#04x} at {ticket.raddr:#x}"
        if txn.status != ST_SLVERR or not timeout + 1 <= waited <= timeout + env.tags + 5 + 8:
            env.error(f"{what}: completed {txn.status} {waited} cycles after its W beat, expected SLVERR within "
                      f"{timeout + 1}..{timeout + env.tags + 5} and a few cycles to B")
        if ticket.atop >> 4 != ATOP_STORE >> 4 and (getattr(txn, "rresp", None) != ST_SLVERR or txn.rdata):
            env.error(f"{what}: R beat {getattr(txn, 'rresp', None)} with data {getattr(txn, 'rdata', None)}")
    await env.cycles(3000 - timeout, "b")
    held.release()
    for _ in range(100):
        if not ram.reads and not ram.writes and ram.b_out is None and ram.r_out is None:
            break
        await env.cycles(8, "b")
    await env.cycles(200)
    for name, count in (("TIMEOUT", 4), ("LATE_RSP", 4)):
        rose = await env.csr_read("a", R_CNT[name]) - counters[name]
        if rose != count:
            env.error(f"a: CNT_{name} rose by {rose}, expected {count}")
    quarantined = (await env.csr_read("a", R_STATUS)) >> 16 & 0x3FF
    uncorrectable = await env.csr_read("a", R_ERR_UNCOR_STATUS)
    if quarantined or uncorrectable:
        env.error(f"a: STATUS.QUARANTINED {quarantined}, ERR_UNCOR_STATUS {uncorrectable:#x} after the late "
                  f"completions")
    for raddr, nbytes, want in wants:
        got = read_word(ram.mem, raddr, nbytes)
        if got != want:
            env.error(f"b: {raddr:#x} holds {got:#x}, the atomic executed after its timeout leaves {want:#x}")
    await env.finish()


# ATOMICS UNDER REPLAY

@cocotb.test()
async def atomics_under_replay(dut):
    """Six agents a side add a bit of their own to three words of the peer, 192 atomics a side,
    while 2% of flits are corrupted, 0.5% dropped and 0.5% marked with pcs_rx_err, both ways. Every
    atomic completes OKAY with the value of its CPL_A, and each word ends with all its bits set
    and no carry, so no replayed ATOM was executed twice and none was lost."""
    env = await setup(dut, mem_latency=10)
    rng = random.Random(env.rng.getrandbits(32))
    keep_atomic_data(env, own=lambda txn: True)
    rows = {"a": [0x380, 0x381], "b": [0x388, 0x389]}
    for side in SIDES:
        peer = PEER[side]
        for row in rows[side]:
            env.mem[peer].mem.write(row << 8, bytes(256))
            env.model.memory[peer].write(row << 8, bytes(256))
            env.touched_rows[peer].add(row)
            env.unknown_rows[peer].add(row)
        env.link.corrupt_random(side, 0.02)
        env.link.err_when(side, lambda record: random.Random(record.cycle * 3 + 1).random() < 0.005)
        env.link.drop_when(side, lambda record: random.Random(record.cycle * 5 + 2).random() < 0.005
                           and record.flit.ftype != codec.FT_INIT)
        env.slave[peer].fail_rate = 0.2
    replays = {side: await env.csr_read(side, R_CNT["REPLAY"]) for side in SIDES}
    bits = {side: Bits(env, side, rows[side]) for side in SIDES}
    stop = Event()
    tasks = [cocotb.start_soon(bits[side].agent(0x40 + index, stop, rng.getrandbits(32), kinds=(
        ATOP_LOAD | OP_ADD, ATOP_STORE | OP_ADD))) for side in SIDES for index in range(6)]
    for task in tasks:
        await task
    await env.drain(limit=40000)
    for side in SIDES:
        env.link.corrupt_random(side, 0)
        env.link.err_when(side, None)
        env.link.drop_when(side, None)
    await env.cycles(400)
    for side in SIDES:
        counts = bits[side].check("under replay", drained=True)
        if counts.get("answered", 0) != 192:
            env.error(f"{side}: {dict(counts)}, expected 192 atomics answered")
        for word in bits[side].words:
            final = read_word(env.mem[PEER[side]].mem, word, 8)
            if final != (1 << 64) - 1:
                env.error(f"{side}: word {word:#x} ends at {final:#018x}, expected every bit set once")
        rose = await env.csr_read(side, R_CNT["REPLAY"]) - replays[side]
        env.log.info(f"{side}: {rose} replays")
        if not rose:
            env.error(f"{side}: no replay under corruption")
    env.resync_unknown()
    await env.finish()
