import gc
import logging
import random
import sys
from collections import defaultdict, deque
from dataclasses import dataclass, field
from pathlib import Path
from types import SimpleNamespace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus, AxiResp, AxiSlave, AxiSlaveRead, AxiSlaveWrite, SparseMemoryRegion
from cocotbext.axi.axi_channels import AxiARSource, AxiARBus, AxiBBus, AxiBSink, AxiRBus, AxiRSink, AxiWBus, AxiWSource
from cocotbext.axi.stream import define_stream

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))

import gsl_codec as codec  # noqa: E402
from gsl_linkmodel import PEER, CreditAudit, LinkModel  # noqa: E402
from gsl_model import (  # noqa: E402
    BURST_INCR, LINK_ACTIVE, LINK_DOWN, ST_OKAY, ST_SLVERR, GslModel, Window, lanes_mask, returns_read, split_pieces,
)
from gsl_atomicmodel import atomic_read_beats, key_from_axi  # noqa: E402
from gsl_axiram import ExclusiveRam  # noqa: E402
from gsl_tb import CycleWatchdog  # noqa: E402

GslAWBus, GslAWTransaction, GslAWSource, GslAWSink, GslAWMonitor = define_stream(
    "GslAW",
    signals=["awid", "awaddr", "awlen", "awsize", "awburst", "awvalid", "awready"],
    optional_signals=["awlock", "awcache", "awprot", "awuser", "awatop"],
    signal_widths={"awlen": 8, "awsize": 3, "awburst": 2, "awatop": 6},
)

# REGISTERS
R_ID = 0x000
R_BUILD = 0x004
R_CTRL = 0x008
R_AGENT = 0x00C
R_STATUS = 0x010
R_PEER_CAP0_LO = 0x014
R_PEER_CAP0_HI = 0x018
R_PEER_CAP1_LO = 0x01C
R_PEER_CAP1_HI = 0x020
R_TAG_TIMEOUT = 0x040
R_QUAR_THRESH = 0x044
R_REPLAY_TIMER = 0x048
R_RETRY_LIMIT = 0x04C
R_NAK_TIMER = 0x050
R_ACK_CFG = 0x054
R_RESP_LIFETIME = 0x058
R_RESET_QUAR = 0x05C
R_LINK_HOLD = 0x06C
R_ERR_COR_STATUS = 0x080
R_ERR_COR_MASK = 0x084
R_ERR_UNCOR_STATUS = 0x088
R_ERR_UNCOR_MASK = 0x08C
R_FIRST_ERR = 0x090
R_CNT = {
    "FLIT_TX": 0x100, "FLIT_RX": 0x104, "CRC_ERR": 0x108, "NAK_TX": 0x10C,
    "REPLAY": 0x110, "DUP": 0x114, "TIMEOUT": 0x118, "LATE_RSP": 0x11C,
    "MGT_POISON": 0x120, "MGT_UNKNOWN": 0x124, "CREDIT_STALL": 0x128,
    "LINK_RESET": 0x12C, "RSP_DROP": 0x130, "REFUSED": 0x134,
}
R_ATOM_STATUS = 0x0A0
R_ATOM_PEAK = 0x0A4
R_CNT_ATOM = {"DONE": 0x140, "RETRY": 0x144, "ERR": 0x148, "WAIT": 0x14C}
R_WIN_INDEX = 0x200
R_WIN_BASE_LO = 0x204
R_WIN_BASE_HI = 0x208
R_WIN_LIMIT_LO = 0x20C
R_WIN_LIMIT_HI = 0x210
R_WIN_CTRL = 0x214

CTRL_LINK_EN = 1
CTRL_ROOT = 2
CTRL_LINK_RESET = 4
CTRL_RSTPREP = 8

ERRC_BAD_FLIT = 0
ERRC_REPLAY = 1
ERRC_MGT_POISON = 2
ERRC_TIMEOUT = 3
ERRC_LATE_RSP = 4
ERRC_PEER_RESET = 5

LAT_WRITE = 14
LAT_ISSUE = 16
T_REPLAY = 24
CREDIT_BOUND = 32
LINK_HOLD_RESET = 1024

AGENT = {"a": 0x005, "b": 0x009}

# MONITOR VECTOR
RST_FLAG = 1 << 16
ERR_FLAGS = 3 << 11
M_AXI_FLAGS = 0xF << 7 | 3 << 18                # m_axi valids, readys and ends
M_AXI_QUIET = 1 << 8 | 1 << 10                  # both readys high, nothing else
FREE_FIELDS = (("req", 20, 3), ("rsp", 22, 1), ("dat", 23, 1), ("mgt", 24, 1))
FREE_FLAGS = 0x1F << 20
LINK_RST_FLAG = 1 << 25
PROBE_FLAG = 1 << 26                            # the probes above are in the vector

# remote address map of every completer
MAP = {
    "rw": (0x000000, 0x0FFFFF),
    "ro": (0x100000, 0x10FFFF),
    "wo": (0x110000, 0x11FFFF),
    "none": (0x120000, 0x12FFFF),
    "noncoh": (0x130000, 0x13FFFF),
    "shadow": (0x140000, 0x147FFF),
    "under": (0x148000, 0x14FFFF),
    "hole": (0x150000, 0x15FFFF),
    "high": (1 << 40, (1 << 40) + 0xFFFF),
}
WINDOWS = [
    Window(*MAP["rw"]),
    Window(*MAP["ro"], w=False, a=False),
    Window(*MAP["wo"], r=False, a=False),
    Window(*MAP["none"], r=False, w=False, a=False),
    Window(*MAP["noncoh"], noncoh=True),
    Window(0x140000, 0x147FFF, w=False, a=False),
    Window(0x140000, 0x14FFFF),
    Window(*MAP["high"]),
]


def reader(handle):
    """A fast int read of a signal, for the reads made every cycle.

    The binary string from the simulator is converted directly, which skips the
    LogicArray that handle.value builds. A value with X or Z bits takes the usual
    path, which raises as handle.value would.
    """
    binstr = handle._handle.get_signal_val_binstr

    def read():
        try:
            return int(binstr(), 2)
        except ValueError:
            return int(handle.value)
    return read


def quiet_gc():
    """Collect cycles less often.

    A test allocates a few objects every cycle and keeps its flit logs to the end,
    so at the default thresholds the collector takes a few percent of the run.
    Objects made before the test starts are frozen out of its passes.
    """
    gc.collect()
    gc.freeze()
    gc.set_threshold(50000, 20, 20)


def clog2(value):
    return (value - 1).bit_length()


@dataclass
class Txn:
    """One AXI burst seen on s_axi, with what the model expects of it."""
    kind: str                       # "write", "read"
    side: str
    axid: int
    addr: int
    length: int
    size: int
    burst: int
    cycle: int
    user: int = 0
    lock: int = 0
    atop: int = 0
    wbeats: list = field(default_factory=list)
    wcycles: list = field(default_factory=list)
    expect: object = None
    rbeats: int = 0
    done: bool = False
    fuzzy: bool = False
    info: object = None
    status: int = None


class Requester:
    """AXI master on one instance's s_axi, built from cocotbext-axi channel sources and sinks."""

    def __init__(self, dut, side, clk, drain=True):
        prefix = f"{side}_s_axi"
        self.side = side
        self.aw = GslAWSource(GslAWBus.from_prefix(dut, prefix), clk)
        self.w = AxiWSource(AxiWBus.from_prefix(dut, prefix), clk)
        self.ar = AxiARSource(AxiARBus.from_prefix(dut, prefix), clk)
        self.b = AxiBSink(AxiBBus.from_prefix(dut, prefix), clk)
        self.r = AxiRSink(AxiRBus.from_prefix(dut, prefix), clk)
        self.b.queue_occupancy_limit = -1
        self.r.queue_occupancy_limit = -1
        self.infos = {"write": deque(), "read": deque()}
        if drain:
            cocotb.start_soon(self._drain())
        self.dut = dut
        self.prefix = prefix

    async def _drain(self):
        while True:
            await ClockCycles(self.b.clock, 64)
            self.clear_responses()

    def clear_responses(self):
        """The scoreboard reads B and R from the bus, so the sinks' queues are only emptied."""
        self.b.clear()
        self.r.clear()

    def write(self, addr, beats, awid=0, length=None, size=7, burst=BURST_INCR, lock=0,
              user=0, atop=0, info=None):
        """beats: list of (data, strobe); one W beat each."""
        aw = self.aw._transaction_obj()
        aw.awid = awid
        aw.awaddr = addr
        aw.awlen = len(beats) - 1 if length is None else length
        aw.awsize = size
        aw.awburst = burst
        aw.awlock = lock
        aw.awcache = 0
        aw.awprot = 0
        aw.awuser = user
        aw.awatop = atop
        self.infos["write"].append(info)
        self.aw.send_nowait(aw)
        for index, (data, strobe) in enumerate(beats):
            w = self.w._transaction_obj()
            w.wdata = data
            w.wstrb = strobe
            w.wlast = int(index == len(beats) - 1)
            self.w.send_nowait(w)

    def read(self, addr, length=0, arid=0, size=7, burst=BURST_INCR, lock=0, user=0, info=None):
        ar = self.ar._transaction_obj()
        ar.arid = arid
        ar.araddr = addr
        ar.arlen = length
        ar.arsize = size
        ar.arburst = burst
        ar.arlock = lock
        ar.arcache = 0
        ar.arprot = 0
        ar.aruser = user
        self.infos["read"].append(info)
        self.ar.send_nowait(ar)

    def idle(self):
        return self.aw.empty() and self.w.empty() and self.ar.empty() and \
            not self.aw.active and not self.w.active and not self.ar.active

    def backpressure(self, rng, valid_gap=0.0, ready_gap=0.0):
        def gen(prob):
            while True:
                yield rng.random() < prob
        for source in (self.aw, self.w, self.ar):
            if valid_gap:
                source.set_pause_generator(gen(valid_gap))
            else:
                source.clear_pause_generator()
                source.pause = False
        for sink in (self.b, self.r):
            if ready_gap:
                sink.set_pause_generator(gen(ready_gap))
            else:
                sink.clear_pause_generator()
                sink.pause = False


class ScriptedRead(AxiSlaveRead):
    """m_axi read slave that can park bursts to chosen rows and send open bursts beat by beat in
    turn across IDs (A0, B0, A1, B1)."""

    gather = 6

    def __init__(self, *args, **kwargs):
        self.interleave = False
        self.hold_rows = set()
        self.parked = []
        self.interleaved = 0
        super().__init__(*args, **kwargs)

    def release(self, row):
        self.hold_rows.discard(row)

    def _take(self, active):
        while not self.ar_channel.empty():
            ar = self.ar_channel.recv_nowait()
            # m_axi reads are aligned full-width bursts
            burst = [int(ar.arid), int(ar.araddr), int(ar.arlen) + 1, 0]
            if burst[1] >> 8 in self.hold_rows:
                self.parked.append(burst)
            else:
                active.append(burst)
        for burst in [b for b in self.parked if b[1] >> 8 not in self.hold_rows]:
            self.parked.remove(burst)
            active.append(burst)

    async def _process_read(self):
        active = deque()
        while True:
            self._take(active)
            if not active:
                await RisingEdge(self.clock)
                self._take(active)
                if active and self.interleave:
                    for _ in range(self.gather):
                        await RisingEdge(self.clock)
                        self._take(active)
                continue
            burst = active.popleft()
            arid, addr, beats, sent = burst
            r = self.r_channel._transaction_obj()
            r.rid = arid
            r.rlast = sent == beats - 1
            r.rresp = AxiResp.OKAY
            data = await self.target.read(addr + sent * self.byte_lanes, self.byte_lanes)
            r.rdata = int.from_bytes(data, "little")
            await self.r_channel.send(r)
            if sent < beats - 1:
                burst[3] += 1
                if self.interleave:
                    if active:
                        self.interleaved += 1
                    active.append(burst)
                else:
                    active.appendleft(burst)


class SidePorts:
    def __init__(self, dut, side):
        self.name = side
        self.dut = dut

        def sig(name):
            return getattr(dut, f"{side}_{name}")
        self.clk = sig("clk")
        self.rst = sig("rst")
        self.mon = sig("mon")
        self.sig = sig
        self.pcs_tx_data = sig("pcs_tx_data")
        self.pcs_rx_valid = sig("pcs_rx_valid")
        self.pcs_rx_sof = sig("pcs_rx_sof")
        self.pcs_rx_data = sig("pcs_rx_data")
        self.pcs_rx_err = sig("pcs_rx_err")
        self.pcs_link_up = sig("pcs_link_up")
        self.readers = {}
        self.cycle = 0
        self.frees = []
        self.free_names = []
        self.rx_driven = False
        self.m_aw_prev = 0
        self.m_ar_prev = 0
        self.reset_cycles = 0


    def read(self, name):
        """int(sig(name).value), by the fast reader."""
        read = self.readers.get(name)
        if read is None:
            read = self.readers[name] = reader(self.sig(name))
        return read()


class Env:
    """Two instances back to back through the link model, with a scoreboard against the model."""

    def __init__(self, dut, seed=1, delay=8, layout=1, periods=(2500, 2500), watchdog=200000,
                 elastic_depth=0, link_hold=None, scripted=(), exclusive=False, mem_latency=4):
        self.dut = dut
        self.exclusive = exclusive
        self.mem_latency = mem_latency
        self.log = dut._log
        self.rng = random.Random(seed)
        self.layout = layout
        self.tags = 64 if layout else 512
        self.replay_depth = 32 if layout else 256
        self.ingress = 32 if layout else 256
        self.m_limit = 64 if layout else 128
        self.model = GslModel()
        self.link = LinkModel(delay=delay, seed=seed + 1000, elastic_depth=elastic_depth, log=self.log)
        self.link.periods = {"a": periods[0], "b": periods[1]}
        self.audit = CreditAudit(self.link)
        self.ports = {s: SidePorts(dut, s) for s in ("a", "b")}
        self.periods = {"a": periods[0], "b": periods[1]}
        self.errors = []
        self.checks = defaultdict(int)
        self.watchdog_cycles = watchdog
        self.req = {}
        self.apb = {}
        self.mem = {}
        self.slave = {}
        self.link_state = {"a": 0, "b": 0}
        self.fuzzy = {"a": False, "b": False}
        self.unknown_rows = {"a": set(), "b": set()}
        self.touched_rows = {"a": set(), "b": set()}
        self.busy_rows = {"a": defaultdict(int), "b": defaultdict(int)}
        self.write_rows = {"a": defaultdict(int), "b": defaultdict(int)}
        # scoreboard state, per requester side
        self.aw_open = {"a": deque(), "b": deque()}
        self.b_expect = {"a": defaultdict(deque), "b": defaultdict(deque)}
        self.r_expect = {"a": defaultdict(deque), "b": defaultdict(deque)}
        self.r_current = {"a": None, "b": None}
        self.completed = {"a": [], "b": []}
        self.outstanding = {"a": 0, "b": 0}
        # latency figures
        self.lat = {"write": [], "read": [], "issue": [], "issue_loose": [], "replay": [], "credit": []}
        self.lat_pending = {"a": [], "b": []}
        self.void_cycle = {"a": None, "b": None}  # cycle of the last void_requester
        self.issue_queue = {"a": {"aw": deque(), "ar": deque()}, "b": {"aw": deque(), "ar": deque()}}
        self.arrivals = {"a": 0, "b": 0}
        self.last_issue = {s: {"aw": None, "ar": None} for s in ("a", "b")}
        self.issue_exact = {"a": True, "b": True}
        self.m_handshake = {"a": {"aw": -1, "ar": -1}, "b": {"aw": -1, "ar": -1}}
        self.nak_pending = {"a": [], "b": []}
        self.free_log = {s: {c: deque() for c in ("req", "rsp", "dat", "mgt")} for s in ("a", "b")}
        self.free_total = {s: {c: 0 for c in ("req", "rsp", "dat", "mgt")} for s in ("a", "b")}
        self.free_covered = {s: {c: 0 for c in ("req", "rsp", "dat", "mgt")} for s in ("a", "b")}
        self.credit_check = True
        self.debug = True
        self.issue_debug = 0
        self.write_check = True
        self.replay_check = True
        self.last_new_seq = {"a": None, "b": None}
        self.new_flits = {"a": deque(maxlen=64), "b": deque(maxlen=64)}
        self.new_flit_cycle = {"a": {}, "b": {}}
        self.recent_reads = {"a": [], "b": []}
        self.m_outstanding = {"a": {"aw": 0, "ar": 0}, "b": {"aw": 0, "ar": 0}}
        self.m_ready_low = {"a": {"aw": -1, "ar": -1}, "b": {"aw": -1, "ar": -1}}
        self.slots = {s: {"aw": {}, "ar": {}} for s in ("a", "b")}
        self.refused = {"a": {}, "b": {}}
        self.link_resets = {"a": [], "b": []}
        self.free_fresh = {"a": False, "b": False}
        self.write_pieces = {"a": 0, "b": 0}
        self.slot_history = {s: {"aw": deque(maxlen=64), "ar": deque(maxlen=64)} for s in ("a", "b")}
        self.seq_at_cycle = {"a": {}, "b": {}}
        self.last_ack = {"a": codec.SEQ_MOD - 1, "b": codec.SEQ_MOD - 1}
        self.last_tx_cycle = {"a": -100, "b": -100}
        self.tx_flits_after = {"a": [], "b": []}
        self.replay_starts = {"a": [], "b": []}
        self.pulses = {s: {"err_cor": 0, "err_uncor": 0} for s in ("a", "b")}
        self.m_axi_issues = {"a": [], "b": []}
        self.issue_log = {"a": [], "b": []}
        self.atomic_spans = {"a": {}, "b": {}}
        self.serial = None
        self.link_hold = link_hold
        self.scripted = scripted
        self.hold_value = {"a": LINK_HOLD_RESET, "b": LINK_HOLD_RESET}
        self.enable_cycle = {"a": None, "b": None}
        self.lat["hold"] = []
        self.cycle_hooks = None
        self.link.tx_listeners.append(self._on_tx)
        self.link.rx_listeners.append(self._on_rx)

    # SETUP

    async def start(self, reset_cycles=8):
        quiet_gc()
        for side in ("a", "b"):
            for name in (f"cocotb.tb_pair.{side}_s_axi", f"cocotb.tb_pair.{side}_m_axi",
                         f"cocotb.apb_host.{side}_s_apb"):
                logging.getLogger(name).setLevel(logging.WARNING)
        for side in ("a", "b"):
            port = self.ports[side]
            cocotb.start_soon(Clock(port.clk, self.periods[side], unit="ps").start(start_high=False))
            port.rst.value = 1
            port.pcs_rx_valid.value = 0
            port.pcs_rx_sof.value = 0
            port.pcs_rx_err.value = 0
            port.pcs_rx_data.value = 0
            port.pcs_link_up.value = 1
            for name in ("s_apb_psel", "s_apb_penable", "s_axi_awvalid", "s_axi_wvalid",
                         "s_axi_arvalid", "s_axi_bready", "s_axi_rready"):
                port.sig(name).value = 0
            self.req[side] = Requester(self.dut, side, port.clk, drain=False)
            self.apb[side] = ApbMaster(ApbBus.from_prefix(self.dut, f"{side}_s_apb"), port.clk)
            self.apb[side].log.setLevel(logging.WARNING)
            if self.exclusive:
                # exclusive monitor and latency for atomics and the completer figures
                ram = ExclusiveRam(self.dut, f"{side}_m_axi", port.clk, port.rst, latency=self.mem_latency,
                                   seed=self.rng.getrandbits(32))
                self.mem[side] = ram
                self.slave[side] = ram
                continue
            region = SparseMemoryRegion(size=2 ** 64)
            self.mem[side] = region
            bus = AxiBus.from_prefix(self.dut, f"{side}_m_axi")
            if side in self.scripted:
                self.slave[side] = SimpleNamespace(
                    write_if=AxiSlaveWrite(bus.write, port.clk, port.rst, target=region),
                    read_if=ScriptedRead(bus.read, port.clk, port.rst, target=region))
            else:
                self.slave[side] = AxiSlave(bus, port.clk, port.rst, target=region)
            # keep m_axi ready unless a test asks for backpressure
            for channel in (self.slave[side].write_if.aw_channel, self.slave[side].write_if.w_channel,
                            self.slave[side].read_if.ar_channel):
                channel.queue_occupancy_limit = -1
        self._find_probes()
        for side in ("a", "b"):
            cocotb.start_soon(self._cycle_loop(side))
        self.watchdog = CycleWatchdog(self.ports["a"].clk, self.watchdog_cycles)
        await ClockCycles(self.ports["a"].clk, reset_cycles)
        for side in ("a", "b"):
            self.ports[side].rst.value = 0
        await RisingEdge(self.ports["a"].clk)

    def _find_probes(self):
        for side in ("a", "b"):
            port = self.ports[side]
            inst = getattr(self.dut, f"u_{side}")
            credit = None
            try:
                credit = inst.u_credit
            except AttributeError:
                self.error(f"{side}: no u_credit inside gsl_top, credit-return figure not measured")
            for channel in ("req", "rsp", "dat", "mgt"):
                handle = None
                if credit is not None:
                    try:
                        handle = getattr(credit, f"rx_free_{channel}")
                    except AttributeError:
                        self.error(f"{side}: no u_credit.rx_free_{channel}")
                port.frees.append(handle)
                port.free_names.append(channel)
            try:
                port.link_rst = inst.link_rst
            except AttributeError:
                port.link_rst = None

    def error(self, text):
        self.errors.append(text)
        self.log.error(text)

    def now(self, side="a"):
        return self.ports[side].cycle

    async def cycles(self, count, side="a"):
        await ClockCycles(self.ports[side].clk, count)

    # CYCLE LOOP

    async def _cycle_loop(self, side):
        port = self.ports[side]
        edge = RisingEdge(port.clk)
        settle = ReadOnly()
        link = self.link
        read_mon = reader(port.mon)
        read_tx_data = reader(port.pcs_tx_data)
        rx_valid = port.pcs_rx_valid
        rx_sof = port.pcs_rx_sof
        rx_data = port.pcs_rx_data
        rx_err = port.pcs_rx_err
        driven_sof = 0
        driven_err = 0
        frees = [(name, handle) for name, handle in zip(port.free_names, port.frees) if handle is not None]
        link_rst = port.link_rst
        free_total = self.free_total[side]
        free_log = self.free_log[side]
        pulses = self.pulses[side]
        requester = self.req[side]
        link_up = 1
        while True:
            await edge
            port.cycle += 1
            cycle = port.cycle
            time = get_sim_time("step")
            beat = link.next_rx(side, cycle, time)
            # pcs_rx is written only where it changes
            if beat is not None:
                if not port.rx_driven:
                    rx_valid.value = 1
                    port.rx_driven = True
                if beat.sof != driven_sof:
                    driven_sof = beat.sof
                    rx_sof.value = driven_sof
                if beat.err != driven_err:
                    driven_err = beat.err
                    rx_err.value = driven_err
                rx_data.value = beat.data
            elif port.rx_driven:
                rx_valid.value = 0
                if driven_sof:
                    driven_sof = 0
                    rx_sof.value = 0
                if driven_err:
                    driven_err = 0
                    rx_err.value = 0
                port.rx_driven = False
            if link.link_up[side] != link_up:
                link_up = link.link_up[side]
                port.pcs_link_up.value = link_up
            hooks = self.cycle_hooks
            if hooks is not None:
                if time > hooks.since:
                    hooks.drive(side)
                else:
                    hooks = None
            if not cycle & 63:
                requester.clear_responses()
            await settle
            flags = read_mon()

            # RESET
            if flags & RST_FLAG:
                if port.reset_cycles == 0:
                    self._rst_seen(side)
                port.reset_cycles += 1
                if flags >> 17 & 1 and port.reset_cycles > 1:
                    self.error(f"{side}: a ready or valid output is high in cycle {port.reset_cycles} of rst")
                link.sample_tx(side, cycle, 0, 0, 0, None, reset=True)
            else:
                port.reset_cycles = 0
                if flags & 1:
                    link.sample_tx(side, cycle, time, 1, flags >> 1 & 1, read_tx_data)
                else:
                    link.tx_quiet(side, cycle)

            # AXI MONITORS
            if flags & 0x7C:
                self._axi_monitor(side, cycle, flags)
            if flags & M_AXI_FLAGS != M_AXI_QUIET or port.m_aw_prev or port.m_ar_prev:
                self._m_axi_monitor(side, cycle, flags)
            naks = self.nak_pending[side]
            if naks and cycle > naks[0][0] + T_REPLAY + 2:
                self._nak_expired(side, naks.pop(0))
            if flags & ERR_FLAGS:
                if flags >> 11 & 1:
                    pulses["err_cor"] += 1
                if flags >> 12 & 1:
                    pulses["err_uncor"] += 1

            # CREDIT AND LINK RESET PROBES
            if flags & PROBE_FLAG:
                if flags & FREE_FLAGS:
                    for name, shift, mask in FREE_FIELDS:
                        count = flags >> shift & mask
                        if count:
                            count = 2 if count == 3 else count
                            free_total[name] += count
                            free_log[name].append((cycle, free_total[name]))
                if self.credit_check and cycle % 8 == 0:
                    self._credit_overdue(side, cycle)
                if flags & LINK_RST_FLAG:
                    self._link_rst(side, cycle)
            else:
                if frees:
                    for name, handle in frees:
                        value = handle.value
                        if value.is_resolvable:
                            count = int(value)
                            if count:
                                count = 2 if count == 3 else count
                                free_total[name] += count
                                free_log[name].append((cycle, free_total[name]))
                    if self.credit_check and cycle % 8 == 0:
                        self._credit_overdue(side, cycle)
                if link_rst is not None and link_rst.value.is_resolvable and int(link_rst.value):
                    self._link_rst(side, cycle)
            if hooks is not None:
                hooks.sample(side, cycle, flags)

    def _link_rst(self, side, cycle):
        """Freed counts start again from zero after a link reset."""
        self.link_resets[side].append(cycle)
        self.link.rx_reset(side, cycle)
        self.audit.link_reset(side)
        for name in self.free_log[side]:
            self.free_log[side][name].clear()
            self.free_total[side][name] = 0
            self.free_covered[side][name] = 0
        self.free_fresh[side] = True
        for queue in self.issue_queue[side].values():
            queue.clear()
        self.last_issue[side] = {"aw": None, "ar": None}
        self.refused[side].clear()
        self.atomic_spans[side].clear()
        for channel in ("aw", "ar"):
            self.slots[side][channel].clear()

    def _rst_seen(self, side):
        self._link_rst(side, self.ports[side].cycle)
        self.hold_value[side] = LINK_HOLD_RESET
        self.enable_cycle[side] = None
        for name in self.free_log[side]:
            self.free_log[side][name].clear()
        self.lat_pending[side] = []
        self.nak_pending[side] = []
        for queue in self.issue_queue[side].values():
            queue.clear()

    def mark_outstanding_fuzzy(self, side):
        """Requests in flight at a reset may complete either way."""
        self.fuzzy[side] = True
        for queues in (self.b_expect[side], self.r_expect[side]):
            for queue in queues.values():
                for txn in queue:
                    txn.fuzzy = True
        for entry in self.lat_pending[side]:
            entry[3] = False

    # S_AXI SCOREBOARD

    def _axi_monitor(self, side, cycle, flags):
        read = self.ports[side].read
        if flags >> 2 & 1:
            txn = Txn("write", side, read("s_axi_awid"), read("s_axi_awaddr"),
                      read("s_axi_awlen"), read("s_axi_awsize"),
                      read("s_axi_awburst"), cycle, user=read("s_axi_awuser"),
                      lock=read("s_axi_awlock"), atop=read("s_axi_awatop"))
            txn.info = self.req[side].infos["write"].popleft() if self.req[side].infos["write"] else None
            txn.fuzzy = self.fuzzy[side]
            txn.link_state = self.link_state[side]
            txn.piece_ends = self._piece_ends(txn)
            self.aw_open[side].append(txn)
            if returns_read(txn.atop):
                # AXI5 lets the read beat of an atomic come before its write data
                self.r_expect[side][txn.axid].append(txn)
            self.b_expect[side][txn.axid].append(txn)
            self.outstanding[side] += 1
        if flags >> 3 & 1:
            if not self.aw_open[side]:
                self.error(f"{side}: W beat taken without an AW at cycle {cycle}")
            else:
                txn = self.aw_open[side][0]
                txn.wbeats.append((read("s_axi_wdata"), read("s_axi_wstrb")))
                txn.wcycles.append(cycle)
                row = txn.piece_ends.get(len(txn.wbeats) - 1)
                if row is not None:
                    self.write_pieces[side] += 1
                    self.lat_pending[side].append([cycle, "write", row, not txn.fuzzy, txn])
                last = read("s_axi_wlast")
                count = txn.length + 1
                if last != (len(txn.wbeats) == count):
                    self.error(f"{side}: WLAST {last} on beat {len(txn.wbeats)} of {count}")
                if len(txn.wbeats) == count:
                    self.aw_open[side].popleft()
                    self._write_complete_w(txn)
        if flags >> 4 & 1:
            txn = Txn("read", side, read("s_axi_arid"), read("s_axi_araddr"),
                      read("s_axi_arlen"), read("s_axi_arsize"),
                      read("s_axi_arburst"), cycle, user=read("s_axi_aruser"),
                      lock=read("s_axi_arlock"))
            txn.info = self.req[side].infos["read"].popleft() if self.req[side].infos["read"] else None
            txn.fuzzy = self.fuzzy[side]
            peer = PEER[side]
            txn.expect = self.model.expect_read(peer, txn.axid, txn.addr & ((1 << 54) - 1), txn.length,
                                                txn.size, txn.burst, txn.user, self.link_state[side])
            if txn.fuzzy and not txn.expect.remote:
                active = self.model.expect_read(peer, txn.axid, txn.addr & ((1 << 54) - 1), txn.length,
                                                txn.size, txn.burst, txn.user, LINK_ACTIVE)
                txn.alt_status = tuple({status for _, _, status in active.beats})
                txn.expect.beats = [(None, lanes, e)
                                    for (_, lanes, e), (_, _, s) in zip(txn.expect.beats, active.beats)]
            for piece in txn.expect.pieces:
                self.touched_rows[peer].add(piece.row)
                if piece.row in self.unknown_rows[peer]:
                    txn.fuzzy = True
                    for beat in piece.beats:
                        data, lanes, status = txn.expect.beats[beat.index]
                        txn.expect.beats[beat.index] = (None, lanes, status)
            if self.serial is not None and txn.expect.remote:
                txn.serial_first = {piece.row: self.serial[peer].visible_from(piece.row)
                                    for piece in txn.expect.pieces}
                txn.serial_beats = {beat.index: (piece.row, beat.addr >> 7 & 1)
                                    for piece in txn.expect.pieces for beat in piece.beats}
            self.r_expect[side][txn.axid].append(txn)
            self.outstanding[side] += 1
            self.recent_reads[side].append(txn)
            del self.recent_reads[side][:-20]
            if txn.expect.remote:
                for index, piece in enumerate(txn.expect.pieces):
                    self.lat_pending[side].append([cycle, "read", piece.row, index == 0 and not txn.fuzzy, txn])
        if flags >> 5 & 1:
            self._b_seen(side, cycle, read("s_axi_bid"), read("s_axi_bresp"))
        if flags >> 6 & 1:
            self._r_seen(side, cycle, read("s_axi_rid"), read("s_axi_rdata"),
                         read("s_axi_rresp"), read("s_axi_rlast"))

    def _piece_ends(self, txn):
        """Beat index ending each remote piece, with its row."""
        local = self.model.local_status(txn.burst, txn.user, self.link_state[txn.side], txn.atop,
                                        txn.size, txn.length, txn.addr & ((1 << 54) - 1))
        if local is not None:
            return {}
        if txn.atop:
            return {0: (txn.addr & ((1 << 54) - 1)) >> 8}
        pieces = split_pieces(txn.addr & ((1 << 54) - 1), txn.length, txn.size, txn.burst)
        return {piece.beats[-1].index: piece.row for piece in pieces}

    def _write_complete_w(self, txn):
        side = txn.side
        peer = PEER[side]
        raddr = txn.addr & ((1 << 54) - 1)
        txn.expect = self.model.expect_write(peer, txn.axid, raddr, txn.length, txn.size, txn.burst,
                                             txn.wbeats, txn.user, txn.atop, txn.link_state)
        for piece in txn.expect.pieces:
            self.touched_rows[peer].add(piece.row)
        if self.serial is not None and txn.expect.remote:
            serial = self.serial[peer]
            txn.serial_index = [(piece.row, serial.note_update(piece.row)) for piece in txn.expect.pieces]
            if txn.atop:
                txn.serial_key = key_from_axi(raddr, txn.atop, txn.size, txn.wbeats[0][0])
        if txn.fuzzy:
            # across a state change the request may go either way
            other = LINK_ACTIVE if txn.link_state != LINK_ACTIVE else LINK_DOWN
            alt = self.model.expect_write(peer, txn.axid, raddr, txn.length, txn.size, txn.burst,
                                          txn.wbeats, txn.user, txn.atop, other)
            txn.alt_status = (alt.status,)
            for piece in txn.expect.pieces + alt.pieces:
                self.touched_rows[peer].add(piece.row)
                self.unknown_rows[peer].add(piece.row)

    def _allowed(self, txn, status, expected):
        if status == expected:
            return True
        return txn.fuzzy and (status == ST_SLVERR or status in getattr(txn, "alt_status", ()))

    def _b_seen(self, side, cycle, bid, bresp):
        queue = self.b_expect[side][bid]
        if not queue:
            self.error(f"{side}: B with BID {bid:#x} and no write outstanding, cycle {cycle}")
            return
        txn = queue.popleft()
        if txn.expect is None:
            self.error(f"{side}: B for BID {bid:#x} before the write's WLAST, cycle {cycle}")
            return
        peer = PEER[side]
        expected = txn.expect.status
        self.checks["b"] += 1
        if not self._allowed(txn, bresp, expected):
            self.error(f"{side}: write {txn.addr:#x} len {txn.length} size {txn.size} burst {txn.burst} "
                       f"atop {txn.atop:#x} id {bid:#x} (AW cycle {txn.cycle}): BRESP {bresp}, expected {expected}")
        if getattr(txn, "early_r", False):
            txn.parts = {"r"}
        if self.serial is not None:
            for row, index in getattr(txn, "serial_index", ()):
                self.serial[peer].completed(row, index)
        elif bresp == expected:
            # a refused burst can still have pieces that were written
            self.model.apply_write(peer, txn.expect)
        elif txn.fuzzy and txn.expect.remote:
            for piece in txn.expect.pieces:
                self.unknown_rows[peer].add(piece.row)
        txn.status = bresp
        txn.b_cycle = cycle
        self._finish(txn, "b")

    def _finish(self, txn, what):
        side = txn.side
        atomic = getattr(txn.expect, "atomic", None)
        if atomic is not None and atomic.returns:
            txn.parts = getattr(txn, "parts", set()) | {what}
            if txn.parts != {"b", "r"}:
                return
        txn.done = True
        self.outstanding[side] -= 1
        self.completed[side].append(txn)
        if txn.info is not None and hasattr(txn.info, "release"):
            txn.info.release()

    def _r_seen(self, side, cycle, rid, rdata, rresp, rlast):
        current = self.r_current[side]
        if current is not None and current.axid != rid:
            self.error(f"{side}: R beat of ID {rid:#x} interleaved into the burst of ID "
                       f"{current.axid:#x}, cycle {cycle}")
        queue = self.r_expect[side][rid]
        if not queue:
            self.error(f"{side}: R beat with RID {rid:#x} and no read outstanding, cycle {cycle}")
            return
        txn = queue[0]
        self.checks["r"] += 1
        if txn.kind == "write":
            local = self.model.local_status(txn.burst, txn.user, txn.link_state, txn.atop,
                                            txn.size, txn.length, txn.addr & ((1 << 54) - 1))
            if txn.expect is None and local is None:
                self.error(f"{side}: atomic R for {txn.addr:#x} before its write data")
                queue.popleft()
                return
            if local is not None and not (txn.fuzzy and txn.expect is not None and txn.expect.remote):
                # refused at the requester: zero data, AWLEN+1 beats, or half that for AtomicCompare
                beats = atomic_read_beats(txn.atop, txn.length)
                txn.rbeats += 1
                last = txn.rbeats == beats
                if not self._allowed(txn, rresp, local) or rlast != last or rdata:
                    self.error(f"{side}: local atomic R beat {txn.rbeats} of {beats} for {txn.addr:#x}: "
                               f"RRESP {rresp} RLAST {rlast} data {'zero' if not rdata else 'nonzero'}, "
                               f"expected {local} with zero data")
                if not last:
                    return
                queue.popleft()
                if txn.expect is None:
                    txn.early_r = True
                else:
                    self._finish(txn, "r")
                return
            atom = txn.expect.atomic
            expected = txn.expect.status
            result = None
            if self.serial is not None and txn.expect.remote:
                result = self.serial[PEER[side]].atomic_result(txn.serial_key)
                if result is None:
                    self.error(f"{side}: atomic R for {txn.addr:#x} matches no atomic that arrived at the "
                               f"completer ({txn.serial_key})")
            if not self._allowed(txn, rresp, expected) or not rlast:
                self.error(f"{side}: atomic R for {txn.addr:#x}: RRESP {rresp} RLAST {rlast}, "
                           f"expected {expected} with RLAST")
            elif rresp != ST_OKAY and rdata:
                self.error(f"{side}: atomic R for {txn.addr:#x} with RRESP {rresp} carries nonzero data")
            elif rresp == ST_OKAY and result is not None:
                got = (rdata >> (8 * atom.lanes.start)) & ((1 << (8 * atom.size)) - 1)
                if result[0] != ST_OKAY or got != result[1]:
                    self.error(f"{side}: atomic R for {txn.addr:#x} (atop {txn.atop:#04x}): {got:#x} OKAY, "
                               f"arrival order gives {result[1]} status {result[0]}")
                else:
                    self.checks["atomic_old"] += 1
            elif rresp == ST_OKAY and self.serial is None:
                got = (rdata >> (8 * atom.lanes.start)) & ((1 << (8 * atom.size)) - 1)
                if got != atom.old:
                    self.error(f"{side}: atomic R for {txn.addr:#x}: {got:#x}, expected {atom.old:#x}")
            queue.popleft()
            txn.rbeats = 1
            self._finish(txn, "r")
            return
        index = txn.rbeats
        txn.rbeats += 1
        data, lanes, expected = txn.expect.beats[index]
        mask = lanes_mask(lanes)
        if not self._allowed(txn, rresp, expected):
            self.error(f"{side}: read {txn.addr:#x} len {txn.length} size {txn.size} burst {txn.burst} "
                       f"id {rid:#x} beat {index} (AR cycle {txn.cycle}): RRESP {rresp}, expected {expected}")
        elif rresp == ST_OKAY and hasattr(txn, "serial_beats"):
            row, half = txn.serial_beats[index]
            if not self.serial[PEER[side]].read_matches(row, txn.serial_first[row], rdata, mask, half):
                self.error(f"{side}: read {txn.addr:#x} id {rid:#x} beat {index}: data matches no state of "
                           f"row {row:#x} from update {txn.serial_first[row]} on")
            else:
                self.checks["serial_read"] += 1
        elif rresp == ST_OKAY and data is not None and (rdata ^ data) & mask:
            self.error(f"{side}: read {txn.addr:#x} id {rid:#x} beat {index}: data differs in lanes "
                       f"{lanes.start}..{lanes.stop - 1}")
        elif rresp != ST_OKAY and rdata & mask:
            self.error(f"{side}: read {txn.addr:#x} id {rid:#x} beat {index}: error beat with nonzero data")
        last = txn.rbeats == txn.length + 1
        if rlast != last:
            self.error(f"{side}: read {txn.addr:#x} id {rid:#x}: RLAST {rlast} on beat {index}")
        if last:
            queue.popleft()
            txn.r_cycle = cycle
            self.r_current[side] = None
            txn.status = rresp
            self._finish(txn, "r")
        else:
            self.r_current[side] = txn

    # M_AXI MONITOR AND ISSUE LATENCY

    def _m_axi_monitor(self, side, cycle, flags):
        port = self.ports[side]
        aw_valid = flags >> 7 & 1
        aw_ready = flags >> 8 & 1
        ar_valid = flags >> 9 & 1
        ar_ready = flags >> 10 & 1
        if aw_valid and port.m_aw_prev != 1:
            self._m_axi_start(side, cycle, "aw")
        if ar_valid and port.m_ar_prev != 1:
            self._m_axi_start(side, cycle, "ar")
        # 1 while a valid waits, 2 after a handshake so the next valid is new
        port.m_aw_prev = (2 if aw_ready else 1) if aw_valid else 0
        port.m_ar_prev = (2 if ar_ready else 1) if ar_valid else 0
        if not aw_ready:
            self.m_ready_low[side]["aw"] = cycle
        if not ar_ready:
            self.m_ready_low[side]["ar"] = cycle
        if aw_valid and aw_ready:
            self.m_handshake[side]["aw"] = cycle
            self.m_outstanding[side]["aw"] += 1
        if ar_valid and ar_ready:
            self.m_handshake[side]["ar"] = cycle
            self.m_outstanding[side]["ar"] += 1
        if flags >> 18 & 1:
            self.m_outstanding[side]["ar"] -= 1
        if flags >> 19 & 1:
            self.m_outstanding[side]["aw"] -= 1

    def _m_axi_start(self, side, cycle, channel):
        read = self.ports[side].read
        prefix = "m_axi_aw" if channel == "aw" else "m_axi_ar"
        addr = read(prefix + "addr")
        axid = read(prefix + "id")
        length = read(prefix + "len")
        size = read(prefix + "size")
        burst = read(prefix + "burst")
        lock = read(prefix + "lock")
        cache = read(prefix + "cache")
        prot = read(prefix + "prot")
        self.m_axi_issues[side].append((cycle, channel, addr, axid))
        self.checks["m_axi"] += 1
        if axid >> 10:
            # atomic read or write: one beat of the operand size at an aligned address
            self.checks["m_axi_atomic"] += 1
            if length != 0 or size not in (2, 3) or burst != 1 or (cache, prot) != (3, 0) or \
                    addr & ((1 << size) - 1) or addr >> 54 or (channel == "ar" and not lock):
                self.error(f"{side}: m_axi atomic {channel} {addr:#x} id {axid:#x} len {length} "
                           f"size {size} lock {lock} breaks the master rules")
            return
        if not lock:
            if (length, size, burst, cache, prot) != (1, 7, 1, 3, 0) or addr & 0xFF or addr >> 54:
                self.error(f"{side}: m_axi {channel} {addr:#x} len {length} size {size} burst {burst} "
                           f"cache {cache} prot {prot} breaks the master rules")
            if channel == "aw" and axid >> 10:
                self.error(f"{side}: m_axi AWID {axid:#x} has bit 10 set on a plain write")
            if channel == "ar" and axid >> 7:
                self.error(f"{side}: m_axi ARID {axid:#x} is not a read slot")
        queue = self.issue_queue[side][channel]
        if not queue:
            return
        entry = queue.popleft()
        r_cycle, message = entry
        reasons = []
        if self.m_handshake[side][channel] >= r_cycle + LAT_ISSUE - 1:
            reasons.append("behind an earlier request")
        if self.m_ready_low[side][channel] >= r_cycle:
            reasons.append("m_axi not ready")
        for tag, (arrival, done) in list(self.refused[side].items()):
            if done is not None and done < r_cycle - 200:
                del self.refused[side][tag]
            elif arrival < r_cycle and (done is None or done - LAT_WRITE > r_cycle + 8):
                reasons.append("behind a refused request")
        slots = self.slots[side][channel]
        slots[message["tag"]] = cycle
        history = self.slot_history[side][channel]
        history.append((cycle, len(slots)))
        busiest = max((count for when, count in history if when >= r_cycle - 1), default=0)
        if busiest >= self.m_limit:
            reasons.append("no free completer slot")
        for key, (arrival, done) in list(self.atomic_spans[side].items()):
            if done is not None and done < r_cycle - 200:
                del self.atomic_spans[side][key]
            elif arrival <= cycle and (done is None or done >= r_cycle - LAT_WRITE):
                reasons.append("atomic in progress")
                break
        blocked = bool(reasons)
        self.issue_log[side].append((r_cycle, cycle, channel, cycle - r_cycle, tuple(reasons)))
        if (addr >> 8) != (message["addr"] >> 8):
            self.error(f"{side}: m_axi {channel} {addr:#x} issued in cycle {cycle} where {message} (arrived in "
                       f"cycle {r_cycle}) was next")
            if self.debug:
                self.log.info(f"{side}: {channel} arrivals still queued "
                              f"{[(c, hex(m['addr']), m['tag']) for c, m in list(queue)[:8]]}, recent m_axi issues "
                              f"{[(c, ch, hex(a)) for c, ch, a, _ in self.m_axi_issues[side][-8:]]}")
            return
        if channel == "aw" and not lock and axid != message["src"]:
            self.error(f"{side}: m_axi AWID {axid:#x} for a write from agent {message['src']:#x}")
        latency = cycle - r_cycle
        # An earlier request of the other kind, in the same flit too, holds this one while it waits at the
        # head of REQ ingress, so it is ahead while queued or when it left ingress after this one was due.
        other = "aw" if channel == "ar" else "ar"
        arrival = getattr(message, "arrival", 0)
        ahead = any(entry[0] < r_cycle or getattr(entry[1], "arrival", 0) < arrival
                    for entry in self.issue_queue[side][other])
        earlier = self.last_issue[side][other]
        if earlier is not None and earlier[0] < arrival and earlier[1] > r_cycle + LAT_ISSUE:
            ahead = True
        self.last_issue[side][channel] = (arrival, cycle)
        if blocked or ahead or not self.issue_exact[side]:
            self.lat["issue_loose"].append(latency)
            if latency < LAT_ISSUE:
                self.error(f"{side}: {message} issued {latency} cycles after its flit, below {LAT_ISSUE}")
        else:
            self.lat["issue"].append(latency)
            if latency != LAT_ISSUE:
                self.error(f"{side}: {message} on m_axi {latency} cycles after the last beat of its "
                           f"flit (cycle {r_cycle}), expected {LAT_ISSUE}")
                if self.debug and self.issue_debug < 2:
                    self.issue_debug += 1
                    self.log.info(f"{side}: m_axi outstanding {self.m_outstanding[side]}, last handshakes "
                                  f"{self.m_handshake[side]}, recent issues "
                                  f"{[(c, ch, hex(a)) for c, ch, a, _ in self.m_axi_issues[side][-8:]]}")
                    self.log.info(f"{side}: issues in window "
                                  f"{[(c, ch, hex(a)) for c, ch, a, _ in self.m_axi_issues[side] if c >= r_cycle - 30]}")
                    for record in self.link.rx_log[side]:
                        if r_cycle - 30 <= record.cycle <= cycle:
                            self.log.info(f"{side} rx cycle {record.cycle} seq {record.flit.seq} accepted "
                                          f"{record.accepted} {record.messages}")

    # LINK LISTENERS

    def _on_tx(self, record):
        side = record.side
        flit = record.flit
        if flit.ftype == codec.FT_INIT:
            if not record.epoch_start:
                return
            self.lat_pending[side] = [p for p in self.lat_pending[side] if p[0] > record.cycle]
            if self.ports[side].link_rst is None:
                self._link_rst(side, record.cycle)
            self.nak_pending[side] = []
            self.last_new_seq[side] = None
            self.new_flits[side].clear()
            self.last_ack[side] = codec.SEQ_MOD - 1
            self._check_hold(side, record.cycle)
            return
        if flit.ftype == codec.FT_PROT and not flit.replayed:
            self.last_new_seq[side] = flit.seq
            self.new_flits[side].append((record.cycle, flit.seq))
            self._match_requests(side, record)
            for message in record.messages:
                if message.op in codec.COMPLETIONS:
                    span = self.atomic_spans[side].pop(("open", message["tag"]), None)
                    if span is not None:
                        span[1] = record.cycle
                        self.atomic_spans[side][("done", record.cycle, message["tag"])] = span
                    entry = self.refused[side].get(message["tag"])
                    if entry is not None and entry[1] is None:
                        entry[1] = record.cycle
                    for channel in ("aw", "ar"):
                        if self.slots[side][channel].pop(message["tag"], None) is not None:
                            self.slot_history[side][channel].append((record.cycle, len(self.slots[side][channel])))
        if flit.ftype == codec.FT_PROT and flit.replayed:
            self.replay_starts[side].append(record.cycle)
            self._match_replay(side, record)
        if flit.cu:
            self._credit_unit(side, record)

    def _check_hold(self, side, cycle):
        """Nothing is sent in DOWN for LINK_HOLD cycles after a link reset or LINK_EN."""
        last_reset = self.link_resets[side][-1] if self.link_resets[side] else None
        starts = [c for c in (self.enable_cycle[side], last_reset) if c is not None]
        if not starts:
            return
        waited = cycle - max(starts)
        hold = self.hold_value[side]
        self.lat["hold"].append(waited - hold)
        if waited < hold:
            self.error(f"{side}: init flit at cycle {cycle}, {waited} cycles after leaving the link reset or "
                       f"enabling the link, LINK_HOLD is {hold}")

    def _match_requests(self, side, record):
        pending = self.lat_pending[side]
        starts = self.new_flit_cycle[side]
        starts[record.flit.seq] = record.cycle
        self.seq_at_cycle[side][record.cycle] = record.flit.seq
        for message in record.messages:
            if message.op not in codec.REQUESTS:
                continue
            header_cycle = starts.get(message.first_seq, record.cycle)
            kind = "read" if message.op in codec.READS else "write"
            row = message["addr"] >> 8
            order = sorted(range(len(pending)),
                           key=lambda i: (pending[i][0] + LAT_WRITE != header_cycle or not pending[i][3], i))
            for index in order:
                entry = pending[index]
                if entry[1] == kind and entry[2] == row:
                    pending.pop(index)
                    self._piece_sent(side, record, message, entry)
                    latency = header_cycle - entry[0]
                    if entry[3] and self.write_check:
                        self.lat[kind].append(latency)
                        if latency != LAT_WRITE:
                            self.error(f"{side}: {message} header on pcs_tx {latency} cycles after its "
                                       f"s_axi handshake (cycle {entry[0]}), expected {LAT_WRITE}")
                    break
            else:
                # A piece taken before the requests were voided can still be on the wire, or leave
                # before the rst that follows takes effect, within the write latency of the void.
                voided = self.void_cycle[side]
                if voided is not None and abs(header_cycle - voided) <= LAT_WRITE:
                    self.log.info(f"{side}: {message} sent at cycle {header_cycle}, after the requests were voided")
                    continue
                self.error(f"{side}: {message} sent at cycle {header_cycle} matches no accepted request")
                if self.debug:
                    self.dump_tx(side, header_cycle - 40, header_cycle)
                    for txn in self.recent_reads[side][-12:]:
                        self.log.info(f"{side}: AR {txn.addr:#x} len {txn.length} size {txn.size} "
                                      f"burst {txn.burst} at {txn.cycle}")
                    self.log.info(f"{side}: pending {[(e[0], e[1], hex(e[2]), e[3]) for e in pending]}")
        if not self.write_check:
            return
        for entry in pending:
            due = entry[0] + LAT_WRITE
            if not entry[3] or due >= record.cycle:
                continue
            seq = self.seq_at_cycle[side].get(due)
            if seq is None:
                self.error(f"{side}: {entry[1]} of row {entry[2]:#x} accepted at cycle {entry[0]}, "
                           f"no flit starts on pcs_tx at cycle {due}")
                entry[3] = False
            elif (record.flit.seq - seq) % codec.SEQ_MOD >= 3:
                self.error(f"{side}: {entry[1]} of row {entry[2]:#x} accepted at cycle {entry[0]} "
                           f"has no header in the flit at cycle {due}")
                entry[3] = False
                if self.debug:
                    self.dump_tx(side, entry[0], entry[0] + 30)

    def _piece_sent(self, side, record, message, entry):
        pass

    def dump_tx(self, side, first, last):
        for record in self.link.tx_log[side]:
            if first <= record.cycle <= last:
                flit = record.flit
                self.log.info(f"{side} tx cycle {record.cycle} type {flit.ftype} seq {flit.seq} "
                              f"replayed {flit.replayed} {record.messages}")

    def _on_rx(self, record):
        side = record.side
        flit = record.flit
        if record.good and flit.ftype != codec.FT_INIT and self.link.booted[side]:
            if flit.nak:
                self.nak_pending[side].append((record.cycle, flit.ack))
            self.last_ack[side] = flit.ack
        for message in record.messages:
            if message.op in codec.REQUESTS:
                if self.serial is not None:
                    self.serial[side].arrive(message)
                self._arrived(side, record.cycle, message)

    def _arrived(self, side, cycle, message):
        self.arrivals[side] += 1
        message.arrival = self.arrivals[side]
        kind = {codec.OP_RD_S: "read", codec.OP_RD_L: "read"}.get(message.op, "write")
        if message.op == codec.OP_ATOM:
            self.atomic_spans[side][("open", message["tag"])] = [cycle, None]
            return
        status = self.model.completer_status(side, message["addr"] >> 8, kind, bool(message["coherent"]))
        if status != ST_OKAY or (kind == "write" and message.get("strobe") == 0):
            # refused requests still pass through the completer in order
            self.refused[side][message["tag"]] = [cycle, None]
            return
        channel = "ar" if kind == "read" else "aw"
        self.issue_queue[side][channel].append((cycle, message))

    def _match_replay(self, side, record):
        naks = self.nak_pending[side]
        while naks and naks[0][0] + T_REPLAY < record.cycle:
            self._nak_expired(side, naks.pop(0))
        if naks and naks[0][0] + T_REPLAY == record.cycle:
            nak_cycle, nak_ack = naks.pop(0)
            self.lat["replay"].append(record.cycle - nak_cycle)
            span = (self.last_ack[side] - nak_ack) % codec.SEQ_MOD
            offset = (record.flit.seq - nak_ack - 1) % codec.SEQ_MOD
            if offset > span and self.replay_check:
                self.error(f"{side}: replay after the NAK at cycle {nak_cycle} starts with flit "
                           f"{record.flit.seq}, not the oldest unacknowledged ({nak_ack + 1})")

    def _nak_expired(self, side, entry):
        # the replay set is fixed 17 cycles after the NAK, so acks up to then count
        nak_cycle, nak_ack = entry
        # A flit counts as unacknowledged from its first beat on pcs_tx, so a NAK checked before any
        # flit past its ack has started is ignored, and the flits scheduled then leave once.
        sent = [seq for cycle, seq in self.new_flits[side] if cycle <= nak_cycle + 2]
        if not sent or sent[-1] == nak_ack:
            self.checks["nak_nothing_sent"] += 1
            return
        # A flit that starts after nak_cycle + 16 was scheduled after the NAK was checked, so a NAK
        # that found nothing unacknowledged is ignored even when such a flit follows it.
        scheduled = [seq for cycle, seq in self.new_flits[side] if cycle <= nak_cycle + T_REPLAY - 8]
        last = scheduled[-1] if scheduled else None
        needed = None if last is None else (last - nak_ack) % codec.SEQ_MOD
        acked = (self.last_ack[side] - nak_ack) % codec.SEQ_MOD
        if not needed or needed <= acked < codec.SEQ_MOD // 2:
            self.checks["nak_nothing_to_replay"] += 1
            return
        if self.replay_check:
            self.error(f"{side}: NAK received at cycle {nak_cycle} (ack {nak_ack}, last sent "
                       f"{last}) has no replay starting at {nak_cycle + T_REPLAY}")

    # CREDIT RETURN

    def _credit_unit(self, side, record):
        counts = codec.unpack_credit_unit(record.flit.units[0])
        resets = self.link_resets[side]
        if resets and record.cycle <= resets[-1] + 1:
            # a flit begun before the link reset still carries the old counts
            return
        if self.free_fresh[side]:
            # entries discarded by a link reset may or may not be counted, so the first credit
            # unit after it sets the base
            self.free_fresh[side] = False
            for name in ("req", "rsp", "dat", "mgt"):
                if counts[name] > self.free_total[side][name]:
                    self.free_total[side][name] = counts[name]
                    self.free_log[side][name].clear()
        for name in ("req", "rsp", "dat", "mgt"):
            total = self.free_total[side][name]
            covered = total - ((total - counts[name]) % codec.SEQ_MOD)
            log = self.free_log[side][name]
            while log and log[0][1] <= covered:
                free_cycle, _ = log.popleft()
                latency = record.cycle - free_cycle
                self.lat["credit"].append(latency)
                if latency > CREDIT_BOUND and self.credit_check:
                    self.error(f"{side}: {name} credit freed at cycle {free_cycle} first returned at "
                               f"cycle {record.cycle}, {latency} cycles")
            self.free_covered[side][name] = max(self.free_covered[side][name], covered)

    def _credit_overdue(self, side, cycle):
        for name, log in self.free_log[side].items():
            if log and cycle - log[0][0] > CREDIT_BOUND + 8:
                free_cycle, _ = log.popleft()
                self.error(f"{side}: {name} credit freed at cycle {free_cycle} not returned by cycle {cycle}")
                log.clear()

    # REGISTERS

    async def csr_write(self, side, addr, value):
        await self.apb[side].write(addr, value.to_bytes(4, "little"))
        if addr == R_LINK_HOLD:
            self.hold_value[side] = value & 0xFFFF
        if addr == R_CTRL and value & CTRL_LINK_EN:
            if self.enable_cycle[side] is None:
                # the write took effect in the access cycle, one before pready was seen
                self.enable_cycle[side] = self.now(side) - 1
        elif addr == R_CTRL:
            self.enable_cycle[side] = None

    async def csr_read(self, side, addr):
        data = await self.apb[side].read(addr)
        return int.from_bytes(data, "little") if isinstance(data, (bytes, bytearray)) else int(data)

    async def set_window(self, side, index, window):
        await self.csr_write(side, R_WIN_INDEX, index)
        await self.csr_write(side, R_WIN_BASE_LO, window.base & 0xFFFFFF00)
        await self.csr_write(side, R_WIN_BASE_HI, (window.base >> 32) & 0x3FFFFF)
        await self.csr_write(side, R_WIN_LIMIT_LO, window.limit & 0xFFFFFF00)
        await self.csr_write(side, R_WIN_LIMIT_HI, (window.limit >> 32) & 0x3FFFFF)
        await self.csr_write(side, R_WIN_CTRL, window.ctrl)
        self.model.set_window(side, index, window)

    async def program_windows(self, side, windows=WINDOWS):
        for index, window in enumerate(windows):
            await self.set_window(side, index, window)

    async def link_state_of(self, side):
        return (await self.csr_read(side, R_STATUS)) & 7

    async def wait_active(self, side, limit=20000):
        start = self.now(side)
        while self.now(side) - start < limit:
            if await self.link_state_of(side) == LINK_ACTIVE:
                return self.now(side) - start
            await self.cycles(16, side)
        raise AssertionError(f"{side}: link not ACTIVE after {limit} cycles")

    async def enable_link(self, root="a", windows=True, fill=True, stagger=0):
        if windows:
            for side in ("a", "b"):
                await self.program_windows(side)
        if fill:
            self.fill_memory()
        for side in ("a", "b"):
            if side == root:
                await self.csr_write(side, R_AGENT, AGENT[root] | AGENT[PEER[root]] << 16)
            if self.link_hold is not None:
                await self.csr_write(side, R_LINK_HOLD, self.link_hold)
        for side in ("a", "b"):
            await self.csr_write(side, R_CTRL, CTRL_LINK_EN | (CTRL_ROOT if side == root else 0))
            if stagger:
                await self.cycles(stagger, side)

    async def bring_up(self, root="a", windows=True, fill=True):
        await self.enable_link(root, windows, fill)
        for side in ("a", "b"):
            await self.wait_active(side)
        for side in ("a", "b"):
            self.link_state[side] = LINK_ACTIVE
            status = await self.csr_read(side, R_STATUS)
            agent = status >> 4 & 0x3FF
            if agent != AGENT[side]:
                self.error(f"{side}: STATUS.AGENT_ID {agent:#x}, expected {AGENT[side]:#x}")

    def fill_memory(self, regions=("rw", "ro", "wo", "none", "noncoh", "shadow", "under", "high"), span=0x10000):
        for side in ("a", "b"):
            for name in regions:
                base, limit = MAP[name]
                size = min(span, limit - base + 1)
                data = self.rng.randbytes(size)
                self.mem[side].mem.write(base, data)
                self.model.memory[side].write(base, data)

    def remote(self, side, raddr):
        return AGENT[PEER[side]] << 54 | raddr

    def memory_backpressure(self, side, rng, prob):
        def gen():
            while True:
                yield rng.random() < prob
        slave = self.slave[side]
        if isinstance(slave, ExclusiveRam):
            slave.set_backpressure(prob, prob)
            self.issue_exact[side] = not prob
            return
        for channel in (slave.write_if.aw_channel, slave.write_if.w_channel, slave.write_if.b_channel,
                        slave.read_if.ar_channel, slave.read_if.r_channel):
            if prob:
                channel.set_pause_generator(gen())
            else:
                # clearing the generator leaves the last pause value in place
                channel.clear_pause_generator()
                channel.pause = False
        self.issue_exact[side] = not prob

    def void_requester(self, side):
        """Forget the side's own requests, as when its rst is asserted."""
        requester = self.req[side]
        for source in (requester.aw, requester.w, requester.ar):
            source.clear()
        for kind in requester.infos:
            for info in requester.infos[kind]:
                if info is not None:
                    info.release()
            requester.infos[kind].clear()
        for queues in (self.b_expect[side], self.r_expect[side]):
            for queue in queues.values():
                for txn in queue:
                    if txn.info is not None:
                        txn.info.release()
                    txn.done = True
                queue.clear()
        self.aw_open[side].clear()
        self.r_current[side] = None
        self.outstanding[side] = 0
        self.lat_pending[side] = []
        self.void_cycle[side] = self.now(side)
        peer = PEER[side]
        for row in self.touched_rows[peer]:
            self.unknown_rows[peer].add(row)

    # END OF TEST

    async def drain(self, limit=100000):
        start = self.now()
        while self.now() - start < limit:
            if all(self.outstanding[s] == 0 and self.req[s].idle() for s in ("a", "b")):
                return
            await self.cycles(32)
        for side in ("a", "b"):
            self.error(f"{side}: {self.outstanding[side]} requests never completed")
            for axid, queue in list(self.b_expect[side].items()) + list(self.r_expect[side].items()):
                for txn in list(queue)[:3]:
                    self.error(f"{side}:   {txn.kind} {txn.addr:#x} id {axid:#x} from cycle {txn.cycle}")

    def resync_unknown(self):
        """Adopt the memory contents of rows that a reset left undetermined."""
        for side in ("a", "b"):
            for row in self.unknown_rows[side]:
                self.model.memory[side].write(row << 8, self.mem[side].mem.read(row << 8, 256))
            self.unknown_rows[side].clear()

    def compare_memory(self):
        for side in ("a", "b"):
            mismatches = 0
            for row in sorted(self.touched_rows[side]):
                if row in self.unknown_rows[side]:
                    continue
                memory = self.serial[side].memory if self.serial is not None else self.model.memory[side]
                want = memory.read(row << 8, 256)
                got = self.mem[side].mem.read(row << 8, 256)
                if want != got:
                    mismatches += 1
                    if mismatches <= 4:
                        first = next(i for i in range(256) if want[i] != got[i])
                        self.error(f"{side}: memory row {row:#x} differs from byte {first}")
            self.checks["rows"] += len(self.touched_rows[side])

    async def finish(self, drain=True, memory=True, balanced=True):
        if drain:
            await self.drain()
            await self.cycles(400)
        if memory:
            self.compare_memory()
        for text in self.link.errors:
            self.errors.append(f"link: {text}")
        for text in self.audit.errors[:10]:
            self.errors.append(f"credits: {text}")
        if balanced:
            for text in self.audit.balanced():
                self.errors.append(f"credits at rest: {text}")
        for side in ("a", "b"):
            for name, log in self.free_log[side].items():
                if log and self.credit_check:
                    self.errors.append(f"{side}: {len(log)} {name} credits freed and never returned")
        self.watchdog.stop()
        self.report()
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")

    def report(self):
        for name, values in self.lat.items():
            if values:
                self.log.info(f"figure {name}: n={len(values)} min={min(values)} max={max(values)}")
        self.log.info(f"checks {dict(self.checks)}")
        for side in ("a", "b"):
            direction = self.link.dirs[side]
            self.log.info(f"link {side}->{PEER[side]}: {direction.counts}, elastic max {direction.elastic_max}, "
                          f"longest flit-to-flit gap {self.link.quiet_max[side]}, init echoes "
                          f"{self.link.echoes[side]}")
