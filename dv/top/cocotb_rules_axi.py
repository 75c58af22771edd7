import random
from collections import deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import gsl_codec as codec
import gsl_env
from cocotb_errors import ERRU_UNEXP_CPL, back_up, before_fault, expect_counter
from cocotb_top import AtomicIds
from cocotb_rules_xact import (
    ALL_LANES, ROW_STROBES, FormLog, MasterLog, StatusRam, atomic_beat, fill, full_row, read_piece_status, setup,
    short_ok, write_row_strobes,
)
from gsl_atomicmodel import ATOP_COMPARE, ATOP_LOAD, ATOP_STORE, ATOP_SWAP
from gsl_axiram import EXOKAY, OKAY, SLVERR, ExclusiveRam
from gsl_env import CTRL_LINK_EN, CTRL_LINK_RESET, CTRL_ROOT, R_CNT, R_CTRL, R_ERR_UNCOR_STATUS, R_RESET_QUAR, Window
from gsl_model import BURST_FIXED, BURST_INCR, BURST_WRAP, LINK_DOWN, ST_DECERR, ST_OKAY, ST_SLVERR, split_pieces
from gsl_traffic import Traffic

PAGE = 0x1000
DECERR = 3
EDGE_LOW = 1 << 39
EDGE_TOP = 1 << 54

# outputs whose valid must stay high, with its payload, until the handshake
CHANNELS = {
    "s_axi_b": ("bvalid", "bready", ("bid", "bresp")),
    "s_axi_r": ("rvalid", "rready", ("rid", "rdata", "rresp", "rlast")),
    "m_axi_aw": ("awvalid", "awready", ("awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache",
                                        "awprot", "awuser")),
    "m_axi_w": ("wvalid", "wready", ("wdata", "wstrb", "wlast")),
    "m_axi_ar": ("arvalid", "arready", ("arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache",
                                        "arprot", "aruser")),
}


# REQUEST HELPERS

def send_write(env, side, raddr, beats, awid, size=7, burst=BURST_INCR, length=None, lock=0, cache=0, prot=0,
               atop=0, info=None):
    """A write with every AW field chosen; beats are (data, strobe)."""
    req = env.req[side]
    aw = req.aw._transaction_obj()
    aw.awid = awid
    aw.awaddr = env.remote(side, raddr)
    aw.awlen = len(beats) - 1 if length is None else length
    aw.awsize = size
    aw.awburst = burst
    aw.awlock = lock
    aw.awcache = cache
    aw.awprot = prot
    aw.awuser = 0
    aw.awatop = atop
    req.infos["write"].append(info)
    req.aw.send_nowait(aw)
    for index, (data, strobe) in enumerate(beats):
        w = req.w._transaction_obj()
        w.wdata = data
        w.wstrb = strobe
        w.wlast = int(index == len(beats) - 1)
        req.w.send_nowait(w)


def send_read(env, side, raddr, length, arid, size=7, burst=BURST_INCR, lock=0, cache=0, prot=0):
    req = env.req[side]
    ar = req.ar._transaction_obj()
    ar.arid = arid
    ar.araddr = env.remote(side, raddr)
    ar.arlen = length
    ar.arsize = size
    ar.arburst = burst
    ar.arlock = lock
    ar.arcache = cache
    ar.arprot = prot
    ar.aruser = 0
    req.infos["read"].append(None)
    req.ar.send_nowait(ar)


def random_beats(rng, count, strobe=ALL_LANES):
    return [(rng.getrandbits(1024), strobe) for _ in range(count)]


def zero_error_data(env):
    """An R beat with an error status carries zero data on every lane, not only on the lanes of its
    address."""
    plain = env._r_seen

    def r_seen(side, cycle, rid, rdata, rresp, rlast):
        env.checks["error_beats"] += int(rresp != ST_OKAY)
        if rresp != ST_OKAY and rdata:
            env.error(f"{side}: R beat of ID {rid:#x} with RRESP {rresp} at cycle {cycle} carries nonzero data")
        plain(side, cycle, rid, rdata, rresp, rlast)
    env._r_seen = r_seen


async def setup_axi(dut, **kwargs):
    env = await setup(dut, **kwargs)
    zero_error_data(env)
    return env


# WIRE LOG

class WireLog:
    """Request messages one side sends, in the order of the wire: (op, row, strobe)."""

    def __init__(self, env, side):
        self.side = side
        self.messages = []
        env.link.tx_listeners.append(self._listen)

    def _listen(self, record):
        if record.side != self.side or record.flit.replayed:
            return
        for message in record.messages:
            if message.op in codec.REQUESTS:
                self.messages.append((message.op, message["addr"] >> 8, message.get("strobe")))

    def rows_in(self, low, high, ops):
        return [row for op, row, _ in self.messages if op in ops and low <= row < high]


# HANDSHAKE RULES

class Handshakes:
    """AXI handshake rules on the outputs of both sides, and the s_axi AR rules of the specification
    (Requester, Timing): no AR taken in the cycle ARVALID rises, and none in two consecutive cycles."""

    def __init__(self, env, sides=("a", "b")):
        self.env = env
        self.stalled = {(side, name): 0 for side in sides for name in CHANNELS}
        self.longest = dict(self.stalled)
        self.ar_taken = {side: 0 for side in sides}
        self.tasks = [cocotb.start_soon(self._run(side)) for side in sides]

    async def _run(self, side):
        env = self.env
        port = env.ports[side]
        sig = port.sig
        handles = {}
        for name, (valid, ready, payload) in CHANNELS.items():
            prefix = name.split("_", 2)[0] + "_axi_"
            handles[name] = (sig(prefix + valid), sig(prefix + ready), [sig(prefix + field) for field in payload])
        held = {name: None for name in handles}
        run = {name: 0 for name in handles}
        ar_valid = sig("s_axi_arvalid")
        ar_ready = sig("s_axi_arready")
        ar_before = 0
        ar_last = None
        while True:
            await RisingEdge(port.clk)
            await ReadOnly()
            cycle = env.now(side)
            if port.reset_cycles:
                held = {name: None for name in handles}
                ar_before = 0
                continue
            for name, (valid, ready, payload) in handles.items():
                up = int(valid.value)
                taken = up and int(ready.value)
                previous = held[name]
                now = None
                if previous is not None:
                    if not up:
                        env.error(f"{side}: {name} valid dropped at cycle {cycle} before its handshake")
                    else:
                        now = tuple(int(handle.value) for handle in payload)
                        if now != previous:
                            fields = [field for field, a, b in zip(CHANNELS[name][2], previous, now) if a != b]
                            env.error(f"{side}: {name} {', '.join(fields)} changed at cycle {cycle} while valid "
                                      f"waited for ready")
                if up and not taken:
                    held[name] = now if now is not None else tuple(int(handle.value) for handle in payload)
                    self.stalled[(side, name)] += 1
                    run[name] += 1
                    self.longest[(side, name)] = max(self.longest[(side, name)], run[name])
                else:
                    held[name] = None
                    run[name] = 0
            up = int(ar_valid.value)
            if up and int(ar_ready.value):
                self.ar_taken[side] += 1
                if not ar_before:
                    env.error(f"{side}: s_axi AR taken at cycle {cycle}, the cycle ARVALID rose")
                if ar_last == cycle - 1:
                    env.error(f"{side}: s_axi AR taken at cycles {ar_last} and {cycle}")
                ar_last = cycle
            ar_before = up

    def summary(self):
        return {f"{side}.{name}": (count, self.longest[(side, name)])
                for (side, name), count in self.stalled.items() if count}


# M_AXI OBSERVERS AND MEMORY

class ResponseOrder:
    """Order of responses on one side's m_axi against the order of their requests."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.ar_open = []               # ids of AR bursts with no R beat yet, in order
        self.aw_open = []               # ids of AWs with no B yet, in order
        self.open_r = {}                # id -> R bursts begun and not ended
        self.r_reordered = 0
        self.b_reordered = 0
        self.interleaved = 0
        self.r_beats = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        port = self.env.ports[self.side]
        sig = port.sig
        names = ("arvalid", "arready", "arid", "rvalid", "rready", "rid", "rlast",
                 "awvalid", "awready", "awid", "bvalid", "bready", "bid")
        handles = {name: sig("m_axi_" + name) for name in names}
        previous_rid = None
        while True:
            await RisingEdge(port.clk)
            await ReadOnly()
            value = {name: int(handle.value) for name, handle in handles.items()}
            if value["arvalid"] and value["arready"]:
                self.ar_open.append(value["arid"])
            if value["awvalid"] and value["awready"]:
                self.aw_open.append(value["awid"])
            if value["rvalid"] and value["rready"]:
                rid = value["rid"]
                self.r_beats += 1
                if not self.open_r.get(rid):
                    if rid in self.ar_open:
                        index = self.ar_open.index(rid)
                        self.r_reordered += int(index > 0)
                        del self.ar_open[index]
                    self.open_r[rid] = 1
                if previous_rid is not None and previous_rid != rid and self.open_r.get(previous_rid):
                    self.interleaved += 1
                if value["rlast"]:
                    self.open_r[rid] = 0
                previous_rid = rid
            if value["bvalid"] and value["bready"]:
                bid = value["bid"]
                if bid in self.aw_open:
                    index = self.aw_open.index(bid)
                    self.b_reordered += int(index > 0)
                    del self.aw_open[index]


HOLD = [float("inf")]


class PickQueue(deque):
    """Read or write queue of the memory that can serve its entries out of order across IDs. The
    memory takes entry 0 when it is due, so that lookup picks the entry and moves it to the front.
    Entries of one ID keep their order, as AXI requires."""

    def __init__(self, ram, read):
        super().__init__()
        self.ram = ram
        self.read = read
        self.mode = "fifo"              # fifo, reverse, interleave, hold
        self.batch = 8
        self.patience = 200
        self.last_id = None
        self.picked = (None, None)

    def __getitem__(self, index):
        if index != 0 or self.mode == "fifo" or not len(self):
            return super().__getitem__(index)
        if self.mode == "hold":
            return HOLD
        cycle = self.ram.cycle
        entries = list(deque.__iter__(self))
        # the memory looks at entry 0 twice in a cycle, so the pick holds for the cycle
        if self.picked[0] == cycle and any(entry is self.picked[1] for entry in entries):
            return self._front(entries, self.picked[1])
        due = [entry for entry in entries if entry[0] <= cycle]
        if not due:
            return HOLD
        if self.read:
            started = [entry for entry in entries if entry[6]]
            if started and self.mode != "interleave":
                return self._front(entries, started[0])
        if len(due) < self.batch and cycle - min(entry[0] for entry in due) < self.patience and \
                not (self.read and any(entry[6] for entry in entries)):
            return HOLD
        heads = []
        seen = set()
        for entry in entries:
            if entry[1] not in seen:
                seen.add(entry[1])
                if entry[0] <= cycle:
                    heads.append(entry)
        heads.reverse()
        chosen = heads[0]
        if self.mode == "interleave":
            others = [entry for entry in heads if entry[1] != self.last_id]
            chosen = others[0] if others else heads[0]
            self.last_id = chosen[1]
        self.picked = (cycle, chosen)
        return self._front(entries, chosen)

    def _front(self, entries, chosen):
        index = next(i for i, entry in enumerate(entries) if entry is chosen)
        if index:
            del self[index]
            self.appendleft(chosen)
        return chosen


class ReorderRam(StatusRam):
    """Memory with an exclusive monitor, chosen error statuses and out-of-order responses."""

    read_status = {}
    write_status = {}

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.reads = PickQueue(self, read=True)
        self.writes = PickQueue(self, read=False)


async def setup_reorder(dut, **kwargs):
    gsl_env.ExclusiveRam = ReorderRam
    try:
        env = await setup_axi(dut, exclusive=True, **kwargs)
    finally:
        gsl_env.ExclusiveRam = ExclusiveRam
    return env


def memory_statuses(env, read_rows, write_rows):
    """Expected completion statuses of the rows the memory answers with errors."""
    env.mem["b"].read_status = read_rows
    env.mem["b"].write_status = write_rows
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


def check_plain_beats(env, master):
    """A plain write on m_axi has two W beats with WLAST on the second, and no plain access is locked."""
    for cycle, axid, addr, length, size, lock, beats in master.aw:
        if axid >> 10:
            continue
        lasts = [last for _, _, last in beats]
        if lasts != [0, 1] or lock:
            env.error(f"{master.side}: m_axi write {addr:#x} at cycle {cycle}: WLAST {lasts}, lock {lock}")
    for cycle, axid, addr, length, size, lock in master.ar:
        if not axid >> 10 and lock:
            env.error(f"{master.side}: m_axi read {addr:#x} at cycle {cycle} is locked")


# BURST SHAPES

def page_end_shapes(base):
    """INCR bursts at every size, each in its own page: the longest burst ending on the last byte of
    the page, an unaligned start ending there, one beat ending there, and two beats across the row
    boundary in the middle of the page. (remote address, AxLEN, AxSIZE)"""
    shapes = []
    page = base
    for size in range(8):
        nbytes = 1 << size
        beats = min(256, PAGE >> size)
        shapes.append((page + PAGE - beats * nbytes, beats - 1, size))
        page += PAGE
        if size:
            count = min(8, beats)
            shapes.append((page + PAGE - count * nbytes + nbytes // 2 + 1 - (size == 1), count - 1, size))
            page += PAGE
        shapes.append((page + PAGE - nbytes + nbytes // 2, 0, size))
        page += PAGE
        shapes.append((page + 0x800 - nbytes + (1 if size else 0), 1, size))
        page += PAGE
    return shapes


@cocotb.test()
async def incr_edges(dut):
    """INCR bursts of every AxSIZE at the edges of a 4 KB page and of a row, and 4 KB bursts that end
    at address bit 39 and at the top of the 54-bit space. Each piece is sent once in its own form,
    nothing is sent for rows outside the burst, and the data reads back."""
    env = await setup_axi(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    wire = WireLog(env, "a")
    base = 0x40000
    shapes = page_end_shapes(base)
    await env.set_window("b", 8, Window(EDGE_LOW - 0x1000, EDGE_LOW + 0xFFF))
    await env.set_window("b", 9, Window(EDGE_TOP - 0x1000, EDGE_TOP - 1))
    shapes += [(EDGE_LOW - PAGE, 31, 7), (EDGE_TOP - PAGE, 31, 7), (EDGE_LOW, 255, 4)]
    fill(env, "b", base, len(shapes) * PAGE, rng)
    fill(env, "b", EDGE_LOW - PAGE, 2 * PAGE, rng)
    fill(env, "b", EDGE_TOP - PAGE, PAGE, rng)

    expected = {}
    for index, (raddr, length, size) in enumerate(shapes):
        strobe = ALL_LANES if index % 3 else None
        beats = [(rng.getrandbits(1024), rng.getrandbits(128) if strobe is None else strobe)
                 for _ in range(length + 1)]
        send_write(env, "a", raddr, beats, awid=index % 6, size=size)
        for row, row_strobe in write_row_strobes(raddr, length, size, BURST_INCR, beats):
            form = codec.OP_WR_S if row_strobe == ROW_STROBES and short_ok(row) else codec.OP_WR_L
            expected.setdefault(row, []).append((form, row_strobe))
    await env.drain(limit=40000)

    reads = {}
    for index, (raddr, length, size) in enumerate(shapes):
        send_read(env, "a", raddr, length, arid=index % 6, size=size)
        send_read(env, "a", raddr & ~(PAGE - 1), 31, arid=6 + index % 2)
        for piece in split_pieces(raddr, length, size, BURST_INCR, read=True):
            reads.setdefault(piece.row, []).append(codec.OP_RD_S if short_ok(piece.row) else codec.OP_RD_L)
        for row in range((raddr & ~(PAGE - 1)) >> 8, ((raddr & ~(PAGE - 1)) >> 8) + 16):
            reads.setdefault(row, []).append(codec.OP_RD_S if short_ok(row) else codec.OP_RD_L)
    await env.drain(limit=60000)

    sent = {}
    for op, row, strobe in wire.messages:
        sent.setdefault(row, []).append((op, strobe))
    for row in sorted(set(expected) | {r for r, items in sent.items() if any(op in codec.WRITES for op, _ in items)}):
        got = [(op, strobe) for op, strobe in sent.get(row, []) if op in codec.WRITES]
        if got != expected.get(row, []):
            env.error(f"a: writes to row {row:#x} went as {[(codec.OP_NAMES[op], hex(s)) for op, s in got]}, "
                      f"expected {[(codec.OP_NAMES[op], hex(s)) for op, s in expected.get(row, [])]}")
        env.checks["write_rows"] += 1
    for row in sorted(set(reads) | {r for r, items in sent.items() if any(op in codec.READS for op, _ in items)}):
        got = [op for op, _ in sent.get(row, []) if op in codec.READS]
        if got != reads.get(row, []):
            env.error(f"a: reads of row {row:#x} went as {[codec.OP_NAMES[op] for op in got]}, expected "
                      f"{[codec.OP_NAMES[op] for op in reads.get(row, [])]}")
    if any(txn.status != ST_OKAY for txn in env.completed["a"]):
        env.error("a: a burst at a page edge did not complete OKAY")
    await env.finish()


def wrap_shapes(base):
    """WRAP bursts of every legal length at every size, the wrap block at the top of its own page,
    each from two first beats half a block apart."""
    shapes = []
    page = base
    for size in range(8):
        for beats in (2, 4, 8, 16):
            total = beats << size
            first = (3 * size + beats - 1) % beats
            for start in (first, (first + beats // 2) % beats):
                shapes.append((page + PAGE - total + start * (1 << size), beats - 1, size))
                page += PAGE

    # blocks of several rows entered in the middle of a row, which the wrap comes back to
    for size, beats, start in ((7, 16, 15), (7, 16, 1), (6, 16, 3), (5, 16, 9), (7, 8, 5), (6, 8, 1)):
        total = beats << size
        shapes.append((page + PAGE - total + start * (1 << size), beats - 1, size))
        page += PAGE
    return shapes


@cocotb.test()
async def wrap_edges(dut):
    """WRAP bursts of 2, 4, 8 and 16 beats at every AxSIZE, written and read back. Pieces go in wrap
    order, and a read splits at a wrap point inside a row. WRAP bursts of other lengths complete
    locally with SLVERR and their full beat count, and send nothing."""
    env = await setup_axi(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    wire = WireLog(env, "a")
    base = 0x60000
    shapes = wrap_shapes(base)
    fill(env, "b", base, len(shapes) * PAGE, rng)
    for index, (raddr, length, size) in enumerate(shapes):
        strobe = None if index % 4 == 1 else ALL_LANES
        beats = [(rng.getrandbits(1024), rng.getrandbits(128) if strobe is None else strobe)
                 for _ in range(length + 1)]
        send_write(env, "a", raddr, beats, awid=index % 5, size=size, burst=BURST_WRAP)
    await env.drain(limit=20000)
    for index, (raddr, length, size) in enumerate(shapes):
        send_read(env, "a", raddr, length, arid=index % 5, size=size, burst=BURST_WRAP)
    await env.drain(limit=20000)
    for index, (raddr, length, size) in enumerate(shapes):
        low = (raddr & ~(PAGE - 1)) >> 8
        for ops, read in ((codec.WRITES, False), (codec.READS, True)):
            got = wire.rows_in(low, low + 16, ops)
            want = [piece.row for piece in split_pieces(raddr, length, size, BURST_WRAP, read=read)]
            if got != want:
                env.error(f"a: WRAP {'read' if read else 'write'} {raddr:#x} len {length} size {size}: pieces to "
                          f"rows {[hex(r) for r in got]}, expected {[hex(r) for r in want]}")
            env.checks["wrap_pieces"] += 1

    # lengths AXI does not allow for WRAP
    refused = 0xE0000
    bad = [(0, 7), (2, 7), (4, 5), (5, 0), (6, 3), (8, 2), (14, 6), (16, 4), (30, 1), (31, 7), (255, 0),
           (255, 4)]
    for index, (length, size) in enumerate(bad):
        raddr = refused + index * PAGE
        send_write(env, "a", raddr, random_beats(rng, length + 1), awid=index % 3, size=size, burst=BURST_WRAP)
        send_read(env, "a", raddr, length, arid=index % 3, size=size, burst=BURST_WRAP)
    await env.drain(limit=20000)
    stray = wire.rows_in(refused >> 8, (refused >> 8) + 16 * len(bad), codec.REQUESTS)
    if stray:
        env.error(f"a: WRAP bursts of an illegal length sent requests to rows {[hex(r) for r in stray]}")
    tail = env.completed["a"][-2 * len(bad):]
    if [txn.status for txn in tail] != [ST_SLVERR] * len(tail):
        env.error("a: a WRAP burst of an illegal length did not complete with SLVERR")
    await expect_counter(env, "b", "REFUSED", 0)
    await env.finish()


@cocotb.test()
async def local_edges(dut):
    """Requests completed at the requester at the largest AxLEN: FIXED and reserved bursts of one and
    of 256 beats, and atomics with AWLEN up to 255 or an AWSIZE their kind does not allow, which
    return AWLEN+1 R beats, or half that for AtomicCompare. Every W beat is taken, nothing is sent,
    and the bursts behind them on the same IDs complete with their own data."""
    env = await setup_axi(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    wire = WireLog(env, "a")
    base = 0x90000
    cases = [
        (BURST_FIXED, 0, 7), (BURST_FIXED, 255, 7), (BURST_FIXED, 15, 2), (3, 0, 7), (3, 255, 0), (3, 1, 7),
    ]
    for index, (burst, length, size) in enumerate(cases):
        raddr = base + index * PAGE
        send_write(env, "a", raddr, random_beats(rng, length + 1), awid=index % 2, size=size, burst=burst)
        send_read(env, "a", raddr, length, arid=index % 2, size=size, burst=burst)
    atomics = [
        (ATOP_LOAD | 3, 3, 255), (ATOP_COMPARE, 4, 255), (ATOP_COMPARE, 4, 1), (ATOP_SWAP, 2, 254),
        (ATOP_STORE | 5, 3, 255), (0b111111, 3, 3), (0b110100, 2, 0), (ATOP_LOAD | 8, 3, 1),
        (ATOP_LOAD | 6, 0, 0), (ATOP_STORE | 1, 7, 0), (ATOP_SWAP, 4, 0), (ATOP_COMPARE, 5, 0), (ATOP_COMPARE, 1, 0),
    ]
    for index, (atop, size, length) in enumerate(atomics):
        raddr = base + 0x10000 + index * PAGE
        beats = [atomic_beat(raddr, size, rng.getrandbits(8 << size), rng) for _ in range(length + 1)]
        send_write(env, "a", raddr, beats, awid=0x10 + index, size=size, atop=atop)
    send_write(env, "a", base + 0x20000, random_beats(rng, 1), awid=0x20, size=7, burst=BURST_FIXED,
               atop=ATOP_LOAD)
    await env.drain(limit=20000)
    locals_done = len(env.completed["a"])
    if any(txn.status != ST_SLVERR for txn in env.completed["a"]):
        env.error("a: a locally completed request did not end with SLVERR")
    if wire.messages:
        env.error(f"a: {len(wire.messages)} requests sent for bursts that complete locally")

    # the same IDs go on with remote bursts
    for axid in range(4):
        raddr = base + 0x30000 + axid * 0x100
        send_write(env, "a", raddr, full_row(rng), awid=axid)
    await env.drain(limit=20000)
    for axid in range(4):
        raddr = base + 0x30000 + axid * 0x100
        send_read(env, "a", raddr, 1, arid=axid)
        send_read(env, "a", raddr + 0x13, 4, arid=axid, size=3)
    await env.drain(limit=20000)
    if len(env.completed["a"]) != locals_done + 12 or \
            any(txn.status != ST_OKAY for txn in env.completed["a"][locals_done:]):
        env.error("a: the remote bursts behind the local completions did not all complete OKAY")
    await expect_counter(env, "b", "REFUSED", 0)
    await env.finish()


# ATTRIBUTES

@cocotb.test()
async def attributes_ignored(dut):
    """Every AxCACHE and AxPROT value on AW and AR, and AxLOCK on narrow, unaligned, wrapping and
    multi-row bursts and on atomics. The requests go as they would without them, every burst is
    answered OKAY and never EXOKAY, and m_axi carries AxCACHE 0011, AxPROT 000 and no lock."""
    env = await setup_axi(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    forms = FormLog(env, "a")
    master = MasterLog(env, "b")
    base = 0xA0000
    for index in range(32):
        raddr = base + index * 0x100
        send_write(env, "a", raddr, full_row(rng), awid=index % 8, cache=index % 16, prot=index // 2 % 8,
                   lock=int(index % 5 == 0))
    await env.drain()
    for index in range(32):
        raddr = base + index * 0x100
        send_read(env, "a", raddr, 1, arid=index % 8, cache=(index + 5) % 16, prot=index * 3 % 8,
                  lock=int(index % 4 == 0))
    await env.drain()
    for row in range(base >> 8, (base >> 8) + 32):
        sent = [message.name for message in forms.rows.get(row, [])]
        if sent != ["WR_S", "RD_S"]:
            env.error(f"a: row {row:#x} went as {sent}, expected WR_S then RD_S")

    # exclusive narrow, unaligned, wrapping and multi-row bursts
    shapes = [(0x2013, 0, 2, BURST_INCR), (0x2140, 7, 4, BURST_WRAP), (0x23F0, 5, 3, BURST_INCR),
              (0x2480, 4, 7, BURST_INCR), (0x2A07, 9, 6, BURST_INCR), (0x2C60, 15, 3, BURST_WRAP)]
    for index, (offset, length, size, burst) in enumerate(shapes):
        send_write(env, "a", base + offset, random_beats(rng, length + 1), awid=8 + index, size=size,
                   burst=burst, lock=1, cache=rng.randrange(16), prot=rng.randrange(8))
    await env.drain()
    for index, (offset, length, size, burst) in enumerate(shapes):
        send_read(env, "a", base + offset, length, arid=8 + index, size=size, burst=burst, lock=1,
                  cache=rng.randrange(16), prot=rng.randrange(8))
    for index, (atop, size) in enumerate(((ATOP_LOAD, 3), (ATOP_SWAP, 2), (ATOP_STORE | 4, 3),
                                          (ATOP_COMPARE, 4))):
        raddr = base + 0x3000 + index * 0x40 + 8
        operand = rng.getrandbits(8 << size)
        if atop == ATOP_COMPARE:
            raddr &= ~0xF
        send_write(env, "a", raddr, [atomic_beat(raddr, size, operand, rng)], awid=0x20 + index, size=size,
                   atop=atop, lock=index % 2, cache=rng.randrange(16), prot=rng.randrange(8))
        await env.drain()
    await env.drain()
    if any(txn.status != ST_OKAY for txn in env.completed["a"]):
        env.error(f"a: bursts completed with {sorted({txn.status for txn in env.completed['a']})}, "
                  f"expected OKAY only")
    check_plain_beats(env, master)
    await env.finish()


# S_AXI HANDSHAKES

async def ready_stretches(env, side, stop, low=400, high=120):
    """B and R ready low for long stretches, then high for a short one."""
    req = env.req[side]
    while not stop():
        req.b.pause = True
        req.r.pause = True
        await env.cycles(low, side)
        req.b.pause = False
        req.r.pause = False
        await env.cycles(high, side)


@cocotb.test()
async def handshakes_held(dut):
    """B and R not ready on s_axi for 400 cycles at a time, with m_axi ready and responses in 70% of
    cycles, under mixed traffic, atomics and back-to-back single-beat reads both ways. Every valid
    on s_axi and m_axi stays high with its payload until taken, and s_axi takes no AR in the cycle
    ARVALID rises nor in two consecutive cycles."""
    env = await setup_axi(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    watch = Handshakes(env)
    for side in ("a", "b"):
        env.memory_backpressure(side, random.Random(rng.getrandbits(32)), 0.3)
    done = []
    toggles = [cocotb.start_soon(ready_stretches(env, side, lambda: done)) for side in ("a", "b")]

    # back-to-back reads on one ID and on many
    for side in ("a", "b"):
        for index in range(24):
            send_read(env, side, 0x5000 + 0x100 * (index % 12), 0, arid=index % 3 if index < 12 else index,
                      size=7 if index % 2 else 3)
        send_read(env, side, 0x5000, 0, arid=3, burst=BURST_FIXED)
        send_read(env, side, 0x5100, 3, arid=3, size=5, burst=BURST_WRAP)
    await env.drain(limit=20000)

    tasks = []
    for side in ("a", "b"):
        traffic = Traffic(env, side, random.Random(rng.getrandbits(32)))
        tasks.append(cocotb.start_soon(traffic.run(60)))
    for index, (atop, size) in enumerate(((ATOP_LOAD | 1, 3), (ATOP_SWAP, 2), (ATOP_STORE, 3), (ATOP_LOAD, 2))):
        raddr = 0x21000 + index * 0x100 + 0x48
        send_write(env, "a", raddr, [atomic_beat(raddr, size, rng.getrandbits(8 << size), rng)], awid=0x30 + index,
                   size=size, atop=atop)
    for task in tasks:
        await task
    await env.drain(limit=40000)
    done.append(True)
    for task in toggles:
        await task
    env.log.info(f"stalled cycles and longest stall per channel: {watch.summary()}, ARs {watch.ar_taken}")
    for side in ("a", "b"):
        for name in ("s_axi_b", "s_axi_r"):
            if watch.longest[(side, name)] < 300:
                env.error(f"{side}: {name} never waited 300 cycles for ready")
    await env.finish()


# M_AXI BACKPRESSURE

async def remote_mix(env, rng, side, base, count):
    """Writes, reads and atomics from one side to its own rows of the peer."""
    for index in range(count):
        raddr = base + 0x100 * index
        kind = index % 6
        if kind == 0:
            send_write(env, side, raddr, full_row(rng), awid=index % 4)
        elif kind == 1:
            send_write(env, side, raddr + 0x30, random_beats(rng, 5, rng.getrandbits(128)), awid=index % 4, size=5)
        elif kind == 2:
            send_read(env, side, raddr, 1, arid=index % 4)
        elif kind == 3:
            send_read(env, side, raddr - 0x80, 2, arid=4 + index % 4)
        elif kind == 4:
            send_write(env, side, raddr + 0x10, [atomic_beat(raddr + 0x10, 3, rng.getrandbits(64), rng)],
                       awid=0x40 + index % 8, size=3, atop=ATOP_LOAD | index % 8)
        else:
            send_write(env, side, raddr - 0x100, random_beats(rng, 4), awid=index % 4)


@cocotb.test()
async def m_axi_held_low(dut):
    """B's m_axi held for 1,500 cycles at a time with AWREADY low, with WREADY low, with ARREADY
    low, with no B and with no R, then all five at once, released one at a time. Requests from A
    wait and then complete with their data, nothing times out, and every valid is held with its
    payload while it waits."""
    env = await setup_axi(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    watch = Handshakes(env)
    slave = env.slave["b"]
    channels = {"aw": slave.write_if.aw_channel, "w": slave.write_if.w_channel, "ar": slave.read_if.ar_channel,
                "b": slave.write_if.b_channel, "r": slave.read_if.r_channel}
    env.issue_exact["b"] = False
    stretch = 1500
    for phase, names in enumerate((["aw"], ["w"], ["ar"], ["b"], ["r"], list(channels))):
        stalled = {name: watch.stalled[("b", f"m_axi_{name}")] for name in ("aw", "w", "ar")}
        for name in names:
            channels[name].pause = True
        base = 0x10000 + phase * 0x2000
        await remote_mix(env, random.Random(rng.getrandbits(32)), "a", base, 24)
        traffic = Traffic(env, "b", random.Random(rng.getrandbits(32)), regions=[("rw", 1)])
        task = cocotb.start_soon(traffic.run(10))
        await env.cycles(stretch)
        if len(names) == 1 and names[0] in stalled:
            name = names[0]
            waited = watch.stalled[("b", f"m_axi_{name}")] - stalled[name]
            if waited < stretch - 200:
                env.error(f"b: m_axi {name.upper()}VALID waited only {waited} cycles while held")
        order = list(names)
        rng.shuffle(order)
        for name in order:
            channels[name].pause = False
            await env.cycles(300 if len(names) > 1 else 0)
        await task
        await env.drain(limit=30000)
        env.log.info(f"phase {phase} ({'+'.join(names)}) done at cycle {env.now()}")
    await expect_counter(env, "a", "TIMEOUT", 0)
    env.log.info(f"stalled cycles and longest stall per channel: {watch.summary()}")
    await env.finish()


# MEMORY RESPONSE ORDER

@cocotb.test()
async def reads_reordered(dut):
    """B's memory returns R bursts newest ID first in batches of eight, then interleaved beat by beat
    across IDs, with beats answered SLVERR, DECERR or EXOKAY and atomics among the reads. Each read
    completes at A with its own data and status in AR order per ID."""
    env = await setup_reorder(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    base = 0xB0000
    read_rows = {(base >> 8) + 3: (OKAY, SLVERR), (base >> 8) + 7: (DECERR, OKAY), (base >> 8) + 12: (EXOKAY, OKAY),
                 (base >> 8) + 18: (SLVERR, DECERR), (base >> 8) + 21: (OKAY, EXOKAY)}
    memory_statuses(env, read_rows, {})
    fill(env, "b", base, 0x4000, rng)
    order = ResponseOrder(env, "b")
    ram = env.mem["b"]
    for phase, mode in enumerate(("reverse", "interleave")):
        ram.reads.mode = mode
        send_read(env, "a", base, 31, arid=8)
        send_read(env, "a", base + 0x1000, 255, arid=9, size=4)
        send_read(env, "a", base + 0x1C80, 15, arid=10, burst=BURST_WRAP)
        for index in range(32):
            raddr = base + 0x100 * (index % 24)
            kind = index % 4
            if kind == 0:
                send_read(env, "a", raddr, 1, arid=index % 8)
            elif kind == 1:
                send_read(env, "a", raddr + 0x40, 5, arid=index % 8, size=6)
            elif kind == 2:
                send_read(env, "a", raddr + 0x08, 20, arid=index % 8, size=4)
            else:
                send_read(env, "a", raddr + 0x80, 7, arid=index % 8, size=4, burst=BURST_WRAP)
            if index % 8 == 5:
                target = base + 0x3000 + 0x100 * (index // 8 + 4 * phase) + 0x20
                send_write(env, "a", target, [atomic_beat(target, 3, rng.getrandbits(64), rng)],
                           awid=0x50 + index // 8, size=3, atop=ATOP_LOAD | 2)
        await env.drain(limit=30000)
        env.log.info(f"{mode}: R bursts out of AR order {order.r_reordered}, interleaved beats {order.interleaved}")
    if order.r_reordered < 20 or order.interleaved < 20:
        env.error(f"b: memory reordered {order.r_reordered} R bursts and interleaved {order.interleaved} beats, "
                  f"the case needs at least 20 of each")
    statuses = {txn.status for txn in env.completed["a"]}
    if not {ST_OKAY, ST_SLVERR, ST_DECERR} <= statuses:
        env.error(f"a: read statuses {statuses} lack one of OKAY, SLVERR, DECERR")

    # random traffic both ways with both memories reordering and interleaving
    for side in ("a", "b"):
        env.mem[side].reads.mode = "interleave"
        env.mem[side].reads.batch = 4
        env.mem[side].writes.mode = "reverse"
        env.mem[side].writes.batch = 4
    tasks = [cocotb.start_soon(Traffic(env, side, random.Random(rng.getrandbits(32))).run(50)) for side in ("a", "b")]
    for task in tasks:
        await task
    await env.drain(limit=30000)
    await env.finish()


@cocotb.test()
async def writes_reordered(dut):
    """B's memory returns B newest ID first in batches of six, so the writes of atomics (each with the
    ID of its hazard entry) and plain writes complete out of AW order, with writes answered SLVERR or
    DECERR. Every write and atomic completes at A with its status and result."""
    env = await setup_reorder(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    base = 0xC0000
    write_rows = {(base >> 8) + 2: ST_SLVERR, (base >> 8) + 9: DECERR, (base >> 8) + 0x41: ST_SLVERR,
                  (base >> 8) + 0x44: DECERR}
    memory_statuses(env, {}, write_rows)
    fill(env, "b", base, 0x8000, rng)
    order = ResponseOrder(env, "b")
    master = MasterLog(env, "b")
    ram = env.mem["b"]
    ram.writes.mode = "reverse"
    ram.writes.batch = 6
    ram.writes.patience = 150
    kinds = [(ATOP_LOAD | 0, 3), (ATOP_SWAP, 2), (ATOP_STORE | 6, 3), (ATOP_COMPARE, 4), (ATOP_LOAD | 8 | 4, 2)]
    for burst in range(4):
        for index in range(12):
            row = (burst * 12 + index) % 40
            if index % 3 == 1:
                atop, size = kinds[(burst + index) % len(kinds)]
                raddr = base + 0x4000 + 0x100 * row + (0x40 if size < 4 else 0x30)
                operand = rng.getrandbits(8 << size)
                if atop == ATOP_COMPARE:
                    old = int.from_bytes(env.model.memory["b"].read(raddr, 8), "little")
                    operand = old | rng.getrandbits(64) << 64 if index % 2 else operand
                send_write(env, "a", raddr, [atomic_beat(raddr, size, operand, rng)], awid=0x60 + index, size=size,
                           atop=atop)
            else:
                send_write(env, "a", base + 0x100 * row, full_row(rng) if index % 2 else
                           random_beats(rng, 2, rng.getrandbits(128)), awid=index % 4)
        await env.drain(limit=30000)
    if order.b_reordered < 8:
        env.error(f"b: memory returned {order.b_reordered} B out of AW order, the case needs at least 8")
    statuses = {txn.status for txn in env.completed["a"]}
    if not {ST_OKAY, ST_SLVERR, ST_DECERR} <= statuses:
        env.error(f"a: write statuses {statuses} lack one of OKAY, SLVERR, DECERR")
    master.check_atomics(exclusive=True)
    check_plain_beats(env, master)
    env.log.info(f"B out of AW order {order.b_reordered}")
    for cycle, axid, addr, *_ in master.ar + master.aw:
        if axid >> 10 and axid & 0x3FF >= 8:
            env.error(f"b: atomic access {addr:#x} at cycle {cycle} with ID {axid:#x}, beyond the 8 hazard entries")

    # a 4 KB write whose pieces get OKAY, SLVERR and DECERR ends with one DECERR
    send_write(env, "a", base, random_beats(rng, 32), awid=4)
    await env.drain(limit=30000)
    if env.completed["a"][-1].status != ST_DECERR:
        env.error(f"a: 4 KB write over rows answered SLVERR and DECERR ended with {env.completed['a'][-1].status}")
    for index in range(40):
        send_read(env, "a", base + 0x100 * index, 1, arid=index % 8)
        send_read(env, "a", base + 0x4000 + 0x100 * index, 1, arid=8 + index % 8)
    await env.drain(limit=30000)
    await env.finish()


@cocotb.test()
async def reordered_mix(dut):
    """Random traffic up to 4 KB a burst and atomics both ways, with both memories interleaving R
    beats and returning R and B newest ID first, 20% of exclusive writes failed, and backpressure on
    s_axi and m_axi."""
    env = await setup_reorder(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    orders = {side: ResponseOrder(env, side) for side in ("a", "b")}
    watch = Handshakes(env)
    for side in ("a", "b"):
        env.memory_backpressure(side, rng, 0.2)
        ram = env.mem[side]
        ram.reads.mode = "interleave"
        ram.reads.batch = 6
        ram.reads.patience = 120
        ram.writes.mode = "reverse"
        ram.writes.batch = 5
        ram.writes.patience = 120
        ram.fail_rate = 0.2
        env.req[side].backpressure(random.Random(rng.getrandbits(32)), valid_gap=0.1, ready_gap=0.3)
    kinds = [(ATOP_LOAD | 0, 3), (ATOP_LOAD | 8 | 5, 2), (ATOP_SWAP, 3), (ATOP_STORE | 2, 2), (ATOP_COMPARE, 4)]

    async def atomics(side, seed):
        local = random.Random(seed)
        ids = AtomicIds(env, side, 0x40, 8)
        for index in range(24):
            atop, size = local.choice(kinds)
            raddr = 0x24000 + 0x100 * index + local.randrange(8) * 16
            axid, info = await ids.take()
            send_write(env, side, raddr, [atomic_beat(raddr, size, local.getrandbits(8 << size), local)], awid=axid,
                       size=size, atop=atop, info=info)
            await env.cycles(local.randrange(40), side)

    tasks = []
    for side in ("a", "b"):
        traffic = Traffic(env, side, random.Random(rng.getrandbits(32)), max_len=31)
        tasks.append(cocotb.start_soon(traffic.run(80)))
        tasks.append(cocotb.start_soon(atomics(side, rng.getrandbits(32))))
    for task in tasks:
        await task
    await env.drain(limit=40000)
    for side, order in orders.items():
        env.log.info(f"{side}: memory reordered {order.r_reordered} R bursts and {order.b_reordered} B, "
                     f"interleaved {order.interleaved} beats")
        if not (order.r_reordered and order.b_reordered and order.interleaved):
            env.error(f"{side}: the memory did not reorder R and B and interleave R")
    env.log.info(f"stalled cycles and longest stall per channel: {watch.summary()}")
    await env.finish()


@cocotb.test()
async def dead_responses_reordered(dut):
    """Eight reads and two writes from A held in B's memory across a link reset of A, then sixteen
    new reads from A on B's m_axi. The memory lets them all go newest ID first and beat by beat in
    turn, so new responses overtake dead ones. B drops exactly the ten dead responses, A records no
    UNEXP_CPL, and every new read gets its own data."""
    env = await setup_reorder(dut, link_hold=300)
    await env.bring_up()
    await env.csr_write("a", R_RESET_QUAR, 2)
    rng = random.Random(env.rng.getrandbits(32))
    master = MasterLog(env, "b")
    ram = env.mem["b"]
    ram.reads.mode = "hold"
    ram.writes.mode = "hold"
    base = 0xF0000
    for index in range(8):
        send_read(env, "a", base + 0x100 * index, 1, arid=index)
    for index in range(2):
        send_write(env, "a", base + 0x1000 + 0x100 * index, full_row(rng), awid=8 + index)
    start = env.now()
    while (len(master.ar) < 8 or len(master.aw) < 2) and env.now() - start < 2000:
        await env.cycles(16)
    dead = {entry[1] for entry in master.ar}
    marks = before_fault(env)
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
    env.link_state["a"] = LINK_DOWN
    await back_up(env, marks)
    # the held writes still land once the memory lets them go
    env.unknown_rows["b"].update({(base + 0x1000) >> 8, (base + 0x1100) >> 8})
    flushed = [txn.status for txn in env.completed["a"]]
    if flushed != [ST_SLVERR] * 10:
        env.error(f"a: the held bursts completed with {flushed}, expected ten SLVERR")

    first = len(master.ar)
    for index in range(16):
        send_read(env, "a", base + 0x2000 + 0x100 * index, 1, arid=index % 8)
    start = env.now()
    while len(master.ar) - first < 16 and env.now() - start < 3000:
        await env.cycles(16)
    fresh = {entry[1] for entry in master.ar[first:]}
    env.log.info(f"b: dead read slots {sorted(dead)}, new read slots {sorted(fresh)}")
    ram.reads.mode = "interleave"
    ram.reads.batch = 1
    ram.writes.mode = "reverse"
    ram.writes.batch = 1
    await env.drain(limit=20000)
    await env.cycles(400)
    dropped = await env.csr_read("b", R_CNT["RSP_DROP"])
    uncor = await env.csr_read("a", R_ERR_UNCOR_STATUS)
    if dropped != 10:
        env.error(f"b: CNT_RSP_DROP {dropped}, expected the ten dead responses")
    if uncor >> ERRU_UNEXP_CPL & 1:
        env.error("a: UNEXP_CPL, so a dead response reached the requester")
    if any(txn.status != ST_OKAY for txn in env.completed["a"][10:]):
        env.error("a: a read sent after the link reset did not complete OKAY")
    env.resync_unknown()
    await env.finish()


# COMPLETER SLOTS

@cocotb.test()
async def slots_fill(dut):
    """At the layout size a completer has as many read and write slots as its peer has tags. With
    B's memory holding every response, 64 reads from A all reach B's m_axi, then 64 writes, then
    32 of each at once. They complete once the memory lets them go."""
    env = await setup_reorder(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    master = MasterLog(env, "b")
    ram = env.mem["b"]
    base = 0xD0000
    for phase, (reads, writes) in enumerate(((64, 0), (0, 64), (32, 32))):
        ram.reads.mode = "hold"
        ram.writes.mode = "hold"
        first_ar = len(master.ar)
        first_aw = len(master.aw)
        for index in range(max(reads, writes)):
            if index < reads:
                send_read(env, "a", base + 0x100 * index, 1, arid=index % 16)
            if index < writes:
                send_write(env, "a", base + 0x8000 + 0x100 * index, full_row(rng), awid=index % 16)
        start = env.now()
        while env.now() - start < 3000 and (len(master.ar) - first_ar < reads or len(master.aw) - first_aw < writes):
            await env.cycles(16)
        await env.cycles(200)
        issued = (len(master.ar) - first_ar, len(master.aw) - first_aw)
        beats = sum(len(entry[6]) for entry in master.aw[first_aw:])
        env.log.info(f"phase {phase}: {issued} reads and writes on m_axi, {beats} W beats, "
                     f"{env.now() - start} cycles")
        if issued != (reads, writes) or beats != 2 * writes:
            env.error(f"b: with the memory holding every response, {issued[0]} reads and {issued[1]} writes "
                      f"({beats} W beats) reached m_axi, expected {reads} and {writes}")
        slots = [entry[1] for entry in master.ar[first_ar:]]
        if len(set(slots)) != len(slots) or any(slot >= 64 for slot in slots):
            env.error(f"b: ARIDs of the reads held at once are {sorted(slots)}, expected distinct read slots "
                      f"below 64")
        ram.reads.mode = "fifo"
        ram.writes.mode = "fifo"
        await env.drain(limit=20000)
    await env.finish()


@cocotb.test()
async def slots_full_size(dut):
    """At full size a completer holds at most 128 reads and 128 writes on m_axi. With B's memory
    holding every response, 160 reads from A put exactly 128 on B's m_axi, and a write that arrives
    behind the waiting reads waits too, since requests leave REQ ingress in arrival order. The same
    holds with the kinds swapped. Everything completes once the memory lets go."""
    env = await setup_reorder(dut)
    if env.layout:
        raise AssertionError("slots_full_size needs the full-size build")
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    master = MasterLog(env, "b")
    ram = env.mem["b"]
    base = 0xD0000
    for phase, kind in enumerate(("read", "write")):
        ram.reads.mode = "hold"
        ram.writes.mode = "hold"
        first_ar = len(master.ar)
        first_aw = len(master.aw)
        held = master.ar if kind == "read" else master.aw
        first = first_ar if kind == "read" else first_aw
        for index in range(160):
            raddr = base + 0x10000 * phase + 0x100 * index
            if kind == "read":
                send_read(env, "a", raddr, 1, arid=index % 16)
            else:
                send_write(env, "a", raddr, full_row(rng), awid=index % 16)
        start = env.now()
        while env.now() - start < 4000 and len(held) - first < 128:
            await env.cycles(16)
        await env.cycles(300)
        behind = base + 0x10000 * phase + 0xC000
        if kind == "read":
            send_write(env, "a", behind, full_row(rng), awid=0x20)
        else:
            send_read(env, "a", behind, 1, arid=0x20)
        await env.cycles(400)
        issued = (len(master.ar) - first_ar, len(master.aw) - first_aw)
        env.log.info(f"{kind}s held: {issued} reads and writes on m_axi, {env.now() - start} cycles")
        wanted = (128, 0) if kind == "read" else (0, 128)
        if issued != wanted:
            env.error(f"b: with 160 {kind}s held and one request behind them, {issued[0]} reads and {issued[1]} "
                      f"writes reached m_axi, expected {wanted[0]} and {wanted[1]}")
        ram.reads.mode = "fifo"
        ram.writes.mode = "fifo"
        await env.drain(limit=40000)
    await env.finish()


# STALLS ON ONE SIDE

@cocotb.test()
async def w_beats_slow(dut):
    """W beats of multi-row writes offered one every 100 cycles, long after their AW, while reads
    flow on A and traffic runs from B. Each piece still leaves 14 cycles after its last W beat, and
    every burst completes with its data."""
    env = await setup_axi(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    req = env.req["a"]
    stop = []

    async def trickle():
        while not stop:
            req.w.pause = True
            await env.cycles(100)
            req.w.pause = False
            await env.cycles(1)
    task = cocotb.start_soon(trickle())
    for index in range(4):
        raddr = 0x28000 + 0x400 * index + (0x40 if index % 2 else 0)
        send_write(env, "a", raddr, random_beats(rng, 4, ALL_LANES if index < 2 else rng.getrandbits(128)),
                   awid=index % 2, size=7 if index % 2 == 0 else 6)
    for index in range(24):
        send_read(env, "a", 0x2A000 + 0x100 * (index % 12), 1, arid=4 + index % 4)
    traffic = Traffic(env, "b", random.Random(rng.getrandbits(32)), regions=[("rw", 1)])
    await traffic.run(40)
    while not req.w.empty() or req.w.active:
        await env.cycles(16)
    stop.append(True)
    await task
    req.w.pause = False
    await env.drain(limit=20000)
    for index in range(4):
        raddr = 0x28000 + 0x400 * index
        send_read(env, "a", raddr, 3, arid=index % 2)
    await env.drain(limit=20000)
    if len(env.lat["write"]) < 8:
        env.error(f"a: {len(env.lat['write'])} write pieces measured, expected at least 8")
    await env.finish()


@cocotb.test()
async def peer_runs_while_held(dut):
    """A takes every tag with reads and writes to B and then holds B and R low on s_axi for 6,000
    cycles. Requests from B to A must still complete in that time, since the peer's requests and
    responses have credits of their own (Channels and credits). Then A's bursts complete too."""
    env = await setup_axi(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    req = env.req["a"]
    req.b.pause = True
    req.r.pause = True
    for index in range(64):
        raddr = 0x30000 + 0x100 * index
        if index % 3 == 0:
            send_write(env, "a", raddr, full_row(rng), awid=index % 8)
        else:
            send_read(env, "a", raddr, 1, arid=index % 8)
    start = env.now()
    while env.outstanding["a"] < 64 and env.now() - start < 2000:
        await env.cycles(16)
    held = env.now()
    traffic = Traffic(env, "b", random.Random(rng.getrandbits(32)), regions=[("rw", 1)])
    await traffic.run(120)
    while (env.outstanding["b"] or not env.req["b"].idle()) and env.now() - held < 6000:
        await env.cycles(16)
    env.log.info(f"a: {env.outstanding['a']} bursts held; b: {len(env.completed['b'])} bursts completed, "
                 f"{env.outstanding['b']} outstanding {env.now() - held} cycles after A's hold began")
    if env.outstanding["b"] or not env.req["b"].idle():
        env.error(f"b: {env.outstanding['b']} requests to A not complete {env.now() - held} cycles after A "
                  f"stopped taking B and R")
    await env.cycles(max(0, 6000 - (env.now() - held)))
    req.b.pause = False
    req.r.pause = False
    await env.drain(limit=20000)
    await env.finish()

