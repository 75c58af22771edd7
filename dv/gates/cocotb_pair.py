import json
import os
import random
import re
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from cocotb_top import LAYOUT, SEED, atomic_beat, full_row
from gsl_atomicmodel import ATOP_COMPARE, ATOP_LOAD, ATOP_SWAP
from gsl_env import Env
from gsl_model import ST_OKAY

ROOT = Path(__file__).resolve().parents[2]
BENCH = Path(os.environ.get("GSL_GATES_BENCH", ROOT / "dv" / "top" / "tb_pair.v"))
UNIT = os.environ.get("GSL_GATES_UNIT", "")
UNIT_CONTROL = os.environ.get("GSL_GATES_CONTROL", "").split()
UNIT_INPUTS = os.environ.get("GSL_GATES_INPUTS", "").split()
REPORT = os.environ.get("GSL_GATES_REPORT")
INPUT = re.compile(r"^\s*input\s+wire\s*(?:\[[^\]]*\])?\s*(\w+)", re.M)
OUTPUT = re.compile(r"^\s*output\s+wire\s*(?:\[[^\]]*\])?\s*(\w+)", re.M)
CONTROL = re.compile(r"(valid|ready)$|^pcs_tx_sof$|^s_apb_pslverr$|^irq$|^err_(cor|uncor)$")
REG = re.compile(r"\breg\b\s*(?:signed\s*)?(?:\[[^\]]*\]\s*)?(\w+)")
PERIOD_PS = 2500
RESET_CYCLES = 4
WATCHDOG_CYCLES = 12000
DRAIN_CYCLES = 2000
SYNC_DELAY = 100
SYNC_K = 9
SYNC_EXCHANGES = 6
FIRST_UNKNOWN = []

# Fields that must be known while their valid is high
PAYLOAD = {
    "s_axi_bvalid": ("s_axi_bid", "s_axi_bresp"),
    "s_axi_rvalid": ("s_axi_rid", "s_axi_rresp", "s_axi_rlast"),
    "m_axi_awvalid": ("m_axi_awid", "m_axi_awaddr", "m_axi_awlen", "m_axi_awsize", "m_axi_awburst",
                      "m_axi_awlock", "m_axi_awcache", "m_axi_awprot", "m_axi_awuser"),
    "m_axi_wvalid": ("m_axi_wstrb", "m_axi_wlast"),
    "m_axi_arvalid": ("m_axi_arid", "m_axi_araddr", "m_axi_arlen", "m_axi_arsize", "m_axi_arburst",
                      "m_axi_arlock", "m_axi_arcache", "m_axi_arprot", "m_axi_aruser"),
    "pcs_tx_valid": ("pcs_tx_sof", "pcs_tx_data"),
}


async def reset_from_x(dut):
    """Clock both instances in reset before the environment starts.

    Icarus starts every flip-flop at X, and the cocotbext-axi sinks sample their valid
    inputs from the first clock edge on, so the outputs must be known by then. The clocks
    are toggled here by hand because the environment starts its own clock drivers.
    """
    for name in INPUT.findall(BENCH.read_text()):
        getattr(dut, name).value = 1 if name.endswith(("_rst", "_link_up")) else 0
    for _ in range(RESET_CYCLES):
        await Timer(PERIOD_PS // 2, unit="ps")
        dut.a_clk.value = 1
        dut.b_clk.value = 1
        await Timer(PERIOD_PS // 2, unit="ps")
        dut.a_clk.value = 0
        dut.b_clk.value = 0


def declared_regs():
    """Names declared as reg in each RTL module."""
    regs = {}
    for path in (ROOT / "rtl").glob("*.v"):
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", path.read_text(), flags=re.S)
        for body in re.findall(r"\bmodule\s+\w+.*?\bendmodule\b", text, flags=re.S):
            name = re.match(r"module\s+(\w+)", body).group(1)
            regs[name] = set(REG.findall(body))
    return regs


def power_up(instance, rng):
    """Give every unknown reg and memory word of an RTL instance a random value.

    Verilator starts the RTL tests from random values, and Icarus from X. Tables
    that need no reset (their entries are only trusted behind a reset valid bit)
    read as X in Icarus and stall the pair, so the RTL instance is brought to the
    same start as in Verilator. Nets are left alone, as their drivers set them.
    The netlist unit (a gates_* module) is skipped, so it keeps its X start.
    """
    regs = declared_regs()
    count = 0

    def visit(scope, module):
        nonlocal count
        for handle in scope:
            kind = type(handle).__name__
            if kind in ("HierarchyObject", "HierarchyArrayObject"):
                definition = handle._def_name if kind == "HierarchyObject" else ""
                if definition.startswith("gates_"):
                    continue
                visit(handle, definition if definition in regs else module)
            elif handle._name not in regs.get(module, ()):
                continue
            elif kind == "ArrayObject":
                for word in handle:
                    if not word.value.is_resolvable:
                        word.value = rng.getrandbits(len(word))
                        count += 1
            elif kind in ("LogicObject", "LogicArrayObject", "PackedObject"):
                if not handle.value.is_resolvable:
                    handle.value = rng.getrandbits(len(handle))
                    count += 1
    visit(instance, "gsl_top")
    return count


def unknown_bytes(data, strobe):
    """Byte lanes written by a W beat that carry an X or Z bit."""
    text = str(data)[::-1]
    lanes = []
    for lane in range(len(text) // 8):
        if strobe >> lane & 1 and not set(text[8 * lane:8 * lane + 8]) <= {"0", "1"}:
            lanes.append(lane)
    return lanes


async def watch_unknowns(dut, side):
    """Fail at the first cycle with an unknown control output or an unknown field of a valid transfer."""
    outputs = OUTPUT.findall((ROOT / "rtl" / "gsl_top.v").read_text())
    tb_names = {handle._name for handle in dut}
    control = [name for name in outputs if CONTROL.search(name) and f"{side}_{name}" in tb_names]

    def sig(name):
        return getattr(dut, f"{side}_{name}")
    clk = sig("clk")
    rst = sig("rst")
    cycle = 0
    while True:
        await RisingEdge(clk)
        await ReadOnly()
        cycle += 1
        if rst.value.is_resolvable and int(rst.value):
            continue
        bad = [name for name in control if not sig(name).value.is_resolvable]
        for valid, fields in PAYLOAD.items():
            if str(sig(valid).value) == "1":
                bad += [name for name in fields if not sig(name).value.is_resolvable]
        if str(sig("m_axi_wvalid").value) == "1" and sig("m_axi_wstrb").value.is_resolvable:
            lanes = unknown_bytes(sig("m_axi_wdata").value, int(sig("m_axi_wstrb").value))
            if lanes:
                bad.append(f"m_axi_wdata lanes {lanes[0]}..{lanes[-1]}")
        if bad:
            FIRST_UNKNOWN.append(f"{side}: unknown after reset in cycle {cycle}: {', '.join(bad)}")
            raise AssertionError(FIRST_UNKNOWN[-1])


def find(scope, path):
    for name in path.split("."):
        if name:
            scope = getattr(scope, name)
    return scope


class UnitWatch:
    """Records every cycle after rst in which a control output of the netlist unit is X or Z.

    With no unit named, the unit is the whole of instance A, and its control
    outputs may be those of its unit instances (u_cpl.cp_timeout).
    """

    def __init__(self, dut):
        self.unit = find(dut.u_a, UNIT)
        self.label = UNIT or "u_a"
        self.ports = [find(self.unit, name) for name in UNIT_CONTROL]
        self.cycles = 0
        self.unknown = []
        self.names = {}
        self.sources = []
        self.inputs = []

    async def run(self):
        rst = self.unit.rst
        while True:
            await RisingEdge(self.unit.clk)
            await ReadOnly()
            if not rst.value.is_resolvable:
                self.names.setdefault("rst", self.cycles)
                continue
            if int(rst.value):
                continue
            self.cycles += 1
            bad = [name for name, port in zip(UNIT_CONTROL, self.ports) if not port.value.is_resolvable]
            if bad:
                if not self.unknown:
                    self.unknown.append((self.cycles, bad))
                    self.sources = self.unknown_sources()
                    self.inputs = [name for name in UNIT_INPUTS
                                   if not find(self.unit, name).value.is_resolvable]
                for name in bad:
                    self.names.setdefault(name, self.cycles)

    def unknown_sources(self):
        """Flip-flops and macros of the unit whose outputs are unknown, by instance name.

        The pins are found by iterating each cell, because a look-up by name fails
        under the escaped, dotted instance names of a flattened netlist. Cells
        inside a netlist module instance are named instance/cell.
        """
        names = []

        def visit(scope, prefix):
            for handle in scope:
                if type(handle).__name__ != "HierarchyObject":
                    continue
                if handle._def_name.startswith("gates_"):
                    visit(handle, f"{prefix}{handle._name}/")
                    continue
                if not handle._def_name.startswith(("DFF", "fake")):
                    continue
                try:
                    pins = [pin for pin in handle if pin._name in ("Q", "QN", "rd_out")]
                    if any(not pin.value.is_resolvable for pin in pins):
                        names.append(prefix + handle._name)
                except (AttributeError, ValueError) as error:
                    names.append(f"{prefix}{handle._name} (not read: {error})")
        visit(self.unit, "")
        return names

    def snapshot(self):
        """Control outputs of the unit unknown now, in or out of rst."""
        bad = [name for name, port in zip(UNIT_CONTROL, self.ports) if not port.value.is_resolvable]
        return f"rst {self.unit.rst.value}, unknown now: {', '.join(bad) or 'none'}"

    def problem(self):
        if not self.names:
            return ""
        first = ", ".join(f"{name} (cycle {cycle})" for name, cycle in sorted(self.names.items(),
                                                                               key=lambda item: item[1]))
        return f"unknown control outputs of {self.label} after rst: {first}"


async def gate_start(dut):
    """Reset from X, the RTL start of the Verilator tests, and the monitors."""
    await reset_from_x(dut)
    rng = random.Random(SEED)
    for side in ("a", "b"):
        instance = getattr(dut, f"u_{side}")
        dut._log.info(f"{side}: {power_up(instance, rng)} unknown regs and memory words set at random")
    watch = UnitWatch(dut)
    if len(watch.ports) != len(UNIT_CONTROL) or not watch.ports:
        raise AssertionError(f"control outputs of {watch.label} not found: {UNIT_CONTROL}")
    dut._log.info(f"{watch.label}: watching {len(watch.ports)} control outputs: {' '.join(UNIT_CONTROL)}")
    cocotb.start_soon(watch.run())
    for side in ("a", "b"):
        cocotb.start_soon(watch_unknowns(dut, side))
    return watch


async def gate_test(dut, body):
    """Runs one test body and writes the row report, failing on the test or on an unknown output."""
    report = {"cycles": 0}
    watch = None
    try:
        watch = await gate_start(dut)
        await body(dut)
    except BaseException as error:
        # A monitor's failure reaches the test as a cancellation, so its message is taken instead.
        report["error"] = FIRST_UNKNOWN[0] if FIRST_UNKNOWN else f"{type(error).__name__}: {error}"
        if watch is not None:
            report["at_failure"] = watch.snapshot()
            report["at_failure_sources"] = len(watch.unknown_sources())
        raise
    finally:
        if watch is not None:
            report["cycles"] = watch.cycles
            report["unknown"] = watch.problem()
            report["unknown_sources"] = watch.sources
            report["first_unknown"] = watch.unknown[0][1] if watch.unknown else []
            report["unknown_inputs"] = watch.inputs
            if watch.problem() and "error" not in report:
                report["error"] = watch.problem()
        if REPORT:
            Path(REPORT).write_text(json.dumps(report, indent=1))
    if watch.problem():
        raise AssertionError(watch.problem())


async def drain(env):
    await env.drain(limit=DRAIN_CYCLES)
    if env.errors:
        raise AssertionError(f"{len(env.errors)} errors, first: {env.errors[0]}")


# SHORT TRAFFIC
# Reads, writes and atomics over the link after bring-up, one at a time so that the
# model gives every expected value.

async def traffic(env):
    rng = random.Random(5)
    base = 0x2000
    for side in ("a", "b"):
        req = env.req[side]

        def at(raddr):
            return env.remote(side, raddr)

        # WRITES
        req.write(at(base), full_row(rng), awid=1)
        req.write(at(base + 0x108), [(rng.getrandbits(1024), ((1 << 128) - 1) & ~0xFF) for _ in range(3)], awid=2)
        req.write(at(base + 0x2C4), [(rng.getrandbits(1024), 0xF << 0x44)], awid=3, size=2)
        await drain(env)

        # READS, the last of a row that only the fill at bring-up wrote
        req.read(at(base), length=1, arid=1)
        req.read(at(base + 0x108), length=2, arid=2)
        req.read(at(base + 0x2C4), length=0, arid=3, size=2)
        req.read(at(base + 0x400), length=1, arid=4)
        await drain(env)

        # ATOMICS
        for raddr, atop, size, value, swap in (
                (base + 0x10, ATOP_LOAD | 0, 3, rng.getrandbits(64), 0),
                (base + 0x24, ATOP_SWAP, 2, rng.getrandbits(32), 0),
                (base + 0x30, ATOP_COMPARE, 3, rng.getrandbits(32), rng.getrandbits(32))):
            req.write(at(raddr), [atomic_beat(rng, raddr, atop, size, value, swap)], awid=0x40, size=size,
                      atop=atop)
            await drain(env)
        req.read(at(base), length=0, arid=5)
        await drain(env)
        env.log.info(f"{side}: traffic done at cycle {env.now()}")


def check_atomics(env):
    for side in ("a", "b"):
        atomics = sum(1 for txn in env.completed[side] if txn.atop and txn.status == ST_OKAY)
        if atomics != 3:
            raise AssertionError(f"{side}: {atomics} of 3 atomics completed OKAY")
    if not env.checks["rows"]:
        raise AssertionError("no memory row compared")


@cocotb.test()
async def short_traffic(dut):
    async def body(dut):
        env = Env(dut, seed=SEED, layout=LAYOUT, exclusive=True, watchdog=WATCHDOG_CYCLES)
        await env.start()
        await env.bring_up()
        env.log.info(f"link up in both directions at cycle {env.now()}")
        await traffic(env)
        await env.finish()
        check_atomics(env)
    await gate_test(dut, body)


# TIME SYNC
# Exchanges at the shortest path delay of the specification's range. The timebases
# are compared from the third exchange on.

@cocotb.test()
async def sync_exchange(dut):
    import cocotb_time

    async def body(dut):
        bench = cocotb_time.TimeBench(dut, delay=SYNC_DELAY, ppm=100, k=SYNC_K)
        await bench.start()
        await bench.bring_up()
        await bench.until_done(SYNC_EXCHANGES, "agreement")
        if bench.compare.checked < 10:
            bench.error(f"only {bench.compare.checked} comparator samples after the third exchange")
        await bench.check_counters()
        bench.report()
        bench.finish()
    await gate_test(dut, body)


# REGISTERS

@cocotb.test()
async def register_fields(dut):
    import cocotb_regs

    await gate_test(dut, cocotb_regs.register_fields.func)


# COHERENT BUILD
# The same traffic with snoops, snoop responses and GOs both ways, some to one line.

@cocotb.test()
async def coh_traffic(dut):
    from gsl_cohagent import CohEnv

    async def body(dut):
        env = CohEnv(dut, coherent=True, seed=SEED, layout=LAYOUT, exclusive=True, watchdog=WATCHDOG_CYCLES)
        await env.start()
        await env.bring_up()
        env.log.info(f"link up in both directions at cycle {env.now()}")
        line = (0x9000 >> 6) & ((1 << 48) - 1)
        for side in ("a", "b"):
            agent = env.agent[side]
            for channel in ("go", "snp", "srsp", "go", "snp"):
                agent.send(channel, line)
        if not await env.coh_drain(limit=DRAIN_CYCLES):
            raise AssertionError("coherence messages not all delivered")
        await traffic(env)
        await env.finish()
        check_atomics(env)
    await gate_test(dut, body)
