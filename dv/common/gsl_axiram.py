import random
from collections import deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from gsl_model import SparseBytes

OKAY = 0
EXOKAY = 1
SLVERR = 2

BEAT_BYTES = 128


class ExclusiveRam:
    """AXI4 memory on one m_axi port with an exclusive monitor, a fixed latency and backpressure.

    Reads sample memory when their first beat is due and writes land when their B is due, so the
    latency is seen by every access. Exclusive monitors are kept per ID as AXI defines them.
    """

    def __init__(self, dut, prefix, clk, rst=None, latency=4, seed=1):
        self.dut = dut
        self.prefix = prefix
        self.clk = clk
        self.rst = rst
        self.latency = latency
        self.rng = random.Random(seed)
        self.mem = SparseBytes()
        self.ready_gap = 0.0            # probability of a cycle without ready on AW, W, AR
        self.resp_gap = 0.0             # probability of a cycle without an offered R or B
        self.fail_rate = 0.0            # exclusive writes failed on purpose
        self.fail_select = None         # callable(addr) -> bool, ahead of fail_rate
        self.error_rows = set()         # rows answered with SLVERR
        self.monitors = {}              # id -> (addr, bytes) of the open reservation
        self.counts = {"ex_read": 0, "ex_ok": 0, "ex_fail": 0, "ex_forced": 0, "reads": 0, "writes": 0,
                       "ex_unlocked_read": 0}
        self.log = []                   # (cycle, what, addr, id, lock, resp)
        self.keep_log = False
        self.cycle = 0
        self.aw_queue = deque()
        self.w_beats = deque()
        self.w_pending = []
        self.writes = deque()           # [due, id, addr, beats, lock, size]
        self.reads = deque()            # [due, id, addr, beats, lock, size, sent, data]
        self.b_out = None
        self.r_out = None
        self.listeners = []             # callable(cycle, what, addr, id, lock, resp, data)
        self._signals()
        self.task = cocotb.start_soon(self._run())

    def _signals(self):
        def sig(name):
            return getattr(self.dut, f"{self.prefix}_{name}")
        self.sig = sig
        for name in ("awready", "wready", "arready", "bvalid", "rvalid"):
            sig(name).value = 0
        for name in ("bid", "bresp", "rid", "rdata", "rresp", "rlast"):
            sig(name).value = 0

    def set_backpressure(self, ready_gap=0.0, resp_gap=0.0):
        self.ready_gap = ready_gap
        self.resp_gap = resp_gap

    # MEMORY ACCESS

    def _exclusive_write_ok(self, axid, addr, nbytes):
        if self.fail_select is not None and self.fail_select(addr):
            self.counts["ex_forced"] += 1
            return False
        if self.fail_rate and self.rng.random() < self.fail_rate:
            self.counts["ex_forced"] += 1
            return False
        return self.monitors.get(axid) == (addr, nbytes)

    def _clear_monitors(self, addr, nbytes):
        for axid, (start, length) in list(self.monitors.items()):
            if start < addr + nbytes and addr < start + length:
                del self.monitors[axid]

    def _do_write(self, entry):
        _, axid, addr, beats, lock, size = entry
        row_error = (addr >> 8) in self.error_rows
        if row_error:
            return SLVERR
        nbytes = 1 << size
        if lock:
            first = addr & ~(nbytes - 1)
            if not self._exclusive_write_ok(axid, first, nbytes):
                self.counts["ex_fail"] += 1
                self.monitors.pop(axid, None)
                return OKAY
            self.counts["ex_ok"] += 1
        self.counts["writes"] += 1
        for index, (data, strobe) in enumerate(beats):
            base = (addr & ~(BEAT_BYTES - 1)) + index * BEAT_BYTES
            raw = data.to_bytes(BEAT_BYTES, "little")
            low = None
            high = None
            for lane in range(BEAT_BYTES):
                if strobe >> lane & 1:
                    self.mem[base + lane] = raw[lane]
                    low = lane if low is None else low
                    high = lane
            if low is not None:
                self._clear_monitors(base + low, high - low + 1)
        if lock:
            self.monitors.pop(axid, None)
            return EXOKAY
        return OKAY

    def _sample_read(self, entry):
        _, axid, addr, beats, lock, size = entry[:6]
        if (addr >> 8) in self.error_rows:
            entry[7] = [(0, SLVERR)] * beats
            return
        base = addr & ~(BEAT_BYTES - 1)
        out = []
        resp = OKAY
        if lock:
            nbytes = 1 << size
            self.monitors[axid] = (addr & ~(nbytes - 1), nbytes)
            self.counts["ex_read"] += 1
            resp = EXOKAY
        self.counts["reads"] += 1
        for index in range(beats):
            raw = self.mem.read(base + index * BEAT_BYTES, BEAT_BYTES)
            out.append((int.from_bytes(raw, "little"), resp))
        entry[7] = out

    # CYCLE LOOP

    async def _run(self):
        sig = self.sig
        edge = RisingEdge(self.clk)
        settle = ReadOnly()
        rng = self.rng
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle
            in_reset = self.rst is not None and self.rst.value.is_resolvable and int(self.rst.value)

            # DRIVE
            take = not in_reset and not (self.ready_gap and rng.random() < self.ready_gap)
            sig("awready").value = int(take)
            sig("wready").value = int(take)
            sig("arready").value = int(take)
            if self.b_out is None and self.writes and self.writes[0][0] <= cycle and not in_reset:
                entry = self.writes.popleft()
                resp = self._do_write(entry)
                self.b_out = (entry[1], resp)
                self._note(cycle, "write", entry[2], entry[1], entry[4], resp, None)
            offer_b = self.b_out is not None and not (self.resp_gap and rng.random() < self.resp_gap)
            if offer_b:
                sig("bid").value = self.b_out[0]
                sig("bresp").value = self.b_out[1]
            sig("bvalid").value = int(offer_b)
            if self.r_out is None and self.reads and self.reads[0][0] <= cycle and not in_reset:
                entry = self.reads[0]
                if entry[7] is None:
                    self._sample_read(entry)
                    self._note(cycle, "read", entry[2], entry[1], entry[4], entry[7][0][1], entry[7])
                data, resp = entry[7][entry[6]]
                last = entry[6] == entry[3] - 1
                self.r_out = (entry[1], data, resp, int(last))
                entry[6] += 1
                if last:
                    self.reads.popleft()
            offer_r = self.r_out is not None and not (self.resp_gap and rng.random() < self.resp_gap)
            if offer_r:
                axid, data, resp, last = self.r_out
                sig("rid").value = axid
                sig("rdata").value = data
                sig("rresp").value = resp
                sig("rlast").value = last
            sig("rvalid").value = int(offer_r)

            # SAMPLE
            await settle
            if in_reset:
                self._clear()
                continue
            if take and int(sig("awvalid").value):
                self.aw_queue.append((int(sig("awid").value), int(sig("awaddr").value),
                                      int(sig("awlen").value) + 1, int(sig("awlock").value),
                                      int(sig("awsize").value)))
            if take and int(sig("wvalid").value):
                self.w_beats.append((int(sig("wdata").value), int(sig("wstrb").value)))
            if take and int(sig("arvalid").value):
                entry = [cycle + self.latency, int(sig("arid").value), int(sig("araddr").value),
                         int(sig("arlen").value) + 1, int(sig("arlock").value), int(sig("arsize").value), 0, None]
                self.reads.append(entry)
                self._note(cycle, "ar", entry[2], entry[1], entry[4], None, None)
            if offer_b and int(sig("bready").value):
                self.b_out = None
            if offer_r and int(sig("rready").value):
                self.r_out = None
            while self.aw_queue and len(self.w_beats) >= self.aw_queue[0][2]:
                axid, addr, beats, lock, size = self.aw_queue.popleft()
                data = [self.w_beats.popleft() for _ in range(beats)]
                self.writes.append([cycle + self.latency, axid, addr, data, lock, size])

    def _clear(self):
        # writes the memory has accepted still land, though their responses are lost
        for entry in self.writes:
            self._do_write(entry)
        self.aw_queue.clear()
        self.w_beats.clear()
        self.writes.clear()
        self.reads.clear()
        self.b_out = None
        self.r_out = None
        self.monitors.clear()

    def _note(self, cycle, what, addr, axid, lock, resp, data):
        if self.keep_log:
            self.log.append((cycle, what, addr, axid, lock, resp))
        for listener in self.listeners:
            listener(cycle, what, addr, axid, lock, resp, data)
