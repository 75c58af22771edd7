import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))

from gsl_tb import CycleWatchdog, reset, start_clock  # noqa: E402

ENTRIES = int(os.environ.get("ATOM_ENTRIES", "8"))
SLOTS = int(os.environ.get("ATOM_SLOTS", "16"))
EW = (ENTRIES - 1).bit_length()

OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
STORE, LOAD, SWAP, COMPARE = 0, 1, 2, 3
BEAT = 128


# REFERENCE
# Written from the AXI5 atomic definitions: the operation is applied to the
# value in memory, read little-endian, or big-endian when AWATOP[3] is set.
def reference(kind, op, nbytes, big, old_bytes, operand, swap=None):
    """Returns (new memory bytes, whether memory is written)."""
    order = "big" if big and kind in (STORE, LOAD) else "little"
    width = 8 * nbytes
    mask = (1 << width) - 1
    if kind == SWAP:
        return (operand & mask).to_bytes(nbytes, "little"), True
    if kind == COMPARE:
        old = int.from_bytes(old_bytes, "little")
        if old == operand & mask:
            return (swap & mask).to_bytes(nbytes, "little"), True
        return old_bytes, False
    old = int.from_bytes(old_bytes, order)
    arg = int.from_bytes((operand & mask).to_bytes(nbytes, "little"), order)

    def signed(value):
        return value - (1 << width) if value >> (width - 1) else value

    if op == 0:
        new = (old + arg) & mask
    elif op == 1:
        new = old & ~arg & mask
    elif op == 2:
        new = old ^ arg
    elif op == 3:
        new = old | arg
    elif op == 4:
        new = old if signed(old) > signed(arg) else arg
    elif op == 5:
        new = old if signed(old) < signed(arg) else arg
    elif op == 6:
        new = max(old, arg)
    else:
        new = min(old, arg)
    return new.to_bytes(nbytes, order), True


class Atomic:
    def __init__(self, ident, slot, addr, kind, op, nbytes, big, operand, swap):
        self.ident = ident
        self.slot = slot
        self.addr = addr
        self.kind = kind
        self.op = op
        self.nbytes = nbytes
        self.big = big
        self.operand = operand
        self.swap = swap
        self.entry = None
        self.old = None
        self.reads = 0
        self.committed = False
        self.expect_error = False
        self.mark = None

    def operand_unit(self):
        if self.kind == COMPARE:
            if self.nbytes == 4:
                return self.operand | (self.swap << 32)
            return self.operand | (self.swap << 64)
        return self.operand


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.errors = []
        self.memory = {}
        self.pending = deque()      # generated, not yet reserved
        self.pipe = deque()         # reserved, waiting for the decision
        self.passing = deque()      # allocated, waiting to pass the AW stage
        self.inflight = {}          # entry -> Atomic
        self.done = []
        self.reads = deque()        # (due cycle, entry, addr, nbytes)
        self.monitor = {}           # entry -> addr of an open exclusive read
        self.aw_seen = None
        self.w_seen = None
        self.bresp = deque()        # (due cycle, entry, resp)
        self.grant_rate = 1.0
        self.ready_rate = 1.0
        self.interfere_rate = 0.0
        self.exclusive = True
        self.read_error_rate = 0.0
        self.write_error_rate = 0.0
        self.fails = 0
        self.retries = 0
        self.reserved = 0
        self.room_low_seen = False
        self.plain_out = {}         # plain write slot -> cycle its B is due
        self.plain_next = 0
        self.release_queue = deque()
        self.probe_hold = 0
        self.next_ident = 0
        self.cpl_head = None

    def error(self, text):
        self.dut._log.error(text)
        self.errors.append(text)

    def drive(self, name, value):
        getattr(self.dut, name).value = value

    def read(self, name):
        return int(getattr(self.dut, name).value)

    # MEMORY
    def mem_read(self, addr, nbytes):
        return bytes(self.memory.get(addr + i, 0) for i in range(nbytes))

    def mem_write(self, addr, data):
        for i, value in enumerate(data):
            self.memory[addr + i] = value

    # STIMULUS
    def make_atomic(self, rows=8):
        rng = self.rng
        kind = rng.choice([STORE, LOAD, SWAP, COMPARE])
        nbytes = rng.choice([4, 8])
        row = rng.randrange(rows)
        addr = 0x10000 + row * 256 + rng.randrange(256 // nbytes) * nbytes
        operand = rng.getrandbits(8 * nbytes)
        swap = rng.getrandbits(8 * nbytes) if kind == COMPARE else None
        if kind == COMPARE and rng.random() < 0.5:
            operand = int.from_bytes(self.mem_read(addr, nbytes), "little")
        slot = self.free_slot()
        atom = Atomic(self.next_ident, slot, addr, kind, rng.randrange(8) if kind in (STORE, LOAD) else 0,
                      nbytes, rng.random() < 0.3 and kind in (STORE, LOAD), operand, swap)
        self.next_ident += 1
        return atom

    def free_slot(self):
        used = {item[1].slot for item in list(self.pipe) + list(self.passing)}
        used |= {a.slot for a in self.inflight.values()}
        used |= {a.slot for a in self.pending if a.slot is not None}
        # the top four slots belong to plain writes
        for slot in range(SLOTS - 4):
            if slot not in used:
                return slot
        return None

    # ONE CYCLE
    def step(self):
        dut = self.dut
        rng = self.rng
        cycle = self.cycle

        # outputs of the state after the last edge
        room = self.read("room")
        alloc_entry = self.read("alloc_entry")
        ar_req = self.read("ar_req")
        aw_valid = self.read("aw_valid")
        w_valid = self.read("w_valid")
        mark_valid = self.read("mark_valid")
        if not room:
            self.room_low_seen = True
        if self.read("ev_retry"):
            self.retries += 1

        # reservation and decision
        reserve = 0
        if self.pending and room and self.pending[0].slot is not None:
            atom = self.pending.popleft()
            self.pipe.append((cycle + 3, atom))
            self.reserved += 1
            reserve = 1
        self.drive("reserve", reserve)
        self.drive("unreserve", 0)
        alloc = 0
        if self.pipe and self.pipe[0][0] <= cycle:
            _, atom = self.pipe.popleft()
            atom.entry = alloc_entry
            alloc = 1
            self.drive("alloc_slot", atom.slot)
            self.drive("alloc_addr", atom.addr)
            self.drive("alloc_kind", atom.kind)
            self.drive("alloc_op", atom.op)
            self.drive("alloc_size64", int(atom.nbytes == 8))
            self.drive("alloc_endian", int(atom.big))
            self.drive("alloc_coh", 0)
            self.passing.append([cycle + 1, atom, False])
        self.drive("alloc", alloc)

        # operand write one cycle after the decision, pass once the row is free
        operand_we = 0
        pass_valid = 0
        for item in self.passing:
            due, atom, written = item
            if not written and due <= cycle:
                operand_we = 1
                self.drive("operand_entry", atom.entry)
                self.drive("operand_data", atom.operand_unit())
                item[2] = True
                break
        if self.passing and self.passing[0][2] and self.passing[0][0] < cycle:
            atom = self.passing[0][1]
            row = atom.addr >> 8
            self.drive("probe_wr_row", row)
            busy = any(other.addr >> 8 == row and not other.committed and other.mark is None
                       for other in self.inflight.values())
            if self.probe_hold >= 2 and not self.read("probe_wr_hit") and not busy:
                self.passing.popleft()
                self.inflight[atom.entry] = atom
                self.plain_before[atom.ident] = set(self.plain_out)
                self.drive("pass_entry", atom.entry)
                pass_valid = 1
                self.probe_hold = 0
            elif self.probe_hold < 2:
                self.probe_hold += 1
        self.drive("operand_we", operand_we)
        self.drive("pass", pass_valid)
        self.drive("pass_dead", 0)

        # plain writes owing B
        issue = 0
        if self.plain_rate and rng.random() < self.plain_rate:
            slot = SLOTS - 1 - (self.plain_next % 4)
            if slot not in self.plain_out:
                self.plain_out[slot] = cycle + rng.randrange(20, 80)
                self.drive("wr_issue_slot", slot)
                issue = 1
                self.plain_next += 1
        self.drive("wr_issue", issue)
        bdone = 0
        for slot, due in list(self.plain_out.items()):
            if due <= cycle:
                del self.plain_out[slot]
                for owed in self.plain_before.values():
                    owed.discard(slot)
                self.drive("wr_bdone_slot", slot)
                bdone = 1
                break
        self.drive("wr_bdone", bdone)

        # AR
        grant = int(bool(ar_req) and rng.random() < self.grant_rate)
        if grant:
            entry = self.read("ar_id") & ((1 << EW) - 1)
            if self.read("ar_id") >> 10 != 1:
                self.error(f"AR id {self.read('ar_id'):#x} lacks the atomic bit")
            atom = self.inflight.get(entry)
            if atom is None:
                self.error(f"AR for entry {entry} with no atomic in flight")
            else:
                if self.plain_before.get(atom.ident):
                    self.error(f"atomic {atom.ident} read while an earlier write owed B")
                addr = self.read("ar_addr")
                size = self.read("ar_size")
                if addr != atom.addr or size != (3 if atom.nbytes == 8 else 2):
                    self.error(f"AR {addr:#x} size {size} for atomic at {atom.addr:#x}")
                self.reads.append((cycle + rng.randrange(2, 12), entry))
        self.drive("ar_grant", grant)

        # R
        r_valid = 0
        if self.reads and self.reads[0][0] <= cycle:
            _, entry = self.reads.popleft()
            atom = self.inflight[entry]
            atom.reads += 1
            if rng.random() < self.read_error_rate:
                resp = SLVERR
                atom.expect_error = True
            else:
                resp = EXOKAY if self.exclusive else OKAY
                atom.old = self.mem_read(atom.addr, atom.nbytes)
                self.monitor[entry] = atom.addr
            lane = atom.addr % BEAT
            beat = 0
            for i in range(BEAT // 8):
                beat |= self.rng.getrandbits(64) << (64 * i)
            word_mask = ((1 << (8 * atom.nbytes)) - 1) << (8 * lane)
            beat = (beat & ~word_mask) | (int.from_bytes(self.mem_read(atom.addr, atom.nbytes), "little")
                                          << (8 * lane))
            self.drive("r_entry", entry)
            self.drive("r_data", beat)
            self.drive("r_resp", resp)
            r_valid = 1
        self.drive("r_valid", r_valid)

        # interfering store between an exclusive read and its write
        if self.interfere_rate and self.monitor and rng.random() < self.interfere_rate:
            entry = rng.choice(list(self.monitor))
            addr = self.monitor.pop(entry)
            self.mem_write(addr, bytes([rng.randrange(256)]))

        # AW and W
        self.drive("wr_free", 1)
        aw_ready = int(rng.random() < self.ready_rate)
        w_ready = int(rng.random() < self.ready_rate)
        self.drive("aw_ready", aw_ready)
        self.drive("w_ready", w_ready)
        if aw_valid and aw_ready:
            self.aw_seen = (self.read("aw_id"), self.read("aw_addr"), self.read("aw_size"), self.read("aw_lock"))
        if w_valid and w_ready:
            self.w_seen = (self.read("w_data"), self.read("w_strb"))
        if self.aw_seen and self.w_seen:
            self.write_beat(cycle)
            self.aw_seen = None
            self.w_seen = None

        # B
        b_valid = 0
        if self.bresp and self.bresp[0][0] <= cycle:
            _, entry, resp = self.bresp.popleft()
            self.drive("b_entry", entry)
            self.drive("b_resp", resp)
            b_valid = 1
        self.drive("b_valid", b_valid)

        # completion marks and slot releases
        release = 0
        if mark_valid:
            slot = self.read("mark_slot")
            status = self.read("mark_status")
            matches = [a for a in self.inflight.values() if a.slot == slot and a.mark is None]
            if len(matches) != 1:
                self.error(f"mark for slot {slot} matches {len(matches)} atomics")
            else:
                atom = matches[0]
                atom.mark = status
                self.release_queue.append((cycle + rng.randrange(2, 10), atom))
        # CPL_A data is sampled one cycle after its slot is presented
        head = self.release_queue[0][1] if self.release_queue else None
        ripe = head is not None and head is self.cpl_head and self.release_queue[0][0] <= cycle
        self.cpl_head = head
        self.drive("cpl0_slot", head.slot if head else 0)
        self.drive("cpl1_slot", 0)
        if ripe:
            _, atom = self.release_queue.popleft()
            self.check_done(atom)
            release = 1 << atom.slot
            del self.inflight[atom.entry]
            self.done.append(atom)
        self.drive("slot_release", release)
        self.cycle += 1

    def write_beat(self, cycle):
        aw_id, addr, size, lock = self.aw_seen
        data, strb = self.w_seen
        entry = aw_id & ((1 << EW) - 1)
        atom = self.inflight.get(entry)
        if atom is None:
            self.error(f"write for entry {entry} with no atomic in flight")
            return
        if atom.old is None:
            self.error(f"atomic {atom.ident} wrote after a failed read")
            return
        nbytes = 1 << size
        lane = addr % BEAT
        if addr != atom.addr or nbytes != atom.nbytes or strb != ((1 << nbytes) - 1) << lane:
            self.error(f"write {addr:#x} size {size} strobes {strb:#x} for atomic at {atom.addr:#x}")
        if lock != int(self.exclusive):
            self.error(f"AWLOCK {lock} with exclusive support {self.exclusive}")
        written = ((data >> (8 * lane)) & ((1 << (8 * nbytes)) - 1)).to_bytes(nbytes, "little")
        expect, writes = reference(atom.kind, atom.op, atom.nbytes, atom.big, atom.old, atom.operand, atom.swap)
        if not writes:
            self.error(f"atomic {atom.ident}: compare failed but memory was written")
        if written != expect:
            self.error(f"atomic {atom.ident} kind {atom.kind} op {atom.op} size {nbytes} big {atom.big}: "
                       f"old {atom.old.hex()} operand {atom.operand:#x} wrote {written.hex()}, "
                       f"expected {expect.hex()}")
        if self.rng.random() < self.write_error_rate:
            resp = SLVERR
            atom.expect_error = True
        elif not self.exclusive:
            resp = OKAY
            self.mem_write(addr, written)
            atom.committed = True
        elif self.monitor.get(entry) == addr:
            resp = EXOKAY
            self.mem_write(addr, written)
            atom.committed = True
        else:
            resp = OKAY
            self.fails += 1
        self.monitor.pop(entry, None)
        self.bresp.append((cycle + self.rng.randrange(2, 10), entry, resp))

    def check_done(self, atom):
        if atom.expect_error:
            if atom.mark != SLVERR:
                self.error(f"atomic {atom.ident} saw an m_axi error but completed with {atom.mark}")
            return
        if atom.mark != OKAY:
            self.error(f"atomic {atom.ident} completed with {atom.mark}")
            return
        _, writes = reference(atom.kind, atom.op, atom.nbytes, atom.big, atom.old, atom.operand, atom.swap)
        if writes and not atom.committed:
            self.error(f"atomic {atom.ident} completed without its write")
        if atom.kind != STORE:
            if not self.read("cpl0_data_en"):
                self.error(f"atomic {atom.ident}: no CPL_A data for slot {atom.slot}")
            got = self.read("cpl0_data")
            old = int.from_bytes(atom.old, "little")
            expect = old if atom.nbytes == 8 else old | (old << 32)
            if got != expect:
                self.error(f"atomic {atom.ident}: CPL_A data {got:#x}, expected {expect:#x}")
        elif self.read("cpl0_data_en"):
            self.error(f"atomic store {atom.ident} offers CPL_A data")


async def setup(dut, seed=1):
    bench = Bench(dut, seed)
    bench.plain_rate = 0.0
    bench.plain_before = {}
    for name in ("reserve unreserve alloc alloc_slot alloc_addr alloc_kind alloc_op alloc_size64 "
                 "alloc_endian alloc_coh operand_we operand_entry operand_data pass pass_dead pass_entry "
                 "wr_issue wr_issue_slot wr_bdone wr_bdone_slot probe_wr_row probe_rd_row ar_grant r_valid "
                 "r_entry r_data r_resp wr_free aw_ready w_ready b_valid b_entry b_resp slot_release "
                 "cpl0_slot cpl1_slot").split():
        bench.drive(name, 0)
    start_clock(dut.clk)
    await reset(dut.clk, dut.rst)
    bench.watchdog = CycleWatchdog(dut.clk, 200000)
    return bench


async def run_until_done(bench, count, limit=100000):
    for _ in range(limit):
        await FallingEdge(bench.dut.clk)
        bench.step()
        if len(bench.done) >= count:
            break
    if len(bench.done) < count:
        bench.error(f"{len(bench.done)} of {count} atomics completed")
    for _ in range(20):
        await FallingEdge(bench.dut.clk)
        bench.step()
    if bench.read("used") != 0:
        bench.error(f"{bench.read('used')} entries still in use")
    if bench.errors:
        raise AssertionError(f"{len(bench.errors)} errors, first: {bench.errors[0]}")


def queue_atomics(bench, count, rows=8):
    for _ in range(count):
        atom = bench.make_atomic(rows)
        atom.slot = None
        bench.pending.append(atom)


def assign_slots(bench):
    for atom in bench.pending:
        if atom.slot is None:
            atom.slot = bench.free_slot()
            if atom.slot is None:
                break


async def slot_feeder(bench):
    while True:
        await FallingEdge(bench.dut.clk)
        assign_slots(bench)


@cocotb.test()
async def alu_all_operations(dut):
    bench = await setup(dut)
    bench.ready_rate = 0.8
    cocotb.start_soon(slot_feeder(bench))
    queue_atomics(bench, 400, rows=64)
    await run_until_done(bench, 400)


@cocotb.test()
async def table_full(dut):
    bench = await setup(dut, seed=2)
    bench.grant_rate = 0.0
    cocotb.start_soon(slot_feeder(bench))
    queue_atomics(bench, 3 * ENTRIES, rows=256)
    for _ in range(300):
        await FallingEdge(dut.clk)
        bench.step()
    if bench.reserved != ENTRIES or not bench.room_low_seen:
        bench.error(f"{bench.reserved} atomics reserved with the table stalled, expected {ENTRIES}")
    bench.grant_rate = 0.5
    await run_until_done(bench, 3 * ENTRIES)


@cocotb.test()
async def exclusive_failures(dut):
    bench = await setup(dut, seed=3)
    bench.interfere_rate = 0.2
    cocotb.start_soon(slot_feeder(bench))
    queue_atomics(bench, 150, rows=4)
    await run_until_done(bench, 150)
    if bench.fails == 0:
        raise AssertionError("no exclusive failure was provoked")
    if bench.retries != bench.fails:
        raise AssertionError(f"{bench.fails} exclusive failures, {bench.retries} retries counted")


@cocotb.test()
async def errors_no_update(dut):
    bench = await setup(dut, seed=4)
    bench.read_error_rate = 0.15
    bench.write_error_rate = 0.15
    cocotb.start_soon(slot_feeder(bench))
    queue_atomics(bench, 150, rows=16)
    await run_until_done(bench, 150)


@cocotb.test()
async def no_exclusive_support(dut):
    bench = await setup(dut, seed=5)
    bench.exclusive = False
    cocotb.start_soon(slot_feeder(bench))
    queue_atomics(bench, 100, rows=16)
    await run_until_done(bench, 100)


@cocotb.test()
async def write_order(dut):
    bench = await setup(dut, seed=6)
    bench.plain_rate = 0.3
    cocotb.start_soon(slot_feeder(bench))
    queue_atomics(bench, 120, rows=16)
    await run_until_done(bench, 120)


@cocotb.test()
async def reset_mid_traffic(dut):
    bench = await setup(dut, seed=7)
    bench.ready_rate = 0.7
    cocotb.start_soon(slot_feeder(bench))
    queue_atomics(bench, 60, rows=16)
    for _ in range(150):
        await FallingEdge(dut.clk)
        bench.step()
    if not bench.inflight:
        raise AssertionError("no atomic in flight when reset was applied")

    # Reset with atomics in every state, then start again from an empty bench.
    dut.rst.value = 1
    for _ in range(4):
        await FallingEdge(dut.clk)
    for name in ("pending", "pipe", "passing", "reads", "bresp", "release_queue"):
        getattr(bench, name).clear()
    bench.inflight.clear()
    bench.monitor.clear()
    bench.plain_out.clear()
    bench.aw_seen = None
    bench.w_seen = None
    bench.cpl_head = None
    bench.done = []
    bench.probe_hold = 0
    dut.rst.value = 0
    if bench.read("used") != 0 or bench.read("aw_valid") or bench.read("w_valid") or \
            bench.read("mark_valid") or bench.read("ar_req"):
        raise AssertionError("engine not idle after reset")

    # an atomic is reserved in the first cycle after reset
    queue_atomics(bench, 60, rows=16)
    assign_slots(bench)
    bench.step()
    if not bench.reserved or bench.pipe == deque():
        raise AssertionError("no reservation in the first cycle after reset")
    await run_until_done(bench, 60)
