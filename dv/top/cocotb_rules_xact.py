import os
import random
from collections import deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import gsl_cases
import gsl_codec as codec
import gsl_env
from cocotb_errors import ERRU_LINK_DOWN, back_up, before_fault, expect_counter, expect_status, traffic_both
from cocotb_top import start_serial
from gsl_axiram import EXOKAY, OKAY, SLVERR, ExclusiveRam
from gsl_atomicmodel import ATOP_COMPARE, ATOP_LOAD, ATOP_STORE, ATOP_SWAP
from gsl_env import (
    AGENT, CTRL_LINK_EN, CTRL_LINK_RESET, CTRL_ROOT, LAT_WRITE, MAP, R_ATOM_STATUS, R_CNT_ATOM, R_CTRL,
    R_RESET_QUAR, R_RESP_LIFETIME, R_STATUS, R_TAG_TIMEOUT, Env,
)
from gsl_linkmodel import PEER
from gsl_model import BURST_INCR, BURST_WRAP, LINK_DOWN, ST_DECERR, ST_OKAY, ST_SLVERR, Window, split_pieces
from gsl_traffic import Traffic

LAYOUT = int(os.environ.get("GSL_LAYOUT", "1"))

ALL_LANES = (1 << 128) - 1
ROW_STROBES = (1 << 256) - 1
DECERR = 3


async def setup(dut, **kwargs):
    env = Env(dut, seed=gsl_cases.seed(), layout=LAYOUT, **kwargs)
    await env.start()
    return env


def full_row(rng):
    return [(rng.getrandbits(1024), ALL_LANES) for _ in range(2)]


def fill(env, side, raddr, length, rng):
    data = rng.randbytes(length)
    env.mem[side].mem.write(raddr, data)
    env.model.memory[side].write(raddr, data)


def atomic_beat(addr, size, outbound, rng):
    nbytes = 1 << size
    block = (addr & ~(nbytes - 1)) % 128
    mask = (1 << (8 * nbytes)) - 1
    data = rng.getrandbits(1024) & ~(mask << (8 * block)) | outbound << (8 * block)
    return data, ((1 << nbytes) - 1) << block


# M_AXI OBSERVER

class MasterLog:
    """Handshakes on one side's m_axi, with every W beat matched to its AW in order."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.ar = []                    # (cycle, id, addr, len, size, lock)
        self.aw = []                    # (cycle, id, addr, len, size, lock, beats)
        self.b = []                     # (cycle, id, resp)
        self.open = deque()
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        port = self.env.ports[self.side]
        sig = port.sig
        names = {name: sig(f"m_axi_{name}") for name in (
            "awvalid", "awready", "awid", "awaddr", "awlen", "awsize", "awlock",
            "wvalid", "wready", "wdata", "wstrb", "wlast",
            "arvalid", "arready", "arid", "araddr", "arlen", "arsize", "arlock",
            "bvalid", "bready", "bid", "bresp")}
        while True:
            await RisingEdge(port.clk)
            await ReadOnly()
            cycle = self.env.now(self.side)
            value = {name: handle.value for name, handle in names.items()}
            if int(value["awvalid"]) and int(value["awready"]):
                entry = (cycle, int(value["awid"]), int(value["awaddr"]), int(value["awlen"]),
                         int(value["awsize"]), int(value["awlock"]), [])
                self.aw.append(entry)
                self.open.append(entry)
            if int(value["wvalid"]) and int(value["wready"]):
                if not self.open:
                    self.env.error(f"{self.side}: m_axi W beat at cycle {cycle} ahead of its AW")
                else:
                    entry = self.open[0]
                    entry[6].append((int(value["wdata"]), int(value["wstrb"]), int(value["wlast"])))
                    if len(entry[6]) == entry[3] + 1:
                        self.open.popleft()
            if int(value["arvalid"]) and int(value["arready"]):
                self.ar.append((cycle, int(value["arid"]), int(value["araddr"]), int(value["arlen"]),
                                int(value["arsize"]), int(value["arlock"])))
            if int(value["bvalid"]) and int(value["bready"]):
                self.b.append((cycle, int(value["bid"]), int(value["bresp"])))

    def check_atomics(self, exclusive):
        """Single-beat accesses, the lock of each atomic write, and its strobes."""
        env = self.env
        for cycle, axid, addr, length, size, lock in self.ar:
            if axid >> 10 and (length or not lock):
                env.error(f"{self.side}: atomic AR {addr:#x} at cycle {cycle}: len {length} lock {lock}")
        writes = [entry for entry in self.aw if entry[1] >> 10]
        for cycle, axid, addr, *_ in self.ar + writes:
            if axid >> 10 and axid & 0x3E0:
                env.error(f"{self.side}: atomic access {addr:#x} at cycle {cycle} with ID {axid:#x}, which is "
                          f"not a hazard entry")
        for cycle, axid, addr, length, size, lock, beats in writes:
            if not any(read[1] == axid and read[2] == addr and read[0] < cycle for read in self.ar):
                env.error(f"{self.side}: atomic AW {addr:#x} ID {axid:#x} at cycle {cycle} has no read before it "
                          f"with its ID")
            nbytes = 1 << size
            want = ((1 << nbytes) - 1) << (addr % 128)
            if length or lock != int(exclusive):
                env.error(f"{self.side}: atomic AW {addr:#x} at cycle {cycle}: len {length} lock {lock}, "
                          f"expected len 0 lock {int(exclusive)}")
            if len(beats) != 1 or beats[0][1] != want or not beats[0][2]:
                shown = [(hex(strobe), last) for _, strobe, last in beats]
                env.error(f"{self.side}: atomic W for {addr:#x}: beats {shown}, expected strobe {want:#x} "
                          f"with WLAST")
        return writes


# REQUEST FORMS

class FormLog:
    """Request messages one side sends, by remote row, with their header fields checked."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.rows = {}
        env.link.tx_listeners.append(self._listen)

    def _listen(self, record):
        if record.side != self.side:
            return
        for message in record.messages:
            if message.op not in codec.REQUESTS:
                continue
            self.rows.setdefault(message["addr"] >> 8, []).append(message)
            if message["src"] != AGENT[self.side] or message["dst"] != AGENT[PEER[self.side]]:
                self.env.error(f"{self.side}: {message} names source {message['src']:#x} and destination "
                               f"{message['dst']:#x}")
            if not message["zero_ok"]:
                self.env.error(f"{self.side}: {message} has a nonzero unused header field")


class CompletionLog:
    """Each completion the completer side sends, against the request that took its tag."""

    def __init__(self, env, requester):
        self.env = env
        self.requester = requester
        self.completer = PEER[requester]
        self.open = {}
        self.count = 0
        env.link.tx_listeners.append(self._listen)

    def _listen(self, record):
        env = self.env
        for message in record.messages:
            if record.side == self.requester and message.op in codec.REQUESTS:
                self.open[message["tag"]] = message
            elif record.side == self.completer and message.op in codec.COMPLETIONS:
                request = self.open.pop(message["tag"], None)
                if request is None:
                    env.error(f"{self.completer}: {message} answers no open request")
                    continue
                self.count += 1
                self._check(request, message)

    def _check(self, request, message):
        env = self.env
        status = message["status"]
        if request.op in codec.READS:
            wanted = codec.OP_CPL_D if status == ST_OKAY else codec.OP_CPL
        elif request.op == codec.OP_ATOM and request["kind"] != codec.AK_STORE:
            wanted = codec.OP_CPL_A if status == ST_OKAY else codec.OP_CPL
        else:
            wanted = codec.OP_CPL
        problems = []
        if message.op != wanted:
            problems.append(f"expected {codec.OP_NAMES[wanted]}")
        if status == 1:
            problems.append("status 1 is not used")
        if message["src"] != AGENT[self.completer] or message["dst"] != AGENT[self.requester]:
            problems.append("wrong agents")
        if not message["zero_ok"]:
            problems.append("nonzero unused field")
        if message.op == codec.OP_CPL_A and not request["size64"]:
            value = message["value"]
            if value >> 32 != value & 0xFFFFFFFF:
                problems.append(f"32-bit value {value:#018x} not in both halves")
        if problems:
            env.error(f"{self.completer}: {message} for {request}: {', '.join(problems)}")


def write_row_strobes(raddr, length, size, burst, beats):
    """Row and row strobes of each piece of a write, in beat order."""
    out = []
    for piece in split_pieces(raddr, length, size, burst):
        strobe = 0
        for beat in piece.beats:
            lanes = beats[beat.index][1]
            for lane in beat.lanes:
                if lanes >> lane & 1:
                    strobe |= 1 << ((beat.addr & 0x80) | lane)
        out.append((piece.row, strobe))
    return out


def short_ok(row):
    return row >> 31 == 0


@cocotb.test()
async def narrow_forms(dut):
    """Narrow, unaligned and wrapping bursts with every WSTRB bit set. Only the lanes of each beat
    are written, and a piece goes as WR_S exactly when its row strobes are all set."""
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    forms = FormLog(env, "a")
    master = MasterLog(env, "b")
    base = 0x30000
    every = ALL_LANES
    # remote address, AWLEN, AWSIZE, burst, strobe of every beat or None for random
    shapes = [
        (base + 0x0000, 15, 4, BURST_INCR, every),
        (base + 0x1000, 31, 3, BURST_INCR, every),
        (base + 0x2000, 15, 4, BURST_INCR, None),
        (base + 0x30F2, 80, 2, BURST_INCR, every),
        (base + 0x4080, 255, 0, BURST_INCR, every),
        (base + 0x5060, 7, 5, BURST_WRAP, every),
        (base + 0x6080, 1, 7, BURST_WRAP, every),
        (base + 0x7013, 0, 7, BURST_INCR, every),
        (base + 0x8037, 60, 1, BURST_INCR, None),
        (base + 0x9F00, 3, 6, BURST_INCR, every),
        (base + 0xA0C0, 3, 6, BURST_WRAP, every),
        (base + 0xB0FF, 1, 0, BURST_INCR, every),
        (base + 0xC000, 1, 7, BURST_INCR, 0),
        (base + 0xD010, 3, 2, BURST_INCR, 0xF),
        (base + 0xE000, 5, 7, BURST_INCR, None),
    ]
    expected = {}
    for index, (raddr, length, size, burst, strobe) in enumerate(shapes):
        beats = []
        for beat in range(length + 1):
            lanes = strobe if strobe is not None else rng.getrandbits(128)
            if index == 2 and beat == 5:
                lanes &= ~(1 << 0x53)
            if raddr == base + 0xE000:
                # full rows around a row with no strobe
                lanes = 0 if beat in (2, 3) else ALL_LANES
            beats.append((rng.getrandbits(1024), lanes))
        env.req["a"].write(env.remote("a", raddr), beats, awid=index % 8, size=size, burst=burst)
        for row, row_strobe in write_row_strobes(raddr, length, size, burst, beats):
            form = codec.OP_WR_S if row_strobe == ROW_STROBES and short_ok(row) else codec.OP_WR_L
            expected.setdefault(row, []).append((form, row_strobe))
    await env.drain(limit=20000)

    # read back at full width and at the written size
    reads = {}
    for index, (raddr, length, size, burst, _) in enumerate(shapes):
        env.req["a"].read(env.remote("a", raddr), length=length, arid=index % 8, size=size, burst=burst)
        env.req["a"].read(env.remote("a", raddr & ~0xFF), length=1, arid=8)
        for piece in split_pieces(raddr, length, size, burst, read=True):
            reads[piece.row] = reads.get(piece.row, 0) + 1
        reads[raddr >> 8] = reads.get(raddr >> 8, 0) + 1
    await env.drain(limit=20000)

    for row, wanted in sorted(expected.items()):
        sent = [(m.op, m["strobe"]) for m in forms.rows.get(row, []) if m.op in codec.WRITES]
        if sent != wanted:
            env.error(f"a: writes to row {row:#x} went as "
                      f"{[(codec.OP_NAMES[op], hex(s)) for op, s in sent]}, expected "
                      f"{[(codec.OP_NAMES[op], hex(s)) for op, s in wanted]}")
        env.checks["forms"] += 1
    for row, count in sorted(reads.items()):
        sent = [m.op for m in forms.rows.get(row, []) if m.op in codec.READS]
        if sent != [codec.OP_RD_S] * count:
            env.error(f"a: reads of row {row:#x} went as {[codec.OP_NAMES[op] for op in sent]}, "
                      f"expected {count} RD_S")

    # a piece with no strobe in its lanes is sent but never written to memory
    written = {entry[2] >> 8 for entry in master.aw}
    for row, wanted in sorted(expected.items()):
        if (row in written) != any(strobe for _, strobe in wanted):
            env.error(f"b: row {row:#x} {'was' if row in written else 'was not'} written on m_axi, its row "
                      f"strobes are {[hex(strobe) for _, strobe in wanted]}")
    if any(txn.status != ST_OKAY for txn in env.completed["a"]):
        env.error("a: a write or read of the narrow shapes did not complete OKAY")
    await env.finish()


# ADDRESS EDGES

EDGE_LOW = 1 << 39
EDGE_TOP = 1 << 54


@cocotb.test()
async def address_edges(dut):
    """Rows on both sides of address bit 39 and at the top of the 54-bit remote space, with
    atomics on their last bytes. The memory here has no exclusive support."""
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    await env.set_window("b", 8, Window(EDGE_LOW - 0x1000, EDGE_LOW + 0xFFF))
    await env.set_window("b", 9, Window(EDGE_TOP - 0x1000, EDGE_TOP - 1))
    fill(env, "b", EDGE_LOW - 0x1000, 0x2000, rng)
    fill(env, "b", EDGE_TOP - 0x1000, 0x1000, rng)
    forms = FormLog(env, "a")
    master = MasterLog(env, "b")
    completions = CompletionLog(env, "a")
    req = env.req["a"]

    rows = [(EDGE_LOW - 0x100, codec.OP_WR_S, codec.OP_RD_S), (EDGE_LOW, codec.OP_WR_L, codec.OP_RD_L),
            (EDGE_TOP - 0x100, codec.OP_WR_L, codec.OP_RD_L), (EDGE_TOP - 0x200, codec.OP_WR_L, codec.OP_RD_L)]
    for index, (raddr, _, _) in enumerate(rows):
        req.write(env.remote("a", raddr), full_row(rng), awid=index)
    await env.drain()
    for index, (raddr, _, _) in enumerate(rows):
        req.read(env.remote("a", raddr), length=1, arid=index)
    await env.drain()

    # last bytes of each edge row
    atomics = [
        (EDGE_TOP - 8, ATOP_LOAD | 0, 3, rng.getrandbits(64)),
        (EDGE_TOP - 12, ATOP_STORE | 3, 2, rng.getrandbits(32)),
        (EDGE_TOP - 16, ATOP_SWAP, 2, rng.getrandbits(32)),
        (EDGE_TOP - 0x110, ATOP_COMPARE, 4, None),
        (EDGE_LOW - 4, ATOP_LOAD | 8 | 6, 2, rng.getrandbits(32)),
        (EDGE_LOW - 0x88, ATOP_SWAP, 3, rng.getrandbits(64)),
        (EDGE_LOW + 0xF8, ATOP_LOAD | 4, 3, 1 << 63),
    ]
    for index, (raddr, atop, size, operand) in enumerate(atomics):
        if operand is None:
            old = int.from_bytes(env.model.memory["b"].read(raddr, 8), "little")
            operand = old | rng.getrandbits(64) << 64
        req.write(env.remote("a", raddr), [atomic_beat(raddr, size, operand, rng)], awid=0x20 + index,
                  size=size, atop=atop)
        await env.drain()
    req.write(env.remote("a", EDGE_TOP - 8), [(rng.getrandbits(1024), ALL_LANES)], awid=9, size=3)
    req.read(env.remote("a", EDGE_TOP - 8), length=0, arid=9, size=3)
    req.read(env.remote("a", EDGE_TOP - 0x100), length=1, arid=9)
    await env.drain()

    for raddr, write_op, read_op in rows:
        sent = [m.op for m in forms.rows.get(raddr >> 8, [])]
        if sent[:2] != [write_op, read_op]:
            env.error(f"a: requests to {raddr:#x} went as {[codec.OP_NAMES[op] for op in sent]}, expected "
                      f"{codec.OP_NAMES[write_op]} then {codec.OP_NAMES[read_op]}")
    for raddr, _, _, _ in atomics:
        sent = [m for m in forms.rows.get(raddr >> 8, []) if m.op == codec.OP_ATOM and m["addr"] == raddr]
        if len(sent) != 1:
            env.error(f"a: {len(sent)} ATOM messages for {raddr:#x}, expected one")
    issued = {entry[2] for entry in master.aw} | {entry[2] for entry in master.ar}
    for raddr, _, _ in rows:
        if raddr not in issued:
            env.error(f"b: no m_axi access at {raddr:#x}")
    writes = master.check_atomics(exclusive=False)
    if len(writes) != len(atomics):
        env.error(f"b: {len(writes)} atomic writes on m_axi for {len(atomics)} atomics")
    if not completions.count:
        env.error("b: no completion seen on the wire")
    await env.finish()


# MEMORY RESPONSE STATUSES

class StatusRam(ExclusiveRam):
    """Memory that answers chosen rows with given R beat and B statuses, with its data."""

    read_status = {}
    write_status = {}

    def _sample_read(self, entry):
        super()._sample_read(entry)
        statuses = self.read_status.get(entry[2] >> 8)
        if statuses is not None:
            entry[7] = [(data, statuses[index]) for index, (data, _) in enumerate(entry[7])]

    def _do_write(self, entry):
        status = self.write_status.get(entry[2] >> 8)
        if status is not None:
            return status
        return super()._do_write(entry)


def read_piece_status(statuses):
    worst = ST_OKAY
    for status in statuses:
        status = ST_OKAY if status == EXOKAY else status
        if status == ST_DECERR or (status == ST_SLVERR and worst == ST_OKAY):
            worst = status
    return worst


@cocotb.test()
async def memory_status_mix(dut):
    """m_axi answers single R beats with SLVERR, DECERR or EXOKAY and writes with SLVERR or DECERR,
    for plain requests and for the reads and writes of atomics."""
    gsl_env.ExclusiveRam = StatusRam
    try:
        env = await setup(dut, exclusive=True)
    finally:
        gsl_env.ExclusiveRam = ExclusiveRam
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    base = 0x38000
    beat_cases = [(OKAY, SLVERR), (SLVERR, OKAY), (EXOKAY, EXOKAY), (OKAY, EXOKAY), (DECERR, OKAY),
                  (SLVERR, DECERR), (DECERR, SLVERR), (EXOKAY, DECERR)]
    read_rows = {(base >> 8) + index: case for index, case in enumerate(beat_cases)}
    read_rows[(base >> 8) + 0x40] = (DECERR,)
    read_rows[(base >> 8) + 0x41] = (SLVERR,)
    write_rows = {(base >> 8) + 0x20: DECERR, (base >> 8) + 0x21: SLVERR, (base >> 8) + 0x31: SLVERR,
                  (base >> 8) + 0x32: DECERR}
    StatusRam.read_status = read_rows
    StatusRam.write_status = write_rows
    for row in list(read_rows) + list(write_rows) + [(base >> 8) + 0x30]:
        fill(env, "b", row << 8, 256, rng)
    plain = env.model.memory_status

    def memory_status(side, row, kind, coherent=False):
        status = plain(side, row, kind, coherent)
        if status != ST_OKAY or side != "b":
            return status
        if kind == "read" and row in read_rows:
            return read_piece_status(read_rows[row])
        if kind == "write" and row in write_rows:
            return write_rows[row]
        if kind == "atomic" and (row in write_rows or read_piece_status(read_rows.get(row, ())) != ST_OKAY):
            return ST_SLVERR
        return status
    env.model.memory_status = memory_status
    master = MasterLog(env, "b")
    completions = CompletionLog(env, "a")
    req = env.req["a"]

    # one row each, full and narrow, then a burst over three rows
    for index, row in enumerate(list(read_rows)[:len(beat_cases)]):
        req.read(env.remote("a", row << 8), length=1, arid=index)
        req.read(env.remote("a", (row << 8) + 0x84), length=3, arid=index, size=2)
    req.read(env.remote("a", base), length=5, arid=10)
    req.read(env.remote("a", base + 0x3000), length=5, arid=11)
    await env.drain()

    # writes: a row answered DECERR, one SLVERR, and a burst whose pieces get OKAY, SLVERR, DECERR
    req.write(env.remote("a", base + 0x2000), full_row(rng), awid=1)
    req.write(env.remote("a", base + 0x2100), full_row(rng), awid=1)
    burst = [(rng.getrandbits(1024), ALL_LANES) for _ in range(6)]
    req.write(env.remote("a", base + 0x3000), burst, awid=2)
    await env.drain()
    req.read(env.remote("a", base + 0x3000), length=5, arid=11)
    await env.drain()

    # atomics to rows whose read or write the memory refuses
    for index, raddr in enumerate((base + 0x4010, base + 0x4100 + 0x88, base + 0x2000 + 0x40)):
        req.write(env.remote("a", raddr), [atomic_beat(raddr, 3, rng.getrandbits(64), rng)], awid=0x30 + index,
                  size=3, atop=ATOP_LOAD)
        await env.drain()
    await env.cycles(100)

    statuses = {txn.status for txn in env.completed["a"]}
    if not {ST_OKAY, ST_SLVERR, ST_DECERR} <= statuses:
        env.error(f"a: completions {statuses} lack a status")
    writes = master.check_atomics(exclusive=True)
    if len(writes) != 1:
        env.error(f"b: {len(writes)} atomic writes on m_axi, expected one (no write after a failed read)")
    errors = await env.csr_read("b", R_CNT_ATOM["ERR"])
    if errors != 3:
        env.error(f"b: CNT_ATOM_ERR {errors}, expected 3")
    if not completions.count:
        env.error("b: no completion seen on the wire")
    await env.finish()


# ATOMIC COUNTERS

@cocotb.test()
async def atomic_retries(dut):
    """40 atomics one at a time, each exclusive write failed by the memory with probability 0.4.
    CNT_ATOM_RETRY equals the failed exclusive writes and CNT_ATOM_DONE the atomics completed OKAY."""
    env = await setup(dut, exclusive=True)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    ram = env.mem["b"]
    ram.fail_rate = 0.4
    kinds = [(ATOP_STORE | 0, 3), (ATOP_LOAD | 4, 2), (ATOP_SWAP, 3), (ATOP_LOAD | 8 | 2, 3), (ATOP_STORE | 7, 2)]
    for index in range(40):
        atop, size = kinds[index % len(kinds)]
        raddr = 0x78000 + 0x100 * (index % 8) + (rng.randrange(16) << size)
        env.req["a"].write(env.remote("a", raddr), [atomic_beat(raddr, size, rng.getrandbits(8 << size), rng)],
                           awid=0x40 + index % 8, size=size, atop=atop)
        await env.drain(limit=4000)
    retries = await env.csr_read("b", R_CNT_ATOM["RETRY"])
    done = await env.csr_read("b", R_CNT_ATOM["DONE"])
    env.log.info(f"b: memory {ram.counts}, CNT_ATOM_RETRY {retries}, CNT_ATOM_DONE {done}")
    if retries != ram.counts["ex_fail"] or not retries:
        env.error(f"b: CNT_ATOM_RETRY {retries}, the memory failed {ram.counts['ex_fail']} exclusive writes")
    if done != 40:
        env.error(f"b: CNT_ATOM_DONE {done}, expected 40")
    await env.finish()


# ATOMICS BEHIND WRITES

class SlowWrites(deque):
    """Write queue of the memory that delays chosen rows, and every write behind them."""

    def __init__(self, delays):
        super().__init__()
        self.delays = delays

    def append(self, entry):
        entry[0] += self.delays.get(entry[2] >> 8, 0)
        super().append(entry)


@cocotb.test()
async def atomic_waits_for_writes(dut):
    """A write to one row is held 300 cycles at the memory. An atomic to another row that arrives
    after it must not start its read before that write's B."""
    env = await setup(dut, exclusive=True)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    base = 0x3C000
    delays = {}
    env.mem["b"].writes = SlowWrites(delays)
    master = MasterLog(env, "b")
    req = env.req["a"]
    cases = [
        (ATOP_STORE | 0, 3, 0x40), (ATOP_LOAD | 5, 2, 0x7C), (ATOP_SWAP, 3, 0xF8),
        (ATOP_COMPARE, 4, 0x10), (ATOP_COMPARE, 3, 0x84),
    ]
    held = []
    for index, (atop, size, offset) in enumerate(cases):
        write_row = (base >> 8) + 2 * index
        delays[write_row] = 300
        req.write(env.remote("a", write_row << 8), full_row(rng), awid=1)
        await env.cycles(40)
        raddr = ((base >> 8) + 2 * index + 1 << 8) + offset
        if atop == ATOP_COMPARE:
            half = 1 << (size - 1)
            old = int.from_bytes(env.model.memory["b"].read(raddr, half), "little")
            compare = old if index == 3 else old ^ 1
            swap = rng.getrandbits(8 * half)
            if raddr % (2 * half):
                operand = swap | compare << (8 * half)
            else:
                operand = compare | swap << (8 * half)
        else:
            operand = rng.getrandbits(8 << size)
        req.write(env.remote("a", raddr), [atomic_beat(raddr, size, operand, rng)], awid=0x40 + index,
                  size=size, atop=atop)
        held.append((write_row, raddr))
        await env.drain()
        await env.cycles(20)
    await env.cycles(100)

    for write_row, raddr in held:
        b_cycles = [cycle for cycle, axid, _ in master.b
                    if any(aw[1] == axid and aw[2] >> 8 == write_row and aw[0] <= cycle for aw in master.aw)]
        reads = [cycle for cycle, axid, addr, *_ in master.ar if axid >> 10 and addr == raddr]
        if not b_cycles or not reads:
            env.error(f"b: write to row {write_row:#x} B {b_cycles}, atomic read of {raddr:#x} {reads}")
        elif reads[0] <= b_cycles[0]:
            env.error(f"b: atomic read of {raddr:#x} at cycle {reads[0]}, before the B of the earlier write "
                      f"to row {write_row:#x} at cycle {b_cycles[0]}")
        env.checks["atomic_after_write"] += 1
    writes = master.check_atomics(exclusive=True)
    if len(writes) != len(cases) - 1:
        env.error(f"b: {len(writes)} atomic writes on m_axi, expected {len(cases) - 1} (a failed compare "
                  f"writes nothing)")
    await env.finish()


# ATOMIC AT A LINK RESET

class SlowLockedReads(deque):
    """Read queue of the memory that delays every exclusive read, and every read behind it."""

    def __init__(self, delay):
        super().__init__()
        self.delay = delay

    def append(self, entry):
        if entry[4]:
            entry[0] += self.delay
        super().append(entry)


@cocotb.test()
async def atomic_dead_at_link_reset(dut):
    """B takes a link reset while an atomic from A waits 600 cycles for its exclusive read. The
    atomic completes at A with SLVERR, B's hazard entry is released once its memory answers, and
    reads, writes and atomics to the same row work after the link is back."""
    env = await setup(dut, exclusive=True)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    ram = env.mem["b"]
    ram.reads = SlowLockedReads(600)
    master = MasterLog(env, "b")
    raddr = 0x7A040
    env.fuzzy["a"] = True
    env.req["a"].write(env.remote("a", raddr), [atomic_beat(raddr, 3, 5, rng)], awid=0x41, size=3,
                       atop=ATOP_LOAD | 0)
    while not any(axid >> 10 for _, axid, *_ in master.ar):
        await env.cycles(4)
    await env.cycles(20)
    status = await env.csr_read("b", R_ATOM_STATUS)
    if status & 0x3F != 1:
        env.error(f"b: ATOM_STATUS {status:#x} with one atomic waiting for its read")
    marks = before_fault(env)
    await env.csr_write("b", R_CTRL, CTRL_LINK_EN | CTRL_LINK_RESET)
    await back_up(env, marks)
    ram.reads.delay = 0
    atomic = [txn for txn in env.completed["a"] if txn.atop]
    if len(atomic) != 1 or atomic[0].status != ST_SLVERR:
        env.error(f"a: the atomic cut by B's link reset completed as {[t.status for t in atomic]}, expected SLVERR")

    # the dead atomic ends once the memory answers
    for _ in range(200):
        status = await env.csr_read("b", R_ATOM_STATUS)
        if status & 0x13F == 0:
            break
        await env.cycles(16)
    if status & 0x13F:
        env.error(f"b: ATOM_STATUS {status:#x} long after the dead atomic's read was answered")
    env.unknown_rows["b"].add(raddr >> 8)
    env.resync_unknown()
    start_serial(env)
    for index in range(3):
        env.req["a"].write(env.remote("a", raddr), [atomic_beat(raddr, 3, rng.getrandbits(64), rng)],
                           awid=0x42 + index, size=3, atop=(ATOP_LOAD | 0, ATOP_SWAP, ATOP_STORE | 2)[index])
        env.req["a"].read(env.remote("a", raddr & ~0xFF), length=1, arid=1)
        env.req["a"].write(env.remote("a", (raddr & ~0xFF) + 0x80), [(rng.getrandbits(1024), ALL_LANES)], awid=2)
        await env.drain(limit=5000)
    await env.finish()


# ID REUSE

class Chain:
    """Requests on one ID, each queued in the cycle its predecessor completes."""

    def __init__(self, env, side, axid, rows, rng, steps, mixed=False):
        self.env = env
        self.side = side
        self.axid = axid
        self.rows = rows
        self.rng = rng
        self.left = steps
        self.mixed = mixed

    def next(self):
        if self.left == 0:
            return
        self.left -= 1
        row = self.rng.choice(self.rows)
        raddr = self.env.remote(self.side, row << 8)
        req = self.env.req[self.side]
        kind = self.rng.randrange(9 if self.mixed else 4)
        if kind >= 4:
            self._mixed(kind, raddr, req)
        elif kind == 0:
            req.write(raddr, full_row(self.rng), awid=self.axid, info=self)
        elif kind == 1:
            offset = self.rng.randrange(64) * 4
            req.write(raddr + offset, [(self.rng.getrandbits(1024), ALL_LANES)], awid=self.axid, size=2, info=self)
        elif kind == 2:
            req.read(raddr, length=1, arid=self.axid, info=self)
        else:
            req.read(raddr + 0x80, length=15, arid=self.axid, size=3, info=self)

    def _mixed(self, kind, raddr, req):
        rng = self.rng
        if kind == 4:
            atop, size = rng.choice([(ATOP_STORE | rng.randrange(16), 3), (ATOP_LOAD | rng.randrange(16), 2),
                                     (ATOP_SWAP, 3), (ATOP_COMPARE, 4)])
            offset = rng.randrange(256 >> size) << size
            operand = rng.getrandbits(8 << size)
            if atop == ATOP_COMPARE and rng.random() < 0.5:
                old = int.from_bytes(self.env.model.memory[PEER[self.side]].read((raddr + offset) & (EDGE_TOP - 1), 8),
                                     "little")
                operand = old | operand >> 64 << 64
            req.write(raddr + offset, [atomic_beat(raddr + offset, size, operand, rng)], awid=self.axid, size=size,
                      atop=atop, info=self)
        elif kind == 5:
            req.write(raddr, full_row(rng), awid=self.axid, burst=0, info=self)
        elif kind == 6:
            req.read(raddr, length=1, arid=self.axid, user=1, info=self)
        elif kind == 7:
            req.read(raddr + 0x40, length=7, arid=self.axid, size=5, burst=BURST_WRAP, info=self)
        else:
            beats = [(rng.getrandbits(1024), rng.getrandbits(128)) for _ in range(4)]
            req.write(raddr + 0x13, beats, awid=self.axid, size=6, info=self)

    def release(self):
        self.next()


@cocotb.test()
async def id_reuse_at_once(dut):
    """Eight IDs a side, each with one request at a time on AW and AR together. The next request on
    an ID is offered in the cycle after the previous one's last R beat or B."""
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    chains = []
    for side in ("a", "b"):
        for axid in range(8):
            rows = [(0x50000 >> 8) + 4 * axid + k for k in range(2)]
            chains.append(Chain(env, side, axid, rows, random.Random(rng.getrandbits(32)), 30))
    for chain in chains:
        chain.next()
    await env.drain(limit=60000)
    for chain in chains:
        if chain.left:
            env.error(f"{chain.side}: ID {chain.axid} chain stopped with {chain.left} requests left")
    back_to_back = 0
    for side in ("a", "b"):
        done = sorted(env.completed[side], key=lambda txn: txn.cycle)
        by_id = {}
        for txn in done:
            by_id.setdefault(txn.axid, []).append(txn)
        for txns in by_id.values():
            for earlier, later in zip(txns, txns[1:]):
                end = getattr(earlier, "b_cycle", None) or getattr(earlier, "r_cycle", None)
                if end is not None and later.cycle - end <= 2:
                    back_to_back += 1
    env.log.info(f"requests taken in the cycle after their ID's last completion: {back_to_back}")
    if back_to_back < 100:
        env.error(f"only {back_to_back} requests were taken right after their ID's completion")
    await env.finish()


@cocotb.test()
async def id_chains_mixed(dut):
    """The chains of id_reuse_at_once with atomics, locally completed bursts, WRAP reads and sparse
    unaligned writes among them, against a memory with backpressure and failed exclusive writes,
    and with B and R backpressure on s_axi."""
    env = await setup(dut, exclusive=True)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    chains = []
    for side in ("a", "b"):
        env.req[side].backpressure(random.Random(rng.getrandbits(32)), ready_gap=0.3)
        env.mem[side].set_backpressure(0.2, 0.2)
        env.mem[side].fail_rate = 0.2
        env.issue_exact[side] = False
        for axid in range(12):
            rows = [(0x50000 >> 8) + 4 * axid + k for k in range(2)]
            chains.append(Chain(env, side, 0x90 + axid, rows, random.Random(rng.getrandbits(32)), 24, mixed=True))
    for chain in chains:
        chain.next()
    await env.drain(limit=80000)
    for chain in chains:
        if chain.left:
            env.error(f"{chain.side}: ID {chain.axid:#x} chain stopped with {chain.left} requests left")
    kinds = {(txn.kind, bool(txn.atop), txn.status) for side in ("a", "b") for txn in env.completed[side]}
    env.log.info(f"completed kinds {sorted(kinds)}")
    await env.finish()


# TAGS OUT AT LINK LOSS

@cocotb.test()
async def tags_out_at_link_loss(dut):
    """Every tag held at the peer's memory (48 reads and 16 writes), with a read and a write waiting
    on s_axi, when pcs_link_up falls. B and R are not ready on s_axi from before the link loss to
    300 cycles after it."""
    env = await setup(dut, scripted=("b",))
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    await env.csr_write("a", R_RESET_QUAR, 3)
    await env.csr_write("b", R_RESP_LIFETIME, 1)
    base = 0x58000
    reads = 48
    writes = env.tags - reads
    rows = [(base >> 8) + index for index in range(env.tags)]
    read_if = env.slave["b"].read_if
    read_if.hold_rows.update(rows[:reads])
    env.slave["b"].write_if.b_channel.pause = True
    env.fuzzy["a"] = True
    for index, row in enumerate(rows):
        if index < reads:
            env.req["a"].read(env.remote("a", row << 8), length=1, arid=index % 8)
        else:
            env.req["a"].write(env.remote("a", row << 8), full_row(rng), awid=index % 4)
    for _ in range(400):
        if len(read_if.parked) == reads and env.m_outstanding["b"]["aw"] == writes:
            break
        await env.cycles(8)
    else:
        env.error(f"b: {len(read_if.parked)} reads and {env.m_outstanding['b']['aw']} writes held at the "
                  f"memory, expected {reads} and {writes}")
    held = [txn for queues in (env.r_expect["a"], env.b_expect["a"]) for queue in queues.values() for txn in queue]

    # no tag left, so these wait at the handshake
    env.req["a"].read(env.remote("a", base + 0x8000), length=1, arid=9)
    env.req["a"].write(env.remote("a", base + 0x8100), full_row(rng), awid=10)
    await env.cycles(60)
    if env.r_expect["a"][9]:
        env.error("a: a read was taken with every tag outstanding")
    env.req["a"].b.pause = True
    env.req["a"].r.pause = True
    marks = before_fault(env)
    env.link.link_up["a"] = 0
    while len(env.link_resets["a"]) <= marks["a"]:
        await env.cycles(1)
    reset_cycle = env.link_resets["a"][-1]
    env.link_state["a"] = LINK_DOWN
    await env.cycles(100)
    env.link.link_up["a"] = 1
    await env.cycles(200)
    env.req["a"].b.pause = False
    env.req["a"].r.pause = False

    # the flush, and the waiting requests taken after the link reset
    await env.cycles(300)
    late = [txn for txn in held if not txn.done]
    if late:
        env.error(f"a: {len(late)} of {len(held)} outstanding bursts not flushed 300 cycles after B and R "
                  f"became ready")
    wrong = [txn for txn in held if txn.done and txn.status != ST_SLVERR]
    if wrong:
        env.error(f"a: {len(wrong)} flushed bursts completed with {wrong[0].status}, expected SLVERR")
    waiting = [txn for txn in env.completed["a"] if txn.axid in (9, 10)]
    for kind in ("read", "write"):
        found = [txn for txn in waiting if txn.kind == kind]
        if not found:
            env.error(f"a: the waiting {kind} did not complete within 300 cycles of B and R becoming ready")
        elif found[0].status != ST_SLVERR:
            env.error(f"a: the waiting {kind} completed with {found[0].status}")
        elif kind == "read" and not reset_cycle + 1 <= found[0].cycle <= reset_cycle + 2:
            env.error(f"a: the waiting read was taken in cycle {found[0].cycle}, link reset in {reset_cycle}")

    # the held reads and writes are dead at b
    await back_up(env, marks)
    for row in rows:
        read_if.release(row)
    # The memory model writes most of the held writes only as their B leaves, so their rows are
    # read back after that.
    env.unknown_rows["b"].update(rows[reads:])
    env.slave["b"].write_if.b_channel.pause = False
    await env.cycles(400)
    env.resync_unknown()
    await expect_counter(env, "b", "RSP_DROP", env.tags)
    await expect_counter(env, "a", "LATE_RSP", 0)
    await expect_status(env, "a", uncor=1 << ERRU_LINK_DOWN)
    await traffic_both(env, 40)
    await env.finish()


# W CHANNEL

def write_raw(env, side, raddr, beats, awid, size=7, burst=BURST_INCR):
    """A write whose W beats carry the given WLAST values: beats are (data, strobe, last)."""
    req = env.req[side]
    aw = req.aw._transaction_obj()
    aw.awid = awid
    aw.awaddr = env.remote(side, raddr)
    aw.awlen = len(beats) - 1
    aw.awsize = size
    aw.awburst = burst
    aw.awlock = 0
    aw.awcache = 0
    aw.awprot = 0
    aw.awuser = 0
    aw.awatop = 0
    req.infos["write"].append(None)
    req.aw.send_nowait(aw)
    for data, strobe, last in beats:
        w = req.w._transaction_obj()
        w.wdata = data
        w.wstrb = strobe
        w.wlast = last
        req.w.send_nowait(w)


@cocotb.test()
async def w_before_aw(dut):
    """W beats offered 60 cycles before their AW are not taken before it."""
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    req = env.req["a"]
    req.aw.pause = True
    req.write(env.remote("a", 0x60000), full_row(rng), awid=1)
    req.write(env.remote("a", 0x60140), [(rng.getrandbits(1024), ALL_LANES) for _ in range(4)], awid=2, size=6)
    req.write(env.remote("a", 0x60300), [(rng.getrandbits(1024), rng.getrandbits(128)) for _ in range(2)], awid=1)
    await env.cycles(60)
    req.aw.pause = False
    await env.drain()
    req.read(env.remote("a", 0x60000), length=3, arid=6)
    req.read(env.remote("a", 0x60300), length=1, arid=6)
    await env.drain()
    if any(txn.status != ST_OKAY for txn in env.completed["a"]):
        env.error("a: a write offered W first, or its read-back, did not complete OKAY")
    await env.finish()


@cocotb.test()
async def wlast_from_awlen(dut):
    """WLAST early, late, missing and on every beat: the beat count comes from AWLEN alone."""
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    req = env.req["a"]
    shapes = [
        (0x61000, 7, [1, 0, 0, 0]),
        (0x61400, 7, [0, 0]),
        (0x61800, 3, [0, 0, 0, 1, 0, 0, 0, 0]),
        (0x61C00, 7, [1, 1, 1]),
        (0x62000, 7, [0]),
    ]
    for index, (raddr, size, lasts) in enumerate(shapes):
        beats = [(rng.getrandbits(1024), ALL_LANES, last) for last in lasts]
        write_raw(env, "a", raddr, beats, awid=3 + index % 2, size=size)
    req.write(env.remote("a", 0x62400), full_row(rng), awid=3)
    await env.drain()
    for raddr, size, lasts in shapes:
        req.read(env.remote("a", raddr), length=len(lasts) - 1, arid=5, size=size)
    req.read(env.remote("a", 0x62400), length=1, arid=5)
    await env.drain()

    # the testbench flags WLAST against AWLEN, which these writes break on purpose
    env.errors = [text for text in env.errors if "WLAST" not in text]
    if any(txn.status != ST_OKAY for txn in env.completed["a"]):
        env.error("a: a write with misplaced WLAST or its read-back did not complete OKAY")
    await env.finish()


# REQUESTS BEHIND AN ATOMIC

@cocotb.test()
async def requests_behind_atomic(dut):
    """A read of an atomic's bytes and a write of its row, both arriving while the atomic runs
    against a 120-cycle memory. Both issue only after the atomic's write has its B, and the read
    returns the atomic's result or the later write's data."""
    env = await setup(dut, exclusive=True, mem_latency=120)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    start_serial(env)
    master = MasterLog(env, "b")
    completions = CompletionLog(env, "a")
    seen = {}
    plain_r = env._r_seen

    def r_seen(side, cycle, rid, rdata, rresp, rlast):
        seen.setdefault((side, rid), []).append(rdata)
        plain_r(side, cycle, rid, rdata, rresp, rlast)
    env._r_seen = r_seen
    cases = [(ATOP_STORE | 0, 3, 0x18), (ATOP_LOAD | 5, 2, 0x84), (ATOP_SWAP, 3, 0xF8), (ATOP_LOAD | 8 | 1, 3, 0x40)]
    for index, (atop, size, offset) in enumerate(cases):
        raddr = 0x64000 + 0x100 * index + offset
        operand = rng.getrandbits(8 << size)
        env.req["a"].write(env.remote("a", raddr), [atomic_beat(raddr, size, operand, rng)], awid=0x40 + index,
                           size=size, atop=atop)
        while not env.b_expect["a"][0x40 + index] or env.b_expect["a"][0x40 + index][0].expect is None:
            await env.cycles(1)
        atom = env.b_expect["a"][0x40 + index][0].expect.atomic
        await env.cycles(8)
        env.req["a"].read(env.remote("a", raddr), length=0, arid=0x60 + index, size=size)
        await env.cycles(8)
        row = [(rng.getrandbits(1024), ALL_LANES) for _ in range(2)]
        env.req["a"].write(env.remote("a", raddr & ~0xFF), row, awid=0x70 + index)
        await env.drain()

        lane = raddr % 128
        mask = (1 << (8 * atom.size)) - 1
        later = (row[(raddr >> 7) & 1][0] >> (8 * lane)) & mask
        got = [(data >> (8 * lane)) & mask for data in seen.get(("a", 0x60 + index), [])]
        if len(got) != 1 or got[0] not in (atom.new, later):
            env.error(f"a: read behind the atomic at {raddr:#x} returned {[hex(g) for g in got]}, expected "
                      f"{atom.new:#x} (the atomic's result) or {later:#x} (the later write)")
        atomic_b = [cycle for cycle, axid, resp in master.b if axid >> 10 and resp == EXOKAY]
        behind = [cycle for cycle, axid, addr, *_ in master.ar if addr >> 8 == raddr >> 8 and not axid >> 10]
        behind += [entry[0] for entry in master.aw if entry[2] >> 8 == raddr >> 8 and not entry[1] >> 10]
        if not atomic_b or len(behind) != 2 or min(behind) <= atomic_b[-1]:
            env.error(f"a: requests behind the atomic at {raddr:#x} issued at {behind}, the atomic's write "
                      f"completed at {atomic_b[-1:]}")
        env.checks["behind_atomic"] += 1
    if not completions.count:
        env.error("b: no completion seen on the wire")
    await env.finish()


# WRITES TO ONE ROW

@cocotb.test()
async def same_row_writes(dut):
    """Partial writes of every shape from one source to two rows, all in flight at once on eight
    IDs, with m_axi backpressure. Memory must end as the writes applied in arrival order."""
    env = await setup(dut, exclusive=True, mem_latency=30)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    start_serial(env)
    env.mem["b"].set_backpressure(0.3, 0.3)
    env.issue_exact["b"] = False
    rows = [0x66000, 0x66100]
    for index in range(60):
        raddr = rng.choice(rows)
        kind = rng.randrange(4)
        if kind == 0:
            beats = [(rng.getrandbits(1024), rng.getrandbits(128)) for _ in range(2)]
            env.req["a"].write(env.remote("a", raddr), beats, awid=index % 8)
        elif kind == 1:
            size = rng.randrange(7)
            count = rng.randrange(1, min(8, 256 >> size) + 1)
            offset = rng.randrange(0, 256 - count * (1 << size) + 1) & ~((1 << size) - 1)
            beats = [(rng.getrandbits(1024), ALL_LANES) for _ in range(count)]
            env.req["a"].write(env.remote("a", raddr + offset), beats, awid=index % 8, size=size)
        elif kind == 2:
            env.req["a"].write(env.remote("a", raddr), full_row(rng), awid=index % 8)
        else:
            env.req["a"].read(env.remote("a", raddr), length=1, arid=index % 8)
        await env.cycles(rng.randrange(3))
    await env.drain()
    await env.finish()


# LOCAL ATOMICS

@cocotb.test()
async def local_atomics(dut):
    """Atomics of every kind with the coherent flag in the memory build, and with the link down,
    complete at the requester with SLVERR and the R beats of their kind."""
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    kinds = [(ATOP_STORE | 2, 3, 0), (ATOP_LOAD | 7, 2, 0), (ATOP_SWAP, 3, 0), (ATOP_COMPARE, 4, 0),
             (ATOP_COMPARE, 3, 3), (ATOP_LOAD | 1, 3, 2)]

    async def issue(user):
        for index, (atop, size, length) in enumerate(kinds):
            raddr = 0x68000 + 0x40 * index
            beats = [atomic_beat(raddr, size, rng.getrandbits(8 << size), rng)] * (length + 1)
            env.req["a"].write(env.remote("a", raddr), beats, awid=0x10 + index, size=size, atop=atop, user=user)
        env.req["a"].read(env.remote("a", 0x68000), length=1, arid=0x20, user=user)
        await env.drain(limit=5000)

    await issue(1)
    marks = before_fault(env)
    await env.csr_write("a", R_CTRL, CTRL_ROOT)
    while len(env.link_resets["a"]) <= marks["a"]:
        await env.cycles(4)
    await env.cycles(4)
    env.link_state["a"] = LINK_DOWN
    env.fuzzy["a"] = False
    await issue(0)
    if any(txn.status != ST_SLVERR for txn in env.completed["a"]):
        env.error("a: a locally completed request did not end with SLVERR")
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT)
    await back_up(env, marks)
    await expect_counter(env, "b", "REFUSED", 0)
    await traffic_both(env, 20)
    await env.finish()


# EVERY ID

@cocotb.test()
async def every_id(dut):
    """One read and one write on each of the 256 IDs in a shuffled order, then two bursts each on
    IDs 0x80 to 0xFF, with B and R ready in 60% of cycles and both directions busy."""
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    # writes on different IDs may meet on a row, so memory follows arrival order
    start_serial(env)
    for side in ("a", "b"):
        env.req[side].backpressure(random.Random(rng.getrandbits(32)), ready_gap=0.4)

    async def issue(side, side_rng):
        req = env.req[side]
        order = list(range(256))
        side_rng.shuffle(order)
        for axid in order + sorted(range(0x80, 0x100), key=lambda _: side_rng.random()) * 2:
            raddr = 0x7C000 + 0x100 * (axid % 48)
            if side_rng.random() < 0.5:
                req.write(env.remote(side, raddr + 0x3000), full_row(side_rng), awid=axid)
            else:
                req.read(env.remote(side, raddr), length=side_rng.randrange(2), arid=axid)
            while req.aw.count() > 4 or req.ar.count() > 4:
                await env.cycles(2, side)
    tasks = [cocotb.start_soon(issue(side, random.Random(rng.getrandbits(32)))) for side in ("a", "b")]
    for task in tasks:
        await task
    await env.drain(limit=40000)
    for side in ("a", "b"):
        ids = {txn.axid for txn in env.completed[side]}
        if len(ids) != 256:
            env.error(f"{side}: bursts completed on {len(ids)} IDs, expected 256")
    await env.finish()


# LOCAL COMPLETIONS UNDER BACKPRESSURE

@cocotb.test()
async def local_completions_held(dut):
    """With B and R not ready on s_axi for 1,500 cycles, 120 bursts on four IDs, two thirds of them
    completed locally (FIXED, WRAP of an illegal length, coherent flag) and the rest remote. Every
    one completes once, with its status, in per-ID order."""
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    req = env.req["a"]
    req.b.pause = True
    req.r.pause = True
    for index in range(120):
        axid = index % 4
        raddr = 0x70000 + 0x100 * (index % 32) + 0x2000 * (axid % 2)
        kind = index % 6
        if kind == 0:
            req.write(env.remote("a", raddr), full_row(rng), awid=axid)
        elif kind == 1:
            req.write(env.remote("a", raddr), full_row(rng), awid=axid, burst=0)
        elif kind == 2:
            req.write(env.remote("a", raddr), [(rng.getrandbits(1024), ALL_LANES) for _ in range(3)], awid=axid,
                      size=5, burst=BURST_WRAP)
        elif kind == 3:
            req.read(env.remote("a", raddr), length=1, arid=axid)
        elif kind == 4:
            req.read(env.remote("a", raddr), length=1, arid=axid, user=1)
        else:
            req.read(env.remote("a", raddr + 0x40), length=4, arid=axid, size=4, burst=BURST_WRAP)
    await env.cycles(1500)
    req.b.pause = False
    req.r.pause = False
    await env.drain(limit=20000)
    statuses = [txn.status for txn in env.completed["a"]]
    if len(statuses) != 120 or statuses.count(ST_SLVERR) != 80:
        env.error(f"a: {len(statuses)} bursts completed, {statuses.count(ST_SLVERR)} with SLVERR, expected 120 "
                  f"and 80")
    await env.finish()


# LONG READS WITH FEW TAGS

@cocotb.test()
async def long_reads_few_tags(dut):
    """4 KiB reads of 16 pieces on two IDs behind one another, beside one-piece reads on four other
    IDs, with R ready in 30% of cycles, so pieces of one burst wait for tags that younger bursts
    could take."""
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    req = env.req["a"]
    req.backpressure(random.Random(rng.getrandbits(32)), ready_gap=0.7)
    for index in range(48):
        if index % 3 == 0:
            req.read(env.remote("a", 0x1000 * (index % 16)), length=31, arid=index % 2)
        else:
            req.read(env.remote("a", 0x2000 * (index % 8) + 0x100 * (index % 5)), length=1, arid=2 + index % 4)
    await env.drain(limit=60000)
    await env.finish()


# TIMEOUT OF ONE PIECE

@cocotb.test()
async def write_piece_timeout(dut):
    """A three-row write whose middle row the memory holds 3,000 cycles, with TAG_TIMEOUT 1,000.
    The burst gets one B with SLVERR within the timeout window of its last piece, the late
    responses are counted and dropped, and no tag stays quarantined."""
    env = await setup(dut, exclusive=True)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    timeout = 1000
    await env.csr_write("a", R_TAG_TIMEOUT, timeout)
    base = 0x76000
    env.mem["b"].writes = SlowWrites({(base >> 8) + 1: 3000})
    env.fuzzy["a"] = True
    env.req["a"].write(env.remote("a", base), [(rng.getrandbits(1024), ALL_LANES) for _ in range(6)], awid=3)
    await env.cycles(40)
    env.fuzzy["a"] = False
    txn = env.b_expect["a"][3][0]
    # reads pass the held write, as the memory queues only its writes in order
    env.req["a"].read(env.remote("a", base + 0x1000), length=1, arid=4)
    while not txn.done:
        await env.cycles(8)
    waited = txn.b_cycle - txn.wcycles[-1]
    if txn.status != ST_SLVERR or not timeout + 1 <= waited <= timeout + env.tags + 5 + 8:
        env.error(f"a: held write completed with {txn.status} {waited} cycles after its last W beat, expected "
                  f"SLVERR within {timeout + 1}..{timeout + env.tags + 5} and a few cycles to B")
    for _ in range(500):
        if env.mem["b"].b_out is None and not env.mem["b"].writes:
            break
        await env.cycles(8)
    await env.cycles(100)
    timeouts = await expect_counter(env, "a", "TIMEOUT", 1, 2)
    await expect_counter(env, "a", "LATE_RSP", timeouts)
    if (await env.csr_read("a", R_STATUS)) >> 16 & 0x3FF:
        env.error("a: tags still quarantined after their late responses")
    await expect_status(env, "a", uncor=0)
    env.unknown_rows["b"].update((base >> 8) + index for index in range(3))
    env.resync_unknown()
    await env.csr_write("a", R_TAG_TIMEOUT, 0x100000)
    await traffic_both(env, 20)
    await env.finish()


# TAGS AFTER A LINK RESET

class TagLog:
    """Tags of the requests one side sends, with the cycle their flit starts."""

    def __init__(self, env, side):
        self.side = side
        self.sent = []
        env.link.tx_listeners.append(self._listen)

    def _listen(self, record):
        if record.side == self.side:
            for message in record.messages:
                if message.op in codec.REQUESTS:
                    self.sent.append((record.cycle, message["tag"], message["addr"] >> 8))

    def tags_of(self, rows):
        return {tag for _, tag, row in self.sent if row in rows}


@cocotb.test()
async def reset_quarantine_tags(dut):
    """Twelve tags outstanding and one quarantined by a timeout at a link reset, RESET_QUAR 16. With
    every other tag held after the link is back, no new request takes one of those thirteen within
    RESET_QUAR x 256 cycles of the link reset, and all of them are in use again after it."""
    env = await setup(dut, scripted=("b",))
    await env.bring_up()
    quarantine = 16
    await env.csr_write("a", R_RESET_QUAR, quarantine)
    tags = TagLog(env, "a")
    read_if = env.slave["b"].read_if

    # one tag quarantined by a timeout
    timed_out = 0x6A000 >> 8
    read_if.hold_rows.add(timed_out)
    await env.csr_write("a", R_TAG_TIMEOUT, 2000)
    env.fuzzy["a"] = True
    env.req["a"].read(env.remote("a", timed_out << 8), length=1, arid=0)
    await env.drain(limit=5000)
    await env.csr_write("a", R_TAG_TIMEOUT, 0x100000)

    # twelve outstanding at the link reset
    held = [timed_out + 1 + index for index in range(12)]
    read_if.hold_rows.update(held)
    for index, row in enumerate(held):
        env.req["a"].read(env.remote("a", row << 8), length=1, arid=index % 4)
    while len(read_if.parked) < 13:
        await env.cycles(8)
    out = tags.tags_of(set(held) | {timed_out})
    if len(out) != 13:
        env.error(f"a: {len(out)} distinct tags for the thirteen held reads")
    marks = before_fault(env)
    env.link.link_up["a"] = 0
    while len(env.link_resets["a"]) <= marks["a"]:
        await env.cycles(1)
    reset_cycle = env.link_resets["a"][-1]
    await env.cycles(50)
    env.link.link_up["a"] = 1
    await back_up(env, marks)
    for row in held + [timed_out]:
        read_if.release(row)
    await env.cycles(200)
    await expect_counter(env, "b", "RSP_DROP", 13)
    start = len(tags.sent)

    # every other tag held, then more
    fresh = [(0x6C000 >> 8) + index for index in range(env.tags)]
    read_if.hold_rows.update(fresh)
    for index, row in enumerate(fresh):
        env.req["a"].read(env.remote("a", row << 8), length=1, arid=4 + index % 4)
    end = reset_cycle + quarantine * 256
    while env.now("a") < end - 40:
        await env.cycles(16)
    taken = len(read_if.parked)
    if taken > env.tags - len(out):
        env.error(f"a: {taken} reads taken before the reset quarantine ended, {env.tags - len(out)} tags free")
    for _ in range(300):
        if len(read_if.parked) == env.tags:
            break
        await env.cycles(8)
    env.log.info(f"a: link reset at cycle {reset_cycle}, {taken} reads taken by cycle {end - 40}, "
                 f"{len(read_if.parked)} by cycle {env.now('a')}")
    if len(read_if.parked) != env.tags:
        env.error(f"a: {len(read_if.parked)} of {env.tags} reads taken 2400 cycles after the reset quarantine")
    for cycle, tag, row in tags.sent[start:]:
        if tag in out and cycle - LAT_WRITE < end - 4:
            env.error(f"a: tag {tag:#x} reused for row {row:#x} at cycle {cycle}, within the reset quarantine "
                      f"that ends at cycle {end}")
    reused = {tag for _, tag, _ in tags.sent[start:]} & out
    if len(reused) != len(out):
        env.error(f"a: only {len(reused)} of the {len(out)} quarantined tags used again")
    for row in fresh:
        read_if.release(row)
    await env.drain()
    await traffic_both(env, 20)
    await env.finish()


# WINDOW CHANGES UNDER TRAFFIC

def any_status(env):
    """Requests in flight across a table change may see either table, so their status is free and
    the data of their reads and the rows of their writes are not checked."""
    strict = env._allowed

    def allowed(txn, status, expected):
        return strict(txn, status, expected) or (txn.fuzzy and status in (ST_OKAY, ST_SLVERR, ST_DECERR))
    env._allowed = allowed


async def loosen(env, side, stop):
    while not stop():
        for queue in env.r_expect[side].values():
            for txn in queue:
                if txn.fuzzy and txn.kind == "read" and txn.expect is not None:
                    txn.expect.beats = [(None, lanes, status) for _, lanes, status in txn.expect.beats]
        for queue in env.b_expect[side].values():
            for txn in queue:
                if txn.fuzzy and txn.expect is not None:
                    for piece in txn.expect.pieces:
                        env.unknown_rows[PEER[side]].add(piece.row)
        await env.cycles(2, side)


@cocotb.test()
async def window_change_traffic(dut):
    """B's window 0 loses its permissions, gets them back, shrinks and grows while A reads and
    writes it. Requests taken at s_axi 150 cycles or more after a change must see it, and those
    completed before a change must not."""
    env = await setup(dut)
    await env.bring_up()
    # The issue-order bookkeeping decides from the model's table at arrival, which lags the
    # APB write, so m_axi issue order and latency are not checked here.
    env._arrived = lambda side, cycle, message: None
    any_status(env)
    rng = random.Random(env.rng.getrandbits(32))
    base, limit = MAP["rw"]
    traffic = Traffic(env, "a", random.Random(rng.getrandbits(32)), regions=[("rw", 1)], fixed=0,
                      exclusive=0, coherent=0)
    task = cocotb.start_soon(traffic.run(100000))
    phases = [
        Window(base, limit, r=False, w=False, a=False),
        Window(base, limit),
        Window(base, base + 0x7FFF),
        Window(base, limit, w=False),
        Window(base, limit),
    ]
    for window in phases:
        await env.cycles(400)
        env.mark_outstanding_fuzzy("a")
        changing = [True]
        watcher = cocotb.start_soon(loosen(env, "a", lambda: not changing[0]))
        await env.set_window("b", 0, window)
        env.log.info(f"b: window 0 set to {window} by cycle {env.now('b')}")
        await env.cycles(150)
        env.fuzzy["a"] = False
        crossing = [txn for queues in (env.b_expect["a"], env.r_expect["a"]) for queue in queues.values()
                    for txn in queue if txn.fuzzy]
        while not all(txn.done for txn in crossing):
            await env.cycles(8)
        changing[0] = False
        await watcher
        env.resync_unknown()
    await env.cycles(400)
    task.cancel()
    await env.drain()
    kept = [txn for txn in env.completed["a"] if not txn.fuzzy]
    refused = sum(1 for txn in kept if txn.status != ST_OKAY)
    env.log.info(f"a: {len(kept)} requests checked strictly, {refused} of them refused")
    if refused < 40 or len(kept) - refused < 100:
        env.error(f"a: only {refused} refused and {len(kept) - refused} accepted requests checked strictly")
    await env.finish()
