import logging
import random
import sys
from collections import defaultdict
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from cocotbext.apb import ApbBus, ApbMaster

HERE = Path(__file__).resolve().parent
for folder in (HERE.parent / "top", HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from gsl_axiram import ExclusiveRam  # noqa: E402
from gsl_env import (  # noqa: E402
    CTRL_LINK_EN, CTRL_LINK_RESET, R_CTRL, R_LINK_HOLD, R_STATUS, R_WIN_BASE_HI, R_WIN_BASE_LO, R_WIN_CTRL,
    R_WIN_INDEX, R_WIN_LIMIT_HI, R_WIN_LIMIT_LO, Requester, quiet_gc, reader,
)
from gsl_model import GslModel, SparseBytes, Window  # noqa: E402
from gsl_tb import CycleWatchdog  # noqa: E402
from switch_model import ENDPOINT, SWITCH, Switch  # noqa: E402

SIDES = ("a", "b", "c")
AGENTS = {"a": 0x011, "b": 0x022, "c": 0x033}
PERIOD_PS = 2500
LINK_ACTIVE = 4
WINDOW = Window(0x000000, 0x3FFFFF)

# MONITOR VECTOR
MON_TX_VALID = 1
MON_B = 1 << 2
MON_R = 1 << 3
MON_RLAST = 1 << 4
MON_RST = 1 << 5


class Handle:
    """One s_axi transaction of a test; B and R are matched by ID in issue order."""

    def __init__(self, env, side, kind, axid, b_index=None, r_index=None):
        self.env = env
        self.side = side
        self.kind = kind
        self.axid = axid
        self.b_index = b_index
        self.r_index = r_index
        self.issued = env.cycle

    @property
    def done(self):
        if self.b_index is not None and len(self.env.b_seen[self.side][self.axid]) <= self.b_index:
            return False
        if self.r_index is not None and len(self.env.r_bursts[self.side][self.axid]) <= self.r_index:
            return False
        return True

    @property
    def bresp(self):
        return self.env.b_seen[self.side][self.axid][self.b_index][1]

    @property
    def beats(self):
        return self.env.r_bursts[self.side][self.axid][self.r_index]

    async def wait(self, limit=50000):
        start = self.env.cycle
        while not self.done:
            if self.env.cycle - start > limit:
                raise AssertionError(f"{self.side}: {self.kind} id {self.axid:#x} issued at cycle {self.issued} "
                                     f"not complete after {limit} cycles")
            await self.env.cycles(4)
        return self


class SwitchEnv:
    """Three instances, each an endpoint on its own port of the Python switch."""

    def __init__(self, dut, seed=1, layout=1, delay=8, mem_latency=8, watchdog=150000, grant=None):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.layout = layout
        self.tags = 64 if layout else 512
        self.hazard_entries = 8 if layout else 32
        self.switch = Switch(SIDES, AGENTS, delay=delay, seed=seed, log=self.log)
        for port in self.switch.ports.values():
            port.grant.update(grant or {})
        self.model = GslModel()
        self.model.windows = {side: [] for side in SIDES}
        self.model.memory = {side: SparseBytes() for side in SIDES}
        self.model.error_rows = {side: set() for side in SIDES}
        self.mem_latency = mem_latency
        self.watchdog_cycles = watchdog
        self.cycle = 0
        self.errors = []
        self.req = {}
        self.apb = {}
        self.ram = {}
        self.b_seen = {side: defaultdict(list) for side in SIDES}
        self.r_bursts = {side: defaultdict(list) for side in SIDES}
        self.r_open = {side: defaultdict(list) for side in SIDES}
        self.b_issued = {side: defaultdict(int) for side in SIDES}
        self.r_issued = {side: defaultdict(int) for side in SIDES}
        self.in_reset = {side: False for side in SIDES}

    # SETUP

    async def start(self, reset_cycles=8):
        quiet_gc()
        dut = self.dut
        for side in SIDES:
            for name in (f"cocotb.tb_switch.{side}_s_axi", f"cocotb.tb_switch.{side}_m_axi",
                         f"cocotb.apb_host.{side}_s_apb"):
                logging.getLogger(name).setLevel(logging.WARNING)
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start(start_high=False))
        for side in SIDES:
            sig = self.sig(side)
            sig("rst").value = 1
            for name in ("pcs_rx_valid", "pcs_rx_sof", "pcs_rx_err", "pcs_rx_data", "s_apb_psel",
                         "s_apb_penable", "s_axi_awvalid", "s_axi_wvalid", "s_axi_arvalid", "s_axi_bready",
                         "s_axi_rready"):
                sig(name).value = 0
            sig("pcs_link_up").value = 1
            self.req[side] = Requester(dut, side, dut.clk, drain=False)
            self.apb[side] = ApbMaster(ApbBus.from_prefix(dut, f"{side}_s_apb"), dut.clk)
            self.apb[side].log.setLevel(logging.WARNING)
            self.ram[side] = ExclusiveRam(dut, f"{side}_m_axi", dut.clk, sig("rst"), latency=self.mem_latency,
                                          seed=self.rng.getrandbits(32))
        cocotb.start_soon(self._cycle_loop())
        self.watchdog = CycleWatchdog(dut.clk, self.watchdog_cycles)
        await ClockCycles(dut.clk, reset_cycles)
        for side in SIDES:
            self.sig(side)("rst").value = 0
        await RisingEdge(dut.clk)

    def sig(self, side):
        return lambda name: getattr(self.dut, f"{side}_{name}")

    def error(self, text):
        self.errors.append(text)
        self.log.error(text)

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    # CYCLE LOOP

    async def _cycle_loop(self):
        edge = RisingEdge(self.dut.clk)
        settle = ReadOnly()
        handles = {side: {name: getattr(self.dut, f"{side}_{name}") for name in (
            "mon", "pcs_rx_valid", "pcs_rx_sof", "pcs_rx_data", "pcs_rx_err", "pcs_tx_data", "s_axi_bid",
            "s_axi_bresp", "s_axi_rid", "s_axi_rdata", "s_axi_rresp")} for side in SIDES}
        read_mon = {side: reader(handles[side]["mon"]) for side in SIDES}
        read_tx_data = {side: reader(handles[side]["pcs_tx_data"]) for side in SIDES}
        driven = {side: False for side in SIDES}
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle
            time = get_sim_time("step")
            if not cycle & 63:
                for requester in self.req.values():
                    requester.clear_responses()
            for side in SIDES:
                port = self.switch.ports[side]
                link = port.link
                h = handles[side]
                beat = link.next_rx(ENDPOINT, cycle, time)
                if beat is not None:
                    h["pcs_rx_valid"].value = 1
                    h["pcs_rx_sof"].value = beat.sof
                    h["pcs_rx_data"].value = beat.data
                    h["pcs_rx_err"].value = beat.err
                    driven[side] = True
                elif driven[side]:
                    h["pcs_rx_valid"].value = 0
                    h["pcs_rx_sof"].value = 0
                    h["pcs_rx_err"].value = 0
                    driven[side] = False
                inbound = link.next_rx(SWITCH, cycle, time)
                if inbound is not None:
                    port.receive(cycle, inbound)
                valid, sof, data = port.transmit(cycle)
                if valid:
                    link.sample_tx(SWITCH, cycle, time, valid, sof, lambda value=data: value)
                else:
                    link.tx_quiet(SWITCH, cycle)
            await settle
            for side in SIDES:
                h = handles[side]
                link = self.switch.ports[side].link
                flags = read_mon[side]()
                if flags & MON_RST:
                    self.in_reset[side] = True
                    link.sample_tx(ENDPOINT, cycle, 0, 0, 0, None, reset=True)
                    continue
                self.in_reset[side] = False
                if flags & MON_TX_VALID:
                    link.sample_tx(ENDPOINT, cycle, time, 1, flags >> 1 & 1, read_tx_data[side])
                else:
                    link.tx_quiet(ENDPOINT, cycle)
                if flags & MON_B:
                    self.b_seen[side][int(h["s_axi_bid"].value)].append((cycle, int(h["s_axi_bresp"].value)))
                if flags & MON_R:
                    rid = int(h["s_axi_rid"].value)
                    self.r_open[side][rid].append((int(h["s_axi_rdata"].value), int(h["s_axi_rresp"].value)))
                    if flags & MON_RLAST:
                        self.r_bursts[side][rid].append(self.r_open[side].pop(rid))

    # REGISTERS

    async def csr_write(self, side, addr, value):
        await self.apb[side].write(addr, value.to_bytes(4, "little"))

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

    async def bring_up(self, sides=SIDES, hold=128, limit=30000, windows=True, config=None):
        for side in sides:
            if windows:
                await self.set_window(side, 0, WINDOW)
            await self.csr_write(side, R_LINK_HOLD, hold)
            for addr, value in (config or {}).get(side, ()):
                await self.csr_write(side, addr, value)
            await self.csr_write(side, R_CTRL, CTRL_LINK_EN)
        for side in sides:
            await self.wait_active(side, limit)
        for side in sides:
            status = await self.csr_read(side, R_STATUS)
            agent = status >> 4 & 0x3FF
            if agent != AGENTS[side]:
                self.error(f"{side}: STATUS.AGENT_ID {agent:#x}, the switch granted {AGENTS[side]:#x}")

    async def wait_active(self, side, limit=30000):
        start = self.cycle
        while self.cycle - start < limit:
            if (await self.csr_read(side, R_STATUS)) & 7 == LINK_ACTIVE and self.switch.ports[side].active:
                return self.cycle - start
            await self.cycles(32)
        raise AssertionError(f"{side}: link not ACTIVE after {limit} cycles")

    async def link_reset(self, side):
        await self.csr_write(side, R_CTRL, CTRL_LINK_EN | CTRL_LINK_RESET)

    # MEMORY

    def fill(self, side, addr, data):
        self.ram[side].mem.write(addr, data)
        self.model.memory[side].write(addr, data)

    def peek(self, side, addr, length):
        return self.ram[side].mem.read(addr, length)

    # S_AXI REQUESTS

    def remote(self, dst, raddr):
        return AGENTS[dst] << 54 | raddr

    def write(self, side, dst, raddr, beats, awid, size=7, atop=0, length=None):
        returns = atop >> 4 in (0b10, 0b11)
        handle = Handle(self, side, "atomic" if atop else "write", awid, b_index=self.b_issued[side][awid],
                        r_index=self.r_issued[side][awid] if returns else None)
        self.b_issued[side][awid] += 1
        if returns:
            self.r_issued[side][awid] += 1
        self.req[side].write(self.remote(dst, raddr), beats, awid=awid, size=size, atop=atop, length=length)
        return handle

    def read(self, side, dst, raddr, arid, length=1, size=7):
        handle = Handle(self, side, "read", arid, r_index=self.r_issued[side][arid])
        self.r_issued[side][arid] += 1
        self.req[side].read(self.remote(dst, raddr), length=length, arid=arid, size=size)
        return handle

    def forget(self, side):
        """Drop the books of a side whose rst was asserted; its transactions are gone."""
        self.b_seen[side].clear()
        self.r_bursts[side].clear()
        self.r_open[side].clear()
        self.b_issued[side].clear()
        self.r_issued[side].clear()
        requester = self.req[side]
        for source in (requester.aw, requester.w, requester.ar):
            source.clear()
        for queue in requester.infos.values():
            queue.clear()

    # END OF TEST

    async def finish(self, balanced=False):
        await self.cycles(200 + max(port.return_delay for port in self.switch.ports.values()))
        if balanced:
            # A credit unit lost just before the link went quiet is sent again only by the idle
            # flit that follows 255 quiet cycles.
            for _ in range(40):
                if not any(port.audit.balanced() for port in self.switch.ports.values()):
                    break
                await self.cycles(16)
            for side in SIDES:
                for text in self.switch.ports[side].audit.balanced():
                    self.error(f"port {side} credits at rest: {text}")
        for side in SIDES:
            for books, seen, what in ((self.b_issued, self.b_seen, "B"), (self.r_issued, self.r_bursts, "R burst")):
                for axid, count in books[side].items():
                    if len(seen[side][axid]) != count:
                        self.error(f"{side}: {len(seen[side][axid])} {what} with ID {axid:#x} for {count} requests")
        for text in self.switch.errors[:20]:
            self.errors.append(f"switch: {text}")
        self.watchdog.stop()
        for side in SIDES:
            port = self.switch.ports[side]
            self.log.info(f"port {side}: {port.counts}, memory {self.ram[side].counts}, ingress peak {port.peak}")
        for text in self.errors[:12]:
            self.log.info(f"error: {text}")
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")
