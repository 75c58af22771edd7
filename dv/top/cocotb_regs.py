import os
import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import gsl_cases
import gsl_codec as codec
from gsl_apb import ApbPort
from gsl_env import Env
from gsl_regmodel import (
    COR_BITS, RO, RW, UNCOR_BITS, W1C, W1P, WC, WINDOW_DATA, WINDOW_ENTRY, Build, RegModel, table,
)

LAYOUT = int(os.environ.get("GSL_LAYOUT", "1"))
COHERENT = int(os.environ.get("GSL_COHERENT", "0"))

APB_SPACE = 0x1000
LATCHED = ("TB_NS_LO", "TB_NS_HI")

# correctable and uncorrectable status bits used below
BAD_FLIT = 0
REPLAY = 1
LINK_DOWN = 4

# cycles allowed for irq to follow a status or mask write
IRQ_SLACK = 2


class RegBench:
    """One register file per side, checked against its model on every access."""

    def __init__(self, env):
        self.env = env
        self.build = Build(coherent=COHERENT, layout=LAYOUT)
        self.model = {side: RegModel(self.build) for side in ("a", "b")}
        self.apb = {side: ApbPort(env.dut, f"{side}_s_apb", env.ports[side].clk) for side in ("a", "b")}
        self.rng = random.Random(gsl_cases.seed())
        self.errors = env.errors
        self.counts = {"reads": 0, "writes": 0, "unmapped": 0}

    def error(self, text):
        self.env.error(text)

    def name(self, side, offset):
        register = self.model[side].registers.get(offset)
        return register.name if register else f"unmapped {offset:#05x}"

    async def align(self, side):
        await RisingEdge(self.env.ports[side].clk)

    async def read(self, side, offset, expect=None):
        """Reads and compares with the model, or with expect when given."""
        result = await self.apb[side].read(offset)
        want, want_err = self.model[side].read(offset)
        if expect is not None:
            want = expect
        self.counts["reads"] += 1
        if result.slverr != want_err:
            self.error(f"{side}: read of {self.name(side, offset)} returns pslverr {result.slverr}, "
                       f"expected {want_err}")
        if want is not None and result.data != want:
            self.error(f"{side}: {self.name(side, offset)} reads {result.data:#010x}, expected {want:#010x}")
        return result.data

    async def write(self, side, offset, data, strobe=0xF):
        want_err = self.model[side].write(offset, data, strobe)
        result = await self.apb[side].write(offset, data, strobe)
        self.counts["writes"] += 1
        if result.slverr != want_err:
            self.error(f"{side}: write of {data:#010x} strobe {strobe:#x} to {self.name(side, offset)} "
                       f"returns pslverr {result.slverr}, expected {want_err}")

    async def read_all(self, side):
        for offset in sorted(self.model[side].registers):
            await self.read(side, offset)

    def finish(self):
        for side in ("a", "b"):
            for text in self.apb[side].errors[:10]:
                self.errors.append(f"{side}: {text}")
        self.env.log.info(f"register accesses {self.counts}")


async def setup(dut, **kwargs):
    env = Env(dut, seed=gsl_cases.seed(), layout=LAYOUT, **kwargs)
    await env.start()
    bench = RegBench(env)
    for side in ("a", "b"):
        bench.apb[side].idle()
    await bench.align("a")
    return env, bench


def patterns(rng, mask):
    return [mask, 0, rng.getrandbits(32) & mask, ~rng.getrandbits(32) & 0xFFFFFFFF, 0xFFFFFFFF, 0x5A5AA5A5]


# RESET VALUES AND FIELDS

async def check_reset_values(bench, side):
    model = bench.model[side]
    for offset in sorted(model.registers):
        register = model.registers[offset]
        if register.checked_reset and register.name not in LATCHED:
            await bench.read(side, offset, expect=register.reset_value(bench.build))
    # the latched nanoseconds read zero until TB_FRAC is read
    for name in LATCHED:
        if name in model.by_name:
            await bench.read(side, model.offset(name), expect=0)
    for index in range(bench.build.windows):
        await bench.write(side, model.offset("WIN_INDEX"), index)
        for name in WINDOW_ENTRY:
            await bench.read(side, model.offset(name), expect=0)
    await bench.write(side, model.offset("WIN_INDEX"), 0)


async def check_rw_fields(bench, side):
    """Write and read back every RW field, with every byte strobe pattern in turn."""
    model = bench.model[side]
    rng = bench.rng
    for offset in sorted(model.registers):
        register = model.registers[offset]
        if register.name in WINDOW_ENTRY or register.name == "WIN_INDEX":
            continue
        writable = register.mask(RW, W1P)
        if not writable or register.volatile:
            continue
        for number, value in enumerate(patterns(rng, register.mask(RW))):
            strobe = 0xF if number < 2 else rng.randrange(16)
            # W1P bits are written as zero here, so no pulse fires
            await bench.write(side, offset, value & ~register.mask(W1P), strobe)
            await bench.read(side, offset)
        await bench.write(side, offset, register.reset_value(bench.build))
        await bench.read(side, offset)


async def check_read_only(bench, side):
    """Writes to RO registers and fields change nothing and are not errors."""
    model = bench.model[side]
    for offset in sorted(model.registers):
        register = model.registers[offset]
        if register.mask(RO) and not register.mask(RW, W1C, W1P, WC):
            before = await bench.read(side, offset)
            await bench.write(side, offset, ~before & 0xFFFFFFFF)
            await bench.read(side, offset, expect=None if register.volatile else before)


async def check_w1p(bench, side):
    """W1P bits read zero right after the pulse is written."""
    model = bench.model[side]
    ctrl = model.offset("CTRL")
    register = model.registers[ctrl]
    for field in register.fields:
        if field.access == W1P:
            await bench.write(side, ctrl, field.mask)
            data = await bench.read(side, ctrl)
            if data & field.mask:
                bench.error(f"{side}: CTRL.{field.name} (W1P) reads 1 after the write")


async def check_windows(bench, side):
    model = bench.model[side]
    rng = bench.rng
    index_reg = model.offset("WIN_INDEX")
    windows = bench.build.windows
    await bench.write(side, index_reg, 0xFFFFFFFF)
    await bench.read(side, index_reg)
    for index in range(windows):
        await bench.write(side, index_reg, index)
        for name in WINDOW_DATA:
            # staged bytes merge per strobe; a later full write fixes the rest
            await bench.write(side, model.offset(name), rng.getrandbits(32), rng.randrange(1, 16))
            await bench.write(side, model.offset(name), rng.getrandbits(32), rng.choice((0xF, 0x3, 0xC, 0x9)))
        await bench.write(side, model.offset("WIN_CTRL"), rng.getrandbits(32), rng.choice((0x1, 0x3, 0xF)))
        for name in WINDOW_ENTRY:
            await bench.read(side, model.offset(name))
    # staging is not what reads return
    await bench.write(side, index_reg, 1)
    for name in WINDOW_DATA:
        await bench.write(side, model.offset(name), rng.getrandbits(32))
        await bench.read(side, model.offset(name))
    # the same staging goes into a second entry
    await bench.write(side, model.offset("WIN_CTRL"), 0x1F)
    await bench.write(side, index_reg, 2)
    await bench.write(side, model.offset("WIN_CTRL"), 0x03)
    for index in (1, 2):
        await bench.write(side, index_reg, index)
        for name in WINDOW_ENTRY:
            await bench.read(side, model.offset(name))
    # an index beyond the table stores nothing
    beyond = [index for index in (windows, windows + 1, 63) if windows <= index < 64]
    for index in beyond:
        await bench.write(side, index_reg, index)
        for name in WINDOW_DATA:
            await bench.write(side, model.offset(name), rng.getrandbits(32))
        await bench.write(side, model.offset("WIN_CTRL"), 0x1F)
    if not beyond:
        bench.env.log.info(f"{side}: WIN_INDEX cannot select beyond the {windows}-entry table")
    for index in beyond:
        await bench.write(side, index_reg, index)
        for name in WINDOW_ENTRY:
            await bench.read(side, model.offset(name))
    # WIN_CTRL with lane 0 off stores nothing
    await bench.write(side, index_reg, 1)
    for name in WINDOW_DATA:
        await bench.write(side, model.offset(name), rng.getrandbits(32))
    await bench.write(side, model.offset("WIN_CTRL"), rng.getrandbits(32), 0xE)
    for name in WINDOW_ENTRY:
        await bench.read(side, model.offset(name))
    for index in range(windows):
        await bench.write(side, index_reg, index)
        for name in WINDOW_ENTRY:
            await bench.read(side, model.offset(name))
    return bool(beyond)


async def check_unmapped(bench, side):
    """Every word address without a register: reads zero with pslverr, writes ignored with pslverr."""
    model = bench.model[side]
    rng = bench.rng
    for offset in range(0, APB_SPACE, 4):
        if model.mapped(offset):
            continue
        bench.counts["unmapped"] += 1
        await bench.read(side, offset)
        await bench.write(side, offset, rng.getrandbits(32) | 1, rng.randrange(1, 16))
    await bench.read_all(side)


async def check_timebase_registers(bench, side):
    """A TB_FRAC read latches the nanoseconds on the pins; the increment in use follows TB_INCR."""
    model = bench.model[side]
    if "TB_FRAC" not in model.by_name:
        return
    pins = getattr(bench.env.dut, f"{side}_tb_ns")
    await ReadOnly()
    before = int(pins.value)
    await RisingEdge(bench.env.ports[side].clk)
    await bench.read(side, model.offset("TB_FRAC"))
    await ReadOnly()
    after = int(pins.value)
    await RisingEdge(bench.env.ports[side].clk)
    low = await bench.read(side, model.offset("TB_NS_LO"))
    high = await bench.read(side, model.offset("TB_NS_HI"))
    latched = high << 32 | low
    if not before <= latched <= after:
        bench.error(f"{side}: TB_NS {latched} after the TB_FRAC read, tb_ns was {before} to {after}")
    await bench.env.cycles(40, side)
    await bench.read(side, model.offset("TB_NS_LO"), expect=low)
    await bench.write(side, model.offset("TB_INCR_NS"), 3)
    await bench.write(side, model.offset("TB_INCR_FRAC"), 0x40000000)
    await bench.read(side, model.offset("TSYNC_INCR_NS"), expect=3)
    await bench.read(side, model.offset("TSYNC_INCR_FRAC"), expect=0x40000000)
    await bench.write(side, model.offset("TB_INCR_NS"), 2)
    await bench.write(side, model.offset("TB_INCR_FRAC"), 0x80000000)
    await bench.read(side, model.offset("TSYNC_INCR_NS"), expect=2)
    await bench.read(side, model.offset("TSYNC_INCR_FRAC"), expect=0x80000000)


@cocotb.test()
async def register_fields(dut):
    env, bench = await setup(dut)
    _, missing = table(bench.build)
    for offset in missing:
        bench.error(f"the Registers table lists {offset:#05x}, which the register model has no row for")
    for side in ("a", "b"):
        await check_reset_values(bench, side)
    side = "a"
    await check_rw_fields(bench, side)
    await check_read_only(bench, side)
    await check_w1p(bench, side)
    beyond = await check_windows(bench, side)
    await check_timebase_registers(bench, side)
    await check_unmapped(bench, side)
    env.log.info(f"figure regs: {len(bench.model[side].registers)} registers, {bench.counts['unmapped']} "
                 f"unmapped word addresses, window index beyond the table {'checked' if beyond else 'not reachable'}")
    bench.finish()
    env.watchdog.stop()
    if env.errors:
        raise AssertionError(f"{len(env.errors)} errors, first: {env.errors[0]}")


# RESET

@cocotb.test()
async def first_cycle_after_rst(dut):
    """rst clears every register and the window table; APB works in the first cycle after rst."""
    env, bench = await setup(dut)
    side = "b"
    model = bench.model[side]
    port = env.ports[side]
    rng = bench.rng
    await bench.align(side)
    for offset in sorted(model.registers):
        register = model.registers[offset]
        if register.mask(RW) and register.name not in ("CTRL", "WIN_CTRL", "WIN_INDEX"):
            await bench.write(side, offset, rng.getrandbits(32))
    for index in (0, bench.build.windows - 1):
        await bench.write(side, model.offset("WIN_INDEX"), index)
        await bench.write(side, model.offset("WIN_CTRL"), 0x1F)
    port.rst.value = 1
    await env.cycles(5, side)
    await RisingEdge(port.clk)
    port.rst.value = 0
    model.reset()
    # setup phase in the first cycle without rst
    first = await bench.apb[side].read(model.offset("ID"))
    if first.data != model.read(model.offset("ID"))[0] or first.slverr:
        bench.error(f"{side}: ID read in the first cycle after rst returns {first.data:#x}, pslverr {first.slverr}")
    port.rst.value = 1
    await env.cycles(5, side)
    await RisingEdge(port.clk)
    port.rst.value = 0
    model.reset()
    await check_reset_values(bench, side)
    await bench.write(side, model.offset("TAG_TIMEOUT"), 0x00ABCDEF)
    await bench.read(side, model.offset("TAG_TIMEOUT"))
    bench.finish()
    env.watchdog.stop()
    if env.errors:
        raise AssertionError(f"{len(env.errors)} errors, first: {env.errors[0]}")


# ERROR STATUS, FIRST_ERR AND COUNTERS

async def status_bits(bench, side):
    model = bench.model[side]
    cor = await bench.read(side, model.offset("ERR_COR_STATUS"))
    uncor = await bench.read(side, model.offset("ERR_UNCOR_STATUS"))
    first = await bench.read(side, model.offset("FIRST_ERR"))
    return cor, uncor, first


def level(env, side, name):
    value = getattr(env.dut, f"{side}_{name}").value
    return int(value) if value.is_resolvable else None


async def clear_errors(bench, side):
    model = bench.model[side]
    await bench.write(side, model.offset("ERR_COR_STATUS"), COR_BITS)
    await bench.write(side, model.offset("ERR_UNCOR_STATUS"), UNCOR_BITS)


async def check_counter_clear(bench, side, name, low, slack=0):
    """A counter holds at least low; any write, whatever its strobes, clears it."""
    model = bench.model[side]
    offset = model.offset(name)
    value = await bench.read(side, offset)
    if value < low:
        bench.error(f"{side}: {name} is {value}, expected at least {low}")
    await bench.write(side, offset, 0xFFFF0000 | bench.rng.getrandbits(16), bench.rng.choice((0x1, 0x8, 0xF)))
    after = await bench.read(side, offset)
    if after > slack:
        bench.error(f"{side}: {name} reads {after} after a write, expected it cleared (at most {slack})")
    return value


@cocotb.test()
async def error_status(dut):
    env, bench = await setup(dut)
    await env.bring_up()
    await bench.align("a")
    for side in ("a", "b"):
        cor, uncor, first = await status_bits(bench, side)
        if cor or uncor or first:
            bench.error(f"{side}: bring-up left status {cor:#x} {uncor:#x}, FIRST_ERR {first:#x}")

    # one corrupted protocol flit from a: BAD_FLIT at b, REPLAY at a
    hit = []

    def select(record):
        if not hit and record.flit.ftype == codec.FT_PROT:
            hit.append(record.cycle)
            return True
        return False
    env.link.corrupt_when("a", select)
    env.req["a"].write(env.remote("a", 0x2000), [(bench.rng.getrandbits(1024), (1 << 128) - 1)] * 2, awid=1)
    await env.cycles(1200)
    env.link.corrupt_when("a", None)
    await bench.align("a")
    cor_b, uncor_b, first_b = await status_bits(bench, "b")
    cor_a, uncor_a, first_a = await status_bits(bench, "a")
    if not hit:
        bench.error("no flit from a was corrupted")
    if cor_b != 1 << BAD_FLIT or uncor_b:
        bench.error(f"b: status {cor_b:#x} {uncor_b:#x} after one bad flit, expected BAD_FLIT only")
    if first_b != (1 << 31 | BAD_FLIT):
        bench.error(f"b: FIRST_ERR {first_b:#010x}, expected valid, correctable, bit {BAD_FLIT}")
    if not cor_a >> REPLAY & 1 or first_a != (1 << 31 | REPLAY):
        bench.error(f"a: status {cor_a:#x}, FIRST_ERR {first_a:#010x}, expected REPLAY first")

    # irq follows unmasked status; a mask leaves status alone
    model = bench.model["b"]
    if level(env, "b", "irq") != 1:
        bench.error("b: irq low with BAD_FLIT set and unmasked")
    await bench.write("b", model.offset("ERR_COR_MASK"), 1 << BAD_FLIT)
    await env.cycles(IRQ_SLACK, "b")
    await ReadOnly()
    if level(env, "b", "irq") != 0:
        bench.error("b: irq high with the only status bit masked")
    await RisingEdge(env.ports["b"].clk)
    await bench.write("b", model.offset("ERR_COR_MASK"), 0)

    # W1C: zero bits, unselected lanes and other bits leave BAD_FLIT set
    status = model.offset("ERR_COR_STATUS")
    await bench.write("b", status, 0)
    await bench.write("b", status, 1 << BAD_FLIT, strobe=0xE)
    await bench.write("b", status, 0xFFFFFFFE)
    cor, _, first = await status_bits(bench, "b")
    if cor != 1 << BAD_FLIT or first != (1 << 31 | BAD_FLIT):
        bench.error(f"b: status {cor:#x}, FIRST_ERR {first:#x} after writes that clear nothing")
    await bench.write("b", status, 1 << BAD_FLIT, strobe=0x1)
    cor, uncor, first = await status_bits(bench, "b")
    if cor or uncor or first:
        bench.error(f"b: status {cor:#x} {uncor:#x}, FIRST_ERR {first:#x} after clearing BAD_FLIT")
    await env.cycles(IRQ_SLACK, "b")
    await ReadOnly()
    if level(env, "b", "irq") != 0:
        bench.error("b: irq still high after the status was cleared")
    await RisingEdge(env.ports["b"].clk)

    # counters
    await check_counter_clear(bench, "b", "CNT_CRC_ERR", 1)
    await check_counter_clear(bench, "b", "CNT_NAK_TX", 1)
    await check_counter_clear(bench, "a", "CNT_REPLAY", 1)
    await check_counter_clear(bench, "a", "CNT_FLIT_TX", 2, slack=4)
    await check_counter_clear(bench, "b", "CNT_FLIT_RX", 2, slack=4)
    await clear_errors(bench, "a")

    # LINK_DOWN on a is uncorrectable; FIRST_ERR takes it once both registers were clear
    await bench.align("a")
    cor, uncor, first = await status_bits(bench, "a")
    if cor or uncor or first:
        bench.error(f"a: status {cor:#x} {uncor:#x}, FIRST_ERR {first:#x} after clearing")
    env.link.link_up["a"] = 0
    await env.cycles(40)
    cor, uncor, first = await status_bits(bench, "a")
    if not uncor >> LINK_DOWN & 1 or first != (1 << 31 | 1 << 8 | LINK_DOWN):
        bench.error(f"a: uncorrectable status {uncor:#x}, FIRST_ERR {first:#010x} after pcs_link_up fell")
    await check_counter_clear(bench, "a", "CNT_LINK_RESET", 1)
    model = bench.model["a"]
    await bench.write("a", model.offset("ERR_COR_MASK"), COR_BITS)
    await bench.write("a", model.offset("ERR_UNCOR_MASK"), 1 << LINK_DOWN)
    await env.cycles(IRQ_SLACK, "a")
    await ReadOnly()
    if level(env, "a", "irq") != 0:
        bench.error(f"a: irq high with LINK_DOWN and every correctable bit masked (uncorrectable {uncor:#x})")
    await RisingEdge(env.ports["a"].clk)
    await bench.write("a", model.offset("ERR_UNCOR_STATUS"), 1 << LINK_DOWN, strobe=0x1)
    _, uncor, _ = await status_bits(bench, "a")
    if uncor >> LINK_DOWN & 1:
        bench.error("a: LINK_DOWN not cleared by W1C")
    bench.finish()
    env.watchdog.stop()
    if env.errors:
        raise AssertionError(f"{len(env.errors)} errors, first: {env.errors[0]}")
